// Formal build of the cluster against the bench's core, memory and reference models

module tb_cluster_formal;
  import gdt_pkg::*;
  import gdt_tb_pkg::*;

  localparam int unsigned Cores = FormalCfg.NumCores;
  localparam int unsigned ClusterId = 5;

  localparam logic [ApbAddrWidth-1:0] RegConfig = 12'h004;

  localparam int unsigned HalfPeriod = 5;

  logic clk;
  logic rst_ni;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Reset window of the APB port. A fall at time zero is the power-up,
  // which the window starts with.
  tb_port_reset port_window = new();
  longint       edge_time;

  always @(posedge clk) edge_time = $time;
  always @(negedge rst_ni) if ($time > 0) port_window.fall($time - edge_time, HalfPeriod);
  always @(posedge rst_ni) port_window.rise();

  // ---------------------------------------------------------------------------
  // Ports and the design
  // ---------------------------------------------------------------------------
  // The environment keeps a model for each of its four cores. Only the first
  // two reach the design, and the others stay idle with their lanes tied low.
  gdt_tb_core_if core_if[NumCores] (.clk(clk));
  gdt_tb_axi_if  axi_if (.clk(clk));
  gdt_tb_apb_if  apb_if (.clk(clk));

  logic      [Cores-1:0] core_req_valid;
  logic      [Cores-1:0] core_req_ready;
  core_req_t [Cores-1:0] core_req;
  logic      [Cores-1:0] core_hit_valid;
  core_rsp_t [Cores-1:0] core_hit;
  logic      [Cores-1:0] core_refill_valid;
  core_rsp_t [Cores-1:0] core_refill;
  rob_idx_t  [Cores-1:0] core_retire_ptr;
  logic      [Cores-1:0] core_squash_valid;
  rob_idx_t  [Cores-1:0] core_squash_idx;
  csr_t      [Cores-1:0] core_csr;

  logic                   fabric_tx_valid;
  logic                   fabric_tx_ready;
  logic [FabricWidth-1:0] fabric_tx_data;
  logic                   fabric_rx_ready;

  for (genvar c = 0; c < NumCores; c++) begin : g_core_if
    // privilege, MODE and cause cross the port as the specifications' numbers
    if (c < Cores) begin : g_used
      assign core_req_valid[c]       = core_if[c].req_valid;
      assign core_req[c]             = req_to_port(core_if[c].req);
      assign core_retire_ptr[c]      = core_if[c].retire_ptr;
      assign core_squash_valid[c]    = core_if[c].squash_valid;
      assign core_squash_idx[c]      = core_if[c].squash_idx;
      assign core_csr[c]             = csr_to_port(core_if[c].csr);
      assign core_if[c].req_ready    = core_req_ready[c];
      assign core_if[c].hit_valid    = core_hit_valid[c];
      assign core_if[c].hit          = rsp_from_port(core_hit[c]);
      assign core_if[c].refill_valid = core_refill_valid[c];
      assign core_if[c].refill       = rsp_from_port(core_refill[c]);

      always @(posedge clk)
        check_answer_codes(ClusterId, c, core_hit_valid[c], core_hit[c], core_refill_valid[c],
                           core_refill[c]);
    end else begin : g_idle
      assign core_if[c].req_ready    = 1'b0;
      assign core_if[c].hit_valid    = 1'b0;
      assign core_if[c].hit          = '0;
      assign core_if[c].refill_valid = 1'b0;
      assign core_if[c].refill       = '0;
    end
  end

  gdt_cluster_formal u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_ni),
    .cluster_id_i       (ClusterIdWidth'(ClusterId)),
    .core_req_valid_i   (core_req_valid),
    .core_req_ready_o   (core_req_ready),
    .core_req_i         (core_req),
    .core_hit_valid_o   (core_hit_valid),
    .core_hit_o         (core_hit),
    .core_refill_valid_o(core_refill_valid),
    .core_refill_o      (core_refill),
    .core_retire_ptr_i  (core_retire_ptr),
    .core_squash_valid_i(core_squash_valid),
    .core_squash_idx_i  (core_squash_idx),
    .core_csr_i         (core_csr),
    .axi_aw_valid_o     (axi_if.aw_valid),
    .axi_aw_ready_i     (axi_if.aw_ready),
    .axi_aw_o           (axi_if.aw),
    .axi_w_valid_o      (axi_if.w_valid),
    .axi_w_ready_i      (axi_if.w_ready),
    .axi_w_o            (axi_if.w),
    .axi_b_valid_i      (axi_if.b_valid),
    .axi_b_ready_o      (axi_if.b_ready),
    .axi_b_i            (axi_if.b),
    .axi_ar_valid_o     (axi_if.ar_valid),
    .axi_ar_ready_i     (axi_if.ar_ready),
    .axi_ar_o           (axi_if.ar),
    .axi_r_valid_i      (axi_if.r_valid),
    .axi_r_ready_o      (axi_if.r_ready),
    .axi_r_i            (axi_if.r),
    .fabric_tx_valid_o  (fabric_tx_valid),
    .fabric_tx_ready_i  (fabric_tx_ready),
    .fabric_tx_data_o   (fabric_tx_data),
    .fabric_rx_valid_i  (1'b0),
    .fabric_rx_ready_o  (fabric_rx_ready),
    .fabric_rx_data_i   ('0),
    .apb_psel_i         (apb_if.psel),
    .apb_penable_i      (apb_if.penable),
    .apb_pwrite_i       (apb_if.pwrite),
    .apb_paddr_i        (apb_if.paddr),
    .apb_pwdata_i       (apb_if.pwdata),
    .apb_pstrb_i        (apb_if.pstrb),
    .apb_pprot_i        (apb_if.pprot),
    .apb_pready_o       (apb_if.pready),
    .apb_prdata_o       (apb_if.prdata),
    .apb_pslverr_o      (apb_if.pslverr)
  );

  // ---------------------------------------------------------------------------
  // Environment and the cycle loop
  // ---------------------------------------------------------------------------
  tb_env  env;
  string  test_name;
  longint max_cycles = 50000;
  longint hang_cycles = 2000;
  bit     loop_on;

  virtual gdt_tb_core_if core_vifs[NumCores];
  for (genvar c = 0; c < NumCores; c++) begin : g_vif
    initial begin
      core_vifs[c]            = core_if[c];
      core_if[c].req_valid    = 1'b0;
      core_if[c].req          = '0;
      core_if[c].retire_ptr   = '0;
      core_if[c].squash_valid = 1'b0;
      core_if[c].squash_idx   = '0;
      core_if[c].csr          = '0;
    end
  end

  task automatic cycle_loop();
    forever begin
      @(posedge clk);
      cycle++;
      if (loop_on) begin
        env.sample(!rst_ni);
        check_ports();
        watchdog();
      end
      #2;
      if (loop_on) env.drive(!rst_ni);
    end
  endtask

  // With CLUSTER_MASK clear the fabric port has nothing to send
  task automatic check_ports();
    if (!rst_ni && (axi_if.ar_valid === 1'b1 || axi_if.r_ready === 1'b1 || axi_if.b_ready === 1'b1))
      fail("AXI valid or ready high during reset");
    if (port_window.quiet(cycle) && apb_if.pready === 1'b1) fail("APB pready high in reset");
    if (fabric_tx_valid === 1'b1)
      fail($sformatf("fabric flit %h sent with CLUSTER_MASK clear", fabric_tx_data));
  endtask

  // A request without an answer for hang_cycles fails the test
  task automatic watchdog();
    if (cycle > max_cycles) $fatal(1, "watchdog: test ran past %0d cycles", max_cycles);
    for (int c = 0; c < Cores; c++) begin
      tb_core cm = env.cores[c];
      if (cm.outstanding() == 0) cm.last_answer = cycle;
      if (rst_ni && cm.outstanding() > 0 && cycle - cm.last_answer > hang_cycles) begin
        foreach (cm.rob_q[i])
          if (!cm.rob_q[i].answered && cm.rob_q[i].kind == KindMem)
            $display("  core %0d ROB %0d %s va %h accepted %0d at cycle %0d", c, cm.rob_q[i].rob,
                     cm.rob_q[i].req.access.name(), cm.rob_q[i].req.va, cm.rob_q[i].accepted,
                     cm.rob_q[i].accept_cycle);
        $fatal(1, "watchdog: core %0d has had no answer for %0d cycles", c, hang_cycles);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic reset_cluster(int cycles = 8);
    rst_ni = 1'b0;
    env.reset_models();
    tick(cycles);
    rst_ni = 1'b1;
    env.note_reset();
  endtask

  task automatic wait_done(tb_instr in, int timeout = 2000);
    longint start = cycle;
    while (!in.answered) begin
      if (cycle - start > timeout)
        $fatal(1, "core ROB %0d %s va %h not answered within %0d cycles", in.rob,
               in.req.access.name(), in.req.va, timeout);
      tick();
    end
  endtask

  task automatic drain(int timeout = 5000, int quiet = 40);
    longint start = cycle;
    while (!env.all_idle()) begin
      if (cycle - start > timeout) $fatal(1, "drain: cores still busy after %0d cycles", timeout);
      tick();
    end
    tick(quiet);
  endtask

  function automatic void require(bit condition, string what);
    if (!condition) fail($sformatf("%s: %s", test_name, what));
  endfunction

  task automatic apb_read(logic [ApbAddrWidth-1:0] addr, output logic [31:0] data);
    int waits = 0;
    apb_if.psel    = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = 1'b0;
    apb_if.paddr   = addr;
    apb_if.pwdata  = '0;
    apb_if.pstrb   = '0;
    apb_if.pprot   = '0;
    tick();
    apb_if.penable = 1'b1;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 64) $fatal(1, "APB read of %h got no pready", addr);
    end while (apb_if.pready !== 1'b1);
    data = apb_if.prdata;
    if (apb_if.pslverr !== 1'b0) fail($sformatf("APB read of %h: PSLVERR", addr));
    #1;
    apb_if.psel    = 1'b0;
    apb_if.penable = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // One slice serves every page
  // ---------------------------------------------------------------------------
  // The slice of a 4 KiB page in the release build, from the interface
  // specification (Retire and squash)
  function automatic int page_hash(vaddr_t va);
    bit [37:0] vpn = va[49:12];
    return int'(vpn[1:0] ^ vpn[9:8] ^ vpn[17:16] ^ vpn[25:24]);
  endfunction

  function automatic tb_instr access(int core, vaddr_t va, access_e kind, string label);
    tb_instr in = env.cores[core].alloc_mem(va, kind, PrivS, label);
    return in;
  endfunction

  // A load that walks, a fetch of the same page once the load has retired
  // and a second load, each waited for
  task automatic page_round(int core, vaddr_t va, string label, ref int fetch_refill,
                            ref int fetch_walked);
    tb_instr first;
    tb_instr fetch;
    tb_instr again;
    first = access(core, va + 64'h10, AccLoad, {label, " load"});
    wait_done(first);
    tick(6);
    fetch = access(core, va + 64'h40, AccFetch, {label, " fetch"});
    wait_done(fetch);
    again = access(core, va + 64'h88, AccLoad, {label, " load again"});
    wait_done(again);
    if (fetch.path != PathHit) fetch_refill++;
    if (fetch.path == PathWalk) fetch_walked++;
    $display("%0d: core %0d %s (hash %0d): load %s after %0d, fetch %s after %0d, load %s after %0d",
             cycle, core, label, page_hash(va), first.path.name(),
             first.answer_cycle - first.accept_cycle, fetch.path.name(),
             fetch.answer_cycle - fetch.accept_cycle, again.path.name(),
             again.answer_cycle - again.accept_cycle);
    require(first.rsp.cause == CauseNone && fetch.rsp.cause == CauseNone &&
            again.rsp.cause == CauseNone, {label, ": an access faulted"});
  endtask

  task automatic test_slice_hash();
    localparam vaddr_t Probe = 64'h0000_0000_1234_5010;
    vaddr_t      pages [$];
    vaddr_t      pairs [$];
    logic [31:0] config_word;
    int          seen_hash [4];
    int          fetch_refill = 0;
    int          fetch_walked = 0;
    tb_instr     first;

    env.setup_contexts();
    env.cores[0].csr.mstatus_sum = 0;
    env.cores[1].csr.mstatus_sum = 0;

    // VPNs 0x12344 to 0x12347 take every hash value. Each of the other
    // pages differs from VPN 0x12345 in one bit of one hash pair only.
    for (int i = 0; i < 4; i++) pages.push_back(64'h0000_0000_1234_4000 + 64'(i) * 64'h1000);
    pairs.push_back(64'h0000_0000_1224_5000);
    pairs.push_back(64'h0000_0000_0234_5000);
    pairs.push_back(64'h0000_0001_0234_5000);
    for (int c = 0; c < Cores; c++) begin
      foreach (pages[i])
        env.mem.map(env.roots[c], pages[i],
                    paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000}), 0, PteLeafRwx);
      foreach (pairs[i])
        env.mem.map(env.roots[c], pairs[i],
                    paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000}), 0, PteLeafRwx);
    end
    reset_cluster();
    tick(4);

    apb_read(RegConfig, config_word);
    require(config_word[3:0] == ClusterId && config_word[11:8] == Cores &&
            config_word[15:12] == 1 && config_word[19:16] == 4,
            $sformatf("CONFIG reads %h, expected cluster %0d, 2 cores, 1 slice, 4 switches",
                      config_word, ClusterId));

    // the case of the fault: one load of a page with hash 3, alone
    require(page_hash(Probe) == 3, "probe VA does not have hash 3");
    first = access(0, Probe, AccLoad, "probe");
    wait_done(first);
    require(first.rsp.cause == CauseNone, "the probe load faulted");
    $display("%0d: load of %h (hash 3) answered %s pa %h after %0d cycles", cycle, Probe,
             first.path.name(), first.rsp.pa, first.answer_cycle - first.accept_cycle);
    drain();

    // every hash value, then the pages that differ only in hash bits, on
    // both cores
    for (int c = 0; c < Cores; c++) begin
      foreach (pages[i]) begin
        seen_hash[page_hash(pages[i])]++;
        page_round(c, pages[i], $sformatf("page %h", pages[i]), fetch_refill, fetch_walked);
      end
      foreach (pairs[i])
        page_round(c, pairs[i], $sformatf("page %h", pairs[i]), fetch_refill, fetch_walked);
    end
    foreach (seen_hash[h]) require(seen_hash[h] > 0, $sformatf("no page with hash %0d", h));

    // loaded twice each, interleaved, so a wrong tag would show up as the
    // other page's translation
    foreach (pairs[i]) begin
      tb_instr round [$];
      round.push_back(access(0, 64'h0000_0000_1234_5000 + 64'h28, AccLoad, "pair base"));
      round.push_back(access(0, pairs[i] + 64'h28, AccLoad, "pair other"));
      round.push_back(access(0, 64'h0000_0000_1234_5000 + 64'h30, AccFetch, "pair base fetch"));
      round.push_back(access(0, pairs[i] + 64'h30, AccFetch, "pair other fetch"));
      foreach (round[j]) wait_done(round[j]);
    end
    drain();
    $display("fetches after the load: %0d on the refill lane, %0d of them walked", fetch_refill,
             fetch_walked);
    require(fetch_refill > fetch_walked, "no fetch was answered from the slice");
  endtask

  // ---------------------------------------------------------------------------
  // Start and end
  // ---------------------------------------------------------------------------
  // Reset is low from time zero, and the design's assertions wait until a
  // random start state has been cleared, which the APB and fabric ports do
  // only at the second edge.
  initial begin
    $assertoff(0, u_dut);
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    #1 $asserton(0, u_dut);
  end

  initial begin
    apb_if.psel    = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = 1'b0;
    apb_if.paddr   = '0;
    apb_if.pwdata  = '0;
    apb_if.pstrb   = '0;
    apb_if.pprot   = '0;
    fabric_tx_ready = 1'b1;
    #1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "slice_hash";
    check_port_widths();
    env = new(axi_if);
    foreach (env.cores[c]) env.cores[c] = new(env, c, core_vifs[c]);
    fork
      cycle_loop();
    join_none
    tick();
    loop_on = 1;
    case (test_name)
      "slice_hash": test_slice_hash();
      default:      $fatal(1, "unknown test %s", test_name);
    endcase
    env.print_report(test_name);
    for (int c = 0; c < Cores; c++)
      if (env.cores[c].outstanding() != 0)
        fail($sformatf("core %0d ends with %0d requests unanswered", c, env.cores[c].outstanding()));
    if (error_count != 0) $fatal(1, "%s: %0d errors", test_name, error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
