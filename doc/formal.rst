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
