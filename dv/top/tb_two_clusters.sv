// Two clusters joined through the fabric model, every answer against the reference model

module tb_two_clusters;
  import gdt_pkg::*;
  import gdt_tb_pkg::*;

  localparam int unsigned Cores    = ReleaseCfg.NumCores;
  localparam int unsigned Clusters = 2;
  localparam int unsigned Ports    = Clusters * Cores;
  localparam int unsigned PeerId   = 9;

  // cluster numbers on the straps
  localparam int unsigned ClusterIds [Clusters] = '{2, 5};

  localparam int unsigned HalfPeriod = 5;

  logic clk;
  logic rst_n [Clusters];

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Reset window of each cluster's fabric port. A fall at time zero is the
  // power-up, which the window starts with.
  tb_port_reset port_windows [Clusters];
  longint       edge_time;

  always @(posedge clk) edge_time = $time;

  for (genvar k = 0; k < Clusters; k++) begin : g_port_window
    initial port_windows[k] = new();
    always @(negedge rst_n[k]) if ($time > 0) port_windows[k].fall($time - edge_time, HalfPeriod);
    always @(posedge rst_n[k]) port_windows[k].rise();
  end

  // ---------------------------------------------------------------------------
  // Two clusters
  // ---------------------------------------------------------------------------
  gdt_tb_core_if core_if [Ports] (.clk(clk));
  gdt_tb_axi_if  axi_if [Clusters] (.clk(clk));
  gdt_tb_apb_if  apb_if [Clusters] (.clk(clk));

  logic                   fabric_tx_valid [Clusters];
  logic                   fabric_tx_ready [Clusters];
  logic [FabricWidth-1:0] fabric_tx_data [Clusters];
  logic                   fabric_rx_valid [Clusters];
  logic                   fabric_rx_ready [Clusters];
  logic [FabricWidth-1:0] fabric_rx_data [Clusters];

  for (genvar k = 0; k < Clusters; k++) begin : g_cluster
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

    // privilege, MODE and cause cross the port as the specifications' numbers
    for (genvar c = 0; c < Cores; c++) begin : g_core_if
      assign core_req_valid[c]                     = core_if[k * Cores + c].req_valid;
      assign core_req[c]                           = req_to_port(core_if[k * Cores + c].req);
      assign core_retire_ptr[c]                    = core_if[k * Cores + c].retire_ptr;
      assign core_squash_valid[c]                  = core_if[k * Cores + c].squash_valid;
      assign core_squash_idx[c]                    = core_if[k * Cores + c].squash_idx;
      assign core_csr[c]                           = csr_to_port(core_if[k * Cores + c].csr);
      assign core_if[k * Cores + c].req_ready    = core_req_ready[c];
      assign core_if[k * Cores + c].hit_valid    = core_hit_valid[c];
      assign core_if[k * Cores + c].hit          = rsp_from_port(core_hit[c]);
      assign core_if[k * Cores + c].refill_valid = core_refill_valid[c];
      assign core_if[k * Cores + c].refill       = rsp_from_port(core_refill[c]);

      always @(posedge clk)
        check_answer_codes(ClusterIds[k], c, core_hit_valid[c], core_hit[c], core_refill_valid[c],
                           core_refill[c]);
    end

    gdt_cluster #(
      .Cfg  (ReleaseCfg),
      .req_t(core_req_t),
      .rsp_t(core_rsp_t)
    ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n[k]),
      .cluster_id_i       (ClusterIdWidth'(ClusterIds[k])),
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
      .axi_aw_valid_o     (axi_if[k].aw_valid),
      .axi_aw_ready_i     (axi_if[k].aw_ready),
      .axi_aw_o           (axi_if[k].aw),
      .axi_w_valid_o      (axi_if[k].w_valid),
      .axi_w_ready_i      (axi_if[k].w_ready),
      .axi_w_o            (axi_if[k].w),
      .axi_b_valid_i      (axi_if[k].b_valid),
      .axi_b_ready_o      (axi_if[k].b_ready),
      .axi_b_i            (axi_if[k].b),
      .axi_ar_valid_o     (axi_if[k].ar_valid),
      .axi_ar_ready_i     (axi_if[k].ar_ready),
      .axi_ar_o           (axi_if[k].ar),
      .axi_r_valid_i      (axi_if[k].r_valid),
      .axi_r_ready_o      (axi_if[k].r_ready),
      .axi_r_i            (axi_if[k].r),
      .fabric_tx_valid_o  (fabric_tx_valid[k]),
      .fabric_tx_ready_i  (fabric_tx_ready[k]),
      .fabric_tx_data_o   (fabric_tx_data[k]),
      .fabric_rx_valid_i  (fabric_rx_valid[k]),
      .fabric_rx_ready_o  (fabric_rx_ready[k]),
      .fabric_rx_data_i   (fabric_rx_data[k]),
      .apb_psel_i         (apb_if[k].psel),
      .apb_penable_i      (apb_if[k].penable),
      .apb_pwrite_i       (apb_if[k].pwrite),
      .apb_paddr_i        (apb_if[k].paddr),
      .apb_pwdata_i       (apb_if[k].pwdata),
      .apb_pstrb_i        (apb_if[k].pstrb),
      .apb_pprot_i        (apb_if[k].pprot),
      .apb_pready_o       (apb_if[k].pready),
      .apb_prdata_o       (apb_if[k].prdata),
      .apb_pslverr_o      (apb_if[k].pslverr)
    );
  end

  // ---------------------------------------------------------------------------
  // Models and the cycle loop
  // ---------------------------------------------------------------------------
  tb_env    envs [Clusters];
  tb_fabric fabric;
  string    test_name;
  longint   max_cycles = 120000;
  longint   hang_cycles = 4000;
  bit       loop_on;

  virtual gdt_tb_core_if core_vifs [Ports];
  virtual gdt_tb_axi_if  axi_vifs [Clusters];
  virtual gdt_tb_apb_if  apb_vifs [Clusters];

  for (genvar p = 0; p < Ports; p++) begin : g_vif
    initial begin
      core_vifs[p]            = core_if[p];
      core_if[p].req_valid    = 1'b0;
      core_if[p].req          = '0;
      core_if[p].retire_ptr   = '0;
      core_if[p].squash_valid = 1'b0;
      core_if[p].squash_idx   = '0;
      core_if[p].csr          = '0;
    end
  end

  for (genvar k = 0; k < Clusters; k++) begin : g_bus_vif
    initial begin
      axi_vifs[k]            = axi_if[k];
      apb_vifs[k]            = apb_if[k];
      rst_n[k]               = 1'b0;
      fabric_tx_ready[k]     = 1'b0;
      fabric_rx_valid[k]     = 1'b0;
      fabric_rx_data[k]      = '0;
      apb_if[k].psel         = 1'b0;
      apb_if[k].penable      = 1'b0;
      apb_if[k].pwrite       = 1'b0;
      apb_if[k].paddr        = '0;
      apb_if[k].pwdata       = '0;
      apb_if[k].pstrb        = '0;
      apb_if[k].pprot        = '0;
    end
  end

  task automatic cycle_loop();
    forever begin
      @(posedge clk);
      cycle++;
      if (loop_on) begin
        for (int k = 0; k < Clusters; k++) begin
          envs[k].sample(!rst_n[k]);
          fabric.sample_port(ClusterIds[k], port_windows[k].held(cycle),
                             port_windows[k].quiet(cycle), fabric_tx_valid[k], fabric_tx_data[k],
                             fabric_rx_ready[k]);
        end
        fabric.step();
        watchdog();
      end
      #2;
      if (loop_on)
        for (int k = 0; k < Clusters; k++) begin
          bit                     tx_ready;
          bit                     rx_valid;
          logic [FabricWidth-1:0] rx_data;
          envs[k].drive(!rst_n[k]);
          fabric.drive_port(ClusterIds[k], port_windows[k].held(cycle + 1), tx_ready, rx_valid,
                            rx_data);
          fabric_tx_ready[k] = tx_ready;
          fabric_rx_valid[k] = rx_valid;
          fabric_rx_data[k]  = rx_data;
        end
    end
  endtask

  task automatic watchdog();
    if (cycle > max_cycles) $fatal(1, "watchdog: test ran past %0d cycles", max_cycles);
    for (int k = 0; k < Clusters; k++)
      foreach (envs[k].cores[c]) begin
        tb_core cm = envs[k].cores[c];
        if (cm.outstanding() == 0) cm.last_answer = cycle;
        if (rst_n[k] && cm.outstanding() > 0 && cycle - cm.last_answer > hang_cycles) begin
          foreach (cm.rob_q[i])
            if (!cm.rob_q[i].answered && cm.rob_q[i].kind inside {KindMem, KindFence})
              $display("  cluster %0d core %0d ROB %0d %s va %h accepted %0d", ClusterIds[k], c,
                       cm.rob_q[i].rob, cm.rob_q[i].req.access.name(), cm.rob_q[i].req.va,
                       cm.rob_q[i].accepted);
          $fatal(1, "watchdog: cluster %0d core %0d has had no answer for %0d cycles",
                 ClusterIds[k], c, hang_cycles);
        end
      end
  endtask

  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fences across clusters
  // ---------------------------------------------------------------------------
  // With broadcast on, SFENCE.INVAL.IR is answered only once every earlier
  // broadcast fence of its core has been acknowledged by every present
  // cluster. From that answer on, the other cluster's model counts those
  // fences as its own.
  fence_record_t remote_waiting [Clusters][Cores][$];
  tb_instr       remote_instr [Clusters][Cores][$];
  bit            remote_noted [tb_instr];
  bit            broadcast_on;
  int unsigned   remote_records;

  function automatic fence_record_t record_of(tb_instr in);
    fence_record_t f;
    f.accept_version = in.accept_version;
    f.ack_cycle      = cycle;
    f.access         = in.req.access;
    f.virt           = in.req.virt;
    f.rs1_zero       = in.req.rs1_zero;
    f.rs2_zero       = in.req.rs2_zero;
    f.va             = in.req.va;
    f.asid           = in.req.operand;
    f.vmid           = in.csr.hgatp_vmid;
    return f;
  endfunction

  task automatic remote_monitor();
    forever begin
      tick();
      for (int k = 0; k < Clusters; k++)
        foreach (envs[k].cores[c])
          foreach (envs[k].cores[c].rob_q[i]) begin
            tb_instr in = envs[k].cores[c].rob_q[i];
            if (in.kind != KindFence || !in.answered || remote_noted.exists(in)) continue;
            remote_noted[in] = 1;
            if (!broadcast_on) continue;
            if (in.req.access == AccSfenceWInval) continue;
            if (in.req.access == AccSfenceInvalIr) begin
              while (remote_waiting[k][c].size() > 0) begin
                fence_record_t f = remote_waiting[k][c].pop_front();
                tb_instr       origin = remote_instr[k][c].pop_front();
                f.ack_cycle = cycle;
                if (origin.squashed) continue;
                for (int other = 0; other < Clusters; other++)
                  if (other != k) envs[other].fences.push_back(f);
                remote_records++;
              end
            end else begin
              remote_waiting[k][c].push_back(record_of(in));
              remote_instr[k][c].push_back(in);
            end
          end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and APB
  // ---------------------------------------------------------------------------
  task automatic reset_one(int k, int cycles = 8);
    rst_n[k] = 1'b0;
    envs[k].reset_models();
    for (int c = 0; c < Cores; c++) begin
      remote_waiting[k][c].delete();
      remote_instr[k][c].delete();
    end
    tick(cycles);
    rst_n[k] = 1'b1;
    envs[k].note_reset();
  endtask

  task automatic apb_access(int k, bit write, logic [ApbAddrWidth-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    int waits = 0;
    apb_vifs[k].psel    = 1'b1;
    apb_vifs[k].penable = 1'b0;
    apb_vifs[k].pwrite  = write;
    apb_vifs[k].paddr   = addr;
    apb_vifs[k].pwdata  = wdata;
    apb_vifs[k].pstrb   = write ? 4'hf : 4'h0;
    tick();
    apb_vifs[k].penable = 1'b1;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 64) $fatal(1, "APB access to %h got no pready", addr);
    end while (apb_vifs[k].pready !== 1'b1);
    rdata = apb_vifs[k].prdata;
    err   = apb_vifs[k].pslverr;
    #1;
    apb_vifs[k].psel    = 1'b0;
    apb_vifs[k].penable = 1'b0;
    apb_vifs[k].pwrite  = 1'b0;
  endtask

  task automatic apb_write(int k, logic [ApbAddrWidth-1:0] addr, logic [31:0] data);
    logic [31:0] unused;
    logic        err;
    apb_access(k, 1, addr, data, unused, err);
    if (err !== 1'b0) fail($sformatf("cluster %0d: APB write of %h failed", ClusterIds[k], addr));
  endtask

  task automatic apb_read(int k, logic [ApbAddrWidth-1:0] addr, output logic [31:0] data);
    logic err;
    apb_access(k, 0, addr, '0, data, err);
    if (err !== 1'b0) fail($sformatf("cluster %0d: APB read of %h failed", ClusterIds[k], addr));
  endtask

  // Broadcast on, and the mask names every other cluster of the fabric
  task automatic enable_broadcast();
    for (int k = 0; k < Clusters; k++) begin
      apb_write(k, 12'h00c, 32'(fabric.mask_for(ClusterIds[k])));
      fabric.note_mask(ClusterIds[k]);
      apb_write(k, 12'h008, 32'h4);
      envs[k].remote_order = 1;
    end
    broadcast_on = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Traffic helpers
  // ---------------------------------------------------------------------------
  // Cluster 1 runs the address spaces of cluster 0, core by core, over the
  // one memory, so a fence on either cluster names translations of both
  function automatic void build_shared_tables(int pages_4k, int fault_pct);
    envs[0].setup_contexts();
    for (int c = 0; c < Cores; c++)
      envs[0].build_core_tables(c, pages_4k, 4, 2, fault_pct,
                                64'h0000_1000_0000_0000 + 64'(c) * 64'h0000_0100_0000_0000);
    for (int c = 0; c < Cores; c++) begin
      envs[1].cores[c].csr   = envs[0].cores[c].csr;
      envs[1].cores[c].pages = envs[0].cores[c].pages;
      envs[1].roots[c]       = envs[0].roots[c];
      envs[1].asids[c]       = envs[0].asids[c];
    end
  endfunction

  function automatic void remap_page();
    int     c    = $urandom_range(Cores - 1);
    page_t  page = envs[0].cores[c].pages[$urandom_range(23)];
    paddr_t addr;
    if (page.level != 0) return;
    addr = envs[0].mem.pte_addr(envs[0].roots[c], page.va, 0);
    if (addr == '0) return;
    envs[0].mem.write(addr, {10'b0, 44'($urandom_range(32'h00ff_ffff, 32'h0010_0000)), 2'b0,
                             envs[0].random_flags(10)});
  endfunction

  // A fence of the modeled third cluster into both clusters, naming a page
  // or an ASID of one address space after the page is remapped
  function automatic void peer_fence_random();
    int     c     = $urandom_range(Cores - 1);
    page_t  page  = envs[0].cores[c].pages[$urandom_range(23)];
    scope_t scope = '0;
    if (page.level == 0) begin
      paddr_t addr = envs[0].mem.pte_addr(envs[0].roots[c], page.va, 0);
      if (addr != '0)
        envs[0].mem.write(addr, {10'b0, 44'($urandom_range(32'h00ff_ffff, 32'h0010_0000)), 2'b0,
                                 envs[0].random_flags(10)});
    end
    scope.vpn  = vpn_t'(page.va >> 12);
    scope.asid = envs[0].asids[c];
    scope.kind = $urandom_range(1) ? ScopeAddr : ScopeAddrAsid;
    for (int k = 0; k < Clusters; k++) void'(fabric.peer_fence(PeerId, ClusterIds[k], scope));
  endfunction

  // SFENCE.W.INVAL, one or two SINVAL.VMA and SFENCE.INVAL.IR
  function automatic void svinval_sequence(tb_core cm, tb_env env);
    void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceWInval));
    repeat ($urandom_range(2, 1))
      void'(cm.alloc_fence($urandom_range(3) == 0, env.random_page_va(cm.id), $urandom_range(1),
                           env.asid_of(cm.id), AccSinvalVma));
    void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr));
  endfunction

  function automatic bit all_idle();
    for (int k = 0; k < Clusters; k++) if (!envs[k].all_idle()) return 0;
    return 1;
  endfunction

  task automatic drain(int timeout = 30000, int quiet = 100);
    longint start = cycle;
    for (int k = 0; k < Clusters; k++)
      foreach (envs[k].cores[c]) begin
        envs[k].cores[c].random_on = 0;
        foreach (envs[k].cores[c].rob_q[i]) begin
          envs[k].cores[c].rob_q[i].hold  = 0;
          envs[k].cores[c].rob_q[i].defer = 0;
        end
      end
    while (!all_idle()) begin
      if (cycle - start > timeout) $fatal(1, "drain: cores still busy after %0d cycles", timeout);
      tick();
    end
    tick(quiet);
  endtask

  function automatic void random_on(int k, int fence_pct);
    foreach (envs[k].cores[c]) begin
      tb_core cm = envs[k].cores[c];
      cm.random_on       = 1;
      cm.fence_pct       = fence_pct;
      // a request presented behind a SINVAL form may be taken before its answer,
      // which the core model would count as accepted behind a pending fence
      cm.probe_fence_pct = 0;
      cm.interrupt_pct   = 1;
      cm.branch_pct      = 6;
      cm.trap_pct        = 5;
      cm.page_window     = 24;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // DR-10: every core of both clusters fences in the same cycle, in every
  // form, each fence followed by SFENCE.INVAL.IR, which needs the other
  // cluster's acknowledgments. Neither cluster may wait on the other.
  task automatic test_dual_broadcast();
    build_shared_tables(24, 0);
    fork
      reset_one(0);
      reset_one(1);
    join
    tick(4);
    enable_broadcast();
    for (int round = 0; round < 24; round++) begin
      tb_instr orders [$];
      for (int k = 0; k < Clusters; k++)
        for (int c = 0; c < Cores; c++) begin
          tb_core cm = envs[k].cores[c];
          void'(cm.alloc_mem(cm.pages[(round + c) % 16].va, AccLoad));
          case ((round + c + k) % 4)
            0: void'(cm.alloc_fence(0, cm.pages[round % 16].va, 1, 0));
            1: void'(cm.alloc_fence(1, 0, 0, envs[k].asids[c]));
            2: void'(cm.alloc_fence(0, cm.pages[round % 16].va, 1, 0, AccSinvalVma));
            default: void'(cm.alloc_fence(1, 0, 1, 0, AccHfenceGvma));
          endcase
          orders.push_back(cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr));
        end
      foreach (orders[i]) begin
        longint start = cycle;
        while (!orders[i].answered) begin
          if (cycle - start > 3000) $fatal(1, "round %0d: SFENCE.INVAL.IR not answered", round);
          tick();
        end
      end
      drain(30000, 10);
    end
  endtask

  // Random traffic with fences on both clusters at once, page remapping in
  // the shared tables, and cross-cluster checks through the Svinval order
  task automatic test_dual_random(int cycles, bit resets);
    build_shared_tables(40, 10);
    fork
      reset_one(0);
      reset_one(1);
    join
    tick(4);
    enable_broadcast();
    for (int k = 0; k < Clusters; k++) begin
      envs[k].axi.latency_min  = 10;
      envs[k].axi.latency_max  = 80;
      envs[k].axi.ar_ready_pct = 70;
      envs[k].axi.r_gap_pct    = 20;
      random_on(k, 5);
    end
    for (int t = 0; t < cycles; t += 50) begin
      tick(50);
      if ($urandom_range(1) == 0) remap_page();
      if (fabric.present[PeerId] && $urandom_range(2) == 0) peer_fence_random();
      if ($urandom_range(2) == 0) begin
        int k = $urandom_range(Clusters - 1);
        int c = $urandom_range(Cores - 1);
        svinval_sequence(envs[k].cores[c], envs[k]);
      end
      if (resets && t % 2000 == 1000) begin
        int k = $urandom_range(Clusters - 1);
        $display("%0d: reset of cluster %0d with %0d flits in the fabric", cycle, ClusterIds[k],
                 fabric.in_flight());
        reset_one(k, $urandom_range(6, 1));
        tick(3);
        apb_write(k, 12'h00c, 32'(fabric.mask_for(ClusterIds[k])));
        fabric.note_mask(ClusterIds[k]);
        apb_write(k, 12'h008, 32'h4);
        random_on(k, 5);
      end
    end
    drain();
    require(remote_records > 20, $sformatf("only %0d fences crossed the fabric into the other model",
                                           remote_records));
  endtask

  // Both clusters need A (or D) of one clean PTE at once, so the later
  // AtomicCompare finds the other's write and fails
  task automatic test_dual_ad_race();
    int unsigned failures;
    int unsigned sent;
    build_shared_tables(8, 0);
    fork
      reset_one(0);
      reset_one(1);
    join
    tick(4);
    for (int k = 0; k < Clusters; k++) begin
      apb_write(k, 12'h008, 32'h2);
      envs[k].note_ad(1);
      envs[k].axi.atomic_latency_min = 30;
      envs[k].axi.atomic_latency_max = 90;
    end
    for (int round = 0; round < 18; round++) begin
      vaddr_t    va = 64'h0000_3500_0000_0000 + 64'(round) * 64'h3000;
      paddr_t    pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
      paddr_t    addr;
      bit [63:0] old;
      bit [63:0] want;
      tb_instr   ins [Clusters];
      longint    start;
      envs[0].mem.map(envs[0].roots[0], va, pa, 0, PteV | PteR | PteW);
      addr = envs[0].mem.pte_addr(envs[0].roots[0], va, 0);
      old  = envs[0].mem.read_now(addr);
      want = old | 64'(PteA);
      for (int k = 0; k < Clusters; k++) begin
        bit store = round % 3 == 1 || (round % 3 == 2 && k == 1);
        ins[k] = envs[k].cores[0].alloc_mem(va + 64'(k * 8), store ? AccStore : AccLoad);
        if (store) want |= 64'(PteD);
      end
      start = cycle;
      while (!ins[0].answered || !ins[1].answered) begin
        if (cycle - start > 20000) $fatal(1, "round %0d: accesses not answered", round);
        tick();
      end
      for (int k = 0; k < Clusters; k++)
        require(ins[k].rsp.cause == CauseNone,
                $sformatf("round %0d cluster %0d: answered %s", round, ClusterIds[k],
                          ins[k].rsp.cause.name()));
      require(envs[0].mem.read_now(addr) == want,
              $sformatf("round %0d: PTE %h, expected %h", round, envs[0].mem.read_now(addr), want));
      drain(30000, 10);
    end
    for (int k = 0; k < Clusters; k++) begin
      envs[k].ad_check_end();
      failures += envs[k].axi.atomic_fail;
      sent     += envs[k].axi.atomics;
    end
    $display("  AtomicCompares sent %0d, compare failures %0d", sent, failures);
    require(failures > 0, "no AtomicCompare of one cluster met the other's write");
  endtask

  function automatic void require(bit condition, string what);
    if (!condition) fail($sformatf("%s: %s", test_name, what));
  endfunction

  task automatic finish_test();
    for (int k = 0; k < Clusters; k++) begin
      envs[k].print_report($sformatf("%s, cluster %0d", test_name, ClusterIds[k]));
      foreach (envs[k].cores[c])
        if (envs[k].cores[c].outstanding() != 0)
          fail($sformatf("cluster %0d core %0d ends with requests unanswered", ClusterIds[k], c));
    end
    fabric.print_report();
    $display("  fences counted across clusters: %0d", remote_records);
    if (error_count != 0) $fatal(1, "%s: %0d errors", test_name, error_count);
    $display("TEST PASSED");
    $finish;
  endtask

  for (genvar k = 0; k < Clusters; k++) begin : g_assert_hold
    initial begin
      $assertoff(0, g_cluster[k].u_dut);
      repeat (3) @(posedge clk);
      #1 $asserton(0, g_cluster[k].u_dut);
    end
  end

  initial begin
    #1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "dual_broadcast";
    check_port_widths();
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    fabric = new();
    for (int k = 0; k < Clusters; k++) begin
      envs[k] = new(axi_vifs[k]);
      foreach (envs[k].cores[c]) envs[k].cores[c] = new(envs[k], c, core_vifs[k * Cores + c]);
      fabric.add_port(ClusterIds[k], envs[k]);
    end
    // one memory behind both clusters
    envs[1].mem     = envs[0].mem;
    envs[1].axi.mem = envs[0].mem;
    if (test_name == "dual_random_peer") fabric.add_peer(PeerId);
    fork
      cycle_loop();
      remote_monitor();
    join_none
    tick();
    loop_on = 1;
    case (test_name)
      "dual_broadcast":   test_dual_broadcast();
      "dual_random":      test_dual_random(4000, 0);
      "dual_random_peer": test_dual_random(4000, 0);
      "dual_reset":       test_dual_random(6000, 1);
      "dual_ad_race":     test_dual_ad_race();
      default:            $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

`include "tb_two_clusters_cover.svh"

endmodule
