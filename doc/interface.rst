Interface specification
=======================

Gooding-TLB is seen from outside through four core ports, one AXI5 master,
one fabric port and one APB4 port, all on the cluster clock. This document
states what those ports do, well enough to verify the cluster without
reading its RTL. Where two requests meet on one address or resource, it gives
the outcome, or says that the order is free and which outcomes are legal.

Where a later release changes what is seen, the text says so, and
doc/known_issues.rst lists what is not built yet.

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
     - satp, vsatp, hgatp, and SUM and MXR of mstatus and vsstatus
   * - ``axi_aw_*``, ``axi_w_*``, ``axi_b_*``
     - 
     - ``axi_aw_t``, ``axi_w_t``, ``axi_b_t``
     - write and atomic channels, idle in release 1
   * - ``axi_ar_*``, ``axi_r_*``
     - 
     - ``axi_ar_t``, ``axi_r_t``
     - page-table reads
   * - ``fabric_tx_*``, ``fabric_rx_*``
     - 
     - 64 bits
     - inter-cluster invalidations, idle in release 1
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
     - virtual address; rs1 for a fence
   * - ``access``
     - ``access_e``: fetch, load, store, AMO, the hypervisor loads and stores,
       or a fence kind
   * - ``priv``, ``virt``
     - effective privilege and V for this access (MPRV already applied by
       the core)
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
ahead of refused younger requests. One miss entry and one waiter slot are kept
for that request, so it is always accepted within a few cycles once
presented, whatever younger work holds. A core never presents a request that
a squash in the same cycle covers.

Ready is low while reset is asserted and for two cycles after ``rst_ni``
rises (the reset synchronizer), while this core's fence is pending (from its
acceptance until its acknowledgment), and for single cycles in which the
refill lane needs a free slot.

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
same core took the cycle. A lookup whose slice answer is dropped because a
fence overtook it is presented again and counts as three conflicts. With no
conflict, k is zero. While a slice sweeps, k for a lookup to that slice is
bounded as given under Fences. A request whose page is being
looked up in L2 by an earlier request of the same core makes its own lookup,
so it too answers at its own T+8+2k.

A request that misses the slice waits for a walk (or joins a walk already in
flight for the same 4 KiB page, context and need for D) and is answered on
the refill lane when the walk returns, in a cycle that carries no L2-hit
answer. A walk answer has no fixed latency, because it depends on the memory
behind AXI and on the other walks. Waiters of one walk are answered one per cycle, in an order that is
free.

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
     - hit lane at T+2, ``pa`` = ``va[55:0]``; access fault if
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
non-leaf PTE has D, A or U set, when level 0 holds a non-leaf, when a leaf is
a misaligned superpage, or when the leaf has A clear or a store, AMO or HSV
finds D clear (hardware A/D update is not built yet). A 512 GiB leaf is
legal and translates as its 1 GiB part.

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
U. In S-mode or VS-mode a U leaf is allowed only for loads and stores with
SUM set, never for fetches. For V = 0, SUM and MXR are those of mstatus. For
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

An AXI error response on any PTE read gives an access fault.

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
VS-stage and G-stage tables together: a fence covers the request when its
scope covers the VS-stage entry (HFENCE.VVMA) or the G-stage entries the walk
used (HFENCE.GVMA).

Retire and squash
-----------------

ROB indices have a lap bit, so with a 128-entry ROB they count modulo 256.
Index X is retired when it lies behind the retire pointer. Ages are distances
from the retire pointer. A squash with index S squashes every instruction
younger than S; S may be anything from the retire pointer minus one (which
squashes every instruction not yet retired) to the youngest index in flight.
When a retire and a squash arrive in the same cycle, the retire is applied
first and the squash index is judged against the new pointer. An index
outside this window is a protocol error, checked by assertion.

A squashed request gets no answer, and nothing it touched stays behind: the
L1 TLBs, the shadow buffers, the slices, the walk caches and every
replacement state bit end as if it had never been issued.

Fences
------

A fence is a request with a fence access kind. Its ``va`` is rs1 and its
``operand`` is rs2. The core presents it when it reaches the fence in program
order; the cluster starts it once its ROB index equals the retire pointer,
and answers it on the refill lane with ``fence_ack`` set. While a fence is
pending, that core's other requests are refused.

.. list-table::
   :header-rows: 1

   * - kind
     - scope in release 1
   * - SFENCE.VMA x0, x0
     - everything
   * - SFENCE.VMA rs1, x0
     - the page of rs1, every ASID
   * - SFENCE.VMA x0, rs2
     - every entry of ASID rs2 except global ones
   * - SFENCE.VMA rs1, rs2
     - the page of rs1 in ASID rs2, except global ones
   * - SINVAL.VMA
     - as SFENCE.VMA
   * - SFENCE.W.INVAL, SFENCE.INVAL.IR
     - acknowledged at once
   * - HFENCE.VVMA, HFENCE.GVMA, HINVAL
     - guest entries of the VMID (release 3 gives their exact scopes)

An HFENCE.GVMA with rs1 not x0 names a guest physical address (rs1 holds it
shifted right by two). Cached guest translations are indexed by guest VA, so
every guest entry of the VMID is removed. A walk in flight is restarted only
when it has used a G-stage leaf that maps that address, either for a VS-stage
table page or for the final GPA.

A fence cleans every core's TLBs, every slice and every walk in flight, not
only those of the issuing core. After its acknowledgment, no core answers a
request accepted later with a translation in its scope that was read from
memory before the fence was accepted. More invalidation than the scope asks
for is allowed. A fence that was squashed before it started is dropped; one
that is squashed after it started still completes inside the cluster, but is
not answered.

Bounds, measured from the cycle the fence is accepted at the retire pointer
to its acknowledgment, with all eight walks in flight and all shadow buffers
full:

.. list-table::
   :header-rows: 1

   * - fence
     - bound
   * - address-scoped, no other fence in flight
     - 24 cycles
   * - ASID-wide or everything, no other fence in flight
     - 300 cycles
   * - any fence behind one group already in flight
     - 48 cycles

Slices acknowledge a wide fence when its scope is in their filter and sweep
afterwards. A sweep takes the banks for sixteen cycles out of every twenty,
so a sweeping slice admits one lookup per twenty-cycle window, shared fairly
among the cores. A lookup to a sweeping slice loses the window it arrives
in, then waits for at most four windows (one per core) for each lookup of
its own core that is ahead of it for that slice, and for itself. With n
older lookups of the same core waiting for that slice (n is at most 7), it is
answered by T + 8 + 20 * (1 + 4 * (n + 1)), so k is at most 10 + 40 * (n + 1):
T+108 and k = 50 when it is its core's only lookup to that slice, T+668 and
k = 330 at worst.

AXI5 master
-----------

Page-table reads are single beats: ``len`` 0, ``size`` 3 (8 bytes),
``burst`` INCR, any of the eight IDs, at most one read outstanding per ID.
``aruser[0]`` is set for a speculative walk read: it is clear only when the
walk's oldest requester is at its ROB head or has its speculative flag clear.
``arprot`` is 3'b001 (privileged data). ``arcache`` is 4'b1111 for a
non-speculative read and 4'b1011 (no allocate) for a speculative one, so the
cluster cache serves a speculative read without allocating. An R beat whose ID
is not outstanding is dropped and sets the sticky error bit. An error
response (SLVERR or DECERR) gives an access fault to every request waiting on
that walk and sets a sticky error bit. The AW and W channels keep valid low
and B keeps ready high in release 1. The memory side of AXI is reset with the
cluster, so no read from before a reset returns after it. ``rready`` is high
whenever the cluster is out of reset.

Fabric port
-----------

Idle in release 1: ``fabric_tx_valid_o`` and ``fabric_rx_ready_o`` stay low.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two cores miss the same page at once
     - order is free; they may share one walk or make two; each gets a legal
       answer
   * - a page-table entry changes with no fence
     - the old or the new translation, until a covering fence is acknowledged
   * - a request on one core while another core's fence is in flight
     - old or new translation until the acknowledgment, new only after
   * - a promotion and a lookup of the same page
     - the lookup may hit or miss; the answer is legal either way
   * - retire and squash in one cycle
     - retire first, then the squash against the new pointer
   * - squash and answer in one cycle for the same request
     - no answer
   * - fences from several cores at once
     - answered in an order that is free, each exactly once, each within
       the bounds above
   * - an answer of each lane in one cycle
     - both valid, for different requests

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - non-canonical VA
     - page fault at T+2
   * - invalid or malformed PTE, failed permission check
     - page fault of the access type, not cached
   * - the same at the G-stage, or a GPA beyond 50 bits
     - guest-page fault with the GPA, not cached
   * - AXI error on a PTE read
     - access fault for every waiter, sticky error bit
   * - AXI response with no outstanding ID
     - dropped, sticky error bit
   * - APB access to an unmapped address
     - PSLVERR
   * - squash or retire index outside the ROB window
     - protocol assertion

Reset
-----

There is one clock and one reset. While ``rst_ni`` is low every valid and
ready output is low, and no transfer is accepted on any port. Reset clears
every valid bit, pointer, counter and state machine; RAM contents are never
read before they are written. Reset deassertion is synchronized inside the
cluster, so the ports start two cycles after ``rst_ni`` rises. A request
presented in the first cycle after that is accepted. A reset in mid-traffic
drops every request in flight without an answer.

Registers
---------

The APB4 register map is given in doc/registers.rst, and the C header
include/gdt_regs.h describes the same map.
