// Snapshots of the TLB, slice and replacement state for the squash comparison

module tb_cluster_state;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;

  localparam int unsigned Cores    = ReleaseCfg.NumCores;
  localparam int unsigned Itlb     = ReleaseCfg.ItlbEntries;
  localparam int unsigned Dtlb     = ReleaseCfg.DtlbEntries;
  localparam int unsigned Shadow   = ReleaseCfg.ShadowEntries;
  localparam int unsigned Slices   = ReleaseCfg.NumSlices;
  localparam int unsigned Sets     = ReleaseCfg.SliceSets;
  localparam int unsigned Ways     = ReleaseCfg.SliceWays;
  localparam int unsigned Banks    = ReleaseCfg.SliceBanks;
  localparam int unsigned Contexts = ReleaseCfg.WalkContexts;

  logic         itlb_valid [3][Cores][Itlb];
  tlb_entry_t   itlb_entry [3][Cores][Itlb];
  logic [31:0]  itlb_ptr [3][Cores];
  logic         dtlb_valid [3][Cores][Dtlb];
  tlb_entry_t   dtlb_entry [3][Cores][Dtlb];
  logic [31:0]  dtlb_ptr [3][Cores];
  logic         shadow_valid [3][Cores][Shadow];
  tlb_entry_t   shadow_entry [3][Cores][Shadow];
  wc_fills_t    shadow_fills [3][Cores][Shadow];
  logic         slice_valid [3][Slices][Sets][Ways];
  logic [2:0]   slice_plru [3][Slices][Sets];
  logic [127:0] slice_way [3][Slices][Sets][Ways];
  logic         ctx_valid [3][Contexts];

  localparam int unsigned VsEntries  = ReleaseCfg.VsWalkCacheEntries;
  localparam int unsigned GEntries   = ReleaseCfg.GWalkCacheEntries;
  localparam int unsigned GpaEntries = ReleaseCfg.GpaCacheEntries;
  localparam int unsigned ReplBits   = 4096;

  logic                wc_vs_valid [3][VsEntries];
  wc_entry_t           wc_vs_entry [3][VsEntries];
  logic [ReplBits-1:0] wc_vs_repl [3];
  logic                wc_g_valid [3][GEntries];
  wc_entry_t           wc_g_entry [3][GEntries];
  logic [ReplBits-1:0] wc_g_repl [3];
  logic                wc_gpa_valid [3][GpaEntries];
  wc_entry_t           wc_gpa_entry [3][GpaEntries];
  logic [ReplBits-1:0] wc_gpa_repl [3];

  // Slot 0 and 1 hold the two runs of a comparison, slot 2 a look in between
  event snap_event;
  int   snap_run;

  // L1s and shadow buffers
  for (genvar c = 0; c < Cores; c++) begin : g_core
    always @(snap_event) begin
      for (int i = 0; i < Itlb; i++) begin
        itlb_valid[snap_run][c][i] = tb_cluster.u_dut.g_core[c].u_core_tlb.u_itlb.valid_q[i];
        itlb_entry[snap_run][c][i] = tb_cluster.u_dut.g_core[c].u_core_tlb.u_itlb.entry_q[i];
      end
      for (int i = 0; i < Dtlb; i++) begin
        dtlb_valid[snap_run][c][i] = tb_cluster.u_dut.g_core[c].u_core_tlb.u_dtlb.valid_q[i];
        dtlb_entry[snap_run][c][i] = tb_cluster.u_dut.g_core[c].u_core_tlb.u_dtlb.entry_q[i];
      end
      for (int i = 0; i < Shadow; i++) begin
        shadow_valid[snap_run][c][i] = tb_cluster.u_dut.g_core[c].u_core_tlb.u_shadow.valid_q[i];
        shadow_entry[snap_run][c][i] = tb_cluster.u_dut.g_core[c].u_core_tlb.u_shadow.entry_q[i];
        shadow_fills[snap_run][c][i].valid = tb_cluster.u_dut.g_core[c].u_core_tlb.u_shadow.fill_valid_q[i];
        shadow_fills[snap_run][c][i].entry = tb_cluster.u_dut.g_core[c].u_core_tlb.u_shadow.fill_entry_q[i];
      end
      itlb_ptr[snap_run][c] = 32'(tb_cluster.u_dut.g_core[c].u_core_tlb.u_itlb.rr_ptr_q);
      dtlb_ptr[snap_run][c] = 32'(tb_cluster.u_dut.g_core[c].u_core_tlb.u_dtlb.rr_ptr_q);
    end
  end

  // Slices: valid and PLRU flops, and the RAM word of every way
  for (genvar s = 0; s < Slices; s++) begin : g_slice
    always @(snap_event) begin
      for (int set = 0; set < Sets; set++) begin
        for (int w = 0; w < Ways; w++)
          slice_valid[snap_run][s][set][w] = tb_cluster.u_dut.g_slice[s].u_slice.valid_q[set][w];
        slice_plru[snap_run][s][set] = tb_cluster.u_dut.g_slice[s].u_slice.plru_q[set];
      end
    end
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      always @(snap_event) begin
        for (int row = 0; row < Sets / Banks; row++) begin
          logic [4*128-1:0] word;
          word = tb_cluster.u_dut.g_slice[s].u_slice.g_bank[b].u_ram.mem_q[row];
          for (int w = 0; w < Ways; w++) slice_way[snap_run][s][row * Banks + b][w] = word[w*128 +: 128];
        end
      end
    end
  end

  always @(snap_event) begin
    for (int i = 0; i < Contexts; i++)
      ctx_valid[snap_run][i] = tb_cluster.u_dut.u_walk.u_walk_scheduler.ctx_valid_q[i];
  end

  // Walk caches. The replacement pointers are widened into one vector type.
  // Streaming them there instead left-justified them, for which Verilator
  // emits a call its runtime does not have.
  always @(snap_event) begin
    for (int i = 0; i < VsEntries; i++) begin
      wc_vs_valid[snap_run][i] = tb_cluster.u_dut.u_walk.u_walk_scheduler.u_wc_vs.valid_q[i];
      wc_vs_entry[snap_run][i] = tb_cluster.u_dut.u_walk.u_walk_scheduler.u_wc_vs.entry_q[i];
    end
    for (int i = 0; i < GEntries; i++) begin
      wc_g_valid[snap_run][i] = tb_cluster.u_dut.u_walk.u_walk_scheduler.u_wc_g.valid_q[i];
      wc_g_entry[snap_run][i] = tb_cluster.u_dut.u_walk.u_walk_scheduler.u_wc_g.entry_q[i];
    end
    for (int i = 0; i < GpaEntries; i++) begin
      wc_gpa_valid[snap_run][i] = tb_cluster.u_dut.u_walk.u_walk_scheduler.u_wc_gpa.valid_q[i];
      wc_gpa_entry[snap_run][i] = tb_cluster.u_dut.u_walk.u_walk_scheduler.u_wc_gpa.entry_q[i];
    end
    wc_vs_repl[snap_run]  = ReplBits'(tb_cluster.u_dut.u_walk.u_walk_scheduler.u_wc_vs.repl_q);
    wc_g_repl[snap_run]   = ReplBits'(tb_cluster.u_dut.u_walk.u_walk_scheduler.u_wc_g.repl_q);
    wc_gpa_repl[snap_run] = ReplBits'(tb_cluster.u_dut.u_walk.u_walk_scheduler.u_wc_gpa.repl_q);
  end

  // The coverage build copies a function into every call site and unrolls its
  // short loops there, which made the state model's test process hundreds of
  // megabytes of C++. The loops of these functions are kept rolled.
  function automatic int walk_cache_entries(int run);
    int count = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < VsEntries; i++) count += wc_vs_valid[run][i] === 1'b1;
    /*verilator unroll_disable*/
    for (int i = 0; i < GEntries; i++) count += wc_g_valid[run][i] === 1'b1;
    /*verilator unroll_disable*/
    for (int i = 0; i < GpaEntries; i++) count += wc_gpa_valid[run][i] === 1'b1;
    return count;
  endfunction

  function automatic int compare_walk_caches(int diffs);
    if (wc_vs_repl[0] !== wc_vs_repl[1]) diffs = report("VS walk cache replacement state", diffs);
    if (wc_g_repl[0] !== wc_g_repl[1]) diffs = report("G walk cache replacement state", diffs);
    if (wc_gpa_repl[0] !== wc_gpa_repl[1]) diffs = report("GPA cache replacement state", diffs);
    /*verilator unroll_disable*/
    for (int i = 0; i < VsEntries; i++)
      if (wc_vs_valid[0][i] !== wc_vs_valid[1][i] ||
          (wc_vs_valid[0][i] && wc_vs_entry[0][i] !== wc_vs_entry[1][i]))
        diffs = report($sformatf("VS walk cache entry %0d", i), diffs);
    /*verilator unroll_disable*/
    for (int i = 0; i < GEntries; i++)
      if (wc_g_valid[0][i] !== wc_g_valid[1][i] ||
          (wc_g_valid[0][i] && wc_g_entry[0][i] !== wc_g_entry[1][i]))
        diffs = report($sformatf("G walk cache entry %0d", i), diffs);
    /*verilator unroll_disable*/
    for (int i = 0; i < GpaEntries; i++)
      if (wc_gpa_valid[0][i] !== wc_gpa_valid[1][i] ||
          (wc_gpa_valid[0][i] && wc_gpa_entry[0][i] !== wc_gpa_entry[1][i]))
        diffs = report($sformatf("GPA cache entry %0d", i), diffs);
    return diffs;
  endfunction

  function automatic int shadow_count(int run, int core);
    int count = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < Shadow; i++) count += shadow_valid[run][core][i] === 1'b1;
    return count;
  endfunction

  task automatic snapshot(int run);
    snap_run = run;
    ->snap_event;
    #1;
  endtask

  bit expect_differences;

  function automatic int report(string what, int count);
    if (count < 20) begin
      if (expect_differences) $display("squash comparison: %s differs (expected)", what);
      else $error("squash comparison: %s differs", what);
    end
    return count + 1;
  endfunction

  function automatic void print_counts(int run);
    /*verilator unroll_disable*/
    for (int c = 0; c < Cores; c++) begin
      int itlb = 0;
      int dtlb = 0;
      int shadow = 0;
      /*verilator unroll_disable*/
      for (int i = 0; i < Itlb; i++) itlb += itlb_valid[run][c][i] === 1'b1;
      /*verilator unroll_disable*/
      for (int i = 0; i < Dtlb; i++) dtlb += dtlb_valid[run][c][i] === 1'b1;
      /*verilator unroll_disable*/
      for (int i = 0; i < Shadow; i++) shadow += shadow_valid[run][c][i] === 1'b1;
      $display("  core %0d: ITLB %0d valid, DTLB %0d valid, shadow %0d valid", c, itlb, dtlb, shadow);
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < Slices; s++) begin
      int n = 0;
      /*verilator unroll_disable*/
      for (int set = 0; set < Sets; set++)
        for (int w = 0; w < Ways; w++) n += slice_valid[run][s][set][w] === 1'b1;
      $display("  slice %0d: %0d valid", s, n);
    end
    $display("  walk caches: %0d valid", walk_cache_entries(run));
  endfunction

  // Valid guest entries of a run, so that a nested comparison shows it
  // compared some
  function automatic int guest_entries(int run);
    int count = 0;
    /*verilator unroll_disable*/
    for (int c = 0; c < Cores; c++) begin
      /*verilator unroll_disable*/
      for (int i = 0; i < Itlb; i++)
        count += itlb_valid[run][c][i] === 1'b1 && itlb_entry[run][c][i].virt === 1'b1;
      /*verilator unroll_disable*/
      for (int i = 0; i < Dtlb; i++)
        count += dtlb_valid[run][c][i] === 1'b1 && dtlb_entry[run][c][i].virt === 1'b1;
      /*verilator unroll_disable*/
      for (int i = 0; i < Shadow; i++)
        count += shadow_valid[run][c][i] === 1'b1 && shadow_entry[run][c][i].virt === 1'b1;
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < Slices; s++)
      for (int set = 0; set < Sets; set++)
        for (int w = 0; w < Ways; w++) begin
          tlb_entry_t entry = slice_unpack(slice_entry_t'(slice_way[run][s][set][w]));
          count += slice_valid[run][s][set][w] === 1'b1 && entry.virt === 1'b1;
        end
    return count;
  endfunction

  // Walk-cache fills held by a shadow entry; records not valid carry nothing
  function automatic bit fills_equal(wc_fills_t a, wc_fills_t b);
    if (a.valid !== b.valid) return 0;
    /*verilator unroll_disable*/
    for (int k = 0; k < WalkFills; k++)
      if (a.valid[k] === 1'b1 && a.entry[k] !== b.entry[k]) return 0;
    return 1;
  endfunction

  // Every valid shadow entry of one run has an equal one in the other
  function automatic int compare_shadow_sets(int c, int diffs);
    /*verilator unroll_disable*/
    for (int run = 0; run < 2; run++)
      for (int i = 0; i < Shadow; i++) begin
        bit found = 0;
        if (shadow_valid[run][c][i] !== 1'b1) continue;
        /*verilator unroll_disable*/
        for (int j = 0; j < Shadow; j++)
          if (shadow_valid[1 - run][c][j] === 1'b1 &&
              shadow_entry[1 - run][c][j] === shadow_entry[run][c][i] &&
              fills_equal(shadow_fills[1 - run][c][j], shadow_fills[run][c][i]))
            found = 1;
        if (!found)
          diffs = report($sformatf("core %0d shadow entry %0d of run %0d has no match", c, i, run),
                         diffs);
      end
    return diffs;
  endfunction

  // Run 0 had the wrong-path bursts, run 1 did not. With any_slot, a
  // shadow entry may sit in another slot of the other run.
  function automatic int compare(string scenario, bit expect_diff = 0, bit any_slot = 0);
    int diffs = 0;
    int valid_entries = 0;
    expect_differences = expect_diff;
    /*verilator unroll_disable*/
    for (int c = 0; c < Cores; c++) begin
      if (itlb_ptr[0][c] !== itlb_ptr[1][c])
        diffs = report($sformatf("core %0d ITLB pointer %0d / %0d", c, itlb_ptr[0][c], itlb_ptr[1][c]), diffs);
      if (dtlb_ptr[0][c] !== dtlb_ptr[1][c])
        diffs = report($sformatf("core %0d DTLB pointer %0d / %0d", c, dtlb_ptr[0][c], dtlb_ptr[1][c]), diffs);
      /*verilator unroll_disable*/
      for (int i = 0; i < Itlb; i++) begin
        if (itlb_valid[0][c][i] !== itlb_valid[1][c][i])
          diffs = report($sformatf("core %0d ITLB valid %0d", c, i), diffs);
        else if (itlb_valid[0][c][i] && itlb_entry[0][c][i] !== itlb_entry[1][c][i])
          diffs = report($sformatf("core %0d ITLB entry %0d (%h / %h)", c, i,
                                   itlb_entry[0][c][i].vpn, itlb_entry[1][c][i].vpn), diffs);
        valid_entries += itlb_valid[1][c][i] === 1'b1;
      end
      /*verilator unroll_disable*/
      for (int i = 0; i < Dtlb; i++) begin
        if (dtlb_valid[0][c][i] !== dtlb_valid[1][c][i])
          diffs = report($sformatf("core %0d DTLB valid %0d", c, i), diffs);
        else if (dtlb_valid[0][c][i] && dtlb_entry[0][c][i] !== dtlb_entry[1][c][i])
          diffs = report($sformatf("core %0d DTLB entry %0d (%h / %h)", c, i,
                                   dtlb_entry[0][c][i].vpn, dtlb_entry[1][c][i].vpn), diffs);
        valid_entries += dtlb_valid[1][c][i] === 1'b1;
      end
      if (any_slot) diffs = compare_shadow_sets(c, diffs);
      else
        /*verilator unroll_disable*/
        for (int i = 0; i < Shadow; i++) begin
          if (shadow_valid[0][c][i] !== shadow_valid[1][c][i])
            diffs = report($sformatf("core %0d shadow valid %0d", c, i), diffs);
          else if (shadow_valid[0][c][i] && (shadow_entry[0][c][i] !== shadow_entry[1][c][i] ||
                                             !fills_equal(shadow_fills[0][c][i], shadow_fills[1][c][i])))
            diffs = report($sformatf("core %0d shadow entry %0d", c, i), diffs);
        end
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < Slices; s++) begin
      /*verilator unroll_disable*/
      for (int set = 0; set < Sets; set++) begin
        if (slice_plru[0][s][set] !== slice_plru[1][s][set])
          diffs = report($sformatf("slice %0d set %0d PLRU %b / %b", s, set, slice_plru[0][s][set],
                                   slice_plru[1][s][set]), diffs);
        /*verilator unroll_disable*/
        for (int w = 0; w < Ways; w++) begin
          if (slice_valid[0][s][set][w] !== slice_valid[1][s][set][w])
            diffs = report($sformatf("slice %0d set %0d way %0d valid", s, set, w), diffs);
          else if (slice_valid[0][s][set][w] && slice_way[0][s][set][w] !== slice_way[1][s][set][w])
            diffs = report($sformatf("slice %0d set %0d way %0d tag", s, set, w), diffs);
          valid_entries += slice_valid[1][s][set][w] === 1'b1;
        end
      end
    end
    /*verilator unroll_disable*/
    for (int i = 0; i < Contexts; i++)
      if (ctx_valid[0][i] !== ctx_valid[1][i])
        diffs = report($sformatf("walk context %0d valid", i), diffs);
    diffs = compare_walk_caches(diffs);
    valid_entries += walk_cache_entries(1);
    $display("squash comparison %s: %0d walk-cache entries", scenario, walk_cache_entries(1));
    $display("squash comparison %s: %0d valid entries compared (%0d guest), %0d differences",
             scenario, valid_entries, guest_entries(1), diffs);
    if (valid_entries == 0) $error("squash comparison %s: no valid entry to compare", scenario);
    if (diffs != 0 && !expect_diff) gdt_tb_pkg::error_count += diffs;
    if (valid_entries == 0) gdt_tb_pkg::error_count++;
    return diffs;
  endfunction

endmodule
