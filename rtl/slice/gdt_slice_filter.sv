// Invalidation leaf of an L2 slice. A scope from the tree is written into
// one of two filter slots and acknowledged at once. Host address scopes ask
// for one probe of their three sets, every other scope keeps the sweep
// running until it has read every set since the slot was written. With both
// slots busy a new scope widens the younger slot and restarts its coverage.
module gdt_slice_filter
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t    Cfg        = ReleaseCfg,
  parameter int unsigned SliceId    = 0,
  parameter int unsigned Slots      = 2,
  parameter int unsigned RowWidth   = 6,
  parameter int unsigned PhaseWidth = 5
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  // tree leaf, whose flits carry a leaf number only upward
  input  logic                                         inv_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  inv_flit_t                                    inv_flit_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                         ack_valid_o,
  input  logic                                         ack_ready_i,
  output inv_flit_t                                    ack_flit_o,
  output epoch_t                                       epoch_o,
  // filter slots
  output logic      [         Slots-1:0]               slot_valid_o,
  output scope_t    [         Slots-1:0]               slot_scope_o,
  output logic      [         Slots-1:0]               slot_valid_next_o,
  output scope_t    [         Slots-1:0]               slot_scope_next_o,
  // address probe of one slot, its scope read from slot_scope_o
  output logic      [         Slots-1:0]               probe_pick_o,
  input  logic                                         probe_issue_i,
  // sweep
  output logic                                         sweep_run_o,
  output logic      [    PhaseWidth-1:0]               phase_o,
  output logic      [Cfg.SliceBanks-1:0][RowWidth-1:0] sweep_row_o,
  input  logic      [Cfg.SliceBanks-1:0]               sweep_read_i
);

  localparam int unsigned Banks = Cfg.SliceBanks;
  localparam int unsigned Depth = Cfg.SliceSets / Cfg.SliceBanks;
  localparam int unsigned CoverWidth = $clog2(Depth + 1);
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned SweepPeriod = 20;
  localparam int unsigned ProbeSpan = 5;

  typedef logic [SlotWidth-1:0] slot_idx_t;
  typedef logic [CoverWidth-1:0] cover_t;

  logic      [Slots-1:0]                 valid_q;
  scope_t    [Slots-1:0]                 scope_q;
  logic      [Slots-1:0]                 swept_q;
  logic      [Slots-1:0]                 settled_q;
  logic      [Slots-1:0]                 probe_issued_q;
  logic      [Slots-1:0][2:0]            probe_timer_q;
  cover_t    [Slots-1:0][Banks-1:0]      cover_q;
  slot_idx_t                             young_q;
  epoch_t                                epoch_q;
  logic                                  ack_q;
  logic      [PhaseWidth-1:0]            phase_q;
  logic      [Banks-1:0][RowWidth-1:0]   row_q;
  logic      [Banks-1:0]                 sweep_cmp_q;
  logic      [Banks-1:0]                 sweep_clear_q;

  logic                                  scope_in;
  logic                                  scope_in_swept;
  logic      [Slots-1:0]                 free_now;
  logic      [Slots-1:0]                 available;
  cover_t    [Slots-1:0][Banks-1:0]      cover_next;
  logic      [Slots-1:0]                 valid_d;
  scope_t    [Slots-1:0]                 scope_d;
  logic      [Slots-1:0]                 probe_pending;
  slot_idx_t                             probe_slot;
  logic                                  fill_any;
  slot_idx_t                             fill_slot;

  // A guest entry may be a piece of a larger VS-stage leaf, and its set is
  // hashed from its own page, so a guest address scope cannot find it by
  // probing the sets of one page and sweeps instead.
  function automatic logic swept(scope_kind_e kind, logic virt);
    return !(kind inside {ScopeAddr, ScopeAddrAsid}) || virt;
  endfunction

  // scope covers guest entries only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic guest_only(scope_t scope);
    return scope.virt || (scope.kind inside {ScopeVmid, ScopeVmidAddr, ScopeGpa});
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // scope covers guest entries of its own VMID only
  function automatic logic one_vmid(scope_t scope);
    return guest_only(scope) && (scope.kind != ScopeAll);
  endfunction

  // smallest of the wide scopes that covers both
  function automatic scope_t widen(scope_t a, scope_t b);
    scope_t merged;
    merged      = '0;
    merged.kind = ScopeAll;
    if (one_vmid(a) && one_vmid(b) && (a.vmid == b.vmid)) begin
      merged.kind = ScopeVmid;
      merged.virt = 1'b1;
      merged.vmid = a.vmid;
    end else if (guest_only(a) && guest_only(b)) begin
      merged.virt = 1'b1;
    end
    return merged;
  endfunction

  assign scope_in       = inv_valid_i && (inv_flit_i.kind == FlitScope);
  assign scope_in_swept = swept(inv_flit_i.scope.kind, inv_flit_i.scope.virt);

  // Coverage and completion. A clear counts for a slot only when its compare
  // saw the slot's scope, so counting starts two cycles after the scope is
  // written.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      free_now[s] = 1'b0;
      for (int b = 0; b < Banks; b++) begin
        cover_next[s][b] = cover_q[s][b];
        if (sweep_clear_q[b] && settled_q[s] && cover_q[s][b] != cover_t'(Depth)) begin
          cover_next[s][b] = cover_q[s][b] + 1'b1;
        end
      end
      if (valid_q[s] && swept_q[s]) begin
        free_now[s] = 1'b1;
        for (int b = 0; b < Banks; b++) begin
          if (cover_next[s][b] != cover_t'(Depth)) free_now[s] = 1'b0;
        end
      end
      if (valid_q[s] && !swept_q[s] && probe_issued_q[s] && probe_timer_q[s] == 3'd1) begin
        free_now[s] = 1'b1;
      end
    end
  end

  assign available = ~valid_q | free_now;

  // slot for a new scope
  always_comb begin
    fill_any  = 1'b0;
    fill_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (available[s]) begin
        fill_any  = 1'b1;
        fill_slot = slot_idx_t'(s);
      end
    end
  end

  // Older slot first. A probe waits a cycle after its scope is written, so
  // the slice can hash the scope's sets into flops first.
  always_comb begin
    probe_pending = valid_q & ~swept_q & ~probe_issued_q & settled_q;
    probe_slot    = young_q;
    for (int s = 0; s < Slots; s++) begin
      if (probe_pending[s] && slot_idx_t'(s) != young_q) probe_slot = slot_idx_t'(s);
    end
  end

  assign probe_pick_o = (|probe_pending) ? (Slots'(1) << probe_slot) : '0;

  // slot contents of the next cycle
  always_comb begin
    valid_d = valid_q & ~free_now;
    scope_d = scope_q;
    if (scope_in && fill_any) begin
      valid_d[fill_slot] = 1'b1;
      scope_d[fill_slot] = inv_flit_i.scope;
    end else if (scope_in) begin
      scope_d[young_q] = widen(scope_q[young_q], inv_flit_i.scope);
    end
  end

  // slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      scope_q        <= '0;
      swept_q        <= '0;
      settled_q      <= '0;
      probe_issued_q <= '0;
      probe_timer_q  <= '0;
      cover_q        <= '0;
      young_q        <= '0;
    end else begin
      valid_q   <= valid_d;
      scope_q   <= scope_d;
      cover_q   <= cover_next;
      settled_q <= valid_q;
      for (int s = 0; s < Slots; s++) begin
        if (probe_timer_q[s] != '0) probe_timer_q[s] <= probe_timer_q[s] - 1'b1;
      end

      if (probe_issue_i) begin
        probe_issued_q[probe_slot] <= 1'b1;
        probe_timer_q[probe_slot]  <= 3'(ProbeSpan);
      end

      if (scope_in && fill_any) begin
        swept_q[fill_slot]        <= scope_in_swept;
        probe_issued_q[fill_slot] <= 1'b0;
        probe_timer_q[fill_slot]  <= '0;
        cover_q[fill_slot]        <= '0;
        settled_q[fill_slot]      <= 1'b0;
        young_q                   <= fill_slot;
      end else if (scope_in) begin
        swept_q[young_q]        <= 1'b1;
        probe_issued_q[young_q] <= 1'b0;
        probe_timer_q[young_q]  <= '0;
        cover_q[young_q]        <= '0;
        settled_q[young_q]      <= 1'b0;
      end
    end
  end

  // epoch and acknowledgment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      ack_q   <= 1'b0;
    end else begin
      if (scope_in) epoch_q <= inv_flit_i.epoch;
      if (scope_in && inv_flit_i.last) begin
        ack_q <= 1'b1;
      end else if (ack_ready_i) begin
        ack_q <= 1'b0;
      end
    end
  end

  always_comb begin
    ack_flit_o       = '0;
    ack_flit_o.kind  = FlitAck;
    ack_flit_o.leaf  = leaf_id_t'(leaf_slice(Cfg, SliceId));
    ack_flit_o.epoch = epoch_q;
  end

  assign ack_valid_o = ack_q;
  assign epoch_o     = epoch_q;

  // Sweep phase and row pointers. The phase runs freely, so a sweep that
  // stops and starts again does not move the lookup windows.
  assign sweep_run_o = |(valid_q & swept_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= '0;
      row_q       <= '0;
      sweep_cmp_q   <= '0;
      sweep_clear_q <= '0;
    end else begin
      sweep_cmp_q   <= sweep_read_i;
      sweep_clear_q <= sweep_cmp_q;
      if (phase_q == PhaseWidth'(SweepPeriod - 1)) begin
        phase_q <= '0;
      end else begin
        phase_q <= phase_q + 1'b1;
      end
      for (int b = 0; b < Banks; b++) begin
        if (sweep_read_i[b] && Depth > 1) row_q[b] <= row_q[b] + 1'b1;
      end
    end
  end

  assign slot_valid_o      = valid_q;
  assign slot_scope_o      = scope_q;
  assign slot_valid_next_o = valid_d;
  assign slot_scope_next_o = scope_d;
  assign phase_o      = phase_q;
  assign sweep_row_o  = row_q;

`ifndef SYNTHESIS
  a_ack_taken_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scope_in && inv_flit_i.last |-> !ack_q || ack_ready_i);
  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o);
  a_probe_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_issue_i |-> probe_pick_o != '0);
  a_sweep_with_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |sweep_read_i |-> sweep_run_o);
  a_widen_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scope_in && !fill_any |-> valid_q[young_q]);
  a_probe_narrow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_pick_o != '0 |-> valid_q[probe_slot] && !swept_q[probe_slot]);

  // slot invariants
  for (genvar s = 0; s < Slots; s++) begin : g_slot_check
    a_empty_slot_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q[s] |-> probe_timer_q[s] == '0);
    a_swept_slot_no_probe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[s] && swept_q[s] |-> !probe_issued_q[s]);
    a_probe_timer_runs :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[s] && !swept_q[s] && probe_issued_q[s] |-> probe_timer_q[s] != '0);
  end
`endif

endmodule
