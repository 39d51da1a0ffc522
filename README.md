# Cuyuni-WS

Cuyuni-WS is the issue stage of one shader-core sub-partition of a compute
GPU, written in SystemVerilog. It holds 16 warps of 32 threads, a 64 KB
register file in four single-port banks with write buffers, eight operand
collectors and per-warp scoreboards, and it handles SIMT divergence. It issues
one warp micro-op per cycle and dispatches it with 32 lanes of operands to the
ALU, FMA, SFU, LSU and MMA ports. The target is 400 MHz on ASAP7. The front end,
the execution units and memory sit outside the block.

The repository is at release 1.1. The issue stage's ID register reads
`0x43575311`, the load-store unit's `0x43574C11` and the
matrix-multiply-accumulate unit's `0x43574D11`. Release 1.1 holds:

- the issue stage in both divergence builds, now with a fifth execution port
  for the MMA unit, collector caps for the variable-latency ports, a register
  read counter, and in the barrier build a divergence unit that overlaps the
  regroups of different warps;
- the load-store unit, unchanged since its first release but for its ID;
- the matrix-multiply-accumulate unit, new in this release;
- for each block its proofs, tests, mutants, coverage, and synthesis,
  layout, equivalence and gate-level figures, all listed below with the
  make target that measured them.

Since release 1.1 the issue stage holds a control micro-op at issue, not in
a collector, while its warp has an SFU, LSU or MMA micro-op in a collector
or, for a BAR (and an EXIT in the barrier build), LSU results outstanding,
so that stores behind a refusing port or slow memory no longer fill every
collector. Two timing repairs followed. The bank arbiter registers its
oldest-first compare a cycle ahead and grants each collector by its own
bit, and the APB block decodes the address into select registers and keeps
its counters' read values in registers. Nothing changed at the ports but
two cases the interface specification now states: an access phase with
no setup phase before it ends with `PSLVERR`, and a transfer set up or
held in reset completes in the first cycle after reset. The ID register is
unchanged. The figures below were measured on this tree.

The release misses some of its targets, among them the 10% setup margin of
the load-store unit's full-size synthesis, so plain `make synth` fails (see
Known issues).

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
   +------^-------+    ALU   FMA   SFU   LSU   MMA
          |             |     |     |     |     |
          +-------------+-----+-----+-----+-----+ results
```

The repository also holds the first companion block, the load-store unit
`cws_lsu`. It takes the issue stage's LSU port, coalesces global accesses
into 128-byte line requests against a 32 KB four-way L1 with 16 MSHRs,
serves shared memory from `NUM_LANES` banks with conflict replay, and returns
one result per micro-op on the issue stage's LSU result port. It builds and
runs alone from `rtl/cws_lsu.f`.

The second companion block is the matrix-multiply-accumulate unit
`cws_mma`, which takes the issue stage's fifth execution port. Each micro-op brings an A fragment, a B fragment and an
accumulator slice C as three register rows, and the unit returns the slice
D of D = A x B + C, with 8-bit products and 32-bit sums that wrap or
saturate. A dot-product array half as wide as the row runs each micro-op in
two passes on consecutive cycles, so the unit takes one micro-op every two
cycles. Results leave in acceptance order through a four-entry FIFO whose
slot is taken before the array starts, so nothing after the first stage ever
stalls. It builds and runs alone from `rtl/cws_mma.f`.

```
 MMA request port                                      APB4
        |                                                |
        v                                                v
 +----------------+ M0  +--------------+          +-------------+
 | cws_mma_accept |---->| cws_mma_seq  |          | cws_mma_    |
 | skid buffer,   |     | two passes,  |          | apb_regs    |
 | opcode decode  |     | gather,      |          | errors,     |
 +----------------+     | credits      |          | counters    |
                        +------+-------+          +------^------+
                               | M1                      |
                               v                         |
                 +---------------------------+           |
                 | NUM_LANES / 2 x           |           |
                 | cws_mma_dot: 16 products, |           |
                 | add of C, wrap or clamp   |           |
                 +-------------+-------------+           |
                               | M2-M3                   |
                               v                         |
                 +---------------------------+   error   |
                 | cws_mma_result: join,     |-----------+
                 | four-entry FIFO           |----> results
                 +---------------------------+
```

```
 issue stage LSU port                                      APB4
        |                                                    |
        v                                                    v
 +--------------+  A0-A1   +-----------------+        +-------------+
 | cws_lsu_agu  |--------->| pending micro-op|        | cws_lsu_    |
 | accept, skid,|  header, | table (pmt)     |------->| apb_regs    |
 | address add, |  faults  | lanes, errors,  |  error | config,     |
 | checks       |          | completion FIFO |  event | counters    |
 +------+-------+          +--------^----+---+        +-------------+
        | A2                        |    |
   +----+-------------+             |    +----> results to the issue stage
   v                  v             | A5 lane extract
 +-----------+  +-----------+       |
 | coalesce  |  | shared    |-------+
 | one line  |  | banks,    |       |
 | a cycle   |  | conflict  |       |
 +-----+-----+  | replay    |       |
       | skid   +-----------+       |
       v A3-A4                      |
 +----------------------------+     |
 | cws_lsu_l1: tags, p-LRU,   |-----+
 | 16 MSHRs x 4 targets, fill |
 | buffer, 4 data macros      |
 +-------------+--------------+
        misses |  ^ fills (write acknowledges go to the table)
       stores  v  |
 +----------------------------+
 | cws_lsu_memq: request      |<---> memory side (line reads and writes)
 | queue, response decode     |
 +----------------------------+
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
| Writeback with booked slots for ALU and FMA and a queue for SFU, LSU and MMA results with a rotating priority | Working |
| Stack build: 8-deep reconvergence stack per warp, precise faults | Working |
| Barrier build: 16 convergence barriers per warp, a pc per thread, one thread group at a time, rotation after 64 issue slots | Working |
| Barrier build: regroups of different warps overlap in a four-stage pipeline, one request a cycle | Working |
| APB4 registers for policy, launch, fault status, stall counters and register reads | Working |
| SFU, LSU and MMA outstanding limit of 63 micro-ops per warp each, held at issue | Working |
| Load-store unit: accept path with PMT allocation, per-lane address add and checks (`cws_lsu_agu`) | Working |
| Load-store unit: global split, one line access per cycle (`cws_lsu_coalesce`) | Working |
| Load-store unit: shared memory, per-bank word pick with broadcast, conflict replay, sub-word read-modify-write (`cws_lsu_shared`) | Working |
| Load-store unit: L1 with tags, pseudo-LRU, 16 MSHRs of 4 targets, fill buffer, write-through stores (`cws_lsu_l1`) | Working |
| Load-store unit: memory request queue and response decode (`cws_lsu_memq`) | Working |
| Load-store unit: pending micro-op table, completion FIFO, result port and error event (`cws_lsu_pmt`) | Working |
| Load-store unit: APB4 registers for configuration, invalidate, errors and counters (`cws_lsu_apb_regs`) | Working |
| MMA unit: request port with a two-entry skid buffer and opcode decode (`cws_mma_accept`) | Working |
| MMA unit: two passes a micro-op on back-to-back cycles, operand gather, result credits taken before M1 (`cws_mma_seq`) | Working |
| MMA unit: dot-product lanes with exact 9 x 9 products, add of C, wrap or saturate (`cws_mma_dot`) | Working |
| MMA unit: join of the two halves, four-entry result FIFO, result port and error event (`cws_mma_result`) | Working |
| MMA unit: APB4 registers for errors and counters (`cws_mma_apb_regs`) | Working |
| MMA port on the issue stage: whole register rows, disabled sources as zeros | Working |
| Collector caps: at most 4 collectors for one of SFU, LSU and MMA, 6 for the three together, held at issue | Working |
| Control micro-ops wait at issue, not in a collector, for their warp's SFU, LSU and MMA micro-ops and, as a BAR, for its LSU results | Working |

"Working" means that the feature is exercised by the unit and top-level
tests of `make test`, which pass except for the tests listed in
`dv/tests/known_issues.txt`. The ports and registers are specified in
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
| `make lint` | Verilator `-Wall` and slang on both builds and the load-store unit at the full, layout and proof sizes, and on the MMA unit at the full and layout sizes (it is defined at 32 and 16 lanes only). Every waiver is in the `Makefile` with its reason. |
| `make elab` | Synthesis reads both builds and both companion units at the full size, with and without the ASAP7 macros, and at the layout size, and refuses latches, combinational loops and undriven or multiply driven nets. |
| `make test` | `dv/run_tests.sh` builds every testbench once, with coverage counting: the unit testbenches, the top-level testbench of each build, the load-store unit's standalone testbench at the full and proof sizes and the MMA unit's at the full and layout sizes, each with the unit's proof checkers bound in, and the attached build of the issue stage's testbench, with the load-store and MMA units and their proof checkers on its LSU and MMA ports (both divergence builds). It runs every test of `dv/tests/tests.txt` (stack build), `dv/tests/tests_barrier.txt` (barrier build), `dv/lsu/tests*.txt`, `dv/mma/tests*.txt` and `dv/attach/tests_*.txt`, runs a short subset again under the simulator, and prints `N passed, N failed` over everything. |
| `make formal` | SymbiYosys proofs of the issue stage and the load-store unit at the proof size, and of the MMA unit at 16 lanes, each by induction or to a stated depth, including the read-order proof. |
| `make mutants` | Runs the planted one-line RTL faults of `mutants/mutants.tsv` (deliberate test bugs, applied to copies only) against their tests. |
| `make coverage` | Line and branch coverage of each build's RTL from the data that `make test` leaves, with the exclusions of `coverage/exclusions*.txt`, and the test plan's cover points. It runs `make test` first when there is no data. |

`make test` keeps every core busy (`TEST_JOBS`, the core count by default).
Each Verilator build takes up to four of them for its compile jobs
(`BUILD_JOBS`), so eight cores build two models at once and two cores one
at a time. The runner also starts no more builds at once than one for each
10 GB of memory, because the build of a top-level model peaks at about
9 GB with four jobs (the stack build's testbench, built as `make test`
builds it). It starts the large testbench builds first, as they
are listed in `dv/run_tests.sh`, then the random, long and perf runs of
each built testbench, then the unit testbench builds and the other runs.

The builds take most of the time, and the runs little: the whole stack
list runs in about 250 s of processor time. Three settings keep the builds
short. The models' fast path is compiled with `-Og` in place of
Verilator's `-Os`, which cuts its compile time by about 40% for about 12%
more run time. Each generated C++ file is compiled by itself
(`--output-groups 0`). Verilator would otherwise join them into one file a
compile job, and the largest joined file of a top-level model then
compiles alone for most of the build while the other jobs have nothing
left. Built with two jobs as `make test` builds it, the attached stack
testbench with joined files took 15 minutes with one job idle for most of
them, and 18 minutes of processor time. Compiled file by file, its largest
file takes 25 s and all of them about 12 minutes of processor time. The
attached builds count no coverage, because the coverage report reads only
the other builds' runs. These builds were timed by hand on a loaded
eight-core machine, so the figures are rough.

Tests listed in `dv/tests/known_issues.txt` still run. Their failures are
reported as known issues and do not fail `make test`. Any other failure, a
missing file, a build error, or finding no test fails it. Build output goes to
`build/`.

`make synth` synthesizes and times every block at the full size in turn:
the issue stage's stack build, its barrier build, the load-store unit and
the matrix-multiply-accumulate unit. It runs all four even when one fails,
ends with one line a block giving its worst setup slack and verdict, and
fails if any block keeps less than 250 ps of setup slack. `make pnr` takes
every block in turn through four steps: the layout, its sign-off checks,
the equivalence proof of the routed netlist against the RTL, and the
simulation of the synthesized netlist (one test, and the reset check from
unknown state). It ends with one line a block and step and fails if any
step of any block fails or cannot run. The sign-off fails on an unrouted
net, a router DRC violation, negative setup or hold slack at the slow (WC)
or fast (BC) corner, a clock period other than 2,500 ps, a port other than
the clock without both a minimum and a maximum delay, an unconstrained
endpoint, or a report that cannot be read. `DIVERGENCE=stack` or
`DIVERGENCE=barrier` selects one build of the issue stage, and `BLOCK=lsu`
or `BLOCK=mma` one companion unit, for either target, and `make pnr` then
runs the same four steps for that block alone. `make equivalence` proves the
synthesized netlists and the routed netlist of the last layout equal to the
RTL, and `make gatesim` runs the netlist in the simulator. Both take the
same variables and run the stack build when given none. `make
proof-strength` runs the read-order and writeback proofs, the load-store
unit's MSHR and fill proofs and the MMA unit's credit and pass proofs
against their planted bugs. These run outside CI. The tools, their versions
and the step each one runs are listed in [tools/README.rst](tools/README.rst).

Every block is past 40,000 cells at the full size (about 463,000 for the
stack build, 586,000 for the barrier build, 387,000 for the load-store unit
and 104,000 for the MMA unit), so each is laid out at a reduced size from
one configuration and one SDC. A reduced size changes only counts and widths
that the packages give, such as warps, lanes and bank rows, so every unit of
each block is in its layout. The issue stage is laid out whole at 8 warps
and 16 lanes, selected by the define `CWS_SIZE_LAYOUT`, each build from
`syn/config.mk` and `syn/layout.sdc`, with its register-file banks as
`fakeram7_128x64` macros. The load-store unit is laid out alone at 16 lanes and 16 shared
banks, with its four L1 data arrays as `fakeram7_256x256` macros and its
shared banks as 16 `fakeram7_256x32` macros, from `syn/lsu_config.mk` and
its own SDC. The matrix-multiply-accumulate unit is laid out alone at
16 lanes, with no macros, from `syn/mma_config.mk` and its own SDC. The
layout-size netlists hold about 248,000 cells (stack), 272,000 (barrier),
199,000 (load-store unit) and 53,000 (MMA unit). The netlists of every
block are synthesized for 2,120 ps, the period less its uncertainty, the
10% margin and about 30 ps of flop setup time, and every report times them
at 2,500 ps. With two synthesis threads, `make synth` took about 6 minutes
for all four blocks. On two cores, `make pnr BLOCK=mma` took about
5 minutes and `make pnr BLOCK=lsu` about 20 minutes, and on three cores,
with the other build's run beside it, `make pnr DIVERGENCE=stack` and
`make pnr DIVERGENCE=barrier` took about 17 minutes each. The formal proofs run at
4 warps, 4 lanes, 2 banks and 2 collectors, and the load-store unit's at
4 lanes, 16-byte lines, 2 sets of 2 ways, 2 MSHRs of 2 targets and 2 table
entries (`CWS_SIZE_PROOF`).

`make model` checks the load-store unit's miss-handling protocol with two
Murphi models (rumur), outside CI, as `model/README.rst` describes.

## Directory layout

| Path | Content |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists (`cws_stack.f` for the stack build, `cws_barrier.f` for the barrier build, `cws_lsu.f` for the load-store unit, `cws_macros.f` for the ASAP7 RAM macro models) |
| `rtl/lsu/` | Load-store unit RTL and its package |
| `rtl/mma/` | Matrix-multiply-accumulate unit RTL and its package (`rtl/cws_mma.f` lists it) |
| `dv/tb/` | Top-level testbench |
| `dv/model/` | Transaction-level SIMT reference model |
| `dv/unit/` | Unit testbenches, one folder each with its `files.f` |
| `dv/tests/` | Test lists of the two builds, and `known_issues.txt` for failing tests that do not fail CI (one at present). The tests build their programs in the testbench, so no input files are kept |
| `dv/gate/` | Netlist shells and reset checks for the gate-level runs |
| `dv/lsu/` | Load-store unit reference model, memory-side model, standalone testbench and its test lists |
| `dv/attach/` | Attached build of the issue stage's testbench, with the load-store and MMA units on their ports, its rate tests and its test lists |
| `dv/mma/` | Matrix-multiply-accumulate unit reference arithmetic, standalone testbench and its test lists |
| `model/` | Murphi models of the load-store unit's protocol and their findings |
| `formal/` | Formal proofs at the proof size and their checkers for simulation |
| `mutants/` | Mutant table, draw script, runner and waivers, and the proofs' planted bugs |
| `coverage/` | Coverage target, its exclusions and its report script |
| `doc/` | Interface specification, architecture, design review and verification plan |
| `syn/` | Constraints and layout configuration |
| `sw/` | Register header |
| `tools/` | Tool commands and options, and their versions |

## Measured results

The simulation, proof, mutant and coverage rows were measured on the present
tree by one run of `make ci`. The synthesis, layout, equivalence and
gate-level rows of every block were measured on the present RTL and
constraints, each block by its own `make synth` and `make pnr` run (plain
`make pnr` runs the same four steps for every block in turn, and was not run
as one command).
Where a row gives two figures, the first is the stack build and the second
the barrier build.

| Result | Target | Measured | Measured by |
|---|---|---|---|
| Sustained issue rate, independent two-source ALU work, 16 warps, 20,000 cycles | at least 0.92 per cycle | 1.000 and 1.000 | `make test` (`perf_alu`) |
| Sustained issue rate, all-FMA work, 16 warps, 20,000 cycles | at least 0.80 per cycle | 0.995 and 0.994 | `make test` (`perf_fma`) |
| Issue to dispatch with no conflict | 3 cycles | 3 cycles for every one of 1,816 dispatches, in both builds | `make test` (`perf_latency`) |
| Per-warp issue counts and active masks on divergent kernels against the model | exact match | exact in every test of both builds | `make test` |
| Issue rate, mixed ALU and FMA work | none | 0.900 and 0.908 | `make test` (`perf_mixed_alu_fma`) |
| Issue rate, divergent code (a short if/else every few micro-ops, a loop with varying trip counts), 16 warps, 20,000 cycles | at least 0.90 in the barrier build | 0.990 and 0.993 | `make test` (`perf_divergent`) |
| Barrier build, same kernel: cycles in which the divergence unit's ready is low (an answer held), and in which a control micro-op waits for it | none | 3.7% and 1.6% | `make test` (`perf_divergent`) |
| Attached build, real MMA unit: MMA micro-ops per cycle on independent MMA pairs with reuse, 16 warps, 20,000 cycles | at least 0.45 | 0.498 and 0.498 | `make test` (`perf_mma_pairs`) |
| Attached build: micro-ops per cycle in total on one MMA pair for every two independent two-source ALU micro-ops, 16 warps, 20,000 cycles | at least 0.85 | 0.991 and 0.994 | `make test` (`perf_mma_alu_mix`) |
| ALU issue rate while the SFU and LSU keep their readies low, with both caps reached | none | 0.631 and 0.631 | `make test` (`var_ports_stalled_caps`) |
| ALU micro-ops that other warps issue in 400 cycles while stores and the control micro-ops behind them wait for a refusing LSU port, or for slow completions with BARs or EXITs | none (the tests ask for 200) | 338 of 440, 320 of 320 (BAR) and 320 of 320 (EXIT) in both builds | `make test` (`caps_ctrl_behind_refused_lsu`, `caps_bar_behind_slow_stores`, `caps_exit_behind_slow_stores`) |
| Line and branch coverage of the RTL, per build, and the test plan's cover points | 90% each, every cover point hit | stack 99.6% of 1,630 lines and 99.8% of 443 branches, barrier 100.0% of 1,735 lines and 475 branches, and all 78 and 83 cover points hit | `make coverage` |
| Formal proofs, issue stage and load-store unit at the proof size (the bank arbiter's proof at the layout size), MMA unit at 16 lanes | all pass | 48 of 48: 26 issue-stage proofs (18 by induction, 5 bounded, 3 covers), 12 load-store unit proofs (4 by induction, 3 bounded, 5 covers) and 10 MMA unit proofs (4 by induction, 2 bounded, 4 covers) | `make formal` |
| Read-order proof against its two planted bugs, the writeback proof against a wrong FMA and ALU latency in the package, and the load-store unit's MSHR and fill proofs against theirs | each bug fails its proof | all six caught: p01 and p02 fail `read_order.trace` (395 s and 876 s on a loaded machine), p07 and p08 fail `writeback.no_mma` (4 s each), p03 and p04 fail `lsu_mshr.trace` and `lsu_fill.trace` | `make proof-strength` |
| Mutants, of 102 (68 in the issue stage, 26 in the load-store unit, 8 in the MMA unit) | each caught or proved equivalent, at most two waived | 101 caught, m73 waived (see Known issues), in the runs of each row's test | `make mutants` |
| Full-size synthesis, worst setup slack at 400 MHz, slow corner | at least 250 ps (10% of the period) | stack +363.8 ps with 462,715 cells and 86,965 um², barrier +456.4 ps with 586,310 cells and 105,577 um², netlists built for 2,120 ps | `make synth DIVERGENCE=stack`, `make synth DIVERGENCE=barrier` |
| Layout at 8 warps and 16 lanes, whole block: routed nets, router DRC | all routed, 0 violations | stack 337,275 of 337,275 routed, barrier 362,715 of 362,715 routed, 0 violations in both | `make pnr DIVERGENCE=stack`, `make pnr DIVERGENCE=barrier` |
| Layout clock and port delays | 2,500 ps, a minimum and a maximum delay on every port, no unconstrained endpoint | as required in both builds | `make pnr DIVERGENCE=stack`, `make pnr DIVERGENCE=barrier` |
| Layout setup slack, slow (WC) and fast (BC) corners | 0 or more | stack +349.0 ps and +994.0 ps, barrier +419.6 ps and +1,014.3 ps | `make pnr DIVERGENCE=stack`, `make pnr DIVERGENCE=barrier` |
| Layout hold slack, slow (WC) and fast (BC) corners | 0 or more | stack +44.5 ps and +9.3 ps, barrier +42.1 ps and +7.7 ps | `make pnr DIVERGENCE=stack`, `make pnr DIVERGENCE=barrier` |
| Neighbour clock latency in the layout constraints against the smallest clock insertion delay | at most the insertion delay | 150 ps against 231.9 ps (stack) and 235.3 ps (barrier), both at the fast corner | `make pnr DIVERGENCE=stack`, `make pnr DIVERGENCE=barrier` |
| Routed layout netlist equal to the RTL | proved | both builds proved | `make pnr DIVERGENCE=stack`, `make pnr DIVERGENCE=barrier` |
| Synthesized netlists at the layout and full size equal to the RTL | proved | all four proved (both builds at the layout and full size) | `make equivalence DIVERGENCE=stack`, `make equivalence DIVERGENCE=barrier` |
| Synthesized layout-size netlist runs a top-level test, and leaves reset from unknown state with every control output known | pass | both builds pass (`smoke`, and the reset check, which also checks the MMA port's valid and result ready) | `make pnr DIVERGENCE=stack`, `make pnr DIVERGENCE=barrier` |

The layout constraints take a separate 20 ps hold uncertainty and model the
neighbouring blocks' clock latency as 150 ps on every port. The layout-size
netlists have 247,599 cells (stack build) and 271,981 cells (barrier build),
macros included. Each holds the 32 `fakeram7_128x64` macros of the
register-file banks and no other macro, since the barrier build now keeps
its pcs and barrier masks in flops, so both builds lay out from the same
macro list. The routed layouts hold 330,535 cells (stack) and 355,977 cells
(barrier) besides fill, decap and tap cells, of which 36,295 and 41,274
are hold buffers. The clock insertion delay is 231.9 ps to 282.7 ps at the
fast corner and 384.8 ps to 452.5 ps at the slow corner in the stack build,
and 235.3 ps to 282.9 ps and 388.8 ps to 449.7 ps in the barrier build.
The equivalence checks compare the register-file macros at their pins only,
and they let the RTL's registers start in whatever state matches the
netlist, so the netlists' behaviour out of reset rests on the gate-level
reset check.

Load-store unit. The rates come from its standalone testbench `tb_lsu` at the
full size. Its synthesis, layout, equivalence and gate-level figures were
measured on the present RTL and constraints.

| Result | Target | Measured | Measured by |
|---|---|---|---|
| Global 32-bit loads, one line per micro-op, all hits, 20,000 cycles | one micro-op per cycle | 20,000 accepted and 20,000 results in 20,000 cycles | `make test` (`lsu_perf_rate`) |
| Shared loads, and shared 32-bit stores, without conflict, 20,000 cycles | one micro-op per cycle | 20,000 in 20,000 cycles each | `make test` (`lsu_perf_shared_loads`, `lsu_perf_shared_stores`) |
| Global access touching `n` lines, shared access with a `k`-way conflict | `n` or `k` cycles in the split | `n` and `k` cycles for every `n` and `k` tried (2 to 32) | `make test` (`lsu_perf_split_lines`, `lsu_perf_split_conflicts`) |
| Load hit, accept to result valid | at most 7 cycles | 7 cycles | `make test` (`lsu_perf_hit_latency`) |
| Misses outstanding | 16 lines, merges of up to 4 micro-ops per line | 16 lines with 4 micro-ops on each | `make test` (`lsu_perf_misses_outstanding`) |
| Line and branch coverage of the unit's RTL | 90% each | 100.0% of 709 lines and 234 branches, and all 75 cover points hit | `make coverage` |
| Full-size synthesis, worst setup slack at 400 MHz, slow corner | at least 250 ps (10% of the period) | +212.4 ps with 386,570 cells, netlist built for 2,120 ps (missed, see Known issues) | `make synth BLOCK=lsu` |
| Layout at 16 lanes and 16 shared banks: routed nets, router DRC | all routed, 0 violations | 249,075 of 249,075 routed, 0 violations | `make pnr BLOCK=lsu` |
| Layout clock and port delays | 2,500 ps, a minimum and a maximum delay on every port, no unconstrained endpoint | as required | `make pnr BLOCK=lsu` |
| Layout setup slack, WC and BC | 0 or more | +314.5 ps and +882.5 ps | `make pnr BLOCK=lsu` |
| Layout hold slack, WC and BC | 0 or more | +49.8 ps and +8.2 ps | `make pnr BLOCK=lsu` |
| Routed layout netlist equal to the RTL | proved | proved | `make pnr BLOCK=lsu` |
| Synthesized netlists at the layout and full size equal to the RTL | proved | not run again since the netlists are built for 2,120 ps (last proved on the same RTL built for 2,150 ps) | `make equivalence BLOCK=lsu` |
| Synthesized layout-size netlist runs `lsu_smoke`, and leaves reset from unknown state with every control output known | pass | pass | `make pnr BLOCK=lsu` |

The unit's layout-size netlist has 198,935 cells with 20 macros, on a die
of 337.6 um square at 40% utilization, and its smallest clock insertion
delay is 192.1 ps at the fast corner, above the 150 ps of neighbour latency
in its constraints.

Matrix-multiply-accumulate unit. The rates come from its standalone
testbench `tb_mma` at the full size (32 lanes) and the layout size (16
lanes). Its physical figures come from the unit
alone, at the full size (32 lanes) for synthesis and at the layout size
(16 lanes) for everything else, all of them measured on the present RTL
and constraints.

| Result | Target | Measured | Measured by |
|---|---|---|---|
| Back-to-back micro-ops, result port always ready, 20,000 cycles | one micro-op every two cycles, array busy every cycle | 10,001 accepted in 20,003 cycles, array busy in 20,001 of 20,001 cycles | `make test` (`mma_perf_rate`) |
| Accept to result valid | at most 6 cycles from an idle array, 7 in a stream | 6 and 7 at both sizes, over 440 micro-ops each | `make test` (`mma_perf_latency`) |
| Line and branch coverage of the unit's RTL | 90% each | 100.0% of 239 lines and 70 branches, and all 30 cover points hit | `make coverage` |
| Formal proofs at 16 lanes | all pass | 10 of 10: order, credits, stall and passes by induction, two bounded trace tasks, four covers | `make formal` |
| Planted bugs p05 and p06 | each fails its proof | both caught, in `mma_credits.trace` and `mma_passes.trace` | `make proof-strength` |
| Full-size synthesis, worst setup slack at 400 MHz, slow corner | at least 250 ps (10% of the period) | +393.4 ps with 104,152 cells, netlist built for 2,120 ps, worst path into a dot-product lane's sum register | `make synth BLOCK=mma` |
| Layout at 16 lanes: routed nets, router DRC | all routed, 0 violations | 77,035 of 77,035 routed, 0 violations | `make pnr BLOCK=mma` |
| Layout clock and port delays | 2,500 ps, a minimum and a maximum delay on every port, no unconstrained endpoint | as required | `make pnr BLOCK=mma` |
| Layout setup slack, WC and BC | 0 or more | +434.3 ps and +1,164.7 ps | `make pnr BLOCK=mma` |
| Layout hold slack, WC and BC | 0 or more | +45.2 ps and +9.4 ps | `make pnr BLOCK=mma` |
| Neighbour clock latency in the layout constraints against the smallest clock insertion delay | at most the insertion delay | 100 ps against 110.5 ps at the fast corner | `make pnr BLOCK=mma` |
| Routed layout netlist equal to the RTL | proved | proved | `make pnr BLOCK=mma` |
| Synthesized netlists at the layout and full size equal to the RTL | proved | not run again since the netlists are built for 2,120 ps (last proved on the same RTL built for 2,150 ps) | `make equivalence BLOCK=mma` |
| Synthesized layout-size netlist runs `mma_smoke`, and leaves reset from unknown state with every control output known | pass | pass | `make pnr BLOCK=mma` |

The unit's layout-size netlist has 52,742 cells and no macros, on a die of
138.8 um square at 40% utilization. The routed layout holds 65,322 cells
besides fill, decap and tap cells, 8,306 of them hold buffers. Its clock
insertion delay is 110.5 ps to 137.8 ps at the fast corner and 191.2 ps
to 222.1 ps at the slow corner. The unit's clock tree is smaller than the
other blocks', so its layout constraints model the neighbours' clock
latency as 100 ps, where the other blocks take 150 ps. In `make gatesim
BLOCK=mma` the testbench's second unit, with 4-bit counters, runs on a
netlist synthesized with that width, which `make equivalence` does not
prove.

## Known issues

- Plain `make synth` fails, because the load-store unit's full-size
  synthesis misses the 250 ps margin (next entry). The issue stage's two
  builds and the MMA unit meet it. The synthesis moves a path's slack by
  tens of picoseconds, and at times by over a hundred, with small changes
  elsewhere in the block or in the build period. The present issue-stage
  RTL was synthesized at the 2,120 ps build period only.
- Issue stage: the present scoreboard ranks an entry that a write release
  opens in the same cycle after the entries open before it, so a register
  can land in another entry than before the timing repair. A sequential
  equivalence check of the unit against its earlier version reached only
  4 cycles at the proof size. The other changed units (scheduler,
  collector, warp table, dispatch, writeback, register-file bank) were
  proved equal to their earlier versions by induction at the proof size,
  the dispatch under the collectors' ordering rules. These one-off checks
  need the earlier RTL and are not kept in the tree. Every test and proof of
  `make ci` passes on the present RTL.
- The read-order proof covers the operand path below the warp table with two
  warps and registers R0 to R6, and the data bit 0 of each lane only, which
  is exact for the property but leaves launch, exit and faults to the tests.
  Its planted bugs fail only in `read_order.trace`, a bounded run from reset
  that `make proof-strength` runs, because a failed induction step gives no
  trace. On the unchanged design that task does not finish within its
  900 s limit, so `make formal` leaves it out. Under load, the p02 run of
  `make proof-strength` can reach the same limit.
- The load-store unit's full-size synthesis (`make synth BLOCK=lsu`) keeps
  +212.4 ps of setup slack, short of the 250 ps margin, with the netlist
  built for 2,120 ps. The worst path runs from A1's address add and fault
  checks into the PMT's fault record, and the APB read from `i_paddr[3]`
  to `o_prdata[31]` is also below the margin. A restructured unit (the
  immediate added at accept, registered fill-head state, paired lane
  compares in the splits, an APB decode in the setup phase) reached
  +240.3 ps at 2,120 ps and +293.0 ps at 2,100 ps but only +172.1 ps at
  2,150 ps. It passed the unit's own tests, proofs and mutants, but its port
  equivalence was not proved and its APB slave answered an access phase
  without a setup phase differently, so it was not taken into the tree.
  The remaining paths are the address add, the global split's store-byte
  placement and the shared split into A3, each through nets with 30 to
  100 loads.
- The matrix-multiply-accumulate unit's full-size synthesis
  (`make synth BLOCK=mma`) meets the 250 ps margin by 143 ps (+393.4 ps,
  built for 2,120 ps), and by 68 ps when built for 2,150 ps. The figures
  move by tens of picoseconds with small changes elsewhere in the unit.
- The load-store unit's result proof shows that no second result and no
  result without an accepted micro-op can occur, and that no micro-op leaves
  the table without its result. That a result arrives at all is left to the
  tests' watchdogs. The stall bound (9 cycles at the proof size, with the
  memory side taking a request within 2 cycles and answering within 4) is
  bounded at depth 22, not proved by induction, and holds at the full size
  only as a simulation check. The proofs start from reset in the first cycle
  only. In one draft of a proof harness the proof tool's reader gave a wrong
  value for a struct field of an array element picked by a computed index,
  so the harnesses index with constants. The L1 reads its MSHR targets that
  way, and `lsu_mshr` checks that read against a copy of the targets kept
  with constant indices. The read agrees in all three tasks, and a planted
  wrong read fails the trace task, so the reader's fault does not show in
  the RTL as it stands. It was not pinned down further.
- Five of the load-store unit's mutants (m54, m55, m60, m61 and m66) are
  caught only by the testbench's watchdog or an RTL assertion, not by a
  port check of the reference model.
- Synthesis at the layout size gives 247,599 cells for the stack build
  and 271,981 for the barrier build, more than twice the estimate of about
  110,000 in the Cuyuni-WS design review. The router still takes the whole
  block at that size, so the layout is not split.
- The synthesis timing uses estimated wires and an ideal clock. Hold is
  timed only in the layout. The layout and the netlist checks build their
  netlists even when the synthesis estimate shows negative setup slack,
  because the routed layout is timed again at sign-off.
- Mixed ALU and FMA code can lose writeback slots when a 6-cycle booking
  blocks a later 4-cycle one. Neither throughput target mixes the two.
- One warp alone issues at most two micro-ops in three cycles, because its
  two-entry buffer does not take a fill while both entries are full.
- The event-channel test cannot force 14 barrier releases, a fault and a
  branch resolution into one cycle from the ports. It gets them pending
  together, and the warp table's assertions check that no event is lost.
- Barrier build: a lock holder that parks at a BSYNC before it releases the
  lock, while the other members spin on it, livelocks the warp with no fault,
  and two groups inside one region after a lock hand-off fault with
  `FAULT_BARRIER_CLASH`. Both are software rules of the specification.
- Barrier build: a regroup is answered five cycles after its accept, six
  when its answer meets a quick one, against one cycle in the stack build.
  After such a meeting the divergence unit's ready stays low for up to four
  cycles, so it takes at least 5 requests in any 9 cycles rather than one
  a cycle. `perf_divergent` is not limited by it.
- Barrier build: the divergence unit keeps the thread pcs and barrier masks
  in flops instead of RAM macros, so that a regroup can start in every
  cycle. The architecture's section "Area and timing" of the barrier
  build's divergence unit gives the cost.
- Neither policy bounds the wait of a head over a collector cap. Under
  round-robin a warp with a stream of SFU micro-ops behind a slow SFU can
  take each place that the caps free before another warp's store or MMA
  micro-op, because ALU issues of other warps leave the pointer behind it
  (design review rows 49 and 50). A bound needs a priority pick for these
  heads in front of the issue pick, which lengthens the issue stage's
  longest paths.
- Stack build: an EXIT waits only for the dispatch of its warp's stores, not
  their completions, so a warp's EXIT can complete a CTA arrival while its
  stores are still in flight, and a load of a released warp can reach
  memory first (design review row 51). The load-store unit takes micro-ops
  in order across warps, which hides it in the attached build. The barrier
  build's EXIT waits for the completions.
- Greedy-then-oldest can leave the youngest warps without a turn for a long
  time. In `perf_divergent` warps 14 and 15 of the stack build issued
  nothing in the 20,000 measured cycles, and warp 15 of the barrier build
  issued 13 micro-ops. Loose round-robin bounds the wait.
- While the SFU and LSU keep their readies low, their micro-ops hold six
  collectors, as the caps allow, and ALU work issues at about 0.63 micro-ops
  per cycle on the two left (`var_ports_stalled_caps`, no target in the
  specification).
- In `perf_mma_pairs` the second micro-op of a pair often issues before the
  first has been dispatched, so it takes a collector of its own and reads
  A and B again: the run reads about six rows a pair, not four. The rate
  target is met anyway. `mma_pair_reuse` checks the four reads of a pair
  whose second micro-op finds the first's collector.
- The writeback proof with all three variable-latency result ports active
  ran for 743 s, so it runs as three tasks that each hold one of them idle,
  and `result_queue.order` checks the three together at the queue, bounded
  at depth 8.
- Under the four-state simulator, `cws_rf_bank`'s assertions fire in
  `lsu_order_bank_conflict` and `cta_barrier_diverged`, and the MMA unit's
  `a_saturated_range` fires in the attached build's `mma_outstanding_limit`,
  which reads registers its program never wrote. Both tests pass under
  Verilator, which runs them in `make test`. The cause in the register-file
  bank was not pinned down.
- Load-store unit: its counters `HITS`, `MISSES`, `MERGES`, `MSHR_FULL` and
  `MEM_STALL` depend on timing, so the tests check only the relations between
  them. The merge counts of the cover points come from the `MERGES` register.
- Load-store unit: the eviction test reads pseudo-LRU as never replacing the
  line used last, which the specification implies but does not state.
- `lsu_mem_resp_ready_bound` drives the load-store unit's response ready
  low for at most 2 cycles at the full size and 0 at the proof size, short
  of the bound of 3 cycles it must reach, and its expected `HITS` and
  `MERGES` counts do not hold, so it fails and is listed in
  `dv/tests/known_issues.txt`. The bound itself is asserted in the RTL and
  checked by the testbench's monitor in every load-store unit test.
- The MMA unit's APB block loads its address decode only in setup phases
  and loads the error select in reset. A reset that holds an access phase,
  or a setup phase in reset before its last cycle, therefore ends the
  transfer with `PSLVERR`, and an access phase without a setup phase acts
  on the last setup phase's decode. The issue stage's block loads its
  select in every cycle with `PSEL` high instead. The load-store unit's
  block decodes in the access phase and has neither fault.
- The interface specification does not say how a warp's scoreboard
  entries are counted: that each warp has eight, that a head's sources
  take entries besides its destination, that two sources naming one
  register take two, or when an entry is freed. Its section on the
  outstanding limit even suggests that only destinations count. So a
  verifier cannot predict a head's issue cycle from the ports while the
  warp has results in flight or older operands still in a collector. In a
  one-off probe, one warp with two FMA results in flight issued an ALU
  micro-op with two sources four cycles after the FMA before it, not in the
  next cycle, and charged the cycles between to cause 3 and 5. Nor does
  the specification give the depth or the drain of a bank's write buffer,
  on which the dispatch cycle depends through write credit. The latency
  tests claim an exact issue cycle only with at most four results in
  flight and every older micro-op dispatched, and an exact dispatch cycle
  only under bounds of their own on the writes to the destination's bank.
- The interface specification leaves some APB cases open: the reset values
  of the launch descriptor registers, `PRDATA` on an erroring read or
  outside a read, a non-zero `PSTRB` on a read, and `PENABLE` high while
  `PSEL` is low. The tests neither drive nor check them.
- The testbench's SFU and LSU port models order warps with the simulator's
  own random generator, so a test with variable latency runs differently
  under the two simulators and under different Verilator seeds.
- Some checks do not hold a value that the interface specification fixes,
  either because the checker takes it from the design's own package, so a
  wrong value there moves the checker with it, or because no test measures
  it. In a one-off run not kept in the tree, each of these one-line package
  changes, made in a copy of the RTL, passed every test run against it (the
  stack list, the barrier list or the load-store unit's list, and the unit
  testbench named):
  - `VAR_COLL_CAP` 6 to 5 (stack list). The caps tests and caps proofs read
    the package's cap.
  - `NUM_CBARRIERS` 16 to 8 (barrier list, `tb_div_barrier`). The
    reference model, the barrier tests and the unit testbench size
    themselves from it.
  - `ZERO_REG` R255 to R254, `CTRL_SYNC` 0x02 to 0x07, `FAULT_STACK_OVER`
    4 to 9 and `LERR_CTA_FULL` 4 to 5 (stack list). The program builders
    and the reference model name registers, opcodes and causes through the
    package.
  - `MAX_SIZE_UNITS` 32 to 31 (stack list). The reference model reads the
    allocation limit from the package.
  - `BUF_ENTRIES` 2 to 3 and `STARVE_LIMIT` 16 to 32 (stack list). No
    test measures the buffer depth or the 16-cycle rule of a waiting
    result-queue head, and only the read-order proof reads the buffer
    depth, from the package.
  - `LSU_BLOCK_ID` to another value (load-store unit's list,
    `tb_lsu_apb_regs`), and `PMT_ENTRIES` 16 to 15, `NUM_MSHRS` 16 to 15,
    `MSHR_TARGETS` 4 to 3, `L1_WAYS` 4 to 2 and `MEMQ_ENTRIES` 4 to 3
    (load-store unit's list; `tb_lsu_l1` for the MSHR and way counts). The
    unit's testbench, its L1 model and its proofs read the package.

  `STACK_DEPTH` 8 to 7 is caught only by the stack RAM's own range
  assertion and 8 to 16 only by a test that finds its program short of
  the depth it planned; no test checks that the ninth push faults.
  `tb_apb_regs` misses a moved `ADDR_POLICY` or a wrong block ID and
  `tb_lsu_apb_regs` a moved error-address register, which the top-level
  and load-store unit's APB tests catch. The scheduler and caps proofs
  read `VAR_OUT_LIMIT` and the control micro-ops' wait rule from the
  package and pass when either is changed; tests with their own values
  catch both.
- The MMA unit's mutant m73 survives and is waived in
  `mutants/waivers.txt`. The waiver rests on an argument from the
  sequencer's pass order, not on an equivalence run.
- CI time. On eight cores, `.ci/run` on a clean clone of this tree (before
  its last commits, which change only text) passed in 32 minutes (1,918 s:
  lint 72 s, elab 6 s, test 1,366 s, formal 283 s, mutants 178 s, coverage
  10 s), with two equivalence runs of the synthesis sharing the machine for
  most of it, so the figure is high. The aim is about 30 minutes. On two
  cores it was last timed on release 1.1's tree (`taskset -c 0,1`, the
  other six busy with another run): 79 minutes (4,736 s, the test target
  3,631 s of it), under the aim of 100 minutes. The present tree runs more
  tests and proofs than that one, and the two-core run was not repeated.
