Known issues
============

This is the one list of what does not work yet: failing tests, missed
targets, features not built, and weaknesses found by probes, reviews or
reasoning. Each entry gives its reason. The test runner reads the failing
tests below and reports them without failing the run.

Failing tests
-------------

No test is known to fail.

Missed targets
--------------

- Walk rate: ``walk_rate_1`` measures about 0.044 walks per cycle for
  independent cold 4 KiB misses at 40-cycle memory, against the
  requirement's 0.14. The target assumes warm upper-level walk caches, which
  come in release 2; without them every walk makes four dependent reads.

Features not built (later releases)
-----------------------------------

- Release 2: Sv39 at the core port (the walker has it, the core answers
  Sv39 with a page fault), V = 1 and the hypervisor loads and stores, nested
  Sv48x4 walks and guest-page faults, the three walk caches, hardware A/D
  update with AtomicCompare and the A/D parking of review finding DR-04.
  Until then a leaf with A clear, or D clear for a store, is a page fault,
  and the AXI AW, W and B channels are idle (valid low, B ready high).
- Release 3: the exact HFENCE and Svinval scopes and SINVAL queueing (in
  release 1 SINVAL.VMA runs as SFENCE.VMA and the HFENCE forms use the
  VMID scopes), the fabric protocol with broadcast, the reset notice and the
  remote acknowledgment table (review findings DR-10, DR-15 fabric part and
  R2-6). The fabric port keeps tx valid and rx ready low. The fabric leaf
  has no input for the present-cluster mask yet, so release 3 adds one
  internal port to it.

Checks not in CI yet
--------------------

- ``make coverage`` (99.3% of lines, 97.5% of branches) took 25 minutes on a
  loaded machine and ``make formal`` about 15 minutes, so CI runs lint,
  elab, mutants and test only. Both run from make and their figures are in
  the README.
- ``make synth`` gives the layout estimate of synthesis only. No layout,
  equivalence check or gate-level simulation has been run (``make pnr``
  belongs to release 3).

Weaknesses
----------

- No core-level property is proved unbounded. The core TLB proofs are
  bounded at depths 11 to 20 and the squash property at depth 14, which
  covers only the earliest promotions after a squash; the shadow buffer's
  unbounded attempt did not converge in 30 minutes.
- Paths that cross units still miss the clock before buffering repair (slice
  admission from the core's retire pointer by 221 ps, the AXI request by
  184 ps, the event counters by 175 ps); the layout estimate meets the clock
  by 42 ps overall. Registering the slice and walk requests in the miss
  handler would give margin at the cost of a cycle that the L2 latency
  cannot spare for the slice request. The whole cluster is 740 ps short
  before repair, on the retire pointer into the shadow buffer's slice order.
- When the shadow buffer is full, a correct-path translation replaces a
  wrong-path entry, where without the wrong-path work it would have taken a
  free slot. The buffer then holds the same translations in different slots
  after the squash. Promotion follows retire order, so the L1s and slices
  end the same, but a slot-by-slot comparison of the shadow buffer would
  differ. No test reaches a full buffer with a wrong-path burst.
- The top-level shootdown test fills the shadow buffers of cores 1 to 3
  only, because the fencing core must retire its own work first, and does
  not confirm the fill through the state probe.
- The top-level testbench classifies an answer as an L2 hit only when no walk
  of the same page is near it, so some L2 answers are not checked against
  8 + 2k.
- The two counterexamples of the epoch-path model are covered by
  ``walk_fence_1`` (a two-scope group landing on finished walk results),
  ``miss_fence_1`` and ``top_epoch_window`` (a fence swept across the cycle a
  walk result arrives), but no top-level test remaps pages under a group of
  several scopes that reach the walker and a core in different cycles.
- Coverage misses the guest-request paths, the HFENCE decodes of the fence
  slot and the guest-page fault causes of the refill lane, which belong to
  release 2 and 3 features.

- Four fences from four cores in the same cycle are acknowledged at exactly
  the 24-cycle bound measured at the core (``engine_latency_1`` gives 20
  cycles at the engine). Any leaf that takes one cycle longer to
  acknowledge would break it.
- The sweep bound of the interface specification was first written as
  T+108 for every lookup. ``top_sweep_bound`` found answers at k = 206 when
  a core has many lookups waiting for one sweeping slice, because the slice
  admits one lookup per twenty-cycle window and a core's lookups queue behind
  each other. The bound now counts them (k at most 10 + 40 * (n + 1)). The
  test checks k against the worst case for its phase (n = 0 or n = 7), not
  against each request's own n.
- A lookup already waiting when a sweep starts may lose one more window than
  ``slice_sweep_7`` measures; the stated bound allows for it, but no test
  isolates that case.
- Planted bugs 7 and 8 of dv/planted/bugs.rst each remove one of a pair of
  epoch checks and are not caught, because the other check of the pair
  drops the same stale item (``top_epoch_window`` reaches the window). Each
  check alone is therefore untested at the ports.
- The bank-conflict event counter undercounts: it gives one pulse per cycle
  and counts a stale slice answer once instead of three times.
- When three shadow inserts arrive within two cycles, the walk insert is
  dropped. Only performance is lost, because the shadow buffer is a cache.
- ``hold_o`` stuck low is not caught by any unit test.
- Two matching 1 GiB entries for one lookup, and clearing a second
  overlapping duplicate in a slice, are faults the slice tests did not
  catch when planted by hand; the testbench almost never produces them.
- The slice's P5 pick and its admission path have marginal timing in
  synthesis of the slice alone (about 10 ps of slack).
