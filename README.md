# Caldera-NoC

Caldera-NoC is an 8x8 virtual-channel network on chip for a convolution
inference accelerator. It carries 256-bit flits on six virtual channels per
port, routes around two multi-tile memory regions with table-driven
deadlock-free adaptive routing, and gives each of the 56 tiles an AXI4
interface whose reorder buffer tracks 64 reads and 32 writes. Software
configures it over APB.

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
| `rtl/` | SystemVerilog RTL and the file lists (`cld_noc_mem.f`, `router.f`) |
| `dv/` | testbenches, the C reference model, Murphi models, mutant table |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst` |
| `sw/` | C register header `cld_regs.h` |
| `syn/` | elaboration checks, synthesis and timing set-up for the OpenROAD flow |

## Running

The test command is:

```
make lint test elab mutants
```

`make lint` runs Verilator `-Wall` and slang on the memory build,
`make test` builds and runs every testbench listed in `dv/*/tests.txt`,
and `make elab` reads the whole design into Yosys and fails on latches,
combinational loops, undriven and multiply driven nets. `make mutants` runs
the enabled rows of the mutant table in `dv/mutants`. Outside CI,
`make model` runs the Murphi models, `make synth` synthesizes one block
(`SYNTH_DESIGN`, default `cld_router`) with the OpenROAD flow on ASAP7 and
times it at the slow corner, and `make measure` runs the long measurements.
The tools are Verilator 5.052, slang, Yosys with read_slang, OpenSTA and the
OpenROAD flow scripts with ASAP7, and rumur from Debian.

## Status

The memory build (`cld_noc_mem`) is complete in RTL and runs end to end at
the small configuration (4x4 mesh, one 2x2 region). The stream build is not
built yet. Open items, failing tests and unmeasured targets are listed in
`doc/known_issues.rst`.

Features that work, each exercised by a test under `make test`:

- routers with six VCs of four flits per port, empty-buffer bypass, lookahead
  table routing, adaptive port selection with fallback to escape, express
  priority, unroutable-entry sinking with error reports;
- the C reference model, which builds all-to-all and application-specific
  tables with the closure rule, and checks reachability and acyclicity of the
  escape and express graphs;
- the initiator interface: clock crossing, write packing and read unpacking
  for every AXI4 burst type and size, burst splitting, address and
  access-point decode, ordering holds, reorder buffer, local errors,
  express token bucket, latency monitors, and both resets alone;
- the target interface and region wrapper with QoS arbitration and
  response return through the requesting access point;
- the APB configuration block with drain, drained status, error logs and
  interrupts, and the register header `sw/cld_regs.h`;
- Murphi models of the ordering and reservation protocol (`make model`).

Measured results:

| Quantity | Target | Result | Measured by |
| --- | --- | --- | --- |
| Zero-load latency, default tables, all 4,648 routes | at most 3h+4 | no route above 3h+4, worst margin 0 | `make measure` (`mesh_default/zero_load`) |
| Zero-load latency, small configuration, 324 routes | at most 3h+4 | exactly 3h+4 on every route | `make test` (`mesh/small_zero_load`) |
| Saturation, 5-flit packets, small configuration | 0.28 flit/node/cycle | 0.299 adaptive, 0.245 escape-only | `make test` (`mesh/small_saturation`, `mesh/small_saturation_escape`) |
| Express latency, small configuration, 20,000 cycles | at most 3h+16 | worst case 7 cycles inside the bound | `make test` (`mesh/small_express`) |
| One VC streaming five-flit packets | 0.8 flit/cycle | 0.800 escape, 0.833 adaptive stream | `make test` (`router/stream_*`) |
| Initiator read bandwidth with an ideal target | 90% of 9.6 GB/s | 100% | `make test` (`ni_init/bandwidth`) |
| `cld_router` setup slack at 480 MHz, ASAP7 slow corner, synthesized netlist | no negative slack | +155 ps worst, 266,682 cells, 34,970 um2 | `make synth` |

The other default 8x8 measurements (saturation, the express bound over
200,000 cycles, and the top-level interface bandwidth) are in
`dv/mesh_default` and `dv/top` for `make measure` and have not been run yet.
The 8x8 mesh testbench takes about 16 minutes to build.
