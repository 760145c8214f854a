Implementation and sign-off
===========================

The full-size design is far too large for one synthesis or layout run, so it
is timed block by block. Every block of both builds is synthesized at full
size with the OpenROAD flow on ASAP7 and timed at the slow corner, and the two
build tops are checked to hold nothing but blocks, wires and constants. Every
register-to-register path of the full design therefore lies inside one block
or crosses a port whose budget both blocks on it were timed against. Units
that fit a layout run are then placed and routed and timed at both corners,
and the smallest configuration of the memory build is synthesized and run as
a netlist.

Clocks and port budgets
-----------------------

The network clock runs at 480 MHz (2,083 ps) and the tile clock of the
initiator and stream interfaces at 600 MHz (1,667 ps). Every port has a
maximum and a minimum delay. A maximum input delay is the latest the port may
change after the clock edge, and a maximum output delay is the part of the
cycle that the receiving side keeps for itself. The budgets are set in
``syn/budgets.tcl`` and used by every SDC in ``syn/``.

.. list-table:: Port budgets
   :header-rows: 1

   * - Port
     - Maximum delay
     - Minimum delay
     - Reason
   * - Mesh link, access-point link, configuration tree, reset
     - 15% of the period (312 ps)
     - 40 ps in, 0 ps out
     - A link is wire only from an output register to an input register. A
       hop of the configuration tree spans at most two tiles, and so does
       each reset release.
   * - Local link into a router
     - 30% (625 ps)
     - 40 ps
     - The router reads its own table for a local packet before its input
       register
   * - Tile AXI and AXI-Stream, region AXI, access-point stream, APB
     - 30% (625 ps network, 500 ps tile)
     - 40 ps in, 0 ps out
     - The other side reaches the port through its own port logic

The minimum input delay is the fast-corner clock-to-output delay of a flop
with no wire, and the minimum output delay takes the next register's hold
time as zero. Port delays are counted from the clock at one of the block's
own registers (``-reference_pin``), because the registers on the far side of
a port sit on a clock tree like the block's own. Counted from the clock
source, every input of a routed block would arrive one insertion delay early
(about 270 ps at the slow corner) and fail hold by that much. Before the
clock tree is built the reference is the ideal clock edge.

Position straps (``node_id_i``, ``port_present_i``, ``port_region_i``,
``endpoint_i`` and the access-point mask of ``cld_node_status``) are tied at
each instance, so paths from them are false. The receive TDEST node bits of
``cld_ni_stream`` copy the node strap, so they are constant too, and the
timing run names them instead of timing them.

Configuration tree and reset release
------------------------------------

The configuration tree (:doc:`registers`, Configuration tree) is placed as an
H-tree with its root in the middle of the die. Hops between stage middles are
one tile from a quad to its nodes, two tiles from a quarter to its quads and
four tiles from the root to a quarter, which the repeaters split in two. A
node stage under a region has no router beside it, so it is placed in the
region. The region wrappers take their request and reset from the node stage
in the middle of their region, which is at most two tiles from every access
point of the default and small regions. A region longer than four tiles or
wider than two would need request and reset ports per access point on its
wrapper.

Each stage holds one ``cld_rst_stage`` register, which is cleared by the
release from its parent and loads a 1. The register drives the stage's
output directly. An assertion of ``rst_noc_n`` therefore passes every stage
through the clear pins without a clock, one clear-to-output arc per stage,
and the release moves one stage per cycle. Each release drives only the clear
pins of the next stages and of its own stage over one hop, and the node
stage's release drives the reset of the router, interfaces and wrapper beside
it, so every recovery path lies within one hop and is timed like a link.

The clear pin is level sensitive in silicon, but an RTL simulator acts on a
clear only at its falling edge. Every testbench therefore drives its resets
high at time zero and asserts them a moment later, before the first clock
edge. In Verilator's two-state random initial state a stage whose parent
starts at 0 still sees no edge and stays released until the first clock edge
of the reset. That edge loads its 0, and the falling output then clears the
units behind it. The stage's assertion therefore allows one edge, and the
top-level testbenches turn assertions off for the first ten network cycles of
the power-up reset, because an assertion of ``cld_node_status`` otherwise
fires at that edge on the random state of the units behind such a stage. The
gate-level test needs no such allowance, because the ASAP7 cell models in
Icarus clear on the level.

At 8x8 the tree has 89 stages of about 140 registers each (a 61-bit request,
a 74-bit status and a reset register). The extra access cycles make a full
load of the default routing tables over APB take about 44,000 network cycles
instead of about 19,000.

Clock crossings
---------------

Every crossing between the two clocks passes through a Gray-pointer FIFO
(``cld_async_fifo``) or a two-flop synchronizer. Each path from one clock to
the other, the Gray pointers included, has a maximum delay of one period of
the receiving clock without clock latency (``set_max_delay
-ignore_clock_latency``). The skew between the bits of a pointer is therefore
bounded by the layout, not by review. Hold is not checked across the
crossing, because the two clocks have no phase relation.

An interface that is laid out unit by unit is cut at its crossing FIFOs. The
ports at the cut are given points of the cycle, in the same way as the ports
between router units, on the clock of the side they belong to.

.. list-table:: Points of the cycle at the crossing FIFOs
   :header-rows: 1

   * - Point
     - Signals
     - From
     - To
   * - 30%
     - Ready flag of a crossing's write side
     - Crossing FIFO
     - Tile side or network side
   * - 40%
     - Valid flag and data of a crossing's read side
     - Crossing FIFO
     - Tile side or network side
   * - 50%
     - Valid flag and data into a write side, ready flag into a read side
     - Tile side or network side
     - Crossing FIFO

The read side drives its data through an eight-entry multiplexer from the
storage registers, and the ready flag of the write side comes from its Gray
pointer compare.

The other ports between interface units use these points on the network
clock:

.. list-table:: Points of the cycle between interface units
   :header-rows: 1

   * - Point
     - Signals
   * - 15%
     - Straight from a register of the other unit (reorder buffer slot state,
       target tracking entries)
   * - 30%
     - Decoded from a register (response words from the ejection register,
       per-ID list heads)
   * - 35%
     - Region requests leaving a target interface for its port multiplexer
   * - 50%
     - Signals that the receiving unit only stores (loads, frees, chunk ends)
   * - 55%
     - Region responses leaving the port multiplexer for a target interface

Block synthesis
---------------

``make synth`` first checks the two build tops (``make tops``). Each build is
read into Yosys with its hierarchy kept, every timed block is emptied, and the
run fails if any gate, register or operator is left between the blocks. The
reset synchronizer of each top is allowed there, because it only drives the
resets that every block times as an input. The stages of the configuration
tree, which combine the status of the nodes for ``cld_cfg`` and carry the
request and the reset release, are blocks of their own (``cld_node_status``
and ``cld_cfg_stage``) for this reason. ``cld_cfg_tree`` only places them.

It then synthesizes each block in turn at full size with the default
configuration and times its netlist at the slow corner without wires. The
timing run prints the worst setup path of every path group. Each clock has a
group of its own, the paths under the crossing bounds (Clock crossings) form
the group ``path delay``, and recovery checks form the group
``asynchronous``. The run fails on a missing port delay, an unconstrained
endpoint, a path group that cannot be read or negative slack in any group.
Recovery and removal checks are left out of the netlist, because its reset
nets are not buffered yet. ``make place SYNTH_DESIGN=name`` places the block
and times it in the same way with estimated wires, and there the recovery
checks are judged as well. Removal, like hold, is judged only in a layout
run. ``SYNTH_DESIGN=name`` takes one block. The region wrappers are
synthesized one module at a time, the center region as ``cld_region_wrap``
and the west region through ``cld_syn_region_wrap_west`` in ``syn/``, and
likewise for the stream build.

Layout
------

``make pnr PNR_UNIT=name`` takes one block from its own ``config.mk`` and
``constraint.sdc`` in ``syn/pnr/name`` through the stock flow to detailed
routing. The routed block is then extracted with OpenRCX and timed at the
slow (WC) and fast (BC) corners with the committed constraints, and
``syn/pnr/check_reports.py`` fails on a missing report or section, an
unrouted net, a router DRC violation, negative setup or hold slack in any
path group at either corner, a finding of ``check_setup`` (a port without
delays, an unclocked register or an unconstrained endpoint), a power grid
that does not reach every cell and macro pin (``check_power_grid``), an
unplaced RAM macro or a logic cell inside a macro halo. An output that only copies a position
strap is named instead of counted, as in the block synthesis. A layout run is
kept at or below about 40,000 cells.

The router is laid out whole, so that stage 1 is timed from register to
register with its wires, at a reduced size. ``cld_syn_router_reduced`` in
``syn/cld_syn_wrappers.sv`` builds ``cld_router`` with every port, all six
VCs, four-flit buffers, both allocators and the express levels, and shrinks
only what stage 1 never reads: the payload to 10 bits (the destination
endpoint and one data bit) and the routing tables to four entries
(``TABLE_NODES``). The full 256-bit payload adds buffer entries and
crossbar width, which stage 2 reads, and the full tables add the lookahead
read of stage 2 and the own-table read before the input register. Its ports
have the budgets of a full router (links at 15%, the local input at 30%).
``make place SYNTH_DESIGN=cld_router`` places the full-size router for the
wires of the full crossbar.

.. list-table:: Layout set-ups
   :header-rows: 1

   * - Block
     - Size
     - Cells after synthesis
   * - ``cld_cfg``
     - Default configuration, tree depth 5
     - 857
   * - ``cld_cfg_stage``
     - One stage with four children
     - 674
   * - ``cld_syn_router_reduced``
     - 10-bit payload, four table entries, full control
     - 33,805 on the RTL before the restructure

The interfaces and region wrappers are laid out unit by unit in the same way.
Each unit is a module of the RTL, or a wrapper in ``syn/cld_syn_wrappers.sv``
where a unit is a group of instances.

.. list-table:: Interface and region unit set-ups
   :header-rows: 1

   * - Unit
     - Block
     - Contents
     - Cells after synthesis
   * - ``cld_ni_init_tile``
     - ``cld_ni_axi_init``
     - Tile side on the tile clock, full size
     - 22,106
   * - ``cld_syn_ni_init_cross``
     - ``cld_ni_axi_init``
     - The five crossing FIFOs and the tile reset synchronizer, both clocks
     - 32,590
   * - ``cld_ni_rob_read``
     - ``cld_ni_axi_init``
     - Reorder buffer read engine, 64 slots, four ``fakeram7_64x256``
     - 14,504
   * - ``cld_ni_stream_tile``
     - ``cld_ni_stream``
     - Tile side with its two crossing FIFOs, both clocks
     - 37,130
   * - ``cld_targ_inject``
     - ``cld_ni_axi_targ``, ``cld_region_wrap``
     - Read collection and response injection, 32 entries
     - 20,134
   * - ``cld_axi_mux``
     - ``cld_region_wrap``
     - Port multiplexer with two inputs, as in the center region
     - 5,429
   * - ``cld_ni_stream_tx``
     - ``cld_ni_stream``
     - Transmit engine, eight flows
     - 21,002
   * - ``cld_ni_stream_rx_read``
     - ``cld_ni_stream``
     - Receiver read-out, four ``fakeram7_64x256``
     - 7,647
   * - ``cld_syn_ni_rob_reduced``
     - ``cld_ni_axi_init``
     - Whole reorder buffer, 64 slots, eight write entries, four ``fakeram7_64x256``
     - 48,484
   * - ``cld_syn_ni_init_net``
     - ``cld_ni_axi_init``
     - Registers, read splitter, write collector, decoders, injection and ejection
     - 24,500
   * - ``cld_syn_ni_axi_targ_reduced``
     - ``cld_ni_axi_targ``, ``cld_region_wrap``
     - Whole target interface, link payload as wide as the header
     - 46,344

The reorder buffer is laid out whole at eight write entries, because its
RAM banks map to the macros only at 64 slots. The target interface is laid
out whole with a link payload as wide as the header, because its entry
count is tied to the AXI ID width and the request side reads only header
fields from a flit. The issue logic of ``cld_ni_init_net`` and the slot
table of ``cld_ni_stream_rx`` are not in any set-up.

Three ports between interface units have points of their own, set in their
set-ups: the credit packet's taken flag (60%, from the transmit engine to
the receiver), the reorder buffer's free flags (40%, to issue) and the
read-out's allowed flag (40%, to the flow picker). Each follows a
combinational path through the unit that the standard points would give no
time.

The region wrappers consist of target interfaces and port multiplexers, and
the stream region wrapper of stream network sides, so they have no units of
their own.

The RAM macros are placed by the flow's macro placer with a halo of 2 um on
every side. The platform's power grid connects the macros' M4 supply pins to
the M5 stripes over them.

Gate-level test
---------------

``make gate`` synthesizes ``dv/gate/cld_gate_mem``, the memory build at the
smallest configuration that still holds every block: a 2x1 mesh whose east
cell is a one-cell region, so one router, one initiator interface, one
region wrapper with one target interface and one AXI port, and the
configuration block. The capacities are those of the default configuration.
Every struct field is a port of its own in the wrapper, so the testbench
needs no package and runs in Icarus on the netlist with the ASAP7 cell
models.

The netlist starts from unknown state. The testbench drives both resets
high at time zero, asserts them 1 ps later and holds them for ten network
cycles. From the end of reset on, it checks in every network cycle that
these outputs are known:

.. list-table:: Control outputs checked
   :header-rows: 1

   * - Port
     - Outputs
   * - Tile AXI
     - AWREADY, WREADY, BVALID, ARREADY, RVALID
   * - Region AXI
     - AWVALID, WVALID, BREADY, ARVALID, RREADY
   * - APB
     - PREADY, PSLVERR
   * - Interrupt
     - ``irq``

The region model drives unknown BID and RID whenever BVALID and RVALID are
low, so the check also covers BREADY and RREADY with unknown IDs. The test
then writes and reads back the escape patience register over APB, loads the
routing-table entry of the only node, and writes one 16-byte beat from the
tile and reads it back through the region port.

``make gate`` then does the same for ``dv/gate/cld_gate_stream``, the stream
build at the same configuration: one router, one stream endpoint
(``cld_ni_stream``) on the tile, one stream region wrapper with one access
point, and the configuration block. It is synthesized from
``syn/gate_stream``, and its testbench checks these outputs from the end of
reset on:

.. list-table:: Control outputs checked in the stream build
   :header-rows: 1

   * - Port
     - Outputs
   * - Tile transmit and receive
     - TREADY of the transmit port, TVALID of the receive port
   * - Access-point transmit and receive
     - TREADY of the transmit port, TVALID of the receive port
   * - APB
     - PREADY, PSLVERR
   * - Interrupt
     - ``irq``

The test then writes and reads back the escape patience register, loads the
routing-table entry of the only node and one flow each way between the tile
(endpoint 0x100) and the access point (endpoint 0x040, the east port of node
0), each with a window of 16 packets. The tile sends a frame of two 128-bit
beats, which must arrive at the access point as one 256-bit beat with TLAST,
the tile's endpoint in TID and all TKEEP bits set. The access point then
sends one 256-bit beat, which must arrive at the tile as two 128-bit beats,
low half first, with TLAST on the second. ``make gate-stream`` and
``make gate-mem`` run one build each.

Results
-------

.. list-table:: Block synthesis at the slow corner
   :header-rows: 1

   * - Block
     - Cells
     - Area (um2)
     - Worst setup slack
     - Measured by
   * - ``cld_cfg``
     - 857
     - 128
     - +1,133 ps
     - ``make synth-block SYNTH_DESIGN=cld_cfg``
   * - ``cld_cfg_stage``
     - 674
     - 96
     - +1,127 ps
     - ``make synth-block SYNTH_DESIGN=cld_cfg_stage``
   * - ``cld_node_status``, one access point
     - 403
     - 69
     - +1,129 ps
     - ``make synth-block SYNTH_DESIGN=cld_node_status``
   * - ``cld_ni_axi_targ``
     - 53,169
     - 7,142
     - +869 ps
     - ``make synth SYNTH_DESIGN=cld_ni_axi_targ``
   * - ``cld_ni_axi_init``
     - 156,598
     - 27,226
     - +798 ps network, +421 ps tile, +1,024 ps crossing bounds
     - ``make synth-block SYNTH_DESIGN=cld_ni_axi_init``
   * - ``cld_ni_stream``
     - 122,740
     - 23,204
     - +815 ps network, +830 ps tile, +1,157 ps crossing bounds
     - ``make synth-block SYNTH_DESIGN=cld_ni_stream``
   * - ``cld_router``, full size
     - 225,846
     - 33,027
     - +361 ps
     - ``make synth SYNTH_DESIGN=cld_router``
   * - ``cld_region_wrap``, center region
     - 455,278
     - 60,795
     - +706 ps
     - ``make synth SYNTH_DESIGN=cld_region_wrap``
   * - ``cld_region_wrap``, west region (``cld_syn_region_wrap_west``)
     - 339,232
     - 45,179
     - +722 ps
     - ``make synth SYNTH_DESIGN=cld_syn_region_wrap_west``
   * - ``cld_region_wrap_stream``, center region
     - 691,379
     - 144,312
     - +500 ps
     - ``make synth SYNTH_DESIGN=cld_region_wrap_stream``
   * - ``cld_region_wrap_stream``, west region
       (``cld_syn_region_wrap_stream_west``)
     - 517,014
     - 108,104
     - +505 ps
     - ``make synth-block SYNTH_DESIGN=cld_syn_region_wrap_stream_west``

These runs used the budgets above. The router row is of the RTL before the
stage-1 restructure (Router stage 1, below), where the worst router path ran
from an input VC register through the buffer front select. The full-size
router has since been synthesized with ``make synth-block`` (Router stage 1,
below). The region wrapper rows and the target interface row are of the RTL
before the configuration tree and router stage 1, except the west stream
wrapper, which is of the current RTL. The initiator and stream interface rows
are of the current RTL. Their crossing bounds (group ``path delay``) end
worst at the read side of a crossing FIFO, where storage is read into logic
of the receiving clock. The pointer synchronizers meet their bound by
+1,516 ps in both blocks. The rows of the configuration tree come from ``make synth-block``, the
per-block step of ``make synth``, with ``make tops`` run on its own. The worst
path of the center stream wrapper runs from an access point's transmit input
to the fill pointer of its packet buffers. The worst path of the west
wrapper runs from its region response port to its region request port. Its
synthesis took 20 minutes on a loaded machine. The west stream wrapper, with
six endpoints and 24 ``fakeram7_64x256``, took 40 minutes on one core, and
its worst path runs from an access point's transmit input to the keep bits
of its packet buffer.

.. list-table:: Two-clock blocks placed with estimated wires (``make place SYNTH_DESIGN=name``)
   :header-rows: 1

   * - Block
     - Cells
     - Area (um2)
     - Clock groups
     - Crossing bounds
     - Recovery
   * - ``cld_ni_axi_init``
     - 150,750
     - 26,851
     - +244 ps network, +198 ps tile
     - +942 ps
     - +1,020 ps
   * - ``cld_ni_stream``
     - 127,788
     - 23,399
     - +306 ps network, +525 ps tile
     - +1,097 ps
     - +969 ps

After placement the worst network path of ``cld_ni_axi_init`` runs from a
pending flag of the reorder buffer to its write response age, and the worst
tile path from the tile record's ID register to its burst counts. In
``cld_ni_stream`` the worst network path runs from the tile side's hold
queue pointer to a transmit packet buffer. The worst recovery path of both
starts at the network reset input.

Before the configuration tree, the configuration block took the status of
every node on its own pins and did not finish a layout run. The first run
stopped in clock tree synthesis at the resizer's buffer limit, with 2,715 hold buffers
inserted on inputs that were counted from the clock source. The second run,
with the port delays taken from a register's clock, was stopped by the
operating system at 90% of the first detailed-routing pass, in 9 GB, with
1,304 violations open. The 130 um square die that its 4,836 pins need holds
the router's memory far above what its 5,923 cells would take. After global
routing the second run had, with global-route parasitics:

.. list-table:: ``cld_cfg`` before the tree, after global routing (``make pnr PNR_UNIT=cld_cfg``, stopped in detailed routing)
   :header-rows: 1

   * - Corner
     - Worst setup slack
     - Worst hold slack
   * - WC
     - +839 ps
     - +47 ps
   * - BC
     - +1,146 ps
     - +36 ps

``cld_cfg`` was not run again after the two attempts above. With the
configuration tree, ``cld_cfg`` takes one request bus out and one combined
status bus in, and both it and ``cld_cfg_stage`` pass a layout run at both
corners with every net routed and no DRC violation. The power grid reaches
every cell.

.. list-table:: Configuration tree layouts (``make pnr PNR_UNIT=cld_cfg`` and ``PNR_UNIT=cld_cfg_stage``)
   :header-rows: 1

   * - Block
     - Cells
     - Area (um2)
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
     - DRC
   * - ``cld_cfg``, tree depth 5
     - 1,236
     - 313
     - +847.9 ps
     - +29.1 ps
     - +1,187.2 ps
     - +26.8 ps
     - 0
   * - ``cld_cfg_stage``
     - 1,330
     - 665
     - +1,045.1 ps
     - +23.4 ps
     - +1,385.8 ps
     - +30.5 ps
     - 0

Router stage 1
~~~~~~~~~~~~~~

Stage 1 of the router (Router, Pipeline) used to run from the input-unit
registers through the buffer front multiplexer, output VC selection, VC
allocation and switch allocation into the pop, which moved the read
pointer, level and state of every input VC and the output VC credit
counters. It was first laid out unit by unit, with the cycle divided among
the units at fixed points. On that earlier RTL the switch allocator's
request-to-pop path (input arbiter, output-port request and output arbiter
in series, then the pop) took about 1,280 ps after global placement, 338 ps
over its 45% share, and the input-unit fronts used their whole 15% before
any wire. The routed ``cld_vc_alloc`` had +4.7 ps at the slow corner, its
worst path running from a sent flit to a credit counter. Those unit set-ups
were replaced by the reduced router.

Stage 1 now works on the control registers of the first two buffer entries
and ends in a few grant registers. The buffer read and the pop are in stage
2, and the output VC credit counters are charged one cycle after the grant
from a register.

.. list-table:: Stage-1 path at the slow corner, before and after the restructure
   :header-rows: 1

   * - RTL
     - Build and step
     - Worst setup slack
     - Measured by
   * - Before
     - ``cld_sw_alloc_xbar`` unit, request to pop against its 45% share,
       after global placement
     - -338 ps
     - ``make pnr PNR_UNIT=cld_sw_alloc_xbar`` (unit set-up of the earlier
       RTL, stopped in placement)
   * - Before
     - ``cld_router`` full size, synthesized, no wires
     - +361 ps
     - ``make synth SYNTH_DESIGN=cld_router``
   * - Before
     - ``cld_syn_router_reduced``, synthesized, no wires (33,805 cells)
     - +427 ps
     - ``make synth-block SYNTH_DESIGN=cld_syn_router_reduced``
   * - After
     - ``cld_syn_router_reduced``, synthesized, no wires (38,816 cells,
       5,385 um2)
     - +372 ps
     - ``make synth-block SYNTH_DESIGN=cld_syn_router_reduced``
   * - After
     - ``cld_syn_router_reduced``, after global routing with global-route
       parasitics, slow corner (5,619 um2 placed, 47% utilization)
     - +1.5 ps
     - ``make pnr PNR_UNIT=cld_syn_router_reduced`` (detailed routing not
       finished)

The worst path of the reduced router before the restructure runs from a
buffer front select of one input unit through allocation to the buffer
level of another, which is the stage-1 path that ends in the pop. After the
restructure the worst path runs from the credit register of one input unit,
which marks the pending flit and so picks the front that allocation sees,
through VC and switch allocation to the age state of an input arbiter. The
netlist slack is 55 ps lower than before, because the front select by the
pending flit and the AND of the VC grant into the express requests add to
the chain, while the pop and the payload front multiplexer that left it lay
partly in parallel with the arbiters. The path no longer fans out into
every buffer level and read pointer of the router, so the change was meant
to gain in the wires, but no placed figure of the whole router on the earlier RTL exists to
compare with, and the full-size router has not been synthesized or placed
on the current RTL. The layout run of the reduced router reached detailed
routing. After global routing, and after the
resizer's repair, stage 1 met the clock at the slow corner by +1.5 ps
(minimum period 2,081.5 ps), on a path from the credit register of the
local input unit to the age state of an input arbiter, and the worst hold
slack at that corner was +41.2 ps. The fast corner, the routed parasitics
and the DRC count were not reached, so the router has no sign-off figure,
and its margin for routed wires is about zero.

A second run of the same set-up on the same RTL finished. It met the clock
by +0.2 ps after global routing, and detailed routing then left every net
routed with no DRC violation. With routed parasitics it meets setup by
+25.2 ps and hold by +23.7 ps at the slow corner, and setup by +1,138.3 ps
and hold by +27.3 ps at the fast corner (40,052 cells,
``make pnr PNR_UNIT=cld_syn_router_reduced``). The position straps carry
port delays as well as their false path, so the sign-off check finds every
input constrained. The full-size router on this RTL (218,158 cells and
+301 ps synthesized, ``make synth-block SYNTH_DESIGN=cld_router``) misses
the clock by 12 ps after placement with estimated wires, on a path from the
credit register of an input unit to the busy state of VC allocation, with a
total negative slack of 107 ps (``make place SYNTH_DESIGN=cld_router``).

A second pass took logic off the start of that path without changing what
the router does in any cycle. Each input VC now holds the front that stage
1 sees in a register of its own, with a flag that marks it valid. Both are
loaded at the end of the cycle before, where the switch grant of that cycle
only selects between two candidate fronts built from the buffer entries,
so the credit register no longer picks the front at the start of stage 1.
The arriving VC is registered decoded beside the input register, and the
VC state register holds the state as stage 1 sees it.

.. list-table:: Reduced router in the second pass, synthesized, no wires (``make synth-block SYNTH_DESIGN=cld_syn_router_reduced``)
   :header-rows: 1

   * - RTL
     - Cells
     - Area (um2)
     - Worst setup slack
     - Worst path
   * - Before the pass
     - 38,584
     - 5,363
     - +254 ps
     - Credit register of the local input unit to the age state of an
       input arbiter
   * - After the pass
     - 38,975
     - 5,303
     - +402 ps
     - Sent-flit register of VC allocation through the credit count and
       switch allocation to the VC state of an input unit

The figure before the pass is lower than the +372 ps above for the same
target, and the cause of the difference has not been looked into. Two more changes of the same
kind were synthesized together with the front register and gave +351 ps,
so they were left out. One tested the output VC credit count through flags
kept beside the counter instead of subtracting the pending charge. The
other let the age update of the arbiters select between two prepared
values.

After the second pass the full-size router (218,560 cells, 31,601 um2)
meets the clock by +425 ps synthesized, on a path from the front valid flag
of one input VC to the VC state of another
(``make synth-block SYNTH_DESIGN=cld_router``). After placement with
estimated wires it meets the clock by +24 ps at the slow corner (211,803
cells, 31,202 um2, ``make place SYNTH_DESIGN=cld_router``), on a path from
the front valid flag of one input VC to the front register of another. The reduced router
has not been laid out after the second pass.

On the RTL with adaptive VC reuse the full-size router (219,293 cells,
31,696 um2) meets the clock by +417 ps synthesized, on a path from the
express schedule counter of the route unit (``now_q``) to the state of an
input VC (``make synth-block SYNTH_DESIGN=cld_router``). After placement it
misses by 25 ps with estimated wires (212,331 cells, 31,281 um2, total
negative slack 668 ps), on a path from the same counter to the front register
of an input VC. The recovery of its reset release meets by +1,049 ps, from
``rst_ni`` to a buffer slot register of an input unit
(``make place SYNTH_DESIGN=cld_router``). The placement figures of earlier
RTL above were judged on the clock group alone.

Interface unit layouts
~~~~~~~~~~~~~~~~~~~~~~

Only the port multiplexer has finished a layout run on the current RTL. The
other units were stopped in detailed routing, which takes hours on one
shared core, so their figures are from global routing with global-route
parasitics.

.. list-table:: Interface units (``make pnr PNR_UNIT=<unit>``)
   :header-rows: 1

   * - Unit
     - Stage reached
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
   * - ``cld_axi_mux``
     - Routed and signed off, 5,978 cells, 3,112 um2, no DRC violation
     - +124.5 ps
     - +40.0 ps
     - +280.6 ps
     - +37.7 ps
   * - ``cld_ni_rob_read``
     - Global routing. Detailed routing stopped in its second pass, after
       the first left 6,174 violations
     - +13.6 ps
     - +50.7 ps
     - +209.5 ps
     - +22.9 ps
   * - ``cld_targ_inject``
     - Global routing. Detailed routing stopped with 603 violations after
       its second pass
     - +2.6 ps
     - +41.2 ps
     - not timed
     - +41.6 ps
   * - ``cld_ni_init_tile``
     - Global routing, in an earlier run. A rerun was stopped at 80% of the
       first detailed-routing pass to free memory
     - +177.8 ps
     - not timed
     - not timed
     - +31.3 ps
   * - ``cld_syn_ni_init_cross``
     - Clock tree synthesis, in an earlier run stopped in global routing
     - +50.8 ps
     - +23.5 ps
     - not timed
     - not timed

The figures of ``cld_ni_rob_read`` at global routing were taken by timing
its global-route database at both corners with a script that is not part of
the project. Its worst path
runs from the ejection word index through the bank-conflict check to the
chunk-end output. The word index arrives at 30% of the cycle and the output
must leave by 50%, so the margin can be lost to routed wires. Before the
read engine kept a head-ready flag per ID in the slot lists, the unit missed
setup by 294 ps after placement, on a path from the list heads through the
64-to-1 completion select and the ID arbiter to the load outputs. Global
routing of the read engine first overflowed at the die edge, where the
state of all 64 slots enters on about 4,000 input pins, and took about 20
extra passes to clear. Its four RAM macros are placed inside their halos, and
the power grid reaches every cell and macro pin.

The worst path of ``cld_targ_inject`` runs from the done flags of the
tracking table through the write-response find-first, the lane choice and
the free-entry select to the free-entry index, which must leave by 50% of
the cycle. Before the burst-end outputs were removed from the unit (the
target interface now clears its wait flags from its own R handshake), those
outputs missed their budget by 208.7 ps.

The worst setup path of ``cld_syn_ni_init_cross`` ran from the read pointer
of the read-data crossing through its multiplexer to the tile-side port at
40% of the tile cycle, and its worst hold path lay inside a pointer
synchronizer. The crossing paths held to one destination period had
+335.6 ps. The worst setup path of ``cld_ni_init_tile`` ran from a tile AXI
input to the burst record. ``cld_ni_stream_tile`` (37,130 cells) met setup by +194.1 ps at the slow
corner after global routing, and its first detailed-routing pass left 6,434
violations after 66 minutes on two threads, at 11 GB, before the run was
stopped in its second pass. ``cld_syn_ni_init_cross`` (32,590 cells) met setup
by +32.2 ps after global routing and was stopped before detailed routing.

Detailed routing ran with one thread on a core that other jobs shared. It
peaked at 8.5 GB for ``cld_ni_rob_read``, 5.8 GB for ``cld_targ_inject``
and more than 7 GB for ``cld_ni_init_tile``.

The figures below are from ``make gate`` on the RTL with adaptive VC reuse.
The memory gate-level netlist has 498,413 cells (73,790 um2, four
``fakeram7_64x256``). In Icarus it ran 142 network cycles in about three minutes.
``make gate-mem`` passes: every checked output was known in every cycle from
the end of reset, BREADY and RREADY included while the region model drove
unknown IDs, and the register write and read-back and the tile write and
read-back through the region port passed.

The stream gate-level netlist has 484,665 cells (78,769 um2, eight
``fakeram7_64x256``). Both took 34 minutes to synthesize and run on two
cores. In Icarus it ran 166 network cycles in about two minutes. ``make
gate-stream`` passes: every checked output was known in every cycle from the
end of reset, the register write and read-back passed, and both frames
arrived whole and in order with the expected TID, TDEST, TKEEP and TLAST.
