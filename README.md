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
make ci        # lint, test, elab and mutants
```

`make ci` runs `make test` at normal priority and `lint`, `elab` and
`mutants` beside it at nice 10, and prints the wall time of each. `make test`
verilates each testbench and then compiles it: the four-node system build
and the unit testbenches at -O1, the other system builds at -O0, and the
testbench's initial-block code at -O0 in every build. `make test
OPT_FAST=<level>` sets one level for every build, and
`make test TEST_FILTER=<regex>` runs a subset. Per-build and per-test wall
times go to `build/test/summary.txt`.

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible on every RTL file |
| `make test` | Every unit and system test (Verilator, and Icarus where listed) |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` with a killing test, applied to a copy and run |
| `make planted` | Deliberate test bugs of `dv/planted/planted.tsv` against the slot accounting checker (outside CI) |
| `make model` | Murphi models with rumur (outside CI) |
| `make formal` | SymbiYosys proofs (outside CI) |
| `make synth BUILD=small` or `BUILD=large` | Synthesis step of the OpenROAD flow for IHP SG13G2 with the SRAM macros, pre-layout timing at the slow and fast corners, and a summary of flop bits, cells, macros and slack (outside CI) |

## Features

These work in the RTL and are covered by the tests named in the test plan
(`doc/verification.rst`):

- Segmentation of 64 to 9,216-byte packets into 56-byte cells with the
  packet CRC-32 appended, runt, giant, bad-destination, refused and
  buffer-full drops counted per cause.
- Per-VOQ linked lists in single-port SRAM, VOQ state on two-port SRAM,
  mirrored pointers repaired from the good copy, one read-modify-write
  pipeline per state RAM with forwarding.
- Flush at a packet boundary: a started packet is sent to its end, the
  flushed demand is given up once, the granted count is raised to the
  demand, and a later grant adds no balance.
- Credit table with the packet-aligned request cursor (demand capped at 192
  cells beyond granted), cumulative counts, refresh of requests and
  returns, aging, and the source side of resync (state entries with the
  demand not yet used and the inside-a-packet bit).
- Transmit scheduler with strict priority, DWRR and destination round-robin
  over a log-depth search; soonest-start spray with per-destination plane
  masks.
- Link transmitter and receiver: training, framing, CRC-16, go-back-N with
  ACK, NAK, replay timeout and credit limit, zero-payload resend of a cell
  whose buffer read was uncorrectable. Reserved bits of idle words and link
  control words are ignored.
- CRC-8, CRC-16 and CRC-32 as XOR reductions over constant masks computed
  at elaboration, with no bit-serial chain.
- Egress resequencer with 64-entry windows, a five-stage flow-state
  pipeline with forwarding, duplicate, stale and beyond-window drops, loss
  timers in RAM and a set-A operation for resync.
- Reassembly at up to one released cell per cycle, with the egress buffer
  in four banks by half and slot parity, the CRC-32 check and discard of bad, incomplete and
  headless packets, and AXI4-Stream output that never drops under
  backpressure.
- Egress credit scheduler with whole-request reservation, unreserved
  free-space accounting, the window span rule, port shaper, class weights,
  source round-robin, reservation order that cannot starve a large request,
  grant refresh, and the opening reservation carried into a new epoch.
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
- APB4 register file with one wait state on every read, saturating counters
  in SECDED RAM, interrupts and link state machines.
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
The requirement's target is given beside it.

| Quantity | Target | Measured | Source |
|----------|--------|----------|--------|
| Flop bits, small build | at most 24,000 | 20,015 (commit 219769a) | `make synth BUILD=small`, `syn/report.py` |
| Worst setup slack at 64 MHz, slow corner, before layout, small build | 0 ns or more | -39.859 ns (commit 219769a) | `make synth BUILD=small` |
| Egress payload, small build, 4 nodes, one of four links down | at least 95% of 4.096 Gb/s | 3.900 Gb/s (95.2%) | `make test`, `sys_quad_throughput` |
| Resequencing latency at the 99.9th percentile with 64 cycles of link skew, receiver hand-off to release | at most 96 cycles | 75 cycles | `make test`, `sys_loop_latency` |
| Isolation, four sources oversubscribing one egress 4:1, deviation from a 25% share | at most 2 points | 0.153 points | `make test`, `sys_quad_isolation` |
| Isolation, traffic to the other egresses | at least 95% of offered | 99.8% | `make test`, `sys_quad_isolation` |
| CI wall time on 8 cores, clean clone | about ten minutes (aim) | 1,053 s (test 912 s, mutants 1,053 s, lint 312 s, elab 258 s, run side by side) | `.ci/run` |

`sys_loop_latency` also prints the added latency seen at the ports (last
input beat to last output beat, with skew minus without) for reference. It
is 150 cycles at the 99.9th percentile, and it is not the quantity of the
requirement.

## Known issues

Failing tests are listed in `dv/known_issues.list`, so `make test` reports
them as XFAIL without failing.

| Item | Reason |
|------|--------|
| Timing not met | `make synth BUILD=small` on commit 219769a gives -39.859 ns worst setup slack at the slow corner and -8.156 ns at the fast corner. The worst path runs from a link receiver's write-pending flop through the receiver's half select and the egress buffer's bank write arbitration into a bank address. It holds about 9 ns of logic, and the rest is the slew of two unbuffered nets of 229 and 237 loads (the half select of the 256-bit write data and the bank's write-data select), which the synthesis step leaves to layout. The same run on the credit table and ingress buffer changes alone (commit 910e1a4, before the four-bank egress buffer) gave -13.210 ns. This was the second attempt at the clock. Hold fails before layout (-0.634 ns) on flop-to-macro paths, which clock tree synthesis and hold repair address |
| Large build timing | `make synth BUILD=large` on commit 219769a gives -43.325 ns worst setup slack at the slow corner and -11.744 ns at the fast corner, with 29,499 flop bits. The worst path runs from a link state flop to `s_axis_tready` through unbuffered nets of hundreds of loads, as in the small build; see `doc/synthesis.rst` |
| Resequencer hand-off margin | Release no longer holds up arrivals, but the wait is still set by the flow state RAM's shared port, round-robin over the links and flow clashes. `reseq_rate_half` measures 18 cycles and `reseq_rate` 14 against the 21-cycle bound, and no worst case has been derived |
| Resequencer ready queue errors | A double-bit error in both copies of a ready-queue word drops the entry, and the flow it named releases nothing more until reset. One in a run end drops the run, whose cells are never released and whose slots leak. Both go beyond the lost cells and leaked slots allowed for the other mirrored words (section 11.1 of the interface specification gives the outcomes). No test injects either |
| Reassembly rate with many flows | With 64 interleaved flows reassembly takes 0.959 cells per cycle, not one, because splicing onto the output list and cell chaining share the one write port of the egress link RAM (`reasm_rate` passes against its 0.95 limit) |
| Control cell queue in the large build | The queue behind each receiver is sized so that every control slot in flight fits the 32-slot control pool, which leaves one cell per receiver in the large build. More control cells are then shed under bursts and repaired by the refresh, which delays credits. The shed rate of the large build has not been measured |
| Two-port RAMs in reassembly | The reassembly RAM and the egress link RAM are two-port mirrored RAMs, so that one read-modify-write issues per cycle |
| Flop allocation | 20,015 bits in total (`make synth BUILD=small`, commit 219769a) is within the 24,000 limit, but the resequencer, VOQ manager, credit table, reassembly, peer controller, egress scheduler and link transmitters are over their planned shares |
| Mutant M04 waived | It changes the reset value of `s3_cur_tok_reg` in the credit table, which is written in the first cycle after reset while the table initializes and takes no operation; no test can see it, and eqy can't match the register, so it is the one waived row. M03, M14, M21, M24 and M25 are proved equivalent with eqy, and M09 and M29 are killed by `credit_tbl_first_pass` and `voq_mgr` |
| Slot checker | The slot checker's two deliberate test bugs (`dv/planted/planted.tsv`, each run on its own with `scripts/run_planted.py`, both caught) are outside CI. It compares reserved cells with free slots after taking off the accounting events still queued in the egress scheduler |
| Double-bit errors at system level | The `top_ded_*` tests run on the four-node small build only. A double-bit error in both copies of a mirrored word is not injected at system level (the specification lets the slots behind it leak until reset) |
| Reservation order bound | `top_reserve_order` checks the jumbo packet against a bound that assumes the window span rule never skips the jumbo flow at its turn, which was argued and not proved |
| Icarus | Icarus runs the system testbench without the bound checkers (seven system tests); most unit testbenches use SystemVerilog that only Verilator takes |
| Model run time | The egress-reset credit model run took 306 s on a loaded machine, over the five-minute limit |
| Formal depth | The resequencer proofs are bounded at depth 19 and reach only the first release; their cover run does not reach a lost marker within 25 steps, so `make formal` fails on it. Egress accounting is bounded at depth 18 and was not rerun this time, and the VOQ lists at depth 77 |
| CI time | `.ci/run` on a clean clone took 1,053 s on 8 cores with no other load (test 912 s, mutants 1,053 s, lint and elab beside them), against the ten-minute aim. Most of it is the C++ compile of the five whole-design Verilator builds and the mutant runs |
| Not yet run | Coverage, and layout (`make pnr` does not exist yet) |
