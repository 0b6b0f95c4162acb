// Shadow buffer harness for walk-cache fills: one gdt_shadow_buffer with free
// lookups, inserts with fill records, retires, squashes, scopes and a fill
// port that may stall. A symbolic ROB index is followed from the squash that
// covers it, and no fill record may then leave for an entry on behalf of an
// owner with that index, nor for owners that merely rode on an entry the
// index made. Every fill leaves only for an entry with a retired owner.
module gdt_shadow_fill_fv
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned Entries = FormalCfg.ShadowEntries
) (
  input  logic        clk_i,
  input  logic        lookup_valid_i,
  input  logic [2:0]  lookup_page_i,
  input  access_e     lookup_access_i,
  input  logic [3:0]  lookup_offset_i,     // ROB index ahead of the retire pointer
  input  logic        lookup_l1_match_i,   // the access's own L1 matched in T+1
  input  slice_id_t   lookup_slice_i,      // slice of the access's own page
  input  logic [1:0]  retire_step_i,
  input  logic        squash_valid_i,
  input  logic [3:0]  squash_offset_i,     // squash index minus (retire pointer - 1)
  input  logic        ins_valid_i,
  input  logic [2:0]  ins_page_i,
  input  perm_t       ins_perm_i,
  input  logic        ins_itlb_valid_i,
  input  logic [3:0]  ins_itlb_offset_i,   // owner minus (retire pointer - RecentRetire)
  input  logic        ins_dtlb_valid_i,
  input  logic [3:0]  ins_dtlb_offset_i,
  input  logic        ins_from_walk_i,
  input  logic [WalkFills-1:0] ins_fills_i,
  input  logic [2:0]  ins_fill_page_i,
  input  slice_id_t   ins_slice_i,
  input  logic        wc_fill_ready_i,
  input  logic        inv_valid_i,
  input  logic [2:0]  inv_page_i,
  input  logic        inv_all_i,
  input  logic        prm_ready_i,
  input  rob_idx_t    track_rob_i
);

  localparam int unsigned PageBits     = 3;
  localparam int unsigned RecentRetire = 4;

  logic rst_ni;

`ifdef FORMAL
  initial rst_ni = 1'b0;
  always @(posedge clk_i) rst_ni <= 1'b1;
`else
  initial begin
    rst_ni = 1'b0;
    repeat (2) @(posedge clk_i);
    rst_ni <= 1'b1;
  end
`endif

  // ROB indices
  // The retire pointer steps by zero to three, and every other index is
  // given as a distance from it, so all of them lie in the ROB window. The
  // proof covers one lap: the pointer stays in the lower half, so an index
  // names one instruction unless it is squashed and issued again. The design
  // works only with distances from the retire pointer, so every lap behaves
  // the same.
  rob_idx_t retire_q;
  rob_idx_t retire_ptr;
  rob_idx_t lookup_rob;
  rob_idx_t squash_idx;
  rob_idx_t itlb_owner;
  rob_idx_t dtlb_owner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) retire_q <= '0;
    else         retire_q <= retire_ptr;
  end

  assign retire_ptr = rob_idx_t'(retire_q + retire_step_i);
  assign lookup_rob = rob_idx_t'(retire_ptr + lookup_offset_i);
  assign squash_idx = rob_idx_t'(retire_ptr - 1 + squash_offset_i);
  assign itlb_owner = rob_idx_t'(retire_ptr - RecentRetire + ins_itlb_offset_i);
  assign dtlb_owner = rob_idx_t'(retire_ptr - RecentRetire + ins_dtlb_offset_i);

  // Narrowed inputs: eight pages of one context
  tlb_ctx_t    ctx;
  shadow_ins_t ins;
  scope_t      inv_scope;

  always_comb begin
    ctx      = '0;
    ctx.asid = asid_t'(1);

    ins                  = '0;
    ins.entry.vpn        = vpn_t'(ins_page_i);
    ins.entry.level      = Level4K;
    ins.entry.asid       = asid_t'(1);
    ins.entry.perm       = ins_perm_i;
    ins.itlb_owner_valid = ins_itlb_valid_i;
    ins.itlb_owner       = itlb_owner;
    ins.dtlb_owner_valid = ins_dtlb_valid_i;
    ins.dtlb_owner       = dtlb_owner;
    ins.from_walk        = ins_from_walk_i;
    ins.slice            = ins_slice_i;
    ins.fills.valid      = ins_from_walk_i ? ins_fills_i : '0;
    for (int k = 0; k < WalkFills; k++) begin
      ins.fills.entry[k].kind  = WcVs;
      ins.fills.entry[k].level = 2'(k + 1);
      ins.fills.entry[k].page  = vpn_t'(ins_fill_page_i) & wc_level_mask(2'(k + 1));
      ins.fills.entry[k].asid  = asid_t'(1);
      ins.fills.entry[k].ppn   = ppn_t'(k);
    end

    inv_scope      = '0;
    inv_scope.kind = inv_all_i ? ScopeAll : ScopeAddr;
    inv_scope.vpn  = vpn_t'(inv_page_i);
  end

  logic       hit;
  logic       hit_perm_ok;
  tlb_entry_t hit_entry;
  logic       itlb_ins_valid;
  tlb_entry_t itlb_ins_entry;
  logic       dtlb_ins_valid;
  tlb_entry_t dtlb_ins_entry;
  logic       prm_valid;
  promo_t     prm;
  logic       wc_fill_valid;
  wc_fill_t   wc_fill;

  gdt_shadow_buffer #(
    .Entries(Entries),
    .CoreId (0)
  ) u_shadow (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lookup_valid_i   (lookup_valid_i),
    .lookup_vpn_i     (vpn_t'(lookup_page_i)),
    .lookup_ctx_i     (ctx),
    .lookup_shared_i  (1'b0),
    .lookup_access_i  (lookup_access_i),
    .lookup_priv_i    (PrivS),
    .lookup_sum_i     (1'b0),
    .lookup_mxr_i     (1'b0),
    .lookup_rob_i     (lookup_rob),
    .lookup_slice_i   (lookup_slice_i),
    .lookup_l1_match_i(lookup_l1_match_i),
    .hit_o            (hit),
    .hit_perm_ok_o    (hit_perm_ok),
    .hit_entry_o      (hit_entry),
    .retire_ptr_i     (retire_ptr),
    .squash_valid_i   (squash_valid_i),
    .squash_idx_i     (squash_idx),
    .ins_valid_i      (ins_valid_i),
    .ins_i            (ins),
    .epoch_i          ('0),
    .inv_valid_i      (inv_valid_i),
    .inv_scope_i      (inv_scope),
    .inv_epoch_i      ('0),
    .itlb_ins_valid_o (itlb_ins_valid),
    .itlb_ins_entry_o (itlb_ins_entry),
    .dtlb_ins_valid_o (dtlb_ins_valid),
    .dtlb_ins_entry_o (dtlb_ins_entry),
    .prm_valid_o      (prm_valid),
    .prm_ready_i      (prm_ready_i),
    .prm_o            (prm),
    .wc_fill_valid_o  (wc_fill_valid),
    .wc_fill_ready_i  (wc_fill_ready_i),
    .wc_fill_o        (wc_fill)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  rob_idx_t track_q;

  always_ff @(posedge clk_i) track_q <= track_rob_i;

  f_track_constant : assume property (@(posedge clk_i)
    !rst_ni || track_rob_i == track_q);

  // The simulation lets the pointer wrap, since its promotions never wait
  // long enough for an index to come round again
`ifdef FORMAL
  f_one_lap : assume property (@(posedge clk_i)
    !rst_ni || !retire_ptr[RobIdxWidth-1]);
`endif

  // ---------------------------------------------------------------------------
  // Squashed index
  // ---------------------------------------------------------------------------
  // squashed_q is set by a squash covering the symbolic index and cleared
  // when the index comes back as a new lookup or insert owner, that is as a
  // new instruction.
  logic squash_covers;
  logic reissued;
  logic squashed_q;

  assign squash_covers = squash_valid_i && rob_squashed(track_q, squash_idx, retire_ptr);
  assign reissued      = (lookup_valid_i && lookup_rob == track_q) ||
                         (ins_valid_i && ins_itlb_valid_i && itlb_owner == track_q) ||
                         (ins_valid_i && ins_dtlb_valid_i && dtlb_owner == track_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni)            squashed_q <= 1'b0;
    else if (squash_covers) squashed_q <= 1'b1;
    else if (reissued)      squashed_q <= 1'b0;
  end

  // The fill register loads from the head entry of the fill stream, for the
  // owners that have retired (state Retired or Done, upper state bit set).
  logic [Entries-1:0] itlb_retired;
  logic [Entries-1:0] dtlb_retired;
  logic [Entries-1:0] fill_track;
  logic [Entries-1:0] unretired;
  logic               fill_loaded_q;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      itlb_retired[i] = u_shadow.itlb_owner_q[i].state[1];
      dtlb_retired[i] = u_shadow.dtlb_owner_q[i].state[1];
      fill_track[i]   = u_shadow.fill_head[i] && u_shadow.fill_load &&
                        ((itlb_retired[i] && u_shadow.itlb_owner_q[i].rob == track_q) ||
                         (dtlb_retired[i] && u_shadow.dtlb_owner_q[i].rob == track_q));
      unretired[i]    = u_shadow.fill_head[i] && u_shadow.fill_load &&
        !(itlb_retired[i] && rob_retired(u_shadow.itlb_owner_q[i].rob, retire_ptr)) &&
        !(dtlb_retired[i] && rob_retired(u_shadow.dtlb_owner_q[i].rob, retire_ptr));
    end
  end

  // a fill on the port is new only after a load of the fill register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni)                                fill_loaded_q <= 1'b0;
    else if (u_shadow.fill_load)                fill_loaded_q <= 1'b1;
    else if (wc_fill_valid && wc_fill_ready_i)  fill_loaded_q <= 1'b0;
  end

  f_no_squashed_fill : assert property (@(posedge clk_i)
    !rst_ni || !squashed_q || fill_track == '0);
  f_fill_retired : assert property (@(posedge clk_i)
    !rst_ni || unretired == '0);
  f_fill_loaded : assert property (@(posedge clk_i)
    !rst_ni || !wc_fill_valid || fill_loaded_q);

  // Entries made for the followed index
  // An owner rides on an entry when it took the entry over while its own L1
  // matched in T+1, or from a page of another slice than the entry's source
  // slice, as in the shadow buffer harness. After the squash of the index
  // that made an entry, its fills leave only for an owner that reached it on
  // its own path.
  slice_id_t          source_slice_q [Entries];
  logic [Entries-1:0] itlb_claim;
  logic [Entries-1:0] dtlb_claim;
  logic [Entries-1:0] made_by_track_q;
  logic [Entries-1:0] itlb_rides_q;
  logic [Entries-1:0] dtlb_rides_q;
  logic [Entries-1:0] fill_ride;

  function automatic logic spec_owner(logic [1:0] state, rob_idx_t rob, rob_idx_t who);
    return (state == 2'd1) && (rob == who);
  endfunction

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      itlb_claim[i] = lookup_valid_i && u_shadow.valid_q[i] && !u_shadow.ins_here[i] &&
                      spec_owner(u_shadow.itlb_owner_d[i].state, u_shadow.itlb_owner_d[i].rob,
                                 lookup_rob) &&
                      !spec_owner(u_shadow.itlb_owner_q[i].state, u_shadow.itlb_owner_q[i].rob,
                                  lookup_rob);
      dtlb_claim[i] = lookup_valid_i && u_shadow.valid_q[i] && !u_shadow.ins_here[i] &&
                      spec_owner(u_shadow.dtlb_owner_d[i].state, u_shadow.dtlb_owner_d[i].rob,
                                 lookup_rob) &&
                      !spec_owner(u_shadow.dtlb_owner_q[i].state, u_shadow.dtlb_owner_q[i].rob,
                                  lookup_rob);
      fill_ride[i]  = made_by_track_q[i] && u_shadow.fill_head[i] && u_shadow.fill_load &&
                      !(itlb_retired[i] && !itlb_rides_q[i]) &&
                      !(dtlb_retired[i] && !dtlb_rides_q[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (u_shadow.ins_here[i]) source_slice_q[i] <= ins_slice_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      made_by_track_q <= '0;
      itlb_rides_q    <= '0;
      dtlb_rides_q    <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (u_shadow.ins_here[i]) begin
          made_by_track_q[i] <= (ins_itlb_valid_i && itlb_owner == track_q) ||
                                (ins_dtlb_valid_i && dtlb_owner == track_q);
          itlb_rides_q[i]    <= 1'b0;
          dtlb_rides_q[i]    <= 1'b0;
        end else begin
          if (itlb_claim[i]) begin
            itlb_rides_q[i] <= lookup_l1_match_i || (source_slice_q[i] != lookup_slice_i);
          end
          if (dtlb_claim[i]) begin
            dtlb_rides_q[i] <= lookup_l1_match_i || (source_slice_q[i] != lookup_slice_i);
          end
        end
      end
    end
  end

  f_no_squashed_made_fill : assert property (@(posedge clk_i)
    !rst_ni || !squashed_q || fill_ride == '0);

`ifndef FORMAL
  a_no_squashed_fill : assert property (@(posedge clk_i) disable iff (!rst_ni)
    squashed_q && u_shadow.fill_load |-> fill_track == '0);
  a_fill_retired : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_shadow.fill_load |-> unretired == '0);
  a_fill_loaded : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wc_fill_valid |-> fill_loaded_q);
  a_no_squashed_made_fill : assert property (@(posedge clk_i) disable iff (!rst_ni)
    squashed_q && u_shadow.fill_load |-> fill_ride == '0);
`endif

  c_fill_after_squash : cover property (@(posedge clk_i)
    rst_ni && squashed_q && u_shadow.fill_load);
  c_track_fill : cover property (@(posedge clk_i)
    rst_ni && fill_track != '0);
  c_made_fill_after_squash : cover property (@(posedge clk_i)
    rst_ni && squashed_q && u_shadow.fill_load && (u_shadow.fill_head & made_by_track_q) != '0);
  c_fill_stalled : cover property (@(posedge clk_i)
    rst_ni && wc_fill_valid && !wc_fill_ready_i && u_shadow.fill_head != '0);

endmodule

`ifndef FORMAL
// Random driver for the shadow fill harness in the simulator
module tb_shadow_fill_fv;
  import gdt_pkg::*;

  localparam int unsigned SimCycles = 10000;

  logic       clk;
  logic       lookup_valid;
  logic [2:0] lookup_page;
  access_e    lookup_access;
  logic [3:0] lookup_offset;
  logic       lookup_l1_match;
  slice_id_t  lookup_slice;
  logic [1:0] retire_step;
  logic       squash_valid;
  logic [3:0] squash_offset;
  logic       ins_valid;
  logic [2:0] ins_page;
  perm_t      ins_perm;
  logic       ins_itlb_valid;
  logic [3:0] ins_itlb_offset;
  logic       ins_dtlb_valid;
  logic [3:0] ins_dtlb_offset;
  logic       ins_from_walk;
  logic [WalkFills-1:0] ins_fills;
  logic [2:0] ins_fill_page;
  slice_id_t  ins_slice;
  logic       wc_fill_ready;
  logic       inv_valid;
  logic [2:0] inv_page;
  logic       inv_all;
  logic       prm_ready;
  rob_idx_t   track_rob;

  gdt_shadow_fill_fv u_harness (
    .clk_i            (clk),
    .lookup_valid_i   (lookup_valid),
    .lookup_page_i    (lookup_page),
    .lookup_access_i  (lookup_access),
    .lookup_offset_i  (lookup_offset),
    .lookup_l1_match_i(lookup_l1_match),
    .lookup_slice_i   (lookup_slice),
    .retire_step_i    (retire_step),
    .squash_valid_i   (squash_valid),
    .squash_offset_i  (squash_offset),
    .ins_valid_i      (ins_valid),
    .ins_page_i       (ins_page),
    .ins_perm_i       (ins_perm),
    .ins_itlb_valid_i (ins_itlb_valid),
    .ins_itlb_offset_i(ins_itlb_offset),
    .ins_dtlb_valid_i (ins_dtlb_valid),
    .ins_dtlb_offset_i(ins_dtlb_offset),
    .ins_from_walk_i  (ins_from_walk),
    .ins_fills_i      (ins_fills),
    .ins_fill_page_i  (ins_fill_page),
    .ins_slice_i      (ins_slice),
    .wc_fill_ready_i  (wc_fill_ready),
    .inv_valid_i      (inv_valid),
    .inv_page_i       (inv_page),
    .inv_all_i        (inv_all),
    .prm_ready_i      (prm_ready),
    .track_rob_i      (track_rob)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  int unsigned cycle;
  int unsigned squashed_fills;
  int unsigned track_fills;
  int unsigned made_fills;

  always @(negedge clk) begin
    lookup_valid    = chance(60);
    lookup_page     = 3'($urandom);
    lookup_access   = chance(40) ? AccFetch : (chance(50) ? AccLoad : AccStore);
    lookup_offset   = 4'($urandom);
    retire_step     = chance(10) ? 2'($urandom_range(3)) : 2'd0;
    squash_valid    = chance(3);
    squash_offset   = 4'($urandom);
    if (chance(50) && rob_idx_t'(track_rob - u_harness.retire_ptr) inside {[1:15]}) begin
      squash_offset = 4'(track_rob - u_harness.retire_ptr);
    end
    ins_valid       = chance(20);
    ins_page        = 3'($urandom);
    ins_perm        = '{r: 1'b1, w: chance(50), x: chance(50), u: 1'b0, a: 1'b1, d: chance(50)};
    ins_itlb_valid  = chance(50);
    ins_itlb_offset = 4'($urandom);
    ins_dtlb_valid  = chance(50);
    ins_dtlb_offset = 4'($urandom);
    ins_from_walk   = chance(70);
    ins_fills       = WalkFills'($urandom);
    ins_fill_page   = 3'($urandom);
    wc_fill_ready   = chance(60);
    // Name the tracked index as an owner now and then
    if (chance(30) && rob_idx_t'(track_rob - u_harness.retire_ptr + 4) < 16) begin
      ins_itlb_offset = 4'(track_rob - u_harness.retire_ptr + 4);
      ins_dtlb_offset = ins_itlb_offset;
    end
    // A squashed index mostly stays away for a while, as a refetch takes time
    if (u_harness.squashed_q && chance(95)) begin
      if (rob_idx_t'(u_harness.retire_ptr + lookup_offset) == track_rob) lookup_offset++;
      if (rob_idx_t'(u_harness.retire_ptr - 4 + ins_itlb_offset) == track_rob) ins_itlb_offset++;
      if (rob_idx_t'(u_harness.retire_ptr - 4 + ins_dtlb_offset) == track_rob) ins_dtlb_offset++;
    end
    inv_valid       = chance(3);
    inv_page        = 3'($urandom);
    inv_all         = chance(30);
    prm_ready       = chance(70);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.rst_ni && u_harness.squashed_q && u_harness.u_shadow.fill_load) begin
      squashed_fills <= squashed_fills + 1;
    end
    if (u_harness.rst_ni && u_harness.fill_track != '0) track_fills <= track_fills + 1;
    if (u_harness.rst_ni && u_harness.squashed_q && u_harness.u_shadow.fill_load &&
        (u_harness.u_shadow.fill_head & u_harness.made_by_track_q) != '0) begin
      made_fills <= made_fills + 1;
    end
  end

  initial begin
    cycle               = 0;
    squashed_fills      = 0;
    track_fills         = 0;
    made_fills          = 0;
    track_rob           = rob_idx_t'($urandom_range(40, 4));
    wait (cycle == SimCycles);
    $display("tracked index %0d: %0d fills, %0d fills while it stood squashed, %0d of them from entries it made",
             track_rob, track_fills, squashed_fills, made_fills);
    if (track_fills == 0) $error("no fill left for the tracked index");
    if (squashed_fills == 0) $error("no fill left while the index stood squashed");
    // +MADE asks for a fill from an entry that the index made before its squash
    if ($test$plusargs("MADE") && made_fills == 0) begin
      $error("no fill left from an entry that the squashed index made");
    end
    $display("TEST PASSED");
    $finish;
  end

  // L1 match and slices
  // These inputs are drawn by a process of their own, declared last, so the
  // stream of every other input stays as the seeds were chosen for. Most
  // pages select the slice of their low page bits, and a few stand for
  // another page of a superpage that selects another slice.
  logic      lookup_other;
  logic      ins_other;
  slice_id_t lookup_other_slice;
  slice_id_t ins_other_slice;

  always @(negedge clk) begin
    lookup_l1_match    = chance(20);
    lookup_other       = chance(20);
    lookup_other_slice = slice_id_t'($urandom);
    ins_other          = chance(20);
    ins_other_slice    = slice_id_t'($urandom);
  end

  assign lookup_slice = lookup_other ? lookup_other_slice : slice_id_t'(lookup_page[1:0]);
  assign ins_slice    = ins_other ? ins_other_slice : slice_id_t'(ins_page[1:0]);

endmodule
`endif
