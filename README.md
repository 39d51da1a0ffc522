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
| Two-entry micro-op buffer per warp, fill with per-warp ready | Not yet tested |
| Warp launch, exit and faults, CTA barrier | Not yet tested |
| Greedy-then-oldest and loose round-robin scheduling, chosen at run time | Not yet tested |
| Scoreboard of eight entries per warp for RAW, WAW and pending reads | Not yet tested |
| Four register-file banks of 128 rows of 1,024 bits with four-entry write buffers | Not yet tested |
| Eight operand collectors with a bank arbiter, oldest-ready dispatch and operand reuse | Not yet tested |
| Writeback with booked slots for ALU and FMA and a queue for SFU and LSU | Not yet tested |
| Stack build: 8-deep reconvergence stack per warp, precise faults | Not yet tested |
| Barrier build: 16 convergence barriers per warp, one thread group at a time | Not built yet |
| APB4 registers for policy, launch, fault status and stall counters | Not yet tested |

The ports and registers are specified in the Cuyuni-WS interface
specification, and the units in the Cuyuni-WS microarchitecture. Both sit in
`doc/` with the design review and the verification plan.

## Build and test

```
make ci
```

`make ci` is the command that CI runs (through `.ci/run`). It runs three
targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the stack build at the full, layout and proof sizes. Every waiver is in the `Makefile` with its reason. |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops and undriven or multiply driven nets. |
| `make test` | Builds and runs every unit testbench and every top-level test listed in `dv/tests/tests.txt` under Verilator, runs a short subset again under the simulator, and prints `N passed, N failed`. |

Tests listed in `dv/tests/known_issues.txt` still run. Their failures are
reported as known issues and do not fail `make test`. Any other failure, a
missing file, a build error, or finding no test fails it. Build output goes to
`build/`.

The tools, their versions and the step each one runs are listed in
[tools/README.rst](tools/README.rst).

The layout (`make pnr`) runs at 8 warps and 16 lanes from the same
configuration as the full size, selected by the define `CWS_SIZE_LAYOUT`. The
formal proofs run at 4 warps, 4 lanes, 2 banks and 2 collectors
(`CWS_SIZE_PROOF`). Synthesis times the full size (`make synth`).

## Directory layout

| Path | Content |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists (`cws_stack.f` for the stack build, `cws_macros.f` for the ASAP7 RAM macro models) |
| `dv/tb/` | Top-level testbench |
| `dv/model/` | Transaction-level SIMT reference model |
| `dv/unit/` | Unit testbenches, one folder each with its `files.f` |
| `dv/tests/` | Test list, known issues, and test inputs (`cases/` for our own, `fixtures/` for inputs taken from elsewhere) |
| `doc/` | Interface specification, architecture, design review and verification plan |
| `syn/` | Constraints and layout configuration |
| `sw/` | Register header |
| `tools/` | Tool commands and options, and their versions |

## Measured results

| Result | Target | Measured | Measured by |
|---|---|---|---|
| Sustained issue rate, independent two-source ALU work, 16 warps, 20,000 cycles | at least 0.92 per cycle | not yet measured | `make test` |
| Sustained issue rate, all-FMA work, 16 warps, 20,000 cycles | at least 0.80 per cycle | not yet measured | `make test` |
| Issue to dispatch with no conflict | 3 cycles | not yet measured | `make test` |
| Per-warp issue counts and active masks on divergent kernels against the model | exact match | not yet measured | `make test` |
| Line and branch coverage | 90% | not yet measured | `make coverage` |
| Formal proofs at the proof size | all pass | not yet measured | `make formal` |
| Mutants, of 30 | each caught or proved equivalent, at most two waived | not yet measured | `make mutants` |
| Full-size synthesis, worst setup slack at 400 MHz | 0 or more | not yet measured | `make synth` |
| Layout at 8 warps and 16 lanes, routed, DRC, setup and hold slack at both corners | clean | not yet measured | `make pnr` |

## Known issues

- The barrier build is not available yet. Elaborating it stops with a
  message, and `make lint` and `make elab` say that it was not checked.
- Synthesis timing, layout, coverage, formal proofs and mutants have not been
  run. Their targets (`make synth`, `make pnr`, `make coverage`,
  `make formal`, `make mutants`) are not written yet.
- Mixed ALU and FMA code can lose writeback slots when a 6-cycle booking
  blocks a later 4-cycle one. Neither throughput target mixes the two.
