=================================
Garryowen-SF Synthesis and Timing
=================================

The small build (``gsf_top_small``) is synthesized for IHP SG13G2 with its
SRAM macros and timed before layout at the 64 MHz core clock. ``make synth``
runs ``syn/synth.sh small build/synth``. The results in this document come
from one run on the RTL of commit bc6b4e6, which took 7.6 minutes on an
8-core machine shared with other jobs.

1 Flow
======

Yosys reads the RTL through its slang front end with ``GSF_SRAM_MACROS``
defined, so every RAM wrapper is built from SG13G2 SRAM macros. The macros
are read from their Liberty files as black-box cells. The design is
flattened and synthesized to generic gates (``synth -flatten -noabc``), and
the flop bits are counted on that netlist. A second Yosys run keeps the
hierarchy (``read_slang --keep-hierarchy``, then ``synth``) to give the count
per unit.

The generic netlist is then mapped to the standard cells of the slow corner
by ``dfflibmap`` and one ``abc`` pass (``strash``, ``map`` with a 15,625 ps
target, then gate sizing). The cells that the OpenROAD platform marks as
do-not-use are excluded. The default ``abc`` scripts are not used because
they ran for more than 20 minutes on the CRC logic without finishing.

OpenROAD removes the buffers that ``abc`` inserted and buffers the
high-fanout nets again (``repair_design -pre_placement``), as the layout flow
will. Nothing is placed, so every wire has zero length. OpenSTA then times
the buffered netlist at the slow and fast corners, and the unbuffered
netlist at the slow corner for comparison.

The outputs in ``build/synth`` are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File
     - Content
   * - ``summary.txt``
     - Flop bits in total and per unit, macros, worst slacks, run time
   * - ``generic.txt``
     - Cell statistics of the flat generic netlist
   * - ``units.json``
     - Cell statistics per module with the hierarchy kept
   * - ``gsf_top_small.v``
     - Netlist mapped to SG13G2 cells
   * - ``gsf_top_small_buffered.v``
     - Mapped netlist after fanout buffering
   * - ``timing_<corner>_<netlist>.rpt``
     - Worst slacks, failing registers per unit and their paths
   * - ``synth.log``, ``units.log``, ``repair.log``
     - Tool logs

``make synth`` fails when a tool fails, when a timing report is incomplete
or when the small build holds more than 24,000 flop bits. Negative slack is
reported and does not fail the target.

1.1 Constraints
---------------

The constraints in ``syn/gsf.sdc`` are given in this table. Every port delay
is relative to ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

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
   * - Wire load
     - None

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

2 Flop count
============

The small build must hold no more than 24,000 flop bits as counted by
Yosys. The count is the number of flip-flop cells (``$_DFF_*``,
``$_DFFE_*``, ``$_SDFF_*``, ``$_SDFFE_*``, ``$_SDFFCE_*``) in the flat
generic netlist, each of which holds one bit. The flat netlist holds
17,600 flop bits.

The count per unit is given in this table, next to each unit's budget. It
is taken with the hierarchy kept, so a unit's RAM wrappers and FIFOs count
in that unit. Its total is 17,878 bits, more than the flat count because
flattening also removes flops whose outputs reach nothing and flops that
hold a constant.

.. list-table::
   :header-rows: 1
   :widths: 34 36 15 15

   * - Unit
     - Instances
     - Flop bits
     - Budget
   * - Link transmitters (4)
     - ``g_link[0..3].u_link_tx`` (764 each)
     - 3,056
     - 2,800
   * - Link receivers (4)
     - ``g_link[0..3].u_link_rx`` (712 each)
     - 2,848
     - 2,800
   * - Segmenter
     - ``u_seg``
     - 794
     - 1,100
   * - VOQ manager, credit table, transmit scheduler, spray
     - ``u_voq_mgr`` (919), ``u_credit_tbl`` (1,396), ``u_tx_sched`` (443), ``u_spray`` (80)
     - 2,838
     - 2,100
   * - Resequencer
     - ``u_reseq``
     - 1,009
     - 900
   * - Reassembly and output
     - ``u_reasm``
     - 1,718
     - 1,300
   * - Egress scheduler
     - ``u_egr_sched``
     - 956
     - 700
   * - Peer controller
     - ``u_peer_ctl``
     - 1,777
     - 1,500
   * - Register file and link health
     - ``u_regs``
     - 1,565
     - 3,000
   * - Buffer arbiters, replay RAM, top level
     - ``u_ibuf_arb`` (667), ``u_ebuf_arb`` (550), ``u_replay_ram`` (98), ``u_back_arb`` (2), top level (0)
     - 1,317
     - 1,300
   * - Total
     -
     - 17,878
     - 17,500

3 SRAM macros
=============

The flat netlist contains 65 SG13G2 SRAM macros. They are given in this
table with the units that use them.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Macro
     - Count
     - Units (count)
   * - ``RM_IHPSG13_1P_1024x64_c2_bm_bist``
     - 16
     - ``u_ibuf_arb`` (8), ``u_ebuf_arb`` (8)
   * - ``RM_IHPSG13_1P_1024x16_c2_bm_bist``
     - 9
     - ``u_voq_mgr`` (7), ``u_reasm`` (2)
   * - ``RM_IHPSG13_1P_1024x32_c2_bm_bist``
     - 7
     - ``u_reseq`` (4), ``u_reasm`` (2), ``u_voq_mgr`` (1)
   * - ``RM_IHPSG13_1P_64x64_c2_bm_bist``
     - 6
     - ``u_reasm`` (4), ``u_reseq`` (2)
   * - ``RM_IHPSG13_1P_256x32_c2_bm_bist``
     - 1
     - ``u_reseq`` (1)
   * - ``RM_IHPSG13_1P_256x64_c2_bm_bist``
     - 1
     - ``u_replay_ram`` (1)
   * - ``RM_IHPSG13_2P_256x16_c2_bm_bist``
     - 12
     - ``u_voq_mgr`` (6), ``u_peer_ctl`` (3), ``u_regs`` (3)
   * - ``RM_IHPSG13_2P_256x32_c2_bm_bist``
     - 13
     - ``u_credit_tbl`` (8), ``u_egr_sched`` (4), ``u_voq_mgr`` (1)

4 Timing
========

4.1 Summary
-----------

The worst slacks are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 28 12 15 15 15 15

   * - Netlist
     - Corner
     - Worst setup slack (ns)
     - Failing setup endpoints
     - Worst hold slack (ns)
     - Failing hold endpoints
   * - Buffered
     - Slow
     - -53.831
     - 1,160
     - -0.656
     - 2,654
   * - Buffered
     - Fast
     - -16.143
     - 799
     - -0.294
     - 2,809
   * - Unbuffered
     - Slow
     - -97.712
     - 12,034
     - -0.652
     - 2,313

4.2 Setup
---------

The failing setup paths of the buffered netlist at the slow corner are
given in this table, one line per cause, worst first. Every failing endpoint
lies in one of these cones.

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Unit
     - Path
     - Slack (ns)
     - Failing endpoints
   * - ``u_seg``
     - ``s_axis_tdata`` through the packet CRC-32 of each partial beat width
       to ``lq0_reg`` and ``lq1_reg``
     - -53.831
     - 48
   * - ``u_reseq``
     - ``s2_op_reg`` through the flow state update to ``s2_word_reg``, the
       flow RAM write and the loss timer RAM
     - -47.921
     - 320
   * - ``u_link_tx`` (each of 4)
     - ``cur_seq_reg`` and ``cur_desc_reg`` through the header CRC-16 and its
       advance over the zero payload to ``word_reg``
     - -28.743
     - 16 each
   * - ``u_reasm``
     - ``u2_word_reg`` through the running CRC-32 advanced over one zero cell
       and the packet decision to the egress link RAM, the output list and
       the discard FIFO
     - -25.709
     - 718 (plus 2 at the top level)
   * - ``u_regs``
     - ``u_reasm.u2_word_reg`` through the same packet decision to the
       counter event register ``u_counters.pend_reg``
     - -24.877
     - 8

The CRC modules (``gsf_crc32``, ``gsf_crc16``) compute the CRC with a loop
of one step per data bit. Yosys keeps the loop as a chain of XOR gates one
step deep per bit, even where the data input is zero and the function is a
fixed XOR matrix of the CRC input. The light ``abc`` mapping does not
rebuild the chain as a tree. The resequencer path is a serial chain of
about 230 AND-OR gates in the flow state update, and the segmenter path
about 215 gates.

The unbuffered netlist fails at many more endpoints because its
high-fanout nets (enables, selects and resets) have slews of several
nanoseconds. Those nets are buffered in layout.

4.3 Hold
--------

Every failing hold endpoint is an input pin of an SRAM macro (address,
data or enable) driven from a flop through little or no logic. The macros'
hold times are longer than that delay at both corners. Flop-to-flop paths
and ports meet hold. Hold buffers are inserted in layout after clock tree
synthesis, which this flow does not run.

5 Limits
========

These results come from synthesis alone. No floorplan, placement, clock
tree or routing was made and no parasitics were extracted, so net delays
hold only pin capacitance. The clock is ideal and no hold buffers were
inserted. The large build was not synthesized.
