// Probe and pick stages of an L2 slice lookup. The 4 KiB, 2 MiB and 1 GiB
// sets are read at P2, P3 and P4 and each row is compared in the cycle after
// its read. P5 picks the smallest page whose way is still valid and outside
// the filter slots, and P6 returns it with the slice epoch.
module gdt_slice_probe
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter  gdt_cfg_t    Cfg       = ReleaseCfg,
  parameter  int unsigned Slots     = 2,
  localparam int unsigned Sets      = Cfg.SliceSets,
  localparam int unsigned Ways      = Cfg.SliceWays,
  localparam int unsigned Banks     = Cfg.SliceBanks,
  localparam int unsigned Depth     = Sets / Banks,
  localparam int unsigned SetWidth  = (Sets > 1) ? $clog2(Sets) : 1,
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1,
  localparam int unsigned RowWidth  = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned RowBits   = Ways * SliceEntryWidth
) (
  input logic clk_i,
  input logic rst_ni,

  // admitted lookup at P2
  input logic                      lookup_valid_i,
  input slice_req_t                lookup_req_i,
  input logic                      lookup_shared_i,
  input logic       [SetWidth-1:0] lookup_set_4k_i,
  input logic       [SetWidth-1:0] lookup_set_2m_i,
  input logic       [SetWidth-1:0] lookup_set_1g_i,

  // bank reads of P2, P3 and P4, and the read data a cycle later
  output logic [      2:0]               read_valid_o,
  output logic [      2:0][SetWidth-1:0] read_set_o,
  input  logic [Banks-1:0][ RowBits-1:0] bank_rdata_i,

  // valid bits, and the clears and fill write of this cycle
  input logic [    Ways-1:0]               valid_i         [Sets],
  input logic [   Banks-1:0]               clear_pending_i,
  input logic [   Banks-1:0][RowWidth-1:0] clear_row_i,
  input logic [   Banks-1:0][    Ways-1:0] clear_mask_i,
  input logic                              fill_write_i,
  input logic [SetWidth-1:0]               fill_write_set_i,
  input logic [    Ways-1:0]               fill_clear_i,

  // filter slots now and in the next cycle, and the slice epoch
  input logic   [Slots-1:0] slot_valid_i,
  input scope_t [Slots-1:0] slot_scope_i,
  input logic   [Slots-1:0] slot_valid_next_i,
  input scope_t [Slots-1:0] slot_scope_next_i,
  input epoch_t             epoch_i,

  // answer at P6
  output logic       rsp_valid_o,
  output slice_rsp_t rsp_o
);

  `include "gdt_slice_functions.svh"

  typedef struct packed {
    logic       hit;
    way_t       way;
    tlb_entry_t entry;
  } probe_hit_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic row_data_t select_row(row_data_t [Banks-1:0] rows, bank_mask_t select);
    row_data_t row;
    row = '0;
    for (int b = 0; b < Banks; b++) begin
      if (select[b]) row = row | rows[b];
    end
    return row;
  endfunction

  // clears of a set in this cycle
  function automatic way_mask_t clear_of(set_t set, bank_mask_t pending, row_t [Banks-1:0] rows,
                                         way_mask_t [Banks-1:0] masks);
    if (pending[bank_of(set)] && rows[bank_of(set)] == row_of(set)) return masks[bank_of(set)];
    return '0;
  endfunction

  // first valid way of the probe's own level that matches
  function automatic probe_hit_t probe_row(row_data_t row, way_mask_t valid, lookup_t lookup,
                                           level_e level);
    probe_hit_t result;
    tlb_entry_t entry;
    result = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      entry = way_entry(row, w);
      if (valid[w] && entry.level == level && entry_match(
          entry, lookup.req.vpn, lookup.req.ctx, lookup.shared_ids
        )) begin
        result.hit   = 1'b1;
        result.way   = way_t'(w);
        result.entry = entry;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  lookup_t    p2;
  lookup_t    p3_q;
  lookup_t    p4_q;
  lookup_t    p5_q;
  probe_hit_t p4_hit_4k_q;
  probe_hit_t p5_hit_4k_q;
  probe_hit_t p5_hit_2m_q;
  logic       rsp_valid_q;
  slice_rsp_t rsp_q;
  bank_mask_t p3_sel_q;
  bank_mask_t p4_sel_q;
  bank_mask_t p5_sel_q;
  way_mask_t  p3_valid_4k_q;
  way_mask_t  p4_valid_2m_q;
  way_mask_t  p5_valid_4k_q;
  way_mask_t  p5_valid_2m_q;
  way_mask_t  p5_valid_1g_q;
  logic       p5_covered_4k_q;
  logic       p5_covered_2m_q;

  // ---------------------------------------------------------------------------
  // P2 to P6: probes of the 4 KiB, 2 MiB and 1 GiB sets, pick, answer
  // ---------------------------------------------------------------------------
  // Every probe takes its valid bits from flops loaded a cycle ahead, less
  // the clears of that cycle. The 4 KiB and 2 MiB bits are taken again at
  // P4 for the pick, where a fill may also retire duplicates of the set. No
  // fill can set a bit of a set while that set's bank is busy with our read.
  way_mask_t [2:0] p4_clear;

  always_comb begin
    p4_clear[0] = clear_of(p4_q.set_4k, clear_pending_i, clear_row_i, clear_mask_i);
    p4_clear[1] = clear_of(p4_q.set_2m, clear_pending_i, clear_row_i, clear_mask_i);
    p4_clear[2] = clear_of(p4_q.set_1g, clear_pending_i, clear_row_i, clear_mask_i);
    if (fill_write_i && fill_write_set_i == p4_q.set_4k) p4_clear[0] = p4_clear[0] | fill_clear_i;
    if (fill_write_i && fill_write_set_i == p4_q.set_2m) p4_clear[1] = p4_clear[1] | fill_clear_i;
  end

  always_ff @(posedge clk_i) begin
    p3_valid_4k_q <= valid_i[p2.set_4k] &
                     ~clear_of(p2.set_4k, clear_pending_i, clear_row_i, clear_mask_i);
    p4_valid_2m_q <= valid_i[p3_q.set_2m] &
                     ~clear_of(p3_q.set_2m, clear_pending_i, clear_row_i, clear_mask_i);
    p5_valid_4k_q <= valid_i[p4_q.set_4k] & ~p4_clear[0];
    p5_valid_2m_q <= valid_i[p4_q.set_2m] & ~p4_clear[1];
    p5_valid_1g_q <= valid_i[p4_q.set_1g] & ~p4_clear[2];
  end

  // 4 KiB and 2 MiB compares. Their filter check is made at P4 against the
  // slots as they will be at P5, so the pick finds it in a flop.
  probe_hit_t hit_4k;
  probe_hit_t hit_2m;
  row_data_t  row_2m;
  way_mask_t  first_2m;
  way_mask_t  covered_2m;

  assign hit_4k = probe_row(select_row(bank_rdata_i, p3_sel_q), p3_valid_4k_q, p3_q, Level4K);
  assign row_2m = select_row(bank_rdata_i, p4_sel_q);
  assign hit_2m = probe_row(row_2m, p4_valid_2m_q, p4_q, Level2M);

  always_comb begin
    first_2m = '0;
    if (hit_2m.hit) first_2m[hit_2m.way] = 1'b1;
    for (int w = 0; w < Ways; w++) begin
      covered_2m[w] = filtered(way_entry(row_2m, w), slot_valid_next_i, slot_scope_next_i);
    end
  end

  always_ff @(posedge clk_i) begin
    p5_covered_4k_q <= filtered(p4_hit_4k_q.entry, slot_valid_next_i, slot_scope_next_i);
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

  assign row_1g = select_row(bank_rdata_i, p5_sel_q);

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      match_1g[w] = p5_valid_1g_q[w] && way_entry(row_1g, w).level == Level1G &&
                    entry_match(way_entry(row_1g, w), p5_q.req.vpn, p5_q.req.ctx,
                                p5_q.shared_ids);
      clean_1g[w] = !filtered(way_entry(row_1g, w), slot_valid_i, slot_scope_i);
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
    rsp_d.epoch = epoch_i;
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

  assign p2.valid      = lookup_valid_i;
  assign p2.req        = lookup_req_i;
  assign p2.shared_ids = lookup_shared_i;
  assign p2.set_4k     = lookup_set_4k_i;
  assign p2.set_2m     = lookup_set_2m_i;
  assign p2.set_1g     = lookup_set_1g_i;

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

  // bank reads of P2, P3 and P4
  assign read_valid_o = {p4_q.valid, p3_q.valid, p2.valid};
  assign read_set_o   = {p4_q.set_1g, p3_q.set_2m, p2.set_4k};

`ifndef SYNTHESIS
  // every admitted lookup is answered four cycles after P2, once
  a_answer_at_p6 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> ##4 rsp_valid_o);
  a_answer_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> $past(lookup_valid_i, 4));

  // a hit returns an entry of a real page size, and a miss returns none
  a_rsp_hit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.hit |-> rsp_o.entry.level inside {Level4K, Level2M, Level1G});
  a_miss_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_o.hit |-> rsp_o.entry == '0 && rsp_o.way == '0);

  // a hit comes from the home set of its own page size
  a_hit_home_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.hit |->
      rsp_o.set == set_idx_t'(set_for_level(
    rsp_o.entry.vpn, rsp_o.entry.level
  )));
`endif

endmodule
