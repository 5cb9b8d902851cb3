=================================
Garryowen-SF Synthesis and Timing
=================================

Both builds are synthesized in the stock OpenROAD flow for IHP SG13G2 with
the PDK's SRAM macros, and the synthesized netlist is timed at the slow and
fast corners at the 64 MHz core clock. The same flow settings
(``syn/config.mk``) and constraints (``syn/gsf.sdc``) are meant for the
later layout run.

1 Flow
======

``make synth BUILD=small`` or ``make synth BUILD=large`` (small is the
default) runs three steps with their outputs under
``build/synth/<build>``:

1. The synthesis step of the OpenROAD flow (``make synth`` in
   ``$FLOW_HOME``, platform ``ihp-sg13g2``) with ``syn/config.mk``. Yosys
   reads the RTL through slang, flattens the design and maps it with the
   flow's own ``abc`` script. Three cores are given to the flow.
2. Pre-layout timing (``syn/sta.tcl``) in OpenROAD on the synthesized
   design, with the Liberty files of the standard cells and the macros at
   both corners.
3. ``syn/report.py``, which prints the figures of section 3 and writes them
   to ``summary.txt``.

The settings of ``syn/config.mk`` that shape synthesis are given in this
table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
   * - ``SYNTH_ARGS``
     - ``-noabc``, so the coarse synthesis skips ``abc`` and only the
       flow's mapping pass runs it
   * - ``VERILOG_DEFINES``
     - ``-DGSF_SRAM_MACROS``, which builds every RAM wrapper from SG13G2
       macros
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4,096
   * - ``CORNERS``
     - ``slow fast``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_GDS``, ``ADDITIONAL_*_LIBS``
     - Every macro in the wrappers' table (``gsf_sram_macros.vh``), at the
       slow, typical and fast corners
   * - ``TMPDIR``
     - ``/tmp``, because ``abc`` hangs on a long temporary path

The macros' ``A_DLY`` and ``B_DLY`` inputs are tied to 1 in
``gsf_sram_1p_macro`` and ``gsf_sram_2p_macro``. Every RAM wrapper is
built from macros, and only small arrays (FIFOs and the transmit
scheduler's descriptor buffer) are left to Yosys as flops. The flow refuses
an inferred array over 4,096 bits, and its check passed in both builds.

The reports that the target reads are given in this table, all under
``build/synth/<build>/reports/ihp-sg13g2/gsf_<build>/base``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``synth_stat.txt``
     - Yosys cell statistics of the mapped netlist
   * - ``gsf_timing.txt``
     - Worst slack, total negative slack and failing endpoints per corner
       and check
   * - ``gsf_worst_paths.txt``
     - Failing setup paths at the slow corner, up to ten registers per unit,
       with start, end, slack and logic levels
   * - ``gsf_setup_<corner>.rpt``, ``gsf_hold_<corner>.rpt``
     - Full reports of the worst paths

``make synth`` fails when a flow step fails, when a report or one of its
sections is missing, when a report line cannot be parsed, or when the small
build holds more than 24,000 flop bits. Negative slack is reported and does
not fail the target.

2 Constraints
=============

The constraints in ``syn/gsf.sdc`` are given in this table. Every port
delay is relative to ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Constraint
     - Value
   * - Clock period (``clk``)
     - 15.625 ns (64 MHz)
   * - Clock uncertainty, setup and hold
     - 0.300 ns and 0.100 ns
   * - Clock transition
     - 0.150 ns, ideal clock network
   * - Input delay on every input except ``clk``, maximum and minimum
     - 3.906 ns (25%) and 0.781 ns (5%)
   * - Output delay on every output, maximum and minimum
     - 3.906 ns (25%) and 0.781 ns (5%)
   * - Input driver
     - ``sg13g2_buf_4``
   * - Output load
     - 6 fF

Before placement only data paths are timed. The synchronous reset
``rst_n`` reaches every control flop through an unbuffered net, which the
layout flow buffers, so its slew in the synthesized netlist means nothing.
The pre-layout run therefore sets ``GSF_PRE_LAYOUT``, and the SDC then
declares the paths from ``rst_n`` false. A layout run does not set it and
times ``rst_n`` like every other input.

The corners are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Corner
     - Standard cells
     - SRAM macros
   * - Slow
     - ``sg13g2_stdcell_slow_1p08V_125C``
     - ``*_slow_1p08V_125C``
   * - Fast
     - ``sg13g2_stdcell_fast_1p32V_m40C``
     - ``*_fast_1p32V_m55C``

3 Results
=========

3.1 Figures
-----------

The figures of both builds are given in this table, each with the target
that measures it and the commit of the RTL it was measured on. Commit
219769a holds the changes of 910e1a4 together with the egress buffer in four
banks by half and slot parity, the control cell shed at the link receivers
and the three-cycle peer choice of the peer controller. Commit
910e1a4 holds the one-stage credit table update with the fanout changes of
section 4.3 and the per-link answer registers of section 4.4, and it is
otherwise the RTL of commit 24ffa75. Commit 6179417 holds the two-stage
credit table update of section 4.3 instead. Commit 80c6963 holds the CRC updates as constant masks, the
five-stage resequencer, reassembly at one cell per cycle, the split credit
table and the resync units, but not yet the control cell queues at the link
receivers. The large build was run on commits 219769a and afbfed3. The small build's
flop bits are held against the requirement's limit of 24,000 bits as counted
by Yosys. A flop bit is one flip-flop cell (``sg13g2_*df*``) in
``synth_stat.txt``.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Figure
     - Small build (219769a)
     - Large build (219769a)
     - Small build (910e1a4)
     - Small build (6179417)
     - Small build (80c6963)
     - Large build (afbfed3)
   * - Target
     - ``make synth BUILD=small``
     - ``make synth BUILD=large``
     - ``make synth BUILD=small``
     - ``make synth BUILD=small``
     - ``make synth BUILD=small``
     - ``make synth BUILD=large``
   * - Flop bits (limit 24,000 for the small build)
     - 20,015
     - 29,499
     - 19,261
     - 19,447
     - 18,746
     - 26,429
   * - Cells
     - 278,029
     - 420,351
     - 265,775
     - 270,302
     - 271,159
     - 390,927
   * - SRAM macros
     - 80
     - 113
     - 72
     - 72
     - 72
     - 104
   * - Worst setup slack, slow corner (ns)
     - -39.859 (5,844 failing endpoints)
     - -43.325 (13,016 failing endpoints)
     - -13.210 (3,479 failing endpoints)
     - -24.245 (2,502 failing endpoints)
     - -25.314 (4,229 failing endpoints)
     - -35.369 (15,188 failing endpoints)
   * - Worst hold slack, slow corner (ns)
     - -0.634 (2,627 failing endpoints)
     - -0.607 (2,828 failing endpoints)
     - -0.648 (2,103 failing endpoints)
     - -0.595 (2,080 failing endpoints)
     - -0.634 (2,123 failing endpoints)
     - -0.620 (2,308 failing endpoints)
   * - Worst setup slack, fast corner (ns)
     - -8.156 (1,010 failing endpoints)
     - -11.744 (3,880 failing endpoints)
     - 2.312 (none failing)
     - -1.776 (59 failing endpoints)
     - -1.986 (83 failing endpoints)
     - -6.541 (2,906 failing endpoints)
   * - Worst hold slack, fast corner (ns)
     - -0.286 (3,074 failing endpoints)
     - -0.271 (3,576 failing endpoints)
     - -0.293 (2,532 failing endpoints)
     - -0.266 (2,503 failing endpoints)
     - -0.286 (2,535 failing endpoints)
     - -0.280 (3,113 failing endpoints)

On commit 219769a the worst small-build path (-39.859 ns, 34 levels) starts
at a link receiver's write-pending flop (``l_pend_reg``) and runs through the
receiver's half select and the egress buffer's bank write arbitration into a
bank address. About 9 ns of it is logic. The rest is the slew of two
unbuffered nets, the half select of the receiver's 256-bit write data
(229 loads, 11.4 ns) and a bank's write-data select (237 loads, 30.1 ns).
The same nets put the other receivers' buffer and state flops between
-3.3 and -37.1 ns. The four banks add the slot parity to the bank decode of
every receiver write, and the eight extra macros come from splitting each
half of the buffer in two. Outside the receivers and the egress buffer the
worst paths are those of commit 910e1a4 (``s_axis_tready`` -10.990 ns from
``u_seg.in_pkt_reg``, the ingress buffer -4.936 ns, the egress scheduler
-3.509 ns).

On commit 219769a the worst large-build path (-43.325 ns, 40 levels) runs
from a link state flop (``u_regs.gen_link[5].u_health.state[2]``) to
``s_axis_tready``, and the paths from that flop into the segmenter, the
ingress buffer data pins and the VOQ manager's free prefetch fail by -41.7
to -42.6 ns. The egress buffer write path of the small build appears here
too (-39.775 ns from a receiver's ``r_older_reg``). As in the small build
these paths cross unbuffered nets of hundreds of loads. The Yosys and
``abc`` run of the large build took 53 minutes of wall time on a shared
machine.

On commit 910e1a4 the credit table's worst path is -0.712 ns (55 levels,
from ``s2_source_reg`` to ``s3_cur_slot_reg``). The worst small-build path
(-13.210 ns, 27 levels) now starts at a link state flop
(``u_regs.gen_link[1].u_health.state[2]``) and runs through the link
transmitters' read requests into an ingress buffer bank address. Paths from
that flop and from ``u_seg.in_pkt_reg`` fail in the segmenter, the VOQ
manager, the spray unit, the peer controller and the link transmitters
through unbuffered nets. They are worse than on commit 6179417 although
those units did not change. Their delay is mostly the slew of unbuffered
high-fanout nets, which follows how ``abc`` maps the whole flattened
design.

On commit 6179417 the worst small-build path is still in the credit table
(-24.245 ns, 69 levels, from ``s4_valid_reg`` to ``cdq_rsp_more``), but its
delay is not logic depth. The net after ``s4_valid_reg`` has 768 loads and
takes 14.4 ns, and the forwarding select after it has 269 loads and takes
10.5 ns. The logic behind them takes about 10 ns. Section 4.3 gives the
change that removes both nets and the reason the two-stage update of that
commit was taken back out. The failing paths of the link
transmitters (-4.7 ns on commit 80c6963) are gone, and the ingress buffer
arbiter's worst path has moved from -14.4 ns to -5.851 ns (section 4.4).

3.2 Mapping run time
--------------------

The flow's ``abc`` mapping pass is by far the longest step. On commit
6179417 the small build's Yosys run took 1,026 s of processor time, of which
``abc`` took 766 s, in 26 minutes 42 seconds of elapsed time on a machine
shared with other jobs. The whole ``make synth BUILD=small`` took 28
minutes. On commit 910e1a4 the Yosys run took 904 s of processor time, of
which ``abc`` took 654 s, in 14 minutes 53 seconds with less load on the
machine. On commit afbfed3 the large build's ``abc`` pass took 2,108 s of
processor time out of 2,748 s, in 2 hours 26 minutes of elapsed time.
On commit 219769a the whole ``make synth BUILD=large`` took 53 minutes of
elapsed time, beside a small-build run and a CI run.

The large build was not run on commits 6179417 and 910e1a4. To see which
logic grows with the large build, each unit was synthesized alone with the
large build's parameters (Yosys ``synth -flatten -noabc`` with the SRAM macros as
black boxes, outside the flow). The units of more than 10,000 cells are
given in this table with the same count at the small build's parameters
where it was taken. A link transmitter has 2,865 cells and a link receiver
3,681, six of each in the large build.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Cells, large parameters
     - Cells, small parameters
   * - Peer controller (``gsf_peer_ctl``)
     - 41,333
     - 13,531
   * - Transmit scheduler (``gsf_tx_sched``)
     - 27,247
     - 4,353
   * - Egress scheduler (``gsf_egr_sched``)
     - 21,732
     - 11,841
   * - Reassembly (``gsf_reasm``)
     - 17,155
     -
   * - Registers (``gsf_regs``)
     - 15,695
     -
   * - Resequencer (``gsf_reseq``)
     - 10,734
     -

The peer controller and the transmit scheduler grow most with the number of
peers and VOQs, and together they hold 68,580 of the generic cells
that reach ``abc`` in the large build.

4 Worst paths
=============

4.1 Small build
---------------

The failing setup paths at the slow corner are written per unit to
``gsf_worst_paths.txt`` by every run. The worst path of each unit in the
small build on commit 910e1a4 is given in this table. Logic levels count
the cells between the launching register and the endpoint. Register names
carry the flow's cell suffix (``$_DFF_P_`` and similar), which is left out
here. An unnamed endpoint is a flop that lost its name in synthesis.

.. list-table::
   :header-rows: 1
   :widths: 14 33 33 10 10

   * - Unit
     - Start
     - End
     - Slack (ns)
     - Levels
   * - ``u_ibuf_arb``
     - ``u_regs.gen_link[1].u_health.state[2]``
     - ``u_ibuf_arb`` bank 0 macro ``A_ADDR[0]``
     - -13.210
     - 27
   * - ``u_seg``
     - ``u_seg.in_pkt_reg``
     - ``u_seg.lq0_reg[42]``
     - -12.345
     - 98
   * - ports
     - ``u_seg.in_pkt_reg``
     - ``s_axis_tready``
     - -9.805
     - 52
   * - ``u_voq_mgr``
     - ``u_seg.in_pkt_reg``
     - ``u_voq_mgr.u_free.u_prefetch.rd_ptr_reg[0]``
     - -8.551
     - 74
   * - unnamed
     - ``u_seg.in_pkt_reg``
     - ``_489899_``
     - -8.551
     - 74
   * - ``u_spray``
     - ``u_regs.gen_link[1].u_health.state[2]``
     - ``u_spray.out_link_reg[2]``
     - -8.472
     - 87
   * - ``u_peer_ctl``
     - ``u_regs.gen_link[1].u_health.state[2]``
     - ``u_peer_ctl.u_batch.u_tx.filled_reg[0]``
     - -4.972
     - 31
   * - ``u_egr_sched``
     - ``u_egr_sched.s2_count_reg[2]``
     - ``u_egr_sched.want_grant_reg[0]``
     - -4.822
     - 90
   * - ``u_link_tx`` (worst of 4)
     - ``u_regs.gen_link[1].u_health.state[2]``
     - ``g_link[0].u_link_tx.cur_desc_reg[12]``
     - -2.979
     - 38
   * - ``u_regs``
     - ``u_regs.gen_link[1].u_health.state[2]``
     - ``u_regs.u_counters.pend_reg[207]``
     - -2.834
     - 36
   * - ``u_ebuf_arb``
     - ``g_link[0].u_link_rx.l_pend_reg``
     - ``u_ebuf_arb`` bank 1 ``wb_addr_reg[5]``
     - -1.472
     - 52
   * - ``u_tx_sched``
     - ``u_regs.gen_link[1].u_health.state[2]``
     - ``u_tx_sched.a_full_reg[0]``
     - -1.463
     - 31
   * - ``u_link_rx`` (worst of 4)
     - ``g_link[2].u_link_rx.r_older_reg``
     - ``g_link[3].u_link_rx.lcw_tx_ack[4]``
     - -0.861
     - 51
   * - ``u_credit_tbl``
     - ``u_credit_tbl.s2_source_reg[3]``
     - ``u_credit_tbl.s3_cur_slot_reg[6]``
     - -0.712
     - 55
   * - ``u_back_arb``
     - ``u_regs.gen_link[1].u_health.state[2]``
     - ``u_back_arb.next_reg[0]``
     - -0.692
     - 19

The paths from ``u_regs.gen_link[1].u_health.state[2]`` and
``u_seg.in_pkt_reg`` cross several units through unbuffered nets of tens
to hundreds of loads. On commit 6179417 the same role was taken by
``g_link[3].u_link_tx.cur_word_reg[1]``, which drove 138 loads in 3.7 ns.
The egress scheduler's path has no net of more than 55 loads, and its delay
is the 90 to 113 levels of the S2 update that ``abc`` produced in the
flattened design. The unit alone met timing with 1.867 ns to spare at its
worst path, an input port, when it was synthesized in the flow at the small
build's parameters.

The worst hold paths end at SRAM macro data inputs driven straight from a
flop. Hold buffers are inserted in layout after clock tree synthesis.

4.2 Transmit scheduler
----------------------

The transmit scheduler (``gsf_tx_sched``) was restructured for the large
build, where a class searches 64 destinations. Each class computes two
candidates in parallel from registers and the eligibility vector. The stay
candidate is the first eligible destination at or after the round-robin
pointer, and the move candidate is the first one after the current
candidate. Each search is a balanced tree of pairs, six levels deep for 64
destinations. The pick of the cycle selects the move candidate for its
class and the stay candidate for the others, so it no longer feeds back
into the search, and one pick is still made every cycle.

The unit alone was synthesized with the large build's parameters (Yosys
``synth`` and its default ``abc`` mapping to the slow-corner cells, outside
the flow) and timed with the port delays of section 2 and no clock
uncertainty. The results before and after the change are given in this
table.

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - RTL
     - Worst path
     - Slack (ns)
     - Cells on path
   * - afbfed3
     - ``bal_clr_voq`` through the class choice and the destination search
       to a candidate register
     - -2.983
     - 82
   * - 45ce6d4
     - ``dest_blocked`` through the class choice to ``deq_voq``
     - -0.808
     - 17

The remaining path runs from input to output of the unit, so in the unit
run it carries both port delays (7.8 ns together). In the top level it
continues into the VOQ manager and the credit table, and it has not been
timed there yet.

4.3 Credit table
----------------

Commit 6179417 split the credit table's update over two stages and wrote in
S4. S2 updated the counts and S3 covered the packet at the cursor and built
the credit entry. S2 of an operation then needed the S3 result of the
operation just ahead, so an operation other than a dequeue was held for one
cycle behind an operation on the same VOQ. That halves the operation rate of
a single busy VOQ, and ``sys_loop_small_b2b`` then filled the ingress buffer
and dropped 234 packets (``DROP_NOBUF``). The split was therefore taken back
out, and the update is again one stage, with one operation per cycle.

The whole-design run of section 3.1 showed that the credit table's delay
came from two unbuffered nets, the one after the write valid flop (768
loads) and the forwarding select (269 loads). In the RTL that flop enables
the history's data flops and steers the write ports of the credit RAM
wrappers. Commit 910e1a4 shifts the history every cycle, so its data flops
need no enable, and chooses the operand source in S1 into a one-hot
register, so the 137-bit operand mux is steered by flops.

The unit alone was synthesized in the flow at the small build's parameters
with the constraints of section 2, and its worst register-to-register path
is given in this table. In these runs ``abc`` buffered the high-fanout
nets, so they show the logic depth alone.

.. list-table::
   :header-rows: 1
   :widths: 16 54 15 15

   * - RTL
     - Worst register-to-register path
     - Slack (ns)
     - Levels
   * - 24ffa75
     - ``s2_voq_reg`` through forwarding and the update to
       ``s3_cur_slot_reg``
     - 5.990
     - 52
   * - f31bae7 (update of 6179417)
     - Credit RAM macro output through SECDED to the write-back register
     - 6.443
     - 19
   * - 910e1a4
     - Credit RAM macro output through SECDED to the write-back register
     - 6.283
     - 20

On commit 910e1a4 the S2 update is no longer the unit's worst path. The
one-stage update met timing in the unit before any change, with 5.990 ns to
spare, so its failure in the whole design comes from the unbuffered nets and
the deeper mapping of the flattened run, not from its depth.

4.4 Ingress buffer answers
--------------------------

Each bank of the ingress buffer arbiter kept the index of the link it
served in one register (``rsp_link_reg``). Every link's answer flag, error
flag and 224-bit data select were decoded from it, and the answer flag ran
on through the transmitter's next read request into the arbiter's grant,
the bank address and the segmenter's ready. On commit 6179417 the arbiter
registers an answer flag and a bank select per link, taken from the grant
before the edge. On commit 6179417 the worst arbiter path moved from -14.4
ns to -5.851 ns, and no link transmitter path failed.

The arbiter's remaining paths start at a transmitter's word counter
(``cur_word_reg``) or a link state flop, run through that transmitter's
read request into the same-cycle read grant, and end at a bank's address or
write data and, through the segmenter, at ``s_axis_tready``. They are cut
only by registering the read requests before the grant, which adds a cycle
to every half-cell read against the transmitter's seven-cycle deadline, and
that change has not been made. On commit 910e1a4 this path is the worst of
the small build (-13.210 ns) and the link transmitters fail by up to
-2.979 ns on paths from the same link state flop.

5 Limits
========

These figures come from synthesis alone. No floorplan, placement, clock
tree or routing was made and no parasitics were extracted, so net delays
hold only pin capacitance, the clock is ideal and no hold buffers were
inserted. The layout settings at the end of ``syn/config.mk`` have not been
run. The macro power grid (``VDD!``, ``VDDARRAY!`` and ``VSS!``) is not yet
in the flow settings, and a layout run needs it.
