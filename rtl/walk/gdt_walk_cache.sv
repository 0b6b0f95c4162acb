// Fully associative walk cache in flops. A lookup compares every entry at
// once and registers the matches, and in the next cycle the deepest match
// is selected and returned, so the longest prefix wins. Promoted fills are
// checked against the walker leaf's epoch and against the scope applied in
// the same cycle, replace every entry they overlap, and otherwise take the
// first invalid slot or the round-robin victim. A fill that the scope of
// its cycle covers still takes its slots and leaves them invalid.
// Scopes clean entries in place, and a lookup is refused in any cycle that
// writes the array.
module gdt_walk_cache
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned Entries = 32
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      shared_ids_i,
  // lookup, answered in the next cycle
  input  logic      lookup_valid_i,
  output logic      lookup_ready_o,
  input  wc_entry_t lookup_probe_i,
  input  logic      lookup_mxr_i,
  output logic      hit_o,
  output wc_entry_t hit_entry_o,
  // promoted fills
  input  logic      fill_valid_i,
  output logic      fill_ready_o,
  input  wc_fill_t  fill_i,
  input  epoch_t    epoch_i,
  // scope applied by the walker leaf in this cycle
  input  logic      scope_valid_i,
  input  scope_t    scope_i
);

  localparam int unsigned IdxWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned NumLevels = 1 << LevelWidth;

  typedef logic [IdxWidth-1:0] idx_t;

  logic                 running_q;
  logic [  Entries-1:0] valid_q;
  wc_entry_t            entry_q    [Entries];
  idx_t                 repl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  logic                 lookup;
  logic [  Entries-1:0] match;
  logic [NumLevels-1:0] level_hit;
  logic [  Entries-1:0] match_q;
  logic [NumLevels-1:0] level_hit_q;
  logic [  Entries-1:0] win;

  // Fills and scopes come first, and the cycle after a lookup reads the
  // entries as they were compared.
  assign lookup_ready_o = running_q && !fill_valid_i && !scope_valid_i;
  assign lookup         = lookup_valid_i && lookup_ready_o;

  always_comb begin
    level_hit = '0;
    for (int i = 0; i < Entries; i++) begin
      match[i] = valid_q[i] &&
        wc_lookup_match(entry_q[i], lookup_probe_i, shared_ids_i, lookup_mxr_i);
      if (match[i]) level_hit[entry_q[i].level] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q     <= '0;
      level_hit_q <= '0;
    end else begin
      match_q     <= lookup ? match : '0;
      level_hit_q <= lookup ? level_hit : '0;
    end
  end

  // Deepest level wins. The level of the answer comes straight from the
  // registered level hits, ahead of the entry select, because the walk
  // state after a hit depends on it most.
  always_comb begin
    hit_entry_o = '0;
    for (int i = 0; i < Entries; i++) begin
      win[i] = match_q[i] &&
          ((level_hit_q & ((NumLevels'(1) << entry_q[i].level) - NumLevels'(1))) == '0);
      if (win[i]) hit_entry_o = hit_entry_o | entry_q[i];
    end
    hit_entry_o.level = '0;
    for (int l = NumLevels - 1; l >= 0; l--) begin
      if (level_hit_q[l]) hit_entry_o.level = LevelWidth'(l);
    end
  end

  assign hit_o = level_hit_q != '0;

  // ---------------------------------------------------------------------------
  // Fills and scopes
  // ---------------------------------------------------------------------------
  logic               fill_take;
  logic               fill_write;
  logic               fill_stale;
  logic               fill_covered;
  logic               land;
  wc_entry_t          fill_entry;
  logic [Entries-1:0] dup;
  logic [Entries-1:0] clean;
  logic [Entries-1:0] free;
  logic [Entries-1:0] dup_pick;
  logic [Entries-1:0] free_pick;
  logic [Entries-1:0] repl_pick;
  logic [Entries-1:0] victim;
  logic [Entries-1:0] write;
  logic               dup_found;
  logic               free_found;
  logic               use_pointer;

  // The scope compare, which arrives late, decides only whether the fill
  // turns valid. A fill that the scope covers still takes its slots, and
  // they are left invalid, which keeps the compare off the entry enables.
  assign fill_ready_o = running_q;
  assign fill_take    = fill_valid_i && fill_ready_o;
  assign fill_stale   = epoch_stale(fill_i.epoch, epoch_i);
  assign fill_write   = fill_take && !fill_stale;
  assign fill_covered = scope_valid_i && wc_scope_match(scope_i, fill_i.entry);
  assign land         = fill_write && !fill_covered;

  always_comb begin
    fill_entry = fill_i.entry;
    if (fill_entry.kind != WcGpa)
      fill_entry.page = fill_entry.page & wc_level_mask(fill_entry.level);
  end

  // The slot is picked one-hot, the lowest overlapping entry first, then
  // the lowest free one. The overlap compare masks the page by level itself,
  // so it takes the fill as it came.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      dup[i]       = valid_q[i] && wc_overlap(fill_i.entry, entry_q[i]);
      clean[i]     = scope_valid_i && valid_q[i] && wc_scope_match(scope_i, entry_q[i]);
      free[i]      = !valid_q[i];
      repl_pick[i] = repl_q == idx_t'(i);
    end
    dup_found  = dup != '0;
    free_found = free != '0;
    dup_pick   = dup & ~(dup - 1'b1);
    free_pick  = free & ~(free - 1'b1);
  end

  assign use_pointer = !dup_found && !free_found;
  assign victim      = dup_found ? dup_pick : (free_found ? free_pick : repl_pick);

  // The data goes into every overlapping entry and every free slot, which
  // are all invalid afterwards except the victim, so the enables wait for
  // no pick. The pointer's slot is written only when it is the victim.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      write[i] = fill_write && (dup[i] || free[i] || (use_pointer && repl_pick[i]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      repl_q  <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (land && victim[i]) valid_q[i] <= 1'b1;
        else if (clean[i] || (write[i] && valid_q[i])) valid_q[i] <= 1'b0;
      end
      if (land && use_pointer) begin
        repl_q <= (repl_q == idx_t'(Entries - 1)) ? '0 : repl_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (write[i]) entry_q[i] <= fill_entry;
    end
  end

`ifndef SYNTHESIS
  logic dup_pair;
  logic landed_q;

  always_comb begin
    dup_pair = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      for (int j = i + 1; j < Entries; j++) begin
        if (valid_q[i] && valid_q[j] && wc_overlap(entry_q[i], entry_q[j])) begin
          dup_pair = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) landed_q <= 1'b0;
    else landed_q <= land && use_pointer;
  end

  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(win));
  a_hit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (match_q & ~valid_q) == '0);
  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dup_pair);
  a_repl_on_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (repl_q != $past(repl_q)) |-> landed_q);
  a_one_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_write |-> $onehot(victim));
  a_victim_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (victim & ~write) == '0 || !fill_write);
  a_repl_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(repl_q) < Entries);
  a_lookup_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup |-> !fill_valid_i && !scope_valid_i);
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !fill_ready_o && !lookup_ready_o);
`endif

endmodule
