====================================
Garryowen-SF Protocol Models
====================================

1 Overview
==========

Two Murphi models check the end-to-end credit protocol before its RTL is
written. ``model/gsf_credit.m`` holds the messages between two sources and one
egress. ``model/gsf_credit_pipe.m`` holds the credit RAM read-modify-write
pipeline cycle by cycle. Both are checked with rumur 2025.02.02 (Debian package
``rumur``). The generated C is compiled with ``gcc -O2 -mcx16`` and runs on 8
threads. ``make model`` runs both, one run at a time, and a violated
property, a failed assertion or a failed liveness check makes the target fail.
Outputs go to ``build/model``. A run that has passed leaves a ``.pass`` file,
so ``make -C model clean`` is needed to run it again.

2 Credit protocol model
=======================

2.1 Contents
------------

Each source holds one VOQ toward the egress with its packets, its demand,
granted, used and given-up counts, its next flow sequence and its epoch. The
demand is the end of the furthest whole packet that lies within the cap beyond
granted. A cell is sent only against a positive balance and takes the next
flow sequence.

The egress holds per flow the demand, reserved, granted, accounted and returned
counts, the resequencing window, the open reassembly packet and the resync
state. Unreserved free space is a counter updated by these rules (an
arrival leaves it unchanged, an output, a discard and a declared loss each add
one, a return adds what it releases). A request is reserved whole and only when
unreserved space covers it. Reservations are taken in round-robin order, and a
request that does not fit holds every other reservation until it fits. Grants
come out of the reservation in units, the last one stopping at its end, and
only while the span (cells in the window plus cells granted and not arrived)
fits the window.

Control entries (request, grant, return, FREEZE, STATE, DONE and the resync
ask of a reset source) travel in one unordered channel per direction and
source. A channel can lose any entry and deliver its entries in any order.
Counts are cumulative and the receiver keeps the larger value. Data cells are
a set per flow, so they can be delayed and overtake each other as on
different planes. Link replay is seen only as such delay, and no cell reaches
the resequencer twice. A link failure loses one cell in flight and starts a
resync. A reset of a source or of the egress clears that node and starts a
resync. An entry that a state does not expect ends the run with an error.
Stale entries (old epoch) are ignored. Epoch 0 means none, and the relations
start in epoch 1, as after their power-up resync.

2.2 Sizes
---------

The model is checked at the sizes in this table.

============================== ======= ==========================
Parameter                      Model   Shipped design
============================== ======= ==========================
Sources, egresses, classes     2, 1, 1 16 or 64 nodes, 4 or 8
Egress data slots              3       992 or 2,016
Demand cap (cells)             2       192
Credit unit (cells)            2       8
Window (entries)               2       64
Packets offered per source     2 and 1 unbounded
Cells per packet               1 to 2  2 to 165
Entries per control channel    2       unbounded
Epoch modulus (0 means none)   3       as the wire format
Faults per run                 1       any
Flushes per run                1       any
============================== ======= ==========================

Source 0 offers two packets and source 1 one. A source that is reset offers
its packets again after the reset, as a host does after a node restarts.

2.3 Properties
--------------

The properties checked in every state are listed in this table.

=================================== ==================================================
Property                            Check
=================================== ==================================================
Free space accounting               Unreserved plus reserved-not-accounted equals free
                                    slots
No slot over-granted                Reserved-not-accounted summed over flows is at
                                    most the free slots
Granted within reserved             Outside resync, granted never exceeds reserved
Cell admission                      An arriving cell is inside the window, not present,
                                    finds a free slot and lies within its flow's
                                    reservation
Order, no duplicate                 An arriving cell is never behind the next expected
                                    sequence, and cells are released in sequence
Grant within demand                 A grant never exceeds the source's demand
No leak, no deadlock (liveness)     From every state a state is reachable with nothing
                                    queued or in flight, every count balanced, all free
                                    space back and the next expected sequence equal to
                                    the source's next sequence (flush and egress
                                    reset runs)
No stuck state                      Every state other than balanced idle has a successor
=================================== ==================================================

2.4 Runs
--------

The whole model ran past five minutes, so it is checked in four runs cut
from one source by the constants ``FAULTS``, ``FLUSHES``, ``LINKFAIL``,
``SRCRESET``, ``EGRRESET``, ``OFFER0`` and ``CHANNEL``. The runs are listed in
this table.

======== ====================================== ================= ======== ========
Run      Events                                 Packets offered   Channel  Liveness
======== ====================================== ================= ======== ========
flush    one flush, no fault                    2 and 1           2        on
link     one link failure, no flush             2 and 1           2        off
source   one source reset, no flush             1 and 1           2        off
egress   one egress reset, no flush             1 and 1           1        on
======== ====================================== ================= ======== ========

With two packets from source 0 the source reset run took 629 s (16.3 million
states) on an earlier version of the model. A reset of source 0 alone and a
buffer of two slots were each stopped after more than 6.0 million states, so
source 0 offers one packet in that run. Both sources can still be reset,
both can send a two-cell packet, and a reset source sends again after its
resync. The liveness check of the link failure run had not finished after five
minutes (measured on the earlier version, same state count), and the source
reset run took 311 s with it, so those two runs check the invariants and stuck
states only.

The egress reset run offers one packet from source 0 as well. With two
entries per control channel it explored 4.5 million states and took 306 s,
most of it in the single-threaded liveness check, which is over the limit. In
that run a control channel therefore holds one entry. An entry posted to a
full channel is dropped like a lost control cell and is sent again by its
timer. Two other cuts were tried once by hand on four threads while the
machine was shared. With two packets from source 0 and one entry per channel,
the liveness check still had 3.7 million states to settle after four
minutes. A window of one entry with two entries per channel failed its
liveness check (634,018 states, 519 s). That trace was not analysed, and the
cut is not used.

2.5 Results
-----------

The runs were made with ``make -C model`` on eight threads per run, while
the machine was shared with other builds at a load average of 25 to 30 on
eight cores. The egress reset run went beside the flush run, and the link
failure run beside the last minute of the flush run, so the times in this
table are slower than on a quiet machine. The state counts do not
depend on the load. Results are given in this table.

======== ========== ======== ======== ======
Run      States     Time (s) Liveness Result
======== ========== ======== ======== ======
flush    1,242,445  243      on       pass
link     5,641,530  465      off      pass
source   4,005,151  298      off      pass
egress   321,157    38       on       pass
======== ========== ======== ======== ======

The link failure run took 465 s at this load, which is over the five-minute
limit. On a machine with a load average of 10 to 15 it took 140 s, and it
was not cut further. The egress reset run with one entry per channel
explored 321,157 states in 38 s, against 4.5 million states and 306 s with
two entries. Its liveness check passes.

2.6 What it leaves out
----------------------

The model leaves out the following.

* A flush and a fault in one run, and more than one fault in one run.
* Liveness after a link failure or a source reset. A leak or a livelock after
  those faults is not caught, only a violated invariant or a stuck state.
* A second packet from source 0 in the source and egress reset runs. A reset
  there never meets a VOQ holding two packets, and no source has a packet
  queued behind the one it is sending.
* A second entry in flight on one control channel in the egress reset run.
  There, entries of one direction are never reordered, and a repeated
  FREEZE, STATE or DONE can't arrive behind a newer entry after the reset.
  Those orderings are checked only in the flush, link failure and source
  reset runs.
* Wraparound of counts, flow sequences and epochs. The offered load is
  bounded and a run holds one fault, so none of them wraps.
* The power-up resync, in which both sides start reset. The start state is
  the relation after it, in epoch 1.
* More than one class, the port shaper and the class weights.
* The go-back-N link layer itself. It appears only as delay of data cells.
* The loss timer. A sequence is declared lost only when its cell is no longer
  in flight, and the drain ends only when no cell of the flow is in flight.
* Loss hints from the next sequence in a request. Cells are lost only with a
  link failure, which always starts a resync.
* Timer resends into a channel that already holds an entry of that kind. A
  timer period is taken to exceed a round trip.
* Entries older than a finished resync. They are removed at DONE, taking the
  drain as longer than the largest control entry latency.
* A resync started by an entry with a wrong epoch.
* The control pool, buffer arbitration, link masks and hitless removal.

3 Credit pipeline model
=======================

3.1 Contents
------------

The credit RAM has one read port and one write port. Read data appears one
cycle after its address, and a read of the word being written at the same
edge returns an arbitrary value. Every updater enters one pipeline, one
operation per cycle.

* S0 presents the VOQ index to the read port.
* S1 registers the decoded read data.
* S2 takes the newest copy of the word, searching the S3 register first, then
  the history newest first, then the S1 data, and computes the new word.
* S3 writes the word. A two-entry history takes what S3 held in each cycle,
  valid or not.

Each rule of the model is one clock edge. In every cycle any operation (or a
bubble) can issue on either VOQ, so every outcome of the fixed priority is
covered. A golden word per VOQ is updated when its operation issues, and each
operation carries the golden value it must produce.

3.2 Sizes and properties
------------------------

The model has two VOQs and a word of four values. Flush clears the word, grant
stands for every counting updater (grant, return, dequeue, cursor step and
aging) and adds one, and scrub writes the word back unchanged. The start state
takes any pair of words. These properties are checked.

* The word computed in S2 equals the golden word of its operation (no lost
  update).
* A VOQ with no operation in flight holds its golden word in the RAM.
* The newest copy of a VOQ's word (S3 register or RAM) equals the golden word
  once only S3 holds an operation on it.

3.3 Runs
--------

The pipeline result of ``make -C model`` (eight threads, at the load of
section 2.5 and with no other model run beside it) is given in this table.

============================ ============ ======== ======
Configuration                States       Time (s) Result
============================ ============ ======== ======
Two-entry history (shipped)  2,020,368    112      pass
============================ ============ ======== ======

The same model with a one-entry history was also run once by hand on 4
threads. It fails after 739,074 states, which shows that the arbitrary read
value is exercised. Two history entries are therefore the minimum, and no
stall is needed.

3.4 What it leaves out
----------------------

The word is one small counter, not its separate fields. SECDED correction is
not modeled and scrub leaves the word unchanged. The model has two VOQs.

4 Specification rules
=====================

The models needed these decisions where the architecture left a choice. Each
one must appear in the specification as a rule.

=== ===========================================================================
No. Rule
=== ===========================================================================
S1  A return entry carries the source's cumulative given-up count and its used
    count (cells sent plus given up). The egress adds the increase of the
    given-up count to accounted and raises demand, reserved and granted to at
    least the used count. Unreserved free space grows by exactly the drop in
    reserved-not-accounted cells, never by the raw returned count.
S2  A flush takes effect at a packet boundary. A packet with a cell already
    sent is sent to its end first.
S3  A flush counts the flushed demand as used and raises granted to it. A
    later grant at or below granted is ignored.
S4  A source that receives a grant at or below its granted count answers with
    its current return and request. The request timer sends the current
    return along with the request.
S5  The egress checks an arriving cell against its flow's reservation. A
    return can overtake cells sent before a flush, so accounted can exceed
    granted for a while.
S6  The egress reserves in round-robin order over sources. A request that
    does not fit holds every other reservation until free space covers it.
S7  Epoch 0 means no epoch and no relation runs in it. Every epoch advance
    skips 0, and a relation leaves its power-up resync in epoch 1 or later. A
    reset egress sends FREEZE with epoch 0. A source ignores a FREEZE that
    carries the epoch it already runs in, so a FREEZE with epoch 0 is always
    answered.
S8  STATE names the epoch of the FREEZE it answers. The egress accepts a
    STATE only for its current resync. A source takes DONE only while frozen
    and only for the epoch that ends the resync it answered. That is the
    epoch of the FREEZE, or after a FREEZE with epoch 0 the epoch after the
    one reported in STATE (epoch 1 when none was reported). Any other DONE
    is ignored.
S9  An egress outside a resync that receives STATE for its running epoch or
    for epoch 0 (DONE was lost) sends DONE again.
S10 An ask for resync that arrives while a resync with that source runs is
    ignored.
S11 STATE carries the source's demand not yet used and whether it is inside a
    packet. The opening reservation of the new epoch is the smaller of
    reserved-not-accounted and that demand. The rest returns to free space.
S12 A source that takes DONE zeroes its counts, computes its new demand and
    sends its request in the same step, before it accepts a grant of the new
    epoch.
S13 At DONE the egress discards the flow's open packet when the source
    reported a packet boundary, because its last cell was lost.
S14 When the source was reset, DONE releases the flow's reserved-not-accounted
    cells and discards its open packet.
S15 After an egress reset, data cells from a source are dropped at the header,
    without a slot, until that source's resync is done. The reset egress takes
    the sequence reported in STATE as its next expected sequence and the epoch
    after the reported one as its epoch (epoch 1 when none was reported).
S16 A resync ends only when every sequence below the mark is released or
    declared lost and no cell or entry sent before the resync can still
    arrive. The drain time must cover control entries as well as data cells.
S17 The credit pipeline searches the S3 register, then two history entries
    newest first, then the read data. The history holds S3 of the last two
    cycles. The read data is never used when a newer copy matches, because a
    read of the word written at the same edge is undefined.
=== ===========================================================================

5 Counterexamples
=================

Every counterexample met while the models were written is listed in this
table with its fix, where one exists, and the directed test that reproduces
it. The state count is where the run stopped. Tests named ``gsf_credit_`` are
system tests on four small-build nodes, ``peer_ctl_resync_`` tests drive the
peer controller alone, and ``gsf_credit_pipe_read_during_write`` is a unit
test of the credit table pipeline.

=== ===================================================== ====== ============================ ===========================================
No. Failing case                                          States Fix                          Test
=== ===================================================== ====== ============================ ===========================================
C1  Flush returns demand that was never reserved, and     177    S1                           ``gsf_credit_flush_unreserved_return``
    unreserved space grows past the free slots
C2  The return after a flush is lost, and the egress      1,371  S4                           ``gsf_credit_return_lost``
    holds the reservation for ever
C3  A return overtakes a cell sent before the flush, and  771 k  S5                           ``gsf_credit_return_overtakes_cell``
    the cell finds granted equal to accounted
C4  A return counted as releasing reserved cells frees    2.7 M  S1                           ``gsf_credit_return_cell_in_flight``
    the slot of a cell still in flight
C5  A repeated FREEZE reaches a source after DONE, and    2.0 M  S7                           ``peer_ctl_resync_stale_freeze``
    a second DONE zeroes its counts mid-epoch
C6  A repeated ask starts a second resync, a STATE of the 5.8 M  S8                           ``peer_ctl_resync_double_ask``
    first answers it, and DONE of an unknown epoch
    reaches a running source
C7  The carried reservation is granted before the         13.6 M S11, S12                     ``peer_ctl_resync_carry_before_request``
    source's new request, so the grant exceeds its demand
C8  Flush of a started packet leaves the egress packet    505 k  S2                           ``gsf_credit_flush_mid_packet``
    open, and the next packet joins it
C9  Repeated asks wrap the epoch, and an old grant        3.8 M  S10, S16                     ``peer_ctl_resync_epoch_wrap``
    matches the new epoch
C10 The return is lost, and flushed plus new demand       1.2 M  S4                           ``gsf_credit_return_lost_large_demand``
    exceeds the buffer, so the reservation never fits
C11 The last cell of a packet is lost with its link, and  4.0 M  S13                          ``peer_ctl_resync_lost_last_cell``
    the open packet never closes
C12 Pipeline with one history entry: two operations on a  0.6 M  S17 (two entries)            ``gsf_credit_pipe_read_during_write``
    VOQ three cycles apart, with writes to the other VOQ
    between, and the later one takes the undefined read
C13 A reset egress sends FREEZE with epoch 0 to a source  715 k  S7, S8, S9                   ``peer_ctl_resync_egress_reset_same_epoch``
    still running epoch 0, which ignores it as a repeat
    (S7), and the resync never ends
=== ===================================================== ====== ============================ ===========================================

C13 is fixed by S7 to S9 together. Epoch 0 is kept for the FREEZE of a reset
egress, so it never matches a running relation. The reset egress then ends the
resync with DONE for the epoch after the one in STATE. The source must take
that DONE although it answered epoch 0 (S8), and a lost DONE must be sent again
on a STATE with epoch 0 (S9), because otherwise the source stays frozen. The
need for S8 and S9 follows from the rules. It was not shown by a run, because
the trial with the S7 change alone was stopped before its liveness check ended.
