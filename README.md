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
| `dv/` | testbenches, the C reference model, proof harness, Murphi models, mutant table |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst` |
| `sw/` | C register header `cld_regs.h` |
| `syn/` | elaboration check, synthesis and timing set-up for the OpenROAD flow |

The stream build (`cld_noc_stream`) replaces the initiator interfaces with
`cld_ni_stream` and the region wrappers with `cld_region_wrap_stream`, and
keeps `cld_noc_core`, which holds `cld_mesh`, `cld_cfg` and the per-node
combining of their status. Its ports and rules are in `doc/stream.rst`.

## Running

The test command is:

```
make lint test coverage elab formal mutants
```

`make lint` runs Verilator `-Wall` and slang on every shipped build
(`rtl/cld_noc_*.f`). `make test` builds and runs every testbench listed in
`dv/*/tests.txt`, the 8x8 top-level and mesh benches included. `make coverage`
merges the line and branch coverage that `make test` collects from the unit
and small-configuration testbenches, prints it per RTL file against the 90%
targets, and checks that a test of every cover point in the test plans passed.
`make elab`
reads each build into Yosys, one elaboration per module, and fails on
latches, combinational loops, undriven and multiply driven nets. `make formal`
runs the bounded SymbiYosys proofs of one router and the same harness in
Verilator. `make mutants` runs the enabled rows of the mutant table in
`dv/mutants`. `.ci/run` runs these stages in turn, prints the time of each,
and sets its parallelism from the number of cores.

The top-level and mesh testbenches take `cld_router` and `cld_ni_axi_init`
from Verilator libraries that are built once per configuration
(`dv/lib`, listed in each folder's `libraries.txt`), because Verilator
otherwise writes the logic of every instance out separately. `USE_LIBRARIES=0`
builds them from the RTL instead.

`make test` builds the libraries first, several at once, and then builds each
testbench once for its whole test list. The generated C++ is compiled at
`-O1` (`OPT_FAST`), except for the files that hold a long initial process.
Verilator inlines every task call of a testbench's stimulus into such a
process, which compiles about five times as fast at `-O0` and runs only
between clock edges. When ccache is installed, the testbenches share the compiled
Verilator runtime through a cache in `build/ccache` (`USE_CCACHE=0` turns it
off). `.ci/run` installs ccache with the other Debian packages and runs the
proof tasks of `make formal` side by side.

On two cores (`taskset -c 0,1`) of a shared machine under a load average of
about 25 on its eight cores, the stages took the times below. The test stage
was timed with the testbench files left out of coverage, a change that was
taken back afterwards because it altered the order of the `top_small`
processes, so the twelve covered testbenches now compile somewhat longer.

| Stage | Time on two cores | Before these changes |
| --- | --- | --- |
| `make lint` | 660 s | 514 s |
| `make test` | 2,639 s | 3,960 s |
| `make coverage` | 3 s | 8 s |
| `make elab` | 19 s | 33 s |
| `make formal` | 319 s | 478 s |
| `make mutants` | 480 s | 323 s |

All six stages took 4,120 s. The lint runs the same commands as before, and
its processes took the same processor time (373 s for the memory build). The
first two figures of the last column were taken the same morning on the same
loaded machine. The other four come from an earlier two-core run on a lighter
load.

Outside CI, `make model` runs the Murphi models, `make synth` synthesizes one
block (`SYNTH_DESIGN`) with the OpenROAD flow on ASAP7 and times it at the
slow corner, `make place` takes it through placement, and `make measure` runs
the long measurements. The tools are Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, OpenSTA and the OpenROAD flow scripts with ASAP7, and
rumur from Debian.

## Status

Both builds are complete in RTL. The memory build (`cld_noc_mem`) runs end to
end at the default 8x8 configuration and at the small configuration (4x4
mesh, one 2x2 region). The stream build (`cld_noc_stream`) runs end to end at
both configurations. Failing tests, missed or unmeasured targets and known
weaknesses are listed in `doc/known_issues.rst`.

Features that work, each exercised by a test under `make test`:

- routers with six VCs of four flits per port, empty-buffer bypass, lookahead
  table routing, adaptive port selection with fallback to escape, express
  priority, unroutable-entry sinking with error reports;
- the C reference model, which builds all-to-all and application-specific
  tables with the closure rule, balances escape crossings of the narrow cuts,
  and checks reachability and acyclicity of the escape and express graphs;
- the initiator interface: clock crossing, write packing and read unpacking
  for every AXI4 burst type and size, burst splitting, address and
  access-point decode, ordering holds, reorder buffer, local errors,
  express token bucket, latency monitors, and both resets alone;
- asynchronous FIFOs whose sides open and close only on their own clock,
  with a clear handshake across a reset of either side;
- the target interface and region wrapper with QoS arbitration and
  response return through the requesting access point;
- the stream interface: TDEST check with discard and UNROUTE log, packets of
  up to 128 bytes with per-flow sequence numbers, window credits, a 64-slot
  receive reorder buffer in four RAM banks, 128/256-bit conversion, drain,
  and both resets alone. A refused packet still returns its window credit,
  so a wrong flow setting never leaves a sender hung;
- the APB configuration block with drain, drained status, error logs that
  flag a second report of one node in the same cycle, and interrupts, and the
  register header `sw/cld_regs.h`;
- bounded proofs of credit, interleaving, flit order and escape forwarding on
  one router (`make formal`), and Murphi models of the ordering and
  reservation protocol (`make model`).

Measured results against the targets of the requirements:

| Quantity | Target | Result | Measured by |
| --- | --- | --- | --- |
| Zero-load latency, default tables, all 4,648 routes | at most 3h+4 | no route above 3h+4, worst margin 0 | `make test` (`mesh_default/zero_load`) |
| Zero-load latency, small configuration, 324 routes | at most 3h+4 | exactly 3h+4 on every route | `make test` (`mesh/small_zero_load`) |
| Saturation, 5-flit packets, default configuration | 0.28 flit/node/cycle | 0.150 adaptive, 0.118 escape-only (missed) | `make measure` (`mesh_default/saturation_adaptive`, `saturation_escape`) |
| Saturation, 5-flit packets, small configuration | 0.28 flit/node/cycle | 0.314 adaptive, 0.245 escape-only | `make test` (`mesh/small_saturation`, `small_saturation_escape`) |
| Express latency, default configuration, 200,000 cycles | at most 3h+16 | seed 9: one packet of 710,824 at 3h+17 (missed), all others within 3h+14; seed 10: all 710,827 within 3h+16 | `make measure` (`mesh_default/express_bound`, `express_bound_seed2`) |
| Interface bandwidth, memory build, 8x8, tile 26 from a center access point | 90% of 9.6 GB/s | 100.0% (16.00 bytes per tile cycle) | `make test` (`top/bandwidth`) |
| Interface bandwidth, stream build, 8x8, two tiles six hops apart | 90% of 9.6 GB/s | 100.0% (16.00 bytes per tile cycle) | `make test` (`top_stream/bandwidth`) |
| RTL line and branch coverage, unit and small-configuration testbenches | 90% of lines, 90% of branches | 100.0% of Verilator line points (2,842), 98.5% of branches (11,834 of 12,017), 46 lines excluded with reasons | `make coverage` |
| One VC streaming five-flit packets | 0.8 flit/cycle | 0.800 escape, 0.833 adaptive stream | `make test` (`router/stream_*`) |
| Busiest escape link, uniform traffic, default tables | even share 2.85 | 3.76 (5.62 before balancing) | C model, printed by every `mesh_default` test |

Block timing at the ASAP7 slow corner, setup only. The timing run fails on
any missing port delay or unconstrained endpoint. The two interface rows and
the 64-bit router netlist row were synthesized on the current RTL. The other
router rows and the region wrapper rows predate three later changes: the RAM
wrapper no longer holds read data (1,024 fewer flops per endpoint of
`cld_region_wrap_stream`), the region multiplexer gates RREADY and BREADY with
VALID, and the router reports flits on VC 6 and 7 through one more report
register.

| Block | Clock | Cells | Area (um2) | Worst setup slack | Measured by |
| --- | --- | --- | --- | --- | --- |
| `cld_router`, 64-bit payload, placed | 480 MHz | 104,556 | 14,043 | +6 ps | `make place SYNTH_DESIGN=cld_syn_router_narrow` |
| `cld_router`, 64-bit payload, netlist | 480 MHz | 108,361 | 14,390 | +482 ps | `make synth SYNTH_DESIGN=cld_syn_router_narrow` |
| `cld_router`, full size, netlist | 480 MHz | 219,507 | 32,103 | +433 ps | `make synth SYNTH_DESIGN=cld_router` |
| `cld_ni_axi_init` with reorder buffer (four `fakeram7_64x256`) | 480 / 600 MHz | 154,392 | 27,089 | +713 ps network, +494 ps tile | `make synth SYNTH_DESIGN=cld_ni_axi_init` |
| `cld_ni_axi_targ` | 480 MHz | 53,169 | 7,142 | +1,181 ps | `make synth SYNTH_DESIGN=cld_ni_axi_targ` |
| `cld_region_wrap`, center region | 480 MHz | 455,314 | 60,799 | +1,080 ps | `make synth SYNTH_DESIGN=cld_region_wrap` |
| `cld_cfg` | 480 MHz | 5,923 | 833 | +1,410 ps | `make synth SYNTH_DESIGN=cld_cfg` |
| `cld_ni_stream` with its receive buffer (four `fakeram7_64x256`) | 480 / 600 MHz | 116,324 | 22,253 | +912 ps network, +1,062 ps tile | `make synth SYNTH_DESIGN=cld_ni_stream` |
| `cld_region_wrap_stream`, center region (eight endpoints, 32 `fakeram7_64x256`) | 480 MHz | 668,157 | 141,373 | +443 ps | `make synth SYNTH_DESIGN=cld_region_wrap_stream` |

The router is placed at a 64-bit payload from the same RTL, because the
full-size router does not place in reasonable time. The two region wrappers
are synthesized one module at a time. The receive TDEST node bits of
`cld_ni_stream` copy the node strap, so they are constant at each instance,
and the timing report names them instead of timing them. Routing, hold, the
fast corner and place and route of the whole block (`make pnr`) have not been
run.

`make formal` proves, bounded at 10 and 9 cycles from reset, that one router
never sends a flit without a downstream credit, never lets a credit count pass
four, never interleaves packets on an output VC, keeps body flits in order and
sends escape and express heads on the escape port of their route. It takes
about 8 minutes on two cores.

`.ci/run` on two cores (`taskset -c 0,1`) passed in 3,590 s (60 minutes)
against the 30 minutes aimed at: lint 472 s, test 2,276 s (all testbenches,
coverage on the small ones), coverage 8 s, elab 33 s, formal 478 s and
mutants 323 s (34 killed, 2 waived).
