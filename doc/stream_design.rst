Stream interface, network side
==============================

``cld_ni_stream_net`` is the network side of one stream endpoint in the
stream build. Every tile has one behind its tile side (``cld_ni_stream``),
and every access point has one inside ``cld_region_wrap_stream``. It runs on
``clk_noc``, takes 32-byte words from the endpoint side, sends them as
packets to the destination endpoint and puts the packets that arrive for it
back into sequence order. The rules it meets are those of :doc:`stream`.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Contents
   * - ``cld_ni_stream_regs``
     - Endpoint register block, window checks, status bits
   * - ``cld_ni_stream_tx``
     - Destination check, three packet buffers, window credits and sequence
       numbers, injection with per-VC link credits and the express token
       bucket (``cld_ni_net_bucket``)
   * - ``cld_ni_stream_rx``
     - Receive-context match, window check, ejection register and link
       credits, slot fields, flow picker, credits owed, refused-source queue
       and credit packets
   * - ``cld_ni_stream_rx_read``
     - Four ``cld_ram_1p`` banks of 64 by 256 bits, read engine and the
       three-word receive queue

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Network clock and its reset
   * - ``node_id_i``, ``port_i``
     - in
     - Straps: the endpoint's router and port (local for a tile, the
       direction into the region for an access point)
   * - ``tx_word_i``, ``tx_valid_i``, ``tx_ready_o``
     - in, in, out
     - Transmit words. ``peer`` is TDEST and stays stable through a frame.
       ``single`` on a frame's last word is carried to the receiver.
       ``tx_ready_o`` depends on flops only.
   * - ``rx_word_o``, ``rx_valid_o``, ``rx_ready_i``
     - out, out, in
     - Receive words. ``peer`` is the source endpoint, ``error`` marks an
       error beat and ``single`` is set as it was sent on a frame's last
       word.
   * - ``side_reset_i``
     - in
     - Endpoint side in reset, already synchronized. Tied low for access
       points.
   * - ``inj_flit_o``, ``inj_credit_i``
     - out, in
     - Injection link into the router's local or access-point port
   * - ``ej_flit_i``, ``ej_credit_o``
     - in, out
     - Ejection link. A credit goes back in the cycle after every flit except
       the head of a refused packet (see below).
   * - ``dest_valid_i``
     - in
     - Request-class valid bit of every destination in the router's table
   * - ``cfg_req_i``, ``cfg_rsp_o``
     - in, out
     - Configuration bus
   * - ``idle_o``
     - out
     - Drain handshake
   * - ``unroute_o``
     - out
     - One-cycle report of a discarded frame's TDEST
   * - ``irq_o``
     - out
     - Always 0, because the stream build has no stream monitor

Packets
-------

Data packets travel in the request class and credit packets in the response
class. Every packet starts with a ``cld_pkg::cld_stream_header_t`` in the low
bits of its head flit, with the routing fields where ``cld_header_t`` has
them.

.. list-table:: Head flit fields
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [8:0]
     - ``dst``
     - Destination endpoint
   * - [17:9]
     - ``src``
     - Source endpoint
   * - [20:18]
     - ``pkt_type``
     - ``PktStreamData`` or ``PktStreamCredit``
   * - [21]
     - ``express``
     - Sent on the express VC (information only)
   * - [29:22]
     - ``seq``
     - Flow sequence number of a data packet
   * - [36:30]
     - ``credits``
     - Number of window credits that a credit packet returns, 1 to 64
   * - [37]
     - ``frame_abort``
     - Header-only data packet that ends a frame cut by an endpoint reset
   * - [38]
     - ``frame_last``
     - The packet ends its frame
   * - [39]
     - ``last_single``
     - The packet's last word ends its frame with one tile beat, in its low
       half
   * - [41:40]
     - ``word_last``
     - Number of data flits minus one
   * - [169:42]
     - ``keep``
     - TKEEP of the four words, word 0 in the low 32 bits

A data packet is its head flit and one to four data flits of 32 bytes. An
abort packet and a credit packet are one flit each. An abort packet uses a
sequence number and a window credit like any data packet, so it reaches the
receive port in order.

Transmit path
-------------

A word is accepted whenever the packet buffer being filled is free, the
endpoint side is out of reset and no abort packet waits for a buffer. The
first word of a new frame also waits while DRAIN is set, so that a frame
offered after a reset is checked against the flows that software sets up
before it clears DRAIN. The first word of a frame is checked in the cycle it
is accepted. The frame is
good when its TDEST is in a constant table of existing endpoints (a live
node's local port or one of its access points, built from the ``cld_pkg``
topology functions), its node's bit in ``dest_valid_i`` is set, and an
enabled transmit context has that destination. The lowest such context
carries the frame. A bad frame is consumed through its last word without a
buffer write, ``unroute_o`` pulses once with the TDEST and SSTATUS[0] is
set.

Words of a good frame fill one of three 128-byte packet buffers. A buffer is
closed after four words or at the frame's last word and then waits for
injection, while a free buffer fills. Each buffer records the packet's flow
and whether the packet starts its frame, and an age matrix ranks every
closed buffer behind all the others. A buffer may start when:

- its flow has a window credit,
- DRAIN is clear, or the packet does not start its frame, and
- no older full buffer holds a packet of the same flow.

The oldest buffer that may start goes first. A packet that waits for window
credit is thus passed by younger packets of other flows, and two packets of
one flow never pass each other. The rules hold for any buffer count, which is
a local parameter of ``cld_ni_stream_tx``. Three buffers let two of them
alternate between filling and sending while a third waits.

When a buffer closes, the fill pointer moves to the lowest-numbered free
buffer. It rests on a full buffer only while all three are full, and then
moves to the first buffer that leaves. The head flit of the chosen buffer
leaves once its VC has a link credit and, for express, the bucket has a token.

In the cycle the head flit leaves, the flow's credit count drops by one and
its sequence number advances. A flow marked express (TX_FLOW[15]) uses the
request express VC when SCTRL[0] is set and spends one bucket token per flit.
Other data packets use the request adaptive VC, and credit packets use the
response adaptive VC. The link arbiter sends an express data flit first, then
a waiting credit packet, then a best-effort data flit, so flits of different
packets interleave on the link only across VCs. Each of the three VCs has its
own counter of the four router buffers.

A credit packet adds its ``credits`` field to the lowest enabled transmit
context whose destination equals the packet's source.

Receive path
------------

A data head is matched against the eight receive contexts in parallel as it
arrives, before the ejection register. It is accepted when an enabled context
has its source and ``seq - expected``, taken modulo 256, is below the window
size. The packet then lands in slot ``base + (seq & (size - 1))``. Because the
window is a power of two and the sequence number is eight bits wide, two
packets inside one window never share a slot. The ejection register takes
every flit and returns its link credit in the next cycle, so an accepted
packet never makes the router wait on the endpoint.

A packet from an unknown source or outside its window is refused. Its body
flits are dropped, SSTATUS[1] is set, and its source endpoint and VC go into
a 12-entry refused-source queue. The link credit of its head flit is held
while the entry is queued. The router has four ejection buffers on each of the
three request VCs, so at most 12 heads can be held and the queue never
overflows. A refused packet that finds all four buffers of its VC held waits
in the router. This cannot deadlock, because the queue drains through credit
packets in the response class, which every endpoint sinks at once. When an
entry leaves the queue, its link credit joins a per-VC count of credits
waiting for the link. Waiting credits are returned one per cycle in age order
ahead of the credit of an arriving flit, which then waits in turn, so a
saturated ejection link cannot hold a credit back indefinitely.

The header fields of each slot (keep masks, word count, frame end, abort) are
kept in flops, and its data words go into four banks, one per word position,
as in the memory build's reorder buffer. Each request VC has its own record
of the packet in progress, because packets of different VCs interleave at
ejection. A slot becomes ready when its tail flit has been written.

The flow picker considers every enabled flow whose next expected slot is ready
and grants one with an age arbiter. Each flow holds a ready flag for its head
slot, so the arbiter reads flops only. The flag is set when a tail completes
the head slot. On a load it takes the ready bit of the flow's next slot, which
is selected ahead of the grant, or stays clear for a window of one slot, whose
next slot is the one being loaded. A write of RX_FLOW or RX_WINDOW clears the
flag, and in the next cycle it is read again from the new head slot, so the
flow waits one cycle after such a write. Once a frame has started at the
receive port, only its flow is granted until the packet with its last word has
been loaded. Loading a packet frees its slot flag and advances the flow's
expected sequence number. The read engine then reads one word per cycle into
the three-word receive queue. An ejection write has priority over a read of
the same bank, and the read waits one cycle. When the packet's last word has
been read, one credit is owed to its flow.

Each flow's next expected slot is held in a register, so the picker needs
only one slot-flag select per flow and no window arithmetic. The register
changes at the same edge as the expected sequence number, the base and the
size, also when RX_FLOW or RX_WINDOW is written, and the slot after a load is
computed ahead of the grant. The keep masks of a loaded packet are copied
from its slot in the cycle after the load, and the first word takes its mask
straight from the slot. This is safe because a packet only lands on a slot
that is not ready, and the loaded slot is still marked ready at the load.

Each flow also counts its packets from the cycle a head is accepted at
arrival until the read engine has finished the packet. The register block
refuses a write of RX_WINDOW that changes the base or size while the count is
not zero or any data head arrives in the same cycle. A packet therefore never
lands by one window and is looked up by another. The arriving head is not
matched to its flow for this, which keeps the context match off the register
write path.

Credits owed are counted per flow. Whenever the single credit-packet register
is empty, the picker takes a flow that is owed credits and moves its whole
count into one credit packet, so credits are batched whenever injection is
busy. The refused-source queue is a ninth requester of the same age arbiter.
Each of its entries becomes a credit packet of one credit to the refused
packet's source. Entries are not merged, because finding an earlier entry of
the same source would need a search of the queue.

Draining
--------

The interface samples ``cfg_req_i.drain`` into a register. While it is set, no
new frame is accepted or starts. A frame whose first packet has left is
finished, because its receiver keeps its port for that frame and would
otherwise hold every other flow's packets, and their credits, behind it.
Credit packets are never held. ``idle_o`` is registered and is high when DRAIN
has been seen, every enabled transmit context has its full window of credits,
no flow has a frame in progress at injection (a flag per flow, set when a
packet leaves that does not end its frame), no flit is in the injection
register, no credit is owed, the refused-source queue is empty, no link credit
waits and no credit packet waits. Note that DRAINED therefore also waits for
the endpoint side to supply the rest of a frame that has started.

Endpoint reset
--------------

While ``side_reset_i`` is high, ``tx_ready_o`` and ``rx_valid_o`` are low.

On the transmit side, a good frame that was open when the reset came is
ended. Its words already in the filling buffer go out as a packet, and an
abort packet follows. The receiver turns the abort packet into one word with
``keep`` zero and ``error`` and ``last`` set. A frame that was being
discarded is simply forgotten.

On the receive side, the receive queue is flushed and the flow picker grants
any ready flow, whatever frame lock was held. Every packet it loads, including
the one being read, is dropped without a bank read and owes its credit as
usual. A flow whose dropped packet did not end its frame, and the flow that
held the receive port, keep dropping their packets through the end of that
frame, also after the reset. The next frame of every flow is therefore
delivered whole.

Checks
------

Each module ends with concurrent assertions. They cover the handshakes (stable
words while stalled, nothing offered or accepted while the endpoint side is in
reset), link credits never above four and never used up, window credits never
above the window and never returned twice, no new frame started while
draining, no packet buffer overwritten, a strict age order among the full
packet buffers, no packet started ahead of an older one of its flow, no packet
landing on a full slot or on the slot being loaded, a held head slot equal to
``base + (expected & (size - 1))`` in every cycle, a ready flag equal to the head slot's ready bit outside the
cycle after a register write, the packets of one flow leaving in frame order,
no packet count above 65, no slot read before its words arrived, no write into
the slot being read, no overflow of the receive queue or the refused-source
queue, and never more ejection credits held or waiting on a VC than the router
has buffers.

Unit testbench
--------------

The testbench in ``dv/stream_net`` joins two tile endpoints (nodes 0 and 15)
and one access point (node 4, east) of ``CldSmallCfg`` through a link model.
The model returns injection credits after one to three cycles, holds each
packet for a random time, delivers packets to an endpoint in any order,
interleaves flits of different VCs, moves some adaptive packets to the escape
VC and checks the ejection credits. Each endpoint has two transmit and two
receive contexts. The testbench checks every frame against the frames sent on
its flow, one frame at a time per receive port, the window of every flow from
the packets and credits on the links, and at the end that DRAIN leaves every
endpoint idle with an empty network and every flow acknowledged. Outside the
refusal tests, no receiver may drop a packet. You run it with
``BUILD_ROOT=build dv/run_suite.sh stream_net``.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it covers
   * - ``regs``
     - Reset values, read-back, refusal of illegal windows, SSTATUS clear,
       unlisted offsets and other blocks unanswered
   * - ``basic``, ``basic_seed2``
     - Random frames of 1 to 12 words with random TKEEP among all six flows,
       window 16, several sequence wraps per flow with reordering
   * - ``window_1``, ``window_2``, ``window_32``, ``window_64``
     - Window exhaustion and credit return, down to one packet and up to one
       flow per receiver owning all 64 slots
   * - ``express``
     - Every flow express, SCTRL[0] set, bucket at half a flit per cycle
   * - ``bad_tdest``
     - One frame in five to a node under the region, a port that leads to a
       router, a destination without context, an invalid table entry or a
       node past the mesh
   * - ``drain``
     - DRAIN set three times in mid-traffic, no new frame started in any
       flow, idle reached with an empty network, traffic resumed
   * - ``drain_reset``, ``drain_reset_seed2``
     - As ``drain``, with a tile-side reset while the network drains
   * - ``side_reset``, ``side_reset_seed2``, ``side_reset_seed3``
     - Eight endpoint-side resets of a tile in mid-traffic, cut frames ending
       in an error beat, the next frames delivered whole, all credits returned
   * - ``net_reset``, ``net_reset_seed2``
     - Three network resets in mid-traffic, a register read and a frame
       offered in the first cycle after each, flows set up again, every later
       frame delivered
   * - ``discard``
     - Every packet of one flow refused because its source has no enabled
       receive context, while the receiver takes another flow. Each refused
       packet counted, the sender idle after DRAIN, SSTATUS[1] set and
       cleared, then the context enabled and 40 frames delivered on the flow
   * - ``refuse_window``
     - As ``discard``, with an enabled context whose expected sequence number
       keeps every packet outside its window, repaired by loading the
       sender's next sequence number
   * - ``refuse_burst``, ``refuse_burst_seed2``
     - Two sources refused at one receiver, one by a missing context and one
       outside its window on the express VC, while the receiver's credit
       packets are held back until the refused-source queue is full (12
       entries). Then a tile-side reset of one sender inside a frame to that
       receiver, whose abort packet is refused too, and all senders idle
       after DRAIN
   * - ``rewindow``
     - As ``basic``, while every receive window is written 60 times with its
       own value. At least one write must meet a load of its flow, and the
       held head slots are checked in every cycle
   * - ``move_window``
     - As ``basic``, while the window of one flow is moved four times, to
       other bases and between 16 and 32 slots. Each time the receive port is
       first held until four more packets of the flow have arrived, and a
       write of the new window must be refused with the old one read back.
       Then the flow is stopped at its sender until all its credits are back,
       and the write must be taken. A refused write is repeated only when a
       data head of another flow reached the endpoint within four cycles of
       it. The flow then resumes
   * - ``cut_receive``
     - A receiver is reset after the first packet of a three-packet frame has
       reached its port, and the link model holds the other two packets until
       the reset has ended. The rest of the frame must be dropped and the next
       ten frames delivered whole. This kills mutant M37 by design
   * - ``refuse_drain``
     - As ``discard`` with one 64-word frame, whose first refused packet
       sets DRAIN, so the rest arrives while DRAIN is set. In this and the
       other refusal tests a receiver must not report idle from three cycles
       after a refused head reaches it until the credit packet for it has
       left
   * - ``bandwidth``
     - One flow of back-to-back 128-byte frames with 22 cycles of latency
       each way and no reordering

.. list-table:: Measured result
   :header-rows: 1

   * - Case
     - Target
     - Result
   * - ``bandwidth``
     - One 128-byte frame per 6.4 cycles
     - One frame per 6.25 cycles

The result is set by the link credit loop of one VC in the link model (four
flits per five cycles), not by the interface.

Limitations
-----------

- Refused packets are acknowledged one credit packet each, and each holds an
  ejection buffer of the router until its credit packet has been formed, so a
  stream of refused packets slows other packets to the same endpoint.
- A packet that waits for its flow's window credit keeps one of the three
  packet buffers. When packets of two closed flows wait this way, the other
  flows share the one remaining buffer, which alternates between filling and
  sending, so they run well below the port rate. No test measures this case.
- Overlapping receive windows are not detected.
- A frame that waits in a packet buffer keeps its transmit context number, so
  if software rewrites that context while draining, the frame goes to the new
  destination.
