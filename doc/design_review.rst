==========================
Garryowen-SF Design Review
==========================

The architecture plan was reviewed before any design work by reviewers who
had no part in it and worked concrete cases through it. This document keeps
every fault they showed, with its failing case, its severity, the fix now in
the plan, and the test or run that is to cover it. None of the planned
tests has been written yet.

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
     - top_jumbo_incast (7 sources on the small build, 13 on the large),
       credit accounting proof
     - Not yet written
   * - R2
     - A VOQ holds one cell. A dequeue reads its state, a splice then
       appends two cells, and the dequeue writes back its stale copy, so the
       two cells vanish. A grant landing on a credit word that a dequeue
       holds loses eight credits or sends an unearned cell in the same way.
     - high
     - One read-modify-write pipeline per state RAM for every updater, with
       forwarding on a matching index.
     - voq_mgr_same_index and credit_tbl_same_index unit tests, list and
       balance invariant checkers
     - Credit pipeline model present, tests not yet written
   * - R3
     - Request 1 (demand 10) travels on a slow link and request 2 (demand
       11) on a fast one. The egress keeps the last one to arrive (10) and
       stops granting, and the last cell waits for ever.
     - high
     - Counts are cumulative within an epoch, and a receiver keeps the newer
       value in modular order.
     - top_skew_small_packets, checker that stored demand never falls within
       an epoch
     - Not yet written
   * - R4
     - Back-to-back 64-byte packets fill one VOQ at 0.25 cells per cycle.
       Without forwarding a VOQ can be picked again only every five cycles
       (0.2 cells per cycle), so it grows to its threshold and over 20% of
       packets drop.
     - medium
     - Forwarding lets one VOQ be picked again within two cycles. Dequeue
       rates are stated.
     - top_single_flow_64b on the large build, with no admission drop
     - Not yet written
   * - R5
     - With one entry per control cell and one request and one grant per
       credit, control cells reach 2.26 M per second and the links 95.5%
       load against a planned 81%.
     - high
     - Requests per packet boundary, one grant entry per reservation,
       64-cycle batching per peer, and both directions in one cell. The
       budget was recomputed at 87%.
     - top_throughput_small (three of four links), which reports control
       cells per data cell
     - Not yet written
   * - R6
     - D is reset, its epoch restarts at 0 and advances to 1, which S
       already uses. Stale requests and returns from S are accepted and D
       over-grants.
     - high
     - The state message carries the source's last epoch, and a reset owner
       takes one past it. The owner ignores credit entries during resync.
     - credit protocol model with remote reset (make model),
       top_remote_reset
     - Not yet written
   * - R7
     - S is reset and its granted count restarts at 0 while D still holds
       5,000 granted. D never grants again and the flow hangs, or D over-
       grants after its own reset.
     - high
     - Both sides restart their cumulative counts at each new epoch.
     - credit protocol model with remote reset, top_remote_reset (flow
       resumes, counts return to zero when idle)
     - Not yet written
   * - R8
     - Cell 200 is held up by a replay while cells 201 to 263 arrive, so
       only one cell is outstanding. Seven more credits are granted, 56
       cells land beyond the window and are dropped, and then counted twice.
     - high
     - A grant is issued only while the span (cells present in the window
       plus cells granted and not arrived) stays within the 64-entry window.
     - top_replay_lost_nak, a CRC error with a lost NAK under one full-rate
       flow, with no cell beyond the window and balanced counts
     - Not yet written
   * - R9
     - A double-bit error in a VOQ state word loses head, tail and count,
       leaving 600 slots in no list. A double-bit error in an egress free
       FIFO entry at zero free space drops a granted cell.
     - high
     - Every pointer whose loss strands slots is held in two SECDED copies
       in separate macros and repaired from the other copy.
     - ram_mirror_repair unit test per mirrored RAM, top_ded_free_pointer
       (repair, counter, interrupt, no leak)
     - Not yet written
   * - R10
     - D removes link 2, but no control cell carries the new mask to S,
       which later spends old balance on plane 2, and those cells are lost.
     - medium
     - The new mask is sent to every present peer and acknowledged before
       the link is disabled.
     - top_link_remove_readmit, which removes a link under traffic with no
       cell lost and then re-admits it
     - Not yet written
   * - R11
     - Two queued descriptors, a cell in progress and a control cell ahead
       give 47 cycles of extra start difference between links, so a cell
       waits 104 cycles against a budget of 96.
     - high
     - Spray by soonest start, at most one waiting descriptor per link, at
       most 16 cycles of difference.
     - top_latency_skew64, which reports the 99.9th percentile
     - Not yet written
   * - R12
     - Large build, six links draining while 64-byte packets arrive: 2 x
       6/16 + 3/8 = 1.125 accesses per cycle on one single-port VOQ state
       RAM.
     - medium
     - VOQ state on two-port macros, one read and one write per cycle.
     - top_single_flow_64b on the large build, checker that no request to
       the RAM waits beyond its bound
     - Not yet written
   * - R13
     - A transmitter needs its next half within 7 cycles, not 10. With 8
       requestors a round-robin grant can come 3 cycles late and the link
       underruns.
     - medium
     - Transmitter reads have priority over writes, with a 7-cycle read
       deadline and an underrun checker.
     - underrun checker bound to every transmitter in all top-level tests,
       top_tx_all_links_start
     - Not yet written
   * - R14
     - One loss timer per flow in flops is 64 x 17 bits, more than the
       resequencer's flop allocation.
     - medium
     - The loss timer FIFO is held in RAM.
     - flop count of the small build (make synth)
     - Not yet run

2 Second review
===============

A second review of the revised plan worked the cases in this table, each of
which needed a rule that the plan did not yet state. The rules are now in
the Garryowen-SF Interface Specification.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 18 10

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
     - credit_tbl_cursor_splice unit test, checker that a splice writes only
       into its own VOQ's list
     - Not yet written
   * - R-b
     - The last request of a flow, or the last grant, is lost with a
       discarded control cell. The egress never reserves, or the source
       never sees its credit, and the flow stalls.
     - high
     - On the refresh timer the source resends its cumulative request while
       demand exceeds granted, and the egress resends its cumulative grant
       while granted exceeds accounted. Both are idempotent.
     - top_lost_control_cell, in which the fabric model drops control cells
       and every flow completes
     - Not yet written
   * - R-c
     - Small packets from several sources keep fitting into unreserved space
       as it frees, while one 165-cell request never finds 165 cells free,
       so the jumbo flow starves.
     - high
     - Reservations are picked by class weight and source round-robin, and a
       picked request that does not fit holds every other reservation until
       it fits.
     - top_reserve_order, one jumbo flow against many small-packet flows to
       one egress, in which the jumbo completes within a bound
     - Not yet written
   * - R-d
     - A link fails while packets are half sent. Zeroing the counts at
       resync drops their reservation, so their remaining cells arrive
       without reserved space, or the space is reserved a second time.
     - high
     - Each flow's reserved-minus-accounted cells are carried into the new
       epoch as its opening reservation. When the source reports that it was
       reset, they are released and its open packets discarded.
     - top_resync_open_packets, with a variant that resets the source
     - Not yet written
   * - R-e
     - A flush returns the flushed demand, and a grant already in flight
       then reaches the flushed VOQ and is returned again, so the same cells
       release reserved space twice and the egress overcommits.
     - high
     - A flush returns the flushed demand once and counts it as used at the
       source. A later grant at or below that count is ignored. On the
       return the egress advances its granted count to the same point.
     - top_flush_grant_in_flight, which checks that the grant counts as late
       and unreserved space returns to full when idle
     - Not yet written
   * - R-f
     - A double-bit error in a stored payload half or payload CRC-16 makes
       the transmitter send a cell whose CRC-16 fails on every replay, so
       one upset takes the link down by the replay limit.
     - high
     - The transmitter marks the replay entry and sends that cell, now and
       on every replay, with a zero payload and a zero payload CRC
       contribution. The link accepts it and the egress discards the packet
       by its CRC-32.
     - top_ded_payload, in which the link stays up and the packet counts as
       a bad CRC-32
     - Not yet written
