====================================
Garryowen-SF Formal Proofs
====================================

1 Proof structure
=================

Four units are checked in SymbiYosys at small sizes: the egress resequencer
(``gsf_reseq``), the source credit table (``gsf_credit_tbl``), the egress
credit scheduler (``gsf_egr_sched``) and the VOQ manager (``gsf_voq_mgr``).
Each unit sits in a harness ``formal/gsf_*_fv.sv`` that drives it from free
inputs. The harness shapes those inputs so that they obey the rules of the
specification, keeps a shadow model of what the unit should hold, and states
each property as a single Boolean expression (``prop_*`` wires). Under
``FORMAL`` the expressions are immediate assertions for Yosys. Otherwise the
same expressions are concurrent assertions, and a random testbench
``formal/gsf_*_fv_tb.sv`` runs the harness in Verilator with the unit's own
bound checker (section 6).

The design is read with ``read_slang`` on the repository RTL and starts from
reset, so every proof runs through the unit's own initialization. RAM contents
start arbitrary. The SECDED RAM cores are replaced by error-free cores
(``formal/gsf_ram_1p_core_fv.sv`` and ``formal/gsf_ram_2p_core_fv.sv``) that
keep the port timing, return arbitrary data outside the read cycle and for a
read of the address written in the same cycle of a two-port RAM, and assert
that every port read returns a word written since the proof started (the RAM
read check). In the resequencer proofs the RAM read check is not clocked,
so it covers the last step of a bounded run. The other harnesses check it
one step after the read, which costs less solver time. Section 2.4 proves
that the SECDED cores of the resequencer refine the error-free cores.

Bounded proofs use ``abc bmc3`` and unbounded proofs ``abc pdr``, both on the
gate-level model of ``formal/bitlevel.ys``. A depth of N means that no
property fails in steps 0 to N-1, where step 0 is the reset cycle. Every
harness also assumes that all of its properties held in the steps before the
current one. A counterexample is still found at its first failing step, so
the result is unchanged, and the solver gets the earlier steps as lemmas.
Without it the resequencer proofs had not cleared step 20 after 25 minutes.
Where one unit's properties are split over two tasks, both tasks run to the
same depth, so that the first failing step of any property is covered by one
of them.

The assumption is sound only where each property is asserted in the step
it describes. Yosys checks an assertion made in a clocked block one step
late, and by then the assumption already covers the failing step, so the
failure is hidden. Every harness therefore makes its property assertions
outside any clocked block. The resequencer, credit table and VOQ harnesses
used to assert in clocked blocks. Their earlier results (resequencer to
depths 27, 29 and 25, the credit table unbounded, the VOQ lists to depth 90)
checked only what the assumption did not cover, which is the RAM read check,
and none of their properties. The results in sections 2.3, 3.3 and 4.3 are
those of the unclocked assertions.

The hiding and its fix were shown with a false property added to a copy of
each harness, both to the assumption and to the assertions. The results are
given in this table.

======================== ================================ ============ ================= ===================
Harness                  False property                   Task         Clocked assertion Unclocked assertion
======================== ================================ ============ ================= ===================
``gsf_egr_sched_fv``     No request entry is ever taken   bmc          pass to depth 14  fails at step 9
``gsf_credit_tbl_fv``    No cell is sent                  bmc          pass to depth 30  fails at step 21
``gsf_voq_mgr_fv``       No dequeue returns a cell        bmc          pass to depth 76  fails at step 74
``gsf_reseq_fv``         No dropped cell's slot is freed  order        pass to depth 22  fails at step 14
======================== ================================ ============ ================= ===================

The last three failures fall on the steps at which the matching reach runs
first found those events. The VOQ row was measured at 32 data slots, before
the harness moved to 16 (section 4).

An ``abc pdr`` run of the credit table harness was stopped undecided after
940 s, one of the egress scheduler harness after 15 minutes and one of the
VOQ harness at frame 35 after 900 s, so the traffic proofs of every unit are
bounded. Two parts are proved unbounded: the resequencer's window clear by
k-induction (section 2.5) and the picker of the egress scheduler in a
harness of its own (section 3.4).

Each harness names its reach goals (``goal`` vector). A reach task asserts
that one goal never occurs, with all properties and the RAM read check left
out, and is expected to fail (``expect fail``). The step at which it fails is
the first step at which the goal can occur, and it shows what a proof of that
depth reaches. ``smtbmc`` cover runs were not used,
because the resequencer cover run had not passed step 21 after 10 minutes.

A task passes only with its expected result. A failed property, a reach goal
not met within the depth, an error, or a run stopped by its time limit (25
minutes) fails ``make formal``.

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
``cfg_loss_timeout``           2 cycles (``LOSS_TIMEOUT``)
``scrub_en``                   free
============================== ===========================================

The tasks that start from reset set the resequencer's ``WINDOW_CLEAR``
parameter to 0, so initialization writes only the 8 words of each
flow-indexed RAM and leaves the window banks unwritten. In the shipped builds
the clear walks every bank word and only makes its ECC consistent. Leaving it
out keeps initialization at 8 cycles within the proof depth, and the RAM read
check then also shows that a release never reads a window entry that no
arrival wrote. The clear itself is proved in a task of its own (section 2.5),
and the warm tasks run traffic after it (section 2.6).

The loss timeout is shortened from the specified minimum of 64 cycles to 2,
so that an expiry and the release behind it fall within a bounded run. A
timer is armed by the first out-of-order arrival of its flow or through the
arm port, as in the RTL.

A flow can be given any start sequence through the ``seta`` port before its
first cell or timer. Flows that start just below 2,047 reach sequence
wraparound within a few cells, so the wrap is reached by the start value
rather than by 2,048 cells.

A data cell takes a slot that the harness holds free and carries a flow
sequence placed from the oldest sequence of its flow that has not left the
window (``leave_valid``). A granted cell lies 0 to 63 ahead of it, which is
the span rule of the credit scheduler. A stale cell lies 1,536 to 2,047 ahead
and a beyond-window cell 512 to 1,023 ahead. Sources and classes outside the
build are offered as well. A duplicate arises when a granted sequence is
offered again. Loss timers are armed with a sequence at most 64 ahead, as a
source's next sequence is never further, or with a stale one. Next-sequence
queries, release backpressure and free-slot backpressure are free.

The ``expiry`` task runs the same properties with a narrower environment,
which the warm tasks of section 2.6 share. There only flow 0 carries traffic, over one link, with granted cells 0 to 3 ahead and no
foreign, stale or beyond-window cells and no arm requests. Its start sequence
is still free. A cell that waits for its turn keeps its sequence, so in this
environment a waiting cell may also lie behind the window start once a loss
expiry has passed it.

2.2 Properties
--------------

The shadow model gives every slot one owner (free, sent, held in the window,
dropped) and tracks per flow the sequences output and the sequences that left
the window. The properties are given in this table.

======================= =====================================================
Property                Meaning
======================= =====================================================
``prop_classified``     A taken cell is accepted (``acct_valid``) or dropped
                        (one drop event) exactly once, four cycles after it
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
``prop_prelude``        The prelude of section 2.6 has run its whole script
                        when the free inputs take over
RAM read check          Every port read returns a written word
======================= =====================================================

Together these give per-flow order with nothing lost or duplicated except the
sequences declared lost, which appear as lost markers in the release stream.

2.3 Results
-----------

The proof tasks gave the results in this table. The tasks start either from
reset or from the end of the prelude of section 2.6. The wall times come
from ``nice -n 10 make -C formal -k -j2`` over the 17 resequencer tasks of
the CI list on commit b925cf6, two at a time, on the 8-core machine shared
with other work at a load average of 8 to 11. The ``clear`` task is
k-induction and has no depth, so its result holds for every step (section
2.5).

================= ========================== ================ ======= ============ ===== ====== =========
Task              Properties                 Traffic          Start   Engine       Depth Result Wall time
================= ========================== ================ ======= ============ ===== ====== =========
``arrival``       classified, accept, drop,  all flows, two   reset   bmc3         18    pass   106 s
                  free, window               links
``order``         release held, order, flow, all flows, two   reset   bmc3         18    pass   84 s
                  lost, ahead                links
``expiry``        all                        flow 0, one link reset   bmc3         20    pass   68 s
``warm_arrival``  classified, accept, drop,  flow 0, one link prelude bmc3         16    pass   221 s
                  free, window, prelude
``warm_order``    release held, order, flow, flow 0, one link prelude bmc3         16    pass   234 s
                  lost, ahead
``cross_arrival`` as ``warm_arrival``        flow 0, one link prelude bmc3         16    pass   223 s
``cross_order``   as ``warm_order``          flow 0, one link prelude bmc3         16    pass   200 s
``clear``         the four of section 2.5    all flows, two   reset   smtbmc yices none  pass   23 s
                                             links
================= ========================== ================ ======= ============ ===== ====== =========

The reach runs gave the first step of each goal in this table.

===================== ================================================== ========= ==== =========
Task                  Goal                                               Traffic   Step Wall time
===================== ================================================== ========= ==== =========
``reach_free``        A dropped cell's slot is freed                     all flows 15   19 s
``reach_ecc``         The same with SECDED RAM cores                     all flows 15   27 s
``reach_wrap``        Sequence 0 released after a start near the wrap    all flows 24   20 s
``reach_lost``        A lost marker released after a loss expiry         all flows 27   44 s
``reach_behind``      A held cell released behind its flow's lost marker flow 0    28   24 s
``reach_warm_lost``   The same as ``reach_lost``, after the prelude      flow 0    12   29 s
``reach_warm_behind`` The same as ``reach_behind``, after the prelude    flow 0    14   28 s
``reach_warm_wrap``   The same as ``reach_wrap``, after the prelude      flow 0    15   28 s
``reach_cross``       Sequence 0 released behind a lost marker, after    flow 0    14   27 s
                      the prelude with the gap ending at the wrap
===================== ================================================== ========= ==== =========

The ``arrival`` and ``order`` proofs from reset cover initialization,
arrivals of every class, stores, drops and the freeing of a dropped cell's
slot. They end before the release of sequence 0 after wraparound and before
the first lost marker, and the ``expiry`` proof ends before its first release
behind a lost marker. The warm proofs take those events in, at steps 12 to
15 of their depth of 16 (section 2.6).

The depths from reset are set by the solver time. Runs of ``arrival`` and
``order`` to a greater depth on commit 3e0381e cleared step 17 after 71 s
and 49 s of solver time, and step 18 was still open 200 s later when they
were stopped, so both run to depth 18. A run of ``expiry`` to depth 23 on
the same commit cleared step 19 after 44 s of solver time, and step 20 was
still open 229 s later when it was stopped, so it runs to depth 20.

The runs ``reach_wrap_one`` and ``reach_lost_one``, which are outside the
CI list, use the narrow environment of the ``expiry`` task. On commit
b5ff997 they reached the wrap and the first lost marker at the same steps as
the runs over all flows (24 and 27), so from reset the depth is set by the
pipeline latency and not by the traffic. A bounded proof from reset through
the wrap (depth 25) or the first release behind a lost marker (depth 29)
therefore does not fit the time of ``make formal``, and those events are
proved after a prelude instead.

2.4 SECDED RAM cores
--------------------

The proofs of section 2.3 run on the error-free cores. The SECDED cores
(``gsf_ram_1p_core`` and ``gsf_ram_2p_core`` over ``gsf_sram_1p_model`` and
``gsf_sram_2p_model``, with ``gsf_secded_enc`` and ``gsf_secded_dec``) are
proved to refine them in every configuration that the resequencer harness
instantiates. The wrappers ``gsf_ram_1p`` and ``gsf_ram_mirror_2p`` pass
every port straight to the core and are the same in both cases. The
configurations are given in this table.

========== ==================== ==== ===== ========= ======
Task       RAM                  Core Words Data bits Copies
========== ==================== ==== ===== ========= ======
``timer``  Loss timer RAM       1P   8     19        1
``flow``   Flow state RAM       1P   8     86        1
``window`` Window banks (four)  1P   128   19        1
``ready``  Ready RAM            2P   8     14        2
``end``    Run end RAM          2P   8     11        2
========== ==================== ==== ===== ========= ======

The miter ``formal/gsf_ram_1p_refine_fv.sv`` (``gsf_ram_2p_refine_fv.sv``
for two ports) drives a SECDED core and an error-free core from the same
free inputs, with scrub enable and reset free as well. Both arrays start
arbitrary, so unwritten words decode with any error, and the first cycle is
a reset. The error-free core is read as ``gsf_ram_1p_core_abstract``
(``FV_REFINE``), which leaves out its RAM read check. The properties are
given in this table.

================== ========================================================
Property           Meaning
================== ========================================================
``prop_rvalid``    Both cores raise ``rvalid`` in the same cycles
``prop_rdata``     A port read of a written word returns the word of the
                   error-free core, except a two-port read that met a write
                   to its address, where the error-free core returns
                   arbitrary data
``prop_rd_err``    Such a read raises neither ``rd_err_corr`` nor
                   ``rd_err_uncorr``
``prop_err``       An ``err_corr``, ``err_uncorr`` or ``err_repair`` pulse
                   follows only a read of a word never written
``prop_store``     A written word holds the code of the error-free word in
                   every copy
``prop_writeback`` No write-back is pending for a written word
``prop_read``      The last array read, port or scrub, matches the SECDED
                   core's own record of it
``prop_port``      The last port read matches the error-free core's record
================== ========================================================

The last four are invariants that make the set inductive. Reads are
compared at one probed address, which is free in the reset cycle and fixed
after it. The proof holds for every probe, so it holds for every word. Each
task runs ``smtbmc`` with yices in prove mode, which is k-induction at depth
2 and gives an unbounded result.

The ``code`` task (``formal/gsf_secded_fv.sv``) proves that decoding the code
of any word gives that word with no error flag, at 11, 14, 19 and 86 data
bits. The miters assume this lemma for the word read back. Without it the
induction of ``flow`` had not finished after 10 minutes.

Within the depth of a resequencer proof, every port read of an error-free
core returns a written word, or the RAM read check fails. For those reads a
SECDED core returns the same data in the same cycle with no read error, and
for all other cycles the error-free core may return any data. Whatever the
resequencer can see from the SECDED cores it can therefore see from the
error-free cores, so ``arrival``, ``order``, ``expiry`` and the two warm
tasks hold with the SECDED cores at their depths in section 2.3. The error
pulses drive only ``ecc_corr``, ``ecc_uncorr`` and ``ecc_repair``, which no
property reads.
This replaces the ``ecc`` task, which ran every property on the SECDED cores
with ``abc bmc3`` to depth 17. It took 431 s alone and reached its 1,500 s
time limit in a CI run, where step 16 was still open. ``reach_ecc`` still
shows that the SECDED cores in the harness reach a freed drop slot.

The refinement tasks gave the results in this table. The times come from
``make -C formal -j1`` over the six tasks, beside two other proof tasks.

========== ============== ===================== ====== =========
Task       Core           Engine                Result Wall time
========== ============== ===================== ====== =========
``timer``  1P, 8 x 19     smtbmc yices, depth 2 pass   22 s
``flow``   1P, 8 x 86     smtbmc yices, depth 2 pass   76 s
``window`` 1P, 128 x 19   smtbmc yices, depth 2 pass   12 s
``ready``  2P, 8 x 14 x 2 smtbmc yices, depth 2 pass   8 s
``end``    2P, 8 x 11 x 2 smtbmc yices, depth 2 pass   10 s
``code``   lemma          smtbmc yices, depth 1 pass   4 s
========== ============== ===================== ====== =========

Faults were planted in copies, which are not committed, to show that the
miters can fail. The miter copies were run as ``abc bmc3`` to depth 8, so
that every failure is a reachable trace and not a failed induction step, and
the lemma copy as its own task. The results are given in this table.

=================== ================================================================ ========= ====================================
Copy of             Change                                                           Task      Result
=================== ================================================================ ========= ====================================
``gsf_ram_1p_core`` Port write to its address no longer cancels a pending write-back ``timer`` fails at step 4 (``prop_writeback``)
``gsf_ram_2p_core`` Write-back set after a read that met a write                     ``ready`` fails at step 3 (``prop_writeback``)
Miter               No compared read returns all ones                                ``timer`` fails at step 2
``gsf_secded_fv``   Clean code word expected to flag a double error                  ``code``  fails at step 0
=================== ================================================================ ========= ====================================

In prove mode the two core copies pass the base case to depth 2 and fail
the induction step, as expected for a fault that takes more steps to reach.

2.5 Window clear
----------------

The ``clear`` task builds the resequencer with ``WINDOW_CLEAR`` = 1, as the
shipped builds are. Initialization then walks the 128 words of each of the
four window banks, and ``init_done`` rises at step 129. The harness marks a
bank word as cleared when its RAM port writes zero to it before ``init_done``.
The properties are given in this table.

====================== ======================================================
Property               Meaning
====================== ======================================================
``prop_clear_quiet``   No window bank is read before ``init_done``
``prop_clear_whole``   When ``init_done`` rises, every word of every window
                       bank has been written with zero
``prop_clear_walk``    Before ``init_done``, the cleared words of every bank
                       are exactly those below the walk position
                       (``u_rel.init_index_reg``)
``prop_clear_kept``    After ``init_done``, every word of every bank stays
                       cleared
====================== ======================================================

The last two are invariants that make the set inductive. The task runs
``smtbmc`` with yices in prove mode, which is k-induction at depth 2 and gives
an unbounded result, so it covers the whole walk at the full window depth and
every step after it. The RAM read check is left out of this task
(``FV_CLEAR``), because it would need invariants over the whole pipeline to
be inductive. Traffic after the clear, with the RAM read check, is proved in
the warm tasks (section 2.6), which start after the clear has run.

Faults were planted in copies, which are not committed, to show that the
task can fail. Without the ``prop_clear_walk`` assertion the induction step
fails. With the walk stopped one word early (``INIT_LAST`` of
``gsf_reseq_rel`` set to 126) the base case passes, because the fault shows
only at step 128, and the induction step fails on ``prop_clear_whole`` and
``prop_clear_kept``. Both copies were run once on the working tree before
commit 3e0381e, and each took 17 to 18 s.

The bounded ``clear`` task that this replaces ran to depth 132 in 671 to
1,180 s and was outside the CI list.

2.6 Proofs after a prelude
--------------------------

The warm tasks (``warm_arrival``, ``warm_order``, ``cross_arrival``,
``cross_order``, the three ``reach_warm`` runs and ``reach_cross``) start
from a state reached by a fixed prelude instead of from reset. With
``PRELUDE`` set, the harness replaces its free inputs by a script for the
first ``PRELUDE`` cycles after reset. The script starts flow 0 at sequence
2,045 (``START``) through ``seta`` and then offers the cells 2,047 and 0 on
link 0 in slots 0 and 1. Both are stored behind the missing sequences 2,045
and 2,046, and the first arms the flow's loss timer. The resequencer is
built with ``WINDOW_CLEAR`` = 1, so the prelude includes the whole window
clear. The ``cross`` tasks start flow 0 at 2,046 instead, so the gap (2,046
and 2,047) ends at the wrap and the held cells are 0 and 1. The harness
parameters of the warm tasks are given in this table.

============================== ===========================================
Parameter                      Value
============================== ===========================================
``CLEAR``                      1
``PRELUDE``                    138 cycles
``START``                      2,045, and 2,046 in the ``cross`` tasks
``LINKS``                      1
``NEAR``, ``TRAFFIC``          1 and flow 0, as in the ``expiry`` task
============================== ===========================================

The SymbiYosys script simulates the prelude on the proof netlist with the
Yosys ``sim`` command (``sim -n 139 -w``, of which the first cycle is the
reset) and keeps the final state as the initial state of the proof. Step 0
of a warm task therefore stands for step 139 of a run from reset, and the
free inputs take over there (``prop_prelude``). Every bit that the
simulation leaves unknown, such as a RAM word never written or a register
never loaded, becomes a free initial value, which only widens the set of
start states. The simulation runs with ``-assert``, so the properties of the
task also hold through the prelude.

The start state is one that the design reaches from reset, so no constraint
on it needs a proof of its own. The same prelude also runs from reset in the
Verilator run ``gsf_reseq_fv_warm`` (section 6), with every concurrent
assertion and 200,000 cycles of random traffic after it. That run uses the
start of 2,045 only. Each arrival task also assumes that the properties of
its order task held in earlier steps, and the other way round (section 1).
A property of either group that failed in the prelude would stop the
simulation of the task that asserts it, so neither task of a pair can pass
on a start state that violates the other's properties.

At step 0 the loss timer of flow 0 has expired, and its expiry issues at
step 1 unless a cell offered at step 0 takes that issue slot first. The
source can therefore send a missing cell before the expiry or after it, send
a held cell again as a duplicate, and stall the release and free ports at
any step. The depth of 16 reaches the events in this table, which the reach
runs measured.

=================================================== ===================== ====
Event                                               Reach task            Step
=================================================== ===================== ====
First lost marker released after the loss expiry    ``reach_warm_lost``   12
Held cell released behind its flow's lost marker    ``reach_warm_behind`` 14
Sequence 0 released after 2,047 (the wrap)          ``reach_warm_wrap``   15
Sequence 0 released behind a lost marker (cross)    ``reach_cross``       14
=================================================== ===================== ====

The last row is a run of the ``cross`` environment. Its goal is the
release of sequence 0 as a cell, after a lost marker of the same flow, so the
loss expiry and the wrap meet in one release run.

The warm tasks fix the gap, the wrap and the timer at two places in sequence
space and leave out other flows, the second link, stale, beyond-window and
foreign cells, and the arm port. The tasks from reset start flows at any
sequence and cover that traffic up to their own depth. In a trial on the
harness before commit 3e0381e, with two links and flows 0 and 1 after the
same prelude, the ``warm_order`` properties had cleared step 12 after 82 s of
solver time, against 139 s for all 16 steps of the narrow environment on
commit 4806aaf. In trials on the harness of commit 3e0381e, with two links
and flow 0 alone they cleared step 14 after 197 s, and with flows 0 and 1
over one link step 13 after 166 s. A wider warm task to depth 16 therefore
does not fit the aim of 450 s.

A fault was planted in a copy of ``gsf_reseq_rel``, which is not
committed, to show that the warm tasks reach faults that the proofs from
reset can't. With every release step inside a lossy stretch declared lost,
whether or not its cell is held (``step_lost = lossy_here``),
``warm_order`` on commit 3e0381e failed at step 14 on ``prop_lost_absent``
in 116 s. In its trace the source sends 2,045 one cycle before the expiry
is due, 2,045 is released in order, and the held 2,047 follows the lost
marker of 2,046 as a lost marker. The proofs from reset end before any lost
marker (``reach_lost`` at step 27).

The cycle at which the prelude ends depends on the pipeline timing. The
second cell is taken three cycles before the prelude ends. If an RTL change
delays it further, ``prop_prelude`` fails at step 0, and ``PRELUDE`` in the
task lines and the ``sim -n`` count must be moved together. The reach steps
then move as well.

3 Credit accounting
===================

3.1 Source credit table
-----------------------

The credit table runs with ``NODES`` = 4 and ``CLASSES`` = 2 (8 VOQs). The
aging and refresh times are free constants.

The VOQ manager side of the harness queues packets of 1 to 165 cells on any
VOQ, flushes any VOQ, and answers cursor reads in order after one cycle or
more with any cell count and next slot. Packet and flush events are held back
while the table's event queue has fewer than two free places, which the VOQ
manager's own rate ensures in the design. The transmit scheduler side keeps
the balance bitmap by the scheduler's rules (set by ``bal``, cleared by
``bal_clr`` or by a dequeue answer without ``cdq_rsp_more``). It picks a VOQ
that holds a cell, that was in the bitmap and had no frozen destination in
the cycle before (the scheduler registers both), and that was not picked in
the three cycles before. A pick finds a cell
(``cdq_real``) unless a flush of its VOQ came after it. The egress side
offers grants at or below the demand last requested for the VOQ, lagging it
by up to 255 cells, so late and repeated grants occur, and it offers FREEZE,
DONE and other entries for any peer and class, including peers outside the
build. ``ce_in`` is held until taken, and ``ce_out`` backpressure is free.

The harness copies the granted and used counts of every count word that the
table writes. Balance is granted less used in 15-bit modular order. The
properties are given in this table.

======================= =====================================================
Property                Meaning
======================= =====================================================
``prop_balance_sign``   Every written balance is zero or positive
``prop_send_balance``   A dequeue that sends a cell finds a positive balance
                        in the last word written for its VOQ, adds exactly
                        one to used and leaves granted alone
``prop_send_none``      A dequeue that finds its cells flushed changes
                        neither count
``prop_more``           ``cdq_rsp_more`` is set exactly when balance remains
``prop_bal_set``        ``bal`` is raised only with a positive balance
``prop_answered``       Every pick is answered three cycles later
RAM read check          Every port read returns a written word
======================= =====================================================

3.2 Egress credit scheduler
---------------------------

The egress scheduler runs with ``NODES`` = 4, ``CLASSES`` = 2 and
``EBUF_CELLS`` = 48, which gives 16 data slots and the 32-slot control pool.
The shaper rate and burst, the class weights and the refresh time are free
constants, and ``cfg_enable`` is free.

The environment plays the sources and the resequencer. It sends request,
return, FREEZE, STATE and DONE entries. A request asks for at most 192 cells
beyond the later of the grants taken and the cells used, with a free epoch.
A return gives up cells of the demand sent that were not yet used, so it
stands for the return of an aged balance as well as for that of a flush. It
carries the new used count and the given-up count modulo 2,048, and no cell
of its flow is sent in the same cycle. A cell arrives or is declared lost
only against balance, and an arrival only while a data slot is free. A
declared loss leaves the window in the same cycle, as the resequencer
signals it. Leaves and declared losses are raised only when ``leave_ready``
was high in the cycle before, as a release step is decided, and arrivals
have no backpressure. A cell leaves the window only after it was accounted, and
``space_cells`` frees only slots of cells that left. ``space_lost`` is tied
to 0.

FREEZE is sent for a peer with no flow in resync. From then on the source
sends no cell, request or return for that peer and drops every grant entry
of its flows. STATE entries follow, each with a free held flag and up to 255
cells of demand not used. DONE goes to a flow whose source has sent STATE,
once the flow's window is empty, with the next epoch, and no STATE follows
it. The drain of the
Interface Specification, section 7.8, is therefore complete when DONE is
sent. When the DONE is applied the harness starts the flow's counts from
zero, with the demand sent set to the demand that the last STATE reported as
not used (zero when it reported no state), and from then on the source takes
only grant entries of the new epoch.

The harness keeps per flow the grants taken, the demand sent, the cells
arrived, lost, left and given up, and the return point as the scheduler
applied it. It also keeps the occupied slots and a copy of every grant RAM
word written. Free data slots are 16 less the occupied slots. The
properties are given in this table.

========================== ==================================================
Property                   Meaning
========================== ==================================================
``prop_reserved_fit``      The sum over flows of reserved less accounted
                           never exceeds the free data slots
``prop_unreserved_fit``    Unreserved space plus that sum never exceeds the
                           free data slots, so unreserved space is never
                           overstated
``prop_unreserved_whole``  Unreserved space plus the sum taken with the RAM's
                           own accounted count, plus the space freed in the
                           cycle and the reservations released by the op in
                           S3 (both reach unreserved space one cycle later),
                           never falls below the free data slots, so no slot
                           is lost from the count
``prop_no_floor``          The unreserved update never clamps at zero or
                           overflows, so the space never goes negative
``prop_order``             Demand, reserved, granted and accounted stay in
                           that order in modular order
``prop_span``              Grants taken never run more than 64 cells past the
                           cells that left the window or were given up
``prop_agree``             The granted count is never older than the grants
                           the source took, and the accounted count never
                           newer than the cells the source used
``prop_grant_demand``      No grant entry taken passes the demand sent
``prop_reserve_whole``     Outside a return, the reserved count moves only
                           to the demand, so a reservation is whole
``prop_no_overflow``       No accounting pulse is lost in the arrival
                           register or the leave queue
``prop_grant_turn``        No source is granted twice ahead of another flow
                           of its class while that flow can be granted
                           (section 3.4)
``prop_reserve_turn``      No source reserves twice ahead of another flow of
                           its class while that flow needs a reservation
                           (section 3.4)
``prop_ghost``             The running sums equal the sums over flows
RAM read check             Every port read returns a written word (tasks
                           from reset only)
========================== ==================================================

The first three properties read two running sums (``ghost_seen_reg`` and
``ghost_ram_reg``) in place of the sums over the eight flows. Each moves by
the change of one flow's term in the cycle, and ``prop_ghost`` checks them
against the sums. From a constrained start a sum over eight free counts kept
the solver in step 1 for minutes.

The tasks from reset (``init_space``, ``init_counts``, ``init_turns`` and
``init_start``) assert every property and the start relations between
them. The other tasks start
from a constrained state (``FV_START``), in which no reset is
applied and the grant RAM core is ``formal/gsf_egr_sched_fv_ram.sv``, whose
words start equal to the harness copy. The first step is a quiet state: no
op in the scheduler pipeline, no accounting event, credit entry or grant
queued, no freed slot on its way, no reservation blocked and no DONE
waiting. Flows can be in resync, with or without a STATE applied. Step 0 of
these tasks is the start state, which meets the relations in this table.

================ ============================================================
Group            Relations
================ ============================================================
Pipeline         FIFO pointers equal, no RAM read, S3 space counts zero, the
                 shaper registers equal to their inputs, ``leave_ready``
                 high in this step and the one before
Space            Unreserved space plus the sum of reserved less accounted
                 equals the free data slots, the output copy equals the
                 counter, the running sums equal the sums
Control          Want bits equal those that ``gsf_esched_status`` gives for
                 each word, the bucket between 8 cells below zero (a bucket
                 below one credit only) and ``SHAPER_BURST`` + 8 cells, the
                 refresh timer at most ``REFRESH_TIME``, picker credits at
                 most the weight of the class served
Flow counts      Accounted equals cells arrived, lost and given up, demand not
                 newer than the demand sent, the given-up count and epoch
                 those of the harness, left less the harness count of cells
                 left between zero and the cells given up, granted at most
                 64 past left
Open flows       Granted is the later of the grants taken and the return
                 point, which is the last one applied
Frozen flows     Frozen in the word, the no-state mark and return point those
                 of the last STATE, or of FREEZE when none was sent
Occupancy        Occupied slots equal the cells in windows plus the freed
                 cells not yet counted
Properties       ``prop_order``, ``prop_span`` and ``prop_agree`` hold
================ ============================================================

The Verilator run of the harness asserts ``start_reached``, that every
quiet cycle meets these relations, and ``init_start`` asserts the same in
every step from reset to its depth, which includes the state that
initialization leaves (step 9). These checks support, but do not prove, that
every quiet state the design reaches meets the relations. The converse is
not proved either, so a failure from the start could be one that the design
never reaches. None was found. The proof tasks narrow
the start further: every count is below 64 and the demand sent below 256,
and the turn history is empty, which only lets the turn properties forget
passes made before the start.

Properties that read a sum over flows run as tasks of their own
(``FV_PROP``), and the eight that read none run together in ``flows``. With
every property asserted in one task, step 1 had not finished after two
minutes, because the solver takes the sums together with everything else.

3.3 Results
-----------

Each credit table property runs as a task of its own. The tasks gave the
results in this table, run on commit 8924285 with ``nice -n 10 sby -f
gsf_credit_tbl.sby <task>`` in ``formal/``, two at a time on the shared
machine.

================ ========================= ====== ===== ====== =========
Task             Property                  Engine Depth Result Wall time
================ ========================= ====== ===== ====== =========
``balance_sign`` ``prop_balance_sign``     bmc3   23    pass   215 s
``send_balance`` ``prop_send_balance``     bmc3   23    pass   25 s
``send_none``    ``prop_send_none``        bmc3   23    pass   46 s
``more``         ``prop_more``             bmc3   23    pass   31 s
``bal_set``      ``prop_bal_set``          bmc3   23    pass   6 s
``answered``     ``prop_answered``         bmc3   23    pass   6 s
================ ========================= ====== ===== ====== =========

They replace ``gsf_credit_tbl.bmc``, which asserted the six together to depth
22 in 316 s. In these tasks steps 0 to 22 took 210 s of solver time
at most (``balance_sign``), against 364 s for step 22 alone with all six
together (below).

The credit table reach runs gave the first step of each goal in this table.
The ``reach_grant``, ``reach_freeze`` and ``reach_aging`` rows were measured
on commit b5ff997 with ``nice -n 10`` at a load average of about 30, the
``reach_return`` row on commit 5753fe6 at a load average of about 22, where
the goal watches a return entry taken from the table's output, and the
others as described in section 5.

=============================== ================================== ==== =========
Task                            Goal                               Step Wall time
=============================== ================================== ==== =========
``gsf_credit_tbl.reach_return`` A return entry leaves the table   18   28 s
``gsf_credit_tbl.reach_bal``    ``bal`` raised for a VOQ           18   55 s
``gsf_credit_tbl.reach_send``   A cell sent against balance        22   60 s
``gsf_credit_tbl.reach_empty``  A cell sent that leaves no balance 22   48 s
``gsf_credit_tbl.reach_grant``  A grant raises a granted count     16   16 s
``gsf_credit_tbl.reach_freeze`` A FREEZE written to a count word   19   20 s
``gsf_credit_tbl.reach_aging``  First aging pass written           --   stopped
=============================== ================================== ==== =========

The credit table proof passes with the scheduler's registered pick rule of
section 3.1. With the earlier rule, in which a pick saw the
balance bitmap and frozen destinations of its own cycle and a VOQ could be
picked again after two cycles, the same task failed ``prop_balance_sign``,
``prop_send_balance`` and ``prop_more`` at step 21, the first step at
which a cell can be sent. That counterexample was replayed from its witness
file with the Yosys ``sim`` command, because ``yosys-smtbmc`` stops on a
witness mismatch for the harness memory ``asked_reg``, and for the same
reason SymbiYosys reports such a task as ``ERROR`` rather than ``FAIL``.
The count words it wrote for VOQ 4 are given in this table.

==== ========================================== ======= ====
Step Event                                      Granted Used
==== ========================================== ======= ====
18   ``bal`` raised, VOQ 4 picked               12      0
19   ``bal_clr`` raised, balance set to zero    24      24
21   Pick of step 18 answered with a cell       24      25
==== ========================================== ======= ====

The pick found a cell (``cdq_real``, no flush of the VOQ after it), so the
dequeue added one to a used count that the write of step 19 had already
raised to the granted count. The source of the write at step 19 was not
traced, so whether a deeper sequence under the registered rule leads to the
same state is open beyond depth 23. The earlier unbounded pass of this
harness did not check the property (section 1), and an ``abc pdr`` run was
stopped undecided after 940 s, so the task is bounded. The reach runs of
this table were made with the registered pick rule, which moves the first
cell sent from step 21 to step 22.

Depth 23 covers steps 0 to 22. The credit table proof therefore takes in the
first return entry (step 14), the first grant taken into a count word (step
16), the first ``bal`` (step 18), the first FREEZE (step 19) and the first
cell sent against balance, including one that leaves no balance (step 22),
so the send rules (``prop_send_balance``, ``prop_more`` on a sent cell) are
proved for the first cell sent. The error-free RAM core never flags an
uncorrectable read, so the rebuilt count word of the Interface
Specification, section 11.1, and the resync request it sends are not in the
traffic. ``reach_aging`` had cleared steps 0 to 20 without an aging pass
when it was stopped after 1,021 s, and it is not in the CI list. An aging pass needs a
grant, then the cells it covers sent or flushed, then the age time and a scan
visit, so aging lies beyond the proof as well. DONE and the resync state
entries are offered by the environment but no reach run measures them. A run
of ``gsf_credit_tbl.bmc`` to depth 24 on commit b5ff997 (``nice -n 10``, load
average about 30) cleared step 22 with no failure, so the properties hold
through the first cell sent, and was stopped in step 23. Steps 0 to 20 took
125 s of solver time, step 21 took 168 s and step 22 took 364 s, 684 s of wall
time in all. The ``.ci/run`` of commit 494b707 took 567 s for depth 22, so
depth 23 would take about twice that under CI load, past half of the 1,500 s
limit, so the combined task stayed at depth 22 until it was split.

The egress scheduler tasks gave the results in this table. They were run
with ``nice -n 10 sby -f gsf_egr_sched.sby <task>`` in ``formal/``, two at a
time on the shared machine, on commit 5a4785a, except ``ghost`` on commit
2fda950, ``init_counts`` on commit c41836a, and ``init_turns`` and
``init_start`` on commit d76cbab. The harness is the same for each task on
these commits. The wall time includes
up to a minute of Yosys elaboration.

==================== =============================== ====== ====== ===== ====== =========
Task                 Properties                      Start  Engine Depth Result Wall time
==================== =============================== ====== ====== ===== ====== =========
``init_space``       the five that read sums         reset  bmc3   19    pass   356 s
``init_counts``      six that read counts            reset  bmc3   19    pass   256 s
``init_turns``       the two turns                   reset  bmc3   19    pass   25 s
``init_start``       the start relations             reset  bmc3   12    pass   41 s
``reserved_fit``     ``prop_reserved_fit``           start  bmc3   4     pass   188 s
``unreserved_fit``   ``prop_unreserved_fit``         start  bmc3   4     pass   133 s
``unreserved_whole`` ``prop_unreserved_whole``       start  bmc3   4     pass   37 s
``no_floor``         ``prop_no_floor``               start  bmc3   4     pass   36 s
``ghost``            ``prop_ghost``                  start  bmc3   3     pass   282 s
``flows``            the other eight                 start  bmc3   4     pass   104 s
==================== =============================== ====== ====== ===== ====== =========

The tasks from reset keep the depth and the traffic of the earlier proof
(``FV_REQUESTS``), except ``init_start``, which is new. The environment sends request entries only, and
depth 19 covers initialization (``init_done`` rises at step 9) and ten steps
of requests and reservations. The earlier reach runs placed the first
reservation wait at step 17 and the first grant entry at step 22, so these
tasks check the wait and no grant entry. In runs with the whole environment
of section 3.2 (the harness of commit 5a4785a without ``FV_REQUESTS``), step
17 was still open after two minutes. In a run of the eight properties that
read no sum together with the start relations, on commit 5a4785a, step 18
was still open after 11 minutes, and with the two turns and the start
relations, on commit c41836a, after 5 minutes, so they are split in three.
``init_start`` asserts the start relations in every quiet step to depth 12,
which includes the state that initialization leaves (step 9). A run of it to
depth 19 on commit d76cbab had step 18 still open after four minutes.

The tasks from the constrained start reach the events in this table, which
gives the first step of each reach goal.

================= =========================================== ==== =========
Task              Goal                                        Step Wall time
================= =========================================== ==== =========
``reach_lost``    A declared loss accounted                   0    28 s
``reach_refresh`` A refresh op sends a grant entry            2    26 s
``reach_wait``    A reservation waits for space               3    30 s
``reach_grant``   A grant entry taken by its source           3    30 s
``reach_large``   A grant entry of more than one credit       3    28 s
``reach_return``  A return that gives up cells is applied     3    32 s
``reach_resync``  A DONE is applied, which ends a resync      3    33 s
``reach_regrant`` A grant entry of the new epoch after a DONE 8    38 s
================= =========================================== ==== =========

Depth 4 covers steps 0 to 3 from any start state, so the proof takes in a
declared loss, a refresh grant, a reservation that waits for space, the
first grant entry, a return and the DONE that ends a resync. A return or DONE applied
in step 3 reaches the grant RAM copy and the running sums in step 4 and
unreserved space in step 5, so its effect on the space counts, and every
grant of the new epoch (step 8), lie past the depth. They are checked by the
Verilator run (section 6), where 2,008 returns and 1,000 resyncs passed every
property. In runs to depth 6 on the uncommitted harness between commits
8a5ee74 and f029a56, step 4 of ``unreserved_whole`` was still open after
five minutes and step 5 of ``prop_order`` alone after 90 s, so a depth of 5
does not fit half of the task time limit under CI load.

``ghost`` stops at depth 3, because step 2 alone took about 200 s of solver
time. The running sums that the space tasks read in step 3 are therefore
checked against the sums over flows only by ``init_space`` (from reset) and
by the Verilator run.

Aging is a source event. The egress sees it as a return of the balance,
which the returns of the environment include, and its own periodic pass is
the refresh scan that ``reach_refresh`` reaches. The aging pass of the source
is not reached by the credit table proof (above).

The start tasks check the first four steps after any start state, and a
quiet state can fall anywhere in a run, as the 23,824 quiet cycles of the
Verilator run show. Steps that lie further from a quiet state are checked
only by the tasks from reset, within their depth and their traffic of
requests.

3.4 Turn order
--------------

While a flow waits, each other source of its class can be served at most
once per turn of the flow, by reservation or by grant, and a flow whose
window span can't take its smallest grant (one credit, or the rest of its
reservation) is skipped at its grant turn (Interface Specification, sections
7.3 and 7.4). The bound that ``top_reserve_order`` and
``top_ras_reserve_skip`` check for a jumbo flow rests on these two rules.
They are checked in three places:

* ``prop_grant_turn`` and ``prop_reserve_turn`` of the egress scheduler
  harness, proved in ``init_turns`` and ``flows`` (section 3.3) and run in
  its Verilator run (section 6). A flow can be granted, or needs a
  reservation, by the counts and frozen mark last written to the grant RAM
  for it, and only a grant or reservation op counts as a turn.
* The same rules as the concurrent assertions ``grant_turn`` and
  ``reserve_turn`` of the bound checker ``gsf_egr_sched_chk``, so they run in
  every unit and system test. Its cover point ``grant_span_skip`` is hit
  when a source is granted while another flow of its class holds reserved
  cells that its span rule stops.
* An unbounded proof of the picker (``gsf_esched_pick``) that serves both
  reservations and grants, in its own harness ``formal/gsf_esched_pick_fv.sv``
  with 4 sources, 2 classes, free candidates, enable and charges, and class
  weights that are free constants. ``prop_turn`` says that no source is
  picked twice ahead of a flow of its class that stayed a candidate, and
  ``prop_pick_cand`` that every pick is a candidate.

The scheduler links the picker to the rules. A flow is a grant candidate
exactly when the span rule admits its smallest grant in the word last
written for it, from the second cycle after that write. One grant op and one
reservation op are in flight at a time, so every pick sees the candidates
that the op ahead left. A flow that the span rule stops leaves the grant
candidates, and a source can then pass it any number of times until cells
leave its window. ``gsf_esched_pick.reach_skip`` finds the picker's side of
that case: a source picked a second time ahead of a flow that left the
candidates in between.

A bucket below one credit (``SHAPER_BURST`` below 8 with the shaper on) is
left out of ``prop_grant_turn`` and ``grant_turn``. The shaper then allows a
grant with a full bucket, but the grant is limited to the tokens held and
rounded down to whole credits, so a flow with more cells left than the
bucket holds gets no cells at its turn (section 8).

The reservation picker used to leave out every flow with an op in the
pipeline and started a reservation in any free slot. With that picker
``reserve_turn`` fired in ``top_ras_reserve_skip``, at node 0 in cycle 15,455
of the run, where a source reserved twice ahead of a waiting flow. The
picker now takes every flow that wants a reservation and starts one
reservation op at a time.

The turn tasks gave the results in this table.

============================== ================================= ====== ========= ====== =========
Task                           Goal                              Engine Depth     Result Wall time
============================== ================================= ====== ========= ====== =========
``gsf_esched_pick.pdr``        ``prop_turn``, ``prop_pick_cand`` pdr    unbounded pass   4 s
``gsf_esched_pick.reach_skip`` Second pass after a skip          bmc3   20        step 4 4 s
============================== ================================= ====== ========= ====== =========

With the picker's pointer update changed so that it stays on the picked
source, ``gsf_esched_pick.pdr`` fails at step 4 and the egress scheduler
harness fires ``reserve_turn`` in its Verilator run, so both checks see that
fault. The scheduler harness never reaches the span skip, because a skip
needs more than 56 cells granted and not yet out of the window, and its 16
data slots hold at most 32 (16 reserved and not accounted, 16 in windows).
The skip is reached in simulation. In a coverage run of
``top_ras_reserve_skip`` (``python3 scripts/run_tests.py --jobs 1 --coverage
--filter '^top_ras_reserve_skip$'``) the test counted 35 skipped turns of its
jumbo flow and ``grant_span_skip`` was hit 94 times, with ``grant_turn`` and
``reserve_turn`` quiet (Garryowen-SF Verification Plan, section 3.4).

4 VOQ lists
===========

4.1 Sizes and environment
-------------------------

The harness builds the VOQ manager with ``NODES`` = 4, ``CLASSES`` = 2,
``LINKS`` = 2, ``IBUF_CELLS`` = 20 and ``CTRL_SLOTS`` = 4, so 16 data slots
(indices 4 to 19) pass through the free list and the VOQ lists, and 4 control
slots (indices 0 to 3) pass through the control pool. ``CTRL_SLOTS`` is a
parameter of ``gsf_voq_mgr`` and ``gsf_voq_free`` that only the harness sets.
Its default is the shipped pool of 32 slots. The pool is cut to 4 slots
because initialization walks every buffer word. With 48 words traffic started
at step 49, and no proof that could finish reached an empty free list. With
20 words traffic starts at step 21. The control pool takes no part in the VOQ
lists.

The segmenter side of the harness takes at most one slot per cycle from the
free FIFO and offers that slot's link entry in the next cycle. A cell that is
not the last of its packet names the slot behind it in the FIFO
(``free_second_slot``) as its next pointer, as the segmenter does. Packets of
one or two cells go to a free choice of VOQ and are spliced or dropped. A
finished packet waits in one register for its splice or drop while the next
packet takes slots. The scheduler dequeues any VOQ but never the same VOQ in
two consecutive cycles. Flushes take any VOQ. Each link transmitter releases
a sent data slot or a control slot taken from the pool, and the peer
controller takes control slots. Requests are held until taken. Admission
requests are free, and the request cursor and indirect access are not used.
Splices and flushes wait in the manager's request buffers, so the shadow
model applies them when the manager issues them, with the buffered chain, and
not at the port handshake.

The load tasks are defined with ``FV_LOAD``, the number of slots loaded. They
fix the inputs of the first steps after initialization: the segmenter takes
that many slots, one per cycle where the manager allows it, into two-cell
packets on VOQs 0, 1, 2, 0, 5, 1, 7 and 0 in turn, and nothing is dequeued,
flushed, released, admitted or taken from the control pool until the last of
them is popped. A load of all 16 slots also requests a flush of VOQ 1 with
its fifteenth slot, so that the flushed chain is walked back while the free
list is empty. Every input is free from then on. The loaded state is reached
from reset inside the same run, and every property is asserted in the load
steps as well, so the free steps start from a state that the design reaches
and no further constraint needs to be justified. Because the load is fixed,
the solver gets its steps as constants, and the free steps that follow cost
about as much as the same number of steps of traffic after initialization.
The last packets taken are still on their way to their lists when the free
steps start. The three starting points are given in this table.

============== ======== ========================================================
Task           Loaded   Free steps start with
============== ======== ========================================================
``bmc``        none     every data slot in the free list (step 21)
``bmc_load12`` 12 slots 4 data slots in the free list, and 4, 4, 2 and 2
                        slots taken for VOQs 0, 1, 2 and 5
``bmc_load16`` 16 slots an empty free list, a flush of VOQ 1 requested, and
                        6, 4, 2, 2 and 2 slots taken for VOQs 0, 1, 2, 5
                        and 7
============== ======== ========================================================

4.2 Properties
--------------

Every slot has one owner in the shadow model (free, segmenter chain, VOQ
list, sent, control pool, control in use), and every VOQ keeps its slots in
list order. A slot becomes free in the shadow when it is released, dropped or
flushed, before the manager has walked it back. A second shadow bit marks the
slots that the free FIFO holds (RAM, read in flight or prefetched), set when
the FIFO takes a push and cleared when the segmenter pops the slot. The
properties are given in this table.

====================== ======================================================
Property               Meaning
====================== ======================================================
``prop_free_pop``      The free FIFO gives only data slots that are free
                       and in the FIFO
``prop_pool_pop``      The control pool gives only control slots in the pool
``prop_deq_head``      A dequeue returns the head of its VOQ
``prop_deq_count``     ``deq_cnt_more`` is set exactly when cells remain
``prop_state_write``   Every VOQ state write carries the count, head and
                       tail of the list after its operation, and no other
                       write occurs
``prop_free_count``    ``free_count`` never exceeds the free slots
``prop_free_push``     A slot pushed into the free FIFO is free and not
                       already in it, so no slot is listed twice
``prop_free_listed``   ``free_count`` equals the slots pushed and not
                       popped, so the FIFO loses none
``prop_free_whole``    When no release is held, no walk runs, no drop is
                       buffered and no operation is in the state pipeline,
                       ``free_count`` equals the free slots, so no freed
                       slot is lost on its way back
RAM read check         Every port read returns a written word
====================== ======================================================

Together these state that every data slot is in exactly one place (free
list, a segmenter chain, a VOQ list, sent, or on its way back to the free
list), with nothing lost or duplicated. All three proof tasks assert every
property.

4.3 Results
-----------

Each proof is bounded and runs ``abc bmc3``. Each reach task runs to the
depth of the proof with the same start, except ``reach_empty``, which runs to
depth 50. The reach tasks gave the first steps in this table.

============================= ====================================== ========= ====
Reach task                    Goal                                   Start     Step
============================= ====================================== ========= ====
``reach_release``             sent data slot released                reset     28
``reach_push``                slot returned to the free FIFO         reset     29
``reach_flush``               flush done with cells                  reset     30
``reach_deq``                 dequeue of a cell                      reset     31
``reach_empty``               free list empty                        reset     44
``reach_load12_empty``        free list empty                        12 loaded 46
``reach_load16_empty``        free list empty                        16 loaded 49
``reach_load16_refill``       slot returned after the list ran empty 16 loaded 51
``reach_load16_flush_return`` flushed slot returned after the list   16 loaded 53
                              ran empty
``reach_load16_retake``       slot popped again after the list ran   16 loaded 54
                              empty
``reach_load16_deq_remove``   flush held inside a packet, done by    16 loaded 55
                              the dequeue of its last cell
============================= ====================================== ========= ====

The proofs gave the results in this table. Each task was run on commit
d221a08 with ``nice -n 10 make -C formal gsf_voq_mgr.<task>``, one task at a
time with no other proof beside it, on the shared 8-core machine at a load
average of 9 to 12.

================ ========= ===== ================================================ ====== =========
Task             Start     Depth Reaches                                          Result Wall time
================ ========= ===== ================================================ ====== =========
``bmc``          reset     33    full free list, first release, return, flush and pass   101 s
                                 dequeue (12 steps of traffic)
``bmc_load12``   12 loaded 47    the free list running empty under free traffic   pass   19 s
``bmc_load16``   16 loaded 56    empty free list, first return to it, flushed     pass   35 s
                                 chain walked back into it, slot taken again,
                                 held flush done by a dequeue
================ ========= ===== ================================================ ====== =========

The reach tasks took 8 to 18 s each in the same runs. The same three proofs
took 67 s, 19 s and 46 s on commit a9fbb4a at a load average of 6 to 11, and
96 s, 37 s and 69 s on commit 5fa1e60 at about 12, run the same way with the
same harness logic. Each further step of free traffic costs two to four times
the one before. In ``bmc`` step 32 alone took 42 to 65 s of solver time and
step 31 took 9 to 15 s, so a deeper proof from reset does not fit the time of
``make formal``, and the two loads reach the empty free list after fewer free
steps. An empty free list reached from reset (``reach_empty``, step 44) lies
11 steps past the depth of ``bmc``, so that task is not in the CI list.

A load onto free VOQ choices was tried first. With 12 slots loaded its step
46 alone took 75 s of solver time, against 2 s with the fixed load. Before
the flush of VOQ 1 was added to the full load, a flushed chain came back to
the empty list at step 56 at the earliest, and step 56 of ``bmc_load16``
alone took 161 s of solver time.

The proof assertions were checked for hiding as in section 1, with a false
property added to a copy of the harness of commit a9fbb4a, both to the
assumption and to the assertions. ``bmc`` with "no dequeue returns a cell" failed at step 31, and
``bmc_load16`` with "no flushed slot comes back to an empty list" failed at
step 53, the steps of ``reach_deq`` and ``reach_load16_flush_return``.

The Verilator run of the harness (section 6) covers long runs of traffic in
which the free list runs empty and fills again to all 16 data slots.

No unbounded proof was found for this unit. An ``abc pdr`` run of the
harness from reset with the properties of ``bmc`` (commit be5cd5f, ``mode
prove``, ``timeout 900``) was stopped undecided by its time limit at frame
35. A k-induction would need the state RAM, link RAM, free FIFO and chain
walker contents written as invariants against the shadow model, and none
was written.

5 Running
=========

``make formal`` runs the tasks of sections 2 to 4 and the four Verilator
runs of section 6 in parallel (``make -j`` with one job per core) and is part
of ``make ci``. A single task runs as ``make -C formal gsf_reseq.order``, and
a task outside the CI list as ``sby -f gsf_voq_mgr.sby reach_empty`` in
``formal/``. The tasks left out of the CI list are given in this table.

============================== ================================================
Task                           Reason
============================== ================================================
``gsf_voq_mgr.reach_empty``    Goal at step 44, past the depth of ``bmc``
                               (section 4.3)
``gsf_credit_tbl.reach_aging`` Goal not reached through step 20 (section 3.3)
``gsf_reseq.reach_wrap_one``   Same step as ``reach_wrap`` (section 2.3)
``gsf_reseq.reach_lost_one``   Same step as ``reach_lost`` (section 2.3)
============================== ================================================

Outputs go to ``build/formal``, and every task appends its result and wall
time to ``build/formal/times.txt``.

Every task has a time limit of 1,500 s, and its wall time counts the Yosys
elaboration. The task times of this release were measured twice on an
8-core machine. The first column comes from ``make formal`` on commit
9fe11b6, which took about 15 minutes with one job per core while a few unit
tests ran beside it. The second comes from the ``.ci/run`` of commit
3f947dc on a clean clone, beside the tests, the mutants, lint and
elaboration, at a load average of 18 to 25, where ``make formal`` took
963 s and passed every task. ``make ci`` runs the proofs at the priority of
the test runner and the other parts at nice 10. The results are given in
this table, with the longest task in CI first.

========================================= ============= ===========
Task                                      ``-j8`` alone ``.ci/run``
========================================= ============= ===========
``gsf_egr_sched.init_space``              470 s         652 s
``gsf_egr_sched.ghost``                   374 s         533 s
``gsf_egr_sched.init_counts``             324 s         497 s
``gsf_reseq.warm_order``                  292 s         429 s
``gsf_egr_sched.reserved_fit``            261 s         384 s
``gsf_reseq.cross_arrival``               262 s         360 s
``gsf_reseq.warm_arrival``                250 s         352 s
``gsf_reseq.cross_order``                 226 s         311 s
``gsf_egr_sched.unreserved_fit``          228 s         289 s
``gsf_credit_tbl.balance_sign``           128 s         244 s
``gsf_voq_mgr.bmc``                       126 s         219 s
``gsf_egr_sched.flows``                   176 s         218 s
``gsf_reseq.arrival``                     122 s         188 s
``gsf_reseq.order``                       120 s         175 s
``gsf_reseq.expiry``                      75 s          103 s
``gsf_credit_tbl.send_none``              41 s          101 s
``gsf_egr_sched.unreserved_whole``        68 s          85 s
``gsf_egr_sched.reach_regrant``           42 s          76 s
``gsf_egr_sched.init_start``              46 s          75 s
``gsf_reseq.reach_lost``                  45 s          74 s
``gsf_credit_tbl.send_balance``           39 s          74 s
``gsf_voq_mgr.bmc_load16``                47 s          72 s
``gsf_egr_sched.no_floor``                63 s          71 s
``gsf_egr_sched.reach_large``             49 s          70 s
``gsf_egr_sched.reach_lost``              52 s          65 s
``gsf_egr_sched.reach_wait``              56 s          60 s
``gsf_egr_sched.reach_grant``             49 s          58 s
``gsf_egr_sched.reach_resync``            43 s          58 s
``gsf_egr_sched.reach_return``            45 s          56 s
``gsf_reseq.reach_cross``                 42 s          53 s
``gsf_egr_sched.reach_refresh``           40 s          50 s
``gsf_reseq.reach_warm_wrap``             42 s          49 s
``gsf_egr_sched.init_turns``              33 s          47 s
``gsf_reseq.reach_warm_behind``           38 s          46 s
``gsf_reseq.reach_ecc``                   38 s          46 s
``gsf_reseq.reach_warm_lost``             33 s          44 s
``gsf_credit_tbl.more``                   20 s          44 s
``gsf_reseq.reach_behind``                27 s          40 s
``gsf_credit_tbl.reach_send``             18 s          40 s
``gsf_reseq.reach_wrap``                  26 s          38 s
``gsf_voq_mgr.bmc_load12``                28 s          38 s
``gsf_reseq.clear``                       39 s          37 s
``gsf_credit_tbl.reach_empty``            16 s          32 s
``gsf_reseq.reach_free``                  28 s          30 s
``gsf_credit_tbl.reach_bal``              13 s          23 s
``gsf_ram_refine.flow``                   12 s          21 s
``gsf_voq_mgr.reach_push``                11 s          18 s
``gsf_voq_mgr.reach_load12_empty``        11 s          17 s
``gsf_credit_tbl.answered``               7 s           17 s
``gsf_voq_mgr.reach_flush``               13 s          16 s
``gsf_voq_mgr.reach_release``             11 s          16 s
``gsf_credit_tbl.bal_set``                7 s           16 s
``gsf_voq_mgr.reach_deq``                 11 s          15 s
``gsf_voq_mgr.reach_load16_empty``        10 s          15 s
``gsf_voq_mgr.reach_load16_refill``       10 s          15 s
``gsf_voq_mgr.reach_load16_deq_remove``   10 s          15 s
``gsf_voq_mgr.reach_load16_flush_return`` 9 s           14 s
``gsf_voq_mgr.reach_load16_retake``       10 s          14 s
``gsf_credit_tbl.reach_return``           6 s           14 s
``gsf_credit_tbl.reach_freeze``           8 s           12 s
``gsf_credit_tbl.reach_grant``            7 s           11 s
``gsf_ram_refine.timer``                  3 s           4 s
``gsf_ram_refine.window``                 2 s           3 s
``gsf_ram_refine.ready``                  2 s           2 s
``gsf_ram_refine.code``                   1 s           2 s
``gsf_ram_refine.end``                    1 s           2 s
``gsf_esched_pick.pdr``                   1 s           1 s
``gsf_esched_pick.reach_skip``            0 s           1 s
========================================= ============= ===========

Every task stayed under half of its limit in that run, the longest being
``gsf_egr_sched.init_space`` at 652 s. In the
``.ci/run`` of commit a4fea53, the same proofs with the formal part at nice
10 beside the mutants, six resequencer tasks took 755 to 891 s
(``warm_order`` the longest), more than half of their limit, which is why
the proofs now run at the test runner's priority. ``abc bmc3`` with
CaDiCaL (``-c``) or Glucose (``-g``) was slower than its default solver on
the VOQ proof of an earlier release. From the constrained start of section
3.2 the egress properties are far cheaper one at a time than together, so
each runs as a task of its own.

The RAM read check became unclocked with the refinement proofs, so that it
also covers the last step of each bounded run. That costs time. Run side by
side, ``gsf_credit_tbl.bmc`` took 110 s with the clocked check and 178 s
with the unclocked one, and ``gsf_egr_sched.bmc`` took 140 s and 195 s. Only
the resequencer tasks need the last step covered, for the argument of
section 2.4, so only they define ``FV_READ_SAME_STEP``, and the credit table,
egress scheduler and VOQ harnesses check the read one step later. The task
times above were measured with the unclocked check in every harness.

Every harness connects each port of its unit by name and drives the unit
through its port list alone. The harnesses also read signals inside their
unit, which are given in this table. The resequencer harness reads its own
for the window clear properties only, but every resequencer task and its
Verilator run elaborate them, so a renamed window bank fails all of them.

=================== ==========================================================
Harness             Internal signals read
=================== ==========================================================
``gsf_reseq``       ``u_rel.g_bank[0..3].u_window_ram`` ports ``req``,
                    ``we``, ``addr`` and ``wdata``, and
                    ``u_rel.init_index_reg``
``gsf_credit_tbl``  ``wr_req``, ``wr_addr``, ``wr_cnt``,
                    ``u_src.evq_count_reg``
``gsf_egr_sched``   ``write_req``, ``write_flow``, ``write_word``,
                    ``grant_out``, ``s2_valid_reg`` and the other S2 op
                    registers, ``unreserved_floor``, ``unreserved_sum``,
                    ``space_cells``, ``space_cells_reg``,
                    ``last_release_reg``, ``queue_overflow``, and for the
                    start relations every register named in section 3.2,
                    the FIFO and event queue registers, the picker
                    ``cur_reg`` and ``credits_reg``, and the grant RAM core
                    array
``gsf_voq_mgr``     ``st_wr_req``, ``st_wr_addr``, ``st_wr_word``,
                    ``s0_spl``, ``s0_flush``, ``spl_q_head``,
                    ``spl_q_tail``, ``spl_q_cells``, ``spl_q_voq``,
                    ``flush_voq_held``, ``drop_empty``, ``deq_remove``,
                    ``s1_valid_reg``,
                    ``s2_valid_reg``, ``s3_valid_reg``,
                    ``u_free.push_go``, ``u_free.push_slot``,
                    ``u_free.push_grant_idx``, ``u_free.hold_valid_reg``,
                    ``u_link.u_drop_walk.active_reg``,
                    ``u_link.u_flush_walk.active_reg``
=================== ==========================================================

6 Verilator runs
================

Each harness also runs in Verilator from random initial state and random RAM
contents, for 200,000 cycles on a fixed seed, with the properties as
concurrent assertions and the unit's bound checker. The testbench fails when
an assertion fires, when the watchdog expires, or when too little traffic was
seen. The resequencer run keeps ``WINDOW_CLEAR`` at 0, so its clear
assertions other than ``clear_quiet`` are never armed there. The VOQ run
alternates phases of 1,024 cycles (filling with few dequeues, two mixed
phases, then draining with no new packets) and also fails unless its free list
runs empty and fills again to all 16 data slots at least ten times each. The
picker harness of section 3.4 has no run of its own, because its rule runs as
``grant_turn`` and ``reserve_turn`` of the bound checker. The egress
scheduler run alternates 1,536 cycles of traffic with 512 cycles that bring
no new demand, return or FREEZE, in which resyncs end and the unit drains.
It fails unless it sees at least 100 returns and 100 resyncs, 10 refresh
grants and 1,000 quiet cycles, and ``start_reached`` checks every quiet cycle
against the start relations of section 3.2. The runs gave the results in this
table. They were made on the harnesses of commit b5ff997, the egress
scheduler run on commit 0d8b81a and the VOQ run on commit d221a08, with
``make -C formal <harness>`` at ``nice -n 10``.

===================== ===================================================== ====== =========
Harness               Traffic seen                                          Result Wall time
===================== ===================================================== ====== =========
``gsf_reseq_fv``      11,280 releases, 102,935 lost markers, 3,980 drops    pass   25 s
``gsf_reseq_fv_warm`` 9,110 releases, 2,407 lost markers, 5,559 drops       pass   23 s
``gsf_credit_tbl_fv`` 30,108 cells sent, 72 balances emptied, 2,330 returns pass   41 s
``gsf_egr_sched_fv``  2,312 grant entries, 1,646 reservation waits,         pass   26 s
                      2,008 returns, 1,000 resyncs, 287 refresh grants,
                      23,824 quiet cycles
``gsf_voq_mgr_fv``    18,808 dequeues, 1,276 flushes, 43 empty free lists   pass   14 s
===================== ===================================================== ====== =========

The second resequencer run, ``gsf_reseq_fv_warm``, takes the parameters of
the warm tasks (section 2.6). It runs the prelude and the whole window clear
from reset with every assertion armed, followed by random traffic on flow 0
over one link. ``make -C formal gsf_reseq_fv`` runs both, and the two
resequencer rows come from that command on commit 55e6a25.

7 Mutant equivalence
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
M21     proved equivalent (30 partitions) 15 s
M24     proved equivalent (30 partitions) 12 s
======= ================================= ===========

The same run on M06, which changes the query condition of the same file,
fails (the wrapper output is not equivalent, 9 s), so the wrapper does
observe a real fault of this file. These runs are not part of ``make
formal``.

8 What the proofs leave out
===========================

The proofs leave out the following:

* the resequencer with every flow and both links active beyond step 17,
  and in the ``expiry`` task beyond step 19. From reset, the release of
  sequence 0 after the wrap, the loss expiry and every release behind a
  lost marker fall later and are reached by the reach runs only (section
  2.3)
* the wrap, the loss expiry and the release behind a lost marker with more
  than one flow or link, or at any place in sequence space other than the
  two that the preludes set up (section 2.6)
* loss timeouts other than 2 cycles
* a change of a flow's next expected sequence after its first cell (the
  resync case of ``seta``)
* SECDED errors in written words, with their correction, write-back and
  mirror repair. The refinement proofs of section 2.4 take in scrub reads
  and write-backs only of unwritten words, which start arbitrary, and only
  the RAM configurations of the resequencer
* the SRAM macro tiles (``GSF_SRAM_MACROS``), because the refinement proofs
  read the behavioral models
* traffic after the clearing of the window banks from any start other than
  the prelude of section 2.6, and the RAM read check during the clearing
  (section 2.5)
* a second reset
* in the egress credit scheduler, any step more than three past a quiet
  state, and so the effect of a return or DONE on the space counts and every
  grant of a new epoch, the running sums in step 3 of the start tasks, which
  ``ghost`` checks to step 2 only, and any traffic other than requests in
  the proof from reset (section 3.3)
* in the egress credit scheduler, cells in flight. A cell arrives or is
  declared lost in the cycle that its source sends it, so no return
  overtakes a cell and the drain of a resync has ended when the source
  freezes
* in the egress credit scheduler, ``space_lost`` and cells accepted past
  their reservation, so the two guard slots of the Interface Specification,
  section 11.3, are never drawn on, and a state reached only with a count of
  64 or more
* in the egress credit scheduler, the window span rule, which 16 data slots
  never bring into play. The turn rules rest there on the picker proof and on
  the Verilator assertions (section 3.4)
* a shaper bucket below 8 cells, in which a flow with more cells left than
  the bucket holds is never granted. The turn properties leave that setting
  out, and no test uses it
* the credit table beyond step 22, and so every aging pass (section 3.3),
  any unbounded result for that unit, and the count word rebuilt after an
  uncorrectable read
* in the credit table, the contents of requests and returns and the demand
  computed by the request cursor, because cursor answers are free, and the
  epochs of credit entries
* in the VOQ manager, traffic from reset past step 32 (12 steps of
  traffic), an empty free list other than after the two fixed loads of
  section 4.1, a free list filled again to all 16 data slots, the shipped
  control pool of 32 slots, any unbounded result, and the request cursor,
  indirect access, admission thresholds and packets of more than two cells
* the interaction of the units, which the system tests cover
