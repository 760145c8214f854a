Initiator network side
======================

The network side of the initiator interface turns the tile's AXI4 bursts into
request packets and puts the answers back into AXI order. It runs on the
network clock, behind the five clock-crossing FIFOs of ``cld_ni_axi_init``,
and contains the following units:

- the read splitter (``cld_ni_net_read_split``), which cuts read bursts into
  chunks
- the write collector (``cld_ni_net_write_collect``), which gathers the packed
  write words of a chunk in one of two chunk buffers
- the issue stage in ``cld_ni_init_net``, which decodes the chunks of each
  stream in its own copy of ``cld_ni_net_decode``, holds chunks that must
  wait for an older one, reserves reorder-buffer space and builds the request
  header
- injection (``cld_ni_net_inject`` with the token bucket
  ``cld_ni_net_bucket``) and ejection (``cld_ni_net_eject``)
- the reorder buffer (``cld_ni_rob``, with its read engine in
  ``cld_ni_rob_read``)
- the node registers and latency monitors (``cld_ni_net_regs``)

.. code-block:: text

              +---------------------- cld_ni_init_net -----------------------+
   AR ------->| read splitter ----> decode --+                              |
              |                              +--> issue --> lanes (VC 1, 2) |--> injection
   AW, W ---->| write collector --> decode --+      |          ^             |
              |   (chunk buffers) ----------------- | ---------+ data       |
              |                                     v                        |
   R, B <-----| tile outputs <---------------- reorder buffer <-------------|<-- ejection
              +--------------------------------------------------------------+

The wrapper ``cld_ni_axi_init`` contains the tile side (``cld_ni_init_tile``,
described in its own chapter), the crossings and this network side. The
network reset arrives already synchronized. The raw tile reset goes through a
``cld_rst_sync`` in the tile clock.

Wrapper ports
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Meaning
   * - ``clk_tile_i``, ``rst_tile_ni``
     - in
     - Tile clock (600 MHz) and raw tile reset, active low
   * - ``axi_req_i``, ``axi_rsp_o``
     - in, out
     - AXI4 slave port of the tile
   * - ``clk_noc_i``, ``rst_noc_ni``
     - in
     - Network clock (480 MHz) and network reset, active low and already
       synchronized
   * - ``node_id_i``
     - in
     - Node of this interface (strap)
   * - ``inj_flit_o``, ``inj_credit_i``
     - out, in
     - Local injection link to the router and its credit returns
   * - ``ej_flit_i``, ``ej_credit_o``
     - in, out
     - Local ejection link from the router and its credit returns
   * - ``dest_valid_i``
     - in
     - Request-class valid bit of every destination in the local router's
       table
   * - ``cfg_req_i``, ``cfg_rsp_o``
     - in, out
     - Configuration bus
   * - ``idle_o``
     - out
     - High when this interface has stopped for the drain (see Drain)
   * - ``unroute_o``
     - out
     - One-cycle report of a request to an unroutable destination
   * - ``irq_o``
     - out
     - Latency interrupt, the OR of the two ``LAT_STATUS`` bits

Chunks
------

Every request travels as one or more chunks. A chunk is the part of a burst
that falls inside one 128-byte block, so every packet names one block.

A read burst is split at every 128-byte boundary and at the wrap point of a
WRAP burst. A FIXED burst gives one chunk per beat. Because 4 KiB is a whole
number of blocks, the 4 KiB boundary is always a chunk boundary as well. The
splitter produces a chunk every second cycle, which is the rate at which issue
takes them.

Write chunks are marked by the tile side. The collector fills a chunk buffer
with the packed words of one chunk (up to four words of 32 bytes with their
strobes) until it sees the entry marked as the chunk's last. Only then can the
chunk be issued, because the request header carries the strobes of the whole
block. While one buffer waits for injection, the other one fills. A buffer is
released when the last data flit of its packet has been injected, or at once
when the chunk is answered locally.

Address decode
--------------

Each chunk is decoded on its own address. Region r is hit when
``(addr & ~addr_mask) == addr_base`` for that region. Inside a region, the
access point is ``AP_TABLE[r][addr[9:7]]``, so consecutive blocks are spread
over the access points of the region. The destination endpoint of an access
point is fixed by the configuration (its router node and the direction that
faces the region).

Some chunks are answered by the interface without a packet. These answers take
their place in per-ID order in the reorder buffer like any other.

.. list-table:: Local answers
   :header-rows: 1
   :widths: 55 15 30

   * - Case
     - Answer
     - Also
   * - WRAP burst with a length other than 2, 4, 8 or 16
     - SLVERR
     -
   * - WRAP burst whose start is not aligned to the beat size
     - SLVERR
     -
   * - Beat size above 16 bytes, or burst type 3
     - SLVERR
     -
   * - Address outside every region window
     - DECERR
     -
   * - Destination node without a valid request entry in ``dest_valid_i``
     - DECERR
     - ``unroute_o`` pulse with this node and the destination endpoint

The first rule that matches applies. A forbidden read burst still returns
AxLEN+1 beats, walked as INCR of size min(AxSIZE, 4), every beat with SLVERR.
The write data of a forbidden burst is dropped. An errored read beat carries
the error response and zero data. The unroutable report is made once per
chunk, so a long burst can report several times.

An exclusive request (AxLOCK set) is performed as a normal access. Its answer
is OKAY (or an error), never EXOKAY. An EXOKAY arriving from a target is
passed on as OKAY. AxCACHE, AxPROT and AxQOS are carried in the header.
AxREGION is not carried.

Quality of service
------------------

A burst whose AxQOS is at or above the ``NI_CTRL`` threshold is express when
express is enabled in ``NI_CTRL``. Its packets are injected on VC 2 and pass
the token bucket. Every other packet is injected on the adaptive request VC
(VC 1). The interface never injects on the escape VC.

The bucket gains ``BUCKET_RATE`` 1/256 of a flit every cycle, up to
``BUCKET_DEPTH`` flits, and every express flit costs one flit of tokens. An
express flit can leave only when the bucket holds at least one flit of tokens.
The bucket is full after reset. A depth of 0 is treated as 1, so express
packets are never blocked for good.

Ordering
--------

The network can deliver any two packets in either order. The reorder buffer
restores per-ID order of the answers, and two rules keep the order of the
accesses themselves:

- A write chunk waits while an older write burst with the same ID still owes
  an answer for a chunk to the same 128-byte block.
- A read chunk waits while an older read chunk with the same ID that overlaps
  its bytes has not been answered. This includes the chunks of one FIXED
  burst, which all read the same bytes.

Without the read rule, two same-ID reads of one flag could be executed in
reverse order, and the older value would be returned last.

Note that the write rule is kept per burst, not per chunk. Once a burst has an
answer outstanding for any chunk, every block it has issued to counts as
outstanding. The chunks of a FIXED write burst therefore go one at a time, and
the last chunk of a WRAP write that returns to its first block waits for the
burst's earlier chunks. A write burst that crosses a 4 KiB boundary (which
AXI4 forbids) waits at the boundary until its earlier chunks are answered.

All other meetings on one address are unordered, as in AXI4. A read and a
write, or two accesses with different IDs, can be executed in either order.

Issue
-----

A chunk spends one cycle in decode. The decode and the hazard check are
redone every cycle while the chunk waits, so a chunk sees a change in the
tables or an answer one cycle late at most. A chunk is issued when nothing
holds it, the reorder buffer has room (a free slot for a read chunk, a free
entry for the first chunk of a write burst) and its injection lane has room.
One chunk is issued per cycle, alternating between reads and writes when both
are ready. Each of the two streams can issue a chunk every second cycle.

Chunks are not issued while the drain bit is set, while the tile port is
closed, or during a tile-reset flush. A burst already partly issued simply
pauses.

Packets
-------

Every packet starts with a ``cld_header_t`` head flit. Its ``src`` is this
node's local port and its ``dst`` is the access point found by decode.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Packet
     - Contents
   * - Read request
     - One flit. ``addr`` is the address of the chunk's first byte,
       ``word_first`` and ``word_last`` are the first and last 32-byte words
       it touches, and ``tag`` is ``{1'b0, slot}``.
   * - Write request
     - Head flit plus one data flit per word from ``word_first`` to
       ``word_last``. ``addr`` is the address of ``word_first``, ``strb`` holds
       the byte strobes over the whole block, and ``tag`` is
       ``{1'b1, 1'b0, entry}``.

The answers are described with the reorder buffer. A target must echo
``tag``, ``word_first`` and ``word_last``.

Injection and ejection
----------------------

Each request VC has a lane with room for two packets and a credit counter
that starts at 4. The lane with a sendable flit and a credit wins the link,
express first. Flits of the two lanes can interleave on the link, since they
use different VCs. A new packet can follow a tail on the same VC as soon as a
credit is available, because the local link is exempt from the rule that an
adaptive VC must be empty before a new packet is granted.

Ejection registers each flit and returns its credit in the next cycle. The
reorder buffer takes a response flit in every cycle, so the four-flit buffer
of each VC that the router assumes is never more than one flit full. A
request-class flit should never reach an initiator. It is dropped and its
credit is returned.

Reorder buffer
--------------

The reorder buffer (``cld_ni_rob``) holds the answers of one initiator
interface until they can leave in AXI order. It contains 64 read slots of one
128-byte chunk each and 32 write entries of one write burst each. Read data
sits in four one-port 64 by 256 RAMs, one per 32-byte word of a slot. Every
other piece of state is in flops. Per-ID linked lists (head, tail and next
pointers) keep the order of the slots and of the entries. The slot lists also
keep one registered flag per ID that is set while the head slot is complete.
The flag is updated from the head that the list will hold in the next cycle,
so the read engine chooses among the IDs from registers and looks up a head
slot only for the chunk it loads.

You reserve a slot or entry before the matching request packet is injected.
The answer therefore always finds its place, and the response port never
applies back-pressure. The reorder buffer returns R beats and B responses in
reservation order per AXI ID. Different IDs are independent and can overtake
each other.

Ports
~~~~~

All ports are in the network clock. ``rst_ni`` is the active-low asynchronous
network reset.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Meaning
   * - ``rd_rsv_valid_i``, ``rd_rsv_ready_o``
     - in, out
     - Read chunk reservation handshake. ``rd_rsv_ready_o`` is high when a
       slot is free and does not depend on ``rd_rsv_valid_i``.
   * - ``rd_rsv_id_i``
     - in
     - AXI ID of the burst.
   * - ``rd_rsv_offset_i``
     - in
     - Byte offset of the chunk's first beat inside its 128-byte block. It can
       be unaligned to the beat size.
   * - ``rd_rsv_size_i``
     - in
     - Beat size as AxSIZE (0 to 4).
   * - ``rd_rsv_beats_i``
     - in
     - Number of beats in the chunk, 1 to 128.
   * - ``rd_rsv_first_i``, ``rd_rsv_last_i``
     - in
     - The chunk is the first or the last chunk of its burst.
   * - ``rd_rsv_local_i``, ``rd_rsv_resp_i``
     - in
     - The chunk is answered locally with ``rd_rsv_resp_i``. No response
       packet will come for it.
   * - ``rd_rsv_slot_o``
     - out
     - Slot taken by the reservation, valid in the handshake cycle. It goes
       into the request tag.
   * - ``wr_rsv_valid_i``, ``wr_rsv_ready_o``
     - in, out
     - Write chunk reservation handshake. With ``wr_rsv_first_i`` set, the
       ready needs a free entry. Otherwise the ready is high.
   * - ``wr_rsv_id_i``
     - in
     - AXI ID of the burst, used when ``wr_rsv_first_i`` is set.
   * - ``wr_rsv_first_i``, ``wr_rsv_last_i``
     - in
     - The chunk opens a new entry, or closes the open entry. A one-chunk
       burst sets both.
   * - ``wr_rsv_local_i``, ``wr_rsv_resp_i``
     - in
     - The chunk is answered locally with ``wr_rsv_resp_i``.
   * - ``wr_rsv_entry_o``
     - out
     - Entry of the chunk (the new entry or the open one), valid in the
       handshake cycle.
   * - ``wr_cut_i``
     - in
     - Closes the open entry as if its last chunk had been reserved. It has no
       effect when no entry is open.
   * - ``rsp_flit_i``
     - in
     - Response flit from ejection. It is taken in every cycle in which its
       valid bit is set.
   * - ``r_valid_o``, ``r_ready_i``, ``r_o``
     - out, in, out
     - Read data entries (``cld_rpack_t``) towards the tile clock crossing.
   * - ``b_valid_o``, ``b_ready_i``, ``b_o``
     - out, in, out
     - Write responses (``cld_tile_b_t``) towards the tile clock crossing.
   * - ``flush_i``
     - in
     - The tile side is in reset. Answers are retired without output.
   * - ``rd_waiting_o``
     - out
     - One bit per slot, set from the reservation of a network chunk until
       the tail of its response has been taken.
   * - ``wr_pending_o``
     - out
     - One bit per entry, set while at least one of its network chunks has
       no response yet.
   * - ``empty_o``
     - out
     - No slot or entry is in use and no R or B output is pending.
   * - ``lat_rd_valid_o``, ``lat_rd_o``
     - out
     - Read burst latency, valid for one cycle.
   * - ``lat_wr_valid_o``, ``lat_wr_o``
     - out
     - Write burst latency, valid for one cycle.

Both ``*_valid_o`` outputs follow the usual valid and ready rules. Once
asserted, a valid stays high with stable data until the ready is seen, unless
``flush_i`` rises.

Read chunks
~~~~~~~~~~~

A read chunk covers the beats of one burst that fall inside one 128-byte
block. Beat 0 is at ``rd_rsv_offset_i``. Beat k is at the offset aligned down
to the beat size plus k times the beat size. The caller must keep every beat
inside the block.

A read response packet consists of a head flit and one data flit per word,
from ``word_first`` to ``word_last`` of its header, in order. The head carries
``pkt_type`` ``PktReadRsp``, the tag ``{1'b0, slot}`` and one RRESP per word.
The slot is complete once its tail flit has been taken. Flits of packets on
different response VCs can arrive interleaved. Within one VC a packet's flits
are contiguous.

The R output sends the chunks of a burst in order, and never mixes two bursts.
A burst starts only when it is the oldest burst of its ID that has not been
sent. Among the IDs that can start, the one that has waited longest goes
first. For each chunk, consecutive beats that fall in one 32-byte word are
packed two at a time into one ``cld_rpack_t`` entry. Beats of different
chunks are never packed together. The fields of an entry are set as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``id``
     - AXI ID of the burst
   * - ``data``
     - The 32-byte word that holds the beats. It is zero for a local answer.
   * - ``second``
     - Set when the entry carries two beats
   * - ``half[i]``
     - Address bit 4 of beat i
   * - ``resp[i]``
     - RRESP of the word (from the response header, or ``rd_rsv_resp_i`` for
       a local answer), with EXOKAY turned into OKAY
   * - ``last[i]``
     - Set on the last beat of the burst's last chunk

Fields of an absent second beat are zero. The output can send one entry per
cycle. The read engine (``cld_ni_rob_read``) reads a word from its RAM in one
cycle and forms the entry in the next. A response word written in the same
cycle to the same RAM takes precedence and the read engine waits one cycle.

RAM banks
~~~~~~~~~

Each bank is a ``cld_ram_1p`` of 64 words of 256 bits. A request with the
write enable low reads one word, and its data is valid only in the cycle after
that request. With ``CLD_ASAP7_MACROS`` defined, as ``make synth`` does, the
bank is the ASAP7 macro ``fakeram7_64x256`` and the wrapper passes the macro
output straight through,
with no register of its own. Without it, the bank is an array of flops. The
``ram_macro`` testbench runs the wrapper on a simulation model of the macro,
and every other testbench uses the array.

In simulation the wrapper drives its read data unknown in every other cycle,
because the macro defines its output only in the cycle after a read. Under
Verilator, which has no unknown values, it drives a fresh random word in those
cycles instead, so a user that took data late would receive a wrong word. The
read engines of this reorder buffer and of the stream receiver take read data
only in the cycle after their bank read, and each carries an assertion of
that. ``common_units/ram_random`` and ``ram_macro/ram_random`` check the data
in the cycle after every read and fail if a word is still shown after that
cycle.

Write entries
~~~~~~~~~~~~~

A write entry is opened by the first chunk of a burst and stays open until the
chunk marked last (or ``wr_cut_i``). Only one entry is open at a time. A write
response packet is one flit with ``pkt_type`` ``PktWriteRsp``, the tag
``{1'b1, 1'b0, entry}`` and ``bresp``. One arrives for every network chunk of
the entry.

Once the entry is closed and every chunk has been answered, and every older
entry of the same ID has left, a B response leaves with the most severe
response of its chunks (DECERR over SLVERR over OKAY). EXOKAY is never
produced.

Flush
~~~~~

While ``flush_i`` is high, the R and B outputs stay low. Slots leave as soon
as they are complete and at the head of their ID, whatever the burst
boundaries, and entries leave as soon as they are closed and answered. Data
already formed for the R output is discarded. Response flits are still taken.
You must assert ``wr_cut_i`` when the flush starts, so that a burst cut short
does not leave its entry open, and you must not reserve while ``flush_i`` is
high.

Latency
~~~~~~~

The latency of a burst is counted in network cycles from the cycle its first
chunk is reserved (the cycle it is issued) to the cycle the read engine reads
the word of its last R entry, or to the cycle its B response is first
presented. It includes the time spent waiting
for the tile to take earlier data. It saturates at 65535. Bursts retired
during a flush report nothing. A burst whose answer never arrives is never
reported, so you should also watch for a monitor that stops moving.

Registers
---------

The interface decodes the node registers at offsets ``0x400`` to ``0x418``
and the access-point tables at ``0x800 + 0x20*r + 4*e`` for the regions that
exist. It answers one cycle after the request. Other offsets are left to the
router and, when nobody answers, end in PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Behaviour
   * - ``NI_CTRL``
     - Express enable and QoS threshold, used from the cycle after the write.
   * - ``BUCKET_RATE``, ``BUCKET_DEPTH``
     - Token bucket settings. A lower depth takes effect in the next cycle.
   * - ``LAT_READ_MAX``, ``LAT_WRITE_MAX``
     - Largest latency seen. Any write clears the register. A sample that
       arrives in the same cycle as the clearing write is kept.
   * - ``LAT_THRESHOLD``
     - A latency strictly above it sets the matching ``LAT_STATUS`` bit.
   * - ``LAT_STATUS``
     - Write 1 to clear. A new sample in the same cycle sets the bit again.
   * - ``AP_TABLE[r][e]``
     - A write whose bits [3:0] are at or above the region's access-point
       count is answered with an error and changes nothing. The other bits
       are ignored. The reset value is e modulo that count.

Drain
-----

The interface samples the drain bit of the configuration bus every cycle.
While it is set, no new chunk is issued. ``idle_o`` is high when the drain bit
has been seen, nothing waits in the injection lanes or on the link, and no
network chunk is still to be answered. Chunks that wait in the splitter or the
collector do not keep ``idle_o`` low, because they have not started. A
response still owed by a region does keep it low.

Clock crossings
---------------

Each of the five crossings is a ``cld_async_fifo`` of depth 8 with Gray-coded
pointers and two-flop synchronizers. Its write and read sides are reset
separately. The valid, ready and active outputs of a side change only at an
edge of that side's clock, except that a side's own reset closes it at once.

A reset of either side empties the whole FIFO. The two sides agree on the
clear through a four-phase handshake:

1. A side raises a clear request when its reset is asserted and holds it until
   the other side acknowledges, so you can use a reset shorter than a cycle of
   the other clock.
2. The other side sees the request through its synchronizer, closes its port
   at that edge, clears its pointer and acknowledges.
3. The requesting side then clears its own pointer and withdraws its request,
   and the other side withdraws the acknowledgement.
4. A side opens again (``wr_active_o`` or ``rd_active_o`` high) when its own
   request is finished, the other side reports its request finished, and no
   request from the other side is pending.

The pointers are cleared only in this handshake, never by the reset itself.
An asynchronous clear would move a Gray pointer by more than one step under
the other side's synchronizer while that side is still open.

A side that is not in reset closes at the latest at the third edge of its own
clock after the other side's reset is asserted (the second edge in RTL
simulation). Outside that window a side is never open while the other side
is in reset. When
the read side closes, it withdraws ``rd_valid_o`` even if the entry on offer
was not taken.

.. list-table:: Entries around a reset of either side
   :header-rows: 1

   * - Entry
     - Outcome
   * - Held in the FIFO when the reset is asserted
     - Delivered if the read side takes it before it closes, otherwise
       discarded
   * - Accepted by the write side after the reset is asserted and before the
       write side closes
     - Delivered if the read side takes it before it closes, otherwise
       discarded
   * - Accepted after the write side has opened again
     - Delivered

An entry is never delivered twice, never delivered out of order and never
delivered after the read side has closed for the reset that discards it.

Resets
------

A network reset clears every valid bit and all control state of the network
side, including the reorder buffer, and holds the network side of every
crossing in reset. The tile side then ends the outstanding bursts itself, as
its own chapter describes. Registers that hold only addresses, IDs, headers or
data are not reset. Each of them is written before the valid bit that guards
it is set.

A tile reset alone is seen through the crossings, whose network sides report
that the tile side has gone. The interface then:

1. closes the tile port and holds the network side of all five crossings in
   reset, so the tile side stays closed;
2. drops the burst being split, the collected write chunks that were not
   issued and the queued write addresses, which cuts every open burst down to
   the chunks already issued;
3. closes the open write entry, lets the issued chunks complete and retires
   every slot and entry without output;
4. releases the crossings once the reorder buffer and the injection lanes are
   empty.

The port opens again when the crossings report both sides out of reset. A
burst cut short therefore never blocks a later burst of the same ID.
