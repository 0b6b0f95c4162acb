// Register block testbench: APB driver, register model and event traffic
`timescale 1ns / 1ps

module tb_apb_regs;
  import gdt_pkg::*;

  parameter int unsigned CfgSel = 0;  // 0 release, 1 formal
  localparam gdt_cfg_t Cfg = (CfgSel == 0) ? ReleaseCfg : FormalCfg;

  localparam int unsigned NumEvents = 6;
  localparam int unsigned NumOutputs = 3;
  localparam int unsigned NumWords = 1 << (ApbAddrWidth - 2);
  localparam int unsigned Watchdog = 200000;
  localparam logic [31:0] IdValue = 32'h4754_0101;
  localparam logic [ClusterIdWidth-1:0] ClusterId = 4'd11;

  // Register offsets from the register map
  localparam int unsigned OffId = 'h000;
  localparam int unsigned OffConfig = 'h004;
  localparam int unsigned OffCtrl = 'h008;
  localparam int unsigned OffClusterMask = 'h00c;
  localparam int unsigned OffErrStatus = 'h010;
  localparam int unsigned OffFenceCount = 'h014;
  localparam int unsigned OffFabricStatus = 'h018;
  localparam int unsigned OffLoad = 'h040;
  localparam int unsigned OffEvent = 'h100;
  localparam int unsigned EventStride = 'h20;

  logic                              clk = 1'b0;
  logic                              rst_n;

  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic         [  ApbAddrWidth-1:0] paddr;
  logic         [  ApbDataWidth-1:0] pwdata;
  logic         [ApbDataWidth/8-1:0] pstrb;
  logic         [               2:0] pprot;
  logic                              pready;
  logic         [  ApbDataWidth-1:0] prdata;
  logic                              pslverr;
  ctrl_t                             ctrl;
  core_events_t [  Cfg.NumCores-1:0] core_events;
  logic                              fence_event;
  logic                              err_unexpected_id;
  logic                              err_response;
  logic                              err_malformed;
  logic [NumClusters-1:0]            fabric_synced;
  logic [TagWidth:0]                 fabric_outstanding;

  // The block runs on the port reset that the shootdown unit builds from rst_n
  logic port_rst_n;

  gdt_rst_port u_port_rst (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(port_rst_n)
  );

  gdt_apb_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (port_rst_n),
      .cluster_id_i           (ClusterId),
      .psel_i                 (psel),
      .penable_i              (penable),
      .pwrite_i               (pwrite),
      .paddr_i                (paddr),
      .pwdata_i               (pwdata),
      .pstrb_i                (pstrb),
      .pprot_i                (pprot),
      .pready_o               (pready),
      .prdata_o               (prdata),
      .pslverr_o              (pslverr),
      .ctrl_o                 (ctrl),
      .core_events_i          (core_events),
      .fence_event_i          (fence_event),
      .err_axi_unexpected_id_i(err_unexpected_id),
      .err_axi_response_i     (err_response),
      .err_fabric_malformed_i (err_malformed),
      .fabric_synced_i        (fabric_synced),
      .fabric_outstanding_i   (fabric_outstanding)
  );

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  logic               m_shared_ids;
  logic               m_ad_hardware;
  logic               m_broadcast;
  logic        [15:0] m_cluster_mask;
  logic        [ 2:0] m_err;
  logic        [31:0] m_fence_count;
  logic        [31:0] m_events          [   Cfg.NumCores][ NumEvents];
  int unsigned        m_load            [Cfg.NumSwitches][NumOutputs];
  logic        [31:0] m_snapshot;
  bit                 m_snapshot_mapped;

  function automatic int unsigned table_load(int unsigned s, int unsigned o);
    case (o)
      0:       return Cfg.Tree.load_parent_out[s];
      1:       return Cfg.Tree.load_left_out[s];
      default: return Cfg.Tree.load_right_out[s];
    endcase
  endfunction

  function automatic int unsigned load_limit(int unsigned s, int unsigned o);
    int unsigned limit;
    limit = 2 * table_load(s, o);
    if (limit > 15) limit = 15;
    if (limit < 1) limit = 1;
    return limit;
  endfunction

  function automatic int unsigned clamp(int unsigned value, int unsigned s, int unsigned o);
    if (value == 0) return 1;
    if (value > load_limit(s, o)) return load_limit(s, o);
    return value;
  endfunction

  function automatic void model_reset();
    m_shared_ids   = 1'b0;
    m_ad_hardware  = 1'b0;
    m_broadcast    = 1'b0;
    m_cluster_mask = '0;
    m_err          = '0;
    m_fence_count  = '0;
    for (int c = 0; c < Cfg.NumCores; c++) begin
      for (int e = 0; e < NumEvents; e++) m_events[c][e] = '0;
    end
    for (int s = 0; s < Cfg.NumSwitches; s++) begin
      for (int o = 0; o < NumOutputs; o++) m_load[s][o] = table_load(s, o);
    end
  endfunction

  function automatic bit spec_mapped(int unsigned offset);
    int unsigned word;
    word = offset & ~32'h3;
    if (word <= OffFabricStatus) return 1'b1;
    if (word >= OffLoad && word < OffLoad + 4 * Cfg.NumSwitches) return 1'b1;
    if (word >= OffEvent && word < OffEvent + EventStride * Cfg.NumCores &&
        (word - OffEvent) % EventStride < 4 * NumEvents)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] model_read(int unsigned offset);
    int unsigned word;
    logic [31:0] value;
    word  = offset & ~32'h3;
    value = '0;
    if (word == OffId) value = IdValue;
    else if (word == OffConfig)
      value = {12'b0, 4'(Cfg.NumSwitches), 4'(Cfg.NumSlices), 4'(Cfg.NumCores), 4'b0, ClusterId};
    else if (word == OffCtrl) value = {29'b0, m_broadcast, m_ad_hardware, m_shared_ids};
    else if (word == OffClusterMask) value = {16'b0, m_cluster_mask};
    else if (word == OffErrStatus) value = {29'b0, m_err};
    else if (word == OffFenceCount) value = m_fence_count;
    else if (word == OffFabricStatus) value = {11'b0, fabric_outstanding, fabric_synced};
    else if (word >= OffLoad && word < OffLoad + 4 * Cfg.NumSwitches) begin
      for (int o = 0; o < NumOutputs; o++) value[o*8+:8] = 8'(m_load[(word-OffLoad)/4][o]);
    end else if (spec_mapped(word)) begin
      value = m_events[(word-OffEvent)/EventStride][((word-OffEvent)%EventStride)/4];
    end
    return value;
  endfunction

  // Model update at every clock edge, after the read snapshot of a setup phase.
  // The model clears at every edge in reset, so a write that completes after
  // the reset fell has no effect.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      logic              clear;
      int unsigned       word;
      int unsigned       amount [NumEvents];

      if (psel && !penable) begin
        m_snapshot        = model_read(paddr);
        m_snapshot_mapped = spec_mapped(paddr);
      end

      clear = 1'b0;
      word  = paddr & ~32'h3;
      if (psel && penable && pwrite) begin
        if (word == OffCtrl) begin
          if (pstrb[0]) {m_broadcast, m_ad_hardware, m_shared_ids} = pwdata[2:0];
          clear = pstrb[1] && pwdata[8];
        end else if (word == OffClusterMask) begin
          if (pstrb[0]) m_cluster_mask[7:0] = pwdata[7:0];
          if (pstrb[1]) m_cluster_mask[15:8] = pwdata[15:8];
        end else if (word == OffErrStatus) begin
          if (pstrb[0]) m_err = m_err & ~pwdata[2:0];
        end else if (word >= OffLoad && word < OffLoad + 4 * Cfg.NumSwitches) begin
          for (int o = 0; o < NumOutputs; o++) begin
            if (pstrb[o]) begin
              m_load[(word-OffLoad)/4][o] = clamp(pwdata[o*8+:8], (word - OffLoad) / 4, o);
            end
          end
        end
      end
      m_err = m_err | {err_malformed, err_response, err_unexpected_id};

      if (clear) begin
        m_fence_count = '0;
        for (int c = 0; c < Cfg.NumCores; c++) begin
          for (int e = 0; e < NumEvents; e++) m_events[c][e] = '0;
        end
      end else begin
        if (fence_event) m_fence_count++;
        for (int c = 0; c < Cfg.NumCores; c++) begin
          amount = '{
            core_events[c].l1_hit,
            core_events[c].shadow_hit,
            core_events[c].l2_hit,
            core_events[c].bank_conflicts,
            core_events[c].walk,
            core_events[c].fence
          };
          for (int e = 0; e < NumEvents; e++) m_events[c][e] += amount[e];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks on the control outputs, every cycle
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned cycles;
  int unsigned transfers;

  // Port in reset. After a fall of the reset, pready is low from the second
  // rising edge, or the third for a fall too close to the first. At power-up
  // it is low from the second edge.
  int unsigned reset_edges;
  bit          released;

  always @(negedge rst_n) reset_edges = 0;
  always @(posedge rst_n) released = 1'b1;
  always @(posedge clk) if (!rst_n) reset_edges++;

  function automatic bit port_in_reset();
    return !rst_n && reset_edges >= (released ? 3 : 2);
  endfunction

  function automatic void check_control();
    if (ctrl.shared_ids !== m_shared_ids || ctrl.ad_hardware !== m_ad_hardware ||
        ctrl.broadcast !== m_broadcast || ctrl.cluster_mask !== m_cluster_mask) begin
      $error("control bits %b%b%b mask %h, model %b%b%b mask %h", ctrl.shared_ids,
             ctrl.ad_hardware, ctrl.broadcast, ctrl.cluster_mask, m_shared_ids, m_ad_hardware,
             m_broadcast, m_cluster_mask);
      errors++;
    end
    for (int s = 0; s < MaxSwitches; s++) begin
      for (int o = 0; o < NumOutputs; o++) begin
        int unsigned expected;
        expected = (s < Cfg.NumSwitches) ? m_load[s][o] : table_load(s, o);
        if (ctrl.count_load[s][o] !== CountWidth'(expected)) begin
          $error("count_load[%0d][%0d] %0d, model %0d", s, o, ctrl.count_load[s][o], expected);
          errors++;
        end
      end
    end
  endfunction

  // The block can still take a write or count events from the fall of the
  // reset until its port reset acts, and the reset then clears them. Its
  // control outputs are compared with the model only outside that window.
  always @(negedge clk) begin
    cycles++;
    if (cycles > Watchdog) $fatal(1, "watchdog: %0d cycles", cycles);
    if (port_in_reset() && pready !== 1'b0) begin
      $error("pready high %0d edges after the reset fell", reset_edges);
      errors++;
    end
    if (rst_n || port_in_reset()) check_control();
  end

  // ---------------------------------------------------------------------------
  // APB driver. Signals change at the falling edge, outputs are sampled just
  // after it in the access phase.
  // ---------------------------------------------------------------------------
  task automatic apb_transfer(input bit write, input int unsigned offset, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                              output bit aborted);
    aborted = 1'b0;
    @(negedge clk);
    if (!rst_n) begin
      aborted = 1'b1;
      return;
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = ApbAddrWidth'(offset);
    pwdata  = wdata;
    pstrb   = write ? strb : '0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #1;
    rdata  = prdata;
    slverr = pslverr;
    if (!rst_n) begin
      aborted = 1'b1;
    end else if (pready !== 1'b1) begin
      $error("wait state in the access phase to %h", offset);
      errors++;
    end
    @(posedge clk);
    #1;
    if (!rst_n) aborted = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
  endtask

  task automatic check_read(int unsigned offset);
    logic [31:0] rdata;
    bit          slverr;
    bit          aborted;
    apb_transfer(1'b0, offset, '0, '0, rdata, slverr, aborted);
    if (aborted) return;
    if (slverr !== !m_snapshot_mapped) begin
      $error("read %h: pslverr %b, expected %b", offset, slverr, !m_snapshot_mapped);
      errors++;
    end else if (m_snapshot_mapped && rdata !== m_snapshot) begin
      $error("read %h: %h, expected %h", offset, rdata, m_snapshot);
      errors++;
    end
  endtask

  task automatic do_write(int unsigned offset, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] rdata;
    bit          slverr;
    bit          aborted;
    apb_transfer(1'b1, offset, wdata, strb, rdata, slverr, aborted);
    if (aborted) return;
    if (slverr !== !spec_mapped(offset)) begin
      $error("write %h: pslverr %b, expected %b", offset, slverr, !spec_mapped(offset));
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Event traffic
  // ---------------------------------------------------------------------------
  int unsigned event_percent;
  int unsigned error_percent;
  int          conflict_force = -1;   // bank conflicts of every core in every cycle

  always @(negedge clk) begin
    for (int c = 0; c < Cfg.NumCores; c++) begin
      core_events[c].l1_hit        <= ($urandom_range(99) < event_percent);
      core_events[c].shadow_hit    <= ($urandom_range(99) < event_percent);
      core_events[c].l2_hit        <= ($urandom_range(99) < event_percent);
      core_events[c].bank_conflicts <= ($urandom_range(99) < event_percent) ?
                                       ConflictCountWidth'($urandom_range(1, 12)) : '0;
      if (conflict_force >= 0) core_events[c].bank_conflicts <= ConflictCountWidth'(conflict_force);
      core_events[c].walk          <= ($urandom_range(99) < event_percent);
      core_events[c].fence         <= ($urandom_range(99) < event_percent);
    end
    fence_event       <= ($urandom_range(99) < event_percent);
    err_unexpected_id <= ($urandom_range(999) < error_percent);
    err_response      <= ($urandom_range(999) < error_percent);
    err_malformed     <= ($urandom_range(999) < error_percent);
    if ($urandom_range(99) < 10) begin
      fabric_synced      <= NumClusters'($urandom);
      fabric_outstanding <= (TagWidth+1)'($urandom_range(0, 8));
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  function automatic int unsigned random_offset();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick < 3) return 4 * $urandom_range(5);
    if (pick < 5) return OffLoad + 4 * $urandom_range(Cfg.NumSwitches - 1);
    if (pick < 8)
      return OffEvent + EventStride * $urandom_range(Cfg.NumCores - 1) + 4 * $urandom_range(7);
    return 4 * $urandom_range(NumWords - 1);
  endfunction

  function automatic logic [31:0] random_data(int unsigned offset);
    logic [31:0] data;
    data = $urandom;
    // keep counter clears rare
    if ((offset & ~32'h3) == OffCtrl && $urandom_range(15) != 0) data[8] = 1'b0;
    // small load values hit the clamp edges more often
    if (offset >= OffLoad && offset < OffLoad + 4 * MaxSwitches && $urandom_range(1))
      for (int o = 0; o < NumOutputs; o++) data[o*8+:8] = 8'($urandom_range(6));
    return data;
  endfunction

  task automatic random_traffic(int unsigned count);
    for (int i = 0; i < count; i++) begin
      int unsigned offset;
      offset = random_offset();
      if ($urandom_range(1)) check_read(offset);
      else do_write(offset, random_data(offset), 4'($urandom));
      repeat ($urandom_range(2)) @(negedge clk);
    end
  endtask

  // Every word: reset value and PSLVERR
  task automatic check_all_words();
    for (int w = 0; w < NumWords; w++) check_read(4 * w);
  endtask

  task automatic directed();
    logic [31:0] rdata;

    event_percent = 0;
    error_percent = 0;
    check_all_words();

    // access types: write ones everywhere, then zeros, reading back each
    for (int w = 0; w < NumWords; w++) begin
      do_write(4 * w, '1, '1);
      check_read(4 * w);
    end
    for (int w = 0; w < NumWords; w++) begin
      do_write(4 * w, '0, '1);
      check_read(4 * w);
    end

    // byte strobes on the cluster mask and the loads
    for (int b = 0; b < 16; b++) begin
      do_write(OffClusterMask, $urandom, 4'(b));
      check_read(OffClusterMask);
    end

    // clamping of every output, every byte value
    for (int s = 0; s < Cfg.NumSwitches; s++) begin
      for (int v = 0; v < 256; v++) begin
        do_write(OffLoad + 4 * s, {8'(v), 8'(v), 8'(v), 8'(v)}, 4'hf);
        check_read(OffLoad + 4 * s);
      end
    end

    // sticky errors: set, clear one bit while another is set in that cycle
    error_percent = 500;
    repeat (20) @(negedge clk);
    error_percent = 0;
    @(negedge clk);
    check_read(OffErrStatus);
    do_write(OffErrStatus, 32'h2, 4'h1);
    check_read(OffErrStatus);
    error_percent = 1000;
    do_write(OffErrStatus, 32'h7, 4'h1);
    error_percent = 0;
    check_read(OffErrStatus);
    do_write(OffErrStatus, 32'h7, 4'h1);
    check_read(OffErrStatus);

    // counters, then a clear with events in the same cycle
    event_percent = 50;
    repeat (100) @(negedge clk);
    for (int c = 0; c < Cfg.NumCores; c++) begin
      for (int e = 0; e < 8; e++) check_read(OffEvent + EventStride * c + 4 * e);
    end
    check_read(OffFenceCount);
    do_write(OffCtrl, 32'h100, 4'h2);
    for (int c = 0; c < Cfg.NumCores; c++) begin
      for (int e = 0; e < NumEvents; e++) check_read(OffEvent + EventStride * c + 4 * e);
    end
    check_read(OffFenceCount);

    // wrap: preload a counter in both the block and the model
    event_percent = 100;
    @(negedge clk);
    dut.g_core[0].g_event[0].count_q = 32'hffff_fffa;
    dut.g_core[0].g_event[0].amount_q = '0;
    m_events[0][0] = 32'hffff_fffa;
    @(negedge clk);
    dut.g_core[0].g_event[0].count_q = 32'hffff_fffd;
    dut.g_core[0].g_event[0].amount_q = '0;
    m_events[0][0] = 32'hffff_fffd;
    repeat (5) @(negedge clk);
    check_read(OffEvent);
    rdata = m_snapshot;
    if (rdata >= 32'hffff_fff0) begin
      $error("counter did not wrap: %h", rdata);
      errors++;
    end
    event_percent = 0;

    // Bank conflicts add their count per cycle: 3 cycles of 5, one of 12 and
    // one of 1 give 28, which the specification's counter map states
    // independently of the model.
    @(negedge clk);
    do_write(OffCtrl, 32'h100, 4'h2);
    repeat (2) @(negedge clk);
    for (int v = 0; v < 5; v++) begin
      conflict_force = (v < 3) ? 5 : (v == 3) ? 12 : 1;
      @(negedge clk);
    end
    conflict_force = -1;
    @(negedge clk);
    @(negedge clk);
    for (int c = 0; c < Cfg.NumCores; c++) begin
      check_read(OffEvent + EventStride * c + 4 * 3);
      if (m_snapshot !== 32'd28) begin
        $error("core %0d: %0d bank conflicts counted, expected 28", c, m_snapshot);
        errors++;
      end
    end
  endtask

  // Reset in mid-traffic at a random point of a transfer, then an access in
  // the first cycle after the reset ends
  task automatic reset_cycles(int unsigned count);
    for (int i = 0; i < count; i++) begin
      fork
        random_traffic(40);
        begin
          // clear of both clock edges, so the reset never races a write
          @(negedge clk);
          #($urandom_range(200, 1) * 10ns + ($urandom_range(1) ? 3ns : 7ns));
          rst_n = 1'b0;
        end
      join_any
      wait (!rst_n);
      repeat (3) @(posedge clk);
      repeat ($urandom_range(4, 1)) @(negedge clk);
      if (pready !== 1'b0) begin
        $error("pready high in reset");
        errors++;
      end
      wait fork;
      psel    = 1'b0;
      penable = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      // first access: setup phase in the first cycle after the release
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = ApbAddrWidth'(OffLoad);
      @(negedge clk);
      penable = 1'b1;
      #1;
      if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== model_read(OffLoad)) begin
        $error("first access after reset: ready %b err %b data %h, expected %h", pready, pslverr,
               prdata, model_read(OffLoad));
        errors++;
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      check_all_words();
    end
  endtask

  // Reset falling between the edges of an access phase. The outputs must hold
  // until the next rising edge, where the transfer completes (a read with the
  // value from before the reset, a write without effect), and pready must be
  // low from the third edge until the reset ends.
  task automatic reset_in_access(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned offset;
      bit          write;
      logic [31:0] wdata;
      logic [31:0] expected;
      bit          expected_err;
      logic [31:0] held_data;
      logic        held_ready;
      logic        held_err;
      realtime     edge_time;
      realtime     fall_time;

      // registers away from their reset values
      do_write(OffCtrl, 32'h7, 4'h1);
      do_write(OffClusterMask, 32'($urandom_range(16'hffff, 1)), 4'h3);
      do_write(OffLoad + 4 * $urandom_range(Cfg.NumSwitches - 1), 32'h0001_0101, 4'h7);
      repeat ($urandom_range(20, 2)) @(negedge clk);

      case (round % 4)
        0: offset = (round % 8 == 0) ? OffCtrl : OffClusterMask;
        1: offset = OffEvent + EventStride * $urandom_range(Cfg.NumCores - 1);
        2: offset = 4 * NumWords - 4;
        default: offset = OffClusterMask;
      endcase
      write = (round % 4 == 3);
      wdata = 32'h0000_ffff;

      // setup phase, then the access phase from the next falling edge
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = ApbAddrWidth'(offset);
      pwdata  = wdata;
      pstrb   = write ? 4'hf : 4'h0;
      @(negedge clk);
      penable      = 1'b1;
      expected     = m_snapshot;
      expected_err = !spec_mapped(offset);
      edge_time    = $realtime + 5ns;
      #(0.5ns + 0.5ns * (round % 9));
      held_ready = pready;
      held_data  = prdata;
      held_err   = pslverr;
      fall_time  = $realtime;
      rst_n      = 1'b0;

      // nothing changes before the edge
      fork
        @(posedge clk);
        forever begin
          #0.25ns;
          if ($realtime < edge_time &&
              (pready !== held_ready || prdata !== held_data || pslverr !== held_err)) begin
            $error("round %0d: outputs changed %0.2f ns after the reset fell, before the edge",
                   round, ($realtime - fall_time) / 1ns);
            errors++;
            held_ready = pready;
            held_data  = prdata;
            held_err   = pslverr;
          end
        end
      join_any
      disable fork;

      // the transfer completes at that edge
      if (held_ready !== 1'b1) begin
        $error("round %0d: no pready at the edge after the reset fell", round);
        errors++;
      end else if (held_err !== expected_err) begin
        $error("round %0d: pslverr %b at the edge after the reset fell, expected %b", round,
               held_err, expected_err);
        errors++;
      end else if (!write && !expected_err && held_data !== expected) begin
        $error("round %0d: read %h at the edge after the reset fell returned %h, expected %h",
               round, offset, held_data, expected);
        errors++;
      end
      transfers++;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;

      // low from the third edge until the reset ends
      repeat (2) @(posedge clk);
      repeat ($urandom_range(5, 1) * 10) begin
        #1ns;
        if (pready !== 1'b0) begin
          $error("round %0d: pready high from the third edge in reset", round);
          errors++;
          break;
        end
      end
      @(negedge clk);
      rst_n = 1'b1;

      // the write had no effect and the map is back at its reset values
      check_all_words();
    end
  endtask

  // The reset falls `delay` from now, and a transfer is set up at the next
  // falling clock edge
  task automatic fall_in_setup(realtime delay, int unsigned offset, bit write, logic [31:0] wdata);
    fork
      begin
        #(delay);
        rst_n = 1'b0;
      end
      begin
        @(negedge clk);
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = write;
        paddr   = ApbAddrWidth'(offset);
        pwdata  = wdata;
        pstrb   = write ? 4'hf : 4'h0;
      end
    join
  endtask

  // Reset falling in mid-cycle while a transfer is set up. pready must stay
  // high through the first edge after the fall, so the transfer completes at
  // the second (a read with the value from before the reset), and be low from
  // that edge on.
  localparam realtime MidCycle[6] = '{2ns, 3ns, 4ns, 6ns, 7ns, 8ns};

  task automatic reset_edge(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned offset;
      bit          write;
      logic [31:0] expected;
      realtime     fall_delay;

      // registers away from their reset values
      do_write(OffClusterMask, 32'($urandom_range(16'hffff, 1)), 4'h3);
      do_write(OffLoad + 4 * $urandom_range(Cfg.NumSwitches - 1), 32'h0001_0101, 4'h7);

      offset     = (round % 3 == 2) ? OffLoad + 4 * $urandom_range(Cfg.NumSwitches - 1) :
                                      OffClusterMask;
      write      = (round % 2 == 1);
      fall_delay = MidCycle[round%6];

      @(posedge clk);
      expected = model_read(offset);
      fall_in_setup(fall_delay, offset, write, ~expected);

      // first edge after the fall takes the setup phase
      @(posedge clk);
      #1ns;
      if (pready !== 1'b1) begin
        $error("round %0d: pready low after the first edge after the reset fell %0.1f ns %s",
               round, fall_delay / 1ns, "into the cycle");
        errors++;
      end
      @(negedge clk);
      penable = 1'b1;
      #1ns;
      if (pready !== 1'b1 || pslverr !== 1'b0 || (!write && prdata !== expected)) begin
        $error({"round %0d: access phase before the second edge after the reset fell: ",
                "ready %b err %b data %h, expected ready 1 err 0 data %h"}, round, pready, pslverr,
               prdata, expected);
        errors++;
      end
      transfers++;

      // the transfer completes at the second edge, and pready goes low there
      @(posedge clk);
      #1ns;
      if (pready !== 1'b0) begin
        $error("round %0d: pready high after the second edge after the reset fell", round);
        errors++;
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;

      // a write had no effect
      check_read(offset);
    end
  endtask

  // Reset released just after an edge and asserted again within the next
  // cycle, at positions across it. A read set up in that cycle is the first
  // access after the start and completes at the next edge with the reset
  // value. pready is low from the second edge after the fall, or the third
  // for a fall in the last nanosecond before the first.
  localparam realtime AfterStart[8] = '{0.2ns, 1ns, 2.5ns, 4ns, 6ns, 7.5ns, 9ns, 9.9ns};

  task automatic reset_after_start(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned offset;
      logic [31:0] expected;
      realtime     fall_delay;
      bit          late;

      offset     = (round % 2 == 1) ? OffId : OffLoad + 4 * $urandom_range(Cfg.NumSwitches - 1);
      fall_delay = AfterStart[round%8];
      late       = fall_delay > 9ns;

      // three edges in reset, so the port reset has acted
      @(negedge clk);
      #1ns;
      rst_n = 1'b0;
      repeat (3) @(posedge clk);

      // The unit's reset is the cluster's synchronized reset, so it rises
      // just after an edge.
      @(posedge clk);
      #0.1ns;
      rst_n    = 1'b1;
      expected = model_read(offset);
      fall_in_setup(fall_delay - 0.1ns, offset, 1'b0, '0);

      // first edge after the fall takes the setup phase
      @(posedge clk);
      #1ns;
      if (pready !== 1'b1) begin
        $error("round %0d: pready low after the first edge after a fall %0.1f ns after the start",
               round, fall_delay / 1ns);
        errors++;
      end
      @(negedge clk);
      penable = 1'b1;
      #1ns;
      if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== expected) begin
        $error({"round %0d: first access after the start, reset fell %0.1f ns after it: ",
                "ready %b err %b data %h, expected ready 1 err 0 data %h"}, round, fall_delay / 1ns,
               pready, pslverr, prdata, expected);
        errors++;
      end
      transfers++;

      // the read completes at the second edge
      @(posedge clk);
      #1ns;
      if (!late && pready !== 1'b0) begin
        $error("round %0d: pready high after the second edge after the reset fell", round);
        errors++;
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      @(posedge clk);
      #1ns;
      if (pready !== 1'b0) begin
        $error("round %0d: pready high after the third edge after the reset fell", round);
        errors++;
      end
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      check_read(offset);
    end
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "directed";

    psel               = 1'b0;
    penable            = 1'b0;
    pwrite             = 1'b0;
    fabric_synced      = '0;
    fabric_outstanding = '0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    event_percent = 0;
    error_percent = 0;
    errors        = 0;
    cycles        = 0;
    transfers     = 0;
    reset_edges   = 0;
    released      = 1'b0;

    rst_n         = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "directed": directed();
      "random": begin
        event_percent = 30;
        error_percent = 20;
        random_traffic(4000);
        check_all_words();
      end
      "reset": begin
        event_percent = 30;
        error_percent = 20;
        reset_cycles(20);
      end
      "reset_access": begin
        event_percent = 30;
        reset_in_access(36);
      end
      "reset_edge": reset_edge(12);
      "reset_after_start": reset_after_start(16);
      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("%0d transfers in %0d cycles, %0d errors", transfers, cycles, errors);
    if (transfers == 0) $fatal(1, "no transfer ran");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
