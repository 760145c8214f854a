Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and known weakness of the block as it stands. Each line gives the
reason. A failing test in this list is marked ``xfail`` in its test list, so
it runs and is reported but does not fail ``make test``.

Failing tests
-------------

None at present.

Missed targets
--------------

- Saturation on the default configuration is 0.18 flit per node per cycle
  with adaptive tables and 0.15 with escape-only tables by the open-loop
  method (``make measure``, ``mesh_default/saturation_openloop_adaptive``,
  which is marked ``xfail``, and ``saturation_openloop_escape``), and 0.150
  and 0.118 with backlogged sources (``saturation_adaptive``,
  ``saturation_escape``), against the target of 0.28. Two redesigns of the
  router were measured and neither ships: adaptive port choice by free
  downstream slots (0.149) and fall-back at once only when every adaptive VC
  is held (0.151 at patience 4, 0.160 at patience 16). The constraint that
  binds is the single escape VC per class. Near the knee more than half of
  the adaptive packets end on it, it is held from head to tail while its
  packet waits downstream, and the links around the center region saturate
  first. The experiments on modified copies are listed in
  :doc:`verification_mesh`.
- ``.ci/run`` takes 37 minutes on two cores (``taskset -c 0,1``), against
  the 30 minutes aimed at, measured while other builds used the remaining
  cores. The test stage takes 17 minutes of it, mostly compiling the
  testbenches, the Verilator lint of the two 8x8 builds 6, the proofs and
  their harness simulations 11, and the mutants 4. The 3x3 mesh harness alone
  takes about 4.5 minutes to prove and 4.5 to build and run in Verilator.

Targets not yet measured
------------------------

- Only ``cld_vc_alloc`` passes a layout run (``make pnr
  PNR_UNIT=cld_vc_alloc``: setup +4.7 ps and +166 ps, hold +28.5 ps and
  +34.5 ps at the slow and fast corners, no DRC violation, every net routed).
  ``cld_cfg`` missed after two attempts: the first stopped in clock-tree
  synthesis at the buffer limit with 2,715 hold buffers on its inputs, and
  the second ran out of memory in detailed routing with 1,304 violations
  open. Its best figures, after global routing, are setup +839 ps and hold
  +47 ps at the slow corner and +1,146 ps and +36 ps at the fast corner
  (``make pnr PNR_UNIT=cld_cfg``). ``cld_sw_alloc_xbar`` and
  ``cld_input_unit`` were stopped in placement without a routed result,
  ``cld_route`` (52,615 cells) is too large for one run and is not split, and
  the region wrappers and interfaces were not laid out.
- Stage 1 of the router may not fit 480 MHz after placement at full width.
  With the cycle divided among the router units as :doc:`implementation`
  states, the switch allocator's request-to-pop path misses its share by
  338 ps after global placement at the slow corner (it takes about
  1,280 ps), and the input-unit fronts use their whole share before any
  wire. The whole router's netlist meets the clock by +361 ps without wires,
  and a 64-bit router of earlier RTL met it by +6 ps after placement, so
  the margin left for wires is small and unmeasured at full width.
- The west-region wrappers (``cld_syn_region_wrap_west`` and
  ``cld_syn_region_wrap_stream_west``) have never been synthesized.
  ``make synth`` over every block takes more than two hours.
- The express bound was measured on four testbench seeds and the open-loop
  sweeps on two. Every other 8x8 mesh measurement in ``make measure`` was run
  once, on seed 1 of the simulator, and no spread over seeds has been
  measured (results in :doc:`verification_mesh`).

Features not yet built
----------------------

- The router proof of exactly-once delivery, interleaving, table-following
  routes and the arbitration bound is bounded at six steps from reset
  (``make formal``). That is short of a full VC buffer and a five-flit packet
  with its credits back, and a deliberate lost-flit fault is not caught by
  it. Only the credit properties have a full proof (k-induction).
- The 3x3 mesh proof is bounded at depth 6, which reaches the first hop. The
  crossing around the region under contention and the delivery bound are
  checked only in the Verilator run of the same harness, and the mesh proof
  misses the credit-not-decremented and lost-body-flit deliberate test bugs.
- The reorder buffer proof is bounded at depth 9, and two network chunks of
  one ID that answer in reverse order reach R only after that depth.
  Registers without a reset start at zero in both interface and mesh
  proofs, so a read of data before it was written is not caught there.
- The stream receiver has no ordering proof, because its eight flows and 64
  slots are fixed in ``cld_pkg``. ``cld_ni_axi_init`` is not in the mesh
  harness for the same depth reasons.
- The stream build has no gate-level test.

Weaknesses
----------

- The synthesized stream region wrapper meets the network clock by +500 ps
  (``make synth SYNTH_DESIGN=cld_region_wrap_stream``). It has not been
  placed, and placement took 339 ps from the margin of a 64-bit router. The worst path runs from an access
  point's transmit input to the fill pointer of its packet buffers.
- The Verilator lint of each 8x8 build takes about six minutes of processor
  time and 4 GiB, because Verilator writes the logic of every router and
  interface instance out separately. Hierarchical Verilation stops with an
  internal error on the struct type parameters in Verilator 5.052. Lint
  without Verilator's data-flow optimizer takes about 40% less, but then
  reports a vector-level false loop on ``lane_go`` in ``cld_targ_inject``.
  The testbenches avoid the cost by taking the router and the initiator
  interface from libraries built once per configuration. Those libraries
  exist for ``CldDefaultCfg`` and ``CldSmallCfg`` only and have no trace
  output. The small-configuration libraries are built with coverage, the
  default ones without.
- The default escape tables built by the C model load the busiest escape
  link with 3.76 for uniform traffic, against an even share of 2.85 on the cut
  between rows 3 and 4 (5.62 before balancing). Further balancing is limited
  by keeping the dependency graph acyclic.
- The router requests escape at once when no adaptive VC is grantable, which
  is the fix for finding S2. On router-to-router links the escape patience
  then acts only when an adaptive VC is grantable but the head lost
  allocation, so more traffic takes escape near saturation than finding R7
  assumed.
- The clear handshake of the asynchronous FIFO is tested in RTL simulation
  only (``common_units/async_*``), where a synchronizer never goes
  metastable. The close bound of three edges and the tolerance of one cycle
  of skew between the handshake bits rest on review, not on a test. The
  FIFO's Gray pointers have no asynchronous reset. The handshake clears them
  before either side opens, because a reset-time clear would move a pointer
  under the other side's open synchronizer.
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
  this with random IDs, and the unknown-ID case itself is left to the
  gate-level test, which has not been run.
- Two access points of one node can report an unroutable destination in the
  same cycle only where one router borders two regions. Neither shipped
  configuration has such a router, so that case is not tested.
  ``top_stream_small/unroute_same_node`` covers a tile port and an access
  point of one node.
- An express head ranks by its lateness against a stamp of 8 bits, so a
  head 256 or more cycles late ranks as on time until its lateness reaches 8
  again. The ranking also assumes that every router leaves reset in the same
  cycle, which no test checks across the whole mesh.
- When express heads of one lateness level contend for one output, the VC
  and switch arbiters keep separate age orders. Where they disagree, a cycle
  is lost, so a contended output sends an express flit every two or three
  cycles. This follows from reading the allocators and is not measured.
- The open-loop saturation verdict allows the source backlog to grow by one
  packet per tile from the first half of the window to the second. Without
  that margin the adaptive figure would be 0.17. Allocation loss and the
  express check of the link monitor are estimated from the links only.
- ``top_small`` reaches nine fewer router branches when only its testbench
  code is built without coverage counters, with the same seeds and end time.
  The testbench and the design are therefore not ordered the same way in the
  two builds, which points to a race between the stimulus processes and the
  design that has not been traced.
- A stream endpoint with packets of two closed flows waiting leaves one
  packet buffer to its other flows, which then run well below the port rate.
  No test measures this case.
- The stream endpoint refuses a window move while a data head arrives, which
  the register bus never sees because every RX_WINDOW write needs DRAINED. An
  RX_FLOW write that changes the expected sequence number while packets are
  held would strand them, and is likewise reachable only without DRAINED.
- The formal harnesses read router internals by hierarchical name, so a
  renamed signal stops a proof with an elaboration error.
- Failing interface and mesh proofs end with an error status, not FAIL,
  because the trace converter cannot read their traces. The fault runs count
  a reported failed assertion as caught.
