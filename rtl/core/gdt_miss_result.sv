// Walk results of the miss handler. A result names its target entries and
// is dropped for each of them by the scopes that cover its key. A
// translation goes to the shadow buffer unless it comes from a 512 GiB leaf.
// An update outcome is judged for every waiter with ad_verdict, here and
// nowhere else: the waiters of its targets keep their verdict in the waiter
// table, the waiters it refuses are answered from that verdict, and the
// others wait for the update.
module gdt_miss_result
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned Entries = 8,
  parameter int unsigned Waiters = 16,
  parameter int unsigned CoreId  = 0
) (
  input logic      clk_i,             // for the checks only
  input logic      rst_ni,
  input logic      walk_rsp_valid_i,
  input walk_rsp_t walk_rsp_i,
  input epoch_t    epoch_i,
  input logic      inv_apply_i,

  input logic [Entries-1:0] key_scope_i,

  input slice_id_t               slice_id_i[Entries],
  input logic      [Waiters-1:0] member_i  [Entries],
  input access_e                 access_i  [Waiters],
  input priv_e                   priv_i    [Waiters],
  input logic      [Waiters-1:0] sum_i,
  input logic      [Waiters-1:0] mxr_i,
  input logic      [Waiters-1:0] gmxr_i,

  output logic        [Entries-1:0] target_o,
  output logic        [Entries-1:0] drop_o,
  output logic                      stale_o,             // dropped whatever the scope
  output logic                      success_o,           // a translation for the shadow buffer
  output logic        [Waiters-1:0] refused_o,           // waiters an update outcome answers
  output logic        [Waiters-1:0] judged_o,            // waiters that keep verdict_o
  output ad_verdict_e               verdict_o[Waiters],
  output logic        [Waiters-1:0] waiters_o,           // every waiter of the targets
  output slice_id_t                 slice_o
);

  // A result left the walker one cycle ago with the walker's epoch, and the
  // walker applies every scope one cycle before the core. It is stale
  // against the core's registered epoch only when the walker marked it, and
  // the scope the core applies now is the one it may have missed.
  logic stale;

  assign stale   = walk_rsp_i.dropped || epoch_stale(walk_rsp_i.epoch, epoch_i);
  assign stale_o = walk_rsp_valid_i && stale;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      target_o[e] = walk_rsp_valid_i && walk_rsp_i.targets[CoreId][e];
      drop_o[e]   = stale || (inv_apply_i && key_scope_i[e]);
    end
  end

  assign success_o = walk_rsp_valid_i && !walk_rsp_i.fault && !walk_rsp_i.update &&
                     !walk_rsp_i.huge_leaf && (|(target_o & ~drop_o));

  // Every waiter is judged, and the waiters of the targets keep their
  // verdict whatever the result. A verdict is read only after an update
  // outcome that was kept, which wrote it, so the late epoch and drop checks
  // stay off the enables. A refused waiter is answered from it.
  logic update;

  assign update = walk_rsp_i.update && !walk_rsp_i.fault;

  // The checks of ad_verdict, with each waiter's access class decoded from
  // held state so that the walk's permission bits enter last.
  always_comb begin
    logic   leaf_r;
    logic   leaf_w;
    logic   leaf_x;
    logic   leaf_u;
    gperm_t g_leaf_perm;
    logic   vs_bare;
    logic   table_kind;
    logic   g_leaf;
    leaf_r      = walk_rsp_i.entry.perm.r;
    leaf_w      = walk_rsp_i.entry.perm.w;
    leaf_x      = walk_rsp_i.entry.perm.x;
    leaf_u      = walk_rsp_i.entry.perm.u;
    g_leaf_perm = walk_rsp_i.entry.gperm;
    vs_bare     = walk_rsp_i.entry.vs_bare;
    table_kind  = walk_rsp_i.ad_kind == AdTable;
    g_leaf      = walk_rsp_i.ad_kind == AdGLeaf;
    for (int unsigned w = 0; w < Waiters; w++) begin
      logic exec;
      logic write;
      logic read;
      logic user;
      logic supervisor_any;
      logic priv_ok;
      logic type_ok;
      logic g_ok;
      logic page_fault;
      logic guest_fault;
      exec           = is_fetch(access_i[w]) || (access_i[w] == AccHlvx);
      write          = is_write(access_i[w]);
      read           = !exec && !write;
      user           = priv_i[w] == PrivU;
      supervisor_any = !user && sum_i[w] && !is_fetch(access_i[w]);
      priv_ok        = (user && leaf_u) || (!user && !leaf_u) || supervisor_any;
      type_ok        = (exec && leaf_x) || (write && leaf_w) || (read && leaf_r) ||
                       (read && mxr_i[w] && leaf_x);
      g_ok           = (exec && g_leaf_perm.x) || (write && g_leaf_perm.w) ||
                       (read && g_leaf_perm.r) || (read && gmxr_i[w] && g_leaf_perm.x);
      page_fault     = !table_kind && !vs_bare && !(priv_ok && type_ok);
      guest_fault    = !table_kind && !page_fault && g_leaf && !g_ok;
      verdict_o[w]   = page_fault ? AdPageFault : guest_fault ? AdGuestFault : AdNeeded;
      refused_o[w]   = update && (page_fault || guest_fault);
    end
  end

  assign judged_o = waiters_o;

  // Owners are taken from every target, which keeps the epoch compare off
  // the owner search. Every target shares the walk's 4 KiB VPN, so any of
  // them names the slice.
  always_comb begin
    slice_o = '0;
    for (int unsigned w = 0; w < Waiters; w++) begin
      logic [Entries-1:0] held_by;
      for (int unsigned e = 0; e < Entries; e++) held_by[e] = member_i[e][w];
      waiters_o[w] = |(held_by & target_o);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      slice_o = slice_o | (target_o[e] ? slice_id_i[e] : '0);
    end
  end

  // the cause, fills and other cores' targets are read elsewhere
  logic unused_bits;
  assign unused_bits = ^{walk_rsp_i};

`ifndef SYNTHESIS
  logic [Waiters-1:0] verdict_ok;

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      verdict_ok[w] = verdict_o[w] == ad_verdict(walk_rsp_i.ad_kind, walk_rsp_i.entry, access_i[w],
                                                 priv_i[w], sum_i[w], mxr_i[w], gmxr_i[w]);
    end
  end

  a_verdict_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_i |-> (waiters_o & ~verdict_ok) == '0);
  for (genvar e = 0; e < Entries; e++) begin : g_target_assert
    a_slice_of_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      target_o[e] |-> slice_o == slice_id_i[e]);
  end
  a_targets_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_i |-> (MaxMissEntries'(walk_rsp_i.targets[CoreId]) &
                          ~MaxMissEntries'((1 << Entries) - 1)) == '0);
  a_update_not_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_i && (|(target_o & ~drop_o)) && walk_rsp_i.update |-> !walk_rsp_i.fault);
  a_update_no_fills :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_i && (|(target_o & ~drop_o)) && walk_rsp_i.update |->
      walk_rsp_i.fills.valid == '0);
  // targets share the walk's key, so the verdict kept above holds for all
  a_drop_all_or_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((target_o & drop_o) == '0) || ((target_o & ~drop_o) == '0));
  a_update_no_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) success_o |-> !walk_rsp_i.update);
`endif

endmodule
