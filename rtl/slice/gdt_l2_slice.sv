// L2 TLB slice: 1,024 entries of four ways in banked one-port RAM, with a
// six-stage lookup pipeline, fills and touches from promotion, and the
// invalidation leaf. Every bank cycle is booked ahead in one reservation
// table: a lookup books its three probe reads when it is admitted, a fill
// its read and write, an address probe its three reads, and the sweep takes
// what is left. Valid and PLRU bits are flops, so invalidation only reads.
module gdt_l2_slice
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t    Cfg     = ReleaseCfg,
  parameter int unsigned SliceId = 0
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  ctrl_t      ctrl_i,
  // lookups: present/admit at P1, fair among cores; answer at P6, exactly
  // 5 cycles after the admit cycle, one per cycle
  input  logic       [Cfg.NumCores-1:0] lk_valid_i,
  output logic       [Cfg.NumCores-1:0] lk_ready_o,
  input  slice_req_t [Cfg.NumCores-1:0] lk_req_i,
  output logic       rsp_valid_o,
  output slice_rsp_t rsp_o,
  // promotions: valid/ready per core
  input  logic       [Cfg.NumCores-1:0] prm_valid_i,
  output logic       [Cfg.NumCores-1:0] prm_ready_o,
  input  promo_t     [Cfg.NumCores-1:0] prm_i,
  // tree leaf
  input  logic       inv_valid_i,
  input  inv_flit_t  inv_flit_i,
  output logic       ack_valid_o,
  input  logic       ack_ready_i,
  output inv_flit_t  ack_flit_o,
  output logic       sweep_busy_o
);

  localparam int unsigned NumCores    = Cfg.NumCores;
  localparam int unsigned Sets        = Cfg.SliceSets;
  localparam int unsigned Ways        = Cfg.SliceWays;
  localparam int unsigned Banks       = Cfg.SliceBanks;
  localparam int unsigned Depth       = Sets / Banks;
  localparam int unsigned SetWidth    = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned BankWidth   = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned RowWidth    = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned RowBits     = Ways * SliceEntryWidth;
  localparam int unsigned Slots       = 2;
  localparam int unsigned PhaseWidth  = 5;
  localparam int unsigned SweepActive = 16;

  typedef logic [SetWidth-1:0]  set_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0]  row_t;
  typedef logic [RowBits-1:0]   row_data_t;
  typedef logic [Ways-1:0]      way_mask_t;
  typedef logic [Banks-1:0]     bank_mask_t;

  typedef struct packed {
    logic       valid;
    slice_req_t req;
    set_t       set_4k;
    set_t       set_2m;
    set_t       set_1g;
  } lookup_t;

  typedef struct packed {
    logic       hit;
    way_t       way;
    tlb_entry_t entry;
  } probe_hit_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // The helpers take whole sets, requests and rows and read only some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_for_level(vpn_t vpn, level_e level);
    case (level)
      Level2M: return set_t'(set_hash_2m(vpn));
      Level1G: return set_t'(set_hash_1g(vpn));
      default: return set_t'(set_hash_4k(vpn));
    endcase
  endfunction

  function automatic bank_t bank_of(set_t set);
    return bank_t'(set);
  endfunction

  function automatic row_t row_of(set_t set);
    if (Depth == 1) return '0;
    return set[SetWidth-1-:RowWidth];
  endfunction

  function automatic set_t set_of(int unsigned bank, row_t row);
    if (Depth == 1) return set_t'(bank);
    return set_t'(int'(row) * Banks + bank);
  endfunction

  function automatic bank_mask_t bank_bit(set_t set);
    return bank_mask_t'(1) << bank_of(set);
  endfunction

  function automatic row_data_t select_row(row_data_t [Banks-1:0] rows, bank_mask_t select);
    row_data_t row;
    row = '0;
    for (int b = 0; b < Banks; b++) begin
      if (select[b]) row = row | rows[b];
    end
    return row;
  endfunction

  function automatic tlb_entry_t way_entry(row_data_t row, int unsigned way);
    return tlb_entry_t'(row[way*SliceEntryWidth+:TlbEntryWidth]);
  endfunction

  // Tree PLRU over four ways. Bit 0 points at the victim half, bits 1 and 2
  // at the victim way of the low and the high half. A touch points them away.
  function automatic logic [2:0] plru_touch(logic [2:0] bits, way_t way);
    logic [2:0] next;
    next    = bits;
    next[0] = !way[1];
    if (way[1]) next[2] = !way[0];
    else        next[1] = !way[0];
    return next;
  endfunction

  function automatic logic filtered(tlb_entry_t entry, logic [Slots-1:0] slot_valid,
                                    scope_t [Slots-1:0] slot_scope);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (slot_valid[s] && scope_match(slot_scope[s], entry)) hit = 1'b1;
    end
    return hit;
  endfunction

  // clears of a set in this cycle
  function automatic way_mask_t clear_of(set_t set, bank_mask_t pending, row_t [Banks-1:0] rows,
                                         way_mask_t [Banks-1:0] masks);
    if (pending[bank_of(set)] && rows[bank_of(set)] == row_of(set)) return masks[bank_of(set)];
    return '0;
  endfunction

  // first valid way of the probe's own level that matches
  function automatic probe_hit_t probe_row(row_data_t row, way_mask_t valid, slice_req_t req,
                                           level_e level);
    probe_hit_t result;
    tlb_entry_t entry;
    result = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      entry = way_entry(row, w);
      if (valid[w] && entry.level == level &&
          entry_match(entry, req.vpn, req.ctx, req.shared_ids)) begin
        result.hit   = 1'b1;
        result.way   = way_t'(w);
        result.entry = entry;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  way_mask_t                         valid_q  [Sets];
  logic      [2:0]                   plru_q   [Sets];
  way_mask_t                         valid_d  [Sets];
  logic      [2:0]                   plru_d   [Sets];

  bank_mask_t [2:0]                  book_q;
  lookup_t   [NumCores-1:0]          presented_q;
  logic      [NumCores-1:0]          grant_q;
  lookup_t                           p2;
  lookup_t                           p3_q;
  lookup_t                           p4_q;
  lookup_t                           p5_q;
  probe_hit_t                        p4_hit_4k_q;
  probe_hit_t                        p5_hit_4k_q;
  probe_hit_t                        p5_hit_2m_q;
  logic                              rsp_valid_q;
  slice_rsp_t                        rsp_q;
  logic      [NumCores-1:0][NumCores-1:0] prio_q;
  logic      [NumCores-1:0]          refused_q;
  logic                              admitted_q;
  logic      [3:1]                   inv_step_q;
  set_t                              inv_set_4k_q;
  set_t      [2:1]                   inv_set_2m_q;
  set_t      [3:1]                   inv_set_1g_q;
  bank_mask_t                        inv_read_q;
  row_t      [Banks-1:0]             inv_row_q;
  way_mask_t                         p5_valid_4k_q;
  way_mask_t                         p5_valid_2m_q;
  way_mask_t                         p5_valid_1g_q;
  bank_mask_t                        p3_sel_q;
  bank_mask_t                        p4_sel_q;
  bank_mask_t                        p5_sel_q;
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
  set_t                              fill_write_set;
  row_data_t                         fill_row;
  way_t                              fill_way;
  way_mask_t                         fill_clear;
  logic                              fill_done_q;
  set_t                              fill_done_set_q;
  way_t                              fill_done_way_q;
  way_mask_t                         p3_valid_4k_q;
  logic                              p5_covered_4k_q;
  logic                              p5_covered_2m_q;
  way_mask_t                         p4_valid_2m_q;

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
    .fill_set_o   (fill_set)
  );

  // ---------------------------------------------------------------------------
  // Sweep windows
  // ---------------------------------------------------------------------------
  // The phase repeats every twenty cycles. While a sweep runs, the sweep and
  // maintenance own phases 0 to 15, and lookups own phases 16 to 19.
  logic [3:0] sweep_phase_active;

  always_comb begin
    for (int k = 0; k <= 3; k++) begin
      int unsigned ahead;
      ahead = int'(phase) + k;
      if (ahead >= 20) ahead = ahead - 20;
      sweep_phase_active[k] = sweep_run && (ahead < SweepActive);
    end
  end

  logic [3:1] maint_window;
  assign maint_window = sweep_run ? sweep_phase_active[3:1] : 3'b111;

  // ---------------------------------------------------------------------------
  // Maintenance booking: address probe first, then the head fill
  // ---------------------------------------------------------------------------
  set_t       probe_set_4k;
  set_t       probe_set_2m;
  set_t       probe_set_1g;
  logic       fill_blocked;
  bank_mask_t [3:1] maint_book;

  // The sets of both slots are hashed into flops, and a probe starts only
  // once they hold its scope.
  set_t [Slots-1:0] slot_set_4k_q;
  set_t [Slots-1:0] slot_set_2m_q;
  set_t [Slots-1:0] slot_set_1g_q;
  logic [Slots-1:0] probe_fits;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Slots; k++) begin
      slot_set_4k_q[k] <= set_for_level(slot_scope[k].vpn, Level4K);
      slot_set_2m_q[k] <= set_for_level(slot_scope[k].vpn, Level2M);
      slot_set_1g_q[k] <= set_for_level(slot_scope[k].vpn, Level1G);
    end
  end

  always_comb begin
    probe_set_4k = '0;
    probe_set_2m = '0;
    probe_set_1g = '0;
    for (int k = 0; k < Slots; k++) begin
      probe_fits[k] = !book_q[1][bank_of(slot_set_4k_q[k])] &&
                      !book_q[2][bank_of(slot_set_2m_q[k])];
      if (probe_pick[k]) begin
        probe_set_4k = probe_set_4k | slot_set_4k_q[k];
        probe_set_2m = probe_set_2m | slot_set_2m_q[k];
        probe_set_1g = probe_set_1g | slot_set_1g_q[k];
      end
    end
  end

  assign probe_go = (|(probe_pick & probe_fits)) && &maint_window[3:1];

  assign fill_go = !probe_go && fill_head_valid && !fill_blocked &&
                   maint_window[1] && maint_window[3] && !book_q[1][bank_of(fill_set)];

  always_comb begin
    maint_book = '0;
    if (probe_go) begin
      maint_book[1] = bank_bit(probe_set_4k);
      maint_book[2] = bank_bit(probe_set_2m);
      maint_book[3] = bank_bit(probe_set_1g);
    end else if (fill_go) begin
      maint_book[1] = bank_bit(fill_set);
      maint_book[3] = bank_bit(fill_set);
    end
  end

  // ---------------------------------------------------------------------------
  // P1: admission
  // ---------------------------------------------------------------------------
  set_t [NumCores-1:0] req_set_4k;
  set_t [NumCores-1:0] req_set_2m;
  set_t [NumCores-1:0] req_set_1g;
  logic [NumCores-1:0] fits;
  logic [NumCores-1:0] candidate;
  logic [NumCores-1:0] grant;
  logic                admit;
  bank_mask_t [3:1]    lookup_book;
  logic                window_open;
  logic                window_first;

  // During a sweep a window admits one lookup, at phase 15 or 16 by the
  // core's parity. At phase 15 a core refused last cycle (due back at 16)
  // and ahead in order keeps the window for itself.
  assign window_first = (phase == PhaseWidth'(SweepActive - 1));
  assign window_open  = !sweep_run || window_first ||
                        (phase == PhaseWidth'(SweepActive) && !admitted_q);

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      req_set_4k[c] = set_for_level(lk_req_i[c].vpn, Level4K);
      req_set_2m[c] = set_for_level(lk_req_i[c].vpn, Level2M);
      req_set_1g[c] = set_for_level(lk_req_i[c].vpn, Level1G);
      fits[c] = !(book_q[1][bank_of(req_set_4k[c])] || maint_book[1][bank_of(req_set_4k[c])]) &&
                !(book_q[2][bank_of(req_set_2m[c])] || maint_book[2][bank_of(req_set_2m[c])]) &&
                !maint_book[3][bank_of(req_set_1g[c])];
      candidate[c] = lk_valid_i[c] && fits[c] && window_open;
      if (sweep_run && window_first) begin
        for (int j = 0; j < NumCores; j++) begin
          if (j != c && refused_q[j] && prio_q[j][c]) candidate[c] = 1'b0;
        end
      end
    end
  end

  // least recently admitted core first
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      grant[c] = candidate[c];
      for (int j = 0; j < NumCores; j++) begin
        if (j != c && candidate[j] && prio_q[j][c]) grant[c] = 1'b0;
      end
    end
  end

  assign admit      = rst_ni && (|grant);
  assign lk_ready_o = rst_ni ? grant : '0;

  always_comb begin
    lookup_book = '0;
    for (int c = 0; c < NumCores; c++) begin
      if (grant[c]) begin
        lookup_book[1] = lookup_book[1] | bank_bit(req_set_4k[c]);
        lookup_book[2] = lookup_book[2] | bank_bit(req_set_2m[c]);
        lookup_book[3] = lookup_book[3] | bank_bit(req_set_1g[c]);
      end
    end
  end

  // Every presented lookup is registered, and the admitted one is picked at
  // P2 by the registered grant. The grant comes late in the cycle, and this
  // way it drives four flops instead of the select of a whole lookup.
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCores; c++) begin
      presented_q[c].valid  <= lk_valid_i[c];
      presented_q[c].req    <= lk_req_i[c];
      presented_q[c].set_4k <= req_set_4k[c];
      presented_q[c].set_2m <= req_set_2m[c];
      presented_q[c].set_1g <= req_set_1g[c];
    end
  end

  always_comb begin
    p2 = '0;
    for (int c = 0; c < NumCores; c++) begin
      if (grant_q[c]) p2 = p2 | presented_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumCores; i++) begin
        for (int j = 0; j < NumCores; j++) prio_q[i][j] <= (i < j);
      end
      refused_q  <= '0;
      admitted_q <= 1'b0;
      grant_q    <= '0;
      book_q     <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        if (grant[c]) begin
          for (int j = 0; j < NumCores; j++) begin
            if (j != c) begin
              prio_q[c][j] <= 1'b0;
              prio_q[j][c] <= 1'b1;
            end
          end
        end
      end
      refused_q  <= lk_valid_i & ~grant;
      admitted_q <= admit;
      grant_q    <= grant;
      book_q[0]  <= book_q[1] | maint_book[1] | lookup_book[1];
      book_q[1]  <= book_q[2] | maint_book[2] | lookup_book[2];
      book_q[2]  <= maint_book[3] | lookup_book[3];
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep reads take every unbooked bank in their phases
  // ---------------------------------------------------------------------------
  assign sweep_read = sweep_phase_active[0] ? ~book_q[0] : '0;

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  row_data_t [Banks-1:0] bank_rdata;
  logic      [Banks-1:0] bank_ce;
  logic      [Banks-1:0] bank_we;
  row_t      [Banks-1:0] bank_addr;
  bank_mask_t            inv_read;
  logic                  fill_write;
  logic      [Banks-1:0][8:0] bank_users;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_users[b] = '0;
      bank_ce[b]    = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = '0;
      inv_read[b]   = 1'b0;

      // lookup probe reads at P2, P3 and P4
      if (p2.valid && bank_of(p2.set_4k) == bank_t'(b)) begin
        bank_addr[b] = bank_addr[b] | row_of(p2.set_4k);
        bank_users[b][0] = 1'b1;
      end
      if (p3_q.valid && bank_of(p3_q.set_2m) == bank_t'(b)) begin
        bank_addr[b] = bank_addr[b] | row_of(p3_q.set_2m);
        bank_users[b][1] = 1'b1;
      end
      if (p4_q.valid && bank_of(p4_q.set_1g) == bank_t'(b)) begin
        bank_addr[b] = bank_addr[b] | row_of(p4_q.set_1g);
        bank_users[b][2] = 1'b1;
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
  // P2 to P6: probes of the 4 KiB, 2 MiB and 1 GiB sets, pick, answer
  // ---------------------------------------------------------------------------
  // Every probe takes its valid bits from flops loaded a cycle ahead, less
  // the clears of that cycle. The 4 KiB and 2 MiB bits are taken again at
  // P4 for the pick, where a fill may also retire duplicates of the set. No
  // fill can set a bit of a set while that set's bank is busy with our read.
  way_mask_t [2:0] p4_clear;

  always_comb begin
    p4_clear[0] = clear_of(p4_q.set_4k, clear_pending_q, clear_row_q, clear_now);
    p4_clear[1] = clear_of(p4_q.set_2m, clear_pending_q, clear_row_q, clear_now);
    p4_clear[2] = clear_of(p4_q.set_1g, clear_pending_q, clear_row_q, clear_now);
    if (fill_write && fill_write_set == p4_q.set_4k) p4_clear[0] = p4_clear[0] | fill_clear;
    if (fill_write && fill_write_set == p4_q.set_2m) p4_clear[1] = p4_clear[1] | fill_clear;
  end

  always_ff @(posedge clk_i) begin
    p3_valid_4k_q <= valid_q[p2.set_4k] &
                     ~clear_of(p2.set_4k, clear_pending_q, clear_row_q, clear_now);
    p4_valid_2m_q <= valid_q[p3_q.set_2m] &
                     ~clear_of(p3_q.set_2m, clear_pending_q, clear_row_q, clear_now);
    p5_valid_4k_q <= valid_q[p4_q.set_4k] & ~p4_clear[0];
    p5_valid_2m_q <= valid_q[p4_q.set_2m] & ~p4_clear[1];
    p5_valid_1g_q <= valid_q[p4_q.set_1g] & ~p4_clear[2];
  end

  // 4 KiB and 2 MiB compares. Their filter check is made at P4 against the
  // slots as they will be at P5, so the pick finds it in a flop.
  probe_hit_t hit_4k;
  probe_hit_t hit_2m;
  row_data_t  row_2m;
  way_mask_t  first_2m;
  way_mask_t  covered_2m;

  assign hit_4k = probe_row(select_row(bank_rdata, p3_sel_q), p3_valid_4k_q, p3_q.req, Level4K);
  assign row_2m = select_row(bank_rdata, p4_sel_q);
  assign hit_2m = probe_row(row_2m, p4_valid_2m_q, p4_q.req, Level2M);

  always_comb begin
    first_2m = '0;
    if (hit_2m.hit) first_2m[hit_2m.way] = 1'b1;
    for (int w = 0; w < Ways; w++) begin
      covered_2m[w] = filtered(way_entry(row_2m, w), slot_valid_next, slot_scope_next);
    end
  end

  always_ff @(posedge clk_i) begin
    p5_covered_4k_q <= filtered(p4_hit_4k_q.entry, slot_valid_next, slot_scope_next);
    p5_covered_2m_q <= |(first_2m & covered_2m);
  end

  // A hit from an earlier probe is checked again against the valid bit,
  // because an invalidation may have cleared it and freed its slot since.
  logic keep_4k;
  logic keep_2m;

  assign keep_4k = p5_hit_4k_q.hit && p5_valid_4k_q[p5_hit_4k_q.way] && !p5_covered_4k_q;
  assign keep_2m = p5_hit_2m_q.hit && p5_valid_2m_q[p5_hit_2m_q.way] && !p5_covered_2m_q;

  // The 1 GiB probe is compared and filtered way by way in parallel, so the
  // filter check does not wait for the pick.
  row_data_t row_1g;
  way_mask_t match_1g;
  way_mask_t first_1g;
  way_mask_t clean_1g;
  way_mask_t take_1g;
  logic      keep_1g;

  assign row_1g = select_row(bank_rdata, p5_sel_q);

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      match_1g[w] = p5_valid_1g_q[w] && way_entry(row_1g, w).level == Level1G &&
                    entry_match(way_entry(row_1g, w), p5_q.req.vpn, p5_q.req.ctx,
                                p5_q.req.shared_ids);
      clean_1g[w] = !filtered(way_entry(row_1g, w), slot_valid, slot_scope);
    end
    first_1g = match_1g & ~(match_1g - 1'b1);
    take_1g  = first_1g & clean_1g & {Ways{!keep_4k && !keep_2m}};
  end

  assign keep_1g = |(first_1g & clean_1g);

  // pick, smallest page first
  slice_rsp_t rsp_d;

  always_comb begin
    rsp_d       = '0;
    rsp_d.core  = p5_q.req.core;
    rsp_d.miss  = p5_q.req.miss;
    rsp_d.epoch = epoch;
    rsp_d.hit   = keep_4k || keep_2m || keep_1g;
    if (keep_4k) begin
      rsp_d.entry = p5_hit_4k_q.entry;
      rsp_d.set   = set_idx_t'(p5_q.set_4k);
      rsp_d.way   = p5_hit_4k_q.way;
    end else if (keep_2m) begin
      rsp_d.entry = p5_hit_2m_q.entry;
      rsp_d.set   = set_idx_t'(p5_q.set_2m);
      rsp_d.way   = p5_hit_2m_q.way;
    end else if (keep_1g) begin
      rsp_d.set = set_idx_t'(p5_q.set_1g);
    end
    for (int w = 0; w < Ways; w++) begin
      if (take_1g[w]) begin
        rsp_d.entry = rsp_d.entry | way_entry(row_1g, w);
        rsp_d.way   = rsp_d.way | way_t'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_q        <= '0;
      p4_q        <= '0;
      p5_q        <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      p3_q        <= p2;
      p4_q        <= p3_q;
      p5_q        <= p4_q;
      rsp_valid_q <= p5_q.valid;
    end
  end

  // read data selects, one-hot from flops
  always_ff @(posedge clk_i) begin
    p3_sel_q <= bank_bit(p2.set_4k);
    p4_sel_q <= bank_bit(p3_q.set_2m);
    p5_sel_q <= bank_bit(p4_q.set_1g);
  end

  always_ff @(posedge clk_i) begin
    p4_hit_4k_q <= hit_4k;
    p5_hit_4k_q <= p4_hit_4k_q;
    p5_hit_2m_q <= hit_2m;
    rsp_q       <= rsp_d;
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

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
    .write_clear_o(fill_clear)
  );

  // A fill of an older epoch, or one a filled slot covers, is dropped at the
  // write, because a fence may have passed since the record was taken and
  // its slot may even have freed again.
  assign fill_write = fill_write_valid && !epoch_stale(fill_write_epoch, epoch) &&
                      !filtered(fill_write_entry, slot_valid, slot_scope);

  // ---------------------------------------------------------------------------
  // Valid and PLRU bits
  // ---------------------------------------------------------------------------
  always_comb begin
    set_t touched;
    for (int s = 0; s < Sets; s++) begin
      valid_d[s] = valid_q[s];
      plru_d[s]  = plru_q[s];
    end
    for (int b = 0; b < Banks; b++) begin
      if (clear_pending_q[b]) begin
        valid_d[set_of(b, clear_row_q[b])] = valid_d[set_of(b, clear_row_q[b])] & ~clear_now[b];
      end
    end
    touched = set_t'(touch_set);
    if (touch_valid) plru_d[touched] = plru_touch(plru_d[touched], touch_way);
    if (fill_write) begin
      valid_d[fill_write_set] = (valid_d[fill_write_set] & ~fill_clear) |
                                (way_mask_t'(1) << fill_way);
      plru_d[fill_write_set]  = plru_touch(plru_d[fill_write_set], fill_way);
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

  // ctrl_i carries no slice setting, because shared_ids travels with each lookup
  logic unused_ctrl;
  assign unused_ctrl = ^ctrl_i;

  if (Ways != 4 || Banks < 2 || (Banks & (Banks - 1)) != 0 || Sets % Banks != 0 ||
      (Depth & (Depth - 1)) != 0) begin : g_bad_config
    $error("gdt_l2_slice needs four ways and a power-of-two number of banks and rows");
  end

`ifndef SYNTHESIS
  // every bank has at most one user per cycle
  for (genvar b = 0; b < Banks; b++) begin : g_bank_check
    a_one_user : assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(bank_users[b]));
    a_booked_use : assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_ce[b] && !sweep_read[b] |-> book_q[0][b]);
    a_sweep_unbooked : assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_read[b] |-> !book_q[0][b]);
  end

  // an admitted lookup gets its three reads in its booked cycles
  a_p2_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2.valid |-> bank_ce[bank_of(p2.set_4k)] && !bank_we[bank_of(p2.set_4k)] &&
                   bank_addr[bank_of(p2.set_4k)] == row_of(p2.set_4k));
  a_p3_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    p3_q.valid |-> bank_ce[bank_of(p3_q.set_2m)] && !bank_we[bank_of(p3_q.set_2m)] &&
                   bank_addr[bank_of(p3_q.set_2m)] == row_of(p3_q.set_2m));
  a_p4_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    p4_q.valid |-> bank_ce[bank_of(p4_q.set_1g)] && !bank_we[bank_of(p4_q.set_1g)] &&
                   bank_addr[bank_of(p4_q.set_1g)] == row_of(p4_q.set_1g));

  // answer exactly five cycles after admission
  a_answer_at_p6 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit |-> ##5 rsp_valid_o);
  a_answer_admitted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o |-> $past(admit, 5));
  a_one_admit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(lk_ready_o));
  a_admit_presented : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lk_ready_o & ~lk_valid_i) == '0);

  // lookups keep out of sweep phases
  a_lookup_in_window : assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit && sweep_run |-> !(|sweep_phase_active[3:1]));
  a_rsp_hit_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.hit |-> rsp_o.entry.level inside {Level4K, Level2M, Level1G});
  a_busy_with_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_run |-> sweep_busy_o);
`endif

endmodule
