// Results of the walk contexts. Each context keeps the walk-cache entries its
// walk has read from memory, tagged with the walk's context, and drops any
// that a scope covers or that a restart makes stale. One finished or dropped
// context per cycle is picked round-robin, and its result goes out with
// those entries to every miss entry it serves.
module gdt_walk_results
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned NumCtx = 8
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  // fill records
  input  logic      [NumCtx-1:0]                                   clear_i,
  input  logic      [NumCtx-1:0]                                   take_i,
  input  wc_entry_t                                                entry_i,
  input  logic      [NumCtx-1:0]                                   gpa_cached_i,
  input  logic                                                     scope_valid_i,
  input  scope_t                                                   scope_i,
  // contexts
  input  logic      [NumCtx-1:0]                                   ctx_send_i,
  input  logic      [NumCtx-1:0]                                   ctx_drop_i,
  input  logic      [NumCtx-1:0]                                   ctx_nested_i,
  input  logic      [NumCtx-1:0][MaxCores-1:0][MaxMissEntries-1:0] ctx_targets_i,
  input  vpn_t      [NumCtx-1:0]                                   ctx_vpn_i,
  input  tlb_ctx_t  [NumCtx-1:0]                                   ctx_tags_i,
  input  walk_end_t [NumCtx-1:0]                                   ctx_result_i,
  input  epoch_t    [NumCtx-1:0]                                   ctx_epoch_i,
  output logic      [NumCtx-1:0]                                   sent_o,
  output logic                                                     walk_rsp_valid_o,
  output walk_rsp_t                                                walk_rsp_o
);

  localparam int unsigned CtxIdxWidth = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  typedef logic [CtxIdxWidth-1:0] ctx_idx_t;

  // A nested walk keeps its deepest VS-stage entry, the GPA entry of its
  // last table page and the deepest G-stage entry of its final page, one
  // slot each. Any other walk keeps its VS-stage entries by level.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wc_entry_t fill_tagged(wc_entry_t fill, tlb_ctx_t ctx);
    wc_entry_t result;
    result      = fill;
    result.core = ctx.core;
    result.vmid = ctx.virt ? ctx.vmid : '0;
    if (fill.kind == WcVs) begin
      result.virt = ctx.virt;
      result.asid = ctx.asid;
    end
    return result;
  endfunction

  function automatic int unsigned fill_slot(wc_entry_t fill, logic nested);
    int unsigned slot;
    if (!nested) begin
      slot = int'(fill.level) - 1;
    end else begin
      case (fill.kind)
        WcVs:    slot = 0;
        WcGpa:   slot = 1;
        default: slot = 2;
      endcase
    end
    return slot;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Fill records
  // ---------------------------------------------------------------------------
  logic      [WalkFills-1:0] fill_valid_q[NumCtx];
  logic      [WalkFills-1:0] fill_valid_d[NumCtx];
  wc_entry_t [WalkFills-1:0] fill_q      [NumCtx];
  wc_entry_t [WalkFills-1:0] fill_d      [NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      wc_entry_t   read;
      int unsigned slot;

      fill_valid_d[c] = fill_valid_q[c];
      fill_d[c]       = fill_q[c];
      read            = fill_tagged(entry_i, ctx_tags_i[c]);
      slot            = fill_slot(read, ctx_nested_i[c]);

      // a GPA hit makes a cached page the last table page
      if (gpa_cached_i[c]) fill_valid_d[c][1] = 1'b0;

      for (int f = 0; f < WalkFills; f++) begin
        if (scope_valid_i && wc_scope_match(scope_i, fill_q[c][f])) fill_valid_d[c][f] = 1'b0;
      end

      // A read that the scope of its cycle covers takes its slot but stays
      // invalid, which keeps the scope compare off the data enables.
      if (take_i[c]) begin
        fill_valid_d[c][slot] = !(scope_valid_i && wc_scope_match(scope_i, read));
        fill_d[c][slot]       = read;
      end

      if (clear_i[c]) fill_valid_d[c] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) fill_valid_q[c] <= '0;
    end else begin
      fill_valid_q <= fill_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_q <= fill_d;
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic      [NumCtx-1:0] send_grant;
  ctx_idx_t               send_idx;
  logic                   send;
  walk_rsp_t              send_rsp;
  walk_end_t              result;

  gdt_rr_arb #(
    .N(NumCtx)
  ) u_send_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (ctx_send_i),
    .advance_i  (1'b1),
    .grant_o    (send_grant),
    .grant_idx_o(send_idx)
  );

  assign send   = ctx_send_i != '0;
  assign sent_o = send ? send_grant : '0;
  assign result = ctx_result_i[send_idx];

  always_comb begin
    send_rsp               = '0;
    send_rsp.targets       = ctx_targets_i[send_idx];
    send_rsp.dropped       = ctx_drop_i[send_idx];
    send_rsp.fault         = !ctx_drop_i[send_idx] && result.fault;
    send_rsp.cause         = send_rsp.fault ? result.cause : CauseNone;
    send_rsp.implicit      = send_rsp.fault && result.implicit;
    send_rsp.gpa           = ctx_drop_i[send_idx] ? '0 : result.gpa;
    send_rsp.epoch         = ctx_epoch_i[send_idx];
    send_rsp.update        = !ctx_drop_i[send_idx] && !result.fault && result.update;
    send_rsp.ad_kind       = result.ad_kind;
    send_rsp.huge_leaf          = result.huge_leaf;
    send_rsp.fills.valid   = send_rsp.dropped || send_rsp.fault || send_rsp.update ? '0 :
                             fill_valid_q[send_idx];
    send_rsp.fills.entry   = fill_q[send_idx];
    send_rsp.entry.level   = result.level;
    send_rsp.entry.vs_level = result.vs_level;
    send_rsp.entry.vpn     = ctx_vpn_i[send_idx] & level_mask(send_rsp.entry.level);
    send_rsp.entry.virt    = ctx_tags_i[send_idx].virt;
    send_rsp.entry.asid    = ctx_tags_i[send_idx].asid;
    send_rsp.entry.vmid    = ctx_tags_i[send_idx].vmid;
    send_rsp.entry.core    = ctx_tags_i[send_idx].core;
    send_rsp.entry.g       = result.g;
    send_rsp.entry.ppn     = result.ppn;
    send_rsp.entry.perm    = result.perm;
    send_rsp.entry.gperm   = result.gperm;
    send_rsp.entry.vs_bare = result.vs_bare;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) walk_rsp_valid_o <= 1'b0;
    else walk_rsp_valid_o <= send;
  end

  always_ff @(posedge clk_i) begin
    if (send) walk_rsp_o <= send_rsp;
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumCtx; c++) begin : g_check
    a_fill_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_q[c][0] && ctx_nested_i[c] |-> fill_q[c][0].kind == WcVs);
    a_clear_wins :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i[c] |=> fill_valid_q[c] == '0);
  end
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !walk_rsp_valid_o);
  a_rsp_has_targets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_o |-> walk_rsp_o.targets != '0);
  a_rsp_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_o |-> !(walk_rsp_o.dropped && walk_rsp_o.fault));
  a_no_fill_on_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_o && (walk_rsp_o.fault || walk_rsp_o.dropped || walk_rsp_o.update) |->
    walk_rsp_o.fills.valid == '0);
  a_update_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_o && walk_rsp_o.update |-> !walk_rsp_o.fault && !walk_rsp_o.dropped);
`endif

endmodule
