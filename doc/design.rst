Design specification
====================

Gooding-TLB translates addresses for a cluster of four RISC-V cores. Each
core has its own ITLB, DTLB, shadow buffer and miss handler. The cores share
four L2 slices, a walk scheduler with eight walk contexts, one AXI5 master
and a shootdown engine that reaches every structure through a tree of
three-port switches. Everything runs on one 533 MHz clock with one
active-low reset, which is asserted asynchronously and deasserted
synchronously inside the cluster.

One rule shapes the design: nothing speculative writes shared state. A walk
result, an L2 hit, an LRU touch and a walk-cache fill are parked in the
requesting core's shadow buffer. They are applied when the instruction that
owns them retires, and dropped when it is squashed.

What the ports do is given in the interface specification. Here we explain
how the units produce it.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - instances
     - job
   * - ``gdt_core_tlb``
     - 4
     - request pipeline, ITLB, DTLB, shadow buffer, miss handler, promotion,
       fence queue (``gdt_fence_slot``), tree leaf
   * - ``gdt_l1_tlb``
     - 8
     - fully associative TLB with lookup, invalidation-compare and insert
       ports
   * - ``gdt_shadow_buffer``
     - 4
     - 16 owned speculative entries, looked up beside the L1, promoted in
       retire order, with its part ``gdt_shadow_promote`` (the four stream
       orders, the L1 insert stage and the slice and walk-cache registers)
   * - ``gdt_miss_handler``
     - 4
     - 8 outstanding misses, merging, slice choice, the refill lane, with its
       parts ``gdt_miss_waiters`` (waiter table, liveness, ages),
       ``gdt_miss_entries`` (entry states, results and parking),
       ``gdt_miss_lookup`` (L2 presentation and slice answers),
       ``gdt_miss_result`` (walk results and A/D verdicts),
       ``gdt_miss_walk_req`` (walk and commit-walk requests),
       ``gdt_miss_insert`` (shadow inserts) and ``gdt_miss_answer`` with
       ``gdt_miss_refill`` (the refill lane and per-waiter answers)
   * - ``gdt_slice_xbar``
     - 1
     - routes lookups, answers and promotion records between cores and
       slices
   * - ``gdt_l2_slice``
     - 4
     - 1,024 entries in four banks, 6-cycle pipeline, filters, sweeps,
       deferred LRU, with its parts ``gdt_slice_book`` (bank reservation,
       sweep windows and admission), ``gdt_slice_probe`` (probe, pick and
       answer stages), ``gdt_slice_filter`` (filter slots, address probes
       and the sweep), ``gdt_slice_promo`` (promotion intake) and
       ``gdt_slice_fill`` (fills)
   * - ``gdt_walk_scheduler``
     - 1
     - 8 walk contexts, with its parts ``gdt_walk_contexts`` (context
       states and their next state), ``gdt_walk_alloc`` (merging and
       allocation by age), ``gdt_walk_fence`` (walker leaf, scope hits,
       ``gdt_walk_gpa_record``), ``gdt_walk_cache_ports`` (walk-cache
       lookups and fills), ``gdt_walk_atomic`` (AtomicCompare hand-over)
       and ``gdt_walk_results``
   * - ``gdt_walk_cache``
     - 3
     - VS-stage (32), G-stage (32) and GPA-to-host (64) entries
   * - ``gdt_walker``
     - 1
     - shared PTE step unit for Sv39, Sv48 and Sv48x4 with both stages'
       checks and the A/D update points
   * - ``gdt_axi_master``
     - 1
     - read IDs, one AtomicCompare at a time, response steering
   * - ``gdt_shootdown_engine``
     - 1
     - fence groups, epochs, acknowledgment collection
   * - ``gdt_inv_switch``, ``gdt_inv_tree``
     - 9, 1
     - three-port switches placed from the package's tree table
   * - ``gdt_fabric_port``
     - 1
     - inter-cluster fences, acknowledgments and reset notices, with its
       parts ``gdt_fabric_port_rx`` (input register, decode and partial
       requests), ``gdt_fabric_port_tx`` (picks and framing of every flit
       sent) and ``gdt_fabric_port_table`` (the table of outstanding
       broadcasts)
   * - ``gdt_apb_regs``
     - 1
     - configuration, status and counters

The cluster top ``gdt_cluster`` connects the core TLBs, the crossbar and the
slices with two groups: ``gdt_walk_unit`` (walk scheduler, walk caches,
walker and AXI5 master) and ``gdt_shootdown_unit`` (engine, tree, fabric
port, registers, the reset synchronizer of the cluster and the port reset
of the APB and fabric ports).

Shared pieces sit in ``rtl/common``: a FIFO, a round-robin arbiter, a reset
synchronizer, the port reset of the APB and fabric ports (asserted at a
clock edge, see the interface specification, Reset) and the one-port RAM
wrapper. The package ``gdt_pkg`` holds the
configuration struct with the release, layout and formal configurations,
every struct that crosses a unit boundary and the tree table, which
``rtl/pkg/gen_tree_table.py`` generates (see Invalidation tree). The
functions over those types (entry and walk-cache matching, fence
scopes, permission checks, hashes, ROB age and epoch compares, and the
first step of a walk) are in ``gdt_xlate_pkg``, which every unit that uses
them imports beside ``gdt_pkg``.

Lookup path
-----------

A request accepted in cycle T is compared in T+1 against the ITLB (fetches)
or the DTLB (everything else) and against the shadow buffer. The lowest
usable hit of each is picked in T+1 too, and its entry is registered with
the hit. An entry is usable when A is set, D is set for a store, and a guest
entry's G-stage permissions allow the access, so a store prefers a dirty
entry and walks when it finds only clean ones. In T+2 the L1 hit wins over
the shadow hit, the permissions are checked against the request, and the
hit lane is driven. A store that finds
D clear counts as a miss. M-mode and Bare translations, non-canonical
addresses, unsupported modes and a guest VA beyond 50 bits under vsatp Bare
are answered in T+2 without a lookup. The decode in T picks satp for V = 0
and vsatp and hgatp for V = 1, with SUM and MXR from mstatus, or from vsstatus
with mstatus.MXR added, and keeps mstatus.MXR apart for the G-stage check.

Every entry carries the number of its core besides the ASID, VMID, V and G
tags. The privileged specification makes an ASID local to its hart, so two
cores that use one ASID for different address spaces must never share an
entry. A control bit, off at reset, declares ASIDs and VMIDs cluster-wide
and makes every structure ignore the core tag.

An L1 insert replaces every entry that overlaps its page (same page bits at
the larger size, context, G and core), so an L1 never holds two entries of
one context that match one lookup. The promotion after a D-clear store
therefore replaces the clean entry instead of sitting beside it. The hit
pick takes the lowest usable match in any case, so the entry is always one
that was inserted whole.

A slot that a lookup matched in T+1 can be overwritten at the end of that
cycle by a promotion or by a shadow insert. The victim is chosen without
looking at the hit vector, because otherwise a wrong-path hit would change
which entry a correct-path promotion evicts, which a timer could observe.
The lookup is not disturbed, because its entry was read and registered in
T+1 before the write. A fence applied in T+1 masks the hit it covers.

On a miss the miss handler takes the request in T+2. It merges the request
only into a miss entry that has already gone to walk with the same key (4 KiB
VPN, context and whether D is needed). Otherwise the request gets its own
entry and presents its own lookup to the slice chosen by a hash of the 4 KiB
VPN, in T+2 and then only in cycles T+2+2j. The slice answers five cycles
after admission and the refill lane carries the answer one cycle later, so
an uncontended L2 hit answers at T+8 and every lost presentation cycle adds
two.

Lookups present in allocation order. An entry presents only on its own
parity, so a retry gives up its cycle while an older entry of the other
parity still waits, and a new miss presents only when no entry waits. Without
that rule, a younger lookup could take every window of a sweeping slice
while an older one to the same slice waited on the other parity, and the
older one would overrun its L2 bound (interface specification, Fences). The
held-back lookup counts the cycle in its k. An entry that goes back to its
lookup after a walk, or after a scope covered its held answer, takes a new
age as if it had just been allocated. Its requests then count as accepted in
that cycle, so an entry that kept its old age could not hold back a request
accepted before every request it still carries.

The miss handler picks the retry of the next cycle one cycle ahead and
registers it with its VPN, context and slice number, so the slices
see only flops and the new miss. The pick can be made early because an
entry that is due next cycle is not due now, so this cycle's admission,
which the slices decide late, cannot change it. The squash of the cycle
also arrives late, so the pick ignores it, and only whether the picked entry
kept a waiter is registered. If the squash took every waiter of the picked
entry, the entry is freed and the core presents no lookup in the next
cycle. Every other lookup due then loses that cycle and counts it in its k,
as if the older retry had been presented. For example, when lookups A
(older) and B are due in the same cycle and the squash of the cycle before
removed A's requests, nothing is presented in that cycle, and B presents two
cycles later with k one higher.

The bank-conflict count of a cycle is registered as the candidates and the
admission, and it reaches the event counter one cycle later.

A miss that a squash covers in T+2 still takes its entry and a waiter and
presents its lookup. The miss handler sees that squash in its registered
copy one cycle later and frees the waiter then, and the entry frees when the
slice answers. We keep the squash off the admission path this way, because
the squash index arrives late in the cycle. A lookup changes no slice state,
so nothing of the squashed request stays behind.

Port registers
--------------

The retire pointer and the squash arrive late in the cycle, and in release
1.0 they fed the age compares of every structure in the core directly. The
core TLB therefore registers both at its port, and the shadow buffer, the
miss handler and the fence slot work from the registered copies. Retire and
squash are registered together, so they still meet in the order of the port
rules. Promotion, the start of a fence, the A/D turn and the non-speculative
mark of a walk read follow the retire pointer one cycle later.

The port values keep three jobs, each a short path. Both answer lanes drop
an answer that the port squash or the registered squash covers, because an
answer loaded in the squash cycle from state that had not seen the squash
leaves one cycle later. Request ready compares the request's ROB index with
the port's retire pointer for the reserve. A squash of the ROB head (index
retire pointer minus one) holds off, in its own cycle, the start of a fence,
the A/D turn of a commit walk and the non-speculative mark of every walk
read and AtomicCompare of the core, because the registered copies still show
the head as live then. The head squash is registered as one bit, and the
non-speculative mark stays off in the next cycle too, until the miss
handler's own state has caught up. A commit walk that the miss handler
loaded in the squash cycle is hidden from the walk scheduler and withdrawn
in the next cycle, and the walks of the core stop counting as live from that
cycle on, so the walk scheduler abandons them. An AtomicCompare handed to
the AXI master in the squash cycle itself lacks the non-speculative mark,
and the master withdraws it before AW and W go valid. We keep the port
squash off the walk request enables and the walk scheduler's abandon path,
which were long, and off the AXI master's hand-over.

The port squash has one more short job. The miss handler judges its waiter
slots against the registered squash, and that age compare lay on its
longest paths, from the waiters into the entry states and the refill
register. The core TLB therefore compares each slot's ROB index with the
port squash and registers one bit per slot, which equals what the
registered squash covers in the next cycle. A slot that the miss handler
fills in the same cycle is compared with the ROB index of the incoming miss
instead.

A core may present a squashed ROB index again in the cycle after the squash.
That request meets the registered copies two cycles later at the earliest,
when they have moved on, so the old squash never reaches it. The one place
where a request of the next cycle meets the registered squash is the push
into the fence queue. The queue finds its tail from the entries it keeps, so
a SINVAL form squashed in the cycle before a push leaves no hole.

The tree leaf registers the scope flit as well, because the scope compares
of every structure in the core sit behind it. The core applies and
acknowledges each scope one cycle after it arrives, as a leaf one switch
deeper would. The core leaves are not the slowest of the tree, so fence
answers keep their figures (interface specification, Bounds).

Refill lane
-----------

L2-hit answers own their fixed cycles. Because each core admits at most one
lookup per cycle and the slice latency is fixed, two of them never meet.
Fence acknowledgments and then walk answers take the cycles left free. When
answers are waiting the miss handler asks the core port to withhold ready,
which keeps new lookups from taking the future cycles. An accepted lookup is
never delayed.

Ready and the reserve
---------------------

The core port accepts a request only when the miss handler has an entry and
a waiter slot for it and for every request still in T+1 and T+2. One entry and
one waiter slot are kept for the request whose ROB index equals the retire
pointer, and ready depends on the presented ROB index so that this request
gets in. A core may withdraw a refused request and must present its oldest
instruction ahead of refused younger ones, otherwise younger work that waits
for the oldest instruction to retire could hold the port forever.

Shadow buffer and promotion
---------------------------

A shadow entry holds a translation, its epoch, two owners (one per L1, each a
ROB index with a retired flag, or empty), its source slice and where it came
from there: a set and way for the LRU touch, or a walk for a slice fill. The
source slice is the slice that the entry's first lookup went to, the one its
miss entry's 4 KiB page hashes to. An entry from a walk also keeps the walk's
walk-cache fills, up to three complete walk-cache entries, each with its own
valid bit. The miss handler inserts every translation it receives, owned by
the oldest live fetch waiter for the ITLB and the oldest live data waiter
for the DTLB. An L2 hit brings no fills.

A hit moves the owner of its L1 to the older of the two instructions, at the
T+1 match, so a squash in the same cycle already sees the older owner. A
squash clears every owner it covers, and an entry with no owner left is
dropped. Once an owner retires the entry is promotable and only a fence can
remove it. Promotion runs in retire order, one entry per cycle. It inserts
the translation only into an L1 whose owner retired, and sends the slice
fill or LRU touch when the first owner retires. A wrong-path hit therefore
cannot add an L1 to an entry's promotion.

An access hits an entry, and takes it over, only where its own lookup would
have found the same translation on the same path. The T+1 match therefore
requires that the slice of the access's own 4 KiB page is the entry's source
slice. The core computes this slice hash in the accept cycle (T), beside the
CAM inputs, and registers it into T+1, so the match gains only a two-bit
compare per entry. Two pages of a 2 MiB page that select the same slice read
the same 2 MiB set there, so each would have hit or missed exactly as the
other did. A page that selects another slice may find no copy of the
translation in its own slice and walk. Such an access misses the shadow
buffer and goes to its own slice or walks, and its result becomes a second
shadow entry of the same translation with another source slice. Two walks of
two pages of one superpage can make such a pair anyway, and the L1 insert of
the second replaces the first.

An access whose own L1 (the ITLB for a fetch, the DTLB otherwise) has a
usable match in T+1 never claims a shadow entry. The L1 gives its T+1 match
to the shadow buffer, which gates the claim with it, and in T+2 the L1 hit
wins as before. Without the gate, take a DTLB that holds a 2 MiB translation
which the ITLB lacks. A wrong-path fetch to the page misses the ITLB, finds
the translation in its slice and creates a shadow entry. An older load to
the page hits the DTLB, matches the entry too and becomes its DTLB owner.
Once the fetch is squashed and the load retires, the entry is inserted into
the DTLB again and touches its slice, where the load alone would have
changed nothing.

Every owner of an entry accesses a page of its source slice, so the slice
record always goes there, as the owner's own lookup would have found or
placed the translation. An entry from an L2 hit sends a touch of its set and
way, and an entry from a walk sends a fill. Take a younger load that walks
page P of a 2 MiB page, an older load to page R of the same 2 MiB page, and
a squash of the younger load. When R selects the slice of P, the older load
hits the entry and its promotion fills that slice, as its own walk would
have. When R selects another slice, the older load makes its own lookup and
the entry is dropped with the younger load. When both owners retire in one
cycle, the older one pushes the record, and the DTLB owner does when both
hold the same ROB index.

The claim is exact when nothing changes the source slice between the
younger access's lookup and the older one's claim. A fill from another core
or from an older promotion can evict the translation in that interval, or a
sweep of a widened fence can remove it. The older access alone would then
have missed and walked, but with the younger one it touches a way that no
longer holds the translation. We keep the claim, because refusing it would
make every older access that issues after a younger one to the same page
walk again. The known issues list carries the case.

Promotion runs as four streams, each in retire order: ITLB inserts, DTLB
inserts, slice records and walk-cache fills. An entry whose ITLB and DTLB
owners retire apart is inserted into each L1 when its own owner retires.
With a single stream the order of L1 inserts would depend on timing, and the
squash comparison could not match bit for bit. An L1 insert takes the first
overlapping slot, else the first invalid slot, else the round-robin pointer,
which advances only when its slot is used. An insert that a fence covers in
the same cycle is dropped.

The head of each L1 stream is copied into a stage register, and the L1
writes it in the next cycle. The head pick and the L1's slot choice would
not fit in one cycle together. The shadow entry stays valid through the
write cycle, so a lookup compared in that cycle still hits it, and from the
cycle after the write the L1 answers. For example, a head picked in cycle N
is written at the end of N+1, the shadow buffer answers a lookup compared in
N or N+1, and the L1 answers one compared in N+2. A fence that covers the
entry in N cleans it and keeps it out of the stage register. A fence in N+1
cleans the shadow entry, and the L1 drops the staged write by its own
same-cycle rule. The squash does not touch the stage register, because a
staged entry's owner has retired.

Each stream is kept in an age matrix. Slots pushed in one cycle are ordered
by the ROB index of the owner that pushed them, which is either a registered
owner that retires in that cycle or a retired owner of a new translation.
A retired owner cannot be squashed, so neither the pushes nor their order
depend on the squash of the cycle, which arrives late.

The walk-cache fills of an entry join their stream when the first owner
retires, in the same order as the slice record. The head entry sends its
valid fills lowest index first, one per cycle, into a register that holds the
record (``wc_fill_t``, the fill and the entry's epoch) until the walk
scheduler takes it. We keep the fills in a stream of their own rather than
behind the slice record because the slices and the walk scheduler apply
backpressure independently. In one shared stream a stalled walk-cache port
would delay slice records, and which record went out first would depend on
both ports. With separate streams every destination receives its records in
retire order whatever the timing. The entry is freed once its slice record
and its last fill have been taken by their registers, so an entry with three
fills behind a stalled port stays valid until the port moves again.

A squash that removes the last owner drops the entry with its fills before
any fill has gone out. A fence that cleans the entry drops the fills still in
it. A fence also drops every fill it covers by the rule the walk caches apply
to their own entries (``wc_scope_match``), since a fill is an entry that has
not reached its cache yet. For example, SFENCE.VMA with an ASID keeps a
global translation and its global fills, but drops its other fills. A record
already in the register keeps the epoch it was loaded with, so a walk
scheduler that has applied the fence drops it as stale.

When the buffer is full, a new translation replaces the entry with the
youngest speculative owner if that owner is younger than the new one, and is
otherwise not inserted, so wrong-path work never pushes out a correct-path
result.

L2 slices
---------

A slice holds 256 sets of four ways in four banks chosen by the low set
bits. Each bank is one 64 x 512-bit one-port RAM made of two
fakeram7_64x256 macros, so an entry has 128 bits. Valid bits and tree-PLRU
bits are flops.

A way holds the entry in the package's slice format (``slice_entry_t``),
which fills write through ``slice_pack`` and every reader takes back
through ``slice_unpack``. The format leaves out A, because every cached
translation has it set, and keeps the size of a guest entry's VS-stage leaf
in two bits whose fourth value stands for vsatp Bare. The translation entry
itself has 130 bits, so a way is never cast to it directly.

Each page size has its own set hash over the VPN bits above its page offset.
The pipeline admits at most one lookup per cycle (P1), fairly among the
cores, and reserves the three bank cycles it needs: the 4 KiB set at P2, the
2 MiB set at P3 and the 1 GiB set at P4. A lookup whose bank cycles are taken
is refused. P5 compares and picks, and P6 returns the entry with its set and
way and the slice's epoch. Lookups change no state.

The grant of P1 depends on the miss handler's presentation, which arrives
late in the cycle. The slice therefore registers every presented lookup
with its three set hashes, and P2 picks the admitted one with the
registered grant. For the same reason the reservation table's flops hold
only maintenance, and the reads of admitted lookups are added to it from the
P2 to P4 registers. The bank reservation table, the sweep windows and the
admission sit in ``gdt_slice_book``, the stages from P2 on in
``gdt_slice_probe``, and the banks with the valid and PLRU bits in
``gdt_l2_slice`` itself. The slice parts share their set and row helpers
through ``gdt_slice_functions.svh``.

A lookup carries no sharing bit. The slice takes ``SHARED_IDS`` from the
control register itself, registers it with every presented lookup and
carries it beside the admitted one to the compares of P3 to P5, so each
lookup uses the value of the cycle in which the miss handler presented it
and the slice admitted it. A unit does not pass a control bit through to
another unit that receives the control register too. In the unit-by-unit
layout such a bit is a wire from an input port straight to an output port,
with no cell on which the router can repair hold.

Promotion records arrive as fills or touches. A fill reads its set, checks for
a duplicate, picks the victim from the valid and PLRU bits and writes the
whole row back, because the macros have no write mask. Its bank cycles are
reserved in the same table as lookups and never take a cycle an admitted
lookup holds. A second fill to one set waits while the first is between its
read and its write. A touch changes only PLRU bits.

A fill that finds its own entry in the set takes that way as its victim,
writes the entry back in place and touches the way's PLRU bits, which is
exactly what a touch record for the way would do. This happens when another
promotion placed the same translation in the slice after the entry's own
lookup missed there. The fill touches in its write cycle, several cycles
after the intake took it, and tree-PLRU updates do not commute. A touch
record therefore waits in the intake while an earlier fill is queued or
between its read and its write, and a set's PLRU bits take fills and touches
in record order.

Walks
-----

After an L2 miss the miss handler sends a walk request to the scheduler,
which merges it with a walk in flight for the same key from any core, or
grants a free context by age (the request whose oldest live waiter is nearest
its core's retire pointer goes first). A request may wait for a context for a
long time, so the miss handler keeps its age current while it waits. The age
follows the retire pointer and takes on the age of any older waiter of the
same core whose walk is queued behind it. Otherwise the head's walk could sit
behind a younger request of its own core whose stale age loses to every other
core. A context is held from its first memory reference to its leaf result.

The requests and live vectors reach the scheduler late in the cycle, and
the ready goes back to the cores in the same cycle, so ``gdt_walk_alloc``
keeps that path short. The requests are compared in pairs by age, with ties
broken by a registered round-robin order, which gives a one-hot grant
without a priority search. A granted request that also matches a walk is
accepted by its merge, so a ready depends only on its own merge and on the
grant, never on the other cores' merges. The live vectors meet each
context's targets alone, and that result joins the key compare at its last
gate. The abandon and the allocation come last of all, so neither writes
the control of a context. In every cycle ``gdt_walk_contexts`` registers the
control that each context would take if it were abandoned and the start
control of a new walk, and a flag per context selects one of them in the
next cycle.

The walker is one pipelined step unit shared by all contexts. It checks each
PTE for validity, reserved bits, superpage alignment, a non-leaf at the last
level and the A and D bits, and yields the next address, the leaf, or a PTE
to update (see A/D update). The access checks (privilege, U, SUM, MXR, R, W,
X) are made per waiter by the miss handler on the leaf's permissions,
because one walk serves waiters of different access types and privileges. A
512 GiB leaf is split to the 1 GiB page that holds the address, and the
result is marked as such (see 512 GiB pages below).

Nested walks
~~~~~~~~~~~~

A guest walk (V = 1) interleaves the two stages. Each context holds a walk
state (``walk_state_t``): whether the next read is a G-stage PTE, whether the
G-stage is translating the final GPA or a VS-stage table address, the next
level of each stage, the GPA under translation, the host address of the next
read, and the VS-stage leaf's permissions while its GPA is translated. The
walker advances that state by one PTE per step, so a nested walk needs no
state machine of its own and the eight contexts interleave freely on the one
step unit and the one AXI read port.

Take an Sv48 guest over Sv48x4. The walk starts by translating the vsatp root
table address, a GPA, through the G-stage (four reads from the 16 KiB hgatp
root). The G-stage leaf gives the host address of the level-3 VS-stage PTE,
which is read next. Its PPN is the GPA of the level-2 table, so the G-stage
runs again, and so on down to the VS-stage leaf, whose PPN and the VA give
the final GPA. A last G-stage walk translates it. That is 4 x (4 + 1) + 4 = 24
reads. With hgatp Bare the VS-stage reads go straight to the GPA, and with
vsatp Bare the walk is the final G-stage walk alone.

The walk result combines both leaves into one entry. Its page is the smaller
of the two, its PPN is the host PPN of the walk's page cut to that size, its
permissions are the VS-stage ones with D cleared unless both stages have D
set, and ``gperm`` holds the G-stage R, W and X. The entry does not hold the
GPA, so a cached guest entry that the G-stage check would fail is not used at
all (``entry_usable``). The access walks, and the walk result carries the GPA
of its 4 KiB page, which the miss handler reports with the waiter's own page
offset. A VS-stage failure on a cached entry is answered at T+2 like any
other page fault, because the VS-stage check comes first and a page fault
carries no GPA.

Each context also records the GPA pages it has had translated, with the
level of the G-stage leaf that mapped each: up to four VS-stage table pages
and the final GPA. An HFENCE.GVMA by guest physical address restarts the
walks whose record it hits, and those whose G-stage read or lookup of the
page is under way, a read not yet issued included. The cached entries
themselves cannot be found by GPA, so the L1s, shadow buffers and slices
remove every guest entry of the VMID instead.

A walk request that the scheduler holds back is withdrawn by the miss
handler once its entry keeps no live waiter, counting a request that merges
in the same cycle, and the entry is freed in the same edge. So a walk for
squashed requests takes no context and sends no read, as long as the
scheduler has not yet taken it.

A walk whose requesters have all been squashed is abandoned. It leaves the
merge table in that cycle and sends a dropped result to every miss entry it
served, so a request that merged in at the last moment repeats its lookup
instead of waiting forever. Its context and AXI ID stay reserved until the
outstanding read returns, and that read is discarded.

A/D update
~~~~~~~~~~

With ``CTRL.AD_HARDWARE`` set, a walk that reaches a PTE needing A or D
does not fault. It ends with an update outcome instead, which carries the
kind of PTE (``ad_kind_e``) and the leaves found so far, and it gives its
context back. The miss handler judges every waiter of its targets with
``ad_verdict`` once, when the outcome arrives (``gdt_miss_result``), and each
keeps its verdict in its waiter slot (two bits). A waiter the leaf refuses
takes its fault at once, answered from that verdict, and the others stay
unanswered while the entry parks. A parked entry holds no context and takes
no merges, so younger stores waiting for their turn cannot block the walk of
the oldest instruction (design review, DR-04).

Once a parked waiter reaches its core's retire pointer, the entry asks for a
commit walk with that waiter's access, privilege, SUM and MXR. A commit walk
belongs to that one waiter. It never merges with another walk in either
direction, its entry takes no new waiters, and the entry shows the walk live
only while that waiter is. A commit request that the scheduler has not yet
taken is withdrawn when its waiter is squashed, a commit walk already taken
is abandoned, and an AtomicCompare handed over in the squash cycle is
withdrawn by the AXI master, so no AtomicCompare is sent after the cycle in
which its access is squashed. An AtomicCompare already sent completes, and
its write stands.

A commit walk starts from the root, and at the first PTE that needs an
update the walker judges the one requester itself. If the update is needed,
the context hands one AtomicCompare to the AXI master (the PTE as read
against the PTE with the bits set). When the answer shows
that the compare matched, the context reads the PTE again and the walk goes
on from there, to the next update or to the translation. When it did not
match, another agent changed the PTE, and the walk starts again from the
root. An error response ends the walk with an access fault.

The AXI master takes one AtomicCompare at a time and shares the eight IDs
with the reads. Reads take the lowest free ID and the AtomicCompare the
highest. When only one is free, a read gets it unless an AtomicCompare was
refused in the cycle before, so neither side can starve the other.

An AtomicCompare comes with the same non-speculative mark as a read, taken
from its commit walk's one requester, which is at the head of its ROB. The
mark is off only in a cycle whose port squash, or the registered squash of
the cycle before, takes that head. An AtomicCompare handed over without it
sets neither AW nor W valid. It keeps its ID for one cycle and is answered
without error, and by then its context is abandoned, so the answer is
discarded. The mark reaches only the AW and W valid flags and the two flags
that record the R and B of the AtomicCompare, as the read's mark reaches
only ARCACHE and ARUSER.

A nested walk therefore makes its updates in walk order without any extra
sequencing. The one extra step is the write of a VS-stage leaf. Its PTE sits
in a guest page, and a write there is a store at the G-stage, so before the
update the walker translates the PTE's GPA again with ``g_write`` set. That
G-stage walk skips the GPA cache, needs W at its leaf, and updates A and D
of that leaf first when they are clear. It then sets ``write_ok`` and reads
the VS-stage leaf again, and only then is the leaf updated.

We park only the waiters, not the PTE address and old value, and walk again
at the retire pointer, for two reasons. A parked PTE address can be stale by
then, because a fence may have followed a change of a non-leaf PTE and the
page that held the leaf may since have been reused, so an AtomicCompare that
happened to match would write into it. The walk at the retire pointer reads
every PTE after the waiter is the oldest instruction, so the fence rules hold
as for any walk. It also saves 120 bits in each of the 32 miss entries. The
cost is one more walk per update, made only on the first touch of a clean
page.

Walk caches
-----------

Three fully associative caches in flops keep the upper levels of recent
walks, so that a miss near a recently walked page skips most of its reads.
All three are instances of ``gdt_walk_cache`` inside the scheduler.

A promoted fill spends one cycle in a register before it reaches the caches,
and it is checked against the scope applied in each of the two cycles. When
the oldest presenting walk request merges into a walk in flight, allocation
waits one cycle, so age order holds over every presenting request.

.. list-table::
   :header-rows: 1

   * - instance
     - entries
     - holds
     - looked up by
   * - ``u_wc_vs``
     - 32
     - VS-stage and single-stage non-leaf PTEs
     - VPN prefix, at the start of a walk
   * - ``u_wc_g``
     - 32
     - G-stage non-leaf PTEs
     - GPA prefix, at the start of every G-stage translation
   * - ``u_wc_gpa``
     - 64
     - host page of a guest page-table page
     - whole 4 KiB GPA page, with ``u_wc_g``

A non-leaf entry (``wc_entry_t``) holds the level of the PTE, the page bits
that index that level and above, and the PPN of the table it points to. For a
nested walk that PPN is a guest physical page. A GPA entry holds a 4 KiB
guest page-table page, its host PPN, the R, W and X bits of the G-stage leaf
and that leaf's level.

Lookup
~~~~~~

A walk starts with a lookup of the VS cache. Every level is compared at
once and the deepest match wins, so a hit at level L resumes the walk at
level L - 1 with the entry's PPN as the table. Take an Sv48 4 KiB miss whose
level-1 PTE is cached: the walk makes one read instead of four. When a
nested walk needs a G-stage translation (the vsatp root, any other VS-stage
table address, or the final GPA), the GPA and G caches are looked up
together. A GPA hit gives the host address of the table at once. Otherwise
a G hit at level L resumes the G-stage walk at level L - 1. The final GPA is
looked up in the G cache only, because GPA entries hold table pages.

A hit needs the tags below. The core number is ignored when IDs are
cluster-wide, and a VS entry above the walk's top level (level 3 for an
Sv39 walk) is never used. The tags hold no satp or hgatp MODE or root, so
software that changes either under one ASID or VMID must fence it, as the
privileged specification requires anyway.

.. list-table::
   :header-rows: 1

   * - kind
     - tags that must match
   * - VS, single-stage
     - prefix at the entry's level, ASID unless the path is global, core
   * - VS, guest
     - prefix, ASID unless global, VMID, core
   * - G
     - GPA prefix at the entry's level, VMID, core
   * - GPA
     - whole GPA page, VMID, core, and R (or X with mstatus.MXR) in the
       entry's G-stage permissions, checked with the walk's own MXR

A G bit on any non-leaf PTE of the path makes the entry global, as it makes
every leaf below it global.

The VS cache has one lookup port and the GPA and G caches share a second.
Each port picks one lookup per cycle, round-robin among the contexts that
wait for it, and a context makes one lookup at a time, the VS cache first.
A lookup takes three cycles. The pick registers the context's probe, the
cache compares it with every entry in the next cycle and registers the
matches, and in the third cycle the deepest match is selected and applied to
the walk state. A context whose lookups all missed keeps its read address
and may take the AXI read port in that third cycle, so a miss costs two
cycles and a hit saves at least one memory read. A nested walk whose VS
lookup hits goes on to look up the new table's guest physical page.

A port makes no pick for a cache that a fill reaches in the next cycle. A
pick made in a cycle that applies a scope is dropped, because the scope may
restart the walk, and so is a compare that meets a scope. The context then
asks again. A scope therefore never meets a lookup between its pick and its
answer, and the answer applies to the walk state the probe was taken from.

Fills
~~~~~

A walk collects the entries it read from memory, never the ones it found in
a cache, and its result carries up to three of them in
``walk_rsp_t.fills``:

- a single-stage walk (or a guest walk under hgatp Bare) keeps its non-leaf
  PTEs by level, levels 1 to 3 in slots 0 to 2;
- a nested walk keeps its deepest VS-stage non-leaf PTE, the GPA entry of
  the last VS-stage table page it translated through the G-stage, and the
  deepest G-stage non-leaf PTE of the final GPA.

A result that faults or is dropped carries no fills. The shadow buffer keeps
the records with the translation and promotes them when the first owner
retires, through one fill port per core on the scheduler (``wc_fill_valid_i``,
``wc_fill_ready_o``, ``wc_fill_i``). Each record carries the epoch of its
shadow entry, and the shadow buffer must check every record it holds
against each scope it applies, as it does its entries. The scheduler takes
one fill per cycle, round-robin among the cores, and sends it to the cache
of its kind.

A fill is dropped when its epoch is older than the one the walker leaf takes
on in that cycle, or when the scope applied in that cycle covers it.
Otherwise it replaces every entry it overlaps (same kind, level and page,
same VMID, and the same ASID unless one of them is global), and takes the
first of those slots. Without an overlap it takes the first invalid slot,
and in a full cache the slot of the round-robin pointer, which moves only
when its slot is used. The core number takes no part in the overlap, so a
change of the shared-IDs control can never leave two entries that answer one
lookup. A cache refuses lookups in any cycle in which a fill or a scope
reaches it, so the select cycle reads exactly the entries that were
compared, and maintenance is never delayed by lookups.

The scope of the landing cycle arrives late from the tree, so it decides
only the valid bits, and the entry data is written without it. A fill that
this scope covers therefore still takes its place. Every entry it overlaps
is removed, and in a full cache without an overlap the pointer's entry is
removed while the pointer stays, so the next fill takes that slot.

Fences
~~~~~~

The scheduler applies each scope to the three caches in place, in the cycle
it applies the scope to its contexts. An entry is removed as follows.

.. list-table::
   :header-rows: 1

   * - scope
     - VS cache, single-stage entries
     - VS cache, guest entries
     - G and GPA caches
   * - ``ScopeAll``, virt = 0
     - all
     - all
     - all
   * - ``ScopeAll``, virt = 1
     - none
     - all
     - all
   * - ``ScopeAsid``
     - virt = 0: non-global entries of the ASID
     - virt = 1: non-global entries of the ASID and VMID
     - none
   * - ``ScopeAddr``
     - virt = 0: entries whose prefix covers the address
     - virt = 1: the same, in the VMID
     - none
   * - ``ScopeAddrAsid``
     - virt = 0: covering non-global entries of the ASID
     - virt = 1: the same, in the VMID
     - none
   * - ``ScopeVmid``
     - none
     - entries of the VMID
     - entries of the VMID
   * - ``ScopeVmidAddr``
     - none
     - covering entries of the VMID
     - none
   * - ``ScopeGpa``
     - none
     - entries of the VMID
     - entries of the VMID whose range covers the GPA page

The range of a G entry is its prefix, and the range of a GPA entry is the
page of the G-stage leaf that mapped it. ``ScopeGpa`` removes every guest VS
entry of its VMID because such an entry was read through a G-stage
translation that the cache does not record, which the privileged
specification allows as extra invalidation.

Walks in flight follow the rules of the section on nested walks, with two
additions. A GPA hit adds its page and leaf level to the context's record,
and a guest walk that took a VS entry restarts on a ``ScopeGpa`` of its
VMID. A walk that took an entry by VA needs nothing more, because a VA scope
that covers the entry also covers the walk at the level it started from.
Entries a context has read but not yet sent are checked against every scope
too, and the covered ones are left out of its result.

Shootdown and epochs
--------------------

A core sends its fence to the engine once the fence is at the retire pointer.
The engine launches fences in groups with one group in the tree at a time.
A group takes every pending fence (the local ones only while the broadcast
table has room, see Fabric port) and goes down the tree as one broadcast
flit per scope, the last one marked. SFENCE.W.INVAL and SFENCE.INVAL.IR send
no scope and wait in their slot for the core's broadcasts instead. Each leaf applies the scopes in order and
sends one acknowledgment for the group, and the engine answers every fence of
the group once all ten leaves have acknowledged.

Every scope flit carries its own epoch, and a leaf adopts that epoch in the
cycle it applies the scope. What a leaf holds across cycles is checked
against the scope in place, and what survives moves to the new epoch.
Anything in transit between leaves (a slice answer, a walk result, a
promotion record) carries the epoch of its data, and the receiver drops it
when that epoch is older than its own. The miss handler refines this for
slice answers and walk results, which it judges by the scopes that cover
their key (see Answers in transit to the miss handler below). Dropping them
on any scope would let a steady stream of unrelated fences send one lookup
back without limit.

One epoch for a whole group would not work, because leaves sit at different
depths and apply the scopes of a group in different cycles. Take a group
with scopes A, B and C, a core that applies them in cycles 10 to 12 and the
walker in 11 to 13. If the epoch changed with the first flit, the walker
would label a result for page C with the new epoch from cycle 12, before it
had applied C, and the core would accept it in cycle 13. If it changed with
the last flit, an old result for page A sent in cycle 10 would reach the
core after A but before the core's epoch changed. With one epoch per flit, a
receiver has applied exactly the scopes its epoch says.

Three details hold at every leaf, and the Murphi model of this path
(``make model``) checks them:

- An item that arrives in the cycle a leaf applies a scope is judged against
  the epoch the leaf takes on in that cycle, and an item that leaves in that
  cycle carries the old epoch. Otherwise an arrival slips past both the epoch
  check and that cycle's scope check.
- An item that a scope covers is dropped, or marked so that it never moves to
  a later epoch. A walk that has finished but not yet sent its result keeps a
  sticky mark, because a later scope that misses it would otherwise relabel
  pre-fence data with the new epoch.
- A slice fill between its read and its write counts as held, so it is
  checked against the filter slots and against the slice epoch at its write.
  The epoch check matters because an address probe frees its filter slot
  about seven cycles after the scope arrives, before a fill that was queued
  ahead of the fence may write.

Epochs are eight bits and compared modulo 256, so nothing may be in transit
across more than 127 scopes. Queues between leaves are a few entries deep and
a group holds at most one scope per core and one remote request, so this
holds with a wide margin.

Slice filters and sweeps
~~~~~~~~~~~~~~~~~~~~~~~~

Slices acknowledge a scope once it is in one of their two filter slots, and
answer as a miss any lookup that matches a filled slot. A host address scope
then probes the three sets of the address, and every other scope starts a
sweep of all sets, four per cycle, which one pass shares between both slots.
When both slots are busy, a new scope widens the younger slot and restarts
its coverage, so a slice never refuses tree traffic. A sweep yields every
bank for four cycles after every sixteen so lookups keep a bounded latency.

Guest address scopes (``ScopeAddr`` and ``ScopeAddrAsid`` with virt set, and
``ScopeVmidAddr``) sweep because a guest entry is smaller than its VS-stage
leaf whenever the G-stage leaf is smaller, and it sits in the set of its own
page. Take a guest 2 MiB VS-stage leaf at GVA 0x4000_0000 over 4 KiB G-stage
pages. A load at 0x4001_0000 leaves a 4 KiB entry in the 4 KiB set of
0x4001_0000, which a probe for a fence at 0x4000_0000 never reads. The sweep
and the filter compare every entry with ``scope_match``, which takes a guest
entry at the size of its VS-stage leaf, so the fence removes every piece of
the leaf and the filter answers their lookups as misses from the cycle the
scope is in its slot.

Answers in transit to the miss handler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take a lookup that a slice admits in cycle A. The slice reads and filters
the entry by P5 (cycle A+4), labels the answer with the epoch it holds in
that cycle, and the answer reaches the miss handler in A+5. A scope can make
the answer wrong only if the core applied it by A+5 while the slice had not
applied it by A+3. The miss handler drops the answer in three cases:

#. A scope that covers the entry's key was applied at the core in a cycle
   from A+1 to A+4. The entry's covered bit records this. Such a scope
   sets it, and the admission of the entry's lookup clears it, whatever
   scope comes in that cycle.
#. A scope applied at the core in A+5 covers the key.
#. The answer's epoch is older than the epoch the core took on in cycle A.
   A four-stage delay line of the core epoch supplies that value, and the
   slice's fixed latency lines it up with the answer. This catches a scope
   that the core applied up to the admission cycle and the slice had not
   applied by its read, whether it covers the key or not.

The admission cycle belongs to the third case because a lookup that takes
a free entry is admitted in the cycle its key is written, when the entry's
own key match still reads the old key.

A scope covers the key when it matches the entry's 4 KiB VPN taken over its
whole 512 GiB region (VA bits 63:39, VPN bits 35:27), with the entry's
context and G clear. This is exactly the rule by which a scope touches a
request in the interface specification. Every entry a slice can return for
the key, and every result a walk can bring, lies inside that region and has
that context, so a scope that misses the probe misses the answer. The probe
replaces the match of the held translation, which it contains, and it is
needed at this width for the 512 GiB pages below. The match is made once
per entry for the scope of the cycle, and it serves the held results, the
covered bits, the receipt check and the walk results.

For example, a lookup of ASID 3 is admitted in cycle 100 and its answer
arrives in 105. A remote SFENCE.VMA for ASID 4 reaches the core in 103, so
the covered bit stays clear and the answer is kept. Had the fence named
ASID 3, the bit would have been set in 103 and the lookup presented again
in 106, three presentation cycles late. A scope that the core applied in
cycle 100 or before is no concern, because the slice applied it no later
than the core and read the entry after it.

The third case never fires in this tree. A slice applies each scope no
later than the cores do. On the way down no switch output is ever wanted by
two inputs, because acknowledgments only go up and frames only travel
between the engine and the fabric leaf, so a scope reaches every leaf after
exactly its depth. Slices 0 and 1 sit at the cores' depth and slices 2
and 3 one switch higher. The guard stays so that a change of the tree can
never let a stale answer through. It would then cost only progress, and the
assertion of the cluster bench that no slice's epoch is ever behind a
core's reports it.

A kept answer has been checked against every scope the core applied up to
its arrival, so its shadow insert carries the core's epoch of that cycle
instead of the slice's. An L2 hit brings no walk-cache fills, so its entry
is the only thing to check. When a scope arrives in A+5 itself, the insert
is still older than the epoch the shadow buffer adopts and is dropped there,
and the request is answered at T+8 all the same.

Walk results follow the same rule. The scheduler restarts every walk a
scope covers and marks a finished result that one covers, so the marked
result keeps its old epoch. A result is registered as it leaves the
contexts, carrying the walker's epoch of that cycle, and reaches the miss
handlers in the next cycle. The walker sits at depth 3 and the cores at
depth 4, so the walker applies every scope exactly one cycle before the
cores. In the arrival cycle the core's registered epoch is therefore the
one it held at the end of the departure cycle, and an unmarked result
carries at least that epoch. The miss handler drops a result in three
cases:

#. Its walk was abandoned (``dropped``).
#. Its epoch is older than the core's registered epoch. This is a marked
   result, or one that a lagging walker sent.
#. A scope applied at the core in the arrival cycle covers the key. This is
   the one scope an unmarked result can have missed, because the walker
   applied it in the departure cycle.

This is the treatment of slice answers with a transit of one cycle, so the
covered bit reduces to the check in the arrival cycle. No other scope of
that cycle drops a result. A result kept past such a scope keeps the
walker's epoch, so its shadow insert is older than the shadow buffer's new
epoch and is dropped there. Its walk-cache fills, which that scope may
cover, never reach a cache, and the request is still answered from the miss
entry. The cluster bench asserts that no core's epoch is ever ahead of the
walker's epoch of the cycle before, because a walker that lagged would turn
the second case into a drop for any scope. In the formal configuration the
walker and the cores sit at the same depth, so there a result that leaves
in the cycle of any scope is dropped. That costs progress only.

With these rules a scope that does not cover the key never sends an entry
back to its lookup, whether the entry holds a lookup in flight, a walk
result on its way or a held result. A covering scope is applied at the core
in one cycle, so it sends a given entry back at most once. That gives the
bound of the interface specification (Fences, L2 answers under fences).
Dropping an answer on any scope between admission and arrival would let
remote fences timed against the slice pipeline send one lookup back again
and again, past the 668-cycle worst case of the sweep bound.

The rules sit in these units:

.. list-table::
   :header-rows: 1

   * - unit
     - rule
   * - ``gdt_miss_entries``
     - the covered bit, set only by a scope that covers the key, and the key
       match of each entry as an output
   * - ``gdt_miss_lookup``
     - the three drop cases of slice answers, with the delay line of the
       core epoch
   * - ``gdt_miss_result``
     - the three drop cases of walk results, and no shadow insert for a
       512 GiB result
   * - ``gdt_miss_handler``
     - the core's epoch on the shadow insert of an L2 hit
   * - ``gdt_walker``, ``gdt_walk_results``
     - the ``huge_leaf`` bit of a 512 GiB leaf, carried in ``walk_end_t`` and
       ``walk_rsp_t``

In short, a slice answer or walk result is judged against the scopes that
the core applied and the sender had not, and only those that cover its key
drop it. A kept answer may move to the core's epoch, and a kept walk result
may not, because its fills were not checked. The Murphi models check both
paths with these rules, with a slice or walker that lags the cores, and
show that in the tree order a scope that does not cover the key never sends
a lookup or a walk result back.

512 GiB pages
~~~~~~~~~~~~~

A 512 GiB leaf (an Sv48 leaf at level 3, a guest walk whose VS-stage leaf
is at level 3, or a guest walk under vsatp Bare whose G-stage leaf is at
level 3) is never cached. A guest entry under a level-3 VS-stage leaf would
have to keep that size for fences, which the entry's size field cannot
hold, so it is answered like the others. The arrays hold pages of at most
1 GiB and match fences at that size, so a 1 GiB part of such a page held in
any array would survive an address fence at another part of the same page.
For example, under ASID 3 a level-3 leaf maps VA 0 to
512 GiB and core 0 holds the part at 0x4000_0000. SFENCE.VMA with
rs1 = 0x8000_0000 and rs2 = 3 orders that leaf for every address of the
page, but it would miss the entry.

The walker sets ``huge_leaf`` in the result of such a leaf, and the miss
handler answers the waiters of its targets from the entry without a shadow
insert, so no L1, slice or walk cache receives anything from that walk. A later
request to the page walks again. While the entry holds the result, the
512 GiB probe above sends it back to its lookup on any address scope in the
page. The walker already judges a walk at the level of its next read, or of
its leaf once it has finished, so a scope anywhere in the 512 GiB page
restarts a walk that may still read a level-3 leaf and marks a finished
one. A G-stage leaf at level 3 is kept in the GPA record at that level, and
HFENCE.GVMA removes every guest entry of its VMID whatever the address, so
the G-stage side needs nothing more.

Invalidation tree
-----------------

The tree is built by the pairing method of Jeang, Jou and Huang, "A Binary
Tree Based Methodology for Designing an ASNOC", section 3.3, from the
expected invalidation traffic. The invalidation tree document gives the
figures, the pairing steps and the tree. Each switch output arbitrates
between its two inputs by their traffic ratios, with a counter that bounds
how long the weaker input waits (section 3.5 of the same paper). The
register block can override the counter loads, clamped to the range the
bounds were shown for.

Fabric port
-----------

The fabric port carries fences between clusters in the message format of
the interface specification (Fabric port). While broadcast is enabled, each
local fence also takes an entry of the eight-entry broadcast table, and its
entry number is the tag of the requests sent to the present clusters. The
core's fence is answered once this cluster has applied it, and the remote
acknowledgments are only counted in the table, so two clusters broadcasting
at once never wait on each other (design review, DR-10). The engine learns
from the port whether four entries are free, one per core that can join a
group, and whether a core still has broadcasts waiting, which holds its
SFENCE.W.INVAL and SFENCE.INVAL.IR.

The port registers every received flit at the pins and decodes it one cycle
later, so a malformed flit sets its error bit, and a ``CLUSTER_MASK`` write
takes effect at the port, one cycle later than at the register. The port is
split into ``gdt_fabric_port_rx`` (decode, partial requests and the checks
for malformed flits), ``gdt_fabric_port_tx`` (the pick of the next flit and
its framing) and ``gdt_fabric_port_table`` (the broadcast table, with one
state per entry and cluster: done, due or sent).

A remote request is queued in the port (four places) and reaches the engine
as a frame up the tree, one at a time, because the port holds a single
credit. The engine gives it a slot of its own beside the cores' slots, so it
joins the next group whatever the local fences are waiting for, and answers
it with a frame down to the fabric leaf, which returns the credit. The
acknowledgment leaves the port only then, after every leaf has applied the
scope. An owed acknowledgment is kept as a flag per cluster and tag, not as
a queued flit, so applying a remote request never waits for the transmit
side.

The reset notices follow the interface specification (Fabric port, Reset
notices). A notice from a peer moves each of our table entries that was sent
to it back to due, clears the flags of the acknowledgments we owe it,
including those of its requests still in the queue, and drops its partial
request. A peer leaves the present set when its mask bit is cleared, which
marks every entry done for it. The rule that a cluster must not be reset
again while its handshake is open comes from the Murphi model of this
protocol (``make model``), and the cluster cannot check it itself.

Verification hooks
------------------

The squash comparison of the top-level testbench reads the arrays below
through hierarchical references, so no debug port is needed. These names are
fixed, and a change to one of them must be made in the testbench too.

.. list-table::
   :header-rows: 1

   * - instance
     - state read
   * - ``g_core[c].u_core_tlb``
     - ``epoch_q``
   * - ``g_core[c].u_core_tlb.u_itlb``, ``.u_dtlb``
     - ``valid_q``, ``entry_q``, ``rr_ptr_q``
   * - ``g_core[c].u_core_tlb.u_shadow``
     - ``valid_q``, ``entry_q``, ``itlb_owner_q``, ``dtlb_owner_q``,
       ``fill_valid_q`` (entry, fill), ``fill_entry_q`` (entry, fill)
   * - ``g_slice[s].u_slice``
     - ``valid_q`` (set, way), ``plru_q`` (set), ``epoch``, and the bank RAMs
       ``g_bank[b].u_ram.mem_q``; way w of set s is bits w * 128 and up of
       row s / 4 in bank s % 4, a ``slice_entry_t`` read with
       ``slice_unpack``
   * - ``u_walk.u_walk_scheduler``
     - ``ctx_valid_q``
   * - ``u_walk.u_walk_scheduler.u_wc_vs``, ``.u_wc_g``, ``.u_wc_gpa``
     - ``valid_q``, ``entry_q``, ``repl_q``

PLRU bit 0 picks the half (0 means ways 0 and 1), bits 1 and 2 pick the way
within each half, and a touch points the bits away from the touched way.

Known issues
------------

The known issues list gives every open point, with its reason.
