====================================
Garryowen-SF Formal Proofs
====================================

1 Proof structure
=================

Three units are checked in SymbiYosys at small sizes: the egress resequencer
(``gsf_reseq``), the egress credit scheduler (``gsf_egr_sched``) and the VOQ
manager (``gsf_voq_mgr``). Each unit sits in a harness ``formal/gsf_*_fv.sv``
that drives it from free inputs. The harness shapes those inputs so that they
obey the rules of the specification, keeps a shadow model of what the unit
should hold, and states the properties as single Boolean expressions
(``prop_*`` wires). Under ``FORMAL`` the expressions are immediate assertions
for Yosys. Otherwise the same expressions are concurrent assertions, and a
random testbench ``formal/gsf_*_fv_tb.sv`` runs the harness in Verilator with
the unit's own bound checker.

The design is read with ``read_slang`` and starts from reset, so every proof
runs through the unit's own initialization. The RAM contents start arbitrary.
Most proofs replace the SECDED RAM cores with error-free cores
(``formal/gsf_ram_1p_core_fv.sv`` and ``formal/gsf_ram_2p_core_fv.sv``) that
keep the port timing, return arbitrary data outside the read cycle and for a
read of the address written in the same cycle of a two-port RAM, and assert
that every port read returns a word written since the proof started. The
resequencer is also run once with the real SECDED cores and no injected
error.

The bounded proofs use ``abc bmc3`` on a gate-level model
(``formal/bitlevel.ys``), the cover runs use ``smtbmc`` with Bitwuzla, and the
unbounded attempt uses ``abc pdr``. Every run has a budget of 10 minutes, and the resequencer cover run one of 25 minutes. A
depth of N means that no property fails in steps 0 to N-1, where step 0 is
the reset cycle. A run that ends on its budget is undecided and fails its
target.

2 Resequencer
=============

2.1 Sizes and environment
-------------------------

The harness sets the parameters in this table.

============================== ===========================================
Parameter                      Value
============================== ===========================================
``NODES``, ``CLASSES``         4 and 2, so 8 flows
``LINKS``                      2
Egress buffer                  16 data slots (indices 0 to 15) in the harness pool
Window                         64 entries per flow (fixed in the RTL)
``cfg_loss_timeout``           any constant, including values below the
                               specified minimum of 64, so that expiries
                               occur in short traces
``scrub_en``                   free
============================== ===========================================

A data cell takes a slot that the harness holds free and carries a flow
sequence placed from the oldest sequence of its flow that has not left the
window (``leave_valid``). A granted cell lies 0 to 63 ahead of it, which is
the span rule of the credit scheduler. A stale cell lies 1,536 to 2,047 ahead
and a beyond-window cell 512 to 1,023 ahead. Sources and classes outside the
build are offered as well. A duplicate arises when a granted sequence is
offered again. Loss timers are armed with a sequence at most 64 ahead, as a
source's next sequence is never further, or with a stale one. Next-sequence
queries, release backpressure and free-slot backpressure are free.

2.2 Properties
--------------

The shadow model gives every slot one owner (free, sent, held in the window,
dropped) and tracks per flow the sequences output and the sequences that left
the window. The properties are given in this table.

======================= =====================================================
Property                Meaning
======================= =====================================================
``prop_classified``     A taken cell is accepted (``acct_valid``) or dropped
                        (one drop event) exactly once, two cycles after it
                        was taken, and nothing else raises those outputs
``prop_accept_flow``    An accepted cell is counted for its own flow
``prop_drop_cause``     Stale, beyond-window and foreign cells are dropped
                        with their own event
``prop_free_dropped``   A slot on ``free_slot`` belongs to a dropped cell,
                        so it is freed once
``prop_window``         A held cell lies within 64 sequences of the oldest
                        sequence not yet out of the window
``prop_release_held``   A released slot is held, so no slot is released twice
``prop_release_order``  A released cell is of the released flow and carries
                        the next sequence to be output, with its own
                        position and byte count
``prop_release_flow``   Releases name flows of the build only
``prop_lost_absent``    A lost marker never stands for a held cell
``prop_held_ahead``     No held cell is passed by the release point, so an
                        accepted cell is never skipped
RAM read check          Every port read returns a written word
======================= =====================================================

2.3 Results
-----------

The runs gave the results in this table. Times are wall-clock on a shared
8-core machine.

=============== ======================= ============= ====== ======== ========
Task            Properties              RAM core      Engine Depth    Result
=============== ======================= ============= ====== ======== ========
``arrival``     classified, accept,     error-free    bmc3   19       pass, 57 s
                drop, free, window
``order``       release held, order,    error-free    bmc3   19       pass, 45 s
                flow, lost, ahead
``ecc``         all                     SECDED        bmc3   19       pass, 105 s
``cover``       four cover points       error-free    smtbmc 25       three reached, 509 s
=============== ======================= ============= ====== ======== ========

The cover run reaches the first drop at step 15, the first release at step
18 and the first release of a sequence other than zero at step 20. The lost
marker is not reached within 25 steps, so the ``cover`` task fails. The
bounded proofs therefore cover initialization, arrivals of every class,
stores and drops, and the first release at the last step. Runs at depth 22
with a 25-minute budget cleared steps 0 to 19 of ``arrival`` and ``order``
and then ended on the budget. The proofs do not reach a release run of
stored cells, a second release or a loss timeout.
Those are covered only by the Verilator run in section 5.

3 Credit accounting
===================

3.1 Sizes and environment
-------------------------

The egress scheduler runs with ``NODES`` = 4, ``CLASSES`` = 2 and
``EBUF_CELLS`` = 48, which gives 16 data slots and the 32-slot control pool.
The shaper rate and burst, the class weights and the refresh time are free
constants, and ``cfg_enable`` is free.

The environment sends request entries only. A request asks for at most 192
cells beyond the grants seen at ``ce_out``, with a free epoch. A cell arrives
or is declared lost only against a grant already seen, and an arrival only
while a data slot is free. A declared loss leaves the window in the same
cycle, as the resequencer signals it. A cell leaves the window only after it
was accounted, and ``space_cells`` frees only slots of cells that left.
Returns, FREEZE, STATE and DONE entries are not sent.

3.2 Properties
--------------

The harness keeps its own counts of grants seen, demand sent, arrivals,
losses, departures and occupied slots, and a copy of the demand, reserved,
granted and accounted fields of every grant RAM write. Free data slots are 16
less the occupied slots. The properties are given in this table.

========================== ==================================================
Property                   Meaning
========================== ==================================================
``prop_reserved_fit``      The sum over flows of reserved less accounted
                           never exceeds the free data slots
``prop_unreserved_fit``    Unreserved space plus that sum never exceeds the
                           free data slots, so unreserved space is never
                           overstated
``prop_unreserved_whole``  Unreserved space plus the sum taken with the RAM's
                           own accounted count never falls below the free
                           data slots, so no slot is lost from the count
``prop_no_floor``          The unreserved update never clamps at zero or
                           overflows, so the space never goes negative
``prop_order``             Demand, reserved, granted and accounted stay in
                           that order in modular order
``prop_span``              Grants seen never run more than 64 cells past the
                           cells that left the window
``prop_grant_demand``      No grant entry passes the demand sent
``prop_reserve_whole``     The reserved count moves only to the demand, so a
                           reservation is whole
``prop_no_overflow``       No accounting pulse is lost in the event queues
RAM read check             Every port read returns a written word
========================== ==================================================

3.3 Results
-----------

The runs gave the results in this table.

=========== ====== ========= =========================================
Task        Engine Depth     Result
=========== ====== ========= =========================================
``bmc``     bmc3   18        pass, 101 s
``pdr``     pdr    unbounded undecided, stopped at 10 minutes
``cover``   smtbmc 24        undecided, two of four reached
=========== ====== ========= =========================================

Depth 19 did not finish within 10 minutes. The cover run reached the first
reservation wait at step 16 and the first grant entry at step 21, and it
reached neither a declared loss nor a grant of more than 8 cells within its
budget. The bounded proof therefore covers initialization, requests and
reservations (including a reservation that waits for space), but no grant
entry leaves the unit within its depth. The properties on grants
(``prop_span``, ``prop_grant_demand``) and on arrivals and losses hold there
without being exercised. The unbounded proof stopped at frame 12 of the
property-directed search.

4 VOQ lists
===========

4.1 Sizes and environment
-------------------------

The VOQ manager can't be built with 16 data slots as the RTL stands, for two
reasons. The VOQ count field is ``$clog2(IBUF_CELLS) + 1`` bits and must be
wider than the 8-bit packet cell count, which needs ``IBUF_CELLS`` above
128. The free FIFO pointers wrap at the next power of two, so a depth that
is not a power of two (48) reads words beyond the RAM. The harness therefore
uses ``IBUF_CELLS`` = 64 (32 data slots and the 32-slot control pool),
``NODES`` = 4, ``CLASSES`` = 2 and ``LINKS`` = 2. Initialization walks all 64
words, so traffic starts at step 66.

The segmenter side of the harness builds packets of one or two cells from
the free FIFO, writes their link entries and splices them onto a free choice
of VOQ or drops them. The scheduler dequeues any VOQ but never the same VOQ in
two consecutive cycles. Flushes take any VOQ. Each link transmitter releases
a sent data slot or a control slot taken from the pool, and the peer
controller takes control slots. Requests are held until taken. Admission
requests are free, and the request cursor and indirect access are not used.

4.2 Properties
--------------

Every slot has one owner in the shadow model (free FIFO, segmenter chain, VOQ
list, sent, control pool, control in use), and every VOQ keeps its slots in
list order. The properties are given in this table.

====================== ======================================================
Property               Meaning
====================== ======================================================
``prop_free_pop``      The free FIFO gives only data slots that are free
``prop_pool_pop``      The control pool gives only control slots in the pool
``prop_deq_head``      A dequeue returns the head of its VOQ
``prop_deq_count``     ``deq_cnt_more`` is set exactly when cells remain
``prop_state_write``   Every VOQ state write carries the count, head and
                       tail of the list after its operation, and no other
                       write occurs
``prop_free_count``    ``free_count`` never exceeds the free slots
RAM read check         Every port read returns a written word
====================== ======================================================

4.3 Results
-----------

The VOQ tasks gave the results in this table. The ``bmc`` run of depth 77
is on the repository RTL with the held flush. The other two rows are from an
earlier copy of ``gsf_voq_mgr.v`` and were not rerun.

=========== ====== ======== =========================================
Task        Engine Depth    Result
=========== ====== ======== =========================================
``bmc``     bmc3   77       pass, 418 s
``bmc``     bmc3   78       no failure, step 78 stopped at 10 minutes
``cover``   smtbmc 80       undecided, stopped at step 70
=========== ====== ======== =========================================

Traffic starts at step 66, so depth 77 leaves 11 steps for the segmenter,
splices and dequeues. The cover run found no dequeue within its budget, so
what depth 77 reaches is not shown.

With ``IBUF_CELLS`` = 48 the same copy fails ``prop_free_pop`` at step 55 and
in simulation, because the free FIFO hands out slot 49. That is the pointer
wrap above, not a fault of the 64-entry or shipped sizes.

5 Verilator runs
================

Each harness also runs in Verilator with the runner's flags and seed, from
random initial state and random RAM contents, for 200,000 cycles with the
properties as concurrent assertions and the unit's bound checker. The
testbench fails when an assertion fires, when the watchdog expires, or when
too little traffic was seen. The runs gave the results in this table.

======================= ============================================== ======
Harness                 Traffic seen                                   Result
======================= ============================================== ======
``gsf_reseq_fv``        13,301 releases, 120,109 lost markers,         pass
                        4,494 drops
``gsf_egr_sched_fv``    2,541 grant entries, 1,730 reservation waits   pass
``gsf_voq_mgr_fv``      34,029 dequeues, 1,620 flushes                 pass
======================= ============================================== ======

The VOQ run used the modified copy of section 4.3.
With the repository RTL the VOQ harness does not build in Verilator either,
for the reason in section 4.1, so ``make -C formal`` fails on it.

Both the ``order`` proof and the Verilator run were also made against a copy
of the resequencer with one fault (a cell one ahead of the next expected
sequence taken as in order). The proof failed at step 15 in 4 seconds, and
``prop_release_held`` fired in simulation at 295 ns.

6 Mutant equivalence
====================

Mutants M21 and M24 change the reset value of ``done_peer_reg`` and the
default of ``internal_ece_entry`` in ``gsf_peer_done``. Both are read only
while the DONE sequence is busy or its FREEZE or DONE entry is valid.
``formal/eqy/run_eqy.sh <id>`` writes the mutated copy of the file, wraps
gold and gate in ``gsf_peer_done_seen`` (four peers, two classes), which
holds each output at zero while the qualifier that ``gsf_peer_ctl`` reads it
with is low, starts every run in reset, and hides internal names so that
only the wrapper output is matched. eqy then proves each output bit with
``abc pdr``, which is unbounded. The results are given in this table.

======= ================================= ===========
Mutant  Result                            Wall time
======= ================================= ===========
M21     proved equivalent (31 partitions) 162 s
M24     proved equivalent (31 partitions) 162 s
======= ================================= ===========

The same run on M06, which changes the query condition of the same file,
fails (the wrapper output is not equivalent, 112 s), so the wrapper does
observe a real fault of this file.

7 Running
=========

``make -C formal`` runs the bounded proofs, the resequencer cover run and the
three Verilator runs. ``make -C formal extra`` runs the ``abc pdr`` attempt and
the two cover runs that have so far ended on their budget. A single task runs as ``make -C formal gsf_reseq.order``. Outputs go
to ``build/formal``. The Verilator runs can also be registered with the test
runner by these lines.

::

    gsf_reseq_fv verilator gsf_reseq_fv_tb formal/gsf_reseq_fv.f
    gsf_egr_sched_fv verilator gsf_egr_sched_fv_tb formal/gsf_egr_sched_fv.f
    gsf_voq_mgr_fv verilator gsf_voq_mgr_fv_tb formal/gsf_voq_mgr_fv.f

8 What the proofs leave out
===========================

The proofs leave out the following:

* behavior past the stated depths, which includes release runs of stored
  cells and every loss timeout in the resequencer
* SECDED errors, and the scrub and write-back paths with errors present
* a second reset
* resync (FREEZE, STATE, DONE), returns and aging in the credit scheduler
* the request cursor, indirect access and admission thresholds of the VOQ
  manager, and packets of more than two cells
* the VOQ lists at 16 data slots, and any VOQ result on the repository RTL
