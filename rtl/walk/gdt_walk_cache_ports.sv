// Lookup and fill ports of the three walk caches. The VS cache has a lookup
// port of its own, and the GPA and G caches share one, because they look up
// the same guest physical page. Each port picks one waiting context per
// cycle, round-robin, and registers its probe. The caches compare the probe
// in the next cycle, and in the cycle after that the answer is turned into
// the context's next walk state. Promoted fills are taken one per cycle,
// round-robin among the cores.
module gdt_walk_cache_ports
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned NumCores = 4,
  parameter int unsigned NumCtx   = 8
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // scope applied by the walker leaf in this cycle
  input  logic                         scope_valid_i,
  // contexts
  input  logic        [    NumCtx-1:0] ctx_lookup_i,
  input  logic        [    NumCtx-1:0] ctx_look_vs_i,
  input  logic        [    NumCtx-1:0] ctx_look_g_i,
  input  tlb_ctx_t    [    NumCtx-1:0] ctx_tags_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  walk_info_t  [    NumCtx-1:0] ctx_info_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  walk_state_t [    NumCtx-1:0] ctx_walk_i,
  // answers, two cycles after the pick
  output logic                         vs_rsp_o,
  output logic                         g_rsp_o,
  output logic        [    NumCtx-1:0] vs_answer_o,
  output walk_state_t                  vs_walk_o,
  output logic        [    NumCtx-1:0] g_answer_o,
  output walk_state_t                  g_walk_o,
  output logic        [    NumCtx-1:0] direct_o,
  output logic                         gpa_cached_valid_o,
  output ctx_id_t                      gpa_cached_ctx_o,
  output vpn_t                         gpa_cached_page_o,
  output logic        [LevelWidth-1:0] gpa_cached_level_o,
  // VS cache lookup
  output logic                         vs_valid_o,
  input  logic                         vs_ready_i,
  output wc_entry_t                    vs_probe_o,
  output logic                         vs_mxr_o,
  input  logic                         vs_hit_i,
  input  wc_entry_t                    vs_entry_i,
  // GPA and G cache lookup
  output logic                         g_valid_o,
  input  logic                         g_ready_i,
  output wc_entry_t                    g_probe_o,
  output logic                         g_mxr_o,
  input  logic                         g_hit_i,
  input  wc_entry_t                    g_entry_i,
  output logic                         gpa_valid_o,
  input  logic                         gpa_ready_i,
  output wc_entry_t                    gpa_probe_o,
  input  logic                         gpa_hit_i,
  input  wc_entry_t                    gpa_entry_i,
  // promoted fills
  input  logic        [  NumCores-1:0] wc_fill_valid_i,
  output logic        [  NumCores-1:0] wc_fill_ready_o,
  input  wc_fill_t    [  NumCores-1:0] wc_fill_i,
  output logic                         vs_fill_valid_o,
  output logic                         g_fill_valid_o,
  output logic                         gpa_fill_valid_o,
  output wc_fill_t                     fill_o,
  input  logic                         vs_fill_ready_i,
  input  logic                         g_fill_ready_i,
  input  logic                         gpa_fill_ready_i
);

  localparam int unsigned CoreIdxWidth = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned CtxIdxWidth = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  typedef logic [CtxIdxWidth-1:0] ctx_idx_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  // A context makes one lookup at a time, the VS cache first.
  logic      [NumCtx-1:0] vs_want;
  logic      [NumCtx-1:0] vs_grant;
  ctx_idx_t               vs_idx;
  logic                   vs_pick;
  logic      [NumCtx-1:0] g_want;
  logic      [NumCtx-1:0] g_grant;
  ctx_idx_t               g_idx;
  logic                   g_pick;
  wc_entry_t              vs_probe;
  wc_entry_t              g_probe;
  logic                   vs_mxr;
  logic                   g_mxr;
  logic                   vs_picked_q;
  logic      [NumCtx-1:0] vs_pick_q;
  ctx_idx_t               vs_pick_idx_q;
  wc_entry_t              vs_probe_q;
  logic                   vs_mxr_q;
  logic                   g_picked_q;
  logic      [NumCtx-1:0] g_pick_q;
  ctx_idx_t               g_pick_idx_q;
  wc_entry_t              g_probe_q;
  logic                   g_mxr_q;
  logic                   gpa_skip_q;
  logic                   vs_fire;
  logic                   g_fire;
  logic                   vs_rsp_q;
  ctx_idx_t               vs_ctx_q;
  logic      [NumCtx-1:0] vs_asked_q;
  logic                   g_rsp_q;
  ctx_idx_t               g_ctx_q;
  logic      [NumCtx-1:0] g_asked_q;

  // A context is offered again only once its answer is applied. The one-hot
  // copies of the picks keep the index decode off the pick path.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic waiting;
      waiting = ctx_lookup_i[c] && !vs_pick_q[c] && !g_pick_q[c] && !vs_asked_q[c] && !g_asked_q[c];
      vs_want[c] = waiting && ctx_look_vs_i[c];
      g_want[c] = waiting && !ctx_look_vs_i[c] && ctx_look_g_i[c];
    end
  end

  gdt_rr_arb #(
    .N(NumCtx)
  ) u_vs_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (vs_want),
    .advance_i  (vs_pick),
    .grant_o    (vs_grant),
    .grant_idx_o(vs_idx)
  );

  gdt_rr_arb #(
    .N(NumCtx)
  ) u_g_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (g_want),
    .advance_i  (g_pick),
    .grant_o    (g_grant),
    .grant_idx_o(g_idx)
  );

  // No pick is made for a cache that a fill reaches in the next cycle,
  // because that cache refuses the compare then.
  assign vs_pick = running_q && (vs_want != '0) && !vs_fill_valid_o;
  assign g_pick  = running_q && (g_want != '0) && !g_fill_valid_o && !gpa_fill_valid_o;

  always_comb begin
    logic [NumCtx-1:0] ctx_mxr;
    for (int c = 0; c < NumCtx; c++) ctx_mxr[c] = ctx_info_i[c].g_mxr;
    vs_mxr = (vs_grant & ctx_mxr) != '0;
    g_mxr  = (g_grant & ctx_mxr) != '0;
  end

  // Probes are selected by the one-hot grants
  always_comb begin
    vs_probe = '0;
    g_probe  = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (vs_grant[c]) begin
        vs_probe.level = vs_probe.level | ctx_walk_i[c].vs_level;
        vs_probe.page  = vs_probe.page | ctx_info_i[c].vpn;
        vs_probe.virt  = vs_probe.virt | ctx_tags_i[c].virt;
        vs_probe.asid  = vs_probe.asid | ctx_tags_i[c].asid;
        vs_probe.vmid  = vs_probe.vmid | ctx_tags_i[c].vmid;
        vs_probe.core  = vs_probe.core | ctx_tags_i[c].core;
      end
      if (g_grant[c]) begin
        g_probe.page = g_probe.page | vpn_t'(ctx_walk_i[c].gpa[GpaWidth-1:PageOffWidth]);
        g_probe.vmid = g_probe.vmid | ctx_tags_i[c].vmid;
        g_probe.core = g_probe.core | ctx_tags_i[c].core;
      end
    end
    vs_probe.kind = WcVs;
    g_probe.kind  = WcG;
    g_probe.level = 2'd3;
    g_probe.virt  = 1'b1;
  end

  // Pick register. A scope applied in the pick cycle may restart the picked
  // walk, so that pick is dropped and the context asks again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vs_picked_q <= 1'b0;
      g_picked_q  <= 1'b0;
      vs_pick_q   <= '0;
      g_pick_q    <= '0;
    end else begin
      vs_picked_q <= vs_pick && !scope_valid_i;
      g_picked_q  <= g_pick && !scope_valid_i;
      vs_pick_q   <= vs_pick ? vs_grant : '0;
      g_pick_q    <= g_pick ? g_grant : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vs_pick) begin
      vs_pick_idx_q <= vs_idx;
      vs_probe_q    <= vs_probe;
      vs_mxr_q      <= vs_mxr;
    end
    if (g_pick) begin
      g_pick_idx_q <= g_idx;
      g_probe_q    <= g_probe;
      g_mxr_q      <= g_mxr;
      gpa_skip_q   <= ctx_walk_i[g_idx].g_final || ctx_walk_i[g_idx].g_write;
    end
  end

  // Compare. The GPA and G caches compare together. Table pages only: the
  // final page of a walk is never a GPA entry. A table page translated for
  // a store skips the GPA cache, whose entries were read for loads. A
  // compare refused by a scope is lost, and the context asks again.
  assign vs_valid_o = vs_picked_q;
  assign g_valid_o = g_picked_q && gpa_ready_i;
  assign gpa_valid_o = g_picked_q && g_ready_i && !gpa_skip_q;
  assign vs_fire = vs_picked_q && vs_ready_i;
  assign g_fire = g_picked_q && g_ready_i && gpa_ready_i;

  always_comb begin
    vs_probe_o       = vs_probe_q;
    g_probe_o        = g_probe_q;
    gpa_probe_o      = g_probe_q;
    gpa_probe_o.kind = WcGpa;
  end

  assign vs_mxr_o = vs_mxr_q;
  assign g_mxr_o  = g_mxr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vs_rsp_q   <= 1'b0;
      g_rsp_q    <= 1'b0;
      vs_asked_q <= '0;
      g_asked_q  <= '0;
    end else begin
      vs_rsp_q   <= vs_fire;
      g_rsp_q    <= g_fire;
      vs_asked_q <= vs_fire ? vs_pick_q : '0;
      g_asked_q  <= g_fire ? g_pick_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vs_fire) vs_ctx_q <= vs_pick_idx_q;
    if (g_fire) g_ctx_q <= g_pick_idx_q;
  end

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------
  assign vs_rsp_o = vs_rsp_q;
  assign g_rsp_o  = g_rsp_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      vs_answer_o[c] = vs_asked_q[c] && ctx_lookup_i[c];
      g_answer_o[c]  = g_asked_q[c] && ctx_lookup_i[c];
    end
  end

  // Walk state after an answer. A VS hit at level L resumes the walk at
  // level L - 1, and for a nested walk that table's guest physical page is
  // looked up next. A GPA hit gives the host page of the table, and a G hit
  // at level L resumes the G-stage walk at level L - 1.
  always_comb begin
    walk_info_t                  info;
    logic       [LevelWidth-1:0] vs_next;
    logic       [LevelWidth-1:0] g_next;
    pa_t                         table_addr;
    info       = ctx_info_i[vs_ctx_q];
    vs_walk_o  = ctx_walk_i[vs_ctx_q];
    vs_next    = vs_entry_i.level - 1'b1;
    table_addr = {vs_entry_i.ppn, walk_index(info.vpn, vs_next), {PteAddrLsbs{1'b0}}};
    if (vs_hit_i) begin
      vs_walk_o.vs_level   = vs_next;
      vs_walk_o.any_global = vs_walk_o.any_global || vs_entry_i.g;
      vs_walk_o.g_stage    = 1'b0;
      vs_walk_o.addr       = table_addr;
      if (walk_g_translated(info)) begin
        vs_walk_o.g_stage = 1'b1;
        vs_walk_o.g_final = 1'b0;
        vs_walk_o.g_level = 2'd3;
        vs_walk_o.gpa     = table_addr;
        vs_walk_o.addr    = g_root_addr(info.g_root_ppn, table_addr);
      end
    end

    g_walk_o = ctx_walk_i[g_ctx_q];
    g_next   = g_entry_i.level - 1'b1;
    if (gpa_hit_i) begin
      g_walk_o.g_stage = 1'b0;
      g_walk_o.addr    = {gpa_entry_i.ppn, g_walk_o.gpa[PageOffWidth-1:0]};
    end else if (g_hit_i) begin
      g_walk_o.g_level = g_next;
      g_walk_o.addr = {
        g_entry_i.ppn,
        g_walk_o.gpa[PageOffWidth+WalkIndexWidth*g_next+:WalkIndexWidth],
        {PteAddrLsbs{1'b0}}
      };
    end
  end

  // A context whose lookups all missed keeps its address and may issue in
  // the answer cycle, so a miss costs only the lookup cycle.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      direct_o[c] = (vs_answer_o[c] && !vs_hit_i && !ctx_look_g_i[c]) ||
                    (g_answer_o[c] && !gpa_hit_i && !g_hit_i);
    end
  end

  // a GPA hit joins the context's GPA record
  assign gpa_cached_valid_o = g_rsp_q && gpa_hit_i && ctx_lookup_i[g_ctx_q];
  assign gpa_cached_ctx_o   = ctx_id_t'(g_ctx_q);
  assign gpa_cached_page_o  = vpn_t'(ctx_walk_i[g_ctx_q].gpa[GpaWidth-1:PageOffWidth]);
  assign gpa_cached_level_o = gpa_entry_i.level;

  // ---------------------------------------------------------------------------
  // Fills
  // ---------------------------------------------------------------------------
  logic [    NumCores-1:0] fill_grant;
  logic [CoreIdxWidth-1:0] fill_core;
  logic                    fill_valid;

  gdt_rr_arb #(
    .N(NumCores)
  ) u_fill_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (wc_fill_valid_i),
    .advance_i  (fill_valid),
    .grant_o    (fill_grant),
    .grant_idx_o(fill_core)
  );

  assign fill_valid       = running_q && (wc_fill_valid_i != '0);
  assign fill_o           = wc_fill_i[fill_core];
  assign vs_fill_valid_o  = fill_valid && (fill_o.entry.kind == WcVs);
  assign g_fill_valid_o   = fill_valid && (fill_o.entry.kind == WcG);
  assign gpa_fill_valid_o = fill_valid && (fill_o.entry.kind == WcGpa);

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      wc_fill_ready_o[k] = running_q && fill_grant[k];
    end
  end

  // Answers are used for their level, PPN and G bit
  logic unused_answers;
  assign unused_answers = ^{vs_entry_i, gpa_entry_i, g_entry_i};

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> wc_fill_ready_o == '0);
  a_fill_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid |-> vs_fill_ready_i && g_fill_ready_i && gpa_fill_ready_i);
  a_one_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    wc_fill_ready_o & wc_fill_valid_i
  ));
  a_one_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(vs_pick && g_pick && (vs_idx == g_idx)));
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_check
    a_one_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {vs_pick_q[c], g_pick_q[c], vs_asked_q[c], g_asked_q[c]}
    ));
  end
  a_vs_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vs_picked_q |-> $onehot(vs_pick_q));
  a_g_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) g_picked_q |-> $onehot(g_pick_q));
  a_write_no_gpa :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g_rsp_q && ctx_walk_i[g_ctx_q].g_write |-> !gpa_hit_i);
  a_one_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (vs_answer_o & g_answer_o) == '0);
`endif

endmodule
