Known issues
============
This is the one list of what does not work yet: failing tests, missed
targets, features not built, and weaknesses found by probes, reviews or
reasoning. Each entry gives its reason. The test runner reads the failing
tests below and reports them without failing the run.

Failing tests
-------------

- ``top_rv8_evicted``: the squash comparison finds one slice set changed
  (its PLRU bits and one way's tag), as the design review's RV-8 finding
  expects. A wrong-path load finds a 2 MiB translation in its slice, core 1
  then promotes eight pages into the same slice and set, which evicts it,
  and an older load at another page of that slice takes over the wrong-path
  load's entry. Without the wrong-path load the older one misses its slice
  and walks. The interface specification (Retire and squash) states that the
  comparison is exact only while the source slice keeps the translation
  between the two lookups, and the design keeps the older access's claim
  (doc/design_review.rst, RV-8).
- ``top_shootdown_behind_group``: a fence whose retire pointer reaches it
  1 to 10 cycles after another core's takes 34 down to 25 cycles against the
  24-cycle target, a listed missed target (Missed targets).
- ``top_shootdown_broadcast``: with broadcast on and two other clusters
  acknowledging after 400 cycles, the sixth of eight address fences takes
  335 cycles against 24, a listed missed target (Missed targets).

Missed targets
--------------

- Clock guide of the core TLB and the walk unit. ``make synth`` meets 533
  MHz by 24 ps by the layout estimate, so the clock target holds. The guide
  that a unit's worst path before buffering repair should come within about
  150 ps of the clock is missed by the core TLB at -267 ps, from the valid
  bits of the miss handler's waiters into its walk request register, and by
  the walk unit at -172 ps, from the walk contexts into the result
  register. The slice and the shootdown unit have no path that fails. The
  cluster is synthesized as one netlist, so any RTL change, in another unit
  too, moves these figures.

- Address-scoped fence behind another core's group. The requirements ask
  for every address-scoped fence to be acknowledged within 24 cycles with
  all eight walks in flight and all shadow buffers full. A fence whose
  retire pointer reaches it 1 to 10 cycles after another core's fence
  reached its own takes 34 cycles at one cycle apart, one less for each
  further cycle, and 25 at ten (``top_shootdown_behind_group``, which
  fails). The engine keeps one group in the tree at a time, and each group
  takes ten acknowledgments through the root's one up-link, so the later
  fence waits for the group ahead of it, and a group carrying another
  cluster's remote request counts the same (interface specification,
  Fences, Bounds).
- Local fences with broadcast on. With ``CTRL.BROADCAST`` set and two other
  clusters that acknowledge each request 400 cycles after receiving it, the
  sixth of eight address-scoped fences issued one after another takes 335
  cycles against 24 (``top_shootdown_broadcast``, which fails). The engine
  holds local fences while fewer than four of the eight broadcast entries
  are free, so the fence waits until the first entry is freed, and the
  issuing core accepts nothing meanwhile. The cluster sets no bound on this
  wait, because it depends on the other clusters.

Layout
------

- Thin layout margins. The ``make pnr`` run on the current RTL meets every
  port budget at both corners, but the crossbar keeps only 1.8 ps of setup
  at the slow corner and 1.1 ps of hold at the fast one, and the shootdown
  unit 6.5 ps of setup. The budgets come from the synthesized cluster, so
  any RTL change moves them, and at these pieces changes so far have moved
  them by some 15 to 30 ps. The crossbar's ready select and the slice's answer
  register are short pieces of paths that cross three units, and the slack
  of such a path is shared in proportion to the delay on each side, so
  they get little room. A one-hot answer valid per core from the slice
  would take the core number out of the crossbar's select, and is not
  built.

  The wires between the units, the inverters that the cluster top holds and
  the skew between the units' clock trees are not laid out, so the unit
  layouts show 533 MHz only as far as these take no more than the flat
  timing leaves them.
- The slice crossbar holds no flops, so it is timed port to port against
  the virtual clock. Its ports set its die (4% utilization), so its area
  says nothing about its real footprint between the cores and the slices.
- The equivalence check of the routed shootdown unit runs with the rule on
  pulses at clears turned off, because the reference holds the reset
  synchronizer and the port reset of the APB and fabric ports as two-bit
  registers. The clear pins of an earlier routed netlist, before the port
  reset existed, were once checked apart (each reached only through buffers
  and inverters from the synchronizer's last flop, a tie cell or
  ``rst_ni``), but those of the release run were not. The other units take
  their reset at ``rst_ni`` and are checked with the rule on.

Checks outside CI
-----------------

- ``make coverage`` over every row, ``make synth``, ``make pnr``, ``make
  model`` and ``make xcheck`` run from make but not in CI, because of their
  run time. On the current RTL ``make synth`` and ``make pnr`` in a clean
  build folder (synthesis, port budgets, five unit layouts side by side and
  the gate-level step) took about 27 minutes, on a machine that also ran
  CI. CI runs every task of ``make formal`` as ``make formal-ci``, and
  ``make coverage-ci`` in place of ``make coverage``.
- CI's CPU time moves widely with the load of the machine and has come
  close to its 220-minute budget. An earlier tree took 155 CPU minutes in
  one run with a layout beside it and 221 in CI, and the release 1.1 bench
  with the port reset took 196.5 with nothing beside it. The current tree,
  whose test list adds one row of about 10 CPU seconds to that one's, took
  81.9 with nothing beside it, and the current RTL 149.2 with a layout
  beside it. No check was cut to make room.
- ``make coverage`` over every row ran to its end on the release 1.1 RTL
  and failed. Lines reached 99.9% (3,330 of 3,332) and branches 99.9%
  (993 of 994), but the six guest fence rows (``top_guest_fence_2m_base``
  to ``top_guest_fence_forms``) did not pass under Verilator, so the eight
  cover points of SFENCE.VMA and SINVAL.VMA with V = 1, which only those
  rows reach, were never counted. Verilator runs on past ``$finish`` to the
  end of the time step, and the cluster bench's test dispatch went on to
  the next test file after such a row had passed and stopped on an unknown
  test name. The dispatch now stops at the file that takes the name. No
  Verilator run has shown the fix yet, because ``make coverage`` has no
  complete run on the current RTL. ``make coverage-ci`` runs in CI.
- ``make coverage`` cannot build the cluster models at present. The fabric
  model used to read fields of a cast, which Verilator refuses, and the
  model now packs flits without one. Past that point, Verilator's lint of
  ``tb.f`` on the current tree ran for 25 minutes at a constant memory size
  without finishing. The tree before the bench's port tables, with only the
  fabric model changed, behaved the same for the 7 minutes it was given.
  The cause is not found.
- ``make xcheck`` and ``make model`` were not run on the current RTL.
  Their figures in the README are those of release 1.1.

Weaknesses
----------

- The miss handler presents its lookups in allocation order, because a
  younger lookup could otherwise take every window of a sweeping slice from
  an older one and hold it past its L2 bound (``top_sweep_bound`` showed it
  under Verilator's random stream, 58 cycles past the bound). A retry now
  gives up its cycle while an older entry of the other parity waits, and
  the held cycle counts in its k. Only latency is lost, but it is visible:
  in ``top_l2hit_4core`` 227 of 2,005 L2 hits answer at 8 cycles, against
  718 of 2,041 before the change. No proof states the order. The miss
  handler benches check it (``miss_latency_1`` to ``_3``,
  ``miss_retry_order_1``), and no directed cluster test builds the case.
  An entry that goes back to its lookup after a walk takes a new age
  (doc/design_review.rst, RR-4). ``top_rr4_fence_stream`` builds the case
  that showed the need, a request held behind such an entry by a stream of
  fences that touch only the other entry's page. Its bound is checked
  loosely, because the bench counts the walking request in the held
  request's n and then counts the fence stream in its c through it, so the
  row would not catch the hold as the review describes it. It guards the
  fix rather than proving it.
- The formal build has one slice, so every page selects slice 0 there and
  the core TLB harness cannot build an access whose page selects another
  slice than a shadow entry's source slice. The other-slice half of the
  own-path rule is proved only by the shadow buffer and fill harnesses,
  whose slice inputs are free, and its cover point in the core TLB harness
  is built only for more than one slice. A core TLB task at four slices
  would bring it back at a cost in CI time.
- Unbounded proofs: the switches, the engine (its part of the fence
  property, and an answer to every fence within 35 cycles), the walk
  cache's squash property, and the refill lane's part of its wait bound at
  the formal size. Bounded: core TLB hit 20, answer 11, bound 26 (T+22 with
  SINVAL forms, lookups accepted up to cycle 3), squash 18, stale walk insert 16;
  the fence property at the core arrays 10, miss handler 16, slice 17, walk
  scheduler 18 (12 with three contexts), the epoch-wrap tasks 14 to 17; the
  shadow buffer 10 and its fill stream 10. PDR on the core TLB squash and
  answer properties and on the walk scheduler's fence property did not
  converge in 10 minutes, and k-induction on them did not finish building
  its model. So the L2 bound with c of one or more and a sweep-length W
  rests on simulation.
- The refill lane's wait bound (B + 32 + s, interface specification,
  Answers) is proved only in part, and only at the formal size. The
  ``miss_answer`` proof (``f_wait_bound``, k-induction at depth 4) covers
  the wait on the lane itself: once a waiter holds its walk result, its
  answer loses at most W - 1 + 4 + s cycles, with W waiter slots, the four
  entries of the fence queue and s the scopes applied while it waits. With
  the 16 slots of the release size this is the 15 + 4 + s of the bound, but
  the proof runs with the formal size's four slots and two miss entries,
  where it is 3 + 4 + s. The cycles from B until the waiter holds its
  result, in which the result reaches the core by B + 11, are outside the
  proof. At the release size the induction step did not finish within the
  task's 20-minute limit (``miss_answer.sby release``), and the simulation
  row ``formal_miss_answer_release_18`` checks the 15 + 4 + s there, on
  random traffic where the longest wait of the followed waiter is six lost
  cycles.
- The engine's 35-cycle answer bound assumes that every leaf acknowledges a
  group within 12 cycles of its last scope, which is not proved for the
  whole tree. The fence property at the core arrays runs without an epoch
  wrap, while the miss handler, slice and walk scheduler tasks wrap.
- The fence queue relies on fences arriving in program order (interface
  specification, Fences). ``a_push_in_order`` of ``gdt_fence_slot`` checks
  it in simulation, and the core TLB harness checks its own driver
  (``a_fence_order``), but the proofs leave the order free and the RTL
  assertions are not part of them.
- The L2 bound of the interface specification (Fences, L2 answers under
  fences) is checked on every L2 answer of every top-level row, with T
  taken after a walk and n counting every earlier accepted request that
  waits. ``top_l2_after_walk`` builds the answer timed from the end of a
  walk, but only fences issued within two cycles of the leaf's R beat do
  that, so 74 rounds give 16 such answers. ``top_l2_order`` builds an older
  load accepted behind one to seven younger ones under sweeps and touching
  fences. Neither comes near the bound (at least 160 cycles inside it).
- The bench finds an L2 answer's T through the slice probe of the cluster
  bench. A dropped slice miss of one entry while another entry of the core
  walks the same page would move T too late, and a request that merged at
  the last moment into a walk whose other requesters were all squashed is
  timed from its acceptance. Because the ports cannot tell an L2 wait from
  a walk wait, n also counts earlier requests that wait for a walk, which
  can only raise the bound. The two-cluster bench has no probe and takes
  such an answer for a walk answer.
- The slice answer probe counts a refill answer as an L2 hit when a slice
  hit for its page came in the cycle before. A dropped slice hit whose
  refill cycle a walk answer of the same page takes would be miscounted,
  and no test has shown one.
- A request to a 512 GiB page always waits for a walk, because such a
  translation is never cached. The ``fence_arrays`` proof cannot have such
  a leaf, because its inputs are shadow inserts, whose level stops at
  1 GiB. The ``fence_miss`` proof drives 512 GiB walk results freely and
  checks that none becomes a shadow insert. ``top_guest_512g_fence`` fences
  such guest pages from the cluster's own cores only, and squashes no load
  in flight.
- Four fences from four cores in the same cycle are acknowledged in 22
  cycles at the core (``top_shootdown_bound``), two short of the 24-cycle
  bound.
- Planted bugs 7 and 8 of dv/planted/bugs.rst each remove one of a pair of
  epoch checks and are caught by no test. They change only answers that the
  interface specification leaves free, so neither a test nor a proof of
  unchanged outputs can show them. Bug 13 (the other check of bug 7's pair)
  is caught by ``formal_core_tlb_stale_9``, and bug 14 (the other check of
  bug 8's pair) by ``top_epoch_window``.
- Planted bug 21 changes ``PrivS``, which no RTL compares a privilege
  with, so no output can show it. Planted bug 28 drops VPN bits 25:24 from
  the slice hash. Only the cluster bench's slice probe, which reads a net
  inside ``gdt_cluster``, catches it, because the pages of one cached
  translation never differ in those bits (dv/planted/bugs.rst).
- The access codes, the field order of the port types and the widths that
  no specification states are defined by ``gdt_pkg`` itself (interface
  specification, Ports), so a change of one of them changes the ports and
  the cluster bench together, and no test can show it. The bench converts
  and checks only the numbers and widths that a specification gives
  (dv/top/README.rst, Models).
- The tests size their traffic from ``ReleaseCfg`` (L1, shadow buffer,
  slice and walk-cache entries), and these sizes show at the ports only as
  hit rates. With the DTLB at 32 entries instead of 64, ``top_smoke``,
  ``top_random_1core``, ``top_l2hit_1core`` and ``top_rv7_load_creates``
  still pass. The other rows were not run on that change.
- The unit benches of the core TLB, the miss handler, the L1 and shadow
  buffer, the walk unit and the walker take fault causes, MODE values and
  the slice hash from ``gdt_pkg``, and the formal harnesses judge squashed
  and retired instructions with the package's ROB functions. A wrong number
  in the package is therefore caught at the cluster's ports, not by those
  benches, and a wrong ROB function that changes no answer is proved
  against the same wrong rule.
- The fabric model checks that every flit the cluster sends is well formed,
  but no test compares the scope in a broadcast header with the fence that
  the core issued. Two clusters with the same wrong layout agree with each
  other, so ``tb_two_clusters`` cannot show such a fault either.
- ``formal_fence_arrays_11`` runs seed 31, because on seed 11 no marked
  entry is held before the fence and its reach check fails.
- ``top_fence_random_1``, ``top_fence_random_2`` and ``top_nested_quiet``
  issue the fence forms or loads their random phases missed once after
  them, so their reach is by construction. In the random miss-handler
  bench, a few seeds of the guest configurations do not reach the bench's
  own goals (guest-page faults, G-stage updates, a repeated scope), and the
  rows use seeds that reach them.
- A shadow entry is hit and taken over only by an access whose own 4 KiB
  page selects the entry's source slice and whose own L1 misses, so an
  older access takes over a younger one's entry only where its own lookup
  would have found the same translation on the same path
  (doc/design_review.rst, RV-2 and RV-7). This holds while the source slice
  keeps what it held at the younger access's lookup. Two cases break it,
  and both follow from the older access's claim, which the design keeps
  (RV-8). A fill or a widened fence can remove the translation from the
  source slice in between, so the older access alone would have walked
  (``top_rv8_evicted``, Failing tests). Conversely, a promotion can place
  the translation in the source slice after a younger access walked, so
  the older access alone would have hit there, but it promotes the younger
  walk's walk-cache fills. No row builds the second case.
- An access that matches several shadow entries of one translation in its
  source slice (two walks of two pages of one superpage that select the
  same slice) takes over each of them, and its retirement promotes each.
  The second promotion's L1 insert, slice fill and walk-cache fills find
  the first one's entries and rewrite them in place, so the state is that
  of a single promotion unless another record reaches the same slice set
  between the two. No row builds such a pair.
- A stream of address fences that each cover a walk in flight restarts it
  each time. Fences every 26 cycles on other pages of the walk's 512 GiB
  region kept a walk at its root read for 3,000 cycles in a probe of the
  cluster bench. The interface specification allows the restarts and
  states no bound on walk progress under fences, so only latency is lost.
- A guest walk whose VS-stage leaf is 512 GiB is never cached, whatever its
  G-stage leaf, because a guest entry keeps its VS-stage leaf size for
  fences and the size field holds at most 1 GiB. Every access to such a
  page walks.
- ``top_rv5_fence`` also checks that a fence squashed in the cycle after
  the retire pointer reaches it is never counted, which follows the
  registered port (a fence starts one cycle after the pointer reaches it).
  On release 1.0 that check fails without a fault of the interface
  specification of that release.
- When three shadow inserts arrive within two cycles, the walk insert is
  dropped. Only performance is lost, because the shadow buffer is a cache.
- A full shadow buffer with a wrong-path burst leaves the same translations
  in different slots. ``top_shadow_full_squash`` shows that later answers,
  their cycles and the L1, slice and walk-cache state are unchanged, but the
  shadow slots themselves differ, so the slot-by-slot comparison of the
  other squash tests would not hold in that case.
- No row reads an error bit at the delays that the Registers document gives
  (Error status). ``top_reset_axi_first`` is the only row that times its
  read of ``ERR_STATUS``, and its setup phase is in T + 5 for a stray beat
  taken in cycle T.
- The fabric reset rule (a cluster must not be reset again while its
  handshake is open) cannot be checked by the cluster. ``FABRIC_STATUS``
  shows the notices answered but not the answers this cluster still owes.
- Slices pick their sets from VA bits only, so three or more cores that use
  the same VA offsets in different address spaces thrash the same sets and
  get no L2 hits. Only performance is lost.
- Walk-cache tags hold no satp or hgatp mode or root. The privileged
  specification requires a fence after such a change under one ASID or
  VMID, and the design relies on it.
- The cross-check compares single-stage translations only, and no leaf
  that points outside memory, because the cluster checks no physical
  memory protection.
- The L1 and shadow bench and the slice bench call the package's
  ``scope_match``, ``entry_overlap`` and ``level_mask`` in their reference
  models, so a fault in those functions reaches the expected values too.
  The mutant rows of ``gdt_xlate_pkg`` therefore name other benches, and
  ``xlate_directed_1`` checks scopes and overlap against cases worked by
  hand.
- Mutant rows 46 and 53 survive and are waived. Row 46 changes the reset
  value of a flag in ``gdt_hit_pick`` that is written at the first clock
  edge after reset before anything reads it. Row 53 forces a free-waiter flag
  of ``gdt_miss_waiters`` that feeds only assertions. Neither can be killed
  by a test at the ports, and each changes a port of its own module, so eqy
  cannot prove it there. Row 53 could be proved at the miss handler level.
  Both waivers of the requirements are used.
- Mutant rows 2, 4, 21, 29, 40, 48, 56 and 76 left the table because their
  lines were rewritten. Row 40 had its own test, ``walk_own_table_1``,
  which stays in the suite.
- A commit walk that updates a VS-stage leaf translates the leaf's table
  page again for the write, so it can make up to 29 reads between two
  updates, more than the 24 of a nested walk (doc/design_review.rst, N-10).
  Keeping the G-stage leaf of that page from the walk would remove the extra
  reads, at about 120 bits per context.
- Hardware A/D update is slow on the first touch of a clean page. The
  access walks, parks until it is at the retire pointer, walks again, and
  makes one AtomicCompare per update, one at a time in the cluster. A
  nested store to a page that is clean at every place takes seven
  AtomicCompares for six PTEs, because the G-stage leaf of the VS-stage
  leaf's table page gets A and D in two. Only performance is lost, but the
  random A/D rows need longer runs than the others (``top_ad_random_1core``
  runs 12,000 cycles).
- The answer floor of the random A/D rows is derived from the A/D wait
  bound of the interface specification (dv/top/README.rst, Checks on every
  answer) and is weak: 2, 0 and 0 on ``top_ad_random_1core``,
  ``top_ad_random_4core_1`` and ``_2``, which answer 143, 204 and 285
  accesses in the ``make test`` run of the current RTL. A PTE read of the access at the retire pointer held back
  600,000 cycles makes it fail, but 60,000 cycles do not. The hang watchdog
  (4,000 cycles without an answer) stops such a hold far sooner, and waits
  that end in a squash are not counted.
- ``top_epoch_wrap`` wraps every core's 8-bit epoch twice (512 scopes) in
  about 45,000 cycles, and is one of the two slowest rows of ``make test``.
- The checks of the APB registers, the fabric port and its parts, and the
  shootdown unit's checks that these ports are quiet in reset, start only
  after the first clock edge that finds their reset low. A reset net that
  starts low gives the simulator no edge, and the port reset holds a random
  value for its first edges, so earlier checks would see state that no
  reset has reached yet.
- Under a random start state, a reset that is low from time zero clears the
  synchronizer only at the first clock edge, so the APB and fabric outputs
  go low one edge later than the interface specification gives for
  power-up. The cluster bench therefore lets ``rst_ni`` fall one time unit
  after zero, which clears it as a reset held from power-up does in
  silicon.
- The shootdown unit's protocol checks of the APB and fabric ports are
  disabled by the cluster's synchronized reset, so they are off for the two
  or three edges in which the ports still complete transfers after
  ``rst_ni`` falls. The APB registers' and the fabric port's own checks run
  through those edges, because they are disabled by the port reset only.
- With broadcast on, the cluster bench applies no fence bound to a local
  fence if fewer than four broadcast entries were free in any cycle from
  its start to its acknowledgment. That window also holds the cycle in
  which the fence's own group takes its entries, so a fence whose group
  found exactly four free goes unchecked although it never waited. The
  bench counts such fences and those of them past their bound, and
  ``top_shootdown_broadcast`` checks its fences against 24 cycles on its
  own.
