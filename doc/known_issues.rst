Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and known weakness of the block as it stands. Each line gives the
reason. A failing test in this list is marked ``xfail`` in its test list, so
it runs and is reported but does not fail ``make test``.

Failing tests
-------------


Targets not yet measured
------------------------

- The 8x8 testbenches (``dv/top`` and ``dv/mesh_default``) have not been
  run on the current design, because their builds take too long (see
  Weaknesses). The zero-load sweep of all 4,648 default routes passed
  earlier under ``make measure`` on the escape tables from before the
  balancing. The other 8x8 mesh tests (random traffic, the R1 ring,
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
  full-size slack will be worse. The flow's timing repair after placement,
  run by hand, stalls at -83 ps, so the fix must be made in the RTL.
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
- The SymbiYosys proof on a 3x3 mesh with a 1x1 region, the ``coverage``
  target and the place-and-route run (``make pnr``). The one-router proof is
  bounded at depth 10, lets only two ports and two VCs send, and has no full
  proof (see the formal verification document).

Weaknesses
----------

- The 8x8 testbenches are slow to build because Verilator writes the
  evaluation code of every router and interface once per instance (513 MB
  of C++ in 543 files for ``dv/top``, and 121 MB for ``dv/top_small``).
  Marking the modules ``no_inline`` keeps one C++ class per module, but its
  code is still scheduled and written per instance. Hierarchical Verilation
  (``hier_block``) stops with an internal error on the struct type
  parameters of these modules in Verilator 5.052. The Verilator lint of the
  default build also takes about 6 minutes and 4 GiB. The CI run on two
  cores has not been timed, and with the 8x8 testbenches in ``make test`` it
  is not expected to fit 30 minutes.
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
- When a tile endpoint and an access point of one node, or two access points
  of one node, report an unroutable destination in the same cycle, the stream
  top passes only one report to the configuration block. UNROUTE then misses
  the overflow flag that the second report would have set.
- A stream tile port sees a network reset through a synchronizer, so it can
  accept beats in the first five tile cycles of the reset. They are
  discarded with the rest of their frame, even a frame that starts in those
  cycles.
- A stream sender whose packets reach a receiver that has no enabled receive
  context for it never gets those credits back. Its endpoint then stays busy,
  DRAINED cannot read 1 again until a network reset, and the flow registers
  cannot be rewritten to repair the setting.
- A stream endpoint injects its two packet buffers in the order they were
  filled, so a packet that waits for its flow's window credit also holds back
  a packet of another flow from the same endpoint.
- The stream network side sustains one 128-byte frame per 6.25 cycles in its
  unit testbench (``stream_net/bandwidth``), where the target is one per 6.4.
  One VC alone carries at most four flits per five cycles in that link model,
  so the margin is small.
