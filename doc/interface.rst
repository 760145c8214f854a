Interface specification
=======================

This document specifies what is seen at the ports and registers of the
memory build, ``cld_noc_mem``. It is written so that you can verify the block
from it without reading the RTL. The register map is in :doc:`registers`, and
the unit documents describe how each rule is met.

Top level
---------

``cld_noc_mem`` connects one AXI4 slave port per tile to the region memories
through an 8x8 virtual-channel mesh. Every build-time size comes from the
``CFG`` parameter of type ``cld_pkg::cld_cfg_t``. The default configuration
``cld_pkg::CldDefaultCfg`` has these regions.

.. list-table:: Default regions
   :header-rows: 1

   * - Region
     - Tiles covered
     - Address window
     - AXI ports
     - Access points
   * - 0, activation buffer
     - x 3..4, y 3..4
     - 0x8000_0000 to 0x80FF_FFFF
     - 4
     - 8
   * - 1, weight memory
     - x 0, y 2..5
     - 0x4000_0000 to 0x43FF_FFFF
     - 2
     - 6

A region removes the routers under it, which leaves 56 tiles. Tiles are
numbered in node order over the live nodes, where the node id is y times the
mesh width plus x. Region AXI ports are numbered region by region, so ports 0
to 3 belong to region 0 and ports 4 and 5 to region 1.

Inside a region, access points are numbered along its border: the south side
from west to east, the east side from south to north, the north side from east
to west and the west side from north to south. A border step outside the mesh
or inside a region is skipped. Counted over all regions (global access-point
order), access points are taken region by region, so the eight of region 0
come first.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``CldDefaultCfg``
     - Mesh size, regions, widths and capacities
   * - ``tile_req_t``, ``tile_rsp_t``
     - ``cld_tile_req_t``, ``cld_tile_rsp_t``
     - Tile AXI4 channel bundles, 128-bit data, 4-bit IDs, 32-bit addresses
   * - ``region_req_t``, ``region_rsp_t``
     - ``cld_region_req_t``, ``cld_region_rsp_t``
     - Region AXI4 channel bundles, 256-bit data, 8-bit IDs
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``cld_apb_req_t``, ``cld_apb_rsp_t``
     - APB4 bundles, 24-bit address, 32-bit data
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
   * - ``clk_noc``
     - in
     -
     - Network clock, 480 MHz
   * - ``rst_noc_n``
     - in
     - async
     - Network reset, active low, released synchronously inside
   * - ``clk_tile``
     - in
     -
     - Tile clock, 600 MHz, asynchronous to ``clk_noc``
   * - ``rst_tile_n[t]``
     - in
     - async
     - Reset of the tile side of interface t, active low
   * - ``tile_req_i[t]``, ``tile_rsp_o[t]``
     - in, out
     - ``clk_tile``
     - AXI4 slave of tile t
   * - ``region_req_o[p]``, ``region_rsp_i[p]``
     - out, in
     - ``clk_noc``
     - AXI4 master of region port p
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``clk_noc``
     - APB4 slave for configuration
   * - ``irq_o``
     - out
     - ``clk_noc``
     - Interrupt, level, active high

The logic works at any ratio of ``clk_tile`` to ``clk_noc``. Timing and the
bandwidth figures are given at 600 MHz for ``clk_tile`` and 480 MHz for
``clk_noc``.

Bring-up
--------

After the network reset the DRAIN bit is set and the routing tables are
empty, so no request leaves any interface. Tile ports accept requests, which
wait inside the interfaces. Software loads the routing table of every router
over APB, optionally changes the access-point tables, express settings and
latency thresholds, and then clears DRAIN. Traffic starts once the cleared
DRAIN has passed the configuration tree, in the (D+1)th cycle after the
PREADY cycle of that write, where D is the depth of the tree (5 at 8x8, see
:doc:`registers`, Configuration tree).

To change a routing or access-point table later, you set DRAIN, poll
STATUS.DRAINED until it reads 1, write the tables, and clear DRAIN. Table
writes at any other time complete with PSLVERR and change nothing. DRAINED
reads 1 only when every interface has seen DRAIN, nothing is waiting to be
injected, no request is still to be answered by a region, every target
interface has an empty tracking table and every router is empty with all
credits returned.

Tile port
---------

Each tile port is an AXI4 slave with 128-bit data. It supports INCR, WRAP and
FIXED bursts of every length AXI4 allows, every transfer size up to 16 bytes,
unaligned INCR starts and any write strobe pattern. At most 64 read bursts and
32 write bursts may be outstanding per port. The port stops accepting AR or AW
when either limit, or the reorder buffer's space for the new burst, is
reached.

The address selects a region when ``(addr & ~addr_mask) == addr_base`` for
that region. Address bits 9 to 7 then select one of eight entries in the
interface's access-point table for that region, which names the access point
that carries the request. The region receives the full address.

A request whose AxQOS is at or above the interface's QoS threshold travels
as express traffic when express is enabled in NI_CTRL. Express packets use
their own virtual channels and always win switch allocation, and the
interface's token bucket limits their rate. Other requests travel as best
effort.

.. list-table:: Responses answered by the interface
   :header-rows: 1

   * - Case
     - Response
   * - Address outside every region window
     - DECERR on every beat or on B
   * - Region reached through an access point whose node has no valid
       request route in the local router's table
     - DECERR, and the UNROUTE log records the destination
   * - WRAP burst with a length other than 2, 4, 8 or 16
     - SLVERR
   * - WRAP burst whose start address is not aligned to the transfer size
     - SLVERR
   * - Transfer size wider than 16 bytes
     - SLVERR
   * - Exclusive access (AxLOCK set)
     - Performed as a normal access, answered OKAY, never EXOKAY
   * - Error from the region
     - SLVERR or DECERR on the read beats whose bytes it covered, and the
       most severe response of all chunks on B

Exclusive access is not supported, because requests from one tile reach the
region through different tracking entries and so with different AXI IDs. An
OKAY answer to an exclusive write tells the master that exclusives are not
available.

A write burst gets one B once every part of it has been answered. Its BRESP is
the most severe response of its parts, in the order DECERR, SLVERR, OKAY.
Every read beat carries the response of the 32-byte word it came from.

Region port
-----------

Each region port is an AXI4 master with 256-bit data and 8-bit IDs. Every
request covers one chunk, a contiguous byte range inside one 128-byte block.
A request is an INCR burst of 32-byte transfers (AxSIZE 5) of one to four
beats that does not leave its block. Write strobes mark the bytes of the
chunk. AxQOS, AxCACHE and AxPROT come from the tile's request. AxLOCK is zero.

The AXI ID carries the access point and the target's tracking entry. Bits
[4:0] are the entry, and bits [7:5] are the position of the access point
among those that the port serves. W beats follow AW order, and the beats of a
write may be offered before its AW has been accepted, as AXI4 allows. RREADY
is low while RVALID is low, and BREADY is low while BVALID is low, whatever
RID and BID show then, including unknown values. While VALID is high, READY
depends combinationally on the ID, because it is the ready of the target that
the ID names.

A region slave must meet these rules.

- It returns the beats of one read burst together, with no beats of another
  burst between them (read interleaving depth one). The target interface
  asserts this.
- It may return responses of different IDs in any order.
- It sits in the network clock domain and is reset with ``rst_noc_n``.

Stream build
------------

The tile and access-point ports and the registers of the stream build are
specified in :doc:`stream`. Every stream register write, RX_WINDOW included,
needs STATUS.DRAINED. A write of a receive window while its flow receives is
therefore refused with PSLVERR and the window stays as it was. Under drain
you can move a window and change its size in mid-sequence. The expected
sequence number and the sender's credits are kept, and the next packet of
the flow lands in the new window (:doc:`stream`, Changing a receive window).

Ordering
--------

The network may deliver any two packets in either order. The interfaces
restore the order that AXI4 promises at the tile port and add the rules
below. Wherever two requests meet on one address or resource, this table
gives the outcome or states that the order is free.

.. list-table:: Ordering
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Two responses of one ID at one tile port
     - Returned in request order, reads and writes each
   * - Two writes of one ID from one tile touching one 128-byte block
     - Performed in request order. The later part is held in the interface
       until the earlier one has been answered.
   * - Two reads of one ID from one tile that overlap in bytes, including the
       beats of one FIXED burst
     - Performed in request order. The later part is held until the earlier
       one has been answered, so a location never appears to go backwards.
   * - A read and a write from one tile to one address
     - Order free, as in AXI4. Wait for B before issuing the read to see the
       written data.
   * - Two requests of different IDs from one tile
     - Order free
   * - Requests from different tiles to one address
     - Order free. The region orders them as it accepts them.
   * - Requests from several access points on one region port
     - AR and AW arbitrated by AxQOS, then round robin. W follows AW order.
   * - Express and best-effort packets on one link
     - Express wins switch allocation. Per-ID response order is unaffected.
   * - A table write and traffic
     - Refused unless the network is drained
   * - Reorder-buffer space
     - Reserved before a request leaves, so a response never waits for room

Resets
------

Both resets are asserted asynchronously and released synchronously inside the
block. The network reset is released through a synchronizer and then one
register per level of the configuration tree, so ``cld_cfg``, every router,
every interface and every region wrapper leave reset in the same cycle, D+2
or D+3 network cycles after ``rst_noc_n`` rises. A port never accepts a
transfer while the logic behind it is in reset.

.. list-table:: Reset of one domain alone
   :header-rows: 1

   * - Reset
     - Behaviour
   * - ``rst_tile_n[t]`` alone
     - Tile port t accepts nothing while the reset lasts. The interface stops
       issuing further parts of that tile's bursts, lets the parts already in
       the network complete, and discards their responses. The port opens again
       once the reset has ended and every burst of the tile has been retired.
       Other tiles are unaffected.
   * - ``rst_noc_n`` alone
     - The mesh, tables, interfaces' network sides, target interfaces, region
       ports and the configuration block are reset, and region slaves must be
       reset with them. AR and AW are not accepted while the reset lasts. The
       tile side ends every burst that was outstanding at the reset with
       SLVERR in per-ID order, and these endings may leave while the reset
       still lasts. A read that had returned some beats gets its remaining
       beats with SLVERR. A write gets one B with SLVERR, sent only after the
       burst's last W beat has been accepted. W beats still owed by bursts
       accepted before the reset are accepted, also during the reset, and
       dropped. AR and AW open again once the network side runs and every
       burst outstanding at the reset has ended. New requests then wait in
       the interface until software has loaded the tables and cleared DRAIN.
       Because the tile side sees the reset through a synchronizer, a burst
       accepted in the two tile cycles after the reset starts is ended in the
       same way.

Link and packet formats
-----------------------

The formats are defined in ``cld_pkg``. A link carries per cycle one flit in
each direction and one credit return against each direction's flow.

.. list-table:: Flit (``cld_flit_t``)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - Flit present
   * - ``vc``
     - 3
     - Virtual channel, see below
   * - ``head``, ``tail``
     - 1, 1
     - First and last flit of a packet. A one-flit packet has both.
   * - ``route``
     - 16
     - Route at the receiving router, computed one hop ahead (express
       schedule stamp, unroutable mark, adaptive port mask, escape port).
       Zero on links from interfaces.
   * - ``payload``
     - 256
     - Header on a head flit, 256 data bits on a body flit

.. list-table:: Virtual channels
   :header-rows: 1

   * - VC
     - Class
     - Use
   * - 0
     - request
     - escape
   * - 1
     - request
     - adaptive, best-effort injection
   * - 2
     - request
     - express
   * - 3
     - response
     - escape
   * - 4
     - response
     - adaptive, best-effort injection
   * - 5
     - response
     - express

Every receiver has four flit buffers per VC and returns one credit per flit
it frees. A sender starts with four credits per VC.

.. list-table:: Credit return (``cld_credit_t``)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - One flit of VC ``vc`` has left the receiver's buffer
   * - ``vc``
     - 3
     - VC of the freed flit
   * - ``report``
     - 2
     - Allocation report for the adaptive VC of each class (bit 0 request,
       bit 1 response). Valid on its own, with or without ``valid``.

Between two routers the credit return also carries the allocation reports
that let an adaptive VC be reused before all its credits are back (see
:doc:`router`, VC allocation). On a link between a router and an interface
both ends drive ``report`` as zero and ignore the bits they receive. No packet on any link may be longer than five
flits, which is the longest packet for which adaptive VC reuse is free of
deadlock.

.. list-table:: Head flit (``cld_header_t``), from bit 0 upwards
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``dst``
     - 9
     - Destination endpoint, node [5:0] and port [8:6]. A tile is its node's
       local port (4). An access point is the router's port that faces the
       region.
   * - ``src``
     - 9
     - Source endpoint
   * - ``pkt_type``
     - 3
     - 0 read request, 1 write request, 2 read response, 3 write response
   * - ``tag``
     - 7
     - Reorder-buffer reference, echoed by the target
   * - ``express``
     - 1
     - Request travelled as express
   * - ``prot``, ``cache``, ``qos``
     - 3, 4, 4
     - AXI attributes of the request
   * - ``addr``
     - 32
     - Block base plus 32 times ``word_first``
   * - ``word_last``, ``word_first``
     - 2, 2
     - Last and first 32-byte word of the chunk in its block
   * - ``bresp``
     - 2
     - Write response
   * - ``rresp``
     - 8
     - Read response of each word of the block
   * - ``strb``
     - 128
     - Write strobes over the 128-byte block

.. list-table:: Packets
   :header-rows: 1

   * - Packet
     - Class
     - Flits
   * - Read request
     - request
     - 1
   * - Write request
     - request
     - header and one flit per word ``word_first`` to ``word_last``
   * - Read response
     - response
     - header and one flit per word ``word_first`` to ``word_last``
   * - Write response
     - response
     - 1

Interrupt
---------

``irq_o`` is the OR of the enabled bits of IRQ_STATUS. The route-error and
unroutable-destination bits are set by every event that reaches their log,
including events that only set the log's overflow flag. The latency bit
follows the OR of every interface's LAT_STATUS, D cycles late, and falls by
the PREADY cycle of the write that clears the last LAT_STATUS bit.
