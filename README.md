# Besra-NPU

Besra-NPU is a multi-tenant streaming recurrent-network inference engine. One row engine
of 16 weight lanes by 64 streams (1,024 INT8 multiply-accumulates) runs LSTM,
projected-LSTM, GRU and fully-connected layers on row- and bank-balanced sparse weights in
INT8 or INT4, for batches of up to 64 streams with per-stream state. Sixteen tenants post
jobs on their own descriptor rings and share the engine by fair queueing in array cycles,
each confined to its own memory windows. The block has a 32-bit AXI4-Lite register slave
and one 512-bit AXI4 memory master, on one clock at 400 MHz.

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

- Layer-steps in wavefront order per job, so step (l,t) starts after (l-1,t) and (l,t-1).
  Each tenant has two jobs in flight, state is carried across the jobs of a stream group,
  and jobs take stream reset and active masks.
- Row- and bank-balanced sparse weights in INT8 or INT4, with K from 16 to dense. Every
  row holds exactly K nonzeros, each group of 16 lies in 16 distinct column banks, and
  the decoder checks every row's count, reserved bits and columns.
- Bit-exact fixed-point arithmetic with INT32 accumulation, round-to-nearest-even
  requantization with saturation, piecewise-linear sigmoid and tanh from a generated
  table, and 16-bit cell state.
- Start-time fair queueing across tenants by software-written reciprocal weights, and a
  token-bucket rate limit per tenant at dispatch.
- Four memory windows per tenant checked on every burst, per-tenant drain, abort and
  reset, and per-tenant cycle, byte, job and error counters.
- Descriptor validation that names the failing field in the error completion. Completion
  entries are reserved before a job is fetched, and an error completion waits for every
  response of the failed job.
- A memory-side reset (`axi_rst_n`) of its own. After a block reset the memory system is
  never owed write beats, and a quiet period drops late responses. A memory-side reset
  alone answers every request in flight as a bus error, so the affected jobs end with the
  bus status and nothing waits.
- A tenant reset cuts the tenant's queued bursts from the bus from the cycle its `RESET`
  write is answered, and completes after the responses of those already sent.

The documents are in `doc/`. Besra-NPU interface specifies the ports, registers, memory
formats and arithmetic, Besra-NPU architecture describes the units, and Design review
keeps the cases that broke the plan. Besra-NPU verification describes how the block is
tested, proved and measured, and Besra-NPU implementation how it is synthesized and laid
out, with the figures of each unit. Software sees the block through
`sw/include/bnp_regs.h`, which the testbench also reads through DPI-C.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices and
bitwuzla, and Python 3 with NumPy, onnx and onnxruntime. `.ci/run` installs what is
missing and runs the test command:

```
make ci
```

`make ci` runs `make lint` and `make elab` side by side, then `make formal-ci` one proof
at a time beside `make coverage` (niced, one test per core), then `make mutants` with the
proofs at the pnr size, and fails if any of them fails. `make coverage` is the `make test` suite built once with
coverage, so CI runs the suite once, in its instrumented build. `make elab` runs one Yosys
per build, so lint and the two elaborations share the cores. CI has to finish within 90
minutes on a two-core machine, and is stopped at 120. Synthesis and layout use the
OpenROAD flow on ASAP7 in `$FLOW_HOME` and run outside CI.

`rtl/full.f` and `rtl/pnr.f` are the file lists of the two builds, and `rtl/sva.f` lists
the bound checkers that every simulation adds.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build (16 x 64) and the pnr build (4 x 8), with the waivers of `rtl/lint_waivers.vlt`, each with its reason |
| `make elab` | Yosys elaboration of both builds, flat and with the hierarchy kept, failing on a latch, a loop, or an undriven or multiply driven net |
| `make test` | the unit tests at the pnr size and those without a size, and every top-level test except the three long ones, closing with `N passed, N failed` |
| `make test-NAME` | one test directory under `dv/unit` or `dv/top` |
| `make test-random_jobs SEED=N` | the random test on seed N (or a quoted list of seeds), and without `SEED` on the fixed seeds 59, 143 and 166 |
| `make test-full` | the unit tests at full size and the long top-level tests `accuracy_full`, `formats_full` and `largest_matrix` |
| `make accuracy`, `make accuracy-full` | the accuracy stacks against onnxruntime at the pnr size (part of `make test`) or at full size, printing the comparison |
| `make formats-full`, `make largest-matrix` | the directed format cases at full size, and the dense 4,096 x 1,024 gate matrix |
| `make regress` | the random test on `REGRESS_SEEDS` pnr seeds (50) and `REGRESS_FULL_SEEDS` full-size seeds (3) from `REGRESS_FIRST` (1), `REGRESS_JOBS` (2) at a time |
| `make coverage` | the `make test` suite with line and covergroup coverage, then the per-unit report, failing below 90% of a unit's lines or branches or on an unhit bin unless the miss is a listed known issue |
| `make formal` | every SymbiYosys proof of `dv/formal`, each within `FORMAL_LIMIT` (1,200 s), `FORMAL_JOBS` (2) at a time |
| `make formal-ci` | `make formal` with the proofs listed as known issues cut to 300 s |
| `make mutants` | every row of `dv/mutants/table.tsv` on its own copy, `JOBS` copies at a time (`MUTANTS="m36 m37"` picks rows), closing with the counts |
| `make synth` | the full-size build through synthesis on ASAP7, then the cells, area and setup slack per unit |
| `make pnr`, `make pnr-UNIT` | each unit at the proof size through layout, blocks before the units that place them, each with slack at WC and BC, area, router DRC count and unrouted nets |
| `make gate`, `make gate-rtl` | the synthesized pnr-size netlist in Icarus from unknown initial values, or the same bench on the RTL in Verilator |

Tests that fail today are listed in `dv/known_issues.txt` with their reasons, and are
reported as known without failing `make test`. `TEST_JOBS` sets how many tests run at
once and `TEST_CORES` the cores the builds may use.

## Measured results

Every target is quoted from the requirements with its section, and "none stated" marks a
figure that they set no target for. A row marked "earlier RTL" was measured before later
changes to the RTL and has not been measured again. The other figures come from the last
whole run of `make ci` on the current RTL, or from a run of the row's own target on it.
A miss is marked as one in the result.

| figure | result | target | measured by |
|---|---|---|---|
| reference projected-LSTM layer-step, full size, 64 streams, doorbell to interrupt, 256-cycle latency, 30% random back-pressure | 77,551 cycles, bit-exact | at most 80,000 cycles, bit-exact to the model, at 256-cycle latency with 30% random backpressure (Requirements, Use cases) | `make test-ref_step` |
| fair shares of four backlogged tenants 8:4:2:2 on a reduced model (2,112-cycle steps), every 200,000-cycle window of 1,000,000 cycles after 100,000 of warm-up | worst error 1.1 points | each tenant's share within 3 points of its weight over every 200,000-cycle window after warm-up (Requirements, Use cases) | `make test-fairness` |
| wait of a newly arriving tenant beside four backlogged ones | 2 steps of others | within one quantum per other backlogged tenant, here 4 (Requirements, Use cases) | `make test-fairness` |
| isolation, one tenant with an out-of-window pointer, a wrong K count, SLVERR on its weights, doorbells out of range and past the ring, and a reset in mid-job, beside two others | only that tenant got error completions, and none after its reset. The two others' jobs ended OK and bit-exact against the reference model, and their outputs and completion records were bit-identical to a second run without the faulting tenant | only that tenant gets error completions, and the others' outputs are bit-identical to a run without it (Requirements, Use cases) | `make test-isolation` |
| waits of those two tenants, as steps of each other tenant in one wait | missed in the literal form. Tenant 6 (2,048-cycle steps) waited through up to 2 steps of tenant 11 and 2 of the faulting tenant, tenant 11 through at most 1 of each, and 21 waits saw more than one step of one other tenant. The test checks the start-time fair queueing bound (see Known issues) | the others' waits keep the use-case-2 bound (Requirements, Use cases) | `make test-isolation` |
| a backlogged tenant against three rejoining tenants with short jobs, equal weights | 24.9% share | none stated (the test asks for 25% less 3 points) | `make test-fairness` |
| two tenants 4:2 beside a rate-limited tenant | 66.8% of their cycles to the heavier | none stated (the test asks for 66.7% within 3 points) | `make test-bucket_limit` |
| activation functions, all 65,536 inputs of each, against NumPy | worst error 1.0e-4 (sigmoid), 4.1e-4 (tanh) | within 2^-10 (9.8e-4) of NumPy over the full input range (Requirements, Use cases) | `make test-act_table` |
| accuracy against onnxruntime, LSTM, projected-LSTM and FC stack, 100 frames of 8 streams in two jobs, pnr size | 100.000% within 3 LSB, none beyond 8, worst 2.17 LSB (per layer 1.75, 1.72, 2.17) | three layers over 100 steps against onnxruntime's LSTM and GRU operators with the dequantized weights, 99.9% of outputs within 3 output LSBs and none beyond 8 (Requirements, Use cases) | `make accuracy` |
| accuracy, three GRU layers, likewise | 100.000% within 3 LSB, none beyond 8, worst 2.11 LSB (per layer 1.31, 1.70, 2.11) | as above | `make accuracy` |
| accuracy, LSTM, projected-LSTM and FC stack, 100 frames of 64 streams, full size | 99.9999% within 3 LSB (2 of 2,048,000 beyond), none beyond 8, worst 3.19 LSB (per layer 3.19, 1.82, 2.20), earlier RTL | as above | `make test-full` |
| accuracy, three GRU layers, 100 frames of 64 streams, full size | 100.000% within 3 LSB, none beyond 8, worst 2.71 LSB (per layer 1.89, 2.57, 2.71), earlier RTL | as above | `make test-full` |
| directed format and shape cases, pnr size | 16 of 16 cases bit-exact | directed tests of INT4, GRU, fully-connected layers, dense matrices, one-stream batches and one-frame jobs, each bit-exact (Requirements, Use cases) | `make test-formats` |
| the same cases at full size, less the 4,096-row FC layer | 15 of 15 cases bit-exact, earlier RTL | as above | `make test-full` |
| GRU rows of two, four and eight groups, pnr size, 16 frames of 192 rows, 64-cycle latency, doorbell to interrupt against array cycles charged | 15,455 for 6,144, 21,946 for 12,288, 34,417 for 24,576 | none stated | `make test-formats` |
| the same at full size (K = 32, 64, 128), 16 frames of 768 rows | 84,881 for 49,152, 84,913 for 49,152, 115,681 for 98,304, earlier RTL | none stated | `make test-full` |
| GRU layer of 144 rows of four groups into the activation unit, full size | 601 cycles from the first array cycle to the last chunk, no array stall, earlier RTL | none stated (the test asks for the 576 array cycles plus the unit's depth of 25) | `make test-act_gru_rate` |
| dense projected LSTM, gate matrix of 4,096 rows by 1,024 columns, projection of 512 rows with K = 256, one frame of 64 streams, full size | bit-exact, 273,466 cycles doorbell to interrupt for 270,336 array cycles, earlier RTL | matrices up to 4,096 rows by 1,024 columns, dense allowed (Requirements, Architecture), no cycle target | `make test-full` |
| back-to-back reference steps, full size, 256-cycle latency, 30% back-pressure | 75,062 cycles per step, 1,334 more than its 73,728 array cycles, so 512 live streams (4,000 steps a second) take 300 M of the 400 M cycles, against 295 M sized. The test checks each step's share against the 80,000-cycle limit of one step, because the specification gives no figure for steps back to back | 512 live streams (8 batches x 5 layers x 100 frames/s) need 295 M of 400 M cycles (Requirements, Sizing) | `make test-bandwidth` |
| memory traffic of a reference step and of 512 live streams | 2,789,696 bytes per step on the bus (2,593,024 read, 196,672 written), equal to the tenant's byte counters, against 2,789,376 by the token-bucket rule, so 11.16 GB/s at 4,000 steps a second, under the port's 25.6 GB/s, which the test checks | about 2.7 MB per batch layer-step, 10.7 GB/s of the port's 25.6 GB/s (Requirements, Sizing) | `make test-ref_step` |
| reads and writes outstanding at 250 to 300 cycles of latency, DMA unit test, pnr size | 32 reads (16 of them weight reads) and 16 writes reached and never exceeded. A full read port at 256-cycle latency is not measured, and one beat per cycle each way is checked at 1 to 4 cycles | 32 reads and 16 writes outstanding (Requirements, Units), which keep the port full at up to 256 cycles of latency (Requirements, Sizing) | `make test-dma_pnr` |
| tenants running at once | 16, with 32 jobs of 2,112-cycle steps. The job of tenant 9 that reads weights in tenant 4's window was the only error completion (status 2), the other 31 ended OK and bit-exact, and every tenant's first step came after at most one step of each other tenant (12 steps of others at most, counted from the read of its layer descriptor) | 16 tenants kept isolated (Requirements, first paragraph), a newcomer dispatched after at most one step per other tenant with work (Besra-NPU interface, Limits) | `make test-sixteen_tenants` |
| each reset alone in mid-traffic, and an access in the first cycle after it ends | passed for `rst_n` alone and with `axi_rst_n`, for `axi_rst_n` alone, and for every reset in each phase of a step | test each reset alone, in mid-traffic, and an access in the first cycle after each reset ends (Requirements, paragraph on resets) | `make test-block_reset`, `make test-memory_reset`, `make test-step_phases` |
| corner cases (a window ending on a burst's last byte, tenant reset with writes outstanding, SLVERR in mid-row, state carried across doorbells, cell-state saturation) | passed | each tested (Requirements, Verification) | `make test-corner`, `make test-reset_writes` |
| `make test` suite, 22 unit and 29 top-level tests | 51 passed, none failed, in the instrumented build that `make ci` runs | self-checking tests that measure the stated targets (Requirements, Verification and sign-off) | `make coverage` |
| random regression, seeds 1 to 50 at the pnr size and 1 to 3 at full size | 53 passed, none failed, earlier RTL | none stated | `make regress` |
| random regression, seeds 201 to 600 at the pnr size and 201 to 304 at full size, 170 of them with a faulty tenant (116 invalid descriptors, 123 weight row faults, 109 SLVERR jobs), 3,131 clean jobs | 504 passed, none failed, 26.4 million cycles in all, the longest seed 234,544 cycles, earlier RTL | none stated | `make regress` with `REGRESS_FIRST`, `REGRESS_SEEDS` and `REGRESS_FULL_SEEDS` set, in four runs |
| the 13 unit tests at full size and the three long top-level tests | 16 passed, none failed, in 68 minutes on two shared cores (23 of them for the full-size bench build), earlier RTL. After later fixes to the activation unit's chunk count on a kill and to the DMA unit's count at a memory-side reset, the act, cell and dma unit tests passed again at full size on their own seeds and on seeds 2, 8, 9, 11, 12, 17 and 19 of dma and 2, 3, 5, 8, 9, 11 and 13 of act and cell | pass | `make test-full` |
| lint of the full and pnr builds | clean, with 8 waivers, each with its reason | Verilator -Wall and slang on each shipped build, every waiver with a reason (Requirements, Verification and sign-off) | `make lint` |
| elaboration of the full and pnr builds, flat and with the hierarchy kept | no latch, loop, undriven or multiply driven net | no unintended latch, combinational loop, undriven or multiply driven net (Requirements, Verification and sign-off) | `make elab` |
| CI time | 3,044 s (51 minutes): `.ci/run` passed on a fresh clone with an empty HOME and an empty compiler cache, under `taskset -c 2,3`, while other work used the other cores. Lint and elaboration took 2 minutes, the coverage run 1,709 s with the proofs beside it (5 proved, 6 covers, 1 bounded check, the listed `row_count_mac` time-out), and the mutation table 1,281 s. The machine already had ccache and the Python packages, so `.ci/run` installed nothing | at most 90 minutes on two cores, and the requirements aim at about half an hour, with coverage, formal and mutants added to lint, test and elab (Requirements, Verification and sign-off) | `env -i HOME=<empty folder> PATH="$PATH" taskset -c 2,3 .ci/run` |
| mutation testing, the whole table of 67 one-line faults | 67 of 67 passed in 1,281 s on two cores within the timed `make ci` above. 61 are killed, 5 proved equivalent (m08, m33, m42, m60, m72) and 1 waived as equivalent (m68). m42 was proved after that run, by identical flat netlists, in `make mutants MUTANTS="m42 m68"` | every survivor gets a new test or is proved equivalent by eqy or mcy, at most two waived, each with a reason (Requirements, Verification and sign-off) | `make mutants` |
| proofs at the proof size (2 lanes, streams, tenants, slots, layers and frames) | wavefront order proved (k = 12), wait bound for a candidate without debt proved (k = 14), bursts inside their tenant's windows proved (k = 4), window registers following the register map proved (k = 4). K nonzeros per row is proved for the decoder half (k = 1) and for the MAC array half (k = 1, in nine tasks that each assume the others' invariants one cycle late) | every row consumes exactly K nonzeros, no beat leaves its tenant's windows, scheduler wait is bounded, no step starts before its wavefront predecessors, proved at small sizes (Requirements, Verification) | `make formal` |
| line and branch coverage per unit, `make test` suite merged | every unit at 100% of lines and at least 95.5% of branches (sched lowest), 128 of 128 bins hit, 3 unreachable `default` arms excluded, each with its reason | 90% of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover points (Requirements, Verification and sign-off) | `make coverage` |
| gate-level run of the synthesized pnr-size netlist in Icarus from unknown initial values, one two-layer job on the gate bench's own register script | passed, with every control output known at every edge after reset and the memory image and completion record equal to the compressor's model, 1,577 cycles in 891 s, earlier RTL | the synthesized netlist passes one top-level test and, started from X in Icarus, leaves reset with every control output known (Requirements, Verification and sign-off) | `make gate` |
| full-size synthesis, setup at 2,500 ps at the WC corner before placement, resets excluded | WNS +822.9 ps, TNS 0, worst path 1,654 ps from the scheduler's step tag to its completion record, earlier RTL of six units | the full size synthesized and timed at one clock near 400 MHz, failing paths fixed in the RTL (Requirements, Verification and sign-off) | `make synth` |
| layout of each unit at the proof size, 2,500 ps, WC and BC, ports timed against the clock at the unit's own flops | 6 of 11 units routed on the current RTL with every check met (opbuf, contain, state, mac, host_if, sched): worst setup WNS +319.1 ps (sched, WC), worst hold WNS +9.8 ps (contain, BC), no router DRC violation or unrouted net. job_fetch, wdec, cell, act, dma and the blocks act_lane, dma_wfeed and dma_wrport are not laid out under this model | every unit routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, at 2,500 ps with separate minimum and maximum delays on all ports (Requirements, Verification and sign-off) | `make pnr` |

## Known issues

Failing tests and the weaknesses of tests are listed in `dv/known_issues.txt`, one line
and one reason each. Beyond that list:

- The block is not released, because `make pnr` has not passed (see the layout row) and `make synth` and `make gate` have not run on the current RTL.
- Five units (job_fetch, wdec, cell, act, dma) and the three blocks of act and dma are not yet laid out with the ports timed against the unit's own clock tree.
- The port reference is one flop of the unit, picked by name, so the skew between it and the other flops shows in the port slack (about 120 ps at the weight decoder's beat registers after CTS, repaired by its hold buffers).
- How the parent act meets its lanes' ports, with its clock tree balanced to the lane's own insertion delay, has not been seen in a layout.
- The write port's `req_ready` follows `flush_start` within the cycle, and no layout of the DMA unit has timed that path yet.
- The wait bound is proved only for a tenant that becomes a candidate without debt, at two tenants, and a tenant returning with debt can wait longer.
- Use case 3's wait bound on the other tenants holds only in the start-time fair queueing form, in which a wait can see two shorter steps of one other tenant.
- The DMA window proof takes the window registers as free inputs, and the host window proof at two tenants folds tenants 2 and up onto 0 and 1.
- Mutant m68 is waived on its reason: it reaches an output only after a weight group that breaks the group protocol, which is argued from the `dprove` trace. A from-reset proof under the array's input rules (`dv/mutants/equiv --protocol m68`) stays open at its 900 s limit at the pnr size, and no full-size proof was tried.
- The committed proof of m33 needs more than 13 GB at full size, so CI proves proved survivors at the pnr size only.
- `make ci` takes about 51 minutes on two cores, within the 90 minutes allowed there but not the half hour the requirements aim at.
- The top-level bench keeps its own classes apart from the design's so that they compile at `-O0`, which costs run time: `accuracy` ran in 98 s against 82 s on a bench built the old way.
- CI runs only the coverage build, so a test that depends on Verilator's evaluation order could pass there and fail in `make test`.
