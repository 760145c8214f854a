Target interface and region wrapper
===================================

A region joins the mesh through ``cld_region_wrap``. The wrapper holds one
target interface, ``cld_ni_axi_targ``, per access point of the region, and
one ``cld_axi_mux`` per region AXI port. Each target ejects request packets
from its access-point link, issues them as AXI4 bursts, collects the answers
and sends them back as response packets on the same link. Each mux merges the
targets of one port onto the region's AXI4 master and returns every response
to the target, and so to the access point, that issued the request.

.. code-block:: text

                 +--------------------- cld_region_wrap ---------------------+
   access point  |  cld_ni_axi_targ                                          |
   link 0  <---->|  ejection -> tracking table -> AR, AW, W --+              |
                 |  injection <- read buffers <- R, B  <------+--> cld_axi_mux --> AXI port 0
   link 1  <---->|  cld_ni_axi_targ  <------------------------+              |
                 |                                                           |
   link k  <---->|  cld_ni_axi_targ  <---------------------------> cld_axi_mux --> AXI port p
                 +-----------------------------------------------------------+

Access point k of a region with A access points and P AXI ports is served by
port floor(k*P/A), so each port serves a contiguous run of access points. In
the default configuration region 0 has eight access points on four ports (two
per port) and region 1 has six on two ports (three per port). All logic runs
on the network clock and is reset by the network reset.

Target interface
----------------

Ejection
~~~~~~~~

Request packets arrive on VCs 0 to 2. The target holds four flits per VC and
returns one credit to the router for every flit it takes out of a buffer, at
most one per cycle. The request stage looks at the three buffer heads and
starts one packet per cycle. An express head (VC 2) goes first, and escape
and adaptive heads take turns. A head can start only when the tracking table
has room for its class and, for a write, when a write chunk buffer is free.
Note that the request stage collects a write packet's data flits before it
starts another packet, so an express head can wait for up to four data flits
of a best-effort write.

Tracking table
~~~~~~~~~~~~~~

Every request takes one entry of a 32-entry table, which holds the source
endpoint, tag, class and word range of the chunk. The entry index is the AXI
ID of the request. Best-effort requests may hold at most 28 entries, so the
last four free entries can only go to express requests, which may take any
free entry.
An entry is freed in the cycle the last flit of its response is sent, so an ID
is never reused while the region may still answer it.

Region requests
~~~~~~~~~~~~~~~

A read request becomes an AR as soon as its head flit has been accepted. A
write request is first collected whole in one of two 128-byte chunk buffers,
and its AW is issued when the last data flit has arrived. The W burst follows
from the buffer without gaps, so the region's W channel never waits on the
network. Chunks are written to the region in the order their packets
arrived.

.. list-table:: Region request fields
   :header-rows: 1

   * - Field
     - Value
   * - AxID
     - Tracking entry in bits [4:0]. The mux fills the upper bits.
   * - AxADDR
     - 128-byte block of the header address plus ``word_first`` * 32
   * - AxLEN
     - ``word_last`` - ``word_first``
   * - AxSIZE, AxBURST
     - 5 (32 bytes), INCR
   * - AxQOS, AxCACHE, AxPROT
     - From the request header
   * - AxLOCK, AxREGION
     - 0
   * - WDATA
     - Data flit of the beat's word, whole
   * - WSTRB
     - Bits [32*w+31:32*w] of the header's ``strb`` for word w

Responses
~~~~~~~~~

B is always accepted, because its entry is already held. The read beats of
one burst are collected in one of two read buffers, and the response packet
is sent once the last beat is in. R is stalled only when a new burst starts
and both read buffers are still full or sending.

A response goes out on VC 5 when its request came on VC 2, and on VC 4
otherwise. The target keeps a credit count per response VC, starting at four,
and sends a flit only with a credit. Express flits go first, and flits of the
two VCs may interleave on the link. When a read and a write response of one
class are both ready, they take turns.

.. list-table:: Response packets
   :header-rows: 1

   * - Packet
     - Header fields
     - Flits
   * - Read response
     - ``dst`` = request ``src``, ``src`` = own endpoint, ``pkt_type`` 2,
       ``tag``, ``word_first`` and ``word_last`` echoed, ``express`` = class,
       ``rresp[w]`` = RRESP of word w
     - Header, then the data of ``word_first`` to ``word_last`` in order
   * - Write response
     - ``dst``, ``src``, ``tag``, ``express`` as above, ``pkt_type`` 3,
       ``bresp`` = BRESP
     - One

All other header fields are zero, including ``rresp`` of the words outside
the range. An SLVERR or DECERR on any beat, also in mid-burst, is carried in
that word's ``rresp`` and the other words keep their own responses.

Region wrapper
--------------

The wrapper gives each target its endpoint (the node of the router outside
the region and the port of that router which faces the region) from the
access-point numbering of the configuration. The mux of a port serves n
targets, n at most eight.

.. list-table:: Region ID
   :header-rows: 1

   * - Bits
     - Meaning
   * - [7:5]
     - Position of the access point among those of the port, 0 for the
       lowest-numbered one
   * - [4:0]
     - Tracking entry in that target

AR and AW are arbitrated separately. The request with the highest AxQOS wins,
and among equal AxQOS the grant goes round robin, starting after the last
winner. The mux records the order of accepted AWs and passes W beats in that
order. R and B are steered by the ID prefix to their target. The mux places
two-entry queues on AR, AW and W, so each request reaches the port one cycle
after its target offered it.

Region slaves
-------------

A region slave must return the beats of one read burst together, with no
beats of another burst between them. Both the target and the mux carry an
assertion on this. Apart from that, responses of different IDs may come in
any order, and the slave may stall any channel for any time. The slave is
in the network clock domain and must be reset with the network reset.

The mux drives RREADY and BREADY low while RVALID and BVALID are low, so the
slave may drive any ID, even an unknown one, while it shows no response. With
VALID high, READY is the ready of the target that the ID names and depends
combinationally on RVALID, RID, BVALID and BID. The slave must therefore not
make RVALID or BVALID depend on the ready of the same cycle, which AXI4
forbids anyway. Assertions in the mux check that READY stays low while VALID
is low.

Ordering
--------

Every outstanding request at the region has its own ID, so the order in
which the region performs two requests is free, including two requests to one
address that came through one target. Requests through different targets of
one port leave in arbitration order, and requests on different ports are not
ordered at all. Where the initiator needs an order, it holds the later chunk
until the earlier one has been answered.

Reset and idle
--------------

While ``rst_ni`` is low, every AXI valid and ready output is low, no flit is
sent and no credit is returned, and requests and responses in flight are
lost. Because the routers and region slaves are reset at the same time, a
flit or response that belonged to the old traffic never arrives. The target
takes a request at the first clock edge after the reset ends.

``idle_o`` is high when the tracking table, the ejection buffers, the read
buffers and the outgoing flit register are empty and no credit return is
pending. It is used for the drained status, so a high ``idle_o`` means that no
response is still to come from this target.

Ports
-----

.. list-table:: ``cld_ni_axi_targ``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Network clock and reset, active low
   * - ``endpoint_i``
     - in
     - Own endpoint strap, used as ``src`` of responses
   * - ``ej_flit_i``, ``ej_credit_o``
     - in, out
     - Requests from the access-point link and their credits
   * - ``inj_flit_o``, ``inj_credit_i``
     - out, in
     - Responses to the access-point link and the router's credits
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - AXI4 master, IDs in the low five bits
   * - ``idle_o``
     - out
     - Nothing outstanding

.. list-table:: ``cld_region_wrap``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``ap_flit_i``, ``ap_credit_o``
     - in, out
     - Requests from access point k and their credits
   * - ``ap_flit_o``, ``ap_credit_i``
     - out, in
     - Responses to access point k and the router's credits
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - AXI4 master of each region port
   * - ``idle_o``
     - out
     - ``idle_o`` of each target

Both modules take ``CFG`` and the channel and link types as parameters, and
the wrapper takes ``REGION``, the index of its region in ``CFG``. The table
size and express reserve come from ``CFG.targ_entries`` and
``CFG.targ_express_entries``, and ``targ_entries`` must equal
2\ :sup:`TargIdWidth`.

Performance
-----------

A 128-byte read costs four region beats and five response flits, so a stream
of such reads is limited by the injection link to four beats in five cycles.
With a region slave that never stalls and credits returned one cycle after
each flit, the target sustains exactly that rate, 0.8 beats per cycle, and
the link carries a flit in every cycle.

In the mesh, the best-effort responses of one access point leave on one VC,
and one VC carries four flits in five cycles on a link between two routers
(:doc:`router`, VC allocation). A stream of 128-byte reads to a tile at
another router therefore returns 0.64 beats per cycle, as long as its
responses keep to one path and one VC.

Verification
------------

The testbench in ``dv/targ`` drives request packets into the links, stands in
for the routers' response buffers and for the region slaves, and checks every
response against a model written from this document. Read data and every
word's response are functions of the address, so each read response is
predicted from its request alone. The region model checks each AR, AW and W
beat against the request that was sent, including the ID prefix, and answers
in random order across IDs. Tests named ``wrap_`` run the wrapper for region
1 of the default configuration, and there the region model also fails a test
when RREADY or BREADY is high while RVALID or BVALID is low. All other tests run one target. Every test
runs from random initial state with assertions on, on a fixed seed, and stops
with a failure when nothing has been answered for 5,000 cycles.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``basic``
     - Every word range, read best effort and written express, one at a time
   * - ``random``, ``wrap_random``
     - Mixed reads and writes, 15% express, stalls of 20% on every channel,
       credits returned after 1 to 6 cycles
   * - ``backpressure``
     - Stalls of 75% on every channel, then 90% on AW and B only, then 90%
       on AR, W and R only
   * - ``errors``, ``wrap_errors``
     - SLVERR and DECERR on single words of read bursts and on B
   * - ``tracking_full``
     - With responses held, 40 best-effort reads reach the region as exactly
       28 ARs, then 6 express reads add exactly 4
   * - ``express_reservation``
     - Express alone fills all 32 entries. Best-effort writes stop at 28 and
       express reads take the other four. With both classes offered at once,
       32 entries are taken, at most 28 by best effort.
   * - ``read_interleave``
     - The region interleaves two read bursts, and the interleave check must
       flag it. Assertions are switched off for this run so it can go on.
   * - ``read_stream``
     - 300 reads of 128 bytes, no stalls. At least 0.76 beats per cycle (95%
       of the link limit) between the 50th and 250th response.
   * - ``reset``, ``wrap_reset``
     - Three resets under traffic, each followed by a request at the first
       edge out of reset, then more traffic
   * - ``wrap_idle_noise``
     - As ``wrap_random``, with a random RID, BID and payload in every cycle in
       which the region shows no response. At least 1,000 such cycles must
       name a target of the port.
   * - ``wrap_qos``
     - Reads with AxQOS 1, 5 and 9 parked at the three targets of port 0
       leave in non-increasing AxQOS order
   * - ``wrap_round_robin``
     - With equal AxQOS, every three consecutive ARs come from three
       different targets

All 22 runs of the test list pass, and the read stream measures 0.800 beats
and 1.000 flits per cycle. Verilator line coverage over the whole list reaches
every line and branch of the target, the mux and their submodules. The only
lines of the wrapper left uncovered are its two elaboration-time functions,
which never run in simulation. The target has no formal proof. Its
synthesis and layout figures are given in Implementation and sign-off,
section Layout.
