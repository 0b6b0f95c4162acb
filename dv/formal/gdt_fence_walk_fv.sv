// Fence harness of the walk scheduler: free walk requests, walk-cache fills,
// PTE reads and scopes, with the walker replaced by a free step unit that
// keeps the walker's contract. One symbolic scope S with epoch E is followed.
// Data read before S carries a mark in the top address or PPN bits: one for
// VS-stage and single-stage data, one for G-stage data, and a third for data
// read through a G-stage leaf that S would cover as a scope by guest
// physical address. The step unit passes every mark on to everything it
// derives from a marked state. From the cycle after the scheduler applies
// S, every walk result or fill record that S covers and that carries a mark
// of data S reaches must have an epoch older than E, and no walk cache may
// hold or take a marked entry that S covers.
module gdt_fence_walk_fv
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t    Cfg        = FormalCfg,
  parameter int unsigned EpochStart = 0,     // leaf epoch after reset
  parameter int unsigned Contexts   = Cfg.WalkContexts
) (
  input  logic                    clk_i,
  // walk requests, one per core
  input  logic       [1:0]        req_valid_i,
  input  logic       [1:0][2:0]   req_page_i,
  input  logic       [1:0][2:0]   req_ctx_i,        // virt, asid[0], vmid[0]
  input  logic       [1:0]        req_miss_i,
  input  logic       [1:0][1:0]   req_mode_i,       // Sv39, Sv48, Bare or refused
  input  logic       [1:0]        req_nested_i,     // hgatp Sv48x4, else Bare
  input  logic       [1:0]        req_needs_d_i,
  input  logic       [1:0]        req_gmxr_i,
  input  logic       [1:0][1:0]   req_root_i,
  input  logic       [1:0][MaxMissEntries-1:0] miss_live_i,
  // walk-cache fills, one port per core
  input  logic       [1:0]        fill_valid_i,
  input  logic       [1:0][1:0]   fill_kind_i,
  input  logic       [1:0][1:0]   fill_level_i,
  input  logic       [1:0][2:0]   fill_page_i,
  input  logic       [1:0][2:0]   fill_ctx_i,       // virt, asid[0], vmid[0]
  input  logic       [1:0]        fill_g_i,
  input  logic       [1:0][1:0]   fill_ppn_i,
  input  gperm_t     [1:0]        fill_gperm_i,
  input  logic       [1:0][4:0]   fill_epoch_offset_i,  // epoch minus (leaf epoch - 16)
  // tree
  input  logic                    inv_valid_i,
  input  logic                    inv_last_i,
  input  scope_kind_e             inv_kind_i,
  input  logic       [2:0]        inv_page_i,
  input  logic       [2:0]        inv_tags_i,       // virt, asid[0], vmid[0]
  input  logic                    ack_ready_i,
  // memory
  input  logic                    rd_req_ready_i,
  input  logic                    rd_rsp_valid_i,
  input  logic [((Contexts > 1) ? $clog2(Contexts) : 1)-1:0] rd_rsp_ctx_i,
  input  logic                    rd_rsp_error_i,
  // step unit
  input  logic                    pte_leaf_i,
  input  logic                    pte_fault_i,
  input  logic       [1:0]        pte_ppn_i,
  input  logic                    pte_g_i,
  input  perm_t                   pte_perm_i,
  input  gperm_t                  pte_gperm_i,
  // symbolic scope S and epoch E, constant after reset
  input  scope_kind_e             fence_kind_i,
  input  logic       [2:0]        fence_page_i,
  input  logic       [2:0]        fence_tags_i,
  input  epoch_t                  fence_epoch_i
);

  // Three contexts let a finished result wait two cycles for the result
  // port, so a scope that misses it can follow one that covered it
  function automatic gdt_cfg_t with_contexts(gdt_cfg_t cfg, int unsigned contexts);
    gdt_cfg_t result;
    result              = cfg;
    result.WalkContexts = contexts;
    return result;
  endfunction

  localparam gdt_cfg_t    WalkCfg     = with_contexts(Cfg, Contexts);
  localparam int unsigned NumCores    = Cfg.NumCores;
  localparam int unsigned NumCtx      = WalkCfg.WalkContexts;
  localparam int unsigned EpochSpread = 16;
  localparam int unsigned VsMark      = PpnWidth - 1;
  localparam int unsigned GMark       = PpnWidth - 2;
  localparam int unsigned GpaMark     = PpnWidth - 3;
  localparam int unsigned VsLeafTag   = PpnWidth - 5;  // VS-stage leaf of a translation
  localparam int unsigned VsAddr      = PaWidth - 1;
  localparam int unsigned GAddr       = PaWidth - 2;
  localparam int unsigned GpaAddr     = PaWidth - 3;

  `include "gdt_fv_reset.svh"

  // ---------------------------------------------------------------------------
  // Leaf epoch and the symbolic fence
  // ---------------------------------------------------------------------------
  `include "gdt_fv_fence.svh"
  `include "gdt_fv_entry.svh"

  logic      apply_fence;
  logic      before_q;
  inv_flit_t inv_flit;

  assign apply_fence = inv_valid_i && (flit_epoch == fence_epoch_i);
  // data read in this cycle or earlier still counts as read before S
  assign before_q    = !applied_q;

  always_comb begin
    inv_flit       = '0;
    inv_flit.kind  = FlitScope;
    inv_flit.last  = inv_last_i;
    inv_flit.epoch = flit_epoch;
    inv_flit.scope = apply_fence ? fence_scope : make_scope(inv_kind_i, inv_page_i, inv_tags_i);
  end


  // ---------------------------------------------------------------------------
  // Requests and fills
  // ---------------------------------------------------------------------------
  function automatic logic [3:0] mode_of(logic [1:0] code);
    case (code)
      2'd0:    return SatpSv39;
      2'd1:    return SatpSv48;
      2'd2:    return SatpBare;
      default: return 4'd5;
    endcase
  endfunction

  walk_req_t [NumCores-1:0] walk_req;
  wc_fill_t  [NumCores-1:0] wc_fill;
  walk_req_t [NumCores-1:0] req_new;
  wc_fill_t  [NumCores-1:0] fill_new;
  walk_req_t [NumCores-1:0] req_q;
  logic      [NumCores-1:0] req_wait_q;
  wc_fill_t  [NumCores-1:0] fill_q;
  logic      [NumCores-1:0] fill_wait_q;

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      req_new[k]            = '0;
      req_new[k].core       = core_id_t'(k);
      req_new[k].miss       = miss_id_t'(req_miss_i[k]);
      req_new[k].vpn        = vpn_t'(req_page_i[k]);
      req_new[k].ctx.virt   = req_ctx_i[k][2];
      req_new[k].ctx.asid   = asid_t'(req_ctx_i[k][1]);
      req_new[k].ctx.vmid   = req_ctx_i[k][2] ? vmid_t'(req_ctx_i[k][0]) : '0;
      req_new[k].ctx.core   = core_id_t'(k);
      req_new[k].needs_d    = req_needs_d_i[k];
      req_new[k].mode       = mode_of(req_mode_i[k]);
      req_new[k].root_ppn   = ppn_t'(req_root_i[k]);
      req_new[k].g_mode     = req_nested_i[k] ? HgatpSv48x4 : SatpBare;
      req_new[k].g_root_ppn = ppn_t'({req_root_i[k], 2'b00});
      req_new[k].g_mxr      = req_gmxr_i[k];

      // An epoch older than E marks data read before S. A G-stage
      // translation lies behind every guest VS entry and every GPA entry.
      fill_new[k]             = '0;
      fill_new[k].epoch       = epoch_t'(epoch_q - EpochSpread + fill_epoch_offset_i[k]);
      fill_new[k].entry.kind  = wc_kind_e'(fill_kind_i[k]);
      fill_new[k].entry.level = fill_level_i[k];
      fill_new[k].entry.page  = vpn_t'(fill_page_i[k]);
      fill_new[k].entry.virt  = fill_ctx_i[k][2] || (fill_kind_i[k] != 2'(WcVs));
      fill_new[k].entry.asid  = (fill_kind_i[k] == 2'(WcVs)) ? asid_t'(fill_ctx_i[k][1]) : '0;
      fill_new[k].entry.vmid  = fill_new[k].entry.virt ? vmid_t'(fill_ctx_i[k][0]) : '0;
      fill_new[k].entry.g     = fill_g_i[k] && (fill_kind_i[k] == 2'(WcVs));
      fill_new[k].entry.core  = core_id_t'(k);
      fill_new[k].entry.ppn   = ppn_t'(fill_ppn_i[k]);
      fill_new[k].entry.gperm = (fill_kind_i[k] == 2'(WcGpa)) ? fill_gperm_i[k] : '0;
      if (epoch_stale(fill_new[k].epoch, fence_epoch_i)) begin
        fill_new[k].entry.ppn[VsMark]  = fill_new[k].entry.kind == WcVs;
        fill_new[k].entry.ppn[GMark]   = fill_new[k].entry.kind != WcVs;
        fill_new[k].entry.ppn[GpaMark] =
          (fill_new[k].entry.kind == WcVs) ? fill_new[k].entry.virt :
          (fill_new[k].entry.kind == WcGpa) &&
          (((vpn_t'(fill_page_i[k]) ^ fence_scope.vpn) & wc_level_mask(fill_level_i[k])) == '0);
      end

      // a waiting request or fill keeps its value, epoch included
      walk_req[k] = req_wait_q[k] ? req_q[k] : req_new[k];
      wc_fill[k]  = fill_wait_q[k] ? fill_q[k] : fill_new[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Walk scheduler
  // ---------------------------------------------------------------------------
  logic        [NumCores-1:0] walk_req_ready;
  logic                       walk_rsp_valid;
  walk_rsp_t                  walk_rsp;
  logic        [NumCores-1:0] wc_fill_ready;
  logic                       ack_valid;
  inv_flit_t                  ack_flit;
  logic                       rd_req_valid;
  ctx_id_t                    rd_req_ctx;
  pa_t                        rd_req_addr;
  logic                       rd_req_spec;
  logic                       step_valid;
  ctx_id_t                    step_ctx;
  logic        [XLEN-1:0]     step_pte;
  logic                       step_error;
  walk_state_t                step_state;
  walk_info_t                 step_info;
  logic                       done_valid_q;
  ctx_id_t                    done_ctx_q;
  logic                       done_end_q;
  walk_state_t                done_state_q;
  walk_end_t                  done_result_q;
  logic                       done_gleaf_valid_q;
  vpn_t                       done_gleaf_page_q;
  logic        [LevelWidth-1:0] done_gleaf_level_q;
  logic                       done_fill_valid_q;
  wc_entry_t                  done_fill_q;
  logic        [NumCores-1:0][MaxMissEntries-1:0] miss_live;
  // A/D update is off (ctrl_i is zero), so no AtomicCompare is asked for
  logic                       at_req_valid;
  logic                       at_req_spec;
  ctx_id_t                    at_req_ctx;
  pa_t                        at_req_addr;
  logic        [XLEN-1:0]     at_req_compare;
  logic        [XLEN-1:0]     at_req_swap;

  always_comb begin
    for (int k = 0; k < NumCores; k++) miss_live[k] = miss_live_i[k];
  end

  gdt_walk_scheduler #(
    .Cfg(WalkCfg)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctrl_i            ('0),
    .retire_ptr_i      ('0),
    .walk_req_valid_i  (req_valid_i),
    .walk_req_ready_o  (walk_req_ready),
    .walk_req_i        (walk_req),
    .miss_live_i       (miss_live),
    .miss_nonspec_i    ('0),
    .walk_rsp_valid_o  (walk_rsp_valid),
    .walk_rsp_o        (walk_rsp),
    .wc_fill_valid_i   (fill_valid_i),
    .wc_fill_ready_o   (wc_fill_ready),
    .wc_fill_i         (wc_fill),
    .inv_valid_i       (inv_valid_i),
    .inv_flit_i        (inv_flit),
    .ack_valid_o       (ack_valid),
    .ack_ready_i       (ack_ready_i),
    .ack_flit_o        (ack_flit),
    .rd_req_valid_o    (rd_req_valid),
    .rd_req_ready_i    (rd_req_ready_i),
    .rd_req_ctx_o      (rd_req_ctx),
    .rd_req_addr_o     (rd_req_addr),
    .rd_req_spec_o     (rd_req_spec),
    .rd_rsp_valid_i    (rd_rsp_valid_i),
    .rd_rsp_ctx_i      (ctx_id_t'(rd_rsp_ctx_i)),
    .rd_rsp_data_i     ('0),
    .rd_rsp_error_i    (rd_rsp_error_i),
    .at_req_valid_o    (at_req_valid),
    .at_req_ready_i    (1'b0),
    .at_req_spec_o     (at_req_spec),
    .at_req_ctx_o      (at_req_ctx),
    .at_req_addr_o     (at_req_addr),
    .at_req_compare_o  (at_req_compare),
    .at_req_swap_o     (at_req_swap),
    .at_rsp_valid_i    (1'b0),
    .at_rsp_ctx_i      ('0),
    .at_rsp_error_i    (1'b0),
    .at_rsp_data_i     ('0),
    .step_valid_o      (step_valid),
    .step_ctx_o        (step_ctx),
    .step_pte_o        (step_pte),
    .step_error_o      (step_error),
    .step_state_o      (step_state),
    .step_info_o       (step_info),
    .done_valid_i      (done_valid_q),
    .done_ctx_i        (done_ctx_q),
    .done_end_i        (done_end_q),
    .done_state_i      (done_state_q),
    .done_result_i     (done_result_q),
    .done_gleaf_valid_i(done_gleaf_valid_q),
    .done_gleaf_page_i (done_gleaf_page_q),
    .done_gleaf_level_i(done_gleaf_level_q),
    .done_fill_valid_i (done_fill_valid_q),
    .done_fill_i       (done_fill_q),
    .done_atomic_i     (1'b0),
    .done_pte_i        ('0),
    .done_pte_new_i    ('0)
  );

  // ---------------------------------------------------------------------------
  // Memory: one read per context in flight, answered in any later cycle
  // ---------------------------------------------------------------------------
  logic [NumCtx-1:0] read_q;
  logic [NumCtx-1:0] read_before_q;
  logic              issue;

  assign issue = rd_req_valid && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= '0;
      read_before_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (issue && rd_req_ctx == ctx_id_t'(c)) begin
          read_q[c]        <= 1'b1;
          read_before_q[c] <= before_q;
        end else if (rd_rsp_valid_i && int'(rd_rsp_ctx_i) == c) begin
          read_q[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step unit
  // ---------------------------------------------------------------------------
  // It answers one cycle after each step, like the walker, and keeps to what
  // the scheduler relies on: levels only go down, a G-stage leaf is reported
  // with the page and level it translates, a result is no larger than the
  // levels of its last state, and fills are made where the walker makes them.
  typedef logic [2:0] marks_t;  // VS-stage, G-stage, G-stage leaf S covers

  function automatic pa_t narrow_addr(logic [1:0] ppn, marks_t marks);
    pa_t addr;
    addr                = pa_t'({ppn, {PageOffWidth{1'b0}}});
    addr[VsAddr:GpaAddr] = marks;
    return addr;
  endfunction

  function automatic ppn_t narrow_ppn(logic [1:0] ppn, marks_t marks);
    ppn_t result;
    result                = ppn_t'(ppn);
    result[VsMark:GpaMark] = marks;
    return result;
  endfunction

  marks_t          marks;
  logic            step_gleaf;
  logic            step_leaf;
  logic            step_end;
  logic [1:0]      step_level;
  logic [1:0]      final_level;
  logic            nested;
  walk_state_t     next_state;
  walk_end_t       result;
  logic            fill_valid;
  wc_entry_t       fill;

  assign nested     = walk_g_translated(step_info);
  assign step_level = step_state.g_stage ? step_state.g_level : step_state.vs_level;
  assign step_leaf  = pte_leaf_i || (step_level == '0);
  assign step_gleaf = step_state.g_stage && step_leaf && !pte_fault_i && !step_error;
  assign final_level = (step_state.vs_level < step_state.g_level) ? step_state.vs_level :
                                                                     step_state.g_level;

  always_comb begin
    marks    = step_state.addr[VsAddr:GpaAddr] | step_state.gpa[VsAddr:GpaAddr];
    if (read_before_q[step_ctx]) begin
      marks[2] = marks[2] || !step_state.g_stage;
      marks[1] = marks[1] || step_state.g_stage;
      marks[0] = marks[0] || (step_gleaf &&
                 (((vpn_t'(step_state.gpa[GpaWidth-1:PageOffWidth]) ^ fence_scope.vpn) &
                   wc_level_mask(step_state.g_level)) == '0));
    end

    step_end   = 1'b0;
    next_state = step_state;
    result     = '0;
    fill_valid = 1'b0;
    fill       = '0;

    if (step_error || pte_fault_i) begin
      step_end     = 1'b1;
      result.fault = 1'b1;
      result.cause = step_error ? CauseLoadAccess :
                     (step_state.g_stage ? CauseLoadGuestPage : CauseLoadPage);
      if (step_state.g_stage && !step_error) begin
        result.implicit = !step_state.g_final;
        result.gpa      = step_state.gpa;
      end
    end else if (step_state.g_stage && !step_leaf) begin
      next_state.g_level = step_state.g_level - 1'b1;
      next_state.addr    = narrow_addr(pte_ppn_i, marks);
      fill_valid         = step_state.g_final;
      fill.kind          = WcG;
      fill.level         = step_state.g_level;
      fill.page          = step_state.gpa[GpaWidth-1:PageOffWidth] &
                           wc_level_mask(step_state.g_level);
      fill.virt          = 1'b1;
      fill.ppn           = narrow_ppn(pte_ppn_i, marks);
    end else if (step_state.g_stage && step_state.g_final) begin
      step_end        = 1'b1;
      result.level    = entry_level(final_level);
      result.ppn      = narrow_ppn(pte_ppn_i, marks) &
                        ~level_low_ppn(entry_level(final_level));
      result.perm     = step_state.vs_perm;
      result.perm.a   = 1'b1;
      result.gperm    = '{r: 1'b1, w: pte_gperm_i.w, x: pte_gperm_i.x};
      result.vs_bare  = step_info.mode == SatpBare;
      result.vs_level = result.vs_bare ? result.level : entry_level(step_state.vs_level);
      result.g        = step_state.any_global;
      result.gpa      = step_state.gpa;
    end else if (step_state.g_stage) begin
      next_state.g_stage = 1'b0;
      next_state.addr    = narrow_addr(pte_ppn_i, marks);
      fill_valid         = 1'b1;
      fill.kind          = WcGpa;
      fill.level         = step_state.g_level;
      fill.page          = step_state.gpa[GpaWidth-1:PageOffWidth];
      fill.virt          = 1'b1;
      fill.ppn           = narrow_ppn(pte_ppn_i, marks);
      fill.gperm         = '{r: 1'b1, w: pte_gperm_i.w, x: pte_gperm_i.x};
    end else if (!step_leaf) begin
      next_state.vs_level   = step_state.vs_level - 1'b1;
      next_state.any_global = step_state.any_global || pte_g_i;
      next_state.addr       = narrow_addr(pte_ppn_i, marks);
      fill_valid            = 1'b1;
      fill.kind             = WcVs;
      fill.level            = step_state.vs_level;
      fill.page             = step_info.vpn & wc_level_mask(step_state.vs_level);
      fill.g                = step_state.any_global || pte_g_i;
      fill.ppn              = narrow_ppn(pte_ppn_i, marks);
      if (nested) begin
        next_state.g_stage = 1'b1;
        next_state.g_final = 1'b0;
        next_state.g_level = 2'd3;
        next_state.gpa     = narrow_addr(pte_ppn_i, marks);
        next_state.addr    = g_root_addr(step_info.g_root_ppn, next_state.gpa);
        next_state.addr[VsAddr:GpaAddr] = marks;
      end
    end else if (nested) begin
      next_state.g_stage    = 1'b1;
      next_state.g_final    = 1'b1;
      next_state.g_level    = 2'd3;
      next_state.gpa        = narrow_addr(pte_ppn_i, marks);
      next_state.addr       = g_root_addr(step_info.g_root_ppn, next_state.gpa);
      next_state.addr[VsAddr:GpaAddr] = marks;
      next_state.any_global = step_state.any_global || pte_g_i;
      next_state.vs_perm    = '{r: 1'b1, w: pte_perm_i.w, x: pte_perm_i.x, u: pte_perm_i.u,
                                a: 1'b1, d: pte_perm_i.d};
    end else begin
      step_end        = 1'b1;
      result.level    = entry_level(step_state.vs_level);
      result.ppn      = narrow_ppn(pte_ppn_i, marks) &
                        ~level_low_ppn(entry_level(step_state.vs_level));
      result.perm     = '{r: 1'b1, w: pte_perm_i.w, x: pte_perm_i.x, u: pte_perm_i.u,
                          a: 1'b1, d: pte_perm_i.d};
      result.vs_level = result.level;
      result.gperm    = step_info.virt ? '1 : '0;
      result.g        = step_state.any_global || pte_g_i;
      result.gpa      = step_info.virt ? narrow_addr(pte_ppn_i, '0) : '0;
    end

    // The VS-stage leaf size also rides in spare PPN bits, so the result
    // port can be checked against what the walk found
    if (step_end && !result.fault) result.ppn[VsLeafTag+:LevelWidth] = result.vs_level;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_valid_q <= 1'b0;
    else         done_valid_q <= step_valid;
  end

  always_ff @(posedge clk_i) begin
    if (step_valid) begin
      done_ctx_q         <= step_ctx;
      done_end_q         <= step_end;
      done_state_q       <= next_state;
      done_result_q      <= result;
      done_gleaf_valid_q <= step_gleaf;
      done_gleaf_page_q  <= step_state.gpa[GpaWidth-1:PageOffWidth];
      done_gleaf_level_q <= step_state.g_level;
      done_fill_valid_q  <= fill_valid;
      done_fill_q        <= fill;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // misses that asked for a walk and have no result yet
  logic [NumCores-1:0][MaxMissEntries-1:0] asked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q     <= '0;
      req_wait_q  <= '0;
      fill_wait_q <= '0;
    end else begin
      for (int k = 0; k < NumCores; k++) begin
        for (int m = 0; m < MaxMissEntries; m++) begin
          if (req_valid_i[k] && walk_req_ready[k] && walk_req[k].miss == miss_id_t'(m)) begin
            asked_q[k][m] <= 1'b1;
          end else if (walk_rsp_valid && walk_rsp.targets[k][m]) begin
            asked_q[k][m] <= 1'b0;
          end
        end
        req_wait_q[k]  <= req_valid_i[k] && !walk_req_ready[k];
        fill_wait_q[k] <= fill_valid_i[k] && !wc_fill_ready[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    req_q  <= walk_req;
    fill_q <= wc_fill;
  end

  // the next group ends only after the previous acknowledgment has gone
  f_ack_order : assume property (@(posedge clk_i)
    !rst_ni || !(inv_valid_i && inv_last_i && ack_valid));

  // Requests and fills stay valid until taken, and the harness holds their
  // values. A miss asks for one walk at a time.
  f_req_held : assume property (@(posedge clk_i)
    !rst_ni || (req_valid_i & req_wait_q) == req_wait_q);
  f_fill_held : assume property (@(posedge clk_i)
    !rst_ni || (fill_valid_i & fill_wait_q) == fill_wait_q);
  for (genvar k = 0; k < 2; k++) begin : g_env
    f_req_fresh : assume property (@(posedge clk_i)
      !rst_ni || !req_valid_i[k] || req_wait_q[k] || !asked_q[k][req_miss_i[k]]);
    // a non-leaf entry is never at level 0, and a GPA entry allows a read
    // or a fetch
    f_fill_kind : assume property (@(posedge clk_i)
      !rst_ni || (fill_kind_i[k] != 2'd3) &&
      ((fill_kind_i[k] == 2'(WcGpa)) ? (fill_gperm_i[k].r || fill_gperm_i[k].x) :
                                      (fill_level_i[k] != '0)));
  end
  // one answer per read, only for a context with a read in flight
  f_read_answer : assume property (@(posedge clk_i)
    !rst_ni || !rd_rsp_valid_i || read_q[rd_rsp_ctx_i]);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Scopes by VA reach VS-stage data only, and a scope by guest physical
  // address reaches what its G-stage leaf mark says
  function automatic logic marked_for(ppn_t ppn, logic virt, vmid_t vmid);
    case (fence_scope.kind)
      ScopeGpa:            return ppn[GpaMark] && virt && (vmid == fence_scope.vmid);
      ScopeAll, ScopeVmid: return ppn[VsMark] || ppn[GMark];
      default:             return ppn[VsMark];
    endcase
  endfunction

  function automatic logic entry_covered(tlb_entry_t entry);
    return marked_for(entry.ppn, entry.virt, entry.vmid) &&
           ((fence_scope.kind == ScopeGpa) || scope_match(fence_scope, entry));
  endfunction

  // The translation as the walk found it. A guest entry's VS-stage leaf is
  // the size the step unit tagged, and any other entry's is its own.
  function automatic tlb_entry_t found_entry(tlb_entry_t entry);
    tlb_entry_t result;
    result          = entry;
    result.vs_level = (entry.virt && !entry.vs_bare) ?
                      level_e'(entry.ppn[VsLeafTag+:LevelWidth]) : entry.level;
    return result;
  endfunction

  function automatic logic fill_covered(wc_entry_t entry);
    return marked_for(entry.ppn, entry.virt, entry.vmid) &&
           ((fence_scope.kind == ScopeGpa) || wc_scope_match(fence_scope, entry));
  endfunction

  function automatic logic cache_covered(wc_entry_t entry);
    return (entry.ppn[VsMark] || entry.ppn[GMark]) && wc_scope_match(fence_scope, entry);
  endfunction

  tlb_entry_t rsp_found;
  logic rsp_covered;
  logic rsp_current;
  logic [WalkFills-1:0] rsp_fill_covered;
  logic [Cfg.VsWalkCacheEntries-1:0] vs_held;
  logic [Cfg.GWalkCacheEntries-1:0]  g_held;
  logic [Cfg.GpaCacheEntries-1:0]    gpa_held;
  logic cache_held;
  logic stale_land;

  always_comb begin
    rsp_found   = found_entry(walk_rsp.entry);
    rsp_covered = walk_rsp_valid && !walk_rsp.dropped && !walk_rsp.fault &&
                  entry_covered(rsp_found);
    rsp_current = !epoch_stale(walk_rsp.epoch, fence_epoch_i);
    for (int f = 0; f < WalkFills; f++) begin
      rsp_fill_covered[f] = walk_rsp_valid && walk_rsp.fills.valid[f] &&
                            fill_covered(walk_rsp.fills.entry[f]);
    end
    for (int i = 0; i < Cfg.VsWalkCacheEntries; i++) begin
      vs_held[i] = u_dut.u_wc_vs.valid_q[i] && cache_covered(u_dut.u_wc_vs.entry_q[i]);
    end
    for (int i = 0; i < Cfg.GWalkCacheEntries; i++) begin
      g_held[i] = u_dut.u_wc_g.valid_q[i] && cache_covered(u_dut.u_wc_g.entry_q[i]);
    end
    for (int i = 0; i < Cfg.GpaCacheEntries; i++) begin
      gpa_held[i] = u_dut.u_wc_gpa.valid_q[i] && cache_covered(u_dut.u_wc_gpa.entry_q[i]);
    end
    cache_held = (vs_held != '0) || (g_held != '0) || (gpa_held != '0);
    // a fill that lands once S is applied, or in the cycle it is, has an
    // epoch of E or later
    stale_land = (applied_q || apply_fence) &&
                 (u_dut.u_wc_vs.land || u_dut.u_wc_g.land || u_dut.u_wc_gpa.land) &&
                 epoch_stale(u_dut.fill.epoch, fence_epoch_i);
  end

  f_result_stale : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || !rsp_covered || !rsp_current);
  f_fills_stale : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || rsp_fill_covered == '0 || !rsp_current);
  f_caches_clean : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || !cache_held);
  f_no_stale_fill : assert property (@(posedge clk_i)
    !rst_ni || !stale_land);

  // every translation leaves with the size of its VS-stage leaf
  f_result_vs_level : assert property (@(posedge clk_i)
    !rst_ni || !walk_rsp_valid || walk_rsp.dropped || walk_rsp.fault ||
    walk_rsp.entry.vs_level == rsp_found.vs_level);

`ifndef FORMAL
  a_result_stale : assert property (@(posedge clk_i) disable iff (!rst_ni)
    applied_q && rsp_covered |-> epoch_stale(walk_rsp.epoch, fence_epoch_i));
  a_fills_stale : assert property (@(posedge clk_i) disable iff (!rst_ni)
    applied_q && rsp_fill_covered != '0 |-> epoch_stale(walk_rsp.epoch, fence_epoch_i));
  a_caches_clean : assert property (@(posedge clk_i) disable iff (!rst_ni)
    applied_q |-> !cache_held);
  a_result_vs_level : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid && !walk_rsp.dropped && !walk_rsp.fault |->
    walk_rsp.entry.vs_level == rsp_found.vs_level);
  a_no_stale_fill : assert property (@(posedge clk_i) disable iff (!rst_ni)
    applied_q && (u_dut.u_wc_vs.land || u_dut.u_wc_g.land || u_dut.u_wc_gpa.land) |->
    !epoch_stale(u_dut.fill.epoch, fence_epoch_i));
`endif

  c_marked_result : cover property (@(posedge clk_i)
    rst_ni && applied_q && rsp_covered);
  c_fresh_result : cover property (@(posedge clk_i)
    rst_ni && applied_q && walk_rsp_valid && !walk_rsp.dropped && !walk_rsp.fault &&
    scope_match(fence_scope, rsp_found) && rsp_current);
  // A translation smaller than its VS-stage leaf leaves, and one that S
  // reaches only through another page of that leaf leaves after S
  c_wide_result : cover property (@(posedge clk_i)
    rst_ni && walk_rsp_valid && !walk_rsp.dropped && !walk_rsp.fault &&
    rsp_found.vs_level > rsp_found.level);
  c_wide_result_after : cover property (@(posedge clk_i)
    rst_ni && applied_q && rsp_covered && beyond_own_page(fence_scope, rsp_found));
  c_restart : cover property (@(posedge clk_i)
    rst_ni && apply_fence && (u_dut.in_scope & ~u_dut.ctx_free) != '0);
  c_gpa_record : cover property (@(posedge clk_i)
    rst_ni && apply_fence && fence_kind_i == ScopeGpa && (u_dut.u_fence.record_hit != '0));
  // A finished result that S covered stays marked while a later scope
  // misses it
  logic sticky_held;

  always_comb begin
    sticky_held = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      if (u_dut.u_contexts.ctrl[c].state == 3'd3 && u_dut.u_contexts.ctrl[c].fenced &&
          u_dut.u_contexts.apply_i && !u_dut.u_contexts.in_scope_i[c]) begin
        sticky_held = 1'b1;
      end
    end
  end

  // Reached by the three-context cover task; the random driver does not
  // line it up
`ifdef FORMAL
  if (Contexts > 2) begin : g_sticky
    c_sticky_mark : cover property (@(posedge clk_i)
      rst_ni && applied_q && sticky_held);
  end
`endif

  c_cache_cleaned : cover property (@(posedge clk_i)
    rst_ni && apply_fence && cache_held);

endmodule

`ifndef FORMAL
// Random driver for the walk scheduler harness in the simulator
module tb_fence_walk_fv
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int          FenceKind = -1,  // scope kind of S, random when negative
  parameter int unsigned Contexts  = FormalCfg.WalkContexts
);

  localparam int unsigned SimCycles = 20000;

  logic                          clk;
  logic        [1:0]             req_valid;
  logic        [1:0][2:0]        req_page;
  logic        [1:0][2:0]        req_ctx;
  logic        [1:0]             req_miss;
  logic        [1:0][1:0]        req_mode;
  logic        [1:0]             req_nested;
  logic        [1:0]             req_needs_d;
  logic        [1:0]             req_gmxr;
  logic        [1:0][1:0]        req_root;
  logic        [1:0][MaxMissEntries-1:0] miss_live;
  logic        [1:0]             fill_valid;
  logic        [1:0][1:0]        fill_kind;
  logic        [1:0][1:0]        fill_level;
  logic        [1:0][2:0]        fill_page;
  logic        [1:0][2:0]        fill_ctx;
  logic        [1:0]             fill_g;
  logic        [1:0][1:0]        fill_ppn;
  gperm_t      [1:0]             fill_gperm;
  logic        [1:0][4:0]        fill_epoch_offset;
  logic                          inv_valid;
  logic                          inv_last;
  scope_kind_e                   inv_kind;
  logic        [2:0]             inv_page;
  logic        [2:0]             inv_tags;
  logic                          ack_ready;
  logic                          rd_req_ready;
  logic                          rd_rsp_valid;
  logic [((Contexts > 1) ? $clog2(Contexts) : 1)-1:0] rd_rsp_ctx;
  logic                          rd_rsp_error;
  logic                          pte_leaf;
  logic                          pte_fault;
  logic        [1:0]             pte_ppn;
  logic                          pte_g;
  perm_t                         pte_perm;
  gperm_t                        pte_gperm;
  scope_kind_e                   fence_kind;
  logic        [2:0]             fence_page;
  logic        [2:0]             fence_tags;
  epoch_t                        fence_epoch;

  gdt_fence_walk_fv #(
    .Contexts(Contexts)
  ) u_harness (
    .clk_i              (clk),
    .req_valid_i        (req_valid),
    .req_page_i         (req_page),
    .req_ctx_i          (req_ctx),
    .req_miss_i         (req_miss),
    .req_mode_i         (req_mode),
    .req_nested_i       (req_nested),
    .req_needs_d_i      (req_needs_d),
    .req_gmxr_i         (req_gmxr),
    .req_root_i         (req_root),
    .miss_live_i        (miss_live),
    .fill_valid_i       (fill_valid),
    .fill_kind_i        (fill_kind),
    .fill_level_i       (fill_level),
    .fill_page_i        (fill_page),
    .fill_ctx_i         (fill_ctx),
    .fill_g_i           (fill_g),
    .fill_ppn_i         (fill_ppn),
    .fill_gperm_i       (fill_gperm),
    .fill_epoch_offset_i(fill_epoch_offset),
    .inv_valid_i        (inv_valid),
    .inv_last_i         (inv_last),
    .inv_kind_i         (inv_kind),
    .inv_page_i         (inv_page),
    .inv_tags_i         (inv_tags),
    .ack_ready_i        (ack_ready),
    .rd_req_ready_i     (rd_req_ready),
    .rd_rsp_valid_i     (rd_rsp_valid),
    .rd_rsp_ctx_i       (rd_rsp_ctx),
    .rd_rsp_error_i     (rd_rsp_error),
    .pte_leaf_i         (pte_leaf),
    .pte_fault_i        (pte_fault),
    .pte_ppn_i          (pte_ppn),
    .pte_g_i            (pte_g),
    .pte_perm_i         (pte_perm),
    .pte_gperm_i        (pte_gperm),
    .fence_kind_i       (fence_kind),
    .fence_page_i       (fence_page),
    .fence_tags_i       (fence_tags),
    .fence_epoch_i      (fence_epoch)
  );

  `include "gdt_fv_driver.svh"

  int unsigned cycle;
  int unsigned results_after;
  int unsigned marked_after;
  int unsigned marked_before;
  int unsigned restarts;
  int unsigned meet;

  // Requests and fills keep their values while they wait, and a miss asks
  // again only once its walk has answered
  always @(negedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (!(u_harness.rst_ni && u_harness.req_wait_q[k])) begin
        req_miss[k]    = 1'($urandom);
        req_valid[k]   = chance(25) && u_harness.rst_ni && !u_harness.asked_q[k][req_miss[k]];
        req_page[k]    = 3'($urandom);
        req_ctx[k]     = 3'($urandom);
        req_mode[k]    = chance(5) ? 2'd3 : 2'($urandom_range(2));
        req_nested[k]  = chance(60);
        req_needs_d[k] = chance(30);
        req_gmxr[k]    = chance(20);
        req_root[k]    = 2'($urandom);
        if (meet != 0 && chance(50)) begin
          req_page[k] = fence_page;
          req_ctx[k]  = fence_tags;
        end
      end
      if (!(u_harness.rst_ni && u_harness.fill_wait_q[k])) begin
        fill_valid[k]        = chance(15) && u_harness.rst_ni;
        fill_kind[k]         = 2'($urandom_range(2));
        fill_level[k]        = 2'($urandom_range(3, fill_kind[k] == 2'(WcGpa) ? 0 : 1));
        fill_page[k]         = 3'($urandom);
        fill_ctx[k]          = 3'($urandom);
        fill_g[k]            = chance(10);
        fill_ppn[k]          = 2'($urandom);
        fill_gperm[k]        = '{r: 1'b1, w: chance(50), x: chance(50)};
        fill_epoch_offset[k] = chance(50) ? 5'd16 : 5'($urandom_range(31));
      end
      miss_live[k] = chance(97) ? '1 : MaxMissEntries'($urandom);
    end
    inv_valid    = chance(3) && int'(u_harness.flit_epoch) <= int'(fence_epoch) + 100;
    if (u_harness.flit_epoch == fence_epoch) inv_valid = 1'b1;
    inv_last     = chance(50) && !u_harness.ack_valid;
    inv_kind     = scope_kind_e'($urandom_range(int'(ScopeGpa)));
    inv_page     = 3'($urandom);
    inv_tags     = 3'($urandom);
    ack_ready    = chance(70);
    rd_req_ready = chance(70);
    rd_rsp_ctx   = $urandom_range(Contexts - 1);
    rd_rsp_valid = chance(40) && u_harness.read_q[rd_rsp_ctx];
    rd_rsp_error = chance(3);
    pte_leaf     = chance(35);
    pte_fault    = chance(5);
    pte_ppn      = 2'($urandom);
    pte_g        = chance(10);
    pte_perm     = '{r: 1'b1, w: chance(50), x: chance(50), u: chance(50), a: 1'b1,
                     d: chance(50)};
    pte_gperm    = '{r: 1'b1, w: chance(50), x: chance(50)};
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.rst_ni && u_harness.applied_q && u_harness.walk_rsp_valid &&
        !u_harness.walk_rsp.dropped && !u_harness.walk_rsp.fault) begin
      results_after <= results_after + 1;
    end
    if (u_harness.rst_ni && u_harness.applied_q && u_harness.rsp_covered) begin
      marked_after <= marked_after + 1;
    end
    if (u_harness.rst_ni && !u_harness.applied_q && u_harness.walk_rsp_valid &&
        !u_harness.walk_rsp.dropped && !u_harness.walk_rsp.fault &&
        u_harness.walk_rsp.entry.ppn[PpnWidth-1-:2] != '0) begin
      marked_before <= marked_before + 1;
    end
    if (u_harness.rst_ni && u_harness.inv_valid_i &&
        (u_harness.u_dut.in_scope & ~u_harness.u_dut.ctx_free) != '0) begin
      restarts <= restarts + 1;
    end
  end

  // S goes down when it meets two finished results or a walk's GPA record,
  // and only now and then otherwise, so that the rare cases are reached
  // With +MEET, S waits for two finished results of which one at least is
  // covered, so that one of them leaves after the apply. Half the requests
  // then ask for the page and context of S.
  always @(negedge clk) begin
    int unsigned finished;
    int unsigned covered;
    #1;
    finished = 0;
    covered  = 0;
    for (int c = 0; c < Contexts; c++) begin
      if (u_harness.u_dut.u_contexts.ctrl[c].state == 3'd3 &&
          !u_harness.u_dut.u_contexts.ctrl[c].drop) begin
        tlb_entry_t entry;
        finished++;
        entry        = '0;
        entry.level  = u_harness.u_dut.u_contexts.data_q[c].result.level;
        entry.vpn    = u_harness.u_dut.u_contexts.data_q[c].key.vpn & level_mask(entry.level);
        entry.virt   = u_harness.u_dut.u_contexts.data_q[c].key.ctx.virt;
        entry.asid   = u_harness.u_dut.u_contexts.data_q[c].key.ctx.asid;
        entry.vmid   = u_harness.u_dut.u_contexts.data_q[c].key.ctx.vmid;
        entry.g      = u_harness.u_dut.u_contexts.data_q[c].result.g;
        entry.ppn    = u_harness.u_dut.u_contexts.data_q[c].result.ppn;
        entry.vs_bare= u_harness.u_dut.u_contexts.data_q[c].result.vs_bare;
        if (!u_harness.u_dut.u_contexts.data_q[c].result.fault &&
            u_harness.entry_covered(u_harness.found_entry(entry))) begin
          covered++;
        end
      end
    end
    if (meet != 0 && u_harness.flit_epoch == fence_epoch) begin
      inv_valid = finished >= 2 && covered >= 1;
    end else if (u_harness.flit_epoch == fence_epoch && inv_valid && finished < 2 &&
                 u_harness.u_dut.u_fence.record_hit == '0) begin
      inv_valid = chance(2);
    end
  end

  initial begin
    cycle         = 0;
    results_after = 0;
    marked_after  = 0;
    marked_before = 0;
    restarts      = 0;
    req_valid     = '0;
    if (!$value$plusargs("MEET=%d", meet)) meet = 0;
    fill_valid    = '0;
    fence_kind    = (FenceKind < 0) ? scope_kind_e'($urandom_range(int'(ScopeGpa))) :
                                      scope_kind_e'(FenceKind);
    fence_page    = (fence_kind == ScopeGpa) ? 3'($urandom_range(3)) : 3'($urandom);
    fence_tags    = 3'($urandom);
    fence_epoch   = epoch_t'($urandom_range(40, 20));
    wait (cycle == SimCycles);
    $display("fence kind %0d epoch %0d: %0d marked results before it, %0d results after it, %0d of them marked and covered, %0d walks hit",
             fence_kind, fence_epoch, marked_before, results_after, marked_after, restarts);
    if (!u_harness.applied_q) $error("the fence was never applied");
    if (results_after == 0) $error("no walk answered after the fence");
    if (restarts == 0) $error("no scope hit a walk");
    if (marked_before == 0) $error("no marked result was sent");
    if (meet != 0 && marked_after == 0) $error("no covered result left after the fence");
    $display("TEST PASSED");
    $finish;
  end

endmodule
`endif
