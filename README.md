# Garryowen-SF

Garryowen-SF is a radiation-tolerant cell-fabric access controller for a
satellite payload switch. It takes packets on one 64-bit AXI4-Stream port,
cuts them into 64-byte cells, queues them per destination and class, sends
them only against end-to-end credits granted by the destination, sprays them
over four or six 32-bit fabric links, and resequences and reassembles them at
the egress. Per-VOQ and per-flow state lives in SRAM with SECDED. The RTL is
Verilog-2005; checkers and testbenches are SystemVerilog.

```
             +--------------------- ingress ----------------------+
 s_axis ---> | segmenter -> VOQ manager -> transmit scheduler     |
             |                 |  ^            |                   |
             |          credit table      spray unit               |      fabric
             |                 |               |                   |      links
             |          ingress buffer -> link transmitters (x N) -+----> pcs_tx
             +-----------------|--------------------------------- -+
                          peer controller  (requests, grants, resync)
             +-----------------|------------- egress -------------+
             |          egress buffer  <- link receivers (x N) <---+----- pcs_rx
 m_axis <--- | output <- reassembly <- resequencer                 |
             |          egress credit scheduler                    |
             +-----------------------------------------------------+
 s_apb  <--> register file, counters, interrupts, link health ---> irq
```

## Builds

| Build | Top | Nodes | Classes | Links | Ingress / egress buffer |
|-------|-----|-------|---------|-------|-------------------------|
| Small | `gsf_top_small` | 16 | 4 | 4 | 1,024 / 1,024 cells |
| Large | `gsf_top_large` | 64 | 8 | 6 | 2,048 / 2,048 cells |

## Layout

| Folder | Content |
|--------|---------|
| `rtl/` | RTL, one module per file, file lists `gsf_small.f` and `gsf_large.f` |
| `dv/` | Bound checkers, unit testbenches, system testbench and reference model |
| `doc/` | Specification (`interface.rst`), design review, models, test plan |
| `model/` | Murphi models of the end-to-end credits and the credit RAM pipeline |
| `formal/` | SymbiYosys proofs |
| `syn/` | Lint rules, synthesis and timing scripts |
| `sw/` | Register header |

## Running

The test command, which CI calls through `.ci/run`:

```
make ci        # lint, test, elab, mutants, coverage and formal
```

`make ci` runs every part at once and prints the wall time of each. `make
test` runs at normal priority and the other parts at nice 10, and
`coverage` starts when `test` has finished because it reads the coverage
data that the test run leaves. `make test` verilates each testbench with
line, branch and cover point coverage and then compiles it: the four-node
system build and the unit testbenches at -O1, the other system builds at
-O0, and the testbench's initial-block code at -O0 in every build. `make
test COVERAGE=0` builds without coverage, `make test OPT_FAST=<level>` sets
one level for every build, and `make test TEST_FILTER=<regex>` runs a
subset. Per-build and per-test wall times go to `build/test/summary.txt`.

The targets are given in this table.

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible on every RTL file |
| `make test` | Every unit and system test (Verilator, and Icarus where listed) |
| `make coverage` | Line and branch coverage of the RTL per build from the last `make test`, less the reasoned rows of `dv/coverage/exclusions.tsv`, and every cover point of the bound checkers |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` with a killing test, applied to a copy and run |
| `make formal` | SymbiYosys proofs and reach runs of the resequencer, VOQ lists, credit table and egress scheduler, and the Verilator runs of their harnesses |
| `make planted` | Deliberate test bugs of `dv/planted/planted.tsv` against the slot accounting checker (outside CI) |
| `make model` | Murphi models with rumur (outside CI) |
| `make synth BUILD=small` or `BUILD=large` | Synthesis in the OpenROAD flow for IHP SG13G2 with the SRAM macros, placement up to `repair_design`, timing with placement parasitics at the slow and fast corners, and a summary per unit (outside CI) |
| `make pnr` | Layout of each unit through the stock flow, from the same configuration and constraints, with a per-unit summary (outside CI) |
| `make gate` | The small build's synthesized netlist in Icarus from unknown state: a reset check of every control output and interface valid, and the looped one-packet system test (outside CI) |

## Features

These work in the RTL and are covered by the tests named in the test plan
(`doc/verification.rst`):

- Segmentation of 64 to 9,216-byte packets into 56-byte cells with the
  packet CRC-32 appended, runt, giant, bad-destination, refused and
  buffer-full drops counted per cause.
- Per-VOQ linked lists in single-port SRAM, VOQ state on two-port SRAM,
  mirrored pointers repaired from the good copy, one read-modify-write
  pipeline per state RAM with forwarding. Every VOQ manager request other
  than the dequeue enters through a buffer with a registered ready, so the
  segmenter's hand-over no longer waits on the scheduler's pick.
- Flush at a packet boundary: a started packet is sent to its end, the
  flushed demand is given up once, the granted count is raised to the
  demand, and a later grant adds no balance.
- Credit table with the packet-aligned request cursor (demand capped at 192
  cells beyond granted), cumulative counts, refresh of requests and
  returns, aging, and the source side of resync (state entries with the
  demand not yet used and the inside-a-packet bit).
- Transmit scheduler with strict priority, DWRR and destination round-robin
  over a log-depth search. A DWRR visit lasts while its class has an
  eligible VOQ, also one still in the dequeue pipeline, and a cycle the
  class can't use is lent to another class and paid back from that class's
  next visit. Enable, strict level, quanta and blocking are registered at
  the unit's inputs.
- Soonest-start spray with per-destination plane masks, each input taken
  through a one-entry skid register so that every ready comes from a flop.
- Link transmitter and receiver: training, framing, CRC-16, go-back-N with
  ACK, NAK, replay timeout and credit limit, zero-payload resend of a cell
  whose buffer read was uncorrectable. Reserved bits of idle words and link
  control words are ignored. The shared replay RAM registers its grant and
  the read data it returns, and the transmitter's events leave from flops.
  The LCW request and done handshake between a receiver and its
  transmitter is registered on both sides and takes a second request while
  one is reported, and the transmitter keeps up to two buffer reads in
  flight from registered state.
- Ingress buffer arbiter with registered read data and holding registers
  for writes (two for the segmenter, one for the peer controller), so every
  answer and every ready leaves a flop.
- CRC-8, CRC-16 and CRC-32 as XOR reductions over constant masks computed
  at elaboration, with no bit-serial chain.
- Egress resequencer with 64-entry windows, a five-stage flow-state
  pipeline with forwarding, duplicate, stale and beyond-window drops, loss
  timers in RAM and a set-A operation for resync. Released runs wait in a
  ready queue in mirrored RAM that holds each flow at most once, so an
  arrival never waits on the release side, and every resequencer RAM is
  written during initialization. A ready-queue word or a run end lost in
  both copies is rebuilt from a mirrored copy of each flow's run start, so
  the flow goes on releasing in order with no cell lost.
- A stage of free egress data slots shared by every link receiver, so a
  slot taken in advance never waits in an idle receiver while another
  receiver's granted cell finds none. Returned slots wait in holding
  registers, so the stage's readies come from flops.
- Reassembly at up to one released cell per cycle, with the egress buffer
  in four banks by half and slot parity, queued buffer reads answered from
  registered read data two cycles after the request, the CRC-32 check and discard of bad, incomplete and
  headless packets, and AXI4-Stream output from a two-entry skid buffer
  that never drops under backpressure.
- Egress credit scheduler with whole-request reservation, unreserved
  free-space accounting, the window span rule, port shaper, class weights,
  source round-robin, reservation order that cannot starve a large request,
  grant refresh, and the opening reservation carried into a new epoch. A
  grant op takes its shaper tokens when it enters the pipeline and gives
  back what it does not use, so no token is lost at the bucket's cap, and a
  reservation leaves one slot of unreserved space for a free FIFO entry
  lost in both copies.
- Peer controller composing control cells of up to 13 entries per peer
  with 64-cycle batching, the waiting opcodes of each peer taken in turn
  so every message leaves within five cells to its peer, control cells
  that carry on while `CTRL.ENABLE` is low, epochs per relation, plane
  masks and their acknowledgement, and the resync exchange: every trigger of the
  specification, the epoch rules of the credit model, a drain of at least
  `LOSS_TIMEOUT`, loss-timer marks, set-A and the open-packet discard of a
  reset node, and dropping a reset source's cells at the header until done.
- A control cell queue behind every link receiver (three cells in the
  small build, one in the large). A control cell that finds it full is
  discarded and counted as `CTRL_DROP`, and the protocol's refresh repairs
  its content, so data cells never wait behind control cells.
- APB4 register file with two wait states on every read, saturating counters
  in SECDED RAM, interrupts and link state machines. Every output port of
  the block (`s_axis_tready`, `m_axis_*`, the APB read data and response,
  `irq`, `pcs_tx_*`) is driven from a flop.
- One node with its fabric looped back, four and six small-build nodes and
  three large-build nodes through fabric-element models carry traffic end
  to end in the system tests, including a reset of one node while its peers
  carry traffic, hitless removal and re-admission of a link by register and
  by lane loss, and a double-bit error in each class of RAM.
- In every Verilator system test a bound checker tracks every ingress and
  egress slot through its places, checks reserved cells against free slots,
  and at idle checks that every slot is free and that reserved plus
  unreserved space equals the data slots.

## Measured results

Each figure names the make target and the test or report that measured it.
The requirement's target is given beside it. The simulation and coverage
figures come from `make test` (229 tests, 228 passing and one listed as a
known issue) and `make coverage` in the `.ci/run` of commit cac512e on a
clean clone with an empty HOME, whose RTL and testbench are those of this
release.

| Quantity | Target | Measured | Source |
|----------|--------|----------|--------|
| Flop bits, small build | at most 24,000 | 24,959, over the limit (commit 8d3b4d3, the RTL of this release) | synthesis step of `make synth BUILD=small`, counted as `syn/report.py` counts |
| Worst setup slack at 64 MHz, slow corner, small build | 0 ns or more | -13.007 ns after placement and `repair_design` on commit 18d16af, before this round's boundary changes; the release RTL was not placed as a whole | `make synth BUILD=small` |
| Egress payload, small build, 4 nodes, one of four links down | at least 95% of 4.096 Gb/s | 3.905 Gb/s (95.3%) | `make test`, `sys_quad_throughput` |
| Resequencing latency at the 99.9th percentile with 64 cycles of link skew, receiver hand-off to release | at most 96 cycles | 76 cycles | `make test`, `sys_loop_latency` |
| Isolation, four sources oversubscribing one egress 4:1, deviation from a 25% share | at most 2 points | 0.064 points | `make test`, `sys_quad_isolation` |
| Isolation, traffic to the other egresses | at least 95% of offered | 99.78% | `make test`, `sys_quad_isolation` |
| Line and branch coverage of the RTL, small build | at least 90% each | 99.7% of lines (2,200 of 2,206), 98.4% of branches (1,875 of 1,906) | `make coverage` |
| Line and branch coverage of the RTL, large build | at least 90% each | 98.5% of lines (2,174 of 2,206), 95.7% of branches (1,824 of 1,906) | `make coverage` |
| CI wall time on 8 cores, clean clone | about half an hour (aim) | about 1,160 s for `.ci/run` of commit cac512e (mutants 1,164 s, formal 971 s, test 914 s, lint 319 s, elab 239 s, side by side, and coverage 11 s after the test) | `.ci/run` |

`sys_loop_latency` also prints the added latency seen at the ports (last
input beat to last output beat, with skew minus without) for reference,
which is not the quantity of the requirement. `sys_tri_ctrl_shed` measured
no control cell shed by the large build's one-cell control queues under the
three-node jumbo fan-in or uniform traffic, and its longest gap inside a
started packet stayed below the refresh-derived bound it prints.

## Known issues

Failing tests are listed in `dv/known_issues.list`, so `make test` reports
them as XFAIL without failing, and `make coverage` reports the coverage
goals and cover points listed there as known misses.

| Item | Reason |
|------|--------|
| Timing not met | The whole small build, placed and timed after `repair_design` by `make synth BUILD=small` on commit 18d16af (the RTL before this round's boundary changes), has -13.007 ns of setup slack at the slow corner (9,288 failing endpoints) and +2.343 ns at the fast corner. Section 4.1 of the synthesis document gives the worst path into each unit. They are the peer controller's control cell parse (50 levels), macro read data used in the same cycle (reassembly's CRC pass, the egress free FIFO into the egress scheduler, the VOQ manager's link RAM into its state RAM), the segmenter's chain update, the reset fanned out to 21,219 flops, and long wires across a 5.8 mm die. `repair_design` runs no timing repair, so these figures are pessimistic. The merged RTL of this round was not placed as a whole, because that run was stopped to leave memory to the CI run. Of those paths the RTL now registers the egress buffer's read data, the CRC pass's bank addresses, the VOQ manager's link RAM reads, the segmenter's buffer writes, the LCW handshake and the peer controller's cell start. Not changed: `free_lost` from the egress free FIFO macro into the scheduler, the loss timeout configuration into the resequencer's flow RAM, the transmitter's replay state into the spray choice, and the reset fanout. Alone, after placement, the ingress buffer arbiter misses setup by 3.165 ns (write data select into a macro) and the egress scheduler by 1.704 ns (`cfg_shaper_rate` through its compute stage into the grant RAM), and the large peer controller was not timed on its final RTL (-1.504 ns on commit 6b1e612). Four outputs still leave through logic after their flops against the unit rule of section 2 of the synthesis document: the transmitter's `start_wait` (about 12 gates), reassembly's `out_rd_*` (24 levels), the resequencer's `nxt_rsp_idle` (-0.91 ns after global routing) and `free_lost` (straight from the macro). The scheduler pick ports are the one named exception to the rule |
| Large build timing | `make synth BUILD=large` ran on commit d92e96a (31,584 flop bits, 437,182 cells, 117 SRAM macros) through synthesis (43 minutes), macro placement (23 minutes) and both global placement passes (15 minutes each), and was stopped in `repair_design` to leave memory to the CI run, so the large build has no placement-stage timing. That commit differs from the release only in the transmit scheduler's strict-level mask, which was taken out again, and it has none of this round's boundary changes |
| Layout | `make pnr` lays out each unit from the same configuration and constraints. Clean (every net routed, no DRC violation, no negative setup or hold slack at either corner): `small/credit_tbl` (commit 18d16af, 0.978 ns slow setup, and 0.11 ns when timed again with the present pick exception), `small/link_rx` (commit de8271c, 1.577 ns), `small/link_tx` (commit 8d3b4d3, the merged transmitter, 1.143 ns), and from earlier rounds `small/replay_ram`, `small/spray` (commit 3299fe3) and `small/tx_sched` (commit 3e2eb36), which were not laid out again under the present constraints. Stopped before the end: `large/tx_sched` (-0.08 ns after global routing, strict level through the pick to `deq_voq`), `small/reseq` (-0.91 ns after global routing, `nxt_rsp_idle`), `small/ebuf_arb` (global routing overflow after 16 of 30 extra iterations), and `small/seg` (2.68 ns) and `small/regs` (1.41 ns) in detailed routing with positive slack after global routing. Not laid out: `ibuf_arb`, `voq_mgr`, `egr_sched`, `peer_ctl` and `reasm` of the small build and `regs`, `egr_sched` and `peer_ctl` of the large build. Section 6.9 of the synthesis document gives the figures. The power grid step reported 62 places without a via from Metal1 to TopMetal1 on the small build |
| Gate level | `make gate` passed (the X-start reset check, with 124 valid flops and 10 port bits known after reset, and the looped one-packet test) on the netlist of commit 52a0eb8, synthesized by the synthesis step of `make synth BUILD=small`. Every registered boundary, the shaper change and the resequencer's repair came later and were not simulated at gate level |
| Flop allocation | The small build has 24,959 flop bits on the release RTL, over the 24,000 limit, counted by Yosys in the synthesis step of `make synth BUILD=small` (340,461 cells, 86 SRAM macros), against 21,219 on commit 18d16af. The registered read data and write holding registers of the buffer arbiters add 2,165 of the 3,740 bits (ingress 1,169, egress 996), reassembly's queues and answer tracking 443, the VOQ manager's request buffers 289 and the segmenter's write register 235. The egress arbiter's answer registers (896 bits) and the RAM cores' write-back registers of both cell buffers (1,344 bits) hold the same decoded words, so one register per bank for both uses would bring the build under the limit, but that change was not made. `make synth BUILD=small` fails its report step on this count |
| All links starting at once, large build (`top_tx_all_links_start_large`) | The test holds the six links of node 0 at their next cell start and needs every one there within 200 cycles. It passes on its fixed seed on the release RTL and has left `dv/known_issues.list`. The hold also stops the control cells that carry the looped node's grants to its own VOQs, and control cells to one peer leave at least `CTRL_GAP` (64) cycles apart, so a hold that starts with no balance and no grant in flight needs at least 320 cycles. Earlier RTL waited up to 527 cycles with other `+rng` values in a copy of the test (not committed), so the 200-cycle bound does not follow from the specification and a change of seed or timing can make the test fail again |
| Unreserved space after a dropped free entry | A reservation leaves at least one slot of unreserved space, which a free FIFO entry lost in both copies takes, so reservations stay within the free slots (`egr_sched_lost_free` loses two entries with 990 of 992 data slots reserved). A loss that finds the counter already at zero (after an earlier loss, or beside a reservation in its cycle, or a cell with no reservation, before any slot is freed) is still owed (up to seven) and taken later, and until then reservations can exceed the free slots by the cells owed. `top_ras_efree_unreserved_zero` waits for nothing unreserved with reserved cells to come, which no longer occurs, so it fails without placing its fault (listed), and no top-level test reaches the loss that is still owed |
| Credit word double-bit error | `top_ded_credit_data` flips two data bits of a credit RAM count word. The error is counted and the word is used as read, as section 11.1 of the interface specification states, and no other flow loses a cell, but the last of six packets queued on that VOQ stays queued until the node is reset, with no counter at any node (`VOQ_OCC` 18, `IBUF_FREE` 974 at idle). The specification gives no bound on what a corrupt count may hold up, so this is a hang of one VOQ that no rule forbids or repairs |
| Resequencer repair | A ready-queue word or run end lost in both copies is rebuilt, and `top_ded_reseq_ready`, `top_ded_reseq_run_end` and the unit test `reseq_ded` pass with no cell lost. If the flow's run start is also lost in both copies during the repair, the cells owed to the flow are skipped without lost markers and their slots leak (section 11.3 of the interface specification). A repair waits for a free issue slot, so under overdriven links in the unit test it waited hundreds of cycles, and no test checks the 16-cycle bound that section 8.2 states. The unit testbench's beyond-window injection (seeds 3 and 4 on commit 18d16af, seed 6 now) writes a cell over a window entry still owed to release, so its slot leaks and the owed cell is replaced, which the span rule prevents at system level. With seed 9 a 41-cell release run takes 51 cycles against the testbench's 49. The fixed seed of the suite passes |
| Resequencer hand-off margin | Release no longer holds up arrivals. The wait is set by the resequencer's issue turn, given one cycle ahead to one waiting request, round-robin over the links, the start, arm and next-expected requests: `reseq_rate_half` measures 13 cycles and `reseq_rate` 15 against the 21-cycle bound, and no worst case has been derived |
| Replay start | The replay RAM's grant and read data are registered, so fetching a replay entry takes two cycles more. Under the worst contention for the replay RAM a back-to-back replayed cell can start about a cycle late. The specification gives no cycle budget for replay start and no test measures it |
| Bring-up freeze | When the nodes are enabled one after another, a node's first freeze to a peer whose link is still training is lost in the fabric and sent again after `RESYNC_TIMER` (2,048 cycles), so a relation's resync can start up to that much later. The fabric-element model reports the loss as a dropped cell in every four-node test |
| Reassembly and output rate | With 64 interleaved flows reassembly takes 0.969 cells per cycle (`reasm_rate`, limit 0.95), because splicing onto the output list and cell chaining share the one write port of the egress link RAM. The registered egress buffer answers add one cycle from an empty output queue to the first beat, so the output's beats per cycle with a cell queued fell from 0.985 and 0.992 to 0.980 and 0.988 in a unit-level count that was not committed |
| Peer controller cell start | A control cell starts on readiness one cycle old. If the chosen peer stops being ready in exactly that cycle, a cell can start for it, possibly with no entries. No test reaches this case |
| Cover point `drop_write_late` | No stimulus reaches a receiver write's ten-cycle deadline: writes go ahead of reads in their bank and each bank grants one write per cycle, so a held write is granted within six cycles. The drop path it covers is untested |
| Two-port RAMs in reassembly | The reassembly RAM and the egress link RAM are two-port mirrored RAMs, so that one read-modify-write issues per cycle |
| Mutants | M04 changes the reset value of `s3_cur_tok_reg` in the credit table, which is written in the first cycle after reset while the table initializes and takes no operation. No test can see it, and eqy can't match the register, so it is the one waived row. M32 (the credit table's cover step, `next_ok` set instead of cleared) is killed by the four-node test `top_demand_cap` and by no credit table unit test, so the unit tests do not check the request cursor's packet alignment. M08 left the table because its line in the peer controller's batcher is gone, so the table has 30 rows. M03's equivalence proof was run again on the new fetch and passes |
| Slot checker | The slot checker's two deliberate test bugs (`dv/planted/planted.tsv`, each run on its own with `scripts/run_planted.py`, both caught) are outside CI. It compares cells reserved and not accounted with the free data slots in every cycle, counting as cover only the slots that cells already hold in receivers or in the resequencer before their accounting event. It cannot tell directly that a cell dropped as `NO_SLOT` had a grant. It now tracks the shared data slot stage in order. After the free FIFO has been empty, a receiver's request can be refused for a cycle or two while a returned slot is loaded into the stage, which it allows and no test shows |
| Double-bit errors at system level | The `top_ded_*` and `top_ras_ded_*` tests run on the four-node small build only. Of the mirrored words the free FIFO entries and the resequencer's ready queue and run ends are hit in both copies. The VOQ state, credit and egress output tests each have a form that flips two data bits (`top_ded_voq_threshold_data`, `top_ded_credit_data`, `top_ded_ebuf_output_data`) |
| Formal | The proofs of the four units are bounded. The resequencer proofs reach depth 17 (expiry 19), which ends before the release after a sequence wrap, the first loss expiry and every release behind a lost marker, so those are reached by reach runs only. Its SECDED RAM cores are proved, unbounded, to refine the error-free cores of those proofs, but no error is injected into a written word. In `make -C formal -j8 proofs` the resequencer `arrival` and `expiry` tasks, the VOQ proof and the egress scheduler proof took 575 to 614 s of their 1,500 s limit, more than the third that leaves room for CI load. That run checked RAM reads in the step of the read in every harness; only the resequencer proofs do so now. In the `.ci/run` of commits 494b707 and e2a4a11 the longest task was `gsf_voq_mgr.bmc` at 896 s and 1,025 s, 60% and 68% of its limit, so a heavier load could still end it on its limit. The resequencer proofs assume that every request is held until taken, as the resequencer requires and its bound checker asserts. Their harness clears no window (`WINDOW_CLEAR` is 0), so the clear is not proved. The credit table proof passes to depth 22. With the scheduler's earlier pick rule it failed at step 21 (balance one below zero after a write of untraced source). The harness's Verilator run then found a flush clearing a balance that a pick had just seen, on three of four seeds, which is now fixed in the credit table. The VOQ lists are proved to depth 75 (9 steps of traffic) at 64 buffers (32 data), not 16, because of the count width and the free FIFO pointer wrap. The egress scheduler proof is bounded at depth 19, which ends before the first grant entry, with no returns, resync or aging in its traffic, and its reservation turn order rests on an unbounded proof of its picker. The egress reach goals are still asserted in a clocked block, so each reported step is one after the event. The earlier, deeper results of every harness were asserted in clocked blocks, where the assumption that the properties held in earlier steps hid every failure, so they checked none of their properties. The proofs were not extended this round. The VOQ list harness now applies splices and flushes when the manager issues them, and every task passed on the release RTL in the `.ci/run` of commit cac512e, the longest being `gsf_voq_mgr.bmc` at 699 s of its 1,500 s limit, `gsf_reseq.reach_lost` at 677 s and the egress scheduler's proof at 588 s |
| Six-link buffer read deadline | The SymbiYosys proof of the ingress buffer arbiter's read deadline in dv/unit/ibuf_arb/formal passes with four links (`prove4`) on the new arbiter, and the six-link task (`prove6`) was stopped unfinished after 13 minutes. Neither runs in CI |
| Model run time | The link-failure credit model run took 465 s at a load average near 30 and 140 s at 10 to 15, so it exceeds the five-minute limit on a loaded machine |
| Credit table dequeue check | The bound checker asserts a balance on every dequeue. A flush now clears the VOQ's balance bit before it enters the credit table pipeline, FREEZE waits behind DONE, and the first aging pass keeps the balance, so no clear depends on the transmit scheduler's timing. The one case left is a dequeue that drains its own VOQ, which relies on the scheduler's spacing of four cycles between picks of one VOQ (asserted in its checker). After a flush the balance is zero only while the grants stay at or below the demand, which the egress scheduler ensures |
| File length | Eight RTL files are longer than the split point of about 600 lines that the house style sets, counting ports, declarations and comments: `gsf_top.v` (1,301 lines), `gsf_egr_sched.v` (996), `gsf_voq_mgr.v` (889), `gsf_link_rx.v` (888), `gsf_reseq.v` (878), `gsf_regs.v` (861), `gsf_seg.v` (809) and `gsf_credit_tbl.v` (797). This round's boundary registers grew several of them, and none was split |
| Icarus | Icarus runs the system testbench without the bound checkers (seven system tests); most unit testbenches use SystemVerilog that only Verilator takes |
| Test run time under load | The test runner gives every test 900 s of wall-clock time. The four-node tests take a few minutes each on an idle machine, but on a machine loaded far beyond its cores they took 1,230 to 1,660 s and then fail as time-outs |
| CI time | `.ci/run` of commit cac512e took about 1,160 s on 8 cores, within the half-hour aim, on an otherwise idle machine. An earlier run of the same RTL beside several layouts and two whole-design runs, with 1 GB of memory free, ran out of time on every resequencer proof (1,500 s, most of it spent preparing the model), so `make formal` needs a machine that is not loaded far beyond CI's own work |
