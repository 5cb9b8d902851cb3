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

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible on every RTL file |
| `make test` | Every unit and system test (Verilator, and Icarus where listed) |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` with a killing test, applied to a copy and run |
| `make model` | Murphi models with rumur (outside CI) |
| `make formal` | SymbiYosys proofs (outside CI) |
| `make synth` | Yosys synthesis of the small build with SG13G2 macros, flop count and timing (outside CI) |

## Features

These work in the RTL and are covered by the tests named in the test plan
(`doc/verification.rst`):

- Segmentation of 64 to 9,216-byte packets into 56-byte cells with the
  packet CRC-32 appended, runt, giant, bad-destination, refused and
  buffer-full drops counted per cause.
- Per-VOQ linked lists in single-port SRAM, VOQ state on two-port SRAM,
  mirrored pointers repaired from the good copy, one read-modify-write
  pipeline per state RAM with forwarding.
- Credit table with the packet-aligned request cursor (demand capped at 192
  cells beyond granted), cumulative counts, request refresh, aging, flush
  returns and the freeze/done side of resync.
- Transmit scheduler with strict priority, DWRR and destination round-robin;
  soonest-start spray with per-destination plane masks.
- Link transmitter and receiver: training, framing, CRC-16, go-back-N with
  ACK, NAK, replay timeout and credit limit, zero-payload resend of a cell
  whose buffer read was uncorrectable.
- Egress resequencer with 64-entry windows, duplicate, stale and
  beyond-window drops and loss timers in RAM; reassembly with the CRC-32
  check and discard of bad, incomplete and headless packets; AXI4-Stream
  output that never drops under backpressure.
- Egress credit scheduler with whole-request reservation, unreserved
  free-space accounting, the window span rule, port shaper, class weights,
  source round-robin, reservation order that cannot starve a large request,
  and grant refresh.
- Peer controller composing control cells of up to 13 entries per peer
  with 64-cycle batching, epochs per relation, plane masks and their
  acknowledgement, and the resync message exchange.
- APB4 register file with saturating counters in SECDED RAM, interrupts and
  link state machines.
- One node with its fabric looped back and four nodes through fabric-element
  models carry traffic end to end in the system tests.

## Measured results

Each figure names the make target and the test or report that measured it.
The requirement's target is given beside it.

| Quantity | Target | Measured | Source |
|----------|--------|----------|--------|
| Flop bits, small build | at most 24,000 | 17,600 | `make synth`, `build/synth/summary.txt` |
| Worst setup slack at 64 MHz, slow corner, before layout | 0 ns or more | -53.8 ns | `make synth` |
| Egress payload, small build, 4 nodes, one of four links down | at least 95% of 4.096 Gb/s | 3.826 Gb/s (93.4%) | `make test`, `sys_quad_throughput` |
| Added latency at the 99.9th percentile with 64 cycles of link skew | at most 96 cycles | 26 cycles, measured at the ports | `make test`, `sys_loop_latency` |
| Isolation, four sources oversubscribing one egress 4:1 | 25% each, within 2% | not measured | none |

The latency figure is taken from the ports (last input beat to last output
beat, with skew minus without), not from the receiver hand-off to the
release as the specification defines it.

## Known issues

Failing tests are listed in `dv/known_issues.list`, so `make test` reports
them as XFAIL without failing.

| Item | Reason |
|------|--------|
| `sys_hex_uniform` fails | With six nodes one packet overtook an earlier packet of its flow; the cause is not found, so per-flow order is not yet assured |
| `sys_quad_link_death` fails | After a lane loss the resync with the peers never completes and packets in flight are never delivered |
| `sys_quad_reset_peer`, `sys_hex_reset_peer` fail | Resync of a reset node is incomplete; the egress scheduler checker `grant_within_window` fires |
| `sys_quad_throughput` misses its target | 3.826 Gb/s (93.4%) against 95%, with sequences declared lost under load and no error injected |
| Timing not met | `make synth` gives -53.8 ns worst setup slack at the slow corner; the bit-serial CRC loops (segmenter, link transmitter, reassembly) and the resequencer flow-state update are long chains, and the counter RAM read reaches `s_apb_prdata` unregistered |
| Flop allocation | 17,600 bits in total is within the 24,000 limit, but the VOQ manager, credit table, reassembly, peer controller, egress scheduler and link transmitters are over their planned shares |
| Flush at a packet boundary | The VOQ manager flushes the whole list, where the specification (from the credit model) flushes at a packet boundary; a started packet is left open at the egress |
| Flush and granted count | A flush leaves the granted count alone, where the specification raises it to the demand |
| Return refresh | The refresh timer resends requests and grants but not returns, so a lost return with no grant pending is not repaired |
| State entries | State entries carry no demand-not-used or inside-a-packet bit, so the opening reservation after resync is all of the reserved-not-accounted cells |
| Resync gaps | Not built: discarding the open packet at done, dropping a reset source's cells at the header until done, setting A from state entries, resync on `CTRL.ENABLE` rising or a peer becoming present, timer marks for a source with no state, a drain of at least `LOSS_TIMEOUT`, and the epoch-0 freeze rules found by the credit model |
| Reassembly rate | Reassembly takes about 0.5 released cells per cycle where the specification assumes one, which eats into the resequencing latency budget |
| Idle words | The link receiver requires the reserved idle-word bits to be zero; the specification says they are ignored |
| Peer controller ECC | The peer controller's entry RAM has no ECC outputs, so its errors are not counted |
| Mutant survivors | M03, M04, M09, M14, M21, M24, M25 and M29 have no killing test and no equivalence proof; most change reset values of registers qualified by a valid bit |
| Model counterexamples | Directed tests for the credit model's counterexamples C1 to C13 are not yet written |
| Tests not built | Hitless link removal and re-admission at system level, the 4:1 isolation target, the 13-flow jumbo case on the large build, and system-level double-bit SRAM errors (covered in unit tests only) |
| Icarus | Icarus runs the system testbench without the bound checkers, and only `sys_loop_one_packet_iv` and `sys_loop_first_cycle_iv` of the full design; most unit testbenches use SystemVerilog that only Verilator takes |
| Model run time | The egress-reset credit model run took 306 s on a loaded machine, over the five-minute limit |
| Formal depth | The proofs are bounded at depths 17 (resequencer), 18 (egress accounting) and 77 (VOQ lists, 13 cycles after initialization); the unbounded attempt is undecided |
| CI time | `.ci/run` took 18.7 minutes on a clean clone against the ten-minute aim, mostly in the four system testbench builds |
| Not yet run | Coverage, the large-build synthesis and layout (`make pnr` does not exist yet) |
