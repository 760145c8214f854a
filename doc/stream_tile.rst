Stream tile endpoint and top
============================

A tile of the stream build reaches the network through ``cld_ni_stream``. Its
tile side (``cld_ni_stream_tile``) runs on the tile clock and holds the
128-bit ports, the width converters and the two clock crossings. Its network
side is ``cld_ni_stream_net``, which packetizes, reorders and keeps the flow
registers. The two sides exchange 32-byte words (``cld_stream_word_t``) through
one ``cld_async_fifo`` in each direction. Access points use the network side
alone, because their ports are 256 bits wide and already in the network clock.

.. code-block:: text

              +------------------- cld_ni_stream_tile -------------------+
   tx_i ----->| beat queue --> packer --> word queue --> crossing -----> |--> hold --> cld_ni_stream_net
   rx_o <-----| beat queue <-- unpacker <------------------- crossing <- |<-- hold <-- cld_ni_stream_net
              |   ^-- frame end after a network reset                    |
              +----------------------------------------------------------+

The tile side is split into ``cld_ni_stream_tile_tx`` (transmit port and
packer) and ``cld_ni_stream_tile_rx`` (unpacker, receive port and the frame
end after a network reset).

Ports
-----

.. list-table:: ``cld_ni_stream``
   :header-rows: 1
   :widths: 28 8 14 50

   * - Port
     - Dir
     - Clock
     - Meaning
   * - ``clk_tile_i``, ``rst_tile_ni``
     - in
     -
     - Tile clock and the tile's asynchronous reset, active low
   * - ``tx_i``, ``tx_ready_o``
     - in, out
     - tile
     - Transmit port (``tile_axis_t``, ``ready_t``)
   * - ``rx_o``, ``rx_ready_i``
     - out, in
     - tile
     - Receive port
   * - ``clk_noc_i``, ``rst_noc_ni``
     - in
     -
     - Network clock and the network reset, already released synchronously
   * - ``node_id_i``
     - in
     - strap
     - Node of the tile. The endpoint is (``node_id_i``, 4).
   * - ``inj_flit_o``, ``inj_credit_i``, ``ej_flit_i``, ``ej_credit_o``
     - out, in, in, out
     - network
     - Link to the router's local port
   * - ``dest_valid_i``
     - in
     - network
     - Per-destination valid bits of the local router
   * - ``cfg_req_i``, ``cfg_rsp_o``
     - in, out
     - network
     - Configuration bus
   * - ``idle_o``, ``unroute_o``
     - out
     - network
     - Idle term and unroutable-destination report of the network side
   * - ``irq_o``
     - out
     - network
     - Tied low

The receive port drives TDEST with the tile's own endpoint, TID with the
word's source endpoint and TUSER with the word's error mark.

Width conversion
----------------

The packer takes 128-bit beats in order and places the first beat of each
pair in the low half of a word. A frame with an odd number of beats ends with
a word whose high half has TKEEP all zero, and that word has its ``single``
mark set. A word carries TLAST of its last beat and TDEST of its first beat.
Whatever you drive on TID and TUSER of the transmit port is ignored.

The network side carries the mark of a packet's last word in the header
(``last_single``) and sets it again on the word it delivers. The unpacker
sends the low half of each word first and drops the high half only when the
word ends its frame and has the mark, or ends it with an error. A frame
between two tiles therefore arrives beat for beat as it was sent, including
an empty last beat. The region wrapper sets the mark on an access point's
last beat whose high half has TKEEP all zero, so a tile receives such a beat
as one 128-bit beat.

With every queue and crossing free, the transmit port takes one beat in every
tile cycle and the receive port delivers one beat in every tile cycle.

Resets
------

The tile side releases ``rst_tile_ni`` through ``cld_rst_sync``. Both
crossings are reset as a unit, so either reset clears both pointers, and each
side waits until it has seen the other side out of reset. The tile side reads
the crossings' active flags through ``cld_sync``, and no tile state changes on
the raw flags.

.. list-table:: Reset of one domain
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Tile side
   * - Network reset
     - The queues and the half-built word of the transmit path are flushed.
       If the transmit port was inside a frame, it stays ready and discards
       every beat through TLAST, whatever the network side does meanwhile.
       It then stays closed until the crossings are up again. On the receive
       path the unpacker is cleared and the beats already in the output
       queue are delivered. If the last beat that entered the queue had no
       TLAST, an empty beat (TKEEP 0, TLAST 1, TUSER 1) with the frame's TID
       follows them.
   * - Tile reset
     - Both ports close at once and every tile-side register clears. The
       network side is told through ``side_reset_i``. It rises two network
       cycles after either crossing goes down and falls two network cycles
       after both are up again, and the network side discards and returns
       credits while it is high.

Because the tile side sees a network reset through a synchronizer, beats
can be accepted in the first five tile cycles of the reset. They are
discarded with the rest of their frame, even when that frame starts in
those cycles, so you should not count on a frame offered at the very start of
a network reset.

A 2-entry queue sits between each crossing and ``cld_ni_stream_net`` on the
network side. A tile reset withdraws the crossing outputs without notice, and
the queues hold a word offered to the network side until it is taken or until
``side_reset_i`` rises. They are flushed in that cycle only. A word that
crosses after the crossings have reopened, while ``side_reset_i`` is still
high, belongs to a new frame and waits in the queue. The network side
therefore never sees a word withdrawn while ``side_reset_i`` is low. The
queues add one network cycle in each direction.

Region wrapper
--------------

``cld_region_wrap_stream`` contains one ``cld_ni_stream_net`` per access
point of a region, in the region's access-point order. Each instance gets the
access point's router node and the direction from that router into the region
as straps, and ``side_reset_i`` is tied low. A 256-bit beat maps to a word
field by field (TDEST to the word's peer on transmit, the word's peer to TID
and its error mark to TUSER on receive), and TDEST of the receive port is the
access point's own endpoint. Each access point gets the valid bits of its own
router on ``dest_valid_i`` and returns its own configuration response, idle
term and unroutable-destination report, and an interrupt that is tied low.

Top level
---------

``cld_noc_stream`` has the same network reset synchronizer as
``cld_noc_mem`` and the same core, ``cld_noc_core``, which holds the mesh
and the configuration block. It places ``cld_ni_stream`` on every live node
and ``cld_region_wrap_stream`` on every region. A node can host a tile
endpoint and one or more access points, and the core combines their outputs
per node before they reach ``cld_cfg``. The memory build uses the same
combining, with the targets' idle terms and no other access-point outputs.

.. list-table:: Per-node combining
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Rule
   * - Configuration response
     - OR of the router, the tile endpoint and the node's access points. At
       most one of them answers an access.
   * - Idle
     - AND of the router, the tile endpoint and the node's access points
   * - Unroutable-destination report
     - The tile endpoint's report if it has one in that cycle, otherwise that
       of the node's lowest-numbered reporting access point. When more than
       one endpoint of the node reports in the cycle, the report is marked,
       and ``cld_cfg`` counts it as several reports, so UNROUTE sets its
       overflow flag.
   * - Interrupt
     - OR of the tile endpoint and the node's access points, which are all
       tied low in the stream build

Verification
------------

The testbench in ``dv/stream_tile`` drives ``cld_ni_stream_tile`` alone. A
model of the network side sends every transmit word straight back on the
receive path, with random stalls on both sides, so each frame returns to the
tile that sent it. Every frame must come back beat for beat, and the testbench
checks data, TKEEP, TLAST, TID, TDEST and TUSER of every received beat. In the
reset tests a frame that was in flight at a reset may be lost or arrive as a
prefix followed by the empty TUSER beat, but never as a tail that starts a new
frame. Every frame offered after the reset has passed the tile side's
synchronizer must arrive whole, and neither port may accept or offer a
transfer while the tile reset is asserted. The ``wide_words`` test instead
sends words from the model, as they arrive from a 256-bit access point. The
access-point ports themselves are covered by the top-level tests.

You run the list with ``dv/run_suite.sh stream_tile`` or as part of
``make test``. Each test prints its frame counts and ends with PASS or FAIL.

.. list-table:: Tests
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus
   * - ``frames``
     - 400 frames of 1 to 20 beats with random TKEEP, including empty beats
       and empty last beats, and random stalls
   * - ``short_frames``
     - 600 frames of 1 to 3 beats
   * - ``bandwidth``
     - 300 frames of 8 beats without stalls. The transmit port must take at
       least 0.98 beats per tile cycle, and it took 1.00 in the last run.
   * - ``wide_words``
     - 300 frames of 1 to 6 words sent by the network model as an access
       point's network side delivers them, with the single mark on a last
       word whose high half keeps nothing and some frames ended by an error
       word. Every tile beat is checked against the 256-to-128 rule.
   * - ``net_reset``
     - Six network resets of 3 to 42 network cycles under random traffic,
       each followed by a frame offered in the first tile cycle after the
       reset ends
   * - ``tile_reset``
     - Six tile resets of 3 to 42 tile cycles, likewise
