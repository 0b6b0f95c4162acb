// Walker leaf of the invalidation tree. Each scope flit is applied to every
// walk context in the cycle it arrives, and its epoch labels later results.
// A VA scope hits a walk whose leaf could cover the address, and a scope by
// guest physical address hits a guest walk of its VMID through its GPA
// record, a G-stage read or lookup in flight, or a VS cache entry it took.
// The last flit of a fence queues one acknowledgment.
module gdt_walk_fence
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               inv_valid_i,
  input  inv_flit_t                          inv_flit_i,
  output logic                               ack_valid_o,
  input  logic                               ack_ready_i,
  output inv_flit_t                          ack_flit_o,
  output logic                               apply_o,
  output epoch_t                             epoch_o,
  // contexts
  input  logic        [Cfg.WalkContexts-1:0] ctx_valid_i,
  input  logic        [Cfg.WalkContexts-1:0] ctx_pending_i,
  input  logic        [Cfg.WalkContexts-1:0] ctx_global_i,
  input  logic        [Cfg.WalkContexts-1:0] ctx_vs_used_i,
  input  vpn_t        [Cfg.WalkContexts-1:0] ctx_vpn_i,
  input  tlb_ctx_t    [Cfg.WalkContexts-1:0] ctx_tags_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  walk_state_t [Cfg.WalkContexts-1:0] ctx_walk_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic        [Cfg.WalkContexts-1:0] in_scope_o,
  // GPA record
  input  logic        [Cfg.WalkContexts-1:0] record_clear_i,
  input  logic                               record_add_valid_i,
  input  ctx_id_t                            record_add_ctx_i,
  input  vpn_t                               record_add_page_i,
  input  logic        [      LevelWidth-1:0] record_add_level_i,
  input  logic                               record_cached_valid_i,
  input  ctx_id_t                            record_cached_ctx_i,
  input  vpn_t                               record_cached_page_i,
  input  logic        [      LevelWidth-1:0] record_cached_level_i,
  output logic        [Cfg.WalkContexts-1:0] record_used_o
);

  localparam int unsigned NumCtx = Cfg.WalkContexts;
  // VS-stage table pages of an Sv48 walk and its final page
  localparam int unsigned GpaSlots = 5;
  localparam int unsigned AckCountWidth = 2;

  // A walk at a level can end in a leaf that covers every VPN sharing the
  // bits above that level, so an address fence anywhere in that range hits
  // it. The level is the VS-stage one, which a nested walk keeps through its
  // final G-stage part and a finished walk keeps with its result, so a guest
  // scope at any page of the VS-stage leaf hits the walk even where the
  // G-stage leaf is smaller. A walk not yet at its leaf is taken as
  // non-global.
  function automatic logic walk_in_scope(scope_t scope, vpn_t vpn, tlb_ctx_t ctx,
                                         logic [LevelWidth-1:0] level, logic any_global);
    tlb_entry_t probe;
    vpn_t       mask;
    mask        = {VpnWidth{1'b1}} << (WalkIndexWidth * level);
    probe       = '0;
    probe.vpn   = (vpn & mask) | (scope.vpn & ~mask);
    probe.level = Level4K;
    probe.vs_level = Level4K;
    probe.virt  = ctx.virt;
    probe.asid  = ctx.asid;
    probe.vmid  = ctx.vmid;
    probe.g     = any_global;
    probe.core  = ctx.core;
    return scope_match(scope, probe);
  endfunction

  // ---------------------------------------------------------------------------
  // Epoch and acknowledgments
  // ---------------------------------------------------------------------------
  logic                       apply_last;
  logic                       ack_taken;
  epoch_t                     epoch_q;
  logic   [AckCountWidth-1:0] acks_q;

  assign apply_o    = inv_valid_i && (inv_flit_i.kind == FlitScope);
  assign apply_last = apply_o && inv_flit_i.last;
  assign epoch_o    = apply_o ? inv_flit_i.epoch : epoch_q;
  assign ack_taken  = ack_valid_o && ack_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      acks_q  <= '0;
    end else begin
      epoch_q <= epoch_o;
      acks_q  <= acks_q + AckCountWidth'(apply_last) - AckCountWidth'(ack_taken);
    end
  end

  assign ack_valid_o = acks_q != '0;

  always_comb begin
    ack_flit_o       = '0;
    ack_flit_o.kind  = FlitAck;
    ack_flit_o.leaf  = leaf_id_t'(leaf_walker(Cfg));
    ack_flit_o.last  = 1'b1;
    ack_flit_o.epoch = epoch_q;
  end

  // ---------------------------------------------------------------------------
  // Scope hits
  // ---------------------------------------------------------------------------
  logic              gpa_scope;
  logic [NumCtx-1:0] va_hit;
  logic [NumCtx-1:0] gpa_hit;
  logic [NumCtx-1:0] pending_hit;
  logic [NumCtx-1:0] record_hit;

  assign gpa_scope = inv_flit_i.scope.kind == ScopeGpa;

  // While a G-stage read or lookup is in flight, the page it translates is
  // hit at the size of that read's level, because the read may return a
  // covering leaf.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      va_hit[c] = walk_in_scope(inv_flit_i.scope, ctx_vpn_i[c], ctx_tags_i[c],
                                ctx_walk_i[c].vs_level, ctx_global_i[c]);
      pending_hit[c] = ctx_pending_i[c] && ctx_walk_i[c].g_stage &&
          (((ctx_walk_i[c].gpa[GpaWidth-1:PageOffWidth] ^ inv_flit_i.scope.vpn) &
            ({VpnWidth{1'b1}} << (WalkIndexWidth * ctx_walk_i[c].g_level))) == '0);
      gpa_hit[c] = ctx_tags_i[c].virt && (ctx_tags_i[c].vmid == inv_flit_i.scope.vmid) &&
          (record_hit[c] || pending_hit[c] || ctx_vs_used_i[c]);
      in_scope_o[c] = apply_o && ctx_valid_i[c] && (gpa_scope ? gpa_hit[c] : va_hit[c]);
    end
  end

  gdt_walk_gpa_record #(
    .NumCtx(NumCtx),
    .Slots (GpaSlots)
  ) u_gpa_record (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (record_clear_i),
    .add_valid_i   (record_add_valid_i),
    .add_ctx_i     (record_add_ctx_i),
    .add_page_i    (record_add_page_i),
    .add_level_i   (record_add_level_i),
    .cached_valid_i(record_cached_valid_i),
    .cached_ctx_i  (record_cached_ctx_i),
    .cached_page_i (record_cached_page_i),
    .cached_level_i(record_cached_level_i),
    .scope_page_i  (inv_flit_i.scope.vpn),
    .hit_o         (record_hit),
    .used_o        (record_used_o)
  );

  logic unused_leaf;
  assign unused_leaf = ^inv_flit_i.leaf;

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !ack_valid_o);
  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o);
  // Results are labelled with the epoch of the last scope applied, which is
  // exact only while every scope brings a new epoch
  a_new_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_o |-> inv_flit_i.epoch != epoch_q);
  a_ack_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_last |-> acks_q != '1);
  a_hit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_scope_o & ~ctx_valid_i) == '0);
`endif

endmodule
