Formal verification
===================

SymbiYosys proves the correctness properties of the network on small
harnesses with a narrow flit. Each harness defines its own flit type with the
fields of ``cld_flit_t`` and a payload of a few bits, and passes it to the
design as ``flit_t``. The destination endpoint stays at the low bits of the
payload, where the router reads it, so a narrow flit routes like a full one.

Running the proofs
------------------

You run every proof with ``make formal``, which calls ``dv/formal/run.sh``.
The script runs, from the repository root, every task of every ``.sby`` file
in ``dv/formal`` and in each ``dv/formal_*`` folder, at most one task per core
at a time. It then builds and runs the Verilator simulations that each folder
lists in its ``sim.txt``, one per line as the top module, a file list named
from the folder and any plusargs. A simulation passes when it exits with
status 0, prints ``PASS`` near its end and logs no ``%Error``.

Each task and simulation is reported on one line with its wall time, and the
script ends with a line such as ``5 passed, 0 failed in 420 s``. A task that
fails, errors, times out (``TASK_TIMEOUT``, 1200 s by default) or ends
undecided counts as failed, and so does a missing tool, an empty proof folder
or a simulation without ``PASS`` at its end.

One router
----------

The harness ``cld_router_formal`` places one ``cld_router`` at node 25 of the
default configuration, the node at (1, 3). It has every kind of port a router
can have: north, east and south lead to routers, local leads to the tile, and
west faces the weight-streaming region, so it is an access point. The straps
come from ``port_present`` and ``port_region`` of ``cld_pkg``.

The payload is 13 bits: a tracking bit, a three-bit sequence number and the
destination endpoint. The harness is the upstream sender of every input port
and the downstream receiver of every output port, on all six VCs, in both
classes and for every VC kind. It turns free inputs into legal link traffic,
which has the same effect as assumptions on those inputs.

.. list-table:: Assumptions of the router harness
   :header-rows: 1
   :widths: 25 75

   * - Subject
     - Assumption
   * - Credits
     - A flit is sent on an input VC only while the harness holds a credit for
       it. Each input VC starts with four credits.
   * - Packets
     - The flits of a packet on one input VC are sent head to tail without
       another packet between them. Packet length is free, except that the
       tracked packet has at most five flits.
   * - Downstream
     - A credit is returned only for a VC that holds a flit, as early as the
       cycle after the flit arrives, or never.
   * - Destinations
     - Every head is addressed to node 25, to its east neighbour (node 26) or
       to node 0, with a free port number, so the router meets a head for
       itself, one for the next router and one for a distant node. Body
       payloads are free.
   * - Tables
     - The own table and the four neighbour copies hold free constants, as
       the configuration block would have loaded them while the network was
       drained. Any entry value is allowed, unroutable ones included. The
       proof script replaces the table registers by free constants, and the
       configuration bus stays idle. The escape patience is free in every
       cycle.
   * - Routes
     - A head from a neighbour carries the route that the upstream lookahead
       reads from its copy of this router's table for the head's destination.
       Route fields other than the valid, adaptive and escape fields are zero,
       and the checks compare only those three.
   * - Reset
     - Reset is asserted in the first cycle and never again.

The tracked packet is chosen by the solver. A free input marks one head as
tracked, and every flit of that packet carries the tracking bit and its place
in the packet. The harness counts the tracked flits that enter and leave and
records the port and VC that the head leaves by. Once the packet has left, or
has been sunk as unroutable and the router has gone idle, a new packet can be
tracked.

Properties
~~~~~~~~~~

Each property is one vector of violation bits in the harness, asserted by an
immediate assertion in the proof and by a concurrent assertion in Verilator.

.. list-table:: Router properties
   :header-rows: 1
   :widths: 22 58 20

   * - Vector
     - Property
     - Task
   * - ``credit_spare``
     - No credit is returned upstream beyond the four the input VC holds.
     - ``credit``
   * - ``credit_high``
     - No credit count in ``cld_vc_alloc`` and no downstream buffer level
       passes four.
     - ``credit``
   * - ``overflow``
     - No flit is sent to a downstream VC that holds four flits.
     - ``credit``
   * - ``vc_range``
     - Every flit sent and every credit returned names one of the six VCs.
     - ``credit``
   * - ``grant_held``
     - No output VC is granted while it is held.
     - ``credit``
   * - ``interleave``
     - On every output VC a head arrives only with no packet open and a body
       flit only with one open.
     - ``packet``
   * - ``wrong_port``
     - A forwarded head had a usable entry. An escape or express head leaves
       by the escape port of the loaded entry for its class, an adaptive head
       by a port of the entry's adaptive mask, and a head for this node by
       its destination port.
     - ``packet``
   * - ``wrong_route``
     - A head leaving for a router carries the entry of the next router's
       table, as this router's copy holds it, and one leaving for the tile or
       the region carries no route.
     - ``packet``
   * - ``track_bad``
     - Tracked flits leave exactly once and in order, each only after it has
       entered, none of a sunk packet, all on the output port and VC of the
       head, with head and tail marks and destination unchanged. An escape or
       express tracked head keeps its VC, and an adaptive one stays in its
       class on the adaptive or escape VC. No other flit leaves on that VC
       between the tracked head and tail.
     - ``packet``
   * - ``track_twice``
     - No two tracked flits leave in the same cycle.
     - ``packet``
   * - ``slow_grant``
     - An escape or express head at the front of its VC, refused an output VC
       that is free and has a credit, is granted by the fifth such cycle
       (express) or the tenth (escape), the bound that the router
       specification gives under VC allocation.
     - ``packet``

The ``packet`` task asserts every vector above, the ``credit`` ones
included.

Proof tasks
~~~~~~~~~~~

.. list-table:: Router proof tasks
   :header-rows: 1
   :widths: 12 22 26 40

   * - Task
     - Engine
     - Mode
     - Result and wall time in ``make formal``
   * - ``credit``
     - ``smtbmc yices``
     - ``prove``, k-induction with k = 2
     - Full proof, 106 s
   * - ``packet``
     - ``abc bmc3``
     - ``bmc``, depth 6
     - Bounded proof, six steps from reset, 218 s

The times were measured by ``make formal`` on two cores (``taskset -c 0,1``),
with both tasks running side by side, and the whole of ``make formal``, the
harness simulation included, took 294 s.

The credit proof is inductive with these invariants. Both tasks assert them
beside the properties, so the bounded task also checks them from reset:

- The credits of an input VC held upstream, the flits in its input register
  and buffer, and a credit in its return register add up to four.
- The credit count of an output VC, the flits for it in the switch and output
  registers, and the downstream level add up to four.
- The buffer slots of every VC are one-hot, the write slot leads the read
  slot by the level, and the front select agrees with the level.
- Every VC state is a defined one, registered VC and port numbers name VCs
  and ports that exist, and each crossbar select is one-hot and points at a
  valid switch register.
- The registered credit ranking of port selection is a strict order, except
  in the first cycle after reset, when every input VC is still empty.

The depth of the bounded task is what fits the time of ``make formal``. In
these runs each added step cost about five times the one before it, so seven
steps would take well over ten minutes. Six steps let a head sent in the
first step after reset reach the output link in the fourth, and a two-flit
packet cross whole. They do not reach a full VC buffer, nor a five-flit packet crossing it
with its credits back, which need about 14 steps, so the delivery, routing
and progress properties are not proved to the depth the requirements ask
for. The planted faults below show the cost: a lost body flit is not found
within six steps.

A full proof of the interleaving and routing properties was tried with more
invariants: the flits of every input VC, oldest first, form packets that
agree with the VC state and with the packet left open upstream, a stored
head carries the route its entry gives, every active input VC holds a busy
output VC of a kind it may take (a permitted one while its head is unsent),
each busy output VC has exactly one holder, the head and tail marks of the
flits in flight agree with the downstream packet state, and a head in a
switch register has a permitted output and the next router's route. With
these, k-induction at k = 1 with bitwuzla and at k = 2 with yices ran for
more than ten minutes without an answer and was stopped, so no such task is
part of ``make formal``. The invariants stay in the harness and are checked by
concurrent assertions in its simulation.

Simulation of the same properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` also builds the harness in Verilator with the testbench
``cld_router_formal_tb``. It loads random entries for the three destinations
into the own table and the neighbours' tables over the configuration bus,
then runs 20,000 cycles of random traffic on every port and VC. In the last
200 cycles of every 1,000 it closes the open packets and returns every
credit, so the router drains and a sunk tracked packet can be let go. All
property vectors and invariants, the unproved packet invariants above
included, are checked by concurrent assertions, and so are the router's own
assertions. The run fails if fewer than 5,000 flits or 50 tracked flits
leave the router.

The bound checker ``cld_router_checker`` carries the port-level properties
(``credit_spare``, ``credit_high``, ``overflow``, ``interleave``,
``grant_held``, ``wrong_port``, ``wrong_route`` and ``slow_grant``) as
concurrent assertions over any flit type. It is bound into every
``cld_router`` of the router testbench and of the harness simulation. In the
router testbench, exactly-once delivery and flit order are checked by the
testbench's own scoreboard, which compares every payload.

Planted faults
~~~~~~~~~~~~~~

Each task was run once against deliberate test bugs, each applied to a copy
of the sources by ``dv/formal/faults/run.sh``, which you run by hand. The
patches in ``dv/formal/faults`` are these planted faults. They are never
applied to the design, and the script is not part of ``make formal``. A
fault counts as caught when the task ends in FAIL, or in an undecided
induction with a counterexample to the induction step.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 22 34 12 32

   * - Patch
     - Fault
     - Task
     - Result
   * - ``credit_not_decremented``
     - ``cld_vc_alloc`` keeps the credit count when a flit is sent.
     - ``credit``
     - Proof fails: the induction step breaks the output credit invariant.
       The base case, two steps deep, is too short to show it.
   * - ``credit_not_decremented``
     - Same fault
     - ``packet``
     - Counterexample at step 3, output credit invariant
   * - ``wrong_escape_port``
     - ``cld_route`` gives a head from the tile or the region the escape port
       of the other class.
     - ``packet``
     - Counterexample at step 4, ``wrong_port``
   * - ``lost_flit``
     - ``cld_sw_alloc_xbar`` pops a flit that won its input but lost the
       output port.
     - ``packet``
     - Not caught. The task passed. A lost body flit shows only when a later
       flit of its packet reaches the output, which takes more than six steps.

The missed ``lost_flit`` fault shows the limit of the bounded task, and it is
listed as a known issue. The ``lost_flit`` and ``wrong_escape_port`` runs
were made before the credit invariants were added to the ``packet`` task,
and the ``credit_not_decremented`` run against ``packet`` after.

Reading the design
~~~~~~~~~~~~~~~~~~

Yosys ``read_slang`` defines ``SYNTHESIS`` unless told otherwise, so the
router's own concurrent assertions are left out of the proof. The harness
reads router state through hierarchical references (the tables, credit and
busy flags, buffers and pipeline registers), which ``read_slang`` and
Verilator both accept. A renamed internal signal therefore stops the proof
with an elaboration error rather than weakening it.

Not covered
~~~~~~~~~~~

- Delivery exactly once, interleaving, routing and the arbitration bound are
  proved for six steps from reset only (see above). Within six steps a head
  can wait at most a few cycles, so ``slow_grant`` never comes near its bound
  in the proof, and the bound is checked only in simulation.
- The arbitration bound covers escape and express heads. An adaptive head
  may change its requested port every cycle and has no bound.
- The tables are constant during traffic. Writes over the configuration
  bus, and a rewrite between drained periods, are exercised only by the
  harness simulation and the router testbench.
- Heads are addressed to three nodes. Other table entries are free but never
  read.
- One router position is proved. No shipped configuration has a router with
  two access points, so that position is not modelled.
- The bound checker does not carry the tracked-packet check. The router
  testbench's scoreboard checks exactly-once delivery and order instead.
