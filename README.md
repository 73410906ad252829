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
`make test`, `make elab`, `make mutants`, `make formal` and the coverage
check in one job pool, so `make ci -j N` keeps N jobs busy whatever their
stage. Every lint top, elab top, test build, test run, mutant row and proof
task is one job. Once every test has run, the coverage check of
`make coverage` merges their coverage files. ci prints one summary per stage
at the end and fails if any stage failed. `.ci/run` checks the tools,
installs ccache from Debian if it is missing and calls
`make ci -j $(nproc) --output-sync=target VERILATOR_JOBS=2`. The tools are
Verilator 5.052, slang, Yosys with `read_slang` and SymbiYosys.

- `make test` builds every `dv/unit/*/sim.f` with Verilator (assertions on)
  and runs it on its fixed seeds from random initial state. The top-level
  tests share one build of `dv/top/sim.f`; each line of `dv/top/tests` names
  a test and its seeds, and the test runs as `top_<name>`. A test listed in
  its folder's `known_fail` is reported apart and does not fail the run. The
  run ends with a line `N passed, N failed`.
- `make test TESTS="fifo top_smoke"` runs a subset.
- `make test-long` runs the top-level tests of `dv/top/tests_long`, which
  are too long for `make ci` (on a loaded machine the mass-cancel walk over
  131,072 live orders took 7 to 11 minutes and the client-ID churn about
  3 minutes), with a time-out of 7,200 s per run.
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
- `make formal` runs every task of every `dv/formal/*/*.sby` as one job,
  with the log and work area of each in `build/formal`. A task fails when
  it reaches its time limit of 1,200 s (`FORMAL_TIMEOUT`) or when SymbiYosys
  ends with any status but PASS, so an undecided proof fails. A task listed
  as `proof/task` in `dv/formal/known_fail` is reported apart. Every proof
  has a cover task that shows its harness reaches the cases the proof is
  about. The proofs, their sizes and depths are in the table of formal
  proofs under Measured results.
- `make coverage` merges the coverage files that every test run writes
  (`make ci` builds every test with `--coverage-line --coverage-user`) and
  checks 90% of lines and 90% of branches for each RTL folder and for the
  whole gate, from the unit and top-level tests together, and every cover
  point of `dv/top/wptr_tb_cover.sv`. It is the COVERAGE stage of
  `make ci`, and its report is `build/coverage/report.txt`. The
  testbench, the checkers and the macro models are not instrumented. A
  line is a point of type `line` in the coverage file (a block of
  statements). A branch is a point of type `branch` (both arms of an `if`
  without `else`, both arms of `?:`) or a `line` point that is an arm of
  an `if`, `else` or `case`. Exclusions, one location and reason a line,
  are in `dv/coverage/exclusions`. A unit or cover point that is below
  target fails the stage unless `dv/coverage/known_low` names it with its
  figure and reason. `make ci COVERAGE=` builds without coverage, and
  then the stage fails. Mutant builds keep coverage on, so that they take
  the objects their change does not touch from ccache.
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
  a large synthesis.
- `make gate-reset` runs that netlist in Icarus on the ASAP7 cell models from
  unknown state. It fails if a ready is not low in the init sweep, or if any
  valid, ready, last, interrupt or AXI response output is unknown in any of
  the 512 cycles after it.
- `make gate-smoke-build` builds the top testbench with the netlist in place
  of the RTL in Verilator, and `make gate-smoke` runs `top_smoke` on it.

Unit tests compile their C++ at `-O1`, one file at a time rather than in
groups (`UNIT_BUILD_FLAGS`), and so does the top build (`BUILD_FLAGS_top`).
Every task of the top-level testbench carries Verilator's `no_inline_task`
metacomment, because Verilator otherwise copies every call of a task into
its caller and the test process grew to one C++ function of about half a
million lines. A new task there needs the metacomment as well, and none of
its arguments or variables may be named after a C++ keyword, which
Verilator refuses in a task it does not inline (`SYMRSVDWORD`). Where
ccache is installed, every build of a run shares one cache in
`build/ccache`, so the Verilator runtime is compiled once and a mutant
build recompiles only the files its change touches. The RAM wrapper test
is built twice, with the macro tiling (`ram`) and with every array
behavioural (`ram_flat`), and both builds are checked against the same
model.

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
  checks (epoch, generation, echo, age), overfill. Every RAM of the unit
  takes its inputs through registered copies, and the pipeline resets only
  its valid and control bits.
- Session order lists: per-session doubly linked lists updated after D with
  forwarding, with a walker read port. The next and prev RAMs take their
  inputs through registered copies, one per group of 16 macros.
- Instrument table, account hierarchy and shadow banks: banked attributes,
  tick tables, limits and kill bits, M9 computed on load, reference prices
  with their sequence point, AXI4 bulk-load slave, commit taken in its own
  request cycle with no lost cycle, and the drain. The attribute, price and
  valid RAMs take their inputs through registered copies, one per group of
  16 macros.
- Position and exposure store: 2 x 32,768 buckets x 4 ways with two-choice
  insertion, open buy, open sell and net position, level open-notional sums,
  every limit checked against headroom for both outcomes of the transaction
  ahead, entries freed when empty. The ways, valid words and level sums take
  their inputs through registered copies, and the stage-21 merge, vote and
  update are formed for both outcomes of the transaction in stage 22.
- Arithmetic: exact 166-bit notional products from radix-4 Booth rows in
  one carry-save tree each, overflow at the 128-bit edge,
  lot and tick divisibility, tick bands, collar and staleness, order
  notional limits, fixed 12-cycle latency.
- Rate limiter: session and account token buckets in virtual-scheduling form,
  with the account state RAM behind registered copies of its inputs.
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
- RAM wrappers: fakeram and fakeregfile tiling with optional registered
  input copies, at most 16 macros per copy, and the read data picked by row
  select modules of one shape, kept as their own hierarchy in synthesis.
- Reference model: the serial machine of the specification, with its own
  self-test, driving the top-level scoreboard.

## Measured results

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Last ingress beat to first output beat, uncontended, accepted and rejected, every exponent from -9 to 0, extreme operands, every type | 28 cycles or fewer, fixed | 26 cycles for every record | `make test TESTS="top_latency top_latency_sweep"` |
| Sequencing to first output beat, every output of every top-level test whose port held nothing older | fixed | 24 cycles | every `top_*` test (scoreboard check) |
| Sustained decisions, 8 ports, 10% same key as the transaction before | 1 per cycle | 1.0000 per cycle over 3,170 cycles, 11.28% same key, no idle cycle with a record waiting, 0.00% venue busy | `make test TESTS=top_line_rate` |
| Orders decided after a KILL write or a link drop | blocked within 4 cycles | every decision equals the model's, which blocks every order decided 2 or more cycles after the event | `make test TESTS=top_kill_pipeline` |
| Live orders with no index-full reject, 131,072 live then 16,384 cycles of churn | 131,072 | 131,072 live, the next new order rejected as order table full, 4,096 slots reused at the right generation, no index-full reject, 149 s | `make test-long` (`top_client_id_churn`) |
| Orders left live after a disconnect of every session over a full table | none | 131,072 steps accepted over 8 walks (about 5 cycles an order), 0 orders left live, 928,000 cycles in 365 s | `make test-long` (`top_mass_walk_full`) |
| Commit between two consecutive orders | no lost cycle | 128 of 128 transaction pairs around the switch in consecutive cycles, first new-bank transaction 2 cycles after the write | `make test TESTS=top_commit_no_gap` |
| Arithmetic latency, every type and operand | fixed | 12 cycles | `make test TESTS=arith` |
| Formal proofs at small sizes, one job per task (table below) | every task passes | 9 proofs and 9 covers pass, 5 unbounded, 2 by k-induction and 2 bounded, longest task 115 s in the ci run | `make formal` (in `.ci/run`) |
| Covered orders left live when a mass-cancel or disconnect request finishes | none | none in any `top_mass_*` test, checked against the model at every fall of busy | `make test TESTS=top_mass_all_links` and the other `top_mass_*` tests |
| Steps next to strategy transactions on one order, seed 1 | each case of the specification occurs | step then cancel 5, cancel then step 3, ending fill then step 4, step on a replace-pending order 46, step then replace 1 | `make test TESTS=top_mass_step_meets_strategy` |
| Steps between two strategy grants while a strategy record waits, every report port busy, seed 1 | at most `ARB_STEP_RUN` (0 counts as 1) | `ARB_STEP_RUN` 0 and 1: 1 step in 400 of 423 gaps, longest gap 18 cycles (bound 18). `ARB_STEP_RUN` 255: 255 steps in one gap of 2,304 cycles (bound 2,304) | `make test TESTS=top_mass_step_run_bound` |
| Strategy transactions whose audit record was dropped on a full ring, at line rate | placed in their sequencing cycle | every written strategy record sequenced in the earliest cycle the arbitration allows, so dropped ones are placed by the same rule | `make test TESTS=top_ring_full_traffic` |
| Read of `FAIL_CLOSED` accepted after a clear's write response | cleared flag | B 3 cycles after the handshake (every other write 1 cycle), every read after B returned 0 on quiet runs, and under traffic none returned 1 before the ring could have filled again | `make test TESTS=top_fail_closed_clear SEEDS="1 2 3 4"` |
| Counters against the testbench's own counts | equal | every counter equal at the end of every top-level test | `make test` (every `top_*` test) |
| Mutants killed | 35 drawn, at most 2 waived | 34 killed, M08 waived as equivalent (see `dv/mutants/mutants.tsv`) | `make mutants` (in `.ci/run`) |
| `.ci/run` on a clean checkout, empty HOME, cold ccache, 8 cores | 30 minutes or less on 8 cores, 90 minutes or less on 2 | 39 min 57 s on 8 cores (237 min 45 s of CPU): lint 29 of 29, test 147 of 147, elab 29 of 29, mutants 35 of 35, formal 18 of 18, coverage passed (run on its own after the run, see the known issues); 2 cores not run | `.ci/run` |
| RTL line and branch coverage, every unit and top-level test of `make ci` | 90% of lines and 90% of branches, per unit and for the gate | gate 626 of 626 lines (100.0%) and 1,345 of 1,349 branches (99.7%) after the exclusions of `dv/coverage/exclusions`, lowest `account` (51 of 53 branches, 96.2%); 189 of 222 cover points hit, the other 33 listed in `dv/coverage/known_low` | `make coverage` (in `.ci/run`) |

The formal proofs run at the sizes given in the table. Each time is that of
the proof task in the `.ci/run` above.

| Proof | Size | Property | Kind | Time |
|---|---|---|---|---|
| `fifo` | 4 x 3 bits | a watched word leaves in order, counts and flags match | unbounded, abc pdr | 5 s |
| `order_free` | 12 slots | a slot is never handed out while allocated, and an empty head refills within its wait | k-induction, depth 2 | 52 s |
| `egress_credit` | gate size | credits, takes and the cancel reserve match a model of the queues | unbounded, abc pdr | 54 s |
| `arbiter/prove` | runs 3 and 2 | grant shape, hold, pause and strategy progress | unbounded, abc pdr | 26 s |
| `arbiter/prove_steps` | runs 3 and 2 | step run bound and class progress | unbounded, abc pdr | 3 s |
| `egress_queue` | 4 ports of 4 records, with their streams | a record pushed for a port leaves that port once and in order, whatever the other ports do | unbounded, abc pdr | 115 s |
| `audit` | 4-record buffer | a sequenced transaction has its drop counted or its record pushed in stage 22 with its own sequence number, never into a full buffer, and sequencer credits are conserved | k-induction, depth 3 | 3 s |
| `audit_writer` | 32-record buffer | a buffered record leaves on W once, after every record buffered before it | bounded, depth 12 | 11 s |
| `mass_cancel` | gate size | a host request for one session, with at most one order in its list, every venue with credit and each step granted within 2 cycles, ends within 34 cycles | bounded, depth 38 | 50 s |

The unit holds still from reset until the one request of the `mass_cancel`
check, so depth 38 covers a request at any time. A bound of 32 cycles fails.
The `audit` and `audit_writer` checks together cover a transaction from its
claim to the ring. The same properties are asserted in the bound checkers of
the audit, egress queue and mass-cancel units, so they also run in the unit
and top-level tests.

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
| `wptr_rate` | 1 | 45,852 | 6,504 um2 | 32 | 573.8 ps | not run |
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

This release moves the RAMs of `wptr_order` (storage, client-ID index and
its valid bits, free list), `wptr_order_links`, `wptr_position` and
`wptr_rate` behind the `INPUT_REGISTER` copies, with their reads presented
one stage earlier, and splits the wrappers' row select into kept modules of
one shape. `make synth-units` was not run again after these changes, so the
linked-gate figures above are from before them, and the rows of
`wptr_order_links`, `wptr_order` and `wptr_position` describe the earlier
RTL. The `wptr_rate` row was measured after its RAM change but before the
row-select change of the wrappers, with the worst path from
`decision_rate_accept_s22` into the D-1 TAT register of the account bucket
(45,470 cells and 616.5 ps before).

The position paths were timed at reduced size on the RTL before this
release (`make synth TOP=wptr_position SYN_PARAMS="BUCKETS 2048"`, 226,044
cells, worst -932.3 ps). The two paths that failed there were restructured,
and the headroom module was timed again on its own.

| Path, reduced size, RTL before this release | Start and end | WC slack, raw |
|---|---|---|
| Stage-21 update loop | `decision_position_accept_s22` to `post_s22` | -391.2 ps |
| Stage-19 headroom, report term | `arith_decision_result_s19` to `u_headroom.headroom_s20` | -932.3 ps |
| Stage-19 headroom, extra notional | `order_position_op_s19` to `headroom_s20` | -536.8 ps |
| Stage-20 vote | accept to `position_decision_vote_s21` | -476.8 ps |
| Worst internal | bucket address to the ways wrapper's bypass | -485.3 ps |

After the change the replace difference, its compare, the extra-notional
clamp and the report term are formed at stage 20 from registers, and
`make synth TOP=wptr_position_headroom` gives +192.2 ps from its inputs
(-512.6 ps before). The stage-21 merge, vote and update are formed for both
outcomes of the transaction in stage 22, so the accept drives only the last
multiplexers, but that change has no timing figure yet.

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
time, for memory, and the second decision run took the time there was.

| Block | Reason |
|---|---|
| `wptr_arith_multiplier` | Skipped. Two multipliers make up most of the 166,340 cells of `wptr_arith`, so each is expected above 50,000 cells, which takes about two hours to route and about 18 GB. It was not synthesized on its own. |
| `wptr_arith_limits`, `wptr_audit`, `wptr_csr`, `wptr_bank`, `wptr_arbiter`, `wptr_sequencer`, `wptr_ingress_port` | Not started. |

An earlier `make pnr TOP=wptr_sequencer`, before its hash was restructured
and before resets were timed, routed with 42.2 ps setup slack at WC, 2.3 ps
hold slack at BC and no DRC violation.

### Gate-level simulation

Neither gate-level check has run, because `make gate-netlist` was not run.
Icarus simulated the 30,000-cell decision netlist at about 41 cycles a
second, so the about 4,600 cycles of the reset check on the whole gate are
expected to take about 50 minutes.

The top testbench does not compile in Icarus, which has no unpacked
structs, so `make gate-smoke` uses Verilator, which reads the UDPs of the
cell models. Verilator starts from random rather than unknown state, so the
unknown-output check stays with Icarus.

## Known issues

- Timing of the whole gate is not closed. The RAMs of `wptr_order`,
  `wptr_order_links`, `wptr_position` and `wptr_rate` now take their inputs
  through the wrappers' `INPUT_REGISTER` copies, but `make synth-units` and
  `make synth` of `wptr_order_links`, `wptr_order` and `wptr_position` were
  not run on the new RTL, so none of those units has a figure after the
  change and the linked gate has none either. Before it,
  `wptr_order_links` failed by -40,199.6 ps raw on one gate that drove
  2,049 macro address pins. The chain from `wptr_order` through the decision
  operands into `wptr_arith`, and the flat `make synth TOP=wptr_top`, were
  not timed.
- Fanout that is expected to fail the raw figure at full size, none of it
  timed yet:
  - The stage-3 order storage address comes from the index compare through
    gates, not from a flop, and drives about 768 input-register copies per
    address bit.
  - In `wptr_position` each bucket address bit drives about 256 copy flops,
    and the registered accept of the decision drives about 1,400 multiplexer
    selects of the two-outcome stage 21.
  - The session-list next-RAM read address is a multiplexer of unit inputs
    that feeds 128 copy flops.
  - Without `INPUT_REGISTER` each 16-bit slice of a wrapper now has its own
    copy of the row-select register, which adds flops.
- Whether `make synth` of `wptr_order` (15,424 macros) and `wptr_position`
  (8,308 macros) now finishes is not known. The row select in kept modules
  of one shape took the synthesis of one 65,536 x 40 1R1W RAM from 8 min
  28 s to 2 min 10 s in Yosys (`make synth TOP=wptr_ram_1r1w
  SYN_PARAMS="DEPTH 65536 WIDTH 40"`), but neither unit was run again.
- The flops of `wptr_order` rose from 37,553 to 135,989 bits (Yosys
  `synth -run begin:fine` at full size, flop Q widths summed, at the commit
  before the last change of the unit). The RAM input copies add 88,290 bits.
  The pipeline's own flops rose from 28,626 to 38,601, because registers
  with their own enables are no longer merged with identical copies, and
  the last change, which reads the young-order and forward windows from the
  track registers, was not counted. Bits with an asynchronous reset fell
  from 28,945 to 275.
- The buffered estimate takes every wire as zero and adds buffers that are
  not driven by timing, so it is optimistic for the macro nets and slightly
  pessimistic elsewhere (arith loses 163 ps against its raw figure).
- The order and position unit tests print how often two transactions met
  at each forwarding distance but do not fail when a distance is never hit,
  and the position test counts only repeats of the previous key. The
  order, position, order_links and mass_cancel unit tests build their RAMs
  flat, so the macro bypass at the distances where a write meets a read in
  the same cycle is checked only by the RAM wrapper test.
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
- `make ci` takes 40 minutes on 8 cores, against its aim of 30, and was not
  run on 2 cores, so the 90-minute target for a 2-core machine is not
  measured. The longest jobs are `make elab` of `wptr_top` (2,388 s) and of
  `wptr_order` (2,213 s), almost all of it in the combinational-loop search
  of Yosys's `check` pass on the flattened netlist. `wptr_order` alone took
  297 s before the row select of the RAM wrappers was split into kept
  modules, and the two runs are single jobs that bound the whole stage, so
  on 2 cores ci is expected to run past 90 minutes. The ci run, with its
  238 minutes of CPU time, is in the table under Measured results.
- In the `.ci/run` of the Measured results the COVERAGE stage reported a
  missing result, because the ci rule was read before the coverage result
  was named and so did not wait for it. The rule is fixed, and the coverage
  check was then run on its own in that checkout
  (`make build/coverage/coverage.result`, which ran the 147 test runs again
  in 2 min 20 s and passed). The whole `.ci/run` was not repeated with the
  fix.
- Verilator's manual warns that it cannot schedule the signals that a task
  it does not inline reads or writes outside itself (`IMPURE`), so such a
  simulation may differ from other simulators. Every task of the top-level
  testbench is built that way, with the warning off. No ordering fault has
  been seen, but no other simulator has been run on the top-level tests to
  compare.
- No proof covers the client-ID index (no two live entries holding one
  session and client order ID). `wptr_order_index` takes its sizes from the
  order package, so a proof needs its full 2 x 16,384 x 8 entries or an
  abstraction of its RAMs, and the property also rests on the young-order
  matches of `wptr_order`. It was not written.
- The audit writer compares the buffered records with a burst limit of up
  to 32 records cut to the width of the buffer count, so with a buffer of
  fewer than 32 records it plans bursts that the buffer does not hold. The
  gate uses 64 records. Its proof therefore runs at 32 records, where abc
  pdr did not finish in 30 minutes, so it is a bounded check to depth 12
  only.
- The mass-cancel bound is proved for one scenario only (one host request
  for one session, at most one order in the list, steps granted within 2
  cycles). Longer lists, all-session requests and disconnects have no bound
  proved, and abc pdr did not finish on the scenario in 600 s.
- 33 cover points of `dv/top/wptr_tb_cover.sv` are never hit by the tests
  of `make ci` and are listed with their reasons in
  `dv/coverage/known_low`. Most are report checks (epoch, echo and
  unexpected reports, stale handles) that the venue model never sends, and
  replace or cancel outcomes (gate closed, stale reference, overflow,
  position, group and firm limits, venue busy) that no test drives. The
  others are an order table full (reached only in `make test-long`), two
  reports or a fill and a replace on one order one or two cycles apart, a
  fill right after its step, a refused `MASS_CANCEL` write, a table-1 index
  bucket full, and resets during a report-port 1 transfer and an audit write
  response.
- Verilator 5.052 never counts an `if` or `case` arm that returns from a
  function, and it cannot count a constant function, which runs only during
  elaboration. These points are in `dv/coverage/exclusions`.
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
