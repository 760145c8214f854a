Design review
=============

The architecture was reviewed before design work by readers who had only the
requirements and the plan. Each of them worked concrete cases through it and
reported only faults that could be shown with a failing case. A second reading
of the plan against the requirements found six more cases (S1 to S6). The
plan was changed as stated below, and every finding has a test or run that
covers it. Findings D1 to D11 came from later readings and tests of the built design.
Findings V1 to V4 came from a review of two proposed changes to the router,
express ordering by lateness with port choice by free downstream slots, and
fall-back at once only when every adaptive VC is held. The reviewer had the
requirements, the specification and the proposals, and no RTL. Only the
express ordering ships, and the other two changes were measured on copies
and dropped (see :doc:`verification_mesh`). Findings P1 to P6 came from a
review, under the same terms, of three proposed tie rules for the adaptive
port choice (an alternating preference, a pseudo-random preference per input
port, and a count of recent escape use per output) together with the
balanced adaptive masks. The pseudo-random preference ships.
Findings T1 and T2 came from a review of the registered configuration, status
and reset trees, made with the requirements, the specification and the
proposal, and no RTL. The reviewer found no fault in the drain, error-report,
interrupt or reset-release rules.
Findings A1 to A5 came from a review of the router's stage 1 restructure
(allocation on control state, the buffer read in stage 2, and express heads
at the output arbiter only with their VC grant), with the same inputs and no
RTL.
Findings U1 to U4 came from a review of the change that lets an adaptive VC
on a router link be granted again before all its credits are back, on
allocation reports from the downstream router. Findings U5 onward came from
a second review of the specification of that change, with the requirements
and the specification and no RTL.
Findings E1 to E6 came from a review of escape routes that differ between
the two classes in the reference model's table builder, made with the
requirements, the specification and the proposal, and no code.

.. list-table:: Findings
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Four five-flit packets around the routers (5,5), (6,5), (6,6) and
       (5,6) each turn once. Each head is granted the next adaptive VC as soon
       as the previous tail has left, so it waits behind that tail in a full
       buffer. No head reaches the front of its buffer, so none can fall back
       to escape, and the ring deadlocks.
     - high
     - An adaptive output VC on a router-to-router link is granted only when
       it is free and all its credits have returned. Escape and express VCs
       are reusable once the tail has left. This rule was later relaxed by
       the allocation reports of U1.
     - Every router test checks each grant of an adaptive VC on a router link against an empty downstream buffer or a reported head, and ``router/adaptive_reuse`` grants one by report. ``mesh_default/adaptive_ring`` and ``mesh/small_adaptive_ring`` build the ring again.
   * - R2
     - With application-specific tables for one flow from (1,0) to the access
       point at (3,2), the escape route goes east first, but the adaptive mask
       at (1,0) also holds north. A read that goes north finds no entry at
       (1,1) and is sunk.
     - high
     - The table builder gives a valid escape entry to every router that a
       class can reach through adaptive masks and escape ports, checks
       acyclicity over that closure, and drops a mask port whose neighbour has
       no entry for a class that uses the destination.
     - The C model checks the closure in every mesh test. ``mesh/small_app_cross``, and ``mesh_default/app_r2_single_flow`` (``make measure``).
   * - R3
     - One eight-entry access-point table serves both regions. A weight read
       picks access point 6, which the west region does not have.
     - medium
     - Each interface has one eight-entry table per region, and a written entry
       at or above that region's access-point count is refused with PSLVERR.
     - ``ni_init/errors`` (refused entry), ``top_small/ap_spread``
   * - R4
     - An exclusive read and write of one tile and ID get different tracking
       entries at the target and so different region IDs. A region monitor
       cannot pair them, and another tile can succeed on the reservation.
     - medium
     - Exclusive access is not supported. An exclusive request is performed as
       a normal access and answered OKAY, never EXOKAY.
     - ``ni_init/errors``, ``top_small/errors``
   * - R5
     - Stream build. With a window of three and an 8-bit sequence, packets 255
       and 256 both map to slot base plus 0.
     - high
     - Window sizes are powers of two, the sequence number is at least one bit
       wider than the window index, and the slot is the base plus the
       sequence's low bits, as :doc:`stream` specifies. A window write that
       is not a power of two completes with PSLVERR.
     - ``top_stream_small/order_wraps`` (a window-64 flow through four
       sequence wraps with adaptive tables), ``top_stream_small/registers``
       and ``stream_net/regs`` (the refusal), ``stream_net/window_64``
   * - R6
     - With the network idle and DRAIN clear, the idle tree reads all ones.
       Software sets DRAIN and reads DRAINED at once while an interface that
       has not yet seen DRAIN injects a read, and table writes land with a
       packet in flight.
     - high
     - Node idle includes having seen DRAIN. DRAINED is DRAIN AND an
       equal-depth idle snapshot taken after DRAIN has reached every node, and
       it drops when DRAIN clears. Table writes are refused unless drained.
     - ``cfg/drain_race``, ``cfg/drain_random``, ``top_small/drain``
   * - R7
     - The cut between rows 3 and 4 keeps five links each way. Near
       saturation most traffic rides escape routes, and an unbalanced escape
       table saturates the cut links at about 0.28 flit per node per cycle or
       below.
     - high
     - The table builder balances escape crossings of the narrow cuts and
       reports the escape load of every link. A head waits a programmable
       escape patience for an adaptive VC before it requests escape.
     - ``mesh/small_saturation``, ``mesh/small_saturation_escape`` and the model's per-link load report. The balanced default tables load the busiest escape link at 3.76 against an even share of 2.85, down from 5.62 (see :doc:`verification_mesh`).
   * - R8
     - Allocation, crossbar, link, downstream stage 1 and the credit wire make a
       five-cycle credit loop against four-flit buffers, so one VC alone
       streams at most 0.8 flit per cycle.
     - medium
     - None to the depth, which the requirements fix at four flits. Two
       active VCs fill a link.
     - ``router/stream_escape``, ``router/stream_express`` (0.800 flit per cycle)
   * - R9
     - A 64-entry table read in the link cycle takes about 1.2 ns against the
       half period left after the wire.
     - medium
     - Lookahead routing. Each router keeps copies of its neighbours' tables
       and reads the next hop's entry in stage 1, so router-to-router links
       are wire only.
     - ``make synth`` on ``cld_router`` at the slow corner, and ``mesh/small_zero_load`` (every route at 3h+4)
   * - R10
     - AW and W beats 0 to 3 are accepted, then the network alone is reset.
       The master sends beats 4 to 7, which the reopened port pairs with the
       next AW, and the lost B never arrives.
     - high
     - The tile side counts the W beats owed by bursts accepted before the
       reset and drops them, keeps the outstanding bursts per ID, and ends
       each with SLVERR in per-ID order before any new response of that ID.
     - ``ni_init/net_reset_write``, ``ni_init/net_reset_read``, ``top_small/network_reset``
   * - R11
     - A two-chunk write has chunk 0 issued when its tile is reset. Chunk 1
       never leaves, and the old entry waits forever, blocking every later B
       of that ID.
     - high
     - The network side cuts each open burst to the chunks issued, retires the
       tile's bursts without output, and reopens the port only when the
       reorder-buffer lists are empty.
     - ``ni_init/tile_reset``, ``rob/flush``, ``rob/case_flush_cut``, ``top_small/tile_reset``
   * - S1
     - A read waits 200 cycles in a region when DRAIN is set. Routers are
       empty and initiators have stopped issuing, so DRAINED reads 1 and table
       writes are accepted. The response then meets half-written tables.
     - high
     - Node idle also requires no unanswered chunk in the initiator and an
       empty tracking table and response buffers in every target.
     - ``ni_init/drain``, ``top_small/drain``
   * - S2
     - One tile streams 128-byte reads six hops from an access point. Under
       the rule of R1 a five-flit response on one adaptive VC frees the VC
       only when its last credit is back, so the stream gets 0.5 flit per
       cycle, 64% of the tile port against the 90% required.
     - high
     - A head asks for the escape VC at once when no adaptive VC it may use can be granted, so successive packets alternate between the adaptive and escape VCs. Ejection links and the injection link are exempt from the rule of R1, because their receivers are sinks. One stream then gets 0.833 flit per cycle. The immediate fall-back was later replaced by the patience rule of U2, and one adaptive stream now stays on its VC at the 0.8 flit per cycle of the credit loop.
     - ``router/stream_adaptive`` and ``router/stream_rsp_adaptive`` check that one adaptive stream stays on its VC at 0.8 flit per cycle
   * - S3
     - Reads R1 and R2 of one flag with ID 0. R1 is delayed on an adaptive
       path, R2 reads 0, another tile sets the flag, R1 reads 1, and the tile
       sees 1 then 0. The beats of a FIXED read fail in the same way.
     - high
     - A read chunk is held until every earlier same-ID read chunk that
       overlaps its bytes has been answered, including chunks of the same
       FIXED burst.
     - ``rob/case_read_hold``, ``rob/case_fixed_read``, ``ni_init/ordering``, and the message model of :doc:`ordering_model`
   * - S4
     - Stream build. A network reset with eight beats of a frame received
       joins the old beats to the next frame, and a tile reset can discard
       packets without returning credits.
     - high
     - Interrupted transmit frames are discarded through TLAST, open receive
       frames end with an error-marked TLAST, and packets discarded in a tile
       reset return their credits, as :doc:`stream` specifies.
     - ``top_stream_small/tile_reset``, ``top_stream_small/network_reset``,
       ``stream_net/side_reset``, ``stream_net/net_reset``,
       ``stream_tile/net_reset``, ``stream_tile/tile_reset``
   * - S5
     - After a network reset the tile side ends an outstanding write with
       SLVERR while five of its W beats are still owed, so B precedes WLAST.
     - high
     - The tile side keeps the IDs of accepted write bursts in AW order until
       WLAST and sends each SLVERR B only after that burst's own last W beat.
     - ``ni_init/net_reset_write``
   * - S6
     - A stream TDEST names a valid node with a port that leads to another
       router. The packet is sent there, comes back, and circulates forever.
     - high
     - At the destination node a router treats a destination port that is
       neither the local port nor a region-facing port as unroutable, sinks
       the packet and reports a route error. The stream endpoint checks the
       whole TDEST before injection and discards a bad frame through TLAST
       with an UNROUTE log.
     - ``router/unroutable``, ``router/unroutable_center``,
       ``top_stream_small/bad_tdest``, ``stream_net/bad_tdest``
   * - D1
     - A stream receiver with no enabled receive context for a source, or
       with that flow's window elsewhere, discards the source's packets and
       returns no credit. The sender's window never refills, its endpoint
       never goes idle, DRAINED never reads 1, and the flow registers can
       never be rewritten, so only a network reset repairs the setting.
     - high
     - A refused packet, abort packets included, still returns one window
       credit to its source in a credit packet. Its head holds a router
       ejection buffer until the credit packet is formed, so at most twelve
       refusals wait at a receiver.
     - ``top_stream_small/rx_refuse``, ``stream_net/discard``,
       ``stream_net/refuse_window``, ``stream_net/refuse_burst``
   * - D2
     - A tile endpoint and an access point of one node discard frames for
       their TDEST in the same cycle. The node passes one report, so UNROUTE
       logs it without the overflow flag of the second.
     - low
     - The node's combining logic passes a second report in the same cycle
       as a flag, and the configuration block sets overflow from it.
     - ``top_stream_small/unroute_same_node``, ``cfg/err_log``
   * - D3
     - An endpoint fills its two transmit buffers with a packet for a flow
       whose receiver holds the window closed and then a packet of another
       flow. The second waits behind the first, so one closed window stalls
       every flow of the tile.
     - medium
     - Three packet buffers. The oldest buffer whose flow has window credit
       starts first, and a buffer never passes an older one of its own flow,
       so one waiting packet leaves two buffers to the other flows.
     - ``top_stream_small/flow_pass``
   * - D4
     - Software moves a receive window's base while packets of that flow sit
       in the old slots. They are stranded and the flow hangs.
     - medium
     - Every RX_WINDOW write already needs DRAINED. The endpoint also refuses
       a base or size change with PSLVERR while it holds a packet of the flow
       or a data head arrives in that cycle.
     - ``stream_net/move_window``, ``top_stream_small/move_window``
   * - D5
     - A region drives unknown RID and BID while RVALID and BVALID are low.
       The multiplexer selects RREADY and BREADY by those IDs, so they go
       unknown.
     - low
     - RREADY and BREADY are low while RVALID and BVALID are low.
     - ``targ/wrap_idle_noise``, the multiplexer assertions, ``make gate``
   * - D6
     - The RAM wrapper holds each macro's read data in a register to show it
       after the read cycle, which costs 1,024 flops per interface.
     - low
     - Read data passes straight through and is valid only in the cycle after
       a read. Simulation drives unknown or random data at other times, and
       each user asserts that it samples only then.
     - ``common_units/ram_random``, ``ram_macro/*``, ``rob/*``,
       ``stream_net/*``
   * - D7
     - A flit naming VC 6 or 7 reaches a present input port. Its behaviour
       was unspecified.
     - low
     - The flit is dropped at the input register without a credit and
       reported as a route error.
     - ``router/bad_vc``, ``router/bad_vc_access_point``,
       ``router/bad_vc_edge``
   * - D8
     - A routed block's input delays are counted from the clock source, so
       every input arrives one clock-tree insertion delay early and fails
       hold by about 270 ps.
     - medium
     - Port delays are counted from the clock at one of the block's own
       registers, as :doc:`implementation` states.
     - the ``cld_cfg`` and ``cld_vc_alloc`` layout runs (``make pnr``)
   * - D9
     - An express head waits one cycle while a best-effort flit takes its
       output, because the other express VC of its own input port won the
       input arbiter.
     - low
     - None to the RTL. The switch allocation rule is stated per arbiter,
       and the link monitor's check counts only a sole express candidate.
     - ``mesh/small_express_priority``
   * - D10
     - A tile is reset while DRAIN holds split reads in its interface and
       nothing is outstanding. The flush lasts one cycle, and the read
       splitter's stall assertion still expects the waiting chunk in the
       cycle after it, so a legal reset stops the simulation.
     - medium
     - The clear cycle is left out of the assertion's antecedent. Every
       other stall assertion on a cleared valid was checked for a clear of
       one cycle and needed no change.
     - ``top/tile_reset_drain``
   * - D11
     - A Gray pointer bit that misses its crossing bound, or a reset release
       that misses recovery after placement, leaves block timing passing,
       because only the clock path groups were judged.
     - medium
     - Block timing judges every path group, the crossing bounds and recovery
       checks included.
     - ``make synth-block`` and ``make place`` of ``cld_ni_axi_init`` and
       ``cld_ni_stream``, ``make place SYNTH_DESIGN=cld_router``
   * - V1
     - Express ordering ranks every flit at the front of an express VC by the
       lateness stamp, which only heads carry, so a body flit of a long
       express packet ranks by a meaningless value and can lose every cycle
       while its packet holds the output VC.
     - medium
     - Lateness ranks heads only. Flits of an express packet that holds its
       output VC rank on the top level, beside the latest express heads, and
       age decides between them.
     - ``router/express_contention``, ``router/random_express_heavy``
   * - V2
     - Under sustained express overload a head's lateness passes 127, the
       8-bit difference wraps, and the head drops from the top level to the
       bottom while later heads pass it.
     - low
     - Lateness from 8 to 255 ranks at the top level, so a head wraps only
       after 256 cycles. A carried, saturating lateness was not built, and
       the remaining case is listed as a known issue.
     - none
   * - V3
     - Under the proposed fall-back rule, "escape at once when the mask is
       empty" contradicts the patience rule at the destination, where the
       mask is always empty.
     - low
     - The proposed rule was not adopted.
     - ``router/patience_eject`` covers the shipped rule
   * - V4
     - The proposed fall-back rule changes the timing that the router tests
       and the specification expect after a tail leaves an adaptive VC.
     - medium
     - The proposed rule was not adopted.
     - the unchanged router tests
   * - P1
     - The proposal registered "a one-hot pick", but a head's mask arrives
       with the flit. A head at (0,0) bound for (1,1) at zero load would
       lose a cycle at every router and take 12 cycles against 3h+4 = 10.
     - medium
     - Only the two port orders from the credits and the preference bits are
       registered. The AND with the head's candidates and the select stay in
       stage 1, which gains one 2:1 mux ahead of the AND.
     - ``mesh_default/zero_load``, every route at 3h+4
   * - P2
     - The shortest-path masks hold three ports where two detours around a
       region are equally long, for example at (1,3) towards (6,4). A tie
       rule between two port orders never gives such a tie to the middle
       port.
     - low
     - The table builder trims every mask to two ports before balancing,
       and the model check fails a mask of more than two ports.
     - The model check in every mesh test
   * - P3
     - A balanced mask emptied on an adaptive path would send the head to
       escape at once and off its shortest path, against 3h+4.
     - medium
     - None needed. The balancer removes a port only from a mask with two or
       more, and the model check fails a mask port that is not one hop
       closer.
     - ``mesh_default/zero_load``, the model check
   * - P4
     - The alternating preference gives every packet a fixed pattern along
       its path, so the even-split prediction does not describe it, and no
       prediction counts packets that fall back to escape.
     - low
     - The alternating rule was measured and not shipped. The prediction is
       stated as a bound without fall-back, and the measured fall-back share
       and busiest links are given beside it.
     - ``mesh_default/saturation_openloop_adaptive`` (``make measure``)
   * - P5
     - An unreset toggle or counter starts in random phase, or stays X from
       an X start.
     - low
     - The LFSR and the preference bits are reset.
     - The router and mesh tests, which start from random initial state
   * - P6
     - A count of cycles with the escape VC held measures holding, not link
       use, saturates on every hot link and gives a fixed preference to a
       port whose escape VC no route uses.
     - low
     - The escape-use rule was not built.
     - none
   * - T1
     - A region wrapper takes its configuration request and reset from the
       node stage at the region's origin. The west region's access points
       at its north end are then 3.5 tiles from that stage, and those of the
       center region 2.5 tiles, against the two tiles that the link budget
       of the tree assumes.
     - low
     - A region wrapper takes request and reset from the node stage in the
       middle of its region, which is placed there and is at most two tiles
       from every access point of the default and small regions. Larger
       regions would need ports per access point on the wrapper.
     - No run measures the hop length. ``cfg/*`` checks that every node
       stage leaves reset with ``cld_cfg`` and gets the same request.
   * - T2
     - The proposal said that injection resumes D cycles after the PREADY
       cycle of the write that clears DRAIN. DRAIN is clear from the next
       cycle and needs D more to reach the nodes, so it is D+1.
     - low
     - :doc:`registers` gives the D+1 cycles once, in Draining and table
       writes.
     - Every ``cfg`` test checks the request at each node, DRAIN included,
       against the one ``cld_cfg`` drove D cycles earlier. A top-level check of the first injection is planned
       (:doc:`known_issues`).
   * - A1
     - Inputs east and west send request-express and inputs south and north
       response-express single-flit streams to the local port. North also
       streams request-express to the east port and west response-express
       to the north port. The VC arbiters grant the local express VCs to the
       heads at north and west while the input arbiters of north and west
       pick their other express VC, so the local output sends no express
       flit in that cycle although both express VCs were free.
     - high
     - Not fixed. Choosing an input port's express head before VC
       allocation puts the input arbiter's comparison in front of the VC
       arbiter, or, made a cycle ahead, loses the arbitration bound. The
       exception is stated (Router, Switch allocation) and listed as a
       known issue.
     - ``router/express_two_class_ports`` builds this traffic and passes on
       the shipped RTL, so its stimulus does not reach the losing cycle. No
       test shows the case (:doc:`known_issues`).
   * - A2
     - Four inputs contend for one output with request-express packets
       only. Four credits in a five-cycle loop give the output at most four
       flits in five cycles, so "sends every cycle" cannot hold for one
       class.
     - medium
     - The every-cycle rule is stated for express heads of both classes.
       One class alone is limited by the credit loop.
     - ``router/express_saturate`` (both classes, 1.0), ``router/express_saturate_one_class`` (0.8)
   * - A3
     - The output VC credit counter is updated at the switch grant, and
       its update already used its whole share after the grant in the unit
       layout of ``cld_vc_alloc``, so removing the input-unit pop from the
       end of stage 1 shortens nothing.
     - medium
     - The counter is charged one cycle after the grant from a register of
       the sent flit, and allocation sees the count less that pending
       charge. The holder bit is still cleared at the tail grant.
     - ``router/stream_escape``, ``router/credit_toggle``, the router checker's credit properties
   * - A4
     - The worked example of consecutive grants held P1 to P4 and P5 in the
       buffer at once, which the four credits of the upstream router do not
       allow, so the cycles it gave were wrong.
     - low
     - The example was corrected.
     - ``router/tail_then_head``
   * - A5
     - The credit register now also marks the flit read in stage 2. If its
       valid bit were not reset, the first cycle after reset could read an
       empty buffer and return a credit for a flit never sent.
     - low
     - The credit registers, crossbar selects and output VC of each input
       winner are reset, and the specification lists them.
     - ``router/reset``, ``router/reset_traffic``
   * - U1
     - Routers U, D and E in a line carry five-flit packets on the request
       adaptive VC to E. The report also said whether the downstream grant
       was itself made before all credits were back, and such a grant did
       not allow reuse upstream. P1 is granted at U in cycle 0 and at D in
       cycle 3, P2 at U in cycle 6 and at D in cycle 9 before D's credits
       are back, so U waits for every credit of P2 before P3. U grants in
       cycles 0, 6, 16, 22 and 32, eight cycles per packet against the
       6.25 that the credit loop allows.
     - high
     - The report carries no such mark. An adaptive VC on a router link is
       grantable when it is free and every head sent on it has been
       allocated its next output downstream, of whatever kind. Grant times
       strictly fall along any chain of waiting packets, and a packet of at
       most five flits never holds two full buffers, so no chain closes
       (:doc:`router`, VC allocation).
     - The reuse model (``make model``, :doc:`router_model`),
       ``router/stream_adaptive`` and ``router/stream_rsp_adaptive`` (one
       adaptive stream at 0.8 flit per cycle), ``router/adaptive_reuse``
       (a grant by report)
   * - U2
     - Packet A takes U's north adaptive VC in cycle 0, and head B waits for
       the same VC from cycle 0. A's tail leaves in cycle 5 and the VC can be
       granted in cycle 6, but with a patience of 4 B falls back in cycle 4.
       Escape at once when no adaptive VC is grantable (the fix of S2)
       diverts B even sooner.
     - medium
     - A head waits out the patience before it falls back, whatever its
       adaptive VCs wait for. PATIENCE resets to 16, above the 6 that the
       six-cycle hold needs, as chosen by the patience sweep of the
       saturation run.
     - ``router/reuse_window``, ``router/reuse_window_patience7`` and
       ``router/reuse_window_patience6`` (a head that waits for a VC in its
       reuse window and takes it), and the
       saturation sweep over patience values with the fall-back share
       (``make measure``)
   * - U3
     - Every tracking entry of the target interface behind an access point
       of (3,5) is in use. Request A is allocated that ejection port without
       a credit and reported, so the west neighbour grants transit packet B
       behind A. B can neither move nor fall back until the region frees an
       entry.
     - medium
     - An allocation to an access-point port is reported only with the
       switch grant of the packet's tail.
     - ``router/reuse_kinds_access_point`` and ``router/reuse_kinds_edge``
       (report with the tail's credit), and ``mesh/small_stalled_access_point``
       and ``mesh_default/stalled_access_point`` (a stalled region port with
       transit traffic through the access-point router)
   * - U4
     - The deadlock of R1 needs full buffers that each hold the tail part of
       one packet and the head part of the next, so packets must average
       about the buffer depth. A model with two-flit buffers and only
       three-flit packets could never show that deadlock under unrestricted
       reuse, and uniform five-flit traffic at saturation is no evidence of
       deadlock freedom.
     - low
     - The model uses every packet length from one flit to the buffer depth
       plus one, and the mesh tests mix packet lengths under overload.
     - The variants of the reuse model (``make model``),
       ``mesh/small_adaptive_ring``, ``mesh/small_adaptive_ring_three_hops``
       and ``mesh_default/adaptive_ring_region``, and the mixed-length
       overload runs ``mesh/small_overload`` and
       ``mesh/small_overload_at_saturation`` with the watchdog armed
   * - U5
     - One input of U streams one-flit packets through D on the request
       adaptive VC, with one port in the mask. P1 is granted in cycle 0, D
       grants it in cycle 3, and the VC is grantable again in cycle 5. Each
       following head waits at most four cycles, below the patience, so it
       never falls back, and the stream gets 0.2 flit per cycle. Two-flit and
       three-flit packets get 0.4 and 0.6. The immediate fall-back that this
       change removes let such a stream share the adaptive and escape VCs.
     - medium
     - None to the rule, which keeps a head waiting for its adaptive VC as
       finding U2 requires. No requirement figure depends on it, because the
       interface bandwidth case issues one read request about every 6.4
       cycles. The rate is stated in :doc:`router` (VC allocation) and listed
       as a known issue. A fall-back at once when every considered adaptive
       VC is held or unreported and the escape VC is free with all credits
       would restore most of the short-packet rate, and it is left to the
       patience sweep to measure before it is adopted.
     - ``router/reuse_stream_single`` and ``router/reuse_stream_rsp_single``
       (one-flit packets, 0.19 to 0.20 flit per cycle), and
       ``router/reuse_stream_pair`` (two-flit packets, 0.39 to 0.40)
   * - U6
     - Stream build. A receiver holds four refused packets on each
       request-class VC. Data packet P1 for its tile takes the local escape
       VC after the patience, which is reported at once, and U grants transit
       packet Q behind it. Q can neither move nor fall back until the
       receiver has formed a credit packet for a refused packet and P1 has
       left. The specification said the local port always drains.
     - low
     - The specification states the wait for the stream build
       (:doc:`router`, VC allocation). The wait is bounded by the forming of
       the credit packets, so it is not a deadlock. Reporting local
       allocations with the tail would cost the last hop its reuse and was
       not chosen.
     - ``top_stream_small/transit_refused`` (three misprogrammed flows into tile
       (1,0), the tile holding all four credits of every request VC of its
       ejection link, and transit flows through router (1,0) from both sides,
       each frame within 1,000 network cycles of its first beat with the cycle
       watchdog armed; worst 366 cycles on seed 1, 390 and 394 on seeds 2 and 3)
   * - U7
     - The specification said a five-flit packet with its head in the next
       buffer fits there with its tail, which four slots cannot hold. The
       argument holds only because an adaptive VC on a router link is granted
       with a credit. Without that condition six routers in a ring with
       packets of four and five flits fill every buffer with no head at a
       front, and nothing moves.
     - low
     - The specification states the credit condition (:doc:`router`, VC
       allocation). VC allocation itself requires the credit for an adaptive
       VC on a router link, not only port selection, and ``cld_vc_alloc``
       asserts that such a VC is never granted without one.
     - The new assertion in every router and mesh test, and the model of
       the rule (``make model``), which grants adaptive VCs only with a
       credit (``reuse``) and deadlocks without the condition
       (``reuse_tail``, ``reuse_long``)
   * - E1
     - The 8x8 memory top-level tests load only the table entries on the
       routes they use, each with both valid bits from the model. With split
       routes a response route to tile (1,3) passes (2,2) and loads its entry
       there, with a request valid bit for a request route that was never
       loaded. A read from (2,2) to the west access point at (1,3) is then
       injected instead of getting DECERR, and it is sunk at (1,2).
     - medium
     - The loader keeps each class's valid bit only where a route of that
       class was walked through the entry. Routes are destination based, so
       the whole suffix of a walked route is loaded.
     - Every ``top`` test. A directed test of this case was not written.
   * - E2
     - The model's busiest link of the sum drops 3.9% (3.764 to 3.618) with
       split routes, which alone would move the knee by about 0.004, below
       the 0.01 step of the measurement, while every response express route
       changes.
     - medium
     - Split tables become the default only if the open-loop figure is not
       lower on seeds 1 and 2, all four express seeds meet 3h+16, and the
       zero-load test and the CI lists pass. The rule was met (0.23 and 0.22
       against 0.22 and 0.22, margins 2, 3, 2 and 3 cycles).
     - ``make measure``, ``mesh_default/openloop_adaptive_*`` and
       ``openloop_adaptive_shared_*``, ``express_bound*``
   * - E3
     - Every table loaded so far had equal request and response escape
       ports, so no test or proof told the two fields apart.
     - medium
     - The small configuration and the 3x3 proof tables now split (52 and 20
       entries differ) and the model reports the count. The planted fault
       ``lookahead_class_swapped`` swaps the class in the lookahead read and
       is caught by the route lemma only. A cover point for two different
       escape ports was not added.
     - The CI mesh list and the 3x3 mesh proof on split tables
   * - E4
     - The corner fall-back test sends request probes only, so a response
       that falls back through a different port at the same corner is never
       forced.
     - low
     - The test runs one round per class, at a corner where the class's
       escape port differs from the other class's where there is one.
     - ``mesh_default/corner_fallback``, ``mesh/small_corner_fallback``
   * - E5
     - Seven places read the escape port without a class, among them the
       monitor's arbitration-bound check, which would then fail a correct
       router under overload.
     - low
     - Every read of the escape port in the testbenches and the monitor takes
       the packet's class.
     - The CI mesh and top-level lists with the monitor
   * - E6
     - Several documents still state the shared-route rule, and the rules that
       table contents must keep are not given where software can find them.
     - low
     - :doc:`router` states deadlock freedom per class and
       :doc:`registers` gives the table rules.
     - Reading of the documents
