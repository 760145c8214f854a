Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and known weakness of the block as it stands. Each line gives the
reason. A failing test in this list is marked ``xfail`` in its test list, so
it runs and is reported but does not fail ``make test``.

Failing tests
-------------

- ``mesh/small_stalled_access_point_escape`` (``xfail``): with an access point
  stalled and three five-flit requests for it sent from the neighbouring
  router, the second and third requests fall back to escape and hold the
  escape buffer of the access-point router's input. Transit packets that fall
  back to escape on that link wait behind them for the whole stall (14 of 96
  late, worst 1,991 cycles in a 2,000-cycle stall). The tail report of an
  access-point allocation protects the adaptive VCs only, as the router
  specification states.

Missed targets
--------------

- Saturation on the default configuration is 0.23 flit per node per cycle on
  seed 1 and 0.22 on seed 2 with adaptive tables, and 0.16 on both seeds with
  escape-only tables, by the open-loop method, against the target of 0.28.
  The figures come from single loads of ``make measure`` (``mesh_default``
  tests ``openloop_adaptive_*`` and ``openloop_escape_*`` with
  ``+patience=8``) on the default tables, which give each class its own
  escape routes. With the escape routes shared by both classes
  (``+escape_routes=shared``) the figures are 0.22 and 0.15 on both seeds.
  The split lowers the model's busiest escape link of both classes from 3.76
  to 3.62 per flit/node/cycle and the share of adaptive packets that fall
  back at 0.23 on seed 1 from 39.5% to 33.9%. At 0.23 on seed 2, which still
  saturates, the request escape VC of the busiest links is busy 84% to 96% of
  the cycles and the response escape VC 58% to 73%, which the model does not
  predict. The backlogged tests and the full sweeps were measured with shared
  routes only: 0.176 (``saturation_adaptive``, marked ``xfail``), 0.187 with
  patience 16 (``saturation_adaptive_patience_16``, marked ``xfail``), 0.118
  (``saturation_escape``) and 0.22 (``saturation_openloop_adaptive``, marked
  ``xfail``). Reusing an adaptive VC on a router link once its head has been
  reported allocated downstream raised the open-loop figure from 0.19 and
  0.20 and halved the share of adaptive packets that fall back near the
  knee. Every patience from 4 to 16 gave the same figure with shared routes,
  and 16 came closest to stable at 0.23, so it is the reset value. With
  shared routes at 0.22 on seed 1 the link monitor counts an allocation loss
  of 3.89% of the router-link cycles (0.50% with the waiting input port
  sending nothing) and holds each adaptive VC on a router link 11.3 cycles
  per five-flit packet from the head's grant until the VC is grantable again
  (median 9, 99th percentile 37), of which 1.5 cycles come after the tail's
  grant (``mesh_default`` test ``openloop_adaptive_022``). Adaptive VC reuse
  and per-class escape routes were the two attempts at this figure. The
  analysis is in :doc:`verification_mesh` (Saturation analysis).
- ``.ci/run`` takes 35 minutes (2,101 s) on two cores (``taskset -c 0,1``),
  against the 30 minutes aimed at. The previous design took 1,853 s beside
  layout runs. Row M52 and the 8x8 register test add about a minute, and the
  cause of the rest of the difference, as of the 3,734 s of an older design,
  was not measured.
  The test stage takes 786 s of it, the proofs and their harness simulations
  521 s (the router ``frame`` task 272 s), the mutants 596 s (the ten router
  rows M42 to M51 rebuild the router testbench each, and M52 the 4x4
  top-level testbench in 54 s) and the Verilator lint of the two 8x8 builds
  180 s.
  What remains is bound by processor time: the 3x3 mesh proof, the
  single-threaded lint of each 8x8 build, the builds of the top-level
  testbenches and the table loads through the register bus, which take most
  of the cycles of the 8x8 top-level tests. Building the default 8x8 tables
  with split escape routes takes about 8.6 s of each 8x8 test.

Targets not yet measured
------------------------

- Only ``cld_cfg``, ``cld_cfg_stage`` and ``cld_axi_mux`` pass a layout run
  on the current RTL (``make pnr PNR_UNIT=cld_cfg``, ``PNR_UNIT=cld_cfg_stage``,
  ``PNR_UNIT=cld_axi_mux``). Of the other interface units:

  - ``cld_ni_rob_read`` (14,504 cells) meets setup at the slow corner at
    every stage that finished: +16.5 ps after placement, +15.9 ps after
    clock tree synthesis and +13.6 ps after global routing, with hold
    +22.9 ps at the fast corner (``make pnr PNR_UNIT=cld_ni_rob_read``).
    Detailed routing was stopped early in its second pass after the first
    left 6,174 violations, so the run has no routed figures. The margin is
    thin because the ejection word index arrives at 30% of the cycle and the
    chunk-end and load outputs must leave by 50%. A registered chunk end or
    load would change the cycles at the ports and needs a design review.
  - ``cld_targ_inject`` (20,134 cells) meets its port budgets after global
    routing with +2.6 ps of setup slack at the slow corner and +41.2 ps of
    hold slack. The path runs from the tracking table's done flags through
    the write-response find-first and the lane choice to the free-entry
    index at the 50% point. Detailed routing was stopped unfinished with 603
    violations after its second pass (``make pnr PNR_UNIT=cld_targ_inject``).
  - ``cld_ni_init_tile`` did not finish detailed routing in an earlier run
    (after global routing setup +177.8 ps at the slow corner and hold
    +31.3 ps at the fast corner, ``make pnr PNR_UNIT=cld_ni_init_tile``), and
    a rerun on the current RTL was stopped in the first detailed-routing pass
    to free memory. ``cld_syn_ni_init_cross`` (32,590 cells) meets setup by
    +32.2 ps at the slow corner after global routing, and its detailed
    routing was stopped before it began, to keep memory for the tests
    (``make pnr PNR_UNIT=cld_syn_ni_init_cross``).
  - ``cld_ni_stream_tile`` (37,130 cells) meets setup by +194.1 ps at the
    slow corner after global routing. Its first detailed-routing pass took
    66 minutes on two threads of a loaded machine and left 6,434 violations
    at 11 GB, and the run was stopped in its second pass
    (``make pnr PNR_UNIT=cld_ni_stream_tile``).
  - ``cld_ni_stream_tx`` (21,002 cells) meets setup at the slow corner at
    every stage that finished: +49.2 ps after placement, +46.1 ps after
    clock tree synthesis and +17.9 ps after global routing, with hold
    +38.7 ps at the fast corner (``make pnr PNR_UNIT=cld_ni_stream_tx``).
    The path runs from the drain flag through the data pick to the credit
    packet's taken flag, which is handed to the receiver at 60% of the
    cycle. Detailed routing was stopped unfinished in its first pass, at 40%
    with 1,121 violations after 14 minutes and 5.5 GB, because the machine
    had less than 4 GB free. Running the same command again resumes at
    detailed routing.
  - ``cld_ni_stream_rx_read`` (7,647 cells and the receiver's four RAM
    macros) has a set-up but has not been laid out
    (``make pnr PNR_UNIT=cld_ni_stream_rx_read``), because the machine did
    not have 12 GB free before the run would have had to start. No RAM macro
    has been routed.
  - The rest of the stream receiver has no set-up. ``cld_ni_stream_rx`` is
    62,649 cells, past the 50,000 of a layout run, and neither its flow
    count nor its slot count is a parameter, so it has no reduced size. Its
    slot table and flow picker must move into a module of their own before
    they can be laid out.
  - ``cld_syn_ni_rob_reduced`` is the whole reorder buffer with all 64
    read slots and its four RAM macros, and eight instead of 32 write
    entries (48,484 cells against 55,301). It has not been laid out. Timed
    against its own constraints after synthesis, it misses setup by 50.9 ps
    on the path from a write chunk's first flag to the write free flag. The
    first flag is decoded in the write collector and reaches the free flag
    through a multiplexer, so the collector, the reorder buffer and issue
    share one cycle.
  - ``cld_syn_ni_init_net`` holds the registers, the read splitter, the
    write collector, both decoders, injection and ejection of the initiator
    network side (24,500 cells), and has not been laid out. The issue
    logic, the ordering records and the hazard compare over 64 slots sit in
    ``cld_ni_init_net`` itself and are not in any set-up.
  - ``cld_ni_axi_targ`` is 53,676 cells, and its entry count is tied to the
    AXI ID width, so its request side cannot be laid out alone or at fewer
    entries. ``cld_syn_ni_axi_targ_reduced`` carries a link payload as wide
    as the header (46,344 cells), which drops the data bits above the header
    from the ejection buffers and write buffers. It has not been laid out.
  - None of the new set-ups holds a clock crossing. The points of the cycle
    between interface units were checked against the synthesized netlists
    of the new units only (OpenSTA with each set-up's own constraints, no
    wires, not a make target): ``cld_ni_stream_tx`` +146.7 ps,
    ``cld_ni_stream_rx_read`` +75.4 ps, ``cld_syn_ni_init_net`` +158.0 ps,
    ``cld_syn_ni_axi_targ_reduced`` +100.5 ps and
    ``cld_syn_ni_rob_reduced`` -50.9 ps.
- The router stage-1 path misses 480 MHz on the RTL with adaptive VC reuse.
  The reduced router (``cld_syn_router_reduced``, 39,685 cells) has setup
  slack of +5.64 ps after clock tree synthesis and -3.85 ps at the slow
  corner after global routing (``make pnr PNR_UNIT=cld_syn_router_reduced``),
  and its detailed routing left 13,887 violations after the first pass and
  was unfinished. The full-size router misses by 25 ps after placement with
  estimated wires (212,331 cells, ``make place SYNTH_DESIGN=cld_router``,
  timed again with every path group judged, recovery +1,049 ps),
  where it met the clock by +24 ps before adaptive VC reuse. Both worst paths
  start at the express schedule counter of ``cld_route`` (``now_q``), run
  through the lateness compare of the express urgency and through VC
  allocation, and end at an input VC register. Before adaptive VC reuse the
  reduced router passed a layout at both corners (setup +25.2 ps at the slow
  corner, on the RTL before the stage-1 front register). Taking the
  lateness compare off this path, for example by computing the urgency of
  the next front one cycle ahead, has not been tried.
- ``make synth`` over every block takes more than two hours, so each block
  has its own ``make synth-block`` target. The target interface and region
  wrapper rows of the README, other than the west stream wrapper, were
  synthesized on RTL before the configuration tree, the router stage-1
  restructure and the shared one-hot index function, and have not been timed
  again since every path group is judged. They have one clock and no
  crossing bound, and recovery is not timed on a netlist, so the new groups
  hold no path in them.
- The crossing bounds and the recovery of the reset release of the two
  blocks with two clocks have been timed after placement with estimated
  wires only (``make place SYNTH_DESIGN=cld_ni_axi_init`` and
  ``SYNTH_DESIGN=cld_ni_stream``). The units that hold their crossing FIFOs
  (``cld_syn_ni_init_cross``, ``cld_ni_stream_tile``) have not finished a
  layout run, so no crossing bound has been timed with routed wires.
- The express bound was measured on four testbench seeds and the open-loop
  sweeps on two. Every other 8x8 mesh measurement in ``make measure`` was run
  once, on seed 1 of the simulator, and no spread over seeds has been
  measured (results in :doc:`verification_mesh`).

Features not yet built
----------------------

- The router proof of exactly-once delivery, order and the arbitration bound is
  bounded at six steps from reset (``make formal``, task ``packet``). A full VC buffer
  with a five-flit packet across it and its credits back needs depth 13, which the
  router reach cover (``dv/formal/reach``, run by hand) reaches in step 12. Each added
  step costs seven to fifteen times the one before it. k-induction of the tracked packet
  with the unit lemmas assumed and a placement invariant ended in counterexamples to the
  induction step in four attempts and is not part of ``make formal``.
  Interleaving, table-following routes and report order have a full proof by
  k-induction with the unit lemmas assumed (task ``frame``).
- The 3x3 mesh properties are the composition of the router proofs at every
  router and the link proof (``cld_mesh_link``, full). Delivery exactly once
  and flit order rest on the bounded ``cld_router/packet`` task, and every
  router property is proved only at the straps of node 25 and for heads to
  three destinations, so the corner and ring positions of the 3x3 mesh rest
  on the bounded mesh proof (depth 6, first hop) and on simulation. The
  crossing around the region under contention and the delivery bound are
  checked only in the Verilator run. Deadlock freedom is not proved. It rests
  on the model's acyclicity check of the escape and express graphs and on the
  Murphi model of the reuse rule (``make model``).
- The planted fault ``report_ignored`` (an adaptive VC granted again while a
  report is outstanding) passes the bounded 3x3 mesh proof at depth 6,
  because no second adaptive head on one link VC is granted within six
  steps. It is caught by the ``cld_vc_alloc`` lemma only, which the
  ``frame`` router task assumes.
- The planted fault ``lookahead_class_swapped`` (the lookahead read takes the
  next router's escape port of the other class) is caught by the route unit
  lemma only. The bounded router ``packet`` task passes with it, and the
  ``frame`` task assumes the lemma it breaks. It was not run against the 3x3
  mesh proof.
- The planted fault ``lost_flit`` against the 3x3 mesh proof and the four
  unit faults against the ``frame`` router task were not run (each mesh run
  takes 11 to 15 minutes, each ``frame`` run about ten).
- The router unit lemmas (``dv/formal_units``) are used as assumptions in the
  router proof (task ``frame``) but not in the mesh proof, which stays bounded at
  depth 6.
- The unit lemma folder takes 170 s to 213 s of processor time (88 s to
  114 s of proofs, the rest the Verilator build of its simulation), above
  the 90 s aimed at for it.
- After adaptive VC reuse the router proofs took 253 s (credit) and 362 s
  (packet) of processor time and the mesh proof 663 s, on a machine loaded
  to twice its cores, against 107 s, 135 s and 416 s before reuse, so
  they come closer to the 1,200 s task time-out under load.
- The adaptive VC reuse model (:doc:`router_model`) is complete for the
  shipped rule only with two of its four routers sending. With all four
  sending, reuse after the tail with the credit condition is searched only to
  a bound of 20 steps, and the shipped rule is not run, because neither
  finishes in five minutes.
- The reorder buffer read checks are bounded, at depth 11 for reads of one ID
  and at depth 8 for reads of two IDs. Depth 11 just reaches two network
  chunks of one ID that answer in reverse order. The write checks have a full
  proof at four write entries only, because the same induction at eight
  entries did not finish. Registers without a reset start at zero in both
  interface and mesh proofs, so a read of data before it was written is not
  caught there.
- The stream receiver proof runs at two flows and four slots. Window
  placement has a full proof, while per-flow order, credits and refusal are
  bounded at depth 11, which reaches the reverse-order case and a full window,
  but not a full window of data packets only (step 11). There is no bounded
  delivery check, and the proof holds the endpoint-side reset and the
  sequence-number writes low. Two abc pdr runs of five and seven minutes each
  settled one of the nine order properties. ``cld_ni_axi_init`` is not in the
  mesh harness, because the mesh proof stops at depth 6.
- Each reorder buffer proof task drives one side only, so read and write
  packets never meet on one VC in a proof. Only the simulations mix them.

Weaknesses
----------

- The router proof script ties the unused table entries to zero by fixed
  bit slices. The harness stops at elaboration if the entry width, the table
  size or the three destinations that heads name change.
- The simulation of the mesh proof harness takes its routers from a
  Verilator library, and Verilator reports circular logic (UNOPTFLAT) across
  the library boundary. The run passes.
- On a heavily loaded machine the router and mesh proof tasks can pass the
  1,200 s task time-out of ``make formal``.
- The router packet task assumes the credit properties that the credit task
  proves, so the credit-not-decremented deliberate test bug passes it and is
  caught by the credit task alone, in its induction step. The packet task is
  sound only while the credit task passes.
- The router frame task assumes the unit lemmas on the units inside the router, and
  the credit properties. It is sound only while the unit proofs and the credit task
  pass. The route lemmas are taken on tables that the proof script replaces by free
  constants, which the route unit proof reaches only through bus writes. That they
  cover the constant tables is argued in :doc:`formal`, not checked.
- The router frame task is the longest router proof (637 s of processor time
  alone, 1,200 s under a load of twice the cores, where it reached the task
  time-out), so under load it can fail ``make formal`` by time.
- The dropped-flit check of the router proof covers only the step from an
  input buffer to the crossbar.
- The mesh proof's credit sum reads signals inside the routers and is
  checked only by the proof, not by the Verilator run of the mesh harness,
  which takes its routers from a library.
- When the mesh proof fails, SymbiYosys replays the trace with
  ``yosys-smtbmc``, whose yices process grew to 6.5 GB in seven minutes. In
  ``make formal`` it would run until the task time-out.
- The synthesized stream region wrapper meets the network clock by +500 ps
  (``make synth SYNTH_DESIGN=cld_region_wrap_stream``). It has not been
  placed, and placement took 339 ps from the margin of a 64-bit router. The worst path runs from an access
  point's transmit input to the fill pointer of its packet buffers.
- The Verilator lint of each 8x8 build takes about six minutes of processor
  time and 4 GiB, because Verilator writes the logic of every router and
  interface instance out separately. Hierarchical Verilation stops with an
  internal error on the struct type parameters in Verilator 5.052, and
  ``--hierarchical`` is ignored in lint-only mode. ``make lint`` runs
  without the data-flow optimizer (``-fno-dfg``), which takes 28% to 42% less
  processor time. The testbenches avoid the cost by taking the router and the initiator
  interface from libraries built once per configuration. Those libraries
  exist for ``CldDefaultCfg`` and ``CldSmallCfg`` only and have no trace
  output. The small-configuration libraries are built with coverage, the
  default ones without.
- The default escape tables built by the C model load the busiest escape
  link with 3.76 for uniform traffic, against an even share of 2.85 on the cut
  between rows 3 and 4 (5.62 before balancing). Further balancing is limited
  by keeping the dependency graph acyclic.
- An adaptive VC on a router link is grantable again only when the report of
  its last head is back, five cycles after the grant, so one such VC carries
  at most one packet of one to four flits every five cycles. A stream of
  one-flit packets from one input through one adaptive port gets 0.2 flit
  per cycle (``router/reuse_stream_single``). No target depends on it. A
  fall-back at once to an idle escape VC would restore most of that rate and
  has not been measured.
- In the stream build a transit packet granted behind a local packet can
  wait until the receiver has formed the credit packets of refused packets
  that hold the local ejection buffers. No test covers this.
- Past saturation one packet can wait as long as the overload lasts. In
  ``mesh/small_overload`` (every endpoint backlogged for 20,000 cycles) a
  four-flit response on the escape VC arrived 20,207 cycles after injection,
  when the load stopped. The link monitor finds no escape head passed more
  than six times at a free output VC, so the per-hop bound of the router
  specification holds. The wait comes from escape VCs held by packets that
  wait behind others along the route around the region. At the knee
  (``small_overload_at_saturation``) the worst latency is 133 cycles.
- The clear handshake of the asynchronous FIFO is tested in RTL simulation
  only (``common_units/async_*``), where a synchronizer never goes
  metastable. The close bound of three edges and the tolerance of one cycle
  of skew between the handshake bits rest on review, not on a test. The
  FIFO's Gray pointers have no asynchronous reset. The handshake clears them
  before either side opens, because a reset-time clear would move a pointer
  under the other side's open synchronizer.
- A mutant row whose testbench compiles a C++ file from ``dv/`` (every
  top-level testbench) breaks with a missing file when ``BUILD`` lies outside
  the source tree. The copied build's dependency files name that file by its
  path relative to the original build folder, which leads nowhere from the
  copy. With the default ``BUILD`` inside the tree, as ``.ci/run`` uses it,
  the path lands on the copy's own sources.
- The register test reads the access-point table offsets of the regions past
  the last up to region 3 (offset 0x87F). No test reads a node offset from
  0x880 to 0xFFF, which no unit decodes.
- The reorder-buffer case ``rob_list_same_cycle`` reaches an append and a
  pop of a one-entry list in the same cycle only through a fixed wait after
  the answer, so a change in the read engine's latency would make it miss
  that cycle without failing. The random tests of ``dv/rob`` reach it 3
  times on the slot lists and 25 times on the entry lists, a count taken once
  by hand with a display on a copy of the list module.
- Coverage is collected from the unit and small-configuration testbenches
  only. The 8x8 testbenches are built without it, so RTL that only the default
  configuration elaborates is counted only where a unit testbench builds it.
- The branch figure of ``make coverage`` counts every arm once for each
  parameter set of its module in each testbench. Arms that a parameter set
  ties off, such as the flush arm of a FIFO whose flush input is tied low,
  count as missed, because exclusions work on source lines. Verilator counts
  no continuous assignments, and toggle and expression coverage are not
  collected. A Verilator line point is hit when its procedural block runs at
  all, so the line figure of 100% says little, and the branch figure is the
  one that shows untested logic.
- Coverage lengthens the build and run of the twelve covered testbenches
  from 24.0 to 30.5 minutes on two cores (``taskset -c 0,1``, one testbench at
  a time, two compile jobs), most of it in compiling. The merge and report of
  ``make coverage`` take about 10 seconds. Both times were taken on a shared,
  loaded machine.
- ``port_present`` in ``cld_pkg`` shows no hits, although the router
  testbench calls it at run time. That testbench's coverage data holds no
  point in ``cld_pkg`` at all, and the cause has not been traced. The function
  is excluded because the RTL calls it only at elaboration.
- A stream receiver holds the router's ejection buffer of each refused
  packet's head until it has formed that packet's credit packet, and sends
  one credit packet per refused packet. A steady stream of refused packets
  therefore slows the other packets to that endpoint.
- The stream network side sustains one 128-byte frame per 6.25 cycles in its
  unit testbench (``stream_net/bandwidth``), where the target is one per 6.4,
  so the margin is small.
- The stream testbench cannot see reordering inside the network at the
  ports, so ``top_stream_small/order_wraps`` provokes it but does not show
  that it happened. The router's sinking of a head with a wrong destination
  port cannot be reached from the stream ports, because the transmit check
  drops such frames first, and is covered by ``router/unroutable``.
- The router buffer and bypass tests (``router/bypass``,
  ``router/credit_toggle``, ``router/vc_fill``, ``router/head_after_tail``
  and the others listed in :doc:`verification_mesh`) judge the input buffers
  from the ports only. That each buffer case was reached (a flit that
  bypasses, a write and a read of one VC in the same cycle, a full buffer
  read and refilled) follows from the stimulus and the exact timing checks,
  and no cover point counts it. These tests have not been run against
  planted faults.
- A router reports one flit on VC 6 or 7 per cycle, and none in a cycle in
  which it sinks an unroutable head. The others of that cycle are dropped
  without a report, so they set neither the ROUTE_ERR overflow flag nor the
  interrupt. ``router/bad_vc`` checks this rule, but the configuration block
  is not tested with such flits.
- The region multiplexer holds RREADY and BREADY low while RVALID and BVALID
  are low. Verilator has no unknown values, so ``targ/wrap_idle_noise`` checks
  this with random IDs. The unknown-ID case itself is checked only by the
  gate-level test of the memory build (``make gate-mem``), which runs one
  region and one tile and is not part of CI.
- Two access points of one node can report an unroutable destination in the
  same cycle only where one router borders two regions. Neither shipped
  configuration has such a router, so that case is not tested.
  ``top_stream_small/unroute_same_node`` covers a tile port and an access
  point of one node.
- An express head ranks by its lateness against a stamp of 8 bits, so a
  head 256 or more cycles late ranks as on time until its lateness reaches 8
  again. The ranking also assumes that every router leaves reset in the same
  cycle. The ``cfg`` testbench checks in every cycle that every node stage of
  the tree leaves reset with ``cld_cfg``, at tree depths 5 and 3. The small
  mesh testbench asserts that every router leaves reset in the same cycle,
  but its routers share one reset net there, and the 8x8 mesh and top-level
  testbenches do not check it.
- A contended express output loses a cycle when the VC arbiter grants an
  express output VC to a head that its own input arbiter passes over in that
  cycle for the port's other express VC (finding A1 of :doc:`design_review`).
  Every fix found puts the input arbiter ahead of VC allocation or loses the
  arbitration bound. ``router/express_two_class_ports`` builds such traffic
  and passes, so no test shows the lost cycle.
- The open-loop saturation verdict allows the source backlog to grow by one
  packet per tile from the first half of the window to the second. Without
  that margin the adaptive figure would be 0.17. Allocation loss and the
  express check of the link monitor are estimated from the links only.
- A stream endpoint with packets of two closed flows waiting leaves one
  packet buffer to its other flows, which then run well below the port rate.
  No test measures this case.
- The stream endpoint refuses a window move while a data head arrives, which
  the register bus never sees because every RX_WINDOW write needs DRAINED. An
  RX_FLOW write that changes the expected sequence number while packets are
  held would strand them, and is likewise reachable only without DRAINED.
- The router proof harness reads router internals by hierarchical name, all
  in one block of ``cld_router_formal``, so a renamed signal stops the proof
  with an elaboration error until that block is changed.
- Failing interface and mesh proofs end with an error status, not FAIL,
  because the trace converter cannot read their traces. The fault runs count
  a reported failed assertion as caught.
- The configuration tree assumes that no register-to-register hop is longer
  than two tiles. Stages at positions under a region sit inside the region,
  and no run measures the wire lengths. Regions longer than four tiles or
  wider than two would need request and reset ports per access point on the
  wrappers.
- Every APB transfer now takes 13 cycles at 8x8, so a full table load takes
  about 44,000 cycles instead of about 19,000 and lengthens every top-level
  test. The top-level tests wait on PREADY and DRAINED and do not check the
  exact access latency, the DRAINED window or the first injection D+1 cycles
  after DRAIN clears (finding T2). The ``cfg`` testbench checks the request
  at every node against the one ``cld_cfg`` drove D cycles earlier, but only
  at D of 5 and 3, so the depth of 2 of the gate-level configuration is not
  covered there. Some ``cfg_drain`` rounds of the stream builds set DRAIN
  with no flit in the mesh and only check that DRAINED follows.
- The pseudo-random tie rule was chosen on one seed at load steps of 0.02,
  where the three rules measured (lowest port, alternating, pseudo-random)
  differed by less than the run-to-run spread, and on tables that still held
  three-port masks. The tie split itself is checked only through the
  zero-load tests, which accept any port of the mask.
- Separate ``dv/run_suite.sh`` runs that share one build folder can break each
  other with a library hash mismatch, because each builds the libraries it
  lists.
