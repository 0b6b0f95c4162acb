Registers
=========

The register block sits on the APB4 port and runs on the cluster clock. Every register is 32 bits wide and word aligned, and address bits 1 and 0 are ignored. A transfer completes in its first access cycle, without wait states. The block decodes the address in the setup phase and returns the value the register had in that cycle, and a write takes effect at the end of the access phase. PSTRB selects the byte lanes a write changes, and PPROT is not checked. An access to an address that is not in the map below completes with PSLVERR, reads as zero and changes nothing. A write to a read-only register is ignored without an error.

PREADY around a reset, and what a transfer that completes as reset is asserted returns, are given in the interface specification under Reset. The block is held in reset from the edge at which PREADY goes low until the ports start, two cycles after ``rst_ni`` rises (the reset synchronizer). It misses a setup phase that ends at any edge in that time, so it decodes that transfer in its first cycle out of reset and completes it in the cycle after, with the same data and PSLVERR as any other transfer. Only such a transfer sees wait states.

The C header ``include/gdt_regs.h`` gives the same offsets, fields and reset values.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 18 40

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4754_0101
     - block identifier and version
   * - 0x004
     - ``CONFIG``
     - RO
     - see below
     - cluster number strap and build sizes
   * - 0x008
     - ``CTRL``
     - RW
     - 0x0000_0000
     - control bits and the counter clear
   * - 0x00C
     - ``CLUSTER_MASK``
     - RW
     - 0x0000_0000
     - clusters present on the fabric
   * - 0x010
     - ``ERR_STATUS``
     - W1C
     - 0x0000_0000
     - sticky error bits
   * - 0x014
     - ``FENCE_COUNT``
     - RO
     - 0x0000_0000
     - scopes the shootdown engine sent down the tree
   * - 0x018
     - ``FABRIC_STATUS``
     - RO
     - 0x0000_0000
     - reset notice state and outstanding broadcasts of the fabric port
   * - 0x040 + 4s
     - ``LOAD_s``
     - RW, clamped
     - tree table
     - counter loads of switch s, for s below the number of switches
   * - 0x100 + 0x20 * c + 4 * e
     - ``EVENT_c_e``
     - RO
     - 0x0000_0000
     - event counter e of core c, for e from 0 to 5

Offsets 0x01C to 0x03C, the ``LOAD_s`` words past the last switch, and the ``EVENT`` words 6 and 7 of each core and past the last core are unmapped.

ID and CONFIG
-------------

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Value
   * - ``ID``
     - 31:16
     - ``PART``
     - 0x4754
   * - ``ID``
     - 15:8
     - ``MAJOR``
     - 1
   * - ``ID``
     - 7:0
     - ``MINOR``
     - 1
   * - ``CONFIG``
     - 3:0
     - ``CLUSTER``
     - the cluster number strap, read live
   * - ``CONFIG``
     - 11:8
     - ``CORES``
     - 4 (2 in the formal build)
   * - ``CONFIG``
     - 15:12
     - ``SLICES``
     - 4 (1 in the formal build)
   * - ``CONFIG``
     - 19:16
     - ``SWITCHES``
     - 9 (4 in the formal build)

Control
-------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``SHARED_IDS``
     - RW
     - 0
     - ASIDs and VMIDs are cluster-wide, so translations are shared between cores
   * - 1
     - ``AD_HARDWARE``
     - RW
     - 0
     - the cluster sets A and D in memory by AtomicCompare. When clear, a clear A or D bit is a page fault. A walk follows the value it had when the walk started
   * - 2
     - ``BROADCAST``
     - RW
     - 0
     - local fences are also sent to the clusters in ``CLUSTER_MASK``
   * - 8
     - ``CLEAR_EVENTS``
     - WO
     - 0
     - writing 1 clears ``FENCE_COUNT`` and every ``EVENT`` counter. It reads as 0

Bits 0 to 2 change only when PSTRB[0] is set, and ``CLEAR_EVENTS`` acts only when PSTRB[1] is set. The other bits read as zero and ignore writes.

A control bit is used from the cycle after the write, by the work that starts from then on. ``SHARED_IDS`` is taken by each L2 lookup in the cycle the slice admits it, by each walk request when it is made, for the walks it may join, and by each lookup of an L1 TLB, a shadow buffer or a walk cache in its own cycle. Entries keep the core tag they were made with. Software sets it only when every ASID and VMID in use, by work already under way too, means one address space on every core. After ``SHARED_IDS`` is set, every core can hit entries that another core made before, and after it is cleared each core again hits only its own. ``AD_HARDWARE`` is taken when a walk gets its context. ``BROADCAST`` is taken when a local fence's scope reaches the fabric port, so a fence already in flight when the bit changes may or may not be broadcast. Either way it is answered as usual.

``CLUSTER_MASK`` bit n is set when cluster n is present on the fabric. Bits 15:0 are writable by byte lane, and bits 31:16 read as zero. The bit of this cluster's own number reads back as written, and the fabric port ignores it. When a bit is set, the fabric port sends a reset notice to that cluster and discards everything from it until it has answered. When a bit is cleared, the port forgets that cluster. Everything from it is discarded without an error, no broadcast waits for its acknowledgment any longer, and every acknowledgment owed to it is cancelled, so software clears a bit only for a cluster that has been reset or no longer waits for acknowledgments. Because the mask resets to zero, software sets it after every cluster reset, and that is what sends the notices.

Fabric status
-------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``SYNCED``
     - bit n is set when cluster n is present and has answered this cluster's reset notice
   * - 20:16
     - ``OUTSTANDING``
     - broadcast fences still waiting for an acknowledgment from a present cluster (0 to 8)

The other bits read as zero. A local fence is broadcast only to the present clusters, and the engine starts a group of local fences only while at least four of the eight broadcast entries are free.

Error status
------------

Each bit is set by a one-cycle event and stays set until software writes 1 to it (with PSTRB[0]). An event in the cycle of its clear leaves the bit set, so no event is lost. An AXI response in cycle T is seen by a read whose setup phase is in cycle T + 2 or later, and a malformed flit taken in cycle T by one whose setup phase is in T + 3 or later.

.. list-table::
   :header-rows: 1

   * - Bit
     - Field
     - Set by
   * - 0
     - ``AXI_UNEXPECTED_ID``
     - an AXI response whose ID has no outstanding request (the response is dropped)
   * - 1
     - ``AXI_RESPONSE``
     - an AXI error response on a PTE read or AtomicCompare
   * - 2
     - ``FABRIC_MALFORMED``
     - a malformed fabric message (the message is dropped)

Switch counter loads
--------------------

Each output of an invalidation switch arbitrates between its two inputs, and its counter load is the number of turns the stronger input can win before the weaker one goes. ``LOAD_s`` holds the loads of switch s, one byte lane per output: bits 3:0 for the parent output (``PARENT``), bits 11:8 for the left output (``LEFT``) and bits 19:16 for the right output (``RIGHT``). The other bits read as zero.

The reset value of each load is the tree table's. A write stores the whole byte of its lane clamped to the range from 1 to twice the reset value (at most 15), so writing 0 gives 1 and writing 0xFF gives the limit. The block reads back the clamped value, and the switch uses it from the next cycle. The limit exists because a load is also how long the weaker input may wait at that output. A large override would stretch every wait on the way to the engine, and the shootdown bounds of the specification are stated for the table values. Twice the table value keeps the extra wait at each switch to at most the table value.

Reset values and limits of the release build:

.. list-table::
   :header-rows: 1

   * - Switch
     - Reset word
     - ``PARENT`` reset / limit
     - ``LEFT`` reset / limit
     - ``RIGHT`` reset / limit
   * - 0, 1, 2, 4
     - 0x0003_0202
     - 2 / 4
     - 2 / 4
     - 3 / 6
   * - 3, 5, 6, 7, 8
     - 0x0002_0201
     - 1 / 2
     - 2 / 4
     - 2 / 4

The formal build has switches 0 to 3 only, with the reset word 0x0003_0202 for switch 0 and 0x0002_0201 for switches 1 to 3.

Event counters
--------------

Every counter is 32 bits wide and wraps to zero. ``BANK_CONFLICTS`` adds the number of conflicts of each cycle, and every other counter adds one per cycle in which its event is signalled. ``CTRL.CLEAR_EVENTS`` clears all of them at once, and an event in the cycle of the clear is not counted.

The miss handler signals the conflicts of a cycle one cycle later, to keep the slices' late ready off the counter path, and the shootdown engine registers its event for the same reason. So a read sees ``BANK_CONFLICTS`` and ``FENCE_COUNT`` up to one cycle behind the other counters, and a clear drops their events of the cycle before it instead of those of its own cycle. Once the events have stopped for a cycle, the counts are exact.

.. list-table::
   :header-rows: 1

   * - e
     - Offset in the core's block
     - Name
     - Counts
   * - 0
     - 0x00
     - ``L1_HITS``
     - lookups answered from the ITLB or DTLB
   * - 1
     - 0x04
     - ``SHADOW_HITS``
     - lookups answered from the shadow buffer
   * - 2
     - 0x08
     - ``L2_HITS``
     - lookups answered by an L2 slice
   * - 3
     - 0x0C
     - ``BANK_CONFLICTS``
     - conflicts of the core's slice lookups, the sum of k over its lookups (see
       below)
   * - 4
     - 0x10
     - ``WALKS``
     - walk requests sent to the walk scheduler
   * - 5
     - 0x14
     - ``FENCES``
     - fences the core sent to the shootdown engine

For example, the L2 hits of core 2 are at 0x100 + 0x40 + 0x08 = 0x148.

``FENCE_COUNT`` adds one for every scope the shootdown engine sends down the invalidation tree, that is one for each fence other than SFENCE.W.INVAL and SFENCE.INVAL.IR and one for each request received from another cluster. ``FENCES`` of a core counts every fence it sent to the engine, SFENCE.W.INVAL and SFENCE.INVAL.IR included.

``BANK_CONFLICTS`` counts the k of the core port's L2-hit latency T+8+2k, summed over every lookup of the core, whether or not the lookup ends in an L2 hit. A lookup adds one for every presentation cycle it loses (the slice refused it, an older retry of the same core took the cycle, even one whose requests were squashed in the cycle before, or an older lookup of the core still waited to present in the other cycle parity) and three when a fence whose scope touches its page overtakes its slice answer, since it is then presented again. A lookup stops counting in the cycle after its last waiter is squashed. For example, a lookup refused once and then overtaken by a fence adds four.
