
Garryowen-SF Synthesis and Layout


Both builds are synthesized in the stock OpenROAD flow for IHP SG13G2 with
the PDK's SRAM macros, placed, repaired by the flow's placement-stage
timing repair and timed at the slow and fast corners at the 64 MHz core
clock. The full design
has far more than 40,000 cells, so it is laid out and routed unit by unit
from the same flow settings (``syn/config.mk``) and constraints
(``syn/gsf.sdc``).

1 Synthesis and placement-stage timing


``make synth BUILD=small`` or ``make synth BUILD=large`` (small is the
default) runs these steps with their outputs under ``build/synth/<build>``:

1. The synthesis step of the flow (``make synth`` in ``$FLOW_HOME``,
   platform ``ihp-sg13g2``). Yosys reads the RTL through slang, flattens the
   design and maps it with the flow's ``abc`` speed script.
2. The flow's floorplan and placement steps up to
   ``3_6_place_repair_timing`` (flow target ``place_repair_timing``):
   floorplan, macro placement, power grid, timing-driven global placement,
   pin placement, ``repair_design``, detailed placement and the
   post-placement ``repair_timing``, which sizes, buffers and swaps cells
   on failing setup and hold paths.
3. ``syn/sta.tcl`` in OpenROAD, which loads the repaired placement,
   estimates parasitics from placement and writes the reports of this
   table.
4. ``syn/report.py``, which prints the figures of section 4 and writes them
   to ``summary.txt``.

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
     - Worst setup path per unit at the slow corner, with slack, failing
       endpoints and logic levels
   * - ``gsf_units.txt``
     - Cells and standard-cell area per unit after placement, and
       the SRAM macro count and area
   * - ``gsf_setup_<corner>.rpt``, ``gsf_hold_<corner>.rpt``
     - Full reports of the worst paths

``make synth`` fails when a flow step fails, when a report or one of its
sections is missing, when a report line cannot be parsed, when the placed
macro count differs from the synthesized one, or when the small build holds
more than 24,000 flop bits as counted by Yosys. A flop bit is one
flip-flop cell (``sg13g2_*df*``) in ``synth_stat.txt``. Negative slack is
reported and does not fail the target. Hold is reported but not judged
here, because the clock is still ideal.

Flops and macros keep their hierarchical names through synthesis, so they
give their unit directly. Mapped logic and the buffers of the placement
repairs have no such name, so ``syn/sta.tcl`` charges each of
them to the unit of the nearest named cell that it drives, and logic that
drives only ports to the nearest named cell that drives it. A unit's count
therefore includes the logic in front of its registers that sits in a
neighbouring module, and copies of a unit (the link transmitters and
receivers) are counted together.

2 Constraints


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
   * - Clock transition before clock tree synthesis
     - 0.150 ns
   * - Maximum input and output delay, whole design
     - 3.906 ns (25%)
   * - Maximum input delay, one unit laid out alone
     - 4.688 ns (30%)
   * - Maximum output delay, one unit laid out alone
     - 10.938 ns (70%)
   * - Minimum input and output delay
     - 0.781 ns (5%)
   * - Input driver
     - ``sg13g2_buf_4``
   * - Output load
     - 6 fF

A unit laid out alone is constrained as one side of a unit boundary. A
path from a register in one unit to a register in another is split
between the two, so the output delay of the driving unit and the input
delay of the receiving unit add up to exactly one period. The split rests
on one rule for every unit boundary. Each unit output is driven from a
flop, with at most a gate or two after it (a valid qualified by a flush,
for example), and no unit has a combinational path from an input port to
an output port. The driving side therefore needs 30% of the period and the
receiving side gets 70%. A macro read that leaves a unit unregistered, or a
path from an input to an output, cannot meet this budget. Such paths are
reported as failing, because they also fail in the full design once both
neighbours use their share.

The rule has one exception, given in this table with its reason and its
budget. It applies only to a unit laid out alone, because the whole design
has no such boundary.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Ports
     - Reason
     - Budget
   * - ``deq_valid``, ``deq_voq``, ``cdq_valid`` and ``cdq_voq`` (transmit
       scheduler outputs, VOQ manager and credit table inputs)
     - The pick leaves the scheduler's search over registered candidates
       without a flop. The VOQ manager and the credit table take it into
       their first pipeline stage in the cycle of the pick, which one VOQ
       needs to be picked every four cycles (0.25 cells per cycle, design
       review row R4). A registered pick would stretch that to five.
     - 7.813 ns (50%) as output delay and as input delay

The synchronous reset ``rst_n`` goes from its port into one flop per unit
and per link direction in ``gsf_top`` (section 10.1 of the interface
specification). Each copy feeds only its own unit, so its net is buffered
by ``repair_design`` inside the unit's region and has a whole period. The
port drives those flops and the register file, which takes it directly so
that an APB write in the first cycle after reset needs no wait state, and
is timed as an input. It also reaches the segmenter's reset, through an
AND with the segmenter's copy, and the output flops of ``m_axis`` and of
every link's transmit word, so that these outputs are at their reset
values at the end of a reset of one cycle. These loads sit at their ports.

3 Flow settings


The settings of ``syn/config.mk`` are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - ``slang`` and ``-noabc``, so only the flow's mapping pass runs
       ``abc``
   * - ``VERILOG_DEFINES``
     - ``-DGSF_SRAM_MACROS``, which builds every RAM wrapper from SG13G2
       macros
   * - ``VERILOG_TOP_PARAMS``
     - A unit's parameters from its build, passed to slang as ``-G``
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4,096
   * - ``CORNERS``
     - ``slow fast``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_GDS``, ``ADDITIONAL_*_LIBS``
     - Every macro in the wrappers' table (``gsf_sram_macros.vh``), at the
       slow, typical and fast corners
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``
     - 40% and 1, except for units whose macros or ports set the core's
       size (``GSF_FLOORPLAN_<build>_<unit>``)
   * - ``PLACE_DENSITY``
     - 0.60
   * - ``MACRO_PLACE_HALO``
     - 40 um on every side
   * - ``PDN_TCL``
     - ``syn/pdn.tcl``
   * - ``HOLD_SLACK_MARGIN``
     - 0.2 ns
   * - ``REMOVE_ABC_BUFFERS``, ``GPL_TIMING_DRIVEN``,
       ``GPL_ROUTABILITY_DRIVEN``, ``SKIP_REPORT_METRICS``
     - 1, 0, 0 and 1 for the whole design only
   * - ``TMPDIR``
     - ``/tmp``, because ``abc`` hangs on a long temporary path

The whole design is placed only to be timed. To shorten its run, the
floorplan's setup repair, the timing- and routability-driven passes of
global placement and the flow's timing reports after each step are left
out for it. Synthesis buffers are then removed, ``repair_design`` alone
buffers and sizes the placed netlist, and ``syn/sta.tcl`` writes the only
timing reports. A unit runs the flow's defaults.

Every signal pin of an SRAM macro lies on one long edge, and the macro
placer can set two macros with those edges facing each other. The channel
between them is then twice the halo wide, and every net of both macros
leaves through it. With a 20 um halo the resequencer failed global routing
in such channels (``GRT-0116``), so the halo is 40 um.

The macros' ``A_DLY`` and ``B_DLY`` inputs are tied to 1 in
``gsf_sram_1p_macro`` and ``gsf_sram_2p_macro``. The flow refuses an
inferred array over 4,096 bits, and its check passed in both builds.

The power grid of ``syn/pdn.tcl`` starts from the platform's core grid
(Metal1 rails, TopMetal1 and TopMetal2 stripes and ring) and adds one grid
per macro. The macros bring ``VDD!``, ``VDDARRAY!`` and ``VSS!`` up as
Metal4 columns and leave Metal5 free. Horizontal Metal5 straps, 2 um wide
at a 12 um pitch, join the columns and are connected to the TopMetal1
stripes that cross the macro. ``VDD!`` and ``VDDARRAY!`` both join ``VDD``.
``VDD!`` covers only the lower 38.8 um of a column, so the strap pitch is
kept well below that span.

4 Results of make synth


4.1 Small build
---------------

``make synth BUILD=small`` ran to its end on commit 18d16af, whose RTL is
that of commit 828b765, in 50 minutes of elapsed time with ``FLOW_CORES=2``
on a machine shared with other builds. Synthesis took 9 minutes, macro
placement 15, the two global placement passes 8 and 11, and
``repair_design`` 5. The figures of ``syn/report.py`` are given in this
table.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (``make synth BUILD=small``, commit 18d16af)
     - Value
   * - Flop bits, as counted by Yosys (limit 24,000)
     - 21,219
   * - Cells, as mapped by Yosys
     - 294,024
   * - Standard cells after placement and ``repair_design``
     - 197,738
   * - Standard-cell area
     - 2,980,733 um2
   * - SRAM macros
     - 84
   * - SRAM macro area
     - 9,623,926 um2
   * - Die at 40% utilization
     - 5,786 um by 5,786 um
   * - Worst setup slack, slow corner
     - -13.007 ns (9,288 failing endpoints, -29,465 ns in total)
   * - Worst setup slack, fast corner
     - 2.343 ns
   * - Worst hold slack, slow and fast corners (before clock tree synthesis)
     - -0.340 ns and -0.165 ns

The worst setup path that ends in each unit at the slow corner is given in
this table, as ``gsf_worst_paths.txt`` gives it. Levels count every cell
on the path, the buffers of ``repair_design`` included.

.. list-table::
   :header-rows: 1
   :widths: 14 10 8 8 60

   * - Unit
     - Slack (ns)
     - Failing
     - Levels
     - Start and end
   * - ``u_peer_ctl``
     - -13.007
     - 1,576
     - 50
     - ``u_rx.buf_rd_half`` to ``u_mark.owed_reg``
   * - ``u_egr_sched``
     - -10.972
     - 359
     - 46
     - Egress free FIFO macro (``u_reasm.u_free``) read data to the grant
       RAM's write data
   * - ``u_reasm``
     - -10.964
     - 707
     - 34
     - Egress buffer macro read data to ``u_crc.entry_crc_reg``
   * - ``u_regs``
     - -8.863
     - 1,218
     - 44
     - ``u_peer_ctl.u_rx.buf_rd_half`` to a counter event register
   * - ``u_seg``
     - -7.415
     - 872
     - 31
     - ``in_pkt_reg`` to ``spare_data_reg``
   * - ``u_reseq``
     - -7.070
     - 352
     - 44
     - ``u_regs.cfg_loss_timeout`` to the flow state RAM's write data
   * - ``u_ebuf_arb``
     - -6.039
     - 522
     - 20
     - Egress buffer macro read data to the RAM core's write-back register
   * - ``u_voq_mgr``
     - -5.870
     - 494
     - 31
     - Ingress link RAM macro read data to the VOQ state RAM's write data
   * - ``u_link_tx``
     - -4.218
     - 2,340
     - 31
     - ``u_link_rx.in_data_reg`` to ``u_frame.pcs_tx_data``
   * - ``u_spray``
     - -3.203
     - 65
     - 36
     - ``u_link_tx.u_list.replay_active`` to ``m_tx_desc``
   * - ``u_ibuf_arb``
     - -3.075
     - 476
     - 39
     - ``u_seg.full_valid_reg`` to the ingress buffer macro's write data
   * - ``u_tx_sched``
     - -2.047
     - 154
     - 16
     - ``rst_n`` to ``cells_reg``
   * - ``u_credit_tbl``
     - -1.828
     - 92
     - 16
     - ``rst_n`` to ``u_src.refresh_timer_reg``
   * - ``u_link_rx``
     - -1.704
     - 23
     - 24
     - ``in_data_reg`` to ``lcw_tx_nak``
   * - ``u_replay_ram``
     - -1.389
     - 10
     - 14
     - ``rst_n`` to the arbiter's pointer
   * - ``top``
     - -1.265
     - 5
     - 14
     - ``rst_n`` to ``back_grant_reg``
   * - ``u_back_arb``
     - -0.193
     - 2
     - 12
     - ``rst_n`` to the arbiter's pointer
   * - ``u_queue``
     - 0.862
     - 0
     - 12
     - ``rst_n`` to a control cell queue count

Three kinds of path fail. Paths inside a unit with 30 to 50 levels (the
peer controller's control cell parse, the segmenter's chain update) fail
by their logic alone. Paths from a macro's read data into other logic in
the same cycle (reassembly's CRC pass, the free FIFO into the egress
scheduler, the VOQ manager's link RAM into its state RAM) start 5.15 ns
late at the macro's output and cross millimetres of a 5.8 mm die. The
reset, an input with 25% of the period as input delay, reaches 21,219
flops through buffer trees of 12 to 16 levels. ``repair_design`` sizes
and buffers for slew and fanout only and runs no timing repair, so every
figure here is pessimistic against a timing-driven flow. The fast corner
meets setup.

Cells and standard-cell area per unit after ``repair_design`` are given in
this table, from ``gsf_units.txt`` of the same run.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Instance
     - Cells
     - Area (um2)
   * - Reassembly and output
     - ``u_reasm``
     - 24,588
     - 367,599
   * - Link transmitters (4)
     - ``u_link_tx``
     - 18,247
     - 328,074
   * - Egress buffer arbiter
     - ``u_ebuf_arb``
     - 24,788
     - 327,844
   * - Peer controller
     - ``u_peer_ctl``
     - 18,227
     - 274,515
   * - Link receivers (4)
     - ``u_link_rx``
     - 13,519
     - 262,538
   * - Resequencer
     - ``u_reseq``
     - 16,449
     - 229,030
   * - Registers and link health
     - ``u_regs``
     - 12,528
     - 194,460
   * - Egress scheduler
     - ``u_egr_sched``
     - 14,656
     - 191,319
   * - Credit table
     - ``u_credit_tbl``
     - 12,550
     - 181,021
   * - Ingress buffer arbiter
     - ``u_ibuf_arb``
     - 11,861
     - 162,167
   * - VOQ manager
     - ``u_voq_mgr``
     - 10,991
     - 160,137
   * - Segmenter
     - ``u_seg``
     - 10,749
     - 157,127
   * - Transmit scheduler
     - ``u_tx_sched``
     - 3,480
     - 53,470
   * - Spray unit
     - ``u_spray``
     - 1,705
     - 32,492
   * - Control cell queues (4)
     - ``u_queue``
     - 1,378
     - 30,273
   * - Replay RAM
     - ``u_replay_ram``
     - 1,811
     - 25,853
   * - Top level
     - ``top``
     - 200
     - 2,625
   * - Handed-back descriptor arbiter
     - ``u_back_arb``
     - 11
     - 185

4.2 Large build
---------------

``make synth BUILD=large`` was run on commit d92e96a, whose RTL is that of
commit 18d16af apart from a strict-level mask in the transmit scheduler
that was taken out again. With ``FLOW_CORES=2`` on a machine shared with
other builds, synthesis took 43 minutes, macro placement 23 minutes and the
two global placement passes 15 minutes each. The run was stopped in
``repair_design`` to leave memory to a CI run, so no placement-stage
timing or cells per unit are given for the large build. The figures of
its synthesis step are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (``make synth BUILD=large``, commit d92e96a)
     - Value
   * - Flop bits, as counted by Yosys
     - 31,584
   * - Cells, as mapped by Yosys
     - 437,182
   * - SRAM macros
     - 117

On commit 6076ba3 the synthesis step gave 29,499 flop bits, 420,351 cells
and 113 SRAM macros.

4.3 Small build on the release RTL
----------------------------------

The synthesis step of ``make synth BUILD=small`` on commit 8d3b4d3, whose
RTL is that of this release, counted 24,959 flop bits, 340,461 cells and
86 SRAM macros. That is over the 24,000 limit, and ``syn/report.py`` fails
on it. Against commit 18d16af the registered boundaries add 3,740 flop
bits, counted per unit from the hierarchical flop names of the two
netlists. The changes per unit are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Commit 18d16af
     - Commit 8d3b4d3
     - Added
   * - Ingress buffer arbiter (``u_ibuf_arb``)
     - 667
     - 1,836
     - 1,169
   * - Egress buffer arbiter (``u_ebuf_arb``)
     - 1,102
     - 2,098
     - 996
   * - Reassembly and output (``u_reasm``)
     - 2,352
     - 2,795
     - 443
   * - VOQ manager (``u_voq_mgr``)
     - 1,033
     - 1,322
     - 289
   * - Segmenter (``u_seg``)
     - 1,012
     - 1,247
     - 235
   * - Egress scheduler (``u_egr_sched``)
     - 992
     - 1,143
     - 151
   * - Resequencer (``u_reseq``)
     - 1,555
     - 1,686
     - 131
   * - Peer controller (``u_peer_ctl``)
     - 2,105
     - 2,226
     - 121
   * - Link transmitters (``u_link_tx``)
     - 3,093
     - 3,193
     - 100
   * - Register file (``u_regs``)
     - 1,553
     - 1,625
     - 72
   * - Link receivers (``u_link_rx``)
     - 2,975
     - 3,003
     - 28
   * - Top level
     - 77
     - 82
     - 5

Most of the growth is decoded read data held twice. The egress arbiter's
answer registers (896 bits) and the write-back registers of the RAM cores
of both cell buffers (1,344 bits) both take the word that a read decodes,
and the ingress arbiter's read data registers (448 bits) do the same. One
register per bank serving both would bring the build under the limit.
That change has not been made. The placement of this run was stopped to
leave memory to the CI run.

4.4 Synthesized netlist after the timing changes
------------------------------------------------

The RTL changes for the 64 MHz clock (registered unit boundaries, output
ports from flops, the split segmenter CRC, the egress buffer write grant and
the third egress scheduler stage) were synthesized on commit be7d4cb with the
``make synth`` target of that commit, which timed the synthesized netlist
before placement, with no buffering and the reset cut. That is the method
of the earlier tables of the project, not the placement-stage timing of
section 1, so the slack below is pessimistic by the slew of unbuffered
nets. The figures are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (small build, commit be7d4cb, pre-placement timing)
     - Value
   * - Flop bits, as counted by Yosys (limit 24,000)
     - 20,675
   * - Cells, as mapped by Yosys
     - 288,947
   * - SRAM macros
     - 84
   * - Worst setup slack, slow corner
     - -9.249 ns (1,501 failing endpoints)
   * - Worst setup slack, fast corner
     - 4.664 ns
   * - Worst hold slack, slow and fast corners (before clock tree synthesis)
     - -0.615 ns and -0.278 ns

On commit 6076ba3 the same method gave -39.859 ns at the slow corner and
-8.156 ns at the fast corner. The worst remaining paths start at the
segmenter's input skid buffer (``spare_valid_reg``) and run through the
segmenter's slot and chain update (52 levels) and into the ingress buffer's
write data, and from the reassembly CRC pass's half pointer into an egress
buffer bank address (9 levels and a net of hundreds of loads). The register
read path from the counter RAM into ``s_apb_prdata`` has 73 levels
(-1.801 ns), and it is now split over two cycles (section 6.6). The
resequencer changes that came after this commit (initialization of its
RAMs, eight window banks in the large build) were not synthesized.

4.5 Small build on commit fffe10a, placed
-----------------------------------------

``make synth BUILD=small`` ran to its end on commit fffe10a, whose RTL is
that of the previous release, with ``FLOW_CORES=2``. It counted 24,959
flop bits, 340,461 cells after synthesis and 227,080 after placement, with
3,409,782 um2 of standard cells and 86 SRAM macros (9,738,967 um2). The
placement-stage figures are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Check
     - Worst slack (ns)
     - Total (ns)
     - Failing endpoints
   * - Setup, slow corner
     - -13.121
     - -34,320.631
     - 7,915
   * - Hold, slow corner
     - -0.394
     - -14.880
     - 106
   * - Setup, fast corner
     - 2.612
     - 0.000
     - 0
   * - Hold, fast corner
     - -0.177
     - -9.319
     - 175

The worst path into each failing unit is given in the next table, with
the change this release makes to it. The report's unit is the one that
holds the path's end point.

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 8 32 26

   * - Unit
     - Slack (ns)
     - Failing
     - Levels
     - Worst setup path, slow corner
     - This release
   * - ``u_ebuf_arb``
     - -13.121
     - 2,659
     - 43
     - ``u_reasm.u_out.beat_reg`` to a macro data input of bank 0
     - Reassembly's read request now leaves flops
   * - ``u_peer_ctl``
     - -12.671
     - 1,346
     - 44
     - ``u_done.done_peer`` to the entry RAM's data input
     - Entry RAM write from registers (section 6.15)
   * - ``u_seg``
     - -12.568
     - 873
     - 47
     - ``in_pkt_reg`` to ``spare_data_reg``
     - Not changed
   * - ``u_reseq``
     - -8.342
     - 325
     - 48
     - ``u_regs.cfg_loss_timeout`` to the flow state RAM's data input
     - Loss timeout registered at the unit's input
   * - ``u_regs``
     - -8.027
     - 901
     - 36
     - ``rst_n`` to the counter RAM's write-back register
     - Not changed
   * - ``u_reasm``
     - -7.634
     - 281
     - 24
     - Free FIFO macro read data to its write-back register
     - Not changed
   * - ``u_spray``
     - -6.720
     - 62
     - 45
     - ``u_link_tx.link_state_reg`` to ``out_link_reg``
     - ``s_desc_ready`` leaves a flop (section 6.14)
   * - ``u_egr_sched``
     - -6.051
     - 124
     - 28
     - Free FIFO macro read data to ``unreserved``
     - ``free_lost`` leaves a flop
   * - ``u_ibuf_arb``
     - -3.790
     - 804
     - 21
     - Macro read data to the read data register
     - Answers from the RAM cores' read registers
   * - ``u_voq_mgr``
     - -3.713
     - 204
     - 49
     - ``u_tx_sched.quantum_reg`` through the pick to a state RAM write-back register
     - Scheduler pick shortened
   * - ``u_link_tx``
     - -2.977
     - 218
     - 46
     - ``u_link_rx.in_data_reg`` to ``u_list.replay_left``
     - ``replay_left`` removed, ``start_wait`` from a flop
   * - ``u_link_rx``
     - -1.497
     - 65
     - 20
     - ``rst_n`` to ``lcw_tx_ack``
     - Reset from a copy in ``gsf_top``
   * - ``u_credit_tbl``
     - -1.388
     - 21
     - 47
     - ``s2_source_reg`` to ``s3_cur_slot_reg``
     - S2 shortened without a new stage (section 6.14)
   * - ``u_tx_sched``
     - -0.118
     - 25
     - 14
     - ``rst_n`` to ``bal_reg``
     - Reset from a copy in ``gsf_top``

The peer controller, the segmenter and the credit table fail inside one
unit, from a flop through 44 to 47 levels, so their unit layouts with
positive slack (section 6.9) rest on wire lengths that the whole die does
not give them. ``repair_design`` sizes and buffers for slew and fanout only,
so every figure is pessimistic against a timing-driven flow.

The synthesis step alone was then run on commit afbffd3, the merged RTL of
this release before its last reset change (``make -C $FLOW_HOME
DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1 GSF_BUILD=small
WORK_HOME=... synth``). It counted 23,945 flop bits and 337,252 cells,
within the 24,000 limit. The release has one reset copy fewer, because the
register file takes ``rst_n`` from the port. That netlist was not placed.

4.6 Small build on commit a002a49, placed
-----------------------------------------

``make synth BUILD=small`` ran to its end on commit a002a49, the RTL of the
previous release, with ``FLOW_CORES=2``. It counted 23,943 flop bits,
332,673 cells after synthesis and 224,163 after placement, with 3,340,893
um2 of standard cells and 86 SRAM macros (9,738,967 um2). The
placement-stage figures are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Check
     - Worst slack (ns)
     - Total (ns)
     - Failing endpoints
   * - Setup, slow corner
     - -13.236
     - -15,080.917
     - 4,417
   * - Hold, slow corner
     - -0.360
     - -8.552
     - 93
   * - Setup, fast corner
     - 3.470
     - 0.000
     - 0
   * - Hold, fast corner
     - -0.163
     - -6.282
     - 140

Against commit fffe10a (section 4.5) the failing endpoints fell from 7,915
to 4,417 and the total negative slack from -34,321 ns to -15,081 ns. The
worst slack stayed near -13 ns, because the peer controller's batch path,
second on commit fffe10a, was not changed and is now the worst. The worst path into each
failing unit is given in the next table. The units not listed
(``u_link_rx``, ``u_tx_sched``, ``u_replay_ram``, the control queues and
the ports) meet setup.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 10 50

   * - Unit
     - Slack (ns)
     - Failing
     - Levels
     - Worst setup path, slow corner
   * - ``u_peer_ctl``
     - -13.236
     - 1,351
     - 57
     - ``u_batch.ice_skid_valid_reg`` through the batch's entry choice and the SECDED encoder to the entry RAM's data input
   * - ``u_voq_mgr``
     - -5.883
     - 259
     - 39
     - Head RAM macro read data to the next-pointer RAM's read address register
   * - ``u_regs``
     - -5.864
     - 601
     - 32
     - ``rst_n`` to the counter RAM's write-back register
   * - ``u_seg``
     - -5.601
     - 741
     - 36
     - ``in_pkt_reg`` to ``fin_mask_reg``
   * - ``u_ebuf_arb``
     - -5.558
     - 525
     - 19
     - Macro read data of bank 1 to the core's read register
   * - ``u_reseq``
     - -4.966
     - 537
     - 39
     - ``now_reg`` to the flow state RAM's data input
   * - ``u_credit_tbl``
     - -3.362
     - 61
     - 43
     - ``s2_source_reg`` to ``s3_ce_data_reg``
   * - ``u_ibuf_arb``
     - -2.613
     - 113
     - 21
     - Macro read data of bank 0 to the core's write-back flag
   * - ``u_reasm``
     - -2.385
     - 94
     - 29
     - Egress link RAM read data to ``out_rd_slot``
   * - ``u_link_tx``
     - -2.353
     - 29
     - 39
     - ``u_link_rx.in_data_reg`` to ``start_wait``
   * - ``u_egr_sched``
     - -1.723
     - 42
     - 45
     - ``s2_count_reg`` to ``unreserved``
   * - ``u_spray``
     - -1.627
     - 62
     - 27
     - A link health state of the register file to ``m_tx_desc``

The egress buffer arbiter's worst path fell from -13.121 ns to -5.558 ns,
because reassembly's read request now leaves flops. The register file's
path starts at the ``rst_n`` port, which the register file takes without a
flop, and runs through the counter RAM's initialization select.

4.7 Small build on commit 9c04d36, placed
-----------------------------------------

``make synth BUILD=small`` ran to its end on commit 9c04d36, the RTL of
this release, with ``FLOW_CORES=4``. It counted 23,979 flop bits, 334,545
cells after synthesis and 224,004 after placement, with 3,327,430 um2 of
standard cells and 86 SRAM macros. The placement-stage figures are given
in this table.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Check
     - Worst slack (ns)
     - Total (ns)
     - Failing endpoints
   * - Setup, slow corner
     - -11.666
     - -15,913.444
     - 4,665
   * - Hold, slow corner
     - -0.284
     - -9.200
     - 72
   * - Setup, fast corner
     - 2.669
     - 0.000
     - 0
   * - Hold, fast corner
     - -0.162
     - -7.430
     - 114

The peer controller's entry path is gone from the failing paths, and its
worst path fell from -13.236 ns (57 levels) to -7.030 ns (42 levels, from
its receiver into the owner's epoch registers). Spray's worst path fell
from -1.627 ns to -0.884 ns and the transmitter's from -2.353 ns to
-0.956 ns. The credit table's worst path now runs from its cursor RAM's
read data, and its S2 path no longer leads. Other units moved between the
two runs with no change to their logic (reassembly from -2.385 ns to
-10.972 ns, the ingress buffer from -2.613 ns to -6.438 ns), so the
placement-stage figures of a unit vary by several nanoseconds from one
placement to the next. The worst path into each failing unit is given in
the next table.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 10 50

   * - Unit
     - Slack (ns)
     - Failing
     - Levels
     - Worst setup path, slow corner
   * - ``u_reseq``
     - -11.666
     - 534
     - 43
     - ``u_timer.now_reg`` to the flow state RAM's data input
   * - ``u_reasm``
     - -10.972
     - 146
     - 26
     - Egress link RAM read data to ``u_port.out_rd_slot``
   * - ``u_regs``
     - -8.475
     - 817
     - 41
     - ``s_apb_paddr`` to the counter RAM's write-back register
   * - ``u_peer_ctl``
     - -7.030
     - 942
     - 42
     - ``u_rx.buf_rd_half`` to ``u_owner.own_epoch_reg``
   * - ``u_seg``
     - -7.005
     - 867
     - 44
     - ``in_pkt_reg`` to ``u_write.spare_data_reg``
   * - ``u_ibuf_arb``
     - -6.438
     - 326
     - 16
     - Macro read data of bank 0 to the core's write-back flag
   * - ``u_credit_tbl``
     - -5.278
     - 264
     - 24
     - Cursor RAM read data to its write-back register
   * - ``u_voq_mgr``
     - -4.815
     - 367
     - 32
     - Head RAM read data to the next-pointer RAM
   * - ``u_ebuf_arb``
     - -2.122
     - 253
     - 26
     - Macro read data of bank 0 to the core's write-back flag
   * - ``u_egr_sched``
     - -1.008
     - 107
     - 36
     - ``last_valid_reg`` to the grant RAM's write-back register
   * - ``u_link_tx``
     - -0.956
     - 10
     - 42
     - ``u_link_rx.in_data_reg`` to ``start_wait``
   * - ``u_spray``
     - -0.884
     - 32
     - 36
     - ``ctrl_skid_valid_reg`` to ``m_tx_desc``

4.8 Small build on commit ee98b71, placed
-----------------------------------------

``make synth BUILD=small FLOW_CORES=4`` ran to its end on commit ee98b71 in
32 minutes, beside three simulation builds. That commit holds the repairs
of the control cell composition, the resync exchange, the spray discard,
the egress scheduler's event path, the admission check, the dropped chain
hand-over, the short reset and the malformed control cells. It counted
23,969 flop bits, 337,119 cells after synthesis and 224,489 after
placement, with 3,327,499 um2 of standard cells and 86 SRAM macros. The
placement-stage figures are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Check
     - Worst slack (ns)
     - Total (ns)
     - Failing endpoints
   * - Setup, slow corner
     - -15.015
     - -12,529.289
     - 3,738
   * - Hold, slow corner
     - -0.383
     - -14.346
     - 102
   * - Setup, fast corner
     - 1.018
     - 0.000
     - 0
   * - Hold, fast corner
     - -0.180
     - -9.316
     - 144

The worst path into each failing unit is given in the next table. Units
moved again by several nanoseconds against section 4.7, those with no
change to their logic included (the ingress buffer arbiter from -6.438 ns
to -3.124 ns), so a unit's figure here is not a measure of this round's
changes alone.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 10 50

   * - Unit
     - Slack (ns)
     - Failing
     - Levels
     - Worst setup path, slow corner
   * - ``u_reasm``
     - -15.015
     - 396
     - 52
     - ``u_upd.p2_word_reg`` to the reassembly RAM's data input
   * - ``u_peer_ctl``
     - -9.201
     - 1,059
     - 45
     - ``u_rx.buf_rd_half`` to ``u_owner.no_state_reg``
   * - ``u_regs``
     - -7.134
     - 804
     - 36
     - ``s_apb_paddr`` to the counter RAM's write-back register
   * - ``u_voq_mgr``
     - -6.358
     - 171
     - 32
     - Head RAM read data to the next-pointer RAM
   * - ``u_credit_tbl``
     - -5.552
     - 103
     - 53
     - ``s2_source_reg`` to ``s3_ce_data_reg``
   * - ``u_link_tx``
     - -4.059
     - 114
     - 45
     - ``u_link_rx.in_data_reg`` to ``start_wait``
   * - ``u_ebuf_arb``
     - -3.300
     - 456
     - 21
     - Macro read data of bank 1 to the core's write-back flag
   * - ``u_ibuf_arb``
     - -3.124
     - 458
     - 22
     - Macro read data of bank 1 to the core's write-back flag
   * - ``u_egr_sched``
     - -2.345
     - 41
     - 51
     - ``s2_count_reg`` to ``unreserved``
   * - ``u_reseq``
     - -2.334
     - 133
     - 23
     - ``u_rel.init_done`` to the start RAM's write-back register
   * - ``u_seg``
     - -0.415
     - 3
     - 34
     - ``in_pkt_reg`` to ``ev_drop_giant``

Spray (+1.342 ns), the link receivers (+2.238 ns) and the transmit
scheduler (+4.436 ns) meet setup. The synthesized netlist of this run
passed ``make gate``: the reset check with 152 valid flops and 10 port bits
known for 3,014 cycles after reset, and the looped one-packet test.

4.9 Small build placed with timing repair
-----------------------------------------

From this release ``make synth`` places the whole design with timing-driven
global placement and runs the flow's detailed placement and post-placement
timing repair before it times the result (section 1). The steps before
``repair_design`` had left the long nets between the SRAM macros and their
logic unsized, so the figures of sections 4.5 to 4.8 overstate the path
delays by several nanoseconds. Two runs of the new steps were completed in
one round, each beside simulation builds and unit layouts on 8 cores, and
took about 85 and 45 minutes, and two more in the next, about an hour
each. Their figures at the slow and fast corners are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Commit
     - Slow setup (ns)
     - Failing
     - Slow hold (ns)
     - Fast setup (ns)
   * - f77fddd (release RTL of section 4.8 plus one flop)
     - -0.931
     - 52
     - +0.006
     - +6.070
   * - bef171d (RAM read code register, start wait, resequencer flag)
     - -0.166
     - 2
     - +0.008
     - +6.061
   * - 566b2b7 (previous release)
     - -0.045
     - 2
     - +0.009
     - +6.617
   * - e3c4caa (previous release)
     - +0.050
     - 0
     - +0.006
     - +6.551
   * - 6f14041 (freeze stamp of state entries)
     - -1.758
     - 2
     - +0.001
     - +6.276
   * - 4346f84 (this release's RTL)
     - +0.008
     - 0
     - +0.004
     - +6.912

Fast-corner hold is +0.001 ns in both runs. On commit f77fddd the failing
endpoints were the resequencer's loss timer RAM write-back (-0.931 ns, 45
endpoints, the macro's read data decoded into the write-back register), the
VOQ manager's head RAM read data into the next-pointer RAM's address
(-0.111 ns), reassembly's state RAM read data into ``p2_word_reg``
(-0.017 ns) and the APB address into the counter RAM's enable
(-0.003 ns). The SRAM macros take about 5.2 ns from clock to read data at
the slow corner, so a path that starts at a macro has about 10 ns for its
wires and logic.

Commit bef171d (timed on a copy whose documents differ) adds the
``READ_CODE`` option of the one-port RAM core,
which registers the code word off the macro and decodes it behind the
register, to the loss timer RAM and both buffer arbiters. Its two failing
endpoints are the egress buffer arbiter's write-back, from the code
register through the decoder and encoder to a macro's data input
(-0.166 ns, 29 levels), and the resequencer's run sequence into a window
RAM's write data (-0.040 ns, 43 levels). The worst paths of the other units
had between +0.076 ns (reassembly, initialization index into the state
RAM's enable) and +10 ns.

Commit 566b2b7 (23,975 flop bits, 335,698 cells) failed at two endpoints,
the two mirrored copies of the VOQ manager's next-pointer RAM, whose read
enable follows the head RAM's read data through its SECDED decoder and the
list-empty test in the same cycle (-0.045 ns, 37 levels). Commit e3c4caa
(23,988 flop bits, 334,985 cells) adds the register file's unit reset
input, the spray unit's control cell report and the peer controller's
state set placement, and has no failing endpoint. Its worst paths are
reassembly's link RAM read data into the output read slot (+0.050 ns),
the same VOQ manager path (+0.064 ns) and the ingress buffer arbiter's
write-back from its code register into a macro (+0.073 ns). The VOQ
manager path is unchanged in the RTL, so its margin depends on placement.
Hold is met at both corners, by +0.001 ns at the fast corner.

Commit 6f14041 (23,993 flop bits, 336,229 cells) adds the freeze stamp of
the credit table's state entries, five flop bits in the freeze sequencer.
It failed at two endpoints, both write-backs from a buffer arbiter's code
register through the decoder, the port's write data select and the
encoder into a macro: the egress arbiter's by 1.758 ns (38 levels) and the
ingress arbiter's by 0.000 ns. The RTL of these paths is that of commit
e3c4caa, where they had +0.073 ns or more, so their margin depended on
placement. Commit 4346f84 writes the corrected code word of the copy that
decodes straight back, without the encoder (the decoder gives the code
word with its flipped bit put back), and has 23,993 flop bits, 342,125
cells and no failing endpoint. Its worst paths are reassembly's free RAM
read data into ``free_total_reg`` (+0.008 ns, 29 levels), the egress
arbiter's write path from a link receiver's select into a macro
(+0.415 ns), the resequencer's window RAM read data into its output FIFO
(+0.482 ns) and the peer controller's receive path into the classes seen
(+0.587 ns). The ingress arbiter's worst path has +4.136 ns. Hold is met
at both corners, by +0.000 ns at the fast corner.

5 Where the cells go


The small build maps to 278,029 cells for 20,015 flop bits on commit
6076ba3, and the large build to 420,351 on the same commit. The cell types
of the small build's ``synth_stat.txt`` show where they go:

* Buffers. 151,372 cells (54%) are buffers and delay cells
  (``sg13g2_buf_1`` 135,348, ``sg13g2_buf_2`` 14,189 and
  ``sg13g2_dlygate4sd1_1`` 1,834), inserted by the ``buffer`` step of the
  flow's ``abc`` speed script on the flattened netlist. The floorplan step
  removes 116,773 of them, leaving 161,176 standard cells, and
  ``repair_design`` then buffers the placed netlist again. A unit
  synthesized alone has 6% (``replay_ram``) to 29% (``ebuf_arb``) buffers.
* CRC and SECDED logic. 25,470 cells are XOR and XNOR gates. Synthesized
  alone, the egress buffer arbiter has 5,062 of them in the SECDED
  encoders and decoders of its 16 macros, the segmenter 3,761 in its
  CRC-32 and CRC-16 updates, and the ingress buffer arbiter 2,383.
* Logic per link. 17,989 cells are ``mux2`` and ``mux4``. A link
  transmitter and a link receiver alone have about 790 each, mostly in
  their half-cell data selects, so the four links of the small build hold
  about 6,300. The egress buffer arbiter (2,316), the resequencer (1,595)
  and the ingress buffer arbiter (1,072) hold most of the rest.
* Logic per peer. The peer controller, the egress scheduler and the
  registers hold state and logic per peer or per flow, so they grow with
  the number of nodes and classes of the large build.

The flow's area-oriented mapping (``ABC_AREA=1``, script
``abc_area.script``) was tried on four units at the small build's
parameters. Each was synthesized in the flow alone, and its synthesized
netlist (``1_synth.odb``) was timed without wires, with the unit port
budget of section 2, by a short OpenROAD script run through the flow's
``make run``. That script is not kept in the repository. The results are
given in this table. The area script replaced most multiplexer cells by
simple gates (in ``seg`` 378 of them became 45), so it gave more cells and
more area in every unit, and it changed the worst slack by less than
1.1 ns either way. It was therefore not adopted.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Unit
     - Cells, speed
     - Cells, area
     - Area (um2), speed
     - Area (um2), area
     - Slow slack (ns), speed
     - Slow slack (ns), area
   * - ``seg``
     - 11,976
     - 14,365
     - 164,319
     - 188,230
     - -5.331
     - -6.413
   * - ``link_rx``
     - 2,830
     - 3,990
     - 62,332
     - 66,741
     - -2.054
     - -1.932
   * - ``reseq``
     - 11,374
     - 14,232
     - 181,652
     - 184,461
     - -2.800
     - -2.349
   * - ``ebuf_arb``
     - 22,088
     - 32,758
     - 305,518
     - 372,763
     - -3.642
     - -3.717

Cells and areas in this table are standard cells only. The units were
synthesized with ``make synth`` in ``$FLOW_HOME`` on the unit
configuration of ``syn/config.mk`` (``GSF_UNIT``), with ``ABC_AREA=1`` for
the area columns, on commit 6076ba3.

6 Layout unit by unit


``make pnr`` runs the whole flow (``make finish`` in ``$FLOW_HOME``) on each
unit in turn, with three cores (``FLOW_CORES``), then times the routed unit with
``syn/sta.tcl`` on the flow's extracted parasitics and prints one line per
unit with ``syn/pnr_report.py``. Outputs are under
``build/pnr/<build>/<unit>``, and ``make pnr PNR_RUNS="small/spray"``
runs a subset. A unit is clean when every net is routed, the detailed
router reports no DRC violation, and no setup or hold slack is negative at
either corner. The report fails when a unit is not clean, or when one of
its reports, report sections or metrics is missing or a line cannot be
parsed.

Below the table the report gives the worst failing path of each unit at
each corner, with its slack, logic levels, start and end. A path from an
input port to an output port with no register is marked as such, and the
worst path with a register or macro at one end is given beside it. Such a
path is a fault of the unit boundary in the RTL, because the port budget of
section 2 leaves it no time.

Every unit is laid out at the small build's parameters. One link
transmitter and one link receiver stand for their copies. The units whose
size grows with the large build are laid out at the large build's
parameters too. The parameters are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Build
     - Parameters
     - Units
   * - Small
     - 16 nodes, 4 classes, 4 links, 1,024-cell buffers
     - ``replay_ram``, ``spray``, ``tx_sched``, ``link_tx``, ``link_rx``,
       ``seg``, ``credit_tbl``, ``reseq``, ``egr_sched``, ``regs``,
       ``peer_ctl``, ``reasm``, ``voq_mgr``, ``ibuf_arb``, ``ebuf_arb``
   * - Large
     - 64 nodes, 8 classes, 6 links, 2,048-cell buffers
     - ``tx_sched``, ``regs``, ``egr_sched``, ``peer_ctl``

6.1 Runs of commit 0fad92f
--------------------------

The units of this table were laid out from the RTL of commit 0fad92f with
the settings of section 3, each with ``make pnr FLOW_CORES=2`` and the
``PNR_RUNS`` of the first column, two units at a time on a shared machine.
The figures of a finished unit are those printed by ``syn/pnr_report.py``.
A unit that did not finish gives the flow's figures from its last completed
step. There the flow reports setup and hold slack as the worst over both
corners, and the corner in brackets is that of the worst path. The wire
length of such a unit is that of the global route. The figures are given
in this table.

.. list-table::
   :header-rows: 1
   :widths: 14 8 10 10 6 12 12 28

   * - ``PNR_RUNS``
     - Cells
     - Area (um2)
     - Wire (um)
     - DRC
     - Setup slow, fast (ns)
     - Hold slow, fast (ns)
     - Outcome
   * - ``small/link_tx``
     - 5,952
     - 99,839
     - 190,759
     - 0
     - -3.121, -1.427
     - 0.497, 0.183
     - Finished with every net routed. Fails setup at 26 endpoints, all of
       them output ports reached from input ports
   * - ``small/reseq``
     - 20,030
     - 278,616
     - 1,532,916
     - 12,758 after iteration 0
     - -3.381 (slow)
     - 0.197 (fast)
     - After global routing, with no overflow. Stopped in iteration 1 of
       detailed routing
   * - ``small/credit_tbl``
     - 15,004
     - 214,507
     - 1,616,227
     - 10,813 after iteration 0
     - -1.353 (slow)
     - 0.193 (fast)
     - After global routing, with no overflow. Stopped in iteration 1 of
       detailed routing
   * - ``small/reseq``, 20 um halo
     - 19,739
     - 274,129
     - 2,210,071
     - not reached
     - -4.871 (slow)
     - 0.200 (fast)
     - After clock tree synthesis. Global routing failed with congestion
       (``GRT-0116``, 1,164 overflow) between macros placed pin edge to pin
       edge

The resequencer and the credit table were stopped in iteration 1 of
detailed routing when the time set aside for layout ran out. The
violation count after iteration 0 is the router's first pass and says
little about the final count, which fell from 2,343 to 0 in
``link_tx``. Reassembly had been stopped in macro placement to make room for the resequencer's second run, and was not
started again. These units were not reached: ``voq_mgr``, ``egr_sched``,
``regs``, ``peer_ctl``, ``reasm``, ``ibuf_arb``, ``seg`` and ``ebuf_arb``
of the small build, and ``regs``, ``egr_sched`` and ``peer_ctl`` of the
large build. ``replay_ram``, ``spray`` and both builds of ``tx_sched`` were laid out
after their RTL changes (section 6.3), and ``link_rx`` was not laid out.
Section 6.4 gives later runs of ``ibuf_arb``, ``ebuf_arb`` and ``regs``.

The resequencer's first run had the 20 um macro halo of the earlier
settings. Two pairs of macros (window RAM banks 0 and 1, and the two copies
of the end RAM) were placed with their pin edges facing each other across a
40 um channel. Global routing ended with 1,164 overflow, in those channels
and near other macro pins, at 9% total usage. With the 40 um halo of
section 3 the macro placer kept the pin edges apart, and global routing of
the same RTL finished without overflow.

6.2 Failing paths
-----------------

The worst setup path of each unit that misses timing, and a failing path
between registers or macros where there is one, are given in this table at
the slow corner. For a finished unit the path comes from
``syn/pnr_report.py``, and for a stopped unit from the flow's report of its
last completed step. Levels count every cell on the path, buffers
included.

.. list-table::
   :header-rows: 1
   :widths: 14 10 8 24 24 20

   * - Unit
     - Slack (ns)
     - Levels
     - Start
     - End
     - Kind
   * - ``link_tx``
     - -3.121
     - 16
     - ``lcw_rx_ack[0]``
     - ``ev_replay_limit``
     - Input port to output port
   * - ``reseq``
     - -3.381
     - 13
     - ``seta_flow[0]``
     - ``seta_ready``
     - Input port to output port
   * - ``reseq``
     - -0.150
     - 22
     - End RAM macro (``u_rel.u_end_ram``, mirror copy), ``A_DOUT[10]``
     - Ready RAM macro (``u_rel.u_ready_ram``, mirror copy), ``B_MEN``
     - Macro to macro
   * - ``credit_tbl``
     - -1.353
     - 7
     - ``ce_in[43]``
     - ``ce_in_ready``
     - Input port to output port

The worst path of every unit runs from an input port to an output port
with no register, so it cannot meet the port budget of section 2 in any
layout. In the full design each extends a path of the neighbouring units.
These are faults of the unit boundaries, to be fixed in the RTL by a
register on one side. The flow settings are not changed for them.

* In ``link_tx`` the replay event of ``gsf_link_tx_list`` is decoded from
  the link control word input (``lcw_rx_ack``) in the same cycle and
  reaches ``ev_replay_limit`` and ``ev_replay`` through logic only. The
  cell launch (``ev_cell_tx``) and the buffer read request
  (``buf_rd_valid``, ``buf_rd_slot``) also depend on ``lcw_rx_ack`` and
  ``link_state`` without a register. The worst path with a register or
  macro at one end has 1.760 ns of slack at the slow corner.
* In ``reseq`` the set-A request is accepted (``seta_ready``) by comparing
  ``seta_flow`` with the flows held in the pipeline stages in the same
  cycle.
* In ``credit_tbl`` the ready of the control entry input
  (``ce_in_ready``) is decoded from the entry's own type bits in ``ce_in``.
  Section 6.3 gives the fix.

One path of the resequencer also fails between registers. The end RAM's
read data passes through its SECDED decode and the release logic of
``gsf_reseq_rel`` into the memory enable of the ready RAM in the same
cycle, with -0.150 ns at the slow corner after global routing. The macro's
clock-to-output delay (5.15 ns) takes a third of the period, so this read
needs a register stage before it steers the other RAM. Both resequencer
paths have since been removed in the RTL (section 6.3).

6.3 Units with registered boundaries
------------------------------------

The replay RAM and the spray unit now have registered boundaries. The
replay RAM registers its round-robin grant and the read data it returns.
The spray unit takes each of its three sources through a one-entry skid
register, so every ready it drives comes from a flop, and the link
transmitter drives its hand-back valid from a flop. The spray unit's skid
registers add 171 flop bits. Both units were laid out again from the RTL of
commit 3299fe3, with their floorplan lines of ``syn/config.mk`` unchanged and the 20 um macro halo of the settings of that commit,
as two runs side by side of one core each (``make pnr
PNR_RUNS="small/replay_ram" FLOW_CORES=1`` and the same for
``small/spray``). Both finished clean, and their figures are given in
this table. They are the lines of ``syn/pnr_report.py``
(``python3 syn/pnr_report.py build/pnr small/replay_ram small/spray``),
with slack as the worst of both corners.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 18 34

   * - ``PNR_RUNS``
     - Cells
     - Area (um2)
     - Worst setup, hold (ns)
     - Outcome
   * - ``small/replay_ram``
     - 2,491
     - 34,436
     - 3.336, 0.150
     - Clean. Every net routed, no DRC violation, 248,493 um of wire.
       Setup slack 3.336 ns slow and 5.822 ns fast, hold slack 0.299 ns
       slow and 0.150 ns fast. Antenna repair took three rounds and 16
       diodes
   * - ``small/spray``
     - 2,190
     - 35,067
     - 1.547, 0.192
     - Clean. Every net routed, no DRC violation, 72,104 um of wire.
       Setup slack 1.547 ns slow and 5.188 ns fast, hold slack 0.620 ns
       slow and 0.192 ns fast

The worst setup path of the replay RAM now runs from the write data inputs
(``rp_wdata``) into the macro, and that of the spray unit from a descriptor
input (``s_ctrl_desc``) to the output register (``m_tx_desc``). Neither unit
has a path from an input to an output without a register.

The transmit scheduler was given a registered boundary in the same way. Its
enable, strict level and quanta are registered at its inputs, and the
destination state reaches a pick only through the registered candidates, so
no input reaches an output in the same cycle (a Yosys cone search from the
outputs, stopped at flops, finds no input port). It was laid out again from
the RTL of commit 3e2eb36 with ``make pnr PNR_RUNS="small/tx_sched
large/tx_sched" FLOW_CORES=2``. The small run finished, and
``syn/pnr_report.py`` gave the figures in the next table. Slack is in ns.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 12 8 10 8 8 8 8

   * - ``PNR_RUNS``
     - Cells
     - Area (um2)
     - Wire (um)
     - DRC
     - Unrouted
     - Slow setup
     - Slow hold
     - Fast setup
     - Fast hold
   * - ``small/tx_sched``
     - 4,592
     - 68,934.5
     - 149,603
     - 0
     - 0
     - 1.730
     - 0.477
     - 5.200
     - 0.186

The small transmit scheduler is therefore clean. Its worst setup path
starts at the strict level register and ends at ``cdq_voq`` (the pick that
also drives ``deq_voq``), inside the output budget. The large run (``large/tx_sched``) was started after it and
stopped in global placement. Its last completed step was the floorplan
with its power grid, at 21,045 cells and 257,327 um2, where the flow
reported a worst setup slack of 1.796 ns and a worst hold slack of 0.054 ns
before placement. The large unit has not been laid out clean.

The credit table was given a registered boundary as well. Credit entries
from the peer controller (``ce_in``) wait in a two-entry buffer, and
``ce_in_ready`` is driven by the buffer's count flops and the
initialization flag alone. Before, it was decoded from the entry's type
bits and from the dequeue request (``cdq_valid``), which takes the
pipeline slot ahead of an entry. The Yosys statistics of the flow's
synthesis step give the unit 1,431 flops against 1,354 on commit 52a0eb8,
so the buffer and the flush announcement (Garryowen-SF Interface
Specification, section 7.9) add 77 flop bits. The unit was synthesized
from the RTL of commit b3f6f5a and taken through the first floorplan step
of the flow (``make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk
NUM_CORES=1 GSF_BUILD=small GSF_UNIT=credit_tbl WORK_HOME=<dir>
<dir>/results/ihp-sg13g2/gsf_credit_tbl_small/base/2_1_floorplan.odb``).
Macro placement and the power grid were not run. The floorplan netlist
was then timed in OpenROAD, with ideal clocks and no wire parasitics. An
unconstrained search from every input port to every output port
(``find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs]
-unconstrained``) found no path, where the same search on commit 52a0eb8
found ``cdq_valid`` to ``ce_in_ready``. ``ce_in_ready`` now starts at the
``init_done`` flop with 6.666 ns of slack at the slow corner. The worst
setup paths of the floorplan step are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 14 14 36 36

   * - Corner
     - Slack (ns)
     - Start
     - End
   * - Slow
     - 3.055
     - ``cfg_refresh_time[1]``
     - ``u_src.refresh_timer_reg[10]``
   * - Fast
     - 5.659
     - ``cfg_refresh_time[1]``
     - ``u_src.refresh_timer_reg[10]``

These figures come before placement and say nothing of routing. The unit
has not been laid out again, so its setup slack after routing is not known.

The link transmitter's event outputs (``ev_cell_tx``, ``ev_replay``,
``ev_replay_limit``, ``ev_cell_lost`` and ``ev_underrun``) were registered
after the run of section 6.1, in commit b14f492, so its worst path of that
run no longer exists.

The link transmitter and receiver were then given registered boundaries.
Each keeps a registered copy of its link state. The transmitter drives
``s_desc_ready`` and ``start_wait`` from its own flops only and starts a
buffer read on registered state only. The receiver asks the shared data
slot stage for a slot from a flop and the stage answers from its own flop,
the control slot pop is registered, and the receiver's events leave from
flops. The hand-back arbiter of ``gsf_top`` registers its grant. These
add 114 flop bits to the small build, counted from the RTL (4 per
transmitter, 11 per receiver, 48 in the slot stage and 6 in the arbiter).
A Yosys cone search from the outputs of each unit, stopped at flops, finds
no input port of the receiver on commit 51b5d8d, against five on commit
b14f492. For the
transmitter it finds three input ports, against nine on commit b14f492:
``buf_rsp_valid`` still reaches ``buf_rd_valid``, ``buf_rd_slot`` and
``buf_rd_half``, because a read may be issued in the cycle that answers the
one before, and ``lcw_tx_req`` and ``pcs_tx_ready`` still reach
``lcw_tx_done``.

Neither unit has been laid out again. The transmitter was taken through
the flow's floorplan step on the RTL of commit 51b5d8d (``make floorplan``
in ``$FLOW_HOME`` with ``GSF_BUILD=small`` and ``GSF_UNIT=link_tx``), and
the floorplan database was timed in OpenROAD at both corners without wire
parasitics, with a search for paths from input ports to output ports. The
transmitter (3,616 cells) misses setup by 1.042 ns at the slow corner and
0.614 ns at the fast corner, at 14 endpoints. Its failing paths include the
port-to-port paths named above, and the worst runs from ``buf_rsp_valid``
to ``buf_rd_slot``.
The receiver (2,860 cells) was taken through the same steps on the same
commit. It meets setup with 4.441 ns at the slow corner and 6.202 ns at the
fast corner and has no port-to-port path. Its worst path runs from the input
word register (``in_data_reg``) through the LCW CRC-8 check to
``rx_activity``.

A further step removed those paths, with two buffer reads in flight and
``lcw_tx_done`` driven from a flop (commit a0b5643). Its floorplans met
setup with no port-to-port path in either unit (transmitter 4.370 ns slow
and 6.195 ns fast, receiver 4.470 ns and 6.215 ns), but ``make test``
(with ``TEST_FILTER``) then measured 3.888 Gb/s in ``sys_quad_throughput``, below the 3.891 Gb/s
target, against 3.900 Gb/s on commit cf9c661, and
``top_tx_all_links_start_large`` failed again. The step was therefore
taken out in commit 51b5d8d.

The LCW handshake was then registered again on its own, with one buffer
read in flight as before. The transmitter reports a sent LCW on
``lcw_tx_done`` from a flop in the cycle after the word was chosen, which
is the cycle in which the word is on ``pcs_tx_data``, and ignores the
request still standing in that cycle. The receiver keeps a NAK, an entry to
up or a cell accepted in the cycle of the word for the next LCW, so a
second request stands while the first is still being reported, and it
restarts its ACK and keep-alive timers from the count they would have
reached. An LCW therefore leaves in the same cycle as before, and the
receiver sends no extra LCW and loses none. The receiver decodes idle words
and LCWs, CRC-8 included, on the way into its input register, so
``lcw_rx_valid`` and ``rx_activity`` come from flops. A good cell counts as
receive activity one cycle after its last word. The replay list keeps its
credit room, list room and count of cells left to replay in flops,
computed from the next sequences, because all three fed ``start_wait`` and
the buffer read request through a subtractor. These changes are in
commits de8271c and f02b305.

``make test TEST_FILTER='^sys_quad_throughput$' COVERAGE=0`` measured
3.936, 3.913, 3.933 and 3.922 Gb/s at nodes 0 to 3 on commit de8271c,
and the model of commit f02b305 run with the same arguments measured the
same. These are the figures of commit 18d16af to the last digit, so the
registered handshake
costs no cycle of throughput. Commit a0b5643 differed from commit de8271c
in its fetch, with a second buffer read in flight, and in a receiver that
restarted its ACK and keep-alive timers one cycle late, which sends fewer
LCWs and not more. Its loss of throughput therefore came with the second
buffer read, but the mechanism was not found. A run of the transmitters of
commit de8271c with the fetch of commit a0b5643 was stopped by the test
runner's 900 s limit at cycle 120,000 on the loaded machine, before the
measurement window, and gave no throughput figure.

Both units were taken through the flow's floorplan and placement steps
(``make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1
GSF_BUILD=small GSF_UNIT=<unit> WORK_HOME=$PWD/build/pnr/small/<unit>
floorplan``, then ``place``). The databases were timed in OpenROAD at
each corner, the placed one with parasitics estimated from placement, and
searched for paths from input ports to output ports (``find_timing_paths
-from [all_inputs -no_clocks] -to [all_outputs] -unconstrained``). The
worst setup slack is given in this table, over every path and over the
paths that do not start at ``buf_rsp_valid``.

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 16 16 30

   * - Unit
     - Commit
     - Step
     - Slow (ns)
     - Fast (ns)
     - Paths from input to output port
   * - ``link_rx``
     - de8271c
     - Floorplan
     - 2.890
     - 3.732
     - None
   * - ``link_rx``
     - de8271c
     - Placement
     - 1.786
     - 3.291
     - None
   * - ``link_tx``
     - f02b305
     - Floorplan
     - -1.764 (2.221 without ``buf_rsp_valid``)
     - -0.913 (3.455 without ``buf_rsp_valid``)
     - ``buf_rsp_valid`` to ``buf_rd_valid``, ``buf_rd_slot`` and
       ``buf_rd_half``
   * - ``link_tx``
     - f02b305
     - Placement
     - -1.911 (1.807 without ``buf_rsp_valid``)
     - -0.976 (3.309 without ``buf_rsp_valid``)
     - The same

No path from ``lcw_tx_req`` or ``pcs_tx_ready`` to ``lcw_tx_done`` is
left, and a search from every other input port of the placed transmitter
finds no output port. The remaining port-to-port paths belong to the
half-cell fetch, which issues a read in the cycle that answers the one
before, so the transmitter can't be laid out clean until the fetch changes.
Without them its worst placed path runs from a register to ``start_wait``,
and its worst path from an input port (``lcw_rx_ack``) ends at the
descriptor register of the cell in transmission with 4.005 ns of slack at
the slow corner. Hold slack after placement is 0.376 ns slow and 0.111 ns
fast before any hold repair.

``link_rx`` was then laid out from commit de8271c with ``make pnr
PNR_RUNS="small/link_rx" FLOW_CORES=1``. It is clean, and the figures of
``syn/pnr_report.py`` are given in this table. Slack is in ns.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 12 8 10 8 8 8 8

   * - ``PNR_RUNS``
     - Cells
     - Area (um2)
     - Wire (um)
     - DRC
     - Unrouted
     - Slow setup
     - Slow hold
     - Fast setup
     - Fast hold
   * - ``small/link_rx``
     - 4,848
     - 88,101.8
     - 144,231
     - 0
     - 0
     - 1.577
     - 0.388
     - 3.251
     - 0.174

Its worst setup path at both corners runs from the half-write select
register (``wr_sel_reg``) to ``buf_wr_data``, through five cells.

The resequencer now has a registered boundary as well. The issue slot of
each cycle is given one cycle ahead to one of its four kinds of request
port (a link receiver's descriptor, a set of the next sequence, a loss
timer arming or a next-expected query), and each ready is that port's turn
register. A turn goes only to a request that was already waiting, and it is
checked against the operation issued beside it, so every requester must
hold its request and payload until it is taken, as the link receivers and
the peer controller do. A descriptor is therefore taken one cycle later
than before. The ready queue's pop no longer counts a run taken in the
same cycle as gone, so the end RAM's read and its SECDED decode end at
registers. The stage between the ready queue and the release runs has a
third entry, which keeps three pops in four cycles. The change adds 40
flop bits in the small build and 46 in the large build.

A Yosys cone search from the unit's outputs, stopped at flops and RAM
arrays, finds no input port at either build's parameters. On commit
52a0eb8 it found nine, ``seta_flow`` among them. A search back from the
inputs of every SRAM model, stopped the same way, finds no other RAM's
decoder, where on commit 52a0eb8 it found the end RAM's.

The small unit was taken through the flow up to its floorplan with ``make
-C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1 GSF_BUILD=small
GSF_UNIT=reseq WORK_HOME=$PWD/build/pnr/small/reseq floorplan``, from the
RTL of commit c7f3259. The figures of the floorplan's own timing report
(``2_floorplan_final.rpt``) are given in this table, at the slow corner
with ideal clocks and no wire load. The unit was not laid out further.

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - Path
     - Slack (ns)
     - Start and end
   * - Worst setup path
     - 3.602
     - ``cfg_loss_timeout[0]`` through the expiry compare, the issue
       choice and the link arbiter to the turn register of
       ``s_data_ready[2]``, 24 levels
   * - Worst hold path
     - -0.590
     - Flow state RAM write-back register to the macro's data input,
       before any hold repair

The segmenter and the VOQ manager were given registered boundaries as
well. Every request port of the VOQ manager other than the dequeue (splice,
admission, link RAM entry, dropped chain, flush and indirect access) lands
in a buffer of one or two entries, and its ready is the buffer's full flag.
The issue choice of the state pipeline reads the buffered requests, and
the dequeue keeps its place ahead of them, so the dequeue answers keep
their latency and one VOQ is still picked every four cycles. The dequeue
reads the link RAMs in S1 instead of S2, and the new head, the position
and the descriptor are registered into S3, so ``deq_last`` and
``flush_done_valid`` come from flops. A data slot released by a link
waits in a holding register per link until the free FIFO takes it, and
``rel_ready`` is that register's empty flag. The segmenter pops the free
FIFO from a flop one cycle after it takes the slot, and a take in that
cycle uses the entry behind the head, which the free FIFO now also
drives. Its buffer writes leave from a write register loaded from the
pending halves.

Both units were taken through the flow's first floorplan step with
``make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1
GSF_BUILD=small GSF_UNIT=<unit> WORK_HOME=<dir>
<dir>/results/ihp-sg13g2/gsf_<unit>_small/base/2_1_floorplan.odb``, and
the floorplan netlist was timed in OpenROAD at both corners with ideal
clocks and no wire parasitics, with an unconstrained search from every
input port to every output port. The figures are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 14 14 12 12 16 32

   * - Unit
     - Commit
     - Slow (ns)
     - Fast (ns)
     - Input to output
     - Worst path
   * - ``seg``
     - 18d16af
     - -2.199
     - -1.099
     - 1
     - ``lnk_wr_ready`` through the beat decision to ``free_pop``
   * - ``seg``
     - 55dbfc9
     - 3.665
     - 4.063
     - 0
     - ``lq_count_reg`` to ``lnk_wr_valid``
   * - ``voq_mgr``
     - 18d16af
     - -5.244
     - -1.061
     - 11
     - Descriptor RAM macro through its SECDED decoder to
       ``flush_done_valid`` (slow), ``rel_ctrl`` to ``rel_ready`` (fast)
   * - ``voq_mgr``
     - 55dbfc9
     - 1.735
     - 3.255
     - 0
     - ``cpool_free_reg`` through the pool's first-free search to
       ``cpool_slot``

On commit 18d16af the input-to-output paths of the VOQ manager were
``deq_valid`` and the splice, admission, flush and indirect requests to
their readies, ``lnk_wr_valid`` to ``lnk_wr_ready`` and ``drop_ready``,
``cur_req_valid`` to ``cur_req_ready`` and ``rel_ctrl`` and ``rel_valid``
to ``rel_ready``. In the whole design the first of them closed a loop from
the transmit scheduler's pick through the VOQ manager's issue choice to the
segmenter's splice hand-over. ``cur_req_ready`` now depends on the
packet RAM's use in S2 alone. The segmenter's slot and chain update ends
at its pending half registers, and its worst register-to-register path has
more slack than the outputs of the table.

The segmenter was then placed with the flow's ``place`` target on the same
work area (commit 55dbfc9) and timed on ``3_place.odb`` with placement
parasitics (``estimate_parasitics -placement``). Its worst setup slack is
3.395 ns at the slow corner and 3.964 ns at the fast corner, both on the
``free_pop`` output, its worst hold slack before clock tree synthesis is
0.372 ns slow and 0.108 ns fast, and the search from inputs to outputs
finds no path.

The VOQ manager was placed and timed in the same way, with its macros
placed and its power grid built by the floorplan steps. Its worst setup
slack is 1.139 ns at the slow corner and 3.019 ns at the fast corner, on
the control pool's first-free search into ``cpool_slot``, and
``flush_done_valid`` now has 1.333 ns at the slow corner. Hold slack is
-0.212 ns slow and -0.166 ns fast at the data and address inputs of the
threshold RAM macro, before the hold repair of clock tree synthesis. The
search from inputs to outputs finds no path.

The segmenter is laid out from commit e950166 with ``make pnr
PNR_RUNS="small/seg" FLOW_CORES=1`` on a clone of that commit. That run had
not finished when this was written, so its routed figures are not given.

The egress scheduler now has a registered boundary too. Credit entries
from the peer controller (``ce_in``) wait in a two-entry buffer, so
``ce_in_ready`` comes from the buffer's count flops and the initialization
flag, where it was decoded from the entry's type bits. The state mark (``mark_valid``,
``mark_flow``, ``mark_cells``) and ``unreserved`` leave from flops, one
cycle later than before for the mark. The ``GRANT`` event now comes from
the peer controller, which counts grant entries as they are placed in cells. ``unreserved`` holds
the space that the next cycle's reservation sees, so a free entry lost in
the current cycle no longer reaches it through logic. The shaper's grant
op takes its tokens into a register in S1, so the compute stage reads the
token limit from a flop.

Each build of the unit was synthesized from the RTL of commit 2bac424 and
taken through the first floorplan step of the flow (``make -C $FLOW_HOME
DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1 GSF_BUILD=<build>
GSF_UNIT=egr_sched WORK_HOME=$PWD/build/pnr/<build>/egr_sched
<WORK_HOME>/results/ihp-sg13g2/gsf_egr_sched_<build>/base/2_1_floorplan.odb``),
which writes ``2_floorplan_final.rpt``. Macro placement and the power grid
were not run for these figures. The floorplan netlist was then timed in
OpenROAD at both corners with ideal clocks and no wire parasitics, with
``find_timing_paths`` per corner and an unconstrained search from
``[all_inputs -no_clocks]`` to ``[all_outputs]``. The figures are given in
this table, beside those of commit 18d16af taken the same way.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure
     - Small, 18d16af
     - Small, 2bac424
     - Large, 18d16af
     - Large, 2bac424
   * - Cells after synthesis
     - not recorded
     - 13,473
     - not recorded
     - 21,191
   * - Worst setup slack, slow corner (ns)
     - -4.333
     - 2.091
     - -4.363
     - 1.816
   * - Worst setup slack, fast corner (ns)
     - -1.999
     - 3.755
     - -2.001
     - 3.781
   * - Input-to-output paths
     - 14
     - none
     - 14
     - none
   * - Worst path between registers or macros, slow corner (ns)
     - not recorded
     - 5.812 (56 levels)
     - not recorded
     - 5.306 (20 levels)

On commit 18d16af every failing path ran from an input port to an output
port: ``space_lost`` to ``unreserved`` (27 levels), ``ce_in`` to
``ce_in_ready`` and ``ce_out_ready`` to ``ev_grant``. The compute stage
reached ``mark_cells`` in 36 levels (-0.449 ns small, -0.470 ns large).
On commit 2bac424 the worst path of both builds at the slow corner runs
from ``space_lost`` through the unreserved space update to the
``unreserved`` output flop (52 levels). The worst path that starts at a
flop runs from the compute stage's operation (``s2_count_reg``) through
the reservation decision to the same flop in the small build, and from
the grant RAM macro's read data through its SECDED decode and the
forwarding choice into ``s2_word_reg`` in the large build. These figures
come before placement and say nothing of wires or routing.

The small unit of commit 2bac424 was then placed (``place`` target instead
of ``floorplan``, same command otherwise) and timed with
placement-estimated parasitics (``estimate_parasitics -placement``). It
missed setup by 0.356 ns at the slow corner on the same path from
``space_lost`` to the ``unreserved`` flop (42 levels after resizing), and
met it with 3.327 ns at the fast corner. The worst path from a flop ran
from ``s2_count_reg`` through the compute stage and the write data's
SECDED encoder to a grant RAM macro's ``B_DIN`` with 0.466 ns of slack.
Commit a767a41 therefore works out the space update twice, with and
without a loss in the cycle, and chooses with ``space_lost`` at the end.
The reservation of that cycle no longer waits for the loss, which takes
the slot that the reservation leaves. The floorplan of the small unit of
commit a767a41, taken as above, reports 2.07 ns of worst setup slack
(``2_floorplan_final.rpt``). The large unit of that commit was not run.
Its placement (``3_4_place_resized.odb``, timed as above) misses setup by
1.704 ns at the slow corner, from ``cfg_shaper_rate`` through the shaper
enable, the compute stage and the write data's SECDED encoder to a grant
RAM macro's ``B_DIN`` (44 levels), and meets it with 3.433 ns at the fast
corner, with no input-to-output path. The grant RAM write and the
configuration inputs of the compute stage still need a register before the
unit can be laid out.

6.4 Runs of commit 52a0eb8
--------------------------

The buffer arbiters and the register file were laid out from the RTL of
commit 52a0eb8 with the settings of section 3 and the 40 um macro halo,
in two queues of ``NUM_CORES=2`` each, beside other builds on a shared
machine. No unit finished. Their figures are those of the flow's last
completed step, as in section 6.1, and are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 14 8 10 10 6 12 12 28

   * - ``PNR_RUNS``
     - Cells
     - Area (um2)
     - Wire (um)
     - DRC
     - Setup slow, fast (ns)
     - Hold slow, fast (ns)
     - Outcome
   * - ``small/ibuf_arb``
     - 9,689 (synthesis)
     - not read
     - 4,763,348
     - not reached
     - -8.51 (worst corner)
     - not read
     - After clock tree synthesis. Global routing failed with congestion
       (``GRT-0116``, 2,016 overflow)
   * - ``small/ebuf_arb``
     - 19,174 (synthesis)
     - not read
     - not reached
     - not reached
     - -8.01 (worst corner)
     - not read
     - After clock tree synthesis. Stopped in global routing with overflow
       left after 19 of 30 extra iterations
   * - ``small/regs``
     - 11,174 (synthesis)
     - not read
     - not reached
     - not reached
     - -2.24 (worst corner)
     - not read
     - After clock tree synthesis. Stopped in global routing (pin access)

The worst setup path of both buffer arbiters starts at an SRAM macro's
read data and runs through the SECDED decoder to an output port
(``tx_rsp_uncorr`` of the ingress buffer arbiter, ``out_rsp_data`` of the
egress buffer arbiter), which has half the period as its budget. The macro's
clock-to-output delay and the decoder do not fit that budget, so the read
data must be registered inside the unit before it leaves, which adds a
cycle to every buffer read. Sections 6.7 and 6.8 give that change for the
ingress and the egress buffer arbiter. The register file's worst path runs
from the input ``rst_n`` to the output ``cfg_enable_next``, an
input-to-output path that is now cut by a flop (section 6.6).
The runs were stopped to leave the machine to the CI run.

6.5 Earlier runs of commit 6076ba3
----------------------------------

The first runs of the replay RAM, the spray unit and the transmit
scheduler, from the RTL of commit 6076ba3, are given in this table, each measured with ``make pnr`` and the ``PNR_RUNS`` named in the
first column. Each run was stopped before the end of the flow, and the
table gives the flow's figures from its last completed step.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 18 34

   * - ``PNR_RUNS``
     - Cells
     - Area (um2)
     - Worst setup, hold (ns)
     - Outcome
   * - ``small/replay_ram``
     - 2,481
     - 31,995
     - -1.620, 0.229
     - After global routing. Stopped in detailed routing with 913
       violations
   * - ``small/spray``, 40%
     - 1,851
     - not recorded
     - -2.626, 0.202
     - After clock tree synthesis. Global routing failed with congestion
       (``GRT-0116``)
   * - ``small/spray``, 20%
     - 1,778
     - 22,894
     - -2.814, 0.248
     - After global routing, with no overflow, 76,664 um of global route and
       3 failing setup endpoints. Stopped in detailed routing
   * - ``small/tx_sched``
     - 4,332
     - 64,843
     - -3.285, 0.201
     - After clock tree synthesis. Stopped in global routing

Slack is the worst over both corners, as the flow reports it after each
step.

The replay RAM (``replay_ram``) was the first unit run, to prove the
settings. Its macro, macro halo, power grid, placement, clock tree and
global route completed. After global routing 62 endpoints failed setup.
The failing paths run from the read request inputs (``rp_req``) through the
round-robin grant to the grant outputs (``rp_gnt``), and from the macro's
read data to the ``rp_rdata`` outputs. Detailed routing was stopped after
two iterations, with 913 violations left (mostly Metal2 shorts and spacing),
to free the machine for the whole-design run.

The spray unit (1,058 cells after synthesis) was first placed at 40%
utilization in a core of 198 um by 198 um. The first global route had no
overflow, but after the setup repair of the global routing step added 47
buffers, the incremental global route ended with congestion. The unit has
376 port bits on that small edge, so ``syn/config.mk`` now gives it 20%
utilization (a core of 281 um by 281 um). The second attempt routed
globally without overflow, also after the setup repair, and was stopped in
detailed routing before it finished.

In all three units the worst setup path runs from an input port to an
output port without a register: ``rp_req`` to ``rp_gnt`` in the replay RAM,
``s_ctrl_desc`` to ``s_back_ready`` in the spray unit and ``dest_blocked``
to ``deq_voq`` in the transmit scheduler. These paths cannot meet the unit
port budget of section 2 with any amount of repair. In the full design
each of them extends a path of the neighbouring units, so the boundary
needs a register on one side before these units can be laid out clean.

6.6 Register file and peer controller at the floorplan stage
-------------------------------------------------------------

The register file and the peer controller were timed alone after the
flow's floorplan step, at the small and the large build's parameters. Each
run was the flow's ``floorplan`` target (or ``place``, which includes it),
started as

.. code-block:: none

   nice -n 5 make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1 \
     GSF_BUILD=<build> GSF_UNIT=<unit> WORK_HOME=$PWD/build/pnr/<build>/<unit> floorplan

and the figures were read in OpenROAD from ``2_1_floorplan.odb`` with
``report_checks`` at each corner, together with a search for paths from
every input port to every output port (``find_timing_paths -from
[all_inputs -no_clocks] -to [all_outputs] -unconstrained``). Timing at this
stage has no wire parasitics and no buffering, so a net of hundreds of
loads shows its full slew. The results are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 12 8 10 16 18 36

   * - Unit
     - Build
     - Commit
     - Stage
     - Setup slack, slow and fast (ns)
     - Input-to-output paths and worst path
   * - ``peer_ctl``
     - Small
     - 18d16af
     - Floorplan
     - -4.012, -1.857
     - 11, every failing endpoint. Worst ``s_ice[1]`` to ``s_ece_ready``
   * - ``peer_ctl``
     - Large
     - 6b1e612
     - Floorplan
     - -1.504, 1.679
     - None. One failing endpoint, ``m_cell_desc[11]`` driven by the
       picked-peer register with 307 loads
   * - ``peer_ctl``
     - Small
     - 39c8ff0
     - Floorplan
     - 2.353, 3.507
     - None. Worst ``cpool_pop`` output
   * - ``peer_ctl``
     - Large
     - 39c8ff0
     - Floorplan
     - Not run
     - Not run
   * - ``regs``
     - Small
     - 6b1e612
     - Floorplan
     - 3.038, 3.804
     - None. Worst ``train_state`` output
   * - ``regs``
     - Small
     - 6b1e612
     - Placement
     - 2.437, 3.582
     - None. Worst ``flush_valid`` output
   * - ``regs``
     - Large
     - 6b1e612
     - Floorplan
     - 2.979, 3.778
     - None. Worst ``train_state`` output

The changes that closed these paths are listed below.

* Register file. ``cfg_enable_next`` was decoded from the APB write in its
  access phase, so ``rst_n`` and the APB inputs reached the output through
  logic. The next value of ``CTRL.ENABLE`` is now decoded in the setup
  phase into a flop, and ``enable_reg`` takes it a cycle later, so both
  change in the same cycles as before.
* Register file. A counter read ran from the counter RAM through its SECDED
  decode, the forwarding mux, a 33-bit add, saturation and the read mux
  into the read data register in one cycle (73 levels in section 4.4). The
  counter pipeline now registers the forwarded word and the pending count,
  and the sum is taken in the next cycle, so every read has a second wait
  state. A read still returns the value of its first access cycle.
* Peer controller. The readies of the credit entry ports (``s_ice_ready``,
  ``s_ece_ready``) were decoded from the entry's peer and type. Each port
  now has a skid register that drives its ready, and entries for one peer
  still enter the batches in the order the ports took them.
* Peer controller. ``s_ctrl_ready`` came from the round-robin arbiter over
  ``s_ctrl_valid``. The link is now picked a cycle or more ahead and
  registered, normally while the cell before it is read out.
* Peer controller. ``cpool_pop`` depended on ``cfg_ctrl_gap``,
  ``cfg_peer_present`` and ``cpool_valid``. The batcher uses registered
  copies of the first two, the pool's valid from the cycle before (only the
  peer controller pops the pool), and a readiness of the picked peer
  registered a cycle ahead, so the cell start and the pop depend on flops
  alone.
* Peer controller. ``ev_ctrl_tx``, ``ev_ctrl_rx``, ``ev_stale_epoch``,
  ``mask_acked`` and ``drop_valid`` now leave from flops, and the descriptor
  takes its destination from its own copy of the picked peer, which in the
  large build drives 307 loads. Events reach their counters a cycle later.
  The register file takes ``mask_acked`` as low in the cycle after
  ``local_mask`` changes, because the acknowledgement it receives is a
  cycle old.

The register file's RTL is the same in commits 6b1e612 and 39c8ff0. Its
placement figure was read from ``3_4_place_resized.odb`` of a ``place`` run
after ``estimate_parasitics -placement``. The large peer controller was not
timed again after the destination register and the registered drop
request, which came in commit 39c8ff0, because its synthesis alone took
about half an hour on the shared machine. A layout of ``small/regs`` was
started from commit 39c8ff0 with ``make pnr PNR_RUNS="small/regs"
FLOW_CORES=1`` and had not finished when this section was written.

6.7 Ingress buffer read path
----------------------------

The ingress buffer arbiter registers the SECDED-decoded read data of each
bank, so its answers (``tx_rsp_valid``, ``tx_rsp_uncorr`` and
``tx_rsp_data``) leave flops through one bank select. The SRAM macro's
clock-to-output delay (5.15 ns at the slow corner) and the decoder now end
at that register. A read request competes in the cycle it is raised, where
it used to compete one cycle later from a request register, so an answer
still comes at most LINKS + 1 cycles after its request. Writes are taken
into holding registers of the arbiter, two for the segmenter and one for
the peer controller. ``seg_wr_ready`` and ``pc_wr_ready`` therefore come
from flops, where before they were decoded from the write valids and the
bank's reads. A read of a half whose write is still held is answered from
the holding register. The second segmenter entry keeps a write held
behind a read from costing the segmenter its next cycle.

The link transmitter now reads both halves for the prepared cell, L once
lbuf is free and R once rbuf is free, with up to two reads in flight, and
drives ``buf_rd_valid``, ``buf_rd_slot`` and ``buf_rd_half`` from flops. A
read no longer waits for the answer of the one before, so ``buf_rsp_valid``
reaches no output. A cell launches only once its R read has been chosen,
and without its L half only seven cycles after the L read was chosen,
because the request register adds a cycle to the transmitter's side of the
seven-cycle read deadline. Counted from the RTL, these changes add 1,174
flop bits to the arbiter and 17 to each transmitter, 1,242 in the small
build.

The arbiter (RTL of commit daf927d, 8 SRAM macros) and the transmitter
(RTL of commit 760adc6, whose transmitter is that of daf927d) were taken
through the flow alone with ``nice -n 5 make -C $FLOW_HOME
DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1 GSF_BUILD=small
GSF_UNIT=<unit> WORK_HOME=$PWD/build/pnr/small/<unit> floorplan`` (and
``place`` for the arbiter). The databases were timed in OpenROAD at both
corners with the unit constraints of section 2, together with an
unconstrained search for paths from input ports to output ports
(``find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs]
-unconstrained``). The figures are without wires and are given in this
table.

.. list-table::
   :header-rows: 1
   :widths: 14 12 14 14 46

   * - Unit
     - Stage
     - Setup slow (ns)
     - Setup fast (ns)
     - Worst path and input-to-output search
   * - ``ibuf_arb``
     - Floorplan
     - 2.863
     - 3.716
     - ``pc_hold_valid_reg`` to ``pc_wr_ready``, through the buffers of
       its write data select. No input-to-output path
   * - ``link_tx``
     - Floorplan
     - -1.079
     - -0.633
     - ``pcs_tx_ready`` to ``lcw_tx_done``, the one input-to-output path
       left. The worst other endpoint is ``start_wait[1]`` (1.946 ns slow,
       3.340 ns fast), and ``buf_rd_*`` leave flops with 4.041 ns slow

The transmitter's remaining path belongs to the link control word
handshake (``lcw_tx_req`` and ``pcs_tx_ready`` to ``lcw_tx_done``), which
was not part of this change, so its layout would still fail setup on that
port. The arbiter's floorplan line in ``syn/config.mk`` now gives it 25%
utilization in a square core, against the default 40% of the run of
section 6.4 that failed global routing. In the 3,119 um die the macro
placer stacked six of the eight macros along the left edge with 80 um
between neighbours and put two along the bottom edge, leaving most of the
core to the standard cells and the port pins.

The arbiter was then placed (``place`` on commit daf927d, the same
command with ``place`` for ``floorplan``), and its resized placement
(``3_4_place_resized.odb``) was timed in the same way with
placement-estimated parasitics. It misses setup by 3.165 ns at the slow
corner, on the path from ``pc_wr_valid`` through the writer choice, the
write data select and the SECDED encoder to the data input of a macro of
bank 0, and meets it with 1.957 ns at the fast corner, where the worst
path runs from ``rsp_bank_reg[0]`` to ``tx_rsp_data[35]``. At the slow
corner the macro read data also misses its register (``data_reg[195]``,
-1.277 ns) and the bank select misses the answer outputs
(``tx_rsp_data[35]``, -1.223 ns), both across the long wires of the
3,119 um die. The search finds no input-to-output path. The write data of a bank must therefore
come from registers, for example by taking every write into its holding
register before it goes to the bank, before the unit can be laid out. The
full layout was not started. The formal read deadline proof of the arbiter (``ibuf_arb_deadline.sby``,
tasks ``prove4`` and ``prove6``) was run with ``sby`` on commit daf927d.
``prove4`` passed, and ``prove6`` had not finished after 13 minutes
when this work ended, so the six-link deadline is not proved for this
arbiter. The six-link unit test ``ibuf_arb_large`` passes.

The tests of the change were run with ``make test TEST_FILTER=<regex>
JOBS=1 COVERAGE=0`` on commit daf927d. The unit tests ``ibuf_arb`` and ``ibuf_arb_large``
measure a worst answer latency of 5 and 7 cycles, which is LINKS + 1.
``sys_quad_throughput`` measures 3.912 Gb/s against its 3.891 Gb/s target.
The same test measured 3.894 Gb/s on commit 760adc6, where the segmenter
had one holding register, because every write held behind a read then
kept the segmenter's ready low for a cycle. ``sys_loop_latency`` measures
75 cycles of resequencing latency at the 99.9th percentile against its
96-cycle target, and 159 cycles of added port-to-port latency for
reference. ``sys_loop_one_packet``,
``sys_loop_one_packet_iv``, ``sys_loop_replay_backpressure``,
``sys_quad_uniform``, ``top_tx_all_links_start_small`` and the unit tests
of ``dv/unit/link`` pass. The other tests of ``make test`` were not run.

The arbiter was then changed to lower its flop count and to cut the three
failing paths. Writes reach a bank only from the holding registers, at the
earliest in the cycle after they are taken, so the writer choice, the
write data select and the SECDED encoder start at flops. The peer
controller's single entry can therefore take a write at most every second
cycle. The read register of each bank now sits in the RAM core
(``READ_REG`` of ``gsf_ram_1p``), where it also holds the word of a pending
write-back, and the core's separate write-back data register is gone. Each
link keeps the source of its answer in one-hot flops. The source is one of
the two read registers, or one of the three holding registers when the
read found its half still held. A bank takes no write in the cycle after
such a read, so that the holding register keeps the word until the answer
leaves. The floorplan line in ``syn/config.mk`` gives the unit 35%
utilization in a square core.

Together the two arbiters with their RAM cores hold 1,286 flop bits fewer
on commit 7c0eb25 than on commit fffe10a. Flop bits of each arbiter were
counted in ``synth_stat.txt`` of the flow's synthesis step for the unit
alone, as ``syn/report.py`` counts them, with
``nice -n 5 make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1
GSF_BUILD=small GSF_UNIT=<unit> WORK_HOME=$PWD/build/pnr/small/<unit>
synth`` (or ``place``, whose first step it is). The counts are given in
this table.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Unit
     - Commit
     - Flop bits
     - Change
   * - ``ibuf_arb``
     - fffe10a
     - 1,841
     - Before this change
   * - ``ibuf_arb``
     - 5952748
     - 1,407
     - Read registers in the RAM cores
   * - ``ebuf_arb``
     - fffe10a
     - 2,099
     - Before this change
   * - ``ebuf_arb``
     - 5952748
     - 1,215
     - Read registers in the RAM cores
   * - ``ibuf_arb``
     - 7c0eb25
     - 1,427
     - Answer select held twice
   * - ``ebuf_arb``
     - 7c0eb25
     - 1,227
     - Answer select held twice

The placement of the arbiter (``place`` on commit 5952748) was timed in
OpenROAD on ``3_4_place_resized.odb`` with placement-estimated parasitics
at both corners, together with the unconstrained search for input-to-output
paths used above. The figures are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Path group
     - Setup slow (ns)
     - Setup fast (ns)
     - Worst endpoint
   * - Whole unit
     - -0.104
     - 2.280
     - ``tx_rsp_data[37]`` (slow), ``tx_rsp_uncorr[3]`` (fast)
   * - Macro read data to the read register
     - 0.470
     - not read
     - ``err_uncorr`` of bank 0
   * - Write data to a macro data input
     - 1.162
     - not read
     - ``A_DIN[40]`` of bank 0

Only ``tx_rsp_data[37]`` (-0.104 ns) and ``tx_rsp_data[716]`` (-0.037 ns)
fail at the slow corner. Their path runs from a link's source flop through
the buffer tree of its 224 answer bits and a long wire to the pin. Hold
before clock tree synthesis is met at the macro data inputs (0.087 ns slow,
0.034 ns fast), and no input-to-output path was found. Commit 7c0eb25
therefore holds each link's source twice, one copy for each half of the
word, which adds 20 flop bits. That commit was not placed, so the unit is
not yet shown positive at placement, and its full layout was not started.
The six-link deadline proof (``prove6``) was not run again.

The tests of the change were run with ``make test TEST_FILTER=<regex>
JOBS=1 COVERAGE=0``. On commit 5952748 these pass: ``sys_loop_one_packet``,
``sys_loop_replay_backpressure``, ``sys_loop_latency`` (75 cycles of
resequencing latency at the 99.9th percentile against its 96-cycle
target), ``sys_quad_uniform``, ``top_tx_all_links_start_small``,
``top_ded_payload``, ``top_ded_peer_ctl``, ``top_ded_ebuf``,
``top_ded_ebuf_output``, ``top_ded_ebuf_output_data``, ``top_ras_scrub`` and
``top_ras_interrupts_cell``. ``sys_quad_throughput`` was stopped by the
runner's 900 s wall-clock limit on the loaded machine before it reported.
Its simulation was then started by hand from the same build with the
test's own arguments (``+test=throughput +max_cycles=1000000``) and
passed, with 3.904 Gb/s at the slowest egress against the 3.891 Gb/s
target. On commit 7c0eb25 the unit tests ``ibuf_arb``,
``ibuf_arb_large`` and ``ebuf_arb`` and the 27 unit tests of
``dv/unit/link`` and ``dv/unit/reasm`` pass, Verilator ``-Wall`` and slang
find nothing on either build, ``make elab`` passes, and mutant M01 is
killed (``python3
scripts/run_mutants.py --only 'M01$' --jobs 1``). The RAM
testbench (``common_ram_1p_vl``, ``common_ram_1p_seed_vl`` and
``common_ram_1p_iv``) now also checks a wrapper with ``READ_REG`` against
the plain one and its dropped write-back, and passes on commit 379d9b6.
The top-level tests were not run on commit 7c0eb25, whose change to the
answer select is only a second copy of an existing flop.

6.8 Egress buffer arbiter and reassembly with registered boundaries
-------------------------------------------------------------------

The egress buffer arbiter now takes every read into a two-entry queue per
reader, whose ready comes from a flop, and registers the decoded read data
of each reader before it leaves the unit. A request that finds its queue
empty competes for its bank in the cycle it arrives, and the answer comes
two cycles after the read is made. The late-write event is registered.
Reassembly issues each bank's CRC read from its own request register, so
the CRC queue index (the half pointer) no longer reaches a bank address,
and its queue holds eight cells so that the later answers do not lower
its rate. The output asks for a half buffer's next cell in the cycle of
that buffer's last beat. The shared slot stage takes a return from another
unit into a holding register when it cannot push it at once, so the
readies of the receivers, the resequencer and the peer controller come
from flops. ``PKT_OUT`` is registered. ``free_lost`` still leaves the
slot stage from the free FIFO macro's read data in the cycle of the read.

Both units were timed alone at the small build's parameters with the
settings of section 3, with ``nice -n 5 make -C $FLOW_HOME
DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1 GSF_BUILD=small
GSF_UNIT=<unit> WORK_HOME=$PWD/build/pnr/small/<unit> floorplan``, and
then with ``report_checks`` per corner on the database after
``2_1_floorplan`` in ``openroad`` (wire load models, no placement). A
search from every input port to every output port without constraints
found no path in either unit. The figures are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 14 12 16 16 42

   * - Unit
     - Commit
     - Stage
     - Setup slow, fast (ns)
     - Worst path at the slow corner
   * - ``ebuf_arb``
     - 99e02ef
     - Floorplan
     - 2.796, 3.694
     - ``wr_grant_reg`` to ``rx_wr_ready``
   * - ``reasm``
     - 493ee03 (registered ``free_lost``, since withdrawn)
     - Floorplan
     - 0.913, 2.911
     - ``u_out.queue_info_reg`` to ``out_rd_slot`` (24 levels)

The four-bank write arbitration and the read paths of the egress buffer
arbiter were also timed on their own at the floorplan stage, at the slow
corner. A write request (``rx_wr_valid``) reaches the registered write
grant with 8.67 ns of slack, and the write data (``rx_wr_data``) reaches
the macros' data inputs with 8.50 ns. A read request (``crc_rd_slot``,
``out_rd_slot``) reaches its worst endpoint, the RAM wrapper's scrub
address through the port request, with 6.97 ns, and the macro's
read data reaches the answer registers through the SECDED decoder with
4.99 ns. Before clock tree synthesis the hold checks from input ports to
the macros' data inputs fail by up to 0.54 ns at the slow corner, which
the flow's hold repair after clock tree synthesis is left to fix.

On commit 493ee03 the worst path of reassembly was the output read
request. Its valid, slot and half were chosen from the cell queue and the
half buffer states in the cycle of the request, so that a half buffer could
take its next cell's data in the cycle of its last beat. Section 6.10 gives
the registered request that replaced it.

The placement of ``ebuf_arb`` (the netlist of commit 99e02ef, whose unit
RTL is unchanged at 493ee03, with the target ``place``) was timed in the
same way with placement-estimated parasitics. After global placement
(``3_3_place_gp``), before ``repair_design`` had buffered its nets, the
worst setup slack was -1.243 ns at the slow corner, on the write data into
a macro data input. After ``repair_design`` (``3_4_place_resized``) it was
1.110 ns at the slow corner (``rx_wr_data`` into ``A_DIN[40]`` of bank 3)
and 3.547 ns at the fast corner. At that step the write request reached
its grant register with 8.13 ns, the write data its macro input with
2.58 ns, and the macro's read data the answer registers with 1.18 ns at
the slow corner, and no input-to-output path was found. Hold slack before
clock tree synthesis was -0.24 ns (slow) and -0.12 ns (fast) at macro
data inputs. Reassembly was not placed. A full layout of ``ebuf_arb``
(``make pnr PNR_RUNS="small/ebuf_arb" FLOW_CORES=1``) was started from
commit 2113b80. It reached global routing with 0.40 ns of setup slack
after clock tree synthesis, and global routing still had overflow after 16
of its 30 extra iterations (detailed placement had left 24% of the tiles
overflowed). The run was stopped there, so the unit is not laid out.

The arbiter's per-reader answer registers were then removed. Each bank's
RAM core registers the decoded word (``READ_REG``), and that register is
also the word of a pending write-back. Each reader takes its answer from
the register of its bank through a one-hot select held in flops, so the
answer still comes two cycles after the read. The select is held twice,
one copy for each half of the word, to halve its fanout. A corrected word
whose write-back has not found an idle port cycle before the next read of
its bank is registered is left to the scrub pass, as section 11 of the
specification states. The flop counts are those of the table in section
6.7. The floorplan line in ``syn/config.mk`` gives the unit 30%
utilization in a square core, against the default 40% of the run that did
not route, to leave more room for the write and answer wiring between the
sixteen macros.

The arbiter of commit 5952748 was taken through the flow's synthesis and
floorplan steps alone with the ``place`` target of the command in section
6.7, and ``2_1_floorplan.odb`` was timed in OpenROAD at both corners
without wires, in the same way as the earlier run of this section. The
figures are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Path group
     - Setup slow (ns)
     - Setup fast (ns)
     - Worst endpoint
   * - Whole unit
     - 2.692
     - 3.647
     - ``rx_wr_ready[2]`` from ``wr_grant_reg``
   * - Answer outputs
     - 3.187
     - 3.863
     - ``out_rsp_data[222]`` (slow)
   * - Macro read data to the read register
     - 5.367
     - not read
     - ``wb_pending_reg`` of bank 2
   * - Write data to a macro data input
     - 7.892
     - not read
     - ``A_DIN[40]`` of bank 3

Hold before clock tree synthesis fails at the macro data inputs by up to
0.473 ns (slow) and 0.223 ns (fast), as in the earlier run, and is left to
the flow's hold repair. The search from input ports to output ports found
no path. The run was stopped in macro placement to leave the machine to
the synthesis counts of commit 7c0eb25, so the arbiter was not placed and
its layout was not started. Whether the 30% floorplan routes is therefore not yet
known.

6.9 Layouts on the registered boundaries
----------------------------------------

Full layouts of this round ran with ``make pnr PNR_RUNS="<build>/<unit>"``
and ``FLOW_CORES`` of 1 or 2, several side by side on a shared machine at
a lower priority than the test runs. The constraints are those of section
2. A run of a commit before the pick exception of section 2 had input and
output delays of 30% and 70% on every port, and its routed database was
timed again in OpenROAD with the present ``syn/gsf.sdc`` and the flow's
parasitics (``6_final.spef``). The figures of the finished units are those
that ``syn/pnr_report.py`` printed, and are given in this table. Slack is
in ns.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 10 12 6 8 8 8 8 8

   * - ``PNR_RUNS``
     - Commit
     - Cells
     - Area (um2)
     - Wire (um)
     - DRC
     - Unrouted
     - Slow setup
     - Slow hold
     - Fast setup
     - Fast hold
   * - ``small/credit_tbl``
     - 18d16af
     - 15,419
     - 221,555.0
     - 1,401,279
     - 0
     - 0
     - 0.978
     - 0.179
     - 2.951
     - 0.042
   * - ``small/link_rx``
     - de8271c
     - 4,848
     - 88,101.8
     - 144,231
     - 0
     - 0
     - 1.577
     - 0.388
     - 3.251
     - 0.174
   * - ``small/link_tx``
     - 8d3b4d3
     - 6,009
     - 101,512.0
     - 196,019
     - 0
     - 0
     - 1.143
     - 0.437
     - 3.061
     - 0.168

The three units are clean. The transmitter is the merged one, with the
registered LCW handshake and the fetch's reads from registered state, and
at placement it met setup with 1.754 ns (slow) and 3.29 ns (fast) with no
input-to-output path. Timed again with the present constraints, where the
scheduler pick ports ``cdq_valid`` and ``cdq_voq`` have 50% of the period
as input delay, the credit table's worst setup slack is 0.11 ns at the
slow corner (from the pick into the memory enable of the request cursor
RAM) and 2.95 ns at the fast corner, and its hold slack is 0.18 ns and
0.04 ns, so it stays clean. No RTL of the credit table changed after
commit 18d16af, and the receiver's RTL differs from commit de8271c by one
comment.

The runs that did not finish are given in the next table with the flow's
worst setup slack over both corners after clock tree synthesis and after
global routing.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 12 50

   * - ``PNR_RUNS``
     - Commit
     - After CTS
     - After GRT
     - Outcome
   * - ``large/tx_sched``
     - 38ddfbc
     - 0.03
     - -0.08
     - Stopped in the first detailed routing pass. The failing path runs
       from ``strict_level_reg`` through the strict-class select and the
       pick to ``deq_voq[5]``, against the 50% budget of the pick
       exception
   * - ``small/reseq``
     - ca5f2ca
     - -0.25
     - -0.91
     - Stopped in the second detailed routing pass with 16,926
       violations. The failing path runs from ``s4_word_reg`` to the
       output ``nxt_rsp_idle``, which leaves the unit through logic after
       the flop
   * - ``small/ebuf_arb``
     - 2113b80
     - 0.40
     - not reached
     - Global routing congestion, given above
   * - ``small/seg``
     - e950166
     - 2.70
     - 2.68
     - Stopped in the second detailed routing pass (15,433 violations
       after the first) to leave the machine to the CI run
   * - ``small/regs``
     - 39c8ff0
     - 1.53
     - 1.41
     - Stopped in the third detailed routing pass (5,753 violations after
       the second) to leave the machine to the CI run

The large scheduler's pick path was then shortened, as section 6.10
describes.

6.10 Scheduler pick, start wait and spray inputs
------------------------------------------------

The transmit scheduler holds the strict level as a mask of strict classes
again (commit 1bfb9c6), so the compare of the level with the class index
runs before the register and not on the pick. That alone left the large
scheduler 0.340 ns of setup slack at placement and 0.06 ns after clock
tree synthesis, where the clock insertion delay of the launching flops
(about 0.9 ns) comes on top. The worst path had moved to the DWRR turn
register, through the visit search, the lend search that masks the visited
class and the class select, to ``cdq_voq``.

The scheduler therefore keeps the visit (``visit_valid_reg`` and
``visit_class_reg``) and the borrow flags of the classes
(``may_borrow_reg``) in flops (commits f33c0f1, 1436a25 and b03e026). They
are loaded from a second visit search on the next turn, next eligibility
and next strict mask, and from the next debts and quanta, so they hold in
every cycle what the logic on the present registers gives in that cycle.
The pick then runs one class search from flops instead of two in series
after a compare. The bound checker asserts in every cycle that the flops
agree with the present registers. A copy with a wrong visit class failed
``tx_sched_dwrr`` on that assertion, and one with inverted borrow flags
failed ``tx_sched_dwrr_lend``. The second search
sits in the same always block as the first, because slang gives the
variables of a function one driver per always block, and Yosys stops with
an assertion on the netlist that two such blocks produce. The registers
add 7 flop bits to the small build (1 for the visit, 2 for its class and 4
borrow flags) and 16 to the large build, where the mask also takes 8 bits
against the level's 4.

Mutant M23 (``j <= CLASSES`` in the strict loop) had survived
``tx_sched_strict`` on the mask. The mutant reads bit ``CLASSES`` of the
mask and of the live classes, which does not exist. Verilator takes the
index modulo the width and reads bit 0, so the mutant picks class 0 as a
strict class whenever class 0 is strict and live. With the level compare
this was true at every level, and the test killed it. With the mask it is
true only at strict level 0, where every class is strict, and no test used
that level, so the mutant was not equivalent and the test missed a
behaviour. ``tx_sched_strict`` now also runs at level 0 with every class
backlogged and checks that class 0 is never picked and that the highest
live class takes every pick (commit fa4581f). It kills M23 on the present
RTL (``python3 scripts/run_mutants.py --only 'M23$' --jobs 1``).

The link transmitter now drives ``start_wait`` from a flop (commit
62603d4). The flop is loaded with the wait computed on the next state of
the transmitter (state, waiting descriptor, cell in transmission, pending
LCW, and the link state that its own copy takes next) and on the next
credit room, list room, replay flag and count of cells left to replay,
which the replay list hands over. The registered wait is therefore the
same value, in the same cycle, as the combinational one it replaces, and
the spray unit's choice does not change. A temporary check in the
transmitter compared the two in every cycle of the link unit tests and of
the top-level tests marked so in the table below, and it found no
difference. The
list no longer keeps its registered count of cells left to replay, which
only the wait read, so each transmitter has two flop bits fewer (the 5
bits of the wait added, the count's 6 and the LCW wait bit removed). The
mutant table rows M25 and M31 follow the moved lines. M25's proof leaves
the list's next count unmatched together with the register it replaced,
because the count differs between the two copies while no replay is
active, and the proof passes. M31 is killed by ``link_basic``.

Of the spray unit's inputs, only ``tx_start_wait`` came from logic in
another unit (about 12 gates after the transmitter's replay and cell
state), which was the path of section 4.1. The others leave flops with a
short cone after them: ``m_tx_ready`` (a transmitter's state and waiting
flag), the handed-back descriptor (the registered grant of ``gsf_top`` and
each transmitter's waiting and hand-back flags), the scheduler's
descriptor (a four-entry buffer read by a registered pointer, and its zero
byte count check), the peer controller's control cell (its state and
descriptor registers), ``link_admit`` and ``peer_mask``. No change was
needed on the spray side.

Each unit was placed alone with ``nice -n 5 make -C $FLOW_HOME
DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1 GSF_BUILD=<build>
GSF_UNIT=<unit> WORK_HOME=$PWD/build/pnr/<build>/<unit> place``, and
``3_place.odb`` was timed in OpenROAD at each corner with parasitics
estimated from placement, with a search for paths from input ports to
output ports (``find_timing_paths -from [all_inputs -no_clocks] -to
[all_outputs] -unconstrained``). The figures are given in this table.
Slack is in ns.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 10 34

   * - Unit
     - Commit
     - Setup slow
     - Setup fast
     - Hold slow
     - Hold fast
     - Worst setup path at the slow corner
   * - ``large/tx_sched``
     - 1bfb9c6
     - 0.340
     - 3.273
     - 0.295
     - 0.076
     - ``turn_reg`` through both class searches to ``cdq_voq[6]``
   * - ``large/tx_sched``
     - 1436a25
     - 0.638
     - 3.216
     - 0.401
     - 0.122
     - ``quantum_reg`` through the borrow compare and the lend search to
       ``deq_voq[8]``
   * - ``large/tx_sched``
     - b03e026
     - 0.938
     - 3.229
     - 0.307
     - 0.081
     - ``turn_reg`` through the lend search to ``deq_voq[6]``
   * - ``small/tx_sched``
     - 950bbc6
     - 1.899
     - 3.331
     - 0.384
     - 0.109
     - A descriptor buffer entry to ``m_desc[42]``
   * - ``small/link_tx``
     - 950bbc6
     - 2.654
     - 3.645
     - 0.373
     - 0.110
     - ``u_list.next_seq_reg`` to ``replay_empty``
   * - ``small/spray``
     - fa4581f
     - 3.173
     - 3.865
     - 0.399
     - 0.120
     - ``out_valid_reg`` to ``m_tx_valid[3]``

The transmitter's RTL is the same on commit 950bbc6 as on 62603d4, and the
spray unit's has not changed since commit 7bc79eb. The small scheduler was
not placed again on the borrow flags. No unit has a path from an input
port to an output port. The worst paths from an input port at the slow
corner end in the new registers. In the large scheduler of commit 1436a25
``deq_cnt_voq`` reaches ``visit_class_reg`` through the eligibility bitmap
and the second visit search with 1.870 ns of slack, and in the small one
``cdq_rsp_valid`` reaches it with 5.179 ns. On commit b03e026 the large
scheduler's worst input path is an older one, ``cdq_rsp_voq`` into
``cand_dest_reg``, with 1.345 ns. In the transmitter
``lcw_rx_ack`` reaches the start wait register through the replay list's
next state with 4.194 ns. In the spray unit ``s_ctrl_desc`` reaches the
round-robin pointer with 3.593 ns, so a flop in a neighbouring unit can
drive any spray input through a short cone. The transmitter's worst output
path, ``replay_empty``, is a compare of two sequence registers.

Two layouts of ``large/tx_sched`` were started with ``make pnr
PNR_RUNS="large/tx_sched" FLOW_CORES=1`` and stopped. The first, from
commit fa4581f (the mask alone), had 0.06 ns of worst setup slack after
clock tree synthesis, from the turn register to ``cdq_voq[5]``. The second,
from commit 950bbc6 (the registered visit), had 0.04 ns there, from
``quantum_reg`` through the borrow compare to ``deq_voq[8]``, which the
borrow flags then took off the pick. A third layout was started from
commit b03e026 and had not finished when this section was written, so the
large scheduler has no figure after routing on its present RTL.
``small/link_tx``,
``small/tx_sched`` and ``small/spray`` were not laid out on this RTL.

The tests were run with ``make test TEST_FILTER='<regex>' JOBS=2
COVERAGE=0`` (``JOBS=1`` for the reruns) on a machine loaded to about 28
runnable jobs on 8 cores. Their results are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Tests
     - RTL
     - Result
   * - ``tx_sched_*`` (16, both builds)
     - b03e026
     - Pass
   * - ``spray_*`` (12, both builds)
     - 950bbc6
     - Pass
   * - ``link_*`` (16)
     - 62603d4
     - Pass, and pass with the temporary check before the count of cells
       left to replay was removed
   * - ``sys_loop_one_packet``, ``sys_loop_replay_backpressure``,
       ``top_tx_all_links_start_small``
     - 950bbc6
     - Pass
   * - The same three tests
     - b03e026
     - Pass
   * - ``sys_quad_uniform``, ``top_link_remove_readmit``, and the three
       tests above
     - A
     - Pass, with the temporary check
   * - ``top_tx_all_links_start_large``
     - B
     - Pass, with the temporary check
   * - ``sys_quad_throughput``
     - A
     - Stopped by the test runner's 900 s limit. The same binary run on its
       own with the runner's arguments took 1,034 s and passed with 3.905
       Gb/s (nodes 0 to 3 at 3.906, 3.905, 3.919 and 3.913) against the
       3.891 Gb/s target
   * - ``sys_quad_isolation``
     - A
     - Stopped by the test runner's 900 s limit. The same binary run on its
       own passed with 0.064 points of deviation from a 25% share and
       99.778% of the other egresses' load

The builds marked A and B were verilated while the work went on. A (the
small builds) has the scheduler of commit fa4581f, the mask without the
flops of the visit and borrow flags. B (the large build) has that of
commit 1436a25, without the borrow flags. Both have the transmitter of
commit 62603d4 with the count of cells left to replay still in place and
the temporary check. The throughput and isolation figures equal those of
the release RTL to the last digit, as the unchanged choices predict.
``top_link*`` matches ``top_link_remove_readmit`` only. ``make lint`` and
``make elab`` pass on commit 950bbc6. Mutants M23 and M31 are killed and
M25 is proved equivalent on that commit, and M23 again on commit b03e026
(``python3 scripts/run_mutants.py --only 'M<nn>$' --jobs 1``).

6.11 Reassembly alone
---------------------

Reassembly's output read request (``out_rd_valid``, ``out_rd_slot`` and
``out_rd_half``) leaves from registers. The request of the next cycle is
chosen from the next-cycle values of the cell queue and its fetch flags, the
half buffer states, the beat counter, the count of the output free FIFO and
the ready of the output skid buffer. A half buffer that gives its last beat
in a cycle is therefore still asked for its next cell in that cycle. The
byte count of the next head cell is taken from the queue registers only,
which keeps the link RAM read data off the beat prediction. This is exact
because a cell that enters the head of an empty queue has no half data yet
and gives no beat in its first cycle, which the bound checker asserts
(``fresh_head_no_beat``). ``space_cells`` is registered, so the egress
scheduler sees a freed slot one cycle later. The CRC pass takes
``s_rel_ready`` and ``drop_ready`` from a room flag that is worked out from
the next queue pointers. Apart from ``space_cells`` the unit behaves cycle
for cycle as before. The changes add three flop bits (2,810 on commit
fffe10a and 2,813 on commit f57e2ca in the unit's ``synth_stat.txt``).

Every test of ``dv/unit/reasm`` passed on commit f57e2ca with ``make test
TEST_FILTER='^reasm' COVERAGE=0``. Of the system tests, ``sys_quad_uniform``,
``sys_quad_throughput`` (3.911 Gb/s against 3.891), ``sys_quad_isolation``,
the egress ``top_ded_*`` tests (``free_pointer``, ``window``, ``payload``,
``ebuf``, ``ebuf_output``, ``ebuf_output_data``, ``reseq_ready`` and
``reseq_run_end``) and ``top_ras_scrub``, ``top_ras_interrupts_cell``,
``top_ras_ded_both_efree`` and ``top_ras_reserve_skip`` passed on commit
b443857, which has the registered request and ``space_cells`` but not the
CRC pass's room flag. ``top_ras_efree_unreserved_zero`` failed there as its
known issue states. ``sys_loop_one_packet`` and ``sys_loop_latency`` (76
cycles against 96) passed on commit f57e2ca. The other system tests, the
mutants and the gate-level run were not run on these commits.

The output rate is counted by ``reasm_rate`` (``make test
TEST_FILTER='^reasm_rate$' COVERAGE=0``), which prints the beats taken by
the skid buffer against the cycles with a cell at the head of the queue in
each of its runs. The count was added on commit b7d3f48, whose RTL is that
of commit fffe10a. The figures in beats per cycle are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - ``reasm_rate`` run
     - b7d3f48
     - f57e2ca
   * - One flow
     - 0.983
     - 0.983
   * - Four flows interleaved
     - 0.969
     - 0.969
   * - Sixty-four flows interleaved
     - 0.969
     - 0.969
   * - Eight flows of 110-cell packets
     - 1.000
     - 1.000

The intake rate of the sixty-four-flow run is 0.963 cells per cycle on both
commits, against the testbench's limit of 0.95.

The unit was timed alone at the small build's parameters with ``nice -n 5
make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1
GSF_BUILD=small GSF_UNIT=reasm WORK_HOME=$PWD/build/pnr/small/reasm
floorplan`` (or the target ``place``), and then in OpenROAD with
``find_timing_paths`` and ``report_checks`` per corner, on
``2_1_floorplan.odb`` with wire load models or on ``3_4_place_resized.odb``
with placement-estimated parasitics. A search from every input port to
every output port without constraints found no path in any of these runs.
The figures are given in this table, in ns.

.. list-table::
   :header-rows: 1
   :widths: 12 12 16 14 46

   * - Commit
     - Stage
     - Setup slow, fast
     - Slow, without ``space_lost``
     - Worst path at the slow corner without ``space_lost``
   * - fffe10a
     - Floorplan
     - -4.523, 1.008
     - 0.832
     - ``u_out.queue_info_reg`` to ``out_rd_slot``
   * - b443857
     - Floorplan
     - -4.654, 0.954
     - 2.031
     - ``u_free.stage_count_reg`` to ``free_count``
   * - f57e2ca
     - Floorplan
     - -4.718, 0.927
     - 2.000
     - ``u_free.stage_count_reg`` to ``free_count``
   * - f57e2ca
     - Placement
     - -6.502, 0.202
     - 0.846
     - ``u_free.fetch_reg`` to ``free_count``

The worst path of every run is ``space_lost``, which leaves the egress free
FIFO (``u_free``) from its macro's read data through 15 cells, after a
macro clock-to-output of about 7.2 ns at the slow corner with wire load
models. The free FIFO was not changed here. On commit f57e2ca at the
floorplan stage the output read request and ``space_cells`` leave their
flops with 4.04 ns of slack at the slow corner. The worst path into a
register runs from the link RAM read data through the fetch flags of a new
cell into the request's slot register, with 3.10 ns. The next outputs after
``space_lost`` are ``free_count`` (17 cells after the free FIFO's count
register) and ``s_rel_ready``, which is one AND of the two initialization
flags and the room flag, with buffers.

After ``repair_design`` on commit f57e2ca the read request ports leave
with 3.43 ns or more at the slow corner and ``space_cells`` with 3.89 ns.
The worst path into a register is again the link RAM read data into the
request's slot register, with 1.05 ns at the slow corner, through the
SECDED syndrome, the fetch flags of a new cell and the pick. At the fast
corner every path other than ``space_lost`` has 2.82 ns or more. Hold
slack before clock tree synthesis was -0.14 ns (slow) and -0.05 ns (fast).
Because ``space_lost`` still fails at the slow corner, no full layout of
``reasm`` was started.

6.12 Resequencer with registered outputs
----------------------------------------

The resequencer now drives ``nxt_rsp_idle`` from a register that is loaded
in the same step as the rest of the next-expected answer, from the flow's
presence map and armed bit, so the answer keeps its four-cycle latency.
``cfg_loss_timeout`` is registered at the unit's input before it reaches
the expiry compare, and the SECDED events ``ecc_corr``, ``ecc_uncorr`` and
``ecc_repair`` are merged into one register each. A window write that
meets a release read of its bank is parked for one cycle, and a waiting
repair takes the next issue slot ahead of the ports. These changes add 52
register bits, and the unit maps to 1,748 flops at the small build's
parameters (``synth_stat.txt`` of the placement run of commit 05849c5).
None of them adds a cycle to the hand-off.

The unit was placed alone at the small build's parameters with ``nice -n 5
make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1
GSF_BUILD=small GSF_UNIT=reseq WORK_HOME=$PWD/build/pnr/small/reseq
place``. The databases after ``2_1_floorplan`` and ``3_4_place_resized``
were timed in ``openroad`` with ``report_checks`` per corner, the placed
one with ``estimate_parasitics -placement``. An unconstrained search with
``find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs]``
found no input-to-output path on either database. The figures are given in
this table.

.. list-table::
   :header-rows: 1
   :widths: 12 16 16 16 40

   * - Commit
     - Stage
     - Setup slow, fast (ns)
     - ``nxt_rsp_idle`` slow, fast (ns)
     - Worst path at the slow corner
   * - ec4ed98
     - Floorplan
     - 2.580, 3.606
     - 4.043, 4.223
     - Release FIFO register to ``m_rel_desc[10]``
   * - ec4ed98
     - Placement
     - 0.920, 2.958
     - 3.317, 3.892
     - Window bank error register through the event merge to
       ``ecc_uncorr``
   * - 05849c5
     - Placement
     - 1.504, 3.120
     - 3.604, 4.033
     - ``u_rel.leave_valid`` through the flow select to ``acct_flow[0]``

The SECDED events were registered after the placement of commit ec4ed98
showed ``ecc_uncorr`` as the worst path, because it was the one output with
more than two gates after its flops. Hold slack before clock tree synthesis
was negative at the flow state
RAM's data inputs (-0.320 ns slow and -0.153 ns fast on commit
05849c5), which the flow's hold repair after clock tree synthesis is left
to fix. The loss timeout path of section 4.1 was not timed again in the
whole design.

A full layout of commit 05849c5 was started with ``nice -n 5 make pnr
PNR_RUNS="small/reseq" FLOW_CORES=1``. After clock tree synthesis the
flow's report (``4_cts_final.rpt``) gave 0.17 ns of worst setup slack at
the slow corner, from ``u_rel.leave_valid`` through the select of
``acct_flow`` to ``acct_flow[0]``. The propagated clock reaches that flop
1.60 ns after the clock port, and that delay counts against the 70% output
budget. After global routing (``5_global_route.rpt``) the same path had
0.10 ns, the flow found no setup violation, and its hold repair inserted 87
buffers. The run was in detailed routing when this section was written, so
the unit has no routed figures.

6.13 Egress scheduler with a registered grant RAM write
-------------------------------------------------------

The compute stage of the egress scheduler now ends in registers. The grant
RAM is written from S3 (``last_word_reg``), a cycle after the compute
stage, so the write data's SECDED encoder starts from a flop. The op three
ahead of a read then writes in the cycle of that read, and its word is
forwarded from a register behind S3 (``prev_word_reg``). The configuration
inputs that the compute stage and the shaper use (``cfg_enable``,
``cfg_shaper_rate``, ``cfg_shaper_burst``) are registered at the unit
boundary and take effect one cycle later. Freed slots (``space_cells``)
are counted from a register, one cycle later, and the egress free FIFO
drives ``free_lost`` (``space_lost`` at the top) from a flop. These add
153 flops to the unit in the small build and one to the free FIFO. After
synthesis the small unit has 1,322 flops in 13,904 cells and the large
unit 2,353 flops in 21,922 cells.

Each build of the unit was placed from the RTL of commit ee0b481 with
``nice -n 5 make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1
GSF_BUILD=<build> GSF_UNIT=egr_sched
WORK_HOME=$PWD/build/pnr/<build>/egr_sched place``. The placed database
(``3_place.odb``) was timed in OpenROAD at both corners with
placement-estimated parasitics (``estimate_parasitics -placement``) and
ideal clocks, with ``find_timing_paths`` per corner and an unconstrained
search from ``[all_inputs -no_clocks]`` to ``[all_outputs]``. The figures
are given in this table. Slack is in ns.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Small
     - Large
   * - Worst setup slack, slow corner
     - 2.034
     - 1.792
   * - Worst setup slack, fast corner
     - 3.412
     - 3.324
   * - Worst hold slack before clock tree synthesis, slow and fast corner
     - -0.281, -0.137
     - -0.172, -0.140
   * - Endpoints failing hold before clock tree synthesis, slow and fast
       corner
     - 50, 52
     - 33, 42
   * - Input-to-output paths
     - none
     - none

The worst setup path of the small unit at the slow corner runs from the
compute stage's word (``s2_word_reg``) through the grant size to the grant
output FIFO (40 levels). In the large unit it runs from the grant
picker's class register (``u_grant_pick.cur_reg``) through the pick and
the read request to the RAM core's write-back register (40 levels). Every
failing hold check ends at a grant RAM macro input (``B_DIN``, ``A_ADDR``
or ``B_ADDR``) and starts at a register with no logic after it: the RAM
core's write-back or scrub address registers, the S3 write register
(``last_word_reg``) or the initialization counter. These are left to the
hold repair after clock tree synthesis, as for the other units with
macros.

A full layout of the small unit (``make pnr PNR_RUNS="small/egr_sched"
FLOW_CORES=1``) was run from commit ee0b481 on a clone of that commit.
After clock tree synthesis the flow's report (``4_cts_final.rpt``) gave a
worst setup slack of 1.17 ns and no failing setup endpoint, after its hold
repair had inserted 1,123 hold buffers. Global routing routed every net
with no overflow, but the incremental route after the repair that follows
it stopped with ``GRT-0183`` (heap underflow during 3D maze routing), a
fault of the router rather than of the design, so the layout did not
finish and no routed figure is given. A full layout of the large unit
(``make pnr PNR_RUNS="large/egr_sched" FLOW_CORES=1``) was then started
from the same commit. After clock tree synthesis its report gave a worst
setup slack of 0.56 ns and no failing setup endpoint, after 2,132 hold
buffers. It was in global routing when this was written.

6.14 Link state into spray and the credit table's S2
----------------------------------------------------

The placed small build of commit fffe10a (section 4.5) failed on two paths
that the unit layouts do not show. One crosses from a flop of the link
transmitter into the spray unit, where a unit laid out alone sees only an
input with 30% of the period. The other stays inside the credit table,
whose floorplan netlist has no wire delay. Both are shortened in the RTL
with no change to what any port shows in any cycle, and with 4 flop bits
more in the small build.

The first path ran from the transmitter's copy of the link state
(``link_state_reg``) to the spray unit's ``out_link_reg`` through 45
levels. On commit fffe10a the transmitter summed its start wait from that
state without a flop, and the spray unit compared the waits of the four
links in its tree of pairs. Since then ``start_wait`` leaves a flop
(section 6.10). On commit a002a49 the path that is left from the link state
into spray runs through ``s_desc_ready``, decoded from ``link_state_reg``,
the run state and the waiting descriptor, and then through the source
choice and the pick tree of the spray unit.

The transmitter now drives ``s_desc_ready`` from a flop, which is loaded
from the next run state, the next link state and the next waiting bit. It
is high in exactly the cycles in which the decode was high, so the spray
unit takes every descriptor in the same cycle as before and the link state
rules of sections 5.5 and 6.8 of the interface specification are
unchanged. The transmitter's bound checker asserts in every cycle that the
ready equals the run state with the link up and no descriptor waiting
(``ready_matches_state``). The flop adds one bit per link, 4 bits in the
small build and 6 in the large build. The path from ``link_state_reg`` now
ends inside the transmitter.

The spray unit now forms the order of every pair of links from the start
waits and the round-robin pointer, which all leave flops. A link is ahead
of another when its start wait is smaller, or equal and the link comes
first at or after the pointer, which is the order of the keys that the
tree of pairs compared. A link wins when it is usable and ahead of every
other usable link, so the usable links, which depend on ``m_tx_ready``,
pass through two gates to the choice instead of through the tree. The
choice is the same in every case. The pointer is loaded from the winner's
index through gates and an add. A select of constants in its place
(commit f294fc3) was taken by Yosys for a state machine and recoded
one-hot, which gave the unit 253 flops instead of 251.

Each unit was synthesized alone at the small build's parameters with
``nice -n 5 make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk
NUM_CORES=1 GSF_BUILD=small GSF_UNIT=<unit> WORK_HOME=<dir> floorplan``,
and ``2_1_floorplan.odb`` was timed in ``openroad`` with
``find_timing_paths`` and ``report_checks`` at each corner, with ideal
clocks and no wire parasitics. The runs of ``link_tx`` and
``credit_tbl`` on commit fdf0e00 stopped after that first floorplan step
(target
``<dir>/results/ihp-sg13g2/gsf_<unit>_small/base/2_1_floorplan.odb``).
The transmitter and the credit table are the same on commit 3205c83.
The paths of the link state into spray are given in this table. Levels
count the cells after the start point, and slack is at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 12 12 46 10 20

   * - Unit
     - Commit
     - Path
     - Levels
     - Slack (ns)
   * - ``link_tx``
     - fffe10a
     - ``link_state_reg`` to the ``start_wait`` port
     - 7
     - 2.919
   * - ``link_tx``
     - a002a49
     - ``link_state_reg`` to the ``s_desc_ready`` port
     - 4
     - 3.409
   * - ``link_tx``
     - fdf0e00
     - ``s_desc_ready`` flop to its port
     - 0
     - 4.042
   * - ``link_tx``
     - fdf0e00
     - ``link_state_reg`` to the ``s_desc_ready`` flop
     - 14
     - 12.779
   * - ``spray``
     - a002a49
     - ``m_tx_ready`` port to ``rr_ptr_reg``
     - 18
     - 6.854
   * - ``spray``
     - a002a49
     - ``tx_start_wait`` port to ``rr_ptr_reg``
     - 19
     - 6.786
   * - ``spray``
     - a002a49
     - ``s_data_desc`` port to ``out_link_reg``
     - 19
     - 6.454
   * - ``spray``
     - 3205c83
     - ``m_tx_ready`` port to ``out_link_reg``
     - 13
     - 8.022
   * - ``spray``
     - 3205c83
     - ``tx_start_wait`` port to ``m_tx_desc``
     - 15
     - 7.653
   * - ``spray``
     - 3205c83
     - ``s_ctrl_desc`` port to ``rr_ptr_reg``
     - 16
     - 7.655

The 45 levels of commit fffe10a were therefore the transmitter's wait sum
(7 levels alone) followed by the spray unit's pick from ``tx_start_wait``
(19 levels alone), together with the buffers and wires of the whole die.
On commit 3205c83 no path from a link state flop enters the spray unit,
and a path from a transmitter flop into the spray choice has at most 13
levels from ``m_tx_ready`` and 15 from ``tx_start_wait`` in the spray unit
alone. The longest path into ``out_link_reg`` and ``rr_ptr_reg`` now
starts at the destination of a descriptor, which selects the plane mask
of its peer (14 and 16 levels). The spray unit alone on commit 3205c83
has 251 flops and 1,327 cells (251 and 1,329 on commit a002a49), a worst
setup slack of 3.176 ns slow and 3.849 ns fast (``ctrl_skid_valid_reg``
to ``s_ctrl_ready``), and no input-to-output path.

The second path ran inside the credit table from the S2 operand source
(``s2_source_reg``) to the cursor request slot of S3 (``s3_cur_slot_reg``)
through 47 levels. The S2 word passes the forwarding select, then the
cover arithmetic of ``gsf_credit_upd`` (the demand after the packet at the
cursor, and whether it stays within 192 cells of granted), then the cover,
the fetch decision and the fetch address select. Alone on commit a002a49
the path has 37 levels, and the count word, the credit entry, the cursor
request and ``cdq_rsp_more`` of S3 are 36 or 37 levels from the same
register. The table keeps its pipeline depth, because its forwarding is
built on it, and S2 is shortened in three ways that add no flop:

1. The fetch address is set from the known bit after the op, ahead of the
   cover. A cover needs a known packet at the cursor and a fetch needs an
   unknown one, so a fetch after a cover reads the next packet and any
   other fetch reads the cursor. The slot differs from before only in
   cycles with no cursor request, where it is not used.
2. A newer modular difference is never zero, so the tests for a nonzero
   covered count and a nonzero balance use the compare alone, without the
   subtract and the zero test behind it. The covered cells and the
   cursor's cells are added in one sum beside the compare, not after it.
3. The ``more`` bit of the dequeue answer is formed from the operands and
   the dequeue's own step, because only a dequeue's answer carries it.

The credit table figures are given in this table, from the same kind of
run. Slack is in ns at the slow corner unless marked.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - a002a49
     - fdf0e00
   * - ``s2_source_reg`` to ``s3_cur_slot_reg``, levels and slack
     - 37, 9.023
     - 24, 10.831
   * - Longest path from an S2 register, levels and slack
     - 37, 9.171 (``s3_cnt_reg[59]``)
     - 31, 9.907 (``s3_cnt_reg[88]``)
   * - Worst slack from an S2 register
     - 8.948 (36 levels, ``s3_ce_data_reg[15]``)
     - 9.692 (31 levels, ``s3_ce_data_reg[21]``)
   * - Worst setup slack of the unit, slow and fast corner
     - 2.268, 3.473 (``s2_op_reg`` to ``bal_valid``)
     - 2.491, 3.575 (``u_src.evq_rd_reg`` to ``bal_valid``)
   * - Worst hold slack before clock tree synthesis, slow and fast corner
     - -0.529, -0.236
     - -0.539, -0.239
   * - Flops and cells after synthesis
     - 1,453 and 10,012
     - 1,453 and 10,288
   * - Input-to-output paths
     - none
     - none

The failing hold checks end at the cursor RAM's macro data inputs, from
the RAM core's write-back register, as before, and are left to the hold
repair after clock tree synthesis. The transmitter alone on commit fdf0e00
has 800 flops against 799 on commit a002a49, a worst setup slack of 2.887
ns slow and 3.738 ns fast (``u_list.next_seq`` to ``replay_empty``), and
no input-to-output path.

The runs that check these changes are given in this table. The tests ran
with ``make test TEST_FILTER=<regex> COVERAGE=0`` and the mutants with
``python3 scripts/run_mutants.py --only 'M<nn>$' --jobs 1``.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Run
     - Commit
     - Result
   * - ``link_*``, ``spray_*`` and ``credit_tbl_*`` unit tests (41)
     - 3205c83
     - All pass
   * - ``sys_quad_throughput``
     - 3205c83
     - Pass, 3.911 Gb/s against 3.891
   * - ``sys_quad_isolation``
     - 3205c83
     - Pass, 0.191 points of share deviation and 99.758% on the other
       egresses
   * - ``sys_quad_link_death``, ``sys_tri_link_death``,
       ``sys_quad_lane_loss_readmit``, ``top_link_remove_readmit``,
       ``sys_tri_link_remove_readmit``, ``top_tx_all_links_start_small``,
       ``top_demand_cap``
     - 3205c83
     - All pass
   * - ``cd formal && nice -n 10 sby -f gsf_credit_tbl.sby bmc``
     - fdf0e00
     - Pass at depth 22 in 86 s, on the credit table RTL of 3205c83
   * - Mutants M22, M27 (``gsf_credit_upd.v``) and M31
       (``gsf_link_tx.v``)
     - fdf0e00
     - Killed
   * - Mutant M32 (``gsf_credit_upd.v``)
     - 3205c83
     - Killed

The whole design was not synthesized or placed on these commits, so the
slack of the two paths after placement, and the flop count of the whole
small build, were not measured. ``make lint``, ``make elab`` and ``make
coverage`` were not run. Verilator ``-Wall`` and slang were run on both
builds, Verible on the changed files, and the checks of ``make elab`` on
the three units alone, all without a finding.

6.15 Peer controller entry path
-------------------------------

The batcher of the peer controller now writes each entry word into the entry
RAM one cycle after the entry is taken, from a write register in
``gsf_peer_tx`` (``wr_valid_reg``, ``wr_peer_reg`` and ``wr_word_reg``). The
batch count still moves in the cycle of the take, so the word is written at
the count less one, and the SECDED encoder of the RAM wrapper starts from
flops. The cell builder gives the batcher a room flag per peer
(``peer_room``), computed from the batch counts and the peer being built
alone. The batcher looks up the room of each candidate entry (done entry,
mask acknowledgement, ingress and egress credit entry) from that entry's
own peer, beside the choice among them, so the take no longer waits for the
count of the chosen peer. The CRC-16 of a control cell takes each captured
word at the next capture, from the top of the half register, and the last
word in the cycle that the second half is written, before the descriptor
is offered. The entry RAM's SECDED decode and the CRC are therefore in
separate cycles, with no register added.

Entries enter the batches in the same cycles as before, so control cell
content, order and the ``CTRL_GAP`` timing of section 4.5 of the interface
specification are unchanged, and no cell starts later. A word in the write
register is never read in its write cycle, because a cell reads its first
entry three cycles after its peer is picked and entries for the picked peer
are refused from the pick on. No forwarding is therefore needed. The bound
checker asserts this (``entry_read_apart``), that the written word lies
inside the batch (``entry_write_in_batch``) and that every take finds room
(``entry_take_room``).

The added registers are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Register
     - Bits, small
     - Bits, large
   * - ``wr_valid_reg``
     - 1
     - 1
   * - ``wr_peer_reg``
     - 4
     - 6
   * - ``wr_word_reg``
     - 32
     - 32
   * - Total
     - 37
     - 39

None of them is per peer, so the large build adds only the two bits of its
wider peer index. The unit's ``synth_stat.txt`` at the small build's
parameters counts 2,261 flops on commit a002a49 and 2,298 on commit
bcdd396. The batch count of the written peer is selected as an AND-OR over
the peers, because synthesis adds a copy of any register that indexes the
count array, as it does for ``u_rx.item_src`` and ``u_done.done_peer``.

In the whole small build placed on commit a002a49 (``make synth
BUILD=small``, placement and ``repair_design``, slow corner) the worst path
of the block ran from ``u_batch.ice_skid_valid_reg`` through the entry
choice, the batch count lookup of the chosen peer and the SECDED encoder to
the entry RAM's ``B_DIN[6]``, with -13.236 ns of slack over 57 levels, and
1,351 endpoints of the peer controller failed. The unit alone was then
timed at the floorplan stage before and after the change with

.. code-block:: none

   nice -n 5 make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk NUM_CORES=1 \
     GSF_BUILD=small GSF_UNIT=peer_ctl WORK_HOME=$PWD/build/pnr/small/peer_ctl floorplan

and ``report_checks -path_delay max -group_path_count 5`` per corner on
``2_1_floorplan.odb`` in OpenROAD. Levels count every cell after the
launching register, the buffers of synthesis included, and each endpoint
is counted once on its path of least slack. The results are given in this
table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - a002a49
     - bcdd396
   * - Worst setup slack, slow and fast (ns)
     - 2.301, 3.486
     - 2.607, 3.618
   * - Worst path, slow corner
     - ``u_tx.state_reg`` to ``cpool_pop``, 9 levels
     - ``u_tx.state_reg`` to ``cpool_pop``, 9 levels
   * - Entry RAM write data, most levels
     - 33, from ``s_ice``
     - 11, from ``u_tx.wr_valid_reg``
   * - Entry RAM write address, most levels
     - 30, from ``s_ice``
     - 10, from ``u_tx.wr_peer_reg``
   * - Entry RAM enables, most levels
     - 30, from ``s_ice``
     - 13, from ``u_tx.word_reg``
   * - Most levels on any path
     - 35, ``s_ice`` to ``u_tx.age_reg``
     - 21, ``s_ice`` to ``u_tx.age_reg``
   * - Endpoints with more than 20 levels
     - 829
     - 44

Floorplan timing has no wires and no repair buffers, so its slack says
little about the placed block, and the level counts are the figure to
compare.

The 44 endpoints left above 20 levels are batch ages and counts in
``u_tx``, reached from ``s_ice`` through the entry choice. The entry RAM's
read data reached ``crc_reg`` over 24 levels on commit a002a49. It now
reaches the half register over 18, and the worst path into ``crc_reg``
starts at ``buf_wr_ready`` with 8 levels. The path from ``nxt_rsp_seq`` to
the mark RAM's write data fell from 26 to 15 levels with no change to
``gsf_peer_mark.v``, because synthesis maps the unit differently, so a
difference of a few levels on one path is not significant.

Every test of ``dv/unit/peer_ctl`` and ``dv/unit/egr_sched`` passed on
commit bcdd396 with ``make test COVERAGE=0``, and so did these system tests:
``sys_quad_reset_peer``, ``sys_quad_reset_peer_access``,
``sys_quad_ctrl_burst``, ``sys_hex_reset_peer``, ``sys_tri_reset_peer``,
``sys_tri_ctrl_shed``, the six ``gsf_credit_*`` tests,
``top_ded_peer_ctl``, ``top_ded_credit_counts``, ``top_ded_credit_data``,
``top_ded_credit_resync`` and ``sys_quad_throughput`` (3.911 Gb/s against
3.891). The mutants of ``gsf_peer_batch.v`` (M10 and M26) are killed by
their tests on that commit, and Verilator lint and slang pass on both
builds. The whole design was not synthesized or placed again on these
commits, the large build of the unit was not timed, and no layout was run.
The other system tests, Verible lint of the whole tree, coverage and the
proofs were not run.

6.16 Buffer bank read path, start wait and resequencer initialization
---------------------------------------------------------------------

In the whole small build of section 4.8 the worst paths of both buffer
arbiters ran from a macro's ``A_DOUT`` through the SECDED decoder to the
RAM core's write-back flag, and the 224 bits of each bank's read register
took the decoder on the same path. The macro's clock-to-output delay at the
slow corner is 7.33 ns for the 1024x64 macro of the ingress banks and
6.47 ns for the 512x64 macro of the egress banks, before any wire. Both
arbiters therefore set the new ``READ_CODE`` option of ``gsf_ram_1p``. The
core then registers the stored code word as it leaves the macro and decodes
it behind the register, so an answer keeps its latency and the decoder sits
between the code register and the answer select. The write-back of a
corrected word is decided from the code register one cycle later and is
written to the address of the last read, which takes the place of the
write-back address register. A read in either of the two cycles after a
read, or a port write to its address, drops the write-back. The scrub skips
those two cycles, so that no decode result reaches the macro's enable or
address, and a scrub pass over an idle bank takes three cycles per word. The
read error flags are qualified by the check cycle, and the arbiters leave
``rvalid`` open, as before. Every wrapper without the option is unchanged.

The link transmitter loaded its start wait register from the next state of
its replay list, which runs from the LCW fields of the receiver's input
register through the ACK compare, the rewind and the launch. The wait is
now computed from the next state as if no LCW arrived, which equals the
next state in every cycle that takes none, and a cycle that takes an LCW
loads ``WAIT_MAX``. The spray unit therefore places no cell on a link in
the cycle after its receiver takes an LCW (section 6.8 of the interface
specification). The replay list forms the credit room, the list room and
the cells left to replay for every outcome of the launch and of the LCW,
and picks among them last, so neither passes through a subtractor on its
way to ``credit_ok_reg``, ``list_ok_reg`` or the start wait.

Without ``READ_REG`` the option keeps the answer decoded straight off the
macro, for an owner that takes it in the read cycle, and moves only the
write-back and the error pulses behind the code register. The
resequencer's loss timer RAM sets it, because a placed run of the whole
small build with timing-driven global placement, on commit f77fddd, found
its worst path (-5.146 ns, 29 levels) from that macro's ``A_DOUT`` through
the decoder into the core's write-back register.

The resequencer's release stage drove its own RAM write selects and the
unit's ``init_done`` from one flag. Its RAMs now take ``init_busy_reg``, a
copy kept from merging by a keep attribute, so each flag carries about half
the load. Synthesis names the copy after the first net it drives
(``u_rel.g_bank[0].clear_here``).

The units were synthesized and taken to ``2_1_floorplan.odb`` with the
flow's ``floorplan`` step (``GSF_BUILD=small``, ``NUM_CORES=1``), before on
commit f77fddd and after on commits 137bf43 (``ibuf_arb`` and
``ebuf_arb``), fda197a (``link_tx``) and 6a2729e (``reseq``). The databases were timed in OpenROAD at the slow corner with the
unit constraints. Levels count every cell from the launching register or
macro, the synthesis buffers included. The figures are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Unit
     - Before
     - After
   * - Flop bits, as ``syn/report.py`` counts them
     - ``ibuf_arb``
     - 1,427
     - 1,425
   * - Flop bits
     - ``ebuf_arb``
     - 1,227
     - 1,227
   * - Flop bits
     - ``link_tx``
     - 800
     - 800
   * - Flop bits
     - ``reseq``
     - 1,746
     - 1,749
   * - Macro read data to its register, slack (ns) and levels
     - ``ibuf_arb``
     - 4.43, 21
     - 7.65, 3
   * - Macro read data to the write-back flag
     - ``ibuf_arb``
     - 4.64, 19
     - none (23 levels from the code register, 11.13)
   * - Macro read data to its register
     - ``ebuf_arb``
     - 5.39, 20
     - 8.52, 3
   * - Macro read data to the write-back flag
     - ``ebuf_arb``
     - 5.43, 19
     - none (21 levels from the code register, 11.50)
   * - Worst setup slack of the unit (ns)
     - ``ibuf_arb``
     - 2.81, ``seg_wr_ready``
     - 0.23, ``tx_rsp_uncorr`` (24 levels)
   * - Worst setup slack of the unit (ns)
     - ``ebuf_arb``
     - 2.73, ``rx_wr_ready``
     - 0.44, ``out_rsp_data`` (20 levels)
   * - ``lcw_rx_ack`` to the start wait, slack (ns) and levels
     - ``link_tx``
     - 6.68, 24
     - none (8 levels from ``lcw_rx_valid``, 9.49)
   * - ``lcw_rx_ack`` to ``credit_ok_reg``
     - ``link_tx``
     - 6.85, 25
     - 7.51, 21
   * - ``lcw_rx_ack`` to ``list_ok_reg``
     - ``link_tx``
     - 7.12, 24
     - 8.04, 18
   * - Worst setup slack of the unit (ns)
     - ``link_tx``
     - 2.68
     - 2.70
   * - Initialization flag to the start RAM's write-back register
     - ``reseq``
     - 11.50, 18
     - 11.41, 19
   * - Loss timer macro read data to the write-back register
     - ``reseq``
     - 7.65, 15
     - none (9.63 and 3 levels to the code register)
   * - Worst setup slack of the unit (ns)
     - ``reseq``
     - 2.58, ``m_rel_desc``
     - 2.58, ``m_rel_desc``

The unit's worst slack of both arbiters now falls on an answer port,
because the answers leave through the decoder and the unit alone gives an
output 30% of the period. In the whole design those answers end in
registers of the link transmitters, reassembly and the peer controller.
The egress answers reach the reassembly CRC pass through the decoder, and
the ingress answers' uncorrectable flag reaches the transmitter's launch,
so those two paths are the ones to watch in the next placed run. A flag
copy shortens no path in a unit synthesized alone, because synthesis
buffers every net there, and the resequencer figures show only that the
copy is kept.

The tests of ``dv/unit/common``, ``dv/unit/ibuf_arb``,
``dv/unit/ebuf_arb``, ``dv/unit/link`` and ``dv/unit/reseq`` passed with
``make test COVERAGE=0``. The 1P RAM testbench checks a ``READ_CODE``
wrapper with and without ``READ_REG`` against the plain one, with a port
write one and two cycles after a read of a word in error. On commit 2cca6cf
every ``top_ded_*`` test passed, and so did ``top_sec_every_ram``,
``top_ras_scrub``, ``sys_loop_replay_backpressure``, ``sys_quad_link_death``,
``sys_loop_wrap_skew`` and the target tests, whose figures are given in
this table next to those of the previous release.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Target test
     - Before
     - 2cca6cf
   * - ``sys_quad_throughput``, egress payload (Gb/s)
     - 3.905
     - 3.908
   * - ``sys_quad_isolation``, share deviation (points)
     - 0.212
     - 0.248
   * - ``sys_quad_isolation``, other egresses (%)
     - 99.729
     - 99.723
   * - ``sys_loop_latency``, 99.9th percentile (cycles)
     - 76
     - 76

On commit 6a2729e, which adds the loss timer RAM's option,
``sys_quad_throughput`` (3.908 Gb/s), ``sys_loop_latency`` (76 cycles),
``top_sec_every_ram``, ``top_ras_scrub``, ``top_ded_ebuf``,
``top_ded_payload``, ``top_ded_window`` and the three ``top_ded_reseq_*``
tests passed. The resequencer proofs ``clear``, ``expiry``, ``arrival``,
``order``, ``warm_arrival`` and ``warm_order``, the resequencer harness in
Verilator, and the ``timer``, ``flow`` and ``window`` refinements of the
1P core passed, and ``make elab`` and Verilator and slang lint pass on both
builds. The whole design was not synthesized or placed, no layout was run,
and coverage and the mutants were not run.

6.17 Segmenter beat path
------------------------

In the whole small build placed on commit ee98b71 the worst path of the
segmenter ran from ``in_pkt_reg`` to ``ev_drop_giant`` over 34 levels with
-0.415 ns of slack at the slow corner (3 failing endpoints). The beat path
was shortened in these ways, with no cycle added on the packet path, and the
drop events keep the timing that section 6.3 of the interface specification
gives:

* The input buffer holds each beat's byte count in place of ``tkeep``, so
  the count is taken at the port.
* The packet length is counted in beats (``beats_reg``), because every beat
  before the last is full. The runt and giant checks compare that count
  with constants and need no adder.
* The beat position, beat count, running CRC-32 and assembly register are
  put back to their start values by every last beat, so ``in_pkt_reg`` no
  longer selects in front of the data path.
* The last beat's word with the packet CRC appended is formed once per byte
  count and chosen by a single select behind the CRC-32 trees.
* The drop event flops take the cause found in the beat and the cause held
  from earlier side by side, so the beat enters two levels before them.
* The payload CRC-16 of a cell with overflow bytes, of a cell with a zero
  tail, and of a spilled cell are parallel trees behind the half's CRC, in
  place of a chain of three.

The unit was timed alone at the floorplan stage with the command of
section 6.15 (``GSF_UNIT=seg``), on commit ee98b71 and on the changed RTL,
and its register-to-register paths were listed with ``report_checks
-from [all_registers -clock_pins]`` per endpoint group on
``2_floorplan.odb``. The results are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - ee98b71
     - Changed RTL
   * - Flop bits (``synth_stat.txt``)
     - 1,247
     - 1,247
   * - Cells after synthesis
     - 12,169
     - 10,474
   * - Worst setup slack, slow corner (ns)
     - 3.70, ``lnk_wr_valid``
     - 3.72, ``held_valid``
   * - Levels into ``ev_drop_giant``
     - 25
     - 19
   * - Levels into the other drop event flops
     - 25
     - 19 to 21
   * - Levels into ``asm_reg`` and ``u_write.full_data_reg``
     - 25
     - 18
   * - Levels into ``crc32_reg``
     - 23
     - 20
   * - Levels into the link entry queue (CRC-16)
     - 20 and 21
     - 17
   * - Most levels on the paths listed
     - 27, into ``cells_reg``
     - 22, into ``cells_reg``

The worst paths of the unit alone end at output ports, which leave flops,
so its slack is set by the 70% output budget. The flop count of the small
build is unchanged, because the byte count (4 bits less per beat register)
and the beat count (3 bits less) pay for the admission and runt hand-over
state (11 bits). In the large build the held request VOQ is 3 bits wider.

The unit tests ``seg``, ``seg_large``, ``voq_mgr`` and ``voq_mgr_large`` and
the system tests ``sys_loop_*``, ``sys_large_drop*``,
``sys_large_admission_b2b``, ``top_ports_tready_drops*``,
``top_ports_admission_threshold`` and ``top_counts_sent`` (34 in all) passed
on the changed RTL with ``make test COVERAGE=0``, and mutant M14 was proved
equivalent again. The targets read as before: 76 cycles in
``sys_loop_latency``, 3.905 Gb/s in ``sys_quad_throughput``, and 0.212
points and 99.729% in ``sys_quad_isolation``. Verilator lint and slang
passed on both builds. The whole design was not synthesized or placed again,
so the slack of the path from ``in_pkt_reg`` to ``ev_drop_giant`` in the
placed design is not known. Coverage, the proofs, the other mutants and the
other tests were not run.

6.18 Unit layouts of commit 566b2b7
-----------------------------------

Seven units of the small build were timed alone at the floorplan stage on
commit 566b2b7 (``make floorplan`` of the flow with ``GSF_UNIT`` set, one
core each), and four were started through ``make pnr``. The results are
given in this table.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Unit
     - Stage reached
     - Worst setup slack and path, slow corner
   * - ``link_tx``
     - ``make pnr`` finished
     - +1.782 ns (+3.333 ns fast), ``u_list.next_seq`` to ``replay_empty``
       over 5 levels. Hold +0.451 ns slow and +0.180 ns fast
   * - ``voq_mgr``
     - ``make pnr`` finished
     - +0.447 ns (+2.691 ns fast), ``u_free.cpool_free_reg`` to
       ``cpool_slot`` over 18 levels. Hold +0.160 ns slow and +0.046 ns
       fast
   * - ``reasm``
     - Detailed routing, initial pass
     - +0.51 ns after clock tree synthesis. Stopped with 24,278 violations
       after the router's initial pass
   * - ``ibuf_arb``
     - Detailed routing, pin access
     - -2.80 ns after clock tree synthesis at ``tx_rsp_data``, the read
       answers decoded behind the code register. Stopped
   * - ``egr_sched``
     - Floorplan
     - +2.20 ns
   * - ``seg``
     - Floorplan
     - +3.72 ns
   * - ``credit_tbl``
     - Floorplan
     - +2.29 ns
   * - ``reseq``
     - Floorplan
     - +2.58 ns
   * - ``ebuf_arb``
     - Floorplan
     - +0.44 ns

The spray unit, whose control cell report is new in commit e3c4caa, was
laid out on that commit through ``make pnr``. It finished with every net
routed, no DRC violation, +2.608 ns of setup slack at the slow corner and
+3.661 ns at the fast corner, and hold met by +0.615 ns and +0.204 ns.

The finished layouts of ``link_tx`` and ``voq_mgr`` have every net routed
and no DRC violation. The
VOQ manager's control pool pick (``cpool_slot``) leaves the unit from a
search over the pool's free bits, not from a flop, and still meets the 70%
output budget of a unit alone. Its RTL, and that of the other units in the
table, is unchanged in commit e3c4caa.

6.19 Unit layouts of this release
---------------------------------

The units whose RTL changed in this release, the peer controller and the
credit table, were timed alone at the floorplan stage, and the small
build's were started through ``make pnr``. The segmenter and the
resequencer, unchanged since commit 566b2b7, were started through
``make pnr`` on commit b59a9a8. The results are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 14 10 12 26 38

   * - Unit
     - Build
     - Commit
     - Stage reached
     - Worst setup slack and path, slow corner
   * - ``seg``
     - Small
     - b59a9a8
     - ``make pnr`` finished
     - +2.896 ns (+3.712 ns fast), every net routed, no DRC violation.
       Hold +0.360 ns slow and +0.173 ns fast
   * - ``reseq``
     - Small
     - b59a9a8
     - Detailed routing, second optimization pass
     - Stopped with 10,594 violations to leave the cores to the
       whole-design run
   * - ``credit_tbl``
     - Small
     - 8d6e9c9
     - Detailed routing, second run
     - Floorplan +2.45 ns. The first detailed routing ended with no
       violation after 7,539 s. Stopped with 30 violations in the fifth
       pass of the second run
   * - ``peer_ctl``
     - Small
     - 6f14041
     - Detailed routing, fifth pass
     - Floorplan +1.18 ns (8d6e9c9), the picked peer's readiness into
       ``cpool_pop``. Stopped with 245 violations at 80% of the fifth pass
   * - ``peer_ctl``
     - Large
     - 6f14041
     - Floorplan
     - -5.91 ns, the picked-peer register through the 64 peers' readiness
       into ``cpool_pop`` (-5.14 ns on commit b59a9a8, the same path)

The credit table's RTL of commit 8d6e9c9 and the peer controller's of
commit 6f14041 are those of this release. Commit 4346f84 changes only the
write-back of RAMs with the ``READ_CODE`` option, which neither unit uses.

7 Gate-level runs


``make gate`` runs the small build's synthesized netlist (``1_2_yosys.v``
of ``make synth BUILD=small``, or another given with ``--netlist`` to
``scripts/run_gate.py``) in Icarus with the PDK's standard-cell models and
the functional models of the SRAM macros. No flop or RAM word has an
initial value, so the netlist starts from unknown state. Two runs are made:

* A reset check (``dv/gate/gsf_tb_gate_reset.sv``) holds every input at a
  known idle value, asserts reset for 16 cycles and watches for 3,000
  cycles after it. From the third reset cycle on, ``s_axis_tready``,
  ``m_axis_tvalid``, ``m_axis_tlast``, ``s_apb_pready``,
  ``s_apb_pslverr``, ``irq``, every ``pcs_tx_ctl`` bit and every unit
  interface net of the netlist whose name holds ``valid`` must be known.
  The runner lists those nets from the netlist.
* The looped one-packet system test (``+test=one_packet``) on the
  testbench of the Icarus system tests, without the bound checkers.

On the netlist of commit 6076ba3 the reset check found ``m_axis_tlast`` and
the reassembly output's read request valid unknown after reset, because
the output's half-request flags were not reset and an unknown flag reached
the request through the mapped logic. The one-packet test then failed with
unknown register reads. Both were fixed in the RTL (the flags and the
output word are reset). The results on the netlists of commits be7d4cb and
52a0eb8 are given in this table. The netlist of commit 52a0eb8 came from
the synthesis step of ``make synth BUILD=small`` alone (51 minutes on the
shared machine), with 293,011 cells, 20,999 flop bits and 84 SRAM macros.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Run (``make gate``)
     - Netlist of commit be7d4cb
     - Netlist of commit 52a0eb8
   * - Reset check
     - Pass: 126 valid nets and 10 port bits known for 3,014 cycles
     - Pass: 124 valid flops and 10 port bits known for 3,014 cycles
   * - Looped one-packet test
     - Pass
     - Pass

The netlist of commit a002a49, from the synthesis step of the run of
section 4.6 (332,673 cells, 23,943 flop bits and 86 SRAM macros), passed
both runs: the reset check with 150 valid flops and 10 port bits known for
3,014 cycles, and the looped one-packet test. It holds the registered
boundaries, the shaper change, the read registers of the buffer RAMs and
the reset copies. The netlist of this release (commit 9c04d36, section
4.7, 334,545 cells and 23,979 flop bits) passed both runs as well, the
reset check with 151 valid flops and 10 port bits known for 3,014 cycles.
The netlist of commit e3c4caa (section 4.9, 334,985 cells and 23,988 flop
bits) passed both runs, the reset check with 152 valid flops and 10 port
bits known for 3,014 cycles, and so did the netlist of commit 4346f84
(342,125 cells and 23,993 flop bits).

8 Limits


The placement-stage timing of ``make synth`` is an estimate. Net
parasitics come from placement, not from routing, the clock is ideal, and
no hold buffers are inserted before clock tree synthesis. The whole design
is not routed.

The power grid step of the small build reported 62 places (``PDN-0110``)
where no via fits between the Metal1 rails and a TopMetal1 stripe, at three
stripe positions (x = 1,396.9 um, 4,459.1 um and 4,944.3 um). Whether the
rails there are fed from the neighbouring stripes has not been checked.
``check_power_grid`` found every shape of ``VDD`` connected on the replay
RAM after its power grid step, including the macro's ``VDD!`` and
``VDDARRAY!`` pins. It has not been run on ``VSS`` with placed cells, nor
on the whole design.
