# Cuyuni-WS

Cuyuni-WS is the issue stage of one shader-core sub-partition of a compute
GPU, written in SystemVerilog. It holds 16 warps of 32 threads, a 64 KB
register file in four single-port banks with write buffers, eight operand
collectors and per-warp scoreboards, and it handles SIMT divergence. It issues
one warp micro-op per cycle and dispatches it with 32 lanes of operands to the
ALU, FMA, SFU and LSU ports. The target is 400 MHz on ASAP7. The front end,
the execution units and memory sit outside the block.

```
   front end <-------------------------------------+ events
       |                                           |
       | fill  +--------------+                    |
       +------>| uop buffers  |                    |
               | 2 per warp   |                    |
               +------+-------+                    |
                      v                            |
 +------------+ +--------------+            +------+------+    +--------------+
 | scoreboard |<| scheduler    |----------->| warp table  |<---| divergence   |
 | 8 per warp | | GTO or LRR   |            | CTA barrier |    | unit         |
 +------------+ +------+-------+            +------^------+    +------^-------+
                       | issue                     |                  |
                       v                           |                  |
 +-----------------+  +--------------+      +------+------+           |
 | bank arbiter    |->| 8 operand    |      | APB4        |<-- APB4   |
 | 4 RF banks with |  | collectors   |      | registers   |           |
 | write buffers   |  +------+-------+      +-------------+           |
 +--------^--------+         v                                        |
          |           +--------------+       control micro-ops        |
          |           | dispatch     |--------------------------------+
          |           +------+-------+
   +------+-------+          |
   | writeback    |          v
   +------^-------+    ALU   FMA   SFU   LSU
          |             |     |     |     |
          +-------------+-----+-----+-----+ results
```

## Features

| Feature | Status |
|---|---|
| Two-entry micro-op buffer per warp, fill with per-warp ready | Working |
| Warp launch with refusal checks, exit and precise faults, CTA barrier | Working |
| Greedy-then-oldest and loose round-robin scheduling, chosen at run time | Working |
| Scoreboard of eight entries per warp for RAW, WAW and pending reads | Working |
| Four register-file banks of 128 rows of 1,024 bits with four-entry write buffers | Working |
| Eight operand collectors with a bank arbiter, oldest-ready dispatch and operand reuse | Working |
| Writeback with booked slots for ALU and FMA and a queue for SFU and LSU | Working |
| Stack build: 8-deep reconvergence stack per warp, precise faults | Working |
| Barrier build: 16 convergence barriers per warp, one thread group at a time | Not built yet |
| APB4 registers for policy, launch, fault status and stall counters | Working |

"Working" means that the feature is exercised by the unit and top-level
tests of `make test`, which all pass. The ports and registers are specified in
the Cuyuni-WS interface specification, and the units in the Cuyuni-WS
microarchitecture. Both sit in `doc/` with the design review and the
verification plan.

## Build and test

```
make ci
```

`make ci` is the command that CI runs (through `.ci/run`). It runs these
targets and reports every failure before it stops:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the stack build at the full, layout and proof sizes. Every waiver is in the `Makefile` with its reason. |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops and undriven or multiply driven nets. |
| `make test` | Builds and runs the unit testbenches and every top-level test listed in `dv/tests/tests.txt` under Verilator, runs a short subset again under the simulator, and prints `N passed, N failed`. |
| `make formal` | SymbiYosys proofs at the proof size, each by induction or to a stated depth. |
| `make mutants` | Runs the 30 planted one-line RTL faults of `mutants/mutants.tsv` (deliberate test bugs, applied to copies only) against their tests. |
| `make coverage` | Line and branch coverage of the RTL under Verilator over all tests, with the exclusions of `coverage/exclusions.txt`, and the test plan's cover points. |

Tests listed in `dv/tests/known_issues.txt` still run. Their failures are
reported as known issues and do not fail `make test`. Any other failure, a
missing file, a build error, or finding no test fails it. Build output goes to
`build/`.

`make synth` synthesizes and times the full size. `make pnr` lays out the
whole block at the layout size, `make equivalence` proves the synthesized
netlists equal to the RTL, and `make gatesim` runs the netlist in the
simulator. These run outside CI. The tools, their versions and the step each one runs are
listed in [tools/README.rst](tools/README.rst).

The layout runs at 8 warps and 16 lanes from the same configuration as the
full size, selected by the define `CWS_SIZE_LAYOUT`. The formal proofs run at
4 warps, 4 lanes, 2 banks and 2 collectors (`CWS_SIZE_PROOF`).

## Directory layout

| Path | Content |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists (`cws_stack.f` for the stack build, `cws_macros.f` for the ASAP7 RAM macro models) |
| `dv/tb/` | Top-level testbench |
| `dv/model/` | Transaction-level SIMT reference model |
| `dv/unit/` | Unit testbenches, one folder each with its `files.f` |
| `dv/tests/` | Test list, and `known_issues.txt` for failing tests that do not fail CI (none at present). The tests build their programs in the testbench, so no input files are kept |
| `formal/` | Formal proofs at the proof size and their checkers for simulation |
| `mutants/` | Mutant table, draw script, runner and waivers |
| `coverage/` | Coverage target, its exclusions and its report script |
| `doc/` | Interface specification, architecture, design review and verification plan |
| `syn/` | Constraints and layout configuration |
| `sw/` | Register header |
| `tools/` | Tool commands and options, and their versions |

## Measured results

| Result | Target | Measured | Measured by |
|---|---|---|---|
| Sustained issue rate, independent two-source ALU work, 16 warps, 20,000 cycles | at least 0.92 per cycle | 1.000 | `make test` (`perf_alu`) |
| Sustained issue rate, all-FMA work, 16 warps, 20,000 cycles | at least 0.80 per cycle | 0.995 | `make test` (`perf_fma`) |
| Issue to dispatch with no conflict | 3 cycles | 3 cycles for every one of 1,816 dispatches | `make test` (`perf_latency`) |
| Per-warp issue counts and active masks on divergent kernels against the model | exact match | exact in every test | `make test` |
| Issue rate, mixed ALU and FMA work | none | 0.898 | `make test` (`perf_mixed_alu_fma`) |
| Line and branch coverage of the RTL | 90% each | 99.6% of lines, 99.4% of branches | `make coverage` |
| Formal proofs at the proof size | all pass | 8 of 8 (6 by induction, 2 bounded at depth 11) | `make formal` |
| Mutants, of 30 | each caught or proved equivalent, at most two waived | 29 caught, 1 waived as equivalent | `make mutants` |
| Full-size synthesis, worst setup slack at 400 MHz, slow corner | 0 or more | +127 ps, 422,350 cells | `make synth` |
| Layout at 8 warps and 16 lanes, whole block: routed nets, router DRC | all routed, 0 violations | 398,817 of 398,817 routed, 0 violations | `make pnr` |
| Layout setup slack, slow (WC) and fast (BC) corners | 0 or more | +194.6 ps and +842.5 ps | `make pnr` |
| Layout hold slack, slow (WC) and fast (BC) corners | 0 or more | -49.5 ps and -63.1 ps (missed) | `make pnr` |
| Synthesized netlists equal to the RTL, layout and full size | proved | both proved equivalent | `make equivalence` |
| Synthesized netlist runs a top-level test, and leaves reset from unknown state with every control output known | pass | both pass at the layout size | `make gatesim` |

## Known issues

- The barrier build is not available yet. Elaborating it stops with a
  message, and `make lint` and `make elab` say that it was not checked.
- The layout misses hold at both corners (`make pnr`: -49.5 ps at WC and
  -63.1 ps at BC). The 100 ps clock uncertainty of the synthesis constraints
  also applies to hold after the clock tree is built, and the input minimum
  delays carry no model of the neighbouring blocks' clock latency. Hold repair
  stopped at the router's buffer limit. Setup, routing and DRC are clean.
- Synthesis at the layout size gives about 227,000 cells, twice the
  architecture's estimate. The router still takes the whole block at that
  size, so the layout is not split.
- The synthesis timing uses estimated wires and an ideal clock. Hold is
  timed only in the layout.
- Mixed ALU and FMA code can lose writeback slots when a 6-cycle booking
  blocks a later 4-cycle one. Neither throughput target mixes the two.
- One warp alone issues about 0.44 micro-ops per cycle, because its
  two-entry buffer does not take a fill while both entries are full.
- FAULT_COUNT saturation and the wrap of the 32-bit counters are not tested.
- The stall cause 5 (pipeline) is bounded but not pinned by a test.
- The event-channel test cannot force 14 barrier releases, a fault and a
  branch resolution into one cycle from the ports. It gets them pending
  together, and the warp table's assertions check that no event is lost.
