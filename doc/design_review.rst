Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and a second time later by reading the plan
against the requirements. Each row below is a failing case that held for the
plan, with the fix now in the design or the reason for none, and the test or
run that covers it.
Test names are those of the tests.list files under dv/ and run in
``make test`` unless the row says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A promotion or shadow insert overwrites the slot a lookup matched in
       T+1, so T+2 answers with the new page.
     - critical
     - The matched entry is read and registered in T+1, before a write at
       the end of that cycle can change the slot. The victim itself ignores
       the hit vector (see R2-1).
     - ``l1_shadow_dr01_l1_4``, ``l1_shadow_dr01_shadow_5``
   * - DR-02
     - An older load hits a shadow entry owned by a younger one while a
       squash of the younger one arrives, and the entry is dropped.
     - critical
     - The ownership claim is made at the T+1 match.
     - ``l1_shadow_dr02_7``, ``top_dr02_same``, ``top_dr02_next``
   * - DR-03
     - Two fills to one slice set both read before either writes.
     - critical
     - A second fill to a set waits while the first is between its read and
       write; valid and PLRU bits change in the write cycle.
     - ``slice_dr03_6``
   * - DR-04
     - Younger D-clear stores take every miss entry and context while the
       oldest load waits.
     - critical
     - One miss entry and one waiter slot are reserved for the request at
       the retire pointer; contexts are granted by age. A walk that needs an
       A/D update parks its waiters in the miss entry and frees its context.
     - ``miss_reserve_1``, ``miss_reserve_2``, ``miss_ad_reserve_1``,
       ``top_dr04_1core``, ``top_dr04_4core`` (A/D off),
       ``top_dr04_ad_1core``, ``top_dr04_ad_4core`` (A/D on)
   * - DR-05
     - A wrong-path store merges with a load's walk and its D update survives
       the squash.
     - critical
     - Need-D is part of the merge key, a store that finds D clear walks, and
       an update is made only by a commit walk for the one waiter at the
       retire pointer.
     - ``miss_dclear_1``, ``miss_dclear_2``, ``top_dr05``,
       ``top_squash_ad_dr05``
   * - DR-06
     - A wrong-path load hits a shadow entry owned by a correct-path fetch and
       adds the DTLB to its promotion.
     - critical
     - One owner per L1; promotion fills only an L1 whose owner retired.
     - ``l1_shadow_dr06_9``, ``top_dr06_fetch_load``,
       ``top_dr06_load_fetch``
   * - DR-07
     - A retry and a new lookup want the same cycle, or a request merges into
       an L2 lookup in flight, so L2 hits answer off 8 + 2k.
     - critical
     - Presentation only on T+2+2j, merging only into entries gone to walk,
       refill room made by withholding ready.
     - ``miss_latency_1`` to ``miss_latency_3``, ``top_l2hit_1core``,
       ``top_l2hit_4core``
   * - DR-08
     - An interrupt must squash the ROB head, and a flushed waiter's answer
       reaches the instruction that reuses its ROB index.
     - critical
     - A squash index may be the retire pointer minus one; retire is applied
       before a same-cycle squash; retired owners carry a flag.
     - ``l1_shadow_dr08_10``, ``miss_squash_head_1``,
       ``miss_squash_head_2``, ``top_dr08``
   * - DR-09
     - A walk is abandoned in the cycle another request merges into it, and
       that request never gets an answer.
     - critical
     - An abandoned walk leaves the merge table at once and sends a dropped
       result to every entry it served.
     - ``walk_abandon_1``, ``miss_abandon_1``, ``miss_abandon_2``,
       ``top_dr09``
   * - DR-10
     - Two clusters broadcasting at once each wait for the other.
     - critical
     - Remote acknowledgments are counted in a table and remote requests keep
       being applied.
     - ``top_dual_broadcast``, ``fabric_*`` (two ports broadcasting in the
       same cycle), ``make model`` (fabric_protocol, and its variant with an
       engine that waits for its own broadcast fails)
   * - DR-11
     - Fences one at a time take 21, 38, 55 and 72 cycles for four cores.
     - critical
     - Fences launch in groups with one group in the tree.
     - ``engine_latency_1``, ``engine_full_queue_3``,
       ``top_shootdown_bound``
   * - DR-12
     - A request stuck in the root buffer blocks the acknowledgments behind
       it; a large counter override lets the weaker input wait that long.
     - critical
     - The engine sinks everything from the tree every cycle; overrides are
       clamped.
     - ``engine_full_queue_3``, ``switch_root_ratios_1`` to
       ``switch_equal_ratios_4``, ``apb_regs_random_3``, the switch proof
       of ``make formal``
   * - DR-13
     - Serial sweeps make a slice stall the tree during a run of wide fences.
     - critical
     - One sweep pass serves both slots, a new scope widens the younger slot,
       and the slice never refuses tree traffic.
     - ``slice_widen_9``
   * - DR-14
     - A sweep takes every bank and lookups are refused indefinitely.
     - critical
     - A sweep yields every bank for four cycles after every sixteen, and the
       bound is stated in the interface specification.
     - ``slice_sweep_7``, ``slice_sweep_8``, ``slice_sweep_idle_18``,
       ``top_sweep_bound``
   * - DR-15
     - A reset in mid-traffic loses a fence a peer waits for, or a read from
       before the reset returns under a reused ID.
     - critical
     - The AXI memory side is reset with the cluster, and the fabric port
       sends a reset notice and resends every fence a restarted peer has
       not acknowledged.
     - ``top_reset_mid``, ``walk_reset_1``, ``top_fabric_reset``,
       ``top_dual_reset``, ``make model`` (fabric_protocol)
   * - DR-16
     - The fence answer waits behind walk answers on the refill lane.
     - minor
     - Fence acknowledgments take the first free refill cycle.
     - ``top_shootdown_bound``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - With a full DTLB, a wrong-path hit on the round-robin slot bars it,
       so a correct-path promotion evicts a different entry, and a timer can
       tell which page the squashed load touched. The shadow buffer has the
       same fault.
     - critical
     - Victims are chosen without looking at the hit vector; the matching
       lookup has already registered its entry in T+1, and a fence in that
       cycle masks the hit.
     - ``l1_shadow_dr01_l1_4``, ``l1_shadow_dr01_shadow_5``
   * - R2-2
     - One epoch for a group of fences lets a stale result pass, because
       leaves at different depths apply the scopes in different cycles.
     - critical
     - Every scope flit carries its own epoch, which a leaf adopts as it
       applies the flit.
     - ``engine_random_5`` (epoch per flit), ``make model``
       (fence_epoch_path fails with one epoch per group and holds with one
       per flit), ``miss_fence_1``, ``walk_fence_1``, ``top_group_epoch``
       (both counterexamples of the model at the top level)
   * - R2-3
     - Two cores that use one ASID for different address spaces share slice
       entries and walks.
     - critical
     - The core number is part of every tag and of the walk merge key,
       ignored only when a control bit declares ASIDs cluster-wide.
     - ``l1_shadow_contexts_2``, ``top_core_tag``
   * - R2-4
     - A refused younger request holds the port while the oldest
       instruction, on which it depends, cannot get in.
     - critical
     - The interface lets a core withdraw or replace a refused request and
       requires it to present the oldest instruction first; ready may depend
       on the ROB index, and the reserve then lets it in.
     - ``miss_reserve_1``, ``top_withdraw``
   * - R2-5
     - Duplicate L1 entries for one page give an AND-OR of two PPNs.
     - critical
     - An L1 insert replaces every entry overlapping its page, and T+2
       selects exactly one hit by a fixed priority.
     - ``l1_shadow_duplicate_6``
   * - R2-6
     - After a peer's reset, an old fabric acknowledgment completes a new
       fence that reuses its tag.
     - critical
     - After a reset notice, everything from that peer is discarded until it
       answers the notice, a notice cancels every acknowledgment owed to its
       sender, and the peer resends its unacknowledged fences instead of
       counting them as acknowledged.
     - ``top_fabric_reset``, ``fabric_*`` reset rows, ``make model``
       (fabric_protocol; its late-acknowledgment variant fails)

Reading of release 1
--------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RR-1
     - Two 1 GiB entries of one page that differ only in the core tag, or
       only in the global bit, do not overlap, so a slice set keeps both. A
       lookup with cluster-wide IDs, or with the ASID of the non-global one,
       matches both, and an AND-OR of the two gives a page that was never
       mapped.
     - critical
     - The 1 GiB probe takes the first matching way, like the 4 KiB and
       2 MiB probes. A fill that overlaps several ways of its set (two 4 KiB
       entries inside a 2 MiB fill whose set they share, for example) takes
       the first and clears the others.
     - ``slice_double_1g_16``, ``slice_dup_clear_17``

Review of the nested, walk-cache and fabric plans
-------------------------------------------------

These cases were found while the nested walks, the walk caches and the fabric
protocol were planned and modelled, before their RTL was accepted.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - N-1
     - A store hits a cached guest translation whose G-stage leaf denies W.
       The answer must be a guest-page fault with the guest physical
       address, which no entry holds.
     - critical
     - A guest entry that fails the G-stage check is not used, so the access
       walks and the walk result carries the GPA of its page.
     - ``top_nested_fault_hits``, ``core_tlb_guest_1``
   * - N-2
     - A waiter that the VS-stage leaf refuses, on a walk whose final
       G-stage translation faults, is answered with a guest-page fault,
       although the VS-stage check comes first.
     - critical
     - A fault on the final GPA carries the VS-stage leaf, and the miss
       handler checks each waiter against it first.
     - ``top_nested_random_1``, ``top_nested_quiet``,
       ``top_nested_fault_gstage``
   * - N-3
     - Under vsatp Bare and Sv48x4 a guest VA is a GPA of up to 50 bits,
       which a 36-bit VPN cannot tag.
     - critical
     - VPNs are 38 bits (VA bits 49:12) in every structure, and a slice way
       is then exactly 128 bits.
     - ``core_tlb_modes_1``, ``top_nested_fault_port``,
       ``top_nested_fault_gstage``
   * - N-4
     - An HFENCE.GVMA by GPA cannot find cached guest translations, which
       are indexed by guest VA, nor a walk whose G-stage read is still in
       flight.
     - critical
     - Every guest entry of the VMID is removed. A walk records the GPA
       pages it used and restarts when the scope covers one, and a G-stage
       read in flight counts as covering its page.
     - ``walk_gpa_1``, ``walk_gpa_5``, ``top_nested_remap``,
       ``top_walk_cache_nested``
   * - N-5
     - A global translation survives an ASID-scoped fence, and the shadow
       entry carries non-global walk-cache fills of its walk, which would
       then be promoted after the fence.
     - critical
     - A fence checks each fill record a shadow entry holds and drops the
       records it covers.
     - ``l1_shadow_fills_19``, ``top_walk_cache_single``
   * - N-6
     - A cluster that is reset twice in quick succession accepts an answer
       to its first notice as the answer to the second, lets old requests
       in and acknowledges one request twice.
     - critical
     - A cluster must not be reset again while its handshake is open; the
       interface specification states it for the reset controller.
     - ``make model`` (fabric_protocol); no RTL check can enforce it
   * - N-7
     - After a chip reset each cluster writes its mask at its own time, and
       a notice from a cluster whose bit is still clear goes unanswered, so
       both sides wait forever.
     - critical
     - A notice is always answered, whatever the mask.
     - ``make model`` (fabric_protocol; its variant that drops such a
       notice fails), ``top_dual_reset``
   * - N-8
     - A run of SINVAL.VMA holds the core port one fence at a time, which
       the Svinval extension exists to avoid.
     - minor
     - SINVAL forms are queued (four per core) and answered at once, and
       they count as acknowledged when the next SFENCE.W.INVAL or
       SFENCE.INVAL.IR is answered.
     - ``top_fence_stale``, ``top_shootdown_full_1``, ``top_fabric_order``
   * - N-9
     - The architecture parks the leaf's PTE address and old value in the
       miss entry until the waiter retires. A fence that follows a change of
       a non-leaf PTE can make that address stale, and if the page was
       reused, an AtomicCompare that happens to match writes into it.
     - critical
     - Only the waiters are parked. At the retire pointer the entry asks for
       a commit walk that reads every PTE again and updates as it goes. A
       commit walk belongs to one waiter, takes no merges, and is withdrawn
       or abandoned when that waiter is squashed.
     - ``walk_ad_fence_1``, ``miss_ad_commit_squash_held_1``,
       ``miss_ad_commit_reuse_1``, ``top_ad_compare_fail``,
       ``top_squash_ad_head``
   * - N-10
     - The write of a VS-stage leaf is a store at the G-stage, so a commit
       walk that updates one translates the leaf's table page again for a
       write. Such a walk can make up to 29 reads between two updates, not
       the 24 of a nested walk without updates.
     - minor
     - The bound of the read-count assertion is 29 for commit walks and 24
       for every other walk, and the count starts again after each update.
     - ``walk_ad_order_1``, ``walk_ad_gwrite_1``, ``top_ad_nested``
   * - N-11
     - During a sweep, a lookup to one slice can wait behind an older lookup
       of its own core to another sweeping slice, because a core presents
       its waiting lookups oldest first. The stated sweep bound counted only
       the older lookups to the same slice, and answers came up to 86 cycles
       past it.
     - minor
     - The bound counts every older waiting lookup of the core. The worst
       case (n = 7, T+668) is unchanged.
     - ``top_sweep_bound``

Reading of the complete design
------------------------------

These cases were found by reading the complete design, and while the long
paths were moved out of the RTL for timing.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RC-T1
     - The L2 lookup of a cycle is picked one cycle ahead, to keep the pick
       off the slice admission path. A squash in the cycle before takes every
       request of the picked entry, which is freed. Presenting it anyway
       would send a lookup for a free entry, and its slice answer could
       reach a new miss that took the entry.
     - critical
     - The pick ignores the late squash, and only whether the picked entry
       kept a waiter is registered. If it did not, no lookup of the core is
       presented in that cycle, and every lookup due then counts the cycle
       in its k, as the interface specification states.
     - ``miss_latency_1`` to ``miss_latency_3``, whose reference schedule
       predicts these cycles (each run meets 16 to 21 of them)
   * - RC-6
     - A walk request whose waiters are all squashed while the scheduler
       holds it back is still taken and then abandoned, spending a walk
       context and its AXI reads on squashed work.
     - minor
     - A held plain request is withdrawn once its entry keeps no live
       waiter, counting a request that merges in the same cycle, as a held
       commit request is withdrawn once its waiter is squashed. The entry
       is freed in the same edge.
     - ``miss_walk_squash_held_1`` (fails without the fix),
       ``miss_walk_squash_held_merge_1`` (a merge in the squash cycle keeps
       the request), ``top_squash_held_walk`` (fails without the fix),
       ``top_squash_held_commit``
   * - RC-T2
     - The promotion order of the shadow buffer and the L1's slot choice
       do not fit in one cycle. A stage between them must not lose a hit in
       the cycle the entry moves, nor let a fence in either cycle miss the
       entry.
     - critical
     - The head of each L1 stream is registered and written one cycle
       later. The shadow entry stays valid through the write cycle, a fence
       in the head cycle keeps the entry out of the stage, and one in the
       write cycle meets the L1's same-cycle drop. The squash does not touch
       the stage, because its owner has retired.
     - ``l1_shadow_dr01_l1_4``, ``l1_shadow_dr01_shadow_5``,
       ``top_promote_race``, ``fence_arrays`` and ``shadow_buffer`` proofs
   * - RC-A1
     - Request ready was withheld only in the cycle after a waiting walk
       answer lost the refill lane. When another waiter took the lane, ready
       rose again, so a stream of lookups could hold one answer back without
       limit, and SINVAL forms accepted meanwhile overtook it past the fence
       queue's depth.
     - major
     - Ready stays low while any live waiter is still pending, so at most
       four fence acknowledgments and the other waiters go ahead of it
       (interface specification, the refill lane's bound).
     - ``miss_answer`` proof (fails at step 17 without the fix),
       ``formal_miss_answer_release_18``, ``core_tlb`` bound proof with
       SINVAL forms
   * - RC-T3
     - A walk-cache fill wrote its entry data through the scope check of
       its landing cycle, which put the scope compare on the fill path.
     - minor
     - The data is written without the scope, and a fill that the landing
       cycle's scope covers still takes its slot but leaves it invalid.
     - ``walk_cache_*``, ``walk_warm_fence_2``, ``walk_cache`` proof
   * - RC-T4
     - The walk scheduler's walk-cache lookup (pick, probe select and
       compare in one cycle) missed the clock by 196 ps before repair, and
       the A/D verdict of a waiter was computed twice, for every waiter when
       an update outcome arrived and again for the waiter answered.
       Registering the pick and keeping the verdict per waiter were each
       taken back, because ``top_ad_random_1core`` then answered 138 to 140
       accesses instead of 283 on its seed, read as a lost wake-up. Traced,
       the runs part at the first walk read (cycle 34 against 37), and from
       there the bench draws a different program, because it draws it as
       the run goes: no access of the two runs is the same after cycle 38.
       No cycle is lost in the RTL. In every cycle an access spends at the
       retire pointer, in both runs, one of its own reads or AtomicCompares
       is at the memory (at most 94 cycles in a row), or it is in a step of
       the cluster of at most 9 cycles in a row (an L2 lookup, the grant of
       its walk request, a walk-cache lookup, a read issue, one cycle
       parked before its commit request). On the RTL before the change,
       one memory read made a cycle slower by the bench alone gives 184 to
       290 answers, and 18 other seeds give 110 to 338 (mean 205). The
       verdict kept per waiter gives the same run, cycle for cycle, as the
       RTL before it, on this seed and on ``top_ad_random_4core_1``'s.
     - major
     - The pick is registered a cycle ahead of the compare (doc/design.rst,
       Walk caches), and the verdict is computed once, in
       ``gdt_miss_result``, kept in two bits per waiter slot, and answered
       from in ``gdt_miss_refill``; the miss entries no longer keep the
       kind of the update. With the pick registered, 18 seeds give 120 to
       331 answers (mean 228). The bench's floor of 200 answers, fitted to
       runs, is replaced by a floor derived from the A/D wait bound
       (doc/known_issues.rst, Weaknesses), and ``top_ad_random_1core``
       passes with 139 answers against a floor of 2.
     - ``top_ad_random_1core``, ``top_ad_random_4core_1`` and ``_2`` (answer
       floor), top-level A/D wait bound check (worst slack 148 cycles on
       that row), ``walk_warm_1``, ``miss_ad_mixed_1``,
       ``miss_random_ad_1`` to ``_4``, ``top_ad_nested``
   * - RC-P1
     - A slice answer was dropped whenever any scope reached the core
       between the admission and the arrival, and a walk result whenever
       one reached it in the arrival cycle, whatever the page. Remote
       fences timed against the slice pipeline could send one lookup back
       without limit. On an intermediate RTL one lookup (n = 6) was
       answered 30 cycles past the sweep bound after such a drop.
     - major
     - A slice answer is dropped only for a scope that covers the key's
       512 GiB region and that the core applied in A+1 to A+5, or for an
       epoch older than the core's after A. A walk result is dropped only
       when marked, stale or covered in its arrival cycle. The bound
       counts the touching fences in c (review of L2 answers under fences
       below).
     - ``miss_l2_fence_cover_1``, ``miss_walk_fence_transit_1``,
       ``top_sweep_bound``, the ``drop`` task of the ``fence_miss`` proof
       and the ``core_tlb`` scopes task

Review of L2 answers under fences
---------------------------------

These cases were found by reading the rule that keeps an L2 answer or walk
result past a scope that does not cover its key, and the bound that goes
with it, against the requirements and both specifications.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RP-1
     - The interface drops an overtaken answer for every scope that touches
       the request (any page of its 512 GiB region), and the design only for
       a scope that matches the key's 1 GiB page in A+1 to A+5. Take a host
       load of 0x7f00_1000 under ASID 3, admitted in cycle A, and
       SFENCE.VMA with rs1 = 0x1000 and rs2 = 3 applied at the core in A+2.
       The interface presents the lookup again (k + 3, and three more in
       ``BANK_CONFLICTS``). The design keeps the answer at T+8+2k, so a
       reference model written from the interface disagrees on every such
       lookup.
     - major
     - The miss handler's probe matches the key's 512 GiB region (VA bits
       63:39), which is the interface's rule for a scope that touches a
       request, so the two agree. The interface names the window (a
       touching scope applied at the core in A+1 to A+5) and says that a
       model, which cannot see that cycle, counts every touching fence in
       flight as a possible drop.
     - ``miss_l2_fence_cover_1``: a scope in each cycle from A-1 to A+6
       (A+5 for covering ones) in the same 4 KiB page, in another 1 GiB
       part of the same 512 GiB region, under another ASID and in another
       region, each with its expected answer cycle and k, and the epoch
       guard for a scope up to A. The ``drop`` task of the ``fence_miss``
       proof. ``make model`` (l2_answer_path, fence_epoch_path and their
       variants that must fail).
   * - RP-2
     - A 512 GiB leaf is cached as its 1 GiB part, and the L1 compare, the
       slice's address probe (three sets of the address) and the new probe
       all match it at 1 GiB. Under Sv48 and ASID 3 a level-3 leaf maps VA
       0 to 512 GiB, and core 0 holds its part at 0x4000_0000. Software
       changes the leaf and runs SFENCE.VMA with rs1 = 0x8000_0000 and
       rs2 = 3, which orders that PTE for every address of the page. No
       structure removes the entry, and a load accepted after the
       acknowledgment gets the old translation. In transit the same scope,
       applied at slice 0 and the core in A+4, passes the filter and the
       probe, and the kept answer is relabeled with the new epoch. The gap
       in the arrays predates this change.
     - critical
     - The walker marks a result from a 512 GiB leaf (``huge_leaf``), and
       the miss handler answers its waiters from the entry without a shadow
       insert, so no L1, slice or walk cache can hold one. The probe of
       held results matches the 512 GiB region (RP-1). The walker already
       judges a walk at the level of its next read or its leaf, which is
       the whole 512 GiB page at level 3, so it restarts or marks such a
       walk on any address scope in the page. A G-stage leaf at level 3 is
       kept in the GPA record at its level. The reference model of the
       cluster bench now covers a 512 GiB leaf by a fence at any address of
       the page; it had matched only the 1 GiB part.
     - ``top_fence_512g_leaf`` (fails without the fix: every round answers
       the old translation from the L1 at T+2), and the 512 GiB cases of
       ``miss_walk_fence_transit_1``
   * - RP-3
     - The bound is stated for every answer that comes from an L2 hit,
       from T. With shared IDs, core 1 walks the 4 KiB page P (ASID 3) and promotes
       it into slice s at about T+10. Core 0 accepts a load of P at T with
       no older request waiting (n = 0). Its lookup at T+2 misses, because
       the fill has not landed, and it walks. The walk returns at T+400 in
       the cycle core 0 applies SFENCE.VMA with rs1 = P + 0x1000 and
       rs2 = 3 (c = 1), so the result is dropped and the entry goes back to
       its lookup. The fence leaves P in the slice, and once its filter slot
       has freed the repeated lookup hits, near T+410, past T+214.
     - major
     - The bound runs from the last time the request's entry goes back to
       its lookup after a walk, as if the request had been accepted two
       cycles before that presentation. The interface says that the total
       latency of such a request is that of a walk answer.
     - the L2 bound check of the cluster bench in every row, which times
       such an answer from its first lookup after the walk. No directed
       test yet (doc/known_issues.rst)
   * - RP-4
     - n and c count only older requests accepted before T, but a core may
       present an older request later. Core 0 accepts load R (ROB 20) at T
       with nothing older waiting, so n = 0 and the bound is T+108. It
       accepts an older load O (ROB 10) at T+1. Both miss and go to slices
       0 and 1, which sweep for ASID 9, while the other three cores keep a
       lookup at each. O is presented first and holds R back. R loses its
       arrival window, waits four windows for O and four for itself, and is
       answered at T+188.
     - minor
     - The case cannot happen in the design, because the miss handler
       presents lookups in acceptance order (an entry's age is its
       allocation), so O waits behind R. The word "older" in the text was
       the fault. With n read as program order, ``top_sweep_bound`` showed
       the other side of it: younger loads accepted earlier went first and
       one answer came at T+118 against T+108. The interface specification
       now says that lookups present in acceptance order, and n counts the
       requests of the core accepted before the request, in any program
       order, that wait for an L2 answer in some cycle from T to the
       answer, up to 7. The worst case (T+668 at c = 0) is unchanged.
     - the L2 bound check of the cluster bench in every row, with n counted
       that way; ``top_sweep_bound`` holds both answers of that run within
       it. No directed test of the acceptance order yet
       (doc/known_issues.rst)
   * - RP-5
     - A walk result is still dropped whenever it is stale, and only the
       arrival cycle is judged by cover. A result that leaves the walker in
       the cycle the walker applies a scope (SFENCE.VMA for ASID 9) carries
       the old epoch. If the core applies that scope before the result
       arrives, the result is stale there and dropped, although its key is
       under ASID 3, and the entry goes back to its lookup. Fences timed
       against walk returns repeat this without limit, and each time an
       older request sent back this way presents ahead of a younger lookup,
       with c = 0. This holds unless the walker applies every scope earlier
       than every core by more than a result can spend in transit, queueing
       included, which neither specification states and no assertion
       checks.
     - major
     - The tree gives the walker that lead. The walker (depth 3) applies
       every scope exactly one cycle before the cores (depth 4), and a
       result is registered as it leaves and arrives in the next cycle. The
       core's registered epoch at arrival is then its epoch of the
       departure cycle, which an unmarked result carries, and the scope
       the core applies in the arrival cycle is the only one it can have
       missed. A result is dropped when marked, stale against that epoch,
       or covered in the arrival cycle, which is the slice-answer rule with
       a transit of one cycle. The design states the lead, and the cluster
       bench asserts it for every core beside the slice assertion.
     - ``miss_walk_fence_transit_1`` (a scope of each kind in the arrival
       cycle, with a new epoch, and marked results), the ``drop`` task of
       the ``fence_miss`` proof, ``a_walker_ahead`` and
       ``a_slice_not_behind`` in every cluster test

We also worked through the following and found them sound. A covering
scope applied at the core in any cycle from A-1 to A+6 is either filtered
by the slice (applied there by A+3, which holds for slices 0 and 1 at the
core depth and slices 2 and 3 one switch higher) or dropped by the covered
bit or the receipt check, and the answer is safe even if a slice lagged,
because the epoch guard then catches what the filter missed. Relabeling a
kept answer with the core's epoch is safe for the same reason, and a scope
in A+5 drops its insert, as a scope in the arrival cycle does for a kept
walk result and its fills. Global entries (the probe clears G, so it only
drops more), HFENCE.GVMA by guest physical address (every guest key of the
VMID, as the L1s and slices remove), mixed groups of local, remote and
SINVAL scopes (one scope per cycle, each judged alone), a squash in the
transit, the lack of merges into L2 lookups, the in-flight windows of c
with a reset notice, the cluster reset, and the 8-bit epochs (the delay
line spans five cycles) raise no case. The arithmetic holds: W is 100 and
660 for n = 0 and 7, giving T+108, T+668, T+214 for one touching fence and
k = 10 + 40 * (n + 1). We did not check that the match of a scope in A+5
reaches the one-cycle-ahead retry pick in time, on which the cost of three
conflicts for the receipt check depends.

Cases found in release testing
------------------------------

These cases were found while every row ran under Verilator and while the
documents were read against the RTL for the release. The first changes the
order of the miss handler's lookups.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RR-1
     - A core's oldest miss entry waits to present on one parity while its
       slice sweeps. Four younger lookups of the same core to that slice
       present on the other parity, and each takes one of the few windows
       the sweep leaves. In ``top_sweep_bound`` under Verilator's random
       stream a load of core 3 waited 246 cycles for its slice hit, with
       one older request open and no touching fence, 58 cycles past its L2
       bound.
     - major
     - Lookups present in allocation order. An entry presents only on its
       own parity, a retry gives up its cycle while an older entry of the
       other parity still waits, and a new miss presents only when no entry
       waits. The held cycle counts in k (design specification, Lookup
       path).
     - ``miss_latency_1`` to ``_3`` and ``miss_retry_order_1`` (each fails
       on the RTL before the change), ``top_sweep_bound`` under Verilator
       in ``make coverage``, the L2 bound check on every top-level row
   * - RR-2
     - An APB master starts a read in the first cycle after ``rst_ni``
       rises, while the register block is still held by the reset
       synchronizer. The block misses the setup phase, and the access
       phase completes once PREADY rises with read data zero and no
       PSLVERR for an unmapped address.
     - major
     - The block decodes a transfer whose setup phase it missed in its
       first access cycle out of reset and completes it one cycle later.
       Every other transfer keeps zero wait states (Registers document).
     - ``top_reset_apb_first`` and ``top_reset_apb_mid`` (150 and 28 bench
       errors on the RTL before the fix)
   * - RR-3
     - The core TLB harness's random driver queued a fence at ROB index 188
       and then an older one at 186. A squash at 187 dropped the head of
       the fence queue and kept the entry behind it, the next fence was
       written over it, and ``a_count_matches`` fired. The queue relies on
       program order, which the interface specification states but no
       assertion checked at the queue.
     - minor
     - The driver presents fences in program order (``a_fence_order``),
       and the fence slot asserts the order of every push
       (``a_push_in_order``). The proofs leave the order free (known
       issues).
     - ``formal_core_tlb_squash_3`` and seeds 2, 3 and 12 of the driver,
       which fail with the old driver
   * - RR-4
     - A review of RR-1 by a reader outside the change. Entry O walks for
       request P, and request M of the same page merges into it. Request R,
       accepted before M, allocates entry E on the other parity and is
       refused at its sweeping slice. P is answered from the walk, a
       touching fence sends O back to its lookup holding only M, and O,
       still older by allocation, holds E back in every window. R is
       answered at T+122 against its bound of T+108, and a stream of fences
       touching M holds R for as long as it lasts, although they leave R's
       c at zero.
     - major
     - An entry that goes back to its lookup after a walk or after a scope
       covered its held answer takes a new age, and the interface
       specification counts its requests as accepted at their new T for
       the lookup order and for n. The same review found the held cycle
       missing from the causes of k in the interface specification and the
       Registers document (added), and ``a_apb_one_wait`` of the shootdown
       unit firing on a reset in the completion cycle of a transfer with a
       wait state (now disabled in reset).
     - the L2 bound check on every top-level row, and ``top_rr4_fence_stream``,
       which builds the case (known issues, on how loosely the bench counts
       n and c there)

Review of the core port timing and Svnapot plans
------------------------------------------------

The plan's sections on registering the core port and on Svnapot were read
against the whole plan after release 1.0. RV-2 and RV-3 are faults of
release 1.0 that the new sections made visible. Svnapot itself is not built
yet, so its parts of RV-2 and RV-3 wait for it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RV-1
     - With the squash registered at the port, an L2 hit's slice answer
       returns at T+7 in the cycle its request is squashed. The miss
       handler, working from the registered squash, loads the answer into
       the refill register, and at T+8 the lane sees only the squash of
       T+8, so the answer leaves after its squash. The hit lane has the
       same gap for a squash in T+1.
     - critical
     - Both lanes drop an answer that the port squash or the registered
       squash covers (design specification, Port registers).
     - ``core_tlb_squash_at_0`` to ``_8``, ``top_rv1_squash``
   * - RV-2
     - A wrong-path load walks page P of a 2 MiB page, an older load to
       page R of the same page hits the shadow entry and takes it over, the
       younger is squashed and the older retires. Promotion fills the slice
       of P, while without the burst the older load fills the slice of R, so
       the slices differ and a timer can find the squashed address.
     - critical
     - Each owner records the slice of its own 4 KiB page. The slice record
       goes to the slice of the retiring owner's page, as a fill unless the
       entry was an L2 hit found in that slice, and a fill that finds its
       entry touches it. Release 1.2 replaces the owner's slice by the
       entry's source slice, which only a request to a page of that slice
       can hit, so the record always goes there (review of shadow hits by
       the access's own path, below).
     - ``top_rv2_walk_2m_load`` and the other seven ``top_rv2_*`` rows (each
       fails on release 1.0), the eight ``top_rv2src_*`` rows (an L2 hit or
       a walk, 2 MiB or 1 GiB, load or fetch), ``l1_shadow_rv2_21``,
       ``l1_shadow_rv2_22``, ``l1_shadow_rv2_tie_23``,
       ``slice_fill_touch_21``
   * - RV-3
     - A guest maps GVA 0x4000_0000 by a 2 MiB VS-stage leaf over 4 KiB
       G-stage pages. A load at 0x4001_0000 leaves a 4 KiB guest entry in
       the L1 and the slice. The guest rewrites the leaf and fences at
       0x4000_0000. The L1 compares by the entry's own 4 KiB and the slice
       probes the sets of 0x4000_0000, so both keep the old translation
       after the acknowledgment.
     - critical
     - Guest entries keep the size of their VS-stage leaf, VS-stage address
       scopes compare by it everywhere, and a guest address scope makes each
       slice sweep. A guest walk under a 512 GiB VS-stage leaf is never
       cached.
     - ``top_guest_fence_*`` rows, ``slice_guest_scopes_19`` and ``_20``,
       ``walker_vs_2m_g_4k_1``, ``walker_vs_1g_g_2m_1``,
       ``walker_vs_512g_g_1g_1``, ``walk_vs_leaf_fence_1`` and ``_2``,
       ``walk_cache_gpa_scope_1``, and the fence property proofs
       (``fence_arrays``, ``fence_miss``, ``fence_slice``, ``fence_walk``)
       with such entries, whose ``c_wide_*`` cover points are reached
   * - RV-4
     - A fence from core 1 arrives one cycle after core 0's group launched
       and is answered about 42 cycles after its request, past 24.
     - none
     - No change. The engine keeps one group in the tree at a time, so the
       interface specification lists the case as a missed target of 24
       cycles and states what the design guarantees (Fences, Bounds).
     - ``top_shootdown_behind_group``, a listed missed target (34 cycles
       when the fence reaches its pointer one cycle after the other core's).
       ``top_shootdown_full_1`` to ``_3`` and ``top_shootdown_bound`` cover
       a fence that finds the engine idle, run on the registered port
   * - RV-5
     - A store at the head waits for D. An interrupt squashes everything in
       cycle S, but the registered copies still show the store at the head
       in S, so its A/D turn starts and the AtomicCompare sets D for a store
       that never happens. A fence squashed in S starts, and a walk read for
       the squashed head goes out as non-speculative.
     - critical
     - A squash of the head holds off the fence start, the A/D turn and the
       non-speculative mark in its own cycle (design specification, Port
       registers).
     - ``top_rv5_store``, ``top_rv5_walk`` (each fails on release 1.0),
       ``top_rv5_fence``, ``core_tlb_turn_fence_1``, ``core_tlb_turn_ad_1``
   * - RV-6
     - Found while building the port registers. A SINVAL form queued at the
       tail is squashed by the registered squash in the cycle a new fence
       is pushed, and the push leaves a hole in the fence queue, so
       ``a_count_matches`` fires.
     - major
     - The queue finds its tail from the entries it keeps.
     - ``formal_core_tlb_requeue_20``

Review of shadow hits by the access's own path and of Sv57
----------------------------------------------------------

The plan's sections on shadow hits by the access's own path and on Sv57 and
Sv57x4 were read against the whole plan after release 1.1. RV-7 is a fault
present since release 1.0. RV-8 is kept, and the interface specification
states when the squash comparison is exact. RV-9 is a fault of the Sv57
plan, which is not built yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RV-7
     - The DTLB holds a 2 MiB translation and the ITLB does not. A
       wrong-path fetch to that page misses the ITLB and the shadow buffer,
       hits its slice and creates a shadow entry. An older load to the page
       hits the DTLB, also matches the entry and becomes its DTLB owner. The
       fetch is squashed and the load retires, so the entry is inserted into
       the DTLB again and touches the slice, where without the fetch the
       load changes nothing. A younger load that creates a second entry of a
       translation already promoted into the DTLB does the same.
     - critical
     - An access whose own L1 hits in T+1 never claims a shadow entry. The
       L1 gives its T+1 match to the shadow buffer, which gates the claim
       with it (design specification, Shadow buffer and promotion).
     - ``top_rv7_fetch_creates``, ``top_rv7_load_creates``,
       ``top_rv7_second_entry`` (squash comparison rows), the
       ``shadow_buffer`` proof and the squash task of the ``core_tlb``
       proof
   * - RV-8
     - A younger wrong-path access hits translation T in slice S at set X,
       way W, and creates a shadow entry. Before an older access to the page
       claims it, a fill from another core or from an older promotion evicts
       T from way W, or a widened fence sweeps it out. The older access's
       promotion touches way W, where without the younger access it would
       have missed and walked.
     - major
     - No change. The older access's claim is the design the requirements
       ask for, and refusing it would make every older access that issues
       after a younger one to the same page walk again. The comparison is
       exact when nothing changes the source slice between the two lookups,
       and the interface specification states that condition (Retire and
       squash).
     - ``top_rv8_evicted``, which builds the case and reports the
       difference as a listed known issue, and the entry in the known
       issues list
   * - RV-9
     - In the Sv57 plan the tag stored in a slice way starts at VPN bit 10,
       but the slice hash takes VPN bits 1:0 and the set hash bits 9:2, and
       the slice hash also XORs bits 9:8. At the formal size (two sets) bits
       3 to 9 cannot be recovered at all. Two VAs with equal tags, set and
       slice then alias, and one gets the other's translation.
     - critical
     - The stored tag starts at bit log2(slices) + log2(sets) of the VPN,
       taken from the configuration. The slice and set hashes take disjoint
       groups below it and XOR each only with bits above it, and an
       assertion at every fill checks that the slice and set recomputed
       from the stored tag are those where the entry is written.
     - none yet. Sv57 is not built, and the tests of this fix will be named
       with that work

Review of the port reset
------------------------

These cases were found by reading the port reset of the APB and fabric
ports, which enters reset at a clock edge because the APB requester and the
fabric keep running through a reset of the cluster. RP-3 and RP-4 were found
while RP-2 was mended.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RP-1
     - ``rst_ni`` is released, the ports start at edge E1, and ``rst_ni``
       falls again 100 ps before E2. The checks that the APB and fabric
       outputs are quiet in reset took the synchronized reset and its past
       value, which was still low at E1, so they fired at E2 while the port
       reset was still high, and stopped the simulation.
     - major
     - The checks compare the outputs with the port reset itself.
     - ``top_reset_after_start`` (fails on the RTL before the fix),
       ``apb_regs_reset_after_start_10``, ``fabric_reset_after_start_15``
   * - RP-2
     - The port reset was one flop whose asynchronous set is removed when
       ``rst_ni`` falls, at any time in the cycle. A fall close to an edge
       can leave it metastable, and its output drove PREADY, the fabric
       valid and ready and the clears of both ports, so a read could
       complete with partly cleared data.
     - major
     - The port reset is two flops, as a reset synchronizer is, and the
       outputs go low one edge later (interface specification, Reset).
     - ``top_reset_fall_outputs``, ``apb_regs_reset_edge_9`` and
       ``fabric_reset_edge_14`` (each fails on the RTL before the fix)
   * - RP-3
     - With two flops, a pulse on ``rst_ni`` between two edges keeps the
       synchronized reset low at exactly two edges. The port reset falls at
       the second, and the synchronizer's release sets it again right
       after, so every clear of both ports sees a runt. With a tree
       acknowledgment waiting at the fabric leaf, ``a_ack_held``,
       ``a_right_held`` and ``a_up_held`` fired.
     - critical
     - The synchronizer releases only once the port reset is low, so a
       short pulse is stretched (interface specification, Reset).
     - ``top_reset_short_pulse`` (fails on the two-flop RTL without the
       stretch)
   * - RP-4
     - The APB registers and the fabric port each built their own port
       reset, so a fall close to an edge could put them into reset one edge
       apart, and the fabric port could see the cluster mask cleared while
       it still ran.
     - minor
     - One port reset in the shootdown unit drives both.
     - by construction, and the rows of RP-2
