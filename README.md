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
- A separate bus-stage reset (`axi_rst_n`) so that a block reset alone never leaves
  the memory system owed write beats, followed by a quiet period that drops late
  responses.

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`
and the review of the plan `doc/design_review.rst`. Software sees the block through
`sw/include/bnp_regs.h`, which the testbench also reads through DPI-C.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy;
`.ci/run` installs what is missing and then runs the test command:

```
make lint test elab mutants
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build (16 x 64) and the pnr build (4 x 8); waivers in `rtl/lint_waivers.vlt`, each with its reason |
| `make test` | every unit test (`dv/unit`, full and pnr size) and top-level test (`dv/top`), closing with `N passed, N failed` |
| `make test-NAME` | one test directory under `dv/unit` or `dv/top` |
| `make test-random_jobs SEED=N` | the random test on seed N alone (or on a list of seeds in quotes); without `SEED` it runs the fixed seeds 59, 143 and 166 one after another in one simulation |
| `make regress` | the random test on `REGRESS_SEEDS` pnr seeds (default 50) and `REGRESS_FULL_SEEDS` full-size seeds (default 3) from `REGRESS_FIRST` (default 1), one simulation per seed and `REGRESS_JOBS` (default 2) at a time, closing with the count run and the failing seeds; outside CI |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy and run against its unit test |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (full-size synthesis and timing; the pnr build through layout); outside CI |

`rtl/full.f` and `rtl/pnr.f` are the file lists of the two builds, `rtl/sva.f` the
bound checkers used in simulation. Test data comes from the compressor in
`dv/compress`, which prunes, quantizes and packs weights and also holds a second,
independent integer model of the arithmetic.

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
a job posted during the reset) goes out at once.

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| reference projected-LSTM layer-step, doorbell to interrupt, 256-cycle latency, 30% back-pressure, bit-exact | 77,542 cycles | at most 80,000 | `make test-ref_step` |
| back-to-back reference steps | 75,063 cycles per step, 1,335 array stall cycles per step | none stated | `make test-bandwidth` |
| fair shares, four backlogged tenants 8:4:2:2, every 200,000-cycle window after warm-up | worst error 1.1 points | within 3 points | `make test-fairness` |
| newcomer wait with four backlogged tenants | 2 steps of others | at most one step per other tenant | `make test-fairness` |
| a backlogged tenant against three rejoining tenants with short jobs, equal weights | 24.9% share | 25% | `make test-fairness` |
| two tenants 4:2 beside a rate-limited tenant | 66.8% of their cycles to the heavier | 66.7% | `make test-bucket_limit` |
| activation functions, all 65,536 inputs | worst error 1.0e-4 (sigmoid), 4.1e-4 (tanh) | 2^-10 (9.8e-4) | `make test-act_table` |
| random regression, seeds 1 to 100 at the pnr size (38 with a faulty tenant: 27 invalid descriptors, 25 weight row faults, 21 SLVERR jobs; 681 clean jobs) and seeds 1 to 3 at full size | 103 passed | none stated | `make regress REGRESS_SEEDS=100` |
| mutation testing | 27 of 30 killed, 2 waived as equivalent, 1 survivor listed below | every survivor tested, waived or listed | `make mutants` |

The pnr-size layout and full-size timing have not been obtained yet (see below).

## Known issues

Tests that fail today are listed in `dv/known_issues.txt`; they are reported but do
not fail `make test`. Beyond that list:

- Mutant m03 survives: it widens a bit-select past its vector, which Verilator masks
  to the vector width while synthesis drops the write, so no simulated test can see it.
- `make synth` and `make pnr` have not completed. Four units synthesized alone at full
  size (activation, cell update, fetcher, weight decoder) meet setup at 2.5 ns with at
  least 350 ps of slack before placement; the whole top has not been timed, and no
  layout exists.
- Several address adds (operand loader, state manager, fetcher, completion writer) are
  34 to 40 bits wide in one stage, and the token bucket level is a 48-bit three-input
  add in one stage, beyond the one-32-bit-add rule. The scheduler's pick tree compares
  48-bit tags, one comparison per stage. The MAC array's `ready` reaches back through
  the activation unit's row acceptance combinationally. None of these has been timed.
- GRU layers with rows of four groups or fewer run at about half rate, because an n row
  waits until its cell's r row has left the sigmoid.
- The SymbiYosys check of the scheduler's properties (`dv/unit/sched/formal`) did not
  finish at depth 24, so no proof is claimed; the properties run as SVA in simulation.
- Coverage measurement, the accuracy test against onnxruntime and the gate-level run
  of the synthesized netlist do not exist yet.
