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
keeps `cld_mesh` and `cld_cfg`. Its ports and rules are in `doc/stream.rst`.

## Running

The test command is:

```
make lint test elab formal mutants
```

`make lint` runs Verilator `-Wall` and slang on every shipped build
(`rtl/cld_noc_*.f`). `make test` builds and runs every testbench listed in
`dv/*/tests.txt`, the 8x8 top-level and mesh benches included. `make elab`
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
  and both resets alone;
- the APB configuration block with drain, drained status, error logs and
  interrupts, and the register header `sw/cld_regs.h`;
- bounded proofs of credit, interleaving, flit order and escape forwarding on
  one router (`make formal`), and Murphi models of the ordering and
  reservation protocol (`make model`).

@@RESULTS@@
