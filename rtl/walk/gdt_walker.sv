// PTE step unit shared by every walk context. It takes one PTE per cycle with
// the walk's state and fixed information, and one cycle later returns either
// the state for the next read or how the walk ended. A PTE is a VS-stage (or
// single-stage) PTE, or a G-stage PTE that translates a VS-stage table
// address or the final guest physical address, as the state says. We leave
// the per-access permission checks to the miss handler, because merged
// waiters differ in access type and privilege, and keep here only what holds
// for every access of the walk. A leaf that needs A or D under hardware A/D
// update either ends the walk with an update outcome, or, for a commit walk
// whose requester the leaf allows, asks for an AtomicCompare of that PTE.
module gdt_walker
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // PTE just read
  input logic                   step_valid_i,
  input ctx_id_t                step_ctx_i,
  // RSW bits 9:8 are for software and take no part in the walk
  /* verilator lint_off UNUSEDSIGNAL */
  input logic        [XLEN-1:0] step_pte_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                   step_error_i,
  input walk_state_t            step_state_i,
  // the root PPN only matters to the start of a walk
  /* verilator lint_off UNUSEDSIGNAL */
  input walk_info_t             step_info_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // outcome, one cycle later
  output logic                         done_valid_o,
  output ctx_id_t                      done_ctx_o,
  output logic                         done_end_o,
  output walk_state_t                  done_state_o,
  output walk_end_t                    done_result_o,
  output logic                         done_gleaf_valid_o,
  output vpn_t                         done_gleaf_page_o,
  output logic        [LevelWidth-1:0] done_gleaf_level_o,
  // walk-cache entry read by this step, tags left to the scheduler
  output logic                         done_fill_valid_o,
  output wc_entry_t                    done_fill_o,
  // AtomicCompare of the PTE just read, at the address in done_state_o
  output logic                         done_atomic_o,
  output logic        [      XLEN-1:0] done_pte_o,
  // A and D of the PTE with its update
  output logic        [           1:0] done_pte_new_o
);

  // PTE fields
  logic             pte_v;
  logic             pte_r;
  logic             pte_w;
  logic             pte_x;
  logic             pte_u;
  logic             pte_g;
  logic             pte_a;
  logic             pte_d;
  ppn_t             pte_ppn;
  logic [XLEN-1:54] pte_reserved;

  assign pte_v        = step_pte_i[0];
  assign pte_r        = step_pte_i[1];
  assign pte_w        = step_pte_i[2];
  assign pte_x        = step_pte_i[3];
  assign pte_u        = step_pte_i[4];
  assign pte_g        = step_pte_i[5];
  assign pte_a        = step_pte_i[6];
  assign pte_d        = step_pte_i[7];
  assign pte_ppn      = step_pte_i[53:10];
  assign pte_reserved = step_pte_i[XLEN-1:54];

  // checks
  walk_state_t           state;
  walk_info_t            info;
  logic                  g_translated;
  logic [LevelWidth-1:0] level;
  logic                  is_leaf;
  logic                  misaligned;
  logic                  needs_d;
  logic                  g_leaf_bad;
  logic                  bad_leaf;
  logic                  bad_pointer;
  logic                  page_fault;

  assign state        = step_state_i;
  assign info         = step_info_i;
  assign g_translated = walk_g_translated(info);
  assign level        = state.g_stage ? state.g_level : state.vs_level;
  assign is_leaf      = pte_r || pte_x;
  assign misaligned   = (pte_ppn & level_low_ppn(level)) != '0;

  // Reads of VS-stage tables are loads at the G-stage and never need D. The
  // G-stage leaf of a VS leaf's table page, translated for its update, is a
  // store and needs U and W.
  logic g_leaf_ad;
  logic leaf_flaw;
  logic ad_missing;

  assign needs_d    = state.g_write || (info.needs_d && (!state.g_stage || state.g_final));
  assign g_leaf_bad = !pte_u || (state.g_write ? !pte_w :
                                 (!state.g_final && !(pte_r || (info.g_mxr && pte_x))));
  assign leaf_flaw  = misaligned || (state.g_stage && g_leaf_bad);
  assign ad_missing = !pte_a || (needs_d && !pte_d);
  assign g_leaf_ad  = state.g_stage && !state.g_final && !state.g_write;
  assign bad_leaf   = leaf_flaw || (ad_missing && !info.ad);
  assign bad_pointer = pte_d || pte_a || pte_u || (level == '0);
  assign page_fault  = !pte_v || (pte_w && !pte_r) || (pte_reserved != '0) ||
                       (is_leaf ? bad_leaf : bad_pointer);

  // update point
  logic       update_point;
  ad_kind_e   ad_kind;
  tlb_entry_t judged;
  logic       requester_needs;

  assign update_point = is_leaf && ad_missing && info.ad;

  always_comb begin
    if (g_leaf_ad) ad_kind = AdTable;
    else if (state.g_stage && state.g_final) ad_kind = AdGLeaf;
    else ad_kind = AdVsLeaf;
  end

  always_comb begin
    judged         = '0;
    judged.virt    = info.virt;
    judged.perm    = state.g_stage ? state.vs_perm :
                     '{r: pte_r, w: pte_w, x: pte_x, u: pte_u, a: 1'b1, d: pte_d};
    judged.gperm   = '{r: pte_r, w: pte_w, x: pte_x};
    judged.vs_bare = state.g_stage && (info.mode == SatpBare);
  end

  assign requester_needs = info.commit && (ad_verdict(
    ad_kind, judged, info.access, info.priv, info.sum, info.mxr, info.g_mxr
  ) == AdNeeded);

  // addresses
  logic [LevelWidth-1:0] vs_next_level;
  logic [LevelWidth-1:0] g_next_level;
  ppn_t                  in_page;
  ppn_t                  page_ppn;
  pa_t                   vs_table;
  pa_t                   g_table;
  pa_t                   final_gpa;
  logic [LevelWidth-1:0] combined_level;

  assign vs_next_level = state.vs_level - 1'b1;
  assign g_next_level  = state.g_level - 1'b1;
  assign vs_table      = {pte_ppn, walk_index(info.vpn, vs_next_level), {PteAddrLsbs{1'b0}}};
  assign g_table = {
    pte_ppn,
    state.gpa[PageOffWidth+WalkIndexWidth*g_next_level+:WalkIndexWidth],
    {PteAddrLsbs{1'b0}}
  };

  // A superpage leaf takes the page bits below its level from the address it
  // translates, which also splits a 512 GiB leaf.
  assign in_page   = state.g_stage ? state.gpa[PaWidth-1:PageOffWidth] : ppn_t'(info.vpn);
  assign page_ppn  = pte_ppn | (in_page & level_low_ppn(level));
  assign final_gpa = {page_ppn, {PageOffWidth{1'b0}}};
  assign combined_level = (state.vs_level < state.g_level) ? state.vs_level : state.g_level;

  // Guest fences by VA compare the entry by its VS-stage leaf. A VS-stage
  // leaf of 512 GiB has no entry size to be fenced by, so such a walk is
  // answered but never cached, whatever the G-stage leaf.
  logic [LevelWidth-1:0] vs_leaf_level;

  assign vs_leaf_level = (info.mode == SatpBare) ? combined_level : state.vs_level;

  // The leaf translation, which a finished walk and an update outcome share.
  // A G-stage leaf ends a nested walk and combines both leaves, and a
  // VS-stage or single-stage leaf ends the others.
  walk_end_t leaf;

  always_comb begin
    leaf       = '0;
    leaf.cause = CauseNone;
    if (state.g_stage) begin
      leaf.level   = entry_level(combined_level);
      leaf.vs_level = entry_level(vs_leaf_level);
      leaf.ppn     = page_ppn & ~level_low_ppn(entry_level(combined_level));
      leaf.perm    = state.vs_perm;
      leaf.perm.a  = 1'b1;
      leaf.perm.d  = state.vs_perm.d && pte_d;
      leaf.gperm   = '{r: pte_r, w: pte_w, x: pte_x};
      leaf.vs_bare = info.mode == SatpBare;
      leaf.g       = state.any_global;
      leaf.gpa     = state.gpa;
      leaf.huge_leaf    = vs_leaf_level == 2'd3;
    end else begin
      leaf.level = entry_level(state.vs_level);
      leaf.vs_level = entry_level(state.vs_level);
      leaf.ppn   = page_ppn & ~level_low_ppn(entry_level(state.vs_level));
      leaf.perm  = '{r: pte_r, w: pte_w, x: pte_x, u: pte_u, a: 1'b1, d: pte_d};
      leaf.gperm = info.virt ? '1 : '0;
      leaf.g     = state.any_global || pte_g;
      leaf.gpa   = info.virt ? final_gpa : '0;
      leaf.huge_leaf  = state.vs_level == 2'd3;
    end
  end

  // outcome
  logic        step_end;
  walk_state_t next_state;
  walk_end_t   result;
  logic        gleaf;
  logic        fill_valid;
  wc_entry_t   fill;
  logic        atomic;
  logic        vs_first;

  // A fault in the G-stage translation of the final page comes after the
  // VS-stage leaf, so it carries that leaf: the miss handler answers a page
  // fault to a waiter the leaf refuses. Other faults carry no leaf (A clear).
  always_comb begin
    step_end   = 1'b0;
    next_state = state;
    result     = '0;
    gleaf      = 1'b0;
    fill_valid = 1'b0;
    fill       = '0;
    atomic     = 1'b0;
    vs_first   = 1'b0;
    next_state.write_ok = 1'b0;
    result.cause = CauseLoadPage;
    if (state.g_stage && (state.g_final || state.g_write)) begin
      result.perm    = state.vs_perm;
      result.perm.a  = 1'b1;
      result.vs_bare = info.mode == SatpBare;
    end

    if (step_error_i) begin
      step_end     = 1'b1;
      result.fault = 1'b1;
      result.cause = CauseLoadAccess;
    end else if (page_fault) begin
      step_end     = 1'b1;
      result.fault = 1'b1;
      if (state.g_stage) begin
        result.cause    = CauseLoadGuestPage;
        result.implicit = !state.g_final;
        result.gpa      = state.gpa;
      end
    end else if (state.g_stage && !is_leaf) begin
      next_state.g_level = g_next_level;
      next_state.addr    = g_table;
      fill_valid         = state.g_final;
      fill.kind          = WcG;
      fill.level         = state.g_level;
      fill.page          = state.gpa[GpaWidth-1:PageOffWidth] & wc_level_mask(state.g_level);
      fill.virt          = 1'b1;
      fill.ppn           = pte_ppn;
    end else if (update_point && requester_needs) begin
      // A VS leaf of a nested walk is written only after its table page has
      // been translated for a store, so the walk goes through the G-stage
      // once more and then reads the leaf again.
      // The G leaf goes into the GPA record when it is read again after its
      // update, so it is not added twice.
      vs_first = !state.g_stage && g_translated && !state.write_ok;
      atomic   = !vs_first;
      if (vs_first) begin
        next_state.g_stage = 1'b1;
        next_state.g_final = 1'b0;
        next_state.g_write = 1'b1;
        next_state.g_level = 2'd3;
        next_state.addr    = g_root_addr(info.g_root_ppn, state.gpa);
        next_state.vs_perm = '{r: pte_r, w: pte_w, x: pte_x, u: pte_u, a: pte_a, d: pte_d};
      end
    end else if (update_point) begin
      // a G-stage leaf of a table page carries the VS-stage leaf alone
      step_end = 1'b1;
      gleaf    = state.g_stage && !state.g_write;
      if (!state.g_stage || state.g_final) result = leaf;
      result.update  = 1'b1;
      result.ad_kind = ad_kind;
      result.cause   = CauseNone;
    end else if (state.g_stage) begin
      gleaf = !state.g_write;
      if (state.g_write) begin
        next_state.g_stage  = 1'b0;
        next_state.g_write  = 1'b0;
        next_state.write_ok = 1'b1;
        next_state.addr     = {page_ppn, state.gpa[PageOffWidth-1:0]};
      end else if (state.g_final) begin
        step_end = 1'b1;
        result   = leaf;
      end else begin
        next_state.g_stage = 1'b0;
        next_state.addr    = {page_ppn, state.gpa[PageOffWidth-1:0]};
        fill_valid         = 1'b1;
        fill.kind          = WcGpa;
        fill.level         = state.g_level;
        fill.page          = state.gpa[GpaWidth-1:PageOffWidth];
        fill.virt          = 1'b1;
        fill.ppn           = page_ppn;
        fill.gperm         = '{r: pte_r, w: pte_w, x: pte_x};
      end
    end else if (!is_leaf) begin
      next_state.vs_level   = vs_next_level;
      next_state.any_global = state.any_global || pte_g;
      next_state.addr       = vs_table;
      fill_valid            = 1'b1;
      fill.kind             = WcVs;
      fill.level            = state.vs_level;
      fill.page             = info.vpn & wc_level_mask(state.vs_level);
      fill.g                = state.any_global || pte_g;
      fill.ppn              = pte_ppn;
      if (g_translated && gpa_too_wide(vs_table)) begin
        step_end        = 1'b1;
        result.fault    = 1'b1;
        result.cause    = CauseLoadGuestPage;
        result.implicit = 1'b1;
        result.gpa      = vs_table;
        fill_valid      = 1'b0;
      end else if (g_translated) begin
        next_state.g_stage = 1'b1;
        next_state.g_final = 1'b0;
        next_state.g_level = 2'd3;
        next_state.gpa     = vs_table;
        next_state.addr    = g_root_addr(info.g_root_ppn, vs_table);
      end
    end else if (g_translated) begin
      if (gpa_too_wide(final_gpa)) begin
        step_end     = 1'b1;
        result.fault = 1'b1;
        result.cause = CauseLoadGuestPage;
        result.gpa   = final_gpa;
        result.perm  = '{r: pte_r, w: pte_w, x: pte_x, u: pte_u, a: pte_a, d: pte_d};
      end else begin
        next_state.g_stage    = 1'b1;
        next_state.g_final    = 1'b1;
        next_state.g_level    = 2'd3;
        next_state.gpa        = final_gpa;
        next_state.addr       = g_root_addr(info.g_root_ppn, final_gpa);
        next_state.any_global = state.any_global || pte_g;
        next_state.vs_perm    = '{r: pte_r, w: pte_w, x: pte_x, u: pte_u, a: pte_a, d: pte_d};
      end
    end else begin
      step_end = 1'b1;
      result   = leaf;
    end
  end

  // Only A and D of the updated PTE leave, because the rest is the PTE as read
  localparam int unsigned PteALsb = 6;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [XLEN-1:0] pte_new;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pte_new = pte_updated(step_pte_i, needs_d);

  // outcome register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
    end else begin
      done_valid_o <= step_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      done_ctx_o         <= step_ctx_i;
      done_end_o         <= step_end;
      done_state_o       <= next_state;
      done_result_o      <= result;
      done_gleaf_valid_o <= gleaf;
      done_gleaf_page_o  <= state.gpa[GpaWidth-1:PageOffWidth];
      done_gleaf_level_o <= state.g_level;
      done_fill_valid_o  <= fill_valid;
      done_fill_o        <= fill;
      done_atomic_o      <= atomic;
      done_pte_o         <= step_pte_i;
      done_pte_new_o     <= pte_new[PteALsb+:2];
    end
  end

`ifndef SYNTHESIS
  a_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |=> done_valid_o);
  a_leaf_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_end_o && !done_result_o.fault |->
    (done_result_o.ppn & level_low_ppn(
    done_result_o.level
  )) == '0);
  a_leaf_accessed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_end_o && !done_result_o.fault && !done_result_o.update |->
    done_result_o.perm.a && (done_result_o.vs_bare || done_result_o.perm.r || done_result_o.perm.x));
  // a guest entry is never larger than its VS-stage leaf
  a_vs_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_end_o && !done_result_o.fault |->
    done_result_o.vs_level >= done_result_o.level);
  // a G leaf is readable or executable, so gperm is never empty for a guest
  a_gperm_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_end_o && !done_result_o.fault |->
    (done_result_o.gperm == '0) || done_result_o.gperm.r || done_result_o.gperm.x);
  a_fault_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_end_o && done_result_o.fault |->
    done_result_o.cause inside {CauseLoadPage, CauseLoadGuestPage, CauseLoadAccess});
  a_implicit_guest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_end_o && done_result_o.implicit |->
    done_result_o.fault && (done_result_o.cause == CauseLoadGuestPage));
  a_gleaf_in_g_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && gleaf |-> info.virt && state.g_stage);
  a_single_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && !info.virt |-> !state.g_stage);
  a_fill_not_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_fill_valid_o |-> !done_end_o);
  a_update_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_end_o && done_result_o.update |->
    !done_result_o.fault && (done_result_o.cause == CauseNone));
  a_atomic_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && atomic |-> info.ad && info.commit && is_leaf && ad_missing);
  a_atomic_not_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_atomic_o |-> !done_end_o && !done_fill_valid_o);
  a_write_nested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && (state.g_write || state.write_ok) |->
    info.ad && info.commit && g_translated && (info.mode != SatpBare));
  a_gpa_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && state.g_stage |-> !gpa_too_wide(
    state.gpa
  ));
`endif

endmodule
