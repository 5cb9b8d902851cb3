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
test` and `make formal` run at normal priority and the other parts at nice
10, and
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
| `make synth BUILD=small` or `BUILD=large` | Synthesis in the OpenROAD flow for IHP SG13G2 with the SRAM macros, timing-driven placement and the flow's post-placement timing repair, timing with placement parasitics at the slow and fast corners, and a summary per unit (outside CI) |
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
  segmenter's hand-over no longer waits on the scheduler's pick. Dropped
  chains are joined onto the chain being returned, so a dropped packet
  never holds the input, and an admission check counts the packet
  accepted just before it.
- Flush at a packet boundary: a started packet is sent to its end, the
  flushed demand is given up once, the granted count is raised to the
  demand, and a later grant adds no balance.
- Credit table with the packet-aligned request cursor (demand capped at 192
  cells beyond granted), cumulative counts, refresh of requests and
  returns, aging, and the source side of resync (state entries with the
  demand not yet used and the inside-a-packet bit). A count word that fails
  its SECDED check is rebuilt frozen with no balance from the mirrored
  cursor word, and the relation is resynchronized, so its VOQ goes on
  sending within the bound of the specification.
- Transmit scheduler with strict priority, DWRR and destination round-robin
  over a log-depth search. A DWRR visit lasts while its class has an
  eligible VOQ, also one still in the dequeue pipeline, and a cycle the
  class can't use is lent to another class and paid back from that class's
  next visit. Enable, strict level, quanta and blocking are registered at
  the unit's inputs.
- Soonest-start spray with per-destination plane masks, each input taken
  through a one-entry skid register so that every ready comes from a flop.
  A descriptor that no up link may carry is discarded and its slot freed,
  so a destination that no link reaches holds up no other. The unit tells
  the peer controller whether a control cell it took was handed to a link
  or discarded, and a discarded slot offered on release port 0 keeps the
  port until the VOQ manager takes it.
- Link transmitter and receiver: training, framing, CRC-16, go-back-N with
  ACK, NAK, replay timeout and credit limit, zero-payload resend of a cell
  whose buffer read was uncorrectable. Reserved bits of idle words and link
  control words are ignored. The shared replay RAM registers its grant and
  the read data it returns, and the transmitter's events leave from flops.
  The LCW request and done handshake between a receiver and its
  transmitter is registered on both sides and takes a second request while
  one is reported, and the transmitter keeps up to two buffer reads in
  flight from registered state.
- Ingress buffer arbiter with holding registers for writes (two for the
  segmenter, one for the peer controller), from which every write goes to
  its bank, and answers taken from the RAM cores' read registers, which
  also hold the word of a write-back. Every answer, every ready and every
  macro input leaves a flop.
- CRC-8, CRC-16 and CRC-32 as XOR reductions over constant masks computed
  at elaboration, with no bit-serial chain.
- Egress resequencer with 64-entry windows, a five-stage flow-state
  pipeline with forwarding, duplicate, stale and beyond-window drops, loss
  timers in RAM and a set-A operation for resync. Released runs wait in a
  ready queue in mirrored RAM that holds each flow at most once, so an
  arrival never waits on the release side, and every resequencer RAM is
  written during initialization. A ready-queue word or a run end lost in
  both copies is rebuilt from a mirrored copy of each flow's run start, so
  the flow goes on releasing in order with no cell lost. A waiting repair
  takes the next issue slot ahead of the ports, so it is made within 16
  cycles.
- A stage of free egress data slots shared by every link receiver, so a
  slot taken in advance never waits in an idle receiver while another
  receiver's granted cell finds none. Returned slots wait in holding
  registers, so the stage's readies come from flops.
- Reassembly at up to one released cell per cycle, with the egress buffer
  in four banks by half and slot parity, queued buffer reads answered from
  the RAM cores' read registers two cycles after the request, a read
  request chosen a cycle ahead and driven from flops, the CRC-32 check and
  discard of bad, incomplete and headless packets, and AXI4-Stream output from a two-entry skid buffer
  that never drops under backpressure.
- Egress credit scheduler with whole-request reservation, unreserved
  free-space accounting, the window span rule, port shaper, class weights,
  source round-robin, reservation order that cannot starve a large request,
  grant refresh, and the opening reservation carried into a new epoch. A
  grant op takes its shaper tokens when it enters the pipeline and gives
  back what it does not use, so no token is lost at the bucket's cap, and a
  reservation leaves two slots of unreserved space for slots taken without
  a reservation (a free FIFO entry lost in both copies, or a late cell).
  No reservation is made while such a take is owed. Arrivals take the
  pipeline slot ahead of every other op, and the resequencer's release
  steps wait for room in the scheduler's leave queue, so no accounting
  event is lost at any rate.
- Peer controller composing control cells of up to 13 entries per peer
  with 64-cycle batching, each state or done set whole in one cell of its
  own opcode, state sets kept apart from the other entries of a batch so
  that an entry held for want of room sends the batch without the set, grants of a relation in resync dropped or sent empty, the
  `CTRL_TX`, `REQUEST`, `RETURN` and `GRANT` counters counting the cells
  that the spray unit hands to a link and the entries in them, the waiting opcodes of each peer taken in turn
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
- Every unit takes its reset from a flop of its own in `gsf_top`, so no
  reset net crosses the die, and the register file takes `rst_n` itself,
  so an APB write completes in the first cycle after reset. It takes
  every unit output at its reset value while its own copy of the unit
  reset is low, so after a reset of one cycle it counts no event and sees
  no `init_done` from before the reset. The segmenter
  and the output flops of the packet and link ports take `rst_n` as well,
  so a reset of one cycle leaves every output at its reset value at the
  first edge after it.
- A received control cell for another node or with more than 13 entries is
  discarded whole and counted as `CTRL_DROP`.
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
figures come from `make test` and `make coverage` in the `.ci/run` of
commit 0b70691 on a clean clone with an empty HOME (348 tests: 343 passing,
three listed as known issues, and the two six-node tests, whose C++ compile
was killed for lack of memory beside two unit layouts and which then passed
when run alone in the same clone, before `make coverage` was run there). Its
RTL and testbench are those of this release.

| Quantity | Target | Measured | Source |
|----------|--------|----------|--------|
| Flop bits, small build | at most 24,000 | 23,993 on commit 4346f84, whose RTL is this release's | synthesis step of `make synth BUILD=small`, counted as `syn/report.py` counts |
| Worst setup slack at 64 MHz, slow corner, small build, whole design after placement and timing repair (ideal clock, estimated wires) | 0 ns or more | +0.008 ns on commit 4346f84, whose RTL is this release's, with no failing endpoint. Hold is met at both corners (+0.004 ns slow, +0.000 ns fast) | `make synth BUILD=small` |
| Egress payload, small build, 4 nodes, one of four links down | at least 95% of 4.096 Gb/s | 3.908 Gb/s (95.4%) | `make test`, `sys_quad_throughput` |
| Resequencing latency at the 99.9th percentile with 64 cycles of link skew, receiver hand-off to release | at most 96 cycles | 76 cycles | `make test`, `sys_loop_latency` |
| Isolation with the shaper as the limit, four sources oversubscribing one egress 4:1, deviation of each source's share of the packet bytes delivered there from 25%, over 120,000 cycles (1.875 ms) after 40,000 cycles of load, with the egress's shaper set to half the port rate (`SHAPER_RATE` 0x1249) | at most 2 points | 0.173 points | `make test`, `sys_quad_isolation` |
| Isolation, bytes delivered to the other egresses against bytes accepted for them, over the same 120,000 cycles | at least 95% | 99.745% | `make test`, `sys_quad_isolation` |
| Isolation with egress space as the limit, the same sources with the shaper off (`SHAPER_RATE` 0), the egress's `m_axis_tready` high in a random 60% of cycles and packets of 64 to 9,216 bytes, small build, 4 nodes, `+rng` seeds 1 to 10: shortest window, doubled from 120,000 cycles, in which every source's share of the packet bytes delivered there stays within 2 points of 25% in every window of that length during 3,000,000 cycles of load after 40,000 cycles of warm-up | at most 2 points | 480,000 cycles (7.5 ms), worst deviation 1.812 points. Windows of 240,000 cycles reached 3.232 points and windows of 120,000 cycles 4.046 points | `sys_quad_isolation` with the plusargs below the table, outside CI, on commit e567d6b |
| Line and branch coverage of the RTL, small build | at least 90% each | 99.9% of lines (2,397 of 2,400), 98.7% of branches (2,096 of 2,124) | `make coverage` |
| Line and branch coverage of the RTL, large build | at least 90% each | 98.7% of lines (2,369 of 2,399), 96.8% of branches (2,055 of 2,122) | `make coverage` |
| CI wall time on 8 cores, clean clone | about half an hour (aim) | about 2,113 s for `.ci/run` of commit fbc4e84 run alone. The `.ci/run` of commit 0b70691 ran beside two unit layouts and took about 3,350 s (mutants 3,345 s, test 2,821 s, formal 1,995 s, lint 670 s, elab 530 s) | `.ci/run` |

In `sys_quad_isolation` every node sends half of its input to node 0 and
half to the other egresses. In the CI test the output of node 0 runs without
backpressure, so its shaper is the limit, and the packets are 64 to 1,518
bytes. The test does not read `RESERVE_WAIT`, so it does not show whether
egress space also held reservations back during the window. Reservations
are whole requests picked round-robin over the sources (section 7.3 of the
interface specification). When egress space rather than the shaper limits
the grants, each source therefore gets equal picks, not equal cells, and
with packets of mixed size its share stays within 2 points only over a
longer window. For that case the test was run from the four-node build with
the commands below, one run per seed (`+rng`). It printed each source's
cumulative bytes at node 0 every 20,000 cycles, and every window of each
length that starts and ends at one of those prints was evaluated.

```
make test TEST_FILTER='^sys_quad_isolation$' COVERAGE=0 OPT_FAST=-O1
build/test/verilator_gsf_tb_top_9f6a299c/obj/sim +verilator+rand+reset+2 +verilator+seed+1 \
  +test=isolation +max_cycles=4000000 +rng=<seed> +iso_ready_pct=60 +iso_max_len=9216 \
  +iso_shaper_rate=0 +iso_cycles=3000000 +iso_print=20000
```

The run with `+rng=10` ends with a scoreboard error at cycle 899,351,
because in this mode node 0's ingress buffer fills with packets of up to
9,216 bytes and one packet to node 3 is dropped as `DROP_NOBUF`, which
section 6.3 of the interface specification allows and the test, written
for the CI mode, does not expect. Its byte prints cover the whole load and
are counted in the figure.

`sys_loop_latency` also prints the added latency seen at the ports (last
input beat to last output beat, with skew minus without) for reference,
which is not the quantity of the requirement. `sys_tri_ctrl_shed` measured
no control cell shed by the large build's one-cell control queues under the
three-node jumbo fan-in or uniform traffic, and its longest gap inside a
started packet stayed below the refresh-derived bound it prints.

## Unit layouts

`make pnr` lays out each unit alone from `syn/config.mk` and `syn/gsf.sdc`.
A unit counts as clean when every net is routed with no DRC violation and
no setup or hold slack is negative at either corner. The runs of this
release and the clean runs of earlier commits are given in this table,
with slack in ns as the flow's reports print it (slow corner unless
marked). Section 6 of the synthesis document gives each run's paths. The RTL of
`tx_sched` and `link_rx` is unchanged since commit f77fddd, that of
`link_tx`, `voq_mgr`, `seg`, `reseq`, `reasm`, `ibuf_arb` and the units
timed at the floorplan stage on commit 566b2b7 is unchanged since that
commit, except that the buffer arbiters' write-back of a corrected word
changed in commit 4346f84, and the RAM wrapper that `replay_ram` uses has
since gained an option that `replay_ram` does not set. `spray` was laid
out on commit e3c4caa. The credit table's RTL of commit 8d6e9c9 and the
peer controller's of commit 6f14041 are this release's.

| Unit | Build | Commit | Stage reached | Worst setup slack | Result |
|------|-------|--------|---------------|-------------------|--------|
| `seg` | small | b59a9a8 | `make pnr` finished | 2.896 and 3.712 fast | Clean |
| `credit_tbl` | small | 8d6e9c9 | Detailed routing, second run | 2.45 at the floorplan | Stopped. The first detailed routing ended with no violation after 7,539 s, and the second run had 30 violations in its fifth pass |
| `peer_ctl` | small | 6f14041 | Detailed routing, fifth pass | 1.18 at the floorplan | Stopped with 245 violations at 80% of the fifth pass |
| `peer_ctl` | large | 6f14041 | Floorplan | -5.91 | Fails from the picked-peer register through the 64 peers' readiness to `cpool_pop` (-5.14 on commit b59a9a8) |
| `reseq` | small | b59a9a8 | Detailed routing, second optimization pass | | Stopped with 10,594 violations |
| `spray` | small | e3c4caa | `make pnr` finished | 2.608 and 3.661 fast | Clean |
| `link_tx` | small | 566b2b7 | `make pnr` finished | 1.782 and 3.333 fast | Clean |
| `voq_mgr` | small | 566b2b7 | `make pnr` finished | 0.447 and 2.691 fast | Clean |
| `reasm` | small | 566b2b7 | Detailed routing, initial pass | 0.51 after clock tree synthesis | Stopped with 24,278 violations after the initial pass |
| `ibuf_arb` | small | 566b2b7 | Detailed routing, pin access | -2.80 after clock tree synthesis | Stopped, fails at `tx_rsp_data`, the read answers that leave through the SECDED decoder |
| `egr_sched` | small | 566b2b7 | Floorplan | 2.20 | Not placed |
| `seg` | small | 566b2b7 | Floorplan | 3.72 | Not placed |
| `credit_tbl` | small | 566b2b7 | Floorplan | 2.29 | Not placed |
| `reseq` | small | 566b2b7 | Floorplan | 2.58 | Not placed |
| `ebuf_arb` | small | 566b2b7 | Floorplan | 0.44 | Not placed |
| `spray` | small | f77fddd | `make pnr` finished | 2.450 and 3.609 fast | Clean |
| `replay_ram` | small | f77fddd | `make pnr` finished | 2.909 and 3.741 fast | Clean |
| `tx_sched` | small | f77fddd | `make pnr` finished | 1.397 and 3.185 fast | Clean |
| `link_rx` | small | f77fddd | `make pnr` finished | 1.448 and 3.203 fast | Clean |
| `credit_tbl` | small | 18d16af | `make pnr` finished | 0.978 (0.11 under the present pick exception) | Clean |
| `link_tx` | small | 8d3b4d3 | `make pnr` finished | 1.143 | Clean |
| `tx_sched` | large | b03e026 | Detailed routing, initial pass | 0.938 and 3.229 fast at placement | Stopped at 10% of the initial pass |
| `link_tx` | small | 950bbc6 | Placement | 2.654 and 3.645 fast | Not routed |
| `seg` | small | fffe10a | Detailed routing, first optimization pass | 2.68 after global routing | Stopped, 14,079 violations after the initial pass |
| `regs` | small | fffe10a | Detailed routing, second optimization pass | 1.41 after global routing | Stopped, 5,753 violations after the first optimization pass |
| `credit_tbl` | small | 38e2eac | Detailed routing, first optimization pass | 0.13 after global routing | Stopped, 9,770 violations after the initial pass |
| `reseq` | small | 05849c5 | Detailed routing, first optimization pass | 0.10 after global routing | Stopped, 15,769 violations after the initial pass |
| `egr_sched` | small | ee0b481 | Global routing | 1.17 after clock tree synthesis | Router error GRT-0183 |
| `egr_sched` | large | ee0b481 | Detailed routing, initial pass | 0.56 after clock tree synthesis | Stopped at 30% of the initial pass |
| `ibuf_arb` | small | 5952748 | Placement | -0.104 and 2.280 fast | Fails at `tx_rsp_data[37]` |
| `ebuf_arb` | small | 5952748 | Floorplan | 2.692 and 3.647 fast | Not placed |
| `reasm` | small | f57e2ca | Placement | -6.502 and 0.202 fast | Fails on `space_lost`, since registered |
| `peer_ctl` | small | bcdd396 | Floorplan | 2.607 and 3.618 fast | Not placed; most levels on any path 21, on the entry RAM's write 13 |
| `link_tx` | small | fdf0e00 | Floorplan | 2.887 and 3.738 fast | Not placed |
| `credit_tbl` | small | fdf0e00 | Floorplan | 2.491 and 3.575 fast | Not placed |
| `reseq` | small | 60a603e | Floorplan | 2.580 and 3.606 fast | Not placed |
| `peer_ctl` | small | ee98b71 | Floorplan | 0.86 | Not placed; worst path `u_done.done_peer` to the `cpool_pop` port |
| `reasm` | small | ee98b71 | Floorplan | -0.53 | Not placed; fails from the `s_rel_valid` port to the `drop_ready` port, a path the resync discard's fence added |
| `voq_mgr` | small | ee98b71 | Floorplan | 1.72 | Not placed |
| `credit_tbl` | small | ee98b71 | Floorplan | 2.29 | Not placed |
| `egr_sched` | small | ee98b71 | Floorplan | 2.39 | Not placed |
| `reseq` | small | ee98b71 | Floorplan | 2.58 | Not placed |
| `seg` | small | ee98b71 | Floorplan | 3.70 | Not placed |
| `voq_mgr` | large | | | | Not laid out |
| `peer_ctl` | large | | | | Not laid out |
| `regs` | large | | | | Not laid out |

## Known issues

Failing tests are listed in `dv/known_issues.list`, so `make test` reports
them as XFAIL without failing, and `make coverage` reports the coverage
goals and cover points listed there as known misses.

| Item | Reason |
|------|--------|
| Timing sign-off | `make synth BUILD=small` places the whole design with timing-driven global placement and the flow's post-placement timing repair (section 1 of the synthesis document) and times it with an ideal clock and placement-estimated wires. On commit 4346f84, the RTL of this release, every setup and hold check passes at both corners, with +0.008 ns of setup slack at the slow corner (section 4.9). This is not a sign-off figure: the whole design has not been routed, and the clock tree and routed parasitics are timed only in the unit layouts. The worst path is reassembly's free RAM read data into `free_total_reg` (29 levels). On commit 6f14041, before the buffer arbiters' write-back was changed, the egress arbiter's write-back failed by 1.758 ns with RTL that had +0.073 ns or more on commit e3c4caa, so margins under about 0.5 ns depend on placement: reassembly's path, the egress arbiter's write path (+0.415 ns), the resequencer's window RAM read data into its output FIFO (+0.482 ns) and the peer controller's receive path (+0.587 ns). The VOQ manager's head RAM read data still steers the next-pointer RAM's read enable (+0.698 ns), against the rule that a RAM's read data is registered before it steers another RAM. The scheduler pick ports and the buffer arbiters' read answers (next row) are the exceptions to the unit rule of section 2 of the synthesis document |
| Buffer arbiter answers | The ingress and egress buffer arbiters register the code word read off each macro and decode it behind that register (the RAM core's `READ_CODE` option), so the macro's clock-to-output time meets no logic. Their read answers keep their latency but now leave the unit through the SECDED decoder, so the decoder's delay falls in the cycle of the unit that takes the answer (the link transmitter's fetch and reassembly's CRC pass), against the unit rule that an output leaves a flop with at most a gate or two after it. Unit alone at the floorplan stage the arbiters' worst slack fell from 2.81 and 2.73 ns to 0.23 and 0.44 ns at these outputs. A corrected word is now written back as the decoder's repaired code word, without the encoder, and in the whole design of commit 4346f84 the worst paths of the egress and ingress arbiters have +0.415 and +4.136 ns |
| Peer controller and register file timing changes | Two timing changes were backed out before release. The peer controller's registered header checks, resync event and control pool pop cut its deepest receive path from 45 to about 30 levels, and the register file's registered APB address and counter request moved the counter read into the first access cycle (three read wait states). On the RTL that held both, `sys_quad_grant_aging` ended with one ingress control cell slot still held when it checked the slot accounting at idle (control 31 of 32). On the previous release's RTL the test fails with the register file change alone and passes without it, and the cause was not found in the time left. The peer controller change was backed out first, before the register file change was found to be the cause, and was not restored because the three-node and large-build system tests had not run on it. In the whole design of commit e3c4caa, which has neither change, the peer controller's worst path has +1.161 ns and the register file's +1.434 ns |
| Large build timing | `make synth BUILD=large` ran on commit d92e96a in an earlier round through synthesis (43 minutes), macro placement and both global placement passes and was stopped in `repair_design` (31,584 flop bits, 437,182 cells, 117 SRAM macros), so the large build has no placement-stage timing. Unit alone at the floorplan stage the large build's peer controller fails by 5.91 ns on commit 6f14041 (5.14 ns on commit b59a9a8) from the picked-peer register through the readiness of 64 peers to the control pool pop, a path the small build meets with +1.18 ns. It has not been pipelined |
| Layout | Seven units of the small build have finished `make pnr` clean, each with every net routed, no DRC violation and no negative slack at either corner, on RTL that this release still holds: `tx_sched`, `link_rx` and `replay_ram` (commit f77fddd), `link_tx` and `voq_mgr` (commit 566b2b7), `spray` (commit e3c4caa) and `seg` (commit b59a9a8, +2.896 ns). The credit table (commit 8d6e9c9) ended its first detailed routing with no violation and was stopped with 30 violations in the second, and the peer controller (commit 6f14041) was stopped with 245 violations in the router's fifth pass, to leave memory to CI. `ibuf_arb` was stopped after clock tree synthesis with -2.80 ns at its read answers on commit 566b2b7, which leave through the SECDED decoder (row Buffer arbiter answers), and `ebuf_arb` has the same output path. `reasm` (commit 566b2b7) was stopped with 24,278 violations after the router's initial pass, and `reseq` (commit b59a9a8) with 10,594 in its second optimization pass. `egr_sched` and `regs` of the small build and the four units of the large build were not laid out on this release's RTL, so the release does not pass `make pnr`. `small/egr_sched` (ee0b481) stopped in global routing with the router's error GRT-0183 (heap underflow in 3D maze routing). The power grid step reported 62 places without a via from Metal1 to TopMetal1 on the small build |
| Gate level | `make gate` passed on the netlist of commit 4346f84, the RTL of this release, from the synthesis step of `make synth BUILD=small`: the X-start reset check, with 152 valid flops and 10 port bits known for 3,014 cycles after reset, and the looped one-packet test. The bound checkers and the other tests do not run at gate level |
| Flop allocation | The small build has 23,993 flop bits on commit 4346f84 (342,125 cells), counted by Yosys in the synthesis step of `make synth BUILD=small` as `syn/report.py` counts, within the 24,000 limit by 7 bits. The previous release had 23,988 (commit e3c4caa). The credit table's freeze sequencer holds the stamp of the freeze it answers in 5 bits. Any further register must be paid for elsewhere |
| All links starting at once, large build (`top_tx_all_links_start_large`) | The test holds the six links of node 0 at their next cell start and needs every one there within 200 cycles. It passes on its fixed seed on the release RTL and has left `dv/known_issues.list`. The hold also stops the control cells that carry the looped node's grants to its own VOQs, and control cells to one peer leave at least `CTRL_GAP` (64) cycles apart, so a hold that starts with no balance and no grant in flight needs at least 320 cycles. Earlier RTL waited up to 527 cycles with other `+rng` values in a copy of the test (not committed), so the 200-cycle bound does not follow from the specification and a change of seed or timing can make the test fail again |
| Unreserved space after a dropped free entry | A reservation leaves two slots of unreserved space for slots taken without a reservation (a free FIFO entry lost in both copies, or a cell that arrives past its flow's reservation), and no reservation is made while such a take is owed. Reservations stay within the free slots as long as at most two such takes occur between a reservation and the next slot freed (sections 7.2 and 11.3 of the interface specification). `top_ras_efree_two_takes` loses two entries beside a full reservation and passes. `top_ras_efree_third_take` (listed) loses a third while `EBUF_UNRESERVED` is 0 and 22 granted cells are still in the fabric: for 3,700 cycles the slot checker sees one cell more reserved than the free slots hold, the last cell of the packet is dropped as `NO_SLOT`, its sequence is declared lost and the packet is discarded as `INCOMPLETE`, which is the outcome section 11.3 now states, and every other packet is delivered. No guard of fixed size removes this, because granted cells can't be recalled, so the rule rests on the bound of section 11.3. The unit tests `egr_sched_lost_twice`, `egr_sched_lost_reserve` and `egr_sched_lost_late` reach two takes, a take beside a reservation and a late cell before any slot is freed. `top_ras_efree_unreserved_zero` and `top_ras_efree_owed` were written for one guard slot and no longer reach their states (listed) |
| Resequencer repair | A ready-queue word or run end lost in both copies is rebuilt. A waiting repair takes the next issue slot, and the checker's `repair_bound` (16 cycles) holds in `reseq_ded` seeds 1 to 12. If the flow's run start is also lost in both copies during the repair, the cells owed to the flow are skipped without lost markers and their slots leak (section 11.3 of the interface specification). A cell is now also measured from the oldest sequence its flow still owes to release, and one 64 or more past it is dropped as `BEYOND`, so no owed entry is replaced (`reseq_owed_entry` passes, and the checker's `no_owed_overwrite` asserts it). A repair now shares the start RAM's read port with the arrivals and takes their turn for one cycle. A set of the next expected sequence waits only for queued runs, so a run already picked can still be releasing cells from before the set, and a cell arriving then is measured from that run and can be dropped. The system sets the sequence only after a drain of at least the loss timeout, and no test reaches this case |
| Resequencer hand-off margin | Release no longer holds up arrivals. The wait is set by the resequencer's issue turn, given one cycle ahead to one waiting request, round-robin over the links, the start, arm and next-expected requests, and a waiting repair now goes first. Over seeds 1 to 12 `reseq_rate` measures 12 to 15 cycles and `reseq_rate_half` 12 to 16 against the 21-cycle bound, and no worst case has been derived |
| Replay start | The replay RAM's grant and read data are registered, so fetching a replay entry takes two cycles more. Under the worst contention for the replay RAM a back-to-back replayed cell can start about a cycle late. The specification gives no cycle budget for replay start and no test measures it |
| Bring-up freeze | When the nodes are enabled one after another, a node's first freeze to a peer whose link is still training is lost in the fabric and sent again after `RESYNC_TIMER` + 1 cycles (2,049), so a relation's resync can start up to that much later. The fabric-element model reports the loss as a dropped cell in every four-node test |
| Reassembly and output rate | With 64 interleaved flows reassembly takes 0.963 cells per cycle (`reasm_rate` on commit f57e2ca, limit 0.95), because splicing onto the output list and cell chaining share the one write port of the egress link RAM. `reasm_rate` also counts the output's beats per cycle while a cell is queued: 0.983 with one flow, 0.969 with four and with 64, and 1.000 with eight flows of 110-cell packets, the same before and after the read request was moved onto flops |
| Control cell rate | The peer controller now picks the next control cell only after the spray unit has handed the previous one to a link or discarded it and its counts have been reported, one entry a cycle, which can delay a cell by up to about 13 cycles beyond the previous one's wait in the spray unit. `sys_quad_throughput` measured 3.908 Gb/s after the change and `sys_quad_ctrl_burst` passes, but no test measures the highest control cell rate that the links can need, one cell for every request and every grant entry |
| Freeze stamp | A state entry is matched to its relation's freeze epoch by a five-bit stamp, whether the epoch is 0 and its low four bits (section 7.9 of the interface specification), because full epochs would cost 8 flop bits in every stage of the credit entry path. Reads are answered in order, so while an entry is on its way its relation can move only to the next epoch, to 0 or out of the frozen state, unless the owner is reset while an older state entry of the relation is on its way too. Then the relation can return to the entry's stamp before it arrives, and the entry would leave for a freeze taken after it was read. No test reaches this case |
| Lane losses at the release port | While `top_release_lane_losses` was written, an earlier version that waited for recovery after each loss left one packet undelivered at cycle 150,000 before the test runner's wall-clock limit stopped it, so the packet and its cause were not identified. The committed test does not show it, and no other test has |
| Discarded descriptors at the source | A data cell that the spray unit discards, because no up link may carry it, is counted only at its egress, where the loss timer declares its sequence lost (`LOST`). No source counter shows the discard |
| Thaw of a relation after a partial done | Which classes are still frozen is kept per VOQ in the credit table, but the relation leaves the frozen state only when one done cell holds the entries of every class. If two repaired done cells each lose a different entry, one more state repeat leaves than needed. A state cell cut short by an uncorrectable read of its second half gets no entries for the classes it loses, and their marks read as those of a source with no epoch only at the done |
| Old-epoch losses at a done | A loss of the old epoch still in the egress scheduler's leave queue when the done is applied would be counted in the new epoch and leave that flow's span short. The drain check waits until no release is owed to the flow, and leave entries are taken ahead of every credit entry, the done included, so the case cannot arise by this reasoning. No test or proof covers it |
| Resync waits under continuing lane losses | `top_ports_accounting_lanes` waits up to 80,000 cycles for `PEER_RESYNC` to read 0 after each reset while lanes keep failing every 500 to 2,000 cycles. Each link failure legitimately starts a resync with every present peer once the one in progress has ended, so the relations are idle together only by timing. On its fixed seed the rounds end after 18,645, 40,439 and 59,701 cycles, and another seed or timing can make the test fail without a fault. A source no longer asks a peer it is frozen toward for a resync, which removed the resyncs that chained on one another |
| Cover point `drop_write_late` | No stimulus reaches a receiver write's ten-cycle deadline: writes go ahead of reads in their bank and each bank grants one write per cycle, so a held write is granted within six cycles. The drop path it covers is untested |
| Coverage exclusion | The default branch of the peer controller's mark state machine (`gsf_peer_mark.v` line 233) was excluded from coverage because its state register never holds codes 6 and 7 after reset. Every unit now takes its reset from a flop in `gsf_top`, so in the first simulated cycle a unit runs from its random initial state, and the `.ci/run` of commit aafbebe reached that branch in both builds. The exclusion is taken out, so the line counts as covered by that first cycle and not by any test of the state machine |
| Two-port RAMs in reassembly | The reassembly RAM and the egress link RAM are two-port mirrored RAMs, so that one read-modify-write issues per cycle |
| Mutants | M04 changes the reset value of `s3_cur_tok_reg` in the credit table, which is written in the first cycle after reset while the table initializes and takes no operation. No test can see it, and eqy can't match the register, so it is the one waived row. M32 (the credit table's cover step, `next_ok` set instead of cleared) is killed by the four-node test `top_demand_cap` and by no credit table unit test, so the unit tests do not check the request cursor's packet alignment. M08 left the table because its line in the peer controller's batcher is gone, so the table has 30 rows. M03's equivalence proof was run again on the new fetch and passes. M23 (the strict class loop reading one bit past the class mask) is killed again, by the strict-level-0 case of `tx_sched_strict` |
| Slot checker | The slot checker's two deliberate test bugs (`dv/planted/planted.tsv`, each run on its own with `scripts/run_planted.py`, both caught) are outside CI. It compares cells reserved and not accounted with the free data slots in every cycle, counting as cover only the slots that cells already hold in receivers or in the resequencer before their accounting event. It cannot tell directly that a cell dropped as `NO_SLOT` had a grant. It now tracks the shared data slot stage in order. After the free FIFO has been empty, a receiver's request can be refused for a cycle or two while a returned slot is loaded into the stage, which it allows and no test shows |
| Double-bit errors at system level | The `top_ded_*` and `top_ras_ded_*` tests run on the four-node small build only. Of the mirrored words the free FIFO entries and the resequencer's ready queue and run ends are hit in both copies, the ready queue also under full load (`top_ded_reseq_ready_load`). The VOQ state, credit and egress output tests each have a form that flips two data bits (`top_ded_voq_threshold_data`, `top_ded_credit_data`, `top_ded_ebuf_output_data`). A corrupt credit count word now starts a resync of its relation, which `top_ded_credit_data` and `top_ded_credit_resync` check. A hit on the credit word's next flow sequence is used as read, and no test covers it |
| Formal | The traffic proofs are bounded. The VOQ lists are proved at 16 data slots with a control pool of 4 set by the harness (the RTL keeps 32), from reset to depth 33 and from two fixed loads reached from reset in the same run, to depths 47 and 56. Within those depths the free list fills, runs empty and refills, a flushed slot returns to an empty list and a held flush completes, with properties that a pushed slot is free and not already listed, that the free count equals the slots pushed and not popped, and that at idle the free count equals the free slots. Depths past 33 from reset, and a refill to all 16 slots, are in no proof. The egress scheduler is proved from reset to depth 19 with requests only, and from a constrained start with returns, FREEZE, STATE and DONE in the traffic to depth 4 (3 for the running sums), which reaches the first grant entry, a return, the end of a resync and a refresh grant by step 3. The start state's relations are proved from reset only to depth 12 and are asserted in every quiet cycle of the harness's Verilator run, so they are not proved for every reachable state. The effect of a return or a resync on the space counts, which falls at steps 4 and 5, and grants of a new epoch (step 8) are checked in that Verilator run only. The proof ties `space_lost` to 0 and delivers each cell in the cycle it is sent, so the two-guard-slot bound is in no proof. The credit table proof at depth 23 reaches the first return, grant, balance, freeze and cell sent, but no aging pass, and its harness ties the count RAM's uncorrectable flag to 0. The resequencer is proved from reset to depths 18 (arrival and order) and 20 (expiry), and from states after the window clear and a fixed prelude that places a flow's sequence at 2045 or 2046 (warm and cross tasks, depth 16, flow 0 over one link), which reach the release after the sequence wrap, the first loss expiry and a release behind a lost marker. The window clear is proved unbounded by k-induction and is in the CI list. The SECDED RAM cores are proved, unbounded, to refine the error-free cores of the resequencer proofs, but no error is injected into a written word, and the cores' read register option is not modelled. The resequencer proofs assume that every request is held until taken, as the resequencer requires and its bound checker asserts. No unbounded proof was found for the traffic of any of the four units (`abc pdr` was stopped undecided on the credit table, egress scheduler and VOQ harnesses). Outside the CI list: `gsf_voq_mgr.reach_empty`, `gsf_credit_tbl.reach_aging`, `gsf_reseq.reach_wrap_one` and `gsf_reseq.reach_lost_one` |
| Six-link buffer read deadline | The SymbiYosys proof of the ingress buffer arbiter's read deadline in dv/unit/ibuf_arb/formal passes with four links (`prove4`) on the new arbiter, and the six-link task (`prove6`) was stopped unfinished after 13 minutes. Neither runs in CI |
| Model run time | The link-failure credit model run took 465 s at a load average near 30 and 140 s at 10 to 15, so it exceeds the five-minute limit on a loaded machine |
| Credit table dequeue check | The bound checker asserts a balance on every dequeue. A flush now clears the VOQ's balance bit before it enters the credit table pipeline, FREEZE waits behind DONE, and the first aging pass keeps the balance, so no clear depends on the transmit scheduler's timing. The one case left is a dequeue that drains its own VOQ, which relies on the scheduler's spacing of four cycles between picks of one VOQ (asserted in its checker). After a flush the balance is zero only while the grants stay at or below the demand, which the egress scheduler ensures |
| File length | Seven RTL files are longer than the split point of about 600 lines that the house style sets, counting ports, declarations and comments: `gsf_top.v` (1,222 lines), `gsf_egr_sched.v` (1,041), `gsf_voq_mgr.v` (891), `gsf_reseq.v` (868), `gsf_credit_tbl.v` (867), `gsf_reseq_rel.v` (847) and `gsf_peer_ctl.v` (614). The link receiver, register file, segmenter, peer controller and reassembly output were split into submodules in this release, each split checked equivalent to the old unit by a Yosys induction proof at both builds' parameters outside the repository, and the link pairs of `gsf_top.v` moved to `gsf_top_links.v` |
| Icarus | Icarus runs the system testbench without the bound checkers (seven system tests); most unit testbenches use SystemVerilog that only Verilator takes |
| Test run time under load | The test runner gives every test 900 s of wall-clock time. The four-node tests take a few minutes each on an idle machine, but on a machine loaded far beyond its cores they took 1,230 to 1,660 s and then fail as time-outs |
| CI time | `.ci/run` of commit fbc4e84 took about 2,113 s on 8 cores with nothing else running, over the half-hour aim. The run of commit 0b70691 beside two unit layouts took about 3,350 s, its longest formal task (`gsf_egr_sched.init_space`) took 1,132 s of its 1,500 s limit, and the six-node build's C++ compile was killed for lack of memory. The mutants take longest: M32, whose killing test is the four-node `top_demand_cap`, finishes last. The longest formal tasks were `gsf_egr_sched.init_space` at 870 s and `gsf_egr_sched.init_counts` at 781 s against their 1,500 s limit. Beside a whole-design placement the first took 1,279 s, so under load these proofs have little margin. A run of an earlier release beside several layouts and two whole-design runs, with 1 GB of memory free, ran out of time on every resequencer proof, and a run of this release beside a whole-design placement and a gate-level run had one Verilator build killed for lack of memory, so `make ci` needs a machine that is not loaded far beyond CI's own work |
