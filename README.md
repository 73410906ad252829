# Warpath-PTR

Warpath-PTR is an inline pre-trade risk gate in SystemVerilog. It checks 8
strategy order streams against 65,536 instruments, 4,096 accounts in an
account, group and firm hierarchy, and 131,072 live orders, and decides one
order or execution report per cycle at a fixed latency of 26 cycles, in one
clock domain at 384 MHz on ASAP7.

```
 strategy x8 ──► ingress ─┐                                  ┌─► venue x8
 reports  x8 ──► ports  ──┤► arbiter ► sequencer ► table reads ► E ► arithmetic ► D-1 ► D ──► egress ─┤
 host query ──────────────┘                 │      instrument     order view   notional   votes   decide └─► responses x8
                                            │      account        young match  tick, lot  order
 feed ► reference prices                    │      index, orders  report       collar     position
 AXI4 load ► shadow banks ─ commit ─────────┘                     effects      staleness  rate, credits
 AXI4-Lite ► registers, counters, kill, query                                                │
                                                                                  audit ring ◄┘ ► AXI4 512-bit master
```

The specification is `doc/interface.rst`, the microarchitecture is
`doc/architecture.rst`, and the review of the plan with the test of each
finding is `doc/design_review.rst`. Software sees the block through
`sw/wptr_regs.h`.

## Layout

| Folder | Content |
|---|---|
| `rtl/common` | Package, RAM wrappers, FIFO, skid buffer, arbiter, reset synchronizer, CRC-32C |
| `rtl/macros` | Simulation models of the ASAP7 fakeram and fakeregfile macros |
| `rtl/<unit>` | One folder per unit, with its bound checker modules |
| `rtl/top` | `wptr_top` and its checker |
| `rtl/wptr.f` | Shipped file list |
| `dv/unit/<name>` | Unit testbenches (`sim.f`, optional `seeds`) |
| `dv/model` | Transaction-level reference model |
| `dv/top` | Top-level testbench, its tests (`tests`), test plan and known failures |
| `dv/formal` | SymbiYosys proofs at small sizes |
| `dv/mutants` | Deliberate test bugs (mutant table) |
| `doc` | Specification, architecture, design review |
| `sw` | Register header |
| `syn` | ORFS configuration, constraints and timing script |

## Build and test

The test command is `make ci`, which runs `make lint`, `make test`,
`make elab` and `make mutants`. `.ci/run` checks the tools and calls it. The
tools are Verilator 5.052, slang and Yosys with `read_slang`.

- `make test` builds every `dv/unit/*/sim.f` with Verilator (assertions on)
  and runs it on its fixed seeds from random initial state. The top-level
  tests share one build of `dv/top/sim.f`; each line of `dv/top/tests` names
  a test and its seeds, and the test runs as `top_<name>`. A test listed in
  its folder's `known_fail` is reported apart and does not fail the run. The
  run ends with a line `N passed, N failed`.
- `make test TESTS="fifo top_smoke"` runs a subset.
- `make test-long` runs the top-level tests of `dv/top/tests_long`, which
  are too long for `make ci` (the client-ID churn at 131,072 live orders
  runs for about 12 minutes).
- `make lint` runs `verilator --lint-only -Wall` and slang on every top in
  `LINT_TOPS`, `wptr_top` included. Waivers are in `rtl/lint_waivers.vlt`
  with their reasons.
- `make elab` reads each top into Yosys and fails on any latch,
  combinational loop, undriven or multiply driven net.
- `make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of
  the tree and runs the test named in that row. A survivor fails the run
  unless its row carries a waiver.
- `make formal` runs the SymbiYosys proofs in `dv/formal` (not part of
  `make ci`).
- `make synth TOP=<module>` and `make pnr TOP=<module>` run the OpenROAD flow
  on one block (`FLOW_HOME` must point at the flow).

The top-level testbench calls its clocked tasks from many places, and
Verilator copies every such call into one large function, so the top build
compiles its C++ without optimization (`BUILD_FLAGS_top` in the Makefile).

## Features as built

The gate runs end to end. Every unit below is in `wptr_top` at its final
microarchitecture and passes its own self-checking testbench with
assertions on, from random initial state, on fixed seeds, except the
mass-cancel unit, which is built and tested alone.

- Ingress: 16 record assemblers with malformed-record detection and
  response-slot credits, report-first arbitration with a programmable run
  bound and a two-cycle strategy-port pause, sequencer with sequence number,
  cycle and PTP stamps, bank bit and CRC-32C key hashes through balanced XOR
  trees, init counter.
- Live-order table: client-ID index of 2 x 16,384 buckets x 8 ways with
  two-choice insertion, order storage split by writer, free-list stack with
  a never-used counter and prefetched slots, stage E forwarding of report
  effects, young-order matches, cancel and replace pending states, report
  checks (epoch, generation, echo, age), overfill.
- Session order lists: per-session doubly linked lists updated after D with
  forwarding, with a walker read port.
- Instrument table, account hierarchy and shadow banks: banked attributes,
  tick tables, limits and kill bits, M9 computed on load, reference prices
  with their sequence point, AXI4 bulk-load slave, commit taken in its own
  request cycle with no lost cycle, and the drain.
- Position and exposure store: 2 x 32,768 buckets x 4 ways with two-choice
  insertion, open buy, open sell and net position, level open-notional sums,
  every limit checked against headroom for both outcomes of the transaction
  ahead, entries freed when empty.
- Arithmetic: exact 166-bit notional trees, overflow at the 128-bit edge,
  lot and tick divisibility, tick bands, collar and staleness, order
  notional limits, fixed 12-cycle latency.
- Rate limiter: session and account token buckets in virtual-scheduling form.
- Decision: vote selection by the accept of the transaction ahead, reason
  priority, kill, links and gate closed at their sequence points.
- Egress: 32-record venue FIFOs with credits and the cancel reserve,
  response FIFOs, record formatting.
- Audit logger: ring claims at sequencing, drop and fail-closed on a full
  ring, low-water mark, 512-bit AXI4 writer that packs two records a beat
  and waits at most 4 cycles for a lone record's partner.
- Control registers: the whole register map, ten 64-bit event counters and
  the cycle count with a low-word latch, a counter clear, the exposure
  query, the interrupt, and SLVERR for a COMMIT that cannot be queued and a
  KILL index beyond its table.
- Mass cancel (`wptr_mass_cancel`): the walker of the specification, with
  its own testbench. It is not connected in the gate yet.
- Reference model: the serial machine of the specification, with its own
  self-test, driving the top-level scoreboard.

## Measured results

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Last ingress beat to first output beat, uncontended, accepted and rejected, every exponent from -9 to 0, extreme operands, every type | 28 cycles or fewer, fixed | 26 cycles for every record | `make test TESTS="top_latency top_latency_sweep"` |
| Sequencing to first output beat, every output of every top-level test whose port held nothing older | fixed | 24 cycles | every `top_*` test (scoreboard check) |
| Sustained decisions, 8 ports, 10% same key as the transaction before | 1 per cycle | 1.0000 per cycle over 3,170 cycles, 9.97% same key, no idle cycle with a record waiting, 0.00% venue busy | `make test TESTS=top_line_rate` |
| Orders decided after a KILL write or a link drop | blocked within 4 cycles | every decision equals the model's, which blocks every order decided 2 or more cycles after the event | `make test TESTS=top_kill_pipeline` |
| Live orders with no index-full reject, 131,072 live then 16,384 cycles of churn | 131,072 | 131,072 live, the next new order rejected as order table full, 4,092 slots reused at the right generation, no index-full reject | `make test-long` (`top_client_id_churn`) |
| Commit between two consecutive orders | no lost cycle | 128 of 128 transaction pairs around the switch in consecutive cycles, first new-bank transaction 2 cycles after the write | `make test TESTS=top_commit_no_gap` |
| Arithmetic latency, every type and operand | fixed | 12 cycles | `make test TESTS=arith` |
| Formal proofs (FIFO, free list, egress credits, arbiter) | pass | 4 of 4 proved | `make formal` |
| Mutants killed | 30 drawn, at most 2 waived | see `dv/mutants/mutants.tsv` | `make mutants` |

Synthesis of single units before placement (`make synth TOP=<unit>`, ASAP7,
2,604 ps clock, 30% input and output delays, ideal clock, no wire load):

| Unit | Cells | Worst setup slack, WC |
|---|---|---|
| `wptr_arbiter` | 7,902 | 640.9 ps |
| `wptr_sequencer` | 3,527 | 887.3 ps |
| `wptr_ingress_port` | 6,518 | 1,022.4 ps |
| `wptr_egress` | 199,825 | 736.3 ps |
| `wptr_audit` | 14,079 | 1,021.5 ps |
| `wptr_arith` | 219,705 | 907.4 ps |

The `wptr_audit` row was measured before the audit writer learned to pack
two records a beat, and was not run again.
`make pnr TOP=wptr_sequencer` routed the sequencer as it was before its hash
was restructured, with 42.2 ps setup slack at WC, 2.3 ps hold slack at BC and
no DRC violation. The other units were not placed.

Most of the egress area is in the eight response FIFOs, which keep their
records in flops, and in the delayed write and bypass that the RAM wrapper
adds to every venue FIFO. Most of the arithmetic area is in the two
notional trees, whose 16 x 16 partial products each carry their own adder.
Neither has been cut yet (see known issues).

## Known issues

- Mass cancel and cancel-on-disconnect are not in the gate. `wptr_mass_cancel`
  passes its own test, but the top ties its ports off, so a MASS_CANCEL
  write answers SLVERR and a disconnect cancels nothing. The arbiter does
  not yet have the step run bound (`ARB_STEP_RUN` is a register only), the
  hold input, or queries ranked above steps, and the sequencer, egress and
  decision outputs that the walker needs are not built.
- `top_kill_bound` checks that every order decided from 2 cycles after a
  KILL write or a link drop is rejected and that cancels go on, but its
  traffic places no order of the killed scope within 4 cycles of the event
  (the first comes 9 to 46 cycles after), so the edge of the bound is
  exercised only by `top_kill_pipeline`, where every decision equals the
  model's.
- The ring-reopen, full-ring, disconnect and mass-cancel cases of
  `dv/top/test_plan.rst` are not written. The client-ID churn has run on
  one seed only.
- The testbench's stream source reads TREADY in the process resumed by the
  clock edge, so a record started at a falling edge can be broken. Every
  test starts records after a rising edge. The host model logs a
  QUERY_START that the gate ignores as a query, and the rate tests correct
  for it.
- `make synth TOP=wptr_top` has not been run. Every RAM larger than 4,096
  bits is tiled from fakeram and fakeregfile macros, 28,770 macros for the
  whole gate (table in `doc/architecture.rst`), and the 131,072-deep 1R1W
  arrays take 1,024 register-file macros each, which is not a layout anyone
  would tape out. A full-size layout needs a real memory compiler.
- The area of `wptr_egress` and `wptr_arith` has not been cut. The changes
  are known (one shared response store, no delayed write in FIFO RAMs,
  shorter venue entries, Booth partial products) but not made.
- Coverage is not measured, and `make formal` is not part of `make ci`.
- Hold slack before clock-tree synthesis is -10 ps on input ports wired
  straight to flops, because the minimum input delay is 0.
