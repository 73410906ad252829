# Warpath-PTR

Warpath-PTR is an inline pre-trade risk gate in SystemVerilog. It checks 8
strategy order streams against 65,536 instruments, 4,096 accounts in an
account, group and firm hierarchy, and 131,072 live orders, and decides one
order or execution report per cycle at a fixed latency of 26 cycles, in one
clock domain at 384 MHz on ASAP7.

```
 strategy x8 ──► ingress ─┐                                  ┌─► venue x8
 reports  x8 ──► ports  ──┤► arbiter ► sequencer ► table reads ► E ► arithmetic ► D-1 ► D ──► egress ─┤
 host query/steps ────────┘                 │      instrument     order view   notional   votes   decide └─► responses x8
                                            │      account        young match  tick, lot  order
 feed ► reference prices                    │      index, orders  report       collar     position
 AXI4 load ► shadow banks ─ commit ─────────┘                     effects      staleness  egress credits
 AXI4-Lite ► registers, kill, query                                                          │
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
| `rtl/wptr.f` | Shipped file list |
| `dv/unit/<name>` | Unit testbenches (`sim.f`, optional `seeds`) |
| `dv/model`, `dv/top` | Reference model and top-level testbench parts |
| `dv/mutants` | Deliberate test bugs (mutant table) |
| `doc` | Specification, architecture, design review |
| `sw` | Register header |

## Build and test

The test command is `make ci`, which runs `make lint`, `make test` and
`make elab`. `.ci/run` checks the tools and calls it. The tools are
Verilator 5.052, slang and Yosys with `read_slang`.

- `make test` builds every `dv/unit/*/sim.f` with Verilator (assertions on)
  and runs it on its fixed seeds from random initial state. It ends with a
  line `N passed, N failed`.
- `make test TESTS="fifo ram"` runs a subset.
- `make lint` runs `verilator --lint-only -Wall` and slang on every top in
  `LINT_TOPS`. Waivers are in `rtl/lint_waivers.vlt` with their reasons.
- `make elab` reads the design into Yosys and fails on any latch,
  combinational loop, undriven or multiply driven net.
- `make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of
  the tree and runs the test named in that row.

## Features as built

Each unit below is built at its final microarchitecture and passes its own
self-checking testbench (`make test`) with assertions on, from random
initial state, on fixed seeds. The units are not yet connected in a top
level, so nothing below has run end to end.

- Ingress: 16 record assemblers with malformed-record detection and
  response-slot credits, report-first arbitration with a programmable run
  bound and a two-cycle strategy-port cooldown, sequencer with sequence
  number, cycle and PTP stamps, bank bit and CRC-32C key hashes, init counter.
- Instrument table: two banks of 65,536 attributes and 256 tick tables, M9
  computed on load, reference prices with the feed sequence point.
- Account hierarchy: banked account, group and firm limits, kill bits.
- Shadow banks: AXI4 bulk-load slave with whole-entry writes, readback,
  SLVERR and DECERR rules, commit with its drain.
- Arithmetic: exact 166-bit notional trees, overflow at the 128-bit edge,
  lot and tick divisibility, tick bands, collar and staleness, order
  notional limits, fixed 12-cycle latency.
- Decision: operands, vote selection by the accept of the transaction ahead,
  reason priority, kill, links and gate closed at their sequence points.
- Egress: 32-record venue FIFOs with credits, the cancel reserve and the
  venue-busy vote, 8-record response FIFOs, record formatting.
- Audit logger: ring claims at sequencing, drop and fail-closed on a full
  ring, low-water mark, 512-bit AXI4 writer with bursts inside 4 KiB.
- Control registers: the register map except the parts not built, the
  exposure query and the interrupt.
- Session order lists: per-session doubly linked lists with forwarding, for
  the mass-cancel walker.
- Rate limiter: session and account token buckets in virtual-scheduling form,
  both outcomes of the transaction ahead at D-1, same key back to back.
- Reference model: the serial machine of the specification, with its own
  self-test of directed scenarios.

Unit testbenches of units with large tables define `WPTR_SIM_FLAT_RAM`, which
keeps every RAM behavioural in simulation. The macro tiling of the RAM
wrappers is tested by the `ram` test.

## Measured results

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Last ingress beat to stage 0, uncontended | 2 cycles (plan) | 2 cycles | `make test TESTS=ingress_chain` |
| Arithmetic latency, every type and operand | fixed | 12 cycles | `make test TESTS=arith` |
| Mutants killed | 30 drawn, at most 2 waived | see `dv/mutants/mutants.tsv` | `make mutants` |

Synthesis of single units before placement (`make synth TOP=<unit>`, ASAP7,
2,604 ps clock, 30% input and output delays, ideal clock, no wire load):

| Unit | Cells | Worst setup slack, WC |
|---|---|---|
| `wptr_arbiter` | 7,902 | 640.9 ps |
| `wptr_sequencer` | 4,022 | 19.9 ps |
| `wptr_ingress_port` | 6,518 | 1,022.4 ps |
| `wptr_egress` | 199,825 | 736.3 ps |
| `wptr_audit` | 14,079 | 1,021.5 ps |
| `wptr_arith` | 219,705 | 907.4 ps |

`make pnr TOP=wptr_sequencer` routed with 42.2 ps setup slack at WC, 2.3 ps
hold slack at BC and no DRC violation. The other units were not placed.

The latency of 26 cycles from last ingress beat to first egress beat, the
throughput of one transaction per cycle, the kill bound and the commit
without a lost cycle are targets of the top level and have not been
measured yet.

## Known issues

- Not built yet: live-order table (client-ID index, order storage, free
  list, stage E), position and exposure store, mass cancel and
  cancel-on-disconnect, counters, and the top level `wptr_top`.
- The top-level testbench in `dv/top` compiles but has never run, because
  there is no top level. Its test plan is `dv/top/test_plan.rst`.
- No latency, throughput or kill-timing figure of the whole gate exists.
- Coverage and formal targets do not exist yet. `make synth` has run on six
  units only, not on the whole design. The sequencer's CRC-32C index hash is
  a chain of about 29 XOR gates with 19.9 ps of setup slack before placement,
  and should be rebalanced or registered. Hold slack before clock-tree
  synthesis is -10 ps on input ports wired straight to flops, because the
  minimum input delay is 0.
- `MASS_CANCEL`, `MASS_CANCEL_STATUS` and `COUNTER[n]` answer SLVERR until
  their parts are built.
- Every RAM larger than 4,096 bits is tiled from fakeram and fakeregfile
  macros. The 131,072-deep 1R1W arrays take 1,024 register-file macros each,
  which is not a layout anyone would tape out. A full-size layout needs a
  real memory compiler.
- The audit writer sends each record in its own half-filled beat when the
  memory is always ready. This keeps full rate but uses twice the write
  bandwidth the ring needs.
- A kill index beyond its level's table changes nothing, and a fourth commit
  request while three are pending is dropped.
