Formal verification
===================

SymbiYosys proves the correctness properties of the network on small
harnesses with a narrow flit. Each router harness defines its own flit type
with the fields of ``cld_flit_t`` and a payload of a few bits, and passes it
to the design as ``flit_t``. The destination endpoint stays at the low bits
of the payload, where the router reads it, so a narrow flit routes like a
full one. The stream receiver writes whole 256-bit words, so its harness
keeps ``cld_flit_t`` and narrows the RAM instead.

Properties by harness
---------------------

Every proved property is also checked by a concurrent assertion in the
harness simulation that ``make formal`` runs. The table gives the task
that proves each property and how far.

.. list-table:: Correctness properties and their proofs
   :header-rows: 1
   :widths: 34 26 40

   * - Property
     - Harness and task
     - Mode
   * - No credit count exceeds the buffer depth, no credit is returned
       twice, no output VC is granted while held
     - ``cld_router/credit``
     - Full proof, k-induction
   * - No credit count exceeds the buffer depth, no credit is returned
       for an empty VC, and the credits of every router output VC add up
       to the buffer depth, across the mesh
     - ``cld_mesh``
     - Bounded, depth 6
   * - No packets interleave on an output VC
     - ``cld_router/frame``
     - Full proof, k-induction, unit lemmas assumed
   * - Escape and express heads follow the loaded tables, adaptive heads
       the adaptive mask
     - ``cld_router/frame``
     - Full proof, k-induction, unit lemmas assumed
   * - An adaptive head follows an unreported one on a router link only
       after its report
     - ``cld_router/frame``
     - Full proof, k-induction, unit lemmas assumed
   * - Every packet leaves once and in order
     - ``cld_router/packet``
     - Bounded, depth 6
   * - Every packet leaves once, in order, not interleaved on a VC, and
       heads follow the loaded tables and the report rule, across the mesh
     - ``cld_mesh``
     - Bounded, depth 6
   * - Every link of the 3x3 mesh joins the right router ports, so each
       flit, credit and report crosses once, in its cycle and unchanged,
       and every router gets its own straps, reset and configuration
       request
     - ``cld_mesh_link``
     - Full proof, k-induction
   * - Every flit written to an input VC is read exactly once and in order,
       none from an empty VC, the front control matches its buffer entry,
       and no level passes four
     - ``cld_input_unit``
     - Full proof, k-induction
   * - At most one flit leaves each input and enters each output per cycle,
       on the output VC its input VC holds, and the flit that crosses is
       the one read from the front of that VC
     - ``cld_sw_alloc_xbar``
     - Full proof, k-induction
   * - Heads take the loaded table entries, escape and express heads
       request the escape port, adaptive heads only ports of the mask or
       the escape port, and every unroutable entry is marked
     - ``cld_route/arrival``, ``lookahead``, ``table``, ``request``
     - Full proof, k-induction
   * - An output VC has at most one holder, from the head's grant until
       the tail is sent, credit counts stay within zero and four, and an
       adaptive VC to a router is granted into a buffer that is not empty
       only when every head sent on it has been reported
     - ``cld_vc_alloc``
     - Full proof, k-induction
   * - A head refused a free output VC is granted within the stated bound
     - ``cld_router/packet``
     - Asserted to depth 6, which no head can wait long enough to reach, so
       only the simulation tests the bound
   * - Every packet injected into the mesh leaves within 26 cycles of the
       end of injection
     - ``cld_mesh``
     - Asserted to depth 6, which does not reach the check, so only the
       simulation tests it
   * - Read data keep per-ID order, and each chunk leaves once
     - ``cld_rob/read``, ``cld_rob/read_ids``
     - Bounded, depth 11 for one ID and 8 for two IDs
   * - No read is issued without reserved response space
     - ``cld_rob/read``, ``cld_rob/read_ids``
     - Bounded, as above
   * - Write responses keep per-ID order, each leaves once, and no write is
       issued without reserved response space
     - ``cld_rob/write``
     - Full proof at four write entries, k-induction
   * - Receive words keep per-flow order, each leaves once, and no packet
       of a flow is refused
     - ``cld_stream_rx/order``
     - Bounded, depth 11
   * - No stream packet is sent without a reserved slot, and no link or
       window credit is returned twice
     - ``cld_stream_rx/order``
     - Bounded, depth 11
   * - Every stream packet is placed inside its flow's window
     - ``cld_stream_rx/window``
     - Full proof, k-induction

Running the proofs
------------------

You run every proof with ``make formal``, which calls ``dv/formal/run.sh``.
The script runs, from the repository root, every task of every ``.sby`` file
in ``dv/formal`` and in each ``dv/formal_*`` folder. It also builds and runs
the Verilator simulations that each folder lists in its ``sim.txt``, one per
line as the top module, a file list named from the folder and any plusargs.
Proof tasks and simulations share one pool of ``FORMAL_JOBS`` jobs, each on
one core, and the simulations are started after every proof task has been
started. They are compiled at ``-O1`` through ``ccache`` when it is
installed, so the Verilator runtime is compiled once per run. A folder can
also list Verilator libraries in ``libraries.txt``, which are built before
its simulations and linked into them. The mesh harness uses one for its
routers (see below). A simulation passes when it exits with status 0, prints
``PASS`` near its end and logs no ``%Error``.

Each task and simulation is reported on one line with its wall time and its
processor time, and the script ends with a line such as
``10 passed, 0 failed in 420 s``. A task that
fails, errors, times out (``TASK_TIMEOUT``, 1200 s by default) or ends
undecided counts as failed, and so does a missing tool, an empty proof folder
or a simulation without ``PASS`` at its end.

.. list-table:: Times of the formal jobs in ``.ci/run`` on two cores
   :header-rows: 1
   :widths: 34 30 18 18

   * - Task or simulation
     - Engine and mode
     - Wall
     - Processor
   * - ``formal_mesh/cld_mesh``
     - ``abc bmc3``, depth 6
     - 415 s
     - 446 s
   * - ``formal/cld_router/credit``
     - ``smtbmc bitwuzla``, k-induction, full proof
     - 101 s
     - 91 s
   * - ``formal/cld_router/packet``
     - ``abc bmc3``, depth 6, credit properties assumed
     - 185 s
     - 175 s
   * - ``formal_iface/cld_rob/read, read_ids, write, reach``
     - as in the reorder buffer section
     - 75 s
     - 63 s
   * - ``formal_iface/cld_stream_rx/window, order, reach``
     - as in the stream receiver section
     - 53 s
     - 52 s
   * - ``formal_units (seven tasks)``
     - ``smtbmc bitwuzla``, k-induction, full proofs
     - 73 s
     - 71 s
   * - ``formal_mesh/sim/cld_mesh_formal_tb``
     - Verilator, router library
     - 155 s
     - 141 s
   * - ``formal/sim/cld_router_formal_tb``
     - Verilator
     - 66 s
     - 87 s
   * - ``formal_iface/sim (two harnesses)``
     - Verilator
     - 45 s
     - 33 s
   * - ``formal_units/sim/cld_units_formal_tb``
     - Verilator
     - 67 s
     - 72 s

These times come from one ``.ci/run`` on two otherwise idle cores
(``taskset -c 0,1``), in which ``make formal`` took 629 s as a whole and
passed all 22 jobs. The runner starts the mesh proof first, because it is
the longest job. The
processor time of a simulation includes its build, and that of the mesh
simulation includes the router library of the harness. The same stage took
477 s in the run before adaptive VC reuse, the unit lemmas and the new
interface tasks.
The interface proof tasks changed after that run, so their rows are left
out here. Their times are given under Interface ordering proofs.

Router unit lemmas
------------------

The folder ``dv/formal_units`` proves small lemmas about the four units of
the router, each on a harness of its own. These are full proofs. Every task
is a k-induction of length 1 with ``smtbmc bitwuzla``, so each property holds
in every reachable state and not only for a number of steps after reset. Each
harness asserts, beside its properties, the invariants that make the
induction close (the vectors marked as invariants below), and those are
proved too. The router proof takes these lemmas as assumptions on its own
units (see Unit lemmas in the router proof). The mesh proof does not.

The lemmas of each unit are computed in a module of their own
(``cld_input_unit_lemma``, ``cld_sw_alloc_xbar_lemma``, ``cld_route_lemma``
and ``cld_vc_alloc_lemma``). It reads only the unit's ports and registers,
keeps the counters that the lemmas need, and flags every cycle in which the
unit is driven outside the environment of its proof (``env_bad``). A unit
harness places the unit and its lemma module side by side and asserts the
lemmas and ``env_bad``. The router harness places one lemma module on each
unit inside the router.

Each harness turns free inputs into the legal traffic that the router would
give the unit, in the same way as the router harness. Reset is asserted in
the first cycle only. Straps and watched indices are free constants, held by
an assumption after the first cycle.

.. list-table:: Environment of the unit harnesses
   :header-rows: 1
   :widths: 25 75

   * - Harness
     - Environment
   * - ``cld_input_unit_formal``
     - The upstream sender sends within four credits per VC, a head only
       with no packet open on its VC, at most five flits per packet, and a
       flit on VC 6 or 7 at any time.
       The marks of a flit that is not valid are free.
       Stage 1 pops at most one VC, only with a flit at its front, and only
       while the VC holds an output VC or sinks, or when its head is
       allocated or sunk in that cycle. It allocates any set of routable
       heads that wait, each with an output port and VC of its own.
       The report strap and the region ports are free constants.
   * - ``cld_sw_alloc_xbar_formal``
     - Every request field, the VC grants and the flit read in stage 2,
       its valid bit and VC included, are free in every cycle.
   * - ``cld_route_formal``
     - The node id, the present and region ports, and the watched table
       entry are free constants. Configuration accesses, arriving flits
       (with every field free), lookahead requests, waiting heads, the
       ready flags and the credit counts are free in every cycle, except
       that no head waits in the first cycle after reset, when every input
       VC is still empty.
   * - ``cld_vc_alloc_formal``
     - Requests are free. A flit is sent only on an output VC that is held
       or granted in that cycle and has a credit, and the first flit after
       a grant is the head. A credit comes back only for a flit sent
       earlier. On a router port a report of a class comes only while a
       head sent on that class's adaptive VC is unreported, and at the
       latest with the credit of that packet's tail. Reports on ejection
       ports are free, because the allocator must ignore them.

The input unit harness tracks one flit at a time. A free input marks a flit
at the link, and the harness counts the flits ahead of it on its VC that
have not yet been popped. The marked flit must be popped exactly after them
and read in the next cycle with every field it arrived with. Because the
solver may mark any flit, this proves that every flit written to a VC is
read exactly once and in order. The route harness watches one table entry,
chosen by the solver among the 64 entries of the own table and of the four
neighbour copies, and follows the configuration writes that reach it.

.. list-table:: Unit properties
   :header-rows: 1
   :widths: 20 14 66

   * - Vector
     - Task
     - Property
   * - ``track_bad``
     - ``cld_input_unit``
     - The marked flit is popped after exactly the flits ahead of it on its
       VC and read in the next cycle unchanged.
   * - ``front_bad``
     - ``cld_input_unit``
     - When the marked flit is at the front of its VC, the front is valid
       and carries its head, tail and route.
   * - ``empty_bad``
     - ``cld_input_unit``
     - The front of a VC is valid exactly when a flit waits to be popped,
       so no flit is read from an empty VC.
   * - ``level_bad``
     - ``cld_input_unit``
     - No buffer level and no upstream credit count passes four.
   * - ``credit_bad``
     - ``cld_input_unit``
     - A credit follows every pop in the next cycle on the same VC, and no
       credit is returned beyond the flits sent.
   * - ``drop_bad``, ``idle_bad``
     - ``cld_input_unit``
     - A flit on VC 6 or 7 is reported and not stored. The unit is idle
       exactly when every flit sent has been credited.
   * - ``count_bad``, ``slot_bad``, ``place_bad``
     - ``cld_input_unit``
     - Invariants. The level and the input register hold the flits sent
       and not credited, the slots are one-hot with the write slot ahead by
       the level, the front register matches its buffer entry, and the
       marked flit sits in the input register or in the slot of its place.
   * - ``report_bad``
     - ``cld_input_unit``
     - With the report strap set, every packet on an adaptive VC is
       reported exactly once, at the latest with the credit of its tail.
       With it clear, nothing is reported. As an invariant, whether the
       packet on the VC has been reported follows from its VC state, and a
       VC whose tail is being read has closed.
   * - ``input_twice``, ``output_twice``
     - ``cld_sw_alloc_xbar``
     - At most one flit leaves each input and at most one is switched to
       each output in a cycle.
   * - ``pop_stray``
     - ``cld_sw_alloc_xbar``
     - A flit leaves only on its request, a speculative or express head
       only with the VC grant of the same cycle, and never towards a port
       that does not exist.
   * - ``sent_bad``
     - ``cld_sw_alloc_xbar``
     - The flit reported as sent on each output carries the output VC that
       its input VC holds or is granted, and the head and tail marks of the
       front of that VC.
   * - ``cross_bad``
     - ``cld_sw_alloc_xbar``
     - Each output register gives, two cycles after the switch grant, the
       flit read from the granted input in stage 2, with the output VC of
       the grant and, on a head, the lookahead route, and gives nothing
       else.
   * - ``select_bad``
     - ``cld_sw_alloc_xbar``
     - Invariant. The crossbar selects are one-hot per output, name each
       input at most once, and match the grants of the previous cycle.
   * - ``in_route_bad``
     - ``cld_route/arrival``
     - A head from the tile or a region takes the own table's entry for its
       destination and class, and a head from a router keeps its route.
       The route is marked unroutable exactly when the entry is invalid for
       the class, its escape port is absent or of the wrong kind (an
       ejection port away from the destination, a router port at it), or
       its adaptive mask names an absent or region-facing port.
   * - ``next_route_bad``
     - ``cld_route/lookahead``
     - A head leaving for a router gets the next router's entry from that
       neighbour's copy, marked unroutable when invalid for its class, and
       a schedule stamp three cycles later. A head for the tile or a region
       gets no route.
   * - ``table_bad``
     - ``cld_route/table``
     - The watched entry equals the value last written to it over the
       configuration bus, and the exported valid bit follows the own table.
   * - ``request_bad``
     - ``cld_route/request``
     - Only waiting heads request. Escape and express heads request their
       own VC on the escape port in every cycle. Adaptive heads request the
       adaptive VC on a port of the mask (with an empty mask at the
       destination, the ejection port) or the escape VC on the escape port.
   * - ``rank_bad``
     - ``cld_route/request``
     - Invariant. The registered port ranking is the one of the previous
       cycle's credit counts, so the selection always finds one best port.
   * - ``grant_twice``, ``grant_held``
     - ``cld_vc_alloc``
     - An output VC is granted to at most one input VC in a cycle, never
       while it is held, and only while it is grantable.
   * - ``hold_bad``
     - ``cld_vc_alloc``
     - An output VC is held from the grant of its head until its tail is
       sent, and the allocator marks exactly the VCs it grants.
   * - ``kind_bad``
     - ``cld_vc_alloc``
     - A grant goes only to a requesting input VC, within its class, to its
       own VC kind, or for an adaptive head to the escape VC.
   * - ``credit_bad``, ``idle_bad``
     - ``cld_vc_alloc``
     - The credit count that allocation sees is four less the flits sent
       and not credited, so it stays within zero and four. The allocator is
       idle exactly when no VC is held and every credit is back.
   * - ``reuse_early``
     - ``cld_vc_alloc``
     - An adaptive VC to a router is granted into a buffer that is not
       empty only when every head sent on it has been reported.
   * - ``report_bad``
     - ``cld_vc_alloc``
     - At most one head per adaptive VC is unreported, the allocator's
       unreported bit says whether one is, an adaptive VC to a router is
       never granted without a credit, and the registered grantable and
       credit flags match the VC state.

The Verilator run ``cld_units_formal_tb`` drives all four harnesses with
random inputs for 40,000 cycles and checks every vector with a concurrent
assertion, together with the units' own assertions. It fails if fewer than
500 marked flits are read, 10,000 flits switched, 1,000 output VCs granted or
10,000 requests made.

.. list-table:: Unit proof tasks
   :header-rows: 1
   :widths: 34 30 18 18

   * - Task or simulation
     - Engine and mode
     - Wall
     - Processor
   * - ``formal_units/cld_input_unit``
     - ``smtbmc bitwuzla``, k-induction, k = 1
     - 20 s
     - 9 s
   * - ``formal_units/cld_sw_alloc_xbar``
     - ``smtbmc bitwuzla``, k-induction, k = 1
     - 26 s
     - 14 s
   * - ``formal_units/cld_route/arrival``
     - ``smtbmc bitwuzla``, k-induction, k = 1
     - 10 s
     - 5 s
   * - ``formal_units/cld_route/lookahead``
     - ``smtbmc bitwuzla``, k-induction, k = 1
     - 8 s
     - 4 s
   * - ``formal_units/cld_route/table``
     - ``smtbmc bitwuzla``, k-induction, k = 1
     - 95 s
     - 40 s
   * - ``formal_units/cld_route/request``
     - ``smtbmc bitwuzla``, k-induction, k = 1
     - 14 s
     - 7 s
   * - ``formal_units/cld_vc_alloc``
     - ``smtbmc bitwuzla``, k-induction, k = 1
     - 45 s
     - 19 s
   * - ``formal_units/sim/cld_units_formal_tb``
     - Verilator
     - 156 s
     - 79 s

These times come from one run of the folder alone
(``FORMAL_FOLDERS=dv/formal_units``, ``FORMAL_JOBS=2``) after the lemmas
moved into their own modules, on a machine loaded to about twice its cores
by layout, synthesis and other proof runs. The proofs took 98 s of processor
time together and the simulation 79 s, almost all of it the Verilator
build, and the folder took 261 s of wall time. The processor time is close
to that of the run before the move (88 s to 114 s of proofs), so the
separate lemma modules cost nothing measurable. The folder stays above the
aim of 90 s. The table task is the largest proof, because the
watched entry is read at a free index of all five tables. With ``smtbmc
yices`` and ``smtbmc boolector`` the same task had not finished after 100 s,
and with ``abc pdr`` not after 120 s. The input unit task took 33 s with
yices, and ``abc pdr`` had not proved it after ten minutes. The route proof
is split into four tasks by property, because the whole route harness in
one task took 42 s with bitwuzla and 73 s with yices.

Planted faults of the unit lemmas
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The planted faults of the unit lemmas and their results are listed with
those of the router and mesh proofs under Planted faults.


Not covered by the unit lemmas
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The mesh proof does not take the lemmas as assumptions, so its depth is
  unchanged.
- The order in which the arbiters grant (priority, age, express before
  best-effort) is not proved, only which requests may be granted.
- Port selection is checked for permission only. Which permitted port it
  picks by credits and preference, and the patience timing, are not checked.
- The schedule stamp of heads from the tile or a region is not checked.
- The report link rule that the VC allocator harness and the router harness
  assume is proved for the sending input unit on its own (``report_bad`` of
  ``cld_input_unit``). Across a link between two routers it follows from
  that lemma and the link task ``cld_mesh_link``, which proves that every
  credit and its report bits reach the other router unchanged in the same
  cycle (see Composition under 3x3 mesh).
- The table lemma follows writes. Table reads over the configuration bus
  are not checked.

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
The parameter ``SENDERS`` is a mask of the input ports that send, all of them
by default. Every task of ``make formal`` keeps the default, and only the
reach cover below narrows it.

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
       another packet between them. A packet has one to five flits
       (``MaxPacketFlits``), the longest for which adaptive VC reuse is free
       of deadlock, so the harness ends every packet at its fifth flit.
   * - Downstream
     - A credit is returned only for a VC that holds a flit, as early as the
       cycle after the flit arrives, or never.
   * - Allocation reports
     - On the north, east and south ports, which lead to routers, a report
       of a class comes only while a head that has arrived on that class's
       adaptive VC is unreported, as early as its arrival and at the latest
       with the credit of its packet's tail (the credit that empties the VC
       once the tail has arrived). The harness forces the report with that
       credit. The local and region ports send no reports.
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
   * - Unused entries
     - The entries of every node other than 0, 25 and 26, in the own table
       and in the four copies, are tied to zero by the proof script
       (``dv/formal/tables.ys``). No head names those nodes, so no such entry
       is read, and the tie-off removes most of every table read from the
       proof. The script slices the tables for 64 entries of 12 bits, and the
       harness stops at elaboration if the entry type, the table size or the
       three nodes change.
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
records the port and VC that the head leaves by. It also counts the flits of
a sunk packet as they are read in stage 2 without a crossbar select. Once the
packet has left, or every flit of it has been sunk as unroutable, a new
packet can be tracked.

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
     - ``frame``
   * - ``reuse_early``
     - On a router port no adaptive head arrives while the head before it on
       the same VC is unreported, unless its report comes in that cycle. The
       link rule delivers every report by the last credit of its packet, so
       such a head could only have been granted into a buffer that is not
       empty with a head unreported.
     - ``frame``
   * - ``wrong_port``
     - A forwarded head had a usable entry. An escape or express head leaves
       by the escape port of the loaded entry for its class, an adaptive head
       by a port of the entry's adaptive mask, and a head for this node by
       its destination port.
     - ``frame``
   * - ``wrong_route``
     - A head leaving for a router carries the entry of the next router's
       table, as this router's copy holds it, and one leaving for the tile or
       the region carries no route.
     - ``frame``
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
   * - ``dropped``
     - Every flit taken from an input VC is selected to an output in the
       cycle in which its credit is registered for return, unless it is sunk
       as part of an unroutable packet.
     - ``packet``
   * - ``slow_grant``
     - An escape or express head at the front of its VC, refused an output VC
       that is free and has a credit, is granted by the fifth such cycle
       (express) or the tenth (escape), the bound that the router
       specification gives under VC allocation.
     - ``packet``

The ``frame`` and ``packet`` tasks take the ``credit`` vectors as
assumptions, because the ``credit`` task proves them (see below).

Proof tasks
~~~~~~~~~~~

.. list-table:: Router proof tasks
   :header-rows: 1
   :widths: 12 22 26 40

   * - Task
     - Engine
     - Mode
     - Result
   * - ``credit``
     - ``smtbmc bitwuzla``
     - ``prove``, k-induction with k = 2
     - Full proof
   * - ``frame``
     - ``smtbmc bitwuzla``
     - ``prove``, k-induction with k = 1
     - Full proof, with the unit lemmas assumed
   * - ``packet``
     - ``abc bmc3``
     - ``bmc``, depth 6
     - Bounded proof, six steps from reset

The ``credit`` task asserts the credit vectors and the invariants below and
proves them for every reachable state. The ``frame`` and ``packet`` tasks
therefore take the same vectors and invariants as assumptions
(``ASSUME_CREDIT``). ``frame`` asserts the framing and routing vectors, and
``packet`` the tracking and progress vectors. Because
both tasks read the same harness with the same assumptions, this removes no
reachable state, and it cuts the processor time of ``packet`` by more than
half (see the table below).
Note that a fault which breaks a credit invariant is then found by
``credit`` alone, because the ``packet`` task no longer explores states that
violate it.

The ``frame`` and ``packet`` tasks finish the processes (``proc``) and tie
off the tables before any optimization, so every later pass works on the smaller
design. ``read_slang`` already returns one flat module, so no ``flatten`` is
needed. The ``credit`` task keeps ``prep`` ahead of the tie-off, because its
induction step on the model without it had not finished after fifteen
minutes, against 110 s of processor time for the whole task with it.
Tying off the unused entries shrinks the model that ``abc bmc3`` unrolls
from 10,280 registers and 197,924 AND gates to 6,620 registers and 118,508
AND gates, and each step from 65,000 to 42,000 solver variables. The
current ``packet`` model has 6,145 registers and 112,393 AND gates.

.. list-table:: Times of the router formal jobs on two cores
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Task or simulation
     - Wall before
     - Processor before
     - Wall after
     - Processor after
   * - ``formal/cld_router/credit``
     - 142 s
     - 105 s
     - 215 s
     - 103 s
   * - ``formal/cld_router/packet``
     - 395 s
     - 330 s
     - 286 s
     - 135 s
   * - ``formal/sim/cld_router_formal_tb``
     - 90 s
     - 61 s
     - 102 s
     - 59 s

The times come from two runs of ``make formal`` limited to the router
folder (``FORMAL_FOLDERS=dv/formal``, ``FORMAL_JOBS=2``, ``taskset -c 0,1``),
one before and one after the changes above, while layout, synthesis and
other proof runs used the rest of the machine. The router folder took 395 s
as a whole before the changes and 317 s after them. In the later run, step
4 of ``packet`` took 20 s of solver time and step 5 took 144 s. Under
heavier load the same ``packet`` task took 195 s of processor time, so the
figures vary by about a third with the load.

With allocation reports and adaptive VC reuse in the router, and the report
link rule and packet limit in the harness, both tasks and the harness
simulation pass. In one run of the router folder alone
(``FORMAL_FOLDERS=dv/formal``, ``FORMAL_JOBS=1``) on a machine loaded to
about twice its cores, ``credit`` took 253 s of processor time (297 s wall),
``packet`` 362 s (532 s wall) and the simulation 121 s. In the run before,
with the credit not yet folded into the registered grantable flag, they
took 292 s, 245 s and 107 s. These are not comparable with the table above,
which was measured under lighter load, but both tasks have grown by more
than the load explains.

The ``credit`` task runs on bitwuzla. A change of the harness that only
replaced an indexed write of the per-VC flit count by a loop over the VCs
made the yices induction run past the 1,200 s time-out of the runner, and
it still ran past ten minutes with the indexed write restored. The same task
on bitwuzla was proved in 158 s on an otherwise idle core.

.. list-table:: Router formal jobs with the unit lemmas in the router proof
   :header-rows: 1
   :widths: 34 22 22 22

   * - Task or simulation
     - Wall
     - Processor
     - Result
   * - ``formal/cld_router/credit``
     - 280 s
     - 141 s
     - PASS
   * - ``formal/cld_router/frame``
     - 1,200 s
     - not recorded
     - Time-out of the runner
   * - ``formal/cld_router/frame``, by ``sby`` alone
     - 769 s
     - 637 s
     - PASS
   * - ``formal/cld_router/packet``
     - 143 s
     - 136 s
     - PASS
   * - ``formal/sim/cld_router_formal_tb``
     - 169 s
     - 118 s
     - PASS

All rows but the third come from one run of the router folder alone
(``FORMAL_FOLDERS=dv/formal``, ``FORMAL_JOBS=1``) on a machine loaded to
about twice its cores, which took 1,792 s. In it ``frame`` passed the
1,200 s time-out of the runner, so the run failed. The third row is the same
task run afterwards by ``sby`` from the repository root, beside one other
proof run of the same size, under the same load. Its Yosys front end and
base case took about 2 minutes and its induction step about 10.5 minutes of
wall time. An earlier run of the task took 1,030 s of wall time and 618 s of
processor time, and a run with ``prep`` ahead of the table tie-off, as in
``credit``, took 636 s of processor time, so ``prep`` does not help here. On
the two otherwise idle cores of ``.ci/run`` the task should take about its
processor time, about half the time-out, but it has not been run there, and
it is the longest router job. ``packet`` takes less
than before because it no longer asserts the framing and routing vectors.

The credit proof is inductive with these invariants, which the ``credit``
task asserts and the ``frame`` and ``packet`` tasks assume:

- The flits sent on an input VC and not yet credited, at most four, equal
  the flits in its input register and buffer. The buffer level still counts
  a flit whose credit is in the return register, because that flit is read
  only in stage 2, and no credit is pending for an empty VC.
- The credit count that VC allocation sees for an output VC (the counter
  less a charge still pending from the previous cycle), the flits for it
  that are selected to the crossbar or held in the output register, and the
  downstream level add up to four. Neither the counter nor that count passes
  four.
- The buffer slots of every VC are one-hot, and the write slot leads the
  read slot by the level. The front register of stage 1 is valid exactly
  when the buffer holds a flit behind the pending one, and then holds that
  flit's head, tail and route. The decoded input VC register matches the
  input register.
- Every VC state is a defined one, registered VC and port numbers name VCs
  and ports that exist, and each crossbar select is one-hot and points at an
  input with a flit pending.
- The registered credit ranking of port selection is a strict order, except
  in the first cycle after reset, when every input VC is still empty.

Unit lemmas in the router proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``frame`` task proves the framing and routing properties for every
reachable state, by assume-guarantee reasoning over the unit proofs of
``dv/formal_units``. The harness places a lemma module on each of the five
input units, on the VC allocator, on the switch allocator and crossbar and
on the route unit, wired to the ports and registers of the unit inside the
router. The task then assumes every lemma of those modules, but only in
cycles in which the router has kept every unit inside the environment of
its unit proof from reset on (``env_kept_q`` and no ``env_bad``). It
asserts in every cycle that the router does so. A router that left the
environment would therefore fail the environment check, instead of being
ruled out by a lemma that was never proved for it. The unit proofs assume
the same reset, asserted in the first cycle only, and their straps are
constants in the router. The input unit lemma modules follow the flits of
the tracked packet.

.. list-table:: Assumptions of the frame task and the proofs they rest on
   :header-rows: 1
   :widths: 40 30 30

   * - Assumption
     - Proved by
     - Obligation in the router
   * - Input unit lemmas and invariants (``track_bad`` to ``report_bad``)
       on each input unit
     - ``formal_units/cld_input_unit``
     - ``iu_env_bad``, asserted by ``frame``
   * - VC allocator lemmas and invariants (``grant_twice`` to
       ``report_bad``)
     - ``formal_units/cld_vc_alloc``
     - ``va_env_bad``, asserted by ``frame``
   * - Switch and crossbar lemmas and invariants (``input_twice`` to
       ``select_bad``)
     - ``formal_units/cld_sw_alloc_xbar``
     - None, because its proof has free inputs
   * - Route lemmas ``in_route_bad``, ``next_route_bad``,
       ``request_bad`` and ``rank_bad``
     - ``formal_units/cld_route`` (``arrival``, ``lookahead``,
       ``request``)
     - ``rt_env_bad``, asserted by ``frame``
   * - Credit vectors and their invariants
     - ``formal/cld_router/credit``
     - None

The environment checks are these. Into each input unit, a flit on a VC
that exists arrives only within the credits and opens a packet exactly when
none is open, and a packet ends by its fifth flit. At most one VC is popped
per cycle, only with a flit at its front and only while it holds an output
VC or sinks or its head is allocated or sunk in that cycle, and only
routable waiting heads are allocated. The VC allocator sees a flit sent
only on a held or newly granted output VC with a credit, a head exactly as
the first flit after a grant, a credit only for a flit downstream, and on a
router port a report only while a head is unreported and at the latest with
the credit of the tail. The route unit sees no waiting head in the first
cycle after reset.

The table lemma of ``cld_route`` is not taken, because the proof script
replaces the tables by free constants. The other route lemmas depend only on
the table contents and the inputs of the same cycle, and every table content
can be loaded over the bus in the unit proof, so they cover the constant
tables. That step is an argument, not a checked proof. In the same way, that
every input the environment checks allow is one that the unit harness can
give is seen by reading the check beside the harness. Each unit harness also
asserts its check, which shows only the other direction, that the check
allows everything the harness gives.

Beside the packet invariants (see Depth of the bounded task), the
``frame`` task asserts three
invariants that tie the harness to the lemma modules: the upstream counters
of each input unit lemma equal those of the harness (``link_bad``), the
open packet that the allocator lemma follows on each output VC is the one
that the packet state along the switch stage and the output register gives
(in ``chain_bad``), and the unreported heads that the allocator lemma
counts on each adaptive VC to a router are those arrived and unreported
downstream plus those between the switch and the link
(``unreported_bad``). The harness simulation checks all of these, the
lemmas and the environment checks by concurrent assertions.

Depth of the bounded task
~~~~~~~~~~~~~~~~~~~~~~~~~

Six steps let a head sent in the first step after reset reach the output
link in the fourth, and a two-flit packet cross whole. A full VC buffer with
a five-flit packet across it and its credits back needs depth 13. The cover
task ``dv/formal/reach/cld_router_reach.sby`` shows this. It lets only the
north and local ports send (``SENDERS``), assumes the credit vectors like
``packet``, and reaches in step 12 a state in which the tracked five-flit
packet has left whole, its input VC buffer held four flits on the way, and
every credit of that VC is back. It is not part of ``make formal``, and you
run it by hand with ``sby -f -d build/formal_reach
dv/formal/reach/cld_router_reach.sby`` from the repository root. It took
89 s of processor time. The bounded proof stops well short of depth 13, so
the delivery, routing and progress properties are not proved to the depth
that the requirements ask for. The planted faults below show the cost: a
lost body flit is not found within six steps.

Each added step costs seven to fifteen times the one before it, and the
solver, not the Yosys front end, takes most of the time. The front end
(read, table tie-off, model preparation and AIG export) takes about 83 s of
processor time, and the script change above saves only about 3 s of it. The
table gives the solver time of each step of ``abc bmc3``. Step 5 is the last
step of depth 6.

.. list-table:: Solver time per step of the bounded router proof
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Senders and credit vectors
     - Step 3
     - Step 4
     - Step 5
     - Step 6
   * - Every port, asserted (the former ``packet``)
     - 10 s
     - 134 s
     - unfinished after 840 s
     - not run
   * - Every port, assumed (``packet``)
     - 1 s
     - 38 s
     - 303 s
     - not run
   * - North and local ports, asserted
     - 2 s
     - 80 s
     - stopped
     - not run
   * - North and local ports, assumed
     - 1 s
     - 7 s
     - 110 s
     - unfinished after 600 s

These are wall times on a machine on which each solver got between a
quarter and a third of a core, so only their ratios carry over. On the
two-sender model with the credit vectors assumed, ``smtbmc yices`` had not
finished step 5 after seven minutes. Depth 13 is therefore out of reach of
a bounded proof of this harness within the time of ``make formal``, and
depth 6 is the deepest that fits. Fewer senders make each step cheaper but do not slow its growth, so a
two-sender task would not fit a deeper step either.

The framing and routing properties were first tried without the unit
lemmas. With the packet invariants asserted (``CHECK_PACKET_INVARIANTS``),
k-induction at k = 1 with bitwuzla and at k = 2 with yices ran for more than
ten minutes without an answer. With the credit vectors assumed as well,
k-induction at k = 2 with yices had not finished the induction step after
fifteen minutes, and at k = 2 with bitwuzla it failed on ``reuse_early``
after five minutes, with a counterexample that starts from a state no run
from reset reaches. ``abc pdr`` had proved none of the properties after two
frames. With the unit lemmas assumed and the invariants below added, the
same properties close at k = 1 (the ``frame`` task).

The flits of the tracked packet have a placement invariant of their own
(``track_place_bad``). The flits that have entered and not left sit in
order, each with its place in the packet, in the output register, in the
switch stage and in the input VC of the tracked head, with the head and tail
marks that their places give, and every one that has left the input VC goes
the way of the head. It holds in the harness simulation, which checks it
with a concurrent assertion, but it is not asserted by any task of
``make formal`` (see Exactly-once delivery).

Exactly-once delivery
~~~~~~~~~~~~~~~~~~~~~

Exactly-once delivery and order (``track_bad``, ``track_twice`` and
``dropped``) stay bounded at depth 6 in ``packet``, and the arbitration
bound (``slow_grant``) with them. A full proof was tried by adding the
tracking vectors and the placement invariant ``track_place_bad`` to the
assertions of ``frame`` (``CHECK_TRACK`` and ``CHECK_TRACK_INVARIANTS``),
with k-induction at k = 1 on bitwuzla. Four versions of the invariant were
run, and each ended within 5 to 6 minutes of processor time (7 to 11
minutes of wall time on the loaded machine) with a counterexample to the
induction step from a state that no run from reset reaches:

#. On ``track_bad``, with a flit outside the tracked packet behind its head
   in the switch stage. The invariant then kept other flits out from
   between the tracked head and tail.
#. On ``track_place_bad``, with the tag held and no tracked flit entered.
   The invariant then tied the tracked packet to the open packet upstream.
#. On ``track_place_bad``, with a flit count upstream left over on a VC
   with no packet open. The invariant then bounded those counts.
#. On ``track_place_bad`` again. This counterexample was not analysed.

Every version holds in the harness simulation, which checks
``track_place_bad`` with a concurrent assertion. None of these runs is part
of ``make formal``, so exactly-once delivery and order have no full proof.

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

The harness and the checker state these properties with the same code. The
package ``cld_router_check_pkg`` holds the route rules (``route_at``,
``same_route``, ``forwards`` and ``port_permitted``) and the arbitration
bounds, ``cld_vc_level`` counts the flits and open packets per VC on each
side of the router, and ``cld_grant_wait`` counts the refused cycles of
escape and express heads. The route rules are written from the router
specification and are not shared with ``cld_route``, so the checks stay an
independent statement of the table rules.

Reading the design
~~~~~~~~~~~~~~~~~~

Yosys ``read_slang`` defines ``SYNTHESIS`` unless told otherwise, so the
router's own concurrent assertions are left out of the proof. The harness
reads router state through hierarchical references (the tables, credit and
busy flags, buffers and pipeline registers), which ``read_slang`` and
Verilator both accept. Every such reference is made in one block near the
top of ``cld_router_formal``, which copies each signal into a ``view_``
signal of the harness, so a renamed or moved signal is changed there only.
The flit at each crossbar input is rebuilt from the stage 2 buffer read
(``read_flit``) and the registered output VC, and is valid while the input
unit has a flit pending. Stage 1 sees the VC state after the pending flit
has left, so the line of flits that the packet invariants check starts one
buffer slot past the read slot of a VC with a flit pending.
A renamed internal signal stops the proof with an elaboration error rather
than weakening it.

Not covered
~~~~~~~~~~~

- Delivery exactly once, order and the arbitration bound are proved for six
  steps from reset only, against the depth of 13 that a full VC buffer with
  a five-flit packet across it needs (see above). Within six steps a head
  can wait at most a few cycles, so ``slow_grant`` never comes near its
  bound in the proof, and the bound is checked only in simulation.
  Interleaving, routing and report order have a full proof (``frame``).
- The ``frame`` task rests on the unit proofs for the lemmas it assumes and
  on the ``credit`` task for the credit vectors. The lemma modules are the
  same source in the unit proofs and in the router harness, so a change to
  one is a change to both.
- ``dropped`` checks only the step from the input buffer to the crossbar.
  Elsewhere, a lost body flit shows in the tracked packet only past the
  depth, unless it also breaks a credit invariant.
- The ``packet`` task rests on the ``credit`` proof for the credit vectors
  and invariants that it assumes. A fault that breaks them passes
  ``packet`` and is found by ``credit`` alone.
- The arbitration bound covers escape and express heads. An adaptive head
  may change its requested port every cycle and has no bound.
- The allocation reports that reach the router are shaped by the link rule
  of the harness (see Assumptions). The reports that the router returns on
  its own credits are checked by the router's assertions in simulation and
  by the input unit lemma, not by this harness.
- The tables are constant during traffic. Writes over the configuration
  bus, and a rewrite between drained periods, are exercised only by the
  harness simulation and the router testbench.
- Heads are addressed to three nodes. Other table entries are free but never
  read.
- One router position is proved. No shipped configuration has a router with
  two access points, so that position is not modelled.
- The bound checker does not carry the tracked-packet check. The router
  testbench's scoreboard checks exactly-once delivery and order instead.

3x3 mesh
--------

The mesh proofs place ``cld_mesh`` at a 3x3 configuration with a 1x1 region
at (1, 1). The eight routers form a ring around the region, and the inner
port of each of the four routers beside it is an access point. The
configuration is defined in ``cld_mesh_formal_pkg``, so ``cld_pkg`` is
unchanged.

The mesh properties are not proved on the mesh as a whole. They follow from
the proofs of one router and its units, applied at every router, and from
the links that join the routers. ``cld_mesh`` contains no logic of its own.
Every link between two routers is a wire from the output register of the
sending router's crossbar to the input register of the receiving router,
and its credit, with the allocation reports, is a wire from the receiver's
credit return register back to the sender. Both registers sit inside the
routers and are covered by the router proofs. The link task
(``cld_mesh_link``, below) proves that the wires join the right ports, so
each flit and each credit and report reaches the other router exactly once,
in the cycle it leaves, in order and unchanged. A bounded proof of the
whole mesh with real routers (``cld_mesh``) checks the wiring and the
composition again to depth 6.

Composition
~~~~~~~~~~~

Each router proof assumes legal traffic at the router's inputs and proves
properties of its outputs. In the mesh, the inputs of a router are the
outputs of its neighbours, carried by the links. The table gives, for each
assumption of the router harness (see Assumptions under One router), the
proved property of the neighbouring router or unit that meets it. The tile
and access-point links are driven by the network interfaces, which the mesh
proofs replace by their own sources and sinks.

.. list-table:: Router assumptions met in the mesh
   :header-rows: 1
   :widths: 26 50 24

   * - Router assumption
     - Met by
     - Strength
   * - A flit is sent on an input VC only while the sender holds a credit,
       four per VC after reset
     - ``overflow`` of the sending router (``cld_router/credit``), the
       link task for the flit and credit wires, and the common reset of
       the mesh, which the link task also checks
     - Full proof
   * - A credit is returned only for a VC that holds a flit
     - ``credit_spare`` of the receiving router (``cld_router/credit``)
       and the link task
     - Full proof
   * - Packets on one VC are sent head to tail, one at a time
     - ``interleave`` of the sending router (``cld_router/frame``) and the
       link task
     - Full proof
   * - A packet has one to five flits
     - The sources at the tiles and access points. ``track_bad``
       (``cld_router/packet``) shows that a router passes every packet on
       with its head and tail marks unchanged.
     - As deep as ``cld_router/packet``
   * - A report comes only while a head is unreported, at the latest with
       the credit that empties the VC
     - ``report_bad`` of the receiving input unit (``cld_input_unit``) and
       the link task for the report bits
     - Full proof
   * - A head from a neighbour carries the lookahead route of the
       neighbour's copy of this router's table
     - ``wrong_route`` of the sending router (``cld_router/frame``), and
       ``table_bad`` (``cld_route/table``), by which each neighbour copy
       holds the value last written for that neighbour's node, so it
       equals that router's own table when every router sees the same
       writes. The link task shows that every router gets its own node id
       and the configuration request of its node.
     - Full proof
   * - The tables stay constant while traffic flows
     - Tables are rewritten only while the network is drained (see
       Draining and table writes in :doc:`registers`). The mesh proofs hold
       them constant.
     - Not proved

The argument is an induction over cycles. Every router output that another
router reads comes from a register, so a property that first fails in some
cycle at one router needs an input assumption of that router to have failed
in an earlier cycle, and that assumption is a property of a neighbour that
still held then. The credit properties, the credit returns, interleaving,
the table-following routes and the report rule of the mesh therefore rest
on full proofs at every router and on the link task. The ``frame`` task
takes the unit lemmas as assumptions on the units inside the router, and
each lemma is a full proof of its own. Delivery exactly once and flit order
rest on the ``packet`` task and hold only as far as that task is proved
(see Proof tasks under One router). At depth 6 that reaches no further from
reset than the bounded mesh proof. The composition also inherits the limits
of the router harness:

- The router proof places one router, at node 25 of the default
  configuration, with its own port straps. The corner routers of the 3x3
  mesh have two absent ports, and every router of the ring has straps that
  differ from node 25, so their straps are covered only by the bounded mesh
  proof and by simulation.
- The router harness addresses heads to three nodes, so the tables of the
  other destinations are read only in the bounded mesh proof and in
  simulation.

Deadlock freedom is not a safety property and is not proved by these tasks.
It rests on two model checks and on two premises that the proofs supply.
The reference model checks that the escape and express dependency graphs of
every table set are acyclic (``cld_model_check``). The generator of the 3x3
tables runs that check, and the top-level testbenches run it on the tables
they load. The Murphi model of the adaptive reuse rule
(``dv/murphi/cld_reuse.m``, run by ``make model``, see :doc:`router_model`)
finds no deadlock of the shipped rule on a ring of four routers with
two-flit buffers and packets of one to three flits (the buffer depth plus
one), while the same model deadlocks when a VC is reused as soon as the
previous tail has left. The rule's two premises are proved. An adaptive VC
on a router link is granted into a buffer that is not empty only after every
head on it has been reported (``reuse_early`` of ``cld_vc_alloc`` and of
``cld_router/frame``), and the report comes no later than the credit that
empties the VC (``report_bad`` of ``cld_input_unit``). Both are full proofs.

Link task
~~~~~~~~~

The harness ``cld_mesh_link_formal`` places ``cld_mesh`` at the 3x3
configuration with a stand-in for ``cld_router``
(``dv/formal_mesh/link/cld_router.sv``), whose outputs are free in every
cycle. The proof script turns them into free inputs, and the simulation
draws them at random after every clock edge. The tile and access-point
inputs, the configuration requests and the per-node resets are free inputs
of the harness. The expected neighbour of every router port and the place of
every access point are written out in the harness, rather than taken from
the functions of ``cld_pkg`` that ``cld_mesh`` uses. The access points are
numbered along the region border from its north side: node 1 north, node 5
west, node 7 south and node 3 east.

.. list-table:: Link properties
   :header-rows: 1
   :widths: 20 80

   * - Vector
     - Property
   * - ``flit_wrong``
     - Every router input carries, in the same cycle, the output of the
       opposite port of its neighbour, the tile's or access point's
       injection link, or nothing at the mesh edge.
   * - ``credit_wrong``
     - Every credit that a router receives, with its report bits, is the
       credit that the receiver of that port returns in the same cycle, and
       nothing at the mesh edge.
   * - ``eject_wrong``, ``ap_wrong``
     - The tile and access-point outputs of the mesh are the local and
       access-point outputs of their routers, and those of the node under
       the region are zero.
   * - ``strap_wrong``
     - Every router gets its node id, its present and region-facing ports,
       its reset and its configuration request.
   * - ``status_wrong``
     - The configuration response, destination flags, idle flag and route
       errors of every router reach the mesh outputs, and the node under
       the region reports idle and nothing else.

The task proves these for every reachable state by k-induction with
``smtbmc bitwuzla``. The properties are combinational, so the induction
closes at once. After the script's ``opt``, each check compares a net with
itself and is folded to a constant, which is the expected outcome for
correct wiring. The planted fault ``credit_crossed`` below shows that a
crossed wire is found. The Verilator run ``cld_mesh_link_formal_tb`` drives
the harness for 5,000 cycles and checks the same vectors with the concurrent
assertions of ``cld_mesh_link_formal_sva``. It fails if fewer than 5,000
flits cross links between routers.

Bounded mesh proof
~~~~~~~~~~~~~~~~~~

The harness ``cld_mesh_formal`` places the real routers. Its flit has the
fields of ``cld_flit_t`` and a 17-bit payload: the destination endpoint at
the low bits, where the routers read it, then the flit's place in its
packet, the index of its source endpoint and a tracking mark.

The routing tables are the all-to-all tables that the reference model builds
for this configuration, escape-only and adaptive. The escape ports are the
same in both, and the adaptive tables add the adaptive masks. The request
and response classes have their own escape routes, which differ in 20
entries, so the proof covers heads of the two classes leaving one router on
different escape ports.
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
^^^^^^^^^^^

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
- The patience value is sixteen, its reset value. Reset is asserted in the
  first cycle only.
- Registers without a reset (buffer contents, link payload registers) start
  at zero. This removes about 49,000 free initial bits, and it means the
  proof cannot find a read of a data register before its first write.

Properties
^^^^^^^^^^

The checks watch every router output, including the links between routers,
through hierarchical references into ``cld_mesh``. The credit sum
(``credit_sum``) also reads the credit counters, crossbar selects and output
registers inside each router. It is part of the proof only, because the
Verilator run takes its routers from a library whose internal signals it
cannot reach. The harness simulation of the router proof checks the same sum
on one router.

.. list-table:: Mesh properties
   :header-rows: 1
   :widths: 20 80

   * - Vector
     - Property
   * - ``overflow``
     - No flit is sent on an output VC whose receiver holds four flits, and no
       receiver level exceeds four, so no credit count exceeds the buffer
       depth or goes below zero.
   * - ``credit_sum``
     - For every output VC of every router, the credit count that VC
       allocation sees, a flit for that VC in the crossbar stage or in the
       output register, and the flits on the link and in the receiver add up
       to four. A credit that is kept, lost or counted twice, and a flit that
       is charged but never leaves, break the sum in the cycle it happens.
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
   * - ``reuse_early``
     - On every link between routers, no adaptive head arrives while the
       head before it on the same VC is unreported, unless its report comes
       in that cycle. A report in the cycle of a new head belongs to the
       head before it.
   * - ``report_stray``, ``report_late``
     - A report arrives only on a link between routers and only while a
       head on that class's adaptive VC is unreported, and an unreported
       head is reported no later than the credit that empties its VC after
       its tail.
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
^^^^^^^

.. list-table:: Mesh proof
   :header-rows: 1
   :widths: 20 30 50

   * - Proof
     - Mode
     - Result
   * - ``cld_mesh.sby``
     - ``bmc``, depth 6, ``abc bmc3``
     - All properties hold for 6 steps from reset, with either table set

With the report checks in the harness, the proof, the link task and both
harness simulations pass. With the per-class escape routes of the
regenerated tables, one run of the mesh folder alone (``FORMAL_JOBS=1``) took
535 s of processor time for the proof and 162 s for the simulation, and both
pass. In an earlier run of the mesh folder alone
(``FORMAL_FOLDERS=dv/formal_mesh BUILD_ROOT=build FORMAL_JOBS=1
dv/formal/run.sh``) on a machine loaded to about twice its cores, which took
1,267 s, the results were these.

.. list-table:: Mesh folder run
   :header-rows: 1
   :widths: 40 30 15 15

   * - Task or simulation
     - Engine and mode
     - Wall
     - Processor
   * - ``formal_mesh/cld_mesh``
     - ``abc bmc3``, depth 6
     - 775 s
     - 549 s
   * - ``formal_mesh/cld_mesh_link``
     - ``smtbmc bitwuzla``, k-induction
     - 4 s
     - 2 s
   * - ``formal_mesh/sim/cld_mesh_formal_tb``
     - Verilator, router library
     - 425 s
     - 161 s
   * - ``formal_mesh/sim/cld_mesh_link_formal_tb``
     - Verilator
     - 63 s
     - 20 s

The proof ran on the tables with one escape route shared by both classes.
The simulations were built after the tables had been regenerated with an
escape route per class, and passed on those. The proof was then run again
alone on those tables and passed in 600 s, 586 s of processor time. In the
free run of the simulation, 9,415 allocation reports crossed links between
routers, all in the half with adaptive tables. The run fails with fewer
than 1,000. Before the report checks, the proof took 663 s of processor
time in a run under similar load.

The proof script reads the sources, presets the tables, starts the
unreset registers at zero and runs one ``opt`` loop. ``read_slang`` already
returns one flat module with its processes mapped, so ``prep`` and
``flatten`` are left out. The zero start comes before the loop because
registers that can only hold zero fold one pipeline stage per pass, and
with the zero start after ``prep``, as before, a second loop of five passes
was needed to fold them. The table below compares one run of each script,
each started with ``sby`` on the file from the repository root as the
formal runner does, on two cores (``taskset -c 0,1``), while other jobs
kept the load of the 8-core machine near 24. Under that load the wall
times are more than twice the processor times, and the processor time of
one step varies by about a tenth between runs.

.. list-table:: Processor time of the mesh proof by step
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step
     - Previous script
     - Current script, without the credit sum
     - Current script and harness
   * - Read script (elaboration, table preset, optimization)
     - 220 s
     - 161 s
     - 189 s
   * - SymbiYosys preparation
     - 26 s
     - 25 s
     - 29 s
   * - AIG export
     - 207 s
     - 224 s
     - 242 s
   * - ``abc bmc3``, six steps (as printed, wall)
     - 9 s
     - 14 s
     - 56 s
   * - Whole task, processor
     - 477 s
     - 434 s
     - 514 s
   * - Whole task, wall
     - 981 s
     - 1,009 s
     - 812 s

With the previous harness, the model that ``abc`` reads has the same 173
inputs and 39,976 registers with both scripts, and 424,790 AND gates
against 424,335, so the shorter script removes no behaviour. The credit sum
brings it to 455,438 AND gates. The AIG export is the step that
SymbiYosys adds for the ``abc`` engine (``opt -full``, then ``techmap`` and
``opt -fast`` on about 1.2 million gates), and the proof file cannot change
it. A BTOR model of the same design is written in 12 s of processor time,
but ``btormc`` had not finished the sixth step after 110 s, where ``abc
bmc3`` takes 9 s, so the ``abc`` engine is kept. The credit sum costs
more than the shorter read script saves, in the AIG export and in the
solver, where step 5 takes 40 s of the 56. The task as a whole therefore
takes about 40 s more processor time than before, and in return it catches
the two deliberate test bugs that it missed before (see the table of
deliberate test bugs below).

Steps are counted from 0, the reset step, so depth 6 checks steps 0 to 5,
and that reaches the first hop only. A head sent in step 1 is on the first
router's output link in step 4, so the link checks see the first two flits
of each packet leave the router they entered by, and the escape ports of the
first hop. Most vectors are asserted at the clock edge that ends a step, so
they see steps 0 to 4. The credit sum is asserted in its own step and sees
step 5 as well.

Deeper bounds were tried by running ``yosys-abc`` with ``bmc3`` on the AIG
of the task and of the delivery setting of the harness, both built with the
current script before the credit sum was added, under the same load. The
times are those that ``abc`` prints, which are wall times, and the
processor time is given where the run was stopped.

.. list-table:: Deeper mesh bounds tried
   :header-rows: 1
   :widths: 40 12 48

   * - Harness setting
     - Depth
     - Result
   * - Free traffic, as in the task
     - 7
     - Steps 0 to 5 finished at 16 s and step 6 at 325 s
   * - Free traffic, as in the task
     - 8
     - Step 7 not finished after 908 s, 214 s of processor time
   * - Two packets, every sink ready, injection stopped after two cycles,
       delivery bound 26 (the setting of the delivery episodes)
     - 30
     - Step 5 finished at 36 s, step 6 not finished after 606 s, 131 s of
       processor time
   * - Same, with only the tiles of nodes 0 and 1 sending
     - 30
     - Steps 6, 7 and 8 finished at 10 s, 43 s and 192 s, step 9 not
       finished after 236 s, 49 s of processor time

Each step costs several times the one before it, between four and thirty
times in these runs. A
packet crossing the mesh around the region (four hops, 3h+4 = 16 cycles for
a head at zero load, and about 28 cycles with a second packet on its path)
needs a depth near 30, which this engine does not reach in the time of
``make formal``. The delivery bound (``undelivered``) is therefore checked
only in the Verilator run. A single router on any route is covered by the
router proof, which takes free routes, and the end-to-end routes by the
Verilator run.

The Verilator run ``cld_mesh_formal_tb`` (listed in ``sim.txt``) has two
harnesses. One sends free traffic for 20,000 cycles, with escape-only tables
for the first half and adaptive tables for the second, with no limit on
packets. The other runs episodes of 121 cycles, each a table load, two
packets started in the first two cycles and the delivery check at cycle 28,
alternating the tables, with every sink ready in about three episodes of
four. The same vectors are checked by the concurrent assertions of
``cld_mesh_formal_sva``, bound into the harness, and the routers' own
assertions run too.

The simulation takes its routers from a Verilator library
(``cld_router_mesh_lib``), built once per run with the mesh configuration
and the harness flit of ``cld_mesh_formal_pkg``. Built from the sources,
Verilator writes out the code of each of the sixteen router instances
separately (112 MB of C++), which made the build and run take 501 s
on one core. The library holds one copy of the router (7 MB), the harness
itself takes 13 MB, and the shell
``dv/formal_mesh/lib/cld_router.sv`` stops at elaboration if the
configuration or the flit type differs from the library build. The proof
reads the router sources directly and is not affected.

Not covered by the mesh proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The mesh properties that rest on ``cld_router/packet`` (delivery exactly
  once, order, interleaving and the routes) hold only as far as that task
  is proved, and only for routers with the straps of the router harness and
  heads for its three destinations. Elsewhere they rest on the bounded mesh
  proof, which reaches the first hop, and on simulation.
- Routes beyond the first hop, the delivery bound and a crossing under
  contention are not proved by the bounded mesh proof, as described above.
- Deadlock freedom is not proved. It rests on the model checks named under
  Composition.
- The report checks of the bounded mesh proof (``reuse_early``,
  ``report_stray``, ``report_late``) are not reached within depth 6 by a
  grant made too early, as the planted fault ``report_ignored`` shows. The
  rule rests on the unit lemmas and the ``frame`` task, and in the mesh on
  the Verilator run.
- The credit sum is not checked by the Verilator run of the mesh harness,
  only by the proof.
- ``wrong_vc`` is checked for the marked packet only, because the harness
  does not see which input VC a flit left by. The router proof checks every
  flit.
- Table writes during traffic and the drain handshake are not covered.
- A reduced ``cld_ni_axi_init`` is not placed in the mesh harness. The mesh
  alone stops at depth 6, and the reorder buffer reads alone at depth 8 to 11, so the
  two together would prove nothing about end-to-end ordering.

Planted faults
--------------

Each proof is shown to be able to fail by deliberate test bugs. A planted
fault is a one-line patch that a script applies to a copy of ``rtl`` and
``dv`` under the build folder, never to the design, before it runs the proof
in that copy. You run the scripts by hand, and they are not part of ``make
formal``.

.. list-table:: Fault scripts
   :header-rows: 1
   :widths: 36 64

   * - Script
     - Proofs and options
   * - ``dv/formal/faults/run.sh``
     - The router tasks and the unit lemmas, by the list in the script.
       ``FAULTS`` keeps the named faults, ``FAULT_FOLDER`` the proofs of one
       folder and ``FAULT_TASKS`` the named tasks (``-`` for a file without
       tasks).
   * - ``dv/formal_mesh/run_faults.sh <folder> [patch]``
     - The rows of ``<folder>/faults/faults.txt``, for the mesh and interface
       folders. A patch named without a folder comes from that folder's
       ``faults`` folder.

A fault counts as caught only when a proof run from reset ends with a failed
assertion. An induction that does not close is undecided, because its
counterexample need not be reachable, so ``dv/formal/faults/run.sh`` then
runs the same task again as a bounded proof with ``abc bmc3`` to the depth
``FAULT_DEPTH`` (8 by default), and only a FAIL there is a catch. A time-out, an error
without a failed assertion and an undecided result are misses. Some tasks are
run against a fault whose faulty part they do not check, for the record.
They are marked ``~`` in the script's list, and a pass there is reported as
expected rather than as a miss. Both scripts turn off the trace of a failure
in the copy (``vcd off``), because the trace replay of the mesh took more
than 6 GB in ``yosys-smtbmc``. The step and assertion are read from the
solver output and the model.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 34 66

   * - Patch
     - Fault
   * - ``dv/formal/faults/credit_not_decremented``
     - ``cld_vc_alloc`` keeps the credit count when a flit is sent.
   * - ``dv/formal/faults/lost_flit``
     - ``cld_sw_alloc_xbar`` pops a flit that won its input but lost the
       output port.
   * - ``dv/formal/faults/wrong_escape_port``
     - ``cld_route`` gives a head from the tile or a region the escape port
       of the other class.
   * - ``dv/formal/faults/report_ignored``
     - ``cld_vc_alloc`` does not mark a head sent on an adaptive VC as
       unreported, so the VC can be granted again into a buffer that is not
       empty while the report is outstanding.
   * - ``dv/formal/faults/lookahead_class_swapped``
     - ``cld_route`` reads the next router's escape port for the other
       class in the lookahead read.
   * - ``dv/formal/faults/switch_port_stale``
     - ``cld_router`` gives the switch allocator the output port of a VC's
       previous packet for a head that is still waiting for its VC, so a
       head granted one port can cross to another.
   * - ``dv/formal_units/faults/flit_lost``
     - ``cld_input_unit`` lowers the level of a VC on a read even when a
       flit arrives in the same cycle, so the arriving flit is lost.
   * - ``dv/formal_mesh/faults/body_lost``
     - The crossbar output register drops body flits between head and tail.
   * - ``dv/formal_mesh/faults/escape_turned``
     - A request head from the tile or a region takes the escape port
       opposite to the one its table entry gives.
   * - ``dv/formal_mesh/faults/credit_crossed``
     - ``cld_mesh`` connects the credit input of each router port to the
       credit output of the same port of its neighbour instead of the
       opposite one.

Each of the first four faults is run against the unit lemma of its unit,
the three router tasks and the bounded mesh proof. The fault
``switch_port_stale`` lies in the glue of ``cld_router`` between the units,
where no unit lemma looks, and is run against the router tasks. The unit
lemmas and the router tasks ``credit`` and ``frame`` are inductions, so a
caught row of theirs is an undecided induction followed by the bounded run
that decides it. The router runs took ``FAULT_DEPTH=6``, the depth of the
``packet`` task, and ``TASK_TIMEOUT=900``. A step is counted from 0, the
reset step, and is the first step that the solver found failing. Where
several assertions fail in that step, the table names the one the solver
reported. The wall times are those the scripts print, on a machine loaded
to about twice its cores by layout, synthesis and other proof runs.

.. list-table:: Planted fault results
   :header-rows: 1
   :widths: 22 22 40 16

   * - Patch
     - Proof
     - Result
     - Wall time
   * - ``credit_not_decremented``
     - ``cld_vc_alloc``
     - Caught. Induction undecided, bounded run fails in step 3 on
       ``credit_bad``.
     - 23 s and 152 s
   * - ``credit_not_decremented``
     - ``cld_router/credit``
     - Caught. Induction undecided, bounded run fails in step 4 on
       ``output_count_bad``.
     - 134 s and 170 s
   * - ``credit_not_decremented``
     - ``cld_router/packet`` (``~``)
     - Passes, as expected, because the task assumes the credit
       invariants that the fault breaks.
     - 162 s
   * - ``credit_not_decremented``
     - ``cld_router/frame`` (``~``)
     - Not run. Each ``frame`` run takes about ten minutes, and these
       were left for last as the fault breaks a lemma that the
       task assumes.
     - -
   * - ``credit_not_decremented``
     - ``cld_mesh``
     - Caught in step 4 by ``credit_sum``.
     - 926 s
   * - ``lost_flit``
     - ``cld_sw_alloc_xbar``
     - Caught. Induction undecided, bounded run fails in step 1 on
       ``output_twice``.
     - 19 s and 27 s
   * - ``lost_flit``
     - ``cld_router/credit`` (``~``)
     - Passes, as expected. The lost flit is popped and credited upstream
       but never charged downstream, so every credit invariant
       still holds.
     - 208 s
   * - ``lost_flit``
     - ``cld_router/packet``
     - Caught in step 4 by ``dropped``.
     - 95 s
   * - ``lost_flit``
     - ``cld_router/frame`` (``~``)
     - Not run. Each ``frame`` run takes about ten minutes, and these
       were left for last as the fault breaks a lemma that the
       task assumes.
     - -
   * - ``lost_flit``
     - ``cld_mesh``
     - Not run. The mesh runs of the other faults took 11 to 15 minutes
       each.
     - -
   * - ``wrong_escape_port``
     - ``cld_route/arrival``
     - Caught. Induction undecided, bounded run fails in step 2 on
       ``in_route_bad``.
     - 14 s and 14 s
   * - ``wrong_escape_port``
     - ``cld_router/credit`` (``~``)
     - Passes, as expected. Run on the router harness before the unit
       lemmas were taken in it, with the same ``credit`` task.
     - 153 s
   * - ``wrong_escape_port``
     - ``cld_router/packet`` (``~``)
     - Caught in step 4 by ``track_bad``, although the row is marked as
       outside the task. Which part of ``track_bad`` failed was
       not looked into.
     - 99 s
   * - ``wrong_escape_port``
     - ``cld_router/frame`` (``~``)
     - Not run. Each ``frame`` run takes about ten minutes, and these
       were left for last as the fault breaks a lemma that the
       task assumes.
     - -
   * - ``wrong_escape_port``
     - ``cld_mesh``
     - Caught in step 5 by ``wrong_port``. With tables whose two escape
       ports are the same for every entry the fault would not
       show.
     - 498 s
   * - ``report_ignored``
     - ``cld_vc_alloc``
     - Caught. Induction undecided, bounded run fails in step 2 on
       ``reuse_early``.
     - 30 s and 137 s
   * - ``report_ignored``
     - ``cld_router/credit`` (``~``)
     - Passes, as expected. Run as the row above.
     - 176 s
   * - ``report_ignored``
     - ``cld_router/packet`` (``~``)
     - Passes, as expected. The reuse check moved to ``frame``.
     - 158 s
   * - ``report_ignored``
     - ``cld_router/frame`` (``~``)
     - Not run. Each ``frame`` run takes about ten minutes, and these
       were left for last as the fault breaks a lemma that the
       task assumes.
     - -
   * - ``report_ignored``
     - ``cld_mesh``
     - Missed. The proof passes to depth 6, because no second adaptive
       head on one link VC is granted within six steps, so
       ``reuse_early`` is not reached.
     - 687 s
   * - ``switch_port_stale``
     - ``cld_router/frame``
     - Caught. Induction undecided, bounded run fails in step 2 on
       ``va_env_bad``, the check that the VC allocator is sent
       flits only on output VCs that are held or granted.
     - 509 s and 595 s
   * - ``switch_port_stale``
     - ``cld_router/packet`` (``~``)
     - Caught in step 5 by ``track_bad``, although the row is marked as
       outside the task.
     - 99 s
   * - ``switch_port_stale``
     - ``cld_router/credit`` (``~``)
     - Not caught. The induction is undecided and the bounded run passes
       to depth 6, so the faulty design has no full credit proof
       either way. The script now reports such a row as not
       caught.
     - 115 s and 159 s
   * - ``flit_lost``
     - ``cld_input_unit``
     - Caught. Induction undecided, bounded run fails in step 4 on
       ``front_bad``.
     - 4 s and 8 s
   * - ``lookahead_class_swapped``
     - ``cld_route/lookahead``
     - Caught. Induction undecided, bounded run fails in step 2 on the
       next-route check of the lemma.
     - 28 s and 19 s
   * - ``lookahead_class_swapped``
     - ``cld_router/packet``
     - Missed. The task passes to depth 6, because a tracked head's
       next-hop route is checked only by ``wrong_route`` in ``frame``.
     - 113 s
   * - ``lookahead_class_swapped``
     - ``cld_router/frame`` (``~``)
     - Passes, as expected, because the task assumes the route lemma that
       the fault breaks.
     - 456 s
   * - ``lookahead_class_swapped``
     - ``cld_router/credit`` (``~``)
     - Passes, as expected.
     - 110 s
   * - ``lookahead_class_swapped``
     - ``cld_mesh``
     - Not run.
     - -
   * - ``credit_crossed``
     - ``cld_mesh_link``
     - Caught in step 0 by ``credit_wrong``.
     - 4 s
   * - ``body_lost``
     - ``cld_mesh``
     - Not run on this harness. Before adaptive VC reuse it was caught in
       step 5 by ``credit_sum``.
     - -
   * - ``escape_turned``
     - ``cld_mesh``
     - Not run on this harness. Before adaptive VC reuse it was caught in
       step 5 by ``wrong_port``.
     - -

The ``~`` rows show how the work is split between the proofs. The ``frame``
task assumes the unit lemmas on the units inside the router, so a fault that
breaks a unit lemma is outside it and is found by the task of that lemma.
The ``packet`` task assumes the credit invariants and checks delivery and
order, and ``credit`` checks no framing, routing or reports. A fault in the
glue between the units breaks the environment that a unit lemma assumes,
and ``frame`` asserts those environments, which is how it found
``switch_port_stale``. The ``packet`` task also found ``wrong_escape_port``
and ``switch_port_stale``, through ``track_bad``, although those rows are
marked as outside it. The bounded mesh proof assumes nothing about the
routers, so it meets every router fault that shows within its depth.

The router and unit rows were run with ``FAULTS=<name>
dv/formal/faults/run.sh`` on the router harness with the unit lemmas
assumed and the ``frame`` task. The mesh rows were run with
``dv/formal_mesh/run_faults.sh dv/formal_mesh <patch>`` on the harness with
the report checks and the tables with an escape route per class.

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
- Each proof task drives one side only. The parameters ``READS`` and
  ``WRITES`` of the harness hold the other side off, and ``TWO_IDS`` set to
  zero limits the requests to ID 0. The read and write sides of
  ``cld_ni_rob`` share only the response flit port, where the packet type
  separates them, so a task of one side loses only the cases in which read
  and write packets meet on one VC. The Verilator run drives both sides
  together.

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

The harness also compares the write side of ``cld_ni_rob`` with its
reference in four further vectors, the invariants that make the write checks
inductive.

.. list-table:: Write-side invariants
   :header-rows: 1
   :widths: 25 75

   * - Vector
     - Invariant
   * - ``wr_state_wrong``
     - The entries held by the reference are exactly the busy entries, and
       each has the closed flag, pending count and merged response of the
       reference. The open burst is the last one reserved for its ID.
   * - ``wr_order_wrong``
     - The held bursts of an ID carry distinct sequence numbers from
       ``wr_out_q`` up to ``wr_in_q``, as many as the difference.
   * - ``wr_list_wrong``
     - The entry list of an ID runs from the burst after the one in the B
       register to the last one reserved, and each link names the entry with
       the next sequence number. The lists of unused IDs are empty.
   * - ``wr_b_wrong``
     - The B register holds the next burst of its ID, closed, fully answered
       and with the reference response.

Proof tasks
~~~~~~~~~~~

Every check is an immediate assertion on the state of its own step, and step
0 is the reset step, so a task of depth 11 checks steps 0 to 10.

.. list-table:: Reorder buffer proof tasks
   :header-rows: 1
   :widths: 13 23 27 37

   * - Task
     - Requests
     - Engine and mode
     - Result
   * - ``read``
     - Reads of ID 0
     - ``abc bmc3``, depth 11
     - Read checks hold in steps 0 to 10
   * - ``read_ids``
     - Reads of IDs 0 and 1
     - ``abc bmc3``, depth 8
     - Read checks hold in steps 0 to 7
   * - ``write``
     - Writes of IDs 0 and 1, four entries
     - ``smtbmc bitwuzla``, k-induction, depth 4
     - Full proof of the write checks and invariants
   * - ``reach``
     - Reads of ID 0, checks off
     - ``smtbmc yices``, cover, depth 11
     - Reached in step 10

The cover of ``reach`` asks for two chunks of ID 0 that are both answered by
the network, the data of the second arriving while the first still waits,
and the second leaving at R after the first. It is first reached in step 10,
so the depth of ``read`` covers two chunks of one ID returning in reverse
order, with local answers and either order of arrival. Each further step
costs several times the one before. With reads of both IDs, depth 11 took
117 s of processor time against 11 s at depth 8, which is why that task
stops earlier.

The ``write`` task runs with four write entries (``ENTRIES``), and the
harness sets the group width of the entry picker to four with a
``defparam``, because the picker of the product takes eight entries at
least. A group as wide as the entries picks the same lowest free index. The
base case runs to depth 4, so a design that breaks a check within four
steps gives a trace rather than an undecided induction.

Full proof attempts
~~~~~~~~~~~~~~~~~~~

At eight entries the same induction did not finish. Yices did not finish
the one-step induction within ten minutes, and bitwuzla and boolector did
not finish it within a minute and a half. Run one vector at a time with the
others assumed, ``wr_state_wrong`` and ``wr_b_wrong`` were proved within a
few seconds, while ``wr_order_wrong`` and ``wr_list_wrong`` did not finish
within a minute. ``abc pdr`` with the write checks and invariants folded
into one assertion was stopped after five minutes at frame 7.

The read checks have no full proof. ``abc pdr`` on the ``read`` task had
settled one of the five assertions when it was stopped after seven minutes.
With four slots, the slot picker narrowed like the entry picker, it had
again settled one when it was stopped after six minutes. No invariants were
written for the read side, whose state also includes the RAM banks and the R
output queue. Reads of two IDs at four slots cost 78 s of processor time at
depth 11, so the smaller size does not bring the two-ID task to that depth
either.

The Verilator run ``cld_rob_formal_tb`` drives the harness with reads and
writes of both IDs and random choices for 50,000 cycles. It checks the check
vectors and the invariant vectors with the concurrent assertions of
``cld_rob_formal_sva``, together with the reorder buffer's own assertions.

Not covered
~~~~~~~~~~~

- Read and write packets on one VC at the same time are not proved, only
  simulated.
- The write proof runs at four entries. Eight entries, as in the other
  tasks, are checked for writes only by the Verilator run.
- Two chunks of one ID returning in reverse order while a second ID is
  active are not proved, because ``read_ids`` stops at depth 8.
- Tile reset (flush and burst cut) is not covered.
- There is no bounded liveness check, so a response held back forever is
  found only by the Verilator run.

Stream receiver
~~~~~~~~~~~~~~~

The harness ``cld_stream_rx_formal`` places ``cld_ni_stream_rx`` with two
receive contexts and four slots, set through its ``FLOWS`` and ``SLOTS``
parameters. The shipped build keeps the eight flows and 64 slots of
``cld_pkg``. The harness is the network on the ejection link and the
register block, and it takes the receive words and credit packets. The RAM
stand-in of the reorder buffer proof keeps the low byte of every bank word.
Each body flit carries a tag naming its flow, the low three bits of its
sequence number and its word, and the harness sets the keep field of every
word from the same three values, so the word seen at the receive port tells
the harness which packet and word it came from.

.. list-table:: Assumptions of the stream receiver harness
   :header-rows: 1
   :widths: 25 75

   * - Subject
     - Assumption
   * - Contexts
     - Enable, source, base, window size and the sender's window are free
       constants chosen during reset. A window is 1, 2 or 4 slots and lies
       inside the slots, the sender's window is no larger, and the windows
       and sources of enabled flows differ. The register block writes the
       window of flow 0 in the first cycle after reset and that of flow 1
       in the second, and a flow is enabled from its write on. Sequence
       numbers are not written.
   * - Senders
     - A flow's sender sends any sequence number for which it holds a window
       credit and that it has not yet sent. It starts with its window and
       gets credits back from the credit packets the receiver sends. A
       sequence number four ahead of a packet whose last word has not yet
       left the receive port waits for it.
   * - Network
     - Packets of a flow arrive in any order, on any of the three request
       VCs. A packet has one to four data words, or is an abort packet of
       one flit, with free frame-end and single marks. Packets of different
       VCs interleave, one flit per cycle, and a flit is sent only with a
       link credit, starting from four per VC. Stray data packets come from
       a source that no context knows, and credit packets with free fields
       arrive on the response VCs.
   * - Endpoint and injector
     - The receive port is ready and the credit packet is taken by free
       choice. The endpoint side is never in reset.
   * - Reset
     - Reset is asserted in the first cycle only, and registers without a
       reset start at zero.

.. list-table:: Stream receiver properties
   :header-rows: 1
   :widths: 25 75

   * - Vector
     - Property
   * - ``word_unknown``, ``word_early``
     - Every receive word belongs to a known flow and is the next word of
       that flow in sequence order, and it leaves only after its whole
       packet has arrived. No word leaves twice and none is invented.
   * - ``word_wrong``
     - The word carries its data and keep field, and its last, single and
       error marks follow the packet header. An abort packet gives one word
       with keep zero and error and last set.
   * - ``word_interleave``
     - Once a frame has started at the receive port, no word of another flow
       leaves before its last word.
   * - ``discard_wrong``
     - A packet is refused exactly when it is a stray one, so no packet of a
       flow is lost by refusal.
   * - ``credit_wrong``, ``window_spare``
     - A credit packet comes from this endpoint and goes to a flow's source
       or, with one credit, to the source of a refused packet. A flow gets
       back no more credits than its window and only for packets that have
       arrived, so no packet is sent without a free slot reserved for it.
   * - ``link_spare``
     - No link credit is returned for a VC beyond the four it holds,
       including the held credits of refused heads.
   * - ``return_wrong``
     - An arriving credit packet is passed to the transmit side in the next
       cycle with its source and count.
   * - ``slot_outside``
     - An accepted head is placed in a slot inside its flow's window. The
       harness reads the slot inside the receiver, because a misplaced
       packet shows at the receive port only when a reader reaches its
       slot or another packet lands on it.

The task ``window`` proves ``slot_outside`` for every reachable state by
k-induction with ``smtbmc yices``. The check is inductive on its own: an
accepted head was matched one cycle earlier to an enabled flow whose window
has been written, its slot is that flow's base plus the sequence number
masked by the window size, and base and size stay fixed after reset. The
task runs the base case to depth 11, so a design that breaks the check gives
a trace rather than an undecided induction.

The task ``order`` checks the other vectors with ``abc bmc3`` to depth 11,
steps 0 to 10, and the task ``reach`` covers, with ``smtbmc yices`` to the
same depth, the cases below.

.. list-table:: Stream receiver covers
   :header-rows: 1
   :widths: 70 30

   * - Cover
     - First reached
   * - A refused packet's credit packet leaves
     - Step 4
   * - Every slot of a four-slot window holds a packet
     - Step 7
   * - Credits have come back to both flows
     - Step 10
   * - Two packets of one flow arrive in reverse order and leave in order
     - Step 10

A full four-slot window in which no packet is an abort packet is first
reached in step 11, one step past the depth, as a cover run to depth 12
showed. The full window at step 7 contains abort packets, which take a slot
each like any other packet. Step 10 of ``order`` took about six times as
long as step 9, so depth 12 would take several minutes.

The order, credit and refusal vectors have no full proof. Two runs of
``abc pdr`` were made on them, one of about five minutes on the earlier
harness and one of seven minutes on this one, and each had settled one of
the nine assertions when it was stopped. No invariants were written for
these vectors.

The Verilator run ``cld_stream_rx_formal_tb`` drives the harness for twenty
episodes of 10,000 cycles, each with new contexts drawn during reset, and
checks the vectors with the concurrent assertions of
``cld_stream_rx_formal_sva``, together with the receiver's own assertions.

Times of the interface proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Times of the interface formal jobs
   :header-rows: 1
   :widths: 40 34 13 13

   * - Task or simulation
     - Engine and mode
     - Wall
     - Processor
   * - ``formal_iface/cld_rob/read``
     - ``abc bmc3``, depth 11
     - 47 s
     - 21 s
   * - ``formal_iface/cld_rob/read_ids``
     - ``abc bmc3``, depth 8
     - 35 s
     - 15 s
   * - ``formal_iface/cld_rob/write``
     - ``smtbmc bitwuzla``, k-induction
     - 59 s
     - 30 s
   * - ``formal_iface/cld_rob/reach``
     - ``smtbmc yices``, cover, depth 11
     - 36 s
     - 15 s
   * - ``formal_iface/cld_stream_rx/window``
     - ``smtbmc yices``, k-induction
     - 7 s
     - 5 s
   * - ``formal_iface/cld_stream_rx/order``
     - ``abc bmc3``, depth 11
     - 84 s
     - 50 s
   * - ``formal_iface/cld_stream_rx/reach``
     - ``smtbmc yices``, cover, depth 11
     - 27 s
     - 16 s
   * - ``formal_iface/sim/cld_rob_formal_tb``
     - Verilator
     - 69 s
     - 46 s
   * - ``formal_iface/sim/cld_stream_rx_formal_tb``
     - Verilator, build from ``ccache``
     - 2 s
     - 1 s

The times come from one run of ``make formal`` limited to the interface
folder (``FORMAL_FOLDERS=dv/formal_iface``, ``FORMAL_JOBS=2``), which took
190 s, while layout and other proof runs kept the load of the machine near
twenty, so wall times are about twice the processor times. On the same
machine at a load near two, the single reorder buffer task of depth 9 that
these tasks replace took 24 s of processor time, and the stream receiver
tasks ``order`` and ``reach`` at depth 12 took 36 s and 12 s. The loads
differ, so the figures compare only roughly. The reorder buffer tasks now
take 81 s of processor time against 24 s, mostly for the write induction and
for the depth that reaches the reverse-order case, and the stream receiver
tasks 71 s against 48 s.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

Each proof was run once against a copy of the RTL with a deliberate test bug,
to show that it can fail. The patches are in the ``faults`` folder of each
proof folder, and ``dv/formal_mesh/run_faults.sh <folder>`` applies each to a
copy under the build folder and runs the proof, which must fail. These runs
are not part of ``make formal``.

When a proof of these harnesses fails, the solver reports the failed
assertion and its step, but the trace is not written. On the interface
harnesses ``yosys-witness`` fails to convert it, and SymbiYosys then ends
with ERROR rather than FAIL. Either status fails ``make formal``, and the
script counts a reported failed assertion as caught. It names the assertion
by its source line. The mesh rows of this script are listed under Planted
faults.

The rows below come from runs of every interface patch against every proof task of its
unit on the current harnesses, as ``dv/formal_iface/faults/faults.txt``
lists them. The runner therefore ends with four misses, each by a task that
does not check the faulty part, as the table says. An interface step is the
step whose state breaks the check. The induction tasks ``window`` and
``write`` run on ``smtbmc`` and end with FAIL.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 25 40 35

   * - Patch
     - Bug
     - Result
   * - ``slot_dropped.patch``
     - A read reservation does not mark its slot busy.
     - Caught in step 2 by ``slot_reused`` in ``read`` and ``read_ids``.
       ``write`` holds reads off and passes.
   * - ``list_swapped.patch``
     - A reservation becomes the head of its ID's list even when the list is
       not empty, which swaps the order of responses.
     - Caught in step 7 by ``r_early`` in ``read`` and ``read_ids``, through
       the read list, and in step 3 by ``wr_list_wrong`` in the base case of
       ``write``
   * - ``frame_lock_ignored.patch``
     - The stream receiver's flow picker ignores the frame lock of the
       receive port.
     - Caught in step 9 by ``word_interleave`` in ``order``. ``window``
       passes.
   * - ``refused_credit_returned.patch``
     - The stream receiver returns the link credit of a refused head at
       once, besides returning it when the refused entry leaves.
     - Caught in step 5 by ``link_spare`` in ``order``. ``window`` passes.
   * - ``window_ignored.patch``
     - The stream receiver places a packet at ``base + seq`` without the
       window mask, so a packet past the first round of a window smaller
       than the slots lands outside it.
     - Caught in step 9 by ``slot_outside`` in the base case of
       ``window``, on a packet whose sequence number is past its window.
       ``order`` passes to depth 11, because the misplaced packet shows at
       the receive port only when a reader reaches its slot.
