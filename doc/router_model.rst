Adaptive VC reuse model
=======================

An adaptive output VC on a router-to-router link can be granted again before
all its credits are back. It is grantable when it is free and either every
credit has returned or every head sent on it has been allocated its next
output at the downstream router. The downstream router reports each such
allocation beside the credit. This rule is checked with the Murphi model
``dv/murphi/cld_reuse.m`` under Rumur, outside CI, together with variants
that show what the rule depends on.

The model
---------

Four routers form a ring around a hole. Link r runs from router r to router
r + 1 and carries one adaptive VC and one escape VC, each with a two-flit
buffer at the downstream router. The escape ring is cut at link 3, so an
escape packet whose route would cross it leaves the ring the other way, and
that path always drains. Each router also has a local input port.

.. list-table:: Model sizes
   :header-rows: 1

   * - Parameter
     - Value
   * - routers
     - 4, in a ring
   * - VCs per link
     - one adaptive, one escape (none on link 3)
   * - buffer depth
     - 2 flits
   * - packets
     - one per sending router, from its local port to the router before it
       (three hops)
   * - packet length
     - 1 to 3 flits (depth + 1) for the shipped rule

A head at the front of its buffer is allocated in one step. It can take the
next link's adaptive VC if the reuse rule grants it, eject at its
destination, or take the escape VC of its escape port while no adaptive VC
qualifies with a credit. A head behind another packet's tail cannot be
allocated at all. Escape input VCs take only escape. As in the router, an
adaptive VC on a ring link is granted only while it has a credit, so an
allocated head always moves on (the constant ``CREDIT_AT_GRANT``). With the
constant cleared, a grant may take a VC that has no credit at that moment, and
the flits then wait for credits, which is how the rule would behave if
allocation used a credit view one cycle old. Every output is held from head to
tail.

Credits and allocation reports travel upstream late, in any number of steps.
Each adaptive VC has at most one credit in flight at a time, as on the credit
register. A report is registered like the credit, so it arrives with the
credit of its own head, or on its own while the head still waits in the
downstream buffer after its allocation. It never arrives after that credit.
Escape credits return at once. The upstream router counts heads sent against
reports received on each adaptive VC.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Buffer depth
     - No flit is written into a full buffer.
   * - Credits
     - On every VC, the credit count plus the credits in flight plus the
       flits in the buffer equals the depth, so no credit count exceeds the
       depth.
   * - Flit order
     - The flits written into a VC buffer are the flits of one packet in
       order from head to tail before the next head, and each packet is
       consumed in order at its ejection or escape exit.
   * - Reports
     - At most one head per adaptive VC is unreported (shipped rule). Every
       unreported head is waiting in the downstream buffer or has its report
       in flight. Full credits imply that no report is outstanding.
   * - Deadlock
     - A state in which no rule is enabled before every packet has left is
       reported as a deadlock.

Variants
--------

``make model`` runs five versions of the model, made by ``sed`` of its
constants.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Run
     - Change
     - Expected outcome
   * - ``reuse``
     - none: shipped rule with the credit condition, routers 0 and 2 send,
       lengths 1 to 3
     - no error
   * - ``reuse_tail``
     - ``REUSE_RULE`` 1 (an adaptive VC is grantable as soon as the previous
       tail has been sent) and ``CREDIT_AT_GRANT`` 0, all four routers send,
       lengths fixed at 2
     - deadlock
   * - ``reuse_long``
     - lengths fixed at 4 (depth + 2) and ``CREDIT_AT_GRANT`` 0, routers 0
       and 2 send
     - deadlock
   * - ``reuse_long_credit``
     - lengths fixed at 4 with the credit condition, routers 0 and 2 send
     - no error
   * - ``reuse_tail_credit``
     - ``REUSE_RULE`` 1 with the credit condition, all four routers send,
       lengths fixed at 2, search bounded at 20 steps
     - no error within the bound

``dv/murphi/run.sh`` treats a deadlock as the expected outcome of
``reuse_tail`` and ``reuse_long`` and fails if either of them passes or stops
on another error. A deadlock found with fixed lengths is also a deadlock of
the model with every length up to that one.

Results
-------

The figures are from one run of ``make model`` with the verifier on two
threads of a shared machine. The two threads search in their own order, so
the number of states a deadlock run explores before it stops changes from
run to run, while the trace stays as short.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ``reuse``
     - 61,522
     - 2 s
     - no error
   * - ``reuse_tail``
     - 274,204
     - 10 s
     - deadlock after 16 steps
   * - ``reuse_long``
     - 34,571
     - 1 s
     - deadlock after 20 steps
   * - ``reuse_long_credit``
     - 56,697
     - 2 s
     - no error
   * - ``reuse_tail_credit``, bounded at 20 steps
     - 849,704
     - 39 s
     - no error within the bound

Three runs were made by hand with the same options and do not finish in five
minutes. Reuse after the tail with the credit condition and all four routers
sending passed a bound of 26 steps (2,360,103 states, 327 s), which is not a
complete search. The shipped rule with all four routers sending, with
lengths 1 to 3 bounded at 20 steps and with lengths fixed at 3, was stopped
after 131 s and 295 s without an error, which is not a result. The shipped
rule is therefore checked completely only with two senders.

Counterexamples
---------------

Both deadlocks need a grant without a credit, which the router never makes.

Reuse after the tail deadlocks with four two-flit packets, one from each
router, each addressed three hops on. Each router grants its local head the
adaptive VC of its own link and sends the tail, which fills the buffer. The
router downstream then grants that head the adaptive VC of the next link,
which is free because that link's own tail has been sent, although the link
has no credit. Once this has happened at all four routers, every buffer
holds one packet's head and tail, every head is committed to the next link
and waits for a credit, and that credit returns only when the next head
leaves. No head can fall back to escape.

Packets of depth + 2 flits deadlock the reuse rule without the credit
condition with two packets, X from router 0 to router 3 and Y from router 2
to router 1, each of four flits. The heads of X and Y are granted two empty
links each, and their bodies follow, so that the buffers of links 0 and 1
hold X (flits 3 and 4, then 1 and 2) and those of links 2 and 3 hold Y in the
same way. Router 0 then grants the head of Y the adaptive VC of link 0,
because the tail of X has been sent on it and the head of X has been
reported. Router 2 grants the head of X link 2 in the same way. Each packet
now holds two full buffers and waits for the other's.

With the credit condition neither case forms. A head then enters the next
buffer only into space that the packet ahead has left, so each head moved on
before the head behind it was granted, and the grant times cannot close a
ring. At the size of this model, reuse after the tail is then free of
deadlock within the searched bound, so the model does not show the ring of
design review R1 under the router's own grant rule. The mesh testbench
builds that ring on the RTL (``adaptive_ring`` and its variants).

Decisions
---------

The model had to fix these points, which the router specification states:

- An adaptive VC on a router link is granted only with a credit, so a head
  that was granted an adaptive VC always moves into the next buffer and
  never falls back afterwards.
- A head falls back to escape only while no adaptive VC qualifies with a
  credit, once its patience has run out.
- The report of an allocation never arrives after the credit of the head it
  reports. The check that full credits imply no outstanding report relies
  on it.
- Packets are at most depth + 1 flits long. ``reuse_long_credit`` finds no
  deadlock with depth + 2 flits at two senders, so the model does not show
  that the limit is tight for the router's rule, only for the rule without
  the credit condition.

What the model leaves out
-------------------------

The model is cut down to finish each run in five minutes, and it leaves out
the following:

- routes of one and two hops, and more than one packet per router
- a complete search of the shipped rule, and of reuse after the tail with
  the credit condition, with all four routers sending (the runs above did
  not finish)
- packets of different lengths in the deadlock runs
- the VC arbiters' order and the switch allocator (any waiting head can be
  allocated next)
- the exact value of the escape patience (a head may fall back at any time
  while no adaptive VC qualifies)
- the express VCs, the response class and the second adaptive port of a mesh
  router
- the delayed report of an allocation to an access-point ejection port, and
  stalled ejection (ejection and the escape exit always drain)
- link and pipeline latency of flits (a flit moves into the downstream buffer
  in one step), and escape credits in flight
- a report that arrives ahead of its head's credit once the head has left
  the downstream buffer
- the escape routes beyond the ring, which are represented by an exit that
  always drains

Running the model
-----------------

You need the Rumur model checker and a C compiler. ``make model`` runs every
Murphi model of the project, in about six minutes. One variant can be run by hand from the
repository root as follows:

.. code-block:: sh

   mkdir -p build/murphi
   rumur --threads 2 --deadlock-detection stuck \
       --output build/murphi/reuse.c dv/murphi/cld_reuse.m
   gcc -O2 -mcx16 -o build/murphi/reuse build/murphi/reuse.c -lpthread
   build/murphi/reuse

The shipped rule passes when the verifier prints ``No error found`` and exits
with status 0. A deadlock run prints ``deadlock`` and the trace that leads to
it.
