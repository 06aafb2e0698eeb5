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

- Layer-steps in wavefront order per job, two jobs in flight per tenant, state carried
  across the jobs of a stream group, and stream reset and active masks.
- Row- and bank-balanced sparse weights in INT8 or INT4, with K from 16 to dense, and a
  check of every row's count, reserved bits and columns.
- Bit-exact fixed-point arithmetic with INT32 accumulation, round-to-nearest-even
  requantization with saturation, table-based piecewise-linear sigmoid and tanh, and
  16-bit cell state.
- Start-time fair queueing across tenants by software-written reciprocal weights, and a
  token-bucket rate limit per tenant at dispatch.
- Four memory windows per tenant checked on every burst, per-tenant drain, abort and
  reset, and per-tenant cycle, byte, job and error counters.
- Descriptor validation that names the failing field, completion entries reserved before
  a job is fetched, and error completions that wait for every response of the job.
- A memory-side reset (`axi_rst_n`) of its own, which answers every request in flight as
  a bus error, and a tenant reset that cuts the tenant's queued bursts from the bus from
  the cycle its `RESET` write is answered.

## Documents

The documents are in `doc/`. Besra-NPU interface specifies the ports, registers, memory
formats and arithmetic, Besra-NPU architecture describes the units, and Design review
keeps the cases that broke the plan. Besra-NPU verification describes how the block is
tested, proved and measured, with every measured figure against its target. Besra-NPU
implementation describes synthesis and layout, with the figures of each unit. Software
sees the block through `sw/include/bnp_regs.h`, which the testbench also reads through
DPI-C.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices and
bitwuzla, and Python 3 with NumPy, onnx and onnxruntime. `.ci/run` installs what is
missing and runs the test command:

```
make ci
```

`make ci` runs lint, elaboration, the proofs, the `make test` suite with coverage and
the mutation table, and fails if any of them fails. It has to finish within 90 minutes
on a two-core machine. Synthesis and layout use the OpenROAD flow on ASAP7 in
`$FLOW_HOME` and run outside CI.

| target | what it runs |
|---|---|
| `make lint`, `make elab` | Verilator and slang lint, and Yosys elaboration, of the full (16 x 64) and pnr (4 x 8) builds |
| `make test` | the unit and top-level tests except the long ones, closing with `N passed, N failed` |
| `make test-NAME` | one test directory under `dv/unit` or `dv/top` |
| `make test-full` | the unit tests at full size and the long top-level tests |
| `make regress` | the random test on many seeds |
| `make coverage` | the `make test` suite with line and covergroup coverage, and the per-unit report |
| `make formal` | every SymbiYosys proof of `dv/formal` |
| `make mutants` | every deliberate test bug of `dv/mutants/table.tsv`, each on its own copy |
| `make synth` | the full-size build through synthesis on ASAP7 |
| `make pnr`, `make pnr-UNIT` | each unit at the proof size through layout |
| `make gate` | the synthesized pnr-size netlist in Icarus from unknown initial values |

Tests that fail today are listed in `dv/known_issues.txt` with their reasons, and are
reported as known without failing `make test`. `TEST_JOBS` sets how many tests run at
once and `TEST_CORES` the cores the builds may use.

## Results

The table sums up the last runs. Besra-NPU verification gives every measured figure with
its target and the run that measured it, and Besra-NPU implementation the synthesis and
layout figures.

| figure | result | target | measured by |
|---|---|---|---|
| CI time on two cores | 46 minutes | about half an hour aimed at, at most 90 minutes | `.ci/run` |
| `make test` suite | 58 of 58 passed | self-checking tests of the stated targets | `make coverage` |
| coverage | every unit at 100% of lines, and at least 95.5% of branches, 128 of 128 bins hit | 90% of lines and branches, and the cover points | `make coverage` |
| proofs at the proof size | row count, tenant windows, wavefront order, and the wait bound of a tenant without debt, all proved | proved at small sizes | `make formal` |
| mutation testing, 67 faults | 61 killed, 5 proved equivalent, 1 waived | every survivor killed or proved equivalent, at most two waived | `make ci` |
| accuracy against onnxruntime | 100.000% within 3 LSB at the pnr size, 99.9999% at full size, none beyond 8 | 99.9% within 3 LSB, none beyond 8 | `make accuracy`, `make test-full` |
| reference layer-step | 77,568 cycles, bit-exact | at most 80,000 cycles, bit-exact | `make test-ref_step` |
| gate-level run of the pnr-size netlist from unknown values | passed, every control output known after reset, memory image equal to the model | the synthesized netlist passes a test and leaves reset with every control output known | `make gate` |
| full-size synthesis at 400 MHz | 2,447,463 cells and 112 RAM macros, setup met at WC before placement with +743.0 ps | the full size synthesized and timed, failing paths fixed in the RTL | `make synth` |
| layout at 400 MHz | every unit and the blocks act_lane, dma_wfeed and dma_wrport routed with every check met, worst setup +170.1 ps (dma, WC), worst hold +5.2 ps (job_fetch and wdec, BC) | every unit routed with every check met | `make pnr-UNIT` for each unit |

## Known issues

Every known issue is listed in `dv/known_issues.txt`, one line and one reason each:
failing tests, uncovered lines, weaknesses of the tests and proofs, missed targets and
departures from the requirements. This is release 1.0, which the `CONFIG` register and
`sw/include/bnp_regs.h` carry. It has no known data corruption or hang, and its misses and
departures from the requirements are those of the list.
