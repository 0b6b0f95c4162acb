Invalidation tree
=================

The invalidation tree carries fence scopes from the shootdown engine to the
ten leaves of the cluster (four core TLBs, four L2 slices, the walker and the
fabric port) and carries their acknowledgments back. It is a binary tree of
three-port switches in the style of Jeang, Jou and Huang, "A Binary Tree Based
Methodology for Designing an ASNOC". We keep their switch (section 3.5) and
their way of placing the leaves (section 3.3), and drop their asynchronous
link controllers, so the whole tree runs on the cluster clock.

The engine sits on the parent port of switch 0. Because the tree is acyclic
and both the engine and every leaf take what reaches them in every cycle, the
tree cannot deadlock.

Switch
------

A switch (``gdt_inv_switch``) has a parent, a left and a right port. Each
port has an input with a one-flit buffer and an output that feeds the input
buffer of the next switch, or a leaf. A flit is a whole message
(``inv_flit_t``), so a buffer never holds part of one. An input buffer takes a
new flit in the cycle its old one leaves, so a link moves one flit per cycle
and each switch adds exactly one cycle.

Flits are routed as follows.

============  ===========  ==============================================
Kind          Arrives on   Leaves on
============  ===========  ==============================================
FlitScope     parent       both children (a broadcast)
FlitAck       a child      parent
FlitFrame     parent       the child whose leaf mask holds ``leaf``
FlitFrame     a child      the other child if its mask holds ``leaf``,
                           otherwise the parent
============  ===========  ==============================================

A broadcast copy may leave on one side before the other. The parent buffer
remembers which copy has gone and frees only when both have. Frames carry a
request received from another cluster up from the fabric port to the engine,
and the engine's answer back down to the fabric port.

Each output can be wanted by two inputs: the parent output by the two
children, and a child output by the parent and the other child. The input with
the larger configured traffic ratio is the stronger one (on a tie, the parent
before the left child before the right child). When both inputs want the
output in a cycle where it can move a flit, that is a competition. The
stronger input wins until it has won ``count_load`` competitions in a row, then
the weaker input wins the next one and the count starts again. The paper loads
a counter with the load and counts it down. We count the stronger input's wins
up and compare them with the load instead, so a new load written through the
registers applies at once and never lets the weaker input wait longer than
the load in force. An output with only one input wanting it serves that input
and leaves the count alone.

So the weaker input waits at most ``count_load`` competitions and the stronger
one at most one. Every output of the tree feeds either a switch buffer or a
sink that is always ready, so in the tree these bounds are also bounds in
cycles. The load of each output comes from the package table at reset, and the
register block can override it within its clamp.

An output re-arbitrates every cycle. It keeps valid high until a flit is
taken, but it may offer the other input's flit while the next buffer is full.
That buffer simply takes whatever is offered when it has room, so no flit is
lost or sent twice.

Ports of ``gdt_inv_switch``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================================  =====  ==========================================
Port                               Dir    Meaning
=================================  =====  ==========================================
``count_load_i[3]``                in     load of the parent, left and right output
``down_valid_i/ready_o/flit_i``    in     parent input
``up_valid_o/ready_i/flit_o``      out    parent output
``left_valid_o/ready_i/flit_o``    out    left output
``left_valid_i/ready_o/flit_i``    in     left input
``right_valid_o/ready_i/flit_o``   out    right output
``right_valid_i/ready_o/flit_i``   in     right input
=================================  =====  ==========================================

The parameters are the two leaf masks and the three input ratios. Ready
outputs stay low while ``rst_ni`` is low and for the first cycle after it.

Placing the leaves
------------------

The paper joins first the two groups that exchange the most traffic, and adds
up a joined group's traffic to the others. In our tree every message runs
between a leaf and the engine, and leaves never talk to each other, so that
rule has nothing to choose by. What matters is the traffic each leaf exchanges
with the root, and the Huffman rule that the paper builds on places it: join
the two groups with the least expected traffic first, and give the joined
group their sum. Heavy leaves then end up near the root. On a tie, a leaf goes
before a joined group, and then the lower number goes first.

Expected traffic per fence is one scope down and one acknowledgment up for
every leaf. The fabric leaf also carries the requests of other clusters up
and their answers down, which we count as two more flits each way.

==========================  ====  ==  ======
Leaf                        Down  Up  Weight
==========================  ====  ==  ======
core 0 to 3 (leaves 0-3)    1     1   2
slice 0 to 3 (leaves 4-7)   1     1   2
walker (leaf 8)             1     1   2
fabric port (leaf 9)        3     3   6
==========================  ====  ==  ======

The pairing steps for the release configuration are:

====  ===================================  ==============  ======
Step  Joined groups (weights)              Switch          Weight
====  ===================================  ==============  ======
1     core 0 (2) and core 1 (2)            6               4
2     core 2 (2) and core 3 (2)            7               4
3     slice 0 (2) and slice 1 (2)          8               4
4     slice 2 (2) and slice 3 (2)          3               4
5     walker (2) and switch 6 (4)          4               6
6     switch 7 (4) and switch 8 (4)        5               8
7     switch 3 (4) and fabric (6)          1               10
8     switch 4 (6) and switch 5 (8)        2               14
9     switch 1 (10) and switch 2 (14)      0               24
====  ===================================  ==============  ======

Switches are numbered breadth first from the root. The first group of a step
is the left child. The result is::

                             engine
                               |
                           switch 0
                   +-----------+-----------+
               switch 1                switch 2
              +---+----+          +-------+--------+
          switch 3   fabric   switch 4          switch 5
          +--+---+            +--+---+        +----+-----+
      slice 2  slice 3    walker  switch 6  switch 7   switch 8
                                  +--+--+   +--+--+    +--+---+
                              core 0 core 1 core 2 core 3 slice 0 slice 1

The depth of a leaf is the number of switches between it and the engine, and
it is also the number of cycles a scope takes to reach it from the root
buffer.

=========================================  =====
Leaves                                     Depth
=========================================  =====
fabric port                                2
slice 2, slice 3, walker                   3
core 0 to 3, slice 0, slice 1              4
=========================================  =====

The ratio of an input is the traffic it carries per fence: the parent input
carries the scopes of every leaf below, a child input the acknowledgments of
its subtree. A load is the ceiling of the larger ratio over the smaller for the
two inputs that meet at that output.

======  ======  ====  =====  ============  ==========  ===========
Switch  Parent  Left  Right  Parent load   Left load   Right load
======  ======  ====  =====  ============  ==========  ===========
0       12      5     7      2 (right)     2           3
1       5       2     3      2 (right)     2           3
2       7       3     4      2 (right)     2           3
3       2       1     1      1 (left)      2           2
4       3       1     2      2 (right)     2           3
5       4       2     2      1 (left)      2           2
6 to 8  2       1     1      1 (left)      2           2
======  ======  ====  =====  ============  ==========  ===========

The parent output's stronger input is given in parentheses. On the child
outputs the parent input is always the stronger.

The formal configuration has two cores, one slice, the walker and the fabric
port. Its steps join core 0 and core 1 (switch 2), slice 0 and the walker
(switch 3), those two groups (switch 1), and finally the fabric port with the
rest (switch 0). The fabric port is at depth 1 and the other four leaves at
depth 3.

``rtl/pkg/gen_tree_table.py`` computes both tables and writes
``gdt_tree_table.svh``. The tree module (``gdt_inv_tree``) places its switches
from the table alone, so a new table needs no change to the RTL.

Latency of a fence
------------------

The engine launches a group in the cycle after it accepts the first fence,
and the root switch takes the first scope in that cycle. The table below
follows one address-scoped fence through an idle tree, with leaves that
acknowledge in the cycle after they receive the last scope (the leaf models of
the engine testbench, and the fabric port itself).

=====  ====================================================================
Cycle  Event
=====  ====================================================================
0      the engine accepts the fence
1      the group is launched and the root switch takes its scope
3      the fabric port receives the scope
4      slices 2 and 3 and the walker receive it
5      the cores and slices 0 and 1 receive it
6      the fabric port's acknowledgment reaches the engine
8-16   the other nine acknowledgments reach the engine, one per cycle
17     ``fence_done_o``
=====  ====================================================================

The ten acknowledgments have to pass the root one at a time, so cycles 7 to
16 are set by the root's parent output and not by the depth. Each further
fence in the same group adds one cycle on the down link. If every leaf needs
A cycles instead of one to acknowledge, the whole timeline moves by A - 1.

The engine testbench measured these figures in ``make test``
(``engine_latency_1`` and ``engine_latency_formal_2``):

====================================  ====================
Case                                  Cycles at the engine
====================================  ====================
one fence, tree idle                  17
four fences from four cores at once   20 each
formal configuration, one fence       12
formal configuration, two at once     13 each
====================================  ====================

The core's own request and answer stages take two cycles each, so the
engine gets 20 of the 24 cycles of the address-scoped bound. A single fence
meets that share with three cycles to spare, and four fences that arrive
together land exactly on it, so any leaf that takes longer than one cycle to
acknowledge pushes them over. The figures at the core ports are in the
README (Measured results). A fence that arrives while a group is in flight
waits for that group to finish, and the engine testbench holds it to twice
the share of a full group (46 cycles at the engine). With four cores fencing
continuously the longest answer took 33 cycles (``engine_full_queue_3``).

Verification
------------

The switch testbench drives random traffic into all three inputs with random
backpressure on all three outputs, for four sets of ratios and every load from
1 to 15 on every output. A scoreboard keeps the flits each input owes each
output and checks every flit that leaves, so a lost, duplicated or misrouted
flit fails. It also counts the competitions on each output and fails if the
weaker input loses more in a row than the load allows, or the stronger input
loses two in a row. The switch itself asserts the same bounds and the buffer
rules.

The tree testbench sends scopes and frames down from the root while every leaf
sends acknowledgments and frames up, for both configurations. Every leaf must
receive every scope exactly once and in order, and every acknowledgment must
reach the root. Before the random traffic, one scope into the idle tree must
reach each leaf after exactly its depth in cycles, where the depth is
recomputed from the table's node lists.

The engine testbench connects the engine, the tree, the fabric port and leaf
models. Its reference model checks that a group holds exactly the fences
waiting at launch, that each scope carries the next epoch and the last one is
marked, that each leaf acknowledges once per group, and that every fence is
answered once, after all acknowledgments and within two cycles of the last.
It measures the figures above, and runs a full fence queue while frames climb
beside the acknowledgments.

=============================  ==============================================
Test                           What it covers
=============================  ==============================================
``switch_*``                   ratios, every load, backpressure, reset
``tree_release_*``             release tree, broadcasts, acks, frames, depths
``tree_formal_*``              the same on the formal tree
``engine_latency_*``           one fence and simultaneous fences, both trees
``engine_full_queue_*``        every core fencing, frames beside the acks
``engine_random_*``            random arrivals, slow leaves, resets
``engine_fabric_model_9``      a slow fabric leaf in place of the port
=============================  ==============================================
