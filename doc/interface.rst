Interface specification
=======================

Gooding-TLB is seen from outside through four core ports, one AXI5 master,
one fabric port and one APB4 port, all on the cluster clock. This document
states what those ports do, well enough to verify the cluster without
reading its RTL. Where two requests meet on one address or resource, it gives
the outcome, or says that the order is free and which outcomes are legal.
The table under Where requests meet lists every such case.

Ports
-----

Types are those of ``gdt_pkg``. The top is ``gdt_cluster`` with parameters
``Cfg`` (``ReleaseCfg``), ``req_t`` (``core_req_t``) and ``rsp_t``
(``core_rsp_t``). Core ports are packed arrays indexed by core number.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk_i``
     - in
     - logic
     - cluster clock, 533 MHz
   * - ``rst_ni``
     - in
     - logic
     - active-low reset, asserted asynchronously
   * - ``cluster_id_i``
     - in
     - 4 bits
     - cluster number strap, static
   * - ``core_req_valid_i`` / ``core_req_ready_o`` / ``core_req_i``
     - in / out / in
     - ``core_req_t``
     - lookup and fence requests
   * - ``core_hit_valid_o`` / ``core_hit_o``
     - out
     - ``core_rsp_t``
     - hit lane: answers exactly two cycles after acceptance
   * - ``core_refill_valid_o`` / ``core_refill_o``
     - out
     - ``core_rsp_t``
     - refill lane: every other answer and fence acknowledgments
   * - ``core_retire_ptr_i``
     - in
     - ``rob_idx_t``
     - ROB index of the oldest instruction not yet retired, every cycle
   * - ``core_squash_valid_i`` / ``core_squash_idx_i``
     - in
     - ``rob_idx_t``
     - squash every instruction younger than the index
   * - ``core_csr_i``
     - in
     - ``csr_t``
     - satp, vsatp, hgatp, and SUM and MXR of mstatus and vsstatus. It is
       read when a request is accepted and again when its miss asks for a
       walk, so the core changes it only while none of its requests is in
       flight
   * - ``axi_aw_*``, ``axi_w_*``, ``axi_b_*``
     - 
     - ``axi_aw_t``, ``axi_w_t``, ``axi_b_t``
     - AtomicCompare of a PTE for hardware A/D update
   * - ``axi_ar_*``, ``axi_r_*``
     - 
     - ``axi_ar_t``, ``axi_r_t``
     - page-table reads
   * - ``fabric_tx_*``, ``fabric_rx_*``
     - 
     - 64 bits
     - inter-cluster invalidations and acknowledgments (see Fabric port)
   * - ``apb_*``
     - 
     - APB4, 12-bit address, 32-bit data
     - registers (see Registers)

Core requests
-------------

A request is transferred when ``core_req_valid_i`` and ``core_req_ready_o``
are both high at a rising edge. That cycle is called T below.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``va``
     - virtual address, or rs1 for a fence
   * - ``access``
     - ``access_e``: fetch, load, store, AMO, the hypervisor loads and stores,
       or a fence kind
   * - ``priv``, ``virt``
     - effective privilege (0 U, 1 S, 3 M, as the privileged specification
       encodes it) and V for this access (MPRV already applied by the core)
   * - ``rob``
     - ROB index: seven slot bits and a lap bit
   * - ``spec``
     - the instruction is still speculative (not yet known to commit)
   * - ``operand``
     - rs2 of a fence (ASID or VMID), low 16 bits
   * - ``rs1_zero``, ``rs2_zero``
     - rs1 or rs2 of a fence is x0

``core_req_ready_o`` may depend on the presented request's ROB index. A core
may withdraw or replace a request that has not been accepted in any cycle,
and it must present the request whose ROB index equals its retire pointer
ahead of refused younger requests. Requests not at the retire pointer can
take at most seven of the core's eight miss entries and 15 of its 16 waiter
slots, and the eighth entry and the last slot are kept for the request at
the pointer. With that reserve, a lookup at the retire pointer is accepted
no later than 19 + s cycles after it is first presented, whatever younger
work holds, unless a fence of its core other than a SINVAL form is pending.
The wait is the refill lane's hold of ready (see below), which ends once at
most 15 other answers, four fence acknowledgments and s scopes have taken
the lane, where s counts the scopes the core applies in that time.

A request that a squash of the same cycle covers is not accepted, even when
ready is high, and gets no answer. A request presented with ``spec`` clear
can still be squashed by any squash that covers it, and is then handled as
any squashed request.

Ready is low while reset is asserted and for two cycles after ``rst_ni``
rises (the reset synchronizer), while this core has a fence pending other
than a SINVAL form (from its acceptance until its acknowledgment, or until
the cluster has applied it when it was squashed after it started), for a
fence while the core's fence queue is full, and in every cycle that follows
one which left an answer waiting for the refill lane.

Answers
-------

Every accepted request gets exactly one answer, unless it is squashed first.
No request gets an answer in the cycle in which a squash that covers it is
presented, or in any later cycle. An answer carries the request's ROB index.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``rob``
     - ROB index of the request answered
   * - ``fence_ack``
     - this answer acknowledges a fence
   * - ``cause``
     - ``CauseNone`` for a translation, else the RISC-V exception code
   * - ``pa``
     - physical address (56 bits) when ``cause`` is ``CauseNone``
   * - ``gpa``
     - guest physical address (64 bits) of a guest-page fault, else zero
   * - ``implicit``
     - the guest-page fault was taken on the G-stage read of a VS-stage
       page-table page, so the core writes the pseudoinstruction to htinst

The hit lane carries, exactly at T+2, the answer for a request that hit an
L1 TLB or the shadow buffer, and every answer decided without a lookup: M-mode
and Bare translations and faults found at the port. Every other answer comes
later on the refill lane. A core learns that a request missed because nothing
came on the hit lane at T+2. Both lanes can be valid in the same cycle, for
different requests.

An L2 hit is answered on the refill lane at T+8+2k, where k counts the
presentation cycles the request lost: a slice refused it because of a bank
conflict, the slice was busy with another core, or an older retry of the
same core took the cycle. An older retry also takes the cycle when a squash
in the cycle before removed all of its requests, and a lookup also gives up
its cycle while an older lookup of its core still waits to present in the
other cycle parity. In both cases no lookup of the core is presented in that
cycle. A lookup is also presented again when a
scope that touches its page (see Fences) overtakes its slice answer, and
that counts as three conflicts. With no conflict, k is zero. How large k can
grow, with sweeps and fences included, is bounded under Fences (L2 answers
under fences). A request whose page is being looked up in L2 by an earlier
request of the same core makes its own lookup, so it too answers at its own
T+8+2k.

A request that misses the slice waits for a walk (or joins a walk already in
flight for the same 4 KiB page, context and need for D) and is answered on
the refill lane when the walk returns, in a cycle that carries no L2-hit
answer. A walk answer has no fixed latency, because it depends on the memory
behind AXI and on the other walks. Waiters of one walk are answered one per
cycle, in an order that is free.

Once the walk has returned, the wait for the refill lane is bounded. Say the
R beat of the walk's last read arrives in cycle B. The walk result reaches
the core between B + 4 and B + 11, because it waits behind at most seven
other walk results, and its answer comes at B + 6 at the earliest. Ready is
low from two cycles after the result reaches the core until no walk answer
of the core waits, so requests accepted later cannot overtake the answer.
In each cycle the refill lane carries an L2-hit answer first, then a fence
acknowledgment, then a waiting walk answer, and it carries no walk answer
in a cycle in which the core applies a scope. Every cycle that the answer
loses goes to one of the other 15 waiter slots, to one of at most four
fence acknowledgments (the depth of the fence queue, SINVAL forms included)
or to a scope. The answer is therefore sent by B + 32 + s, where s counts
the scopes the core applies from B on. For example, a walk that returns
while three other waiters hold results, one L2 hit is due and four SINVAL
forms are queued is answered no later than B + 21 when no scope arrives.

Translation
-----------

A request translates under the privilege and V that the core presents (the
effective ones, after MPRV and, for HLV, HLVX and HSV, after hstatus.SPVP).
With V = 0 the cluster follows satp, and with V = 1 it follows vsatp for the
VS-stage and hgatp for the G-stage. The supported modes are Bare, Sv39 and
Sv48 for satp and vsatp, and Bare and Sv48x4 for hgatp. The outcome at the
port is:

.. list-table::
   :header-rows: 1

   * - case
     - answer
   * - privilege M, or V = 0 and satp MODE Bare
     - hit lane at T+2, ``pa`` = ``va[55:0]``, or an access fault if
       ``va[63:56]`` is not zero
   * - V = 1, vsatp and hgatp both Bare
     - the same
   * - an unsupported MODE in satp (V = 0), or in vsatp or hgatp (V = 1)
     - page fault of the access type at T+2
   * - Sv39 and ``va[63:38]`` not all equal, Sv48 and ``va[63:47]`` not all
       equal
     - page fault of the access type at T+2
   * - V = 1, vsatp Bare, hgatp Sv48x4 and ``va[63:50]`` not zero
     - guest-page fault at T+2, ``gpa`` = ``va``
   * - anything else
     - the translation or fault of the walk below

A core never writes an unsupported MODE, because the CSR logic ignores such a
write, so the fault only makes the outcome defined.

The walk follows the privileged specification. A PTE of level i is read at
``ppn * 4096 + vpn[i] * 8`` with a single 8-byte AXI read. Sv48 starts at
level 3 and Sv39 at level 2. The Sv48x4 root is a 16 KiB table at
``hgatp.PPN * 4096`` (the two low PPN bits are taken as zero), indexed by
GPA bits 49:39, and the levels below it are those of Sv48.

A single-stage walk faults with a page fault when a PTE has V clear, W set
with R clear, or any of bits 63 to 54 set (no Svnapot or Svpbmt), when a
non-leaf PTE has D, A or U set, when level 0 holds a non-leaf, or when a leaf
is a misaligned superpage. A leaf with A clear, or D clear for a store, AMO
or HSV, is a page fault while ``CTRL.AD_HARDWARE`` is clear and is updated
while it is set (see A/D update below). A 512 GiB leaf is legal. Its
translation is never held in a TLB or the shadow buffer, so every request to
a 512 GiB page waits for a walk and is answered as a walk answer. This holds
for a guest page whose VS-stage leaf is at level 3, whatever its G-stage
leaf, and for a guest page under vsatp Bare whose G-stage leaf is at
level 3.

A nested walk (V = 1) runs the VS-stage in guest physical space. Every
VS-stage table address (the vsatp root and each non-leaf PPN) and finally the
guest physical address (GPA) of the access are translated by a G-stage walk
from the hgatp root before they are used, so an Sv48 over Sv48x4 walk makes
at most 24 reads. The G-stage applies the checks above to its own PTEs, and
in addition its leaf must have U set, and every GPA it translates must have
bits 63 to 50 clear. The G-stage reads of a VS-stage table page are checked
as loads, which need R (or X with mstatus.MXR) and A at the G-stage leaf. A
G-stage failure is a guest-page fault. When it happens while translating a
VS-stage table address, the answer has ``implicit`` set and ``gpa`` is the
GPA of the PTE being read. Otherwise ``gpa`` is the GPA of the access itself,
page offset included. With hgatp Bare the GPA is the physical address and
nothing is checked at the G-stage. With vsatp Bare the GPA is the VA and
nothing is checked at the VS-stage.

The leaf is then checked for the access. At the VS-stage (or the single
stage) a fetch needs X, a load or HLV needs R (or X when MXR is set), HLVX
needs X, and a store, AMO or HSV needs W. In U-mode or VU-mode the leaf needs
U. In S-mode or VS-mode a U leaf is allowed only with SUM set, for loads
(HLV and HLVX included), stores, AMOs and HSV, and never for fetches.
For V = 0, SUM and MXR are those of mstatus. For
V = 1, SUM is that of vsstatus and MXR is set when either vsstatus.MXR or
mstatus.MXR is. A failure is a page fault. At the G-stage the leaf of the
final GPA is checked as a user access with mstatus.MXR alone. A fetch or
HLVX needs X, a load or HLV needs R (or X with mstatus.MXR), and a store, AMO
or HSV needs W. A failure is a guest-page fault. The VS-stage checks come
first.

Fault causes are the RISC-V codes:

.. list-table::
   :header-rows: 1

   * - access
     - access fault
     - page fault
     - guest-page fault
   * - fetch
     - 1
     - 12
     - 20
   * - load, HLV, HLVX
     - 5
     - 13
     - 21
   * - store, AMO, HSV
     - 7
     - 15
     - 23

An AXI error response on a PTE read gives an access fault. A nested access
that the VS-stage leaf, read before the error, already refuses takes its
page fault instead, because the VS-stage checks come first.

A/D update
~~~~~~~~~~

While ``CTRL.AD_HARDWARE`` is set, the cluster sets A, and D for a store,
AMO or HSV, in the page tables instead of faulting. The updates are exact.
A PTE is written only for an access that needs the update, and only once
that access's ROB index is at its core's retire pointer, so a wrong-path
access never writes a PTE. The turn of an access starts at the earliest in
the cycle after the retire pointer reaches it (see Retire and squash).

An access walks as usual first. When its walk finds a PTE that needs an
update, the access waits without holding a walk context until it reaches
the retire pointer. The cluster then walks again from the root for that
access. At each PTE that needs an update it sends one AtomicCompare with the
PTE as read for the compare value and the PTE with the bits set as the swap
value. When the compare matched, the walk reads that PTE again and goes on.
A compare that finds another value (another hart or cluster changed the
PTE) writes nothing, and the walk starts again from the root. The walk ends
when it finds nothing to update. Every PTE the answer depends on is
therefore read after the access reached the retire pointer, and the leaf
after its last update.

AtomicCompares leave the cluster one at a time. When accesses of two cores
update the same PTE, their order is free, and the later compare finds the
PTE changed as it would after a write by any other agent.

The checks that come before the update in the privileged specification come
first. An access that the leaf refuses (R, W, X, U, SUM, MXR) takes its
fault and writes nothing. A misaligned superpage or a reserved bit is a page
fault, whether or not an update is needed.

A nested walk makes its updates in the order it needs them:

#. the G-stage leaf of a VS-stage table page gets A when it has A clear
   (reading a VS-stage table is a load at the G-stage);
#. before a VS-stage leaf is updated, its table page is translated at the
   G-stage for a store. That G-stage leaf needs W, else the access takes a
   guest-page fault of its own type with ``implicit`` set and ``gpa`` the GPA
   of the VS-stage PTE. If it has A or D clear, it gets both;
#. the VS-stage leaf gets A, and D for a store, AMO or HSV, at the host
   physical address of the PTE;
#. the G-stage leaf of the final GPA gets A, and D for a store, AMO or HSV.

An AXI error response to an AtomicCompare gives the access an access fault
of its type. A squash that covers the access before its AtomicCompare is
sent writes nothing, and no AtomicCompare of the access is sent after the
cycle of that squash. A squash can still take the access at the retire
pointer after an AtomicCompare was sent (a squash index of the retire
pointer minus one). That write stands, because the access was the oldest
instruction, and the access is not answered. A fence that covers a walk in
flight restarts it as for any walk, and an AtomicCompare already sent
completes.

While ``CTRL.AD_HARDWARE`` is set, the wait of an access at the retire
pointer is bounded apart from the time the memory and other walks take,
whether or not the access needs an update. The wait runs from cycle H, the
first cycle in which the access is accepted, owed an answer and at its
core's retire pointer, to its answer on the refill lane in cycle A (an
answer on the hit lane keeps to T+2). Every cycle of the wait falls into one
of three kinds:

* memory time of its own: one of its reads or AtomicCompares is at the
  memory. A read counts from the cycle its AR is valid to its R beat, and
  an AtomicCompare from the first cycle AW or a W beat is valid to the later
  of its R and B. A read or AtomicCompare is the access's own when its
  address is a PTE of one of the access's walks, in any page-table contents
  since its acceptance.
* context wait: another AtomicCompare is at the memory, or the memory holds
  ``axi_ar_ready_i`` low against a valid AR, or at least 8 - h reads and
  AtomicCompares are at the memory or were answered in the 32 cycles
  before, where h counts the other cores whose access at the retire pointer
  is owed an answer.
* the cluster's own cycles: every other cycle. There are at most
  32 * (r + a + 2) + 20 + 669 * n of them.

.. list-table::
   :header-rows: 1

   * - symbol
     - meaning
   * - w
     - reads of a whole walk of the access from the root without walk
       caches, at most 24
   * - u
     - AtomicCompares that its answer needs, at most seven. The G-stage leaf
       of the VS-stage leaf's table page can take two, A when the table is
       read and D before the leaf is written
   * - g
     - for an update of a VS-stage leaf, the reads of the G-stage walk of
       the leaf's table page plus one, at most five, otherwise 0
   * - f
     - its AtomicCompares that failed because another agent changed the
       PTE. Nothing here bounds f
   * - n
     - fences of any core in flight during the wait
   * - r
     - w * (1 + n), plus (w + u + g) * (1 + f + n) when the access needed an
       update at any time since its acceptance
   * - a
     - u + f when the access needed an update, else 0

The bound follows from the rules above. Memory time depends on the memory
alone. A walk context is taken only while its walk has a read or
AtomicCompare at the memory, for 32 cycles after a response or after the
context is granted, by the access at the retire pointer of another core, or
while it waits for the AtomicCompare port or a free ID, which happens only
in cycles of the other kinds of context wait. In any other cycle a context
is free, and the access, being the oldest of its core, gets it next. From
then on each read and AtomicCompare costs the cluster at most 32 cycles (the
response steering, the step unit, two walk-cache lookups and the read port,
each shared by eight contexts), and each of the two walks a parked access
makes costs 32 more to start. The refill lane adds its 20 cycles, and each
fence adds one scope, a sweep of at most 668 cycles (see Fences) and a
restarted walk.

Take a single-stage Sv48 store at the retire pointer whose 4 KiB leaf has A
and D clear, with no fence and no other agent. Then w = 4, u = 1, g = 0,
r = 4 + 5 = 9 and a = 1, so at most 32 * 12 + 20 = 404 cycles of the wait
are the cluster's own. A nested store to a page that is clean at every place
updates six PTEs with seven AtomicCompares. It has w = 24, u = 7 and g = 5,
so r = 60, a = 7 and the cluster may take 2,228
cycles. The memory time and the context waits add to that without a limit
from this rule. What the rule does exclude is an access at the retire
pointer that neither works at the memory nor waits for a context, such as a
parked waiter whose commit walk is never asked for, or a commit walk that
keeps losing free contexts to younger walks.

Faults are never cached. A store that finds a cached translation with D
clear walks again. A guest translation is cached as one entry that covers the
smaller of the VS-stage and G-stage pages, carries the VMID, and is checked
against both stages at T+2. An access that a cached guest translation allows
at the VS-stage but not at the G-stage walks, because the answer must carry
the GPA, so its guest-page fault comes on the refill lane. The hit lane and L2
latencies of guest translations are those of any other translation.
Entries are tagged with the core number, so two cores with one ASID never
share a translation, unless the control register declares ASIDs and VMIDs
cluster-wide.

Translations may be cached from the moment they are read until a fence that
covers them is acknowledged. Take the last fence that covers a request's
address and was acknowledged (on any core) before the request was accepted.
The request may get the translation of any page-table contents that existed
between that fence's acceptance and the answer. With no such fence, any
contents since reset are legal. For a guest translation this holds for the
VS-stage and G-stage tables together, and each guest fence orders its own
stage only, as in the privileged specification. An HFENCE.VVMA (or
SFENCE.VMA with V = 1) covers the request when its scope covers the
VS-stage entry, and an HFENCE.GVMA when its scope covers the G-stage
entries the walk used. The wider removal in the fence table under Fences,
such as every guest entry of the VMID on an HFENCE.GVMA, is extra
invalidation. An HFENCE.GVMA with rs1 and rs2 restarts only the walks that
used the GPA, so a walk that read an old VS-stage leaf can still finish
after it.

Retire and squash
-----------------

ROB indices have a lap bit, so with a 128-entry ROB they count modulo 256.
Index X is retired when it lies behind the retire pointer. Ages are distances
from the retire pointer. A squash with index S squashes every instruction
younger than S. S may be anything from the retire pointer minus one (which
squashes every instruction not yet retired) to the youngest index in flight.
When a retire and a squash arrive in the same cycle, the retire is applied
first and the squash index is judged against the new pointer. An index
outside this window is a protocol error, checked by assertion.

A squashed request gets no answer, and nothing it touched stays behind: the
L1 TLBs, the shadow buffers, the slices, the walk caches and every
replacement state bit end as if it had never been issued. The one
exception, in which a slice changes between the squashed request's lookup
and an older request's hit, is given below with the rules of the shadow
buffer.

A walk is started only for requests that are still live. When every request
waiting on a walk is squashed before the walk gets a walk context (for
example while all eight contexts are busy), the walk is dropped and sends no
read on AXI. A squash in the cycle in which the context is granted, or in
the cycle before, comes too late for that. A walk that already has its
context when its last request is squashed is abandoned, and a read it has
already sent still completes and is discarded. When the squash of its last
request is presented in cycle S, no new read of the walk becomes valid on AR
after cycle S + 2. A request that merged into such a walk at the last
moment is looked up in L2 again and answered as usual.

A shadow entry is promoted only for an owner that has retired, and a squash
never covers an index that retires in the same cycle, so a promotion always
goes ahead whatever the squash of its cycle. When an older request hits a
shadow entry owned by a younger instruction, the older one becomes the owner
at the hit. A squash of the younger one, in the same cycle or later, leaves
the entry, and it is promoted when the older one retires.

A request hits a shadow entry, and takes it over, only where its own lookup
would have found the same translation on the same path without the entry.
Two rules decide this:

* A request whose own L1 (the ITLB for a fetch, the DTLB otherwise) holds an
  entry that answers it at T+2 is answered by the L1 and never takes over a
  shadow entry.
* Every shadow entry keeps its source slice, the slice to which the lookup
  that created it went. A request hits the entry only when the slice of its
  own 4 KiB page is the source slice. The slice of a page is bits 1:0 XOR
  bits 9:8 XOR bits 17:16 XOR bits 25:24 of its VPN (VA bits 49:12),
  reduced modulo the slice count (``CONFIG.SLICES``), so with one slice
  every page selects slice 0.

A request that the second rule turns away misses the shadow buffer, looks
up its own slice or walks, and its result becomes a second shadow entry of
the same translation. For example, two pages of one 2 MiB page that select
the same slice read the same 2 MiB set there, so a request to either hits an
entry created by a request to the other, while a page that selects another
slice makes its own lookup. Every owner of an entry therefore accesses a
page of the source slice, and the promotion's slice record goes there. An
entry created by a walk fills the source slice, and one created by an L2 hit
touches the set and way in which it was found. A request that matches
several entries of its source slice (two walks of two pages of one
superpage can make such a pair) is answered from one of them and takes over
every one. Their promotions write the same L1 slot, slice way and walk-cache
entries in turn, so they leave the state of one promotion.

The squash comparison is exact when nothing changes the source slice between
the younger request's lookup and the older request's hit. A fill from
another core or from an older promotion can evict the translation in that
interval, or a sweep of a widened fence can remove it. The older request
alone would then have missed its slice and walked, but with the younger one
it takes over the entry, and its promotion touches a way that no longer
holds the translation and fills no walk cache. The slice, its replacement
bits and the walk caches can then differ from the run without the younger
request. The known issues list carries this case.

Each core port registers the retire pointer and the squash, and everything
behind the port acts on the registered values. The rules above are unchanged
by this, and a retire and a squash of one cycle still meet in that order.
What follows the retire pointer acts one cycle after the port shows it:

.. list-table::
   :header-rows: 1

   * - action
     - earliest cycle, for a retire pointer that reaches index X in cycle R
   * - promotion of a shadow entry whose owner X retires (the pointer passes
       X in cycle R)
     - R + 1
   * - start of a fence at X, or of a SINVAL form at X leaving the queue
     - R + 1, and T + 1 for a fence accepted at the pointer in cycle T
   * - A/D turn of an access at X (its walk from the root)
     - R + 1
   * - walk read marked non-speculative because its oldest request is X
     - R + 2, the first cycle of its ``arvalid`` (see AXI5 master)

The hit lane, the refill lane, request ready and the squash rule of a
request in its own cycle use the port values directly. A squash whose index
is the retire pointer minus one covers the ROB head. In the cycle it is
presented and in the cycle after, the core starts no fence and no A/D turn,
and the walk reads that first become valid in the two cycles after it are
not marked non-speculative on behalf of any of its requests (AXI5 master).
A core may present a squashed ROB index again in the cycle after the
squash, and that request is handled as any other.

Fences
------

A fence is a request with a fence access kind. Its ``va`` is rs1 and its
``operand`` is rs2. The core presents its fences in program order, so a
fence is never older than one already queued for its core, and it presents
a fence only once every older request of its own has been accepted.
Otherwise the fence refuses the older request while it waits for that
request to retire, and neither can finish. The cluster starts a fence once
its ROB index equals the retire pointer, in the cycle after the pointer
reaches it and never in a cycle whose squash covers it
(Retire and squash), and answers it on the refill lane with ``fence_ack``
set. While a fence other than a SINVAL form is pending, that core's other
requests are refused.

.. list-table::
   :header-rows: 1

   * - kind
     - operands
     - entries removed, and walks in flight restarted
   * - SFENCE.VMA (V = 0)
     - x0, x0
     - every entry, guest entries included
   * - SFENCE.VMA (V = 0)
     - rs1, x0
     - host entries (V = 0) that map the page of rs1, every ASID
   * - SFENCE.VMA (V = 0)
     - x0, rs2
     - host entries of ASID rs2 except global ones
   * - SFENCE.VMA (V = 0)
     - rs1, rs2
     - host entries of ASID rs2 that map the page of rs1, except global ones
   * - HFENCE.VVMA, and SFENCE.VMA with V = 1
     - x0, x0
     - every guest entry of the VMID in the issuing core's hgatp
   * - HFENCE.VVMA, and SFENCE.VMA with V = 1
     - rs1, x0
     - guest entries of that VMID built from a VS-stage leaf that maps the
       guest VA of rs1, every guest ASID
   * - HFENCE.VVMA, and SFENCE.VMA with V = 1
     - x0, rs2
     - guest entries of that VMID and of guest ASID rs2, except global ones
   * - HFENCE.VVMA, and SFENCE.VMA with V = 1
     - rs1, rs2
     - guest entries of that VMID and guest ASID rs2 built from a VS-stage
       leaf that maps rs1, except global ones
   * - HFENCE.GVMA
     - x0, x0
     - every guest entry, and every nested walk restarts
   * - HFENCE.GVMA
     - rs1, x0
     - the same as x0, x0 (the scope names no VMID, so it is widened to every
       VMID)
   * - HFENCE.GVMA
     - x0, rs2
     - every guest entry of VMID rs2, and every nested walk of that VMID
       restarts
   * - HFENCE.GVMA
     - rs1, rs2
     - every guest entry of VMID rs2, and only those walks of that VMID that
       used a G-stage leaf mapping the guest physical page rs1 * 4
   * - SINVAL.VMA, HINVAL.VVMA, HINVAL.GVMA
     - as SFENCE.VMA, HFENCE.VVMA, HFENCE.GVMA
     - the same scope, queued (see below)
   * - SFENCE.W.INVAL, SFENCE.INVAL.IR
     - none
     - nothing, they order the Svinval forms (see below)

A host entry is one made with V = 0, and a guest entry one made with V = 1.
A guest entry covers the smaller of its two stages' pages, but a guest
address fence removes it whenever its VS-stage leaf maps the fence's
address, as the privileged specification asks. Take a guest that maps
GVA 0x4000_0000 by a 2 MiB VS-stage leaf over 4 KiB G-stage pages. Loads
across the superpage leave 4 KiB entries, and an HFENCE.VVMA with rs1 =
0x4000_0000, or with rs1 anywhere else inside the 2 MiB, removes every one
of them. Under vsatp Bare a guest entry has no VS-stage leaf, and a guest
address fence compares it by its own page.
Entries are also tagged with the core, so a fence that names an ASID or VMID
removes the entries of that ASID or VMID on every core. An HFENCE.GVMA with
rs1 not x0 names a guest physical address (rs1 holds it shifted right by
two). Cached guest translations are indexed by guest VA, so every guest entry
of the VMID is removed, and the walk caches are cleaned by guest physical
address. A walk in flight is restarted only when it has used a G-stage leaf
that maps that address, either for a VS-stage table page or for the final
GPA.

A fence cleans every core's TLBs, every slice and every walk in flight, not
only those of the issuing core. After its acknowledgment, no core answers a
request accepted later with a translation in its scope that was read from
memory before the fence was accepted. More invalidation than the scope asks
for is allowed. A fence that was squashed before it started is dropped, and
one that is squashed after it started still completes inside the cluster but
is not answered.

Inside the cluster a fence wins over the work it meets, and the ports see
this only in the latency of the requests concerned:

* A promotion whose owner retires in the cycle in which the scope cleans its
  shadow entry is dropped, with its slice record and walk-cache fills.
* A walk in flight that the scope covers starts again from the root, and a
  finished walk result that it covers is dropped, so its requests look up L2
  again. A fence that arrives between a walk's last PTE read and the shadow
  insert of its result is one such case.
* A walk-cache fill that the scope covers is dropped, whether it is still in
  the shadow buffer, on its way to the walk caches or landing in the cycle
  of the scope.

Svinval forms
~~~~~~~~~~~~~

Each core has a queue of four fences. SINVAL.VMA, HINVAL.VVMA and
HINVAL.GVMA are answered on the refill lane at T+2, or, when an L2-hit
answer or an older fence acknowledgment takes the lane in that cycle, in the
first later cycle that neither takes, and no later than T+20.
They do not hold the core's other requests. The queue sends them to the
shootdown engine in program order, each once its ROB index has reached the
retire pointer, so a SINVAL that is squashed before it retires is dropped
without effect. A fence that finds the queue full is refused until an entry
frees.

Every other fence (SFENCE.VMA, HFENCE.VVMA, HFENCE.GVMA, SFENCE.W.INVAL and
SFENCE.INVAL.IR) holds the core's requests from its acceptance until its
answer. SFENCE.W.INVAL and SFENCE.INVAL.IR are answered only after every
earlier invalidation of the same core has been applied in this cluster and,
when broadcast is enabled, acknowledged by every present cluster. For
example, a core that issues SFENCE.W.INVAL, two SINVAL.VMA and
SFENCE.INVAL.IR gets the first answer at once (nothing is queued), the two
SINVAL answers within a few cycles, and the last answer only after both
invalidations have been applied here and at every present cluster. Requests
after the SFENCE.INVAL.IR are accepted after its answer, so none of them can
use a translation that either SINVAL removed. For the rule under
Translation, a SINVAL form therefore counts as acknowledged only when the
next SFENCE.W.INVAL or SFENCE.INVAL.IR of its core is answered, and a
request accepted before that may still get a translation in its scope.

Bounds
~~~~~~

A fence is counted from the cycle the retire pointer reaches it, or from its
acceptance when that comes later, to its acknowledgment. A SINVAL form
counts from the cycle it leaves the queue. The targets below apply with all
eight walks in flight and all shadow buffers full, whether
``CTRL.BROADCAST`` is set or not. Only SFENCE.W.INVAL and SFENCE.INVAL.IR
have no bound while it is set, because they wait for other clusters. Up to
four fences from different cores that arrive together form one group and
share the first row.

.. list-table::
   :header-rows: 1

   * - fence
     - target
   * - address-scoped (rs1 not x0, except HFENCE.GVMA)
     - 24 cycles
   * - VMID-wide (HFENCE.GVMA, and HFENCE.VVMA with rs1 x0), no other fence
       in flight
     - 300 cycles
   * - ASID-wide or everything, no other fence in flight
     - 300 cycles

A fence of a core that still has SINVAL forms queued ahead of it waits for
them, one group each. Remote requests from the fabric add one scope to a
group each, and at most one is applied per group.

The address target is missed in two cases. The engine keeps one group in the
tree at a time, and each group takes ten acknowledgments through the root's
one up-link, so a fence that reaches its pointer just after another group
was launched waits for that group to finish. What the design guarantees
there is 48 cycles for any fence behind one group already in flight. With
broadcast on, the engine starts local fences only while at least four of the
eight broadcast entries are free (Broadcast fences), so a fence can wait for
a slow cluster's acknowledgment, and the design guarantees no bound of its
own. Both cases are measured by ``make test``:

.. list-table::
   :header-rows: 1

   * - case
     - measured
     - row
   * - address-scoped SFENCE.VMA on cores 0 and 1 under full load, both
       accepted behind a held instruction, with core 1's pointer reaching
       its fence d cycles after core 0's
     - Core 0's fence takes 19 cycles. Core 1's takes 34 cycles at d = 1
       and one cycle less for each further cycle, down to 25 at d = 10.
       At d = 0 both take 20.
     - ``top_shootdown_behind_group``
   * - broadcast on, two other clusters that acknowledge each request 400
       cycles after receiving it, and eight address-scoped SFENCE.VMA from
       cores 0 to 3 in turn, each issued once the one before is answered
     - The sixth fence takes 335 cycles, until the first broadcast entry is
       freed. The others take 19 or 20.
     - ``top_shootdown_broadcast``

Slices acknowledge every fence when its scope is in their filter. A host
address fence then probes the sets of its page. Every other fence sweeps
afterwards, and this includes the guest address fences (HFENCE.VVMA, and
SFENCE.VMA with V = 1, with rs1 not x0). A sweep takes the banks for sixteen
cycles out of every twenty, so a sweeping slice admits one lookup per
twenty-cycle window, shared fairly among the cores. A lookup to a sweeping
slice loses the window it arrives in, then waits for at most four windows
(one per core) for each lookup of its own core that is ahead of it, and for
itself. A core presents its waiting lookups in the order it accepted them,
whatever their program order, so an earlier lookup refused by any sweeping
slice holds the later ones back, whichever slice they go to. A request whose
miss goes back to its lookup after a walk (a dropped walk result or a held
one that a scope covered) counts as accepted at its T below, for this order
and for n.

L2 answers under fences
~~~~~~~~~~~~~~~~~~~~~~~

A scope touches a request when the entries it removes (the fence table
above, or the scope kind of a remote request) include a non-global entry of
the request's V, ASID and VMID for some page in the same 512 GiB region as
the request's VA (VA bits 63:39 equal). A guest request takes its ASID from
vsatp and its VMID from hgatp, and a host request its ASID from satp. Every
HFENCE.GVMA touches every guest request of the VMIDs it names, whatever its
address. For example, SFENCE.VMA with rs1 = 0x4000_0000 and rs2 = 3 touches
a host load of 0x7f00_1000 under ASID 3, but not the same load under ASID 4
and no guest request, and HFENCE.VVMA never touches a host request.

A scope that touches a request can overtake its lookup. Take a lookup that
the slice admits in cycle A. When the requesting core applies a touching
scope in one of the cycles A+1 to A+5, the slice answer is dropped and the
lookup presented again, as under Answers. A scope applied in cycle A or
earlier, or in A+6 or later, never does this. The cycle a core applies a
scope is not seen at the ports, so a model can only count every touching
fence in flight during the lookup as a possible drop, and the bound below
does so. A touching scope can also send an earlier request of the same core
back to its L2 lookup once. A scope that touches neither the request nor any
earlier request of its core never sends the request back, and it delays
the request only through the probe or the sweep it starts in a slice, which
k counts.

Every answer that comes from an L2 hit is sent by

  T + 8 + (c + 1) * W + 6 * c, with W = 20 * (1 + 4 * (n + 1)),

whether or not a slice sweeps during the wait. The symbols are:

.. list-table::
   :header-rows: 1

   * - symbol
     - meaning
   * - T
     - the cycle the request was accepted, or, when its miss went back to
       its L2 lookup after a walk (a dropped walk result or a held one that
       a scope covered), two cycles before the first presentation after the
       last such return
   * - n
     - requests of the same core accepted before the request, in any
       program order, that wait for an L2 answer in some cycle from T to
       the answer, counted up to 7
   * - c
     - fences, local or remote, whose scope touches the request or one of
       the requests counted in n, and which are in flight in some
       cycle from T to the answer
   * - W
     - the longest wait of one presentation at a sweeping slice

A local fence is in flight from its acceptance to its acknowledgment, and a
SINVAL form from its acceptance until the next SFENCE.W.INVAL or
SFENCE.INVAL.IR of its core is answered, or to the end of the wait if none
is. A remote request is in flight from the cycle its address flit is taken
until its acknowledgment leaves the fabric port, or to the end of the wait
if a reset notice cancels the acknowledgment.

W is the window the lookup arrives in, four windows (one per core) for each
earlier lookup of its core that is ahead of it, and four for itself. A
presentation that a touching scope overtakes is presented again from the
cycle in which its answer was due, as if the request had been accepted two
cycles before, so each such scope adds at most W and the six cycles of the
lost pipeline. Earlier requests that one scope sends back to their lookups
present once more each ahead of this one, which costs at most four windows
each, less than W together. Guest address fences make every slice sweep,
and W already counts every presentation as one at a sweeping slice, so they
change no term of the bound.

A request that went back to its lookup after a walk has, from its
acceptance, the latency of a walk answer, and only the part from the T above
is bounded here. For example, a request that walks, whose walk result a
touching fence drops, and whose repeated lookup then hits, is answered by
the bound counted from two cycles before that repeated lookup.

With c = 0 the bound is T + 8 + W, so k is at most 10 + 40 * (n + 1): T+108
and k = 50 when the request is its core's only waiting lookup, T+668 and
k = 330 at worst. One touching fence raises the first to T+214. A stream of
fences that touch neither the request nor an earlier request of its core
leaves the bound at c = 0, however often the fences come.

AXI5 master
-----------

Page-table reads are single beats: ``len`` 0, ``size`` 3 (8 bytes),
``burst`` INCR, any of the eight IDs. An ID is used again only after the R
beat of its read, or both the R beat and the B of its AtomicCompare, have
arrived, so no two transactions are outstanding on one ID. A read of an
abandoned walk keeps its ID until its R beat arrives, and the beat is
discarded. A walk that a fence restarts while one of its reads is out waits
for that beat and then starts again from the root.

``aruser[0]`` is set for a speculative walk read. It is clear only when, for
some core the walk serves, the oldest live request waiting on it is at that
core's retire pointer or has its speculative flag clear. The AR channel is
registered, so a read is judged two cycles before its ``arvalid`` rises. A
read first valid in cycle r takes the retire pointer of cycle r - 2 and may
count a request squashed in cycle r - 2 or r - 1 as live. A squash of the
ROB head in cycle S makes the reads first valid in S + 1 and S + 2
speculative for that core, while a read first valid in S was judged before
the squash. ``arprot`` is 3'b001 (privileged data).
``arcache`` is 4'b1111 for a non-speculative read and 4'b1011 (no allocate) for a
speculative one, so the cluster cache serves a speculative read without
allocating. An R beat whose ID is not outstanding is dropped and sets the
sticky error bit. An error response (SLVERR or DECERR) gives an access fault
to the requests waiting on that walk (see Translation) and sets a sticky
error bit. The memory side of AXI is reset with the cluster, so no read or
AtomicCompare from before a reset returns after it. ``rready`` and
``bready`` are high whenever the cluster is out of reset.

A/D updates are AXI5 AtomicCompare transactions, at most one outstanding:

.. list-table::
   :header-rows: 1

   * - signal
     - value
   * - ``awid``
     - an ID with no read or AtomicCompare outstanding
   * - ``awaddr``
     - the PTE address, 8-byte aligned
   * - ``awlen``, ``awsize``
     - 1 and 3: two 8-byte beats, 16 bytes of outbound data
   * - ``awburst``
     - INCR when the address is 16-byte aligned, else WRAP
   * - ``awatop``
     - 6'b110001 (AtomicCompare)
   * - ``awlock``, ``awqos``, ``awuser``
     - 0
   * - ``awcache``, ``awprot``
     - 4'b1111 and 3'b001
   * - ``wdata``
     - beat 0 the compare value (the PTE as read), beat 1 the swap value
   * - ``wstrb``, ``wlast``, ``wuser``
     - all ones, set on beat 1 only, 0

So the compare value always travels at the PTE address, and the swap value
in the other half of the 16-byte block. AW and W follow the usual AXI
handshake rules, and the first W beat may come before, with or after AW.
The memory writes the swap value only when the PTE equals the compare
value, and answers with one R beat (``rid`` equal to ``awid``, ``rlast``
set, the PTE before the operation) and one B (``bid`` equal to ``awid``), in
either order. The ID stays taken until both have arrived. A B beat whose ID
has no AtomicCompare outstanding is dropped and sets the sticky error bit,
as does an R beat with no read outstanding. An error in R or B gives an
access fault to every request waiting on that walk and sets the sticky
error bit. The cluster assumes nothing about the PTE after an error, because
a later walk reads it again.

Fabric port
-----------

The fabric port carries fence requests and their acknowledgments between
clusters, in a format of our own.

Both directions are valid/ready channels of one 64-bit flit
(``fabric_tx_valid_o``, ``fabric_tx_ready_i``, ``fabric_tx_data_o`` out and
``fabric_rx_valid_i``, ``fabric_rx_ready_o``, ``fabric_rx_data_i`` in). A flit
is transferred when valid and ready are both high at a rising edge. Once
``fabric_tx_valid_o`` is high it stays high with the same data until the flit
is taken. The fabric routes each flit by its destination field and keeps the
flits between any two clusters in the order they were sent. Flits from
different sources may be interleaved at a receiver.

Flit format
~~~~~~~~~~~

Every flit starts with the same four fields, and the kind decides what the
remaining 48 bits hold. Bits that a kind does not use are sent as zero.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 63:60
     - kind
     - 1 request header, 2 request address, 3 acknowledgment, 4 reset
       notice, 5 answer to a reset notice
   * - 59:56
     - destination
     - cluster number of the receiver
   * - 55:52
     - source
     - cluster number of the sender (``cluster_id_i``)
   * - 51:48
     - tag
     - entry of the requester's broadcast table, 0 to 7. A request carries
       its own entry and an acknowledgment returns it. Zero in notices and
       answers

A request is two flits, sent back to back by the requester: the header, then
the address flit with the same tag.

.. list-table::
   :header-rows: 1

   * - flit
     - bits
     - field
   * - header
     - 47:45
     - scope kind (``scope_kind_e``: 0 everything, 1 ASID, 2 address,
       3 address and ASID, 4 VMID, 5 guest address in a VMID, 6 guest
       physical address in a VMID)
   * - header
     - 44
     - the scope applies to guest entries only (``scope_t.virt``)
   * - header
     - 43:30
     - VMID
   * - header
     - 29:14
     - ASID
   * - header
     - 13:0
     - zero
   * - address
     - 47:38
     - zero
   * - address
     - 37:0
     - page number (``scope_t.vpn``): VA bits 49:12, or GPA bits 49:12 for
       scope kind 6. Zero for a scope without an address

An acknowledgment, a reset notice and an answer are one flit each, with bits
47:0 zero.

Each fence form sends its scope as below, and a SINVAL form sends that of
the fence it stands for. The VA page is VA bits 49:12 of rs1, the GPA page
is GPA bits 49:12 (rs1 bits 47:10), and the guest VMID is that of the
issuing core's hgatp.

.. list-table::
   :header-rows: 1

   * - fence
     - operands
     - scope kind
     - bit 44
     - VMID
     - ASID
     - page number
   * - SFENCE.VMA (V = 0)
     - x0, x0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - SFENCE.VMA (V = 0)
     - rs1, x0
     - 2
     - 0
     - 0
     - 0
     - VA page
   * - SFENCE.VMA (V = 0)
     - x0, rs2
     - 1
     - 0
     - 0
     - rs2
     - 0
   * - SFENCE.VMA (V = 0)
     - rs1, rs2
     - 3
     - 0
     - 0
     - rs2
     - VA page
   * - HFENCE.VVMA, and SFENCE.VMA with V = 1
     - x0, x0
     - 4
     - 1
     - guest VMID
     - 0
     - 0
   * - HFENCE.VVMA, and SFENCE.VMA with V = 1
     - rs1, x0
     - 2
     - 1
     - guest VMID
     - 0
     - VA page
   * - HFENCE.VVMA, and SFENCE.VMA with V = 1
     - x0, rs2
     - 1
     - 1
     - guest VMID
     - rs2
     - 0
   * - HFENCE.VVMA, and SFENCE.VMA with V = 1
     - rs1, rs2
     - 3
     - 1
     - guest VMID
     - rs2
     - VA page
   * - HFENCE.GVMA
     - x0, x0
     - 0
     - 1
     - 0
     - 0
     - 0
   * - HFENCE.GVMA
     - rs1, x0
     - 0
     - 1
     - 0
     - 0
     - 0
   * - HFENCE.GVMA
     - x0, rs2
     - 4
     - 1
     - rs2
     - 0
     - 0
   * - HFENCE.GVMA
     - rs1, rs2
     - 6
     - 1
     - rs2
     - 0
     - GPA page

A received request removes the entries below from every TLB, shadow buffer
and slice of the cluster, and cleans the walks in flight and the walk caches
as the local fence of the same scope does (see Fences). No fence form sends
scope kind 5, and a received one acts as kind 2 with bit 44 set.

.. list-table::
   :header-rows: 1

   * - scope kind
     - bit 44 clear
     - bit 44 set
   * - 0
     - every entry
     - every guest entry
   * - 1
     - host entries of the ASID, except global ones
     - guest entries of the VMID and ASID, except global ones
   * - 2
     - host entries that map the page, every ASID
     - guest entries of the VMID built from a VS-stage leaf that maps the
       page, every ASID
   * - 3
     - host entries of the ASID that map the page, except global ones
     - guest entries of the VMID and ASID built from a VS-stage leaf that
       maps the page, except global ones
   * - 4
     - every guest entry of the VMID
     - the same
   * - 5
     - guest entries of the VMID built from a VS-stage leaf that maps the
       page, every ASID
     - the same
   * - 6
     - every guest entry of the VMID
     - the same

Take cluster 2 sending an HFENCE.VVMA of guest page 0x8000_3000 (rs2 x0) in
VMID 5 to cluster 9 from table entry 1. The header is
``0x1921_5001_4000_0000`` and the address flit is ``0x2921_0000_0008_0003``.
Cluster 9 answers with the acknowledgment
``0x3291_0000_0000_0000`` once it has applied the fence.

Broadcast fences
~~~~~~~~~~~~~~~~

While ``CTRL.BROADCAST`` is set, every fence that a core of this cluster
issues, other than SFENCE.W.INVAL and SFENCE.INVAL.IR, is also sent to every
cluster whose bit is set in ``CLUSTER_MASK`` (this cluster's own bit is
ignored) when the fence takes an entry of the broadcast table. A cluster
added to the mask later does not get it. The table has eight entries, and
the entry number is the tag of the fence's requests. The shootdown engine
starts a group of local fences only while at least four entries are free, so
a full table holds fences back and never drops one. The core's fence is
answered as usual, once this cluster has applied it. It does not wait for
the other clusters. The entry is freed when every cluster it was
sent to has acknowledged it, and only then can its tag be used again.
SFENCE.W.INVAL and SFENCE.INVAL.IR from a core are answered only once every
earlier broadcast fence of that core has freed its entry.

A request received from another cluster is queued (four places) and applied
through the invalidation tree like a local fence. Its acknowledgment is sent
only after this cluster has applied it, that is after every leaf has
acknowledged the group that carried it. The engine keeps applying remote
requests while broadcasts of its own wait for acknowledgments. Applying one
never waits for the transmit side either, because an owed acknowledgment is
kept as a flag and not as a queued flit. So two clusters that broadcast at
once never wait on each other.

Out of reset, ``fabric_rx_ready_o`` follows the kind field of
``fabric_rx_data_i`` whether or not ``fabric_rx_valid_i`` is high. It is low
while the data lines show an address flit and the queue of remote requests
has no place for it, counting the address flit taken in the cycle before.
Every other flit is taken at once.

Transmit order
~~~~~~~~~~~~~~

The port sends one flit per cycle at most. The address flit of a request
always follows its header directly. To a given cluster, a reset notice goes
before anything else that is due. Requests to a cluster are sent only after
that cluster has answered our notice and while no notice or answer to it is
still due. Apart from these rules the order is free.

Reset notices
~~~~~~~~~~~~~

Fences and acknowledgments from before a reset must never be counted after
it. When a bit of ``CLUSTER_MASK`` goes from 0 to 1, which after reset
happens when software first writes the register, the port sends a reset
notice to that cluster. Until the cluster answers, every request and
acknowledgment from it is discarded without an error, and no request is sent
to it.

A port that receives a notice does the following, in this order:

#. It drops any header from that cluster that is still waiting for its
   address flit.
#. It cancels every acknowledgment it still owes that cluster, including
   those of requests from it that are queued or being applied. The requests
   themselves are still applied.
#. It answers the notice.
#. It sends again every broadcast fence of its own that the cluster has not
   acknowledged. A fence unacknowledged by a cluster that was reset is resent,
   never counted as acknowledged, because the restarted cluster may already
   hold translations that the fence must remove.

A notice is answered even when the sender's bit in ``CLUSTER_MASK`` is clear,
because after a chip reset every cluster writes its mask at its own time. A
cluster that has not yet set the bit still discards the sender's requests and
acknowledgments, and the sender resends them once that cluster's own notice
has arrived.

A cluster must not be reset again while its handshake is open, that is while
a notice it sent is unanswered or it owes an answer. The first half is
closed when ``FABRIC_STATUS.SYNCED`` covers every cluster of
``CLUSTER_MASK``. An owed answer is sent ahead of every flit except this
cluster's own notices, but no register shows it, so the reset controller
must also know that no peer has just sent a notice. A notice taken but not
yet answered would be lost in the reset, and its sender would wait forever.
An answer carries nothing that tells which notice it answers, so an answer
to a notice from before a second reset would end the new handshake early and
let old requests in. A request that then arrives twice is acknowledged
twice, and the second acknowledgment can be counted for a later fence that
reuses the tag.

Clearing a bit of ``CLUSTER_MASK`` removes that cluster. Every outstanding
broadcast stops waiting for it, every acknowledgment owed to it is
cancelled, and everything it sends except a notice is discarded. Software
changes the mask only while ``CTRL.BROADCAST`` is clear.

Malformed flits
~~~~~~~~~~~~~~~

A malformed flit is dropped and sets ``ERR_STATUS.FABRIC_MALFORMED``. A flit
is malformed when:

* its kind is 0 or above 5, its destination is not this cluster, or its
  source is this cluster;
* a bit that its kind sends as zero is set, its scope kind is 7, or an
  acknowledgment has a tag above 7;
* it is a header from a cluster whose previous header still waits for its
  address flit, or an address flit with no header waiting or with another tag;
* it is an acknowledgment for a table entry that is free or is not waiting
  for that cluster's acknowledgment;
* it is an answer from a cluster to which no notice is outstanding.

A flit that is malformed for one of the last three reasons also drops the
header its sender may have waiting. A request whose header and address flit
carry a tag above 7 is not malformed. It is applied like any other and
acknowledged with its tag. Flits that are discarded because their sender
has not answered our notice, or is not in ``CLUSTER_MASK``, are not
malformed.

Where fabric traffic meets
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two clusters broadcast in the same cycle
     - each applies the other's request and acknowledges it, and both
       fences complete
   * - a remote request and a local fence at once
     - the engine takes both, in either order
   * - a cluster is reset with fences of ours unacknowledged by it
     - they are sent again after we answer its notice and counted only when
       the resent copy is acknowledged
   * - a cluster is reset while we still owe it acknowledgments
     - they are never sent, and its queued requests are still applied
   * - a cluster is reset between the two flits of a request
     - its notice drops the waiting header, without an error
   * - a notice arrives from a cluster whose mask bit is clear
     - it is answered

Where requests meet
-------------------

Every case in which requests meet on one address or resource is listed
below with its outcome and the section that states it. Cases whose outcome
is given nowhere else are stated here.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two cores miss the same page at once
     - the order is free. They may share one walk or make two, and each
       gets a legal answer by the rule under Translation
   * - two misses of one core to the same page
     - the later one merges into the earlier one's walk once that has gone
       to walk, else it makes its own L2 lookup (Answers)
   * - a page-table entry changes with no fence
     - the old or the new translation, until a covering fence is
       acknowledged (Translation)
   * - a lookup of a page while a fence on any core covers it
     - the old or the new translation until the acknowledgment, the new
       one for requests accepted after it (Translation)
   * - a fence and an L2 lookup of a page its scope touches
     - the lookup gets the old or the new translation and is answered
       within the bound under Fences, with the fence counted in c (L2
       answers under fences)
   * - a fence and an L2 lookup or a walk of a page its scope does not touch
     - the walk does not restart, the lookup is never sent back, and its
       delay is bounded under Fences (L2 answers under fences). A slice may
       still remove more than the scope asks for (a sweep of a widened
       scope), and the lookup then misses and waits for a walk
   * - a promotion and a lookup of the same page
     - the lookup may hit or miss, and the answer is legal either way
   * - a promotion and a fence that covers it, or an owner retiring in the
       cycle a fence cleans its shadow entry
     - the fence wins and the promotion is dropped (Fences)
   * - a walk in flight or a walk result, and a fence that covers it
     - the walk restarts or the result is dropped, and its requests look
       up L2 again (Fences)
   * - a walk-cache fill and a fence whose scope covers it
     - the fill is dropped (Fences)
   * - promotions of two cores to one L2 set
     - nothing is seen at the ports. The slice makes the second fill wait
       until the first has written its row, and a fill replaces an entry of
       that set which overlaps its page in the same context and core
   * - an A/D update and a write of the same PTE by another hart or cluster
     - the AtomicCompare writes nothing and the walk starts again from the
       root (A/D update)
   * - accesses of two cores that update the same PTE
     - the order is free, and the later compare fails and walks again (A/D
       update)
   * - a squash and an AtomicCompare of the access at the retire pointer
     - the write stands and the access is not answered (A/D update)
   * - a fence and an access that waits for or makes an A/D update
     - a walk in flight restarts and an AtomicCompare already sent
       completes. A parked access walks again from the root at the retire
       pointer in any case (A/D update)
   * - retire and squash in one cycle
     - retire first, then the squash against the new pointer (Retire and
       squash)
   * - a squash and a request presented in the same cycle that it covers
     - the request is not accepted and gets no answer (Core requests)
   * - squash and answer in one cycle for the same request
     - no answer (Answers)
   * - a squash and a promotion of the same ROB index
     - the promotion goes ahead, because a retiring index is never squashed
       (Retire and squash)
   * - an older request hits a shadow entry that a younger one owns, and the
       younger one is squashed
     - the older one owns the entry from its hit, and the entry stays. The
       state matches the run without the younger request unless the source
       slice lost the translation between the two lookups (Retire and
       squash)
   * - a request that hits its own L1 and matches a shadow entry
     - the L1 answers, and the request takes no part in the shadow entry
       (Retire and squash)
   * - a request to a page whose slice is not the source slice of a shadow
       entry for the same translation
     - the request misses the shadow buffer and looks up its own slice or
       walks, and its result becomes a second shadow entry (Retire and
       squash)
   * - every requester of a walk is squashed
     - the walk is dropped, or abandoned with its read discarded, and a
       request that merged at the last moment looks up L2 again (Retire and
       squash)
   * - waiters of one walk
     - answered one per cycle in an order that is free (Answers)
   * - an L2-hit answer, a fence acknowledgment and a walk answer due in one
       cycle
     - the L2-hit answer first, then the acknowledgment, then the walk
       answer (Answers)
   * - an answer of each lane in one cycle
     - both valid, for different requests
   * - fences from several cores at once
     - they join one group, and are answered in an order that is free, each
       exactly once and within the bounds under Fences
   * - a fence of a core with SINVAL forms queued ahead of it
     - it waits for them, one group each (Bounds)
   * - a fence that finds its core's fence queue full
     - refused until an entry frees (Svinval forms)
   * - a request of another cluster and a local fence
     - the engine takes both, in either order (Fabric port)
   * - fabric traffic and a reset of another cluster
     - see Fabric port, Where fabric traffic meets
   * - an AXI ID in use
     - not used again until its response is complete (AXI5 master)
   * - the R and B of an AtomicCompare
     - in either order (AXI5 master)
   * - an APB write and traffic in flight (``CTRL``, ``CLUSTER_MASK``,
       ``LOAD_s``)
     - the new value serves the work that starts after the write (Registers
       document, Control and Switch counter loads)
   * - an APB write and an event or error of the same cycle
     - an error in the cycle of its clear stays set, and an event in the
       cycle of a counter clear is not counted (Registers document)
   * - reset in mid-traffic
     - everything in flight is dropped without an answer (Reset)
   * - an APB transfer whose setup phase ends while the APB port is in
       reset
     - it completes one cycle after reset with the register's value, or
       PSLVERR for an unmapped address (Registers document)

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - non-canonical VA
     - page fault at T+2
   * - invalid or malformed PTE, failed permission check
     - page fault of the access type. The fault is not cached, but the
       translation of a valid leaf is, so a repeated access may take its
       page fault on the hit lane at T+2
   * - the same at the G-stage, or a GPA beyond 50 bits
     - guest-page fault with the GPA, not cached
   * - AXI error on a PTE read or an AtomicCompare
     - access fault (see Translation), sticky error bit
   * - AXI response with no outstanding ID
     - dropped, sticky error bit
   * - APB access to an unmapped address
     - PSLVERR
   * - squash or retire index outside the ROB window
     - protocol assertion

Reset
-----

There is one clock and one reset, so no part of the cluster is reset alone.
Reset clears every valid bit, pointer, counter and state machine, and RAM
contents are never read before they are written. Reset deassertion is
synchronized inside the cluster, so every port starts two cycles after
``rst_ni`` rises. A request presented in the first cycle after that is
accepted. A pulse on ``rst_ni`` that ends before the APB and fabric ports are
in reset (see below) is stretched inside the cluster, and the ports then
start two cycles after the edge at which those ports' outputs go low, so the
whole cluster is reset together however short the pulse.

The cores and the memory behind AXI are reset together with the cluster
(see AXI5 master), so the core and AXI ports go quiet as soon as ``rst_ni``
falls. Every valid and ready output of these ports is low from then until
the ports start, and a transfer that has not completed when reset is
asserted is dropped.

The APB requester and the fabric keep running through a reset of this
cluster, so the APB and fabric ports enter reset only at a clock edge. A
fall of ``rst_ni`` changes ``apb_pready_o``, ``apb_prdata_o``,
``apb_pslverr_o``, ``fabric_tx_valid_o``, ``fabric_tx_data_o`` and
``fabric_rx_ready_o`` only at rising edges of ``clk_i``. Until the ports are
in reset, ``apb_pready_o`` still follows ``apb_psel_i`` and
``apb_penable_i`` as at any other time. The ports take the fall through two
flops, as a reset synchronizer does, so that a fall close to an edge reaches
their outputs only once it has settled. ``apb_pready_o``,
``fabric_tx_valid_o`` and ``fabric_rx_ready_o`` go low at the second rising
edge after the fall, or at the third when the fall comes too close to the
first for it to be seen, and stay low until the ports start. A transfer can
therefore still complete at any edge up to the one at which they go low. An
APB read that completes then returns the register's value from before the
reset, an APB write that completes then has no effect, and a flit taken then
in either direction is lost in the reset. At power-up these outputs are
defined from the second rising edge with ``rst_ni`` low.

A reset in mid-traffic drops every request and fence in flight without an
answer. A reset of another cluster is seen only through its reset notice
(see Fabric port).

Registers
---------

The APB4 register map is given in the Registers document, and the C header
``include/gdt_regs.h`` describes the same map.
