Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and known weakness of the block as it stands. Each line gives the
reason. A failing test in this list is marked ``xfail`` in its test list, so
it runs and is reported but does not fail ``make test``.

Failing tests
-------------

- ``router/patience_held`` expects a head whose adaptive VC is held to wait
  out the escape patience before it falls back, as the architecture's first
  plan had it. The router specification now sends such a head to escape at
  once (the fix of finding S2), so the test's expected value must follow the
  specification. The design is not at fault.

Mutant M09 (``!=`` to ``==`` at the write-entry page check of
``cld_ni_init_net``) survives every test in ``dv/ni_init``. It makes the
interface forget the earlier blocks of a write burst, so a later same-ID write
to the first block of a burst that is still unanswered is not held. A directed
test of that case is needed, and until it exists the mutants of that file are
not run in CI.

Targets not yet measured
------------------------

- The 8x8 testbenches (``dv/top`` and ``dv/mesh_default``) are now in
  ``make test``, but their CI lists have not yet been run in the build that
  includes them, because the 8x8 top-level build did not finish on the
  shared machine. The zero-load sweep of all 4,648 default routes passed
  earlier under ``make measure``. The other 8x8 mesh tests (random traffic,
  the R1 ring, application-specific tables) stay in ``make measure`` and
  have not been run.
- Saturation throughput of 0.28 flit per node per cycle with adaptive tables:
  measured on the small configuration only (``mesh/small_saturation``). The
  default-configuration run is in ``dv/mesh_default`` for ``make measure``.
- Express latency at most 3h+16: measured on the small configuration only
  (``mesh/small_express``).
- Interface bandwidth of 90% of the tile port: the unit figure is 100% with an
  ideal target (``ni_init/bandwidth``). The top-level measurement on the 8x8
  build (``top/bandwidth``, in ``make test``) has not been run yet, and
  neither have the other 8x8 top-level tests (smoke, west-edge detour,
  access-point spread).
- Router timing has been checked on the synthesized netlist only (``make
  synth``: worst setup slack +155 ps at 2,083 ps, slow corner, no wires).
  Hold, the fast corner and the other units have not been timed, and place
  and route has not been run.

Features not yet built
----------------------

- The stream build (``cld_ni_stream`` and ``cld_noc_stream``), with the rules
  of findings R5, S4 and S6 that belong to it.
- SymbiYosys proofs on one router and on a 3x3 mesh with a 1x1 region, the
  ``coverage`` and ``formal`` targets, and the place-and-route run
  (``make pnr``).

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
- The default escape tables built by the C model are unbalanced across the
  cut between rows 3 and 4 (busiest escape link 5.62 against an even share of
  2.85 for uniform traffic), which bounds escape-only throughput near 0.18
  flit per node per cycle and puts the adaptive 0.28 target at risk.
- The router requests escape at once when no adaptive VC is grantable, which
  is the fix for finding S2. On router-to-router links the escape patience
  then acts only when an adaptive VC is grantable but the head lost
  allocation, so more traffic takes escape near saturation than finding R7
  assumed.
- The reorder buffer reserves a read slot again while up to three read-data
  entries of its previous chunk are still leaving from registers, and a write
  entry one cycle before its B leaves. No data error was seen, but the
  specification does not yet state when a slot is free.
- Asynchronous FIFO outputs drop asynchronously when the other side enters
  reset, so a transfer on that clock edge can be half taken on the side that
  is not in reset.
