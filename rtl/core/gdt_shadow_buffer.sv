// Shadow fill buffer. Every translation that the miss handler obtains waits
// here, owned per L1 by the oldest instruction that used it, until an owner
// retires. Lookups compare and select beside the L1 in T+1 and read out in T+2.
// A lookup only matches entries of the slice that its own page selects, and
// it takes no owner when its own L1 hits.
// Promotion then writes the L1 of each retired owner and sends one slice
// fill or LRU touch and the walk-cache fills of each entry, each of the four
// streams in retire order. This module keeps the entries and their owners and
// decides what joins each stream; gdt_shadow_promote orders and sends them.
module gdt_shadow_buffer
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned Entries = 16,
  parameter int unsigned CoreId  = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // lookup, compared in T+1
  input logic      lookup_valid_i,
  input vpn_t      lookup_vpn_i,
  input tlb_ctx_t  lookup_ctx_i,
  input logic      lookup_shared_i,
  input access_e   lookup_access_i,
  input priv_e     lookup_priv_i,
  input logic      lookup_sum_i,
  input logic      lookup_mxr_i,
  input logic      lookup_gmxr_i,
  input rob_idx_t  lookup_rob_i,
  input slice_id_t lookup_slice_i,
  input logic      lookup_l1_match_i,

  // selected hit in T+2
  output logic       hit_o,
  output logic       hit_perm_ok_o,
  output tlb_entry_t hit_entry_o,

  input rob_idx_t retire_ptr_i,
  input logic     squash_valid_i,
  input rob_idx_t squash_idx_i,

  // new translations from the miss handler
  input logic        ins_valid_i,
  input shadow_ins_t ins_i,

  // leaf
  input epoch_t epoch_i,
  input logic   inv_valid_i,
  input scope_t inv_scope_i,
  input epoch_t inv_epoch_i,

  // promotion
  output logic       itlb_ins_valid_o,
  output tlb_entry_t itlb_ins_entry_o,
  output logic       dtlb_ins_valid_o,
  output tlb_entry_t dtlb_ins_entry_o,
  output logic       prm_valid_o,
  input  logic       prm_ready_i,
  output promo_t     prm_o,
  output logic       wc_fill_valid_o,
  input  logic       wc_fill_ready_i,
  output wc_fill_t   wc_fill_o
);

  typedef enum logic [1:0] {
    OwnerNone    = 2'd0,
    OwnerSpec    = 2'd1,
    OwnerRetired = 2'd2,
    OwnerDone    = 2'd3
  } owner_state_e;

  typedef struct packed {
    owner_state_e state;
    rob_idx_t     rob;
  } owner_t;

  // Spec and Retired owners still need the entry
  function automatic logic owner_live(owner_state_e state);
    return (state == OwnerSpec) || (state == OwnerRetired);
  endfunction

  function automatic logic owner_retired(owner_state_e state);
    return (state == OwnerRetired) || (state == OwnerDone);
  endfunction

  function automatic logic entry_needed(owner_state_e itlb, owner_state_e dtlb, logic slice_done,
                                        logic fills_left);
    return owner_live(itlb) || owner_live(dtlb) ||
      ((!slice_done || fills_left) && (owner_retired(itlb) || owner_retired(dtlb)));
  endfunction

  // state
  logic [Entries-1:0]                valid_q;
  tlb_entry_t                        entry_q        [Entries];
  epoch_t                            epoch_q        [Entries];
  owner_t                            itlb_owner_q   [Entries];
  owner_t                            dtlb_owner_q   [Entries];
  logic [Entries-1:0]                slice_done_q;
  logic [Entries-1:0]                from_walk_q;
  slice_id_t                         source_slice_q [Entries];
  set_idx_t                          set_q          [Entries];
  way_t                              way_q          [Entries];
  logic [Entries-1:0][WalkFills-1:0] fill_valid_q;
  wc_entry_t [WalkFills-1:0]         fill_entry_q   [Entries];

  logic lookup_fetch;
  assign lookup_fetch = is_fetch(lookup_access_i);

  // T+1 compare
  logic [Entries-1:0]                inv_hit;
  logic [Entries-1:0]                match;
  logic [Entries-1:0]                perm_good;
  logic [Entries-1:0][WalkFills-1:0] fill_clean;
  logic [WalkFills-1:0]              ins_fill_keep;

  always_comb begin
    for (int k = 0; k < WalkFills; k++) begin
      ins_fill_keep[k] = ins_i.fills.valid[k] &&
        !(inv_valid_i && wc_scope_match(inv_scope_i, ins_i.fills.entry[k]));
    end
    for (int i = 0; i < Entries; i++) begin
      for (int k = 0; k < WalkFills; k++) begin
        fill_clean[i][k] = inv_valid_i && wc_scope_match(inv_scope_i, fill_entry_q[i][k]);
      end
      inv_hit[i]   = valid_q[i] && inv_valid_i && scope_match(inv_scope_i, entry_q[i]);
      match[i]     = lookup_valid_i && valid_q[i] &&
                     entry_match(entry_q[i], lookup_vpn_i, lookup_ctx_i, lookup_shared_i) &&
                     entry_usable(entry_q[i], lookup_access_i, lookup_gmxr_i) &&
                     (source_slice_q[i] == lookup_slice_i);
      perm_good[i] = entry_perm_ok(entry_q[i], lookup_access_i, lookup_priv_i,
                                   lookup_sum_i, lookup_mxr_i);
    end
  end

  // Owners of a new translation. The squash of this cycle arrives late, so
  // everything but the final owner states and ins_live is judged on the
  // owners before the squash.
  logic     ins_itlb_retired;
  logic     ins_dtlb_retired;
  logic     ins_itlb_spec;
  logic     ins_dtlb_spec;
  logic     ins_itlb_squashed;
  logic     ins_dtlb_squashed;
  owner_t   ins_itlb;
  owner_t   ins_dtlb;
  logic     ins_live;
  logic     ins_any_retired;

  always_comb begin
    ins_itlb_retired  = ins_i.itlb_owner_valid && rob_retired(ins_i.itlb_owner, retire_ptr_i);
    ins_dtlb_retired  = ins_i.dtlb_owner_valid && rob_retired(ins_i.dtlb_owner, retire_ptr_i);
    ins_itlb_spec     = ins_i.itlb_owner_valid && !ins_itlb_retired;
    ins_dtlb_spec     = ins_i.dtlb_owner_valid && !ins_dtlb_retired;
    ins_itlb_squashed = squash_valid_i && rob_squashed(ins_i.itlb_owner, squash_idx_i,
                                                       retire_ptr_i);
    ins_dtlb_squashed = squash_valid_i && rob_squashed(ins_i.dtlb_owner, squash_idx_i,
                                                       retire_ptr_i);

    ins_itlb.rob   = ins_i.itlb_owner;
    ins_dtlb.rob   = ins_i.dtlb_owner;
    ins_itlb.state = ins_itlb_retired ? OwnerRetired :
                     (ins_itlb_spec && !ins_itlb_squashed) ? OwnerSpec : OwnerNone;
    ins_dtlb.state = ins_dtlb_retired ? OwnerRetired :
                     (ins_dtlb_spec && !ins_dtlb_squashed) ? OwnerSpec : OwnerNone;

    ins_any_retired = ins_itlb_retired || ins_dtlb_retired;
    ins_live        = ins_any_retired || (ins_itlb_spec && !ins_itlb_squashed) ||
                      (ins_dtlb_spec && !ins_dtlb_squashed);
  end

  // Pairwise order of every owner index and of the two owners of the insert.
  // Two owners that are both speculative, or that retire in the same cycle,
  // lie within the ROB window, so the sign of their difference orders them.
  // We compare registered indices here, and the retire pointer only picks
  // among the results.
  localparam int unsigned Owners = 2 * Entries + 2;
  localparam int unsigned InsItlbSlot = 2 * Entries;
  localparam int unsigned InsDtlbSlot = 2 * Entries + 1;

  rob_idx_t [Owners-1:0]             owner_rob;
  logic     [Owners-1:0][Owners-1:0] rob_first;
  logic     [Owners-1:0][Owners-1:0] rob_same;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      owner_rob[i]           = itlb_owner_q[i].rob;
      owner_rob[Entries + i] = dtlb_owner_q[i].rob;
    end
    owner_rob[InsItlbSlot] = ins_i.itlb_owner;
    owner_rob[InsDtlbSlot] = ins_i.dtlb_owner;
  end

  always_comb begin
    rob_first = '0;
    rob_same  = '0;
    for (int p = 0; p < Owners; p++) begin
      rob_same[p][p] = 1'b1;
      for (int q = p + 1; q < Owners; q++) begin
        rob_idx_t diff;
        diff            = owner_rob[p] - owner_rob[q];
        rob_first[p][q] = diff[RobIdxWidth-1];
        rob_first[q][p] = !diff[RobIdxWidth-1] && (diff != '0);
        rob_same[p][q]  = diff == '0;
        rob_same[q][p]  = diff == '0;
      end
    end
  end

  // Insert slot: the first free entry, else the entry whose oldest owner is
  // youngest, among entries that are still wholly speculative. That entry
  // is replaced only when the new one has an older owner (or a retired one).
  // The hit vector of this cycle plays no part.
  logic [Entries-1:0] itlb_spec;
  logic [Entries-1:0] dtlb_spec;
  logic [Entries-1:0] replaceable;
  logic [Entries-1:0] held_replaceable;
  logic [Entries-1:0] age_by_dtlb;
  logic [Entries-1:0] held_youngest;
  logic [Entries-1:0] youngest;
  logic [Entries-1:0] ins_beats;
  logic [Entries-1:0] first_free;
  logic               any_free;
  logic               any_victim;
  logic               victim_beaten;
  logic               ins_age_by_dtlb;

  // Retirement only takes entries out of the replaceable set, and the owners
  // of a replaceable entry are all speculative. The age order among those
  // entries therefore comes from registered state alone, and the retire
  // pointer only masks it. Bit [a][b] of the tables compares owner a of
  // entry i (itlb, dtlb) with owner b of entry j or of the insert.
  logic [Entries-1:0][Entries-1:0][1:0][1:0] owner_younger;
  logic [Entries-1:0][1:0][1:0]              owner_ins_first;
  logic [Entries-1:0][Entries-1:0]           younger_or_tie;
  logic [Entries-1:0][1:0]                   ins_first;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      age_by_dtlb[i] = (dtlb_owner_q[i].state == OwnerSpec) &&
                       ((itlb_owner_q[i].state != OwnerSpec) || rob_first[Entries + i][i]);
      for (int a = 0; a < 2; a++) begin
        for (int b = 0; b < 2; b++) begin
          for (int j = 0; j < Entries; j++) begin
            owner_younger[i][j][a][b] = rob_first[a * Entries + i][b * Entries + j] ||
                                        (rob_same[a * Entries + i][b * Entries + j] && (j < i));
          end
          owner_ins_first[i][a][b] = rob_first[InsItlbSlot+b][a*Entries+i];
        end
      end
    end
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        younger_or_tie[i][j] = owner_younger[i][j][age_by_dtlb[i]][age_by_dtlb[j]];
      end
      ins_first[i] = owner_ins_first[i][age_by_dtlb[i]];
    end
  end

  // An entry leaves the replaceable set when its oldest owner retires, so
  // retirement removes the oldest entries first and the youngest one stays
  // the youngest until every entry has left. We pick it among the entries
  // held before this cycle's retirement and only mask it with the retire
  // pointer, which arrives late.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      itlb_spec[i]        = (itlb_owner_q[i].state == OwnerSpec) &&
                            !rob_retired(itlb_owner_q[i].rob, retire_ptr_i);
      dtlb_spec[i]        = (dtlb_owner_q[i].state == OwnerSpec) &&
                            !rob_retired(dtlb_owner_q[i].rob, retire_ptr_i);
      replaceable[i]      = valid_q[i] && (itlb_spec[i] || dtlb_spec[i]) &&
                            (itlb_spec[i] || itlb_owner_q[i].state == OwnerNone) &&
                            (dtlb_spec[i] || dtlb_owner_q[i].state == OwnerNone);
      held_replaceable[i] = valid_q[i] &&
                            ((itlb_owner_q[i].state == OwnerSpec) ||
                             (dtlb_owner_q[i].state == OwnerSpec)) &&
                            (itlb_owner_q[i].state inside {OwnerSpec, OwnerNone}) &&
                            (dtlb_owner_q[i].state inside {OwnerSpec, OwnerNone});
    end

    ins_age_by_dtlb = ins_dtlb_spec && (!ins_itlb_spec || rob_first[InsDtlbSlot][InsItlbSlot]);

    for (int i = 0; i < Entries; i++) begin
      held_youngest[i] = held_replaceable[i];
      for (int j = 0; j < Entries; j++) begin
        if (held_replaceable[j] && (j != i) && younger_or_tie[i][j]) begin
          held_youngest[i] = 1'b0;
        end
      end
      youngest[i]  = held_youngest[i] && replaceable[i];
      ins_beats[i] = (ins_itlb_spec || ins_dtlb_spec) && ins_first[i][ins_age_by_dtlb];
    end

    any_free = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      first_free[i] = !valid_q[i] && !any_free;
      any_free      = any_free || !valid_q[i];
    end
    any_victim    = |replaceable;
    victim_beaten = |(youngest & ins_beats);
  end

  // The victim is judged on the owners before the squash. Where a squash
  // leaves an owner of the insert, it leaves the older one, so the verdict
  // is the same. Where it leaves none, ins_live refuses the insert.
  logic               ins_base;
  logic               ins_ok;
  logic [Entries-1:0] ins_slot;

  assign ins_base = ins_valid_i && !epoch_stale(ins_i.epoch, epoch_i) &&
                    !(inv_valid_i && scope_match(inv_scope_i, ins_i.entry));
  assign ins_ok   = ins_base && ins_live &&
                    (any_free || (any_victim && (ins_any_retired || victim_beaten)));
  assign ins_slot = any_free ? first_free : youngest;

  // promotion streams
  logic [Entries-1:0]                  itlb_pending;
  logic [Entries-1:0]                  dtlb_pending;
  logic [Entries-1:0]                  slice_pending;
  logic [Entries-1:0]                  fill_pending;
  logic [Entries-1:0]                  itlb_push;
  logic [Entries-1:0]                  dtlb_push;
  logic [Entries-1:0]                  slice_push;
  logic [Entries-1:0]                  fill_push;
  logic [Entries-1:0]                  itlb_head;
  logic [Entries-1:0]                  dtlb_head;
  logic [Entries-1:0]                  slice_head;
  logic [Entries-1:0]                  fill_head;
  logic                                prm_load;
  logic                                fill_load;
  logic [WalkFills-1:0]                fill_sent;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      itlb_pending[i]  = valid_q[i] && (itlb_owner_q[i].state == OwnerRetired);
      dtlb_pending[i]  = valid_q[i] && (dtlb_owner_q[i].state == OwnerRetired);
      slice_pending[i] = valid_q[i] && !slice_done_q[i] &&
                         (owner_retired(itlb_owner_q[i].state) ||
                          owner_retired(dtlb_owner_q[i].state));
      fill_pending[i]  = valid_q[i] && (|fill_valid_q[i]) &&
                         (owner_retired(itlb_owner_q[i].state) ||
                          owner_retired(dtlb_owner_q[i].state));
    end
  end

  // next entry state: retire, claim, squash, promote, clean, free, insert
  logic [Entries-1:0]                valid_d;
  owner_t                            itlb_owner_d [Entries];
  owner_t                            dtlb_owner_d [Entries];
  logic [Entries-1:0]                slice_done_d;
  logic [Entries-1:0][WalkFills-1:0] fill_valid_d;
  epoch_t                            epoch_d      [Entries];
  logic [Entries-1:0]                ins_here;

  // ins_ok and ins_slot slot by slot, so the enables skip the victim's OR
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      ins_here[i] = ins_base && ins_live &&
                    (any_free ? first_free[i] :
                                (youngest[i] && (ins_any_retired || ins_beats[i])));
    end
  end

  // A claim needs the lookup to be older than a speculative owner. Both lie
  // within the ROB window then, so the sign of their difference orders them
  // and the retire pointer only rules out a retired lookup.
  logic               lookup_retired;
  logic [Entries-1:0] lookup_before_itlb;
  logic [Entries-1:0] lookup_before_dtlb;

  assign lookup_retired = rob_retired(lookup_rob_i, retire_ptr_i);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      rob_idx_t itlb_diff;
      rob_idx_t dtlb_diff;
      itlb_diff             = lookup_rob_i - itlb_owner_q[i].rob;
      dtlb_diff             = lookup_rob_i - dtlb_owner_q[i].rob;
      lookup_before_itlb[i] = !lookup_retired && itlb_diff[RobIdxWidth-1];
      lookup_before_dtlb[i] = !lookup_retired && dtlb_diff[RobIdxWidth-1];
    end
  end

  // The claim lands before a squash of the same cycle, so the squash judges
  // the older owner. An access whose own L1 hits claims nothing, and its L1
  // match arrives late, so the squash of the held owner and of the lookup is
  // judged first and the L1 match only picks between the two results.
  logic               lookup_squashed;
  owner_t             claim_owner;
  logic [Entries-1:0] itlb_claim;
  logic [Entries-1:0] dtlb_claim;

  assign lookup_squashed = squash_valid_i && rob_squashed(lookup_rob_i, squash_idx_i, retire_ptr_i);
  assign claim_owner     = '{state: lookup_squashed ? OwnerNone : OwnerSpec, rob: lookup_rob_i};

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      owner_t itlb;
      owner_t dtlb;
      itlb = itlb_owner_q[i];
      dtlb = dtlb_owner_q[i];

      if (itlb.state == OwnerSpec && rob_retired(itlb.rob, retire_ptr_i)) begin
        itlb.state = OwnerRetired;
      end
      if (dtlb.state == OwnerSpec && rob_retired(dtlb.rob, retire_ptr_i)) begin
        dtlb.state = OwnerRetired;
      end

      itlb_claim[i] = 1'b0;
      dtlb_claim[i] = 1'b0;
      if (match[i] && lookup_fetch &&
          ((itlb.state == OwnerNone) ||
           ((itlb.state == OwnerSpec) && lookup_before_itlb[i]))) begin
        itlb_claim[i] = !lookup_l1_match_i;
      end
      if (match[i] && !lookup_fetch &&
          ((dtlb.state == OwnerNone) ||
           ((dtlb.state == OwnerSpec) && lookup_before_dtlb[i]))) begin
        dtlb_claim[i] = !lookup_l1_match_i;
      end

      if (squash_valid_i && itlb.state == OwnerSpec && rob_squashed(
          itlb.rob, squash_idx_i, retire_ptr_i
        )) begin
        itlb.state = OwnerNone;
      end
      if (squash_valid_i && dtlb.state == OwnerSpec && rob_squashed(
          dtlb.rob, squash_idx_i, retire_ptr_i
        )) begin
        dtlb.state = OwnerNone;
      end
      if (itlb_claim[i]) itlb = claim_owner;
      if (dtlb_claim[i]) dtlb = claim_owner;

      slice_done_d[i] = slice_done_q[i] || (slice_head[i] && prm_load);
      fill_valid_d[i] = fill_valid_q[i] & ~fill_clean[i] &
                        ~((fill_head[i] && fill_load) ? fill_sent : '0);

      // An owner promoted in this cycle still counts as retired here. The
      // entry stays one more cycle and answers lookups until its staged L1
      // insert is written.
      valid_d[i]      = valid_q[i] && !inv_hit[i] &&
                        entry_needed(itlb.state, dtlb.state, slice_done_d[i],
                                     |fill_valid_d[i]);
      if (!valid_d[i]) fill_valid_d[i] = '0;
      if (itlb_head[i]) itlb.state = OwnerDone;
      if (dtlb_head[i]) dtlb.state = OwnerDone;
      epoch_d[i]      = inv_valid_i ? inv_epoch_i : epoch_q[i];
      itlb_owner_d[i] = itlb;
      dtlb_owner_d[i] = dtlb;

      if (ins_here[i]) begin
        valid_d[i]      = 1'b1;
        itlb_owner_d[i] = ins_itlb;
        dtlb_owner_d[i] = ins_dtlb;
        slice_done_d[i] = 1'b0;
        fill_valid_d[i] = ins_fill_keep;
        epoch_d[i]      = inv_valid_i ? inv_epoch_i : epoch_i;
      end
    end
  end

  // Stream triggers. A slot is pushed by an owner that retires in this cycle,
  // which is a registered owner, or by an insert with a retired owner, whose
  // slot was free or replaceable and so has no registered owner retiring.
  // An insert with a retired owner is live whatever the squash and needs
  // no victim's age, so the pushes and their order need neither. A slot
  // that a scope cleans in the same cycle may still be pushed, because it is
  // not pending afterwards and its next push rewrites its order.
  logic [Entries-1:0] itlb_retires;
  logic [Entries-1:0] dtlb_retires;
  logic [Entries-1:0] held_push;
  logic [Entries-1:0] ins_push;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      itlb_retires[i]  = (itlb_owner_q[i].state == OwnerSpec) && !itlb_spec[i];
      dtlb_retires[i]  = (dtlb_owner_q[i].state == OwnerSpec) && !dtlb_spec[i];
      held_push[i]     = valid_q[i] && (itlb_retires[i] || dtlb_retires[i]);
      ins_push[i]      = ins_slot[i] && ins_base && ins_any_retired;
      itlb_push[i]     = (ins_push[i] && ins_itlb_retired) || (valid_q[i] && itlb_retires[i]);
      dtlb_push[i]     = (ins_push[i] && ins_dtlb_retired) || (valid_q[i] && dtlb_retires[i]);
      slice_push[i]    = (ins_push[i] && ins_any_retired) ||
                         (held_push[i] && !slice_done_q[i] && !slice_pending[i]);
      fill_push[i]     = (ins_push[i] && ins_any_retired && (|ins_fill_keep)) ||
                         (held_push[i] && (|fill_valid_q[i]) && !fill_pending[i]);
    end
  end

  // Order of slots pushed together, by the owner that pushed them: a
  // registered owner or an owner of the insert. Those owners lie within the
  // ROB window, so the pairwise order table serves, and the retire pointer
  // only picks each slot's source. A slot that is not pushed takes the
  // insert's owner, unread.
  typedef enum logic [1:0] {
    KeyItlb    = 2'd0,
    KeyDtlb    = 2'd1,
    KeyInsItlb = 2'd2,
    KeyInsDtlb = 2'd3
  } key_source_e;

  key_source_e [Entries-1:0]                         itlb_key;
  key_source_e [Entries-1:0]                         dtlb_key;
  key_source_e [Entries-1:0]                         slice_key;
  logic        [Entries-1:0]                         slice_by_itlb;
  key_source_e                                       ins_slice_key;
  logic        [Entries-1:0][Entries-1:0][3:0][3:0] key_first;
  logic        [Entries-1:0][Entries-1:0]           itlb_order;
  logic        [Entries-1:0][Entries-1:0]           dtlb_order;
  logic        [Entries-1:0][Entries-1:0]           slice_order;

  function automatic int unsigned key_slot(key_source_e source, int unsigned entry);
    case (source)
      KeyItlb:    return entry;
      KeyDtlb:    return Entries + entry;
      KeyInsItlb: return InsItlbSlot;
      default:    return InsDtlbSlot;
    endcase
  endfunction

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        for (int a = 0; a < 4; a++) begin
          for (int b = 0; b < 4; b++) begin
            key_first[i][j][a][b] =
              rob_first[key_slot(key_source_e'(a), i)][key_slot(key_source_e'(b), j)] ||
              (rob_same[key_slot(key_source_e'(a), i)][key_slot(key_source_e'(b), j)] && (i < j));
          end
        end
      end
    end
  end

  always_comb begin
    ins_slice_key = (ins_itlb_retired &&
                     (!ins_dtlb_retired || rob_first[InsItlbSlot][InsDtlbSlot])) ?
                    KeyInsItlb : KeyInsDtlb;
    for (int i = 0; i < Entries; i++) begin
      slice_by_itlb[i] = itlb_retires[i] && (!dtlb_retires[i] || rob_first[i][Entries + i]);
      itlb_key[i]      = (valid_q[i] && itlb_retires[i]) ? KeyItlb : KeyInsItlb;
      dtlb_key[i]      = (valid_q[i] && dtlb_retires[i]) ? KeyDtlb : KeyInsDtlb;
      slice_key[i]     = !held_push[i]    ? ins_slice_key :
                         slice_by_itlb[i] ? KeyItlb : KeyDtlb;
    end
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        itlb_order[i][j]  = key_first[i][j][itlb_key[i]][itlb_key[j]];
        dtlb_order[i][j]  = key_first[i][j][dtlb_key[i]][dtlb_key[j]];
        slice_order[i][j] = key_first[i][j][slice_key[i]][slice_key[j]];
      end
    end
  end

  gdt_shadow_promote #(
    .Entries(Entries),
    .CoreId (CoreId)
  ) u_promote (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .itlb_pending_i  (itlb_pending),
    .dtlb_pending_i  (dtlb_pending),
    .slice_pending_i (slice_pending),
    .fill_pending_i  (fill_pending),
    .itlb_push_i     (itlb_push),
    .dtlb_push_i     (dtlb_push),
    .slice_push_i    (slice_push),
    .fill_push_i     (fill_push),
    .itlb_order_i    (itlb_order),
    .dtlb_order_i    (dtlb_order),
    .slice_order_i   (slice_order),
    .itlb_head_o     (itlb_head),
    .dtlb_head_o     (dtlb_head),
    .slice_head_o    (slice_head),
    .fill_head_o     (fill_head),
    .prm_load_o      (prm_load),
    .fill_load_o     (fill_load),
    .fill_sent_o     (fill_sent),
    .entry_i         (entry_q),
    .epoch_i         (epoch_q),
    .from_walk_i     (from_walk_q),
    .slice_i         (source_slice_q),
    .set_i           (set_q),
    .way_i           (way_q),
    .fill_valid_i    (fill_valid_q),
    .fill_entry_i    (fill_entry_q),
    .inv_hit_i       (inv_hit),
    .fill_clean_i    (fill_clean),
    .inv_valid_i     (inv_valid_i),
    .inv_epoch_i     (inv_epoch_i),
    .itlb_ins_valid_o(itlb_ins_valid_o),
    .itlb_ins_entry_o(itlb_ins_entry_o),
    .dtlb_ins_valid_o(dtlb_ins_valid_o),
    .dtlb_ins_entry_o(dtlb_ins_entry_o),
    .prm_valid_o     (prm_valid_o),
    .prm_ready_i     (prm_ready_i),
    .prm_o           (prm_o),
    .wc_fill_valid_o (wc_fill_valid_o),
    .wc_fill_ready_i (wc_fill_ready_i),
    .wc_fill_o       (wc_fill_o)
  );

  // entry registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      slice_done_q <= '0;
      fill_valid_q <= '0;
      for (int i = 0; i < Entries; i++) begin
        itlb_owner_q[i] <= '{state: OwnerNone, rob: '0};
        dtlb_owner_q[i] <= '{state: OwnerNone, rob: '0};
      end
    end else begin
      valid_q      <= valid_d;
      slice_done_q <= slice_done_d;
      fill_valid_q <= fill_valid_d;
      for (int i = 0; i < Entries; i++) begin
        itlb_owner_q[i] <= itlb_owner_d[i];
        dtlb_owner_q[i] <= dtlb_owner_d[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      epoch_q[i] <= epoch_d[i];
    end
    for (int i = 0; i < Entries; i++) begin
      if (ins_here[i]) begin
        entry_q[i]      <= ins_i.entry;
        from_walk_q[i]  <= ins_i.from_walk;
        source_slice_q[i]     <= ins_i.slice;
        set_q[i]        <= ins_i.set;
        way_q[i]        <= ins_i.way;
        fill_entry_q[i] <= ins_i.fills.entry;
      end
    end
  end

  // T+1 select of the lowest usable hit
  logic [Entries-1:0] usable;

  assign usable = match & ~inv_hit;

  gdt_hit_pick #(
    .Entries(Entries)
  ) u_hit_pick (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .usable_i     (usable),
    .perm_good_i  (perm_good),
    .entry_i      (entry_q),
    .hit_o        (hit_o),
    .hit_perm_ok_o(hit_perm_ok_o),
    .hit_entry_o  (hit_entry_o)
  );

`ifndef SYNTHESIS
  logic [Entries-1:0] promote_unretired;
  logic [Entries-1:0] stale_entry;
  logic [Entries-1:0] fills_not_walk;
  logic [Entries-1:0] promoted_q;

  // an entry may outlive its owners by the cycle of its staged L1 insert
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) promoted_q <= '0;
    else promoted_q <= itlb_head | dtlb_head;
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      promote_unretired[i] = (itlb_head[i] && itlb_owner_q[i].state != OwnerRetired) ||
                             (dtlb_head[i] && dtlb_owner_q[i].state != OwnerRetired) ||
                             ((slice_head[i] || fill_head[i]) &&
                              !owner_retired(itlb_owner_q[i].state) &&
                              !owner_retired(dtlb_owner_q[i].state));
      stale_entry[i]       = valid_q[i] && !promoted_q[i] &&
                             !entry_needed(itlb_owner_q[i].state, dtlb_owner_q[i].state,
                                          slice_done_q[i], |fill_valid_q[i]);
      fills_not_walk[i]    = valid_q[i] && (|fill_valid_q[i]) && !from_walk_q[i];
    end
  end

  a_no_unretired_promotion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) promote_unretired == '0);
  a_entry_has_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_entry == '0);
  a_insert_slot_free_or_speculative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_ok |-> $onehot(
    ins_slot
  ) && ((ins_slot & valid_q & ~replaceable) == '0));
  a_insert_here :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_here == (ins_ok ? ins_slot : '0));
  a_fills_from_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fills_not_walk == '0);
  a_insert_fills_from_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ins_valid_i && !ins_i.from_walk |-> ins_i.fills.valid == '0);

  // the victim picked before retirement is the youngest of what is left
  logic [Entries-1:0] youngest_now;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      youngest_now[i] = replaceable[i];
      for (int j = 0; j < Entries; j++) begin
        if (replaceable[j] && (j != i) && younger_or_tie[i][j]) youngest_now[i] = 1'b0;
      end
    end
  end

  // Where the entry stays, every stream is pushed as its state says. Only a
  // fill push may be left over, when a scope cleans the last fills.
  logic [Entries-1:0] push_wrong;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic any_retired;
      any_retired   = owner_retired(itlb_owner_d[i].state) ||
                      owner_retired(dtlb_owner_d[i].state);
      push_wrong[i] = valid_d[i] &&
                      ((itlb_push[i] != ((itlb_owner_d[i].state == OwnerRetired) &&
                                         !itlb_pending[i])) ||
                       (dtlb_push[i] != ((dtlb_owner_d[i].state == OwnerRetired) &&
                                         !dtlb_pending[i])) ||
                       (slice_push[i] != (!slice_done_d[i] && !slice_pending[i] && any_retired)) ||
                       (!fill_push[i] && (|fill_valid_d[i]) && !fill_pending[i] && any_retired));
    end
  end

  a_push_by_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_wrong == '0);

  a_victim_after_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) youngest == youngest_now);

  // the claim order agrees with ages wherever the owner is still speculative
  logic [Entries-1:0] claim_order_wrong;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic itlb_older;
      logic dtlb_older;
      itlb_older           = rob_older(lookup_rob_i, itlb_owner_q[i].rob, retire_ptr_i);
      dtlb_older           = rob_older(lookup_rob_i, dtlb_owner_q[i].rob, retire_ptr_i);
      claim_order_wrong[i] = (itlb_spec[i] && (lookup_before_itlb[i] != itlb_older)) ||
                             (dtlb_spec[i] && (lookup_before_dtlb[i] != dtlb_older));
    end
  end

  a_claim_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_i |-> claim_order_wrong == '0);

  // An owner that turns speculative in a held entry was claimed by this
  // cycle's lookup.
  logic [Entries-1:0] owner_claimed;
  logic [Entries-1:0] other_source;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      owner_claimed[i] = valid_q[i] && !ins_here[i] &&
                         (((itlb_owner_d[i].state == OwnerSpec) &&
                           !((itlb_owner_q[i].state == OwnerSpec) &&
                             (itlb_owner_q[i].rob == itlb_owner_d[i].rob))) ||
                          ((dtlb_owner_d[i].state == OwnerSpec) &&
                           !((dtlb_owner_q[i].state == OwnerSpec) &&
                             (dtlb_owner_q[i].rob == dtlb_owner_d[i].rob))));
      other_source[i]  = valid_q[i] && (source_slice_q[i] != lookup_slice_i);
    end
  end

  // The record of the last load goes to the entry's source slice, as a touch
  // of its set and way for an L2 hit and as a fill for a walk.
  logic      record_loaded_q;
  slice_id_t record_slice_q;
  logic      record_walk_q;
  set_idx_t  record_set_q;
  way_t      record_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_loaded_q <= 1'b0;
    end else begin
      record_loaded_q <= prm_load;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (slice_head[i] && prm_load) begin
        record_slice_q <= source_slice_q[i];
        record_walk_q  <= from_walk_q[i];
        record_set_q   <= set_q[i];
        record_way_q   <= way_q[i];
      end
    end
  end

  a_no_claim_on_l1_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_l1_match_i |-> owner_claimed == '0);
  a_claim_by_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    owner_claimed != '0 |-> lookup_valid_i && !lookup_l1_match_i);
  a_no_hit_of_other_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (usable & other_source) == '0 && (owner_claimed & other_source) == '0);
  a_record_to_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_loaded_q |-> prm_o.slice == record_slice_q &&
    prm_o.kind == (record_walk_q ? PromoFill : PromoTouch) &&
    (record_walk_q || (prm_o.set == record_set_q && prm_o.way == record_way_q)));
`endif

endmodule
