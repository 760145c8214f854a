Network verification
====================

The router mesh is verified at the ports of ``cld_mesh``, where the network
interfaces would otherwise sit. The testbench ``cld_mesh_tb`` contains one
harness for ``CldDefaultCfg`` (8x8, both regions, 56 tiles and 14 access
points) and one for ``CldSmallCfg`` (4x4 with one 2x2 region, 12 tiles and 8
access points). The ``+cfg`` plusarg selects the harness that runs, and the
other keeps its clock stopped. The routing tables come from the C reference
model and are loaded over the configuration bus, so every test also checks
the table path.

The define ``CLD_MESH_SMALL`` or ``CLD_MESH_DEFAULT`` leaves only one harness
in a build. Verilator needs about 3 GB to build the small mesh and more than
12 GB for the 8x8 mesh, so ``dv/mesh/tb.f`` builds the small configuration
for CI. The default-configuration tests and measurements need a build with
``CLD_MESH_DEFAULT`` and the same file list. A run whose ``+cfg`` names a
configuration that is not in the build fails at once.

Testbench
---------

Each endpoint (a tile's local port or an access point) has a sender and a
sink. Both follow the link rules of the specification.

.. list-table:: Endpoint models
   :header-rows: 1
   :widths: 20 80

   * - Model
     - Behaviour
   * - Sender
     - Keeps one packet queue per VC and counts credits per VC from 4. Each
       cycle it sends one flit, from an express VC first and otherwise round
       robin over the VCs with a flit and a credit. Flits of different VCs
       interleave, and a VC finishes its packet before it starts the next. A
       request head is injected only if the router's ``dest_valid_o`` bit for
       its destination is set.
   * - Sink
     - Holds four flits per VC. Each cycle it frees at most one flit, with a
       probability set by ``+ready`` (percent), and returns its credit on the
       next cycle. A sink can also be held to build back-pressure on purpose.

A packet carries its identifier in the address field of its header and a
pattern derived from the identifier and flit index in every other bit. The
scoreboard checks every arriving flit:

- the packet is known, arrives once, and arrives at its own destination endpoint;
- its class is kept (VC 0 to 2 for requests, 3 to 5 for responses), and
  express packets stay on the express VC;
- the payload of every flit matches, the head and tail marks sit on the
  first and last flit, and no other head arrives on that VC before the tail;
- no sink VC ever holds more than four flits, and no sender ever gets a credit
  that would take it above four;
- no router reports a route error;
- no credit that a router returns to an endpoint carries an allocation report.

The small build (``dv/mesh``) also binds a probe into every router that
records the router's reset at each falling clock edge. A concurrent assertion
in the harness then checks at every rising edge that the live routers are
either all in reset or all out of it, because the express schedule assumes
that every router leaves reset in the same cycle.

At the end of a test the harness sets drain and expects every live router to
report idle within 500 cycles. Then every packet must have arrived. A run
fails when no packet has arrived for 4,000 cycles while some are outstanding,
or when it reaches ``+max_cycles`` (3,000,000 by default).

Table loading
~~~~~~~~~~~~~

The harness writes every entry of every live router with drain set and
patience from ``+patience`` (the reset value of PATIENCE, 16, by default). It makes one access every three
cycles. For each access it checks that the owning router answers exactly one
cycle after it sees the request, with ack set and err clear, and that no other
node answers. It then reads every entry back, compares it with the model, and
compares the router's ``dest_valid_o`` bits with the request-valid bits of the
model. Traffic starts after drain is cleared.

Reference model
---------------

The model is plain C99 in ``dv/model`` and is reached over DPI through
``dv/model/cld_model_dpi.svh``. Include that file inside a module or package,
and call ``cld_model_from_cfg`` with the build configuration before anything
else.

Topology
~~~~~~~~

Tiles and access points are numbered as given in :doc:`interface`, Top
level. An endpoint index runs over the tiles first and then over the access
points in global access-point order. The testbench checks this numbering
against ``cld_pkg`` before it starts.

Communication graphs
~~~~~~~~~~~~~~~~~~~~

The all-to-all graph sends requests from every tile to every other endpoint,
and responses from every endpoint to every tile. It therefore also covers
responses between tiles, which the stream build and the network tests use.
An application-specific graph is a text file with one flow per line, written
as the class followed by the source and destination endpoints. An endpoint is
``x,y,port`` with port ``N``, ``E``, ``S``, ``W`` or ``L`` (local). ``#``
starts a comment. For example, ``req 1,0,L 3,2,N`` is a request from tile
(1,0) to the access point at (3,2) that faces north. The graphs used by the
tests are in ``dv/tests/cases/graph_*.txt``.

Escape routes
~~~~~~~~~~~~~

The escape routes are destination based, with one port per router,
destination and class. The builder first makes one set of routes for both
classes. It labels every live router with its distance from a root and calls
a hop up when it moves towards the root. A route takes its up hops before
its down hops, and a router that can reach the destination on down hops
alone always does. Such up*/down* routes cannot form a dependency cycle with
a mesh that has holes, and every router can reach every other one. The
builder tries every live router as the root and keeps the one whose busiest
link carries the least uniform traffic.

The builder then grows the routes again. The dependency graph is seeded with
every turn that up*/down* allows, and a shorter or less loaded route may add
other turns where they keep the graph acyclic. Four passes reweigh each link by
its load in the previous pass. The result is kept only if its busiest link is
lighter.

Next, the builder moves routes off the busiest link one next hop at a time.
It takes the busiest link and, among the routers whose route to some
destination crosses it, changes the next hop of one router towards that
destination. The move is taken only if the new route avoids the router itself
and the busiest link, every link on it stays below the old peak, the
dependency graph over the routes of all router pairs stays acyclic, and the
route is no longer than before or at most two hops longer than the shortest
path. Of the allowed moves, the one that leaves the least load on its first
link wins, with shorter routes preferred. The builder repeats this until the
busiest link can no longer be relieved. These are the shared routes.

Each class has its own escape VCs and its own escape port in every entry, and
its dependency graph only needs to be acyclic on its own. The builder
therefore gives the response class routes of its own where that lowers the
busiest link of the summed load of both classes. The request class starts
from the shared routes. For the response class the builder tries two seeds
and keeps the one with the lighter sum:

- the image of the request routes under each mirror of the mesh (north to
  south, east to west, or both) that maps every live router onto a live
  router and every tile onto a tile, which is acyclic and as long as the
  original;
- trees built again from every root on top of the request load, followed by
  the growing passes above with the same load underneath.

The refinement then runs again on the summed load, and a move now changes the
next hop of one class only, in either class. It must keep that class's dependency graph
acyclic, and it must keep every link of that class at or below the busiest
link of either class at the start of the refinement, so no link of a class
carries more than the busiest class link of the shared routes. Other links
of a class can rise up to that value. Without the limit the default
configuration reaches 3.555 for the sum, but the busiest request link rises
from 1.882 to 2.009, and that variant was not measured in the network. If the
split routes do not lower the busiest link of the sum, both classes keep the
shared routes. Every step is deterministic.

For the default configuration the north-south mirror qualifies, because the
west region is symmetric about the middle of the mesh, and it is the lighter
seed. The request routes start from root (7,0) and the response routes are
their mirror image from (7,7). The split refinement moves 39 next hops, and
the busiest link of the sum drops from 3.764 to 3.618 per flit/node/cycle
while the busiest link of each class stays at 1.882. The mean route of each
class grows from 5.949 to 5.962 hops, against 5.523 for the shortest paths.
The express measurement (``make measure``, ``mesh_default`` tests
``express_bound`` to ``express_bound_seed4``) keeps every packet within
3h+16 on the split routes, with worst margins of 2, 3, 2 and 3 cycles on
seeds 9 to 12. With ``+escape_routes=shared`` (``express_bound_shared`` to
``express_bound_shared_seed4``) the same seeds keep 3, 4, 4 and 2 cycles, so
the split costs one or two cycles of express margin on three seeds and gains
one on the fourth.

You can call ``cld_model_split_classes(0)`` before ``cld_model_build`` to get
the shared routes, which the mesh testbench does with
``+escape_routes=shared``. The route functions ``cld_model_escape_port``,
``cld_model_route_length``, ``cld_model_route_node`` and ``cld_model_hops``
take the class as their last argument.

Traffic demand
~~~~~~~~~~~~~~

The builder weighs routes by the traffic of the communication graph. The
all-to-all graph stands for uniform traffic among tiles, which is the
traffic of the saturation measurement, and gives every pair of tile routers
one unit, half in each class. In an application-specific graph every source
endpoint offers the same load, split evenly over its flows, so a tile with
one flow puts all its load on it, and each flow's load counts in its own
class. The load of a link is the sum of both classes, because they share the
link. A link load is given in flits per cycle per flit/node/cycle offered by
each source.

The escape routes of an application-specific graph are refined twice, first
on one unit per router pair as above and then on the demand of the graph,
both for the shared and for the split routes. For the all-to-all graph the
two are the same and the second pass is skipped.

Adaptive masks and closure
~~~~~~~~~~~~~~~~~~~~~~~~~~

With adaptive tables a router on a shortest path of some flow to a destination
starts with every port to a live neighbour that is one hop closer, measured
around the regions. With escape-only tables every mask is empty. For each
class and destination the builder follows the adaptive masks and the class's
own escape ports from every source of that class, and gives every router it
reaches a valid entry for the class. A mask port is then kept only if the neighbour has a
valid entry for every class that is valid at the router. The destination
router's own entry is valid with the local port as its escape port, because
the router uses the header's destination port there.

The builder then balances the masks on the demand. It predicts the load of
every link with each router splitting its traffic for a destination evenly
over the ports of its mask. It first trims every mask of three ports, which
occur where two detours around a region are equally long, by the port whose
removal leaves the lightest load, because the router splits a tie evenly
between two ports only. It then removes mask ports one at a time. Each step
takes the removal that best lowers the busiest link, then the number of
links at that load, then the sum of the squared link loads, and the builder
stops when no removal lowers any of them. A mask always keeps at least one
port, so every route stays minimal and every destination stays reachable
adaptively. The closure is taken again afterwards, and because masks only
lose ports, no mask port loses its neighbour's entry. Only ports that carry
demand are removed, so an application-specific graph keeps the full masks
where its flows do not go.

Link-load prediction
~~~~~~~~~~~~~~~~~~~~

For the loaded tables the model predicts the load of every link under two
selection rules, with no adaptive packet falling back to escape:

- lowest port, where a router sends all its traffic for a destination on the
  lowest-numbered port of the mask (north, east, south, west), which is what
  a credit tie on router links gave before the tie rule of the router was
  changed;
- even split, where a router divides its traffic for a destination evenly
  over the ports of its mask.

A router with an empty mask hands the traffic of each class to that class's
escape route, so with escape-only tables both rules give the escape load.
The mask balancing splits the escape share of such a router by the class mix
of the traffic to the destination. The report gives, for each rule, the
busiest link and the throughput bound it implies (the inverse of its load),
the same before the masks were balanced, and the six busiest links with the
part of each that rides escape VCs.

For every packet on its escape route from the source, the report gives the
mean route length and the busiest link of each class, the busiest link of
the sum with the figure of the shared routes beside it, and the escape-only
bound that the sum implies. For the cuts and the busiest links it gives the
sum, and for each busiest link also the share of each class. Every test
prints the report before the tables are loaded.

Checks and figures of merit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cld_model_build`` returns the number of faults that ``cld_model_check``
finds, and a test fails on any of them. The checks are listed below.

- From every router with a valid entry, the escape ports reach the destination
  through routers with valid entries for the same class.
- Every adaptive port leads to a neighbour with an entry for each class that is
  valid at the router.
- Every mask holds at most two ports, and each of them leads to a neighbour
  one hop closer to the destination.
- Every flow has a valid entry at its source.
- For each class, the escape dependency graph of that class's own escape
  ports over its valid entries is acyclic. The express graph of each class
  follows the class's escape routes from its sources on VCs of its own, and it
  is checked separately.

The model reports the degree of adaptiveness as it is defined in "Deadlock Free
Routing Algorithms for Mesh Topology NoC Systems with Regions", section 4.1. It
is the share of shortest paths between the ends of each flow that the tables
admit, averaged over the flows. A path is admitted if it follows adaptive
ports and then, at most once, switches to the escape route for the rest of
the way. The report gives it before and after the masks are balanced. It
also gives the escape load of the busiest link on each horizontal cut and
every link within a tenth of the busiest escape load.

Tests
-----

Each test prints its progress and ends with a line holding PASS or FAIL. The
CI list is ``dv/mesh/tests.txt`` and holds the tests of the small
configuration. Tests marked "default" in the table below, and the full-length
measurements, run in the default-configuration build.

.. list-table:: Tests
   :header-rows: 1
   :widths: 24 12 64

   * - Test
     - Configuration
     - What it checks
   * - ``zero_load``, ``small_zero_load``
     - both
     - One single-flit packet on every route: requests from every tile to
       every other endpoint, responses from every access point to every tile,
       and responses between every pair of tiles, because each class has its
       own escape routes. A route starts only when none of the routers its packet can reach
       is in use by another route, and those routers stay reserved until two
       cycles after the packet arrives, so each packet crosses an empty part of
       the network. An adaptive packet can reach the routers of its masks, and
       of the escape ports where its mask is empty. An escape or express packet
       can reach only its escape route. Each must take at most 3h+4 cycles from the cycle its head
       is valid on the input link to the cycle after it is valid on the output
       link. An adaptive packet is held to its shortest path and an escape or
       express packet to its escape route. The worst margin is printed.
   * - ``small_zero_load_escape``, ``small_zero_load_express``
     - small
     - The same on escape-only tables, and on the express VCs.
   * - ``random_adaptive``, ``random_escape`` and their ``small_`` forms
     - both
     - Random traffic over the all-to-all graph with packets of one to five
       flits, part of them on the escape and express VCs, and sinks that stall.
   * - ``small_random_slow_sinks``
     - small
     - Sinks ready 15% of the time and a patience of one cycle, so most heads
       fall back to escape.
   * - ``app_hotspot``, ``app_r2_single_flow``, ``small_app_cross``
     - both
     - Tables built from an application-specific graph, with high offered load
       and slow sinks, so adaptive packets take detours that leave the escape
       path of their flow.
   * - ``around_region`` (``small_around_region``, ``around_west_region``)
     - both
     - Every route whose straight line crosses a region, on the adaptive and
       escape VCs, at zero load in the sense of ``zero_load``. In the default configuration this includes
       the tiles and access points on either side of the west region.
   * - ``corner_fallback``, ``small_corner_fallback``
     - both
     - The model picks a router beside a region where one destination has a
       single adaptive port and a different escape port. A held sink fills the
       adaptive channel behind that port, and a probe packet must then arrive
       within 200 cycles by falling back to escape. It runs once per class,
       at a corner where the class's escape port differs from the other
       class's where there is one.
   * - ``adaptive_ring``, ``small_adaptive_ring``
     - both
     - The ring of design review R1, built again on narrowed masks so that
       every packet goes from a ring router through the next one to the one
       after it. The ring is the 2x2 block at (5,5) in the default
       configuration and the twelve routers around the region in the small
       one. Seven rounds are sent at once from every ring router: one two-flit
       request, one four-flit request, one five-flit request, one four-flit
       response, eight four-flit and eight five-flit packets of both classes
       with the sinks held for 200 cycles, and sixteen packets of 1 to 5
       flits. Each round must drain within 3,000 cycles. Four packets lock a
       ring of four buffers only if they hold sixteen flits, hence the
       four-flit rounds.
   * - ``adaptive_ring_region``, ``small_adaptive_ring_three_hops``
     - both
     - The same rounds on the ring of twelve routers around the center region
       (the region of the small configuration) with every packet crossing
       three ring links (``+ring=region +span=3``). This is the deadlock that
       the Murphi model of the reuse rule finds when an adaptive VC is reused
       right after a tail without the credit condition.
   * - ``stalled_access_point``, ``small_stalled_access_point``
     - both
     - The sink of one access point, (3,5) south in the default
       configuration, stops for 2,000 cycles behind one five-flit request from
       the neighbouring router and two from its own tile. Transit packets of
       1 to 5 flits in both classes run from the neighbouring side through the
       access-point router meanwhile, and each must arrive within 200 cycles
       of injection (``+bound``).
   * - ``small_stalled_access_point_escape``
     - small
     - The same with three requests from the neighbouring router
       (``+ap_feeders=3``), so that requests for the access point also hold
       the escape VC of that link. Marked ``xfail`` (known issues).
   * - ``spacing``, ``small_spacing``, ``small_spacing_one_flit``
     - both
     - Packets streamed from the tile of router U through D to E in a line
       on the request adaptive VC, with the source kept backlogged. The test
       prints the mean spacing of adaptive heads on U's output to D and fails
       above ``+spacing_limit`` (8 cycles for five-flit packets, 5 for
       one-flit packets).
   * - ``overload``, ``overload_at_saturation`` and their ``small_`` forms
     - both
     - Every endpoint offers packets of 1 to 5 flits over the all-to-all
       graph in both classes, 10% on the escape VC, at a rate set by
       ``+rate`` (packets per 1,000 cycles), keeping at most two queued per
       VC. ``+rate=1000`` keeps every source backlogged, and the
       ``at_saturation`` lines run at the knee. After the window the load
       stops and every packet must arrive. The deadlock watchdog
       (``+age_limit``) fails the run when a packet has been in the mesh
       longer than its limit, and the link monitor must see adaptive packets
       fall back mid-route. The test prints the accepted throughput at the
       tiles, the fall-back counts and the worst latency.
   * - ``saturation_short``, ``small_saturation``
     - both
     - Five-flit packets among tiles, half in each class, with every source
       kept backlogged and free sinks. The throughput accepted after a
       warm-up must reach 0.28 flit/node/cycle with adaptive tables.
   * - ``express_short``, ``small_express``
     - both
     - Best-effort five-flit traffic kept backlogged, half of the tile
       requests going to access points, plus single-flit express packets
       regulated by a token bucket of 13/256 flit per cycle and depth 4 at
       every endpoint. Every express packet must arrive within 3h+16 cycles
       of its escape route. The link monitor follows every express packet
       and prints the path of the one with the least margin.
   * - ``small_express_priority``
     - small
     - The small express test with ``+express_priority``, which also fails
       when the link monitor finds a best-effort flit taking an output that
       a waiting express flit could have used.
   * - ``small_openloop``
     - small
     - The open-loop measurement described below at two loads with short
       windows and the link monitor on. The lower load (0.10) must be
       stable, which checks the method rather than a target of the
       requirements.
   * - ``figure_hold_five``, ``small_figure_hold_five``
     - both
     - The spacing test with five-flit packets and a figure window of 1,500
       cycles. No adaptive packet may fall back, and every hold of a
       five-flit packet on U's and D's east adaptive VCs must take 6 or 7
       cycles with a mean of 6.25 (within 0.02), the four flits in five
       cycles of the credit loop worked through in the router specification
       (VC allocation).
   * - ``figure_hold_single``, ``small_figure_hold_single``
     - both
     - The same with one-flit packets. Every hold must take exactly 5
       cycles, the time for the head's report and credit to come back, and no
       packet may fall back.
   * - ``figure_escape_only``, ``small_figure_escape_only``
     - both
     - One open-loop load of 0.05 on escape-only tables. Every adaptive
       packet has an empty mask at its source router, so all of them must
       fall back (100%) and every fall-back must be at the source router.

The full-length measurements repeat the saturation test with a window of
20,000 cycles for both kinds of table, run the open-loop sweep
(``saturation_openloop_adaptive``, ``saturation_openloop_escape``), and run
the express test for 200,000 cycles on two seeds. They also run single
open-loop loads around the knee on two seeds and a sweep of the escape
patience at the knee (Open-loop results).

Cover points
------------

.. list-table:: Cover points
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Test
   * - Destination reachable only around the west region
     - ``around_west_region``
   * - Adaptive packet falls back to escape beside a region
     - ``corner_fallback``, ``small_corner_fallback``
   * - Adaptive hop off the escape path of an application-specific flow
     - ``app_r2_single_flow``
   * - Full VC buffers at every sink, credits returned one per cycle
     - ``small_random_slow_sinks``
   * - Four packets in a ring of adaptive channels, each turning once
     - ``adaptive_ring``, ``small_adaptive_ring``
   * - Packets crossing three links of a ring of adaptive channels
     - ``adaptive_ring_region``, ``small_adaptive_ring_three_hops``
   * - Transit traffic through a router whose access point is stalled
     - ``stalled_access_point``, ``small_stalled_access_point``
   * - Adaptive VC on a router link granted again on an allocation report
     - ``spacing``, ``small_spacing``, ``overload`` and every test with the link monitor on
   * - Adaptive packet falling back to escape after the source router
     - ``overload``, ``small_overload`` and their ``at_saturation`` forms
   * - Link monitor hold and fall-back share equal to hand-worked values
     - ``figure_hold_five``, ``figure_hold_single``, ``figure_escape_only``
       and their ``small_`` forms
   * - Express flits beside backlogged best-effort traffic
     - ``small_express``
   * - Table write and read-back on every router, with only the owner answering
     - every test
   * - Idle reported after traffic with drain set
     - every test
   * - Every router enters and leaves reset in the same cycle
     - every test of ``dv/mesh``
   * - Contended express output carries an express flit in every cycle
     - ``router/express_rate_alone``, ``router/express_saturate_split``
   * - Head right behind a tail that waits for credits leaves in the next cycle
     - ``router/tail_then_head``

Running
-------

Run the CI list with ``make test`` and one test with ``make test
TESTBENCHES=mesh TEST_ONLY=small_zero_load``. Logs are written to
``build/mesh``. To see the model's report for a configuration without a
simulation, run any test. The report is printed before the tables are
loaded.

.. list-table:: Plusargs
   :header-rows: 1
   :widths: 20 15 65

   * - Plusarg
     - Default
     - Meaning
   * - ``+cfg``
     - ``default``
     - ``default`` or ``small``
   * - ``+test``
     - ``zero_load``
     - test sequence
   * - ``+tables``
     - ``adaptive``
     - ``adaptive`` or ``escape``
   * - ``+graph``
     - all-to-all
     - communication graph file
   * - ``+seed``
     - 1
     - seed of the traffic generator
   * - ``+packets``, ``+rate``
     - 2000, 50
     - packets of a random test, and offered packets per 1000 cycles per
       endpoint
   * - ``+ready``
     - 100
     - sink readiness in percent
   * - ``+length``
     - 5
     - longest packet in flits (the packet length of the spacing test)
   * - ``+escape``, ``+express``
     - 10, 10
     - percent of random packets sent on the escape and express VCs. In the
       express test ``+express`` is the bucket rate in 1/256 flit per cycle.
   * - ``+patience``
     - 16 (PATIENCE reset)
     - escape patience driven on the configuration bus
   * - ``+age_limit``
     - 0 (off)
     - deadlock watchdog: fail when an injected packet has not arrived after
       this many cycles
   * - ``+stall``, ``+bound``, ``+ap_feeders``
     - 2000, 200, 1
     - stalled-access-point test: stall length, transit latency bound and
       the number of requests for the access point from the neighbouring
       router
   * - ``+ring``, ``+span``
     - ``block``, 2
     - ring test: ``region`` takes the ring around the first region in the
       default configuration too, and ``+span`` is the number of ring links
       each packet crosses
   * - ``+spacing_limit``
     - 8
     - spacing test: the mean spacing of adaptive grants above which it fails
   * - ``+warmup``, ``+cycles``, ``+target``
     - 2000, 20000, 0
     - measurement window and the throughput the test must reach
   * - ``+loads``
     - the sweep
     - offered loads of the open-loop test, comma separated (for example
       ``+loads=0.15,0.30``)
   * - ``+instrument``
     - off
     - report the link monitor's figures after each open-loop load
   * - ``+express_priority``
     - off
     - fail the express test when a best-effort flit took an output that a
       waiting express flit, the only express candidate of its input port
       and output VC, could have used
   * - ``+trace``
     - off
     - print every flit and credit at the endpoints
   * - ``+figure_after``, ``+figure_cycles``
     - off, 2000
     - open the monitor's figure window that many cycles after the first
       injected flit, for that many cycles
   * - ``+expect_fallback``, ``+expect_fallback_tolerance``,
       ``+expect_fallback_router``
     - off, 0, off
     - fall-back share in percent that the figure window must show, its
       tolerance, and the router along the path (the source router is 1)
       where every fall-back must happen
   * - ``+expect_hold_flits``, ``+expect_hold_mean``,
       ``+expect_hold_tolerance``, ``+expect_hold_low``, ``+expect_hold_high``
     - off, 0, 0.05, 0, 256
     - packet length whose adaptive VC holds are checked, their expected
       mean and its tolerance, and the range every such hold must lie in

Router testbench
----------------

One ``cld_router`` is also tested alone in ``cld_router_tb``, which places it
at a node of the default configuration given by ``+node``. The testbench is
the upstream sender of every input link and the downstream receiver of every
output link, and it keeps its own copy of the router's table and of each
neighbour's copy. Every test checks, on every flit and credit, that:

- every flit leaves exactly once, in order, with its payload and head and tail
  marks intact, and no head enters an output VC that holds an open packet;
- each head leaves on a port and VC kind that its table entry allows and
  carries the next router's route, with the express schedule stamp of a
  head from a router link advanced by three;
- no output VC gets a fifth flit without a credit;
- each input returns exactly one credit per flit, in the cycle before that
  flit is on the output link, or at any time for a flit of a sunk packet;
- each input that faces a router reports every adaptive head it receives
  exactly once, in the cycle after the head could first be allocated or
  later, and no later than the head's own credit. A head sunk as unroutable
  is reported with its credit, and a head for an access point with the
  credit of its tail. No report comes without such a head, and the local
  and access-point inputs send none;
- an adaptive VC on a router link is granted only when the testbench has
  returned all its credits, or has reported every head sent on it, at least
  three cycles before the head is on the link;
- ``idle_o`` is low while a flit is in the router, a credit is owed to it, or
  an output VC holds a packet whose tail has not left.

The testbench as a downstream router reports each adaptive head on a router
link at a lateness that a test can set, no later than the head's own credit,
or in some heads with the tail's credit as an access point does. As an
upstream router it sends an adaptive head into a non-empty input VC only
once the head ahead of it has been reported, unless a test gives
``+free_upstream``.

You run these tests with ``make test TESTBENCHES=router`` and one of them
with ``TEST_ONLY``. The tests below aim at the input buffers and the bypass.

.. list-table:: Router buffer and bypass tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``bypass``, ``bypass_access_point``
     - A flit arrives at an empty VC with its output VC free, with no output
       credit until a credit is freed from two cycles before to three cycles
       after it arrives, and while another input holds the output VC. It must
       leave three cycles after it arrives, or three cycles after the freed
       credit is driven, whichever is later. Behind a held VC it leaves no
       later than three cycles after the holder's tail. An adaptive head that
       waits leaves on escape no earlier than its patience allows.
   * - ``zero_load_flits``, ``zero_load_flits_edge``
     - Every flit of packets of one to four flits, sent back to back or one
       every two or eight cycles, takes exactly three cycles at zero load. The
       longest gap lets every credit return while the packet still holds its
       output VC, when ``idle_o`` must stay low.
   * - ``credit_toggle``, ``credit_toggle_access_point``
     - One input VC streams into an output whose credits are freed one at a
       time, only when the router has none left, so its count toggles between
       zero and one. Then four flits arrive back to back at an empty VC of an
       output with no credit left, while four credits are freed one at a time
       from two cycles before the burst to five cycles into it. Each flit on
       the held output must leave three cycles after it arrives, three cycles
       after its credit is driven, or one cycle after the flit before it,
       whichever is latest.
   * - ``vc_fill``, ``vc_fill_edge``
     - With the output's credits held, an input VC fills to exactly four flits
       and returns no credit. It is then drained one freed credit at a time,
       and each credit must let exactly one flit out while the sender refills
       the buffer. The sender fills the buffer as an interface does, without
       waiting for reports.
   * - ``all_vcs``, ``all_vcs_access_point``
     - Packets start on all six VCs of every port in the same cycle. In every
       second round all outputs are held for 30 cycles and then freed
       together.
   * - ``body_wait``
     - A head waits for an output VC held by a slow packet while its body
       flits arrive, at eleven offsets and three body delays. A best-effort
       packet also waits for the switch behind an express stream.
   * - ``head_after_tail``, ``head_after_tail_access_point``
     - A two-flit packet waits in a VC for credits, and the next head on the
       same VC reaches the input register from four cycles before to four
       cycles after the cycle in which that tail leaves the buffer. The head
       must leave one cycle after that tail, or three cycles after it arrives,
       whichever is later.
   * - ``express_load``, ``express_load_access_point``
     - Every input is kept backlogged with best-effort packets while two
       express flits to different outputs enter every four cycles. Every
       express head must take exactly three cycles.
   * - ``express_rate_alone``, ``express_rate``, ``express_rate_on_time``,
       ``express_rate_classes``
     - Express packets of one to four flits queue at once on the west, north
       and south inputs, all for the east output, in one round on VC 2 and one
       on VC 5. The testbench returns each credit in the cycle after its flit,
       so credits never hold the output back. The heads are 120 cycles late,
       or on time when they arrive (``express_rate_on_time``). While two or
       more inputs still hold express flits, the east link must carry an
       express flit in every cycle, and the packets of every input VC must
       leave in order. All but ``express_rate_alone`` add best-effort packets
       for the same output on the same inputs, and ``express_rate_classes``
       mixes the two express classes.
   * - ``express_saturate``, ``express_saturate_split``,
       ``express_saturate_one_class``, ``express_two_class_ports``
     - Single-flit express packets stream at full rate from four inputs into
       one output, with the normal credit loop, and the
       output's express flits are counted over 1,000 cycles after 50 cycles
       of warm-up. ``express_saturate`` queues 400 packets on each of the
       north, south, west and local inputs and alternates their class, with
       neighbouring inputs starting on different classes, and its heads from
       router links carry the testbench's spread of schedule stamps, so they
       meet at every lateness level.
       ``express_saturate_split`` keeps two inputs on VC 2 and two on VC 5,
       with every head on time, as the other two tests do. Both expect an express flit on the east output in every cycle. With
       all four inputs on VC 2 (``express_saturate_one_class``) the output
       must carry 790 to 800, the rate that four credits allow in a
       five-cycle loop. ``express_two_class_ports`` contends for the local
       output while the north and west inputs also carry express streams to
       the east and north outputs, and it expects an express flit on the
       local output in every cycle.
   * - ``tail_then_head``
     - A five-flit packet and a packet right behind it wait on the escape VC
       of the west input after four flits have left on the four east
       credits. The credits are then freed one per cycle, starting one to
       four cycles later. Each flit must leave three cycles after its credit
       is driven or one cycle after the flit before it, whichever is later,
       so the second head leaves in the cycle after the tail.
   * - ``reset_traffic``, ``reset_traffic_access_point``
     - Reset in the middle of traffic, in half the rounds with outputs held
       so that buffers are full. Flits on every VC reach the router in the
       first cycle after reset, on one port with every flit timed or on every
       port at once.
   * - ``random_throttle``, ``random_throttle_access_point``,
       ``random_throttle_edge``, ``random_throttle_broken``,
       ``random_throttle_express``, ``random_throttle_noise``
     - Random traffic at full rate while every output VC's credits are held
       and freed at random. The variants add sunk packets with broken table
       entries, only escape and express VCs, and noise on absent ports.
   * - ``bad_vc``, ``bad_vc_access_point``, ``bad_vc_edge``
     - Flits naming VC 6 or 7 among random traffic, on every input in one
       cycle, and beside an unroutable head. None is delivered or returns a
       credit, and the route error reports are exact.
   * - ``reduced_table``, ``reduced_table_edge``,
       ``reduced_table_access_point``
     - A ``cld_route`` built with four table entries sits beside the router,
       with its own table bus and flit inputs. Every read of its 64
       destinations is acknowledged, with the entry for destinations 0 to 3
       and zero past them. ``dest_valid_o`` follows the four entries and is
       low above them. Local heads and the lookahead through each neighbour
       copy follow the entry in both classes, and are unroutable past the
       table.

.. list-table:: Router tests of adaptive VC reuse
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``adaptive_reuse``
     - A three-flit packet takes the east adaptive VC with the east credits
       held, and its report comes zero to ten cycles late. A second head
       waiting at another input must take the same VC three cycles after
       the report, or fall back to escape when its patience runs out first.
   * - ``patience_held``, ``reuse_held``
     - A five-flit packet holds the east adaptive VC without credits. A head
       that wants the same VC falls back to escape exactly when its patience
       (10, and the reset value) runs out.
   * - ``reuse_window``, ``reuse_window_patience7``,
       ``reuse_window_patience6``, ``reuse_window_patience4``
     - A head arrives zero to four cycles behind a five-flit packet on the
       east adaptive VC. With a patience of 6 or more it takes that VC in the
       cycle after the tail. With 4 it falls back where the patience runs
       out first.
   * - ``reuse_outstanding``, ``reuse_outstanding_long``
     - The report of a packet on the east adaptive VC is held. A second head
       must fall back when its patience runs out, and a third must take the
       VC three cycles after the report is released.
   * - ``reuse_report_cycle``
     - A head reaches the router from three cycles before to three cycles
       after the report it waits for, and leaves three cycles after the
       later of the two.
   * - ``reuse_class_apart``
     - The reports of both classes are held and one is released. Only the
       head of that class takes its adaptive VC.
   * - ``reuse_kinds``, ``reuse_kinds_access_point``, ``reuse_kinds_edge``
     - The testbench sends a head behind a packet that the router has
       allocated an adaptive, escape, local or sunk output, once that packet
       is reported. Behind a packet for an access point, on its adaptive VC
       or on escape after the patience, the report and the next head wait
       for the tail.
   * - ``stream_adaptive``, ``stream_rsp_adaptive``, ``reuse_stream_quad``
     - Five-flit and four-flit packets streamed on one adaptive VC stay on it
       at 0.79 to 0.80 flit per cycle, the credit-loop limit.
   * - ``reuse_stream_single``, ``reuse_stream_rsp_single``,
       ``reuse_stream_pair``
     - One-flit and two-flit packets on one adaptive VC get one packet per
       five cycles (0.19 to 0.20 and 0.39 to 0.40 flit per cycle).
   * - ``reuse_random``, ``reuse_random_access_point``,
       ``reuse_random_free_upstream``, ``reuse_random_report_hold``,
       ``reuse_random_report_hold_edge``
     - Random traffic with reports late at random, some with the tail,
       reports held and freed at random, stray report bits on the interface
       links, and a sender that ignores the reports. Every random, reset and
       throttle test also makes reports late at random.

Besides the list, the nine directed tests above were run once at each of the
56 live nodes of the default configuration, and every run passed. That sweep
is not part of ``make test``.

Results
-------

The model figures below come from the report that every test prints. The
loads are in flits per cycle on the link for each flit/node/cycle of uniform
tile traffic.

.. list-table:: Table figures from the model
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Default configuration
     - Small configuration
   * - Degree of adaptiveness, adaptive tables
     - 0.789 (1.000 before balancing)
     - 1.000 (no port removed)
   * - Busiest link, even split, and its bound
     - 3.02, bound 0.331 (4.37 and 0.229 before balancing)
     - 1.64, bound 0.611
   * - Busiest link, lowest port, and its bound
     - 4.42, bound 0.226 (4.96 and 0.201 before balancing)
     - 1.91, bound 0.524
   * - Degree of adaptiveness, escape-only tables
     - 0.352
     - 0.791
   * - Mean escape route and mean shortest path, hops
     - 5.95 and 5.52
     - 3.88 and 3.27
   * - Busiest escape link
     - 3.76, (5,4) south
     - 2.82
   * - Busiest escape link on the cut between rows 3 and 4
     - 3.64 north, 3.76 south
     - not applicable
   * - Escape-only throughput bound
     - 0.266 flit/node/cycle
     - 0.355 flit/node/cycle
   * - Application-specific graphs
     - no faults, no mask port dropped
     - no faults, no mask port dropped

The table below gives the busiest escape link of every horizontal cut in the
default configuration, before and after the builder moved routes off the
peak links (171 next hops are moved). An even split of uniform traffic over
the five links of the cut between rows 3 and 4 would load each with 2.85.
The small configuration is a ring of 12 routers around its region, where the
builder finds no allowed move, so its tables are the same with and without
this step.

.. list-table:: Busiest escape link per cut, default configuration
   :header-rows: 1

   * - Cut between rows
     - Links
     - North before
     - South before
     - North after
     - South after
   * - 0 and 1
     - 8
     - 1.76
     - 1.62
     - 1.55
     - 1.67
   * - 1 and 2
     - 7
     - 3.24
     - 2.91
     - 2.65
     - 2.78
   * - 2 and 3
     - 5
     - 4.84
     - 4.46
     - 3.75
     - 3.75
   * - 3 and 4
     - 5
     - 5.47
     - 4.40
     - 3.64
     - 3.76
   * - 4 and 5
     - 5
     - 5.62
     - 4.31
     - 3.69
     - 3.75
   * - 5 and 6
     - 7
     - 3.31
     - 2.29
     - 2.65
     - 2.80
   * - 6 and 7
     - 8
     - 1.51
     - 1.36
     - 1.51
     - 1.82

On the cut between rows 3 and 4 the load moved from column 5 to columns 6 and
7, and the two links west of the center region (columns 1 and 2, which carry
the traffic around the west region) stay at or below 2.91.

.. list-table:: Escape load across the cut between rows 3 and 4
   :header-rows: 1

   * - Column
     - North before
     - South before
     - North after
     - South after
   * - 1
     - 2.76
     - 1.55
     - 2.91
     - 1.65
   * - 2
     - 2.20
     - 2.91
     - 2.15
     - 2.73
   * - 5
     - 5.47
     - 4.40
     - 3.64
     - 3.76
   * - 6
     - 2.64
     - 3.11
     - 3.62
     - 3.75
   * - 7
     - 2.49
     - 3.60
     - 3.25
     - 3.67

The last step makes the escape routes 0.15 hops longer on average. The escape-only
throughput bound of 0.266 is still below 0.28, and the adaptive figure
depends on how much traffic falls back to escape near saturation.

.. list-table:: Simulation results on the router RTL
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Result
     - Measured
   * - ``small_zero_load``
     - pass
     - 324 routes, every one at exactly 3h+4 cycles (margin 0)
   * - ``small_zero_load_escape``
     - pass
     - 324 routes on escape-only tables, margin 0
   * - ``small_zero_load_express``
     - pass
     - 324 routes on the express VCs, margin 0
   * - ``small_around_region``
     - pass
     - 12 routes across the region, adaptive and escape, margin 0
   * - ``small_random_escape``
     - pass
     - 3,000 packets
   * - ``small_corner_fallback``
     - pass
     - The probe arrived 25 cycles after injection while the adaptive channel
       was blocked.
   * - ``small_random_adaptive``, ``small_random_slow_sinks``
     - pass
     - 3,000 and 2,000 packets
   * - ``small_app_cross``
     - pass
     - 2,000 packets, also with 20% and 30% express packets
   * - ``small_saturation``
     - pass
     - 0.314 flit/node/cycle accepted with adaptive tables
   * - ``small_saturation_escape``
     - reported
     - 0.245 flit/node/cycle accepted with escape-only tables
   * - ``small_express``
     - pass
     - 20,288 express packets in 20,000 cycles, worst margin to 3h+16 of 7
       cycles
   * - ``small_figure_hold_five``
     - pass
     - 478 holds of five-flit packets, 6 to 7 cycles, mean 6.247, and none
       of 240 adaptive packets fell back
   * - ``small_figure_hold_single``
     - pass
     - 598 holds of one-flit packets, every one 5 cycles, and none of 300
       adaptive packets fell back
   * - ``small_figure_escape_only``
     - pass
     - 237 of 237 adaptive packets fell back, all at the source router

The small-configuration figures show how the tests behave, but the targets
are defined on the default configuration. Its tests were run with seed 1 and
random initial state on the router RTL with the lookahead read in the
crossbar stage and the balanced default tables.

.. list-table:: Default configuration
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Result
     - Measured
   * - ``zero_load`` (``make test``)
     - pass
     - 4,648 routes, none above 3h+4, worst margin 0
   * - ``around_west_region``, ``corner_fallback`` (``make test``)
     - pass
     -
   * - ``adaptive_ring`` (``make test``)
     - pass
     - 32 packets, the R1 ring completes
   * - ``random_adaptive``, ``random_escape`` (``make measure``)
     - pass
     - 4,000 packets each
   * - ``app_r2_single_flow`` (``make test``)
     - pass
     - 400 packets
   * - ``app_hotspot`` (``make measure``)
     - pass
     - 3,000 packets
   * - ``figure_hold_five``, ``figure_hold_single`` (``make test``)
     - pass
     - 478 holds of five-flit packets from 6 to 7 cycles with a mean of
       6.247, and 598 holds of one-flit packets of exactly 5 cycles, with no
       adaptive packet falling back in either
   * - ``figure_escape_only`` (``make test``)
     - pass
     - 1,133 of 1,133 adaptive packets fell back, all at the source router
   * - ``saturation_adaptive`` (``make measure``)
     - fail
     - 0.150 flit/node/cycle accepted with adaptive tables, target 0.28
   * - ``saturation_escape`` (``make measure``)
     - reported
     - 0.118 flit/node/cycle accepted with escape-only tables
   * - ``express_bound`` (``make measure``)
     - fail
     - 710,824 express packets in 200,000 cycles. One packet over 5 hops
       took 32 cycles against the bound of 31, every other packet kept a
       margin of at least 2 cycles

After the masks were balanced and the tie rule changed, ``zero_load`` was
run again and gave 4,648 routes, every one within 3h+4 and a worst margin
of 0. ``around_west_region``, ``corner_fallback`` (probe delivered in 16
cycles), ``adaptive_ring``, ``app_r2_single_flow``, ``app_hotspot``,
``random_adaptive`` and ``random_escape`` were run again and pass, and
``express_short`` passes with a worst margin of 3 over 70,973 express
packets. The four 200,000-cycle express measurements were run again on the
shipped router, with the restructured stage 1, the balanced masks and the
pseudo-random tie rule. Seeds 9, 10, 11 and 12 (``express_bound`` and
``express_bound_seed2`` to ``seed4``) kept every packet within 3h+16, with
worst margins of 4, 3, 2 and 3 cycles over 710,821, 710,823, 710,820 and
710,824 express packets. On the router with adaptive VC reuse and the split
escape routes the same four runs keep every packet within 3h+16, with worst
margins of 2, 3, 2 and 3 cycles over 710,817, 710,814, 710,808 and 710,818
express packets. With shared routes the four seeds keep margins of 3, 4, 4
and 2 cycles (``express_bound_shared`` to ``express_bound_shared_seed4``).
After the split escape routes, ``zero_load`` gives 7,728 routes (requests
and responses between every pair of tiles, and both directions between
tiles and access points), every one within 3h+4 with a worst margin of 0. The backlogged saturation tests were measured before
that change and were not run again.

``express_bound_seed2`` met the bound with a worst margin of 0 over 710,827
express packets. ``express_short`` met it with a margin of 2, and
``saturation_short`` accepted 0.159 flit/node/cycle, against the 0.28 it
asks for. Every measurement above was repeated on the rewritten router input
buffers and gave the same figures.

Adaptive VC reuse
~~~~~~~~~~~~~~~~~

The reuse tests were run with allocation reports and a patience of 8, before
the reset value became 16 (``make test``, benches ``mesh`` and
``mesh_default``, seeds as listed in the test lists).

.. list-table:: Reuse tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Measured
   * - ``spacing``, ``small_spacing``
     - An adaptive head every 6.25 cycles for five-flit packets (0.800 flit
       per cycle, the credit-loop limit), no fall-back
   * - ``small_spacing_one_flit``
     - An adaptive head every 5.00 cycles (0.200 flit per cycle)
   * - ``adaptive_ring``, ``small_adaptive_ring``,
       ``small_adaptive_ring_three_hops``
     - Every round drains, the slowest in 382 cycles (eight five-flit packets
       per router after a 200-cycle hold, three ring links)
   * - ``stalled_access_point``, ``small_stalled_access_point``
     - 378 and 129 transit packets during the stall, worst latency 56 and 35
       cycles against the bound of 200
   * - ``overload_at_saturation`` (52 per 1,000 cycles),
       ``small_overload_at_saturation`` (65)
     - 0.172 and 0.268 flit/node/cycle accepted at the tiles, 22% and 16% of
       the adaptive packets fell back to escape (2,880 of 12,854 and 3,574 of
       22,728), worst latency 924 and 133 cycles
   * - ``overload``, ``small_overload`` (every source backlogged)
     - 0.108 and 0.219 flit/node/cycle, worst latency 4,626 and 20,207
       cycles (known issues), no deadlock

The ``overload`` figures of the default configuration are over a window of
4,000 cycles. The accepted throughput of these runs is not the saturation
figure of the requirements, which the open-loop measurement gives with tile
traffic only.

Open-loop saturation measurement
--------------------------------

The saturation target is measured by the open-loop method of the
requirements. Every tile creates five-flit packets by a Bernoulli process at
the offered load L, in flit/node/cycle, so a packet is created with chance
L/5 in each cycle. Each packet goes to a tile drawn uniformly from the other
55, in the request or the response class with equal chance, and waits in
an unbounded source queue of its class. The sender injects it on the
adaptive VC of its class, and the sinks are always ready. Latency counts from
the cycle a packet is created to the cycle its tail reaches the sink.

Each load runs 5,000 warm-up cycles and a 20,000-cycle window. The testbench
reports for the window:

- the offered load as created, in flits created per tile and cycle;
- the accepted load, in flits of the packets whose tail reached a tile;
- the mean and 99th-percentile latency of those packets;
- the mean total source backlog, in flits, over the first and the second
  half of the window.

A load is stable when the accepted load is at least 98% of the load as
created and the mean backlog of the second half is not above that of the
first half by more than one packet per tile (280 flits at 8x8). The margin
keeps the random swing of a stable queue from counting as growth, while a
queue that falls 2% short of the offered load at 0.28 grows by about 3,000
flits between the halves. The saturation throughput is the highest stable
load. If a lower load was unstable, the test says so. The margin decides one
verdict in the sweeps below. At 0.18 with adaptive tables the backlog rose
from 89 to 105 flits, so without the margin the adaptive figure would be
0.17.

Without ``+loads`` the test sweeps 0.05 to 0.40 in steps of 0.05, then adds
the four loads 0.01 apart between the highest stable step and the next
step. Between loads the testbench stops creating packets, drops those that
have not left their source, delivers the rest and waits for every router to
report idle. The next load therefore starts from an empty network with the
same tables. The generator is not reseeded, so each load draws its own
traffic. With adaptive tables the test fails below the target of 0.28
flit/node/cycle, and with escape-only tables it only reports the figure.

You run the sweep with ``make measure`` (``mesh_default`` tests
``saturation_openloop_adaptive`` and ``saturation_openloop_escape``), and a
single load with, for example, ``+test=openloop +loads=0.15 +instrument``.

Link monitor
~~~~~~~~~~~~

``cld_mesh_monitor`` watches the link arrays inside ``cld_mesh``: the flit
into every router port, the flit out of every router port and the credits
into every router output. It sees no router internals. It follows every
packet by the identifier in its head, keeps a copy of every input VC's
contents and every output VC's holder and credits, and checks on every flit:

- a head leaves on a port its table permits for its VC kind (a port of the
  adaptive mask on the adaptive VC, the escape port on the escape and express
  VCs, the header's port at the destination), in its own class;
- a packet on the escape or express VC stays on that kind of VC;
- no head enters an output VC held by another packet, and no flit leaves
  without a credit on its output VC;
- no credit returns beyond the depth, and no input VC holds more than four
  flits;
- flits leave every input VC in the order they arrived;
- on every router link, an adaptive head is granted only while the head sent
  before it on that VC has been reported or all four credits are back, no
  report comes with no head outstanding, a free VC with every credit back has
  no head unreported, and each report comes at its time in the router
  specification: at least two cycles after the head was on the link, no later
  than one cycle before the head leaves the downstream router, and for an
  access point exactly one cycle before the tail leaves;
- no escape head is passed more than eight times at its output VC by heads of
  other input ports while it waits at the front of its VC (counted from three
  cycles after it reached the front), the bound of VC allocation.

The monitor also runs in the ring, stalled, spacing and overload tests.

A fault fails the test. In the express test the monitor also counts the
cycles in which a best-effort flit took an output that a waiting express
flit could have used, by the rules given below for allocation loss, counting
only an express flit that was the only express candidate of its input port
and of its output VC, and it
prints the first ten with the path of the express packet. Because those
rules are an estimate made from the links, the count fails the test only
with ``+express_priority``.

The monitor runs in the express test and, with ``+instrument``, in the
open-loop test, where it reports after each load:

.. list-table:: Link monitor figures
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Meaning
   * - Hop shares
     - Heads and flits on router-to-router links, split into escape, adaptive
       and express VCs
   * - Fall-back
     - Share of the adaptive packets ejected in the window that took an
       escape VC somewhere, the router along the path where they did (the
       source router is 1), and the routers where most fall-backs happen
   * - Cut loads
     - Flits per cycle on every link of the cuts between rows 3 and 4 and
       between columns 3 and 4, per VC, with the share of cycles each output
       VC was held or owed credits, and the six busiest router links
   * - Allocation loss
     - Share of output cycles on router links in which the output sent
       nothing while the front flit of some input VC of that router could
       have used it. A second figure counts only the cycles in which that
       input port sent nothing at all.
   * - Adaptive VC hold
     - Allocation cycles from the grant of a head on an adaptive VC of a
       router link to the first cycle in which that VC is grantable again or
       is granted again, with the part after the tail's grant, the share of
       holds that end on the allocation report while credits are still out,
       and the mean for each packet length

The allocation loss and the hold are estimates made from the links alone.
A flit on an input link in cycle t can be allocated from cycle t+1, a flit
on an output link in cycle t was allocated in cycle t-2, and a credit or an
allocation report on a link in cycle t can be used from cycle t+1. An
output VC counts as free from the cycle after its last tail was allocated,
one cycle before that tail is on the link, because the switch grant of the
tail frees the VC state in its own cycle. Heads from another input VC do
take a VC in that cycle, on escape and adaptive VCs alike, and the monitor
prints how many did. A body flit can use the output that its packet holds
when that VC has a credit. An escape or express head can use its own kind of
VC on its escape port when that VC is free and has a credit. An adaptive
head can use the adaptive VC of a port in its mask when that VC is free and
has a credit, and on a router link when all four credits are also back or
every head sent on the VC has been reported. On a local or access-point
link it needs only the VC free and a credit. It can use the escape VC on its
escape port when no adaptive VC qualifies and its mask is empty or the head
has waited for the patience. Because a head asks for one output VC per
cycle, a head that asked for a VC another input won is counted as a loss on
any other port it could have taken.

A hold starts with the grant of a head on an adaptive VC of a router link
and ends in the first allocation cycle in which that VC is grantable again
by the same rule (free, with a credit, and all credits back or the head
reported), or in which the router grants it to the next head. Every packet
whose head was granted in the window is counted, whether the VC was then
reused on a report or drained first. An allocation to an access point is
reported with the tail's switch grant, so a packet for an access point holds
the VC on the link into the access-point router at least until its tail has
left that router.

A test can also check the fall-back share and the hold against values worked
out by hand. With ``+figure_after`` the monitor opens a window of
``+figure_cycles`` cycles that many cycles after the first injected flit
(or takes the window of the open-loop load), and at its end it compares the
figures with the ``+expect_`` plusargs. A difference counts as a monitor
fault, so the test fails. The window works only in a test that runs the
monitor (the express, ring, stalled, spacing and overload tests, or the
open-loop test with ``+instrument``).

Express traces
~~~~~~~~~~~~~~

For every express packet the monitor records each router it passes, the
cycle its head was on the input link and the cycle it was on the output link.
A head that is delayed at a router leaves later than three cycles after it
arrived. For such a hop the monitor also records every flit that used the
same output in between, with its cycle, packet and VC, and for a head its
injection cycle and the cycle it arrived at that router. At the end of the
express test the monitor prints the path of the express packet with the
least margin to 3h+16, and it prints the path of every packet that misses
the bound when it arrives. Its latency counts one cycle more than the link
cycles, because the sink registers the flit. The test fails if the worst
margin of the monitor differs from that of the scoreboard.

Open-loop results
~~~~~~~~~~~~~~~~~

The loads below were run on the router that grants an adaptive VC on a
router link again once every head sent on it has been reported allocated by
the downstream router, and in which a head waits out the escape patience
before it falls back. Each load is one run of the open-loop test on the
default configuration, listed in ``dv/mesh_default/measure.txt`` and run by
``make measure``, with ``+patience=8``. The default tables give each class
its own escape routes (Escape routes). The adaptive loads are the tests
``openloop_adaptive_*`` (seed 1) and ``openloop_adaptive_seed2_*``, and the
escape-only loads are ``openloop_escape_*`` and ``openloop_escape_seed2_*``.
The tests ``openloop_adaptive_shared_*`` and ``openloop_escape_shared_*``
run the same loads with ``+escape_routes=shared``, which gives both classes
the shared routes of the tables before the split. Every test sets
``+loads=`` to its one load, so it starts from an empty network and draws
its traffic from its seed alone, and a split and a shared run of one load
and seed draw the same traffic. Latency is in cycles. Above saturation the
latency covers only the packets that arrived in the window, so it depends on
the window and shows no more than the trend. Rows marked "shared, before"
were measured with shared routes before the split was built, on the same
router, by the lines that now run split tables.

.. list-table:: Open-loop loads, adaptive tables, patience 8
   :header-rows: 1

   * - Seed
     - Offered
     - Escape routes
     - Created
     - Accepted
     - Mean latency
     - 99th percentile
     - Backlog, first and second half (flits)
     - Verdict
   * - 1
     - 0.20
     - shared, before
     - 0.1996
     - 0.1997
     - 40.1
     - 93
     - 37, 37
     - stable
   * - 1
     - 0.22
     - split
     - 0.2195
     - 0.2196
     - 46.9
     - 128
     - 50, 52
     - stable
   * - 1
     - 0.22
     - shared, before
     - 0.2195
     - 0.2196
     - 55.0
     - 235
     - 52, 128
     - stable
   * - 1
     - 0.23
     - split
     - 0.2301
     - 0.2288
     - 66.3
     - 386
     - 197, 190
     - stable
   * - 1
     - 0.23
     - shared, before
     - 0.2301
     - 0.2204
     - 476.5
     - 7,989
     - 4,967, 10,132
     - saturated
   * - 1
     - 0.24
     - split
     - 0.2392
     - 0.2141
     - 722.5
     - 8,874
     - 9,897, 23,367
     - saturated
   * - 1
     - 0.24
     - shared, before
     - 0.2392
     - 0.2004
     - 1,106
     - 10,435
     - 12,489, 35,147
     - saturated
   * - 1
     - 0.25
     - shared, before
     - 0.2512
     - 0.2026
     - 1,589
     - 13,112
     - 21,237, 49,125
     - saturated
   * - 1
     - 0.26
     - shared, before
     - 0.2608
     - 0.1886
     - 2,066
     - 14,500
     - 32,821, 72,061
     - saturated
   * - 1
     - 0.28
     - shared, before
     - 0.2798
     - 0.1858
     - 2,418
     - 15,435
     - 43,366, 95,880
     - saturated
   * - 2
     - 0.20
     - shared, before
     - 0.2005
     - 0.2006
     - 40.0
     - 94
     - 37, 37
     - stable
   * - 2
     - 0.22
     - split
     - 0.2208
     - 0.2209
     - 48.8
     - 150
     - 49, 65
     - stable
   * - 2
     - 0.22
     - shared, before
     - 0.2208
     - 0.2213
     - 54.4
     - 238
     - 93, 78
     - stable
   * - 2
     - 0.23
     - split
     - 0.2305
     - 0.2247
     - 261.3
     - 4,417
     - 1,750, 5,136
     - saturated
   * - 2
     - 0.23
     - shared, before
     - 0.2305
     - 0.2198
     - 337.7
     - 5,612
     - 2,898, 8,618
     - saturated
   * - 2
     - 0.24
     - split
     - 0.2412
     - 0.2158
     - 764.2
     - 7,145
     - 6,599, 21,180
     - saturated
   * - 2
     - 0.24
     - shared, before
     - 0.2412
     - 0.2119
     - 745.2
     - 10,768
     - 10,074, 26,428
     - saturated
   * - 2
     - 0.25
     - shared, before
     - 0.2514
     - 0.1932
     - 1,677
     - 13,053
     - 23,091, 56,467
     - saturated

With split routes the highest stable load is 0.23 flit/node/cycle on seed 1
and 0.22 on seed 2, against the target of 0.28, which the network misses.
With shared routes it is 0.22 on both seeds. The control runs
``openloop_adaptive_shared_023`` and ``openloop_adaptive_shared_seed2_023``,
and ``openloop_escape_shared_016`` for escape-only tables, repeat the figures
of the earlier shared runs to the last digit, so the differences come from
the tables alone. At 0.23 the split routes accept 99.5% of the created load on
seed 1 with a backlog that does not grow, where the shared routes accept
95.8%, and 97.5% on seed 2 against 95.3%, which still fails the 98% rule. At
0.22 they lower the mean latency by 6 to 8 cycles and the 99th percentile by
88 to 107 cycles. At 0.24 both table sets are saturated on both seeds,
and the split routes accept 0.214 and 0.216 against 0.200 and 0.212. The
split routes were not run at 0.20 or above 0.24.

.. list-table:: Open-loop loads, escape-only tables, patience 8
   :header-rows: 1

   * - Seed
     - Offered
     - Escape routes
     - Created
     - Accepted
     - Mean latency
     - 99th percentile
     - Backlog, first and second half (flits)
     - Verdict
   * - 1
     - 0.15
     - split
     - 0.1508
     - 0.1508
     - 45.9
     - 228
     - 64, 48
     - stable
   * - 1
     - 0.15
     - shared, before
     - 0.1508
     - 0.1509
     - 48.4
     - 234
     - 53, 64
     - stable
   * - 1
     - 0.16
     - split
     - 0.1611
     - 0.1608
     - 97.1
     - 1,493
     - 565, 345
     - stable
   * - 1
     - 0.16
     - shared, before
     - 0.1611
     - 0.1590
     - 254.1
     - 5,009
     - 1,696, 2,818
     - backlog grows
   * - 1
     - 0.17
     - split
     - 0.1715
     - 0.1645
     - 430.5
     - 7,416
     - 3,344, 7,420
     - saturated
   * - 2
     - 0.15
     - split
     - 0.1515
     - 0.1514
     - 46.1
     - 209
     - 50, 50
     - stable
   * - 2
     - 0.15
     - shared, before
     - 0.1515
     - 0.1522
     - 108.2
     - 1,665
     - 920, 64
     - stable
   * - 2
     - 0.16
     - split
     - 0.1608
     - 0.1609
     - 91.1
     - 1,214
     - 589, 172
     - stable
   * - 2
     - 0.16
     - shared, before
     - 0.1608
     - 0.1576
     - 294.3
     - 6,104
     - 2,106, 3,504
     - backlog grows
   * - 2
     - 0.17
     - split
     - 0.1716
     - 0.1642
     - 552.8
     - 8,948
     - 5,605, 8,796
     - saturated

With split routes the escape-only figure is 0.16 on both seeds, where the
shared routes gave 0.15. At 0.16 the shared routes fall 1.3% and 2.0% short
of the created load and their backlog grows, and the split routes accept all
of it with a backlog that shrinks between the halves of the window. At 0.17
the split routes are saturated on both seeds.
At 0.15 the split routes lower the 99th percentile on seed 2 from 1,665 to
209 cycles, and the backlog of the first half of the window from 920 to 50
flits.

.. list-table:: Saturation throughput, default configuration
   :header-rows: 1

   * - Router and tables
     - Open-loop method
     - Backlogged sources
   * - Adaptive VC reuse on reports, balanced tables, split escape routes
       (default), patience 8
     - 0.23 on seed 1 and 0.22 on seed 2 flit/node/cycle
       (``openloop_adaptive_*``), below the target of 0.28
     - not measured
   * - Escape-only tables, split escape routes (default), patience 8
     - 0.16 on seeds 1 and 2 (``openloop_escape_*``)
     - not measured
   * - Adaptive VC reuse on reports, balanced tables, shared escape routes,
       patience 8
     - 0.22 on seeds 1 and 2 (``openloop_adaptive_shared_023`` and the
       shared rows above)
     - 0.176 (``saturation_adaptive``, fails against 0.28)
   * - Adaptive VC reuse on reports, balanced tables, shared escape routes,
       patience 16
     - 0.22 on seeds 1 and 2 (``openloop_patience_16*``,
       ``openloop_knee_patience_16*``)
     - 0.187 (``saturation_adaptive_patience_16``, fails against 0.28)
   * - Adaptive VC reuse on reports, balanced tables, shared escape routes,
       patience 4
     - 0.22 on seed 1 (``saturation_openloop_adaptive``, fails against
       0.28)
     - not measured
   * - Escape-only tables, shared escape routes, router with reuse
     - 0.15 on seeds 1 and 2 with patience 8, 0.15 on seed 1 with patience 4
       (``saturation_openloop_escape``)
     - 0.118 (``saturation_escape``, patience 8)
   * - Before reuse, balanced tables and pseudo-random tie, immediate
       fall-back, patience 4
     - 0.19 on seed 1 and 0.20 on seed 2 (``saturation_openloop_adaptive``)
     - not measured
   * - Before reuse, shortest-path masks and lowest port on a tie
     - 0.18 (``saturation_openloop_adaptive``)
     - 0.150 (``saturation_adaptive``)

The backlogged tests and the full sweeps (``saturation_adaptive``,
``saturation_adaptive_patience_16``, ``saturation_escape``,
``saturation_openloop_adaptive``, ``saturation_openloop_escape``) were not
run on the split routes, so every figure of theirs in this section was taken
with shared routes, and the same holds for the patience sweep below.

The rows before reuse were measured by the full sweeps of the tests
``saturation_openloop_adaptive`` and ``saturation_openloop_escape``, which
run without ``+patience`` and so with the harness default of 4. The
backlogged figures with reuse come from ``saturation_adaptive`` and
``saturation_escape`` with ``+patience=8`` and from
``saturation_adaptive_patience_16``. The backlogged escape-only figure is the
same as before the change.

Both full sweeps were also run on the router with reuse and shared routes,
with the plusargs of their lines and so with patience 4. The adaptive sweep gives 0.22 as the
single loads do, and fails against the target. The fine loads of a sweep draw
other traffic than the single loads of the same offered load, because the
generator is not reseeded between loads.

.. list-table:: Open-loop sweep, adaptive tables, patience 4, seed 1
   :header-rows: 1

   * - Offered
     - Created
     - Accepted
     - Mean latency
     - 99th percentile
     - Backlog, first and second half (flits)
     - Verdict
   * - 0.05
     - 0.0502
     - 0.0501
     - 26.8
     - 48
     - 6, 6
     - stable
   * - 0.10
     - 0.1009
     - 0.1009
     - 29.1
     - 55
     - 13, 13
     - stable
   * - 0.15
     - 0.1495
     - 0.1495
     - 32.4
     - 65
     - 21, 21
     - stable
   * - 0.20
     - 0.2006
     - 0.2005
     - 40.0
     - 100
     - 35, 36
     - stable
   * - 0.21
     - 0.2103
     - 0.2104
     - 43.1
     - 126
     - 44, 42
     - stable
   * - 0.22
     - 0.2182
     - 0.2181
     - 47.7
     - 162
     - 60, 48
     - stable
   * - 0.23
     - 0.2285
     - 0.2177
     - 371.7
     - 5,207
     - 3,172, 8,304
     - saturated
   * - 0.24
     - 0.2414
     - 0.2001
     - 1,172
     - 10,643
     - 14,094, 38,306
     - saturated
   * - 0.25
     - 0.2508
     - 0.2019
     - 1,721
     - 13,615
     - 24,701, 53,029
     - saturated
   * - 0.30
     - 0.3004
     - 0.1750
     - 3,080
     - 16,666
     - 64,683, 134,289
     - saturated
   * - 0.35
     - 0.3502
     - 0.1650
     - 4,892
     - 18,548
     - 99,868, 203,320
     - saturated
   * - 0.40
     - 0.3997
     - 0.1704
     - 6,017
     - 20,018
     - 124,073, 253,544
     - saturated

The escape-only sweep gave the same figures at every load on the router with
reuse as on the router before it, which the table below shows. Both sweeps
show the loss of throughput past saturation over the full range of loads.
Adaptive tables accept at most 0.218 (at 0.22) and 0.170 at 0.40, and
escape-only tables lose about a quarter of their peak between 0.16 and 0.40.

.. list-table:: Open-loop sweep, escape-only tables, seed 1
   :header-rows: 1

   * - Offered
     - Created
     - Accepted
     - Mean latency
     - 99th percentile
     - Backlog, first and second half (flits)
     - Verdict
   * - 0.05
     - 0.0502
     - 0.0501
     - 28.3
     - 51
     - 6, 6
     - stable
   * - 0.10
     - 0.1009
     - 0.1009
     - 31.7
     - 67
     - 14, 14
     - stable
   * - 0.15
     - 0.1495
     - 0.1496
     - 46.2
     - 200
     - 53, 42
     - stable
   * - 0.16
     - 0.1600
     - 0.1606
     - 117
     - 1,607
     - 406, 708
     - backlog grows
   * - 0.17
     - 0.1693
     - 0.1590
     - 662
     - 11,279
     - 6,876, 12,870
     - saturated
   * - 0.18
     - 0.1799
     - 0.1554
     - 881
     - 13,174
     - 12,639, 25,679
     - saturated
   * - 0.19
     - 0.1900
     - 0.1525
     - 1,477
     - 15,500
     - 21,768, 43,093
     - saturated
   * - 0.20
     - 0.2005
     - 0.1488
     - 1,622
     - 15,578
     - 24,682, 54,146
     - saturated
   * - 0.25
     - 0.2509
     - 0.1296
     - 2,761
     - 19,199
     - 66,114, 134,498
     - saturated
   * - 0.30
     - 0.3005
     - 0.1213
     - 3,683
     - 20,881
     - 99,497, 200,206
     - saturated
   * - 0.35
     - 0.3501
     - 0.1187
     - 5,207
     - 20,708
     - 130,424, 260,388
     - saturated
   * - 0.40
     - 0.3997
     - 0.1190
     - 6,067
     - 21,112
     - 154,376, 311,550
     - saturated

Escape patience
^^^^^^^^^^^^^^^

The patience was swept with shared routes on seed 1 at the knee (0.22) and
one step above it (0.23) with the tests ``openloop_patience_*`` and
``openloop_knee_patience_*``. The runs with patience 8 are
``openloop_adaptive_shared_022`` and ``openloop_adaptive_shared_023``, whose
figures were taken by the lines ``openloop_adaptive_022`` and
``openloop_adaptive_023`` before the split. Every run at one
load draws the same traffic, so the figures differ by the patience alone.
The fall-back share counts the adaptive packets ejected in the window that
took an escape VC somewhere. The reuse share counts the adaptive heads on
router links that took a VC whose credits were not all back. It is one minus
the ratio of the link monitor's adaptive VC holds to its adaptive heads on
router links, because the monitor closes a hold only when all four credits
of the VC are back.

.. list-table:: Escape patience, adaptive tables, seed 1
   :header-rows: 1

   * - Patience
     - At 0.22, accepted, mean and 99th-percentile latency
     - At 0.22, fall-back share, reuse share
     - At 0.23, accepted, backlog first and second half (flits)
   * - 4
     - 0.2197, 51.4 and 215 cycles
     - 39.8%, 24.8%
     - 0.2202 (95.7%), 2,280 and 8,691, saturated
   * - 7
     - 0.2196, 50.2 and 174 cycles
     - 31.0%, 29.8%
     - 0.2184 (94.9%), 1,122 and 8,048, saturated
   * - 8
     - 0.2196, 55.0 and 235 cycles
     - 29.4%, 32.3%
     - 0.2204 (95.8%), 4,967 and 10,132, saturated
   * - 12
     - 0.2196, 50.7 and 147 cycles
     - 20.2%, 36.8%
     - 0.2215 (96.3%), 4,395 and 8,841, saturated
   * - 16
     - 0.2195, 54.7 and 156 cycles
     - 18.3%, 40.2%
     - 0.2248 (97.7%), 872 and 4,114, saturated
   * - 24
     - not run
     - not run
     - 0.2185 (95.0%), 5,524 and 11,407, saturated

The patience changes neither the accepted load at 0.22 nor the saturation
figure, which is 0.22 at every value swept. A longer patience keeps more
packets on their adaptive routes and lets more heads reuse an adaptive VC
before its last credit. At 0.23 patience 16 comes closest to a stable load
on both seeds (97.7% of the created load on seed 1 and 96.8% on seed 2,
against 95.8% and 95.3% with patience 8), and it gives the same saturation
figure on seed 2 (``openloop_patience_16_seed2`` is stable at 0.22 with a
mean latency of 54.5 cycles and a 99th percentile of 153,
``openloop_knee_patience_16_seed2`` is saturated at 0.23). A patience of 24
does worse at 0.23 than 16, with 39.3% of the packets falling back against
31.9%. With backlogged sources patience 16 accepts 0.187 against 0.176 with
patience 8. The latency at 0.22 shows no trend with the patience. The
reset value of PATIENCE is 16 for these reasons. The other figures of this
section were measured with ``+patience=8`` and were not run again at 16.

Route balance and port selection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptive masks are balanced on the traffic (Adaptive masks and closure)
and the router splits a tie between two qualifying ports by a pseudo-random
preference per input port (Router, Output VC selection). The model figures
below come from the report of every test. The bound of a prediction is the
inverse of its busiest link, with no packet falling back to escape.

.. list-table:: Predicted busiest link and degree of adaptiveness
   :header-rows: 1

   * - Graph
     - Masks
     - Degree of adaptiveness
     - Lowest port
     - Even split
     - Escape routes only
   * - All-to-all, default configuration
     - shortest-path
     - 1.000
     - 4.96 (0.201)
     - 4.37 (0.229)
     - 3.76 (0.266)
   * - All-to-all, default configuration
     - balanced
     - 0.789
     - 4.42 (0.226)
     - 3.02 (0.331)
     - 3.62 (0.276), 3.76 (0.266) with shared routes
   * - ``graph_activation_hotspot.txt``, default configuration
     - shortest-path
     - 1.000
     - 6.50 (0.154)
     - 6.66 (0.150)
     - 8.00 (0.125)
   * - ``graph_activation_hotspot.txt``, default configuration
     - balanced
     - 0.807
     - 6.50 (0.154)
     - 4.00 (0.250)
     - 7.00 (0.143)
   * - ``graph_small_cross.txt``, small configuration
     - shortest-path
     - 1.000
     - 2.50 (0.400)
     - 2.58 (0.387)
     - 3.00 (0.333)
   * - ``graph_small_cross.txt``, small configuration
     - balanced
     - 0.857 (0.821 with shared routes)
     - 2.00 (0.500)
     - 2.00 (0.500)
     - 2.33 (0.429), 3.00 (0.333) with shared routes

The escape column is the busiest link of the sum of both classes with every
packet on its escape route. The rows with shortest-path masks were taken
with shared routes, and the other graphs keep the shared routes because the
split ones are no lighter. For the default tables the builder removes 711
mask ports, 38 of them to trim three-port masks, and leaves 1,775 one-port
and 1,305 two-port entries. The split escape routes leave the masks and both
mask predictions unchanged. The shared refinement finds no acyclic move that
lowers its busiest link of 3.76, and allowing routes up to four or six hops
longer than the shortest path did not lower it either. Only splitting the
classes does. For the hotspot graph the second refinement on its own demand
lowers the busiest escape link from 8.00 to 7.00 with two moved next hops.
The all-to-all graph of the small configuration has no port to remove, and
its split routes lower the busiest escape link of the sum from 2.82 to 2.18.
The degree of adaptiveness counts a switch to the escape route of the flow's
class, which is why the small cross graph gains with split routes.

Three tie rules were measured with the balanced tables on copies of the
router, which never ship, by the open-loop test with ``+instrument`` and
seed 1. The tables on the copies were built before the trim to two ports,
so 11 entries kept three ports. The shipped rule and tables were then
measured by ``saturation_openloop_adaptive``. All these runs were made on the
router before adaptive VC reuse, and the router with reuse is measured in
Open-loop results.

.. list-table:: Tie rules with balanced tables (open-loop, seed 1)
   :header-rows: 1

   * - Rule
     - Accepted at 0.20, mean and 99th-percentile latency
     - Accepted at 0.22
     - Saturation
   * - Lowest port (the rule before)
     - 0.2005, 55.6 and 328 cycles, stable
     - 0.1909, saturated
     - 0.20
   * - Alternating preference, one bit per router that toggles every cycle
     - 0.2004, 65.5 and 638 cycles, stable
     - 0.1863, saturated
     - 0.20
   * - Pseudo-random preference per input port (shipped)
     - 0.1994, 51.4 and 276 cycles, stable
     - 0.1913, saturated
     - 0.20
   * - Shipped before reuse, ``saturation_openloop_adaptive``, seed 1
     - 0.2004, 73.0 and 766 cycles, backlog grows
     - not run
     - 0.19
   * - Shipped before reuse, ``saturation_openloop_adaptive``, seed 2
     - 0.2000, 53.5 and 310 cycles, stable
     - 0.1923, saturated
     - 0.20 (0.21 not run)

No rule lifts the saturation load, and the differences at 0.20 and 0.22 are
within the swing between runs. The shipped run at 0.20 draws other traffic
than the copies, because the generator is not reseeded between loads and the
sweeps start at different loads, and its backlog grew by 458 flits. The
pseudo-random rule ships because it has the lowest latency at 0.20, because it is the rule that the even-split
prediction describes, and because the alternating rule gives every packet a
fixed pattern of choices along its path. A rule that counts escape use per
output was reviewed and not built (Design review, P6).

Saturation analysis
~~~~~~~~~~~~~~~~~~~

Reusing an adaptive VC on a router link once its head has been reported
allocated downstream raised the open-loop figure from 0.19 and 0.20 to 0.22
on both seeds, and the backlogged figure is 0.176, where 0.150 was measured
before the change with shortest-path masks. It halved the share of packets
that fall back near the knee. Giving each class its own escape routes then
raised the figure on seed 1 to 0.23 and left seed 2 at 0.22. The figures
below come from the link monitor in the open-loop test with ``+instrument``.
The figures before reuse come from the same single load of 0.20 run on the
router before the change, with its patience of 4 and its immediate fall-back
when no adaptive VC was grantable.

.. list-table:: Escape use and adaptive VC reuse by load, patience 8
   :header-rows: 1

   * - Load, seed and escape routes
     - Adaptive packets that fell back
     - Fall-backs at the source router
     - Heads on escape VCs, router links
     - Adaptive heads that reused a VC before its last credit
   * - 0.20, seed 1, before reuse
     - 59.0%
     - 31.7%
     - 47.5%
     - 0.1%
   * - 0.22, seed 1, shared
     - 29.4%
     - 21.4%
     - 23.1%
     - 32.3%
   * - 0.22, seed 1, split
     - 27.1%
     - 21.0%
     - 21.1%
     - not derived
   * - 0.22, seed 2, split
     - 27.8%
     - 21.4%
     - 22.0%
     - not derived
   * - 0.23, seed 1, shared
     - 39.5%
     - 23.2%
     - 31.4%
     - 38.8%
   * - 0.23, seed 1, split
     - 33.9%
     - 22.8%
     - 26.7%
     - not derived
   * - 0.23, seed 2, split
     - 38.9%
     - 22.6%
     - 30.9%
     - not derived
   * - 0.24, seed 1, shared
     - 50.0%
     - 25.6%
     - 40.5%
     - 47.0%
   * - 0.24, seed 1, split
     - 45.8%
     - 24.8%
     - 36.5%
     - not derived
   * - 0.26, seed 1, shared
     - 56.3%
     - 26.9%
     - 45.7%
     - 53.6%
   * - 0.28, seed 1, shared
     - 58.0%
     - 27.5%
     - 47.0%
     - 55.5%

The shared rows of seed 1 were taken before the split by the lines
``openloop_adaptive_022`` to ``028``, and the one at 0.23 was taken again by
``openloop_adaptive_shared_023`` with the same figures. The fall-back share
with shared routes on seed 2 is the same within 0.2 points at 0.22 and 0.23.
The reuse share of the split runs was not derived. Below the knee the reports
keep most packets on their adaptive routes. Past the knee the share that
falls back climbs to the level of the router before reuse. Once the backlog
grows, heads wait out the patience behind adaptive VCs that stay held, fall
back, and load the escape routes. The busiest escape link of the sum of both
classes carries 3.76 per flit/node/cycle with shared routes and 3.62 with
split routes, against 3.02 for the even split. With split routes the network
reaches about 0.01 further before this happens on seed 1, and 2 to 5 points
fewer packets fall back at each load. The accepted load then falls, as the
open-loop table shows.

The table below was taken with shared routes, from ``openloop_adaptive_022``
before the split.

.. list-table:: Predicted and measured load of the busiest links at 0.22, seed 1, shared routes (flits per cycle)
   :header-rows: 1

   * - Link
     - Even split, predicted
     - Escape routes, predicted
     - Mix, predicted
     - Measured
     - Measured on escape VCs
     - Request and response escape VC busy
     - Request and response adaptive VC busy
   * - (5,3) south
     - 0.662
     - 0.824
     - 0.700
     - 0.781
     - 0.331
     - 63%, 62%
     - 76%, 74%
   * - (4,2) east
     - 0.663
     - 0.744
     - 0.682
     - 0.768
     - 0.313
     - 61%, 62%
     - 76%, 79%
   * - (4,5) east
     - 0.663
     - 0.820
     - 0.699
     - 0.742
     - 0.289
     - 62%, 62%
     - 78%, 82%
   * - (5,4) south
     - 0.614
     - 0.828
     - 0.664
     - 0.730
     - 0.313
     - 62%, 59%
     - 74%, 73%
   * - (2,3) south
     - 0.663
     - 0.824
     - 0.700
     - 0.729
     - 0.283
     - 61%, 61%
     - 75%, 73%
   * - (5,4) north
     - 0.663
     - 0.812
     - 0.697
     - 0.729
     - 0.286
     - 48%, 50%
     - 68%, 67%

The measured links are the six busiest of the link monitor. The predicted
figures are the C model's per-link loads of the default tables times the
offered load, for the even split and for every packet on its escape route. The
mix weighs them by the share of router-link flits on escape VCs at this load
(23.1%). A VC counts as busy in a cycle in which it is held or owes credits.
Seed 2 gives the same six links at 0.702 to 0.763 flit per cycle. The model's
busiest links of the even split ((2,4) north and (2,5) south at 0.664) are not
among them. Five of the measured links are among the model's busiest escape
links around the center region. The mix comes 4% to 11% below the measured
load on all six, because a packet that falls back mid-route rides the rest of
a longer escape route. The cuts between rows 3 and 4 and between columns 3 and
4 carry 0.40 to 0.73 flit per cycle on their links, 0.59 on average.

The network still saturates before any link is full. At the knee the
busiest links carry 0.73 to 0.78 flit per cycle, while their one adaptive VC
per class is busy 67% to 82% of the cycles and their one escape VC per class
48% to 63%. A head that finds the adaptive VCs of its mask busy waits out
the patience and then joins the escape route. The monitor therefore points to
these VCs, one of each kind per class, rather than to the links, as the
constraint at 0.22, which it shows but does not prove. A longer patience
trades escape use for waiting and moves the load at which the backlog
starts to grow by less than 0.01 (Escape patience).

With split routes the six busiest links at 0.22 on seed 1 carry 0.703 to
0.759 flit per cycle, with their adaptive VCs busy 67% to 78% and their
escape VCs 45% to 59%, and on seed 2 0.695 to 0.760. The lighter escape
routes therefore unload the busiest links by about 0.02 to 0.03 flit per
cycle. At 0.23 on seed 2, where the split routes still saturate, the request
escape VC of the six busiest links is busy 84% to 96% of the cycles and the
response escape VC only 58% to 73%. The model gives each class 1.70 to 1.87
per flit/node/cycle on these links with every packet on escape, so it does
not predict this difference, and the request escape VC is the first to fill.
The busiest
escape link of each class stays at 1.882 per flit/node/cycle, the same as
with shared routes, because the split refinement may not raise it.

The reuse share above was derived from an earlier form of the monitor's
hold, which was closed only when all four credits were back and so covered
only the packets after which the VC drained (68% of the adaptive
router-link heads at 0.22). The allocation loss and hold of the current rule
are given in Link monitor results.

Link monitor results
~~~~~~~~~~~~~~~~~~~~

At the knee of the default configuration the monitor gives the figures
below for the router with adaptive VC reuse. They come from one open-loop
load of 0.22 with ``+instrument``, seed 1 and patience 8 (``make measure``,
``mesh_default`` test ``openloop_adaptive_022``), over its 20,000-cycle
window. The load was stable, with the same traffic figures as in Open-loop
results.

.. list-table:: Allocation loss and adaptive VC hold at 0.22, seed 1, patience 8
   :header-rows: 1

   * - Figure
     - Value
   * - Router-link cycles idle
     - 61.7%
   * - Router-link cycles idle with a usable front flit
     - 3.89%
   * - The same, with that input port sending nothing
     - 0.50%
   * - Loss on the six busiest links and on the cut links
     - 4.0% to 6.2%, and 0.9% to 6.7%
   * - Adaptive VC holds on router links
     - 213,974, every one of a five-flit packet
   * - Hold, mean (after the tail's grant), cycles
     - 11.3 (1.5)
   * - Hold, median and 99th percentile, cycles
     - 9, 37
   * - Holds that ended before every credit was back
     - 100%
   * - Heads on the link right after a tail of another input VC
     - 1,546 on escape VCs, 14,724 on adaptive VCs

Every hold ends on the head's report before the last credit returns, which
agrees with the router specification, where a report is never later than
the credit of its packet's tail. The shortest hold of a five-flit packet is
6 cycles (``figure_hold_five``). Of the mean of 11.3 cycles, all but 1.5
pass before the tail is granted, while the flits of the packet wait for the
switch or for credits. An earlier form of the monitor, which closed the hold
only when all four credits were back, gave 12.3 cycles at 0.18 before reuse
and 4.0 cycles of it after the tail.

The allocation loss of 3.89% is counted with two corrections of the
estimate. A report counts from the cycle after it is on the link, as a
credit does, and an output VC counts as free one cycle before its tail is on
the link. The second correction comes from the heads in the last row, which
took an output VC in the cycle after another input's tail was granted.

The figures below were taken on the router before adaptive VC reuse, before
the masks were balanced and the tie rule changed, with shortest-path masks and
the lowest port on a tie. They come from the open-loop test with
``+instrument`` on the default configuration, seed 1 and 20,000-cycle windows:
adaptive tables at 0.10, at the knee (0.18) and past it (0.25), and
escape-only tables at their knee (0.15) and at 0.25. Loads are in flits per
cycle on one link direction.

.. list-table:: Escape use, allocation loss and adaptive VC hold
   :header-rows: 1

   * - Figure
     - Adaptive 0.10
     - Adaptive 0.18
     - Adaptive 0.25
     - Escape-only 0.15
   * - Heads on escape VCs, router links
     - 24.7%
     - 42.2%
     - 55.4%
     - 100%
   * - Adaptive packets that fell back
     - 35.0%
     - 56.0%
     - 69.9%
     - all, at the source router
   * - Fall-backs at the first, second and third router
     - 21%, 19%, 17%
     - 27%, 21%, 18%
     - 34%, 21%, 16%
     -
   * - Router-link cycles idle with a usable front flit
     - 0.38%
     - 2.60%
     - 3.74%
     - 0.79%
   * - The same, with that input port sending nothing
     - 0.10%
     - 0.51%
     - 1.17%
     - 0.02%
   * - Adaptive VC hold, mean (after the tail), cycles
     - 8.4 (2.4)
     - 12.3 (4.0)
     - 33.8 (15.3)
     -
   * - Adaptive VC hold, median and 99th percentile, cycles
     - 7, 17
     - 10, 43
     - 14, 255
     -

Most fall-backs happen at the routers on the corners and sides of the center
region, (2,2) to (5,2) and (2,5) to (5,5), each with about 4% of them.

.. list-table:: Cut loads at the knee
   :header-rows: 1

   * - Link
     - Adaptive 0.18, total
     - Of it on escape VCs
     - Request escape VC held
     - Loss
     - Escape-only 0.15, total
   * - Rows 3/4, x=1 north
     - 0.547
     - 0.261
     - 32%
     - 1.4%
     - 0.432
   * - Rows 3/4, x=1 south
     - 0.299
     - 0.119
     - 19%
     - 0.9%
     - 0.248
   * - Rows 3/4, x=2 north
     - 0.516
     - 0.204
     - 26%
     - 4.3%
     - 0.332
   * - Rows 3/4, x=2 south
     - 0.597
     - 0.284
     - 83%
     - 4.0%
     - 0.414
   * - Rows 3/4, x=5 north
     - 0.692
     - 0.389
     - 57%
     - 3.9%
     - 0.559
   * - Rows 3/4, x=5 south
     - 0.698
     - 0.420
     - 67%
     - 4.4%
     - 0.553
   * - Rows 3/4, x=6 north
     - 0.572
     - 0.282
     - 39%
     - 2.2%
     - 0.541
   * - Rows 3/4, x=6 south
     - 0.580
     - 0.299
     - 37%
     - 2.6%
     - 0.588
   * - Rows 3/4, x=7 north
     - 0.424
     - 0.177
     - 20%
     - 0.9%
     - 0.498
   * - Rows 3/4, x=7 south
     - 0.500
     - 0.218
     - 27%
     - 1.7%
     - 0.530
   * - Columns 3/4, y=0 east
     - 0.144
     - 0.043
     - 4%
     - 0.3%
     - 0.433
   * - Columns 3/4, y=0 west
     - 0.388
     - 0.198
     - 24%
     - 1.0%
     - 0.496
   * - Columns 3/4, y=1 east
     - 0.515
     - 0.298
     - 38%
     - 2.3%
     - 0.515
   * - Columns 3/4, y=1 west
     - 0.492
     - 0.280
     - 34%
     - 2.3%
     - 0.546
   * - Columns 3/4, y=2 east
     - 0.729
     - 0.427
     - 85%
     - 5.7%
     - 0.560
   * - Columns 3/4, y=2 west
     - 0.613
     - 0.349
     - 50%
     - 4.1%
     - 0.527
   * - Columns 3/4, y=5 east
     - 0.566
     - 0.300
     - 67%
     - 2.6%
     - 0.456
   * - Columns 3/4, y=5 west
     - 0.523
     - 0.262
     - 33%
     - 3.8%
     - 0.390
   * - Columns 3/4, y=6 east
     - 0.412
     - 0.124
     - 16%
     - 1.2%
     - 0.226
   * - Columns 3/4, y=6 west
     - 0.374
     - 0.179
     - 20%
     - 1.7%
     - 0.283
   * - Columns 3/4, y=7 east
     - 0.401
     - 0.119
     - 13%
     - 1.0%
     - 0.205
   * - Columns 3/4, y=7 west
     - 0.287
     - 0.098
     - 10%
     - 0.6%
     - 0.121

The busiest links at the adaptive knee lie on the ring around the center
region rather than on the average of the cut: (4,2) east 0.801, (3,2) east
0.729, (5,3) south 0.726, (2,3) south 0.711, (5,4) south 0.698 and (5,2)
north 0.697, with allocation loss of 3.6% to 11.2% of their cycles ((5,2)
north the highest). The ten links of the cut between rows 3 and 4 carry 0.30
to 0.70 and 0.54 on average, close to the 0.51 that an even split gives at
0.18 when the cut bound of about 0.35 fills every link. On the hot links the
request escape VC is held 56% to 88% of the cycles while it carries 0.19 to
0.24 flit per cycle, so an escape packet holds its VC three to five cycles
per flit it sends. With escape-only tables the busiest link at the
knee carries 0.588 ((6,4) south), 59% of a link, where the model's escape
load predicts 0.15 x 3.76 = 0.56 for the busiest link.

Past saturation the load does not spread. At adaptive 0.25 the escape VCs of
several links into the congested area are held in every cycle while they
carry almost nothing (rows 3/4 x=2 south 0.007 flit per cycle on the request
escape VC, columns 3/4 y=5 east 0.013), and the accepted throughput falls to
0.170. The escape-only run at 0.25 shows the same on the same links.

What the monitor shows, rather than a proof of which constraint binds:

- near the knee more than half of the adaptive packets end on escape, most
  of them at the first three routers, so the escape tables carry much of the
  load well before saturation;
- the links that saturate first are those around the center region, and the
  escape VCs on them are held far longer than their flits need;
- allocation loss is 2.6% of all router-link cycles at the knee and up to
  11% on the hot links, of which a fifth happens with the waiting input
  port sending nothing in that cycle;
- an adaptive VC on a router link is held 12.3 cycles per five-flit packet at
  the knee, a third of it waiting for credits after the tail.

Express bound on seed 9
~~~~~~~~~~~~~~~~~~~~~~~

The express measurement on seed 9 (``make measure``, ``mesh_default`` test
``express_bound``) delivers 710,824 express packets in 200,000 cycles, and
the link monitor counts the same packets and the same worst margin as the
scoreboard. The one packet
that misses 3h+16 is packet 369350, a request from tile (6,4) to the access
point north of router (3,2), 5 hops on its escape route. It took 32 cycles
against the bound of 31. The monitor prints its path:

.. list-table:: Path of the express packet that misses the bound on seed 9
   :header-rows: 1

   * - Router
     - Input port
     - On the input link
     - On the output link
     - Output port
     - Cycles waited
   * - (6,4)
     - local
     - 102032
     - 102035
     - south
     - 0
   * - (6,3)
     - north
     - 102035
     - 102038
     - south
     - 0
   * - (6,2)
     - north
     - 102038
     - 102051
     - west
     - 10
   * - (5,2)
     - east
     - 102051
     - 102055
     - west
     - 1
   * - (4,2)
     - east
     - 102055
     - 102060
     - west
     - 2
   * - (3,2)
     - east
     - 102060
     - 102063
     - north (access point)
     - 0

In the ten cycles the packet waited at (6,2), the west output carried only
three other express requests, on the link in cycles 102044, 102047 and
102049, and no best-effort flit:

.. list-table:: Express packets ahead of packet 369350 at router (6,2)
   :header-rows: 1

   * - Packet
     - Input port
     - Injected
     - At (6,2)
     - On the west link
   * - 369383
     - east
     - 102033
     - 102036
     - 102044
   * - 369269
     - north
     - 102013
     - 102034
     - 102047
   * - 369333
     - south
     - 102032
     - 102038
     - 102049

The output sent one express packet every two or three cycles and was idle
in between, which is the reuse time of the single request express VC on
that port. The arbiter ranks express heads by their wait at the router, so
packet 369383 went first although it was injected one cycle later. At (5,2)
the packet waited behind 369333 again, and at (4,2) behind 369424, which
arrived in the same cycle but was injected 20 cycles later. An order by age
since injection would have sent packet 369350 before 369383 and 369424.

Express priority
~~~~~~~~~~~~~~~~

A first version of the check counted every cycle in which a best-effort
flit took an output that a waiting express flit could have used, and found
11 such cycles in ``small_express_priority`` and about 640 in each 200,000
cycles of ``express_bound``. The first case of the small test was this one:

- Stimulus: ``+cfg=small +test=express +seed=9 +cycles=20000 +express=13``.
  Express response packet 268 is on the north input link of router (3,1) in
  cycle 1281, bound south. The response express VC of the south output has
  been free since its last tail in cycle 1263 and has all four credits.
- Seen: the south link carries the tail of best-effort packet 174 from the
  local port in cycle 1284, and the express head follows in cycle 1285.

Traced inside the router, packet 268 lost to another express flit of its
own input port, never to a best-effort flit. In cycle 1282 the north port
held two express heads, the request express head bound west (older) and
packet 268 bound south. The input arbiter sent the older one, so packet 268
could not reach the south output arbiter in that cycle, and the only south
requester was the best-effort tail. Every flagged cycle of the small test
followed this pattern, and so did 69 of the 72 flagged in the 8x8
``express_short`` run. The other three were an express VC of the same port
that lost its own output to another express flit, and an output VC granted
one cycle earlier to an express head of another input that switch allocation
had not yet sent. The router specification (Switch allocation) now states
the rule per arbiter, and the check counts only an express flit that was the
only express candidate of its input port and of its output VC. With that
rule it flags no cycle in ``small_express_priority`` or in the 8x8
``express_short`` run, and a copy of the router with express flits demoted to
the best-effort level fails it in 280 cycles.

Router experiments
------------------

The runs below find which constraint limits the saturation throughput. They
were made on the router before adaptive VC reuse. Each
changes one rule of the router on a modified copy of its RTL, which is a
deliberate experiment and never ships. The last four break the requirements
on purpose. Every figure is the ``mesh_default`` measurement
``saturation_adaptive`` or ``saturation_escape`` of ``make measure``
(backlogged sources, 5,000 cycles of warm-up and a 20,000-cycle window, seed
1), run on that copy. An escape-only figure is left out where the change only
touches adaptive packets, because escape-only tables have empty masks and
every head then takes escape at once, as on the shipped router.

.. list-table:: Saturation on modified copies of the router (flit/node/cycle)
   :header-rows: 1
   :widths: 30 40 10 10

   * - Experiment
     - What changed
     - Adaptive
     - Escape-only
   * - Router before reuse
     - nothing
     - 0.150
     - 0.118
   * - Patience on router links
     - Rule 2 of port selection removed, so a head waits for the patience
       even when no adaptive VC is grantable. Patience 0, 2, 4, 8 and 16.
     - 0.150, 0.152, 0.153, 0.156, 0.159
     -
   * - Escape not sticky
     - An escape head may take the adaptive VC of a qualifying port at the
       next router.
     - deadlock
     -
   * - Eight-flit VC buffers
     - Every VC buffer and credit count holds eight flits.
     - 0.155
     - 0.140
   * - Four-cycle credit loop
     - The input unit returns a credit in the cycle the flit leaves its
       buffer, without the register. Not timed.
     - 0.153
     - 0.125
   * - Two adaptive VCs per class
     - Eight VCs per port. A head may take either adaptive VC, and VC
       allocation is rewritten as one rotating arbiter per output VC over
       all input VCs.
     - 0.168
     -
   * - The same VC allocator with one adaptive VC
     - Control for the row above
     - 0.145
     -

With escape not sticky the run stopped about 4,000 cycles into the warm-up,
when no packet had been delivered for 4,000 cycles and 453 were outstanding.
Two adaptive VCs per class gain 0.023 over their own control, and no other
change gains more than 0.006.

The two redesigns that keep the requirements were measured the same way,
and neither ships.

.. list-table:: Redesign attempts (flit/node/cycle, adaptive tables)
   :header-rows: 1
   :widths: 40 45 15

   * - Attempt
     - Rule
     - Saturation
   * - Port selection by free slots
     - A head ranks the qualifying ports by the free slots behind them,
       summed over all six VCs of the output port, instead of by the credits
       of the adaptive VC alone, which on a router link are always four.
     - 0.149
   * - Fall back at once only when every adaptive VC is held
     - A head takes escape at once only when every considered adaptive VC is
       held by a packet. When one is free and waiting for its credits, the
       head waits for the patience (4, and 16).
     - 0.151, 0.160

Together with the link monitor results above, these runs show that no
buffer, credit or VC resource that the requirements fix is the binding
constraint on its own. The balanced tables and the tie rule that followed
are measured in Route balance and port selection and Saturation analysis
above.

Express ordering
~~~~~~~~~~~~~~~~

With express heads ranked by their lateness (Router, Express schedule), the
express measurement meets 3h+16 on four seeds. The runs used the plusargs of
the ``mesh_default`` lines ``express_bound``, ``express_bound_seed2``,
``express_bound_seed3`` and ``express_bound_seed4`` of ``make measure``, on
a build of the router in which a lateness from 128 to 255 still ranked on
the lowest level. No express head came near that lateness, because none took
longer than 3h+15. The four lines were run again, with the same build and
plusargs as ``make measure``, on the shipped router and gave the same worst
margins.

.. list-table:: Express measurement, 200,000 cycles
   :header-rows: 1

   * - Seed
     - Express packets
     - Worst margin to 3h+16, cycles
   * - 9
     - 710,821
     - 3
   * - 10
     - 710,825
     - 1
   * - 11
     - 710,822
     - 3
   * - 12
     - 710,822
     - 2
