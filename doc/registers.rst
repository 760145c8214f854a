Registers
=========

You configure the network through one APB4 slave port on the network clock
(``clk_noc``). The port is served by ``cld_cfg``, which holds the global
registers itself and reaches the registers inside every router and initiator
interface over a registered configuration tree (see Configuration tree). Registers are 32 bits wide and word
aligned. The C header ``sw/cld_regs.h`` describes the whole map for software.

Address map
-----------

``PADDR`` is 24 bits wide. Bits [23:20] select the space.

.. list-table:: Address spaces
   :header-rows: 1

   * - PADDR[23:20]
     - Space
     - Decoding
   * - 0
     - Global registers
     - Offset in PADDR[5:0]. PADDR[19:6] must be zero.
   * - 1
     - Node registers
     - Node in PADDR[17:12], offset in PADDR[11:0]. PADDR[19:18] must be zero.

A node's registers therefore start at ``0x100000 + 0x1000 * node``, where the
node id is y times the mesh width plus x. An access completes with PSLVERR
when its address is in no space, when PADDR[1:0] is not zero, when it names a
global offset that is not listed below, or when no unit answers for the node
and offset. This includes nodes covered by a region and node numbers past the
mesh. A read that completes with PSLVERR returns 0.

APB transfers
-------------

Every transfer takes the same time. It has one setup cycle and 3+2D access
cycles, with PREADY high in the last access cycle, where D is the depth of
the configuration tree. In the default 8x8 configuration D is 5, so a
transfer has 13 access cycles and the port inserts 12 wait states. In the
4x4 configuration (``CldSmallCfg``) D is 3 and a transfer has 9 access
cycles. PREADY, PRDATA and PSLVERR are driven from registers. PRDATA is 0
outside the PREADY cycle and on writes. PSTRB and PPROT are ignored, and every
write updates the whole register.

The moment at which a transfer takes effect depends on its target.

.. list-table:: Timing of one transfer
   :header-rows: 1

   * - Target
     - Takes effect
   * - Global register, read
     - The value is taken at the end of the setup cycle
   * - Global register, write
     - The register changes at the end of the PREADY cycle
   * - Node register
     - The request leaves ``cld_cfg`` in the first access cycle and reaches
       every node in access cycle D+1, and the node acts at its end

A write to a read-only global register is ignored and completes without
PSLVERR. Note that a read issued in the cycle after a write's PREADY cycle
already sees the written value.

Global registers
----------------

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0xCA1D_0100
     - Block identifier
   * - 0x004
     - CONFIG
     - RO
     - see below
     - Build-time sizes
   * - 0x008
     - CTRL
     - RW
     - 0x1
     - [0] DRAIN
   * - 0x00C
     - STATUS
     - RO
     - see below
     - [0] DRAINED
   * - 0x010
     - PATIENCE
     - RW
     - 0x10
     - [7:0] cycles a head waits for an adaptive VC before it requests escape.
       Values below 6 let a head fall back while a five-flit packet ahead of
       it is about to free the adaptive VC.
   * - 0x014
     - IRQ_STATUS
     - W1C, [2] RO
     - 0x0
     - Interrupt causes
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0x0
     - [2:0] enable of each IRQ_STATUS bit
   * - 0x01C
     - ROUTE_ERR
     - RO, any write clears
     - 0x0
     - First route error
   * - 0x020
     - UNROUTE
     - RO, any write clears
     - 0x0
     - First unroutable destination

Bits not listed read as 0.

.. list-table:: CONFIG fields
   :header-rows: 1

   * - Bits
     - Field
     - Default build
   * - [3:0]
     - Mesh width
     - 8
   * - [7:4]
     - Mesh height
     - 8
   * - [10:8]
     - Number of regions
     - 2
   * - [21:16]
     - Number of tiles
     - 56

.. list-table:: IRQ_STATUS fields
   :header-rows: 1

   * - Bit
     - Field
     - Set by
   * - 0
     - Route error
     - Every route error that reaches ROUTE_ERR, logged or counted as overflow
   * - 1
     - Unroutable destination
     - Every event that reaches UNROUTE, logged or counted as overflow
   * - 2
     - Latency
     - Read only. OR of every initiator interface's LAT_STATUS bits.

Writing 1 to bit 0 or 1 clears it. If an event arrives in the cycle the clear
takes effect, the bit stays set.

.. list-table:: ROUTE_ERR fields
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - Valid
   * - [1]
     - Overflow
   * - [7:2]
     - Node that sank the packet
   * - [10:8]
     - Input port of the packet at that node
   * - [16:11]
     - Destination node
   * - [19:17]
     - Destination port
   * - [20]
     - Class (1 = response)

.. list-table:: UNROUTE fields
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - Valid
   * - [1]
     - Overflow
   * - [7:2]
     - Source node
   * - [13:8]
     - Destination node
   * - [16:14]
     - Destination port

Ports are numbered north 0, east 1, south 2, west 3 and local 4.

Node registers
--------------

The router and the initiator interface at a node decode the node's block.
Node registers are reset only by ``rst_noc_n``.

.. list-table:: Node registers
   :header-rows: 1

   * - Offset
     - Name
     - Owner
     - Access
     - Reset
     - Contents
   * - 0x000 + 4 * d
     - TABLE[d]
     - router
     - RW
     - 0x0
     - Routing-table entry for destination node d
   * - 0x400
     - NI_CTRL
     - initiator
     - RW
     - 0xF0
     - [0] express enable, [7:4] QoS threshold
   * - 0x404
     - BUCKET_RATE
     - initiator
     - RW
     - 13
     - [7:0] express tokens added per cycle, in 1/256 flit
   * - 0x408
     - BUCKET_DEPTH
     - initiator
     - RW
     - 4
     - [3:0] token bucket depth in flits
   * - 0x40C
     - LAT_READ_MAX
     - initiator
     - RO, any write clears
     - 0x0
     - [15:0] largest read latency seen, network cycles, saturating
   * - 0x410
     - LAT_WRITE_MAX
     - initiator
     - RO, any write clears
     - 0x0
     - [15:0] largest write latency seen, network cycles, saturating
   * - 0x414
     - LAT_THRESHOLD
     - initiator
     - RW
     - 0xFFFF
     - [15:0] latency above which LAT_STATUS is set
   * - 0x418
     - LAT_STATUS
     - initiator
     - W1C
     - 0x0
     - [0] a read exceeded LAT_THRESHOLD, [1] a write did
   * - 0x800 + 0x20 * r + 4 * e
     - AP_TABLE[r][e]
     - initiator
     - RW
     - e mod A(r)
     - [3:0] access point of region r for addresses whose bits [9:7] equal e

A(r) is the number of access points of region r. AP_TABLE exists for every
region r below the number of regions and every e from 0 to 7. A write of a
value at or above A(r) completes with PSLVERR and leaves the entry unchanged.
Only bits [3:0] are compared with A(r), and the other bits of the write are
ignored.

A request is express when NI_CTRL[0] is set and its AxQOS is at or above the
QoS threshold. The interface drives its latency interrupt when either
LAT_STATUS bit is set.

.. list-table:: TABLE[d] fields (``cld_pkg::cld_table_entry_t``)
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - Request class valid
   * - [3:1]
     - Request escape port
   * - [4]
     - Response class valid
   * - [7:5]
     - Response escape port
   * - [11:8]
     - Adaptive port mask (bit 8 north, 9 east, 10 south, 11 west)

The contents of the tables are not checked by the hardware. Tables that you
write must keep these rules, which the reference model's table builder checks
for the tables it builds:

- For each class, the escape ports of that class's valid entries form an
  acyclic channel dependency graph. The two classes may use different escape
  ports in one entry.
- Every router that a class can reach towards a destination, through adaptive
  masks and that class's own escape ports, has an entry valid for that class.
- An adaptive mask port leads to a live neighbour one hop closer to the
  destination, around the regions, and that neighbour's entry is valid for
  every class valid at the router.
- A packet has at most five flits (``cld_pkg::MaxPacketFlits``).

Draining and table writes
-------------------------

CTRL.DRAIN is set at reset. While it is set, no interface starts a new request
packet, and responses to requests already in the network still flow. STATUS
reads 1 once every node has seen DRAIN and is idle. To rewrite routing or
access-point tables, you take these steps:

#. Write 1 to CTRL.
#. Read STATUS until DRAINED is 1.
#. Write the TABLE and AP_TABLE entries.
#. Write 0 to CTRL. The nodes see DRAIN clear, and may inject again, from
   the (D+1)th cycle after the write's PREADY cycle.

A write to a node offset from 0x000 to 0x3FF or from 0x800 to 0xFFF is
refused with PSLVERR unless STATUS.DRAINED is 1 in the transfer's setup cycle.
A refused write never reaches the configuration bus. Reads of these offsets,
and writes to the other node registers, are always allowed.

DRAINED is built from the nodes' idle signals, which return through the
configuration tree D cycles late, and it counts them only once DRAIN has had
time to reach every node. An idle signal from before, when an interface may
still have started a packet, never counts. The exact rule, which a testbench
can check cycle by cycle, is this. STATUS.DRAINED is 1 in cycle c if and only
if CTRL.DRAIN is 1 in each of the cycles c-(2D+2) to c and every node's idle
signal is high in cycle c-D. At 8x8 these are the cycles c-12 to c and the
cycle c-5. DRAINED therefore drops in the cycle in which DRAIN is cleared,
and it reads 1 no earlier than the (2D+3)th cycle after the PREADY cycle of a
write that sets DRAIN. Cycles before ``cld_cfg`` leaves reset do not count, so
after a network reset DRAINED reads 0 in the first 2D+2 cycles out of reset
(see Reset).

Error logs
----------

A router reports a route error when it sinks a packet at an unroutable entry.
An initiator interface reports an unroutable destination when it answers a
request with DECERR because its router has no valid entry for the
destination. Each report is a one-cycle pulse, and several nodes can report
in one cycle. The reports travel to ``cld_cfg`` through the configuration
tree, and every node is at the same depth, so the reports of one cycle arrive
together. Each log handles the reports of one cycle as follows:

* If the log is empty, it takes the report of the lowest-numbered node and
  sets overflow when other nodes reported in the same cycle.
* If the log is already valid, it keeps its contents and sets overflow.

In the stream build, the tile endpoint and the access points of one node can
report in the same cycle. The node's report is then the tile endpoint's, or
else that of its lowest-numbered access point, and the other reports count as
reports of other nodes, so an empty log takes the node's report and sets
overflow.

A report reaches its log at the end of the Dth cycle after its pulse. Any
write to ROUTE_ERR or UNROUTE clears that log at the end of the write's PREADY
cycle. A report that reaches the log in that same cycle is logged after the
clear.

Interrupt
---------

``irq_o`` is a registered level. In each cycle it equals the OR of
IRQ_STATUS AND IRQ_ENABLE in the cycle before. The latency bit of IRQ_STATUS
follows the OR of the interfaces' interrupt outputs D cycles later, both when
it rises and when it falls. An interface clears LAT_STATUS at the end of
access cycle D+1 of the write, so the latency bit falls in the last cycle
before that write's PREADY cycle and ``irq_o`` falls in the PREADY cycle, if
no other interface holds its interrupt. A read that follows the write sees
the bit clear.

Configuration tree
------------------

``cld_cfg`` reaches the nodes through a quad tree of registered stages, and
every node is a leaf at the same depth D. The tree carries the request out
to the nodes and the combined status of the nodes back to ``cld_cfg``, one
register per level each way, and it also carries the release of the network
reset. No register-to-register hop of the tree is longer than two tiles.

.. list-table:: Levels of the tree
   :header-rows: 1

   * - Level
     - Stage
     - Covers
     - Placed at
   * - 0
     - Node stage (``cld_node_status``), at every node position
     - One node
     - Beside the router, or in the region for a position under a region
   * - 1
     - Quad (``cld_cfg_stage``)
     - 2x2 node positions
     - Middle of the quad
   * - 2
     - Quarter (``cld_cfg_stage``), in meshes wider or taller than 4
     - 4x4 node positions
     - Middle of the quarter
   * - top
     - Root (``cld_cfg_stage``)
     - The whole mesh
     - Middle of the die, beside ``cld_cfg``
   * - between root and quarter
     - Repeater (``cld_cfg_stage`` with one child), on each of the four
       four-tile hops
     - One quarter
     - Half way between the middle of the die and the quarter

A stage at level k covers the node positions x from bx·2^k to bx·2^k+2^k-1
and y from by·2^k to by·2^k+2^k-1. Its children are, in this order, the
south-west, south-east, north-west and north-east blocks of the level below,
and a child outside the mesh is tied to an idle status.

.. list-table:: Tree depth D
   :header-rows: 1

   * - Configuration
     - Mesh
     - Stages from ``cld_cfg`` to a node
     - D
     - Access cycles
   * - ``CldDefaultCfg``
     - 8x8
     - Root, repeater, quarter, quad, node
     - 5
     - 13
   * - ``CldSmallCfg``
     - 4x4
     - Root, quad, node
     - 3
     - 9
   * - Gate-level test
     - 2x1
     - Root, node
     - 2
     - 7

The quads of the 8x8 mesh hold these nodes, in child order, where an
asterisk marks a position under a region. The quarters are the 4x4 corners of
the mesh, each of four quads.

.. list-table:: Quads of the 8x8 mesh
   :header-rows: 1

   * - y of the quad
     - x 0 and 1
     - x 2 and 3
     - x 4 and 5
     - x 6 and 7
   * - 0 and 1
     - 0, 1, 8, 9
     - 2, 3, 10, 11
     - 4, 5, 12, 13
     - 6, 7, 14, 15
   * - 2 and 3
     - 16*, 17, 24*, 25
     - 18, 19, 26, 27*
     - 20, 21, 28*, 29
     - 22, 23, 30, 31
   * - 4 and 5
     - 32*, 33, 40*, 41
     - 34, 35*, 42, 43
     - 36*, 37, 44, 45
     - 38, 39, 46, 47
   * - 6 and 7
     - 48, 49, 56, 57
     - 50, 51, 58, 59
     - 52, 53, 60, 61
     - 54, 55, 62, 63

In the 4x4 mesh the quads are 0, 1, 4, 5*, then 2, 3, 6*, 7, then 8, 9*,
12, 13, then 10*, 11, 14, 15, and they are the root's children.

Request
~~~~~~~

The request uses ``cld_pkg::cld_cfgbus_req_t``. ``cld_cfg`` drives it from
registers, and every stage registers all of its fields in every cycle, so
each node sees exactly the request that ``cld_cfg`` drove D cycles before.
In reset a stage holds valid 0, drain 1, patience 16 and zeros elsewhere,
which is what ``cld_cfg`` drives during its own reset.

.. list-table:: Request fields
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - High for exactly one cycle per node access
   * - ``write``
     - Write when 1, read when 0
   * - ``node``
     - Node id from PADDR[17:12]
   * - ``offset``
     - Offset from PADDR[11:0], always word aligned
   * - ``wdata``
     - Write data, 0 on reads
   * - ``drain``
     - CTRL.DRAIN, every cycle
   * - ``patience``
     - PATIENCE[7:0], every cycle

A unit that decodes the access answers in the cycle after ``valid``, with
``ack`` set, ``err`` set if it refuses the access, and ``rdata`` (0 on
writes). The interface units take this answer register from
``cld_cfgbus_answer``. In every other cycle, and for accesses it does not
decode, a unit drives all zeros. At most one unit answers an access, and a
missing ``ack`` or a set ``err`` becomes PSLVERR.

A TABLE write is taken by the owning router (``node`` equal to its own id)
and, in the same cycle, by each neighbour that keeps a copy of that router's
table. Only the owner answers.

Every node samples ``drain`` each cycle, and its idle signal includes having
seen it. If a node started a packet before it saw ``drain``, its idle signal
must be low by the second cycle after ``drain`` rises at the node, because
DRAINED trusts idle signals from that cycle on.

Status
~~~~~~

The status uses ``cld_pkg::cld_cfg_status_t``. A node stage combines the
units of its node and registers the result. Every other stage combines its
children and registers the result.

.. list-table:: Status fields and how a stage combines them
   :header-rows: 1

   * - Field
     - Combined by
   * - ``rsp`` (``ack``, ``err``, ``rdata``)
     - OR
   * - ``idle``
     - AND
   * - ``irq``
     - OR
   * - ``route_err``, ``route_err_multiple``
     - The valid report with the lowest node number, with ``multiple`` set
       when two or more inputs were valid or any input had ``multiple`` set
   * - ``unroute``, ``unroute_multiple``
     - As ``route_err``

The node stage takes the answers of the router, the tile endpoint and the
access points of its node, the AND of their idle signals, the OR of the
interrupts of the tile endpoint and the access points, and the router's
route error. Its unroutable report is the tile endpoint's, or else that of
its lowest-numbered access point, and ``unroute_multiple`` is set when more
than one of them reported. A node stage under a region has all these inputs
tied to an idle node.

Because every stage keeps the report of the lowest node, the report that
reaches the log is the lowest-numbered report of its cycle wherever two
reports meet. For example, node 2 is logged over node 8 although they meet
in a quarter in which node 8's quad is the first child.

Reset
-----

``rst_noc_n`` resets every register in this document. It is asserted
asynchronously in every node and in ``cld_cfg``. Its release passes a
two-flop synchronizer and then one register per level of the configuration
tree, so ``cld_cfg``, every router, every interface and every region wrapper
leave reset in the same cycle, D+2 cycles after ``rst_noc_n`` rises, or D+3
when the synchronizer's first flop resolves late. ``cld_cfg`` passes its own
chain of D reset registers to stay in step with the nodes.

While ``cld_cfg`` is in reset the APB port keeps PREADY low and accepts
nothing. A transfer whose setup cycle falls while the reset is still being
released is held in its access phase and served once ``cld_cfg`` leaves
reset. A transfer whose setup cycle is the first cycle after the reset is
served normally, and its request reaches the nodes after they have left
reset. A reset during a transfer abandons it, and the master must start it
again.

Register header
---------------

``sw/cld_regs.h`` gives each register offset as ``CLD_<NAME>``, each field as
``CLD_<NAME>_<FIELD>_SHIFT`` and ``_MASK``, and reset values as
``CLD_<NAME>_RESET``. ``CLD_NODE_REG(node, offset)``, ``CLD_TABLE(d)`` and
``CLD_AP_TABLE(r, e)`` form node addresses. The configuration block's
testbench compares the header with the register map and reads the reset
values through the port.
