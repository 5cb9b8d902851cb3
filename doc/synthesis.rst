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
80c6963 holds the CRC updates as constant masks, the five-stage
resequencer, reassembly at one cell per cycle, the split credit table and
the resync units. It does not yet hold the control cell queues at the link
receivers, which add about 510 flop bits to the small build. Commit 45ce6d4 holds
the transmit scheduler of section 4.2 and is otherwise the RTL of commit
afbfed3. The small build's flop bits are held against the
requirement's limit of 24,000 bits as counted by Yosys. A flop bit is one
flip-flop cell (``sg13g2_*df*``) in ``synth_stat.txt``.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure
     - Small build (80c6963)
     - Small build (45ce6d4)
     - Small build (afbfed3)
     - Large build (afbfed3)
   * - Target
     - ``make synth BUILD=small``
     - ``make synth BUILD=small``
     - ``make synth BUILD=small``
     - ``make synth BUILD=large``
   * - Flop bits (limit 24,000 for the small build)
     - 18,746
     - 17,590
     - 17,590
     - 26,429
   * - Cells
     - 271,159
     - 264,494
     - 263,976
     - 390,927
   * - SRAM macros
     - 72
     - 65
     - 65
     - 104
   * - Worst setup slack, slow corner (ns)
     - -25.314 (4,229 failing endpoints)
     - -33.960 (6,092 failing endpoints)
     - -32.993 (6,666 failing endpoints)
     - -35.369 (15,188 failing endpoints)
   * - Worst hold slack, slow corner (ns)
     - -0.634 (2,123 failing endpoints)
     - -0.649 (2,113 failing endpoints)
     - -0.635 (2,136 failing endpoints)
     - -0.620 (2,308 failing endpoints)
   * - Worst setup slack, fast corner (ns)
     - -1.986 (83 failing endpoints)
     - -5.350 (627 failing endpoints)
     - -5.198 (623 failing endpoints)
     - -6.541 (2,906 failing endpoints)
   * - Worst hold slack, fast corner (ns)
     - -0.286 (2,535 failing endpoints)
     - -0.293 (2,519 failing endpoints)
     - -0.288 (2,545 failing endpoints)
     - -0.280 (3,113 failing endpoints)

On commit 80c6963 the worst small-build path is the credit table's S2
update (-25.314 ns, 85 levels, from ``s3_valid_reg`` through forwarding
and the demand arithmetic into ``s3_cur_reg``). Next come paths from one
ingress buffer arbiter flop (``rsp_link_reg``) through unbuffered
high-fanout nets into the link transmitters, ``s_axis_tready`` and the
ingress buffer data pins (-14.4 ns), and the peer controller batch
(-8.1 ns). The large build has not been run on 45ce6d4. Its worst paths on afbfed3
have the causes of section 4.1. Its worst setup path (``u_ibuf_arb``,
-35.369 ns, 35 levels) starts at ``u_regs.gen_link[2].u_health.state[2]``
and crosses unbuffered high-fanout nets. The transmit scheduler's worst
path there (-16.864 ns, 37 levels) starts at the same flop.

3.2 Mapping run time
--------------------

The flow's ``abc`` mapping pass is by far the longest step. On the small
build it took 1,312 s of processor time out of 1,673 s for the whole Yosys
run, which took 2 hours 8 minutes of elapsed time on a machine shared with
other jobs. On the large build it took 2,108 s out of 2,748 s, in 2 hours
26 minutes of elapsed time. Its input was a netlist of
21 MB (small) and 33 MB (large) in BLIF. The bit-serial CRC functions
(``gsf_crc32``, ``gsf_crc16``) are the largest part of that logic. They compute one step
per data bit, so each instance is a deep chain of XOR gates and
multiplexers. Before synthesis they hold 34,624 of the 88,976 cell bits of
the small build. The instances with their cell bits are given in this
table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Unit
     - CRC cell bits before synthesis, small build
   * - Reassembly (``u_reasm``)
     - 14,336
   * - Link transmitters (``u_link_tx``, 4)
     - 10,240
   * - Segmenter (``u_seg``)
     - 7,968
   * - Link receivers (``u_link_rx``, 4)
     - 1,920
   * - Peer controller (``u_peer_ctl``)
     - 160

These counts were taken from the flow's canonical netlist
(``1_1_yosys_canonicalize.rtlil``), adding the output width of every cell.

4 Worst paths
=============

4.1 Small build
---------------

The failing setup paths at the slow corner are written per unit to
``gsf_worst_paths.txt`` by every run. The worst path of each unit in the
small build on commit afbfed3 is given in this table. On commit 45ce6d4 no
path of the transmit scheduler or ``u_back_arb`` fails, and every other
unit's worst slack is within 3.2 ns of its value here. Logic levels count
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
   * - ``u_seg``
     - ``u_seg.in_pkt_reg``
     - ``u_seg.lq0_reg[30]``
     - -32.993
     - 299
   * - ``u_reasm``
     - ``u_reasm.u2_word_reg[22]``
     - ``u_reasm.u_out.u_link_ram.u_core.wb_data_reg[21]``
     - -29.877
     - 331
   * - unnamed
     - ``u_reasm.u2_word_reg[22]``
     - ``_489712_``
     - -28.301
     - 319
   * - ``u_credit_tbl``
     - ``u_credit_tbl.s3_valid_reg``
     - ``u_credit_tbl.ce_push_data[12]``
     - -28.213
     - 123
   * - ``u_regs``
     - ``u_reasm.u2_word_reg[22]``
     - ``u_regs.u_counters.pend_reg[62]``
     - -27.900
     - 315
   * - ``u_ibuf_arb``
     - ``g_link[3].u_link_tx.cur_word_reg[1]``
     - ``u_ibuf_arb`` bank 0 macro ``A_ADDR[7]``
     - -17.316
     - 22
   * - ``u_egr_sched``
     - ``u_egr_sched.s2_count_reg[1]``
     - ``u_egr_sched.want_grant_reg[39]``
     - -13.195
     - 199
   * - ``u_reseq``
     - ``u_reseq.s2_op_reg[0]``
     - ``u_reseq.u_flow_ram`` macro ``A_DIN[29]``
     - -12.184
     - 262
   * - ports
     - ``g_link[3].u_link_tx.cur_word_reg[1]``
     - ``s_axis_tready``
     - -10.052
     - 38
   * - ``u_spray``
     - ``g_link[3].u_link_tx.cur_word_reg[1]``
     - ``u_spray.rr_ptr_reg[1]``
     - -9.705
     - 98
   * - ``u_voq_mgr``
     - ``g_link[3].u_link_tx.cur_word_reg[1]``
     - ``u_voq_mgr.u_free.u_prefetch.rd_ptr_reg[0]``
     - -8.383
     - 55
   * - ``u_link_tx`` (worst of 4)
     - ``u_regs.cfg_node_id[2]``
     - ``g_link[1].u_link_tx.pcs_tx_data[27]``
     - -8.221
     - 163
   * - ``u_peer_ctl``
     - ``g_link[3].u_link_tx.cur_word_reg[1]``
     - ``u_peer_ctl.u_tx.filled_reg[0]``
     - -6.020
     - 26
   * - ``u_ebuf_arb``
     - ``g_link[3].u_link_rx.r_older_reg``
     - ``u_ebuf_arb`` bank 1 macro ``A_ADDR[6]``
     - -4.242
     - 7
   * - ``u_link_rx`` (worst of 4)
     - ``g_link[3].u_link_rx.r_older_reg``
     - ``g_link[3].u_link_rx.r_older_reg``
     - -3.329
     - 26
   * - ``u_tx_sched``
     - ``g_link[3].u_link_tx.cur_word_reg[1]``
     - ``u_tx_sched.a_full_reg[1]``
     - -1.121
     - 26
   * - ``u_back_arb``
     - ``g_link[3].u_link_tx.cur_word_reg[1]``
     - ``u_back_arb.next_reg[0]``
     - -0.446
     - 16

The paths of more than 100 levels run through the CRC functions of
section 3.2, the resequencer flow state update and the egress scheduler
accounting. The paths that start at ``g_link[3].u_link_tx.cur_word_reg[1]``
cross several units. That flop drives 138 loads, and the nets after it
include one of 112 and one of 233 loads, none of them buffered, so their
slews of several nanoseconds make most of the delay. The layout flow
buffers such nets.

The worst hold paths end at SRAM macro data inputs driven straight from a
flop (``wb_data_reg`` to the ingress buffer macros at -0.635 ns). Hold
buffers are inserted in layout after clock tree synthesis.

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

5 Limits
========

These figures come from synthesis alone. No floorplan, placement, clock
tree or routing was made and no parasitics were extracted, so net delays
hold only pin capacitance, the clock is ideal and no hold buffers were
inserted. The layout settings at the end of ``syn/config.mk`` have not been
run. The macro power grid (``VDD!``, ``VDDARRAY!`` and ``VSS!``) is not yet
in the flow settings, and a layout run needs it.
