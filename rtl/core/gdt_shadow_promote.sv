// Promotion side of the shadow buffer. Four age matrices keep the ITLB
// inserts, DTLB inserts, slice records and walk-cache fills of the buffer's
// entries in retire order. Each L1 head is staged for one cycle before its
// L1 writes it, and slice records and fills wait in a register each until
// their port takes them.
module gdt_shadow_promote
  import gdt_pkg::*;
#(
  parameter int unsigned Entries = 16,
  parameter int unsigned CoreId  = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // streams of the entries
  input  logic [  Entries-1:0]              itlb_pending_i,
  input  logic [  Entries-1:0]              dtlb_pending_i,
  input  logic [  Entries-1:0]              slice_pending_i,
  input  logic [  Entries-1:0]              fill_pending_i,
  input  logic [  Entries-1:0]              itlb_push_i,
  input  logic [  Entries-1:0]              dtlb_push_i,
  input  logic [  Entries-1:0]              slice_push_i,
  input  logic [  Entries-1:0]              fill_push_i,
  input  logic [  Entries-1:0][Entries-1:0] itlb_order_i,
  input  logic [  Entries-1:0][Entries-1:0] dtlb_order_i,
  input  logic [  Entries-1:0][Entries-1:0] slice_order_i,
  output logic [  Entries-1:0]              itlb_head_o,
  output logic [  Entries-1:0]              dtlb_head_o,
  output logic [  Entries-1:0]              slice_head_o,
  output logic [  Entries-1:0]              fill_head_o,
  output logic                              prm_load_o,
  output logic                              fill_load_o,
  output logic [WalkFills-1:0]              fill_sent_o,

  // entries
  input tlb_entry_t                                entry_i     [Entries],
  input epoch_t                                    epoch_i     [Entries],
  input logic       [  Entries-1:0]                from_walk_i,
  input slice_id_t                                 slice_i     [Entries],
  input set_idx_t                                  set_i       [Entries],
  input way_t                                      way_i       [Entries],
  input logic       [  Entries-1:0][WalkFills-1:0] fill_valid_i,
  input wc_entry_t  [WalkFills-1:0]                fill_entry_i[Entries],

  // leaf scope of this cycle
  input logic   [Entries-1:0]                inv_hit_i,
  input logic   [Entries-1:0][WalkFills-1:0] fill_clean_i,
  input logic                                inv_valid_i,
  input epoch_t                              inv_epoch_i,

  // promotion ports
  output logic       itlb_ins_valid_o,
  output tlb_entry_t itlb_ins_entry_o,
  output logic       dtlb_ins_valid_o,
  output tlb_entry_t dtlb_ins_entry_o,
  output logic       prm_valid_o,
  input  logic       prm_ready_i,
  output promo_t     prm_o,
  output logic       wc_fill_valid_o,
  input  logic       wc_fill_ready_i,
  output wc_fill_t   wc_fill_o
);

  // stream order
  gdt_order_matrix #(
    .Entries(Entries)
  ) u_itlb_order (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .pending_i(itlb_pending_i),
    .push_i   (itlb_push_i),
    .order_i  (itlb_order_i),
    .head_o   (itlb_head_o)
  );

  gdt_order_matrix #(
    .Entries(Entries)
  ) u_dtlb_order (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .pending_i(dtlb_pending_i),
    .push_i   (dtlb_push_i),
    .order_i  (dtlb_order_i),
    .head_o   (dtlb_head_o)
  );

  gdt_order_matrix #(
    .Entries(Entries)
  ) u_slice_order (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .pending_i(slice_pending_i),
    .push_i   (slice_push_i),
    .order_i  (slice_order_i),
    .head_o   (slice_head_o)
  );

  // An entry joins the fill stream when it joins the slice stream, so the
  // slice order serves both.
  gdt_order_matrix #(
    .Entries(Entries)
  ) u_fill_order (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .pending_i(fill_pending_i),
    .push_i   (fill_push_i),
    .order_i  (slice_order_i),
    .head_o   (fill_head_o)
  );

  // L1 insert stage. The head entry is registered here and written into its
  // L1 in the next cycle, which the L1 never refuses. A head that a fence
  // cleans is not staged, and the L1 itself drops a staged entry that a fence
  // covers in the cycle of the write. The squash plays no part, because the
  // owner of a staged insert has retired.
  logic       itlb_stage_valid_q;
  logic       dtlb_stage_valid_q;
  tlb_entry_t itlb_stage_q;
  tlb_entry_t dtlb_stage_q;
  tlb_entry_t itlb_stage_next;
  tlb_entry_t dtlb_stage_next;

  always_comb begin
    itlb_stage_next = '0;
    dtlb_stage_next = '0;
    for (int i = 0; i < Entries; i++) begin
      itlb_stage_next = itlb_stage_next | (itlb_head_o[i] ? entry_i[i] : '0);
      dtlb_stage_next = dtlb_stage_next | (dtlb_head_o[i] ? entry_i[i] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itlb_stage_valid_q <= 1'b0;
      dtlb_stage_valid_q <= 1'b0;
    end else begin
      itlb_stage_valid_q <= (itlb_head_o & ~inv_hit_i) != '0;
      dtlb_stage_valid_q <= (dtlb_head_o & ~inv_hit_i) != '0;
    end
  end

  // only read under the valid bits
  always_ff @(posedge clk_i) begin
    itlb_stage_q <= itlb_stage_next;
    dtlb_stage_q <= dtlb_stage_next;
  end

  assign itlb_ins_valid_o = itlb_stage_valid_q;
  assign itlb_ins_entry_o = itlb_stage_q;
  assign dtlb_ins_valid_o = dtlb_stage_valid_q;
  assign dtlb_ins_entry_o = dtlb_stage_q;

  // Slice record register. A record already in it keeps the epoch it was
  // loaded with when a fence is applied, so a slice that has applied the
  // fence drops it as stale. Every owner's page selects the entry's source
  // slice, so the record always goes there: a fill for a walk result and a
  // touch of the set and way for an L2 hit.
  logic   prm_valid_q;
  promo_t prm_q;
  promo_t prm_next;
  logic   slice_head_clean;

  always_comb begin
    prm_next         = '0;
    slice_head_clean = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (slice_head_o[i]) begin
        prm_next.slice   = slice_i[i];
        prm_next.core    = core_id_t'(CoreId);
        prm_next.kind    = from_walk_i[i] ? PromoFill : PromoTouch;
        prm_next.entry   = entry_i[i];
        prm_next.set     = set_i[i];
        prm_next.way     = way_i[i];
        prm_next.epoch   = inv_valid_i ? inv_epoch_i : epoch_i[i];
        slice_head_clean = inv_hit_i[i];
      end
    end
  end

  assign prm_load_o = (|slice_head_o) && !slice_head_clean && (!prm_valid_q || prm_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_valid_q <= 1'b0;
    end else if (prm_load_o) begin
      prm_valid_q <= 1'b1;
    end else if (prm_ready_i) begin
      prm_valid_q <= 1'b0;
    end
  end

  // The data is taken whenever the register is free, so a fence that cleans
  // the head drives no enable. Only the valid bit depends on it.
  always_ff @(posedge clk_i) begin
    if (!prm_valid_q || prm_ready_i) prm_q <= prm_next;
  end

  assign prm_valid_o = prm_valid_q;
  assign prm_o       = prm_q;

  // Walk-cache fill register. The head entry sends its fills lowest first,
  // one per cycle, and a fill that a scope drops in the cycle it would be
  // sent is skipped, like a cleaned slice record.
  logic                 wc_valid_q;
  wc_fill_t             wc_q;
  wc_fill_t             wc_next;
  logic                 fill_head_clean;

  // The lowest fill of every entry is picked before the head is known, so
  // the head only steers one AND-OR into the register.
  logic [Entries-1:0][WalkFills-1:0] lowest_fill;
  wc_entry_t                         lowest_entry [Entries];
  logic [Entries-1:0]                lowest_clean;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      lowest_fill[i]  = '0;
      lowest_entry[i] = '0;
      for (int k = WalkFills - 1; k >= 0; k--) begin
        if (fill_valid_i[i][k]) begin
          lowest_fill[i]  = WalkFills'(1) << k;
          lowest_entry[i] = fill_entry_i[i][k];
        end
      end
      lowest_clean[i] = inv_hit_i[i] || ((lowest_fill[i] & fill_clean_i[i]) != '0);
    end
  end

  always_comb begin
    wc_next         = '0;
    fill_sent_o     = '0;
    fill_head_clean = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      wc_next.entry   = wc_next.entry | (fill_head_o[i] ? lowest_entry[i] : '0);
      wc_next.epoch   = wc_next.epoch |
                        (fill_head_o[i] ? (inv_valid_i ? inv_epoch_i : epoch_i[i]) : '0);
      fill_sent_o     = fill_sent_o | (fill_head_o[i] ? lowest_fill[i] : '0);
      fill_head_clean = fill_head_clean || (fill_head_o[i] && lowest_clean[i]);
    end
  end

  assign fill_load_o = (|fill_head_o) && !fill_head_clean && (!wc_valid_q || wc_fill_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wc_valid_q <= 1'b0;
    end else if (fill_load_o) begin
      wc_valid_q <= 1'b1;
    end else if (wc_fill_ready_i) begin
      wc_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!wc_valid_q || wc_fill_ready_i) wc_q <= wc_next;
  end

  assign wc_fill_valid_o = wc_valid_q;
  assign wc_fill_o       = wc_q;

`ifndef SYNTHESIS
  // what a fence cleaned at the head never reaches the stage
  logic itlb_cleaned_q;
  logic dtlb_cleaned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itlb_cleaned_q <= 1'b0;
      dtlb_cleaned_q <= 1'b0;
    end else begin
      itlb_cleaned_q <= (itlb_head_o & inv_hit_i) != '0;
      dtlb_cleaned_q <= (dtlb_head_o & inv_hit_i) != '0;
    end
  end

  a_cleaned_not_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(itlb_cleaned_q && itlb_ins_valid_o) && !(dtlb_cleaned_q && dtlb_ins_valid_o));
  a_itlb_stage_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (itlb_head_o == '0) |=> !itlb_ins_valid_o);
  a_dtlb_stage_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dtlb_head_o == '0) |=> !dtlb_ins_valid_o);
  a_prm_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prm_valid_o && !prm_ready_i |=> prm_valid_o && $stable(
    prm_o
  ));
  a_wc_fill_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wc_fill_valid_o && !wc_fill_ready_i |=> wc_fill_valid_o && $stable(
    wc_fill_o
  ));
  a_fill_sent_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_load_o |-> $onehot(fill_sent_o));
  a_fill_stream_follows_slice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_push_i & ~slice_push_i) == '0);
`endif

endmodule
