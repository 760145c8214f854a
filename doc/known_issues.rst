Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and known weakness of the block as it stands. Each line gives the
reason. A failing test in this list is marked ``xfail`` in its test list, so
it runs and is reported but does not fail ``make test``.

Failing tests
-------------

- ``top_small/bursts`` stops in the testbench with a null object reference in
  its burst generator (``make_ax``) before any burst is sent. The testbench
  must be fixed. Every burst type and size is still covered at unit level by
  ``ni_init/bursts``.
- ``top_small/network_reset`` expects OKAY for a write that the tile master
  issued in the cycle before the network reset was asserted, where the
  interface specification requires SLVERR for every burst outstanding at the
  reset, and then reports a read of those bytes as a data mismatch. The
  testbench must take its snapshot in the cycle the reset is asserted. The
  reset behaviour itself is covered by ``ni_init/net_reset_write`` and
  ``ni_init/net_reset_read``.

Targets not yet measured
------------------------

- Zero-load latency on the default tables is measured outside CI only
  (``make measure``, ``mesh_default/zero_load``: all 4,648 routes within
  3h+4), because the 8x8 mesh testbench takes about 16 minutes to build.
  That run predates the escape-load balancing of the table builder and has
  not been repeated on the current default tables. The other 8x8 mesh tests in ``dv/mesh_default`` (random traffic, the R1 ring,
  application-specific tables) have not been run.
- Saturation throughput of 0.28 flit per node per cycle with adaptive tables:
  measured on the small configuration only (``mesh/small_saturation``). The
  default-configuration run is in ``dv/mesh_default`` for ``make measure``.
- Express latency at most 3h+16: measured on the small configuration only
  (``mesh/small_express``).
- Interface bandwidth of 90% of the tile port: the unit figure is 100% with an
  ideal target (``ni_init/bandwidth``). The top-level measurement on the 8x8
  build (``dv/top``, ``make measure``) has not been run, and neither have the
  other 8x8 top-level tests in that list (smoke, west-edge detour, access-point
  spread).
- The placed router misses the 2,083 ps network clock by 136 ps at the slow
  corner (``make place SYNTH_DESIGN=cld_syn_router_narrow``). The failing
  paths run from a VC buffer read pointer through switch allocation and the
  next router's table read, and end at the route field of the switch input
  register. The router was placed with a 64-bit payload from the same RTL,
  because the full 256-bit router does not place in reasonable time, so the
  full-size slack will be worse.
- Block timing covers setup at the slow corner only. Hold, the fast corner,
  routing and the gate-level test have not been run. The synthesized units
  meet their clocks without wires (figures in the README).
- The clock crossings of ``cld_ni_axi_init`` are declared asynchronous, so no
  maximum-delay limit keeps the bits of a Gray-coded pointer within one
  period of each other. That skew must be checked after routing.
- In synthesis the RAM wrapper holds each macro's read data in a 256-bit
  register, because the ASAP7 macro defines its output only in the cycle
  after a read. The reorder buffer uses read data only in that cycle, so the
  1,024 hold flops of each initiator could go if the wrapper's rule were
  relaxed to match the macro.

Features not yet built
----------------------

- The stream build (``cld_ni_stream`` and ``cld_noc_stream``), with the rules
  of findings R5, S4 and S6 that belong to it.
- SymbiYosys proofs on one router and on a 3x3 mesh with a 1x1 region, the
  ``coverage`` and ``formal`` targets, and the place-and-route run
  (``make pnr``).

Weaknesses
----------

- ``make lint test elab`` takes about 40 minutes on an eight-core machine,
  against the 10 minutes aimed at. Verilator and Yosys elaborate each of the
  56 routers and interfaces separately, so the default-configuration lint
  takes about 4.5 minutes and 4 GiB, the elaboration check about 16 minutes
  and 5 GiB, and each testbench with a mesh of routers several minutes to
  build.
- The default escape tables built by the C model load the busiest escape
  link with 3.76 for uniform traffic, against an even share of 2.85 on the cut
  between rows 3 and 4. This bounds escape-only throughput at 0.266 flit per
  node per cycle, below the adaptive target of 0.28, so that target depends
  on how little traffic falls back to escape. The 8x8 mesh tests
  (``dv/mesh_default``) have not been run on these tables.
- The router requests escape at once when no adaptive VC is grantable, which
  is the fix for finding S2. On router-to-router links the escape patience
  then acts only when an adaptive VC is grantable but the head lost
  allocation, so more traffic takes escape near saturation than finding R7
  assumed.
- The clear handshake of the asynchronous FIFO is tested in RTL simulation
  only (``common_units/async_*``), where a synchronizer never goes
  metastable. The close bound of three edges and the tolerance of one cycle
  of skew between the handshake bits rest on review, not on a test.
- The reorder-buffer case ``rob_list_same_cycle`` reaches an append and a
  pop of a one-entry list in the same cycle only through a fixed wait after
  the answer, so a change in the read engine's latency would make it miss
  that cycle without failing. The random tests of ``dv/rob`` reach it 3
  times on the slot lists and 25 times on the entry lists, a count taken once
  by hand with a display on a copy of the list module.
