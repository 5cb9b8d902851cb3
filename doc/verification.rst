===================================
Garryowen-SF Verification Plan
===================================

1 Structure
===========

Garryowen-SF is verified at five levels. Expected values come from models
written from the Garryowen-SF Interface Specification, never from the
design.

* Two Murphi models check the end-to-end credit protocol and the credit RAM
  pipeline (Garryowen-SF Protocol Models). ``make model`` runs them outside
  CI.
* SymbiYosys proof tasks cover the resequencer, the VOQ lists and the
  credit accounting at small sizes (``make formal``). Their properties,
  sizes, depths and results are given in the Garryowen-SF Formal Proofs,
  and each property is also run as a concurrent assertion in Verilator.
* Unit testbenches cover the units where most of the control lies. Each
  drives its unit from models of the neighbouring units and checks it
  against a reference model of its own.
* Bound checkers under ``dv/checkers`` hold the concurrent assertions on
  handshakes, FIFOs, RAM wrappers and unit invariants. They are bound into
  every Verilator build of the units and of the top level.
* The system testbench (``gsf_tb_top``) connects one, four or six nodes
  through one fabric-element model per plane. The fabric-element model runs
  the link layer of the far end and has per-link delay, CRC error injection
  on either direction, LCW corruption, NAK loss, link-credit hold and link
  drop. It can also give every mask cell of one node a destination that no
  node holds, or 14 to 63 entries. The transaction-level reference model and scoreboard
  (``gsf_tb_sb``) predicts which packets leave each node and in which order
  per flow, and allows loss only for flows that a test marks as exposed to
  it.
* The flow-order checker (``gsf_top_order_chk``) is bound to the
  resequencer of every node in the system builds. It records the flow and
  sequence of each cell handed over by a link receiver and stops the run at
  the first release that is not the next sequence of its flow, naming the
  cycle, source and class. A lost marker stands in for one sequence. After a
  reset of the node the first release of each flow sets the expected
  sequence, because a reset egress takes A from the source's state entries.
  The checker also keeps the histogram of resequencing latency per cell.
* The slot accounting checker (``gsf_top_slots_chk``) is bound to the top
  level of every node in every system build. It keeps the place of every
  slot of both cell buffers and moves a slot only on the event that takes
  it from one place to the next, so its cost per cycle follows the events
  and not the buffer size. The places are given in the table below. A move
  that finds its slot anywhere but in the expected place stops the run, and
  so does a free count or control pool count of the RTL that differs from
  the checker's count of that place. The checker also sums the cells
  reserved and not yet accounted over every update of the grant RAM. Less
  the accounting events still queued in front of the grant RAM, that sum
  must never exceed the free data slots plus the cells that hold a slot
  and can't yet be accounted (in a receiver, in the resequencer, or freed
  by reassembly and not yet pushed), or the checker stops the run.

The places of the slot accounting checker are given in this table, with the
events that move a slot in and out of each.

.. list-table::
   :header-rows: 1
   :widths: 12 22 33 33

   * - Buffer
     - Place
     - Entered on
     - Left on
   * - Ingress
     - Free list
     - Initialization, push into the free FIFO
     - Pop by the segmenter
   * - Ingress
     - Segmenter or VOQ
     - Pop by the segmenter
     - Descriptor to the spray unit, or push by a chain walker (drop, flush)
   * - Ingress
     - Link
     - Descriptor to the spray unit
     - Release by a link transmitter
   * - Ingress
     - Control pool and control cell
     - Initialization, control release
     - Take by the peer controller
   * - Egress
     - Free list
     - Initialization, push into the free FIFO
     - Take by a link receiver (staged slots count as free)
   * - Ingress and egress
     - Leaked
     - Free FIFO entry dropped by the RTL as uncorrectable in both copies
     - Reset
   * - Egress
     - Receiver
     - Data slot take
     - Hand-off to the resequencer, or return by the receiver
   * - Egress
     - Window
     - Hand-off to the resequencer
     - Release to reassembly, or drop by the resequencer
   * - Egress
     - Reassembly or output
     - Release to reassembly
     - Push of the output or discard return
   * - Egress
     - Control pool, receiver control and peer controller
     - Initialization, return by the receiver or the peer controller
     - Control slot take, control hand-off

The checker also follows the staged egress data slots. A free FIFO read
joins the stage after the takes of its cycle. Data slot requests must be
answered in the next cycle, in link order from the oldest staged slots, and
a request may be refused only when the requests ahead of it in the same
cycle have used up the stage. A data slot leaves the free list in the cycle
of its request.

At the end of every system test, ``check_idle_space`` in the testbench
environment asks the checker of each node for its idle report. Once the
node is idle every data slot must be in the free list, every control slot
in the control pool, and the reserved total plus ``EBUF_UNRESERVED`` must
equal the data slots of the egress. The one exception is a window entry
lost to a double-bit error (section 3.3), whose slot stays in the window
until reset. The test gives the number of such slots, and the free counts
expected from the registers drop by the same number.

``make planted`` (outside CI) shows that the checker fires. Each row of
``dv/planted/planted.tsv`` is a deliberate test bug, not a design change.
``scripts/run_planted.py`` applies it to a copy under ``build/planted``,
builds the copy at -O0 and runs the row's test. A row counts as caught only
when the test fails and its log holds the checker's name, and a build error
is not a catch. The rows and their results are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 8 42 18 32

   * - Row
     - Deliberate bug
     - Test
     - Result
   * - P01
     - Reassembly frees the neighbouring slot (slot number with bit 0
       inverted) of every cell it outputs
     - ``sys_quad_uniform``
     - Caught at simulation time 109,352 (``egress output of slot 38 found it in
       receiver``)
   * - P02
     - A link transmitter releases the neighbouring slot of every data cell
       it has sent
     - ``sys_quad_uniform``
     - Caught at simulation time 107,832 (``ingress link release of slot 41 found it
       in segmenter or VOQ``)

Bugs that also break a unit's own rule, such as a slot released twice to
the control pool or a slot both handed on and returned by a receiver, are
caught first by that unit's checker (``gsf_voq_mgr_chk``,
``gsf_link_rx_chk``), so the rows use slots that only the top-level
accounting can place.

The system testbench fails a test at the first lost marker that appears
before an error that can strand a cell was injected. Such errors are a lane
lost while its link is up and the reset of a node that was enabled, and a
test that injects another one (a double-bit error, for example) permits
losses explicitly with ``permit_loss``. At the end of every test the
``LOST`` counter of each node is read against the same rule, and the count
and bytes of every flow are compared with the packets that the model let
through.

Where the specification bounds a loss to the relations of one node, a test
opens a loss window on that node before it resets the node or drops one of
its lanes, and closes it once every resync with that node has completed. A
packet to or from the node that is in flight when the window opens, or that
is accepted while it is open, may be lost. Every other packet must be
delivered, those between the node's peers during the window included.

The model predicts the outcome of a flush packet by packet. It counts the
data cells of each flow that the fabric-element models accept, and it knows
the cell count of every queued packet, so it can place the next cell of the
flow within its packet. The packet in progress when the flush is accepted
is delivered whole. Every packet queued behind it is predicted as flushed
and must never leave, including the packets accepted while the flush is
held. A packet accepted after the last cell of the packet in progress has
been seen must be delivered. The model assumes that a dequeued cell reaches
its fabric element within 200 cycles and that an accepted packet is spliced
within 16 cycles. A packet accepted within these margins of the boundary is
reported as undecidable and fails the test, so a flush test keeps that
interval free of packets of the flushed flow.

A fabric-element model drops a cell for a node whose link on its plane is
not up, as a fabric element loses the cells it holds for a node that can't
be reached (Interface Specification, section 10.4), and it prints the
cycle, the cause, the delimiter and the class or opcode field of the cell.
Every four-node run drops one control cell this way at cycle 1,100.
``bring_up_all`` enables the nodes one after the other, and node 0 sends its
first freeze to node 3 (identifier 2) on plane 0 before the link of node 3
on that plane is up. The cell is framed correctly and the link layer of the
fabric element accepts it. The owner repeats a freeze every
``RESYNC_TIMER`` + 1 cycles until it is answered (section 7.8), and the
bring-up of every test waits until all resyncs have completed.

Icarus runs (test names ending in ``_iv``) compile with ``GSF_TB_NO_BIND``
and without the bound checkers, because Icarus has no ``bind`` and no
concurrent assertions. They check that the testbench and design stay in the
subset both simulators accept, and that the outputs match the same expected
values. The checks that run on each simulator are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Check
     - Verilator
     - Icarus
   * - Bound checkers, port checker included
     - Yes
     - No
   * - Flow-order checker at the resequencer release
     - Yes
     - No
   * - Lost markers against injected errors, during the run
     - Yes
     - No
   * - Slot places and reservations, during the run and at idle
     - Yes
     - No
   * - Per-flow order, contents and framing of every output packet
     - Yes
     - Yes
   * - Per-flow count and bytes, counters, free space and ``LOST`` at the end
     - Yes
     - Yes
   * - Resequencing latency (needs the flow-order checker)
     - Yes
     - No
   * - Line, branch and cover point coverage (section 7)
     - Yes
     - No

``scripts/run_tests.py`` runs builds and tests on a pool of ``JOBS`` job
tokens. Verilation takes one token, and the C++ compile of a whole-design
build takes two, with at most four whole-design builds at once. The
whole-design builds start first, Icarus runs start beside the system tests,
and each test starts as soon as its build is done, the longest first by
maximum cycles and node count. The testbench's initial-block code is
compiled at -O0 in every build, because Verilator inlines every test task
into one function. The four-node system build and the unit testbenches are
compiled at -O1 and the other system builds at -O0. A test that prints a ``TARGET`` line ending in ``MISS``, or one that
does not parse, fails.

Every testbench prints one final ``TEST PASS <name>`` or ``TEST FAIL <name>``
line and has a cycle watchdog. ``scripts/run_tests.py`` builds and runs every
test listed in a ``tests.list`` file. Verilator runs start from random
initial state (``--x-initial unique``, ``+verilator+rand+reset+2``) on a
fixed seed, and RAM models start from random contents. Stimulus uses
``$urandom`` with fixed seeds.

2 Unit tests
============

The unit tests are given in this table. Names joined by a comma are the same
scenario on another simulator or on the large build. The last column names
the specification section, design-review row or model rule that the test
covers.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Test
     - Checks
     - Covers
   * - ``common_secded_vl``, ``common_secded_iv``
     - SECDED encode and decode with single-bit and double-bit errors
     - Section 11.1
   * - ``common_ram_1p_vl``, ``common_ram_1p_seed_vl``, ``common_ram_1p_iv``
     - Single-port RAM wrapper and its mirrored form, injected errors in
       either copy, correction, repair and scrub
     - Section 11.1, R9
   * - ``common_ram_2p_vl``, ``common_ram_2p_seed_vl``, ``common_ram_2p_iv``
     - Two-port RAM wrapper and its mirrored form, as above
     - Section 11.1, R9
   * - ``common_fifo_vl``, ``common_fifo_iv``
     - Synchronous FIFO against a queue model
     - Section 12
   * - ``common_rr_arb_vl``, ``common_rr_arb_iv``
     - Round-robin arbiter against a reference pointer
     - Section 12
   * - ``common_crc_vl``, ``common_crc_iv``
     - CRC-8, CRC-16 and CRC-32 updates against their check values
     - Sections 3.3 to 3.5
   * - ``seg``, ``seg_large``
     - Segmentation of every length residue, CRC-32 and CRC-16, drop causes
       and their priority, backpressure, reset inside a long packet and a
       beat in the first cycle after it. Runts of one to eight beats,
       refused or not, between long packets and giants with admission
       answers two to five cycles late: ``s_axis_tready`` is never low two
       cycles in a row inside a packet
     - Sections 2.2, 3.5, 6.1 to 6.3
   * - ``voq_mgr``, ``voq_mgr_large``
     - Lists, free FIFO and control pool against a list model. Splice,
       dequeue and flush on one VOQ in every order within a window of
       cycles, a flush held inside a started packet with packets queued
       before and after it takes effect, a flush accepted within 16 cycles
       while an earlier one is walked, two held flushes released in
       consecutive cycles, admission, indirect access, a single-bit error
       in each RAM reported at ``ecc_corr``, double-bit errors in one copy
       of a free FIFO entry and of a VOQ state word
     - Sections 6.2, 6.4, 6.9, 12, R2, R9, free-list corner case
   * - ``credit_tbl_interleave``
     - Grant and dequeue on one VOQ in every interleaving over four cycles,
       with operations on a second VOQ between
     - Section 7.9, R2, S17, C12
   * - ``credit_tbl_cursor``
     - A covered packet's first slot is freed and reused by another VOQ,
       and a new packet on the first VOQ leaves that link alone
     - Section 6.4, R-a
   * - ``credit_tbl_random``, ``credit_tbl_backpressure``
     - Random requests, grants, dequeues and returns against the models,
       with and without output backpressure
     - Sections 6.5, 7.1, 7.5
   * - ``credit_tbl_refresh``
     - An unanswered request is sent again by the refresh
     - Section 7.6, R-b
   * - ``credit_tbl_first_pass``
     - Outputs stay quiet through initialization, and with the refresh off
       the scan passes after reset send no request again
     - Sections 7.6, 10.1
   * - ``credit_tbl_refresh_return``
     - A return lost with no grant pending is sent again by the refresh,
       with no request
     - Section 7.6, S4, C2
   * - ``credit_tbl_flush``
     - A flush reported after a started packet has left gives the flushed
       demand back once and raises Gv to Dv. A grant below Gv is counted
       late, and a grant at or below Gv adds nothing and is answered with
       the return and the request
     - Sections 6.9, 7.5, R-e, S2, S3, C8
   * - ``credit_tbl_flush_pick``
     - A packet queued just after a flush, and one pick of the VOQ tried 1
       to 7 cycles after ``flush_done`` under the scheduler's registered
       balance bit. A pick that gets through uses the balance left before
       the flush, and one cell less is given up
     - Sections 7.9, 12
   * - ``credit_tbl_done_freeze``
     - A freeze entry right behind the done entries of the same peer leaves
       the destination frozen, and a second set of done entries thaws it
     - Sections 7.8, 12
   * - ``credit_tbl_repeat_freeze``
     - A repeated freeze after done entries for two classes: the thawed
       classes keep their sequences and ignore a later done entry, every
       class answers with a state entry, the frozen class takes its done
     - Sections 7.8, 12
   * - ``credit_tbl_freeze_peers``
     - Freezes for three peers back to back with epochs 1, 51 and 255, then
       repeated freezes for two of them. Every state entry carries the
       stamp of the freeze that started its read
     - Sections 7.8, 7.9
   * - ``credit_tbl_resync``
     - Freeze, state and done toward one peer while dequeues are in flight.
       The state entries carry the demand not yet used and the inside bit,
       one class inside a packet and one at a boundary
     - Section 7.8, S7, S8, S11, S12
   * - ``credit_tbl_ded``
     - Two demand bits of a count word flipped while its VOQ holds balance
       inside a packet. The next packet event reads the word, its balance
       bit is cleared and one resync request names the peer. Grants before
       the freeze add nothing, the state entry carries the true demand not
       yet used and inside bit, and every cell leaves after the done entries
     - Sections 7.8, 7.9, 11.1
   * - ``credit_tbl_aging``
     - A balance left without cells is returned after the aging time
     - Section 7.7
   * - ``tx_sched_rate_total``, ``tx_sched_large_rate_total``
     - Total dequeue rate of 0.375 cells per cycle
     - Section 6.6
   * - ``tx_sched_rate_one``, ``tx_sched_large_rate_one``
     - Dequeue rate of 0.25 cells per cycle from one VOQ
     - Section 6.6, R4
   * - ``tx_sched_strict``, ``tx_sched_large_strict``
     - Strict priority above ``STRICT_LEVEL``, a blocked class passing its
       turn
     - Section 6.6
   * - ``tx_sched_dwrr``, ``tx_sched_large_dwrr``
     - DWRR shares by quantum, forfeited quantum
     - Section 6.6
   * - ``tx_sched_dwrr_one``, ``tx_sched_large_dwrr_one``
     - DWRR shares by quantum with one destination per class, where the
       class in turn often finds its only VOQ still in the dequeue pipeline
     - Section 6.6
   * - ``tx_sched_dwrr_lend``, ``tx_sched_large_dwrr_lend``
     - The same with every descriptor taken at once. The cycles lent by the
       class in turn keep the total rate at 0.375 cells per cycle or more,
       and the shares stay by quantum
     - Section 6.6
   * - ``tx_sched_fair``, ``tx_sched_large_fair``
     - Round-robin over destinations within a class
     - Section 6.6
   * - ``tx_sched_random``, ``tx_sched_large_random``
     - Random cells, balances, blocking and backpressure against the models
     - Section 6.6
   * - ``spray_ties``, ``spray_large_ties``
     - Equal links: the choice rotates
     - Section 6.8
   * - ``spray_planes``, ``spray_large_planes``
     - A plane missing in a destination's mask is never used, control cells
       to a peer with no plane yet, a link leaving admission
     - Section 6.8, R10
   * - ``spray_horizon``, ``spray_large_horizon``
     - Nothing is handed to a link that can't start it within 16 cycles
     - Section 6.8, R11
   * - ``spray_priority``, ``spray_large_priority``
     - Control ahead of handed-back descriptors ahead of data
     - Section 6.8
   * - ``spray_withdraw``, ``spray_large_withdraw``
     - An offer to a link that leaves admission is placed again
     - Sections 6.8, 12
   * - ``spray_random``, ``spray_large_random``
     - Random load, masks, admission and jitter against the reference choice
     - Section 6.8
   * - ``spray_unreachable``, ``spray_large_unreachable``
     - Cells and control cells that no admitted link may carry are discarded
       at once and the descriptors behind them placed, a control cell waits
       while no link is admitted, a withdrawn offer for a destination left
       unreachable is discarded
     - Sections 6.8, 12
   * - ``spray_fate``, ``spray_large_fate``
     - Every control cell from the peer controller is reported held until
       it is handed to a link or freed, and a discard shows before the hold
       ends. Control cells handed back are never reported
     - Sections 4.5, 6.8
   * - ``ibuf_arb``, ``ibuf_arb_large``
     - Transmitter reads within the 7-cycle deadline with every link
       requesting together, writers held behind reads, reset during
       traffic, ECC
     - Section 12, R13
   * - ``link_basic``
     - Two nodes of transmitters and receivers back to back, cells in order
       with ACKs and credits
     - Sections 5.2 to 5.4
   * - ``link_stress``
     - Full load with the buffer arbiter answering at its deadline
     - Sections 5.2, 5.3, R13
   * - ``link_crc_data``
     - CRC-16 errors on new cells, one NAK per episode, replay
     - Sections 5.3, 5.2
   * - ``link_crc_lcw``
     - LCW CRC-8 errors, repair by later LCWs
     - Sections 3.3, 5.4
   * - ``link_drop``
     - Cells that find no egress slot, counted and acknowledged
     - Section 5.3
   * - ``link_timeout``
     - Replay by the replay timeout, ACK timer
     - Sections 5.2, 5.4
   * - ``link_backpressure``
     - Replays and NAKs while ``pcs_tx_ready`` holds the link back, with
       errors and drops
     - Sections 5.2, 12, replay corner case
   * - ``link_credit``
     - Link credit limit honoured, no cell beyond it
     - Section 5.4
   * - ``link_credit_replay``
     - NAKs while the link credit is used up. At least one cell must be
       resent while no new cell is allowed.
     - Sections 5.2, 5.4, replay corner case
   * - ``link_rf``
     - Uncorrectable payload halves sent zeroed, link stays up
     - Section 11.2, R-f
   * - ``link_down``
     - Link failure: cell cut, replay list freed and counted, descriptor
       handed back
     - Section 5.7, link-death corner case
   * - ``link_drain``
     - Draining sends no new cell and empties its replay list
     - Sections 5.5, 5.6, R10
   * - ``link_entry_ecc``
     - Double-bit errors in replay RAM entries
     - Section 11.1
   * - ``link_wrap``
     - Link sequence wraparound with errors
     - Section 5.2
   * - ``link_reset``
     - Reset in mid-traffic and a descriptor in the first cycle after it
     - Section 10.1
   * - ``link_reserved``
     - Idle words and LCWs with random reserved bits, training and traffic
       as in ``link_basic``
     - Sections 3.2, 3.3
   * - ``link_malformed``
     - Control cells for another node or with 14 to 63 entries, handed on
       with an entry count of 15
     - Section 4.5
   * - ``ebuf_arb``
     - Egress buffer writes within ten cycles with every link writing
       together, read answers one cycle after the grant, reset in
       mid-traffic
     - Section 12
   * - ``reseq``
     - Resequencer against a window model: in order, wraparound under full
       reordering, duplicate, stale and beyond cells, a release run of 41
       cells with arrivals, loss timeout, reset and a cell in the first
       cycle after it. The model classifies each request in the order its
       outcome returns, and a cell 64 or more past the oldest sequence not
       yet released at the port may be taken or dropped as beyond
     - Sections 8.2, 8.3, wraparound corner case
   * - ``reseq_owed_entry``
     - The ``reseq`` stimulus with seed 16: a cell picked beyond the window
       and taken after A has moved on would land on an entry still owed to
       release. It is dropped as beyond and the owed cell is released, and
       the bound checker asserts in every resequencer test that no window
       entry is written while still owed (``no_owed_overwrite``). The case
       depends on the random reset values, and about one seed in eight
       reaches it, so the seed is the one that reaches the cover point
       ``owed_entry_kept`` on the present RTL
     - Section 8.2
   * - ``reseq_leave_hold``
     - The ``reseq`` stimulus with ``leave_ready`` low in 40% of the cycles
       of the phases with release backpressure: no leave pulse follows a
       cycle with ``leave_ready`` low
     - Section 8.2
   * - ``reasm``, ``reasm_large_table``, ``reasm_large_broken``,
       ``reasm_large_uncorr``, ``reasm_large_drop``
     - Reassembly and output against an independent CRC-32: every size,
       faults per packet, interleaved flows, backpressure, reset in
       mid-traffic
     - Sections 8.4, 8.5, 2.3
   * - ``reasm_drop_discarding``
     - A resync discard between lost markers of one run: one
       ``INCOMPLETE``, the flow goes on discarding, the next packet is
       delivered
     - Section 8.4
   * - ``egr_sched_random``
     - Random requests and arrivals against a grant accounting model, space
       invariants
     - Sections 7.2 to 7.4, R1
   * - ``egr_sched_hold``
     - Six sources of 2-cell packets and one of 165 cells: the large
       request is held until it fits
     - Section 7.3, R1, R-c, S6
   * - ``egr_sched_shaper``
     - Grant rate set by the shaper
     - Section 7.4
   * - ``egr_sched_shaper_small_burst``, ``egr_sched_shaper_small_burst_port``,
       ``egr_sched_shaper_credit_depth``
     - Grant rate and grant size with flows longer than the bucket, at depths
       of 1, 4, 7 and 0 cells at half the port rate, of 1, 4 and 7 cells at
       the port rate, and of 8, 9 and 12 cells at the port rate, then
       recovery from an upset of the bucket's sign bit
     - Section 7.4
   * - ``egr_sched_weights``
     - Grant shares by class weight
     - Section 7.4
   * - ``egr_sched_fair``
     - Source round-robin within a class
     - Sections 7.3, 7.4
   * - ``egr_sched_refresh``
     - Grants whose cells have not arrived are sent again, and only those
     - Section 7.6, R-b
   * - ``egr_sched_return``
     - Returns with cells in flight, a flush that gives up demand never
       reserved
     - Section 7.7, R-e, S1, C1, C4
   * - ``egr_sched_resync``
     - Resync of one source, carried reservation
     - Section 7.8, R-d
   * - ``egr_sched_jumbo_resync``
     - Six sources at 152 of 165 cells of a jumbo packet with 80 slots free,
       then a resync: the opening reservations let every packet end
     - Section 7.8, S11
   * - ``egr_sched_lost_free``
     - Two free entries lost in both copies with 990 of 992 data slots
       reserved and a 2-cell request waiting: reservations stay within the
       free slots in every cycle and nothing is owed
     - Sections 7.2, 11.3
   * - ``egr_sched_lost_twice``, ``egr_sched_lost_reserve``,
       ``egr_sched_lost_late``
     - Two free entries lost in both copies before any slot is freed, a
       loss in the cycle of a reservation, and a cell past its flow's
       reservation before any slot is freed: reservations stay within the
       free slots in every cycle
     - Sections 7.2, 11.3
   * - ``egr_sched_reset``
     - Reset in mid-traffic, then a clean start
     - Section 10.1
   * - ``egr_sched_event_rate``
     - Arrivals in bursts at one per two cycles and leave pulses at one per
       cycle whenever ``leave_ready`` allows, flows alternating and a third
       of the cells lost: no accounting event is lost and every count
       returns at the drain
     - Sections 7.2, 8.2
   * - ``egr_sched_done_owed``
     - A resync ends with 56 cells of the flow still owed to release: no
       grant of the new epoch lets the cells in the window, in flight and
       granted but not sent pass 64
     - Sections 7.4, 7.8
   * - ``peer_ctl_compose``
     - Entries batched per peer up to 13 per cell
     - Section 4.5
   * - ``peer_ctl_counts``
     - The spray side holds each cell up to 30 cycles and discards three in
       ten. ``CTRL_TX``, ``REQUEST``, ``RETURN`` and ``GRANT`` equal the
       cells handed on and the entries in them
     - Sections 4.5, 9.7
   * - ``peer_ctl_pair``
     - A request and a grant for one peer share a cell
     - Section 4.5
   * - ``peer_ctl_receive``
     - Received entries handed on in order, stale epochs ignored, slots
       returned
     - Sections 4.2, 4.5
   * - ``peer_ctl_mask``
     - A received mask is acknowledged, a local mask change is advertised
       until every peer acknowledges it
     - Section 5.6, R10
   * - ``peer_ctl_resync_triggers``
     - Own link failure and a peer becoming present start both directions,
       with ``RESYNC_TIMER`` at 100 cycles and 14 peers
     - Section 7.8
   * - ``peer_ctl_enable_low``
     - ``CTRL.ENABLE`` cleared during a resync in both directions. The state
       answer, the done cell after at least ``LOSS_TIMEOUT`` and later
       entries still leave
     - Sections 4.5, 10.3
   * - ``peer_ctl_resync_egress_reset_same_epoch``
     - Reset owner: freeze 0, the epoch after the reported one (255 wraps to
       1), set-A, no timer, cells dropped at the header until done, drain of
       at least ``LOSS_TIMEOUT``
     - Sections 7.8, 10.4, S7, S15, C13
   * - ``peer_ctl_resync_lost_last_cell``
     - Marks at the reported sequences, a flow idle short of its mark armed
       again, done only once every mark is reached, open packet discarded
       outside a packet
     - Section 7.8, S13, S16, C11
   * - ``peer_ctl_resync_no_state``
     - Marks at A plus the cells granted and not accounted, every open
       packet discarded
     - Section 7.8, S14
   * - ``peer_ctl_resync_missing_state``
     - A first state cell without the entry of one class: that class gets
       the mark A plus the cells granted and not accounted, and its open
       packet is discarded
     - Section 7.8
   * - ``peer_ctl_resync_partial_done``
     - Source side: a done cell without two classes keeps the relation
       frozen and the state cell repeated with repeat freezes, a grant of a
       thawed class is taken, a later whole done ends the resync
     - Section 7.8
   * - ``peer_ctl_resync_start_during_redone``
     - A resync request behind a state cell that asks for the done again:
       the done leaves with its own epoch before the next freeze, and the
       next done waits for its own drain
     - Sections 7.8, 12
   * - ``peer_ctl_resync_double_ask``
     - A repeated request during a resync starts none, a wrong forward
       epoch afterwards does
     - Section 7.8, S10, C6
   * - ``peer_ctl_resync_redone``
     - A state cell after done, echoing the epoch or 0, gets a done cell
       of the same epoch again
     - Section 7.8, S9
   * - ``peer_ctl_resync_stale_freeze``
     - Source side: a late freeze is ignored, a freeze with epoch 0 is
       answered with the held epoch in word 0
     - Sections 4.2, 7.8, S7, C5
   * - ``peer_ctl_resync_epoch_wrap``
     - Source side: done taken only for the epoch that ends the resync, 255
       followed by 1
     - Section 7.8, S8, C9
   * - ``peer_ctl_resync_carry_before_request``
     - Source side: a grant in the done cell belongs to the new epoch and
       reaches the credit table after the done entries
     - Section 7.8, S12, C7
   * - ``peer_ctl_sets_whole``
     - Owner resyncs with requests and returns filling the batch during the
       drain, source freezes with grants filling it while the state cell
       repeats, and mask cells between: every state and done set leaves
       whole, once, in a cell of its own opcode, and none leaves elsewhere
     - Sections 4.4, 4.5
   * - ``peer_ctl_resync_thaw_state_room``
     - Source side: a state set repeated while two classes have thawed, with
       requests and returns of those classes between its entries and the
       batch nearly full. The batch leaves ahead of the set, no entry stops
       at the port and the set leaves whole
     - Sections 4.5, 7.8
   * - ``peer_ctl_resync_redone_thaw``
     - Both directions of one pair: a state set partly in a nearly full
       batch while the peer asks for the done cell again. Grants fill the
       room beside the set, requests from another peer reach the egress
       scheduler while the repeated done waits, and the done cell follows
       the state cell
     - Sections 4.5, 7.8
   * - ``peer_ctl_resync_stale_state_freeze``
     - Source side, eight rounds: a done is taken while the set that
       answers a repeated freeze is still coming from the credit table or
       partly in the batch, requests and returns then fill the batch, and a
       grant and the next freeze with a new epoch follow within a few
       hundred cycles. The first state cell that echoes the new epoch
       carries a set read after its freeze entry reached the credit table
     - Sections 4.5, 7.8
   * - ``peer_ctl_resync_stale_state_thaw``
     - Source side, six rounds: the set that answers a repeated freeze is
       still on its way at the thaw. No state cell starts after the thaw,
       and the next freeze is answered with a set read after it
     - Section 7.8
   * - ``peer_ctl_resync_stale_state_zero``
     - Source side, six rounds: a freeze with epoch 0 is answered, and the
       done that moves the relation to the epoch after the held one is
       taken while a set read for epoch 0 is on its way or partly in the
       batch. Every other done cell holds two classes only. No set read for
       epoch 0 leaves after the done, and the state cells that follow carry
       sets read for the new epoch
     - Section 7.8
   * - ``peer_ctl_resync_stale_grants``
     - Grants every other cycle around a resync request: no grant leaves in
       a cell started after the resync started until the done entries, and
       later grants leave again
     - Sections 4.5, 7.8
   * - ``peer_ctl_first_outputs``
     - From random initial state, no entry and no resync without an input
     - Section 10.1
   * - ``peer_ctl_reset``
     - Reset while cells are built and read, an entry in the first cycle
       after reset
     - Section 10.1
   * - ``regs_apb``, ``regs_large``, ``regs_all_iv``
     - Register map, access types, strobes, unmapped offsets
     - Sections 9.1 to 9.6
   * - ``regs_counters``
     - Counter increments, clearing writes, saturation
     - Section 9.7
   * - ``regs_interrupts``
     - Interrupt causes, enables and ``irq``
     - Section 9.8
   * - ``regs_voq``
     - Indirect VOQ access and flush commands, ``BUSY``
     - Section 9.6
   * - ``regs_links``
     - Link training, states, failure causes and drain timing
     - Sections 5.1, 5.5, 5.7
   * - ``regs_reset``
     - Reset in mid-access and an access in the first cycle after it
     - Sections 9.1, 10.1
   * - ``regs_unit_reset``
     - Resets of one to three cycles while the unit side still shows
       ``init_done``, a VOQ response and every event at the first edge
       after it: none is taken, and ``INIT_DONE`` and its cause follow
       the later end of initialization
     - Sections 9.7, 9.8, 10.1, 10.2
   * - ``regs_apb_wait``
     - Wait states of reads and writes of every access type, back-to-back
       transfers with ``s_apb_psel`` held high
     - Section 9.1

The credit table testbench applies a credit entry to its own model in the
cycle in which the table takes the entry from its input buffer
(``ce_head_pop``), because the pipeline order of section 7.9 is internal.
That strobe is the only design signal the testbench reads, and every
expected value still comes from the model.

3 System tests
==============

The system tests are given in this table. Unless stated otherwise they run
the small build on Verilator with the bound checkers, and every one ends
with the scoreboard's checks.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Test
     - Checks
     - Covers
   * - ``sys_tb_pkg_vl``, ``sys_tb_pkg_iv``
     - Testbench CRC functions against the specification examples
     - Sections 3.3 to 3.5
   * - ``sys_tb_sb_vl``, ``sys_tb_sb_iv``
     - Reference model and scoreboard on hand-worked cases
     - Testbench
   * - ``sys_fe_basic_vl``
     - Fabric-element model against itself, normal traffic
     - Testbench
   * - ``sys_fe_errors_vl``, ``sys_fe_errors_iv``
     - Every error hook of the fabric-element model has its effect
     - Testbench
   * - ``sys_fe_drop_vl``
     - Link drop in the fabric-element model
     - Testbench
   * - ``sys_loop_one_packet``, ``sys_loop_one_packet_iv``
     - One packet across a looped fabric
     - Section 2
   * - ``sys_loop_random_sizes``
     - 60 packets of 64 to 9,216 bytes, every class
     - Sections 3.5, 8.4
   * - ``sys_loop_small_b2b``
     - 1,500 back-to-back 64-byte packets on one flow, no drop
     - Section 6.6, R4
   * - ``sys_large_small_b2b``
     - The same on the large build
     - Section 6.6, R4, R12
   * - ``sys_loop_reset``
     - Reset of the looped node in mid-traffic, then new traffic
     - Section 10
   * - ``sys_loop_first_cycle``, ``sys_loop_first_cycle_iv``,
       ``sys_large_first_cycle``
     - APB and AXI transfers in the first cycle after reset and after
       initialization, build and space registers
     - Sections 9.1, 10.1, 10.2
   * - ``sys_loop_short_resets``, ``sys_large_short_resets``,
       ``sys_quad_short_resets``
     - Resets of one to five cycles with cells in flight, a packet offered
       at the first edge after each, outputs at their reset values there
     - Section 10.1
   * - ``sys_loop_reset_edge_phases``, ``sys_large_reset_edge_phases``
     - Sixteen resets of one edge in mid-traffic, one at each phase of a
       cell on link 0. ``STATUS`` read six cycles later shows
       ``INIT_DONE`` clear, it is set within the bound, only idle words in
       training state reset leave before it, and every counter reads zero
       then. After the restart the link counters match the fabric
     - Sections 5, 9.7, 10.1 to 10.3
   * - ``sys_quad_malformed_ctrl``
     - The fabric elements give every mask cell of one node another
       destination, then 14 to 63 entries, during a link removal and
       re-admission under traffic: ``CTRL_DROP`` counts each one and the
       mask is acknowledged only after the rewrite stops
     - Section 4.5
   * - ``sys_loop_replay_backpressure``
     - CRC errors while ``pcs_tx_ready`` and link credit hold the links back
     - Sections 5.2, 12, replay corner case
   * - ``sys_loop_wrap_skew``
     - 260 packets on one flow, flow sequence wraparound with 64 cycles of
       skew between links
     - Section 8.2, R3, wraparound corner case
   * - ``sys_loop_latency``
     - Resequencing latency per cell at the 99.9th percentile with 64 cycles
       of skew (target line), and the port-to-port added latency for
       reference
     - Resequencing target, R11
   * - ``sys_loop_drops``, ``sys_large_drops``
     - Runts, giants and out-of-build destinations and classes between good
       packets
     - Sections 2.2, 6.3
   * - ``sys_loop_admission``
     - Refusal against a small threshold, then normal service
     - Sections 6.2, 9.6
   * - ``sys_loop_admission_b2b``, ``sys_large_admission_b2b``
     - Packets of 64 and 9,216 bytes back to back into the VOQ of an absent
       destination: the check counts the packet accepted just before
       (``VOQ_OCC`` 12 and ``DROP_REFUSED`` 14 at threshold 11)
     - Sections 6.2, 12
   * - ``sys_loop_drop_handover``, ``sys_large_drop_handover``
     - Giants, runts of one to eight beats and good packets back to back:
       ``s_axis_tready`` is never low two cycles in a row inside a packet
     - Sections 2.2, 6.3
   * - ``sys_loop_drop_handover_short``
     - Runts of two beats ahead of packets of 200 to 1,500 bytes, with the
       same bound on ``s_axis_tready``
     - Sections 2.2, 6.1
   * - ``sys_loop_drop_handover_refused``, ``sys_large_drop_handover_refused``
     - Runts of one to eight beats to a VOQ at threshold 0 and to a present
       destination, between refused and delivered packets and giants. Every
       runt counts as ``DROP_RUNT``, ``DROP_REFUSED`` equals the packets of
       64 bytes or more sent to the refusing VOQ, and ``s_axis_tready`` is
       never low two cycles in a row inside a packet
     - Sections 2.2, 6.1, 6.3
   * - ``sys_quad_uniform``, ``sys_hex_uniform``
     - Uniform random traffic between four or six nodes
     - Sections 6, 7, 8
   * - ``sys_quad_backpressure``
     - Output backpressure and source gaps
     - Sections 2.3, 7.3
   * - ``sys_quad_jumbo_incast``
     - Eight flows of 9,216-byte packets into one egress, all complete
     - Section 7.3, R1
   * - ``sys_quad_reset_peer``, ``sys_hex_reset_peer``,
       ``sys_tri_reset_peer``
     - Reset of one node in mid-traffic, resync with every peer, traffic
       resumes
     - Sections 7.8, 10.4, R6, R7, R-d
   * - ``sys_quad_link_death``, ``sys_tri_link_death``
     - A link dies under traffic, resync, the link returns
     - Section 5.7, R-d, link-death corner case
   * - ``sys_quad_unreachable_peer``
     - A peer reachable on one plane loses it: every other relation ends
       its resync and carries traffic while that peer stays unreachable
     - Sections 5.7, 6.8, 7.8
   * - ``sys_quad_flush_grant``, ``sys_tri_flush_grant``
     - Flush of a VOQ inside a 9,216-byte packet while the destination's
       shaper holds its grants back, small packets queued while the flush
       is held, the outcome of every packet of the flow predicted by the
       model, another class of the same destination untouched, no loss
       counter, all space returned, ``GRANT_LATE`` reported
     - Sections 6.9, 7.5, 7.7, R-e, grant-after-flush corner case
   * - ``top_link_remove_readmit``, ``sys_tri_link_remove_readmit``
     - Hitless removal by ``LINK_ENABLE`` under traffic of every class, first
       of one link and then of two links of two nodes on different planes.
       Draining state and local mask at once, ``MASK_ACKED``, disabled with
       an empty replay list, re-admission, data on the re-admitted plane in
       both directions. No packet lost, no cell dropped by a fabric element
       after bring-up, link counters against the fabric. Four nodes of the
       small build, and three of the large build.
     - Sections 5.5, 5.6, 6.8, R10
   * - ``sys_quad_lane_loss_readmit``
     - Lane loss on link 3 of node 1 under traffic of every class. Down with
       cause 1, ``LINK_DOWN`` and ``CELL_LOST`` for that link only, loss
       allowed only on flows to and from node 1 until its resyncs end. The
       lane returns, the link trains, rejoins the mask and carries data in
       both directions, and two packets of every flow are then delivered.
     - Sections 5.5, 5.7, 7.8, link-death corner case
   * - ``sys_quad_reset_peer_access``
     - Reset of node 2 while every node carries traffic. An ``INT_ENABLE``
       write in the first cycle after reset, read back at once, and a
       ``STATUS`` read in the first cycle in which ``irq`` shows the end of
       initialization, then the space registers. Loss allowed only on flows
       to and from node 2 until its resyncs end, then two packets of every
       flow delivered.
     - Sections 9.1, 9.8, 10.1, 10.2, 10.4
   * - ``sys_quad_crc_errors``
     - Random CRC errors, a lost NAK on one link in each direction, LCW
       corruption, link counters
     - Sections 5.2, 5.3, R8, R-b
   * - ``sys_quad_ctrl_burst``
     - Packets of every class into node 0 while its peers send bursts of
       control cells (``CTRL_GAP`` 0, ``REFRESH_TIME`` and ``RESYNC_TIMER``
       at 64). Shed control cells counted, full delivery, no ``LOST`` and
       no ``NO_SLOT``
     - Sections 4.5, 5.3
   * - ``sys_quad_throughput``
     - Egress payload with one of four links down at every node (target
       line), no sequence declared lost
     - Throughput target, R5
   * - ``sys_quad_isolation``
     - Four sources oversubscribe node 0 by 4:1 while loading the other
       egresses, share of each source and load kept by the others (target
       lines)
     - Isolation target, sections 6.2, 7.3, 7.4
   * - ``sys_quad_random``, ``sys_tri_random``
     - Random sizes up to 9,216 bytes, destinations and classes on a fixed
       seed, changing output backpressure and source gaps, CRC errors on
       every link in both directions, no loss, link counters
     - Sections 2.3, 5.2, 5.3, 8
   * - ``sys_tri_uniform``
     - Uniform random traffic between three nodes of the large build
     - Sections 6, 7, 8
   * - ``sys_tri_jumbo_fanin``
     - Thirteen flows (three sources by five classes, less two) of
       9,216-byte packets into one egress of the large build, no deadlock,
       every packet delivered
     - Section 7.3, R1
   * - ``sys_loop_uniform_iv``, ``sys_loop_backpressure_iv``,
       ``sys_loop_crc_errors_iv``, ``sys_loop_reset_iv``,
       ``sys_loop_drops_iv``
     - Icarus, looped node, shortened with ``+packets``: uniform traffic,
       output backpressure, CRC errors, reset under traffic and drops
     - As the Verilator tests of the same scenario
   * - ``top_tx_all_links_start_small``, ``top_tx_all_links_start_large``
     - Looped node of each build. Every link is held at its next cell start
       and all are let go in one cycle, twelve times under traffic. Every
       link must reach its cell start within 200 cycles of the hold. No
       ``UNDERRUN`` count or interrupt, and the ``no_underrun`` assertion
       stays quiet.
     - Sections 5.2, 6.8, R13
   * - ``top_lost_control_cell``
     - Four nodes. The last request of a flow, and then the last grant of
       another, is discarded at the destination. The refresh sends the
       count again within its bound and every packet is delivered.
     - Sections 4.5, 7.6, R-b
   * - ``top_counts_sent``
     - Looped node. Packets queued for a peer that is not present, and their
       flush, move no ``REQUEST``, ``RETURN`` or ``GRANT`` count. On its own
       traffic ``REQUEST`` moves by the request entries seen on the links.
     - Sections 4.5, 9.7
   * - ``top_reserve_order``
     - Four nodes. Three sources stream 2- to 4-cell packets into a slowed
       egress and a fourth sends one 9,216-byte packet in the same class.
       The jumbo packet leaves within its bound and every packet is
       delivered.
     - Sections 7.3, 7.4, R-c
   * - ``top_ras_scrub``
     - Four nodes. With ``CTRL.SCRUB_EN`` set on idle node 0, one single-bit
       error in one copy of a written word of each mirrored pointer RAM in
       turn. The scrub finds it within one pass and ``ECC_CORR`` of its
       source counts it exactly once, and a further pass counts nothing.
       Before the first error, every ECC counter reads zero over a settled
       pass. Traffic of every class then passes.
     - Sections 9.3, 9.7, 11.1
   * - ``top_ras_interrupts_link``
     - Four nodes. Causes of the node and its links, with the enable set and
       with it low: ``INIT_DONE``, ``LINK_DOWN`` by lane loss (every link
       with the enable set, the last link with it low) and ``RESYNC`` by a
       peer leaving and rejoining the present set
     - Sections 5.7, 7.8, 9.8, 10.2
   * - ``top_ras_interrupts_cell``
     - Four nodes. Causes of RAM errors and cells, with the enable set and
       with it low: ``ECC_REPAIR``, ``ECC_UNCORR``, ``LOST`` by a cell
       dropped in the fabric and ``BEYOND`` by a forged cell
     - Sections 8.1 to 8.3, 9.8, 11.1
   * - ``top_ras_ded_both_ifree``, ``top_ras_ded_both_efree``
     - Four nodes. Both copies of a queued entry of the ingress (or egress)
       free FIFO of node 0 hit, then random traffic
     - Section 11.3, free-list corner case
   * - ``top_ras_reserve_skip``
     - Four nodes. As ``top_reserve_order`` until the first jumbo grant,
       then with the output of node 0 at full rate and its shaper off, and
       the jumbo cells held in the fabric, so the window span rule skips the
       jumbo flow at its turn. The jumbo packet leaves within its bound.
     - Sections 7.3, 7.4, R-c
   * - ``top_shaper_port_rate_1``, ``_8``, ``_9``
     - Four nodes. Egress rate of node 0 at ``SHAPER_RATE`` 0x2492 with
       ``SHAPER_BURST`` 1, 8 or 9, counted at its output port
     - Sections 7.4, 9.5
   * - ``top_ded_voq_threshold_data``, ``top_ded_credit_data``,
       ``top_ded_ebuf_output_data``
     - Four nodes. Two data bits flipped in a VOQ threshold word, a credit
       count word or an egress buffer half read by the output of node 0
     - Sections 8.5, 9.6, 11.1
   * - ``top_ras_efree_unreserved_zero``
     - Four nodes. Both copies of an egress free FIFO entry of node 0 hit
       while ``EBUF_UNRESERVED`` is 0 and reserved cells are still to come
     - Sections 7.2, 11.3
   * - ``top_ras_efree_owed``
     - Four nodes. Node 0's egress buffer is filled so that one reservation
       leaves one unreserved slot, then two free FIFO entries are lost in
       both copies, the second at zero unreserved space. Granted cells must
       find their slots (listed as a known issue, the fill no longer
       reaches that state)
     - Sections 7.2, 11.3
   * - ``top_ras_efree_two_takes``, ``top_ras_efree_third_take``
     - Four nodes. Node 0's egress buffer is filled so that one reservation
       leaves two unreserved slots, then two or three free FIFO entries are
       lost in both copies before any slot is freed. After two losses every
       granted cell finds its slot. The third loss leaves one cell owed, and
       no reservation may be made until it is repaid (the three-loss test is
       listed as a known issue)
     - Sections 7.2, 7.3, 11.3
   * - ``top_ded_credit_resync``
     - Four nodes. Two data bits flipped in the credit count word of a VOQ
       with packets queued and of an idle one: the relation resyncs, every
       packet is delivered once within the bound of section 7.8, and
       ``VOQ_OCC``, ``IBUF_FREE`` and ``EBUF_UNRESERVED`` return to idle
     - Sections 7.8, 11.1
   * - ``top_ded_reseq_ready_load``
     - Four nodes under full load on every link. Both copies of a
       resequencer ready queue word are hit: no cell lost, later packets
       of the flow delivered, no slot leaked
     - Sections 8.2, 11.3

3.1 Targets
-----------

The targets of the requirements are measured by the tests in this table.
Each test prints one line ``TARGET <name> measured=<x> target=<y> PASS`` or
``MISS`` per figure, and a missed target fails the test.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Figure
     - Conditions and target
     - Test
   * - ``throughput_egress_gbps``
     - Small build, four nodes, one of four links down, uniform 64 to
       1,518-byte packets at full load, worst egress payload at least 95%
       of 4.096 Gb/s (3.891 Gb/s)
     - ``sys_quad_throughput``
   * - ``isolation_share_deviation_pct``
     - Each of four sources gets 25% of the oversubscribed egress within 2
       percentage points. The egress is shaped to half the port rate
       (``SHAPER_RATE`` 0x1249) and every source offers half its port to it,
       so the oversubscription is 4:1. Its VOQ at each source has a drop
       threshold of 256 cells.
     - ``sys_quad_isolation``
   * - ``isolation_other_load_pct``
     - Traffic to the other three egresses (the other half of every
       source's port) is delivered at no less than 95% of the bytes accepted
       for it
     - ``sys_quad_isolation``
   * - ``reseq_latency_p999_cycles``
     - Cycles from a cell's hand-off to the resequencer (accepted
       ``s_data`` handshake) to its release on ``m_rel``, with 64 cycles of
       skew between links, at most 96 at the 99.9th percentile
     - ``sys_loop_latency``

3.2 Design review cases
-----------------------

Three system tests reproduce cases of the design review at the ports. They
use two hooks of the testbench.

* The environment can hold a transmitter at its next cell start. The PCS
  model then keeps ``pcs_tx_ready`` low while the node presents word 0 of a
  cell, so the links of a node that are held together start their cells in
  one cycle when the hold is released.
* The fabric-element model matches a control entry by the destination of
  its cell, its type, its class and its count, and reports each cell that
  holds it. When asked, it rewrites the opcode of that cell to a reserved
  value after its own link layer has accepted the cell. The destination
  node then discards the cell whole and counts ``CTRL_DROP``. A CRC error
  would not serve, because the link replay would deliver the cell again.

The bounds that these tests check are derived from the specification as
given in this table.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Test
     - Bound
     - Derivation
   * - ``top_lost_control_cell``
     - 4,224 cycles from the discarded cell to the resent count at the
       fabric element
     - The refresh examines every VOQ and flow once per ``REFRESH_TIME``
       (2,048 cycles) in a free order, so two examinations can be almost two
       periods apart. The entry then waits at most ``CTRL_GAP`` (64 cycles)
       and needs at most 64 more to reach the fabric element behind one
       data cell, one control cell and an LCW (53 cycles with the 4-cycle
       PCS latency).
   * - ``top_reserve_order``
     - 2,072 cells of other flows output by the egress between the jumbo
       request reaching the fabric element and the jumbo packet leaving
     - At most the 992 data slots are committed when the request arrives.
       Source round-robin places at most one reservation of each of the
       three other sources (at most 192 cells each) ahead of it, and a
       request that does not fit holds every other reservation. With one
       class and ``WEIGHT`` at 1, each of the 21 grants of the jumbo flow is
       followed by at most one 8-cell credit for each other source.

The egress of ``top_reserve_order`` takes its output with
``m_axis_tready`` low in 60% of the cycles, and the jumbo packet is sent
only once ``EBUF_UNRESERVED`` has fallen below 165 cells, so its request
can't fit when it arrives. The test fails if that state is not reached.

3.3 Double-bit RAM errors
-------------------------

Each of these tests runs four nodes of the small build and puts one
double-bit error into a RAM of node 0 through the ``flip_bit`` task of the
RAM model. The error is placed in a word that the design has just written,
or in a free FIFO entry that is queued and not yet read, so it is always
read back. The reference model is told the outcome that the Interface
Specification (section 11.1) gives for that RAM. After the error, every
node sends packets of every class to random destinations, and the test
ends with the usual checks of the model, the counters and the slot
accounting checker at idle. ``INT_STATUS`` and the ``ECC_UNCORR`` and
``ECC_REPAIR`` counters of every RAM source of node 0 are then read
against the expected outcome, and every other node must show no error
interrupt. The tests are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Test
     - Word hit
     - Expected outcome
   * - ``top_ded_free_pointer``
     - One copy of a queued entry of the ingress free FIFO and one of the
       egress free FIFO, 16 entries ahead of the read pointer
     - Both repaired from the other copy, ``ECC_REPAIR`` counted for the
       VOQ and reassembly sources and its interrupt set, no
       ``ECC_UNCORR``, every packet delivered
   * - ``top_ded_voq_link``
     - One copy of the tenth word written into the next-pointer RAM of the
       ingress link RAM while a 4,000-byte packet is queued
     - Repaired, ``ECC_REPAIR`` counted for the VOQ source and its interrupt
       set, every packet delivered
   * - ``top_ded_window``
     - A window entry of a middle cell stored out of order, for a
       9,216-byte packet into node 0 with 64 cycles of skew between links
     - The entry is released as a lost marker and the packet is discarded
       as ``INCOMPLETE``. ``LOST`` is not counted, ``ECC_UNCORR`` is counted
       for the resequencer and its interrupt set. The slot stays in the
       window, so the idle free counts of node 0 are one short.
   * - ``top_ded_payload``
     - The first payload half of the fifth cell of a 2,000-byte packet in
       the ingress buffer
     - The cell is sent with a zero payload and the packet is discarded at
       its egress as ``CRC_BAD``, ``ECC_UNCORR`` is counted for the ingress
       buffer and its interrupt set
   * - ``top_ded_peer_ctl``
     - The third credit entry written into the entry RAM of the peer
       controller under random traffic
     - The entry goes out empty and refresh repairs the relation.
       ``ECC_UNCORR`` is counted for the grant RAM source and its interrupt
       set, and every packet is delivered.
   * - ``top_ded_voq_state``
     - Two check bits of every word of the VOQ threshold RAM, the part of
       the VOQ state RAM that is not mirrored, at idle
     - Each word is used as read, which is the word written because only
       check bits differ. ``ECC_UNCORR`` is counted for the VOQ source and
       its interrupt set, and every packet is delivered.
   * - ``top_ded_credit_counts``
     - Two check bits of every word of the credit count RAM, the part of
       the credit RAM that is not mirrored, at idle
     - As for ``top_ded_voq_state``, with ``ECC_UNCORR`` counted for the
       credit source
   * - ``top_ded_replay_entry``
     - Two data bits of the third replay RAM entry written after start-up,
       for a 2,000-byte packet from node 0
     - With no link error the entry is read only to release it. Its ingress
       slot leaks, ``CELL_LOST`` is not counted, and the packet is
       delivered. ``ECC_UNCORR`` is counted for the replay source and its
       interrupt set.
   * - ``top_ded_ebuf``
     - Two data bits of one payload half of a middle cell of the first of
       three 2,000-byte packets of one flow into node 0, in the egress
       buffer after the receiver wrote the cell and before its release,
       with 64 cycles of skew between links
     - The reassembly read finds the error and the first packet is
       discarded as ``CRC_BAD``. ``ECC_UNCORR`` counts exactly once for the
       egress buffer source and its interrupt is set, and ``irq`` rises with
       that enable set and falls when the cause is cleared. No other node
       event counts at node 0, the two packets behind it in the flow are
       delivered, and every slot is free at idle.
   * - ``top_ded_ebuf_output``
     - Two check bits of one payload half of a middle cell of the first of
       three 2,000-byte packets of one flow into node 0, after the
       reassembly read of that half and before the output read, with
       ``m_axis_tready`` of node 0 held low until the error is placed
     - The output read finds the error. The beat is sent as read, which is
       the data written, so all three packets are delivered intact and
       counted in ``PKT_OUT``. ``ECC_UNCORR`` counts exactly once for the
       egress buffer source, its interrupt is set and ``irq`` rises, no
       drop, discard or loss counts at any node, and every slot is free at
       idle
   * - ``top_ded_reseq_ready``
     - Both copies of a word of the resequencer ready queue, just written
       and then read, while nodes 1 to 3 each send one 9,216-byte packet in
       classes 0 and 1 into node 0 with 64 cycles of skew between links
     - Only the packets of the hit flow already sent may lose cells. Each
       lost cell is declared lost (``LOST`` at least 1, and the packet
       counted as ``INCOMPLETE`` or ``HEADLESS``), and the idle
       ``EBUF_FREE`` of node 0 is short by at most the cells of the
       missing packets and at most 64, with ``EBUF_UNRESERVED`` equal to
       it. Packets of every other flow sent afterwards, and four later
       1,000-byte packets of the hit flow, are all delivered.
       ``ECC_UNCORR`` counts for the resequencer source only, and
       ``INT_STATUS`` holds ``ECC_UNCORR`` and, if a cell was declared
       lost, ``LOST``
   * - ``top_ded_reseq_run_end``
     - Both copies of a run end word of the resequencer, just written and
       then read, with the stimulus of ``top_ded_reseq_ready``
     - As for ``top_ded_reseq_ready``

``top_ras_ded_both_ifree`` and ``top_ras_ded_both_efree`` hit both copies
of a queued entry of the ingress or the egress free FIFO of node 0, 16
entries ahead of the read pointer. Every packet must be delivered,
``ECC_UNCORR`` must count for the VOQ or reassembly source with its
interrupt set and no ``ECC_REPAIR``, and the idle free count of that buffer
may be one short (Interface Specification, section 11.3). Node 0 is
checked against those counts and not by the slot checker's idle report.
The slot checker keeps each free FIFO's contents in order, so when the RTL
drops an entry it moves the slot that entry held to the leaked place, and it
stops the run if any other read returns a slot that is not the next one in
order. The other mirrored words are not hit in both copies at system level.
``top_ded_replay_entry`` checks node 0 in the same way, and it also
requires the checker's idle report to name exactly one ingress slot held on
a link and one missing from the free list.

``top_ded_ebuf`` finds its word at the ports of the four egress buffer
banks, because both halves of a cell are written shortly before its
receiver hands it to the resequencer. At the hand-off of a middle cell of
the first packet it hits one of the two banks written at that slot's word
in the 40 cycles before. A cell whose word also holds a recent write of the
neighbouring slot is passed over, since the banks of its own two halves
can't then be told apart, and the test fails if the cell is released
before the error is placed. It was run on Verilator with
``python3 scripts/run_tests.py --jobs 2 --coverage --filter
'^(top_ded_ebuf|top_demand_cap|sys_quad_uniform)$'`` and passed. Bank 0
word 18 (slot 36, flow sequence 5) was hit at cycle 6,953 and released 74
cycles later. Node 0 counted ``CRC_BAD`` 1 and ``ECC_UNCORR`` 1 for the
egress buffer and nothing else, and the test's coverage data holds one hit
of ``ecc_uncorr_ebuf``.

``top_ded_ebuf_output`` picks its cell in the same way, waits for the
reassembly read of the hit bank and word, and then flips two check bits of
that word, so the read data stays the data written. The word must not be
read again while ``m_axis_tready`` of node 0 is held low, and it must be
read once after it is released.

The two resequencer tests find the word at the ports of copy 0 of the RAM
model. Both copies of the word just written are hit, and the hit counts
only when the word is read before it is written again, or the test moves on
to the next write. A run end word is addressed by flow. The flow of a ready
queue word is taken from its data as the field that named a flow of the
stimulus in every write seen before the hit, and when that can't be told,
every flow of the stimulus is allowed to lose. The outcome checked is the
one of section 11.3 of the Interface Specification and of the row of
section 11.1 for both copies of a mirrored word. For a ready queue word and
a run end the resequencer rebuilds the lost word (section 8.2), so these
tests accept no lost cell at all.

The first runs, on commit 18d16af, used ``python3 scripts/run_tests.py
--jobs 2 --filter
'^(top_ded_ebuf_output|top_ded_reseq_ready|top_ded_reseq_run_end)$'``.
Their results and those of the resequencer's repair (commit ca5f2ca, the
same command) are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 26 58 16

   * - Test
     - Values seen
     - Result
   * - ``top_ded_ebuf_output``
     - Bank 0 word 30 (slot 60, flow sequence 20) hit at cycle 7,092 after
       its reassembly read, and read by the output 3,137 cycles later. All
       packets delivered intact, ``ECC_UNCORR`` 1 for the egress buffer
       and 0 for every other source
     - Pass
   * - ``top_ded_reseq_ready``, commit 18d16af
     - Ready queue word 8 (flow from node 1, class 0) hit and read at
       cycle 7,955 on the first attempt. The 9,216-byte packet of that
       flow in flight was lost with ``LOST``, ``INCOMPLETE`` and
       ``HEADLESS`` all 0, and none of the four later packets of the flow
       was delivered. At idle node 1 held 165 ingress slots, and node 0
       read ``EBUF_FREE`` 920 (at least 928 allowed)
     - Fail
   * - ``top_ded_reseq_run_end``, commit 18d16af
     - Run end of the flow from node 1, class 0 hit and read at cycle
       7,957. At cycle 7,970 the order checker stopped the run because
       sequence 12 was released while 9 was expected
     - Fail
   * - ``top_ded_reseq_ready`` and ``top_ded_reseq_run_end``, commit
       ca5f2ca
     - ``LOST``, ``INCOMPLETE`` and ``HEADLESS`` 0 and every packet
       delivered in order. At idle node 0 read ``IBUF_FREE``,
       ``EBUF_FREE`` and ``EBUF_UNRESERVED`` all at 992
     - Pass

The unit test ``reseq_ded`` hits both copies of about 116 ready queue
words and run ends under reordered traffic on 16 flows and requires every
cell in order with none lost.

3.4 Scrubbing, interrupts and skipped reservations
--------------------------------------------------

The specification lets the RAM wrappers scrub in their idle port slots and
gives no rate. ``top_ras_scrub`` takes one word per idle cycle and allows a
pass over a RAM of D words 2D + 64 cycles on an idle node, because the
refresh and aging scans keep some slots busy. The RAMs are the ingress and
egress free FIFOs, the next pointers of both link RAMs, the next-packet link
of the ingress link RAM, the VOQ head, tail and counts, the request cursor
and the reassembly head and tail. Each error goes into the word that the
design wrote last before the node went idle, so it lands on a valid
codeword.

``top_ras_interrupts_link`` and ``top_ras_interrupts_cell`` check each
cause with its ``INT_ENABLE`` bit set (``irq`` high, a write of 0 leaves the
bit, a write of 1 clears it and ``irq`` in the next cycle) and then with the
enable low (the bit sets and ``irq`` stays low). Either way the bit must
stay clear for 1,000 cycles after the clearing write. ``LOSS_TIMEOUT`` and
``RESYNC_TIMER`` are set to 256 cycles on every node after bring-up, so the
resyncs that lane loss starts end quickly. The fabric is lightly loaded, so
its latency stays well below that. The forged cell for ``BEYOND`` is a copy
of a data cell from node 1, 512 flow sequences ahead, which the
fabric-element model of plane 0 delivers to node 0 after the original. The
causes in this table can't be provoked from the ports, and both tests check
only that they never set.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cause
     - Reason
   * - ``NO_SLOT``
     - A data cell always finds a slot because grants are issued only out of
       free space, and the control pool can't run dry (section 4.5)
   * - ``UNDERRUN``
     - Transmitter reads have priority at the ingress buffer and meet their
       deadline
   * - ``WRITE_LATE``
     - Egress buffer writes always meet the ten-cycle deadline
   * - ``SATURATED``
     - A counter needs 2^32 events
   * - ``LINK_DOWN`` bits 4 and 5
     - The small build has four links

``top_ras_reserve_skip`` runs the case of ``top_reserve_order`` while the
data hook of the fabric-element models holds every cell of the jumbo flow
for 1,500 cycles. When the first grant entry of the jumbo flow is seen, the
stall is taken off the output of node 0 and its shaper is turned off
(``SHAPER_RATE`` 0). The jumbo flow then fills its span within the hold, so
the span is full at some of its turns, and the other sources find space to
reserve and are granted meanwhile. ``LOSS_TIMEOUT`` of node 0 is raised to
4,096 cycles to stay above that fabric latency. The testbench
estimates the span from the grant entries of node 0 and the jumbo cells
that have left the hold in sequence, and counts a skipped turn when another
source gets two grants while the span is full. The test fails if no turn is
skipped. Its bound is given in this table.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Test
     - Bound
     - Derivation
   * - ``top_ras_reserve_skip``
     - 24,920 cells of other flows output by the egress between the jumbo
       request reaching the fabric element and the jumbo packet leaving
     - The 2,072 cells of ``top_reserve_order``, plus the output while the
       jumbo flow is skipped. A skip needs granted jumbo cells not yet in
       sequence at the egress. Each of the 21 jumbo grants is sent within
       256 cycles (64 cells at 0.25 cells per cycle from one VOQ) and
       arrives within ``LOSS_TIMEOUT`` (4,096 cycles in this test), which
       exceeds the largest fabric latency. The output gives at most 0.25
       cells per cycle, two cells of a 64-byte packet in eight beats.

The tests of this section were run on Verilator with
``python3 scripts/run_tests.py --jobs 2 --filter '^top_ras_'``, and
``top_ras_reserve_skip`` again alone with ``--filter '^top_ras_reserve_skip$'``
after its stimulus and the reservation picker changed. Their results are
given in this table.

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Test
     - Values seen
     - Result
   * - ``top_ras_scrub``
     - Every ECC counter reads zero over a settled pass with no error
       placed. Each of the eight injected errors found within its pass (36
       to 900 cycles) and counted once
     - Pass
   * - ``top_ras_interrupts_link``
     - Every cause set, cleared and quiet as required
     - Pass
   * - ``top_ras_interrupts_cell``
     - Every cause set, cleared and quiet as required. ``LOST`` 2,
       ``INCOMPLETE`` 2, ``BEYOND`` 2 at node 0 and ``CRC_BAD`` 2 at node 1
     - Pass
   * - ``top_ras_ded_both_ifree``
     - Entry 96 dropped and its slot leaked. At idle ``IBUF_FREE`` 991,
       ``EBUF_FREE`` and ``EBUF_UNRESERVED`` 992
     - Pass
   * - ``top_ras_ded_both_efree``
     - Entry 45 dropped and its slot leaked. At idle ``IBUF_FREE`` 992,
       ``EBUF_FREE`` and ``EBUF_UNRESERVED`` 991
     - Pass
   * - ``top_ras_reserve_skip``
     - 35 skipped turns, 47 grants to other sources with the jumbo span
       full, 1,622 cells of other flows out before the jumbo packet (bound
       24,920)
     - Pass

3.5 Schedulers, shaper and credit flow
--------------------------------------

These tests drive the transmit scheduler, the egress credit scheduler,
aging and the control cell queues through the ports of four nodes of the
small build or three of the large build, and every packet is still checked
by the reference model. Shares and rates are counted in cells at the
egress output, from packets whose cell count is fixed, and compared with
figures computed from the register values. A tolerance is given in cells
for each count. A count then may miss its share of the total by its own
tolerance plus its share of every other tolerance. In the tolerances, P is
the cell count of one packet, s is the expected share of the class, r is
the cell rate, and L is 2 x ``CTRL_GAP`` + 3 x ``LOSS_TIMEOUT``, the
longest time from a demand to its cells at the output that the
specification bounds (a request and a grant each wait for batching, and a
request, a grant and the cells each cross the fabric within the loss
timeout). The tests are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Stimulus and check
     - Tolerance or bound
   * - ``sys_quad_tx_sched``
     - Node 1 keeps up to 12 packets of 500 bytes (P = 9) open in each of
       classes 0 to 3 toward node 0, with ``QUANTUM0`` at 8, 16, 24 and 32
       cells. The uplinks of node 1 are stalled in 60% of cycles, so its
       dequeue is the bottleneck, and the shaper of node 0 is off. First
       every class is in DWRR (``STRICT_LEVEL`` 4) and the shares must be
       8:16:24:32. Then ``STRICT_LEVEL`` is 3 and class 3 gets one packet
       every 600 cycles. Class 3 must be delivered as offered and classes
       0 to 2 must share the rest 8:16:24. Each window is 80,000 cycles
       after 20,000 cycles of warm-up, and the VOQs in DWRR are read eight
       times in it and must never be empty.
     - Per class, 2 x quantum + 3 x P + s x r x ``LOSS_TIMEOUT``, for a
       round cut at each end of the window, the packet in progress at each
       end and the cells in flight. Strict class 3 within 64 + 2 x P cells
       of what was offered.
   * - ``sys_quad_egress_sched``
     - Nodes 1 to 3 send 444-byte packets (P = 8, one credit) to node 0.
       With ``SHAPER_RATE`` 0x0800 (1/32 cell per cycle) and
       ``SHAPER_BURST`` 512, the bucket fills while node 0 is idle and
       class 0 of each source then keeps 24 packets open. The cells out in
       the first 16,000 cycles less the rate give the burst, and the next
       64,000 cycles give the rate. Then ``WEIGHT0`` is 1, 2, 3 and 4
       credits, ``SHAPER_RATE`` 0x2000 and ``SHAPER_BURST`` 64, every
       class of every source keeps 8 packets open, and the shares over
       120,000 cycles must be 1:2:3:4.
     - Burst between 512 - 8 - r x L and 512 + 1 cells. Rate within
       16 + r x L cells of 2,000. Weights, per class, 3 x 8 x weight
       + 8 per source + s x r x L.
   * - ``sys_quad_shaper_small_burst``
     - As the rate window of ``sys_quad_egress_sched``, with
       ``SHAPER_BURST`` 4, below one credit. Class 0 of nodes 1 to 3 keeps
       24 packets open toward node 0 with ``SHAPER_RATE`` 0x0800, and the
       cells out in 64,000 cycles after 16,000 cycles of warm-up give the
       rate. At least one grant entry must be sent in the window. The
       default shaper is then restored and every packet must be delivered.
     - Rate within 16 + r x L cells of 2,000
   * - ``sys_quad_grant_aging``
     - Node 0 shuts its shaper (``SHAPER_RATE`` 1, ``SHAPER_BURST`` 8)
       while node 1 queues an 18-cell packet, so the demand is reserved
       and not granted. Node 0 drops node 1 from its present peers and
       takes it back, which starts a resync (``LOSS_TIMEOUT`` 8,192 at
       node 0 to widen the drain). Once the state entry of class 0 has
       crossed the fabric, node 1 flushes the VOQ while frozen. Node 0
       opens the new epoch with the reported demand and grants it, so node
       1 holds 18 cells of balance and no cell. ``EBUF_UNRESERVED`` of
       node 0 must stay 18 short at half the age time, come back to 992,
       and node 1 must count a ``RETURN``.
     - Space back between ``AGE_TIME`` and ``AGE_TIME`` + 3 scan passes
       (768 cycles) + ``CTRL_GAP`` + 2 x ``LOSS_TIMEOUT`` after the grant
       crosses the fabric
   * - ``sys_quad_output_bursts``, ``sys_tri_output_bursts``
     - Every node sends packets of 64 to 1,518 bytes and every class to
       node 0, up to 16 open per source, for 120,000 cycles while the
       output of node 0 stops for 200 to 800 cycles at a time with 100 to
       400 cycles of service between. Four nodes of the small build and
       three of the large build.
     - No ``NO_SLOT`` or ``WRITE_LATE``, no loss, every packet in order
   * - ``sys_tri_ctrl_shed``
     - Three nodes of the large build, where each link receiver queues one
       control cell. Thirteen flows of 9,216-byte packets into node 0, two
       each, and then 80 packets of 64 to 1,518 bytes per node to random
       destinations and classes. Each phase prints the share of received
       control cells that were shed (``CTRL_DROP`` against ``CTRL_RX``,
       summed over the nodes) as a ``MEASURE ctrl_shed_pct`` line, and its
       longest gap between two cells of one packet of a flow at the fabric
       as a ``TARGET ctrl_stall_cycles`` line.
     - Gap at most 2 x ``REFRESH_TIME`` + ``CTRL_GAP`` + ``LOSS_TIMEOUT``
       + 56 cycles for each other credit in one round of the grant
       scheduler (one per source in every class with traffic, 15 and 24
       in the two phases). A started packet holds its whole reservation,
       so its next credit waits only for that round at the port rate, for
       the grant to cross the fabric, and for a lost grant to be
       refreshed.
   * - ``top_demand_cap``
     - Node 1 queues packets of 2 to 165 cells for node 0 in class 0,
       sized around the headroom left under the demand cap, while node 0
       keeps its shaper shut (``SHAPER_RATE`` 1, ``SHAPER_BURST`` 8) and
       opens it for 20 to 2,000 cycles at a time. The fabric-element models
       read every request and grant entry of the flow. After 40 steps the
       shaper opens and every packet must be delivered.
     - None. Every request ends on a queued packet and lies at most 192
       cells beyond the newest grant seen. Once the flow has been quiet
       for 1,000 cycles, the newest request is exactly the end of the last
       packet within 192 cells of the newest grant (Interface
       Specification, section 6.5).

``top_demand_cap`` was run on Verilator with the command given in section
3.3 and passed. It queued 49 packets (2,895 cells) and checked 100 request
entries. Of its 40 quiet checks, 9 found a packet waiting beyond the cap and
31 found every packet covered. It is the killing test of mutant M32, which
sets the credit table's ``next_ok`` term where the cover step clears it.
``python3 scripts/run_mutants.py --only '^M32$' --jobs 1`` killed the mutant
in 603 s. From cycle 34,457 node 1 sent requests that end on no queued
packet (895, 930 and 965 cells, and on in steps of 35), up to 1,105 cells
with 932 cells queued and 888 granted. The demand cap and packet boundaries
of requests are therefore seen at the ports, through the request entries
that cross the fabric.

``sys_quad_shaper_small_burst`` was run on Verilator with ``python3
scripts/run_tests.py --jobs 2 --filter
'^(top_ded_ebuf_output|top_ded_reseq_ready|top_ded_reseq_run_end|sys_quad_shaper_small_burst)$'``
and fails. Node 0 sent no grant entry and output no cell in the window,
against 2,000 cells within 116, so a bucket below one credit is never
granted. Once the default shaper was restored, every packet was delivered
and the end checks passed. The test is listed in ``dv/known_issues.list``.

3.6 Single-bit RAM errors
-------------------------

``top_sec_every_ram`` runs four nodes of the small build. Once every link
is up and the nodes are idle, it flips one bit of every word in one RAM of
each ECC source of node 0 (the ingress free FIFO, the credit count RAM,
bank 0 of the ingress buffer, the replay RAM, bank 0 of the egress buffer,
the flow state RAM, the reassembly state RAM and the grant RAM) and two
bits of every word in copy 0 of the credit cursor RAM. ``CTRL.SCRUB_EN``
is then set on node 0, because the cell buffers and the replay RAM are
written before they are read and only a scrub read finds their flipped
words. Random traffic between every pair follows. Every packet must be delivered, ``ECC_CORR``
must count for every source, ``ECC_REPAIR`` only for the credit table, and
``ECC_UNCORR`` for none. ``INT_STATUS`` of node 0 must hold only the
``ECC_REPAIR`` cause.

Initialization writes every word of every RAM, so a scrub read finds only
the flipped words. The test passes in ``make test``.

3.7 Corrupt data, a lost free entry and the shaper at the port rate
-------------------------------------------------------------------

These tests run four nodes of the small build and reach the RAM models of
node 0 through the ``flip_bit`` task, as in section 3.3. The double-bit
tests flip data bits, so the word read differs from the word written and
the outcome of the row of section 11.1 of the Interface Specification is
seen at the ports. The output sink counts the payload bits of each packet
that differ from the bytes sent, and a test can name one packet per node
that may come out with a given number of them. The tests are given in this
table.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Test
     - Stimulus
     - Expected outcome
   * - ``top_ded_voq_threshold_data``
     - Bits 0 and 1 of the drop threshold of the VOQ of node 0 for node 1,
       class 1, are found in the RAM word by writing thresholds through
       ``VOQ_DATA``. The threshold is set to 3 and both bits are flipped at
       idle, so the word holds 0.
     - The word is used as read. A read command returns 0 in ``VOQ_DATA``,
       and four packets to the VOQ are all refused (``DROP_REFUSED`` 4, none
       delivered, section 6.2) while its other classes are delivered. A
       threshold write of 1,024 then re-encodes the word, later packets of
       the VOQ and of every pair are delivered, and ``ECC_UNCORR`` of the
       VOQ source does not count again. ``ECC_UNCORR`` counts for the VOQ
       source only and its interrupt is set.
   * - ``top_ded_credit_data``
     - The credit count word of the VOQ of node 0 for node 1, class 1, is
       found as the word that one 1,000-byte packet on that VOQ alone
       changes. At idle the two lowest data bits that the packet changed
       are flipped. Six packets of the VOQ and one packet of every other
       class of every node follow, and then every node sends packets of
       every class again. No node is reset.
     - The six packets are delivered within 8 x ``LOSS_TIMEOUT`` +
       ``RESYNC_TIMER`` cycles (section 7.8) plus one port time of every
       byte sent with them. At idle ``VOQ_OCC`` of the VOQ is 0 and
       ``IBUF_FREE`` of node 0 equals the data slots. Node 1 counts one
       ``RESYNC`` and no other node any. ``ECC_UNCORR`` counts for the
       credit source only and its interrupt is set, no packet of any flow
       is lost, delivered twice or out of order, and every node is idle
       with all slots and reservations free.
   * - ``top_ded_ebuf_output_data``
     - As ``top_ded_ebuf_output``, with data bits 9 and 100 of the half
       flipped after the reassembly read
     - The beat is sent as read, so the first packet comes out once with
       exactly two payload bits in error and counts in ``PKT_OUT``. The two
       packets behind it are intact, ``ECC_UNCORR`` counts exactly once for
       the egress buffer source, its interrupt is set and ``irq`` rises, no
       drop, discard or loss counts at any node, and every slot is free at
       idle.
   * - ``top_ras_efree_unreserved_zero``
     - The output of node 0 is held. Nodes 1 to 3 send 444-byte packets (8
       cells) in classes 0 and 1 to node 0, 24 per flow and 4 in the last
       flow, so five requests of 192 cells and one of 32 fill the 992 data
       slots. Once ``EBUF_UNRESERVED`` reads 0 with cells still to come,
       both copies of the egress free FIFO entry 16 ahead of the read
       pointer are hit. The output is released 20,000 cycles after the entry
       is read.
     - No granted cell is dropped as ``NO_SLOT``, and the slot checker
       never sees more cells reserved and not yet accounted than free slots
       (grants outstanding toward an egress never exceed its free
       resequencing space). The entry is read while cells are still to
       come. Every packet is delivered, and at idle ``EBUF_FREE`` and
       ``EBUF_UNRESERVED`` of node 0 read 991 or 992.
   * - ``top_ras_efree_two_takes``, ``top_ras_efree_third_take``
     - The output of node 0 is held, its shaper is off and its
       ``LOSS_TIMEOUT`` is 4,096 cycles. Nodes 1 to 3 send 20 packets of
       2,348 bytes (42 cells) in class 0 to node 0, which leaves 152 slots
       free. Node 1 then sends one packet of 8,396 bytes (150 cells) in
       class 1, whose data cells the fabric holds for 1,500 cycles, so it is
       granted in bursts of 64, 64 and 22 cells with quiet gaps between
       them. Both copies of the egress free FIFO entry 8 ahead of the read
       pointer are hit before the packet is sent and in the first gap, and
       in ``top_ras_efree_third_take`` also in the second gap. That test then
       sends a 64-byte probe packet from node 2 in class 2 once every
       granted cell is in. The output is released last.
     - The reservation leaves ``EBUF_UNRESERVED`` at 2, and it reads 1 after
       the first loss and 0 after the second and third. ``ECC_UNCORR`` of
       the reassembly source counts each loss, and each time its cause is
       set and ``irq`` rises. With every granted cell in, ``EBUF_FREE`` and
       ``EBUF_UNRESERVED`` read 0. After two losses no cell is dropped as
       ``NO_SLOT`` and the slot checker sees no fault. After three, one cell
       is owed, and until a sequence of node 0 is declared lost
       ``EBUF_UNRESERVED`` stays 0 and ``EBUF_FREE`` does not fall, so the
       probe is not reserved. Every packet is delivered except, after three
       losses, the one discarded for the owed cell. At idle ``EBUF_FREE`` is
       short by at most the lost slots and equals ``EBUF_UNRESERVED``.
   * - ``top_shaper_port_rate_1``, ``_8``, ``_9``
     - ``SHAPER_RATE`` 0x2492 and ``SHAPER_BURST`` 1, 8 or 9 cells at node
       0, and ``LOSS_TIMEOUT`` 256 cycles there. Nodes 1 to 3 keep 24
       packets of 449 bytes (P = 9) open in class 0 toward node 0. The
       cells out at the port of node 0 in 150,000 cycles after 8,000 cycles
       of warm-up give the rate. A 9-cell packet leaves the port in 57
       beats, so the output can take more than 1/7 cell per cycle and the
       shaper alone sets the rate.
     - Rate r = 9,362 / 65,536 cells per cycle (section 7.4), so 21,427.9
       cells, within the burst + 16 + 3 x P + r x L cells, with L as in
       section 3.5 (896 cycles here). The burst bounds the tokens held at
       the start of the window, 16 is one credit of grant granularity at
       each end, 3 x P is one packet per source counted whole, and r x L
       is how far the window at the port can lag the one at the shaper.

The lowered ``LOSS_TIMEOUT`` keeps r x L near 0.6% of the count. The
fabric carries at most 1/7 cell per cycle toward node 0 in this test, so
its latency stays far below 256 cycles, as in ``top_ras_interrupts_cell``.

The tests were run on Verilator on commit 9f0a4ce with ``make test
TEST_FILTER='^(top_shaper_port_rate_8|top_ded_ebuf_output_data|top_ded_voq_threshold_data|top_ras_efree_unreserved_zero|top_ded_credit_data|top_shaper_port_rate_1|top_shaper_port_rate_9)$'
JOBS=2 COVERAGE=0``, on a shared machine with a load average near 20.
``top_ded_credit_data`` was run again on commit cdd6c79, which gives a
credit count word the outcome of section 11.1, with ``make test
TEST_FILTER='^(top_ded_credit_data|top_ded_credit_counts|sys_quad_reset_peer|top_ras_.*)$'
JOBS=1 COVERAGE=0``, and its row gives that run. The results are given in this table, with the wall time of each
run. The failing tests are listed in ``dv/known_issues.list``.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Values seen
     - Result
     - Wall time
   * - ``top_ded_voq_threshold_data``
     - Threshold bits 0 and 1 at bits 0 and 1 of the 16-bit word, hit at
       cycle 6,346. ``VOQ_DATA`` read 0, 4 of 4 packets refused, every
       other packet delivered
     - Pass
     - 131 s
   * - ``top_ded_credit_data``
     - Data bits 1 and 4 of credit count word 33 (VOQ 33) hit at cycle
       9,081. The last of the six packets of the hit VOQ was delivered
       4,836 cycles after it was offered, against a bound of 13,081
       (``LOSS_TIMEOUT`` 1,024, ``RESYNC_TIMER`` 2,048, 2,841 cycles of
       port time). Node 1 counted one ``RESYNC`` and no other node any,
       ``ECC_UNCORR`` counted once for the credit source, and no flow lost
       a packet
     - Pass
     - 141 s
   * - ``top_ded_ebuf_output_data``
     - Bank 2 word 16 (slot 33, flow sequence 4) hit at cycle 7,055 after
       its reassembly read. The packet came out at cycle 10,307 with
       exactly the two bits in error
     - Pass
     - 78 s
   * - ``top_ras_efree_unreserved_zero``
     - ``EBUF_UNRESERVED`` 0 and ``EBUF_FREE`` 589 at cycle 9,123, entry 424
       hit at cycle 9,124. About 120 cycles later the slot checker stopped
       the run with 576 cells reserved (none accounted and queued) against
       570 free slots, 4 in receivers and 1 in windows
     - Fail
     - 32 s
   * - ``top_ras_efree_two_takes``
     - Run on commit f7f545a with ``make test
       TEST_FILTER='^top_ras_efree_' JOBS=2 COVERAGE=0``. Reserved by
       cycle 11,930 with ``EBUF_UNRESERVED`` 2. Entries 852 and 917 were
       read by cycles 13,674 and 15,436, after which ``EBUF_UNRESERVED``
       read 1 and 0. No ``NO_SLOT``, the 150-cell packet was delivered, and
       990 slots were free at idle
     - Pass
     - 35 s
   * - ``top_ras_efree_third_take``
     - Same run. As above, then entry 982 was hit at cycle 16,091 with 22
       cells held in the fabric and read by cycle 17,202. From cycle 17,170
       to cycle 20,872 the slot checker saw one cell more reserved than the
       free slots could hold (3,691 faults, from 19 cells against 12 free
       slots, 4 in receivers and 2 handed off, to 1 against 0). One cell
       was dropped as ``NO_SLOT``, sequence 149 was declared lost at cycle
       20,873 and the 150-cell packet was discarded as ``INCOMPLETE``. Over
       83 reads before that, ``EBUF_UNRESERVED`` and ``EBUF_FREE`` read 0.
       Every other packet was delivered and 989 slots were free at idle.
       The test sets ``+verilator+error+limit+100000``, so it runs on past
       the checker's faults
     - Fail
     - 50 s
   * - ``top_shaper_port_rate_1``
     - 21,411 cells against 21,427.9 within 172.0 (-0.08%)
     - Pass
     - 709 s
   * - ``top_shaper_port_rate_8``
     - 19,359 cells against 21,427.9 within 179.0 (-9.7%)
     - Fail
     - 700 s
   * - ``top_shaper_port_rate_9``
     - 21,285 cells against 21,427.9 within 180.0 (-0.67%)
     - Pass
     - 564 s

With buckets of 1 and 9 cells the counts are 17 and 143 cells low, inside
the tolerance, so at this window the test can't tell a deficit of that size
from the latency terms. A window long enough to resolve 0.67% would take
over 300,000 cycles, beyond the runner's 900 s limit on this machine.

The checker stops ``top_ras_efree_unreserved_zero`` at its first fault. The
same binary was also run alone with ``+verilator+error+limit+100000``, so
that the run goes on past the faults. The excess of one cell lasted from
the read of the entry at cycle 9,248 to at least cycle 15,704, when one
cell was reserved against no free slot and none in receivers or windows.
That run was ended by a 1,200 s limit before the output was released, so
whether the last reserved cell is granted and dropped as ``NO_SLOT`` was
not seen.

The output sink's bit count and the hand-off that lets one named packet
through were checked on commit e169446 with ``make test
TEST_FILTER='^(top_ded_ebuf_output|top_ras_ded_both_efree|sys_loop_one_packet_iv|top_ded_voq_state)$'
JOBS=2 COVERAGE=0``, and all four tests passed, the Icarus one included.

After the constants and helpers of these tests were renamed,
``top_ded_ebuf_output_data`` and ``top_ded_voq_threshold_data`` were run
again on commit 056d33a with the same command and passed. The other five
were not run again after the renaming.

The specification gives no single outcome in two of these cases.

- A double-bit error in a credit count word is "used as read" (section
  11.1), and neither that row nor section 11.3 says which traffic may be
  lost or whether other flows are kept. The counts, the next flow sequence
  and the flush flag share the word, so the effect depends on the bits hit.
  In ``top_ded_credit_data`` a packet of the hit VOQ stayed queued at its
  source until the reset, with no counter at any node.
- Section 7.2 takes an egress free FIFO entry lost in both copies from
  later increases of unreserved free space while the counter is at zero.
  Until an output or a discard gives one back, the cells reserved exceed
  the free slots by one, which breaks the rule that grants outstanding
  toward an egress never exceed its free resequencing space (section 7.2
  holds the counter at most equal to the free slots less the cells
  reserved), and section 11.3 says that no cell is lost. The specification
  does not say whether the last reserved cell is granted before a slot is
  given back.

3.8 Control cell rules, resync and port rules
---------------------------------------------

These system tests were written from the specification without the RTL.
A monitor on every plane decodes each control cell that a node hands to
the fabric element and fails a cell that holds state or done entries
unless it has their opcode and exactly one entry per class. Several tests
use a scripted peer, a node that exists only in the testbench and follows
sections 4 and 7.8 (freeze, state, done, resync request and grant
refresh), whose cells can be chosen entry by entry. The tests are given in
this table.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Test
     - Checks
     - Covers
   * - ``top_resync_cells_enable_small``, ``_large``
     - Looped node with its links up before the first rise of
       ``CTRL.ENABLE``, then three falls and rises with packets on their
       way. Every state and done set leaves whole in one cell of its own
       opcode
     - Sections 4.4, 4.5
   * - ``top_resync_cells_lane_loss_small``, ``_large``
     - Four small or three large nodes. Four rounds of traffic, each ended
       by a lane loss of 200 to 600 cycles and the resyncs that follow,
       with the same set rule
     - Sections 4.4, 5.7, 7.8
   * - ``top_resync_cells_cross_freeze_small``, ``_large``
     - As the lane loss tests with ``RESYNC_TIMER`` 128, so every node is
       frozen by its peers while it still owes them its own freezes
     - Sections 4.4, 7.8
   * - ``top_counted_entries_absent``
     - Looped node. Five packets for a node that is not present and their
       flush move no ``REQUEST``, ``RETURN`` or ``GRANT`` count, later
       traffic moves each by the entries seen on the links, and the
       packets for the absent node count in ``PKT_IN``
     - Sections 4.5, 6.3, 9.7
   * - ``top_counted_entries_toggle``
     - Looped node. Three falls and rises of ``CTRL.ENABLE`` with cells on
       their way. ``REQUEST``, ``RETURN`` and ``GRANT`` equal the entries
       that left in cells
     - Sections 4.5, 9.7
   * - ``top_ctrl_counts_one_plane``, ``_large``
     - Four small or three large nodes. Node 1 keeps one plane, and node 0
       loses its lane on that plane for 3,000 cycles with packets queued
       both ways. Node 0's ``CTRL_TX``, ``REQUEST``, ``RETURN`` and
       ``GRANT`` equal the control cells and entries that the planes
       accepted from it
     - Sections 4.5, 6.8, 9.7
   * - ``top_ctrl_counts_plane_zero``, ``_large``
     - As ``top_ctrl_counts_one_plane`` on plane 0, so the slots that the
       spray unit discards share release port 0 with the cells freed by
       the failed link, and the port must hold each slot until it is taken
     - Sections 4.5, 6.8, 9.7
   * - ``top_peer_partial_done_small``, ``_large``
     - The scripted peer ends the resync of node to peer with a done cell
       whose entries of some classes are empty. Those classes stay frozen,
       the state cell is repeated every ``RESYNC_TIMER`` + 1 cycles, and
       after the whole done cell every queued packet reaches the peer
     - Section 7.8 steps 2 and 5
   * - ``top_peer_no_state_entry``
     - The peer sends one packet of 5 cells and the first 3 of 8 in one
       class, loses the last cell of the first and those 3, and answers
       the freeze with an empty state entry for that class. ``INCOMPLETE``
       1, ``CRC_BAD`` 0, ``LOST`` 4 and ``HEADLESS`` 0
     - Sections 7.8 steps 3 and 4, 8.4
   * - ``top_peer_resync_repeat_small``, ``_large``
     - The peer asks for a resync of peer to node twelve times, 200 to 500
       cycles after each done (``CTRL_GAP`` 8, ``LOSS_TIMEOUT`` 512,
       ``RESYNC_TIMER`` 128, 4 to 8 cycles of fabric delay). No grant
       leaves from a freeze to its done entries, no done cell of an
       earlier resync and none before the drain, and every packet of the
       peer is delivered
     - Section 7.8 steps 1, 3 and 4
   * - ``top_peer_reset_open_packet``
     - Forty rounds in which the peer, a source toward node 0, leaves a
       packet open with the rest granted and never sent, then behaves as a
       node leaving reset. ``INCOMPLETE`` rises by exactly one and
       ``LOST`` by the cells never sent in every round
     - Sections 7.8 step 4, 8.4
   * - ``top_peer_resync_storm_<seed>``
     - Large looped node with the scripted peer (``CTRL_GAP`` 255,
       ``RESYNC_TIMER`` 64, ``LOSS_TIMEOUT`` 512). The node's input runs
       at the port rate, three packets in four for the peer, and the peer
       keeps packets waiting in every class. Thirty rounds, 0 to 1,000
       cycles apart, in which the peer freezes the node, asks it for a
       resync, or both, and drains for ``LOSS_TIMEOUT`` plus 0 to 200
       cycles. Each round must end within 8 x ``LOSS_TIMEOUT`` + 5 x
       (``RESYNC_TIMER`` + 1) cycles with ``PEER_RESYNC`` 0, data cells
       must flow both ways within 4 x ``LOSS_TIMEOUT`` + ``RESYNC_TIMER``
       + 1 cycles after it, and ``CTRL_TX`` and ``CTRL_RX`` must rise in
       every round. The peer takes the node's cells in any order within
       the 64-entry window. At the end every packet of the peer is out,
       ``PKT_IN`` equals the packets out to the node itself plus those at
       the peer, and the ingress is idle
     - Sections 4.4, 4.5, 7.8
   * - ``top_pair_resync_storm_<seed>``
     - Nodes 0 and 1 of the three-node large build (the third held in
       reset) at the port rate both ways for 80,000 cycles, with lanes of
       both lost for 50 to 600 cycles every 500 to 2,000 cycles and node 1
       reset every 8,000 to 20,000 cycles (``CTRL_GAP`` 255,
       ``RESYNC_TIMER`` 64, ``LOSS_TIMEOUT`` 1,024). Once lanes stay up,
       ``PEER_RESYNC`` must read 0 within 8 x ``LOSS_TIMEOUT`` + 5 x
       (``RESYNC_TIMER`` + 1) cycles and the ingress must empty. Then 40
       packets each way must all be delivered, with ``CTRL_TX`` and
       ``CTRL_RX`` rising on both nodes
     - Sections 4.5, 5.7, 7.8, 10.4
   * - ``top_ports_admission_threshold``
     - Looped node. Drop threshold 11 on a VOQ of an absent node and twenty
       64-byte packets back to back: ``VOQ_OCC`` 12, ``DROP_REFUSED`` 14,
       ``PKT_IN`` 6
     - Section 6.2
   * - ``top_ports_tready_drops``, ``_large``
     - Looped node. Giants of 9,217 and 9,300 bytes, runts of 56 and 63
       bytes, good packets of 328 and 200 bytes, a one-beat runt and a
       300-byte packet, back to back. ``s_axis_tready`` is low only for
       single cycles inside a packet and every packet and counter is right
     - Sections 2.2, 6.1, 6.3
   * - ``top_ports_tready_mix``, ``_seed2``, ``_large``, ``_large_seed2``
     - Looped node, 400 packets back to back with ``s_axis_tvalid`` held
       high. A seeded mix of runts of every length from 1 to 63 bytes,
       giants of 9,217 to 9,600 bytes, good packets of 64 to 1,518 bytes,
       packets for an absent node's VOQ at threshold 0 and for another at
       a threshold of 2 to 40 cells, and in the small build packets for a
       node or class outside the build. ``s_axis_tready`` is never low
       two cycles in a row, ``PKT_IN``, ``PKT_OUT`` and every drop counter
       equal the counts that sections 6.2 and 6.3 give the stimulus, the
       egress discard and cell drop counters stay at zero, ``VOQ_OCC`` of
       both absent VOQs matches, and every good packet is delivered in
       order
     - Sections 2.2, 6.1, 6.2, 6.3, 9.7
   * - ``top_ports_ctrl_malformed``
     - Four nodes under traffic. Twenty-four mask cells from a present
       source, twelve for another node and twelve with 17 to 63 entries.
       ``CTRL_DROP`` rises by 24 and none is acknowledged
     - Section 4.5
   * - ``top_ports_short_reset_looped``, ``_large``,
       ``top_ports_short_reset_remote``
     - Resets of 1, 1, 2, 3, 4 and 5 cycles of a looped node, or of one of
       four nodes under traffic, with a beat offered from the first edge
       after reset. No transfer at that edge, idle words in training state
       reset until ``LINK_ENABLE``, no checker fires and every packet
       matches the model
     - Sections 10.1, 10.2
   * - ``top_ports_unreachable_peer``
     - Four nodes, one held in reset. Peer A is reachable on one plane
       alone and node 0 loses that plane's lane. The resyncs of node 0 with
       itself and with peer B end within 14,336 cycles, their traffic is
       delivered while A stays unreachable, and node 0 counts no
       ``DROP_NOBUF``
     - Sections 6.8, 7.8
   * - ``top_ports_accounting_resets``, ``_lanes``
     - Two large nodes at full rate both ways with packets of 64 to 9,216
       bytes, one reset for 2 to 5 cycles three times, with or without
       lane losses every 500 to 2,000 cycles. No accounting event is lost
       and at idle ``EBUF_UNRESERVED`` and ``EBUF_FREE`` are 2,016
     - Sections 7.2, 7.8
   * - ``top_ports_span_after_done``, ``_seed2``
     - Two small nodes at full rate with thirty lane losses, link
       removals, flushes, ``CTRL.ENABLE`` toggles and register writes. No
       grant passes the 64-entry window and the space balances at idle
     - Sections 7.4, 7.8

The 14,336-cycle bound of ``top_ports_unreachable_peer`` is four messages
of ``LOSS_TIMEOUT`` each, the longest drain of section 7.8 and one
``RESYNC_TIMER`` repeat each for the resync request, the freeze and the
state cell, because the failing link can take a copy of each. The
accounting and span tests did not fail on the RTL before the repairs, so
the egress scheduler's unit tests ``egr_sched_event_rate`` and
``egr_sched_done_owed`` are the tests that show those two repairs.

3.9 One-edge resets, control cell counts and lane losses
---------------------------------------------------------

These system tests were written from the specification without the RTL. A
monitor on every link of every node counts the new control cells that the
node starts and, once the PCS has taken a whole cell, its request, return
and grant entries. A cell is new when it carries the next link sequence, or
sequence 0 after an idle word outside the ready state, so replays are not
counted. A monitor on every plane counts the control cells that the
fabric element accepts from each node and the new ones it starts toward
each node. The counters are read after 256 cycles without a control cell
on the node's links and are used only when none moves in the 256 cycles
after the reads either, so nothing counted is still on its way. The tests
are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Test
     - Checks
     - Covers
   * - ``top_reset_one_edge_looped_small``, ``_large``
     - Looped node carrying traffic, reset twice for exactly one edge. The
       first access starts in the first cycle after the reset and reads
       ``STATUS.INIT_DONE`` 0, and the next reads the ``INIT_DONE`` cause
       0. ``INIT_DONE`` reads 1 within 2,048 (4,096) cycles with the cause
       set and ``IBUF_FREE``, ``EBUF_FREE`` and ``EBUF_UNRESERVED`` at the
       data slots, and until then every link word is zero or an idle word
       in training state reset. After the restart ``CTRL_TX``, ``CTRL_RX``,
       ``REQUEST``, ``RETURN``, ``GRANT`` and each link's ``CELL_TX`` and
       ``CELL_RX`` equal the monitors' counts since the planes dropped the
       node's links, and ``NO_SLOT`` is 0
     - Sections 5.5, 9.7, 10.1 to 10.3
   * - ``top_reset_one_edge_remote_small``, ``_large``
     - The same for node 2 of four small nodes (three large) under traffic
       between every pair
     - Sections 9.7, 10.1 to 10.4
   * - ``top_counts_one_plane_peer_small``, ``_large``
     - Node 1 has the lane of plane 1 only and the other nodes stay in
       reset. Node 0 loses that lane for 3,000 cycles with nothing granted
       toward node 1, and packets both ways are queued during the loss.
       The lane is dropped after 256 cycles with no cell on node 0's links,
       so no cell is cut or waiting on the failing link. ``CTRL_TX`` of
       each node equals its new control cells on the links, and
       ``REQUEST``, ``RETURN`` and ``GRANT`` the entries in them
     - Sections 4.5, 6.8, 9.7
   * - ``top_release_last_plane_small``, ``_large``
     - Two nodes under traffic both ways, node 1 with the lane of plane 0
       only. Node 0 loses the lane of link 0 six times, for 300 to 1,500
       cycles, while cells for node 1 are picked. No checker fires and
       every packet outside the loss windows is delivered
     - Sections 5.7, 6.8
   * - ``top_release_lane_losses_small``, ``_large``
     - Every node under traffic between every pair. Twelve losses of one
       lane of a random node, 200 to 1,500 cycles each, each starting 300
       to 1,500 cycles after the last ended, so links are still training
       when the next one fails. With the links trained again, packets on
       every flow are delivered, with the same checks
     - Sections 5.7, 6.8
   * - ``top_release_all_but_one_small``, ``_large``
     - As the lane loss test, with every lane of the node but one lost
     - Sections 5.7, 6.8
   * - ``top_all_lanes_loss_small_<seed>``, ``_large_<seed>``
     - Looped node at the port rate in every class, with packets of 64 to
       1,518 bytes. Every lane is lost at once three times, for 600 to
       1,200 cycles each. The next loss starts 0 to 3,000 cycles after the
       links are up again, often while the resync of the last one still
       runs. Once every resync has ended the load stops and the backlog
       drains, and then six packets of every class must all be delivered.
       No checker fires, and every link ends up with ``CAUSE`` 1
     - Sections 5.7, 6.8, 7.8
   * - ``top_mixed_lanes_loss_small_<seed>``, ``_large_<seed>``
     - As above, with three losses of one random lane placed among the
       three losses of every lane in random order
     - Sections 5.7, 6.8, 7.8

4 Model and proof runs
======================

The model runs and proof tasks are given in this table. Their sizes and
results are given in the Garryowen-SF Protocol Models and the Garryowen-SF
Formal Proofs.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Run or task
     - Checks
     - Covers
   * - Credit model ``flush``
     - One flush with grants and returns in flight, invariants and
       liveness
     - Sections 6.9, 7.7, R-e, S1 to S5
   * - Credit model ``link``
     - One link failure and the resync that follows, invariants and stuck
       states
     - Sections 5.7, 7.8, R-d, S11 to S13, S16
   * - Credit model ``source``
     - Reset of a source and its resync, invariants and stuck states
     - Sections 7.8, 10.4, R6, R7, S14
   * - Credit model ``egress``
     - Reset of the egress and its resync, invariants and liveness
     - Sections 7.8, 10.4, R6, R7, S15, C13
   * - Credit pipeline model
     - No lost update in the credit RAM pipeline with any operation mix
     - Section 7.9, R2, S17, C12
   * - Resequencer proof (``arrival``, ``order``, ``expiry``, ``ecc``,
       reach runs)
     - Arrival classification, slot handling, release order, loss expiry
       and sequence wraparound, with error-free and SECDED RAM cores
     - Sections 8.2, 8.3
   * - Credit table proof (``pdr``, reach runs)
     - Balance never negative, cells sent only from a positive balance,
       dequeue answers (unbounded)
     - Sections 7.5, 7.9
   * - Egress credit accounting proof (``bmc``, reach runs)
     - Unreserved space, reservation, span and grant rules of the egress
       scheduler
     - Sections 7.2 to 7.4, R1, R8
   * - Mutant equivalence (``formal/eqy/run_eqy.sh M21``, ``M24``)
     - The mutated DONE sequence against the RTL with eqy and abc pdr
       (unbounded), every output masked by the qualifier the peer
       controller reads it with, four peers and two classes
     - Mutants M21 and M24
   * - VOQ list proof (``bmc``, reach runs)
     - Free FIFO and control pool pops, dequeue head and count, and every
       VOQ state write against a shadow model that gives each slot one
       owner
     - Sections 6.4, 9.3, R2
   * - Mutant equivalence (``dv/mutants/M03.eqy``, ``M14.eqy``,
       ``M25.eqy``), run by ``make mutants``
     - eqy proves each mutated copy equivalent to the RTL from reset. The
       mutated register is read only while a valid bit is set, and that
       bit is set only together with a new value.
     - Mutants M03, M14, M25

5 Customer corner cases and second review
=========================================

The corner cases of the requirements and the cases of the second design
review are given in this table with the tests that cover them.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Case
     - Covered by
     - Missing
   * - A link dies mid-flow
     - ``sys_quad_link_death``, ``sys_quad_lane_loss_readmit``, ``link_down``
     -
   * - Sequence wraparound under maximum skew
     - ``sys_loop_wrap_skew``, ``reseq``
     -
   * - A grant arrives for a flushed VOQ
     - ``sys_quad_flush_grant``, ``credit_tbl_flush``
     -
   * - A replay occurs during link backpressure
     - ``sys_loop_replay_backpressure``, ``link_backpressure``
     -
   * - A double-bit SRAM error hits a free-list pointer
     - ``top_ded_free_pointer``, ``voq_mgr`` (ingress free FIFO, one copy),
       ``common_ram_1p_vl``
     -
   * - R-a, splice into a freed and reused slot
     - ``credit_tbl_cursor``
     -
   * - R-b, lost last request or grant
     - ``credit_tbl_refresh``, ``egr_sched_refresh``,
       ``top_lost_control_cell``, in part ``sys_quad_crc_errors``
     -
   * - R-c, jumbo request starved by small ones
     - ``egr_sched_hold``, ``top_reserve_order``, ``top_ras_reserve_skip``,
       ``gsf_esched_pick.pdr``
     -
   * - R-d, link failure with packets half sent
     - ``sys_quad_link_death``, ``sys_quad_reset_peer``,
       ``egr_sched_resync``
     -
   * - R-e, grant in flight to a flushed VOQ
     - ``sys_quad_flush_grant``, ``credit_tbl_flush``, ``egr_sched_return``
     -
   * - R-f, double-bit error in a stored payload half
     - ``link_rf``, ``top_ded_payload``
     -

6 Model counterexamples
=======================

Every counterexample of the protocol models has a directed test that builds
its case. The flush and return cases C1 to C4, C8 and C10 are system tests on
four small-build nodes (``dv/top/gsf_tb_small_n4.f``), in which node 1 is the
source and node 0 the egress of one class-0 flow. The resync cases run
against the peer controller alone, and C12 against the credit table
pipeline. The tests are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - No.
     - Test
     - Case built
   * - C1
     - ``gsf_credit_flush_unreserved_return``
     - Node 0 holds ``m_axis_tready`` low while node 2 fills its buffer with
       seven jumbo packets, so unreserved space falls below one jumbo
       packet. A jumbo request from node 1 then waits unreserved and is
       flushed.
   * - C2
     - ``gsf_credit_return_lost``
     - Node 1 flushes while a jumbo packet is half sent, with a short packet
       queued behind it. The fabric blanks the return entry of the flush.
   * - C3
     - ``gsf_credit_return_overtakes_cell``
     - As C2, but the fabric holds the last cell of the jumbo packet for 600
       cycles, so the return reaches node 0 ahead of it.
   * - C4
     - ``gsf_credit_return_cell_in_flight``
     - As C2, but every cell sent after the flush command is held for 1,500
       cycles, with ``LOSS_TIMEOUT`` at node 0 raised to 4,096 to stay above
       that fabric latency.
   * - C5
     - ``peer_ctl_resync_stale_freeze``
     - Peer controller unit test
   * - C6
     - ``peer_ctl_resync_double_ask``
     - Peer controller unit test
   * - C7
     - ``peer_ctl_resync_carry_before_request``
     - Peer controller unit test
   * - C8
     - ``gsf_credit_flush_mid_packet``
     - Node 1 flushes in the middle of a jumbo packet, queues a packet while
       the flush is held and more once it has taken effect.
   * - C9
     - ``peer_ctl_resync_epoch_wrap``
     - Peer controller unit test
   * - C10
     - ``gsf_credit_return_lost_large_demand``
     - Node 1 queues and at once flushes seven jumbo packets while the
       fabric blanks every return entry, so node 0 reserves 990 cells of
       flushed demand. Node 2 sends to node 0 before the returns pass again.
   * - C11
     - ``peer_ctl_resync_lost_last_cell``
     - Peer controller unit test
   * - C12
     - ``gsf_credit_pipe_read_during_write``
     - Credit table unit test
   * - C13
     - ``peer_ctl_resync_egress_reset_same_epoch``
     - Peer controller unit test

The fabric-element model steers these cases with two hooks, one for the data
cells of a flow (every cell or last cells only) and one for control entries
of one type and class between two nodes. Each hook counts its matches and
can drop or hold back the cell for a set number of cycles. A blanked entry
becomes an empty entry, and the rest of its control cell is delivered.
``sys_fe_hook_drop_vl`` checks the data hook against the fabric-element
model alone, where every dropped cell must show as exactly one sequence gap.

Every system test of this group checks the outcome of its rule with these
checks.

* Every packet that was not flushed is delivered once, in order and intact
  against the reference model. A packet that the flush removes (queued and
  not started when the flush took effect) fails the test if it reaches
  ``m_axis``.
* Every node ends with ``IBUF_FREE``, ``EBUF_FREE`` and
  ``EBUF_UNRESERVED`` at the 992 data slots, and with no count of
  ``CRC_BAD``, ``INCOMPLETE``, ``HEADLESS``, ``DUPLICATE``, ``STALE``,
  ``BEYOND``, ``LOST``, ``DROP_NOBUF``, ``NO_SLOT`` or ``CELL_LOST``.
* Packets sent on the flushed VOQ after the flush are delivered, so no
  source credit leaked.

Each test also checks the state that its counterexample breaks, as given in
this table.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - No.
     - Check
   * - C1
     - With node 0 settled, ``EBUF_UNRESERVED`` equals ``EBUF_FREE`` and is
       below 165. The request of node 1 leaves both unchanged, and so does
       the return of its flush. ``RESERVE_WAIT`` counts at node 0. Once
       node 0 has drained, node 1 has counted no ``GRANT_LATE``, so the
       flushed demand was never granted.
   * - C2
     - The blanked return is repaired. Node 1 counts at least two
       ``RETURN`` entries and node 0 ends with all its space unreserved.
   * - C3
     - The return entry passes the fabric while the last cell is held, and
       the held cell is accepted and its packet delivered.
   * - C4
     - 300 cycles after the return leaves node 1, with n cells held in the
       fabric, ``EBUF_UNRESERVED`` equals ``EBUF_FREE`` less n at node 0.
   * - C8
     - The started packet arrives whole, the packet queued before the flush
       and the one queued while it was held never arrive, and the packets
       queued after it arrive intact.
   * - C10
     - At least seven return entries are blanked and node 0 settles with
       less than 165 cells of unreserved space. Once the hook is off, the
       repeated return frees that space and the packets of nodes 1 and 2
       are delivered.

The six system tests were run on Verilator with
``OPT_FAST=-O0 make test TEST_FILTER='^gsf_credit_'`` and all passed. The
values that each printed are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 36 52 12

   * - Test
     - Values seen
     - Result
   * - ``gsf_credit_flush_unreserved_return``
     - Unreserved space and free slots 2 and 2 before the request, after
       it and after the flush return
     - Pass
   * - ``gsf_credit_return_lost``
     - Four return entries sent by node 1, the first blanked
     - Pass
   * - ``gsf_credit_return_overtakes_cell``
     - The return passed the fabric with the last cell held
     - Pass
   * - ``gsf_credit_return_cell_in_flight``
     - 37 cells held, 827 cells unreserved and 864 free slots
     - Pass
   * - ``gsf_credit_flush_mid_packet``
     - Flush took effect with the jumbo packet still in the fabric
     - Pass
   * - ``gsf_credit_return_lost_large_demand``
     - 19 return entries blanked, 2 cells unreserved with 992 free slots,
       22 return entries sent by node 1 in all
     - Pass

7 Coverage
==========

Every Verilator build of ``make test`` is instrumented with
``--coverage-line`` and ``--coverage-user``, and every test writes its own
data file under ``build/test/coverage``. ``make coverage`` merges the files
of each build with ``verilator_coverage`` and reads the merged file back, so
no test is built or run a second time. In ``make ci`` it runs once
``make test`` has finished. ``make test COVERAGE=0`` builds without
instrumentation. The control file ``dv/coverage/scope.vlt`` turns line and
branch counters off in every file under ``dv/``, so testbench and checker
code is neither counted nor slowed down, while the cover properties of the
checkers are kept.

The rules of the measurement are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - Rule
   * - Build of a test
     - A test counts for the large build when the name of its file list
       contains ``_large``, and for the small build otherwise. Unit
       testbenches without a large variant use the small build's sizes.
   * - Files counted
     - The RTL files named by ``rtl/gsf_small.f`` or ``rtl/gsf_large.f``.
       The SRAM macro wrappers are elaborated only for synthesis
       (``GSF_SRAM_MACROS``), so they hold no points and are listed apart.
   * - Line
     - A source line of a procedural block or function, including the
       lines of each ``case`` item. It is covered when a test ran the
       statement block that holds it. Continuous assignments carry no line
       point in Verilator 5.052.
   * - Branch
     - Each arm of an ``if`` with its implied ``else``, and each arm of a
       conditional operator, in procedural code and in continuous
       assignments, merged over every instance of the module. Verilator
       5.052 gives ``case`` items line points only.
   * - Goal
     - 90% of lines and 90% of branches in each build.
   * - Exclusions
     - Each row of ``dv/coverage/exclusions.tsv`` names a line range, the
       text of its first line and the reason. A row whose first line no
       longer matches stops the target, and so does an excluded line that
       a test reached.
   * - Cover points
     - Every labelled ``cover property`` under ``dv/checkers`` must be hit
       by at least one Verilator test of either build.
   * - Missing data
     - A registered Verilator test without a data file, or with one older
       than the newest RTL file, fails the target. Icarus runs carry no
       coverage.

``build/coverage/report.txt`` lists lines and branches per RTL file and
build, the cover points with the number of tests that hit each and the
first of them, and every failure. The merged data of each build is kept as
``build/coverage/<build>.dat`` and as an lcov file,
``build/coverage/<build>.info``.

7.1 Cover points
----------------

The cover points of the test plan are given in this table. Each is a
separate labelled cover property in the checker that sees its event, so
unit tests and system tests both count. The SECDED outcomes are taken from
the error vectors of the top level, because a RAM source there gathers
the RAMs of one unit.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Group
     - Cover points
     - Checker
   * - Ingress drops
     - ``drop_runt``, ``drop_giant``, ``drop_refused``, ``drop_nobuf``,
       ``drop_dest``
     - ``gsf_seg_chk``
   * - Runt hand-over
     - ``stale_answer`` (an admission answer still due to an ended runt),
       ``parked_slot`` (a runt's slot kept for the next packet)
     - ``gsf_seg_chk``
   * - Link drops
     - ``drop_link_crc``, ``drop_link_seq``, ``drop_lcw_crc``,
       ``drop_no_slot``
     - ``gsf_link_rx_chk``
   * - Cells freed by a link failure
     - ``drop_cell_lost``
     - ``gsf_link_tx_chk``
   * - Egress buffer write past its deadline
     - ``drop_write_late``
     - ``gsf_ebuf_arb_chk``
   * - Resequencer drops
     - ``drop_duplicate``, ``drop_stale``, ``drop_beyond``, ``drop_lost``
     - ``gsf_reseq_chk``
   * - Reassembly discards
     - ``drop_crc_bad``, ``drop_incomplete``, ``drop_headless``
     - ``gsf_reasm_chk``
   * - Control cells and entries dropped
     - ``drop_ctrl``, ``drop_stale_epoch``
     - ``gsf_peer_ctl_chk``
   * - SECDED outcomes per RAM source
     - ``ecc_corr_<source>`` and ``ecc_uncorr_<source>`` for the eight
       sources (``voq``, ``credit``, ``ibuf``, ``replay``, ``ebuf``,
       ``reseq``, ``reasm``, ``grant``), and ``ecc_repair_<source>`` for
       the three sources with mirrored words (``voq``, ``credit``,
       ``reasm``)
     - ``gsf_top_cover_chk`` (system builds only)
   * - Resync triggers
     - ``resync_on_link_failure``, ``resync_on_enable``,
       ``resync_on_peer_present``, ``resync_on_request``,
       ``resync_on_wrong_epoch``, each only when it reaches an idle
       relation of a present peer
     - ``gsf_peer_ctl_chk``
   * - Reassembly rows
     - One per row of the reassembly table of the Interface Specification
       (section 8.4): ``reasm_first_no_packet``,
       ``reasm_first_packet_open``, ``reasm_other_packet_open``,
       ``reasm_other_no_packet``, ``reasm_other_discarding``,
       ``reasm_first_discarding``, ``reasm_lost_packet_open``,
       ``reasm_lost_no_packet``, ``reasm_lost_discarding``,
       ``reasm_drop_discarding``, ``reasm_broken_first_packet_open``
     - ``gsf_reasm_chk``
   * - Link states
     - ``link_disabled``, ``link_training``, ``link_up``,
       ``link_draining``, ``link_down``
     - ``gsf_regs_chk``
   * - Replay during backpressure
     - ``replay_while_pcs_stalled`` (replay in progress with
       ``pcs_tx_ready`` low), ``replay_while_credit_held`` (a replayed cell
       starts while the link credit holds new cells back)
     - ``gsf_link_tx_chk``
   * - Sequence wrap under skew
     - ``seq_wrap_stored_ahead``, a cell stored ahead of A whose flow
       sequence has passed 2,047 to 0 while A has not
     - ``gsf_reseq_chk``
   * - Owed window entry
     - ``owed_entry_kept``, a cell dropped as beyond because its window
       entry is still owed to a release run
     - ``gsf_reseq_chk``

7.2 Results
-----------

The figures of this section come from ``make coverage`` in the
``.ci/run`` of commit 3f947dc, in which every test ran with coverage. The
totals are given in this table, and the lines and branches of every RTL
file are written to ``build/coverage/report.txt``.

.. list-table::
   :header-rows: 1
   :widths: 16 20 32 32

   * - Build
     - Tests with data
     - Lines
     - Branches
   * - Small
     - 187
     - 2,300 of 2,305 (99.8%)
     - 1,917 of 1,944 (98.6%)
   * - Large
     - 35
     - 2,280 of 2,305 (98.9%)
     - 1,869 of 1,944 (96.1%)

No excluded line was reached by a test.

7.3 Cover point results
-----------------------

In the same run every cover point was hit except ``drop_write_late``,
which can't be hit, as given
below, and is listed in ``dv/known_issues.list``. The points that the first
partial run missed are hit by the tests in this table, as read from each
test's own coverage data file.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Test that hits it
   * - ``ecc_uncorr_voq``
     - ``top_ded_voq_state``
   * - ``ecc_uncorr_credit``
     - ``top_ded_credit_counts``
   * - ``ecc_uncorr_replay``
     - ``top_ded_replay_entry``
   * - ``ecc_uncorr_ebuf``
     - ``top_ded_ebuf``
   * - ``replay_while_credit_held``
     - ``link_credit_replay``. ``sys_loop_replay_backpressure`` passes but
       does not hit it.

``drop_write_late`` can't be hit. Writes go ahead of every read in their
bank of the egress buffer, and the round-robin write arbiter of each bank
grants one write per cycle. A receiver that holds its request is therefore
granted within LINKS cycles (six at most) against a deadline of ten. It
could be held longer only by moving its request to another bank while it
waits, which the ``write_stable`` assertion forbids, and ``no_late_write``
in the same checker fails in any cycle that hits the point. No test was
added for it.

7.4 Cost of instrumentation
---------------------------

Four unit testbenches were built and run one at a time with and without
coverage (``scripts/run_tests.py --jobs 1``, with and without
``--coverage``) on the shared machine, which was heavily loaded by other
jobs. The times are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Build or test
     - Build, plain
     - Build, coverage
     - Run, plain
     - Run, coverage
   * - ``tb_link`` (``link_basic``)
     - 358.4 s
     - 420.7 s
     - 1.3 s
     - 2.1 s
   * - ``tb_reasm`` (``reasm``)
     - 309.6 s
     - 360.4 s
     - 31.5 s
     - 35.2 s
   * - ``tb_peer_ctl`` (``peer_ctl_compose``)
     - 321.4 s
     - 323.4 s
     - 1.2 s
     - 1.2 s
   * - ``tb_reseq`` (``reseq``)
     - 196.3 s
     - 211.6 s
     - 4.2 s
     - 3.5 s
   * - Total
     - 1,185.7 s
     - 1,316.1 s
     - 38.2 s
     - 42.0 s

Instrumentation added 11% to the build time and 10% to the run time of
these four. The longest run, ``reasm``, took 12% longer. A whole-design
build was not measured without coverage under the same load, so the cost
for the system builds is not known. The four-node build with coverage took
2,495 s to verilate and compile on that machine.
