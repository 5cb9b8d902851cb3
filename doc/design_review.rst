==========================
Garryowen-SF Design Review
==========================

The architecture plan was reviewed before any design work by reviewers who
had no part in it and worked concrete cases through it. This document keeps
every fault they showed, with its failing case, its severity, the fix now in
the plan, and the tests or runs that cover it. The status column says which
of them exist and which were run for this table. Unit tests marked as
passing were run with ``scripts/run_tests.py``. System tests were run with
``make test`` and their results are given here. Model and proof results
are those given in the Garryowen-SF Protocol Models (sections 2.5 and 3.3)
and the Garryowen-SF Formal Proofs.
The tests themselves are listed in the Garryowen-SF Verification Plan.

1 Plan review
=============

The findings of the review of the plan are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 18 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - R1
     - Small build, 992 data slots. Seven sources each send a 9,216-byte
       packet (165 cells) to one egress. Round-robin grants of 8 cells fill
       every slot with unfinished packets, so nothing completes and no grant
       can issue. The large build locks with 13 such flows.
     - high
     - Requests end on packet boundaries and ask at most 192 cells beyond
       the cells granted. The egress reserves each request whole before
       granting any of it, and grants never pass the reservation.
     - sys_quad_jumbo_incast (four nodes, eight flows of 9,216-byte
       packets into one egress, small build), egr_sched_hold,
       egr_sched_random, credit accounting proof (make formal)
     - Unit tests pass. System test passes. The credit
       accounting proof passes to depth 19, which reaches reservations but
       no grant (Garryowen-SF Formal Proofs, section 3.3). The large-build
       case of 13 flows runs as sys_tri_jumbo_fanin on three large-build
       nodes and passes, with every packet delivered.
   * - R2
     - A VOQ holds one cell. A dequeue reads its state, a splice then
       appends two cells, and the dequeue writes back its stale copy, so the
       two cells vanish. A grant landing on a credit word that a dequeue
       holds loses eight credits or sends an unearned cell in the same way.
     - high
     - One read-modify-write pipeline per state RAM for every updater, with
       forwarding on a matching index.
     - voq_mgr and voq_mgr_large (splice, dequeue and flush on one VOQ in
       every order within a window of cycles), credit_tbl_interleave
       (grant and dequeue on one VOQ in every interleaving over four
       cycles), bound checkers gsf_voq_mgr_chk and gsf_credit_tbl_chk,
       credit pipeline model, VOQ list proof
     - Unit tests pass. Credit pipeline model passes. The VOQ list proof
       passes to depth 77 on the repository RTL (Garryowen-SF Formal
       Proofs, section 4.3).
   * - R3
     - Request 1 (demand 10) travels on a slow link and request 2 (demand
       11) on a fast one. The egress keeps the last one to arrive (10) and
       stops granting, and the last cell waits for ever.
     - high
     - Counts are cumulative within an epoch, and a receiver keeps the newer
       value in modular order.
     - sys_loop_wrap_skew (64 cycles of skew, 1,000-byte packets),
       sys_loop_small_b2b (64-byte packets, no skew)
     - System tests pass. No test combines maximum skew with
       small packets, and the checker that stored demand never falls
       within an epoch is not yet written.
   * - R4
     - Back-to-back 64-byte packets fill one VOQ at 0.25 cells per cycle.
       Without forwarding a VOQ can be picked again only every five cycles
       (0.2 cells per cycle), so it grows to its threshold and over 20% of
       packets drop.
     - medium
     - Forwarding lets one VOQ be picked again within two cycles. Dequeue
       rates are stated.
     - sys_large_small_b2b (1,500 back-to-back 64-byte packets on one
       flow, large build, no drop allowed), sys_loop_small_b2b,
       tx_sched_rate_one, tx_sched_large_rate_one
     - Unit tests pass. System tests pass.
   * - R5
     - With one entry per control cell and one request and one grant per
       credit, control cells reach 2.26 M per second and the links 95.5%
       load against a planned 81%.
     - high
     - Requests per packet boundary, one grant entry per reservation,
       64-cycle batching per peer, and both directions in one cell. The
       budget was recomputed at 87%.
     - sys_quad_throughput (small build, one of four links down at every
       node)
     - System test passes at 3.900 Gb/s (95.2%) with no sequence declared
       lost. It measures the egress payload rate but does not report
       control cells per data cell.
   * - R6
     - D is reset, its epoch restarts at 0 and advances to 1, which S
       already uses. Stale requests and returns from S are accepted and D
       over-grants.
     - high
     - The state message carries the source's last epoch, and a reset owner
       takes one past it. The owner ignores credit entries during resync.
     - credit protocol model, source and egress reset runs (make model),
       sys_quad_reset_peer, sys_hex_reset_peer, peer_ctl_resync_egress_reset_same_epoch,
       egr_sched_resync
     - Unit tests pass. Both system tests pass. The source reset run
       passes (invariants only), and the egress reset run passes its
       liveness check with the fix of C13.
   * - R7
     - S is reset and its granted count restarts at 0 while D still holds
       5,000 granted. D never grants again and the flow hangs, or D over-
       grants after its own reset.
     - high
     - Both sides restart their cumulative counts at each new epoch.
     - credit protocol model, source and egress reset runs,
       sys_quad_reset_peer, sys_hex_reset_peer, credit_tbl_resync,
       egr_sched_resync
     - Unit tests pass. Both system tests pass. Model results as for R6.
   * - R8
     - Cell 200 is held up by a replay while cells 201 to 263 arrive, so
       only one cell is outstanding. Seven more credits are granted, 56
       cells land beyond the window and are dropped, and then counted twice.
     - high
     - A grant is issued only while the span (cells present in the window
       plus cells granted and not arrived) stays within the 64-entry window.
     - sys_quad_crc_errors (a CRC error with a lost NAK on one link in
       each direction under random traffic), reseq (beyond-window cells
       dropped and counted)
     - Unit test passes. System test passes. A lost NAK under
       one full-rate flow, with a check that no cell lands beyond the
       window, is not yet written.
   * - R9
     - A double-bit error in a VOQ state word loses head, tail and count,
       leaving 600 slots in no list. A double-bit error in an egress free
       FIFO entry at zero free space drops a granted cell.
     - high
     - Every pointer whose loss strands slots is held in two SECDED copies
       in separate macros and repaired from the other copy.
     - voq_mgr (double-bit errors in one copy of an ingress free FIFO
       entry and of a VOQ state word, repairs counted), common_ram_1p_vl,
       common_ram_2p_vl (mirror repair), top_ded_free_pointer (one copy of
       a queued ingress and egress free FIFO entry), top_ded_voq_link (one
       copy of a next pointer in the ingress link RAM), with the slot
       accounting checker in every system test
     - Unit tests pass. top_ded_free_pointer and top_ded_voq_link pass:
       each word is repaired, ``ECC_REPAIR`` is counted and its interrupt
       set, every packet is delivered, and traffic of every class
       afterwards ends with every slot back in its free list.
   * - R10
     - D removes link 2, but no control cell carries the new mask to S,
       which later spends old balance on plane 2, and those cells are lost.
     - medium
     - The new mask is sent to every present peer and acknowledged before
       the link is disabled.
     - link_drain, peer_ctl_mask, spray_planes, top_link_remove_readmit,
       sys_tri_link_remove_readmit
     - Unit tests pass. top_link_remove_readmit passes on four nodes of the
       small build: one link and then two links of two nodes are removed
       under traffic and re-admitted, and one link has its enable bit set
       again while it drains. No packet is lost and no fabric element drops
       a cell. sys_tri_link_remove_readmit passes the same test on three
       nodes of the large build.
   * - R11
     - Two queued descriptors, a cell in progress and a control cell ahead
       give 47 cycles of extra start difference between links, so a cell
       waits 104 cycles against a budget of 96.
     - high
     - Spray by soonest start, at most one waiting descriptor per link, at
       most 16 cycles of difference.
     - sys_loop_latency (port latency at the 99.9th percentile with and
       without 64 cycles of skew), spray_horizon, spray_large_horizon
     - Unit tests pass. System test passes.
   * - R12
     - Large build, six links draining while 64-byte packets arrive: 2 x
       6/16 + 3/8 = 1.125 accesses per cycle on one single-port VOQ state
       RAM.
     - medium
     - VOQ state on two-port macros, one read and one write per cycle.
     - sys_large_small_b2b
     - System test passes. The checker that no request to the
       VOQ state RAM waits beyond its bound is not yet written.
   * - R13
     - A transmitter needs its next half within 7 cycles, not 10. With 8
       requestors a round-robin grant can come 3 cycles late and the link
       underruns.
     - medium
     - Transmitter reads have priority over writes, with a 7-cycle read
       deadline and an underrun checker.
     - no_underrun assertion of gsf_link_tx_chk, bound to every
       transmitter in the Verilator system tests, read_deadline assertion
       of gsf_ibuf_arb_chk, ibuf_arb and ibuf_arb_large (every link
       requesting in one cycle), link_stress,
       top_tx_all_links_start_small and top_tx_all_links_start_large
       (every link of the looped node let go at a cell start in one cycle,
       twelve times under traffic)
     - Unit tests pass. The small-build system test passes with no
       ``UNDERRUN`` count, interrupt or assertion. The large-build test is a
       known issue, because its 200-cycle wait for every link to reach a
       cell start can't be met when a hold starts with too little balance
       (the hold also stops the node's own grants). It passes on its fixed
       seed on the release RTL. A copy of it with the wait raised (not
       committed) released all twelve rounds on six links with no
       ``UNDERRUN`` count or assertion, in seven runs with different
       ``+rng`` values on earlier RTL.
   * - R14
     - One loss timer per flow in flops is 64 x 17 bits, more than the
       resequencer's flop allocation.
     - medium
     - The loss timer FIFO is held in RAM.
     - flop count of the small build (make synth)
     - Run: 17,600 flop bits in the small build when the timers moved to
       RAM. The release has 24,959, over the 24,000 limit, because of the
       buffer arbiters' registered read data (README known issues).
   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - R-a
     - A new packet's link is written into the first-cell entry of the VOQ's
       previous packet after that packet has been sent and its slot freed
       and reused, so the write corrupts another VOQ's list.
     - high
     - The credit table keeps the request cursor with an at-end state and
       the first slot of the last queued packet. A packet queued when the
       cursor is at end sets the cursor and writes no link. Otherwise the
       link goes into the last queued packet, which demand has not yet
       covered, so it can't have been sent.
     - credit_tbl_cursor, whose testbench checks that every link write
       names an unsent first slot of its own VOQ
     - Unit test passes. No bound checker for the rule yet.
   * - R-b
     - The last request of a flow, or the last grant, is lost with a
       discarded control cell. The egress never reserves, or the source
       never sees its credit, and the flow stalls.
     - high
     - On the refresh timer the source resends its cumulative request while
       demand exceeds granted, and the egress resends its cumulative grant
       while granted exceeds accounted. Both are idempotent.
     - credit_tbl_refresh, egr_sched_refresh, sys_quad_crc_errors (control
       cells lost to random CRC errors), top_lost_control_cell (the cell
       holding the last request, and then the last grant, is discarded at
       its destination)
     - Unit tests pass. Both system tests pass. The lost request was sent
       again after 145 cycles and the lost grant after 1,296, against a
       bound of 4,224, and every packet was delivered.
   * - R-c
     - Small packets from several sources keep fitting into unreserved space
       as it frees, while one 165-cell request never finds 165 cells free,
       so the jumbo flow starves.
     - high
     - Reservations are picked by class weight and source round-robin, and a
       picked request that does not fit holds every other reservation until
       it fits.
     - egr_sched_hold (six sources of 2-cell packets and one of 165
       cells), top_reserve_order (three sources of 2- to 4-cell packets and
       one of 165 cells into an egress slowed to 40% of its output rate)
     - Unit test passes. top_reserve_order passes. Before the link
       receivers shed control cells that find their queue full, nine data
       cells of the small-packet flows were dropped as ``NO_SLOT`` while
       ``EBUF_FREE`` read 870 (the receiver head-of-line case of section 4.5
       of the Interface Specification). With the shed rule every packet is
       delivered and the jumbo packet leaves within its bound of 2,072
       cells of other flows.
   * - R-d
     - A link fails while packets are half sent. Zeroing the counts at
       resync drops their reservation, so their remaining cells arrive
       without reserved space, or the space is reserved a second time.
     - high
     - Each flow's reserved-minus-accounted cells are carried into the new
       epoch as its opening reservation. When the source reports that it was
       reset, they are released and its open packets discarded.
     - sys_quad_link_death, sys_quad_reset_peer (source reset variant),
       egr_sched_resync, egr_sched_jumbo_resync
     - Unit tests pass, including egr_sched_jumbo_resync (six jumbo
       packets at 152 of 165 cells, 80 slots free, every packet finishes).
       The carried reservation is the smaller of Rf - Af and the reported
       demand not yet used, and a reset source's open packets are discarded.
       sys_quad_reset_peer and sys_quad_link_death pass.
   * - R-e
     - A flush returns the flushed demand, and a grant already in flight
       then reaches the flushed VOQ and is returned again, so the same cells
       release reserved space twice and the egress overcommits.
     - high
     - A flush returns the flushed demand once and counts it as used at the
       source. A later grant at or below that count is ignored. On the
       return the egress advances its granted count to the same point.
     - sys_quad_flush_grant, gsf_credit_flush_mid_packet, credit_tbl_flush,
       egr_sched_return
     - Unit tests pass. System tests pass. sys_quad_flush_grant predicts
       each packet of the flushed flow from the held flush rule (Interface
       Specification, section 6.9).
   * - R-f
     - A double-bit error in a stored payload half or payload CRC-16 makes
       the transmitter send a cell whose CRC-16 fails on every replay, so
       one upset takes the link down by the replay limit.
     - high
     - The transmitter marks the replay entry and sends that cell, now and
       on every replay, with a zero payload and a zero payload CRC
       contribution. The link accepts it and the egress discards the packet
       by its CRC-32.
     - link_rf, top_ded_payload
     - Unit test passes. top_ded_payload passes: the packet whose payload
       half was hit is discarded as ``CRC_BAD`` at its egress and no other
       packet is lost, ``ECC_UNCORR`` is counted for the ingress buffer,
       and no link goes down. Traffic of every class afterwards ends with
       every slot back in its free list.
