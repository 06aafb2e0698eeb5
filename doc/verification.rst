=======================
Besra-NPU verification
=======================

We verify the block in simulation against one transaction-level reference model, and
prove at small sizes the invariants that simulation misses most easily. Every test is
self-checking and runs with the bound checkers of ``rtl/sva.f``, so every concurrent
assertion of the design is live in every simulation. Coverage shows what the suite
reaches, and a table of deliberate one-line faults shows that the suite notices when
the RTL is wrong. ``make ci`` runs all of it, and the long runs have targets of their
own outside CI.

A figure below names the make target that measured it. Where a figure was measured
before later changes to the RTL, it says so.

Testbench
=========

The top-level bench (``dv/tb/tb_top.sv``) instantiates ``bnp_top`` with its flat ports,
one bus-functional model on each port, the reference model and the cover groups. It is
built once per size with Verilator, with the bodies of the tests that run at that size,
and every top-level test of that size runs on the same build. ``dv/tb/build_top`` writes
the list of bodies into the build folder, so a run of one test builds that body alone. A
test is at the pnr size (4 lanes by 8 streams) when its ``flags`` file holds
``+define+BNP_PNR``, and at full size (16 by 64) otherwise. The test body is a task
``test_NAME`` in ``dv/top/NAME/test_NAME.svh``, inside a named block that keeps its
parameters, helpers and monitors apart from the other tests, and ``+test=NAME`` picks it
at run time.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - model
     - module
     - behaviour
   * - AXI4-Lite master
     - ``bnp_axil_master``
     - Register reads and writes by header name, with random skew between address and
       data and random back-pressure on the responses. Every write carries the
       response it expects (OKAY unless the test asks for SLVERR), and any other
       response fails the test. It also checks the slave's response rules (payload
       held until ready, no response without a request, none during reset). One
       access at a time is the default, and ``write_read`` opens a write and a read
       together, with AW, W and AR each sent after its own delay. The slave must then
       answer the two in the order it accepted them (a write counts as accepted with
       both AW and W) and neither before it is accepted.
   * - AXI4 memory
     - ``bnp_axi_mem``
     - A sparse memory image behind a 512-bit slave. Each burst gets a random latency in
       a set range (1 to 300 cycles by default) and every channel a random back-pressure
       percentage. Read data of ready IDs is interleaved one beat at a time, or served
       oldest first, burst by burst, when a rate test or ``+rate_in_order`` asks.
       Address ranges can answer SLVERR or DECERR on reads or writes, write responses in
       a range can be held, ARREADY can be closed, and the read bursts of one ID can be
       given extra latency. Write data lands in the image only when its response is
       sent. The model checks alignment, length, 4 KB crossings, size, burst type, cache
       and protection fields, payloads held until ready, and valid and ready never
       unknown.
   * - interrupt monitor
     - ``bnp_irq_mon``
     - Counts each tenant's interrupt rises, and counts a rise of a tenant outside the
       allowed set as an error.

The models check themselves in the ``axi_bfm`` unit test.

A test loads its case files (a memory image and a job list) into the memory model and
the reference model, programs windows, weights and rings for each tenant, rings the
doorbells batch by batch and collects the completion records. At the end the bench
checks every job's completion record against the model's, the count of records and of
completion writes, and the whole memory image outside the completion rings. For each
tenant of the case it reads ``DRING_HEAD`` and the ``ARRAY_CYCLES``, ``JOBS``, ``ERRORS``
and ``DENIALS`` counters. After every consumer write the bench reads ``CRING_CONS`` back.

The bench keeps an expected ``ERR_STATUS`` for all 16 tenants and compares every
tenant's register with it at each check and at the end of the test. JOB_ERROR is
expected once the bench has taken a record whose status is not OK, and a test adds the
bits of the faults it causes on purpose (a doorbell out of range or past the ring, a
consumer index out of range, a lost completion record). A block reset, an accepted
``RESET`` write of the tenant and the write-one-to-clear writes clear the expected bits
as the register map says. Protocol errors of either bus model and
interrupt errors fail the test as well.

The bench also checks the ports around the block reset at every edge. From the second
cycle of ``rst_n`` low the AXI4-Lite slave offers and takes nothing and RREADY and
BREADY are low, and from the second cycle after release RREADY and BREADY are high while
``axi_rst_n`` is high. Every completion write is one beat whose strobes cover exactly
one 16-byte record. A zero strobe is let through because the bus stage may finish a
cut burst that way after a block reset.

Four more checks run in every test. Every read and write burst must lie wholly inside a
window that allows its direction. The bench learns the windows from the register writes
it sees and keeps every setting a window has had since the last block reset, because a
burst checked before a window was narrowed may still go out. The bus carries no tenant,
so a burst inside another tenant's window passes this check and shows only in the image
compare and the records. Read IDs must be 0 to 4 and write IDs 5 or 6. A tenant's
``irq`` must stay low while its ``INT_ENABLE`` is zero, and a ``STATUS`` read that
returns IDLE must have seen the master quiet for at least one cycle during the read.
At the end each test prints how many bursts, window settings, masked cycles and IDLE
reads these checks saw.

Every burst must also carry the ID of the client that owns the lines it touches. When a
doorbell is written, the bench takes the tenant's descriptor ring (ID 0 for reads) and
completion ring (ID 6 for writes, taken again at every ``CRING_SIZE`` write) from the
register writes it has seen, taking back any that the block answers with SLVERR, and
parses every descriptor on the ring with the reference model's own parser. A job's model
header and layer descriptors belong to ID 0. A job that passes validation adds its weight
groups (ID 1), bias arrays (ID 2), input frames and h records (ID 3 for reads), cell
records (ID 4 for reads) and its state and outputs (ID 5 for writes). Each line keeps the
union of its clients from the loading of the case on, across resets. A beat on a line
whose owners lack the burst's ID fails the test, and so does a beat on a line that no ring
and no job owns in the burst's direction. No reset is exempt, because the owners are kept,
so a burst presented before a reset and accepted after it is checked against the lines it
was issued for.

The write strobes are checked per job. The bench takes a job when the engine reads its
descriptor and gives each line of the job's state and output the bytes of the streams in
its own active mask. A tenant's jobs on one stream group run one after the other, and a
job's completion record is written only after every write of the job has its response, so
the job that writes a line of the group is the oldest one whose record has not gone out
(the bench reads the job ID from the record's write beat). A write beat that strobes a byte
outside that job's streams fails, since streams outside ``active_mask`` are never written,
and so does a nonzero strobe on such a line while no job that writes it is running. The
second job of a group may start before the first job's record is on the bus, so a write
beat of the second job that goes out before that record is checked against the first
job's streams (listed as a known issue). A line
shared by jobs of different stream groups or tenants allows the union of their running
jobs, because the bus does not say which of them wrote.

The bench follows the resets as the interface describes them. A tenant reset or a block
reset drops the tenant's jobs, which stay in place for their bursts in flight until the
tenant reads a descriptor that it presented after the reset. A descriptor read answered
with an error, or cut by a memory-side reset, ends its job. A record can also vanish
without reaching the bus, when the firewall denies it or a memory-side reset loses it. A
job that was open at a memory-side reset, or whose tenant's completion ring is not wholly
inside one write window, therefore lets the next job of its group write beside it until a
record of the group is seen, and a record ends every older job of its group. Each test
prints the bursts and write beats checked, the beats on lines of no client, the jobs
fetched and how each ended.

A deal monitor (``dv/tb/bnp_top_engines.svh``) follows the group stream of each row
engine, and the tests of the two engines (``shapes``, ``engine_faults``,
``engine_resets`` and ``merge_stall``) turn its checks on. Every group an engine takes
must belong to a dispatched step and to one of the engine's own units (u mod 2 equal to
its index), the engine must take its units in order and each whole (rows i, f, g, o or
r, z, n of a cell in turn, opened by a start-of-row group), and ``last`` must come
exactly on the final row of the engine's final unit of the phase. The columns that each
cell update hands to the state manager follow the same rules: the engine's own units in
order, the projection rows after the cells, exactly the destinations that the layer type
writes, and ``last`` on the engine's final column of the step. The monitor also follows
the step protocol on all nine step interfaces. Every command must be taken by all nine
units in the same cycle, each unit must report exactly one done per command in command
order, and a kill must reach the MAC array, activation unit and cell update of both
engines in the same cycle. With ``deal_complete`` set, as in ``shapes`` and
``merge_stall``, an engine's MAC array that reports a step done must have taken every
unit dealt to it, and every column of both engines must have been handed over when the
state manager reports the step. The monitor sees the columns as they are handed over,
not the order in which the merge writes them, which only the bit-exact memory image
covers (listed as a known issue).

Every top-level test also checks the weight decoder's read limits on the bus: at most
384 weight beats (24 bursts of 16) requested and not yet returned, and bias bursts of
at most 8 beats. It counts beats, not bursts, so more short bursts than the decoder's
limits of 24 weight and 8 bias bursts would pass here. Only the weight decoder's unit
bench counts the bursts, at the decoder's own ports (listed as a known issue).

A cycle watchdog (5,000,000 cycles, ``+watchdog=N``) ends a hung test as a failure, and
``+seed=N`` sets the seed of every random choice. The memory model, the register port
and the test body each draw from a stream of their own, seeded from the test's name and
the seed, and no test calls ``$urandom``. Verilator answers ``$urandom`` from the
generator of the process it last started, so a shared generator would give a test other
figures in the all-test build than built alone.

Reference model
===============

The reference model (``bnp_ref_model`` in ``dv/tb``) is a bit-exact, transaction-level
model of a job on a memory image, written from the Besra-NPU interface. It parses the
descriptor and layer descriptors, validates every field in the order of the validation
table, decodes each matrix with its row checks, applies the window and bus-error faults
of the tenant, runs every layer-step of every stream, and writes the outputs, state and
completion record back into its own copy of the image. It also gives the array cycles
that the scheduler must charge, with each matrix's units dealt to the two row engines.

The rounding, saturation and activation functions exist once in the testbench, in
``bnp_arith_pkg`` (``dv/common``), which the reference model and the unit benches
import. The ``ref_model`` unit test runs the model on 40 random jobs at the pnr size and
16 at full size, with invalid descriptors and bad rows among them, and compares every
result with the compressor's own integer model, which was written separately in Python.
It does so twice, once with cell counts and projection widths in multiples of ``LANES``
and once with any count (one cell, odd counts, a projection of one row, and layers whose
input or recurrent width is below ``LANES``). The charge of every job that runs is
compared with the compressor's own sum, and a few charges worked by hand (the reference
step's 36,864 among them) are checked as well. It also checks the activation table
against the compressor's.

Test data and the compressor
============================

Test data comes from the compressor, ``dv/compress/bnp_compress.py``, written with NumPy.
It prunes each matrix part to exactly K nonzeros per row, K / LANES of them in each
column bank, keeping the largest magnitudes, quantizes per gate and part to INT8 or
INT4, and packs the weight groups, bias arrays, layer descriptors and model header in
the formats of the Besra-NPU interface. It can plant format faults (a wrong end of row,
reserved bits set, a column outside its part) and invalid descriptor fields. A case is
written as ``NAME.mem`` (the memory image) and ``NAME.jobs`` (tenants, rings and jobs).

The small committed cases are in ``dv/tests/cases``. The others are written into the
run directory by the test's ``prepare`` script. ``bnp_cases_formats.py`` writes the
directed format cases and the accuracy stacks, ``bnp_cases_random.py`` the random
cases, ``bnp_cases_corner.py`` the corner cases, ``bnp_cases_carry.py`` the address
carry cases, and ``bnp_cases_engines.py`` the cases that the two row engines share
unevenly. A matrix part need not start or end on a bank boundary, so the compressor
picks each bank's columns from those of the part that fall in the bank.

The compressor also holds an integer model of the arithmetic, separate from the
SystemVerilog one. The ``ref_model`` unit test and the random test compare the two, and
the gate-level run takes its expected memory image from it.

Running the tests
=================

``dv/run_tests BUILD DIR...`` builds and runs the tests in the given directories, and
``make test``, ``make test-NAME`` and ``make coverage`` call it. It first builds each size
of the top-level bench that the requested tests need (``top_pnr`` and ``top_full`` under
the build folder), then runs every test in its own directory with its own ``prepare``,
``plusargs`` and ``check`` scripts, so results and known issues stay per test. When a
shared build fails, every test of that size fails with status ``build``. Each unit test
has a build of its own. ``TEST_JOBS`` tests run at once (half the cores by default), and
``TEST_CORES`` limits the cores the builds use. The two bench builds take the first
places of the queue, and unit tests start as soon as a place is free. The closing lines
give every test's wall and processor seconds and the count ``N passed, N failed``.

Every build has assertions on and starts from random values
(``--x-assign unique``, ``--x-initial unique`` and ``+verilator+rand+reset+2``), so
nothing can pass on an initial value. A test passes when its simulation prints a line
starting with ``PASS`` and exits cleanly, and its ``check`` script, where it has one,
passes as well. A simulation still running after 3,000 s is stopped and fails. A test
listed in ``dv/known_issues.txt`` that fails is reported as known and does not fail the
run.

Benches and unit tests are compiled with gcc at ``-O1``, where Verilator's default is
``-Os``, because the DMA unit test with coverage built and ran faster at ``-O1`` than at
``-Os`` or ``-O0``. A top-level bench with more than eight bodies is the exception. Its
own classes (the bench, the models and the test bodies, kept out of the design by
``dv/tb/tb_top.vlt``) are compiled apart from the design at ``-O0``, because the bodies
are large coroutines that took seven times as long at ``-O1`` and spend their time
waiting on the design. The design stays at ``-O1``. On the one-engine RTL with
coverage, this cut the processor time of the pnr bench build from 1,643 s to 379 s and
of the full bench from 1,544 s to 217 s. Keeping the bench classes apart costs run time,
though, and ``accuracy`` ran in 98 s on the new pnr bench against 82 s on one built the
old way. The scheduler's unit tests compile at ``-O0``, because Verilator turns the
scheduler's dependency board into one C++ function that gcc takes over ten minutes to
optimize.

Lint, elaboration and CI
========================

``rtl/full.f`` and ``rtl/pnr.f`` are the file lists of the full build (16 x 64) and the
pnr build (4 x 8). ``make lint`` runs Verilator ``-Wall`` and slang on both, with the
waivers of ``rtl/lint_waivers.vlt``, each with its reason. ``make elab`` elaborates both
builds in Yosys, flat and with the hierarchy kept, and fails on a latch, a loop, or an
undriven or multiply driven net. It runs one Yosys per build, so lint and the two
elaborations share the cores.

``make ci`` runs ``make lint`` and ``make elab`` side by side, then ``make formal-ci``
beside ``make coverage`` (niced, one test per core) followed by ``make mutants`` (niced,
with the proofs at the pnr size), and fails if any of them fails. The proofs run one at
a time on up to three cores, and on four or more as many at a time as half the cores. The
requirements aim at half an hour, and the CI machine allows 90 minutes on two cores.

``make coverage`` is the ``make test`` suite built once with coverage, so in CI the
suite runs only once, in the instrumented build, where every test passes or fails as in
``make test`` and the coverage report follows. Note that a test whose result depended
on Verilator's evaluation order could then pass in CI and fail in ``make test``, or the
reverse.

Unit tests
==========

Each unit has a bench of its own with models of its neighbours, written from the
specification. Most run at the pnr size in ``make test`` (``NAME_pnr``) and at full size
in ``make test-full``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it runs
   * - ``host_if``
     - the host interface with containment behind it, against a register model of the
       specification, with ``ENGINES`` read after reset and written without effect
   * - ``job_fetch``
     - rings and completion room, descriptor reads with random latency and errors, a
       scheduler side with random ready and frees, and the descriptor table, whose
       charges are checked against the charge over two engines on cell and projection
       counts that split unevenly (one, odd counts, the upper limits)
   * - ``sched``
     - the scheduler against models of the dependency board, fair queueing and
       completions, with nine units that report each step in random order. Every unit
       must at some time be the last to report a step, and one that reports long after
       the other eight must keep the tag and the board waiting.
   * - ``dma``
     - random clients against an AXI4 memory model and a reference of splitting,
       firewall, buckets, busy counts, quiet period, memory-side reset and tenant reset.
       One memory-side reset starts from idle with a request from each of the seven
       clients taken at its first edge, and every one must come back as a bus error.
       Its last phase keeps four read clients backlogged with 16-beat reads at 256 and
       at 250 to 260 cycles of latency (from the AR handshake to the first R beat), and
       R must carry a beat in at least 99% of 4,000 cycles after warm-up. A phase of
       weight reads alone at 250 to 300 cycles must reach 32 weight reads in flight.
       ``dma_reset_count`` runs the full size on a seed whose memory-side reset starts in
       the cycle after a write burst was granted.
   * - ``wdec``
     - steps packed from the memory formats, with DMA models. Every group is checked on
       its engine's stream against the bench's own deal of units, and every done
       report against the step. Directed steps have odd cell counts, one LSTM or GRU
       cell, a projection of one row, FC layers of one and three rows and GRU rows of
       three groups. The bench fills both group queues with the decoder held and kills
       a step there three ways: the step being unpacked with the next one queued, and
       the newer and the older of two queued steps. It also kills one while the engines
       are at least four units apart. No group of a killed step may be taken more than
       one cycle after the kill, and the step beside it must come out whole. Weight
       bursts in flight must never pass 24 and must reach 24, and bias bursts must
       never pass 8 beats and must reach 8 beats. Bias bursts in flight must never pass
       8 and must reach 8, in two projected-LSTM steps whose bias arrays start a beat
       before a 4 KB page end and are read at 100 to 120 cycles of latency, and the
       issuer must be seen holding a further burst for eight cycles while 8 are in
       flight. Three steps run without latency and must reach 1.95 groups per cycle
       with neither engine starved: INT8, INT4 and a dense INT4 LSTM. The INT4 step
       has pairs cut across two beats only at full size (``wdec``, in ``make
       test-full``). At the pnr size (``wdec_pnr``, in ``make test``) an INT4 beat
       holds 12 groups, so no pair is cut there (listed as a known issue).
   * - ``opbuf``
     - the operand buffer with memory, two array models, two m_t writers and a
       scheduler model, including projected steps back to back. Both engines read one
       half in the same cycle and write m_t pairs in one cycle, one engine ends each
       phase far behind the other, engine 1 has no unit in phases of a single unit,
       and widths and cell counts need not be multiples of ``LANES``. Kills come at six
       points (one engine ended, one last m_t written, projection reading, one engine
       ended the projection, and single-unit gate and projection phases). No step is
       reported before both engines ended its phases, no ready comes early or drops
       early, and both engines always see the same halves. Row lengths around
       ``ACT_CHUNKS`` groups are drawn, and a load behind a live running step must keep
       within that step's prefetch limit. At full size the bench must reach a limit
       above two, and at the pnr size, where every limit is one, it must never see a
       second request in flight behind the running step.
   * - ``mac``
     - random groups and an operand buffer model, with every row checked against sums
       computed from the specification. ``mac_engine1`` runs the same bench as row
       engine 1, which gets only the odd units, with steps and phases in which it has
       none, some of them killed.
   * - ``act``
     - random steps of every layer type, checked chunk by chunk, with kills and a reset.
       ``act_late_kill`` and ``act_kill_next`` run the kill timings at full size.
       ``act_engine1`` runs the bench as row engine 1.
   * - ``act_gru_rate``
     - one GRU layer of four-group rows fed as fast as the MAC array finishes them,
       which must take no more than its array cycles plus the unit's depth
   * - ``act_table``
     - every Q12 input of both functions through ``bnp_act_fn``, against NumPy
   * - ``cell``
     - random steps of every layer type, checked column by column and m_t by m_t.
       ``cell_late_kill`` runs the full size with killed inputs left on show.
       ``cell_engine1`` runs the bench as row engine 1, with steps in which it has no
       unit, some of them killed, and projected steps in which it has no projection
       row, so its last cell column ends its part of the step.
   * - ``state``
     - the state manager with memory, scheduler, and per-engine column source and
       cell-record sink models. Every merged column must be the next unit in dealt
       order, come from the engine that owns it and carry that engine's data, and every
       column must be merged by the step's done. Each destination's bursts must go out
       in column order, and every record must reach the engine of its cell. The bench runs odd
       unit counts and single units, one engine far slower than the other each way
       round, kills while the engines are at different units, and cell records held
       back by 900 to 1,200 cycles of latency. At 256 cycles of latency a step of
       ``MAX_COLS`` cells must hand over every record when it is due, at one cell every
       8 cycles (LSTM) and every 6 (GRU) across both engines.
   * - ``contain``
     - counters and tenant sequencing against models of the other units
   * - ``step_queue``
     - the shared step command queue against a model of the step protocol
   * - ``ram_1p``, ``ram_1r1w``
     - the RAM wrappers against an array model, with same-address collisions
   * - ``ref_model``, ``axi_bfm``
     - the reference model against the compressor's integer model, and a self-test of
       the bus-functional models

Top-level tests
===============

``ref_step``, ``ref_step_latency``, ``bandwidth``, the seven ``rate_`` tests,
``multi_layer``, ``gru``, ``int4``, ``two_tenants`` and ``addr_carry_full`` run at full
size in ``make test``. ``accuracy_full``, ``formats_full`` and ``largest_matrix`` run at
full size in ``make test-full``, and ``make formats-full`` and ``make largest-matrix``
run the last two alone. The others run at the pnr size.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - what it runs
   * - ``ref_step``, ``ref_step_latency``, ``bandwidth``
     - the reference projected-LSTM step, alone and back to back, at 256-cycle latency
       with 30% random back-pressure. ``ref_step`` checks the requirement of 80,000
       cycles from doorbell to interrupt and the step's traffic, ``ref_step_latency``
       the 64,000 cycles of two engines.
   * - ``rate_ref_int8``, ``rate_ref_int8_offset``, ``rate_ref_int4``,
       ``rate_lstm_dense``, ``rate_gru``, ``rate_gru_offset``, ``rate_fc``
     - steps back to back at 256-cycle latency without back-pressure: the reference step
       at INT8, the same with every buffer 704 bytes past a 4 KB boundary, the reference
       step with INT4 matrices, a dense INT4 LSTM (512 inputs, 512 cells), a GRU with
       rows of four groups (512 inputs, 512 cells, INT8), the same GRU with every buffer
       960 bytes past a 4 KB boundary and a memory that serves ready reads oldest first,
       and an FC layer of 1,024 one-group rows on 512 inputs. The memory of the others
       picks a random ready ID for every beat. A test runs two jobs of a few frames on
       different stream groups, then two jobs of more frames, each batch timed from its
       doorbell to the AW of its last completion record. The figure per step is the
       difference of the two times over the difference of their steps, so the start and
       end of a batch cancel. The test prints the step's charge and its read beats as
       the memory formats give them (weights, biases at 8 rows a beat, x and h at one
       beat a column, cell records at two beats a cell), checks that the extra steps
       read exactly those beats on the bus and that the model charges the rule's charge,
       and prints the read port at steady state (cycles with an R beat, and beats,
       average and peak bursts outstanding of each read ID). Every job is bit-exact, and
       the bound is checked last (see Performance for each test's bound).
       ``+rate_latency=N`` runs a probe at another latency, which the test prints as
       outside the targets' conditions, and ``+rate_in_order`` has the memory serve
       reads oldest first.
   * - ``multi_layer``, ``gru``, ``int4``
     - layer types and formats, bit-exact
   * - ``formats``, ``formats_full``
     - the directed format and shape cases (below)
   * - ``largest_matrix``
     - a dense projected LSTM whose gate matrix is 4,096 rows by 1,024 columns, with the
       FC layer of 4,096 rows
   * - ``accuracy``, ``accuracy_full``
     - the accuracy stacks against onnxruntime (below)
   * - ``random_jobs``
     - seeded random job mixes (below)
   * - ``two_tenants``, ``fairness``, ``bucket_limit``
     - tenants sharing the array, fair shares, the newcomer wait and token buckets
   * - ``isolation``
     - one tenant's faults and reset beside two others, which stay bit-exact, with their
       waits measured
   * - ``sixteen_tenants``
     - all 16 tenants with two jobs each in their own windows and rings, one of them
       reading weights in another tenant's window. Only that job ends in error, every
       other job is bit-exact, and each tenant's first step comes after at most one step
       of each other tenant.
   * - ``slverr_ordering``, ``cpl_ring_full``, ``tenant_ctrl``
     - bus errors, a full completion ring, and drain, abort and reset of a tenant
   * - ``block_reset``, ``memory_reset``, ``step_phases``
     - the resets (below)
   * - ``reset_writes``
     - a tenant reset while the tenant's write responses are held
   * - ``corner``
     - a window ending on a burst's last byte, SLVERR in the middle of a weight row,
       state carried across doorbells, cell-state saturation at both rails, and a weight
       set to zero in mid-run
   * - ``doorbell_regs``
     - the register map, doorbell and consumer checks, interrupts and counters. On a
       wrapped completion ring it waits for all three records and checks that
       ``CRING_CONS`` moves from 3 to 2 with the producer at 2 and no error. A write
       and a read open together, in 8 orders of AW, W and AR on five registers, read
       the old value when the read is accepted first and the new one when it is
       accepted last, on the same register, another one and the holes (SLVERR).
   * - ``desc_fields``
     - one invalid job for each field code of the validation table, then a clean job,
       with the error and job counters
   * - ``desc_rules``
     - the validation rules that ``desc_fields`` leaves out, on a stack of a projected LSTM,
       a GRU, an LSTM and an FC layer. Several invalid fields in one job report the first in
       table order, so a bad ``reset_mask`` comes before a bad ``model_ptr`` and the second
       ``in_width`` rule after ``proj``. The record names the layer of the failing field, no
       burst but the descriptor reads and the record goes out, and five jobs with an FC
       layer of 6 rows (not a multiple of ``LANES``), shifts of unused pairs, projection
       pointers of other layer types and one active stream run bit-exact.
   * - ``irq_masks``
     - each interrupt cause with the other one masked. Clean records with only ``ERR`` enabled
       and dropped doorbell or consumer writes with only ``CPL`` enabled keep ``irq`` low. A
       second error record or dropped doorbell sets ``ERR`` again while its ``ERR_STATUS`` bit
       is still set, an enable written with a cause pending moves ``irq`` within four cycles,
       and a tenant reset takes ``irq`` low.
   * - ``window_perms``
     - one tenant's space split into four windows by region and direction, with each
       permission taken away in turn. Denied output, state, model and descriptor
       accesses end with status 2 and never reach the bus, and a denied completion
       record moves the producer index and sets ``CPL_WRITE``.
   * - ``counters``
     - ``READ_BYTES`` and ``WRITE_BYTES`` against the bursts on the bus, a job that fails
       validation and so writes only its record, an aborted job in ``ERRORS``, ring
       indices written with bits above 15, and completion rings of zero and one entry
   * - ``wait_overrun``
     - ``STATUS.WAIT_OVERRUN`` under a quantum of one cycle, kept until its own W1C, and
       not set by a tenant that holds a job at weight 0
   * - ``addr_carry``, ``addr_carry_full``
     - operands, state, outputs, weights and rings across 16 MB boundaries and 4 KB pages
   * - ``client_stalls``
     - descriptor, bias, state-write and completion requests held off by the DMA unit
   * - ``decerr``
     - DECERR on two weight beats, a descriptor read, a state write and a completion
       record write. Each job ends with status 3, a record write with DECERR still moves
       ``CRING_PROD``, sets ``CPL_WRITE`` and leaves memory untouched, and the other
       tenant stays bit-exact.
   * - ``ring_off``
     - ``DRING_SIZE`` of 1 and then 0. A doorbell is dropped with ``DB_RANGE``, the error
       count and the interrupt, nothing of the tenant is read for 3,000 cycles, and
       ``STATUS.IDLE`` clears after a valid doorbell and returns when its six jobs end
       bit-exact.
   * - ``record_write``
     - completion record writes of one tenant. Every record goes out after the B responses
       of all its job's writes, a record whose B is held for 3,000 cycles leaves
       ``CRING_PROD``, ``INT_STATUS`` and ``irq`` unchanged, and a memory-side reset with a
       record's data in and its B held loses that record. The producer then moves exactly
       once, ``CPL_WRITE`` sets, no record follows it and the next job uses the next slot.
   * - ``reset_reservations``
     - a tenant reset on a three-entry completion ring while both free entries are
       reserved, first by two jobs in slots and then by a job in a slot and the next
       descriptor read on the bus. After each reset two new jobs must both be taken while
       their write responses are held, so no reservation outlives the reset, and they run
       bit-exact. The descriptor read during the reset starts no job, and writes of the
       ring size and base during the reset answer SLVERR and change nothing.
   * - ``shapes``
     - shapes that the two row engines share unevenly, each case bit-exact and run as in
       ``formats``: odd cell counts, a single cell, projections of one and three rows, FC
       layers of one and three rows, GRU rows of three and nine groups, a dense LSTM and
       one as wide as the build allows with an odd cell count, INT4 and INT8 mixed in one
       model, and projected and plain layers whose steps alternate. Every step must be
       closed by both engines, each having taken its share of every phase (the units u
       with u mod 2 equal to its index), and each case must show the shape it is named
       for.
   * - ``engine_faults``
     - a faulty tenant's step of 63 cells fails while both engines are inside its gate
       matrix: SLVERR on a weight beat in mid-row of engine-1 cell 61, a row fault in
       gate g of the same cell, and an abort once the weight reads pass cell 41. At the
       fault each engine must be at a cell of its own away from both ends of the matrix,
       and the other tenant's step must already be dispatched behind it. In a fourth
       scenario the faulty tenant's step is queued behind a long step of the other
       tenant and draws SLVERR on its second weight beat while the engines still take
       the running step's groups. The decoder must report the failure after the beat,
       the engines must go on taking groups of the running step, and the failed job's
       record must show the bus error. The faulty job's record must equal the model's
       in every scenario, and the other tenant's jobs end bit-exact.
   * - ``engine_resets``
     - a block reset and then a memory-side reset, each once both engines have taken 60
       groups of a step with odd cell and projection counts, and the memory-side reset
       only while the tenant also has a burst in flight. ``ENGINES`` is read at the
       release edge of the block reset, a descriptor read taken during the memory-side
       reset must show ARVALID in the first cycle after its release, and a second block
       reset is followed by a ``QUANTUM`` write at the release edge. The job cut by the
       memory-side reset ends with status 3, and the jobs posted during each reset end
       bit-exact.
   * - ``merge_stall``
     - every state read answered at least 800 cycles late (``+state_delay=N``), on five
       tenants, so the engines wait on their cell records and at the merge. Three have
       odd cell counts. Tenant 8 runs an LSTM of 73 cells with one-group rows, whose last
       cell record comes alone in the step's last burst, and tenant 9 an FC layer of 31
       rows of 32 groups, both over 16 frames. The test fails unless an engine waited
       at the merge, in some cycle, for a column that the other engine owed while that
       engine took groups and the state writes flowed. It prints these waits, split by
       whether the owed column is of the waiting column's own step or of an older one.
       Each engine must take its own units in order and whole, and all of them. No job
       may hang and every job ends bit-exact.
   * - ``engines_reg``
     - ``ENGINES`` reads 2 in the first cycle after reset and after a second block
       reset, and the register header gives it at 0x034. Writes of every byte lane to
       ``ENGINES`` and to ``CONFIG`` are answered OKAY and change neither, nor any other
       register that holds still while the block is idle, and a write and a read of
       ``ENGINES`` opened together read 2 in each of three orders. ``CONFIG`` keeps the
       field layout of release 1.0 in the register header and reads exactly the value of
       release 1.0, and the two offsets after ``ENGINES`` still answer SLVERR.
   * - ``ignored_fields``
     - nonzero bits in every field that the memory formats ignore: descriptor bits 63:56,
       the model header's version, the reserved bits of each layer descriptor, bits 31:22
       of every requantization pair, the unused group slots of a matrix's last beat (and
       their INT4 end-of-row flags), and ``b_h`` of projection and FC rows. Both jobs,
       with projected-LSTM, GRU, LSTM and FC layers in both formats, end bit-exact.

Directed formats
----------------

``formats`` runs the directed format and shape cases at the pnr size one after another,
with a block reset between them, and reports each by name. Every case is bit-exact
against the reference model. The cases are INT4 gate and projection matrices (alone and
mixed with INT8), GRU layers in INT8 and INT4, GRU rows of two, four and eight groups
(timed at a fixed 64-cycle latency), FC layers with each activation in both formats,
dense matrices including one as wide as the build allows, an FC layer of 4,096 rows, one
active stream (the first and the last), a one-frame job and a 64-frame job.
``formats_full`` runs the same cases at full size except the 4,096-row FC layer, which
``largest_matrix`` runs there.

Random test
-----------

The random test draws everything from its seed when it runs. It puts one to four
tenants with different weights on models of one to three layers of every type in INT8
or INT4, with K from ``LANES`` to dense, 1 to 64 frames, random active and reset masks,
state carried between the jobs of one stream group, and a random memory latency and
back-pressure. In half the seeds with more than one tenant, one tenant also gets jobs
with an invalid descriptor field, a weight row fault or SLVERR on one beat of its
weights or biases. The other tenants must stay bit-exact, and each failed job must end
with the status, field, layer and frame that both the reference model and the
compressor predict.

``make test`` runs the fixed seeds 59, 143 and 166 in one simulation. The log names each
seed (``case random_pnr_N``). Every case seeds all streams again from its own seed after
its reset, so a failing seed is run alone, with the same log, by
``make test-random_jobs SEED=N``, which also takes a quoted list of seeds. ``make
regress`` runs ``REGRESS_SEEDS`` seeds at the pnr size (50) and ``REGRESS_FULL_SEEDS`` at
full size (3) from seed ``REGRESS_FIRST`` (1), one simulation each and ``REGRESS_JOBS``
(2) at a time, and closes with the count run and the failing seeds. The seeds 201 to
600 at the pnr size and 201 to 304 at full size ran in two runs of it::

   make regress REGRESS_FIRST=201 REGRESS_SEEDS=400 REGRESS_FULL_SEEDS=0
   make regress REGRESS_FIRST=201 REGRESS_SEEDS=0 REGRESS_FULL_SEEDS=104

Resets
------

The reset tests run at the pnr size. ``block_reset`` asserts ``rst_n`` alone and then
both resets together in mid-traffic, and ``memory_reset`` asserts ``axi_rst_n`` alone.
Each checks at every edge that no port whose logic is in reset takes or offers a
transfer, and that the first access after release (a register read, or the first read
request of a job posted during the reset) goes out at once.

For a write in the first cycle after a memory-side reset, ``memory_reset`` cuts a job in
its descriptor fetch. It holds ARREADY low, rings the doorbell and asserts the reset once
the fetcher's read is taken, so the job's error record is written during the reset and
waits with its data in. The test checks that AWVALID is presented in the first cycle
after release, and fails if no write waited.

``step_phases`` sends every reset (block, memory-side, both, tenant and abort) and every
fault (read and write bus errors, window denial, field error and row fault) in each phase
of a step, each followed by a clean job checked bit-exact, and ends with a stretch at
90% memory back-pressure.

``engine_resets`` asserts the block reset and then the memory-side reset while both row
engines are in the middle of one step, and checks the first access after each, as the
table of top-level tests gives. ``engine_faults`` does the same for a bus error, a row
fault and an abort, each with another tenant's step queued behind the failing one.

Isolation
---------

``isolation`` runs three tenants. One of them submits an out-of-window pointer and a
wrong K count, draws SLVERR on its weights, rings doorbells out of range and past its
ring, and is reset in mid-job. Only that tenant may get error completions, none after
its reset, and the other two tenants' jobs must end OK and bit-exact against the
reference model. After those checks the test resets the block, reloads the case and
runs the two other tenants' jobs again with the faulting tenant left out entirely. The
whole memory image outside the faulting tenant's window, and the other tenants'
completion records matched by job ID, must be bit-identical between the two runs. The
second run keeps the bench's own checks but does not measure waits.

The test checks the other tenants' waits in the form that start-time fair queueing
gives. While a tenant with steps of c_X array cycles waits, another tenant with steps of
c_B runs at most 1 + c_X / c_B steps at equal weights. That equals the literal bound of
one step per other tenant only for a tenant that gains work after idling, or whose
neighbours have the longer steps, and the test counts the waits that exceed the literal
bound.

Accuracy
========

The accuracy test runs two stacks of three layers for 100 frames on every stream, in
two jobs of 64 and 36 frames on the same stream group, so the state is carried across a
doorbell. Tenant 0 runs an LSTM layer, a projected LSTM and an FC layer, and tenant 1
three GRU layers. The data is shaped like a trained speech encoder. The inputs are
normalized features with frame-to-frame correlation at a scale of 1/32, the weights are
pruned and quantized per gate at their peak, h is at 1/128, and the projection and FC
outputs are at 1/64 and 1/32. Both jobs are bit-exact against the reference model, and
the memory image after the run goes to ``dv/accuracy/bnp_accuracy.py``.

The checker builds each stack as an ONNX graph from the dequantized weights, biases and
inputs (the integers times their scales) and runs it in onnxruntime. LSTM and GRU layers
use the LSTM and GRU operators, GRU with ``linear_before_reset``. The LSTM operator has
no projection, so a projected LSTM runs it one frame at a time on ``[x_t, r_t-1]`` with
the recurrent weights in W, followed by the projection as a MatMul. An FC layer is a
MatMul with its activation.

We compare layer by layer against onnxruntime's own float chain. Each onnxruntime layer
gets the float output of the layer below, not the engine's, so the errors of the lower
layers add up in the upper ones. The engine's INT8 outputs of every layer, read from
memory and dequantized with the layer's output scale, are compared with the float
outputs in units of the output LSB. A stack passes when 99.9% of its outputs are within
3 LSB and none is beyond 8. The test also fails when a layer's outputs are degenerate
(more than 5% saturated, more than 10% zero, or an RMS below 16 LSB), and prints those
fractions.

``make accuracy`` runs the stacks at the pnr size (8 streams) and ``make accuracy-full``
at full size (64 streams).

Gate-level run
==============

``make gate`` simulates the pnr-size netlist of the flow's synthesis in Icarus with the
platform's cell models and our own models of the RAM macros (``dv/gate``). Every flop
and macro starts unknown. The bench plays a register script that sets up a tenant and
posts one job of an INT8 LSTM layer and an INT4 GRU layer over three frames, with one
stream inactive, against a memory model with a fixed latency and back-pressure on every
channel. From the first edge after reset it fails on any X or Z on a valid, a ready or
the interrupt, and at the end it compares the whole memory image with the one that the
compressor's integer model predicts. ``make gate-rtl`` runs the same bench on the RTL in
Verilator with ``BNP_ASAP7_MACROS``, our models of the macros and the bound checkers, so
the group queues run on the register-file model under their collision check. The case's
charge is computed over two engines. Note that the script is the gate bench's own, not
one of the top-level tests. ``make gate`` takes the netlist that ``GATE_NETLIST`` names,
or runs the pnr flow's synthesis, which the flow skips while its netlist is newer than
the RTL (the old netlist is removed when ``rtl/full.f`` or ``syn/config.mk`` is newer).
The register-file model takes a write with an unknown enable or address as a write of
every word, so a read on the same edge is flagged as a collision. The group queues
therefore hold their bank writes off in reset, where the write pointer is still unknown
on the first edge. On the current RTL the synthesis takes 27 minutes at 3.8 GB, and
Icarus needs 15.8 GB to compile the netlist, so ``make gate`` is not run beside a large
layout.

Proofs
======

``make formal`` runs every SymbiYosys proof under ``dv/formal`` at the proof size
(``BNP_FORMAL`` in the package: 2 lanes, 2 streams, 2 tenants, 2 slots, 2 layers and 2
frames). Each proof property is an immediate assertion in a checker module, and the same
property is written as concurrent SVA in the bound checkers, so it also runs in every
simulation. Only a full proof passes a prove task, by k-induction or PDR. A cover task
passes when every cover statement is reached, and a bounded task passes when it finds
no counterexample within its depth and is never counted as a proof. A time-out, an error,
a bounded result of a prove task or a log the runner cannot parse fails, unless the task
is listed in ``dv/known_issues.txt`` as ``formal-<run>``, which reports it as known. Each
task runs on one core (``sby -j 1``), ``FORMAL_JOBS`` at a time, for at most
``FORMAL_LIMIT`` (1,200 s). A listed task gets ``FORMAL_KNOWN_LIMIT`` (by default the same),
which ``make formal-ci`` cuts to 300 s.

.. list-table::
   :header-rows: 1
   :widths: 14 50 18 18

   * - proof
     - property
     - engine
     - result
   * - ``sched_board``
     - The scheduler sends step (l, t) only while its job holds its slot without an
       error or an abort, with l and t inside the job, after (l-1, t) and (l, t-1) are
       reported OK by all nine units, once, and with its tag free. A slot returns to the
       fetcher only with no step in flight.
     - k-induction, smtbmc with bitwuzla
     - proved, k = 12
   * - ``sched_wait``
     - A tenant that becomes a candidate without debt waits for at most one step of each
       other tenant, including a step picked before it reached the comparison tree.
     - k-induction, smtbmc with bitwuzla
     - proved, k = 14
   * - ``dma_window``
     - Every burst presented on AR or AW lies inside one of its tenant's windows enabled
       for its direction, as the window stood when the burst was checked, within one
       4 KB page and at most 16 beats. Window registers, client requests, cuts, resets
       and the AXI slave are free.
     - k-induction, smtbmc with bitwuzla
     - proved, k = 4
   * - ``row_count_wdec``
     - On the group stream of each engine, every group the MAC array takes carries a
       live step's tag and phase. The engine's rows are those of its own units, in the
       step's order without interleaving inside a row. A row starts exactly when none
       of its step is open and holds exactly K / LANES groups with the row end on the
       last, and a step reported OK has handed over the last group of both engines.
     - k-induction, smtbmc with bitwuzla, in four tasks
     - not proved on the two-engine decoder: the rules and state tasks proved (k = 1),
       the two walk tasks open (see below)
   * - ``row_count_mac``
     - Under exactly those group rules, assumed, every row the MAC array accumulates
       holds K / LANES groups of one row, and a step's rows leave the array once each,
       in order, all before its OK. The nine tasks prove the array as row engine 0, and
       nine ``row_count_mac_engine1`` tasks again as row engine 1, which has no unit in a
       phase of one.
     - k-induction, smtbmc with bitwuzla, in nine tasks per engine
     - proved, k = 1
   * - ``wdec_queue``
     - One engine's group queue at a depth of eight: every group taken is the next one
       its step wrote, none of a step stopped a cycle earlier, a live step with groups
       left has one inside, and no bank is read at the address written in the same
       cycle.
     - k-induction, smtbmc with bitwuzla
     - proved, k = 2
   * - ``engine_order_merge``
     - The state manager's column merge hands on the columns of each step in unit order,
       phase after phase: unit u of a phase from engine ``u mod 2``, the step's last
       column marked, every live column taken from an engine merged once or waiting in
       its hold, and columns of dropped or unknown steps never kept. The engines are
       free but present their own units in order.
     - k-induction, smtbmc with bitwuzla
     - proved, k = 2
   * - ``engine_order_deal``
     - The prefetch hands record c of the oldest step with records left to engine
       ``c mod 2``, in cell order, and a step dealt with nothing of it left inside has
       handed over every record. The ring's beat counts and the ring and buffer data
       are free, so a record may be served whenever the ring could hold it. A record is
       one chunk at the proof size, so the chunk order is checked only by the bound
       checker in simulation.
     - k-induction, smtbmc with bitwuzla
     - proved, k = 2
   * - ``host_windows``
     - The windows the DMA unit reads always equal a model of the register map built
       from the AXI4-Lite writes the slave accepted, merged under WSTRB and taking effect
       two cycles after the register block receives them. A write answered SLVERR
       changes no window. Block reset restores the reset values, and a tenant reset
       keeps them. The AXI4-Lite inputs are free.
     - k-induction, smtbmc with bitwuzla
     - proved, k = 4

The row-count proof is cut in two at the weight group interface. The decoder half
asserts the interface rules of ``row_count_groups.sv``, and the MAC array half assumes
the same module, so together they give the end-to-end property. In the MAC array half
the sums, biases, weights and operand offsets are cut points with free values, and the
skid rows' metadata is mapped to flops, so the cone holds only the valid, row end, tag
and count logic. Its harness reads the skid rows in order from a
shifted copy that is checked against the skid RAM, follows each step's finished rows
from the next row to leave up to the next row to finish accumulating, and follows its
groups from there to the interface.

A single induction over the whole MAC array harness did not finish within
``FORMAL_LIMIT`` with bitwuzla, yices or PDR, so we split it by the assertions it
checks. Task ``row_count_mac`` asserts the property of ``row_count_rows.sv``. The
harness invariants fall into eight parts, and each task ``row_count_mac_<part>``
asserts one of them.

.. list-table::
   :header-rows: 1

   * - part
     - invariants
   * - ``queue``
     - The queue entries hold distinct busy tags of steps that passed the layer rules,
       and a step is open at the interface until it is killed or its final group is taken.
   * - ``slots``
     - Every item inside belongs to a queued step and is a group or row that step can have,
       with its group count.
   * - ``final``
     - A step's final row, or the last group of it, is the newest item of its step.
   * - ``runs``
     - Groups reach the accumulators one row at a time, and the last group taken is the
       newest one inside.
   * - ``row_chain``
     - A live step's finished rows follow its row sequence from the next row to leave.
   * - ``group_chain``
     - A live step's groups follow its row sequence from the next row to finish
       accumulating up to its place at the interface.
   * - ``stages``
     - Each read stage continues the next older group in flight or the run accumulating.
   * - ``pipe``
     - The row credits count the rows past their last read, and the skid rows match
       their shifted copy.

Every task assumes the parts it does not assert only as they stood one cycle earlier,
through a register in the harness. This is sound by induction over time. If some part
first failed in cycle t, every other part held up to cycle t - 1, so the trace up to t
meets the assumptions of that part's own task, and that task rules the failure out.
Together the nine tasks check the induction step of all the invariants at k = 1, one
part at a time, and the invariant tasks do not use the property. The MAC array half is
therefore proved only when all nine pass. Beyond these parts the tasks assume the group
rules, which ``row_count_wdec`` is meant to prove the decoder keeps, and the
scheduler's command rules of ``row_count_env.sv``, as the decoder half does. Every task
uses bitwuzla, because yices did not close the row chain or the slot facts in the time
bitwuzla needs. The cover task ``row_count_mac_cover`` runs under the assumptions of
task ``row_count_mac``, and still reaches the first step reported OK (step 12) and a
row leaving while a killed step drains (step 10). With a group issued twice planted in
a copy of the RTL of one engine (the skid register left valid after the issue stage
takes it from there), the induction step of ``row_count_mac_runs`` failed.

With two row engines both halves are taken per engine. The group rules of
``row_count_groups.sv`` take an engine index and follow only that engine's units, whose
rows come in unit order with the last one marked. The decoder half checks one copy of
the rules on each engine's group stream, and a step reported OK must have handed over
the final group of both. The MAC array half is proved twice, by the nine
``row_count_mac`` tasks as engine 0 and by the nine ``row_count_mac_engine1`` tasks as
engine 1, whose cover task ``row_count_mac_engine1_cover`` also reaches a step in which
that engine has no unit. On the two-engine decoder the harness cuts both group queues to
a depth of eight, and the decoder half is split like the MAC array half into four tasks.
Task ``row_count_wdec`` asserts the group rules of both engines,
``row_count_wdec_state`` ties the step queue entries and the unpacker's registers to
each engine's checker state, and ``row_count_wdec_walk0`` and ``row_count_wdec_walk1``
each walk every group still inside one engine's queue (the three output places, the bank
read, the eight bank words and the check stage) back to where the unpacker stands. The
rules and state tasks prove, but the walk tasks have not closed. Before the decoder's
requests were cut at 4 KB pages, neither walk task closed within ``FORMAL_LIMIT``
(1,200 s), and a single induction over all the invariants ran past 20 minutes with
bitwuzla and 10 with yices. On the current RTL the walk tasks have run only in
``make formal-ci``, which gives a listed task 300 s, and both timed out there (see the
table of times below). The decoder half, and with it the end-to-end row count, is
therefore not proved for two engines, and both walk tasks are listed as known issues.
The bounded task ``row_count_wdec_bmc`` asserts the rules and every invariant from reset
and finds no counterexample within 10 cycles, which is no proof. The decoder's rules run
as SVA in every simulation.

The group queue proof (``dv/formal/wdec_queue``) was tried on a planted fault. With the
same-cycle read credit of room put back in a copy of the RTL, the induction step of its
last check (no bank read at the address written in the same cycle) failed.

The dealt order of the two engines is proved in ``dv/formal/engine_order``, in two
harnesses that each keep the state manager's own step queue with free scheduler commands
and kills. Task ``merge`` runs ``bnp_state_merge`` under engines that present their own
units in order at random times, and task ``deal`` runs ``bnp_state_prefetch`` with a
free DMA read port and free cell-update ready. In the deal harness the ring's beat
counts are cut points, so a record may leave whenever the ring could hold it, and the
ring data is free. Both properties are also concurrent assertions of
``bnp_state_merge_sva.sv`` and ``bnp_state_sva.sv``, which every simulation runs. The
cover tasks reach, for the merge, the end of a gate phase and of a step with both
phases, each engine held while the other's unit is merged and while the next unit has
not come, a discarded column of a dropped step, a column of the younger step, a step of
a single unit and phases of odd counts. For the deal they reach an engine-1 hand-off
past its first cell, a hand-off of the younger step, engine 0 held while engine 1 takes
a record, whole steps of one, three and more cells, and a dropped step's record in
engine 1's buffer.

The scheduler proofs need invariants that tie the tag table, the frames done and the
slot states to the checker's bookkeeping, and that bound every finish tag against the
virtual time during a wait. The wait bound is proved in the newcomer form of the
specification, for a tenant that becomes a candidate without debt, and the wait
monitor checks only such waits in simulation. The monitor adds up the charges of other
tenants' steps, so a wait in cycles also includes the rest of the step running when the
wait began.

The DMA proof needs the queued bursts to agree with the queue pointers and to lie
inside a recorded copy of the window that admitted them. It takes the window registers
as free inputs, and ``host_windows`` proves that they follow the register map. The host
window proof and the host interface checker share one model of the register map
(``bnp_host_window_model``), and the proof ties its queues and stages to those of the
slave and the register block. At two tenants the decode folds the tenant field of the
window blocks, and the tenant pages of tenants 2 and up, onto tenants 0 and 1. The
specification does not say what a build with fewer than 16 tenants does with them, and
the full and pnr builds have all 16.

Every proof has a cover task, which shows that the harness reaches the behaviour the
property is about, so the proof is not vacuous. For the scheduler these are a first
dispatch, a step of the upper layer and a later frame within 32 steps, and for the DMA
unit a burst on AR and one on AW, each admitted by a window enabled for its direction.
The scheduler proofs write their traces to VCD through Yosys ``sim`` from the witness
file (``vcd_sim``), because the solver's own VCD dump took over ten minutes per cover
trace of that harness.

The times below are from ``make formal-ci`` in the ``make ci`` run of Results, where the
tasks ran one at a time on one of the two cores, beside the coverage suite. The depth k
of each proof is in the table above.

.. list-table::
   :header-rows: 1

   * - task
     - result
     - time (s)
   * - ``dma_window_prove``
     - proved
     - 111
   * - ``dma_window_cover``
     - 2 covers reached
     - 9
   * - ``engine_order_merge``
     - proved
     - 97
   * - ``engine_order_merge_cover``
     - 5 covers reached
     - 1
   * - ``engine_order_deal``
     - proved
     - 4
   * - ``engine_order_deal_cover``
     - 6 covers reached
     - 3
   * - ``host_windows_prove``
     - proved
     - 7
   * - ``host_windows_cover``
     - 4 covers reached
     - 10
   * - ``row_count_wdec``
     - proved
     - 16
   * - ``row_count_wdec_walk0``
     - time-out at 300 s, listed as a known issue
     - 300
   * - ``row_count_wdec_walk1``
     - time-out at 300 s, listed as a known issue
     - 300
   * - ``row_count_wdec_state``
     - proved
     - 62
   * - ``row_count_mac``
     - proved
     - 13
   * - ``row_count_mac_queue``
     - proved
     - 14
   * - ``row_count_mac_slots``
     - proved
     - 128
   * - ``row_count_mac_final``
     - proved
     - 14
   * - ``row_count_mac_runs``
     - proved
     - 11
   * - ``row_count_mac_row_chain``
     - proved
     - 183
   * - ``row_count_mac_group_chain``
     - proved
     - 120
   * - ``row_count_mac_stages``
     - proved
     - 13
   * - ``row_count_mac_pipe``
     - proved
     - 12
   * - ``row_count_mac_engine1``
     - proved
     - 14
   * - ``row_count_mac_engine1_queue``
     - proved
     - 17
   * - ``row_count_mac_engine1_slots``
     - proved
     - 139
   * - ``row_count_mac_engine1_final``
     - proved
     - 12
   * - ``row_count_mac_engine1_runs``
     - proved
     - 13
   * - ``row_count_mac_engine1_row_chain``
     - proved
     - 190
   * - ``row_count_mac_engine1_group_chain``
     - proved
     - 94
   * - ``row_count_mac_engine1_stages``
     - proved
     - 12
   * - ``row_count_mac_engine1_pipe``
     - proved
     - 9
   * - ``row_count_wdec_bmc``
     - no counterexample within depth 10 (bounded, no proof)
     - 391
   * - ``row_count_wdec_cover``
     - 4 covers reached
     - 64
   * - ``row_count_mac_cover``
     - 2 covers reached
     - 31
   * - ``row_count_mac_engine1_cover``
     - 3 covers reached
     - 44
   * - ``sched_board_prove``
     - proved
     - 12
   * - ``sched_board_cover``
     - 5 covers reached
     - 59
   * - ``sched_wait_prove``
     - proved
     - 37
   * - ``sched_wait_cover``
     - 5 covers reached
     - 66
   * - ``wdec_queue_prove``
     - proved
     - 80
   * - ``wdec_queue_cover``
     - 4 covers reached
     - 1

Coverage
========

``make coverage`` builds the ``make test`` suite with Verilator line and covergroup
coverage, merges the data of every test, and prints per unit the lines and branches hit
(Verilator's block and branch points), the uncovered line groups, and every bin with its
count. The report counts only the RTL of each unit, so the files of ``rtl/sva.f`` and the
scheduler's proof bookkeeping are left out. It fails below 90% of a unit's lines or
branches, or on a bin not hit. A miss listed in ``dv/known_issues.txt`` is reported as
known. ``coverage-<unit> FILE:LINES reason`` names uncovered lines of a unit, which
excuse a unit below 90% only when counting them would lift it to 90%, and
``coverage-bin NAME reason`` names a bin.

The cover groups of ``dv/tb/bnp_top_cov.sv`` have 137 bins.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - cover group
     - bins
   * - ``cg_layer``
     - layer type by gate format, projection format, and K of one group, between, and
       dense
   * - ``cg_job``
     - one, some and the most frames, and one, mixed and all active streams
   * - ``cg_completion``
     - every completion status and every field code
   * - ``cg_fault``
     - read and write bus error, window denial and descriptor field error in each phase
       of a step (idle, dispatched, weights streaming, writing back), and a row fault
       while weights stream and while writing back
   * - ``cg_reset``
     - block, both, memory-side and tenant reset and abort, crossed with the four phases
   * - ``cg_backpressure``
     - stalls on every AXI4 and AXI4-Lite channel and on every client request and write
       data of the DMA unit
   * - ``cg_tenant_command``
     - drain, abort and reset of a tenant, their releases, enable and disable
   * - ``cg_engines``
     - units of a step's gate phase (one, odd, even) and of its projection phase (none,
       one, odd, even), as dealt to the two engines
   * - ``cg_merge_wait``
     - each engine's cell update held at the column merge

The descriptor-read stall is reached by back-pressure, with AR held low and then four
layer tables that each straddle a 4 KB page (``client_stalls``). The bias-read,
state-write and completion-write stalls are reached only through the request hold of a
memory-side reset. A completion write cannot be stalled by back-pressure, because at
most four one-beat records are in flight against the DMA unit's queues.

Three ``default`` arms that the state encodings cannot reach are excluded with
``coverage_off``, each with its reason in the RTL (in the job fetcher, the weight request
issuer and the weight unpacker). The eleven branches not hit are listed in
``dv/known_issues.txt`` with their reasons. Six are early returns of functions, which
Verilator 5.052 never counts. One is the activation function's clamp for an input that
its users saturate away, one the saturation of the wait monitor's charge sum, one the
state writer's pre-seal path, one the clamp of the loader's prefetch count, and one
the accumulator saturation of the MAC array. Because of the last one, the data cannot
tell whether the suite saturates an accumulator.

The figures below are from the coverage build of the ``make ci`` run of Results. The two
opbuf lines and the one opbuf branch not hit are guards of the loader's prefetch count
that no legal step reaches (lines 462-463 and 468 of ``rtl/bnp_opbuf.sv``), listed with
their reason.

.. list-table::
   :header-rows: 1

   * - unit
     - lines hit
     - lines (%)
     - branches hit
     - branches (%)
   * - host_if
     - 174 / 174
     - 100.0
     - 162 / 162
     - 100.0
   * - job_fetch
     - 328 / 328
     - 100.0
     - 164 / 166
     - 98.8
   * - sched
     - 228 / 228
     - 100.0
     - 107 / 112
     - 95.5
   * - dma
     - 254 / 254
     - 100.0
     - 172 / 172
     - 100.0
   * - wdec
     - 298 / 298
     - 100.0
     - 168 / 168
     - 100.0
   * - opbuf
     - 95 / 97
     - 97.9
     - 71 / 72
     - 98.6
   * - mac
     - 75 / 75
     - 100.0
     - 45 / 46
     - 97.8
   * - act
     - 386 / 386
     - 100.0
     - 101 / 102
     - 99.0
   * - cell
     - 95 / 95
     - 100.0
     - 78 / 78
     - 100.0
   * - state
     - 171 / 171
     - 100.0
     - 191 / 192
     - 99.5
   * - contain
     - 83 / 83
     - 100.0
     - 38 / 38
     - 100.0
   * - shared files
     - 15 / 15
     - 100.0
     - 24 / 24
     - 100.0

Mutation testing
================

``dv/mutants/table.tsv`` holds 89 deliberate test bugs. Each row is a one-line fault in
the RTL, given as its file, line, old text, new text and the test that must catch it,
with its unit and its class (46 control, 43 datapath). No row is ever applied to the RTL
itself. ``dv/mutants/run`` applies each row to its own copy of the repository, has slang
elaborate the copy at both sizes, and runs the row's test there. For a top-level test
the copy's bench holds only that test's body, which builds several times faster. A
failed check or assertion of the test, or its cycle watchdog, kills a mutant. A build
error or a wall-clock time-out does not.

A third set of 20 rows (m81 to m100, drawn by ``draw --engines``) covers the lines
changed for the second row engine, each row naming the unit test of its unit or the
pnr-size top-level test of the change. Three of them (m86, m87 and m92) did not build
and left for m101 to m103. In this set m84, m88 and m93 survive and are proved
equivalent by eqy at both sizes (a wider select cut back to the declared width, or a
loop's extra iteration writing outside its vector), and m101 survives
``job_fetch_pnr``. Its fault loads the first half of a layer descriptor in cycles without
a valid beat, which changes the descriptor only while ``launch_valid`` is low. It is
neither killed nor proved, and is listed as a known issue. m18 and m34 have left the
table because their lines are gone, and m79 and m80 replace them.

Each test first runs once on an unmutated copy, and a row whose test fails there is
skipped. The run fails on a survivor that is neither proved nor waived, on a row that
does not build, on a skipped row, on a runner error and on more than two waived rows.
It closes with the counts of rows run, killed, proved equivalent, waived, listed as
known issues, survived, not built, other failures and skipped. ``make mutants`` runs
``JOBS`` copies at a time, and ``MUTANTS="m36 m37"`` picks rows. ``make ci`` runs the
whole table with the equivalence proofs at the pnr size only
(``MUTANT_PROOF_SIZES=pnr``).

Table rules
-----------

``dv/mutants/draw`` draws the lines with shuf on a fixed seed, across the units, half in
control logic and half in the datapath, and picks each line's fault from a fixed list of
operators in order of preference (comparisons, logical and bitwise operators, plus and
minus, single-bit constants and negation). The table is committed before any run of its
rows, and later draws only add rows. It holds two sets of 30, the third set of 20
above, the seven rows brought back (below) and two rows set by hand. The first set names
each unit's own unit test as the killer, and the second set (``draw --second``) draws
over the files the first left out, treats the shared step queue as a unit, and names a
top-level test at the pnr size. A row's killer was set by hand before the run where
another test reaches its line (m38, m39, m41, m44, m47, m59, m64), and after the run
where the named test missed the fault but another existing test checks it (m41, m45,
m46, m48, m59). m54 is killed by ``addr_carry``, a test written for it.

Rows of a fourth kind are set by hand, not drawn. Such a row puts back a fault that was
found in the design and mended, and names a test that catches it on the current RTL.
There are two. m104 gives the DMA unit's weight read port an in-flight limit of
``AXI_MAX_BEATS`` (16), a beat count, where the burst count ``AXI_MAX_READS`` is meant
(``.INFLIGHT`` on line 276 of ``rtl/bnp_dma.sv``). On the RTL before the group queue's
reset gate, ``rate_ref_int8_offset`` passed with this fault at 41,402 cycles a step, and
``rate_gru`` and ``rate_gru_offset`` passed as well (known issue rate-offset-fault).
``dma_pnr`` kills it, because its weight saturation phase, in which the weight stream
alone offers, requires the weight reads in flight to peak at ``AXI_MAX_READS``, so m104
names ``dma_pnr``. In the ``make ci`` run of Results, ``dma_pnr`` killed it in 34 s.

m105 puts back the read arbitration that gave the weight stream every read that freed
(``WGT_FIRST_READS`` replaced by ``AXI_MAX_READS`` in ``rtl/bnp_dma_issue.sv``, at the
address channel and the window check alike, DR-26 in Design review). The DMA checker's
assertion that the weight stream passes no waiting read above its share stops
``dma_pnr``, so m105 names that test. In the ``make ci`` run of Results it was killed in
8 s.

Nineteen rows of the second set (m36 to m40, m43, m47, m49 to m53, m55, m56 and m61 to
m65) name the unit test of their unit, the pnr-size one where there are two, in place
of the top-level test they were drawn with. Each was run against that unit test and
killed by a testbench check, an assertion or the cycle watchdog, and a unit bench builds
in seconds where a top-level bench takes minutes. m54 keeps ``addr_carry`` because it
survives ``opbuf_pnr``, and m42 and m60 keep their top-level tests because no test can
kill them (see Equivalent survivors).

A row leaves the table only when it does not build or its line is gone. It stays as a
``# left`` comment line with its reason and the row drawn in its place, and
``draw --add UNIT`` draws the replacement from the next line of that unit's shuffle and
never draws a left line again. A line moved by later edits is still found while its
text is unique in its file.

Six rows of the first set (m02, m14, m15, m22, m27 and the state writer's first m30)
were taken out as line gone before the ``# left`` rule was kept, so they have no comment
line, and the rows drawn in their place were numbered from m30 on. The id m30 therefore
names a host_if row today and the state writer's row before it. All six are back as m72,
m74 to m78 (see Rows brought back), whose ``# back`` lines name them by their first
ids.

Rows that do not build
----------------------

We take slang as the judge of whether a mutant builds, because it is the front end of
``make lint``, ``make elab`` and synthesis. The runner's Verilator build runs with
``-Wno-fatal``, so it accepts a constant index outside its array and gives it a meaning
of its own. Five rows of the first two sets left for this reason (below), and three of
the third set (m86, m87 and m92, above). Each of the five was applied to a copy, and the
commands of ``make lint`` and ``make elab`` were run on it at both sizes, with
Verilator's front end under the runner's flags beside them.

.. list-table::
   :header-rows: 1

   * - row
     - unit
     - fault
     - slang, in lint and elab
     - Verilator ``-Wall`` in lint
     - Verilator, runner's flags
     - replaced by
   * - m03
     - host_if
     - ``alloc_ptr[SLOT_INDEX_W+1:0]`` selects 4 bits of a 3-bit pointer
     - error, range out of bounds
     - fails, SELRANGE
     - accepts, SELRANGE warning
     - m67
   * - m21
     - mac
     - ``stage[PIPE_STAGES+1]`` past the 5-entry stage array
     - error, index out of bounds
     - passes
     - accepts, no warning
     - m68
   * - m24
     - act
     - ``qx_delay[ST_PARTS-1]`` below the delay line's range
     - error, index out of bounds
     - passes
     - accepts, no warning
     - m69
   * - m57
     - mac
     - tree part ``p = TREE_PARTS`` past ``product`` and ``partial_next``
     - error, index out of bounds
     - fails, SELRANGE and MULTIDRIVEN
     - accepts, same warnings
     - m70
   * - m58
     - mac
     - adder pair ``k = CNT`` past each level's vector
     - error, index out of bounds
     - fails, SELRANGE
     - accepts, SELRANGE warning
     - m71

m70 and m71 replace rows of the second set, but ``--add`` draws from the unit lists of
the first set, so their line is in ``bnp_mac.sv`` and their killer is the MAC array's
unit test. m11 left when the scheduler's layer choice became a generic tree, and m66
took its place.

Rows brought back
-----------------

Seven rows had left as "line gone" while their logic was still in the design. Each is
back under a new id, with the same fault on the line that now does its job, and with a
``# back`` comment line that gives the reason. The rows drawn in their place stay.

.. list-table::
   :header-rows: 1

   * - row
     - was
     - line now
     - killed by
   * - m72
     - m02
     - the completion writer's lane select, ``stage_lane <= index_now[LANE_W_CPL-1:0]``
     - proved equivalent (below)
   * - m73
     - m11
     - the layer tree's pair choice, ``node[i] = pick_choice(node[2*i+1], node[2*i+2])``
     - ``sched_pnr``
   * - m74
     - m14
     - the DMA splitter's ``req_ready``, now with its hold term
     - ``dma_pnr``
   * - m75
     - m15
     - the write port's buffer fill, ``fill``, whose data-present term takes in the
       client's ``data_valid``
     - ``dma_pnr`` (assertion)
   * - m76
     - m22
     - the adder of ``bnp_mac_tree``, which sums the parts and, in the same module, the
       lanes
     - ``mac_pnr``
   * - m77
     - m27
     - the step kill match, moved from the state manager into the shared step queue
     - ``state_pnr`` (assertion)
   * - m78
     - m30
     - the column shift of a state run's address, taken when the run is sealed
     - ``state_pnr``

Equivalent survivors
--------------------

A survivor that is equivalent to the RTL is listed in ``dv/mutants/waived.tsv`` as
proved or waived, with its reason. A proved row is proved equal to the RTL by
``dv/mutants/equiv``, which the runner runs again whenever the row survives, and the row
passes only if the proof closes. A waived row rests on its written reason, and the
whole table may have at most two. ``waived.tsv`` marks eight rows proved and one waived
(m68). m08, m60, m72, m84, m88 and m93 are proved by eqy, m33 by abc ``dprove`` and m42
by identical netlists (both below). Their results in ``make ci`` are in the mutation
testing row of Results. The times, sizes and traces in the rest of this section are of
the one-engine RTL, where ``make mutants MUTANTS="m42 m68" MUTANT_PROOF_SIZES=pnr``
passed both, m42 as proved and m68 as waived, in 142 s with ``JOBS=1``.

``equiv`` elaborates the RTL and the mutated copy once each, flat, with the mutated
module as top. A module with interface ports is proved through a wrapper with flat
ports. eqy then matches the two netlists by name at every named net and proves one
partition per net, with every bit of the net in it, by abc pdr. We do not use eqy's sat
strategy, because with ``-set-def-formal`` it reported equal a partition of
``bnp_act_fn`` in which a planted fault reads ``magnitude`` one bit higher, and abc pdr
shows that partition differs. Boxing the unchanged submodules on both sides does not
make eqy faster safely either, because eqy checks nothing at a black box. A probe that
inverted the register feeding a boxed submodule was reported equivalent.

eqy does not finish on ``bnp_mac``, either with one partition per net (396 at the pnr
size) or with one partition for the whole unit. m33 is therefore proved by yosys-abc
``dprove`` on a yosys miter of the flattened RTL and copy, with every register of both
starting at zero, and is marked ``dprove`` in ``waived.tsv``. Two faults planted in
``bnp_mac`` (a flipped part test and a weight register that reads itself) are reported
not equivalent by the same proof.

A one-line fault can leave the elaborated design unchanged, for example where it only
rewrites a constant. A row marked ``netlists`` is proved by comparing the two flat
netlists that eqy would read, written as RTLIL, once their source location attributes
(``attribute \src``) are deleted. They differ there only because gold and gate are
read from different folders. The rest of the two files must be identical byte for
byte, so every cell, parameter, wire and connection is compared, and identical netlists
are equal from any state. The comparison reports a difference for killed rows such as
m06 and m41. m42 narrows the cast of a constant that fits either width, and it is
proved this way. eqy on the same netlists proved 451 of the 860 partitions at the pnr
size in 32 minutes (860 MB) before it was stopped, which would add about an hour per
size to every run of the table.

The table gives the proof times of the first five proved rows only.

.. list-table::
   :header-rows: 1

   * - row
     - module
     - proof
     - pnr size
     - full size
   * - m08
     - ``bnp_fetch_layer``
     - eqy, 100 partitions
     - about 2 minutes of processor time
     - about 2 minutes
   * - m33
     - ``bnp_mac``
     - abc ``dprove``
     - 41 s of processor time
     - proved once by ``dprove -b -r`` run by hand on a miter built by an earlier form
       of the script (131 s after about 13 minutes to build the miter). The committed
       script's run was ended by the kernel at 13.5 GB.
   * - m42
     - ``bnp_job_fetch``
     - identical flat netlists
     - 9 s (4,616 cells)
     - 11 s (4,611 cells)
   * - m60
     - ``bnp_act_fn``
     - eqy, 31 partitions
     - 26 s
     - 25 s
   * - m72
     - ``bnp_host_cpl``
     - eqy, 78 partitions
     - 88 s
     - 79 s

``make mutants`` proves a surviving proved row at both sizes, and ``make ci`` at the pnr
size only, because the committed full-size proof of m33 needs more memory than a CI
machine can be expected to have (see the table), most of it to build the miter (72,154
registers and 2.2 million AND gates). So ``make mutants`` at its default sizes has not
passed as a whole.

One row is waived. m68 resets a control register of the MAC array to 1 in place of 0,
which changes only what the accumulators add while reset is asserted. eqy cannot prove
it, because the registers differ during reset. ``dprove``, which compares the outputs
in every cycle from an all-zero state with reset free, finds a difference in frame 156
of a random trace. Replayed as a Yosys witness, the trace shows that the accumulators
take the tree sum at each reset edge, and that the fault reaches a row only where the
first weight group after a reset has its start-of-row flag low. The weight decoder
never sends such a group, because it raises the flag wherever its in-row count is zero,
and that count is reset with the array and at the start of every matrix. Such a group
would also fail the array's own assertion ``a_acc_same_row``. No test that keeps to the
group protocol can therefore kill m68. The waiver in ``dv/mutants/waived.tsv`` gives
the trace frame by frame.

A proof of m68 under the group protocol has not closed. ``equiv --protocol m68`` builds
the same miter as a from-reset row and assumes the input rules in
``dv/mutants/bnp_mac_protocol.sv``. These are the row count proof's rules, or weaker
ones:

* a step command comes only while ``cmd_ready`` is high, and never for a tag whose
  last step the array has not reported done,
* a group comes only for a tag between its command and its kill,
* a group starts a row exactly when its tag has no row open, and
* a group that does not start a row follows an unfinished group of the same tag.

The miter gives each gate register its gold twin's value in the first cycle through a
mux, so that abc ``scorr`` can pair the registers by induction. At the pnr size scorr
leaves 6,869 of the 14,891 registers, and abc pdr is still open at the 900 s limit of
the script (673 MB at most). With every group and command rule of the row count proof
assumed instead, it is open at the limit as well (695 MB). The rules do not hide a real
difference. On the model that ``equiv --protocol m56`` writes for m56, whose issue stage
takes a group only while the skid register is full, abc bmc3 run by hand finds the
outputs differ in frame 3. The row count proof states
by hand how groups chain from the issue stage to the accumulators, and pdr would have
to find that chain here together with the equality of every bit of the hold and skid
rows.

Run time
--------

The runner builds every copy with ccache, with its cache under ``build/mutants/ccache``,
so each run starts empty. A test's unmutated run fills the cache before its rows start.
The copies' Verilator builds keep the generated C++ files apart, split them at 3,000
statements and leave out Verilator's dataflow optimizer, which numbers its temporaries
across the whole model. A mutated bench then recompiles only the files that its mutant
changes (2 of 79 for m36 on its unit bench, on the one-engine RTL). A mutant that adds
or drops a variable, or inverts a reset, still changes the header that every file
includes, and its bench is compiled in full. Top-level tests go first, one unmutated
run at a time so that the later ones take the design's files from the cache, and then
the rows of the slowest tests first.

The mutation testing row of Results gives the results and time of all 89 rows in the
``make ci`` run of Results, which started from a fresh clone with an empty cache. That
run took 4,085 of its 6,563 compiles from the cache.

Results
=======

Every target below is quoted from the requirements or from the Besra-NPU interface with
its section, and "none stated" marks a figure that they set no target for. A figure
marked "one-engine RTL" was measured on the RTL of a single row engine, before the
second engine was added, and has not been measured again. A figure marked "before the
page cut" was measured with two engines before the weight decoder's requests were cut at
4 KB pages, and one marked "before the group queue's reset gate" was measured before the
group queues held their bank writes off in reset. Every other figure is from one
``make ci`` run on the current RTL, described in the CI time row below, and its row
names ``make ci`` with the test or target inside it that gave the figure, unless the row
or its section names another run. A miss is marked as one in the result.

Performance
-----------

The step rates of the two engines are in one table. Each test runs steps of two jobs
back to back at full size, 256 cycles of latency and no back-pressure, and prints the
figure per step, the step's charge and its read beats (the table of top-level tests
gives how they are timed). The bound of the last four is 5% above the larger of the
charge and the read beats (Besra-NPU interface, Limits). Each test can also be run alone
as ``make test-NAME``.

.. list-table:: Step rates at full size, ``make ci``
   :header-rows: 1
   :widths: 16 26 9 9 10 12 18

   * - test
     - layer, frames per job in the two batches
     - charge
     - read beats
     - bound
     - cycles per step
     - result
   * - ``rate_ref_int8``
     - reference projected LSTM at INT8 (512 inputs, 1,024 cells, projection 512,
       K = 256), 1 and 4
     - 36,864
     - 40,512
     - 44,000 (target)
     - 40,576
     - met, bit-exact, 0.2% above the read beats
   * - ``rate_ref_int8_offset``
     - the same with every buffer 704 bytes past a 4 KB boundary, 1 and 4
     - 36,864
     - 40,512
     - 44,000 (target)
     - 40,574
     - met, bit-exact, 0.2% above the read beats
   * - ``rate_ref_int4``
     - the same with INT4 gate and projection matrices, 1 and 4
     - 36,864
     - 28,225
     - 39,000 (target)
     - 37,528
     - met, bit-exact, 1.8% above the charge
   * - ``rate_lstm_dense``
     - dense INT4 LSTM, 512 inputs and 512 cells (rows of 1,024 columns), 1 and 3
     - 65,536
     - 45,995
     - 68,813
     - 65,671
     - met, bit-exact, 0.2% above the charge
   * - ``rate_gru``
     - GRU of four-group rows at INT8, 512 inputs and 512 cells, 2 and 10
     - 3,072
     - 5,312
     - 5,578
     - 5,425
     - met, bit-exact, 2.1% above the read beats
   * - ``rate_gru_offset``
     - the same with every buffer 960 bytes past a 4 KB boundary and a memory that
       serves ready reads oldest first, 2 and 10
     - 3,072
     - 5,312
     - 5,578
     - 5,335
     - met, bit-exact, 0.4% above the read beats
   * - ``rate_fc``
     - FC layer of 1,024 one-group rows at INT8 on 512 inputs, 2 and 18
     - 2,048
     - 1,152
     - 2,150
     - 2,047
     - met, bit-exact, 0.05% below the charge

At 40,576 cycles a step, 1,024 live streams (16 batches x 5 layers x 100 frames/s,
8,000 steps a second) need 325 M of the 400 M cycles, and the 40,512 read beats of a
step come to 20.74 GB/s of the port's 25.6 GB/s. ``rate_ref_int8`` prints both.

The targets apply wherever the buffers are placed and in whatever order the memory
serves its ready reads, because the memory formats ask only for 64-byte alignment
(Besra-NPU interface, Memory formats). The other rate cases start the weights, biases
and regions on 4 KB boundaries, ``rate_ref_int8_offset`` starts every buffer, rings and
descriptors included, 704 bytes (11 beats) past one, and ``rate_gru_offset`` 960 bytes
(15 beats) past one, with a memory that serves reads oldest first. Under that memory a
weight stream that took every read that freed would hold back a GRU step's operand
loads (DR-26 in Design review).

``make rate-sweep`` runs the five rate cases of the table with every buffer 0, 64, 704,
960, 1,984 and 4,032 bytes past a 4 KB boundary, each under both read orders of the
memory, 60 runs outside CI. It checks each generated case's placement and the read order
the bench reports, and fails on a missed bound, a failed check or a missing figure. On
the RTL before the group queue's reset gate, all 60 runs met their bounds, bit-exact, in
1,338 s with two simulations at a time. The worst figure of each kind was 40,710 cycles
a step for ``rate_ref_int8`` (4,032 bytes, oldest first), 37,536 for ``rate_ref_int4``
(704 bytes, random order), 65,676 for ``rate_lstm_dense`` (64 bytes, random), 5,437 for
``rate_gru`` (4,032 bytes, random) and 2,049 for ``rate_fc`` (64 and 1,984 bytes,
random). Each random-order run is one draw of the memory model's fixed-seed stream,
every offset runs the same data, and only the start of the descriptor ring is placed
(its slots follow 64 bytes apart).

At 400 cycles of read latency, outside the targets' conditions, ``rate_ref_int8_offset``
took 42,726 cycles a step on the RTL before the group queue's reset gate, with the
decoder's 384 weight beats outstanding. The figure comes from a run of the test's
simulation with ``+rate_latency=400`` given by hand, which no make target passes.

.. list-table::
   :header-rows: 1
   :widths: 24 32 28 16

   * - figure
     - result
     - target
     - measured by
   * - reference projected-LSTM layer-step, full size, 64 streams, doorbell to
       interrupt, 256-cycle latency, 30% random back-pressure
     - 60,049 cycles, bit-exact
     - at most 80,000 cycles, bit-exact to the model, at 256-cycle latency with 30%
       random backpressure (Requirements, Use cases)
     - ``make ci`` (test ``ref_step``)
   * - the same, against the target of two engines
     - 59,996 cycles, bit-exact
     - at most 64,000 cycles, bit-exact (Besra-NPU interface, Limits)
     - ``make ci`` (test ``ref_step_latency``)
   * - back-to-back reference steps, full size, 256-cycle latency, 30% back-pressure
     - 58,730 cycles per step from the doorbell to the last interrupt, 21,866 more than
       the charge of 36,864, so 512 live streams (4,000 steps a second) take 235 M of
       the 400 M cycles. The test checks each step's share against the 80,000-cycle
       limit of one step.
     - 512 live streams (8 batches x 5 layers x 100 frames/s) need 295 M of 400 M
       cycles (Requirements, Sizing)
     - ``make ci`` (test ``bandwidth``)
   * - memory traffic of a reference step and of 512 live streams
     - 2,789,696 bytes per step on the bus (2,593,024 read, 196,672 written), equal to
       the tenant's byte counters, against 2,789,376 by the token-bucket rule, so
       11.16 GB/s at 4,000 steps a second, under the port's 25.6 GB/s, which the test
       checks
     - about 2.7 MB per batch layer-step, 10.7 GB/s of the port's 25.6 GB/s
       (Requirements, Sizing)
     - ``make ci`` (test ``ref_step``)
   * - reads and writes outstanding at 250 to 300 cycles of latency, and the read port
       at 256 cycles, DMA unit test, pnr size
     - 32 reads and 16 writes reached and never exceeded, and 32 weight reads in the
       phase where the weight stream alone offers. With four read clients backlogged
       with 16-beat reads and no back-pressure, R carried a beat in 4,000 of 4,000
       cycles after warm-up at 256 cycles of latency and again at 250 to 260, against
       the test's floor of 99%. One beat per cycle each way is checked at 1 to 4 cycles.
     - 32 reads and 16 writes outstanding (Requirements, Units), which keep the port
       full at up to 256 cycles of latency (Requirements, Sizing)
     - ``make ci`` (test ``dma_pnr``)
   * - GRU rows of two, four and eight groups, pnr size, 16 frames of 192 rows, 64-cycle
       latency, doorbell to interrupt against array cycles charged
     - 14,478 for 3,072, 16,163 for 6,144, 22,424 for 12,288
     - none stated
     - ``make ci`` (test ``formats``)
   * - the same at full size (K = 32, 64, 128), 16 frames of 768 rows
     - 84,902 for 49,152, 84,934 for 49,152, 115,717 for 98,304 (one-engine RTL, with
       the charge of one engine)
     - none stated
     - ``make test-full``
   * - GRU layer of 144 rows of four groups into the activation unit, full size
     - 601 cycles from the first array cycle to the last chunk, no array stall
       (one-engine RTL)
     - none stated (the test asks for the 576 array cycles plus the unit's depth of 25)
     - ``make test-act_gru_rate``
   * - dense projected LSTM, gate matrix of 4,096 rows by 1,024 columns, projection of
       512 rows with K = 256, one frame of 64 streams, full size
     - bit-exact, 273,257 cycles doorbell to interrupt for 270,336 array cycles of
       one engine (one-engine RTL)
     - matrices up to 4,096 rows by 1,024 columns, dense allowed (Requirements,
       Architecture), no cycle target
     - ``make test-full``

Tenants
-------

The figures of this table come from the logs of the four tests in runs on the
two-engine RTL, where every charge is about half that of one engine, before the group
queues moved into macros. A step length given as of one engine is the charge that the
case had there.

.. list-table::
   :header-rows: 1
   :widths: 24 32 28 16

   * - figure
     - result
     - target
     - measured by
   * - fair shares of four backlogged tenants 8:4:2:2 on a reduced model (2,112-cycle
       steps on one engine), every 200,000-cycle window of 1,000,000 cycles after
       100,000 of warm-up
     - worst error 1.1 points
     - each tenant's share within 3 points of its weight over every 200,000-cycle window
       after warm-up (Requirements, Use cases)
     - ``make test-fairness``
   * - wait of a newly arriving tenant beside four backlogged ones
     - 2 steps of others
     - within one quantum per other backlogged tenant, here 4 (Requirements, Use cases)
     - ``make test-fairness``
   * - a backlogged tenant against three rejoining tenants with short jobs, equal
       weights
     - 24.9% share
     - none stated (the test asks for 25% less 3 points)
     - ``make test-fairness``
   * - two tenants 4:2 beside a rate-limited tenant
     - 66.7% of their cycles to the heavier
     - none stated (the test asks for 66.7% within 3 points)
     - ``make test-bucket_limit``
   * - isolation, one tenant with an out-of-window pointer, a wrong K count, SLVERR on
       its weights, doorbells out of range and past the ring, and a reset in mid-job,
       beside two others
     - Only that tenant got error completions, and none after its reset. The two
       others' jobs ended OK and bit-exact against the reference model, and their
       outputs and completion records were bit-identical to a second run without the
       faulting tenant.
     - only that tenant gets error completions, and the others' outputs are
       bit-identical to a run without it (Requirements, Use cases)
     - ``make test-isolation``
   * - waits of those two tenants, as steps of each other tenant in one wait
     - Missed in the literal form. Tenant 6 (steps of up to 1,024 array cycles) waited
       through up to 2 steps of tenant 11 and 2 of the faulting tenant, tenant 11
       through at most 1 of each, and 21 waits saw more than one step of one other
       tenant. The test checks the start-time fair queueing bound (see Isolation).
     - the others' waits keep the use-case-2 bound (Requirements, Use cases)
     - ``make test-isolation``
   * - tenants running at once
     - 16, with 32 jobs of 2,112-cycle steps on one engine. The job of tenant 9 that
       reads weights in tenant 4's window was the only error completion (status 2), the
       other 31 ended OK and bit-exact, and every tenant's first step came after at most
       one step of each other tenant (12 steps of others at most, counted from the read
       of its layer descriptor).
     - 16 tenants kept isolated (Requirements, first paragraph), a newcomer dispatched
       after at most one step per other tenant with work (Besra-NPU interface, Limits)
     - ``make test-sixteen_tenants``

Accuracy and formats
--------------------

The figures at the pnr size and those of the activation table are from the coverage
build of the ``make ci`` run of Results. The full-size figures are of the one-engine
RTL, and ``accuracy_full`` has not run on the two-engine RTL.

.. list-table::
   :header-rows: 1
   :widths: 24 32 28 16

   * - figure
     - result
     - target
     - measured by
   * - activation functions, all 65,536 inputs of each, against NumPy
     - worst error 1.0e-4 (sigmoid), 4.1e-4 (tanh)
     - within 2^-10 (9.8e-4) of NumPy over the full input range (Requirements, Use
       cases)
     - ``make ci`` (test ``act_table_pnr``)
   * - accuracy against onnxruntime, LSTM, projected-LSTM and FC stack, 100 frames of 8
       streams in two jobs, pnr size
     - 100.000% within 3 LSB, none beyond 8, worst 2.17 LSB (per layer 1.75, 1.72,
       2.17)
     - three layers over 100 steps against onnxruntime's LSTM and GRU operators with the
       dequantized weights, 99.9% of outputs within 3 output LSBs and none beyond 8
       (Requirements, Use cases)
     - ``make ci`` (test ``accuracy``)
   * - accuracy, three GRU layers, likewise
     - 100.000% within 3 LSB, none beyond 8, worst 2.11 LSB (per layer 1.31, 1.70,
       2.11)
     - as above
     - ``make ci`` (test ``accuracy``)
   * - accuracy, LSTM, projected-LSTM and FC stack, 100 frames of 64 streams, full size
     - 99.9999% within 3 LSB (2 of 2,048,000 beyond), none beyond 8, worst 3.19 LSB
       (per layer 3.19, 1.82, 2.20)
     - as above
     - ``make test-full``
   * - accuracy, three GRU layers, 100 frames of 64 streams, full size
     - 100.000% within 3 LSB, none beyond 8, worst 2.71 LSB (per layer 1.89, 2.57,
       2.71)
     - as above
     - ``make test-full``
   * - directed format and shape cases, pnr size
     - 16 of 16 cases bit-exact
     - directed tests of INT4, GRU, fully-connected layers, dense matrices, one-stream
       batches and one-frame jobs, each bit-exact (Requirements, Use cases)
     - ``make ci`` (test ``formats``)
   * - the same cases at full size, less the 4,096-row FC layer
     - 15 of 15 cases bit-exact
     - as above
     - ``make test-full``

Tests, proofs and CI
--------------------

.. list-table::
   :header-rows: 1
   :widths: 24 32 28 16

   * - figure
     - result
     - target
     - measured by
   * - each reset alone in mid-traffic, and an access in the first cycle after it ends
     - passed for ``rst_n`` alone and with ``axi_rst_n``, for ``axi_rst_n`` alone, for
       every reset in each phase of a step, and for the block and the memory-side reset
       while both engines are in mid-step
     - test each reset alone, in mid-traffic, and an access in the first cycle after
       each reset ends (Requirements, paragraph on resets)
     - ``make ci`` (tests ``block_reset``, ``memory_reset``, ``step_phases`` and
       ``engine_resets``)
   * - corner cases (a window ending on a burst's last byte, tenant reset with writes
       outstanding, SLVERR in mid-row, state carried across doorbells, cell-state
       saturation)
     - passed
     - each tested (Requirements, Verification)
     - ``make ci`` (tests ``corner`` and ``reset_writes``)
   * - ``make test`` suite, 25 unit and 49 top-level tests
     - 74 passed and none failed in the coverage build of the ``make ci`` run of
       Results, ``accuracy`` included, in 2,776 s. ``merge_stall`` saw 12 waits of an
       engine at the merge for a column that the other engine owed while it took
       groups. 6 were on a unit of the waiting column's own step (the longest 6
       cycles), and 6 on a unit of an older step, across a step boundary (the longest
       94 cycles).
     - self-checking tests that measure the stated targets (Requirements, Verification
       and sign-off)
     - ``make ci`` (``make coverage``)
   * - random regression, seeds 1 to 50 at the pnr size and 1 to 3 at full size, 18 of
       them with a faulty tenant, 376 jobs
     - 53 passed, none failed, with the bench's checks of AXI IDs per client (87,649
       bursts) and of each write beat's strobes against the active streams of its job
       (277,728 beats), in 392 s with two simulations at a time (one-engine RTL)
     - none stated
     - ``make regress``
   * - random regression, seeds 201 to 600 at the pnr size and 201 to 304 at full size,
       170 of them with a faulty tenant, 3,479 jobs fetched
     - 504 passed, none failed, 26.5 million cycles in all, the longest seed 234,115
       cycles, 946,434 bursts checked against their client and 2,999,772 write beats
       against their job's streams, in 6 and 4 minutes with two simulations at a time.
       The run predates the scheduler's rule that a job which held its slot under
       ``ABORT`` ends aborted, which the random test does not reach because it writes
       no ``ABORT`` (one-engine RTL).
     - none stated
     - ``make regress`` in the two runs of Random test
   * - the unit tests at full size and the three long top-level tests
     - 16 of 16 passed in 365 s with two tests at a time, beside a CI run and the gate
       run (one-engine RTL, before ``mac_engine1``, ``act_engine1`` and
       ``cell_engine1`` made the unit tests at full size 16)
     - pass
     - ``make test-full``
   * - lint of the full and pnr builds
     - clean on the current RTL, with 8 waivers, each with its reason
     - Verilator -Wall and slang on each shipped build, every waiver with a reason
       (Requirements, Verification and sign-off)
     - ``make ci`` (``make lint``)
   * - elaboration of the full and pnr builds, flat and with the hierarchy kept
     - no latch, loop, undriven or multiply driven net on the current RTL
     - no unintended latch, combinational loop, undriven or multiply driven net
       (Requirements, Verification and sign-off)
     - ``make ci`` (``make elab``)
   * - line and branch coverage per unit, ``make test`` suite merged
     - every unit at 97.9% of lines or more (opbuf lowest) and 95.5% of branches or
       more (sched lowest), 137 of 137 bins hit, and 3 ``default`` arms that the state
       encodings cannot reach excluded with ``coverage_off``, each with its reason in
       the RTL, in the coverage build of the ``make ci`` run of Results. The lines and
       branches not hit are listed with their reasons (see Coverage).
     - 90% of the RTL's lines and branches, every exclusion with a reason, and the test
       plan's cover points (Requirements, Verification and sign-off)
     - ``make ci`` (``make coverage``)
   * - proofs at the proof size (2 lanes, streams, tenants, slots, layers and frames)
     - On the current RTL, wavefront order, the wait bound for a candidate without
       debt, bursts inside their tenant's windows, window registers following the
       register map, the dealt order of the state deal and column merge, and K groups
       per row for the MAC array half as each engine proved. The group queue of one
       engine proved at a depth of eight. The decoder half of K per row is not proved
       for two engines, because its two walk tasks over the group queues have not
       closed (see Proofs, listed as known issues), so K per row is not proved end to
       end. In the ``make ci`` run of Results, 27 tasks proved, 10 cover tasks reached
       every cover statement, the two walk tasks timed out at 300 s as listed, and the
       bounded task ``row_count_wdec_bmc`` found no counterexample within depth 10 in
       391 s of its 1,200 s limit.
     - every row consumes exactly K nonzeros, no beat leaves its tenant's windows,
       scheduler wait is bounded, no step starts before its wavefront predecessors,
       proved at small sizes (Requirements, Verification)
     - ``make ci`` (``make formal-ci``)
   * - mutation testing, the table of 89 one-line faults
     - The ``make ci`` run of Results ran all 89 rows with the proofs at the pnr size,
       and the table passed in 1,516 s. 79 were killed (m104 and m105 by ``dma_pnr``),
       8 proved equivalent (m08, m33, m42, m60, m72, m84, m88 and m93) and 1 waived as
       equivalent (m68). m101 survives ``job_fetch_pnr`` and is listed as a known
       issue, and no other row survived.
     - every survivor gets a new test or is proved equivalent by eqy or mcy, at most two
       waived, each with a reason (Requirements, Verification and sign-off)
     - ``make ci`` (``make mutants`` with the proofs at the pnr size)
   * - gate-level run of the synthesized pnr-size netlist in Icarus from unknown initial
       values, one two-layer job on the gate bench's own register script
     - passed on the current RTL, with every control output known at every edge after
       reset and the memory image and completion record equal to the compressor's
       model, 1,442 cycles (1,206 from doorbell to interrupt) in 824 s of simulation
       beside other runs. The same bench on the RTL with the ``fakeregfile_64x64``
       models (``make gate-rtl``) passed on the current RTL, 1,206 cycles from doorbell to
       interrupt.
     - the synthesized netlist passes one top-level test and, started from X in Icarus,
       leaves reset with every control output known (Requirements, Verification and
       sign-off)
     - ``make gate``, ``make gate-rtl``
   * - CI time
     - 4,408 s (73.5 minutes), passed. ``.ci/run`` ran on a fresh clone of the current
       RTL with an empty HOME and an empty compiler cache, on two cores
       (``taskset -c 0,1``) while layout flows and a full-size synthesis used the other
       cores. Lint and elaboration ran first. The coverage suite then took 2,776 s with
       the proofs beside it on one core, and the mutation table took 1,516 s. The run
       recorded no time for lint and elaboration or for the proofs as a whole (the
       proof tasks' own times are in Proofs), and processor time was not measured. It
       is within the 90 minutes of the CI machine and misses the half hour that the
       requirements aim at.
     - about half an hour, with coverage, formal and mutants added to lint, test and
       elab (Requirements, Verification and sign-off), and at most 90 minutes on the
       two-core CI machine
     - ``env -i HOME=<empty folder> PATH="$PATH" taskset -c 0,1 .ci/run``
