Initiator tile side
===================

The tile side of the initiator interface (``cld_ni_init_tile``) is the AXI4
slave that a tile sees. It runs on the tile clock and contains a register on
every channel, the write packer, the read unpacker and a record of the bursts
that the master has outstanding. Its other face writes address requests and
packed write words into the clock-crossing FIFOs and reads packed read words
and write responses from them. The network side, behind the crossing, splits
bursts into chunks, decodes addresses and produces every response. The tile
side looks at addresses only to place write bytes, and it produces responses
of its own only after a network reset.

.. code-block:: text

                +--------------------- cld_ni_init_tile ---------------------+
   AW --------->| AW register ---------------------------------------------- |--> aw_o
                |    '--> burst queue --.                                    |
   W  --------->| W register -----------+--> write packer --> W register ----|--> w_o
   AR --------->| AR register ---------------------------------------------- |--> ar_o
   R  <---------| R register <--+-- read unpacker <-- R register <-----------|<-- r_i
                |               '-- SLVERR endings <-- burst record          |
   B  <---------| B register <--+--------------------------------------------|<-- b_i
                |               '-- SLVERR endings <-- burst record          |
                +------------------------------------------------------------+

The module is split into ``cld_ni_tile_wpack`` (write packer and burst
queue), ``cld_ni_tile_unpack`` (read unpacker) and ``cld_ni_tile_record``
(outstanding bursts and the SLVERR endings). The record counts read and write
bursts in two copies of ``cld_ni_tile_count``.

Ports and parameters
--------------------

Every port is in the tile clock.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``
     - in
     - Tile clock, 600 MHz
   * - ``rst_ni``
     - in
     - Tile reset, active low, asserted asynchronously and released
       synchronously outside this module
   * - ``axi_req_i``, ``axi_rsp_o``
     - in, out
     - AXI4 slave port of the tile (``tile_req_t``, ``tile_rsp_t``)
   * - ``net_active_i``
     - in
     - High while every crossing FIFO is out of reset on both sides, which
       means the network side is running. It can fall asynchronously and must
       then stay low for at least four tile cycles, which the crossing FIFOs
       guarantee.
   * - ``aw_o``, ``aw_valid_o``, ``aw_ready_i``
     - out, out, in
     - Write addresses (``cld_tile_ax_t``) into the AW crossing
   * - ``ar_o``, ``ar_valid_o``, ``ar_ready_i``
     - out, out, in
     - Read addresses (``cld_tile_ax_t``) into the AR crossing
   * - ``w_o``, ``w_valid_o``, ``w_ready_i``
     - out, out, in
     - Packed write words (``cld_wpack_t``) into the W crossing
   * - ``r_i``, ``r_valid_i``, ``r_ready_o``
     - in, in, out
     - Packed read words (``cld_rpack_t``) from the R crossing
   * - ``b_i``, ``b_valid_i``, ``b_ready_o``
     - in, in, out
     - Write responses (``cld_tile_b_t``) from the B crossing

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Parameter
     - Use
   * - ``CFG``
     - ``rob_read_slots`` sets the read burst limit (64 by default) and
       ``rob_write_entries`` the write burst limit (32 by default)
   * - ``tile_req_t``, ``tile_rsp_t``
     - AXI4 channel bundles, ``cld_tile_req_t`` and ``cld_tile_rsp_t`` by
       default, with 128-bit data and ``TileIdWidth`` ID bits

Every crossing output follows the usual valid and ready rules while the
network side is running. Once asserted, a valid stays high with stable data
until the ready is seen. During a network reset the crossing FIFOs are in
reset, and the pending request outputs are withdrawn.

``net_active_i`` passes through a two-flop synchronizer before it steers any
state, because it falls asynchronously. All timing below counts from the
synchronized signal, which follows ``net_active_i`` two tile cycles later.

Normal operation
----------------

Channel registers
~~~~~~~~~~~~~~~~~

Each channel passes through a two-entry register, so a transfer costs one
tile cycle per register and every channel can move one transfer per cycle.
The ready signals on the tile port come from register state and the port
status, never from the crossing, and the valid signals on the tile port come
straight from registers.

Read and write addresses
~~~~~~~~~~~~~~~~~~~~~~~~

AW and AR go to the crossing unchanged. Burst splitting, address decoding,
forbidden bursts and exclusive accesses are handled by the network side.

A read burst is outstanding from its AR handshake until the handshake of its
RLAST beat on the tile port. A write burst is outstanding from its AW
handshake until the handshake of its B response. The port accepts an address
only under these conditions:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Channel
     - ``ARREADY`` or ``AWREADY`` is high when
   * - AR
     - the ports are open, fewer than 64 read bursts are outstanding and the
       AR register has room
   * - AW
     - the ports are open, fewer than 32 write bursts are outstanding, the AW
       register has room and fewer than four accepted bursts still wait for
       their last W beat

The ports are open while the network side is running and no burst from
before a network reset is still outstanding (see the network reset below).

Write data
~~~~~~~~~~

A W beat is accepted only when an accepted AW still owes it. Write data that
the master sends ahead of its address therefore waits on the W channel until
the AW has been accepted, which AXI4 permits. The beat count of the burst
(``AWLEN`` plus one) decides where a burst ends, and ``WLAST`` must agree
with it.

Write packer
~~~~~~~~~~~~

The packer gives each W beat its address by the AXI4 burst rules (AMBA AXI
and ACE Protocol Specification, section A3.4), places the beat's bytes in the
byte lanes of a 32-byte word, and merges consecutive beats into one
``cld_wpack_t`` entry when they fall in the same word of the same chunk.

A chunk is a contiguous byte range inside one 128-byte block. A new chunk
starts at a beat that lies in another 128-byte block than the beat before it,
at the beat where a WRAP burst wraps back to its lower boundary, and at every
beat of a FIXED burst. Inside a chunk, entries come in ascending word order,
with exactly one entry per word that the chunk's beats touch. The entry is
produced even when the strobes of its beats are all clear, so the number of
entries depends only on the burst's address, size, length and type.

The valid byte lanes of a beat run from its address up to the end of its
transfer size, as AXI4 defines them for narrow and unaligned transfers. The
strobe of a byte in the entry is set only where ``WSTRB`` is set and the lane
is valid for that beat.

.. list-table:: Fields of ``cld_wpack_t``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``word_addr``
     - Address bits 31 to 5 of the word
   * - ``data``
     - Bytes of the word in their address lanes. A byte whose strobe is clear
       has no defined value.
   * - ``strb``
     - One strobe per byte of the word
   * - ``chunk_last``
     - Set on the last entry of a chunk
   * - ``burst_last``
     - Set on the last entry of the burst, which also sets ``chunk_last``

.. list-table:: Examples
   :header-rows: 1
   :widths: 40 60

   * - Burst
     - Entries
   * - INCR, 8 beats of 16 bytes at 0x1000
     - Four entries at words 0x1000 to 0x1060, two beats each. The last one
       sets ``chunk_last`` and ``burst_last``.
   * - INCR, 4 beats of 16 bytes at 0x1070
     - Word 0x1060 (upper half only, ``chunk_last``), then words 0x1080 and
       0x10A0 in a second chunk. The last one sets ``burst_last``.
   * - INCR, 3 beats of 4 bytes at 0x1003
     - One entry at 0x1000 with strobes on bytes 3 to 11
   * - WRAP, 4 beats of 16 bytes at 0x1020
     - Word 0x1020 (two beats, ``chunk_last``), then word 0x1000 (two beats,
       ``chunk_last`` and ``burst_last``)
   * - WRAP, 2 beats of 16 bytes at 0x1010
     - Word 0x1000 upper half (``chunk_last``), then word 0x1000 lower half
       (``chunk_last`` and ``burst_last``)
   * - FIXED, 3 beats of 8 bytes at 0x1008
     - Three entries at word 0x1000, each with strobes on bytes 8 to 15 and
       ``chunk_last`` set

A burst that AXI4 forbids is packed as an INCR burst with a transfer size of
the smaller of ``AWSIZE`` and 4, starting at ``AWADDR``. The network side
answers such a burst with SLVERR and drops its data. These bursts are
forbidden:

- WRAP with a length other than 2, 4, 8 or 16 beats
- WRAP whose start address is not aligned to the transfer size
- a transfer size wider than 16 bytes, for any burst type
- the reserved burst type (``AWBURST`` 3)

FIXED bursts are packed one entry per beat whatever their length.

The packer takes one beat per tile cycle. A full-width INCR stream produces
one entry per two beats, so the W crossing carries at most one entry per two
tile cycles and the write path sustains the tile port's rate.

Read unpacker
~~~~~~~~~~~~~

Each ``cld_rpack_t`` entry carries one or two R beats of one burst taken from
the same 32-byte word. The unpacker sends beat 0 and then, when ``second`` is
set, beat 1, one beat per tile cycle.

.. list-table:: Fields of ``cld_rpack_t``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Use
   * - ``id``
     - ``RID`` of both beats
   * - ``data``
     - The 32-byte word
   * - ``second``
     - The entry carries beat 1
   * - ``half[i]``
     - Beat i takes the upper 16 bytes of ``data`` when set, the lower 16
       bytes when clear
   * - ``resp[i]``
     - ``RRESP`` of beat i
   * - ``last[i]``
     - ``RLAST`` of beat i

The network side must keep three rules. A beat that sets ``last`` is the final
beat of its entry, so ``last[0]`` is clear when ``second`` is set. ``RLAST``
falls on beat ``ARLEN`` of the burst. The beats of one burst are not
interleaved with beats of another burst.

Write responses
~~~~~~~~~~~~~~~

B responses pass through the B register unchanged. The network side sends a
B response only after the burst's last W entry has left the tile side, so a
B never precedes the burst's ``WLAST`` on the tile port.

Resets
------

Tile reset
~~~~~~~~~~

The tile reset clears every valid bit and all control state of the tile
side. Registers that hold only addresses, IDs or data keep their contents,
because none of them is read before its valid bit is set. While the reset
lasts, the tile port accepts nothing and presents no response. The crossing FIFOs carry
the reset to the network side, which retires the tile's bursts, and
``net_active_i`` stays low until that is done. The ports open three tile
cycles after ``net_active_i`` rises, and an address that the master has held
since the reset ended is accepted then.

Network reset
~~~~~~~~~~~~~

A network reset alone loses every request and response inside the network
side and the crossing FIFOs, while the master keeps its own view of the
bursts it has outstanding. The tile side keeps that view consistent.

AW and AR stop being accepted two tile cycles after ``net_active_i`` falls.
A burst accepted in those two cycles is treated like every other burst caught
by the reset. Addresses still in the AW and AR registers, words in the W
output register and the word the packer is merging are discarded, because the
network side will never see the rest of their bursts. Every burst that was
outstanding at that moment is then ended by the tile side:

- Read data and write responses already received by the tile side leave
  first, in their usual order.
- Each read burst receives its remaining beats with ``RRESP`` SLVERR and zero
  data, and ``RLAST`` on its final beat. A burst that was cut off in the
  middle on the R port is finished before any other, so bursts never
  interleave. The bursts of one ID are ended in AR order, one burst at a time.
- W beats still owed by write bursts accepted before the reset are accepted
  and dropped, also while the network side is still in reset. They never join
  a later burst.
- Each write burst receives one B with ``BRESP`` SLVERR. It leaves only after
  the burst's last W beat has been accepted.

The endings do not wait for the network side and can leave while it is still
in reset. AW and AR open again once the network side is running and every
burst that was outstanding at the reset has completed on the tile port. No new
response of an ID can therefore come before the endings of that ID. The new
requests wait in the network side until software has loaded the routing
tables and cleared DRAIN.

Note that the reopening depends on the master. It must take the R and B
endings and send the owed W beats, which an AXI4 master does without waiting
for another address handshake.

The following outcomes are free, and a testbench must accept either.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A read outstanding at the reset
     - Its beats received before the reset carry the network's data and
       response. Every later beat is an SLVERR ending. Where the split falls
       depends on the crossing's timing.
   * - A write outstanding at the reset
     - One B, with the network's response if it had reached the tile side,
       otherwise SLVERR
   * - Endings of different IDs
     - Any order between IDs

Assertions
----------

Each module ends with concurrent assertions. They check the following.

- Valid is held with stable data until ready on the AW, AR and W crossing
  outputs and on R and B of the tile port.
- No B response is sent before the burst's last W beat, and ``WLAST`` and
  ``RLAST`` fall at the beat count of the burst.
- R beats of two bursts never interleave, the SLVERR endings included, and
  endings are produced only while the ports are closed.
- No address is accepted while the network side is in reset, and no response
  comes from the network while endings are due.
- Read and write burst counts stay within their limits, and the free read
  slots agree with the read count.

Implementation notes
--------------------

The read record holds one slot per outstanding read burst in flops, linked in
a list per ID. Each ID keeps the number of beats left in its oldest burst, and
each slot keeps the length of the burst linked after it. A beat is counted one
cycle after it enters the R register, which keeps the slot lookups off the R
path, and an SLVERR ending counts its own beats. No search is needed.
A free slot is found by a priority encoder over 64 flops. Write bursts need
only a count per ID of bursts whose last W beat has been accepted, because
all B responses of one ID are alike. The same counter module
(``cld_ni_tile_count``) serves both directions. It keeps the total that
limits new bursts, a count per ID and the lowest ID with a burst counted, and
it is sized by the burst limit and the width of the count per ID. The packer derives every chunk and word
decision from the low eight address bits and increments the upper bits
separately, to keep the beat loop short at 600 MHz.

Status
------

Verilator ``-Wall``, slang and the Yosys elaboration check report nothing on
these modules. Timing at 600 MHz has been estimated only from a placed,
unrouted trial at the slow corner, which closed with little margin after
resizing. The project's layout flow has not been run on this block.
