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
| `dv/gate` | Gate-level testbench of the synthesized netlist |
| `dv/mutants` | Deliberate test bugs (mutant table) |
| `doc` | Specification, architecture, design review |
| `sw` | Register header |
| `syn` | ORFS configuration, constraints and timing script |

## Build and test

The test command is `make ci`, which runs every check of `make lint`,
`make test`, `make elab` and `make mutants` in one job pool, so `make ci -j N`
keeps N jobs busy whatever their stage. Every lint top, elab top, test build,
test run and mutant row is one job, and ci prints one summary per stage at the
end and fails if any stage failed. `.ci/run` checks the tools, installs
ccache from Debian if it is missing and calls
`make ci -j $(nproc) --output-sync=target VERILATOR_JOBS=2`. The tools are
Verilator 5.052, slang and Yosys with `read_slang`.

- `make test` builds every `dv/unit/*/sim.f` with Verilator (assertions on)
  and runs it on its fixed seeds from random initial state. The top-level
  tests share one build of `dv/top/sim.f`; each line of `dv/top/tests` names
  a test and its seeds, and the test runs as `top_<name>`. A test listed in
  its folder's `known_fail` is reported apart and does not fail the run. The
  run ends with a line `N passed, N failed`.
- `make test TESTS="fifo top_smoke"` runs a subset.
- `make test-long` runs the top-level tests of `dv/top/tests_long`, which
  are too long for `make ci` (the client-ID churn at 131,072 live orders
  runs for about 12 minutes), with a time-out of 7,200 s per run.
- `make lint` runs `verilator --lint-only -Wall` and slang on every top in
  `LINT_TOPS`, `wptr_top` included, with the log of each top in
  `build/lint/<top>.out`. Waivers are in `rtl/lint_waivers.vlt` with their
  reasons.
- `make elab` reads each top into Yosys and fails on any latch,
  combinational loop, undriven or multiply driven net.
- `make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of
  the tree in `build/mutants/<id>` and runs the tests named in that row on
  seed 1. The row's old text is looked for at its line, and else as the one
  line of the file that holds it; a row whose text is missing or found twice
  fails. A row is killed only when one of its tests fails. A build failure,
  a time-out or a survivor fails the run, unless a survivor's row carries a
  waiver.
- `make formal` runs the SymbiYosys proofs in `dv/formal` (not part of
  `make ci`, because it takes several minutes).
- `make coverage` builds the top testbench with line and toggle coverage in
  `build/coverage`, runs `top_random` on seeds 1 to 3 and eight directed
  top tests (`COVERAGE_TESTS`), merges the results into
  `build/coverage/coverage.dat` and prints line and toggle coverage per RTL
  unit. The testbench, the checkers and the memory models are not counted.
  It is not part of `make ci`.
- `make synth TOP=<module>` and `make pnr TOP=<module>` run the OpenROAD flow
  on one block (`FLOW_HOME` must point at the flow). `make synth-units`
  synthesizes every unit of `wptr_top` on its own at its parameters in the
  gate, links the gate from the unit netlists and times it with OpenSTA.
  `make synth-buffered TOP=<module>` times a synthesized block again after
  OpenROAD's `repair_design` has buffered its high-fanout nets, with no
  wires, and `make synth-units` adds that estimate to its tables.
- `make pnr-timing TOP=<module> PNR_STAGE=<stage>` times a layout at an
  earlier stage (for example `4_cts`) with the reset checks, for a run that
  stopped before the end.
- `make pnr-report` prints one row per laid-out block in `build/syn`, or per
  block of `PNR_BLOCKS`, from the flow's reports: cells, area, utilization,
  worst and total negative setup slack at WC, worst hold slack at BC, router
  DRC count, unrouted nets, wire length and run time. A missing report or a
  line it cannot parse fails it.
- `make gate-netlist` synthesizes the whole gate at the reduced sizes of
  `WPTR_LAYOUT_SIZES` into one netlist with the flow's synthesis step. It is
  a large synthesis, so it runs under the shared lock like the top build.
- `make gate-reset` runs that netlist in Icarus on the ASAP7 cell models from
  unknown state. It fails if a ready is not low in the init sweep, or if any
  valid, ready, last, interrupt or AXI response output is unknown in any of
  the 512 cycles after it.
- `make gate-smoke-build` builds the top testbench with the netlist in place
  of the RTL in Verilator, and `make gate-smoke` runs `top_smoke` on it.

Unit tests compile their C++ at `-O1`, one file at a time rather than in
groups (`UNIT_BUILD_FLAGS`). The top build does the same
(`BUILD_FLAGS_top`), except for the test process of the top-level
testbench. Verilator copies every call of a clocked task into that one
function of about half a million lines, which is compiled at `-O0` without
exception handling (`scripts/unoptimized_large_files.mk`). Where ccache is
installed, every build of a run shares one cache in `build/ccache`, so the
Verilator runtime is compiled once and a mutant build recompiles only the
files its change touches. The RAM wrapper test is built twice, with the
macro tiling (`ram`) and with every array behavioural (`ram_flat`), and
both builds are checked against the same model.

## Features as built

The gate runs end to end. Every unit below is in `wptr_top` at its final
microarchitecture and passes its own self-checking testbench with
assertions on, from random initial state, on fixed seeds.

- Ingress: 16 record assemblers with malformed-record detection and
  response-slot credits, report-first arbitration with programmable report
  and step run bounds, queries ranked above steps, a held cycle for the
  walker and a two-cycle strategy-port pause, sequencer with sequence number,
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
  request cycle with no lost cycle, and the drain. The attribute, price and
  valid RAMs take their inputs through registered copies, one per group of
  16 macros.
- Position and exposure store: 2 x 32,768 buckets x 4 ways with two-choice
  insertion, open buy, open sell and net position, level open-notional sums,
  every limit checked against headroom for both outcomes of the transaction
  ahead, entries freed when empty.
- Arithmetic: exact 166-bit notional products from radix-4 Booth rows in
  one carry-save tree each, overflow at the 128-bit edge,
  lot and tick divisibility, tick bands, collar and staleness, order
  notional limits, fixed 12-cycle latency.
- Rate limiter: session and account token buckets in virtual-scheduling form.
- Decision: vote selection by the accept of the transaction ahead, reason
  priority, kill, links and gate closed at their sequence points.
- Egress: 32-record venue queues with credits and the cancel reserve, and
  8-record response queues, each kind in one shared macro store read in
  turn behind two output registers per port, record formatting, and the
  free credits per venue for the walker.
- Audit logger: ring claims at sequencing, drop and fail-closed on a full
  ring, low-water mark, 512-bit AXI4 writer that packs two records a beat
  and waits at most 4 cycles for a lone record's partner.
- Control registers: the whole register map, ten 64-bit event counters and
  the cycle count with a low-word latch, a counter clear, the exposure
  query, the interrupt, SLVERR for a COMMIT that cannot be queued and a
  KILL index beyond its table, and the write response of a `FAIL_CLOSED`
  clear held until the clear has taken effect.
- Mass cancel (`wptr_mass_cancel`): requests from link falls, cancel
  rejects of disconnected sessions and `MASS_CANCEL` writes, one walk at a
  time over the session lists, steps with their venue credit reserved at
  grant, and a held arbitration cycle for a list read that waits.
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
| Formal proofs (FIFO, free list, egress credits, arbiter progress and pause, arbiter hold, step run and class progress) | pass | 5 proofs and 5 covers pass, 137 s in all | `make formal` |
| Covered orders left live when a mass-cancel or disconnect request finishes | none | none in any `top_mass_*` test, checked against the model at every fall of busy | `make test TESTS=top_mass_all_links` and the other `top_mass_*` tests |
| Steps next to strategy transactions on one order, seed 1 | each case of the specification occurs | step then cancel 5, cancel then step 3, ending fill then step 4, step on a replace-pending order 46, step then replace 1 | `make test TESTS=top_mass_step_meets_strategy` |
| Strategy transactions whose audit record was dropped on a full ring, at line rate | placed in their sequencing cycle | every written strategy record sequenced in the earliest cycle the arbitration allows, so dropped ones are placed by the same rule | `make test TESTS=top_ring_full_traffic` |
| Read of `FAIL_CLOSED` accepted after a clear's write response | cleared flag | B 3 cycles after the handshake (every other write 1 cycle), every read after B returned 0 on quiet runs, and under traffic none returned 1 before the ring could have filled again | `make test TESTS=top_fail_closed_clear SEEDS="1 2 3 4"` |
| Counters against the testbench's own counts | equal | every counter equal at the end of every top-level test | `make test` (every `top_*` test) |
| Mutants killed | 35 drawn, at most 2 waived | see `dv/mutants/mutants.tsv` | `make mutants` |
| RTL coverage on 12 top-level runs | none set | 94.8% line, 93.3% toggle, lowest bank (67.3% toggle) and csr (84.3% line) | `make coverage`, run before the egress and arithmetic rework |

Synthesis before placement (ASAP7, 2,604 ps clock, WC corner, 30% input and
output delays, ideal clock, no wires). `make synth-units` synthesizes each
unit of `wptr_top` on its own at its parameters in the gate (the figures
below, from `make synth TOP=<unit>` for each unit), then links the gate from
the unit netlists and times it in OpenSTA. The raw figures keep every net
unbuffered. `make synth-buffered` adds an estimate after `repair_design`
buffers the high-fanout nets, still with zero wire load.

| Unit | Instances | Cells | Logic area | Macros | Worst setup slack, WC, raw | Buffered estimate |
|---|---|---|---|---|---|---|
| `wptr_instrument` | 1 | 254,194 | 25,432 um2 | 1,808 | 504.3 ps | not run |
| `wptr_order_links` | 1 | 219,560 | 18,932 um2 | 3,072 | -40,199.6 ps | 1,029.7 ps |
| `wptr_arith` | 1 | 166,340 | 20,569 um2 | 0 | 376.7 ps | 213.8 ps |
| `wptr_egress` | 1 | 71,824 | 9,860 um2 | 17 | 692.6 ps | not run |
| `wptr_mass_cancel` | 1 | 66,394 | 8,662 um2 | 0 | 303.3 ps | not run |
| `wptr_account` | 1 | 58,951 | 7,774 um2 | 58 | 1,202.2 ps | 1,104.3 ps |
| `wptr_rate` | 1 | 45,470 | 6,397 um2 | 32 | 616.5 ps | not run |
| `wptr_decision` | 1 | 29,569 | 3,979 um2 | 8 | 107.2 ps | 3.5 ps |
| `wptr_audit` | 1 | 14,026 | 2,100 um2 | 4 | 1,021.6 ps | not run |
| `wptr_csr` | 1 | 13,697 | 2,053 um2 | 0 | 533.7 ps | 496.8 ps |
| `wptr_bank` | 1 | 11,809 | 1,677 um2 | 0 | 789.6 ps | not run |
| `wptr_arbiter` | 1 | 8,382 | 1,112 um2 | 0 | 587.3 ps | not run |
| `wptr_ingress_port`, strategy and report | 16 | 6,518 and 6,555 | 995 and 1,004 um2 | 0 | 972.7 ps | not run |
| `wptr_sequencer` | 1 | 3,471 | 583 um2 | 0 | 851.5 ps | not run |
| `wptr_init`, `wptr_reset_sync` | 1 each | 56 and 8 | 9 and 1 um2 | 0 | 1,692.1 ps | not run |
| `wptr_order` | 1 | not finished | | 15,424 | | |
| `wptr_position` | 1 | not finished | | 8,308 | | |

The port slacks of a unit on its own assume 30% of the period on each side.
The linked gate replaces that assumption with the neighbouring unit's real
paths. Linked from every netlist above, with `wptr_order` and
`wptr_position` as black boxes, all 144,281 failing endpoints of the gate
are inside `wptr_order_links`, where one gate drives 2,049 macro address
pins (-40,199.6 ps raw). With that net buffered the unit meets timing, so it
fails only from unbuffered fanout. Every path from or to a port of the gate
meets, with 490.4 ps on the worst (the AXI4-Lite write through the register
decode into the load port's ready, held while a commit is requested).

Two paths that failed in the first run are fixed in the RTL. The handshake
outputs are now held low in reset by a copy of the synchronizer's release
flop that drives nothing else, where before the reset tree of 11,260 loads
reached them (-20,236 ps). The instrument attribute, price and valid RAMs
take their inputs through the wrappers' `INPUT_REGISTER` copies, one per
group of 16 macros, where one register drove 352 macro address pins
(-19,638.9 ps, now 504.3 ps).

The stage-7 operand logic of `wptr_decision` is the longest path in logic
depth, about 35 cells from `order_decision_view_s7` to the operands of
`wptr_arith`. It meets on its own with 107.2 ps raw and 3.5 ps buffered at
30% budgets on both ends. The view is a register output of `wptr_order` and
the operands reach their first register in `wptr_arith` through about
1,100 ps of logic, so the chain has roughly 400 ps raw, but it was not timed
in the linked gate because `wptr_order` has no netlist.

The egress keeps its venue queues in one store of 12 fakeregfile_128x64
macros and its response queues in one store of 5 fakeregfile_64x64 macros.
Each port reads the store in its own turn behind two output registers, so
the area left is mostly those registers and their multiplexers. The egress
was 199,825 cells and 41,321 um2 with a flop FIFO per port. The arithmetic
forms each product from radix-4 Booth rows in one carry-save tree with a
single adder, and chooses the tick band before its operand register. It was
219,705 cells and 28,981 um2 with an adder per 16 x 16 partial product, and
its slack fell from 907.4 ps to 376.7 ps with the change.

The macro count per RAM is in `doc/architecture.rst`.

### Layout

The gate is far past 40,000 cells, so `make pnr` lays it out one unit at a
time, at the unit's parameters in the gate, with the config and SDC of
synthesis. Layout and gate-level builds define `WPTR_LAYOUT_SIZES`, which
shrinks the largest tables of the package:

| Size | Shipped | Layout |
|---|---|---|
| `INSTRUMENTS` | 65,536 | 1,024 |
| `ORDER_SLOTS` | 131,072 | 2,048 |
| `INDEX_BUCKETS`, per choice | 16,384 | 256 |
| `POSITION_BUCKETS`, per choice | 32,768 | 512 |

Record and handle fields keep their shipped widths, so a reduced table is
addressed by the low bits of its field. The units in the queue hold none of
these tables. Their only change is the bucket fields of the sequenced
transaction, which are 24 bits narrower.

A layout run sets `WPTR_TIME_RESET`, and the SDC then times `rst_n` with the
same port delays as every other input, so recovery and removal are checked
at every reset pin once the clock tree is built. The SDC used to keep its
false path from `rst_n` in layout runs too, so the earlier sequencer layout
below timed no reset path. Unit pins are placed one track apart, and
`wptr_decision` is floorplanned at 20% utilization
(`LAYOUT_UTILIZATION_wptr_decision` in `syn/config.mk`).

No block reached the end of the flow, so `make pnr-report` has no row yet.
The runs were:

| Block | Run | Stage reached | Figures |
|---|---|---|---|
| `wptr_decision`, shipped sizes | 1 | pin placement | 11,169 pins for 5,072 places on a 492.8 um die edge at 40% utilization |
| `wptr_decision`, layout sizes | 2 | global routing, stopped | 31,582 cells without taps on a 173.3 um square die, 11,051 pins. After clock-tree synthesis, with placement parasitics: setup +4.7 ps at WC, hold 0.0 ps at BC, recovery +1,513.7 ps at WC and removal +13.2 ps at BC over its 94 reset pins (`make pnr-timing TOP=wptr_decision PNR_STAGE=4_cts`). Global routing still had overflow after 24 of its 30 congestion iterations when the run was stopped. |

The other units of the queue were not laid out. Only one layout runs at a
time on the shared machine, and the second decision run held that slot until
every run had to stop.

| Block | Reason |
|---|---|
| `wptr_arith_multiplier` | Skipped. Two multipliers make up most of the 166,340 cells of `wptr_arith`, so each is expected above 50,000 cells, which takes about two hours to route and about 18 GB. It was not synthesized on its own. |
| `wptr_arith_limits`, `wptr_audit`, `wptr_csr`, `wptr_bank`, `wptr_arbiter`, `wptr_sequencer`, `wptr_ingress_port` | Not started. |

An earlier `make pnr TOP=wptr_sequencer`, before its hash was restructured
and before resets were timed, routed with 42.2 ps setup slack at WC, 2.3 ps
hold slack at BC and no DRC violation.

### Gate-level simulation

Neither gate-level check has run. `make gate-netlist` waited 91 minutes for
the shared lock behind other large builds and was withdrawn, because the
Icarus run of about 4,600 cycles of the whole gate after it could not have
ended in the time left.

The top testbench does not compile in Icarus, which has no unpacked
structs, so `make gate-smoke` uses Verilator, which reads the UDPs of the
cell models. Verilator starts from random rather than unknown state, so the
unknown-output check stays with Icarus.

## Known issues

- Timing of the whole gate is not closed; this was the second attempt.
  `wptr_order_links` fails before placement by -40,199.6 ps on one gate that
  drives the address pins of its 2,048 next-link macros, and meets with
  1,029.7 ps once that net is buffered (`make synth-buffered`). Its RAMs do
  not use the wrappers' `INPUT_REGISTER` copies yet, because that moves their
  address one stage earlier in the list update pipeline, which was not done.
- `make synth` of `wptr_order` and `wptr_position` did not finish. Both ran
  for 2 h 50 min on the shared machine, 2 h 20 min of it in ABC mapping, and
  were stopped to free memory for the final test run, so the gate was linked
  with them as black boxes, and the chain from `wptr_order` through the decision operands into
  `wptr_arith` was not timed. Their RAMs (15,424 and 8,308 macros) have
  address nets of the same shape as the list RAMs and are expected to fail
  the raw figure in the same way. `make synth TOP=wptr_top` (flat) was not
  run again.
- The buffered estimate takes every wire as zero and adds buffers that are
  not driven by timing, so it is optimistic for the macro nets and slightly
  pessimistic elsewhere (arith loses 163 ps against its raw figure).
- `top_mass_walk_full`, a walk over 131,072 live orders on every venue, is
  in `dv/top/tests_long` and has never run to its end. The walk needs about
  1.2 million cycles. The earlier runs were slowed by the AXI4-Lite and load
  BFMs, whose reset watchers outlived their accesses and made each access
  cost more than the last; that is fixed, and the test now waits on the
  done interrupt, but the test was not run again. The client-ID churn passed
  on seeds 1 and 2.
- `top_mass_step_run_bound` does not bring steps near their bound. The
  walker issues about one step every 7 cycles, so the longest gap between
  strategy grants was 4 cycles at `ARB_STEP_RUN` 1 (bound 18). The bound is
  checked by the `arbiter` unit test and the `prove_steps` proof.
- A retry walk visits every live order on the venues of its retry set,
  so an order that the first walk stepped is stepped again and logged with
  0x45 while it is cancel-pending. The specification allows it, and it costs
  one sequencing cycle per such order.
- The top-level tests written before mass cancel leave
  `cancel_on_disconnect` clear in every account, so their link drops raise
  walks that step no order. Disconnect walks that cancel orders are covered
  by the `top_mass_*` tests.
- Every RAM larger than 4,096 bits is tiled from fakeram and fakeregfile
  macros, 28,731 macros for the whole gate (table in `doc/architecture.rst`),
  and the 131,072-deep 1R1W arrays take 1,024 register-file macros each,
  which is not a layout anyone would tape out. A full-size layout needs a
  real memory compiler.
- `make ci` takes longer than its 10-minute aim. `.ci/run` on a clean
  checkout with an empty HOME and a cold ccache took 20 minutes 21 seconds
  on 8 cores (lint 29 of 29, test 147 of 147, elab 29 of 29, mutants 34
  killed and 1 waived). The top-level testbench build took about 15 of
  those minutes beside the other builds. Built with four jobs and little
  else running it took 7 minutes 51 seconds, 2 minutes of it in Verilator's
  conversion (8.9 GB) and most of the rest in the one large test function,
  which is compiled at `-O0`. Splitting the test process of the top-level
  testbench into several functions was proposed and not tried.
- `make formal` is not part of `make ci`. It took 137 s on a quiet
  machine, but on a loaded machine two proofs reached their 120 s limit.
- Coverage was measured before the egress and arithmetic rework and was not
  run again.
- Hold slack before clock-tree synthesis is -10 ps on input ports wired
  straight to flops, because the minimum input delay is 0.
- No unit is laid out to the end of the flow, so the layout requirement
  (every net routed, no DRC violation, no negative setup slack at WC or hold
  slack at BC) is unmet for every block. The second `wptr_decision` run
  stopped in global routing with overflow left after 24 of 30 congestion
  iterations. Its best figures are +4.7 ps setup and 0.0 ps hold slack after
  clock-tree synthesis, unrouted. Its 11,051 pins sit one track apart on M4
  and M5 around a 173 um die, which is the likely cause of the congestion.
  The other units of the layout queue were not started, and
  `wptr_arith_multiplier` was skipped as too large for the time and memory
  left.
- The gate-level checks `make gate-reset` and `make gate-smoke` have never
  run, because the whole-gate netlist (`make gate-netlist`) was not built.
- With `WPTR_LAYOUT_SIZES`, lint reports the port and width truncations where
  a shipped-width field addresses a reduced table, as Verilator warnings
  and slang errors on `wptr_top`. They are expected, and that build is used
  only by layout and gate-level runs.
- The reference model keeps the shipped sizes. It matches the reduced gate
  only while a test uses fields that fit the reduced tables and fills no
  index bucket, position bucket or the order table, which holds for
  `top_smoke`.
