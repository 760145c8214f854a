Stream build
============

The stream build replaces each tile's AXI4 interface with an AXI4-Stream
transmit port and receive port addressed by TDEST, for layer-to-layer
activation forwarding. It uses the same routers, configuration block and
register map. This build is not built yet. The rules below are part of its
specification and its test plan, so that they hold when it is built.

Flows and windows
-----------------

Each (source, destination) pair is a flow with a sequence number in every
data packet. A window size must be a power of two, and a write of any other
value is refused with PSLVERR. The sequence number is at least one bit wider
than the largest window index, and a packet lands in receive slot base plus
the low bits of its sequence number. Two packets in one window therefore never
share a slot across the sequence wrap, and no divide is needed.

Destination check
-----------------

Before a frame is injected, the transmit port checks the whole TDEST endpoint
against the configured tiles and access points and against the local router's
valid bits. A frame whose TDEST names a node that exists but a port that is
neither that node's local port nor one of its access points, or a destination
that the table cannot reach, is consumed from the tile through TLAST and
discarded. The first such destination is logged in the UNROUTE register. As a
second line of defence, a router that meets a head whose destination port at
the destination node is neither the local port nor a region-facing port sinks
the packet and reports a route error, which the memory build already does.

Resets of one domain
--------------------

.. list-table::
   :header-rows: 1

   * - Reset
     - Behaviour
   * - Tile reset alone
     - Packets already received for the tile are discarded, and a credit is
       returned to the sender for each, so no sender loses window space. The
       transmit side drops its partly sent frame.
   * - Network reset alone
     - The transmit port keeps accepting the frame it was in and discards the
       rest of it through TLAST, so its remaining beats never start a new
       frame. The receive port ends a frame it had started with a beat marked
       as an error (TUSER) and TLAST, so the old beats never join the next
       frame.

Test plan
---------

- A flow run through several sequence wraps with reordering forced, and the
  refusal of a window size that is not a power of two (finding R5).
- A network reset with half a frame received and half a frame sent, and a
  tile reset with packets buffered for the tile, each followed by a frame in
  the first cycle after the reset ends (finding S4).
- A TDEST with a valid node and a port that leads to another router, and a
  TDEST that no table reaches (finding S6).
