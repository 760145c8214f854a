Top-level verification
======================

The memory build is verified at its ports by one testbench, ``cld_top_tb``,
built twice. The small build uses ``CldSmallCfg`` (a 4x4 mesh with one 2x2
region in the middle, 12 tiles, 8 access points and 2 region AXI ports) and
carries the random and reset runs. The default build uses ``CldDefaultCfg``
(8x8, both regions) for the smoke tests, the route around the west region and
the interface-bandwidth measurement. The register test runs in both builds,
because the number of regions sets which access-point table offsets are
decoded. The testbench folders are ``dv/top_small``
and ``dv/top``. They share the source in ``dv/top`` and ``dv/common`` and differ
only in the ``CLD_SMALL`` define of their ``tb.f``.

Testbench
---------

Every tile port is driven by a tile master, every region AXI port is answered
by a region slave, and one APB master programs the registers. The models are
plain SystemVerilog classes in ``dv/common/cld_tb_pkg.sv`` that reach the
ports through the interfaces in ``dv/common/cld_tb_if.sv``. Each model drives
its outputs 1 ps after the rising edge of its clock and samples the handshakes
at the falling edge, so it never races the design. The network clock has a
2083 ps period and the tile clock a 1667 ps period with an unrelated phase.

A flit monitor (``dv/common/cld_flight_monitor.sv``) is bound into
``cld_mesh`` in both builds. At every falling edge of the network clock it
counts the valid flits on the local and access-point links into the mesh and
out of it, and it notes every cycle in which a flit is on those links or
inside the mesh. A test zeroes the counts while the network is empty, because
the links hold random values in the first cycle of reset.

.. list-table:: Bus-functional models
   :header-rows: 1

   * - Model
     - Behaviour
   * - ``cld_tile_master``
     - AXI4 master with 128-bit data. It issues FIXED, INCR and WRAP bursts of
       every size and length, random strobes, exclusive requests and random
       AxQOS, AxCACHE and AxPROT. Valid gaps on AW, W and AR and ready stalls
       on B and R are set in percent. W beats may go with their AW or only
       after it was accepted.
   * - ``cld_region_slave``
     - AXI4 slave with 256-bit data over the model's region memory. It has a
       configurable latency with random jitter, ready stalls on AW, W and AR,
       valid gaps on R and B, read interleaving depth one, and in-order or
       shuffled completion across IDs that keeps per-ID order. Words marked in
       the model answer SLVERR and are not written.
   * - ``cld_apb_master``
     - APB4 master with a PREADY timeout. A transfer that is asked for in the
       cycle after the previous one completes starts its setup phase at once,
       with no idle cycle between the two.

The region slave checks every request against the region-port rules of the
interface specification. A request must be an INCR burst of 32-byte beats,
one to four beats long, inside one 128-byte block and inside the region's
window, with AxLOCK clear.

Reference model
---------------

The C model is reached over DPI. ``dv/model/cld_mem.c`` holds a byte memory
of every region window, the address decode, the access-point tables of every
interface and the request-valid bit of every routing-table entry, and it
predicts every response. ``dv/model/cld_topo.c`` and ``dv/model/cld_route.c``
build the escape-only default tables from the all-to-all graph and check them
before you load them. Unwritten bytes hold a fixed hash of their address in
both the reference memory and the region memory.

A tile master predicts a burst when its AR or AW handshake completes.

- An address outside every window gives DECERR.
- A part whose access point sits at a node without a valid request entry in
  the source router's table gives DECERR.
- A WRAP burst with a length other than 2, 4, 8 or 16, an unaligned WRAP
  start, or a size above 16 bytes gives SLVERR on the whole burst.
- A read beat from a 32-byte word marked as a region error gives SLVERR. A
  write that touches such a word gives SLVERR on B.
- Exclusive requests give OKAY, never EXOKAY.
- Read data comes from the reference memory on the beat's byte lanes.
- BRESP is the most severe part, DECERR over SLVERR over OKAY.

Writes enter the reference memory when their B arrives. To keep exact data
checks, a tile master starts a burst only when it cannot overlap a live write
of the same tile, and every tile uses its own address slice. Bytes written by
a burst that a reset cut short become unknown and are not compared until they
are written again.

Responses are matched per ID in request order. A B or R beat with no burst
outstanding on its ID, a wrong RLAST, a wrong response or a wrong byte is an
error. Each run has a cycle limit, and a watchdog fails the run when bursts
are outstanding and none completes for 40,000 network cycles. Every run ends
with a line that contains PASS or FAIL, and a failing run exits non-zero.

Running the tests
-----------------

``make test`` builds both folders, the 8x8 one first because it takes
longest, and runs their ``tests.txt`` lists with random initial state,
assertions on from the tenth network cycle of the power-up reset, and seed 1.
To run one test by hand, you build the folder with
``make test TESTBENCHES=top_small TEST_ONLY=smoke`` and then pass the test's
plusargs to the binary.

.. code-block:: sh

   build/top_small/Vtb +verilator+rand+reset+2 +verilator+seed+1 +test=random +seed=2

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+test=``
     - ``smoke``
     - Test to run
   * - ``+seed=``
     - 1
     - Seed of every model's generator
   * - ``+count=``
     - 40
     - Random bursts per tile
   * - ``+max_live=``
     - 6
     - Bursts outstanding per tile in random runs
   * - ``+error_pct=``
     - 0
     - Share of random bursts that are unmapped or forbidden
   * - ``+gap=``, ``+stall=``
     - 10, 10
     - Valid gaps and ready stalls in percent on every channel
   * - ``+max_cycles=``
     - 2,000,000
     - Network-cycle limit

The router, the initiator interface and the target interface are compiled once
per configuration, not once per instance. Each folder's ``libraries.txt``
names the modules and their configuration, and ``dv/run_suite.sh`` Verilates
each of them with ``--lib-create`` from its parameterless top in ``dv/lib``,
with assertions on and random initial state, and reuses the library in every
folder of that configuration. In the testbench, a module of the same name and
parameters from ``dv/lib`` takes the place of the RTL file, and the build
stops when its parameters differ from those of the library. Signals inside
these modules cannot be traced, so you set ``USE_LIBRARIES=0`` to build a
folder from the RTL alone. ``make lint`` and ``make elab`` always read the
RTL.

Every file that Verilator writes reads the whole model header, which takes one
to two seconds to compile. Each library and testbench is therefore compiled
from a few files that include the generated ones. A module of a megabyte or
more of code gets files of its own of up to 1.5 MB, and the smaller modules
share files, so that a change to one module recompiles about as much code as
it would file by file.

A passing test writes its coverage data itself, through
``cld_coverage_save`` in ``dv/common/cld_coverage.cpp``, just before
``$finish``. The final block of each library wrapper deletes its library
model, and the write that the Verilator main loop makes after the final blocks
would read that model's counters from freed memory. That write goes to
``/dev/null``. Without the save, most points inside a library read about 1.7
billion in ``top_small`` and counted as hit whether or not a test reached
them, and the figures changed when only the testbench files were built without
coverage, although both builds ran the same handshakes in the same cycles.
With it, the two builds give the same count at every RTL coverage point in
each of the 17 tests of ``top_small``.

Tests
-----

Every test except ``registers`` first waits for STATUS.DRAINED, loads the
escape-only tables, and clears DRAIN. ``cfg_reset_access`` does this only
after its network resets, and ``tile_reset_drain`` clears DRAIN only after its
tile reset. The small build loads every entry. The default build loads only
the entries on the escape routes between the tiles its test uses and the
access points of their regions, because the 3,136 entries of the full mesh
take about 22,000 network cycles over APB. A tile whose route is not loaded
gets DECERR, which the model predicts.

.. list-table:: Small configuration (``dv/top_small``)
   :header-rows: 1

   * - Test
     - What it checks
   * - ``registers``
     - ID and CONFIG, reset values of the global and node registers and of
       the access-point tables, PSLVERR and zero data for undecoded spaces,
       offsets and region nodes, refusal of table writes unless drained, and
       refusal of an access-point entry at or above the region's count. At a
       tile's node, every AP_TABLE entry of a region that the build does not
       have, up to region 3 (offsets 0x820 to 0x87F here), answers PSLVERR
       and reads 0. A write to one such entry of each of these regions while
       drained, and its read-back, answer PSLVERR too.
   * - ``smoke``
     - One 128-byte write and read-back per tile.
   * - ``bursts``
     - Write and read-back of 220 burst shapes spread over every tile, all
       planned before any is issued: at
       each size from 1 to 16 bytes, FIXED bursts of all 16 lengths, WRAP
       bursts of every legal length wrapping after the first beat and before
       the last, and INCR bursts of 1 to 17, 32, 64, 128 and 256 beats with
       unaligned starts and random strobes. Tile 0 adds a whole 4 KiB write
       and read.
   * - ``reverse_order``
     - Same-ID reads to a slow access point (300-cycle region latency) and a
       fast one (1 cycle) return in issue order, also for one burst that
       spans both.
   * - ``errors``
     - DECERR for unmapped reads and writes, SLVERR for forbidden WRAP lengths,
       unaligned WRAP starts and 32-byte transfers, an exclusive read and
       write answered OKAY with the data written, SLVERR on the region words
       that answered it, and DECERR with an UNROUTE log and IRQ_STATUS bit 1
       after one table entry at the source router was cleared while drained.
   * - ``ap_spread``
     - Reads with every value of address bits 9 to 7 reach the region port
       of the access point the reset table names. With all entries set to the
       last access point every read reaches that port. Writes of out-of-range
       entries are refused.
   * - ``ordering``
     - One tile writes a rising count to one address while another reads it
       with one ID, with FIXED bursts among the reads. No read sees the count
       go backwards.
   * - ``drain``
     - DRAIN set with traffic in flight and 200-cycle regions. STATUS.DRAINED
       never reads 1 while a region owes a response, and no request reaches a
       region after it reads 1. A router table is rewritten while drained and
       traffic resumes. DRAIN is then set again while fresh injection races
       it.
   * - ``tile_reset``
     - Tile 1 is reset with W beats of a 1 KiB write still owed, then again
       with a 4 KiB read partly returned. The other tiles keep running. A
       same-ID read is driven in the first tile cycle after each reset and
       must complete with correct data.
   * - ``network_reset``
     - The network is reset with W beats owed and a read partly returned.
       Every burst outstanding when the reset is asserted, and every burst
       accepted in the three tile cycles after it, ends with its expected
       response or SLVERR. A read driven in the first cycle after the reset
       completes once the tables are reloaded and DRAIN is cleared.
   * - ``random_seed1``, ``random_seed2``
     - Random bursts on every tile with 5% unmapped or forbidden bursts,
       shuffled region completion and latency jitter.
   * - ``backpressure``
     - Random bursts with 50% valid gaps and ready stalls on every channel
       of every tile and region port.

.. list-table:: Default configuration (``dv/top``)
   :header-rows: 1

   * - Test
     - What it checks
   * - ``registers``
     - As in the small build. The regions that the build does not have are
       regions 2 and 3 (offsets 0x840 to 0x87F).
   * - ``smoke``
     - Every tile writes 128 bytes to each region and reads them back, all
       tiles at once. Each tile uses the access point that the reset
       access-point table gives its address, and only those routes are
       loaded.
   * - ``west_around``
     - The tile beside the south end of the west region uses the access point
       at its north end, and the reverse. Both routes must go around the
       region.
   * - ``ap_spread``
     - As in the small build, for both regions.
   * - ``bandwidth``
     - The tile at (6,3) streams 128-byte reads (INCR, 8 beats of 16 bytes,
       IDs 0 to 7, up to 48 outstanding) from the center-region access point
       at (2,3) with a region that never stalls. R bytes are counted over
       8,000 tile cycles after 3,000 cycles of warm-up. The test fails below
       14.4 bytes per tile cycle (90% of 9.6 GB/s).
   * - ``tile_reset_drain``
     - The tables are loaded, but DRAIN stays set from the power-up reset.
       Tile 9 has three INCR reads of 16 beats of 16 bytes into region 1
       (IDs 4, 5 and 4) accepted and held, and tile 10 one more. Tile 9 is
       then reset for five tile cycles. A read with ID 4 driven in the first
       tile cycle after the reset must be accepted while DRAIN is still set.
       Once DRAIN is cleared, it and two more reads with IDs 5 and 4 complete
       with correct data, and so does the read of tile 10. The held reads
       return nothing, and the regions see only the two chunks of each read
       that completed.

Configuration tests
~~~~~~~~~~~~~~~~~~~

Both builds, ``dv/top`` and ``dv/top_stream`` at 8x8 and ``dv/top_small``
and ``dv/top_stream_small`` at 4x4, run four tests of the configuration path
from the APB port to every node. They are written from the
register specification and wait on the APB handshake or on STATUS, never on a
fixed number of cycles, so they hold whatever the number of register stages
between ``cld_cfg`` and the nodes. The pairs of ``cfg_reports`` come from a
quad tree over the node positions, in which a block at level k covers 2^k by
2^k positions and its four children are numbered south-west, south-east,
north-west and north-east. In the 8x8 builds they are nodes 0 and 1 and nodes
2 and 11 (one 2x2 block), 8 and 2 (one 4x4 block, the lower node in the later
child), and 7 and 33 and 12 and 3 (the whole mesh). In the 4x4 builds they are
0 and 1, 4 and 2, and 13 and 7.

.. list-table:: Configuration tests
   :header-rows: 1

   * - Test
     - What it checks
   * - ``cfg_nodes``
     - With DRAIN set, a random routing-table entry and an interface register
       are written at every live node and then read back: LAT_THRESHOLD in
       the memory build, SBUCKET_RATE of every tile and access-point endpoint
       in the stream build. Reads of both offsets at nodes under a region and
       past the mesh answer PSLVERR with zero data.
   * - ``cfg_drain``
     - The corner tiles, the nodes farthest from ``cld_cfg``, carry traffic
       (reads of both regions in the memory build, frames to the opposite
       corner in the stream build). DRAIN is set at eight points of the
       traffic, and STATUS is read until DRAINED is 1. No STATUS read that
       returns DRAINED may overlap a cycle with a flit in the mesh or on its
       edge links, and no flit may enter the mesh during 100 cycles after it.
   * - ``cfg_reports``
     - The tiles of each pair of nodes offer a request to an unroutable
       destination in the same tile cycle, once in each order. UNROUTE is read
       until it is valid, and it must then hold the lower node with overflow
       set, and IRQ_STATUS bit 1 must be set. The memory build clears the two
       source entries first and the stream build sends to the local port of a
       node under a region.
   * - ``cfg_reset_access``
     - The network is reset ten times, and an APB transfer starts its setup
       phase in each of the first ten cycles after the release: a global
       read, a PATIENCE write and read-back, or reads of an interface
       register of the farthest corner node. Each must complete with the
       reset value or the written value, and the table entry of that node
       for node 0 must read zero. The memory build writes that entry before
       the first reset and loads the tables only after the last, and the
       stream build reloads its tables after the resets. The corner tiles then
       carry traffic.

Cover points
------------

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Test
   * - Each burst type, every size 1 to 16 bytes, every FIXED and WRAP length
     - ``bursts``
   * - INCR lengths 1 to 17 and 32 to 256, 4 KiB bursts, unaligned starts
     - ``bursts``, random runs
   * - Narrow WRAP across the 128-to-256-bit converter
     - ``bursts``
   * - Same ID on two access points, later one answered first
     - ``reverse_order``
   * - DECERR unmapped, DECERR unroutable, SLVERR forbidden, SLVERR region
     - ``errors``, ``random_seed1``
   * - Exclusive read and write
     - ``errors``, random runs
   * - Stalls on every channel of every port
     - ``backpressure``
   * - Tile reset with W owed, tile reset mid-read
     - ``tile_reset``
   * - Network reset with W owed and mid-read
     - ``network_reset``
   * - Access in the first cycle after each reset
     - ``tile_reset``, ``network_reset``
   * - Tile reset while split reads wait under DRAIN
     - ``tile_reset_drain``
   * - DRAINED read while a region owes a response
     - ``drain``
   * - Table rewrite while drained, then traffic
     - ``drain``
   * - Every access-point table entry of every region
     - ``ap_spread``
   * - Route around the west region
     - ``west_around``
   * - Table entry and interface register written and read at every node
     - ``cfg_nodes``
   * - DRAINED polled with flits in flight toward the corner tiles
     - ``cfg_drain``
   * - Two unroutable reports in one cycle from nodes that meet at each tree
       level
     - ``cfg_reports``
   * - APB setup in each of the first ten cycles after the network reset
     - ``cfg_reset_access``

Results
-------

The figures below come from one run of the four top-level testbenches on the
current design with seed 1 and random initial state, as ``make test`` runs
them (``dv/run_suite.sh top top_small top_stream top_stream_small``). The
default build takes the router and initiator interface from the
default-configuration libraries. It simulated about 500 network cycles per
second (``smoke``, 13,550 cycles in 27 s).

.. list-table:: Small build, seed 1
   :header-rows: 1

   * - Test
     - Result
   * - ``registers``
     - passes in 757 network cycles
   * - ``smoke``
     - passes in 1,684 network cycles
   * - ``bursts``
     - passes in 7,790 network cycles
   * - ``reverse_order``
     - passes in 3,301 network cycles
   * - ``errors``
     - passes in 2,474 network cycles
   * - ``ap_spread``
     - passes in 2,717 network cycles
   * - ``ordering``
     - passes in 8,629 network cycles
   * - ``drain``
     - passes in 7,938 network cycles
   * - ``tile_reset``
     - passes in 5,063 network cycles
   * - ``network_reset``
     - passes in 5,157 network cycles
   * - ``random_seed1``, ``random_seed2``, ``backpressure``
     - pass in 3,800, 3,576 and 3,125 network cycles
   * - ``cfg_nodes``, ``cfg_drain``, ``cfg_reports``, ``cfg_reset_access``
     - pass in 3,296, 5,221, 2,752 and 2,584 network cycles

.. list-table:: Default build, seed 1
   :header-rows: 1

   * - Test
     - Result
   * - ``registers``
     - passes in 1,025 network cycles
   * - ``smoke``
     - passes in 13,550 network cycles
   * - ``west_around``
     - passes in 1,215 network cycles
   * - ``ap_spread``
     - passes in 5,599 network cycles
   * - ``bandwidth``
     - passes in 9,476 network cycles
   * - ``tile_reset_drain``
     - passes in 1,520 network cycles
   * - ``cfg_nodes``, ``cfg_drain``, ``cfg_reports``, ``cfg_reset_access``
     - pass in 5,092, 10,547, 2,963 and 9,166 network cycles

.. list-table:: Configuration tests of the stream builds, seed 1
   :header-rows: 1

   * - Folder
     - ``cfg_nodes``
     - ``cfg_drain``
     - ``cfg_reports``
     - ``cfg_reset_access``
   * - ``dv/top_stream_small``
     - 3,496
     - 3,923
     - 1,999
     - 3,449
   * - ``dv/top_stream``
     - 5,580
     - 5,903
     - 1,220
     - 2,239

The figures are network cycles to PASS. ``cfg_drain`` set DRAIN with up to
174 flits in the mesh in ``dv/top``, 66 in ``dv/top_small``, 114 in
``dv/top_stream`` and 73 in ``dv/top_stream_small``. In the stream builds the
frames of the last two or three rounds had already left the mesh when DRAIN
was set, so those rounds check only that DRAINED follows.

.. list-table:: Measured results
   :header-rows: 1

   * - Measurement
     - Target
     - Result
   * - Interface bandwidth, ``dv/top`` ``bandwidth``
     - at least 14.4 bytes per tile cycle
     - 16.00 bytes per tile cycle (100%), tile 26 reading 128-byte blocks
       from access point 7 of the center region
