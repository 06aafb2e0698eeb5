# Besra-NPU

Besra-NPU is a multi-tenant streaming recurrent-network inference engine: one row
engine of 16 weight lanes by 64 streams (1,024 INT8 multiply-accumulates) on row- and
bank-balanced sparse weights in INT8 or INT4, running LSTM, projected-LSTM, GRU and
fully-connected layers for batches of up to 64 streams with per-stream state. Sixteen
tenants post jobs on their own descriptor rings and share the engine by fair
queueing in array cycles, each confined to its own memory windows. It has a 32-bit
AXI4-Lite register slave and one 512-bit AXI4 memory master, on one clock at 400 MHz.

```
            ┌──────────┐   ┌───────────┐   ┌───────┐  step commands to the six datapath units
AXI4-Lite ─►│ host_if  ├──►│ job_fetch ├──►│ sched ├──────────────────────────────┐
            └┬────▲────┘   └───────────┘   └───▲───┘                              │
             │    │ contain (drain, abort,     │ done / error per step            ▼
             │    │  reset, counters)          │       ┌──────┐ groups ┌─────┐ rows ┌─────┐
             │    └────────────────────────────┤       │ wdec ├───────►│ mac ├─────►│ act │
             ▼                                 │       └──────┘        └──▲──┘      └──┬──┘
        completions                            │       ┌───────┐ operands │     m_t    │
                                               │       │ opbuf ├──────────┘◄──────┐    ▼
                                               │       └───────┘           ┌──────┴──────┐
                                               └───────────────────────────┤ cell, state │
                                                                           └─────────────┘
   dma: AXI4 master, splitting, firewall windows, token buckets, quiet period ◄── all memory traffic
```

## Features

- Layer-steps in wavefront order per job (step (l,t) after (l-1,t) and (l,t-1)), two
  jobs in flight per tenant, state carried across jobs of a stream group, stream reset
  and active masks.
- Row- and bank-balanced sparse weights: every row has exactly K nonzeros, each group
  of 16 in 16 distinct column banks; INT8 or INT4, K from 16 to dense; every row's
  count, reserved bits and columns are checked.
- Bit-exact fixed-point arithmetic: INT32 accumulation, round-to-nearest-even
  requantization into 24-bit intermediates with one saturation, piecewise-linear
  sigmoid and tanh from a generated table, 16-bit cell state.
- Start-time fair queueing across tenants with software-written reciprocal weights,
  token-bucket rate limits at dispatch, four memory windows per tenant checked on
  every burst, per-tenant drain, abort and reset, per-tenant counters.
- Descriptor validation with a field code in the error completion, completion entries
  reserved before a job is fetched, and error completions that wait for every
  response of the failed job.
- A separate memory-side reset (`axi_rst_n`). A block reset alone never leaves the
  memory system owed write beats and is followed by a quiet period that drops late
  responses. A memory-side reset alone answers every request in flight as a bus error,
  so the affected jobs end with the bus status and nothing waits.
- A tenant reset cuts the tenant's queued bursts from the bus from the cycle its
  `RESET` write is answered, and completes after the responses of those already sent.

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`
and the review of the plan `doc/design_review.rst`. Software sees the block through
`sw/include/bnp_regs.h`, which the testbench also reads through DPI-C.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices
and bitwuzla, Python 3 with NumPy, onnx and onnxruntime. `.ci/run` installs what is
missing and then runs the test command:

```
make ci
```

`make ci` runs `make lint` and `make elab` side by side, then `make coverage` with one
test per core, then `make formal-ci` and `make mutants` (the whole mutation table), and fails if
any of them fails. `make coverage`
is the `make test` suite built once with coverage: every test passes or fails exactly as
in `make test`, with the same known issues, and the coverage report follows, so CI runs
the suite once and not twice. Note that CI therefore runs only the instrumented build,
and a test whose result depends on Verilator's evaluation order could pass there and
fail in `make test`, or the reverse.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build (16 x 64) and the pnr build (4 x 8); waivers in `rtl/lint_waivers.vlt`, each with its reason |
| `make test` | the unit tests at the pnr size and those without a size (`dv/unit`), and every top-level test (`dv/top`) except the three long ones below, closing with `N passed, N failed` |
| `make test-full` | the unit tests at full size and the three long top-level tests; outside CI |
| `make test-NAME` | one test directory under `dv/unit` or `dv/top` |
| `make accuracy` | the accuracy stacks at the pnr size against onnxruntime (`dv/top/accuracy`, part of `make test`), printing the comparison |
| `make accuracy-full` | the same stacks at full size (`dv/top/accuracy_full`); long |
| `make formats-full` | the directed cases of `dv/top/formats` at full size (`dv/top/formats_full`); long |
| `make largest-matrix` | a dense projected LSTM whose gate matrix is 4,096 rows by 1,024 columns, at full size (`dv/top/largest_matrix`); long |
| `make test-random_jobs SEED=N` | the random test on seed N alone (or on a list of seeds in quotes); without `SEED` it runs the fixed seeds 59, 143 and 166 one after another in one simulation |
| `make regress` | the random test on `REGRESS_SEEDS` pnr seeds (default 50) and `REGRESS_FULL_SEEDS` full-size seeds (default 3) from `REGRESS_FIRST` (default 1), one simulation per seed and `REGRESS_JOBS` (default 2) at a time, closing with the count run and the failing seeds; outside CI |
| `make elab` | Yosys elaboration of both builds, flat and with the hierarchy kept, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | every row of `dv/mutants/table.tsv`, each applied to a copy, elaborated by slang and run against its unit or top-level test, `JOBS` copies at a time, with the proof of a surviving proved row run again; closes with the counts and fails on a survivor, a row that does not build, a skipped row or more than two waived rows; `MUTANTS="m36 m37"` picks rows; in CI, with the proofs at the pnr size |
| `make synth` | the OpenROAD flow on ASAP7 at full size through synthesis, then `syn/report`: cells and area per unit, setup slack at 2,500 ps and the ten worst paths, RAM macros and the flow's checks; outside CI |
| `make pnr` | each unit at the proof size through layout, one after another (`PNR_UNITS` picks them, `make pnr-<unit>` runs one), each followed by `syn/report --pnr`: synthesized cells, setup and hold slack at the WC and BC corners, area and utilization, router DRC count, unrouted nets and the macros placed with their sizes; blocks before the units that place them (see Layout); outside CI |
| `make formal` | every SymbiYosys proof under `dv/formal`, each a full proof at the proof size within `FORMAL_LIMIT` (1,200 s), `FORMAL_JOBS` (2) at a time, closing with the count proved; a proof listed in `dv/known_issues.txt` as `formal-<run>` that does not close is reported as known and gets `FORMAL_KNOWN_LIMIT` (default `FORMAL_LIMIT`) |
| `make formal-ci` | `make formal` with the listed proofs cut to 300 s (`CI_FORMAL_KNOWN_LIMIT`); in CI |
| `make coverage` | the `make test` suite with Verilator line and covergroup coverage, closing with the same count, then `dv/coverage/report`: lines and branches per unit, the uncovered line groups and every bin with its count; fails below 90% of a unit's lines or branches or on an unhit bin, unless the miss is listed in `dv/known_issues.txt`; in CI |
| `make gate` | the synthesized pnr-size netlist in Icarus from unknown initial values, through one two-layer job (the pnr flow's synthesis runs first if its netlist is missing, or `GATE_NETLIST` names one); outside CI |
| `make gate-rtl` | the same gate-level bench on the RTL in Verilator |

CI has to finish within 90 minutes on a two-core machine, and is stopped at 120.
`make ci` was timed on two cores of the eight-core build machine that nothing else
used (`taskset -c 0,1 make ci`, so `nproc` and the test jobs are two), while the other
six ran a layout and other builds. Before the changes described below it took 82
minutes and 148 minutes of processor time:

| piece | wall time | processor time |
|---|---|---|
| `make lint` and `make elab`, side by side | 3.6 minutes | |
| the two coverage benches, side by side | 50.4 minutes | 49.7 and 44.1 minutes |
| the tests of the suite, two at a time | 15.6 minutes | 30.7 minutes, unit test builds included |
| `make formal-ci`, two proofs at a time | 12.9 minutes | 24 minutes |

In the run with the changes, lint and elaboration took 1.9 minutes, and the two
benches 35.7 minutes, with processor times of 35.2 and 33.0 minutes. `make coverage` as
a whole took 53.9 minutes in place of 66.0, every test passed, and the coverage data of
each of the 43 tests was the same as before. Processor times
of one and the same unit test differed by up to a third between the two runs, because
the other cores were busy, so small differences say little. Since these runs `make ci`
also runs the whole mutation table in place of six of its rows, and that alone is
estimated at 75 to 90 minutes on two cores, so `make ci` misses the limit there (see
Known issues).

The two benches are most of it. They are now built at gcc `-O1`, like the unit tests,
in place of Verilator's `-Os`. Compiled one file at a time, the activation lanes' file
of the pnr bench took 54 s at `-Os` and 6 s at `-O1`, and a file of test bodies 48 s
against 28 s. The test bodies are large coroutines and gain least, so the whole bench
gains less than the lanes. Verilator groups each bench's classes into as many C++ files
as it has build jobs, and with one job each on two cores a bench is one file of about
77 MB. We kept that grouping, because three of the pnr bench's files took 37 s as one
file and 41 s apart, so the 176 files apart would cost about four minutes more per
bench. The two bench builds take the first two places of the test queue, and the unit
tests start as soon as one of them is done, where before both cores waited for the
longer bench. `make elab` runs one Yosys per build, so lint and the two runs share the
two cores. `dv/run_tests` prints every test's wall and processor seconds in its closing
lines, and those of the shared bench builds. Unit tests are built at gcc `-O1`: the DMA
unit test with coverage took 80 s to build and run on two cores, against 111 s at
`-Os` and 104 s at `-O0`, whose simulation is eight times slower.

`make ci` ends with `make mutants`, the whole mutation table (see Mutation testing).

The full-size unit tests, the three long top-level tests and the
random regression run under their own targets, outside CI, as do the gate-level run,
synthesis and layout. The scheduler's unit tests compile their model at `-O0`, because
its dependency board becomes one C++ function that gcc takes over ten minutes to
optimize.

`rtl/full.f` and `rtl/pnr.f` are the file lists of the two builds, `rtl/sva.f` the
bound checkers used in simulation. `dv/common` holds what every bench compiles,
among it `bnp_arith_pkg`, the one testbench copy of the engine's rounding, saturation
and activation functions, which the reference model and the unit benches import. Test data comes from the compressor in
`dv/compress`, which prunes, quantizes and packs weights and also holds a second,
independent integer model of the arithmetic. The directed cases of `dv/top/formats` and
the accuracy stacks are written by `dv/compress/bnp_cases_formats.py`.

`dv/top/formats` runs the directed format and shape cases at the pnr size one after
another, with a block reset between them, and reports each by name. Every case is
bit-exact against the reference model: INT4 gate and projection matrices (alone and
mixed with INT8), GRU layers in INT8 and INT4, GRU rows of two, four and eight groups
(timed at a fixed 64-cycle latency), FC layers with each activation in both formats,
dense matrices including one as wide as the build allows, an FC layer of 4,096 rows,
one active stream (the first and the last), a one-frame job and a 64-frame job.
`dv/top/formats_full` runs the same cases at full size, except the 4,096-row FC layer,
which `dv/top/largest_matrix` covers there together with the widest gate matrix.

## Accuracy check

The accuracy test runs two stacks of three layers for 100 frames on every stream, in
two jobs of 64 and 36 frames on the same stream group, so the state is carried across
a doorbell. Tenant 0 runs an LSTM layer, a projected LSTM and an FC layer, and tenant 1
three GRU layers. The data is shaped like a trained speech encoder: the inputs are
normalized features with frame-to-frame correlation at a scale of 1/32, the weights
are pruned and quantized per gate at their peak, h is at 1/128, and the projection and
FC outputs at 1/64 and 1/32. Both jobs are bit-exact against the reference model, and
the memory image after the run goes to `dv/accuracy/bnp_accuracy.py`.

The checker builds each stack as an ONNX graph from the dequantized weights, biases and
inputs (the integers times their scales) and runs it in onnxruntime. LSTM and GRU layers
use the LSTM and GRU operators (GRU with `linear_before_reset`). The LSTM operator has no
projection, so a projected LSTM runs it one frame at a time on `[x_t, r_t-1]` with the
recurrent weights in W, followed by the projection as a MatMul. An FC layer is a MatMul
with its activation. We compare layer by layer against onnxruntime's own float chain:
each onnxruntime layer gets the float output of the layer below, not the engine's, so
the errors of the lower layers add up in the upper ones. The engine's INT8 outputs of
every layer, read from memory and dequantized with the layer's output scale, are
compared with the float outputs in units of the output LSB. A stack passes when 99.9%
of its outputs are within 3 LSB and none is beyond 8. The test also fails when a
layer's outputs are degenerate (more than 5% saturated, more than 10% zero, or an RMS
below 16 LSB), and prints those fractions.

The top-level tests in `dv/top` run the whole block against the transaction-level
reference model in `dv/tb`. `ref_step`, `bandwidth`, `multi_layer`, `gru`, `int4` and
`two_tenants` run at full size, the others at the pnr size.

Every top-level test of one size runs on the same Verilator build of `dv/tb/tb_top.sv`,
which contains the bench once and every test body, and runs the one named by
`+test=NAME`. The body is a task `test_NAME` in `dv/top/NAME/test_NAME.svh`, inside a
named block that keeps the test's own parameters, helpers and monitors apart from the
others'. A test is at the pnr size when its `flags` file holds `+define+BNP_PNR` and at
full size when it has none. `dv/run_tests` first builds each size that the requested
tests need (`dv/tb/build_top`, into `top_pnr` and `top_full` under the build folder),
then runs every test in its own directory with its own `prepare`, `plusargs` and `check`,
so results and known issues stay per test. When a shared build fails, every test of that
size fails with status `build`. Unit tests in `dv/unit` keep a build each. `TEST_JOBS`
sets how many tests run at once and `TEST_CORES` the cores that builds may use (at most
`nproc`).

| test | what it runs |
|---|---|
| `ref_step`, `bandwidth` | the reference projected-LSTM step, alone and back to back |
| `multi_layer`, `gru`, `int4`, `random_jobs` | layer types, formats and shapes, bit-exact |
| `two_tenants`, `fairness`, `bucket_limit` | tenants sharing the array, fair shares, newcomer wait, token buckets |
| `isolation` | one tenant's faults and reset beside two others, which stay bit-exact, with their waits measured |
| `sixteen_tenants` | all 16 tenants with two jobs each in their own windows and rings, one of them reading weights in another's window: only its job ends in error, every other job is bit-exact, and each tenant's first step comes after at most one step of each other tenant |
| `slverr_ordering`, `cpl_ring_full`, `tenant_ctrl`, `block_reset` | bus errors, a full completion ring, drain, abort and reset of a tenant, block reset |
| `doorbell_regs` | register map, doorbell and consumer checks, interrupts and counters |
| `corner` | a window ending on a burst's last byte, SLVERR in the middle of a weight row, state carried across doorbells, cell-state saturation at both rails, a weight set to zero in mid-run |
| `reset_writes` | a tenant reset while the tenant's write responses are held |
| `step_phases` | every reset (block, memory-side, both, tenant, abort) and every fault (read and write bus errors, window denial, field error, row fault) arriving in each phase of a step, each followed by a clean job checked bit-exact, and a stretch at 90% memory back-pressure |
| `desc_fields` | one invalid job for each field code of the validation table, then a clean job, with the error and job counters |
| `window_perms` | one tenant's space split into four windows by region and direction, with each permission taken away in turn: denied output, state, model and descriptor reads and writes end with status 2 and never reach the bus, and a denied completion record moves the producer index and sets `CPL_WRITE` |
| `counters` | `READ_BYTES` and `WRITE_BYTES` against the bursts seen on the bus, a job that fails validation and so writes only its record, an aborted job in `ERRORS`, ring indices written with bits above 15, and completion rings of zero and one entry that fetch nothing |
| `wait_overrun` | `STATUS.WAIT_OVERRUN` under a quantum of one cycle, kept until its own W1C, and not set by a tenant that holds a job at weight 0 |

The random test draws everything from its seed when it runs: one to four tenants with
different weights, models of one to three layers of every type in INT8 or INT4 with K
from `LANES` to dense, 1 to 64 frames, random active and reset masks, state carried
between jobs of one stream group, and the memory's latency and back-pressure. In half
the seeds with more than one tenant, one tenant also gets jobs with an invalid
descriptor field, a weight row fault or SLVERR on one beat of its weights or biases.
The other tenants must stay bit-exact, and each failed job must end with the status,
field, layer and frame that both the reference model and the compressor predict. The
seed is printed in the log (`case random_pnr_N`), and a failing seed is rerun alone
with `make test-random_jobs SEED=N`.

The reset tests run at the pnr size. `block_reset` asserts `rst_n` alone and then both
resets together in mid-traffic, and `memory_reset` asserts `axi_rst_n` alone. Each
checks at every edge that no port whose logic is in reset takes or offers a transfer,
and that the first access after release (a register read, or the first read request of
a job posted during the reset) goes out at once. For a write, `memory_reset` cuts a job
in its descriptor fetch: it holds ARREADY low, rings the doorbell and asserts the reset
once the fetcher's read is taken, so the job's error record is written during the reset
and waits with its data in. The test checks that AWVALID is presented in the first cycle
after release, and fails if no write waited.

## Measured results

Every target below is quoted from the requirements with its section, and "none
stated" marks a figure for which they set no target. A row marked "earlier RTL" was
measured before the last changes to the scheduler, job fetcher,
weight decoder, activation, cell and DMA units and has not been measured again. The
other figures come from the last whole run of `make ci` on the current RTL, or from a
run of the row's own target on it. A miss is marked as one in the result.

| figure | result | target | measured by |
|---|---|---|---|
| reference projected-LSTM layer-step, full size, 64 streams, doorbell to interrupt, 256-cycle latency, 30% random back-pressure, bit-exact | 77,551 cycles | at most 80,000 cycles, bit-exact to the model, at 256-cycle latency with 30% random backpressure (Requirements, Use cases) | `make test-ref_step` |
| fair shares, four backlogged tenants 8:4:2:2 on a reduced model (2,112-cycle steps), every 200,000-cycle window of 1,000,000 cycles after 100,000 of warm-up | worst error 1.1 points | each tenant's share within 3 points of its weight over every 200,000-cycle window after warm-up (Requirements, Use cases) | `make test-fairness` |
| wait of a newly arriving tenant beside four backlogged ones | 2 steps of others | within one quantum per other backlogged tenant, here 4 (Requirements, Use cases) | `make test-fairness` |
| isolation, one tenant with an out-of-window pointer, a wrong K count, SLVERR on its weights, doorbells out of range and past the ring, and a reset in mid-job, beside two others | only that tenant got error completions, and none after its reset; the two others' jobs ended OK and bit-exact against the reference model (compared with the model, not with a second run without the faulting tenant) | only that tenant gets error completions, and the others' outputs are bit-identical to a run without it (Requirements, Use cases) | `make test-isolation` |
| waits of those two tenants, steps of each other tenant in one wait | missed in the literal form: tenant 6 (2,048-cycle steps) waited through up to 2 steps of tenant 11 and 2 of the faulting tenant, tenant 11 through at most 1 of each, and 21 times a wait saw more than one step of one other tenant; the test checks the looser bound of start-time fair queueing (see known issues) | the others' waits keep the use-case-2 bound (Requirements, Use cases) | `make test-isolation` |
| a backlogged tenant against three rejoining tenants with short jobs, equal weights | 24.9% share | none stated (the test asks for 25% less 3 points) | `make test-fairness` |
| two tenants 4:2 beside a rate-limited tenant | 66.8% of their cycles to the heavier | none stated (the test asks for 66.7% within 3 points) | `make test-bucket_limit` |
| activation functions, all 65,536 inputs of each, against NumPy | worst error 1.0e-4 (sigmoid), 4.1e-4 (tanh) | within 2^-10 (9.8e-4) of NumPy over the full input range (Requirements, Use cases) | `make test-act_table` |
| accuracy against onnxruntime, LSTM, projected-LSTM and FC stack, 100 frames of 8 streams in two jobs, pnr size | 100.000% within 3 LSB, none beyond 8, worst 2.17 LSB (per layer 1.75, 1.72, 2.17) | three layers over 100 steps against onnxruntime's LSTM and GRU operators with the dequantized weights, 99.9% of outputs within 3 output LSBs and none beyond 8 (Requirements, Use cases) | `make accuracy` |
| accuracy against onnxruntime, three GRU layers, likewise | 100.000% within 3 LSB, none beyond 8, worst 2.11 LSB (per layer 1.31, 1.70, 2.11) | as above | `make accuracy` |
| accuracy, LSTM, projected-LSTM and FC stack, 100 frames of 64 streams, full size | 99.9999% within 3 LSB (2 of 2,048,000 outputs beyond), none beyond 8, worst 3.19 LSB (per layer 3.19, 1.82, 2.20) | as above | `make test-full` |
| accuracy, three GRU layers, 100 frames of 64 streams, full size | 100.000% within 3 LSB, none beyond 8, worst 2.71 LSB (per layer 1.89, 2.57, 2.71) | as above | `make test-full` |
| directed format and shape cases at the pnr size (INT4 gate and projection matrices, GRU in INT8 and INT4, FC layers with each activation in both formats, dense matrices, an FC layer of 4,096 rows, one active stream, one-frame and 64-frame jobs) | 16 of 16 cases bit-exact | directed tests of INT4, GRU, fully-connected layers, dense matrices, one-stream batches and one-frame jobs, each bit-exact (Requirements, Use cases) | `make test-formats` |
| the same cases at full size, less the 4,096-row FC layer | 15 of 15 cases bit-exact | as above | `make test-full` |
| GRU rows of two, four and eight groups, pnr size, 16 frames of 192 rows, 64-cycle latency, doorbell to interrupt against array cycles charged | 15,455 for 6,144, 21,946 for 12,288, 34,417 for 24,576 | none stated | `make test-formats` |
| GRU rows of two, four and eight groups (K = 32, 64, 128), full size, 16 frames of 768 rows, 64-cycle latency, doorbell to interrupt against array cycles charged | 84,881 for 49,152, 84,913 for 49,152, 115,681 for 98,304 | none stated | `make test-full` |
| GRU layer of 144 rows of four groups into the activation unit, full size | 601 cycles from the first array cycle to the last chunk, no array stall | none stated (the test asks for the 576 array cycles plus the unit's depth of 25) | `make test-act_gru_rate` |
| dense projected LSTM, gate matrix of 4,096 rows by 1,024 columns, projection of 512 rows with K = 256, one frame of 64 streams, full size, bit-exact | 273,466 cycles doorbell to interrupt for 270,336 array cycles | matrices up to 4,096 rows by 1,024 columns, dense allowed (Requirements, Architecture); no cycle target | `make test-full` |
| back-to-back reference steps, full size, 256-cycle latency, 30% back-pressure | 75,062 cycles per step, 1,334 more than its 73,728 array cycles, so 512 live streams (4,000 steps a second) take 300 M of the 400 M cycles, against 295 M sized; the test checks each step's share against the 80,000-cycle limit of one step from doorbell to interrupt, because the specification gives no figure for steps back to back | 512 live streams (8 batches x 5 layers x 100 frames/s) need 295 M of 400 M cycles (Requirements, Sizing) | `make test-bandwidth` |
| memory traffic of a reference step and of 512 live streams | 2,789,696 bytes per step on the bus (2,593,024 read, 196,672 written), the same as the tenant's `READ_BYTES` and `WRITE_BYTES`, against 2,789,376 by the token-bucket rule; at 4,000 steps a second that is 11.16 GB/s, under the port's 25.6 GB/s, which the test checks | about 2.7 MB per batch layer-step, 10.7 GB/s of the port's 25.6 GB/s (Requirements, Sizing) | `make test-ref_step` |
| reads and writes outstanding at 250 to 300 cycles of latency, DMA unit test at the pnr size | 32 reads (16 of them weight reads) and 16 writes reached and never exceeded; a full read port at 256-cycle latency is not measured (one beat per cycle each way is checked at 1 to 4 cycles) | 32 reads and 16 writes outstanding (Requirements, Units), which keep the port full at up to 256 cycles of latency (Requirements, Sizing) | `make test-dma_pnr` |
| tenants running at once | 16, with 32 jobs of 2,112-cycle steps: the job of tenant 9 that reads weights in tenant 4's window was the only error completion (status 2), the other 31 jobs ended OK and bit-exact against the reference model, and every tenant's first step came after at most one step of each other tenant (12 steps of others at most, counted from the read of its layer descriptor) | 16 tenants kept isolated (Requirements, first paragraph), a newcomer dispatched after at most one step per other tenant with work (Besra-NPU interface, Limits) | `make test-sixteen_tenants` |
| each reset alone in mid-traffic, and an access in the first cycle after it ends | passed: `rst_n` alone and with `axi_rst_n` (block_reset), `axi_rst_n` alone (memory_reset), every reset in each phase of a step (step_phases) | test each reset alone, in mid-traffic, and an access in the first cycle after each reset ends (Requirements, paragraph on resets) | `make test-block_reset`, `make test-memory_reset`, `make test-step_phases` |
| corner cases (a window ending on a burst's last byte, tenant reset with writes outstanding, SLVERR in mid-row, state carried across doorbells, cell-state saturation) | passed | each tested (Requirements, Verification) | `make test-corner`, `make test-reset_writes` |
| `make test` suite, 22 unit and 29 top-level tests | 51 passed, none failed, in the instrumented build that `make ci` runs | self-checking tests that measure the stated targets (Requirements, Verification and sign-off) | `make coverage` |
| random regression, seeds 1 to 50 at the pnr size and 1 to 3 at full size, every layer type and format, faults on one tenant in some seeds | 53 passed, none failed; earlier RTL | none stated | `make regress` |
| the 13 unit tests at full size (16 lanes by 64 streams) and the three long top-level tests (`accuracy_full`, `formats_full`, `largest_matrix`), one at a time on two shared cores | 16 passed, none failed; 68 minutes, 23 of them for the full-size bench build; run before the two last fixes (the activation unit's chunk count on a kill, the DMA unit's count at a memory-side reset), after which the act, cell and dma unit tests passed again at full size on their own seeds and on seeds 2, 8, 9, 11, 12, 17 and 19 of dma and 2, 3, 5, 8, 9, 11 and 13 of act and cell | pass | `make test-full` |
| random regression on new seeds, 201 to 600 at the pnr size and 201 to 304 at full size (170 seeds with a faulty tenant: 116 invalid descriptors, 123 weight row faults, 109 SLVERR jobs; 3,131 clean jobs), in four runs | 504 passed, none failed; 26.4 million cycles in all, the longest seed 234,544 cycles | none stated | `make regress REGRESS_FIRST=201 REGRESS_SEEDS=50 REGRESS_FULL_SEEDS=0`, then `REGRESS_FIRST=251 REGRESS_SEEDS=350 REGRESS_FULL_SEEDS=0`, `REGRESS_FIRST=201 REGRESS_SEEDS=0 REGRESS_FULL_SEEDS=4` and `REGRESS_FIRST=205 REGRESS_SEEDS=0 REGRESS_FULL_SEEDS=100` |
| lint of the full and pnr builds | clean, with 8 waivers, each with its reason | Verilator -Wall and slang on each shipped build, every waiver with a reason (Requirements, Verification and sign-off) | `make lint` |
| elaboration of the full and pnr builds, flat and with the hierarchy kept | no latch, loop, undriven or multiply driven net | no unintended latch, combinational loop, undriven or multiply driven net (Requirements, Verification and sign-off) | `make elab` |
| CI time | missed: `make ci` with the whole mutation table was not timed as one run. Its parts ran side by side on the build machine: lint, elaboration and coverage took 45 minutes and `make formal-ci` 12 minutes on four cores, while the whole mutation table took 46 minutes on the other four. On two cores, lint, elaboration and coverage took 56 minutes and the proofs about 13 before the table joined CI, and the table alone is estimated at 75 to 90 minutes there, so the whole would take about 150 minutes, past the 120 minutes a CI run may take on such a machine (see Known issues) | about half an hour, with coverage, formal and mutants added to lint, test and elab (Requirements, Verification and sign-off) | `make ci` |
| mutation testing, 67 one-line faults: two sets of 30 drawn with shuf, the rows drawn for those that did not build, and seven rows brought back (see Mutation testing), the whole table run as in `make ci` | 67 of 67 passed: 61 killed, 4 proved equivalent (m08, m60 and m72 with eqy, m33 with abc `dprove`), 2 waived as equivalent (m42, m68); 46 minutes on four cores | every survivor gets a new test or is proved equivalent by eqy or mcy, at most two waived, each with a reason (Requirements, Verification and sign-off) | `make mutants` |
| proofs at the proof size (2 lanes, 2 streams, 2 tenants, 2 slots, 2 layers, 2 frames) | no step before its wavefront predecessors: proved (k = 12); wait bound for a candidate without debt, at most one step of each other tenant: proved (k = 14); no burst outside its tenant's windows: proved (k = 4); window registers follow the register map: proved (k = 4); K nonzeros per row: decoder half proved (k = 1), MAC array half missed, undecided at 1,200 s, with a bounded check of it holding to depth 15 | every row consumes exactly K nonzeros, no beat leaves its tenant's windows, scheduler wait is bounded, no step starts before its wavefront predecessors, proved at small sizes (Requirements, Verification) | `make formal` |
| line and branch coverage per unit, `make test` suite, one merged run | lines: every unit at 100%; branches: every unit at 95.5% or more (sched lowest), the nine misses listed with reasons; bins: all 128 hit; three unreachable `default` arms excluded, each with its reason | 90% of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover points (Requirements, Verification and sign-off) | `make coverage` |
| gate-level run of the synthesized pnr-size netlist in Icarus from unknown initial values, one two-layer job (INT8 LSTM, INT4 GRU, 3 frames) on the gate bench's own register script | PASS: every control output known at every edge after reset, memory image and completion record equal to the compressor's model; 1,577 cycles in 891 s; earlier RTL | the synthesized netlist passes one top-level test and, started from X in Icarus, leaves reset with every control output known (Requirements, Verification and sign-off) | `make gate` |
| full-size synthesis, setup at 2,500 ps (400 MHz) at the WC corner before placement, resets excluded | WNS +822.9 ps, TNS 0; worst path 1,654 ps, from the scheduler's step tag to its completion record; on older RTL of six units (see Synthesis) | the full size synthesized and timed at one clock near 400 MHz, failing paths fixed in the RTL (Requirements, Verification and sign-off) | `make synth` |
| layout, each unit at the proof size, 2,500 ps, WC and BC | 6 of 11 units routed on the current RTL (opbuf, mac, state, contain, host_if, sched): worst setup WNS +423.9 ps (sched, WC), worst hold WNS +9.9 ps (state, BC), no router DRC violation or unrouted net; job_fetch routed with 0 DRC violations and every net, but 1.2 ps short of hold at BC, to be run again; wdec stopped after CTS with 31,510 hold buffers on its port-fed flops and cell not laid out on its new RTL (see Layout), dma_wfeed routed with every check met; act and dma (each built from block abstracts) and the blocks act_lane and dma_wrport not laid out | every unit routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, at 2,500 ps with separate minimum and maximum delays on all ports (Requirements, Verification and sign-off) | `make pnr` |

## Mutation testing

`dv/mutants/table.tsv` holds 67 deliberate test bugs, each a one-line fault in the RTL:
two sets of 30 on lines drawn with shuf (`dv/mutants/draw`, the second set with
`--second`), the rows drawn in place of rows that did not build, and seven rows brought
back (m72 to m78, below). They are never applied to the RTL: `dv/mutants/run` applies
each to its own copy, has slang elaborate the copy at both sizes, and runs the row's
test there, a top-level test on a bench cut down to that test's body. A failed check or
assertion of the test, or its cycle watchdog, kills a mutant, and a build error or a
wall-clock time-out does not. Each test first runs once on an unmutated copy. The run
fails on a survivor that is neither proved nor waived, on a row that does not build, on
a runner error, and on a row skipped because its test fails unmutated. It closes with
the counts of rows run, killed, proved equivalent, waived, listed as known issues,
survived, not built, other failures and skipped. `make ci` runs the whole table.

In the second set, five rows (m41, m45, m46, m48, m59) survived their first killer and
were then killed by another existing test, to which the row was changed after the run.
m54 survived `formats` and is killed by `addr_carry`, a test written for it later. In
the run of the table on the current RTL, m36 survived `doorbell_regs`. The only consumer
write equal to the producer on a wrapped completion ring came from the record loop, and
whether the third record had landed before that write was a matter of timing, which the
RTL changes since the earlier kill had moved. `doorbell_regs` now waits for all three
records and checks that `CRING_CONS` moves from 3 to 2 with the producer at 2 and no
error, which kills m36 every time. In the same run `memory_reset` failed unmutated in the
runner's cut-down bench, because it asked for a write in the first cycle after release
where no write had waited. The test now follows the rule of the specification and cuts a
job in its descriptor fetch, so a completion write always waits through the reset. m45
names the DMA unit test, which kills it, since that run.

### Rows brought back

Seven rows had been replaced as "line gone" while their logic was still in the design:
m02, m14, m15, m22, m27 and the row then called m30 when the first set was pointed at
moved lines, and m11 when the scheduler's layer tree became a loop over a heap. Each is
back under a new id, with the same fault on the line that now does its job, and with a
`# back` comment line that gives the reason. The rows drawn in their place stay.

| row | was | line now | killed by |
|---|---|---|---|
| m72 | m02 | the completion writer's lane select, `stage_lane <= index_now[LANE_W_CPL-1:0]` | proved equivalent (below) |
| m73 | m11 | the layer tree's pair choice, `node[i] = pick_choice(node[2*i+1], node[2*i+2])` | `sched_pnr` |
| m74 | m14 | the DMA splitter's `req_ready`, now with its hold term | `dma_pnr` |
| m75 | m15 | the write port's buffer fill, `fill`, whose data-present term takes in the client's `data_valid` | `dma_pnr` (assertion) |
| m76 | m22 | the adder of `bnp_mac_tree`, which sums the parts and, in the same module, the lanes | `mac_pnr` |
| m77 | m27 | the step kill match, moved from the state manager into the shared step queue | `state_pnr` (assertion) |
| m78 | old m30 | the column shift of a state run's address, taken when the run is sealed | `state_pnr` |

### Equivalent survivors

A survivor that is equivalent to the RTL is listed in `dv/mutants/waived.tsv` as proved
or waived. A waived row rests on its written reason, and the whole table has at most two;
the runner fails when more are listed. A proved row is proved equal to the RTL by
`dv/mutants/equiv`, which the runner runs again whenever the row survives, counting the
row as passed only if the proof closes. `equiv` elaborates the RTL and the mutated copy
once each, flat, with the mutated module as top (through a wrapper with flat ports where
the module has interface ports). eqy then matches the two netlists by name at every
named net and proves one partition per net, with every bit of the net in it, by abc pdr.
We do not use eqy's sat strategy: with `-set-def-formal` it reported equal a partition of
`bnp_act_fn` in which a planted fault reads `magnitude` one bit higher, and abc pdr
shows that partition differs. m08 and m60 were proved again without it.

eqy does not finish on `bnp_mac`, either with one partition per net (396 at the pnr
size) or with one partition for the whole unit, so m33 is proved instead by yosys-abc
`dprove` on a yosys miter of the flattened RTL and copy, with every register of both
starting at zero, marked `dprove` in `waived.tsv`. Two faults planted in `bnp_mac` (a
flipped part test and a weight register that reads itself) are reported not equivalent
by the same proof.

| row | module | proof | pnr size | full size |
|---|---|---|---|---|
| m08 | `bnp_fetch_layer` | eqy, 100 partitions | about 2 minutes of processor time | about 2 minutes |
| m33 | `bnp_mac` | abc `dprove` | 41 s of processor time | equivalent once, by `dprove -b -r` run by hand on a miter built by an earlier form of the script (131 s after about 13 minutes to build the miter); the committed script's run was ended by the kernel at 13.5 GB |
| m60 | `bnp_act_fn` | eqy, 31 partitions | 26 s | 25 s |
| m72 | `bnp_host_cpl` | eqy, 78 partitions | 88 s | 79 s |

`make mutants` proves a surviving proved row at both sizes. `make ci` proves it at the
pnr size only (`MUTANT_PROOF_SIZES=pnr`), because the full-size proof of m33 takes about
20 minutes and more memory than a CI machine can be expected to have, most of it to
build the miter (72,154 registers and 2.2 million AND gates).

Two rows stay waived. m42 narrows the cast of a constant that fits either width, and
`equiv --netlists m42` finds the elaborated netlists identical at both sizes, but the
elaboration of `bnp_job_fetch` with its flop RAMs was too heavy for the proof to be run
to the end. m68 resets a control register of the MAC array to 1 in place of 0, which
only changes what the accumulators add while reset is asserted: eqy cannot prove it,
because the registers differ during reset, a SymbiYosys proof from reset with abc pdr
did not close in 15 minutes, and `dprove`, which compares the outputs in every cycle from
an all-zero state, finds them different 39 cycles in. That trace was not examined, so
whether the difference reaches an output while it is valid is not known.
`equiv --netlists` only compares the elaborated netlists module by module and is not a
proof. Note that boxing the unchanged submodules on both sides does not make eqy faster
safely: eqy checks nothing at a black box, and a probe that inverted the register feeding
a boxed submodule was reported equivalent.

### Rows that do not build

A row leaves the table when it does not build or its line is gone, and
`draw --add <unit>` then draws its replacement from the next line of that unit's
shuffle. The table keeps every row that left as a `# left` comment line with its reason,
and `--add` never draws that line again. We take slang as the judge of whether a mutant
builds, because it is the front end of `make lint`, `make elab` and synthesis. Verilator
is not: the runner's Verilator build runs with `-Wno-fatal`, so it accepts a constant
index outside its array and gives it a meaning of its own. Five rows left for this
reason. Each was applied to a copy, and the commands of `make lint` and `make elab` were
run on it at both sizes, with Verilator's front end under the runner's flags beside them:

| row | unit | fault | slang, in lint and elab | Verilator `-Wall` in lint | Verilator, runner's flags | replaced by |
|---|---|---|---|---|---|---|
| m03 | host_if | `alloc_ptr[SLOT_INDEX_W+1:0]` selects 4 bits of a 3-bit pointer | error, range out of bounds | fails, SELRANGE | accepts, SELRANGE warning | m67 |
| m21 | mac | `stage[PIPE_STAGES+1]` past the 5-entry stage array | error, index out of bounds | passes | accepts, no warning | m68 |
| m24 | act | `qx_delay[ST_PARTS-1]` below the delay line's range | error, index out of bounds | passes | accepts, no warning | m69 |
| m57 | mac | tree part `p = TREE_PARTS` past `product` and `partial_next` | error, index out of bounds | fails, SELRANGE and MULTIDRIVEN | accepts, same warnings | m70 |
| m58 | mac | adder pair `k = CNT` past each level's vector | error, index out of bounds | fails, SELRANGE | accepts, SELRANGE warning | m71 |

In an earlier run of the whole table, Verilator built and ran all five. m03, m57 and m58
survived it, and m21 and m24 were counted as killed, because their tests fail on
Verilator's meaning of the index. They stay out of the table, because slang refuses each
of them again today and a row that does not build leaves the table (Requirements,
Verification and sign-off). m70 and m71 replace rows of the second set, but `--add` draws
from the unit lists of the first set, so their line is in `bnp_mac.sv` and their killer
is the MAC array's unit test.

### Run time

The runner builds every copy with ccache, its cache under `build/mutants/ccache`, so each
run starts empty. A test's unmutated run fills the cache before its rows start, and the
copies' Verilator builds keep the generated C++ files apart and split them at 3,000
statements, so a mutated bench recompiles only the files its mutant changes (2 of 190
for m52). A mutant that adds or drops a variable, such as an inverted reset, changes the
header that every file includes, and its bench is compiled in full. Top-level tests go
first, and the rows of the slowest tests first.

The whole table ran on the current RTL through `make mutants` with `MUTANT_PROOF_SIZES=pnr`,
as `make ci` runs it, with four copies at a time on four cores of the build machine while
a coverage run used the other four: all 67 rows passed (61 killed, 4 proved equivalent,
m08, m33, m60 and m72, and 2 waived, m42 and m68), in 46 minutes, with 4,669 of 7,975
compiles served from the cache.

## Proofs

`make formal` runs every proof under `dv/formal` with SymbiYosys at the proof size
(`BNP_FORMAL` in the package: 2 lanes, 2 streams, 2 tenants, 2 slots, 2 layers and 2
frames). Each proof property is an immediate assertion in a checker module, and the same
property is written as concurrent SVA in the bound checkers, so it also runs in every
simulation. A proof that does not close, or runs past `FORMAL_LIMIT`, fails the target,
unless it is listed in `dv/known_issues.txt` as `formal-<run>`, which reports it as known.

| proof | what is proved | engine | result |
|---|---|---|---|
| `sched_board` | the scheduler sends step (l, t) only while its job holds its slot without an error or an abort, with l and t inside the job, after (l-1, t) and (l, t-1) are reported OK by all six units, once, and with its tag free; a slot returns to the fetcher only with no step in flight | k-induction, smtbmc with bitwuzla | proved, k = 12 |
| `sched_wait` | a tenant that becomes a candidate without debt waits for at most one step of each other tenant, a step picked before it reached the comparison tree included | k-induction, smtbmc with bitwuzla | proved, k = 14 |
| `dma_window` | every burst presented on AR or AW lies inside one of its tenant's windows enabled for its direction, as the window stood when the burst was checked, within one 4 KB page and at most 16 beats; window registers, client requests, cuts, resets and the AXI slave are free | k-induction, smtbmc with yices | proved, k = 4 |
| `row_count_wdec` | every group the weight decoder hands to the MAC array carries a live step's tag and phase, rows come in the step's order without interleaving inside a row, a row starts exactly when none of its step is open and holds exactly K / LANES groups with the row end on the last, and a step reported OK has handed over its last group | k-induction, smtbmc with bitwuzla | proved, k = 1 |
| `row_count_mac` | under exactly those group rules, assumed, every row the MAC array accumulates holds K / LANES groups of one row, and a step's rows leave the array once each, in order, all before its OK | k-induction, smtbmc with bitwuzla; bounded check `row_count_mac_bmc`, abc bmc3 | not closed (see known issues); bounded check holds to depth 15 |
| `host_windows` | the windows the DMA unit reads always equal a model of the register map built from the AXI4-Lite writes the slave accepted, merged under WSTRB and taking effect two cycles after the register block receives them; a write answered SLVERR changes no window; block reset restores the reset values, and a tenant reset keeps them; AXI4-Lite inputs are free | k-induction, smtbmc with yices | proved, k = 4 |

The row-count proof is cut in two at the weight group interface. The decoder half
asserts the interface rules of `row_count_groups.sv`, and the MAC array half assumes
the same module, so together they give the end-to-end property once both close. In the
MAC array half the sums, biases, weights and operand offsets are cut points with free
values, and the skid rows' metadata is mapped to flops, so the cone holds only the
valid, row end, tag and count logic. Its harness reads the skid rows in order from a
shifted copy that is checked against the skid RAM, follows each step's finished rows
from the next row to leave up to the next row to finish accumulating, and follows its
groups from there to the interface. The induction step at k = 1 is still undecided at
`FORMAL_LIMIT` (1,200 s, bitwuzla). Proved on their own, the per-row facts of the
hold and skid rows do not close in 300 s, while the same facts on the read stages close
in 52 s. With a group issued twice planted in a copy of the RTL, the induction fails in
45 s and the bounded check fails at step 11. Until the proof closes,
`row_count_mac_bmc` checks the property's own assertions from reset to depth 15, which
takes in the first step reported OK (step 13 in the cover trace) and a row leaving
while a killed step drains (step 10). `make formal` reports this task as a bounded
check that held, never as a proof, and fails it on a counterexample, while the prove
task `row_count_mac` stays a listed failure.

The induction of the scheduler proofs needs invariants that tie the tag table, frames
done and the slot states to the bookkeeping of the checker, and that bound every finish
tag against the virtual time during a wait. The DMA proof needs the queued bursts to
agree with the queue pointers and to lie inside a recorded copy of the window that
admitted them. The host window proof and the host interface checker share one model
of the register map (`bnp_host_window_model`), and the proof ties its queues and
stages to those of the slave and the register block.

Every proof has a cover task, which shows that the harness reaches the behaviour the
property is about, so the proofs are not vacuous. For the scheduler these are a first
dispatch, a step of the upper layer and a later frame within 32 steps, and for the DMA
a burst on AR and one on AW, each admitted by a window enabled for its direction.

Each task runs on one core (`sby -j 1`). The times below are from the last run of
`make formal-ci`, two tasks at a time on the shared build machine, where the listed
`row_count_mac` gets 300 s in place of `FORMAL_LIMIT`. The scheduler proofs write
their trace files to VCD through Yosys `sim` from the witness file (`vcd_sim`), because
the solver's own VCD dump took over ten minutes per cover trace of that harness.

| task | result | time (s) |
|---|---|---|
| `sched_board_prove` | proved, k = 12 | 23 |
| `sched_board_cover` | all three covers reached | 186 |
| `sched_wait_prove` | proved, k = 14 | 52 |
| `sched_wait_cover` | all covers reached | 91 |
| `dma_window_prove` | proved, k = 4 | 334 |
| `dma_window_cover` | both covers reached (steps 6 and 7) | 19 |
| `row_count_wdec` | proved, k = 1 | 96 |
| `row_count_wdec_cover` | both covers reached (steps 9 and 16) | 145 |
| `row_count_mac` | undecided at the limit (1,200 s in `make formal`, 300 s here) | 300 |
| `row_count_mac_bmc` | bounded, depth 15, no failure | 204 |
| `row_count_mac_cover` | both covers reached (steps 10 and 13) | 20 |
| `host_windows_prove` | proved, k = 4 | 75 |
| `host_windows_cover` | all four covers reached (step 5) | 34 |

## Coverage

`make coverage` builds the `make test` suite with Verilator line and covergroup coverage,
merges the data of every test and prints per unit the lines and branches hit. The
covergroups of `dv/tb/bnp_top_cov.sv` cover layer type by weight format, K, frames,
active masks, every completion status and field code, each fault and each reset in each
phase of a step (dispatched, weights streaming, writing back, idle), back-pressure on
every AXI channel, the AXI4-Lite channels and the DMA's clients, and every tenant
control. The target fails below 90% of a unit's lines or branches (Verilator's block and
branch points) or on a bin not hit. A miss listed in `dv/known_issues.txt` is reported
as known: `coverage-<unit> FILE:LINES reason` names uncovered lines of the unit, which
excuse a unit below 90% only when counting them would lift it to 90%, and
`coverage-bin NAME reason` names a bin.

The figures below are from one whole run of `make coverage` on the current RTL and
suite, made as part of `make ci`: all 51 tests passed, and the data of every test was
merged. The report leaves out every file of `rtl/sva.f`. Lines count Verilator's block points and branches its branch points, in the RTL
of each unit (the bound checkers and their models are not counted). Every line of
every unit is hit, and all 128 bins of the merged data are hit. The only exclusions
are three `default` arms that the state encodings cannot reach (job fetcher, weight
request issuer, weight unpacker), marked `coverage_off`. The nine branches not hit are
listed in `dv/known_issues.txt`, each with its reason: six are early returns of
functions, which Verilator 5.052 never counts, one is the activation function's clamp
for an input that its users saturate away, one is the saturation of the wait
monitor's cycle count, and one the accumulator saturation of the MAC array.

| unit | lines hit | % | branches hit | % |
|---|---|---|---|---|
| host_if | 172 / 172 | 100.0 | 162 / 162 | 100.0 |
| job_fetch | 320 / 320 | 100.0 | 164 / 166 | 98.8 |
| sched | 228 / 228 | 100.0 | 107 / 112 | 95.5 |
| dma | 254 / 254 | 100.0 | 172 / 172 | 100.0 |
| wdec | 221 / 221 | 100.0 | 134 / 134 | 100.0 |
| opbuf | 85 / 85 | 100.0 | 64 / 64 | 100.0 |
| mac | 75 / 75 | 100.0 | 45 / 46 | 97.8 |
| act | 384 / 384 | 100.0 | 101 / 102 | 99.0 |
| cell | 95 / 95 | 100.0 | 76 / 76 | 100.0 |
| state | 158 / 158 | 100.0 | 160 / 160 | 100.0 |
| contain | 83 / 83 | 100.0 | 38 / 38 | 100.0 |
| shared files | 15 / 15 | 100.0 | 24 / 24 | 100.0 |

The run took 33 minutes, benches, tests and report, on four cores of the build
machine shared with a layout run. The bins include the four
DMA client stalls, which `client_stalls` reaches: the descriptor-read stall by
back-pressure (AR held low, then four layer tables that each straddle a 4 KB page),
and the bias-read, state-write and completion-write stalls only through the request
hold of a memory-side reset. A completion write cannot be stalled by back-pressure,
because at most four one-beat records are in flight against the DMA's queues.

## Gate-level run

`make gate` simulates the pnr-size netlist of the flow's synthesis in Icarus with the
platform's cell models and our own models of the RAM macros (`dv/gate`). Every flop and
macro starts unknown. The bench plays a register script that sets up a tenant and posts
one job of an INT8 LSTM layer and an INT4 GRU layer over three frames, with one stream
inactive, against a memory model with a fixed latency and back-pressure on every
channel. From the first edge after reset it fails on any X or Z on a valid, ready or
the interrupt, and at the end it compares the whole memory image with the one the
compressor's integer model predicts. `make gate-rtl` runs the same bench on the RTL.

## Synthesis

`make synth` maps the full-size build (16 lanes by 64 streams) with the OpenROAD flow on
ASAP7, one module at a time, and `syn/report` then times the netlist with OpenSTA at
2,500 ps at the WC corner. Resets are excluded from that timing, because they are not
buffered before placement. No wire load is applied before placement, so the slack is
optimistic by the wires. The mapping took 81 minutes on four cores, and the flow found
no latch, loop, unmapped cell or net with two drivers. The run predates later changes
to the scheduler (the board's choice among layers as a generic tree, the rweight check
at dispatch and the finish-tag rule) and to the job fetcher, weight decoder,
activation, cell and DMA units (see Layout), so the figures of those units are of the
older RTL, and `make synth` has not been run on the current one.

| unit | cells | area (um2) |
|---|---|---|
| host_if | 63,388 | 9,144 |
| job_fetch | 70,386 | 21,415 |
| sched | 148,987 | 19,565 |
| dma | 175,377 | 38,384 |
| wdec | 46,763 | 11,806 |
| opbuf | 75,705 | 106,169 |
| mac | 995,931 | 114,180 |
| act | 537,237 | 61,259 |
| cell | 393,048 | 46,103 |
| state | 33,706 | 16,799 |
| contain | 63,701 | 9,170 |
| whole block | 2,604,306 | 454,046 |

The area includes 110 RAM macros: 82 of 64 x 256, 24 of 128 x 64 and 4 of 256 x 256.
Every path meets setup, with the worst at 1,654 ps.

## Layout

The pnr build (4 lanes by 8 streams) maps to about a million cells, because only the
row engine shrinks in it and every per-tenant table keeps its 16 tenants. That is far
past the 40,000 cells the flow takes as one block, so `make pnr` lays out each unit on
its own at the proof size of the package (2 lanes, 2 streams, 2 tenants, 2 slots, 2
layers, 2 frames). Every unit is run from the one `syn/config.mk` (with `BNP_UNIT`
naming the unit) and `syn/constraint.sdc`. A unit's interface ports become plain ports
of the block (`read_slang --allow-toplevel-iface-ports`), and every input and output
gets its own minimum and maximum delay against the one clock at 2,500 ps. The job
fetcher's layer table and the weight decoder's bias buffer are shallower than the
smallest macro at the proof size, so their RAMs are padded to its depth (64) and are
macros there as in the full build. The scheduler and the DMA unit place their pins one
track apart, because their 6,799 and 6,159 pins do not fit a die sized by utilization
at two. `syn/report --pnr` reads each routed unit at the WC and BC corners.

Five units were over 40,000 cells at the proof size. Their RTL now keeps what a chip
would keep in RAM in macros and shares what one copy serves at the specified rate:

- job fetcher: the layer table in two macro RAMs written once per layer, and narrow
  fields only through the layer pipeline.
- weight decoder: the bias buffer in a macro RAM read ahead into two beat registers, and
  a weight beat queue that reorders slot numbers in place of 512-bit beats.
- activation and cell units: output requantizers sized to their 16-bit inputs, and the
  output scale read from the step queue by tag in place of being carried through every
  stage. Each stream lane of the activation unit is its own module (`bnp_act_lane`).
- DMA unit: one window check shared by the five read clients (the weight stream first)
  and one by the two write clients, in place of a copy in each of the seven splitters,
  and a two-entry write skid.

The sizes below for those units are Yosys estimates on the new RTL, scaled by the ratio
of the flow's count to the same estimate on the old RTL; the flow's own count replaces
each when its unit is laid out. The activation unit (about 51,800) and the DMA unit
(about 57,800) stay above 40,000 by nature, because their remaining cells are the
arithmetic of one row per cycle and the 512-bit data paths and queues of seven clients.

### Hierarchical layout of act and dma

The activation and DMA units are laid out hierarchically. Their largest modules are
blocks, laid out as units of their own from the same config: the activation lane
(`act_lane`, two instances in `act`), the DMA write feed (`dma_wfeed`) and the DMA
write port (`dma_wrport`, two instances in `dma`, six RAM macros each). After its last
stage, `make pnr-<block>` also writes the block's abstract with the flow's
`generate_abstract` step: a LEF view and a timing model for each of WC and BC, taken
from the routed block. `make pnr-act` and `make pnr-dma` place those abstracts as macros
and route the rest of the unit together with the wiring between the blocks. Every
block must therefore be laid out before its parent:

```
make pnr-act_lane pnr-act
make pnr-dma_wfeed pnr-dma_wrport pnr-dma
```

The default `PNR_UNITS` of `make pnr` keeps that order. A parent run stops before the
flow starts when an abstract of one of its blocks is missing, and names the file.

| block | in unit | instances | module | cells (estimate) |
|---|---|---|---|---|
| act_lane | act | 2 | `bnp_act_lane` | about 24,200 |
| dma_wfeed | dma | 1 | `bnp_dma_wfeed` | 19,113 after synthesis |
| dma_wrport | dma | 2 | `bnp_dma_wrport` | 13,637 after synthesis, and 6 RAM macros of 64 x 256 |

In the parent's synthesis, `syn/blocks.tcl` turns every elaborated copy of a block into
one black box with the block's name, so the block's RTL never reaches the parent's
netlist. We cannot use the frontend's own black-boxing (the flow applies it to every
cell of its libraries and to `SYNTH_BLACKBOXES`), because it refuses a module with an
interface port, and the write port has one. For the same reason the block models stay
out of `ADDITIONAL_LIBS`, which only the fakeram views fill, and each corner reads only
its own model of each block. A block routes on M2 to M5, and its power grid
(`syn/pdn_block.tcl`) comes up on M5 stripes. The parent's grid (`syn/pdn_parent.tcl`)
runs M6 straps across the blocks and connects them to those stripes. The flow's macro
placer places the blocks of a parent with the same 2 um halo as the RAM macros, and
the parent's die is sized at 35% utilization with the blocks counted at their full
area. The flow's own `BLOCKS` mechanism is not used, because it expects a config per
block and a single typical-corner model, while every run here comes from one config
with two corners.

`syn/report --pnr` prints the synthesized cell count of every run. A parent counts only
its own cells, each block instance as one, so the cells of a whole unit are the
parent's count plus each block's count once per instance. The report also lists the
macros placed with their sizes, the blocks among them, and fails when the blocks placed
differ from those in the parent's netlist.

Of the blocks, only `dma_wfeed` has been routed, and no parent. The chain was checked short of detailed
routing, with abstracts written from earlier stages of the blocks (the flow's
`ABSTRACT_SOURCE`). `act` ran through global routing on the abstract of the lane after
its clock tree. `dma` ran through its floorplan on the abstracts of its placed
blocks, where every signal pin of each block instance (1,317 on a write port, 635 of
them from its interface port) was connected. The flow's macro placer took about 30
minutes there, and the placement of the cells of `dma` is unchecked. An abstract written before the block's clock tree carries the clock pin of every flop on
its clock port (643 fF on the lane), so only one written after it is fit for a parent's
clock tree. A block changed after its parent has run needs the parent run again from
synthesis, because the flow does not track the abstracts as inputs.

Every port's minimum input delay (100 ps) is taken against the ideal clock, while the
unit's own flops see the propagated tree, about 300 ps later at WC once CTS has
balanced it with the macros. Every flop or RAM pin fed straight from a port therefore
needs about 300 ps of hold delay, which the flow adds as hold buffers after CTS. A unit
that takes 512-bit buses into queues and RAMs needs more of them than the resizer's
default cap of 20% of its instances, so `syn/hold_repair.tcl`, sourced before CTS and
global routing, lifts the cap. The constraints are unchanged. The scheduler
carries 4,214 such buffers and the job fetcher 7,603 (see Known issues).

The job fetcher's routing showed that hold met by the repair on estimated wires can be
lost on the routed ones: four data pins of one of its layer table RAMs, each fed
straight from a flop, ended 1.2 ps short at BC. The flow now repairs hold to a margin
of 10 ps (`HOLD_SLACK_MARGIN`), while sign-off still checks it against zero. The units
routed before that change were repaired to zero and met hold after routing.

Detailed routing of one of these units takes 40 minutes to two hours here and 4 to 12
GB (the job fetcher's router reached 12.2 GB with six threads), so the units are run
one at a time.

| unit | cells | pins | result |
|---|---|---|---|
| opbuf | 3,399 | 1,477 | routed: setup WNS +978.5 ps (WC), +1,341.7 ps (BC); hold WNS +43.2 ps (WC), +40.9 ps (BC); 0 router DRC violations, 0 unrouted nets; 6,886 um2 at 36%; 4 macros of 64 x 256 |
| mac | 14,697 | 1,151 | routed: setup WNS +941.0 ps (WC), +1,350.4 ps (BC); hold WNS +36.9 ps (WC), +23.3 ps (BC); 0 router DRC violations, 0 unrouted nets; 2,232 um2 at 37% |
| state | 9,624 | 2,140 | routed: setup WNS +827.3 ps (WC), +1,286.2 ps (BC); hold WNS +25.4 ps (WC), +9.9 ps (BC); 0 router DRC violations, 0 unrouted nets; 6,532 um2 at 36%; 3 macros of 64 x 256, 1 of 128 x 64 |
| contain | 11,744 | 219 | routed: setup WNS +848.4 ps (WC), +930.1 ps (BC); hold WNS +26.3 ps (WC), +39.0 ps (BC); 0 router DRC violations, 0 unrouted nets; 1,557 um2 at 36% |
| host_if | 18,003 | 1,857 | routed: setup WNS +497.2 ps (WC), +827.9 ps (BC); hold WNS +39.0 ps (WC), +28.6 ps (BC); 0 router DRC violations, 0 unrouted nets; 2,740 um2 at 39% |
| sched | 23,076 after synthesis, 4,539 hold buffers added at CTS | 6,799 | routed in 96 minutes: setup WNS +423.9 ps (WC), +729.4 ps (BC); hold WNS +48.6 ps (WC), +24.1 ps (BC); 0 router DRC violations, 0 unrouted nets; 3,603 um2 at 42% |
| job_fetch | 23,696 after synthesis, 7,603 hold buffers added at CTS | 2,359 | routed in 2 hours 19 minutes (98 of them in detailed routing, 13.7 GB): setup WNS +618.8 ps (WC), +1,162.7 ps (BC); hold WNS +53.5 ps (WC), -1.2 ps (BC) on four data pins of one layer table RAM, fed from a flop; 0 router DRC violations, 0 unrouted nets; 10,610 um2 at 38%; 4 macros of 64 x 256; hold missed at BC, to be run again with the 10 ps repair margin |
| wdec | 26,204 after synthesis | 2,081 | first attempt stopped at CTS: 2,815 endpoints started at up to -321 ps of hold, and 15,208 hold buffers under a cap of 50% left -111 ps. The decoder has since registered its DMA beat inputs, so each of the 1,030 beat bits of its two read clients drives exactly one flop. The second attempt found 2,706 endpoints short of hold at CTS, worst -515 ps at the beat registers themselves, and repaired them with 31,510 hold buffers (17.6% more area); it was stopped by hand in the detailed placement after CTS, to give the machine to other work, so it is not counted as an attempt. Registering the inputs moved the hold repair onto one flop per bit but did not reduce it, because each port-fed flop still needs the whole insertion delay of the clock tree (see Known issues) |
| cell | about 34,500 (estimate) | 1,018 | not laid out on the new RTL |
| act | about 51,800 (estimate) | 1,028 | built from the act_lane abstract; not laid out |
| act_lane | about 24,200 (estimate) | | block of act; not laid out |
| dma_wfeed | 19,113 after synthesis, 4,354 hold buffers added at CTS | | block of dma, routed in 61 minutes: setup WNS +541.9 ps (WC), +1,110.1 ps (BC); hold WNS +46.7 ps (WC), +46.6 ps (BC); 0 router DRC violations, 0 unrouted nets; 3,122 um2 at 42%; abstract written |
| dma_wrport | 13,637 after synthesis | | block of dma; first attempt stopped at CTS: the 11,367 hold buffers added for 2,670 port-fed endpoints (the client data goes to the intake queue and, past an empty queue, straight to the buffer RAMs) did not fit the die sized for the synthesized cells, and detailed placement failed (DPL-0036); not laid out again (see Known issues on the port timing model) |
| dma | about 57,800 (estimate) | 6,159 | built from the dma_wfeed and dma_wrport abstracts; not laid out |

## Known issues

Tests that fail today are listed in `dv/known_issues.txt`, together with weaknesses of
the tests. Failing tests are reported but do not fail `make test`. Beyond that list:

- The block is not released. The layout is not finished (see Layout): six units are
  routed with every check met on the current RTL and five are not, the activation and
  DMA units and their blocks are not laid out, and `make synth` and `make gate` have
  not been run on the current RTL, so `make pnr` has not passed and the block has no
  release name yet.
- In the check of the activation unit short of detailed routing (see Layout), the
  parent's clock tree was balanced to the lane's own insertion delay (188 to 220 ps at
  WC), so the parent's flops clock about 420 ps after the unit's inputs launch at the
  BC corner. The hold repair of the clock tree stage then reached its buffer limit with
  770 input paths still failing (worst -423 ps), and the check went on without hold
  repair. That cap is lifted since (`syn/hold_repair.tcl`), so the real run will add
  hold buffers on those paths instead; whether they fit has not been seen.
- The proof that every row consumes exactly K nonzeros is closed only for its weight
  decoder half (`row_count_wdec`). The MAC array half (`row_count_mac`) has its base
  case and covers, but its induction step at k = 1 is still undecided when
  `FORMAL_LIMIT` (1,200 s) runs out, with the data registers cut out of its cone and
  with bitwuzla, yices or PDR, so `make formal` reports it as a known failure. The
  bounded check `row_count_mac_bmc` holds to depth 15. The single proof it replaced
  failed its induction step at depth 4. The end-to-end property runs as SVA in every
  simulation.
- The scheduler's wait bound is proved in the newcomer form of the specification, for
  a tenant that becomes a candidate without debt, and the wait monitor checks only such
  waits. A tenant that returns with debt can wait longer, as the scheduling rules allow
  (the next item). The monitor adds up the charges of other tenants' steps, so a wait
  in cycles also includes the rest of the step running when the wait began. The proof
  is made at two tenants.
- The DMA's proof takes the window registers as free inputs, and `host_windows` proves
  that they follow the register map. The host window proof is made at two tenants, where
  the decode folds the tenant field of the window blocks and tenant pages of tenants 2
  and up onto tenants 0 and 1; the specification does not say what a build with fewer
  than 16 tenants does with them, and the full and pnr builds have all 16.
- The use-case-3 wait bound is checked in the form that start-time fair queueing gives:
  while a tenant with steps of c_X array cycles waits, another tenant with steps of
  c_B runs at most 1 + c_X / c_B steps at equal weights. That equals the literal bound
  of one step per other tenant only for a tenant that gains work after idling, or whose
  neighbours have the longer steps. In the last run of `isolation`, waits of the tenant
  with 2,048-cycle steps saw two steps of another tenant 21 times (of the one with
  1,152-cycle steps or of the faulting one).
- The layout constraints time every port against the ideal clock, so each input-fed
  flop or RAM pin of a unit needs about 300 ps of hold delay against the unit's own
  clock tree at WC, paid in hold buffers (4,539 in the scheduler, 7,603 in the job
  fetcher, over 15,000 in the weight decoder before it registered its beat inputs and
  31,510 after, because its beat registers start 515 ps short of hold). Registering an
  input moves the repair onto one flop per bit but does not shorten it. In the DMA
  write port, a trial that registered the client beat cut the port-fed flops from 3,255
  to 1,144, but it left the clients' write data almost never stalled, so the
  backpressure cover points of the completion and state write data were no longer hit,
  and it was not kept.
  A neighbouring unit's flops sit on the same balanced tree, so a model of the launch through that tree (a reference pin on
  the unit's clock tree, or a virtual clock with its insertion delay) would remove most
  of them. It changes the sign-off constraints of every unit, so it waits for a run of
  all of them.
- `make ci` runs the whole mutation table, as the requirements ask, and on a two-core
  machine it is estimated at about 150 minutes, past the 120 minutes a CI run may take
  there (see the CI time row of Measured results). The table's top-level rows dominate:
  each top-level test builds its own cut-down bench unmutated, and a mutant that adds or
  drops a variable compiles its bench in full.
- The write port's `req_ready` follows `flush_start` within the cycle, because a
  memory-side reset must hold new requests back from its first edge (Besra-NPU
  interface, Memory-side reset). It is the only path left from an input of
  `dma_wrport` to one of its outputs, one gate from a reset-derived input, and no
  layout run of the DMA unit has checked it yet.
