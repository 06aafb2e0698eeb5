# Besra-NPU

Besra-NPU is a multi-tenant streaming recurrent-network inference engine: one row
engine of 16 weight lanes by 64 streams (1,024 INT8 multiply-accumulates) on row- and
bank-balanced sparse weights in INT8 or INT4, running LSTM, projected-LSTM, GRU and
fully-connected layers for batches of up to 64 streams with per-stream state. Sixteen
tenants post jobs on their own descriptor rings and share the engine by fair
queueing in array cycles, each confined to its own memory windows. It has a 32-bit
AXI4-Lite register slave and one 512-bit AXI4 memory master, on one clock at 400 MHz.

```
AXI4-Lite ─► host_if ─► job_fetch ─► sched ─► step commands ─► wdec ─► mac ─► act ─► cell ─► state
              │   ▲                    ▲                         opbuf ◄┘            │ m_t    │
              │   contain (drain, abort, reset, counters)        ▲──────────────────┘        │
              ▼                                                                               ▼
           completions         dma: AXI4 master, firewall windows, token buckets ◄── all memory traffic
```

## Features

- Layer-steps in wavefront order per job (step (l,t) after (l-1,t) and (l,t-1)), two
  jobs in flight per tenant, state carried across jobs of a stream group.
- Row- and bank-balanced sparse weights: every row has exactly K nonzeros, each group
  of 16 in 16 distinct column banks; INT8 or INT4, K from 16 to dense.
- Bit-exact fixed-point arithmetic: INT32 accumulation, round-to-nearest-even
  requantization, piecewise-linear sigmoid and tanh, 16-bit cell state.
- Start-time fair queueing across tenants, token-bucket rate limits, four memory
  windows per tenant checked on every burst, per-tenant drain, abort and reset.

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`
and the review of the plan `doc/design_review.rst`. Software sees the block through
`sw/include/bnp_regs.h`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy.

```
make lint test elab
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build (16 x 64) and the pnr build (4 x 8) |
| `make test` | every unit and top-level test, closing with `N passed, N failed` |
| `make test-NAME` | one test directory under `dv/unit` or `dv/top` |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and bad drivers |

`rtl/full.f` and `rtl/pnr.f` are the file lists of the two builds.

## Measured results

None yet.

## Known issues

See `dv/known_issues.txt` for tests that fail today.
