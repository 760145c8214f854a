Stream build verification
=========================

The stream build is verified at the ports of ``cld_noc_stream`` by one
testbench, ``cld_top_stream_tb``, built twice in the same way as the memory
build's top-level testbench. The small build (``dv/top_stream_small``) uses
``CldSmallCfg``, a 4x4 mesh with one 2x2 region, 12 tiles and 8 access points,
and carries the directed, random and reset tests. The default build
(``dv/top_stream``) uses ``CldDefaultCfg`` with 56 tiles and 14 access points
for a smoke test and the bandwidth measurement. Both folders share the source
in ``dv/top_stream`` and ``dv/common`` and differ only in the ``CLD_SMALL``
define of their ``tb.f``.

Testbench
---------

Every endpoint has a transmit model and a receive model, and one APB master
programs the registers. The models are classes in ``dv/common/cld_axis_pkg.sv``
that reach the ports through ``cld_axis_if`` in ``dv/common/cld_axis_if.sv``.
A tile port uses the low half of the 256-bit fields. Tile models run on the
tile clock and access-point models on the network clock. Each model drives 1 ps
after the rising edge and samples at the falling edge, and it reports a
handshake to the model in the cycle it samples it.

.. list-table:: Bus-functional models
   :header-rows: 1

   * - Model
     - Behaviour
   * - ``cld_axis_tx``
     - AXI4-Stream master. It sends queued frames with TVALID gaps set in
       percent, holds every beat until TREADY, and drives random TID, TUSER
       and idle payload to show that the port ignores them. TID and TUSER
       change only between frames unless ``+sideband_toggle`` is given. It
       reports an error when a beat is taken while its own domain is in
       reset, or when a tile port takes the first beat of a new frame more
       than three tile cycles into a network reset.
   * - ``cld_axis_rx``
     - AXI4-Stream slave with TREADY stalls set in percent, and a hold that
       keeps TREADY low. It checks that a waiting beat is held stable until
       taken and that TVALID stays low while its port is in reset.
   * - ``cld_apb_master``
     - APB4 master from the memory build's models.

The routing tables come from the C model. The small build builds them from a
graph with a flow in each direction between every two endpoints, the data in
the request class and the credits back in the response class, and it loads
every entry. The default build builds them from a graph of the flows that its
test uses, so that it loads only the few hundred entries that those flows
reach. Adaptive tables are used unless ``+tables=escape`` is given.

Reference model
---------------

The stream model is ``dv/model/cld_stream.c``. It takes the endpoint numbering
from the topology model, keeps every transmit and receive context as software
wrote it, and follows every frame from its first accepted beat to its
delivery.

When a transmit port accepts the TLAST of a frame, the model applies the
destination check of the specification in its order (node, port, request entry
at the source router, transmit context). A discarded frame updates the
predicted UNROUTE record, the unroutable bit of IRQ_STATUS and SSTATUS[0] of
the source. A frame that passes is cut into packets of eight tile beats or
four access-point beats, and each packet takes the context's next sequence
number. A packet whose receiver has no enabled context for the source, or
whose sequence number lies outside the receive window, is refused and sets
SSTATUS[1] at the receiver. A refused packet returns its window credit to the
sender as a delivered packet does, so the model predicts that every transmit
context holds its whole window once traffic settles. Every other frame is
queued on its flow in the form the receive port must show, after the width
conversion of the specification.

A receive port must deliver the frame at the head of the flow that its TID
names, with the same number of beats, the same TKEEP and the same kept bytes.
A beat of another source inside a frame, a TDEST other than the receiving
endpoint, and TUSER on any beat other than an empty last beat are errors.

Resets make some frames unpredictable. At each edge of a reset, every frame
that is not yet delivered and whose source or destination is in the reset
domain is marked at risk. A frame at risk may be delivered whole, delivered
as a prefix followed by an empty beat with TUSER and TLAST, or not at all. A
frame that is not at risk must arrive whole and in order. Frames whose TLAST
is accepted between a network reset and the next clearing of DRAIN are judged
only when DRAIN is cleared, against the contexts written by then.

After a network reset every context, route and log in the model returns to its
reset value, and the testbench loads the tables and writes the flows again.

Checks in every run
-------------------

- Every frame that is not at risk arrives whole, once, in flow order.
- No frame arrives that was not sent, and no frame arrives at another endpoint.
- A run ends when no traffic is pending. A watchdog fails the run when traffic
  is pending and no beat has moved for 20,000 network cycles, and
  ``+max_cycles`` (1,000,000 by default) limits its length.
- Every run ends with a line that contains PASS or FAIL, and a failing run
  exits non-zero.

Running the tests
-----------------

``make test`` builds ``dv/top_stream_small`` and ``dv/top_stream`` and runs
their lists with random initial state and seed 1. Both take the router and
``cld_ni_stream`` from testbench libraries built once per configuration, as
the memory build's testbenches do. The access points of the stream region
wrapper take their network side (``cld_ni_stream_net``) from a library too,
because Verilator otherwise writes out part of its logic once for every access
point. Both lists also run ``cfg_nodes``, ``cfg_drain``, ``cfg_reports`` and
``cfg_reset_access``, which are described in :doc:`verification_top`
(Configuration tests). To run one test by hand, you build the folder from the
RTL and pass the test's plusargs.

.. code-block:: sh

   verilator --binary --timing --assert --x-initial unique --x-assign unique \
     -Wno-fatal -Wno-lint -Wno-style -f dv/top_stream_small/tb.f \
     -Mdir build/top_stream_small -o Vtb
   build/top_stream_small/Vtb +verilator+rand+reset+2 +verilator+seed+1 +test=random +seed=2

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+test=``
     - ``smoke``
     - Test to run
   * - ``+seed=``
     - 1
     - Seed of every model's generator
   * - ``+count=``
     - 30
     - Random frames per endpoint, or frames of the long flow in ``order_wraps``
   * - ``+gap=``, ``+stall=``
     - 10, 10
     - TVALID gaps and TREADY stalls in percent on every port
   * - ``+express=``
     - 20
     - Share of random flows marked express
   * - ``+empty_last=``
     - 0
     - Share of random frames whose last beat may keep an all-zero TKEEP.
       A beat draws one in 3% of cases, so the effect is rare.
   * - ``+sideband_toggle``
     - off
     - Change TID and TUSER of the transmit ports in every cycle, also while
       a beat waits for TREADY
   * - ``+tables=``
     - ``adaptive``
     - ``adaptive`` or ``escape``
   * - ``+max_cycles=``
     - 1,000,000
     - Network-cycle limit
   * - ``+trace``
     - off
     - Print every beat and every frame decision of the model

Tests
-----

Every test except ``registers`` first waits for STATUS.DRAINED, loads the
tables, writes the contexts of its flows while drained and then clears DRAIN.
A flow gets a transmit context at its source and a receive context and window
at its destination, with the windows of one receiver placed one after another
in its 64 slots.

.. list-table:: Small configuration (``dv/top_stream_small``)
   :header-rows: 1

   * - Test
     - What it checks
   * - ``registers``
     - Reset values of the stream registers of a tile block and an
       access-point block, PSLVERR for a block whose port has no endpoint,
       refusal of flow and control writes while not drained, every window
       size from 1 to 64 taken, and sizes 3, 5, 6, 12, 48, 65 and 127 refused
       with PSLVERR and no change for TX_FLOW and RX_WINDOW (finding R5). A
       receive window whose base plus size passes 64 is refused. The next
       sequence number of TX_FLOW reads 0 after a write.
   * - ``smoke``
     - Four frames on a flow from every tile to another tile, from every tile
       to an access point, from every access point to a tile, and between two
       access points.
   * - ``frames``
     - Frames of 1 to 1,024 bytes, of 1 to 20 beats with a hole at the end
       and with empty beats inside, and with the last beat empty, half empty
       in either half, on a tile-to-tile, tile-to-access-point,
       access-point-to-tile and access-point-to-access-point flow. After the
       run the next sequence number of every transmit context and the
       expected sequence number of every receive context must equal the
       model's packet count.
   * - ``order_wraps``
     - 1,000 frames of one or two packets from tile (0,0) to tile (3,3) with
       window 64, and the reverse flow with window 1, beside random traffic
       on the other endpoints. PATIENCE is 1 and the receiver stalls 20% of
       cycles, so packets take both sides of the region and both VC kinds.
       The long flow must pass at least three sequence wraps, and the
       sequence numbers are compared with the model afterwards.
   * - ``fan_in``
     - Five tiles and three access points send up to 40-beat frames to one
       tile with windows of 8, which fill its 64 slots. The receiver stalls
       60% of cycles and stops for 600 tile cycles four times. The receive
       port must deliver one frame at a time.
   * - ``window``
     - With the receiver held, the sender with window 1 must stop moving
       after at least one packet. Then 100 packets pass through the window of
       1, which needs every credit to return. The window is then rewritten to
       16, and against a held receiver the sender must place 13 to 17 packets
       more than it did with window 1.
   * - ``bad_tdest``
     - TDEST with a live node and a port that leads to another router, a node
       under the region, a node outside the mesh, port 7, a destination
       without a transmit context, and a destination whose request entry
       was cleared at the source router (finding S6). Each frame is consumed
       and dropped and the next good frame arrives. UNROUTE, its overflow
       bit, IRQ_STATUS bit 1, ``irq_o`` and SSTATUS[0] match the model, and
       ROUTE_ERR stays clear. A write that clears SSTATUS is refused until the
       network is drained.
   * - ``rx_refuse``
     - A tile sends two windows of packets to a tile whose receive context
       for it is disabled, and an access point sends two windows and two
       packets to a tile whose expected sequence number is 128 ahead. Every
       beat must be taken within 3,000 cycles, because each refused packet
       returns its credit, nothing is delivered, and SSTATUS[1] is set at
       each receiver. A frame of the first flow is then cut by a tile reset,
       so that its abort packet is refused as well. STATUS.DRAINED must read
       1 within 100 reads after DRAIN is set, and the next sequence number of
       the second flow must match the model. The first flow is repaired by
       rewriting both contexts, and the second by moving only its receive
       context to the sender's next sequence number, so its credits are
       those returned for the refused packets. After SSTATUS is cleared, the
       second sender must place exactly as many one-packet frames against a
       held receiver as it does after its transmit context is written again,
       and at least a window. The first sender must place at least a window.
       Every frame sent afterwards must arrive whole, and the sequence
       numbers must match the model.
   * - ``unroute_same_node``
     - The tile and an access point of one node each send a one-beat frame
       to a node under the region, with the access point's frame offered
       from 8 network cycles before to 24 after the tile's, three times over
       with the tile clock phase moved. After each pair UNROUTE must hold
       one of the two records with its overflow bit set, and it is cleared.
       SSTATUS[0] of both endpoints and IRQ_STATUS bit 1 must be set at the
       end. The test prints how often each endpoint was logged and how close
       the two accepted beats came.
   * - ``tile_reset``
     - Tile 5 is reset while it sends a 60-beat frame, first with its
       receiver held and packets buffered for it, then while it receives
       slowly. Other endpoints keep running. The frame it was sending must end
       at its receiver with one TUSER beat, a frame is offered in the first
       tile cycle after the reset ends, and later frames to tile 5 must all
       arrive, which needs the credits of the discarded packets.
   * - ``network_reset``
     - The network is reset while a tile sends a 60-beat frame and another
       tile receives a frame slowly, three times. The open receive frame must
       end, with one TUSER beat at most. A tile and an access point offer a frame in
       the first cycle after the reset ends, and both must arrive once the
       tables and flows are written again and DRAIN is cleared. In the third
       round the tile already offers its frame during the reset.
   * - ``drain_rewrite``
     - DRAIN is set while random traffic flows. After STATUS.DRAINED reads 1
       and 200 more cycles, no receive port may deliver a beat for 300
       cycles. Every table is then rewritten with escape-only routes and
       traffic resumes.
   * - ``bandwidth``
     - Back-to-back 128-byte frames from tile (0,0) to tile (3,3), six hops,
       window 16, measured as in the default build.
   * - ``random_seed1``, ``random_seed2``
     - Three random flows from each endpoint with windows of 2 to 16 and a
       fifth of them express, SCTRL[0] set at half the endpoints, and 30
       frames per endpoint of one byte to 64 beats with TKEEP holes and a few
       empty beats. An empty last beat is left to ``frames``.
   * - ``random_escape``
     - The same on escape-only tables.
   * - ``backpressure``
     - Random traffic with 50% TVALID gaps and TREADY stalls on every port.
   * - ``flow_pass``
     - Tile (0,0) sends five one-packet frames to access point 0, whose
       receive port is held and whose window is 4, so the fifth packet waits
       for credit at the sender. It then sends 60 back-to-back 128-byte frames
       to tile (3,3), which is always ready. All 60 must arrive while the
       access point is still held, and the rate after the eighth frame must be
       at least 90% of the tile port. A last frame to the access point follows, and every frame
       must arrive once its port opens.
   * - ``move_window``
     - Two flows into tile (3,0) with windows of 8 and 16 carry random
       frames. A write of the first window while traffic flows must be
       refused and leave it unchanged. Under DRAIN the two windows are then
       moved and grown to 16 and 32 slots in mid-sequence, traffic resumes,
       and every frame must arrive and the sequence numbers match the model.
   * - ``transit_refused``
     - Tile (1,0) receives from three misprogrammed flows whose receive
       contexts are disabled, best-effort from tiles (0,1) and (3,0) and
       express from tile (0,2) with its bucket near the link rate, and from
       one good flow from tile (0,0). Transit flows from tile (0,3) to tile
       (2,0) and from tile (3,1) to tile (0,0) pass through router (1,0) from
       both sides. Each transit flow sends ``+count`` frames of one to eight
       beats, first without the refused traffic and then 2,000 cycles after
       it has started. Every transit frame must be delivered within
       ``+bound`` network cycles (1,000) of its first beat, which the test
       checks in every cycle. A probe on the ejection links counts the
       credits the router is owed on each request VC. The router must run
       out of credits on the express VC, and in one cycle on both best-effort
       VCs at once, so that a packet for the tile waits in the router behind
       refused packets. All
       refused packets must be credited, so that DRAINED reads 1 within 100
       reads, and the sequence numbers must match the model. The cycle
       watchdog stays armed.

.. list-table:: Default configuration (``dv/top_stream``)
   :header-rows: 1

   * - Test
     - What it checks
   * - ``smoke``
     - Four frames on nine flows among tiles 0, 18, 36 and 55 and access
       points of both regions.
   * - ``bandwidth``
     - One flow of back-to-back 128-byte frames from the tile at (1,1) to the
       tile at (7,1), six hops, with window 16 and no stalls. Receive-port
       bytes are counted over 8,000 tile cycles after 3,000 cycles of
       warm-up, and the figure is printed. The test fails below 14.4 bytes
       per tile cycle (90% of 9.6 GB/s).

Cover points
------------

.. list-table:: Cover points
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Test
   * - A flow passes three sequence wraps with adaptive routes
     - ``order_wraps``
   * - Eight flows fill one receiver's 64 slots while it stops
     - ``fan_in``
   * - A held receiver stops its sender at the window
     - ``window``, ``rx_refuse``
   * - A frame is discarded for each kind of bad TDEST
     - ``bad_tdest``
   * - Refused packets, an abort packet among them, return their credits
     - ``rx_refuse``
   * - Two endpoints of one node report an unroutable destination together
     - ``unroute_same_node``
   * - A tile is reset with packets buffered for it and a frame half sent
     - ``tile_reset``
   * - The network is reset with a frame half sent and one half received
     - ``network_reset``
   * - A table rewrite is drained with stream traffic in flight
     - ``drain_rewrite``
   * - A packet of one flow passes another flow's packet that waits for its window
     - ``flow_pass``
   * - A receive window moves and changes size in mid-sequence under drain
     - ``move_window``
   * - Transit packets pass a router whose tile holds every request buffer
       with refused packets
     - ``transit_refused``

Limits
------

- Reordering inside the network cannot be seen at the ports. The
  ``order_wraps`` test provokes it with adaptive routes, a short patience and
  cross traffic, but it does not show how many packets arrived out of order.
- The second line of defence of finding S6, a router that sinks a head with
  a wrong destination port, cannot be reached from the ports, because the
  transmit check drops such frames first. The router's own tests cover it.
- The model follows window credits only where traffic has settled. It
  counts a refused packet's credit as returned at once and a delivered
  packet's credit at its frame's delivery, and it stops counting for a
  context that a reset touched until the context is written again. A flow
  that loses credits elsewhere shows up as a stall, and the watchdog ends the
  run.
- The UNROUTE sweep sets the offset at the ports. The tile report passes a
  clock crossing first, so whether a pair met in one cycle at the log cannot
  be seen, and the sweep relies on its range to include that cycle. For the
  same reason the test accepts either record, although in a same-cycle pair
  the tile endpoint's must be logged.
- In ``window``, the buffering between the two ports is unknown, so only the
  difference between two window sizes is checked exactly.

Results
-------

The small list was run with seed 1 and random initial state on the stream
branch as of the commit that flushes the hold queues only as a tile reset
starts. Every test passes. An earlier version of the design failed
``frames`` (an empty last beat of a tile-to-tile frame with an even number of
beats was dropped) and ``registers`` and ``window`` (a transmit-context write
with a smaller window fired the credit assertion). Both were fixed in the
design.

The list was run again with seed 1 once refused packets returned their
credits and a node's second unroutable report was flagged, and all 17 tests
pass. ``rx_refuse`` also passes with seeds 2 to 4, with 40% gaps and stalls,
and on escape-only tables, and ``unroute_same_node`` with seeds 2 and 3. On the
design before those two changes, ``rx_refuse`` fails when the sender stops
after one window of refused packets, and ``unroute_same_node`` fails in 3 of
its 99 pairs, one in each round, where UNROUTE holds the tile's record without
overflow. That failure shows that the sweep reaches the same-cycle case.

.. list-table:: Small build, seed 1
   :header-rows: 1

   * - Test
     - Result
     - Measured or seen
   * - ``order_wraps``
     - passes
     - 1,222 packets on the window-64 flow (four sequence wraps) and 333 on
       the window-1 flow
   * - ``window``
     - passes
     - 9 packets placed against a held receiver with window 1 and 24 with
       window 16
   * - ``rx_refuse``
     - passes
     - DRAINED read 1 on the second read. Against a held receiver the
       access-point sender placed 13 packets with its returned credits and
       13 after a fresh write, and the tile sender 16
   * - ``unroute_same_node``
     - passes
     - Of 99 pairs, the tile's record was logged 61 times and the access
       point's 38 times, always with overflow
   * - ``tile_reset``
     - passes
     - 2 frames ended with TUSER at the receiver, 16 frames to or from the
       reset tile discarded
   * - ``network_reset``
     - passes
     - 3 frames ended with TUSER, 3 discarded, also with ``+sideband_toggle``
   * - ``bandwidth``
     - passes
     - 16.00 bytes per tile cycle (100% of the tile port), tile (0,0) to
       tile (3,3), six hops
   * - ``transit_refused``
     - passes
     - Worst transit frame 59 cycles without the refused traffic and 366
       cycles with it, against the bound of 1,000. Router (1,0) had no
       credit left on both best-effort request VCs of its ejection link in
       782 cycles, at most 20 in a row, and it also ran out of credits on
       the express VC. DRAINED read 1 on the second read
   * - every other test
     - passes
     -

``transit_refused`` was also run with seeds 2 and 3 and 600 frames per
transit flow, outside the list. The worst transit frames took 390 and 394
cycles (56 and 55 without the refused traffic), and both best-effort VCs
were out of credit in 2,134 and 2,196 cycles. These runs measure the wait
under this traffic only and do not prove the bound in general. No planted
fault was run against the test.

The default build passes both tests with seed 1. ``smoke`` finishes in 8
seconds of simulation, and ``bandwidth`` delivers 16.00 bytes per tile cycle
(100% of the tile port) between the tiles at (1,1) and (7,1), with 1,380
frames delivered and none discarded.
