// Cluster testbench top: models, checks and the test list

module tb_cluster;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
  import gdt_tb_pkg::*;

  localparam int unsigned Cores = ReleaseCfg.NumCores;

  localparam int unsigned HalfPeriod = 5;

  logic clk;
  logic rst_ni;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Ports and the design
  // ---------------------------------------------------------------------------
  gdt_tb_core_if core_if[Cores] (.clk(clk));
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

  localparam int unsigned ClusterId = 3;

  logic                   fabric_tx_valid;
  logic                   fabric_tx_ready;
  logic [FabricWidth-1:0] fabric_tx_data;
  logic                   fabric_rx_valid;
  logic                   fabric_rx_ready;
  logic [FabricWidth-1:0] fabric_rx_data;

  // The models work in gdt_pkg labels, and privilege, MODE and cause cross
  // the port as the specifications' numbers.
  for (genvar c = 0; c < Cores; c++) begin : g_core_if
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
  end

  // The synthesized netlist takes no parameters and has flat ports.
`ifdef GDT_GATE_LEVEL
  gdt_cluster u_dut (
`else
  gdt_cluster #(
    .Cfg  (ReleaseCfg),
    .req_t(core_req_t),
    .rsp_t(core_rsp_t)
  ) u_dut (
`endif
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
    .fabric_rx_valid_i  (fabric_rx_valid),
    .fabric_rx_ready_o  (fabric_rx_ready),
    .fabric_rx_data_i   (fabric_rx_data),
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

`ifdef GDT_TB_STATE
  tb_cluster_state u_state ();
`endif

  // ---------------------------------------------------------------------------
  // Environment and the cycle loop
  // ---------------------------------------------------------------------------
  // Every edge is sampled first, tests act one unit later and the models
  // drive the next cycle two units after the edge.
  tb_env  env;
  tb_fabric fabric;
  string  test_name;
  longint max_cycles = 200000;
  longint hang_cycles = 4000;
  longint rise_cycle;
  // The ports start two cycles after rst_ni rises. The reset tests check the
  // exact cycle, the others allow one more.
  int     port_start = 3;
  bit     loop_on;

  // Reset window of the APB and fabric ports. A fall at time zero is the
  // power-up, which the window starts with.
  tb_port_reset port_window = new();
  longint       edge_time;

  always @(posedge clk) edge_time = $time;
  always @(negedge rst_ni) if ($time > 0) port_window.fall($time - edge_time, HalfPeriod);
  always @(posedge rst_ni) port_window.rise();

  virtual gdt_tb_core_if core_vifs[Cores];
  for (genvar c = 0; c < Cores; c++) begin : g_vif
    initial begin
      core_vifs[c]              = core_if[c];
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
        probe_slices();
        env.sample(!rst_ni);
        fabric.sample_port(ClusterId, port_window.held(cycle), port_window.quiet(cycle),
                           fabric_tx_valid, fabric_tx_data, fabric_rx_ready);
        fabric.step();
        check_idle_ports();
        watchdog();
      end
      #2;
      if (loop_on) begin
        env.drive(!rst_ni);
        fabric.drive_port(ClusterId, port_window.held(cycle + 1), fabric_tx_ready, fabric_rx_valid,
                          fabric_rx_data);
      end
    end
  endtask

  // Lookups and slice answers at the crossbar's core side, and the slices'
  // sweep state, so every L2 answer is classified by the path that served
  // it, and the walk requests of each core at the scheduler
  task automatic probe_slices();
`ifndef GDT_GATE_LEVEL
    for (int c = 0; c < Cores; c++) begin
      env.probe_slice(c, !rst_ni, u_dut.slc_req_valid[c], u_dut.slc_req[c],
                      u_dut.slc_rsp_valid[c], u_dut.slc_rsp[c]);
      env.probe_walk_request(c, !rst_ni, u_dut.walk_req_valid[c], u_dut.walk_req_ready[c],
                             u_dut.walk_req[c]);
    end
    for (int s = 0; s < ReleaseCfg.NumSlices; s++)
      env.probe_sweep(s, !rst_ni, u_dut.sweep_busy[s]);
`endif
  endtask

  task automatic check_idle_ports();
    if (port_window.quiet(cycle) && apb_if.pready === 1'b1) fail("APB pready high in reset");
    if (!rst_ni) begin
      if (axi_if.ar_valid === 1'b1 || axi_if.r_ready === 1'b1 || axi_if.b_ready === 1'b1)
        fail("AXI valid or ready high during reset");
    end else if (cycle > rise_cycle + port_start) begin
      if (axi_if.r_ready !== 1'b1) fail("AXI rready low out of reset");
      if (axi_if.b_ready !== 1'b1) fail("AXI bready low out of reset");
    end
  endtask

  task automatic watchdog();
    if (cycle > max_cycles) $fatal(1, "watchdog: test ran past %0d cycles", max_cycles);
    foreach (env.cores[c]) begin
      tb_core cm = env.cores[c];
      if (cm.outstanding() == 0) cm.last_answer = cycle;
      if (rst_ni && cm.outstanding() > 0 && cycle - cm.last_answer > hang_cycles) begin
        foreach (cm.rob_q[i])
          if (!cm.rob_q[i].answered && cm.rob_q[i].kind inside {KindMem, KindFence})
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

  // A reset of one cycle ends before the APB and fabric ports are in reset,
  // so the cluster stretches it by a cycle, and the bench counts the start
  // from the end of the stretch.
  task automatic reset_cluster(int cycles = 8);
    rst_ni = 1'b0;
    env.reset_models();
    tick(cycles);
    rst_ni = 1'b1;
    rise_cycle = cycle + (cycles < 2 ? 2 - cycles : 0);
    tick(int'(rise_cycle - cycle));
    env.note_reset();
  endtask

  task automatic wait_done(tb_instr in, int timeout = 3000);
    longint start = cycle;
    while (!in.answered) begin
      if (in.squashed) $fatal(1, "test waits for ROB %0d, which it squashed", in.rob);
      if (cycle - start > timeout)
        $fatal(1, "ROB %0d %s va %h not answered within %0d cycles", in.rob,
               in.req.access.name(), in.req.va, timeout);
      tick();
    end
  endtask

  task automatic wait_accepted(tb_instr in, int timeout = 3000);
    longint start = cycle;
    while (!in.accepted) begin
      if (in.squashed) $fatal(1, "test waits for ROB %0d, which it squashed", in.rob);
      if (cycle - start > timeout)
        $fatal(1, "ROB %0d %s va %h not accepted within %0d cycles", in.rob,
               in.req.access.name(), in.req.va, timeout);
      tick();
    end
  endtask

  // Every core's ROB empty, then some quiet cycles for promotions
  task automatic drain(int timeout = 20000, int quiet = 200);
    longint start = cycle;
    foreach (env.cores[c]) begin
      env.cores[c].random_on = 0;
      foreach (env.cores[c].rob_q[i]) begin
        env.cores[c].rob_q[i].hold  = 0;
        env.cores[c].rob_q[i].defer = 0;
      end
    end
    while (!env.all_idle()) begin
      if (cycle - start > timeout) $fatal(1, "drain: cores still busy after %0d cycles", timeout);
      tick();
    end
    tick(quiet);
  endtask

  // The design's own event counters, printed beside the histogram so the
  // hit-lane answers can be split into L1 and shadow hits
  task automatic print_design_counters();
    logic [31:0] value;
    logic        err;
    if (!rst_ni) return;
    for (int c = 0; c < Cores; c++) begin
      string line = "";
      for (int e = 0; e < 6; e++) begin
        apb_access(0, ApbAddrWidth'(12'h100 + 12'h020 * c + 4 * e), '0, value, err);
        line = {line, $sformatf(" %0d", value)};
      end
      $display("  core %0d design counters (L1, shadow, L2, conflicts, walks, fences):%s", c, line);
    end
  endtask

  task automatic finish_test();
    env.print_report(test_name);
    if (fabric.flits > 0) fabric.print_report();
    print_design_counters();
    foreach (env.cores[c])
      if (env.cores[c].outstanding() != 0)
        fail($sformatf("core %0d ends with %0d requests unanswered", c, env.cores[c].outstanding()));
    if (error_count != 0) $fatal(1, "%s: %0d errors", test_name, error_count);
    $display("TEST PASSED");
    $finish;
  endtask

  function automatic void require(bit condition, string what);
    if (!condition) fail($sformatf("%s: %s", test_name, what));
  endfunction

  // Tables for every core: 4 KiB, 2 MiB and 1 GiB pages with some faults
  function automatic void build_tables(int pages_4k = 40, int fault_pct = 10);
    env.setup_contexts();
    for (int c = 0; c < Cores; c++)
      env.build_core_tables(c, pages_4k, 4, 2, fault_pct,
                            64'h0000_1000_0000_0000 + 64'(c) * 64'h0000_0100_0000_0000);
  endfunction

  // A 4 KiB page of a core with given flags, at a VA that no other page uses
  int unsigned extra_pages;
  function automatic vaddr_t new_page(int core, bit [7:0] flags = PteLeafRw | PteU);
    vaddr_t va = 64'h0000_2000_0000_0000 + 64'(core) * 64'h0000_0100_0000_0000 +
                 64'(extra_pages) * 64'h5000;
    paddr_t pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
    extra_pages++;
    env.mem.map(env.roots[core], va, pa, 0, flags);
    return va;
  endfunction

  function automatic void set_random(int core, bit on);
    env.cores[core].random_on = on;
  endfunction

  function automatic void axi_latency(int low, int high, int ready_pct = 100, int gap_pct = 0);
    env.axi.latency_min  = low;
    env.axi.latency_max  = high;
    env.axi.ar_ready_pct = ready_pct;
    env.axi.r_gap_pct    = gap_pct;
  endfunction

  // Write a leaf PTE with a new PPN and flags
  function automatic void change_pte(int core, vaddr_t va, int level, paddr_t pa, bit [7:0] flags);
    paddr_t addr = env.mem.pte_addr(env.roots[core], va, level);
    if (addr == '0) $fatal(1, "change_pte: no PTE for %h", va);
    env.mem.write(addr, {10'b0, 44'(pa >> 12), 2'b0, flags});
  endfunction

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  task automatic apb_idle();
    apb_if.psel    = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = 1'b0;
    apb_if.paddr   = '0;
    apb_if.pwdata  = '0;
    apb_if.pstrb   = '0;
    apb_if.pprot   = '0;
  endtask

  task automatic apb_access(bit write, logic [ApbAddrWidth-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    int waits = 0;
    apb_if.psel    = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = write;
    apb_if.paddr   = addr;
    apb_if.pwdata  = wdata;
    apb_if.pstrb   = write ? (apb_if.pstrb == 4'h0 ? 4'hf : apb_if.pstrb) : 4'h0;
    tick();
    apb_if.penable = 1'b1;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 64) $fatal(1, "APB access to %h got no pready", addr);
    end while (apb_if.pready !== 1'b1);
    rdata = apb_if.prdata;
    err   = apb_if.pslverr;
    if (waits != 1) fail($sformatf("APB access to %h took %0d access cycles, expected one", addr, waits));
    #1;
    apb_idle();
  endtask

  task automatic apb_read(logic [ApbAddrWidth-1:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    logic err;
    apb_access(0, addr, '0, data, err);
    if (err !== expect_err)
      fail($sformatf("APB read of %h: PSLVERR %b, expected %b", addr, err, expect_err));
  endtask

  task automatic apb_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data,
                           logic [3:0] strobe = 4'hf, bit expect_err = 0);
    logic [31:0] unused;
    logic        err;
    apb_if.pstrb = strobe;
    apb_access(1, addr, data, unused, err);
    if (err !== expect_err)
      fail($sformatf("APB write of %h: PSLVERR %b, expected %b", addr, err, expect_err));
  endtask

  task automatic apb_expect(logic [ApbAddrWidth-1:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== expected) fail($sformatf("register %s (%h) reads %h, expected %h", what, addr, data, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
`include "tb_cluster_tests.svh"
`include "tb_cluster_tests_nested.svh"
`include "tb_cluster_tests_nested_faults.svh"
`include "tb_cluster_tests_fence.svh"
`include "tb_cluster_tests_walk.svh"
`include "tb_cluster_tests_l2bound.svh"
`include "tb_cluster_tests_order.svh"
`include "tb_cluster_tests_reset.svh"
`include "tb_cluster_tests_guest_fence.svh"
`include "tb_cluster_tests_guest_forms.svh"
`include "tb_cluster_tests_rv7.svh"
`include "tb_cluster_tests_rv2src.svh"
`include "tb_cluster_tests_bounds.svh"
`include "tb_cluster_tests_edges.svh"
`include "tb_cluster_tests_port_reset.svh"

  // Reset falls one time unit after zero, so that it clears a random start
  // state of the synchronizer by its fall, as a reset held from power-up
  // does in silicon. The port reset of the APB and fabric ports then clears
  // their state at the second clock edge, so the design's assertions are held
  // off until three edges have passed and the first past value they see is
  // known.
  initial begin
    $assertoff(0, u_dut);
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    #1 $asserton(0, u_dut);
  end

  initial begin
    apb_idle();
    fabric_tx_ready = 1'b0;
    fabric_rx_valid = 1'b0;
    fabric_rx_data  = '0;
    // the interface handles are set at time zero
    #1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    check_port_widths();
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    env = new(axi_if);
    fabric = new();
    fabric.add_port(ClusterId, env);
    foreach (env.cores[c]) env.cores[c] = new(env, c, core_vifs[c]);
    fork
      cycle_loop();
    join_none
    tick();
    loop_on = 1;
    // One test file takes the name. The chain stops there, because a
    // simulator may run on past $finish to the end of the time step.
    begin
      bit found;
      run_rv2src_test(test_name, found);
      if (!found) run_edges_test(test_name, found);
      if (!found) run_guest_fence_test(test_name, found);
      if (!found) run_guest_forms_test(test_name, found);
      if (!found) run_rv7_test(test_name, found);
      if (!found) run_nested_test(test_name, found);
      if (!found) run_nested_fault_test(test_name, found);
      if (!found) run_fence_test(test_name, found);
      if (!found) run_walk_test(test_name, found);
      if (!found) run_l2bound_test(test_name, found);
      if (!found) run_order_test(test_name, found);
      if (!found) run_bounds_test(test_name, found);
      if (!found) run_port_reset_test(test_name, found);
      if (!found) run_test(test_name);
    end
    finish_test();
  end

`ifndef GDT_GATE_LEVEL
  // Epoch order of the tree. A slice applies every scope no later than the
  // cores, and the walker exactly one cycle earlier, which the epoch guards
  // of the miss handler need to keep answers that no scope covers.
  for (genvar c = 0; c < Cores; c++) begin : g_epoch_order
    for (genvar s = 0; s < ReleaseCfg.NumSlices; s++) begin : g_slice
      a_slice_not_behind :
      assert property (@(posedge clk) disable iff (!u_dut.rst_n)
        !epoch_stale(u_dut.g_slice[s].u_slice.epoch, u_dut.g_core[c].u_core_tlb.epoch_q));
    end
    a_walker_ahead :
    assert property (@(posedge clk) disable iff (!u_dut.rst_n)
      !epoch_stale($past(u_dut.u_walk.u_walk_scheduler.u_fence.epoch_q),
                   u_dut.g_core[c].u_core_tlb.epoch_q));
  end
`endif

`include "tb_cluster_cover.svh"

endmodule
