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
   * - Mesh link, access-point link, configuration bus, reset
     - 15% of the period (312 ps)
     - 40 ps in, 0 ps out
     - A link is wire only from an output register to an input register
   * - Local link into a router, node status into ``cld_cfg``
     - 30% (625 ps)
     - 40 ps
     - The router reads its own table for a local packet before its input
       register, and the node status passes the combining gates of its node
   * - Output of ``cld_node_status``
     - 70% (1,458 ps)
     - 0 ps
     - The combining must finish within the 30% that ``cld_cfg`` allows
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

Clock crossings
---------------

Every crossing between the two clocks passes through a Gray-pointer FIFO
(``cld_async_fifo``) or a two-flop synchronizer. Each path from one clock to
the other, the Gray pointers included, has a maximum delay of one period of
the receiving clock without clock latency (``set_max_delay
-ignore_clock_latency``). The skew between the bits of a pointer is therefore
bounded by the layout, not by review. Hold is not checked across the
crossing, because the two clocks have no phase relation.

Block synthesis
---------------

``make synth`` first checks the two build tops (``make tops``). Each build is
read into Yosys with its hierarchy kept, every timed block is emptied, and the
run fails if any gate, register or operator is left between the blocks. The
reset synchronizer of each top is allowed there, because it only drives the
resets that every block times as an input. The per-node combining of status
for ``cld_cfg`` sits in ``cld_node_status`` for this reason.

It then synthesizes each block in turn at full size with the default
configuration and times its netlist at the slow corner without wires. The
run fails on a missing port delay, an unconstrained endpoint or negative
slack. ``SYNTH_DESIGN=name`` takes one block. The region wrappers are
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
unrouted net, a router DRC violation or negative setup or hold slack at
either corner. A layout run is kept at or below about 40,000 cells.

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
     - Full size, 64 nodes
     - 5,923
   * - ``cld_syn_router_reduced``
     - 10-bit payload, four table entries, full control
     - 33,805 on the RTL before the restructure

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

The netlist starts from unknown state. From the end of reset on, the
testbench checks in every network cycle that these outputs are known:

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
     - 5,923
     - 833
     - +1,107 ps
     - ``make synth SYNTH_DESIGN=cld_cfg``
   * - ``cld_node_status``
     - 129
     - 12
     - +203 ps
     - ``make synth SYNTH_DESIGN=cld_node_status``
   * - ``cld_ni_axi_targ``
     - 53,169
     - 7,142
     - +869 ps
     - ``make synth SYNTH_DESIGN=cld_ni_axi_targ``
   * - ``cld_ni_axi_init``
     - 153,653
     - 26,992
     - +777 ps network, +433 ps tile
     - ``make synth SYNTH_DESIGN=cld_ni_axi_init``
   * - ``cld_ni_stream``
     - 123,344
     - 23,224
     - +861 ps network, +844 ps tile
     - ``make synth SYNTH_DESIGN=cld_ni_stream``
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
   * - ``cld_region_wrap_stream``, center region
     - 691,379
     - 144,312
     - +500 ps
     - ``make synth SYNTH_DESIGN=cld_region_wrap_stream``

These runs used the budgets above. The router row is of the RTL before the
stage-1 restructure (Router stage 1, below), where the worst router path ran
from an input VC register through the buffer front select. The full-size
router has not been synthesized since. The other rows are of the current
RTL. The worst
path of the center stream wrapper runs from an access point's transmit input
to the fill pointer of its packet buffers.
``cld_syn_region_wrap_west`` and ``cld_syn_region_wrap_stream_west`` have
never been run.

The configuration block did not finish a layout run. The first run stopped in
clock tree synthesis at the resizer's buffer limit, with 2,715 hold buffers
inserted on inputs that were counted from the clock source. The second run,
with the port delays taken from a register's clock, was stopped by the
operating system at 90% of the first detailed-routing pass, in 9 GB, with
1,304 violations open. The 130 um square die that its 4,836 pins need holds
the router's memory far above what its 5,923 cells would take. After global
routing the second run had, with global-route parasitics:

.. list-table:: ``cld_cfg`` after global routing (``make pnr PNR_UNIT=cld_cfg``, stopped in detailed routing)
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

``cld_cfg`` was not run again after the two attempts above.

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
     - ``cld_syn_router_reduced``, synthesized, no wires
     - +427 ps
     - ``make synth-block SYNTH_DESIGN=cld_syn_router_reduced``

The worst path of the reduced router before the restructure runs from a
buffer front select of one input unit through allocation to the buffer
level of another, which is the stage-1 path that ends in the pop. The
reduced router has not been placed on the earlier RTL, and neither size has
been synthesized, placed or laid out to routing on the current RTL
(``make place`` and ``make pnr PNR_UNIT=cld_syn_router_reduced``), so the
change has no measured stage-1 figure yet.

The gate-level netlist has 481,729 cells (73,506 um2, four
``fakeram7_64x256``). In Icarus it ran 133 network cycles in about three
minutes after a compile of about four. ``make gate`` passes: every checked
output was known in every cycle from the end of reset, BREADY and RREADY
included while the region model drove unknown IDs, and the register write
and read-back and the tile write and read-back through the region port
passed. The stream build has no gate-level test.
