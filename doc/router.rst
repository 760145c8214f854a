Router
======

Each live node of the mesh holds one ``cld_router``. It has five ports (north,
east, south, west and local), six virtual channels (VCs) of four flits on each
input port, and a two-stage pipeline followed by a one-cycle link. Routing is
table driven and one hop ahead: every router keeps its own table and a copy of
each neighbour's table, and it sends each head flit with the route that the
next router will use. ``cld_mesh`` places one router at every live node and
wires the links, the access points and the configuration bus.

The router is built from these units:

.. list-table:: Router units
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Contents
   * - ``cld_input_unit``
     - Input register, one four-flit FIFO per VC with a register of the
       control that stage 1 reads, empty-buffer bypass, per-VC state and the
       credit return register
   * - ``cld_route``
     - Own table, four neighbour copies, configuration endpoint, route
       resolution at the input, lookahead read and output VC selection
   * - ``cld_vc_alloc``
     - Output VC state (holder and credits) and one arbiter per output VC
   * - ``cld_sw_alloc_xbar``
     - Input-first switch allocation, crossbar selects, crossbar and output
       registers, for 2 to 6 ports
   * - ``cld_arb_bank``
     - A set of priority-then-age arbiters of equal size that share their
       logic, one per slice, used by both allocators

Ports
-----

.. list-table:: ``cld_router`` parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``CldDefaultCfg``
     - Build configuration. The router uses only the mesh width.
   * - ``flit_t``
     - ``cld_flit_t``
     - Link flit with its route sideband
   * - ``credit_t``
     - ``cld_credit_t``
     - Credit return (valid, VC and the allocation reports)
   * - ``TABLE_NODES``
     - 64
     - Entries of the own table and of each neighbour copy. Only the reduced
       layout build uses fewer, and an entry past the table reads as zero
       (invalid for both classes).

.. list-table:: ``cld_router`` ports
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - Network clock and active-low asynchronous reset
   * - ``node_id_i``
     - in
     - Strap. Node id of this position (y times mesh width plus x).
   * - ``port_present_i[4:0]``
     - in
     - Strap. Ports that lead to a router or a region. Local is always set.
   * - ``port_region_i[4:0]``
     - in
     - Strap. Directional ports that face a region (access points).
   * - ``in_flit_i[p]``, ``in_credit_o[p]``
     - in, out
     - Input link of port ``p`` and its credit return
   * - ``out_flit_o[p]``, ``out_credit_i[p]``
     - out, in
     - Output link of port ``p`` and the credits coming back
   * - ``cfg_req_i``, ``cfg_rsp_o``
     - in, out
     - Configuration bus. The response is registered.
   * - ``dest_valid_o[63:0]``
     - out
     - Request-valid bit of every entry of the own table
   * - ``idle_o``
     - out
     - Registered idle status for the drain handshake
   * - ``route_err_o``
     - out
     - One-cycle report of a sunk packet

Port numbers are those of ``cld_pkg``: 0 north, 1 east, 2 south, 3 west and
4 local. Inputs on an absent port are ignored. A flit there is dropped, gets no
credit and raises no error, and credits and allocation reports there are
ignored, so the value on such a port does not matter (the mesh ties it to
zero). No flit or credit is ever sent on an absent port.

Links and credits
-----------------

A link carries one flit per cycle. The flit has ``valid``, ``vc``, ``head``,
``tail``, the route sideband and a 256-bit payload. Bits [8:0] of a head
payload are the destination endpoint (node in [5:0], port in [8:6]). The rest
of the payload is not looked at. The class of a packet is given by its VC,
never by its header.

.. list-table:: Virtual channels
   :header-rows: 1

   * - VC
     - Class
     - Kind
   * - 0
     - request
     - escape
   * - 1
     - request
     - adaptive
   * - 2
     - request
     - express
   * - 3
     - response
     - escape
   * - 4
     - response
     - adaptive
   * - 5
     - response
     - express

.. list-table:: Route sideband (``cld_route_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``escape``
     - Escape port at the next router, or the destination port when the next
       router is the destination
   * - ``adaptive``
     - Adaptive port mask at the next router (bit 0 north to bit 3 west), zero
       when the next router is the destination
   * - ``unroutable``
     - The next router has no valid entry for this destination and class
   * - ``due``
     - Express schedule stamp: the cycle, counted by the receiving router,
       in which the head would be in its input register at zero load

The route sideband is only meaningful on head flits. It is ignored on the
local and access-point input ports, because the router reads its own table for
flits that enter there.

Every receiver of a link holds four flits per VC and returns one credit
(valid and VC) for every flit it frees, at most one per cycle. A sender counts
credits per VC from 4 after reset and never sends a flit without one. The
router returns the credit from a register in the cycle after the flit is
granted, which is the cycle in which the flit leaves its buffer. On links
between routers the credit return also carries the allocation reports of the
adaptive VCs (VC allocation, Allocation reports).

Pipeline
--------

.. list-table:: Pipeline per hop
   :header-rows: 1
   :widths: 15 60 25

   * - Cycle
     - Work
     - Register at its end
   * - Stage 1
     - Buffer write or bypass, output VC selection, VC allocation,
       speculative switch allocation, all on control state
     - Credit return, crossbar selects, output VC and lookahead port of
       each input winner, output VC state
   * - Stage 2
     - Buffer read of the granted flit, crossbar, lookahead table read,
       express schedule stamp
     - Output register (flit and next-hop route), buffer read slot and
       level
   * - Link
     - Wire only
     - Input register of the next router

Stage 1 works on control state only. Each VC presents the head, tail and
route of its front flit from a front register, or from the input register
when the flit is bypassed. The payload is never read in stage 1. A switch grant loads the credit return
register of the input unit with the granted VC, the crossbar select of the
output, and the output VC of the flit. It also updates the output VC state
(holder and credit count) in the same cycle. Stage 2 reads the granted flit
from its buffer slot, moves the read slot and the level, and sends the flit
through the crossbar to the output register.

Every arriving flit is written to its VC buffer in the cycle it is in the
input register, whether or not it is granted, so the buffer write depends on
the link alone and a flit granted in stage 1 is in the buffer when stage 2
reads it.

A VC whose flit was granted in the previous cycle has that flit pending. Its
level still counts the pending flit, because the flit leaves the buffer only
in stage 2. Stage 1 therefore presents the next flit of such a VC as its
front, so a VC can be granted in consecutive cycles:

.. list-table:: Front flit seen by stage 1
   :header-rows: 1

   * - Pending flit
     - Buffer level
     - Front
   * - No
     - 0
     - Input register, if it holds a flit of this VC
   * - No
     - 1 or more
     - Buffer entry 0
   * - Yes
     - 1
     - Input register, if it holds a flit of this VC
   * - Yes
     - 2 or more
     - Buffer entry 1

The front register and a flag that marks it valid are loaded at the end of
each cycle with the front of the next cycle, taken from the table above with
the switch grant of this cycle as the pending flit. Both candidate fronts
are built from the buffer entries and the input register before the grant
is known, so the grant only selects between them.

The VC state seen by stage 1 includes the pending flit. A VC whose pending
flit is a tail is idle, so a head right behind a tail is allocated in the
cycle after the tail was granted. A VC whose pending flit is an unroutable
head that is not a tail is sinking. The state register holds the state as
stage 1 sees it. It is set to active by a VC grant, and a switch grant of a
tail or of an unroutable head sets it to idle or sinking for the next cycle,
also when the same VC was granted its output VC in this cycle.

A head requests its output VC and the switch in the same cycle. A
speculative switch grant of a best-effort head is used only if VC
allocation grants the same head in that cycle. An express head takes part
in output arbitration only when VC allocation grants it its output VC in
that cycle (Switch allocation). At zero load both succeed on every hop.

Zero-load latency is counted from the cycle a head is valid in the source
interface's injection register (on ``local_in_flit_i`` or ``ap_in_flit_i``) to
the cycle it is valid in the destination interface's ejection register, one
cycle after it is on ``local_out_flit_o`` or ``ap_out_flit_o``. A route of h
router-to-router links takes exactly 3h+4 cycles.

Credits are counted at the grant. The count that allocation sees is lower
by one from the cycle after the switch grant, and the receiver returns the
credit from its credit register in the cycle after its own grant, which is
the cycle in which it reads the flit from the buffer. The counter register
itself is charged one cycle after the grant from a register of the sent
flit, and allocation takes the pending charge off its value. The credit loop is five cycles (grant,
crossbar, link, downstream grant, credit wire), so one VC alone carries at
most four flits in five cycles.

Routing tables
--------------

The own table has one entry per destination node (64 entries), laid out as
``cld_table_entry_t``. Every entry resets to zero, which makes every
destination unroutable until software writes the tables.

.. list-table:: Table entry
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - Request valid
   * - [3:1]
     - Request escape port
   * - [4]
     - Response valid
   * - [7:5]
     - Response escape port
   * - [11:8]
     - Adaptive mask (bit 8 north, 9 east, 10 south, 11 west)

The router decodes configuration-bus accesses to its own node at offsets
0x000 to 0x0FC, where offset 4d holds the entry of destination d. It answers
every such access one cycle after it sees the request, with ack set, err clear,
and the entry in rdata[11:0] on a read (rdata is zero on a write). A write to
node n is also taken, in the same cycle and without an answer, by every router
that has n as a neighbour, into its copy of n's table. Accesses to other
offsets or nodes get no answer from the router. The router does not check
drain itself, because the configuration block refuses table writes unless the
network is drained.

``dest_valid_o[d]`` is the request-valid bit of the own entry for destination
d.

Route resolution
~~~~~~~~~~~~~~~~

For a flit entering on a router-to-router port, the route comes from the link
sideband. For a flit entering on the local port or an access-point port, the
router reads its own table between the input pins and the input register. At
the destination node the route is the header's destination port with an empty
adaptive mask.

In stage 2 the router reads, for each head that it takes from a buffer, the
entry for its destination in the copy of the chosen output port's neighbour,
and puts the result in the route sideband. The read runs beside the crossbar
and lands in the output register with the flit, so an unroutable mark reaches
the next router in the same cycle as the head. If that neighbour is the
destination node, the sideband carries the destination port and an empty
mask. Flits sent to the local port or an access point carry a zero route.

Unroutable packets
~~~~~~~~~~~~~~~~~~

A head is unroutable at a router when any of these holds:

- the entry is invalid for the packet's class (found by the lookahead read
  one hop earlier, or by the own-table read at the local and access-point
  inputs);
- the escape port or a port of the adaptive mask is absent;
- the node is not the destination and the escape port or an adaptive port
  faces a region, or the escape port is local;
- the node is the destination and the destination port is neither local nor
  a port that faces a region.

The router where the entry applies sinks the packet. It consumes every flit of
the packet at one per cycle, returns their credits, and reports the head on
``route_err_o`` for one cycle.

.. list-table:: Route error report (``cld_route_err_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - One-cycle pulse three cycles after the head was on ``in_flit_i``, which
       is two cycles after it was in the input register. This is the cycle in
       which a routable head would have reached ``out_flit_o``.
   * - ``node``
     - This router
   * - ``in_port``
     - Input port of the packet
   * - ``dst``
     - Destination endpoint from the head
   * - ``rsp_class``
     - 1 for a response VC

At most one unroutable head is sunk per cycle, so every one is reported. Body
flits of a sunk packet are consumed without a report.

Flits on VC 6 and 7
~~~~~~~~~~~~~~~~~~~

The ``vc`` field has three bits, but only VC 0 to 5 exist. No source in this
design sends on VC 6 or 7, because the interfaces inject on fixed VCs and VC
allocation grants only existing VCs. Such a flit can therefore only come from
a fault on the link or from a sender outside the design at the ``cld_mesh``
ports.

A router drops every flit on VC 6 or 7 that arrives on a present port, head or
body, in the cycle it is in the input register. The flit is written to no
buffer, changes no VC state, leaves on no output and does not hold ``idle_o``
low. No credit is returned for it, because a sender keeps credit counts for VC
0 to 5 only and a credit naming VC 6 or 7 would have no count to go to.

Each such flit is reported on ``route_err_o`` three cycles after it was on
``in_flit_i``, as an unroutable head is. ``in_port`` names its input port, ``dst`` holds payload bits [8:0]
whether or not the flit is a head, and ``rsp_class`` is 1. One report leaves
per cycle. When a head is sunk in the cycle such a flit is in the input
register, only the head is reported. Otherwise the lowest-numbered port with
such a flit is reported, and the others of that cycle are dropped without a
report.

The router tests ``bad_vc``, ``bad_vc_access_point`` and ``bad_vc_edge`` send
such flits on free inputs among random traffic, then on every present input
in one cycle, then beside an unroutable head. They check that the other
traffic is delivered, that no credit comes back for such a flit and that
exactly the reports above appear, each at its cycle.

Output VC selection
-------------------

Every waiting head requests at most one output VC per cycle. Escape and
express heads always request their own kind of VC, in their own class, on the
escape port. A packet therefore never leaves the escape VCs once it has entered
them, and express traffic only uses escape routes.

An adaptive head considers the ports of its adaptive mask. At the destination
the mask is empty and the head considers the adaptive VC of the ejection port
(local or access point) instead. A port qualifies when its adaptive VC is
grantable and has a credit. The head then:

1. requests the adaptive VC of the qualifying port with the most credits.
   A tie goes to the lower or the higher port number, as the input port's
   preference bit for that cycle says;
2. requests the escape VC on the escape port at once when it considers no
   port at all, which happens only with an empty mask away from the
   destination;
3. waits otherwise. Once the head has been at the front of its VC without an
   output VC for the escape patience (``cfg_req_i.patience``, 16 after reset),
   it requests the escape VC in every cycle in which no port qualifies.

A head therefore waits out the patience whether its considered adaptive VCs
are held by other packets, wait for an allocation report or have no credit.
The wait count runs in every cycle in which the head is at the front of its
VC without an output VC, also in cycles in which it asked for a qualifying
adaptive VC and lost VC allocation to another input. A head that has waited
for the patience or longer therefore falls back in the first cycle in which
no port qualifies. The count is cleared when the head is granted. A granted
head keeps its output VC until its tail has been sent and never falls back
afterwards.

The patience must cover the shortest time for which one packet keeps an
adaptive VC on a router link from the next head. A five-flit packet granted
in cycle 0 sends its tail in cycle 5, and the VC qualifies again in cycle 6
(VC allocation, Allocation reports). A head that waits for it from cycle 0
has a wait count of k in cycle k, so it takes the VC in cycle 6 with any
patience of 6 or more and falls back in cycle 5 with a patience of 5. Smaller
values are accepted and make heads fall back earlier. The reset value, 16,
gave the lowest fall-back share and the best backlogged throughput in the
patience sweep of the saturation measurement (:doc:`verification_mesh`,
Escape patience).

The preference decides every choice between two qualifying ports with equal
credits. The preference bits come from a 16-bit LFSR (x^16 + x^14 + x^13 +
x^11 + 1, reset to ``0xACE1``) that steps every cycle. Input port p takes bit
3p, inverted when the node id has odd parity. Each input port therefore
splits its ties about evenly between two ports, and two heads of one router
that meet the same choice in one cycle tend to split. The table builder keeps
at most two ports in a mask, so no three-way tie occurs with the default
tables.

Whether a port qualifies is decided on the grantable and credit flags of the
current cycle, which VC allocation uses too. The output VC state keeps both
flags in registers loaded with the state of the next cycle. The ranking by
credits uses the counts of the previous cycle, so a stale ranking can pick
the port with fewer credits but never a port that cannot be granted.

VC allocation
-------------

One age arbiter per output VC grants among the input ports that request it,
and the oldest request wins. Only input VCs of the same class and kind can ask
for an output VC, with one exception. An escape output VC hears both the escape
VC of an input port and the adaptive VC of that port falling back. When both
ask for the same escape VC in one cycle, the port offers the one that was not
served at their last meeting, so each input port presents at most one
requester per output VC. Express and best-effort heads never ask for the same
output VC, so the express priority is applied in switch allocation only.

Arbitration bounds the wait of a head whose output VC is fixed. Count the
cycles in which an escape or express head at the front of its VC requests an
output VC that is free and has a credit. An escape head is granted by the
tenth such cycle, because each of the other four input ports wins the VC at
most twice before it, once for its escape head and once for its adaptive head
falling back. An express head is granted by the thirteenth such cycle. Its
lateness grows by one in every cycle it waits, so within eight cycles it
reaches the top level of the express schedule (below), where age decides and
each of the other four ports wins the VC at most once before it. The bound
assumes that the head is less than 248 cycles late when it arrives.

The arbiters of all 30 output VCs have the same size, so they are built as one
``cld_arb_bank`` with an age bit per output VC in each pair of input ports.
This keeps the router small to elaborate. An output VC is grantable as
follows:

.. list-table:: Grantable output VCs
   :header-rows: 1

   * - Output VC
     - Grantable when
   * - Escape, express
     - Free. The VC is held from the head being granted to the tail being
       sent, and credits keep the next packet out of a full buffer.
   * - Adaptive, router-to-router link
     - Free with a credit, and either all four credits are back or every head
       sent on the VC has been reported by the downstream router
   * - Adaptive, local or access-point link
     - Free

An adaptive VC on a router link can thus be granted to the next packet while
the downstream buffer still holds flits of the previous one, as long as that
packet's head has been allocated onward there. Ejection links need neither
condition, because their receivers consume every packet without routing it
further.

Allocation reports
~~~~~~~~~~~~~~~~~~

A router reports, on every input port that faces a router, when the head at
the front of each adaptive input VC is allocated its next output. The report
is the bit of the packet's class (``report[0]`` request, ``report[1]``
response) in the credit return of that input port.

.. list-table:: Report timing at the downstream router
   :header-rows: 1
   :widths: 50 25 25

   * - Allocation of the head
     - Report register loaded
     - Report on the link
   * - VC grant in cycle t of the adaptive or escape VC of a router-to-router
       port or of the local port
     - end of cycle t
     - cycle t+1
   * - VC grant of either VC of an access-point port, tail switch-granted in
       cycle u
     - end of cycle u
     - cycle u+1
   * - Unroutable head switch-granted into the sink in cycle t
     - end of cycle t
     - cycle t+1

The report is loaded into the credit return register together with the
credit of any flit granted in the same cycle. It can come with or without a
credit, and with a credit of another VC. A report is never later than the
credit of its packet's tail, because a head is granted its VC no later than
its switch grant and an access-point allocation is reported with the tail's
own credit. Reports are sent as zero on the local and access-point ports, and
the router ignores the report bits on credits from those ports.

An allocation to an access point is reported only with the tail, because a
target interface can stop taking flits for a long time (for example with
every tracking entry in use). A transit head granted behind such a packet
could neither move nor fall back to escape. The rule protects the adaptive
VCs only. A packet for an access point that has fallen back to escape holds
the escape buffer it waits in, and transit packets on that escape VC wait
behind it for as long as the region stalls. In the memory build the local
port always drains, because the reorder buffer reserves space before a
request is issued. In the stream build a refused packet keeps an ejection
buffer of the local port until its receiver has formed the credit packet
that answers it (:doc:`stream`). A transit head granted behind a local
packet that waits for such a buffer waits with it, until the receiver has
formed those credit packets.

The upstream router keeps, for each adaptive output VC on a router link, the
number of heads sent on it less the reports received. At most one head per
VC is unreported, because a second head is granted only after the first has
been reported or after all credits are back, and a report is never later than
the last credit. The count is therefore one bit. It is set by the switch grant
of a head on the VC and cleared by a report of the VC's class on that port's
credit return. A report in the cycle of a new head's switch grant belongs to
the head before it, so the bit is then set.

Take routers U, D and E in a line and five-flit packets on the request
adaptive VC from U through D to E, with no other traffic. The head of P1 is
granted at U in cycle 0, and P1 sends four flits in cycles 0 to 3. D grants
the head in cycle 3, so its report and its credit are on the link in cycle 4
and in U's state in cycle 5. P1's tail leaves U in cycle 5 on that credit.
The VC is free and reported in cycle 6, and the head of P2, right behind P1's
tail in U's input VC, is granted in cycle 6. P2 sends flits in cycles 6, 7
and 8 on the credits of P1's second to fourth flits, and then waits for the
credit of P1's tail, so its last two flits leave in cycles 10 and 11. The
report never holds the stream back, and one adaptive VC alone streams at the
limit of the credit loop, four flits in five cycles (0.8 flit per cycle), at
every hop. Two active VCs fill a link.

Shorter packets are held back by the report. A packet of one to four flits
granted in cycle 0 has sent its tail by cycle 3, but the VC is grantable
again only in cycle 5, when the report and the head's credit are back. One
adaptive VC on a router link therefore carries at most one packet of up to
four flits every five cycles, and a stream of one-flit packets from one
input through one adaptive port gets 0.2 flit per cycle. A head behind such
a packet waits at most four cycles, less than the reset patience, so it does
not fall back. This does not limit the interface bandwidth case, in which
one tile issues a read request about every 6.4 cycles.

Deadlock freedom and the length limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the report rule a head could be granted into a buffer behind another
packet's tail, where it could neither reach the front nor fall back to
escape, and a ring of such packets deadlocks. Only the packet at the front of
a buffer can have been allocated, so when a head is granted under the report
rule the downstream buffer holds the flits of one packet that is already
allocated onward, or nothing. Along a chain of packets that each wait behind
the next, the grant times strictly fall, so the chain cannot close on itself.
It ends at a head at the front of its buffer, which can take escape, or at a
packet on escape or being consumed, which drains because the escape routes
of each class have an acyclic dependency graph of their own and a packet
never leaves escape. The two classes share no VC, so their escape routes may
differ, and the default tables give them different routes where that lowers
the busiest link.

The argument needs every packet to be at most the buffer depth plus one
(``cld_pkg::MaxPacketFlits``, five flits), and it needs the credit term of
the grant. An adaptive VC on a router link is granted only with a credit,
so an allocated head always moves into the next buffer, and the rest of a
packet of at most five flits then fits in the buffer it leaves. A packet
therefore never holds two full buffers. Without the credit term a ring of
six routers with packets of four and five flits can fill every buffer with
no head at a front, so that condition is kept in VC allocation itself and
not only in port selection.

Every packet of this design is at most five flits (a header and at most four
data flits). Senders at the ``cld_mesh`` ports must keep to this limit. The
router does not enforce it, and a longer packet on an adaptive VC can
deadlock the network. The message model of the rule (``make model``) finds
such a deadlock with packets of the buffer depth plus two flits. The router's assertions flag such a packet in
simulation.

Switch allocation
-----------------

Switch allocation is separable and input first. Each input port picks one of
its VCs, then each output port picks one of the input ports that chose it. A
VC requests the switch when its front flit has a credit for its output VC. A
waiting head requests it only when the output VC it asks for in that cycle is
grantable and has a credit, so a head that waits for a held VC never takes
the input port from the other VCs. Both stages
rank requests in this order, with the oldest winning within a rank:

1. express flits of a packet that holds its output VC, and express heads 8
   or more cycles late;
2. express heads 4 to 7 cycles late;
3. express heads less than 4 cycles late;
4. best-effort flits of a packet that holds its output VC, and flits of a
   packet being sunk;
5. speculative best-effort heads.

An express head requests its output port in the output arbiter only in a
cycle in which VC allocation grants it its output VC. The input arbiter
still hears it whenever that VC is grantable and has a credit. At most one
express head of each class therefore reaches an output arbiter in a cycle,
and it already holds its VC, so the output arbiter's choice is always sent.
Among the express heads of one class at one output, the age order of the VC
arbiter alone decides, and the switch never reverses it. An output that
several inputs contend for with single-flit express packets of both classes
sends an express flit in every cycle. With one class alone the output sends
four express flits in five cycles, the limit of the credit loop. An express
head that wins its input arbiter but not its output VC sends nothing from
its input port in that cycle, as a speculative head that loses VC
allocation does, and it keeps its place in the input arbiter.

The VC arbiter does not know the input arbiter's choice. When an input port
has express heads of both classes waiting for different outputs, the VC
arbiter can grant the one that its input arbiter passes over. That head
holds its output VC without being sent, so no other express head of its
class can use that output in that cycle, and the output can send nothing.
The head is sent in a later cycle on the top rank.

An arbiter's age order is only updated by a grant that is used. A best-effort
flit therefore never wins an input or output arbiter against an express flit.
Because the allocators are separable, a best-effort flit can still take an
output while an express flit that has a credit for it waits, in two cases:

- the other express VC of the same input port won the input arbiter, because
  an input port sends one flit per cycle. That flit is sent, or it loses its
  own output to an express flit of another input.
- the express VC of that output was granted to an express head of another
  input that lost its own input arbiter in that cycle. That head holds the
  VC and is sent in a later cycle.

An express flit that is the only express candidate of its input port and of
its output VC is never passed by a best-effort flit.

Express schedule
----------------

Express heads that meet at a router are served by how late they are against
their zero-load schedule, so a packet that has lost cycles upstream is not
made to lose more. Every router counts cycles in an 8-bit counter that is
cleared by reset. The whole mesh shares one reset, so all counters agree. A
head that enters on the local port or an access-point port gets ``due`` set to
the cycle in which it is in the input register. A head sent on a router link
carries ``due`` plus 3, the cycle in which it reaches the next input register
at zero load. The addition is made in stage 2 beside the lookahead read.

In stage 1 a waiting express head has the lateness ``now - due`` (modulo 256).
The head is ranked on one of three levels: 8 cycles or more, 4 to 7, and less
than 4. The VC arbiters of the
express output VCs and both switch arbiters serve the highest level first and
the oldest request within it. Every express packet has the same 12 cycles
between its zero-load latency and the express bound, so the latest packet is
the one with the least slack left. Lateness does not change the zero-load
latency, and best-effort traffic still ranks below every express flit.

Lateness ranks heads only. Every flit of an express packet that already
holds its output VC ranks on the top level, beside the heads 8 or more cycles
late, and age decides between them. A body flit therefore never ranks by a
stamp it does not carry, and it cannot be passed for longer than the age
order allows.

A head is never ahead of its schedule, so every lateness from 8 to 255 ranks
on the top level. A head that is 256 cycles late or more wraps, and it ranks
as on time until it is 8 cycles later again. It is still delivered.

Idle and drain
--------------

``idle_o`` is set one cycle after the input registers and all VC buffers are
empty and every output VC is free with four credits. A VC with all four
credits back has no unreported head, so the allocation reports add nothing to
this condition. The drain handshake of the configuration block ANDs it over
all nodes.

Reset
-----

Reset clears the control state of the router: the valid, VC, head and tail
fields of the input and output registers, the credit return registers with
their report bits, the crossbar selects and the output VC of each input
winner, the buffers' pointers, the VC states, the credit counters (to 4), the
unreported-head bits (to 0), the grantable and credit flags of every output
VC (to 1), the arbiters, the escape patience (to 16), the cycle counter of the
express schedule, the head and tail marks of the buffer
entry controls, and the tables. The other fields of those registers, the
routes of the buffer entry controls and the VC buffer entries are not reset,
because they are read only together with a valid bit, a select or a buffer
level that is. A router that leaves reset therefore routes nothing until its tables are
written. The whole mesh shares one reset, and the
network interfaces are reset with it, so credits on both ends of every link
start full together and no report is outstanding.

Mesh
----

``cld_mesh`` places a ``cld_router`` at every node that is not under a region
and straps it with its node id, ``port_present`` and ``port_region`` from
``cld_pkg``. One router module therefore serves every position.

.. list-table:: ``cld_mesh`` ports
   :header-rows: 1
   :widths: 35 10 55

   * - Port
     - Dir
     - Meaning
   * - ``local_in_flit_i[n]``, ``local_in_credit_o[n]``
     - in, out
     - Injection link of the tile at node n
   * - ``local_out_flit_o[n]``, ``local_out_credit_i[n]``
     - out, in
     - Ejection link of the tile at node n
   * - ``ap_in_flit_i[a]``, ``ap_in_credit_o[a]``
     - in, out
     - Link from access point a into its router
   * - ``ap_out_flit_o[a]``, ``ap_out_credit_i[a]``
     - out, in
     - Link from the router to access point a
   * - ``node_rst_ni[n]``
     - in
     - Network reset of the router at node n, from its node stage of the
       configuration tree
   * - ``node_cfg_req_i[n]``
     - in
     - Configuration bus request of the router at node n, from its node stage
       of the configuration tree
   * - ``cfg_rsp_o[n]``, ``dest_valid_o[n]``, ``idle_o[n]``, ``route_err_o[n]``
     - out
     - Per-node outputs of the router at node n

Local ports are indexed by node id, and access points by the global number of
``cld_pkg::ap_index``. Entries of a node under a region drive zero, except
``idle_o``, which is one. Ports at the mesh edge are tied off. Every
router-to-router link is a plain wire from one router's output register to the
next router's input.

Assertions
----------

Every router unit ends with concurrent assertions. Together they check that no
credit count exceeds four and no flit is sent without a credit, that no VC
holds more than four flits in its buffer and input register together, that the
buffer pointers agree with its level, that a granted flit is in its buffer
when stage 2 reads it and the front register matches its buffer entry, that one packet at a time holds an output VC from head to
tail, that no head is interleaved into an open packet on a VC, that every
arbiter grant is one-hot and goes to a requester, that no credit is returned
for an empty VC or on an absent port, and that escape and express heads keep
their VC kind and escape port. For the reuse rule, ``cld_vc_alloc`` checks
that an adaptive VC on a router link is never granted without a credit, nor
while its downstream buffer is not empty and a head sent on it is
unreported, that no report arrives with no head outstanding, and that its
registered grantable and credit flags match the VC state. ``cld_input_unit`` checks that every
packet on an adaptive VC from a router is reported exactly once and no later
than the switch grant of its tail, and that no adaptive packet is longer than
five flits. Checks that apply to every VC are gathered into
one vector per check and asserted once.
