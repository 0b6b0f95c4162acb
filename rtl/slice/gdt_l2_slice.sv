// L2 TLB slice: 1,024 entries of four ways in banked one-port RAM, with a
// six-stage lookup pipeline, fills and touches from promotion, and the
// invalidation leaf. Bank cycles are booked ahead in gdt_slice_book, the
// lookup stages after admission sit in gdt_slice_probe, and this level holds
// the banks, the address-probe and sweep clears, and the valid and PLRU
// bits. Those bits are flops, so invalidation only reads the banks.
module gdt_l2_slice
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t    Cfg     = ReleaseCfg,
  parameter int unsigned SliceId = 0
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  ctrl_t                         ctrl_i,
  // lookups: present/admit at P1, fair among cores; answer at P6, exactly
  // 5 cycles after the admit cycle, one per cycle
  input  logic       [Cfg.NumCores-1:0] lk_valid_i,
  output logic       [Cfg.NumCores-1:0] lk_ready_o,
  input  slice_req_t [Cfg.NumCores-1:0] lk_req_i,
  output logic                          rsp_valid_o,
  output slice_rsp_t                    rsp_o,
  // promotions: valid/ready per core
  input  logic       [Cfg.NumCores-1:0] prm_valid_i,
  output logic       [Cfg.NumCores-1:0] prm_ready_o,
  input  promo_t     [Cfg.NumCores-1:0] prm_i,
  // tree leaf
  input  logic                          inv_valid_i,
  input  inv_flit_t                     inv_flit_i,
  output logic                          ack_valid_o,
  input  logic                          ack_ready_i,
  output inv_flit_t                     ack_flit_o,
  output logic                          sweep_busy_o
);

  localparam int unsigned Sets = Cfg.SliceSets;
  localparam int unsigned Ways = Cfg.SliceWays;
  localparam int unsigned Banks = Cfg.SliceBanks;
  localparam int unsigned Depth = Sets / Banks;
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned RowWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned RowBits = Ways * SliceEntryWidth;
  localparam int unsigned Slots = 2;
  localparam int unsigned PhaseWidth = 5;

  `include "gdt_slice_functions.svh"

  // Tree PLRU over four ways. Bit 0 points at the victim half, bits 1 and 2
  // at the victim way of the low and the high half. A touch points them away.
  function automatic logic [2:0] plru_touch(logic [2:0] bits, way_t way);
    logic [2:0] next;
    next    = bits;
    next[0] = !way[1];
    if (way[1]) next[2] = !way[0];
    else next[1] = !way[0];
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  way_mask_t                         valid_q  [Sets];
  logic      [2:0]                   plru_q   [Sets];
  way_mask_t                         valid_d  [Sets];
  logic      [2:0]                   plru_d   [Sets];

  logic      [3:1]                   inv_step_q;
  set_t                              inv_set_4k_q;
  set_t      [2:1]                   inv_set_2m_q;
  set_t      [3:1]                   inv_set_1g_q;
  bank_mask_t                        inv_read_q;
  row_t      [Banks-1:0]             inv_row_q;
  way_mask_t [Banks-1:0]             inv_clear;
  bank_mask_t                        clear_pending_q;
  row_t      [Banks-1:0]             clear_row_q;
  way_mask_t [Banks-1:0]             clear_mask_q;
  way_mask_t [Banks-1:0]             clear_now;
  logic                              fill_read;
  set_t                              fill_read_set;
  set_t                              fill_check_set;
  logic                              fill_write_valid;
  tlb_entry_t                        fill_write_entry;
  epoch_t                            fill_write_epoch;
  logic                              fill_write;
  set_t                              fill_write_set;
  row_data_t                         fill_row;
  way_t                              fill_way;
  way_mask_t                         fill_clear;
  logic                              fill_done_q;
  set_t                              fill_done_set_q;
  way_t                              fill_done_way_q;

  // ---------------------------------------------------------------------------
  // Invalidation leaf and promotion intake
  // ---------------------------------------------------------------------------
  epoch_t                            epoch;
  logic      [Slots-1:0]             slot_valid;
  scope_t    [Slots-1:0]             slot_scope;
  logic      [Slots-1:0]             slot_valid_next;
  scope_t    [Slots-1:0]             slot_scope_next;
  logic      [Slots-1:0]             probe_pick;
  logic                              probe_go;
  logic                              sweep_run;
  logic      [PhaseWidth-1:0]        phase;
  row_t      [Banks-1:0]             sweep_row;
  bank_mask_t                        sweep_read;

  gdt_slice_filter #(
    .Cfg       (Cfg),
    .SliceId   (SliceId),
    .Slots     (Slots),
    .RowWidth  (RowWidth),
    .PhaseWidth(PhaseWidth)
  ) u_filter (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .inv_valid_i      (inv_valid_i),
    .inv_flit_i       (inv_flit_i),
    .ack_valid_o      (ack_valid_o),
    .ack_ready_i      (ack_ready_i),
    .ack_flit_o       (ack_flit_o),
    .epoch_o          (epoch),
    .slot_valid_o     (slot_valid),
    .slot_scope_o     (slot_scope),
    .slot_valid_next_o(slot_valid_next),
    .slot_scope_next_o(slot_scope_next),
    .probe_pick_o     (probe_pick),
    .probe_issue_i    (probe_go),
    .sweep_run_o      (sweep_run),
    .phase_o          (phase),
    .sweep_row_o      (sweep_row),
    .sweep_read_i     (sweep_read)
  );

  assign sweep_busy_o = |slot_valid;

  logic     touch_valid;
  // a touch names its set in the package's full-width field
  /* verilator lint_off UNUSEDSIGNAL */
  set_idx_t touch_set;
  /* verilator lint_on UNUSEDSIGNAL */
  way_t     touch_way;
  logic     fill_head_valid;
  set_t     fill_set;
  // A queued fill needs only its entry and epoch.
  /* verilator lint_off UNUSEDSIGNAL */
  promo_t   fill_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     fill_go;
  logic     fill_blocked;
  logic     fill_busy;

  gdt_slice_promo #(
    .Cfg     (Cfg),
    .SetWidth(SetWidth)
  ) u_promo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .epoch_i      (epoch),
    .prm_valid_i  (prm_valid_i),
    .prm_ready_o  (prm_ready_o),
    .prm_i        (prm_i),
    .touch_valid_o(touch_valid),
    .touch_set_o  (touch_set),
    .touch_way_o  (touch_way),
    .fill_valid_o (fill_head_valid),
    .fill_pop_i   (fill_go),
    .fill_o       (fill_head),
    .fill_set_o   (fill_set),
    .fill_busy_i  (fill_busy)
  );

  // ---------------------------------------------------------------------------
  // Bank reservation and admission
  // ---------------------------------------------------------------------------
  logic       admit;
  logic       lookup_valid;
  slice_req_t lookup_req;
  logic       lookup_shared;
  set_t       lookup_set_4k;
  set_t       lookup_set_2m;
  set_t       lookup_set_1g;
  set_t       probe_set_4k;
  set_t       probe_set_2m;
  set_t       probe_set_1g;
  bank_mask_t booked;

  gdt_slice_book #(
    .Cfg       (Cfg),
    .Slots     (Slots),
    .PhaseWidth(PhaseWidth)
  ) u_book (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lk_valid_i     (lk_valid_i),
    .lk_ready_o     (lk_ready_o),
    .lk_req_i       (lk_req_i),
    .shared_ids_i   (ctrl_i.shared_ids),
    .admit_o        (admit),
    .lookup_valid_o (lookup_valid),
    .lookup_req_o   (lookup_req),
    .lookup_shared_o(lookup_shared),
    .lookup_set_4k_o(lookup_set_4k),
    .lookup_set_2m_o(lookup_set_2m),
    .lookup_set_1g_o(lookup_set_1g),
    .sweep_run_i    (sweep_run),
    .phase_i        (phase),
    .slot_scope_i   (slot_scope),
    .probe_pick_i   (probe_pick),
    .probe_go_o     (probe_go),
    .probe_set_4k_o (probe_set_4k),
    .probe_set_2m_o (probe_set_2m),
    .probe_set_1g_o (probe_set_1g),
    .fill_valid_i   (fill_head_valid),
    .fill_blocked_i (fill_blocked),
    .fill_set_i     (fill_set),
    .fill_go_o      (fill_go),
    .booked_o       (booked),
    .sweep_read_o   (sweep_read)
  );

  // ---------------------------------------------------------------------------
  // P2 to P6: probes, pick and answer
  // ---------------------------------------------------------------------------
  logic [2:0]       lookup_read;
  set_t [2:0]       lookup_read_set;
  row_data_t [Banks-1:0] bank_rdata;

  gdt_slice_probe #(
    .Cfg  (Cfg),
    .Slots(Slots)
  ) u_probe (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lookup_valid_i   (lookup_valid),
    .lookup_req_i     (lookup_req),
    .lookup_shared_i  (lookup_shared),
    .lookup_set_4k_i  (lookup_set_4k),
    .lookup_set_2m_i  (lookup_set_2m),
    .lookup_set_1g_i  (lookup_set_1g),
    .read_valid_o     (lookup_read),
    .read_set_o       (lookup_read_set),
    .bank_rdata_i     (bank_rdata),
    .valid_i          (valid_q),
    .clear_pending_i  (clear_pending_q),
    .clear_row_i      (clear_row_q),
    .clear_mask_i     (clear_now),
    .fill_write_i     (fill_write),
    .fill_write_set_i (fill_write_set),
    .fill_clear_i     (fill_clear),
    .slot_valid_i     (slot_valid),
    .slot_scope_i     (slot_scope),
    .slot_valid_next_i(slot_valid_next),
    .slot_scope_next_i(slot_scope_next),
    .epoch_i          (epoch),
    .rsp_valid_o      (rsp_valid_o),
    .rsp_o            (rsp_o)
  );

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  logic      [Banks-1:0] bank_ce;
  logic      [Banks-1:0] bank_we;
  row_t      [Banks-1:0] bank_addr;
  bank_mask_t            inv_read;
  logic      [Banks-1:0][8:0] bank_users;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_users[b] = '0;
      bank_ce[b]    = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = '0;
      inv_read[b]   = 1'b0;

      // lookup probe reads at P2, P3 and P4
      for (int k = 0; k < 3; k++) begin
        if (lookup_read[k] && bank_of(lookup_read_set[k]) == bank_t'(b)) begin
          bank_addr[b] = bank_addr[b] | row_of(lookup_read_set[k]);
          bank_users[b][k] = 1'b1;
        end
      end

      // address probe reads
      if (inv_step_q[1] && bank_of(inv_set_4k_q) == bank_t'(b)) begin
        bank_addr[b] = bank_addr[b] | row_of(inv_set_4k_q);
        bank_users[b][3] = 1'b1;
        inv_read[b] = 1'b1;
      end
      if (inv_step_q[2] && bank_of(inv_set_2m_q[2]) == bank_t'(b)) begin
        bank_addr[b] = bank_addr[b] | row_of(inv_set_2m_q[2]);
        bank_users[b][4] = 1'b1;
        inv_read[b] = 1'b1;
      end
      if (inv_step_q[3] && bank_of(inv_set_1g_q[3]) == bank_t'(b)) begin
        bank_addr[b] = bank_addr[b] | row_of(inv_set_1g_q[3]);
        bank_users[b][5] = 1'b1;
        inv_read[b] = 1'b1;
      end

      // sweep read
      if (sweep_read[b]) begin
        bank_addr[b] = bank_addr[b] | sweep_row[b];
        bank_users[b][6] = 1'b1;
        inv_read[b] = 1'b1;
      end

      // fill read and write
      if (fill_read && bank_of(fill_read_set) == bank_t'(b)) begin
        bank_addr[b] = bank_addr[b] | row_of(fill_read_set);
        bank_users[b][7] = 1'b1;
      end
      if (fill_write && bank_of(fill_write_set) == bank_t'(b)) begin
        bank_addr[b] = bank_addr[b] | row_of(fill_write_set);
        bank_users[b][8] = 1'b1;
        bank_we[b] = 1'b1;
      end

      bank_ce[b] = |bank_users[b];
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    gdt_ram_1p #(
      .Depth(Depth),
      .Width(RowBits)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (bank_ce[b]),
      .we_i   (bank_we[b]),
      .addr_i (bank_addr[b]),
      .wdata_i(fill_row),
      .rdata_o(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Address probes: three reads at the cycles after issue
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_step_q   <= '0;
      inv_set_4k_q <= '0;
      inv_set_2m_q <= '0;
      inv_set_1g_q <= '0;
    end else begin
      inv_step_q   <= {inv_step_q[2:1], probe_go};
      inv_set_4k_q <= probe_set_4k;
      inv_set_2m_q <= {inv_set_2m_q[1], probe_set_2m};
      inv_set_1g_q <= {inv_set_1g_q[2:1], probe_set_1g};
    end
  end

  // ---------------------------------------------------------------------------
  // Invalidation: compare at read + 1, clear at read + 2
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_read_q      <= '0;
      inv_row_q       <= '0;
      clear_pending_q <= '0;
      clear_row_q     <= '0;
      clear_mask_q    <= '0;
      fill_done_q     <= 1'b0;
      fill_done_set_q <= '0;
      fill_done_way_q <= '0;
    end else begin
      inv_read_q      <= inv_read;
      inv_row_q       <= bank_addr;
      clear_pending_q <= inv_read_q;
      clear_row_q     <= inv_row_q;
      clear_mask_q    <= inv_clear;
      fill_done_q     <= fill_write;
      fill_done_set_q <= fill_write_set;
      fill_done_way_q <= fill_way;
    end
  end

  // what any filled slot covers
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      inv_clear[b] = '0;
      for (int w = 0; w < Ways; w++) begin
        inv_clear[b][w] = inv_read_q[b] &&
          filtered(way_entry(bank_rdata[b], w), slot_valid, slot_scope);
      end
    end
  end

  // A fill that wrote the row in the cycle after our read put a new entry
  // in its victim way, and that way must not be cleared on the old compare.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      clear_now[b] = clear_pending_q[b] ? clear_mask_q[b] : '0;
      if (fill_done_q && fill_done_set_q == set_of(b, clear_row_q[b])) begin
        clear_now[b] = clear_now[b] & ~(way_mask_t'(1) << fill_done_way_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fills
  // ---------------------------------------------------------------------------
  gdt_slice_fill #(
    .Cfg     (Cfg),
    .SetWidth(SetWidth),
    .RowBits (RowBits)
  ) u_fill (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .issue_i      (fill_go),
    .entry_i      (fill_head.entry),
    .epoch_i      (fill_head.epoch),
    .set_i        (fill_set),
    .blocked_o    (fill_blocked),
    .read_o       (fill_read),
    .read_set_o   (fill_read_set),
    .check_set_o  (fill_check_set),
    .bank_rdata_i (bank_rdata),
    .check_valid_i(valid_q[fill_check_set]),
    .check_plru_i (plru_q[fill_check_set]),
    .write_valid_o(fill_write_valid),
    .write_entry_o(fill_write_entry),
    .write_epoch_o(fill_write_epoch),
    .write_set_o  (fill_write_set),
    .write_row_o  (fill_row),
    .write_way_o  (fill_way),
    .write_clear_o(fill_clear),
    .busy_o       (fill_busy)
  );

  // A fill of an older epoch, or one a filled slot covers, is dropped at the
  // write, because a fence may have passed since the record was taken and
  // its slot may even have freed again.
  assign fill_write = fill_write_valid && !epoch_stale(
    fill_write_epoch, epoch
  ) && !filtered(
    fill_write_entry, slot_valid, slot_scope
  );

  // ---------------------------------------------------------------------------
  // Valid and PLRU bits
  // ---------------------------------------------------------------------------
  // Each set compares the clear, touch and fill addresses with its own
  // number. An indexed update would first read the addressed set through a
  // 256-way mux, and that mux led the slice's worst path.
  always_comb begin
    for (int s = 0; s < Sets; s++) begin
      set_t  set;
      bank_t bank;
      set        = set_t'(s);
      bank       = bank_of(set);
      valid_d[s] = valid_q[s];
      plru_d[s]  = plru_q[s];
      if (clear_pending_q[bank] && set_of(int'(bank), clear_row_q[bank]) == set) begin
        valid_d[s] = valid_d[s] & ~clear_now[bank];
      end
      if (touch_valid && set_t'(touch_set) == set) begin
        plru_d[s] = plru_touch(plru_d[s], touch_way);
      end
      if (fill_write && fill_write_set == set) begin
        valid_d[s] = (valid_d[s] & ~fill_clear) | (way_mask_t'(1) << fill_way);
        plru_d[s]  = plru_touch(plru_d[s], fill_way);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) begin
        valid_q[s] <= '0;
        plru_q[s]  <= '0;
      end
    end else begin
      for (int s = 0; s < Sets; s++) begin
        valid_q[s] <= valid_d[s];
        plru_q[s]  <= plru_d[s];
      end
    end
  end

  // only the sharing bit of the control register reaches the slice
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.ad_hardware, ctrl_i.broadcast, ctrl_i.cluster_mask,
                         ctrl_i.count_load};

  if (Ways != 4 || Banks < 2 || (Banks & (Banks - 1)) != 0 || Sets % Banks != 0 ||
      (Depth & (Depth - 1)) != 0) begin : g_bad_config
    $error("gdt_l2_slice needs four ways and a power-of-two number of banks and rows");
  end

  if ($bits(slice_entry_t) != SliceEntryWidth) begin : g_bad_entry
    $error("slice_entry_t does not fill exactly one way of %0d bits", SliceEntryWidth);
  end

`ifndef SYNTHESIS
  // every bank has at most one user per cycle
  for (genvar b = 0; b < Banks; b++) begin : g_bank_check
    a_one_user :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_users[b]));
    a_booked_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_ce[b] && !sweep_read[b] |-> booked[b]);
  end

  // an admitted lookup gets its three reads in its booked cycles
  for (genvar k = 0; k < 3; k++) begin : g_read_check
    a_lookup_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_read[k] |-> bank_ce[bank_of(
      lookup_read_set[k]
    )] && !bank_we[bank_of(
      lookup_read_set[k]
    )] && bank_addr[bank_of(
      lookup_read_set[k]
    )] == row_of(
      lookup_read_set[k]
    ));
  end

  // answer exactly five cycles after admission
  a_answer_at_p6 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> ##5 rsp_valid_o);
  a_answer_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> $past(admit, 5));
  // A is not stored, and a way reads back with it set
  a_fill_accessed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_write |-> fill_write_entry.perm.a);
  a_busy_with_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_run |-> sweep_busy_o);
`endif

endmodule
