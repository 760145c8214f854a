# Caldera-NoC

Caldera-NoC is an 8x8 virtual-channel network on chip for a convolution
inference accelerator. It carries 256-bit flits on six virtual channels per
port, routes around two multi-tile memory regions with table-driven
deadlock-free adaptive routing, and gives each of the 56 tiles an AXI4
interface whose reorder buffer tracks 64 reads and 32 writes. Software
configures it over APB. A second build of the same mesh gives every tile an
AXI4-Stream transmit and receive port addressed by TDEST, and every access
point a 256-bit stream pair, for layer-to-layer activation forwarding.

```
          tile AXI4 (128 bit, clk_tile)                APB4
               |   |   |         |                       |
     +---------v---v---v---------v--------+         +----v----+
     |   cld_ni_axi_init (one per tile)   |<------->| cld_cfg |--> irq_o
     |  tile side | async FIFOs | network |  config +---------+
     |  side, reorder buffer (cld_ni_rob) |   bus
     +-----------------+------------------+
                       | local links
     +-----------------v------------------+
     |  cld_mesh: 56 x cld_router          |
     |  (input units, lookahead route,     |
     |   VC and switch allocation)         |
     +-----------------+------------------+
                       | access-point links
     +-----------------v------------------+
     | cld_region_wrap (one per region)   |
     |  cld_ni_axi_targ per access point, |
     |  cld_axi_mux per region AXI port   |
     +-----------------+------------------+
                       |
          region AXI4 (256 bit, clk_noc)
```

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | SystemVerilog RTL and the file lists of the two builds (`cld_noc_mem.f`, `cld_noc_stream.f`) |
| `dv/` | testbenches, the C reference model, proof harnesses, Murphi models, mutant table, gate-level testbench |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst` |
| `sw/` | C register header `cld_regs.h` |
| `syn/` | elaboration and top checks, port budgets, synthesis, layout and gate-level set-up for the OpenROAD flow |

The stream build (`cld_noc_stream`) replaces the initiator interfaces with
`cld_ni_stream` and the region wrappers with `cld_region_wrap_stream`, and
keeps `cld_noc_core`, which holds `cld_mesh`, `cld_cfg` and the
configuration tree (`cld_cfg_tree`, built from `cld_cfg_stage` blocks and one
`cld_node_status` per node). The tree carries register requests out to every
node, node status back to `cld_cfg` and the release of the network reset,
each through registered stages of equal depth. The stream build's ports and
rules are in `doc/stream.rst`.

Both file lists include `cld_clock_gate`, which wraps the ASAP7 clock gate
(ICGx1) when `CLD_ASAP7_CELLS` is defined. It gates `clk_i` with `en_i` OR
`test_en_i`, which a latch holds while `clk_i` is high. Neither build
instantiates it.

## Running

The test command is:

```
make lint test coverage elab formal mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` without its data-flow optimizer (`-fno-dfg`), and slang, on every shipped build (`rtl/cld_noc_*.f`) |
| `make test` | every testbench listed in `dv/*/tests.txt`, the 8x8 top-level and mesh benches included |
| `make coverage` | merges the line and branch coverage that `make test` collects from the unit and small-configuration testbenches, prints it per RTL file against the 90% targets, and checks that a test of every cover point in the test plans passed |
| `make elab` | reads each build into Yosys, one elaboration per module, and fails on latches, combinational loops, undriven and multiply driven nets |
| `make formal` | every SymbiYosys proof under `dv/formal*` (one router, the 3x3 mesh, the reorder buffer, the stream receiver) and each harness in Verilator |
| `make mutants` | the enabled rows of the mutant table in `dv/mutants` |

`.ci/run` installs the Debian packages it uses, runs these stages in turn,
prints the time of each, and sets its parallelism from the number of cores.

The top-level and mesh testbenches take `cld_router`, the initiator, target
and stream interfaces (`cld_ni_axi_init`, `cld_ni_axi_targ`, `cld_ni_stream`)
and the network side of the stream access points (`cld_ni_stream_net`) from
Verilator libraries that are built once per configuration (`dv/lib`, listed
in each folder's `libraries.txt`), because Verilator otherwise writes the
logic of every instance out separately. The simulation of the mesh proof
harness takes its routers from a library in the same way. The top-level
testbenches keep their tests in a class, so Verilator compiles each task
once instead of at every call. `USE_LIBRARIES=0` builds them
from the RTL instead. `make test` builds the libraries first and each
testbench once for its whole test list. Builds and single tests share one
pool of slots, so the tests of one bench run side by side once it is built.
The generated C++ is compiled at
`-O1`, except the files that hold a testbench's long stimulus process, which
compile about five times as fast at `-O0`. When ccache is installed, the
testbenches share the compiled Verilator runtime through `build/ccache`.

These targets run outside CI:

| Target | What it runs |
| --- | --- |
| `make model` | the Murphi models of the ordering and reservation protocol and of the adaptive VC reuse rule (rumur) |
| `make measure` | the long 8x8 measurements listed in `dv/*/measure.txt` |
| `make synth` | `make tops`, then every block of both builds at full size, each timed at the slow corner (`SYNTH_DESIGN=name` takes one) |
| `make tops` | checks that the two build tops hold nothing but blocks, wires and constants |
| `make place` | one block through placement, timed with estimated wires |
| `make pnr PNR_UNIT=name` | one unit through the stock OpenROAD flow to detailed routing, timed at both corners |
| `make gate` | the smallest memory build (`make gate-mem`) and the smallest stream build (`make gate-stream`), each as a netlist in Icarus started from unknown state |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
Icarus Verilog, OpenSTA and the OpenROAD flow scripts with ASAP7, and rumur
from Debian.

## Status

Both builds are complete in RTL. The memory build (`cld_noc_mem`) runs end to
end at the default 8x8 configuration and at the small configuration (4x4
mesh, one 2x2 region). The stream build (`cld_noc_stream`) runs end to end at
both configurations. Failing tests, missed or unmeasured targets and known
weaknesses are listed in `doc/known_issues.rst`.

Features that work, each exercised by a test under `make test`:

- routers with six VCs of four flits per port, empty-buffer bypass, lookahead
  table routing, a stage 1 that allocates on a registered front per VC and
  reads the granted flit in stage 2, adaptive
  port selection with a pseudo-random tie preference per input port and
  fallback to escape after a programmable patience, reuse of an adaptive VC
  on a router link before its credits are back once the downstream router
  has reported the packet ahead allocated, express priority with contending express heads ordered
  by their lateness against the zero-load schedule and sent to the output
  arbiter only with their VC grant, unroutable-entry sinking and dropping of
  flits on VC 6 and 7, both with error reports;
- the C reference model, which builds all-to-all and application-specific
  tables with the closure rule, balances the adaptive masks on the load of the
  communication graph and the escape crossings of the narrow cuts, predicts
  the load of every link, gives each class its own escape routes where that
  lowers the busiest link of the sum, and checks reachability and acyclicity
  of each class's escape and express graphs;
- the initiator interface: clock crossing, write packing and read unpacking
  for every AXI4 burst type and size, burst splitting, address and
  access-point decode, ordering holds, reorder buffer, local errors,
  express token bucket, latency monitors, and both resets alone;
- asynchronous FIFOs whose sides open and close only on their own clock,
  with a clear handshake across a reset of either side;
- the target interface and region wrapper with QoS arbitration and
  response return through the requesting access point;
- the stream interface: TDEST check with discard and UNROUTE log, packets of
  up to 128 bytes with per-flow sequence numbers, window credits, three
  transmit packet buffers so that a packet waiting for its window never
  holds back another flow, a 64-slot receive reorder buffer in four RAM
  banks, 128/256-bit conversion, drain, and both resets alone. A refused
  packet still returns its window credit, so a wrong flow setting never
  leaves a sender hung;
- the APB configuration block with drain, drained status, error logs that
  flag a second report of one node in the same cycle, and interrupts, and the
  register header `sw/cld_regs.h`. Requests, node status and the network
  reset release pass a registered tree of depth 5 at 8x8, so every APB
  transfer takes 13 cycles and every router and interface leaves reset in the
  same cycle;
- proofs of one router, a 3x3 mesh with a 1x1 region, the reorder buffer and
  the stream receiver (`make formal`), and Murphi models of the ordering and
  reservation protocol (`make model`).

Measured results against the targets of the requirements:

| Quantity | Target | Result | Measured by |
| --- | --- | --- | --- |
| Zero-load latency, default tables, all 4,648 routes | at most 3h+4 | no route above 3h+4, worst margin 0 | `make test` (`mesh_default/zero_load`) |
| Zero-load latency, small configuration, 324 routes | at most 3h+4 | exactly 3h+4 on every route | `make test` (`mesh/small_zero_load`) |
| Saturation, 5-flit packets, default configuration, open-loop method | 0.28 flit/node/cycle | 0.23 on seed 1 and 0.22 on seed 2 adaptive, 0.16 escape-only on both seeds (missed); 0.22 and 0.15 with shared escape routes | `make measure` (`mesh_default/openloop_adaptive_*`, `openloop_escape_*`, `openloop_adaptive_shared_*`, `saturation_openloop_adaptive`) |
| Saturation, 5-flit packets, default configuration, backlogged sources | 0.28 flit/node/cycle | 0.187 adaptive with patience 16 (0.176 with 8), 0.118 escape-only (missed), measured with shared escape routes | `make measure` (`mesh_default/saturation_adaptive_patience_16`, `saturation_adaptive`, `saturation_escape`) |
| Saturation, 5-flit packets, small configuration | 0.28 flit/node/cycle | 0.394 adaptive, 0.292 escape-only (0.383 and 0.245 with shared escape routes) | `make test` (`mesh/small_saturation`, `small_saturation_escape`) |
| Express latency, default configuration, 200,000 cycles each | at most 3h+16 | every packet within the bound on seeds 9, 10, 11 and 12, worst margins 2, 3, 2 and 3 cycles | `make measure` (`mesh_default/express_bound`, `express_bound_seed2` to `seed4`) |
| Interface bandwidth, memory build, 8x8, tile 26 from a center access point | 90% of 9.6 GB/s | 100.0% (16.00 bytes per tile cycle) | `make test` (`top/bandwidth`) |
| Interface bandwidth, stream build, 8x8, two tiles six hops apart | 90% of 9.6 GB/s | 100.0% (16.00 bytes per tile cycle) | `make test` (`top_stream/bandwidth`) |
| RTL line and branch coverage, unit and small-configuration testbenches | 90% of lines, 90% of branches | 98.9% of Verilator line points (2,924 of 2,957), 97.4% of branches (12,160 of 12,483), 83 lines and 182 branches excluded with reasons | `make coverage` |
| One VC streaming five-flit packets | 0.8 flit/cycle | 0.800 escape and adaptive | `make test` (`router/stream_*`) |
| Contended express output, both express classes from four inputs | an express flit every cycle | 1,000 of 1,000 cycles, 790 to 800 with one class (credit loop) | `make test` (`router/express_saturate*`, `express_rate*`) |
| Busiest link, uniform traffic, default tables, predicted without fall-back | even share 2.85 (escape) | even split over the balanced masks 3.02 (bound 0.331), escape routes of both classes 3.62 (bound 0.276, 3.76 with shared routes), 1.882 per class | C model, printed by every `mesh_default` test |

The full-size design is timed block by block. `make tops` checks that the two
build tops hold only blocks, wires and constants, and `make synth` times every
block at full size against the port budgets of `doc/implementation.rst`, so
every register-to-register path lies inside one timed block or crosses a
budgeted port. Block timing at the ASAP7 slow corner, setup, synthesized
netlists without wires:

| Block | Clock | Cells | Area (um2) | Worst setup slack | Measured by |
| --- | --- | --- | --- | --- | --- |
| `cld_router`, full size, current RTL with adaptive VC reuse | 480 MHz | 219,293 | 31,696 | +417 ps | `make synth-block SYNTH_DESIGN=cld_router` |
| `cld_router`, full size, RTL before adaptive VC reuse | 480 MHz | 218,560 | 31,601 | +425 ps | `make synth-block SYNTH_DESIGN=cld_router` |
| `cld_router`, full size, RTL before the stage-1 front register | 480 MHz | 218,158 | 31,684 | +301 ps | `make synth-block SYNTH_DESIGN=cld_router` |
| `cld_router`, full size, RTL before the stage-1 restructure | 480 MHz | 225,846 | 33,027 | +361 ps | `make synth SYNTH_DESIGN=cld_router` |
| `cld_syn_router_reduced` (10-bit payload, four table entries), current RTL with adaptive VC reuse | 480 MHz | 39,685 | | +362 ps | `make synth-block SYNTH_DESIGN=cld_syn_router_reduced` |
| `cld_syn_router_reduced`, RTL before adaptive VC reuse | 480 MHz | 38,975 | 5,303 | +402 ps | `make synth-block SYNTH_DESIGN=cld_syn_router_reduced` |
| `cld_syn_router_reduced`, RTL before the stage-1 front register | 480 MHz | 38,584 to 38,816 | 5,363 to 5,385 | +254 ps and +372 ps in two runs | `make synth-block SYNTH_DESIGN=cld_syn_router_reduced` |
| `cld_syn_router_reduced`, RTL before the stage-1 restructure | 480 MHz | 33,805 | | +427 ps | `make synth-block SYNTH_DESIGN=cld_syn_router_reduced` |
| `cld_ni_axi_init` with reorder buffer (four `fakeram7_64x256`), current RTL | 480 / 600 MHz | 156,598 | 27,226 | +798 ps network, +421 ps tile, +1,024 ps crossing bounds | `make synth-block SYNTH_DESIGN=cld_ni_axi_init` |
| `cld_ni_axi_targ` | 480 MHz | 53,169 | 7,142 | +869 ps | `make synth SYNTH_DESIGN=cld_ni_axi_targ` |
| `cld_ni_stream` with its receive buffer (four `fakeram7_64x256`), current RTL | 480 / 600 MHz | 122,740 | 23,204 | +815 ps network, +830 ps tile, +1,157 ps crossing bounds | `make synth-block SYNTH_DESIGN=cld_ni_stream` |
| `cld_ni_stream_tx`, stream transmit engine | 480 MHz | 21,002 | 3,017 | +667 ps | `make synth-block SYNTH_DESIGN=cld_ni_stream_tx` |
| `cld_ni_stream_rx`, stream receiver (four `fakeram7_64x256`) | 480 MHz | 62,649 | 14,648 | +832 ps | `make synth-block SYNTH_DESIGN=cld_ni_stream_rx` |
| `cld_ni_stream_rx_read`, receiver read-out (four `fakeram7_64x256`) | 480 MHz | 7,647 | 7,045 | +1,296 ps | `make synth-block SYNTH_DESIGN=cld_ni_stream_rx_read` |
| `cld_syn_ni_rob_reduced`, reorder buffer at 64 slots and eight write entries (four `fakeram7_64x256`) | 480 MHz | 48,484 | 11,991 | +762 ps | `make synth-block SYNTH_DESIGN=cld_syn_ni_rob_reduced` |
| `cld_syn_ni_init_net`, initiator network units without the reorder buffer and issue logic | 480 MHz | 24,500 | 3,365 | +1,139 ps | `make synth-block SYNTH_DESIGN=cld_syn_ni_init_net` |
| `cld_ni_axi_targ`, current RTL | 480 MHz | 53,676 | 7,190 | +854 ps | `make synth-block SYNTH_DESIGN=cld_ni_axi_targ` |
| `cld_syn_ni_axi_targ_reduced`, header-wide link payload | 480 MHz | 46,344 | 6,196 | +807 ps | `make synth-block SYNTH_DESIGN=cld_syn_ni_axi_targ_reduced` |
| `cld_cfg`, configuration tree depth 5 | 480 MHz | 857 | 128 | +1,133 ps | `make synth-block SYNTH_DESIGN=cld_cfg` |
| `cld_cfg_stage` | 480 MHz | 674 | 96 | +1,127 ps | `make synth-block SYNTH_DESIGN=cld_cfg_stage` |
| `cld_node_status` | 480 MHz | 403 | 69 | +1,129 ps | `make synth-block SYNTH_DESIGN=cld_node_status` |
| `cld_region_wrap`, center region | 480 MHz | 455,278 | 60,795 | +706 ps | `make synth SYNTH_DESIGN=cld_region_wrap` |
| `cld_region_wrap`, west region | 480 MHz | 339,232 | 45,179 | +722 ps | `make synth SYNTH_DESIGN=cld_syn_region_wrap_west` |
| `cld_region_wrap_stream`, center region (eight endpoints, 32 `fakeram7_64x256`) | 480 MHz | 691,379 | 144,312 | +500 ps | `make synth SYNTH_DESIGN=cld_region_wrap_stream` |
| `cld_region_wrap_stream`, west region (six endpoints, 24 `fakeram7_64x256`), current RTL | 480 MHz | 517,014 | 108,104 | +505 ps | `make synth-block SYNTH_DESIGN=cld_syn_region_wrap_stream_west` |

The receive TDEST node bits of `cld_ni_stream` copy the node strap, so they
are constant at each instance, and the timing report names them instead of
timing them. The west
stream wrapper took 40 minutes of synthesis on one core, and its worst path
runs from an access point's transmit input to the keep bits of its packet
buffer. The target interface and region wrapper rows other than the west
stream wrapper were synthesized on RTL before the
changes of the configuration tree and router stage 1.

Each timing run prints the worst setup path of every OpenSTA path group and
fails on negative slack in any of them. Besides the two clocks, the group
`path delay` holds every path under a clock-crossing bound (one period of the
receiving clock, see the implementation document, Clock crossings), and after
placement the group `asynchronous` holds the recovery checks of the reset
release. Recovery is not timed on a netlist without wires, because its reset
nets are not buffered yet.

Placed with estimated wires at the slow corner, each path group judged
(`make place SYNTH_DESIGN=name`):

| Block | Cells | Area (um2) | Clock groups | Crossing bounds | Recovery |
| --- | --- | --- | --- | --- | --- |
| `cld_router`, full size, current RTL | 212,331 | 31,281 | -25 ps (missed, see below) | none | +1,049 ps |
| `cld_ni_axi_init` with reorder buffer | 150,750 | 26,851 | +244 ps network, +198 ps tile | +942 ps | +1,020 ps |
| `cld_ni_stream` with its receive buffer | 127,788 | 23,399 | +306 ps network, +525 ps tile | +1,097 ps | +969 ps |

Layout runs (`make pnr`) take each block whole or unit by unit at about
40,000 cells or fewer. The router is laid out whole at reduced size
(`cld_syn_router_reduced`: 10-bit payload and four table entries, with every
port, all six VCs, four-flit buffers, both allocators and the express
levels), because the full router is far past that size and stage 1 does not
read the payload or the tables. The reduced router, the configuration
block, the tree stage and the region port multiplexer pass, with every net routed, no DRC violation and
no negative slack at either corner:

| Block | Cells | Area (um2) | Setup, slow | Hold, slow | Setup, fast | Hold, fast | DRC | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `cld_cfg`, configuration tree depth 5 | 1,236 | 313 | +847.9 ps | +29.1 ps | +1,187.2 ps | +26.8 ps | 0 | `make pnr PNR_UNIT=cld_cfg` |
| `cld_cfg_stage` | 1,330 | 665 | +1,045.1 ps | +23.4 ps | +1,385.8 ps | +30.5 ps | 0 | `make pnr PNR_UNIT=cld_cfg_stage` |
| `cld_axi_mux`, two inputs as in the center region | 5,978 | 3,112 | +124.5 ps | +40.0 ps | +280.6 ps | +37.7 ps | 0 | `make pnr PNR_UNIT=cld_axi_mux` |
| `cld_syn_router_reduced`, RTL before the stage-1 front register | 40,052 | 11,904 | +25.2 ps | +23.7 ps | +1,138.3 ps | +27.3 ps | 0 | `make pnr PNR_UNIT=cld_syn_router_reduced` |

The routed reduced router is the RTL before the stage-1 front register, which
changes no cycle of the router's behaviour and gains 148 ps in the synthesized
reduced router. On the RTL with adaptive VC reuse the reduced router misses
the clock by 3.85 ps at the slow corner after global routing (5,613 um2,
fmax 479.2 MHz, `make pnr PNR_UNIT=cld_syn_router_reduced`), and its detailed
routing had 13,887 violations after the first pass and was unfinished. The
full-size router on the same RTL misses by 25 ps after placement with
estimated wires (total negative slack 668 ps,
`make place SYNTH_DESIGN=cld_router`). Both worst paths
start at the express schedule counter of the route unit and run through the
lateness compare and VC allocation to an input VC register. Of the interface units only the port
multiplexer has finished a layout run. The reorder buffer read engine
(+13.6 ps) and the target response injector (+2.6 ps) meet setup at the slow corner
after global routing, and their detailed routing was stopped unfinished. The
stream endpoint's tile side (`cld_ni_stream_tile`, 37,130 cells) meets setup
by +194 ps at the slow corner after global routing, and the initiator's clock
crossings (`cld_syn_ni_init_cross`, 32,590 cells) by +32.2 ps, and neither has
finished detailed routing. The stream transmit engine (`cld_ni_stream_tx`,
21,002 cells, 3,151 um2 after global routing) meets setup by +17.9 ps at the
slow corner and hold by +38.7 ps at the fast corner after global routing, and
its detailed routing was stopped in its first pass to free memory for other
runs. The receiver's read-out with its RAM macros, the reorder buffer at eight
write entries, the initiator network units and the target interface with a
header-wide payload have set-ups that have not been laid out. The set-ups and
the figures of every run are in `doc/implementation.rst`, and what was not run
is in `doc/known_issues.rst`.

`make gate` synthesizes the smallest memory build (one router, one
initiator, one region wrapper, the configuration block) and the smallest
stream build (one router, one stream interface, one stream region wrapper
with one access point, the configuration block) and runs each netlist in
Icarus from unknown state. Both pass on the current RTL. The memory netlist
(498,413 cells) leaves reset with every checked control output
known, writes and reads back one register, and writes and reads one tile
address through the region port (`make gate-mem`). The stream netlist
(484,665 cells) does the same register check and carries one frame from a
tile port to an access point and one back (`make gate-stream`).

`make formal` proves by k-induction that one router, with every port, all
six VCs and free tables, never returns a spare credit, never lets a credit
count pass four, never sends a flit into a full buffer and never grants a
held VC. With the unit lemmas below assumed on the units inside it, the
same router is proved by k-induction never to interleave packets on a VC, to
send every head by a port its table allows, and never to send an adaptive
head on a VC whose head before it is still unreported. Exactly-once delivery of a tracked
packet, flit order and the arbitration bound are proved bounded at six steps
from reset on that router, and the router properties, with a credit sum on
every router output VC, across a 3x3 mesh with a 1x1 region at depth 6. A
link task proves in full that the mesh carries every flit, credit and report
unchanged to the neighbour's port in the same cycle. The mesh properties are
stated as the composition of the router proofs and the link proof, whose
limits (one router's straps, three destinations, bounded delivery) are listed
in `doc/known_issues.rst`. Per-ID write response order, reserved entries and no loss or
duplication are proved by induction on the reorder buffer at four write
entries. The same read properties are proved bounded at eight slots, to
depth 11 for one ID, which reaches two chunks of one ID answering in reverse
order, and to depth 8 for two IDs. Placement inside the window is proved by
induction on the stream receiver at two flows and four slots, and per-flow
order, slot reservation by window credits and no loss by refusal are proved
bounded at depth 11.
The four router units have small lemmas of their own, each proved in full
by k-induction in `dv/formal_units`: every flit written to an input VC is
read exactly once and in order and every adaptive packet is reported once,
no later than its tail's credit; the switch moves at most one flit per input
and output on the VC its input holds; the route unit follows the loaded
table and marks every unroutable entry; and the VC allocator keeps one
holder per output VC, credits within zero and four, and grants an adaptive
VC to a router into a non-empty buffer only when every head sent on it has
been reported. The router tasks assume the lemmas only while every unit is
driven inside the environment its own proof allowed, and assert that
environment. The mesh proof does not use them. The
bounded router task assumes the credit properties that the induction proves,
and a dropped-flit check finds a flit lost between buffer and crossbar
within the depth. Each harness also runs in Verilator with the properties as
concurrent assertions, except the mesh credit sum, which reads signals
inside library routers. The router proof ties the table entries that no head
names to zero, which shrinks its model by about a third. These depths are
short of what the requirements ask (`doc/formal.rst`,
`doc/known_issues.rst`).

`.ci/run` on two cores (`taskset -c 0,1`) took 2,101 s (35 minutes) against
the 30 minutes aimed at (`env HOME= CI=true taskset -c 0,1 bash .ci/run` in a
fresh clone), and passed. Coverage was lines 3,019 of 3,052 (98.9%),
branches 12,892 of 13,220 (97.5%) and all 43 cover points.

| Stage | Time |
| --- | --- |
| lint | 180 s |
| test (313 tests and 1 known failing) | 786 s |
| coverage | 6 s |
| elab | 12 s |
| formal (router `frame` task 272 s of it) | 521 s |
| mutants (44 killed, 1 proved equivalent, 2 waived) | 596 s |

The previous design took 1,853 s beside layout runs. Mutant row M52 and the
8x8 register test add about a minute, and the cause of the rest of the
difference was not measured.
