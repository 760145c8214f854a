Stream build
============

The stream build, ``cld_noc_stream``, replaces each tile's AXI4 interface
with an AXI4-Stream transmit port and receive port, for layer-to-layer
activation forwarding. Each access point gets a 256-bit stream pair on the
network clock, so a region can stream weights to tiles and take activations
from them. The build uses the same mesh, routing tables, configuration block,
drain procedure and error logs as the memory build, which are specified in
:doc:`interface` and :doc:`registers`.

Top level
---------

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``CldDefaultCfg``
     - Mesh size, regions, widths, flow contexts and receive slots
   * - ``tile_axis_t``
     - ``cld_tile_axis_t``
     - Tile stream bundle, 128-bit data, both directions
   * - ``ap_axis_t``
     - ``cld_ap_axis_t``
     - Access-point stream bundle, 256-bit data, both directions
   * - ``ready_t``
     - ``cld_axis_ready_t``
     - TREADY
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``cld_apb_req_t``, ``cld_apb_rsp_t``
     - APB4 bundles
   * - ``flit_t``, ``credit_t``
     - ``cld_flit_t``, ``cld_credit_t``
     - Link formats. The payload of ``flit_t`` must be ``CFG.flit_width``
       bits wide, or elaboration stops with an error.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Clock
     - Description
   * - ``clk_noc``, ``rst_noc_n``
     - in
     -
     - Network clock (480 MHz) and its active-low reset
   * - ``clk_tile``
     - in
     -
     - Tile clock (600 MHz), asynchronous to ``clk_noc``
   * - ``rst_tile_n[t]``
     - in
     - async
     - Reset of tile t's tile side, active low
   * - ``tile_tx_i[t]``, ``tile_tx_ready_o[t]``
     - in, out
     - ``clk_tile``
     - Transmit port of tile t (the tile is the master)
   * - ``tile_rx_o[t]``, ``tile_rx_ready_i[t]``
     - out, in
     - ``clk_tile``
     - Receive port of tile t (the tile is the slave)
   * - ``ap_tx_i[a]``, ``ap_tx_ready_o[a]``
     - in, out
     - ``clk_noc``
     - Transmit port of access point a, in global access-point order
   * - ``ap_rx_o[a]``, ``ap_rx_ready_i[a]``
     - out, in
     - ``clk_noc``
     - Receive port of access point a
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``clk_noc``
     - APB4 slave
   * - ``irq_o``
     - out
     - ``clk_noc``
     - Interrupt, as in the memory build except for IRQ_STATUS[2] (below)

Tiles and access points are numbered as in the memory build
(:doc:`interface`, Top level). In the stream build, IRQ_STATUS[2] reads 0,
because the stream endpoints raise no interrupt. You poll SSTATUS instead.

Endpoints and frames
--------------------

An endpoint is a (node, port) pair (``cld_pkg::cld_endpoint_t``, node in bits
5:0 and port in bits 8:6). Tile t is the endpoint (node of tile t, 4), and an
access point is the endpoint (its router's node, the direction from that
router into the region). A frame is the sequence of transfers up to and
including the one with TLAST.

On a transmit port, TDEST names the destination endpoint and must be stable
through a frame. TID and TUSER are ignored. TKEEP may have any pattern,
including an all-zero beat. On a receive port, TID names the source endpoint,
TDEST the receiving endpoint, and TUSER is set only on an error beat (see
below). A receive port delivers one frame at a time. Once a frame has started,
no beat of another frame comes before its TLAST.

A frame is delivered with its bytes in order, with TKEEP as sent and with
TLAST on its last beat. The data of a byte whose TKEEP bit is 0 is
unspecified. Between ports of different widths, beats are converted as
follows:

- Two 128-bit beats of a frame form one 256-bit beat, the first in the low
  half. A frame with an odd number of 128-bit beats ends with a 256-bit beat
  whose high half has TKEEP all zero.
- A 256-bit beat becomes two 128-bit beats, low half first. The high half is
  dropped only when it is in the frame's last beat and its TKEEP is all zero.

A frame is carried in packets of at most 128 bytes (eight 128-bit beats or
four 256-bit beats). A packet ends early at TLAST. Frames of different flows
are never mixed inside one packet.

Flows and windows
-----------------

Each (source, destination) pair is a flow. Every data packet carries the
flow's sequence number, eight bits wide, which starts at zero. The network
may reorder packets, and the receiving endpoint puts them back in sequence
order before they leave its receive port.

A sender may have at most the flow's window of packets unacknowledged. The
receiver returns a credit for each packet it has passed to its receive port
or refused (see Destination check), in credit packets on the response class.
A window size must be a power of two from 1 to 64, and a write of any other
nonzero value is refused with PSLVERR.
The sequence number is wider than the largest window index, and a packet lands
in receive slot base plus the low bits of its sequence number, so two packets
in one window never share a slot across the sequence wrap and no divide is
needed. An in-window packet always has a slot, so the ejection port never
blocks. The default window is 16 packets, which covers the credit round trip
of a flow across the mesh at the full tile-port rate.

Each endpoint has eight transmit flow contexts and eight receive flow
contexts. The windows of one endpoint's receive contexts share its 64 receive
slots and must not overlap. The block does not check this. A receive window
should be at least as large as the sender's window, because a packet beyond
it is refused.

An endpoint sends the packets of one flow in the order their frames were
accepted. It has three packet buffers of 128 bytes, and the oldest filled
buffer whose flow has a window credit leaves first, provided no older buffer
holds a packet of the same flow. A receiver that keeps its window closed
therefore does not stop the other flows of the sender. The waiting packet
keeps one buffer, and the other flows share the remaining two at the full
port rate (see Measured results). The transmit port takes no more beats while
all three buffers hold packets that cannot leave.

Changing a receive window
-------------------------

Like every stream register, RX_WINDOW can be written only while
STATUS.DRAINED is 1. A write while its flow receives is therefore refused
with PSLVERR and the window stays as it was. Under DRAIN you can move a
window and change its size in mid-sequence without writing RX_FLOW or
TX_FLOW. The expected sequence number and the sender's credits are kept, and
the next packet of the flow lands in the new window at base plus the low bits
of its sequence number.

The endpoint also refuses a write of RX_WINDOW that changes its base or size
while a packet of that flow is in the receiver, from the cycle its head flit
arrives until its last word has been read, and in any cycle in which the head
of a data packet arrives at the endpoint. While DRAINED reads 1 no packet is
in a receiver or on its way, so this rule refuses nothing at the ports of the
block. It keeps an
endpoint consistent where it is written without the drain rule. A write of
the same base and size is always taken.

Stream registers
----------------

Each endpoint has a block of registers in the node block of its router, at
offset ``0x800 + 0x100 * port``, so a tile's block is at 0xC00 and an access
point's block is at 0x800 plus 0x100 times its direction. The memory build's
AP_TABLE does not exist in this build. Every register of a stream block lies
at a node offset of 0x800 or above, so every write to one of them, SSTATUS
included, is refused with PSLVERR unless STATUS.DRAINED is 1. Reads are always
allowed. Every register resets to 0 unless stated.

.. list-table:: Stream endpoint registers
   :header-rows: 1

   * - Offset in block
     - Name
     - Access
     - Contents
   * - 0x00
     - SCTRL
     - RW
     - [0] express enable for flows marked express
   * - 0x04
     - SBUCKET_RATE
     - RW, reset 13
     - [7:0] express tokens per cycle in 1/256 flit, as BUCKET_RATE
   * - 0x08
     - SBUCKET_DEPTH
     - RW, reset 4
     - [3:0] token bucket depth in flits, as BUCKET_DEPTH
   * - 0x0C
     - SSTATUS
     - W1C
     - [0] a frame was discarded for its TDEST, [1] a packet arrived from a
       source with no enabled receive context or outside its window
   * - 0x40 + 4 * f
     - TX_FLOW[f]
     - RW
     - [8:0] destination endpoint, [15] express, [22:16] window size (0
       disables the context), [31:24] next sequence number, read only and set
       to 0 by every write
   * - 0x80 + 8 * f
     - RX_FLOW[f]
     - RW
     - [8:0] source endpoint, [15] enable, [23:16] expected sequence number,
       loaded by a write and advancing as packets leave
   * - 0x84 + 8 * f
     - RX_WINDOW[f]
     - RW
     - [5:0] first slot (base), [22:16] window size. A size that is not a
       power of two from 1 to 64, or a base plus size above 64, is refused.
       So is a change of base or size while a packet of the flow is in the
       receiver (see Changing a receive window)

Writing TX_FLOW sets the context's credits to its window size. A frame uses
the lowest-numbered enabled transmit context whose destination equals its
TDEST. Express packets of a flow marked express use the express channels and
the endpoint's token bucket when SCTRL[0] is set.

Destination check
-----------------

Before a frame is injected, the transmit port checks its TDEST. A frame is
discarded, consumed from the port through TLAST without a packet leaving,
when TDEST names a node outside the mesh or under a region, a port that is
neither that node's local port nor one of its access points, a destination
whose request-class entry in the local router's table is invalid, or a
destination with no enabled transmit context. The first discarded
destination is logged in UNROUTE, with the node of the discarding endpoint,
and SSTATUS[0] is set. As a second line of defence, a router that meets a
head whose destination port at the destination node is neither the local
port nor a region-facing port sinks the packet and reports a route error.

A data packet whose source matches no enabled receive context, or whose
sequence number is outside that context's window, is refused. Abort packets
are refused by the same rule. A refused packet is discarded and sets
SSTATUS[1], and the receiving endpoint returns one window credit for it to the
packet's source endpoint in a credit packet, as it does for a delivered
packet. The sender adds the credit by the usual rule, so its window stays
whole and DRAINED can read 1 once everything has drained. You can then clear
SSTATUS and rewrite the flow registers to repair the setting. Each refused
packet keeps one of the router's ejection buffers on its virtual channel until
its credit packet has been formed. A receiver therefore holds at most 12
refused packets, four per request-class channel, and a packet that arrives on
a channel whose four buffers are all held waits in the router.

Draining
--------

While DRAIN is set, no endpoint starts a new frame. A tile's transmit port
still takes up to 27 beats of new frames into its queues, and an access
point's transmit port takes none. No word of a new frame leaves before DRAIN
clears. An endpoint still sends the remaining packets of a frame it has
started, because the receiver holds its other flows until that frame ends,
and DRAINED therefore also waits for the transmitting tile to supply the rest
of an open frame. Packets already in the network still arrive and are
delivered, and credit packets still flow, as responses do in the memory
build. Holding credits would leave every packet in flight when DRAIN rises
unacknowledged, so the network would never drain. An endpoint is idle once it
has seen DRAIN and has no data packet that its receiver has not acknowledged
and no credit it owes, including a credit for a refused packet, so DRAINED
means that nothing is still to come.

A receiver keeps an entry for each refused packet until it has formed that
packet's credit packet. The entry is never the only thing that holds DRAINED
at 0. The refused packet's credit is missing at its sender from the cycle the
packet leaves until its credit packet arrives, and the entry exists only
inside that time, so the sender is not idle while the entry exists. A
transmit context could make its sender idle at once by being rewritten, but
that write is taken only once DRAINED is 1.

Resets of one domain
--------------------

.. list-table::
   :header-rows: 1

   * - Reset
     - Behaviour
   * - Tile reset alone
     - The tile's ports accept and deliver nothing while it lasts. Packets
       already received for the tile, packets that arrive while the reset
       lasts, and the rest of a frame the tile had started to receive, are
       discarded, and a credit is returned to the sender for each packet, so
       no sender loses window space. A frame the
       tile was sending is ended at the receiver with an empty beat marked
       with TUSER and TLAST. A frame that the port has taken whole but not
       sent in full depends on how much of it the network side had taken
       when the reset reached it. With its last word taken it is delivered
       whole, and with none taken it is dropped whole, in both cases without
       an error beat. Otherwise the receiver gets the words taken so far and
       the empty beat. The first frame after the reset is delivered whole.
   * - Network reset alone
     - All flow contexts, sequence numbers and credits return to their reset
       values. The transmit port keeps accepting the frame it was in and
       discards the rest of it through TLAST, so its remaining beats never
       start a new frame. The receive port ends a frame it had started with
       an empty beat marked with TUSER and TLAST, so the old beats never join
       the next frame. The tile side sees the network reset through a
       synchronizer, so a transmit port can still take beats in the first
       five tile cycles of the reset. Those beats are discarded with the rest
       of their frame, even a frame that starts in those cycles.

No port accepts a transfer while the logic behind it is in reset. A frame
offered in the first cycle after a reset ends is accepted once the port
reopens and is delivered whole after software has set up the flows and
cleared DRAIN.

Test plan
---------

- A flow run through several sequence wraps with reordering forced, and the
  refusal of a window size that is not a power of two (finding R5).
- Many flows into one receiver, window exhaustion and credit return, frames
  from one byte to several packets long, and TKEEP holes at the end of a
  frame.
- A network reset with half a frame received and half a frame sent, and a
  tile reset with packets buffered for the tile, each followed by a frame in
  the first cycle after the reset ends (finding S4).
- A TDEST with a valid node and a port that leads to another router, and a
  TDEST that no table reaches (finding S6).
- A table rewrite drained while stream traffic is in flight.
- Packets refused for a missing receive context, for a sequence number
  outside the window and as an abort packet, each returning its credit, a
  burst that fills a receiver's 12 held refusals, and the senders idle after
  DRAIN.
- One flow of back-to-back 128-byte frames between two tiles six hops apart
  sustains at least 90% of the 9.6 GB/s tile port with the default window.
- Two flows from one tile, one whose receiver keeps its window closed and one
  to a receiver that is always ready. While a packet of the first waits at
  the sender, the second must sustain at least 90% of the tile port.
- Two receive windows of one tile moved and grown under DRAIN in
  mid-sequence, and a write of a window while its flow receives refused.

Measured results
----------------

.. list-table::
   :header-rows: 1

   * - Case
     - Make target and test
     - Result
   * - Open flow beside a closed one, 128-byte frames
     - ``make test``, ``top_stream_small/flow_pass``
     - 16.0 bytes per tile cycle, 100% of the port
