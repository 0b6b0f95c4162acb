// Shadow buffer harness: one gdt_shadow_buffer with free lookups, inserts,
// retires, squashes and scopes. A symbolic ROB index is followed from the
// squash that covers it, and no L1 insert or slice record may then be
// triggered by an owner with that index, nor by owners that merely rode on
// an entry the index made.
module gdt_shadow_buffer_fv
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
  input  slice_id_t   ins_slice_i,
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
    .wc_fill_valid_o  (),
    .wc_fill_ready_i  (1'b1),
    .wc_fill_o        ()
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

  // The promotion of each entry and the owners it is made for. An L1 insert
  // is made for the owner of that L1, and a slice record for the owners that
  // have retired (state Retired or Done, upper state bit set).
  logic [Entries-1:0] itlb_retired;
  logic [Entries-1:0] dtlb_retired;
  logic [Entries-1:0] itlb_track;
  logic [Entries-1:0] dtlb_track;
  logic [Entries-1:0] slice_track;
  logic [Entries-1:0] unretired;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      itlb_retired[i] = u_shadow.itlb_owner_q[i].state[1];
      dtlb_retired[i] = u_shadow.dtlb_owner_q[i].state[1];
      itlb_track[i]   = u_shadow.itlb_head[i] && u_shadow.itlb_owner_q[i].rob == track_q;
      dtlb_track[i]   = u_shadow.dtlb_head[i] && u_shadow.dtlb_owner_q[i].rob == track_q;
      slice_track[i]  = u_shadow.slice_head[i] && u_shadow.prm_load &&
                        ((itlb_retired[i] && u_shadow.itlb_owner_q[i].rob == track_q) ||
                         (dtlb_retired[i] && u_shadow.dtlb_owner_q[i].rob == track_q));
      unretired[i]    =
        (u_shadow.itlb_head[i] && !rob_retired(u_shadow.itlb_owner_q[i].rob, retire_ptr)) ||
        (u_shadow.dtlb_head[i] && !rob_retired(u_shadow.dtlb_owner_q[i].rob, retire_ptr)) ||
        (u_shadow.slice_head[i] && u_shadow.prm_load &&
         !(itlb_retired[i] && rob_retired(u_shadow.itlb_owner_q[i].rob, retire_ptr)) &&
         !(dtlb_retired[i] && rob_retired(u_shadow.dtlb_owner_q[i].rob, retire_ptr)));
    end
  end

  f_no_squashed_itlb : assert property (@(posedge clk_i)
    !rst_ni || !squashed_q || itlb_track == '0);
  f_no_squashed_dtlb : assert property (@(posedge clk_i)
    !rst_ni || !squashed_q || dtlb_track == '0);
  f_no_squashed_slice : assert property (@(posedge clk_i)
    !rst_ni || !squashed_q || slice_track == '0);
  f_promote_retired : assert property (@(posedge clk_i)
    !rst_ni || unretired == '0);

  // The L1 insert of a head leaves from the stage register in the next cycle,
  // and no squash may reach it there.
  logic itlb_stage_track_q;
  logic dtlb_stage_track_q;
  logic stage_track;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itlb_stage_track_q <= 1'b0;
      dtlb_stage_track_q <= 1'b0;
    end else begin
      itlb_stage_track_q <= itlb_track != '0;
      dtlb_stage_track_q <= dtlb_track != '0;
    end
  end

  assign stage_track = (itlb_ins_valid && itlb_stage_track_q) ||
                       (dtlb_ins_valid && dtlb_stage_track_q);

  f_no_squashed_stage : assert property (@(posedge clk_i)
    !rst_ni || !squashed_q || !stage_track);

  // ---------------------------------------------------------------------------
  // Own path
  // ---------------------------------------------------------------------------
  // An access may take over an entry only where its own lookup would have
  // found that entry by itself: its own L1 missed in T+1, and its page
  // selects the slice the entry came from (the source slice). The harness
  // keeps the page and source slice of every entry from its insert, and
  // marks an owner that took its entry over any other way as riding on it.
  // The slice inputs are free, so an entry of one slice also stands for a
  // superpage that another page reaches through another slice.
  logic [PageBits-1:0] page_q         [Entries];
  slice_id_t           source_slice_q [Entries];
  logic [Entries-1:0]  same_page;
  logic [Entries-1:0]  own_slice;
  logic [Entries-1:0]  itlb_claim;
  logic [Entries-1:0]  dtlb_claim;
  logic [Entries-1:0]  claimable;
  logic [Entries-1:0]  made_by_track_q;
  logic [Entries-1:0]  itlb_rides_q;
  logic [Entries-1:0]  dtlb_rides_q;
  logic                own_page_slice_q;

  // A claim names the lookup as a new owner of an entry that stays
  function automatic logic spec_owner(logic [1:0] state, rob_idx_t rob, rob_idx_t who);
    return (state == 2'd1) && (rob == who);
  endfunction

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic fetch_side;
      fetch_side    = is_fetch(lookup_access_i);
      same_page[i]  = u_shadow.valid_q[i] && (page_q[i] == lookup_page_i);
      own_slice[i]  = source_slice_q[i] == lookup_slice_i;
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
      // the owner of the access's own side is free or younger
      claimable[i]  = fetch_side ?
        (u_shadow.itlb_owner_q[i].state == 2'd0 ||
         (u_shadow.itlb_owner_q[i].state == 2'd1 &&
          rob_older(lookup_rob, u_shadow.itlb_owner_q[i].rob, retire_ptr))) :
        (u_shadow.dtlb_owner_q[i].state == 2'd0 ||
         (u_shadow.dtlb_owner_q[i].state == 2'd1 &&
          rob_older(lookup_rob, u_shadow.dtlb_owner_q[i].rob, retire_ptr)));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (u_shadow.ins_here[i]) begin
        page_q[i]         <= ins_page_i;
        source_slice_q[i] <= ins_slice_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      made_by_track_q  <= '0;
      itlb_rides_q     <= '0;
      dtlb_rides_q     <= '0;
      own_page_slice_q <= 1'b0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (u_shadow.ins_here[i]) begin
          made_by_track_q[i] <= (ins_itlb_valid_i && itlb_owner == track_q) ||
                                (ins_dtlb_valid_i && dtlb_owner == track_q);
          itlb_rides_q[i]    <= 1'b0;
          dtlb_rides_q[i]    <= 1'b0;
        end else begin
          if (itlb_claim[i]) itlb_rides_q[i] <= lookup_l1_match_i || !own_slice[i];
          if (dtlb_claim[i]) dtlb_rides_q[i] <= lookup_l1_match_i || !own_slice[i];
        end
      end
      own_page_slice_q <= lookup_valid_i && ((same_page & own_slice) != '0);
    end
  end

  // An access whose own L1 matched becomes no owner
  f_l1_hit_no_claim : assert property (@(posedge clk_i)
    !rst_ni || !lookup_valid_i || !lookup_l1_match_i || (itlb_claim | dtlb_claim) == '0);

  // An access of another slice takes over no entry, and it hits only where
  // an entry of its page and its slice was held in T+1
  f_other_slice_no_claim : assert property (@(posedge clk_i)
    !rst_ni || ((itlb_claim | dtlb_claim) & ~own_slice) == '0);
  f_other_slice_no_hit : assert property (@(posedge clk_i)
    !rst_ni || !hit || own_page_slice_q);

  // Nothing is promoted for riding owners alone. An L1 insert goes for the
  // owner of that L1, and a slice record for whichever owners have retired.
  logic [Entries-1:0] itlb_ride;
  logic [Entries-1:0] dtlb_ride;
  logic [Entries-1:0] slice_ride;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      itlb_ride[i]  = u_shadow.itlb_head[i] && itlb_rides_q[i];
      dtlb_ride[i]  = u_shadow.dtlb_head[i] && dtlb_rides_q[i];
      slice_ride[i] = u_shadow.slice_head[i] && u_shadow.prm_load &&
                      !(itlb_retired[i] && !itlb_rides_q[i]) &&
                      !(dtlb_retired[i] && !dtlb_rides_q[i]);
    end
  end

  f_no_ride_promotion : assert property (@(posedge clk_i)
    !rst_ni || (itlb_ride | dtlb_ride | slice_ride) == '0);

  // After the squash of the followed index, an entry it made is promoted
  // only for an owner that reached it on its own path
  f_no_squashed_made : assert property (@(posedge clk_i)
    !rst_ni || !squashed_q || ((itlb_ride | dtlb_ride | slice_ride) & made_by_track_q) == '0);

`ifndef FORMAL
  a_no_squashed_promotion : assert property (@(posedge clk_i) disable iff (!rst_ni)
    squashed_q |-> (itlb_track | dtlb_track | slice_track) == '0 && !stage_track);
  a_promote_retired : assert property (@(posedge clk_i) disable iff (!rst_ni)
    itlb_ins_valid || dtlb_ins_valid || u_shadow.prm_load |-> unretired == '0);
  a_l1_hit_no_claim : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_i && lookup_l1_match_i |-> (itlb_claim | dtlb_claim) == '0);
  a_other_slice_no_claim : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_i |-> ((itlb_claim | dtlb_claim) & ~own_slice) == '0);
  a_other_slice_no_hit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_i && (same_page & own_slice) == '0 |=> !hit);
  a_no_ride_promotion : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_shadow.itlb_head != '0 || u_shadow.dtlb_head != '0 || u_shadow.prm_load |->
      (itlb_ride | dtlb_ride | slice_ride) == '0);
  a_no_squashed_made : assert property (@(posedge clk_i) disable iff (!rst_ni)
    squashed_q |-> ((itlb_ride | dtlb_ride | slice_ride) & made_by_track_q) == '0);
`endif

  c_squashed_then_retired : cover property (@(posedge clk_i)
    rst_ni && squashed_q && rob_retired(track_q, retire_ptr));
  c_promotion_after_squash : cover property (@(posedge clk_i)
    rst_ni && squashed_q && (itlb_ins_valid || dtlb_ins_valid || u_shadow.prm_load));
  c_track_promoted : cover property (@(posedge clk_i)
    rst_ni && (itlb_track != '0 || slice_track != '0));
  c_track_staged_squash : cover property (@(posedge clk_i)
    rst_ni && stage_track && squash_valid_i);
  c_l1_match_meets_entry : cover property (@(posedge clk_i)
    rst_ni && lookup_valid_i && lookup_l1_match_i && (same_page & own_slice & claimable) != '0);
  c_other_slice_meets_page : cover property (@(posedge clk_i)
    rst_ni && lookup_valid_i && !lookup_l1_match_i && (same_page & ~own_slice & claimable) != '0);

endmodule

`ifndef FORMAL
// Random driver for the shadow buffer harness in the simulator
module tb_shadow_buffer_fv;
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
  slice_id_t  ins_slice;
  logic       inv_valid;
  logic [2:0] inv_page;
  logic       inv_all;
  logic       prm_ready;
  rob_idx_t   track_rob;

  gdt_shadow_buffer_fv u_harness (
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
    .ins_slice_i      (ins_slice),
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
  int unsigned squashed_promotions;
  int unsigned track_promotions;
  int unsigned l1_match_meets;
  int unsigned other_slice_meets;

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
    ins_from_walk   = chance(50);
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
    if (u_harness.rst_ni && u_harness.squashed_q &&
        (u_harness.itlb_ins_valid || u_harness.dtlb_ins_valid || u_harness.u_shadow.prm_load)) begin
      squashed_promotions <= squashed_promotions + 1;
    end
    if (u_harness.rst_ni && (u_harness.itlb_track != '0 || u_harness.slice_track != '0)) begin
      track_promotions <= track_promotions + 1;
    end
    if (u_harness.rst_ni && lookup_valid && lookup_l1_match &&
        (u_harness.same_page & u_harness.own_slice & u_harness.claimable) != '0) begin
      l1_match_meets <= l1_match_meets + 1;
    end
    if (u_harness.rst_ni && lookup_valid && !lookup_l1_match &&
        (u_harness.same_page & ~u_harness.own_slice & u_harness.claimable) != '0) begin
      other_slice_meets <= other_slice_meets + 1;
    end
  end

  initial begin
    cycle               = 0;
    squashed_promotions = 0;
    track_promotions    = 0;
    l1_match_meets      = 0;
    other_slice_meets   = 0;
    track_rob           = rob_idx_t'($urandom_range(40, 4));
    wait (cycle == SimCycles);
    $display("tracked index %0d: %0d promotions, %0d promotions while it stood squashed",
             track_rob, track_promotions, squashed_promotions);
    $display("%0d lookups with an L1 match and %0d of another slice met an entry they could take over",
             l1_match_meets, other_slice_meets);
    if (track_promotions == 0) $error("the tracked index was never promoted");
    if (squashed_promotions == 0) $error("no promotion happened while the index stood squashed");
    if (l1_match_meets == 0) $error("no lookup with an L1 match met an entry it could take over");
    if (other_slice_meets == 0) $error("no lookup of another slice met an entry of its page");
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
