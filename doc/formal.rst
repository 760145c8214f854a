Formal verification
===================

The proofs run SymbiYosys on one ``cld_router`` with a narrow flit. The
harness ``cld_router_formal`` defines its own flit type with the fields of
``cld_flit_t`` and a 20-bit payload, and passes it to the router as ``flit_t``.
The destination endpoint stays at the low bits of the payload, where the
router reads it, so the narrow flit routes like a full one. The upper payload
bits tag every flit with the input port and VC it entered by, its place in the
packet and the escape port its route names. The router carries the payload
unchanged, so the tag seen at an output tells the harness where the flit came
from and where it should have gone.

You run the proofs with ``make formal``, which calls ``dv/formal/run.sh``. The
script runs every task of every ``.sby`` file in ``dv/formal``, then builds the
same harness in Verilator and runs it with random stimulus. Each task is
reported as passed or failed, and the script ends with a line such as
``3 passed, 0 failed``. A task that fails, errors, times out or ends
undecided counts as failed, and so does a missing tool.

Router under proof
------------------

The router is placed at node 25 of the default configuration, the node at
(1, 3). It has all five ports, and its west port faces the weight-streaming
region, so one port is an access point. The straps come from
``port_present`` and ``port_region`` of ``cld_pkg``.

The harness is the upstream sender of every input port and the downstream
receiver of every output port. It turns free inputs into legal link traffic,
which has the same effect as assumptions on those inputs:

- A flit is sent on an input VC only while the harness holds a credit for it.
  The harness keeps one credit counter per input VC, starting at four,
  decremented by each flit and incremented by each credit the router returns.
- The flits of a packet on one input VC are sent head to tail without another
  packet between them. A flit is a head exactly when no packet is open on its
  VC.
- A flit arrives only on a port that is present and a VC that exists.
- The downstream receiver keeps one level counter per output VC and returns a
  credit only for a VC that holds a flit. Credits may come back as soon as the
  cycle after the flit arrives, or never.
- The configuration bus is idle, so the routing tables keep their reset value
  of zero. The patience value is free.
- Reset is asserted in the first cycle and never again.

With an empty table, a head entering by the local or access-point port is
routed only when it is addressed to this node, and others are sunk as
unroutable. Heads entering from a neighbour carry a free route, as the
upstream lookahead would supply.

Properties
----------

Each property is one vector of violation bits in the harness. The proof
asserts each vector with an immediate assertion, and Verilator checks the same
vector with a concurrent assertion.

.. list-table:: Router properties
   :header-rows: 1
   :widths: 20 80

   * - Vector
     - Property
   * - ``overflow``
     - No flit is sent on an output VC whose downstream buffer holds four
       flits, so no credit is used that the router did not have.
   * - ``level_high``
     - No downstream buffer level exceeds four.
   * - ``credit_spare``
     - No upstream credit count exceeds four, so the router never returns a
       credit it does not owe.
   * - ``vc_range``
     - Every flit sent and every credit returned names one of the six VCs.
   * - ``interleave``
     - On every output VC, a head arrives only with no packet open, and every
       body flit belongs to the packet whose head opened it (same input port
       and VC).
   * - ``misorder``
     - The body flits of a packet leave in the order they entered, none lost
       or repeated.
   * - ``wrong_port``
     - An escape or express head leaves by the escape port of its route.
   * - ``wrong_vc``
     - An escape or express head keeps its VC, and an adaptive head stays in
       its class on the adaptive or escape VC.

Results
-------

.. list-table:: Proof tasks
   :header-rows: 1
   :widths: 15 15 35 35

   * - Task
     - Mode
     - Stimulus
     - Result
   * - ``bmc``
     - ``bmc``, depth 10, ``abc bmc3``
     - Local and east ports send, on the escape and express request VCs
     - All properties hold for 10 steps from reset
   * - ``bmc_adaptive``
     - ``bmc``, depth 9, ``abc bmc3``
     - Local and east ports send, on the escape and adaptive request VCs
     - All properties hold for 9 steps from reset

Depth 10 is the smallest at which a credit fault can show. A flit sent in the
cycle after reset appears on the output link three cycles later, so the fifth
flit for one output VC, one more than the downstream buffer holds, can appear
only in the last step. A copy of the router whose active VCs request the
switch without a credit fails the proof in that step, and a copy that grants
busy output VCs fails it with interleaved packets.

The second task covers an adaptive head that falls back to the escape VC and
meets an escape packet there. Its tenth step did not finish within three
minutes, so it stops at depth 9. That is too short for a credit fault, which
the first task covers, but long enough for interleaving, since the copy that
grants busy output VCs fails the first task in step 6.

On the current router the first task takes about six minutes and the
second about two on an idle machine. ``make formal`` gives each task twenty
minutes, and a task that runs past that counts as a failure.

The random run in Verilator uses every port as a sender and every VC, with
routes aimed mostly at ports that exist, for 20,000 cycles after reset. All
eight concurrent assertions hold, and the router's own assertions are
checked in the same run.

Reading the design
------------------

Yosys ``read_slang`` defines ``SYNTHESIS`` unless told otherwise, so the
router's own concurrent assertions, which sit inside ``ifndef SYNTHESIS``, are
left out of the proof. They use implications and ``$onehot0``, which
``read_slang`` does not accept. The harness puts its immediate assertions
under ``ifdef FORMAL``, which the proof script defines.

The routing tables and neighbour copies are folded to constants before the
proof. The script gives their registers a zero initial value and lets
``opt_dff -sat`` remove them. This changes nothing the proof can see, because
reset is asserted in the first cycle and the idle bus never writes them.

Not covered
-----------

- The bounded proofs cover ten and nine cycles from reset. No property has a
  full proof (``mode prove``) yet.
- The proof lets only two ports send, and each task only two of the six VCs,
  to keep the run short. The response class and the other three input ports
  are exercised only by the random run.
- The configuration bus is idle in the proof and in the random run, so table
  writes, routes from a loaded own table and the drain handshake are not
  covered here.
- Adaptive heads are not checked against the adaptive ports of their route.
- Flit conservation for a tracked packet is not proved. The ``misorder``
  check finds a lost or repeated body flit but not a lost packet.
- The 3x3 mesh with a 1x1 region has no proof yet.

Mesh proof
----------

The mesh harness ``cld_mesh_formal`` places ``cld_mesh`` at a 3x3
configuration with a 1x1 region at (1, 1). The eight routers form a ring
around the region, and the inner port of each of the four routers beside it
is an access point. The configuration is defined in the harness, so
``cld_pkg`` is unchanged. The flit has the fields of ``cld_flit_t`` and a
17-bit payload: the destination endpoint at the low bits, where the routers
read it, then the flit's place in its packet, the index of its source
endpoint and a tracking mark.

The routing tables are the all-to-all tables that the reference model builds
for this configuration, escape-only and adaptive. The escape ports are the
same in both, and the adaptive tables add the adaptive masks.
``cld_mesh_tables.c`` links the model's topology and table builder, checks
the tables as the model does, and writes them to
``cld_mesh_formal_tables_pkg.sv``, a generated file committed with its
generator. You regenerate it with::

   gcc -Idv/model dv/formal_mesh/cld_mesh_tables.c dv/model/cld_route.c \
     dv/model/cld_topo.c -o cld_mesh_tables
   ./cld_mesh_tables dv/formal_mesh/cld_mesh_formal_tables_pkg.sv

Which table set is loaded is a free input sampled during reset, so one proof
covers both. Loading the tables over the configuration bus takes 81 cycles
before any traffic, far more than the proof depth. The proof script
``tables.ys`` therefore removes the table and neighbour-copy registers of
every router and drives them from images that the harness builds from the
package, and an assertion checks in every step that each router's table
equals the package. The Verilator run loads the same tables over the
configuration bus, one entry per cycle, before it sends any traffic.

Assumptions
~~~~~~~~~~~

The harness drives the local port of every router and every access point,
twelve sources in all, and receives at the same twelve sinks. It shapes the
free inputs into legal traffic:

- A source sends on a VC only while it holds a credit, starting from four.
- A packet has one to five flits and is sent head to tail on one VC. Packets
  on different VCs of a source interleave freely.
- A head may name any of the other eleven endpoints and any of the six VCs.
- A sink returns credits for buffered flits by free choice, one per cycle. In
  a cycle in which ``ready_i`` is set, every sink returns a credit for a
  buffered flit.
- The solver may mark one packet, at the cycle and source it chooses. Its
  flits carry the mark.
- The patience value is four, its reset value. Reset is asserted in the
  first cycle only.
- Registers without a reset (buffer contents, link payload registers) start
  at zero. This removes about 49,000 free initial bits, and it means the
  proof cannot find a read of a data register before its first write.

Properties
~~~~~~~~~~

The checks watch every router output, including the links between routers,
through hierarchical references into ``cld_mesh``.

.. list-table:: Mesh properties
   :header-rows: 1
   :widths: 20 80

   * - Vector
     - Property
   * - ``overflow``
     - No flit is sent on an output VC whose receiver holds four flits, and no
       receiver level exceeds four, so no credit count exceeds the buffer
       depth or goes below zero.
   * - ``spare_credit``, ``src_spare``
     - No router returns a credit for an empty VC, and no source ends up with
       more than four credits.
   * - ``interleave``
     - On every VC of every link, a head arrives only when no packet is open,
       and each body flit comes from the source of the open packet.
   * - ``misorder``
     - The flits of a packet cross every link in order, none lost or
       repeated.
   * - ``wrong_port``
     - An escape or express head leaves every router by the escape port of
       the loaded entry for its class (the destination port at the last
       router), and an adaptive head by a port of the adaptive mask.
   * - ``wrong_vc``
     - The marked head keeps its class, keeps the express VC if it started
       there, and stays on the escape VC once it has taken it.
   * - ``misdelivered``
     - Every flit leaves at the endpoint its head names.
   * - ``mark_lost``, ``mark_extra``
     - The marked packet's flits leave exactly once and in order, at its
       destination, and none leaves before it was sent.
   * - ``created``
     - The mesh never delivers more flits than were sent into it.
   * - ``undelivered``
     - With injection stopped after two packets or two cycles, and every sink
       ready since, no flit is left in the mesh 26 cycles later, no packet is
       open and a marked packet has left whole.

Results
~~~~~~~

.. list-table:: Mesh proof
   :header-rows: 1
   :widths: 20 30 50

   * - Proof
     - Mode
     - Result
   * - ``cld_mesh.sby``
     - ``bmc``, depth 6, ``abc bmc3``
     - All properties hold for 6 steps from reset, with either table set

The run took 5.5 minutes of processor time, of which the Yosys front end,
which elaborates and folds the eight routers, took about 5 minutes and the
solver 25 seconds. It was measured by running ``sby`` on the file as the
formal runner does, on a shared machine with a load of about 24 on 8 cores,
where it took 12.5 minutes of wall time. The Verilator build of the mesh
harness took 22 minutes of wall time there with one build job and 8.3
minutes with two, almost all in the C++ compiler, and the 20,000-cycle run
took 56 seconds.

Steps are counted from 0, the reset step, so depth 6 checks steps 0 to 5,
and that reaches the first hop only. A head sent in step 1 is on the first
router's output link in step 4, so the link checks see the first two flits
of each packet leave the router they entered by, and the escape ports of the
first hop. In a trial with two packets and ready sinks, step 6 did not finish
within three minutes.
A packet crossing the mesh around the region (four hops, 3h+4 = 16 cycles for
a head at zero load, and about 28 cycles with a second five-flit packet on
its path) needs a depth near 30, which this bounded proof does not reach.
The delivery bound (``undelivered``) is therefore checked only in the
Verilator run. A single router on any route is covered by the router proof,
which takes free routes, and the end-to-end routes by the Verilator run.

The Verilator run ``cld_mesh_formal_tb`` (listed in ``sim.txt``) has two
harnesses. One sends free traffic for 20,000 cycles, with escape-only tables
for the first half and adaptive tables for the second, with no limit on
packets. The other runs episodes of 121 cycles, each a table load, two
packets started in the first two cycles and the delivery check at cycle 28,
alternating the tables, with every sink ready in about three episodes of
four. The same vectors are checked by the concurrent assertions of
``cld_mesh_formal_sva``, bound into the harness, and the routers' own
assertions run too.

Not covered
~~~~~~~~~~~

- Routes beyond the first hop, the delivery bound and a crossing under
  contention are not proved, as described above.
- A credit counting fault or a lost body flit cannot show within six steps,
  and the two deliberate test bugs of that kind were not caught (see the
  table of deliberate test bugs below).
- ``wrong_vc`` is checked for the marked packet only, because the harness
  does not see which input VC a flit left by. The router proof checks every
  flit.
- Table writes during traffic and the drain handshake are not covered.
- A reduced ``cld_ni_axi_init`` is not placed in the mesh harness. The mesh
  alone stops at depth 6, and the reorder buffer alone at depth 9, so the
  two together would prove nothing about end-to-end ordering.

Interface ordering proofs
-------------------------

The reorder buffer harness ``cld_rob_formal`` places ``cld_ni_rob`` with eight
read slots and eight write entries, the smallest the free-slot picker
accepts. Two of the sixteen AXI IDs are used. The harness passes a narrow R
entry type with 8-bit data, and the RAM wrapper is replaced by a stand-in
(``dv/formal_iface/cld_ram_1p.sv``) that keeps the low eight bits of each
word. Like the RAM macro, the stand-in shows read data only in the cycle after
a read, and returns a value that is never a harness tag at other times. Each
network data word carries a tag naming the ID and the per-ID sequence number
of its chunk, so the tag seen at the R output tells the harness which chunk
the data came from.

Assumptions
~~~~~~~~~~~

- The read splitter reserves chunks of one or two 16-byte beats in one
  32-byte word, bursts of any number of chunks, and the chunks of a burst
  back to back for one ID. A chunk may be answered locally with any
  response.
- The write collector reserves bursts of one or two chunks, each answered by
  the network or locally.
- The network answers any slot or entry that waits for it, in any order,
  with any response. A read response is a head and one data flit, on any of
  the three response VCs. Packets of different VCs interleave, and the data
  flit may come any number of cycles after its head.
- The tile takes R and B by free choice.
- Flush and burst cut are held low. Reset is asserted in the first cycle
  only, and registers without a reset start at zero.

Properties
~~~~~~~~~~

.. list-table:: Reorder buffer properties
   :header-rows: 1
   :widths: 25 75

   * - Vector
     - Property
   * - ``slot_reused``, ``entry_reused``, ``entry_wrong``
     - A reservation is granted only a slot or entry that holds no chunk, and
       every chunk of a write burst joins the entry of its first chunk. A
       request therefore never leaves without its response space.
   * - ``r_unknown``, ``r_early``
     - Every R entry is the next chunk of its ID in reservation order, and a
       network chunk's data leaves only after it has arrived. No chunk leaves
       twice and none is invented.
   * - ``r_wrong``, ``r_interleave``
     - The entry carries its chunk's data, response, pairing and last marks,
       and a burst is not interleaved with another on R.
   * - ``b_unknown``, ``b_early``, ``b_wrong``
     - Every B response is the next burst of its ID, leaves only after every
       chunk has answered, and carries the most severe response.

Results
~~~~~~~

.. list-table:: Interface proofs
   :header-rows: 1
   :widths: 20 30 50

   * - Proof
     - Mode
     - Result
   * - ``cld_rob.sby``
     - ``bmc``, depth 9, ``abc bmc3``
     - All properties hold for 9 steps from reset

The run took 19 seconds of processor time and 54 seconds of wall time on the
same loaded machine, measured the same way.

Steps are counted from 0, the reset step, so depth 9 checks steps 0 to 8.
The first R entry of a chunk answered by the network can appear in step 7
(reservation in step 1, head and data flits in steps 2 and 3). A chunk
answered locally can reach R in step 5, so depth 9 covers two chunks of one
ID leaving in order, one of them local, and a write burst answered by the
network. Step 9 did not finish within three minutes.

The Verilator run ``cld_rob_formal_tb`` drives the same harness with random
choices for 50,000 cycles and checks the vectors with the concurrent
assertions of ``cld_rob_formal_sva``, together with the reorder buffer's own
assertions.

Not covered
~~~~~~~~~~~

- The stream receiver (``cld_ni_stream_rx``) has no proof. Its flow and slot
  counts come from ``cld_pkg`` (8 flows, 64 slots with per-byte keep bits),
  so it cannot be reduced without changing the package, and its state is
  several times that of the reduced reorder buffer, which already stops at
  depth 9. Per-flow order is covered by the stream testbenches only.
- Two network-answered chunks of one ID returned in reverse order reach R
  only after step 9, so that case is covered by the Verilator run and the
  reorder buffer testbench, not by the proof.
- Tile reset (flush and burst cut) is not covered.
- There is no bounded liveness check, so a response held back forever is
  found only by the Verilator run.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

Each proof was run once against a copy of the RTL with a deliberate test bug,
to show that it can fail. The patches are in the ``faults`` folder of each
proof folder, and ``dv/formal_mesh/run_faults.sh <folder>`` applies each to a
copy under the build folder and runs the proof, which must fail. These runs
are not part of ``make formal``.

When a proof of these harnesses fails, the solver reports the failed
assertion and its step, but ``yosys-witness`` then fails to convert the
trace, and SymbiYosys ends with ERROR rather than FAIL. Either status fails
``make formal``, and the script counts a reported failed assertion as
caught. It names the assertion by its source line.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 25 40 35

   * - Patch
     - Bug
     - Result
   * - ``credit_kept.patch``
     - The VC allocator does not decrement a credit when a flit leaves.
     - Not caught. A fifth flit sent on one output VC while the receiver
       still holds four, which the bug lets through, reaches a link in
       about step 8, past the depth. Credit counts are proved on one router by the router proof.
   * - ``body_lost.patch``
     - The crossbar output drops body flits between head and tail.
     - Not caught. The first dropped flit would leave the first router in
       step 5, and the flit after it, which shows the gap, in step 6, one
       step past the depth.
   * - ``escape_turned.patch``
     - A request head from a local or access-point port takes the escape
       port opposite to its table entry.
     - Caught in step 5 by ``wrong_port``
   * - ``slot_dropped.patch``
     - A read reservation does not mark its slot busy.
     - Caught in step 3 by ``slot_reused``
   * - ``list_swapped.patch``
     - A reservation becomes the head of its ID's list even when the list is
       not empty, which swaps the order of responses.
     - Caught in step 5 by ``b_early``, through the write list
