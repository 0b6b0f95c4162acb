// Walk-cache harness: one gdt_walk_cache with free lookups, fills and
// scopes. Lookups come from walks that may be speculative, so the entries,
// their valid bits and the replacement pointer may change only in a cycle
// in which a fill lands or a scope is applied, and a scope alone may only
// clear valid bits.
module gdt_walk_cache_fv
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned Entries = FormalCfg.VsWalkCacheEntries
) (
  input  logic        clk_i,
  input  logic        shared_ids_i,
  input  logic        lookup_valid_i,
  input  logic [1:0]  lookup_kind_i,
  input  logic [1:0]  lookup_level_i,
  input  logic [2:0]  lookup_page_i,
  input  logic [2:0]  lookup_ctx_i,     // virt, asid[0], vmid[0]
  input  logic        lookup_core_i,
  input  logic        lookup_mxr_i,
  input  logic        fill_valid_i,
  input  logic [1:0]  fill_kind_i,
  input  logic [1:0]  fill_level_i,
  input  logic [2:0]  fill_page_i,
  input  logic [2:0]  fill_ctx_i,
  input  logic        fill_core_i,
  input  logic        fill_g_i,
  input  logic [1:0]  fill_ppn_i,
  input  gperm_t      fill_gperm_i,
  input  logic [4:0]  fill_epoch_offset_i,  // epoch minus (leaf epoch - 16)
  input  epoch_t      epoch_i,
  input  logic        scope_valid_i,
  input  scope_kind_e scope_kind_i,
  input  logic [2:0]  scope_page_i,
  input  logic [2:0]  scope_tags_i       // virt, asid[0], vmid[0]
);

  localparam int unsigned EpochSpread = 16;
  localparam int unsigned IdxWidth    = (Entries > 1) ? $clog2(Entries) : 1;

  `include "gdt_fv_reset.svh"

  function automatic wc_entry_t make_entry(logic [1:0] kind, logic [1:0] level, logic [2:0] page,
                                           logic [2:0] tags, logic core, logic g,
                                           logic [1:0] ppn, gperm_t gperm);
    wc_entry_t entry;
    entry       = '0;
    entry.kind  = wc_kind_e'(kind);
    entry.level = level;
    entry.page  = vpn_t'(page);
    entry.virt  = tags[2] || (kind != 2'(WcVs));
    entry.asid  = (kind == 2'(WcVs)) ? asid_t'(tags[1]) : '0;
    entry.vmid  = entry.virt ? vmid_t'(tags[0]) : '0;
    entry.g     = g && (kind == 2'(WcVs));
    entry.core  = core_id_t'(core);
    entry.ppn   = ppn_t'(ppn);
    entry.gperm = (kind == 2'(WcGpa)) ? gperm : '0;
    return entry;
  endfunction

  wc_entry_t probe;
  wc_fill_t  fill;
  scope_t    scope;

  always_comb begin
    probe = make_entry(lookup_kind_i, lookup_level_i, lookup_page_i, lookup_ctx_i,
                       lookup_core_i, 1'b0, 2'd0, '0);
    fill.entry = make_entry(fill_kind_i, fill_level_i, fill_page_i, fill_ctx_i, fill_core_i,
                            fill_g_i, fill_ppn_i, fill_gperm_i);
    fill.epoch = epoch_t'(epoch_i - EpochSpread + fill_epoch_offset_i);
    scope      = '0;
    scope.kind = scope_kind_i;
    scope.vpn  = vpn_t'(scope_page_i);
    scope.virt = scope_tags_i[2];
    scope.asid = asid_t'(scope_tags_i[1]);
    scope.vmid = vmid_t'(scope_tags_i[0]);
  end

  logic      lookup_ready;
  logic      hit;
  wc_entry_t hit_entry;
  logic      fill_ready;

  gdt_walk_cache #(
    .Entries(Entries)
  ) u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .shared_ids_i  (shared_ids_i),
    .lookup_valid_i(lookup_valid_i),
    .lookup_ready_o(lookup_ready),
    .lookup_probe_i(probe),
    .lookup_mxr_i  (lookup_mxr_i),
    .hit_o         (hit),
    .hit_entry_o   (hit_entry),
    .fill_valid_i  (fill_valid_i),
    .fill_ready_o  (fill_ready),
    .fill_i        (fill),
    .epoch_i       (epoch_i),
    .scope_valid_i (scope_valid_i),
    .scope_i       (scope)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  f_kinds : assume property (@(posedge clk_i) !rst_ni ||
    lookup_kind_i != 2'd3 && fill_kind_i != 2'd3 && int'(scope_kind_i) <= int'(ScopeGpa));

  // ---------------------------------------------------------------------------
  // State of the last cycle
  // ---------------------------------------------------------------------------
  // A fill lands when it is taken, is not older than the leaf epoch and is
  // not covered by the scope of the same cycle
  logic                land;
  logic                land_q;
  logic                scope_q;
  logic                running_q;
  logic [Entries-1:0]  valid_q;
  wc_entry_t           entry_q [Entries];
  logic [IdxWidth-1:0] repl_q;

  assign land = fill_valid_i && fill_ready && !epoch_stale(fill.epoch, epoch_i) &&
                !(scope_valid_i && wc_scope_match(scope, fill.entry));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      land_q    <= 1'b0;
      scope_q   <= 1'b0;
    end else begin
      running_q <= 1'b1;
      land_q    <= land;
      scope_q   <= scope_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    valid_q <= u_dut.valid_q;
    for (int i = 0; i < Entries; i++) entry_q[i] <= u_dut.entry_q[i];
    repl_q  <= u_dut.repl_q;
  end

  logic entries_kept;
  logic valid_kept;
  logic valid_cleared;
  logic repl_kept;

  always_comb begin
    entries_kept = 1'b1;
    for (int i = 0; i < Entries; i++) begin
      if (u_dut.valid_q[i] && (u_dut.entry_q[i] != entry_q[i])) entries_kept = 1'b0;
    end
    valid_kept    = u_dut.valid_q == valid_q;
    valid_cleared = (u_dut.valid_q & ~valid_q) == '0;
    repl_kept     = u_dut.repl_q == repl_q;
  end

  f_quiet : assert property (@(posedge clk_i)
    !rst_ni || !running_q || land_q || scope_q || (valid_kept && entries_kept && repl_kept));
  f_scope_clears : assert property (@(posedge clk_i)
    !rst_ni || !running_q || land_q || (valid_cleared && entries_kept && repl_kept));

`ifndef FORMAL
  a_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_q && !land_q && !scope_q |-> valid_kept && entries_kept && repl_kept);
  a_scope_clears : assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_q && !land_q |-> valid_cleared && entries_kept && repl_kept);
`endif

  c_lookup_hit : cover property (@(posedge clk_i) rst_ni && hit);
  c_stale_fill : cover property (@(posedge clk_i)
    rst_ni && fill_valid_i && fill_ready && epoch_stale(fill.epoch, epoch_i) &&
    u_dut.valid_q != '0);
  c_full_replace : cover property (@(posedge clk_i)
    rst_ni && land && u_dut.use_pointer);

endmodule

`ifndef FORMAL
// Random driver for the walk-cache harness in the simulator
module tb_walk_cache_fv;
  import gdt_pkg::*;

  localparam int unsigned SimCycles = 20000;

  logic        clk;
  logic        shared_ids;
  logic        lookup_valid;
  logic [1:0]  lookup_kind;
  logic [1:0]  lookup_level;
  logic [2:0]  lookup_page;
  logic [2:0]  lookup_ctx;
  logic        lookup_core;
  logic        lookup_mxr;
  logic        fill_valid;
  logic [1:0]  fill_kind;
  logic [1:0]  fill_level;
  logic [2:0]  fill_page;
  logic [2:0]  fill_ctx;
  logic        fill_core;
  logic        fill_g;
  logic [1:0]  fill_ppn;
  gperm_t      fill_gperm;
  logic [4:0]  fill_epoch_offset;
  epoch_t      epoch;
  logic        scope_valid;
  scope_kind_e scope_kind;
  logic [2:0]  scope_page;
  logic [2:0]  scope_tags;

  gdt_walk_cache_fv u_harness (
    .clk_i              (clk),
    .shared_ids_i       (shared_ids),
    .lookup_valid_i     (lookup_valid),
    .lookup_kind_i      (lookup_kind),
    .lookup_level_i     (lookup_level),
    .lookup_page_i      (lookup_page),
    .lookup_ctx_i       (lookup_ctx),
    .lookup_core_i      (lookup_core),
    .lookup_mxr_i       (lookup_mxr),
    .fill_valid_i       (fill_valid),
    .fill_kind_i        (fill_kind),
    .fill_level_i       (fill_level),
    .fill_page_i        (fill_page),
    .fill_ctx_i         (fill_ctx),
    .fill_core_i        (fill_core),
    .fill_g_i           (fill_g),
    .fill_ppn_i         (fill_ppn),
    .fill_gperm_i       (fill_gperm),
    .fill_epoch_offset_i(fill_epoch_offset),
    .epoch_i            (epoch),
    .scope_valid_i      (scope_valid),
    .scope_kind_i       (scope_kind),
    .scope_page_i       (scope_page),
    .scope_tags_i       (scope_tags)
  );

  `include "gdt_fv_driver.svh"

  int unsigned cycle;
  int unsigned hits;
  int unsigned lands;

  always @(negedge clk) begin
    shared_ids        = chance(5);
    lookup_valid      = chance(60);
    lookup_kind       = 2'($urandom_range(2));
    lookup_level      = 2'd3;
    lookup_page       = 3'($urandom);
    lookup_ctx        = 3'($urandom);
    lookup_core       = 1'($urandom);
    lookup_mxr        = chance(20);
    fill_valid        = chance(20);
    fill_kind         = 2'($urandom_range(2));
    fill_level        = 2'($urandom);
    fill_page         = 3'($urandom);
    fill_ctx          = 3'($urandom);
    fill_core         = 1'($urandom);
    fill_g            = chance(10);
    fill_ppn          = 2'($urandom);
    fill_gperm        = '{r: chance(80), w: chance(50), x: 1'b1};
    fill_epoch_offset = chance(60) ? 5'd16 : 5'($urandom_range(31));
    if (chance(2)) epoch = epoch + 1;
    scope_valid       = chance(3);
    scope_kind        = scope_kind_e'($urandom_range(int'(ScopeGpa)));
    scope_page        = 3'($urandom);
    scope_tags        = 3'($urandom);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.rst_ni && u_harness.hit) hits <= hits + 1;
    if (u_harness.rst_ni && u_harness.land) lands <= lands + 1;
  end

  initial begin
    cycle = 0;
    hits  = 0;
    lands = 0;
    epoch = '0;
    wait (cycle == SimCycles);
    $display("%0d fills landed, %0d lookups hit", lands, hits);
    if (hits == 0) $error("no lookup hit");
    if (lands == 0) $error("no fill landed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
`endif
