# Besra-NPU

Besra-NPU is a multi-tenant streaming recurrent-network inference engine. Two row engines,
each of 16 weight lanes by 64 streams (1,024 INT8 multiply-accumulates), run LSTM,
projected-LSTM, GRU and fully-connected layers on row- and bank-balanced sparse weights in
INT8 or INT4, for batches of up to 64 streams with per-stream state. Both engines work on
the same layer-step and take its cells or rows in turn. Sixteen tenants post jobs on their
own descriptor rings and share the engines by fair queueing in array cycles, each confined
to its own memory windows. The block has a 32-bit AXI4-Lite register slave and one 512-bit
AXI4 memory master, on one clock at 400 MHz.

```
            ┌──────────┐   ┌───────────┐   ┌───────┐  step commands to nine units
AXI4-Lite ─►│ host_if  ├──►│ job_fetch ├──►│ sched ├─────────────────────────────┐
            └┬────▲────┘   └───────────┘   └───▲───┘                             │
             │    │ contain (drain, abort,     │ done / error per step and unit  ▼
             │    │  reset, counters)          │       ┌──────┐ units 0, 2 .. ┌──────────────┐
             │    └────────────────────────────┤       │ wdec ├──────────────►│ engine 0     │
             ▼                                 │       └──┬───┘               │ mac act cell │
        completions                            │          └─ units 1, 3 .. ──►├──────────────┤
                                               │       ┌───────┐ operands     │ engine 1     │
                                               │       │ opbuf │◄────────────►│ mac act cell │
                                               │       └───────┘ m_t          └──────┬───────┘
                                               │       ┌───────┐ records, columns    │
                                               └───────┤ state │◄────────────────────┘
                                                       └───────┘
   dma: AXI4 master, splitting, firewall windows, token buckets, quiet period ◄── all memory traffic
```

## Features

- Two row engines on the same layer-step. The cells of a gate matrix and the rows of a
  projection or FC matrix are dealt to them in turn, each engine reads its own copy of the
  operand buffer, and the state manager writes their columns back in the dealt order, so
  every memory format and model stays as it was for one engine. The read-only register
  `ENGINES` (0x034) gives the engine count.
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
keeps the faults found in the architecture and how each was mended. Besra-NPU
verification describes how the block is tested, proved and measured, with every measured
figure against its target. Besra-NPU implementation describes synthesis and layout, with
the figures of each unit. Software sees the block through `sw/include/bnp_regs.h`, which
the testbench also reads through DPI-C.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang` and its ABC, SymbiYosys with
yices, bitwuzla and boolector, eqy, and Python 3 with NumPy, onnx and onnxruntime.
`.ci/run` installs the build tools and Python packages that are missing, stops if a
simulator or proof tool is absent, and runs the test command:

```
make ci
```

`make ci` runs lint, elaboration, the proofs, the `make test` suite with coverage and
the mutation table, and fails if any of them fails. It finishes within 90 minutes on a
two-core machine (see Results). Synthesis and layout use the OpenROAD flow on ASAP7 in
`$FLOW_HOME` and run outside CI.

| target | what it runs |
|---|---|
| `make lint`, `make elab` | Verilator and slang lint, and Yosys elaboration, of the full (16 x 64) and pnr (4 x 8) builds |
| `make test` | every unit test but the full-size twins of the pnr-size ones, and the top-level tests except the long ones, closing with `N passed, N failed` |
| `make test-NAME` | one test directory under `dv/unit` or `dv/top` |
| `make test-full` | the full-size twins of the pnr-size unit tests, and the long top-level tests |
| `make regress` | the random test on many seeds |
| `make rate-sweep` | the five step rates with every buffer at six page offsets, under both read orders of the memory |
| `make coverage` | the `make test` suite with line and covergroup coverage, and the per-unit report |
| `make formal` | every SymbiYosys proof of `dv/formal` |
| `make mutants` | every deliberate test bug of `dv/mutants/table.tsv`, each on its own copy |
| `make synth` | the full-size build through synthesis on ASAP7 |
| `make pnr`, `make pnr-UNIT` | each unit at the proof size through layout, from an empty work folder unless `PNR_KEEP=1` |
| `make pnr-report-UNIT` | the sign-off report of a finished layout against the current constraints |
| `make min-launch` | the earliest change at a unit input against the minimum input delay, in OpenSTA |
| `make gate` | the synthesized pnr-size netlist in Icarus from unknown initial values |
| `make gate-rtl` | the same bench on the RTL with the macro models, in Verilator |

A failing test that is listed as a known issue is reported as known and does not fail
`make test`. `TEST_JOBS` sets how many tests run at once and `TEST_CORES` the cores the
builds may use.

## Results

Unless a row says otherwise, a figure comes from the timed `make ci` run on the current
RTL, which passed in 73.5 minutes on two cores beside layout flows. A row marked "release
1.0" was measured on the RTL of release 1.0, with one row engine, and has not been
measured on two engines. The rates are per step within two jobs of many frames running
side by side, at full size, and at 256 cycles of latency without back-pressure unless
the row says otherwise. The interface asks for them at any placement that the memory
formats allow.

| figure | result | target | measured by |
|---|---|---|---|
| reference layer-step, doorbell to interrupt, 256-cycle latency, 30% back-pressure | 59,996 cycles, bit-exact | at most 64,000 cycles | `make ci` (test `ref_step_latency`) |
| the same against the requirement | 60,049 cycles, bit-exact | at most 80,000 cycles, bit-exact | `make ci` (test `ref_step`) |
| reference steps at INT8 | 40,576 cycles per step, bit-exact | at most 44,000 | `make ci` (test `rate_ref_int8`) |
| the same with every buffer 704 bytes past a 4 KB boundary | 40,574 cycles per step, bit-exact | at most 44,000 | `make ci` (test `rate_ref_int8_offset`) |
| reference steps, INT4 gate and projection matrices | 37,528 cycles per step, bit-exact | at most 39,000 | `make ci` (test `rate_ref_int4`) |
| dense INT4 LSTM, rows of 1,024 columns | 65,671 cycles per step, bit-exact | at most 68,813 (5% above the charge of 65,536) | `make ci` (test `rate_lstm_dense`) |
| GRU, rows of four groups | 5,425 cycles per step, bit-exact | at most 5,578 (5% above the 5,312 read beats) | `make ci` (test `rate_gru`) |
| the same with every buffer 960 bytes past a 4 KB boundary, from a memory that serves reads oldest first | 5,335 cycles per step, bit-exact | at most 5,578 | `make ci` (test `rate_gru_offset`) |
| FC, rows of one group | 2,047 cycles per step, bit-exact | at most 2,150 (5% above the charge of 2,048) | `make ci` (test `rate_fc`) |
| the five step rates with every buffer at six page offsets, each under both read orders of the memory | 60 of 60 within their bounds, bit-exact; the closest to its bound, GRU at 4,032 bytes in random order, 5,437 cycles per step (2.5% under 5,578) | the bounds above at any placement | `make rate-sweep` |
| reference steps back to back, 30% back-pressure | 58,730 cycles per step, so 512 live streams take 235 M of 400 M cycles | 295 M of 400 M cycles | `make ci` (test `bandwidth`) |
| `make test` suite, 74 tests | 74 of 74 passed in the coverage build, `accuracy` included | self-checking tests of the stated targets | `make test`, `make ci` |
| lint and elaboration | clean, 8 waivers with their reasons | no latch, loop or bad driver | `make lint`, `make elab` |
| proofs at the proof size | wavefront order, the wait bound of a tenant without debt, tenant windows, window registers, the dealt order of the state deal and column merge, and the MAC array half of the row count for each engine proved. The group queue of one engine is proved at a depth of eight. The decoder half of the row count is not proved for two engines, because its two walk tasks time out (300 s in the timed `make ci` run, 1,200 s under `make formal` before the decoder's page cut), although its rules and state tasks prove (known issues). The bounded task `row_count_wdec_bmc` held to depth 10 in 391 s of its 1,200 s limit. | proved at small sizes | `make ci` (`make formal-ci`), `make formal` |
| CI time on two cores | 73.5 minutes (4,408 s), passed, under `taskset -c 0,1` beside layout flows on the other cores, so within the 90 minutes but over the half hour (stages in Besra-NPU verification, Results, and known issue ci-time) | about half an hour aimed at, at most 90 minutes | `.ci/run` |
| coverage | every unit at 97.9% of lines or more and at least 95.5% of branches, 137 of 137 bins hit | 90% of lines and branches, and the cover points | `make coverage` |
| mutation testing, 89 faults | 79 killed (m104 and m105 by `dma_pnr`), 8 proved equivalent, 1 waived and 1 survivor listed as a known issue (m101), in 1,516 s for the whole table | every survivor killed or proved equivalent, at most two waived | `make ci` |
| accuracy against onnxruntime | passed at the pnr size, and 99.9999% within 3 LSB and none beyond 8 at full size (release 1.0) | 99.9% within 3 LSB, none beyond 8 | `make accuracy`, `make test-full` |
| gate-level run of the pnr-size netlist from unknown values | passed on the current RTL, every control output known after reset, memory image equal to the model, 1,206 cycles doorbell to interrupt | the synthesized netlist passes a test and leaves reset with every control output known | `make gate`, `make gate-rtl` |
| full-size synthesis at 400 MHz | 4,388,361 cells and 180 RAM macros, setup met at WC before placement with +768.3 ps and no unconstrained endpoint | the full size synthesized and timed, failing paths fixed in the RTL | `make synth` |
| layout at 400 MHz | on the current RTL, opbuf, contain, state, mac, host_if, sched, job_fetch, cell, wdec_unpack, wdec_queue, act_lane, act, dma_wfeed and dma_wrport routed and meeting every check against the current constraints, worst setup +243.2 ps (wdec_unpack, WC), worst hold +1.8 ps (wdec_queue, BC). A miss for the parents: wdec reaches global routing with no overflow under its hand placement, but misses setup there by 234 ps at WC and has not been routed further, and the second routing of dma after the hold repair on the routed wires has not run in its current form (Besra-NPU implementation, Results) | every unit routed with every check met | `make pnr-UNIT` for each unit, timed again by `make pnr-report-UNIT` where laid out under the earlier minimum delays |

## Known issues

Every known issue is listed in `dv/known_issues.txt`, one line and one reason each:
failing tests, uncovered lines, weaknesses of the tests and proofs, missed targets and
departures from the requirements. The `CONFIG` register and `sw/include/bnp_regs.h` give
release 1.0, with minor release 0, and the release that carries the second row engine
has not been named. The full-size tests of `make test-full` and the random regression
have not run on the two-engine RTL.
