=========================
Besra-NPU architecture
=========================

Besra-NPU is built around two row engines of ``LANES`` weight lanes by ``STREAMS``
streams each. Each cycle an engine takes one group of ``LANES`` nonzeros of a weight
row, reads the matching operand of every stream from its own copy of a banked operand
buffer, and adds the products into per-stream accumulators. Both engines work on the
same layer-step, each on its own cells or rows of it. Everything else in the block
exists to keep the engines fed with groups and operands, to turn finished rows into
cell state and outputs, and to share the engines fairly and safely between 16
tenants. The unit of work is the layer-step: one layer of one job for one frame of a
batch.

.. code-block:: text

   AXI4-Lite ──► bnp_host_if ──► bnp_job_fetch ──► bnp_sched ──► step commands to nine units,
                  │  ▲  regs         │ desc table      ▲          a done or error from each
                  │  └── bnp_contain ┘ (drain, abort,  │
                  ▼      counters      reset)
             completions

                                       bnp_wdec
                groups of units 0, 2 ... │    │ groups of units 1, 3 ...
                                         ▼    ▼
                       engine 0 ┌──────────┐ ┌──────────┐ engine 1
     bnp_opbuf ─── copy 0 ─────►│ bnp_mac  │ │ bnp_mac  │◄───── copy 1 ─── bnp_opbuf
     (two halves,               │ bnp_act  │ │ bnp_act  │
      a copy per engine) ◄─ m_t─│ bnp_cell │ │ bnp_cell │─m_t ─► (both copies)
                                └──────────┘ └──────────┘
                       records ▲    │ columns  ▲    │
                               │    ▼          │    ▼
                  bnp_state: records dealt c mod 2, columns merged in unit order

   bnp_dma (AXI4 master, firewall, token buckets): clients descriptor, weight, bias,
   operand, state read, state write, completion

Units
=====

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
   * - host interface
     - ``bnp_host_if``
     - AXI4-Lite slave, register pages, doorbells, completion ring writer,
       interrupts
   * - job and model fetcher
     - ``bnp_job_fetch``
     - takes ring entries, reads job, model and layer descriptors, validates them,
       computes region bases, fills the descriptor table, hands jobs to the scheduler
   * - tenant scheduler
     - ``bnp_sched``
     - dependency board, fair queueing between tenants, step dispatch and
       completion, job completion and abort
   * - DMA and firewall
     - ``bnp_dma``
     - client arbitration, splitting, window check, token buckets, AXI4 master,
       outstanding counts, post-reset quiet period, memory-side reset
   * - weight decoder
     - ``bnp_wdec``
     - weight and bias streams, INT8 and INT4 unpack of two groups per cycle, row
       checks, deal of units to the group queues of the two engines
   * - operand buffer
     - ``bnp_opbuf``
     - two halves of ``LANES`` banks with one copy per engine, half allocation, x and
       h loader, an m_t port and a read port per engine
   * - MAC array, one per engine
     - ``bnp_mac``
     - multipliers, adder trees, input and recurrent accumulators, bias, hold
       register
   * - activation unit, one per engine
     - ``bnp_act``
     - requantization, GRU candidate combine, sigmoid and tanh, linear rows
   * - cell update, one per engine
     - ``bnp_cell``
     - LSTM and GRU state update, output requantization, m_t hand-off
   * - state manager
     - ``bnp_state``
     - c and GRU h prefetch and deal to the engines, column merge in unit order,
       merged h, c and output writes, write completion
   * - containment
     - ``bnp_contain``
     - drain, abort and reset sequencing, counters

Units meet only through the interfaces in ``rtl/``, each with modports for its two
sides and a monitor modport for checkers.

Step protocol
=============

The scheduler dispatches a step as one ``step_cmd_t`` to all nine datapath units at
once (operand buffer, weight decoder and state manager, and the MAC array, activation
unit and cell update of each engine). The command carries everything a unit needs:
tag, tenant, slot, layer, frame, the decoded layer fields, the frame's addresses,
requantization pairs, the active mask and the zero mask (the reset mask on frame 0,
zero otherwise).

* Each unit keeps a queue of two commands: the step it is working on and the next.
  Its ``cmd_ready`` says the queue has room and never depends on ``cmd_valid``. All
  nine units use the same queue module, ``bnp_step_queue``, which holds the tag and the
  unit's own fields of each command and reports the dones.
* The scheduler raises ``cmd_valid`` for exactly one cycle, and only in a cycle in
  which all nine ``cmd_ready`` are high. Every unit takes the command in that cycle.
* Each unit reports exactly one ``done`` per command, in command order, with status
  OK, its own error (window, bus, format), or aborted after a kill.
* ``kill_valid`` with a tag makes a unit drop everything of that step: its queued
  command, items in its pipeline and beats still to return from the DMA. If it has
  not reported the step yet, it reports it (aborted, or its own error) once nothing
  of the step is left inside it. A kill of a tag already reported is ignored, and so
  is a kill in the cycle in which the unit decides a step's done: that step is
  reported as it stood. A unit's own error in the cycle of a kill is reported as the
  error, not as aborted.
* The MAC array, activation unit and cell update of an engine that has no cell or
  row of a step (engine 1 of an LSTM or GRU step of one cell, or of an FC step of one
  row) report that step OK in its turn, without waiting for any row.
* A step is done when all nine units report OK. The state manager reports only after
  every write of the step has its B response, so the board then advances safely.
* Tags are two bits. A tag is reused only after all nine units have reported it.

Because a unit takes a new command only when its queue has room, and the scheduler
dispatches only when all nine have room, at most two steps are in flight. Two steps
in flight are never dependent, because a step is ready only when its predecessors
are done.

Data flow of a step
-------------------

The weight decoder requests the step's matrices (gate or FC matrix, then the
projection matrix of a projected LSTM) through the weight client, in bursts of at
most 16 beats that stay inside one 4 KB page, with at most 24 bursts in flight, and
only while its 512-beat buffer has room for every beat requested. Bias beats come
through the bias client, in bursts of up to 8 beats, into a 32-beat buffer, which
covers 256 rows. Both buffers are RAMs, and each is read ahead into a few beat
registers in front of the unpacker (four weight beats, two bias beats), so the
unpacker goes on to the next beat without a gap when that beat reached the buffer a
few cycles earlier. The bias RAM has one port, and an arriving beat always takes it,
because DMA beats cannot be held back. When every stored bias beat is already read
ahead, an arriving beat also goes straight into the read ahead, so a run of arriving
beats cannot starve it.

The decoder unpacks up to two groups per cycle, cut from a window of the two oldest
beats, checks every row (end-of-row after exactly K nonzeros, reserved bits zero,
every column inside its part) and writes each group into the group queue of its
row's engine as ``wgroup_t`` (see Row engines). A group carries its phase (gate or
projection), its part (input or recurrent), start and end-of-row flags, and the row
metadata: tag, row kind (gate, projection, FC), gate within the cell, index (the
cell for gate rows, the row for projection and FC rows) and ``last``, which marks
the engine's last row of the phase. The end-of-row group carries the row's two
biases. The decoder keeps a counter for the gate and cell of each row, so no
division is needed for GRU's three rows per cell, and the engine of a row is the
low bit of that cell or row index.

Both beat streams are registered at the decoder's ports (valid, data, last and
error), and the buffers and request issuers work from those registers, so a beat
reaches its RAM a cycle after it arrives. Each beat bit thus drives exactly one flop
from its port, which keeps the hold buffers that the unit's input delay calls for
off the RAM pins when the decoder is laid out on its own. The room accounting needs
no change for the extra cycle. Room is reserved when a burst is requested and given
back only when a beat is read from the buffer or discarded, and a beat waiting in
the port register still counts as reserved. Every output of the decoder comes from
its own flops, and each group queue drives its engine's group interface from a
register. The step command fields go straight into the two entries of the command
queue, while the kill, the request ready of each client and the MAC arrays' group
ready enter the decoder's logic directly.

Each MAC array issues one operand read per group on its own read port. Lane j reads
its engine's copy of bank j of the current half at the group's offset j, and the
data returns two cycles later. The multipliers, the two halves of the adder tree and
the accumulate are separate stages. The first tree stage adds the lanes of each
quarter, the second adds the four quarters, each as a balanced tree of two adder
levels at full size, and the accumulate is one 32-bit add. The start-of-row group
loads the accumulators instead of adding, so nothing of an earlier row or a killed
step can leak. At the end of a
row both sums plus their biases (saturating) move into the hold register, which the
activation unit drains; the sums of a row's last group are in the accumulators six
cycles after its read and in the hold register seven. The array holds its group
stream back before the read while the hold register and its skid rows could not
take every row in flight, so nothing past the operand read ever stalls.

The skid rows fill at most 8,192 bits of flops, two rows at full size and eight at
the pnr size, and each row past the operand read holds one of the row credits (three
at full size). Two skid rows and the hold register cover the round trip from the
operand read to the activation unit's take, so rows of one group issue every
``ACT_CHUNKS`` cycles (4 at full size). With one skid row at full size a one-group
row issued every 5.5 cycles. The sums are a packed array, so synthesis keeps them as
flops rather than treating them as a memory over its 4,096-bit limit.

Everything the array drives toward the weight decoder and the operand buffer comes from
its own flops. Group acceptance is the state of a one-group skid register in front of
the issue stage, which keeps the group stream at one group per cycle. The operand
buffer's ``gate_ready`` and ``proj_ready`` with their tags and halves are registered on
the way in, so a read goes out on the buffer's state of the cycle before. That is safe
because the buffer drops an engine's ready only after that engine's end pulse of the
phase or a cycle after a kill. A read may still go out in the cycle of its step's kill,
and the buffer keeps a killed step's halves past that cycle. The activation unit's
``row.ready`` moves only the hold register and the skid rows; it reaches the issue stage
through the registered row credit count. The array's step commands wait in the shared
two-entry ``bnp_step_queue``; a step is done the cycle after its final row is taken, or
once nothing of a killed step is left in the array.

The activation unit takes a row as ``ACT_CHUNKS`` chunks of ``ACT_LANES`` streams
(16 at full size), requantizes the two parts, adds them and saturates once, then
applies the activation. Projection and FC rows leave as their final INT8 values.
The unit's ``row.ready`` is a register. It is set for the cycle in which the last
chunk of the held row issues, so a row leaves the hold register exactly as its last
chunk enters the pipeline, and the unit still takes one row every ``ACT_CHUNKS``
cycles. A row stays in the hold register until it is taken. A row of a killed step
can be withdrawn in its kill cycle or in the cycle after, but no other row takes its
place in that cycle.

A GRU n row scales its recurrent part by the r values of its cell. The r row
therefore also takes a short side path right after the requantization, with its own
add, saturation and sigmoid, and its values are kept per chunk. The z row lies
between r and n, so an n chunk issues at least ``2 * ACT_CHUNKS`` cycles after the r
chunk of its cell, and the scaling stage is placed late enough that this is always
enough. The n row never waits, and a GRU layer of four-group rows runs at the
array's rate. At full size 144 such rows take 601 cycles from the first array cycle
to the last chunk, which is their 576 array cycles plus the unit's 25-cycle depth
for a row (``make test-act_gru_rate``). The scaling by r (Q14, at most 1.0) has its own two-stage multiplier
with a fixed rounding point and needs no saturation.

Each stream lane of the unit is a module of its own (``bnp_act_lane``) with plain
ports, so a lane can be laid out as a block when the whole unit is too large for one.
The lane holds both input requantizations, the side path, the scaling, the add,
the activation and the output requantization. The unit keeps the row lookup, the
issue registers, one item pipeline of control fields that feeds each lane stage as
the chunk reaches it, and the output buffer. The input requantizations multiply
32-bit sums and split each product into two 16 x 16 partial products, while the
output requantization sees only the 16-bit activated value and needs a single
multiplier. Its pair (M_out, S_out) is read from the command queue by tag one stage
ahead, instead of travelling with every chunk, and only the valid bits of the item
pipeline are reset.

The cell update keeps i, f and g (or r and z) of the current cell, takes c_t-1 (or
GRU h_t-1) from the state manager chunk by chunk, computes the new state and h, and
assembles one whole column. Gate chunks and previous values each enter through a
two-entry buffer whose ready is a register, so neither ready depends on the cell's
own logic in the same cycle. A column goes to the state manager (h, output and cell
record as the layer needs), or for a projected LSTM's m_t into the claimed operand
half. The m_t half has no write mask, so the cell update writes whole columns only.
Its output requantization takes a 16-bit input. For a GRU or a linear row that is
the cell value, and for an LSTM it is hq, which lies within ±1.0 because o is a
sigmoid output (the bound checker asserts that hq fits). As in the activation unit,
the output pair is read from the command queue by tag a stage ahead, and only the
valid bits of the item pipeline are reset.

The state manager prefetches cell records in cell order through the state-read
client, zeroes the streams in the zero mask, and hands them to the cell updates one
chunk at a time. It takes the step's columns from both cell updates in unit order,
merges them into 16-beat bursts per destination (h state, output, cell records),
masks inactive streams with ``WSTRB`` and flushes every buffer at the end of the
step. It reports the step done when the last write response is in. Each engine's
columns pass a one-column hold register in front of the merge, so the column
``ready`` toward each cell update is a flop and a cell update may send its next
column while the merge waits for ring room or for the other engine.

Row engines
===========

The block has two row engines (``ENGINES`` = 2). An engine is one MAC array, one
activation unit and one cell update, each with its own step queue, accumulators,
hold registers, GRU side path and cell state, and ``bnp_top`` builds both in its
engine loop. The weight decoder, operand buffer, state manager, scheduler and DMA
stay single and serve both engines. Both engines work on the same step and read the
same operand half, so a step's array time halves while every memory format stays as
it was.

Work is dealt in whole units, so nothing of a cell is split between engines. A unit
is a cell of a gate matrix (four rows i, f, g, o, or three rows r, z, n) and a row of
a projection or FC matrix, and unit u goes to engine ``u mod 2``. With an odd count
engine 0 has one unit more, and with a single unit engine 1 has none in that phase.
An engine that has no unit in a phase ends that phase at once. The package gives the
count of a phase (``phase_units``) and whether engine e has a unit in it
(``engine_has_units``), so every unit can tell from the step command alone.

.. list-table::
   :header-rows: 1

   * - interface, one per engine
     - what engine e sees
   * - ``grp[e]`` (decoder to MAC array)
     - the groups of its own units in row order, with ``row.last`` on its last row of
       each phase and ``row.index`` giving the cell or row index within the matrix
   * - ``opread[e]`` (MAC array and operand buffer)
     - its own read port and copy of the banks, with ``gate_end`` and ``proj_end`` after
       its own last read of the phase
   * - ``mwr[e]`` (cell update to operand buffer)
     - m_t columns of its own cells, with ``last`` on its own last cell
   * - ``cstate[e]`` (state manager to cell update)
     - the previous state of its own cells, in cell order
   * - ``col[e]`` (cell update to state manager)
     - columns of its own units in unit order, with ``last`` on its own last column of
       the step
   * - ``step_mac[e]``, ``step_act[e]``, ``step_cell[e]``
     - the step command, kill and done of each engine unit

The weight decoder unpacks two groups per cycle, cutting each pair from a window of
two consecutive beats, so an INT4 beat's third group pairs with the next beat's
first and INT4 also reaches two groups per cycle. Each group takes its end-of-row
flag from its own beat. A pair never spans two matrices, so the last group of a
matrix with an odd group count goes alone. The decoder checks every row as before
and writes each group into the group queue of its row's engine, which the engine's
MAC array reads at one group per cycle.

The decoder works through one unit at a time at twice an engine's rate, so each
queue holds half of the largest unit (``GROUP_QUEUE_DEPTH``, 128 groups, since a
dense LSTM cell of 1,024 columns has 256), and the other engine's queue is refilled
before it runs dry. Both groups of a cycle usually go to the same engine, so each
queue is built as two 1R1W banks by slot parity, written two at a time and read
alternately. This also keeps the rate on units with an odd group count (a GRU cell
with K = 48 has nine groups at full size). The engine reads through a three-group
output queue whose head drives the group interface from its own flops, and a group
that finds the banks empty goes straight into that queue. A killed or failed step's
groups are dropped from both queues at once by moving a pointer over them, the read
pointer for the older step, whose groups lead, or the write pointer for the newer
one, whose groups trail.

Each bank is a ``bnp_ram_1r1w`` of 64 groups. With ``BNP_ASAP7_MACROS`` the wrapper
tiles an array of depth 64 and over 4,096 bits from the platform's
``fakeregfile_64x64`` macros, 64 bits of the group to a tile, so a bank is five macros
at full size (314 bits), three at the pnr size and two at the proof size. The macro
does not define a read of the entry written in the same cycle, so the queue reports
room for a cycle's two groups only from the entries free before that cycle's read.
A read in the same cycle therefore never makes room for a write, and a write never
lands on the entry being read. The bound checker ``bnp_wdec_queue_sva`` asserts in
every simulation that no bank reads and writes one address in the same cycle. The
step rates of Besra-NPU verification, Performance, were measured with this rule.

The weight buffer holds 512 beats with at most 24 weight bursts in flight, which
leaves 8 of the 32 reads for the other clients. Both engines on INT8 rows need one
weight beat per cycle, which at a round trip of about 286 cycles is 18 bursts in
flight. The bias buffer holds 32 beats in bursts of up to 8, because the two engines
on rows of one to four groups take up to half a row per cycle, and the 64 rows of
an eight-beat buffer per round trip would hold them to one engine's rate. The decoder
keeps at most 8 bias bursts in flight (``BIAS_MAX_BURSTS``), the reads left outside
the weight cap.

Every bank of each operand half has one copy per engine, and each engine's array
reads its own copy through its own read port. The loader writes both copies of a
column, and so does an m_t write. The two cell updates write m_t columns of cells of
opposite parity, so with ``LANES`` even their columns land in different banks and
both can be written in the same cycle without arbitration. A half is released only
after both engines have ended their reads of it, ``proj_ready`` rises only when both
cell updates have written their last m_t, and the m_t half is released after both
``proj_end``. Each engine's ``gate_ready`` and ``proj_ready`` drop with its own end
pulse, and an engine without a unit in the phase counts as ended from the command.

The state manager prefetches cell records in cell order into a 128-beat ring, with
up to eight requests of 16 beats in flight, and hands record c to the cell update of
engine ``c mod 2`` through a buffer of two beats per engine. That is one record at
full size, where a record takes two beats of 32 streams, and two records in the pnr
build, which keeps only the first beat of each record. A record leaves the ring only
whole and only when its engine's buffer has room, so records reach the buffers in
cell order. Both engines on four-group rows take a record every 8 cycles (LSTM) or
every 6 (GRU), which at a round trip of about 290 cycles is up to 97 beats and seven
requests in flight, so the ring and the eight requests keep ahead with one request
to spare. The ring is two 64-beat banks by beat parity, so a record is read beside
a landing beat written into the other bank.

The column merge takes finished columns from the two cell updates in the dealt order,
unit u of a phase from engine ``u mod 2``, with the count starting again at the
projection phase. The merge stage and the writes behind it therefore see the same
column order as with one engine. Columns of a dropped or unknown step are taken and
discarded. An engine held at the merge waits only for an earlier unit of the other
engine, whose groups, record and operands were all delivered before its own, so the
two engines never wait on each other. The top-level test ``merge_stall`` holds the
state reads back so that the engines wait at the merge, and the proof
``engine_order`` shows at the proof size that the deal and the merge keep the dealt
order (Besra-NPU verification).

A step is done when every unit of both engines has reported it and every write has
its response, and a kill reaches both engines. The scheduler therefore collects nine
reports per step (operand buffer, decoder, state manager, and three per engine).
The charge of a step counts the array cycles of the busier engine, with
``ceil(units / 2)`` units per matrix (Besra-NPU interface, Scheduling), so the
reference step is charged 36,864 array cycles.

Operand-half allocation
=======================

The operand buffer owns its two halves. The running step is the head of its command
queue.

* The loader loads the next step that needs operands into a half that is neither
  loaded nor claimed. It reads x_t (I columns) and then h_t-1 (R columns), one beat
  per column, and writes column c into both copies of bank ``c mod LANES`` at entry
  ``c / LANES``. Bytes of h_t-1 for streams in the zero mask are written as zero.
* A load for the running step keeps up to eight requests of 64 beats in flight. A
  load behind a running step keeps one, and one more for every group by which the
  running step's longest rows fall short of ``ACT_CHUNKS``. A memory that serves
  ready IDs in turn would otherwise give the prefetch as many beats as the weight
  stream, which needs most of the read bandwidth, and the array would stall. One
  request is still enough to load the next reference step during the projection
  phase of the running one. Rows of fewer than ``ACT_CHUNKS`` groups wait on the
  activation drain and leave bus time free, while one request at a time cannot load
  the next step in the short time such a step runs. A load behind FC rows of one
  group therefore keeps four requests at full size. At the pnr size, where
  ``ACT_CHUNKS`` is 1, and behind rows of four or more groups it keeps one. Each
  step's limit is worked out from its command as it enters the queue.
* When a projected step becomes the running step, it claims the other half for m_t
  in that same cycle. If its own load has not started, it takes one free half for
  m_t and leaves the other to its loader.
* Each engine's array reads the gate half when its ``gate_ready`` shows the running
  step's tag. It registers ``gate_ready`` and ``proj_ready`` on the way in, so the
  buffer lowers an engine's ready only after that engine's end pulse of the phase or
  a cycle after a kill, and keeps a killed step's halves for at least that cycle.
  When an array has issued its last read of the phase it pulses ``gate_end``. The
  half is released two cycles after the pulse that completes both engines, after
  the last read has left the RAM.
* For a projected step, ``proj_ready`` rises when both cell updates have written
  their last m_t. That costs about 50 cycles, because the last rows are still in
  the activation pipeline (21 stages at full size, 27 at pnr size) and the cell
  pipeline (18 stages behind its input buffer) when the arrays finish them. The
  ``proj_end`` of both engines releases the m_t half.

So a projected step's projection phase overlaps the next step's load, and a half is
never written by two steps or read while it is written.

Scheduling
==========

The dependency board holds, per job slot and layer, the frames done and an in-flight
bit. Within a job the ready step with the smallest ``l + t`` goes first (higher
layer on a tie), and a tenant's two slots alternate. Across tenants the scheduler
runs start-time fair queueing with a finish tag per tenant and a virtual time (see
the interface specification, section Scheduling). A pick compares 16 start tags in
a pipelined tree of four levels. Each level takes two stages, so that no stage
holds more than a 24-bit comparison. The first stage compares the upper and lower
halves of the tags, and the second combines the results and picks the winner. With
the board's two stages a pick passes 11 registers after a dispatch. It happens while
the previous step runs, so it costs no array time.

The pick is not held. The tree keeps comparing while a step is built and staged, and
the staged step goes out only while it is still the pick, so a newcomer that wins
the comparison takes its place. A tenant that becomes a candidate reaches the end of
the tree 8 registers later, and a step dispatched in those cycles was picked without
it. That does not cost the newcomer an extra step. The dispatch sets V to the step's
start and puts its tenant's finish tag above V (neither the charge nor a working
tenant's rweight is zero), so that tenant cannot come before the newcomer again,
whose start tag is V. Every other tenant therefore goes ahead of the newcomer at
most once. ``sched_wait`` proves this at the proof size of two tenants, and the bound
checker asserts it in every simulation.

The wait-bound monitor (``bnp_sched_wait``) decides in the dispatch cycle which
tenants are waiting, comparing each tenant's F with V there, and adds the step's
charge to their sums one cycle later. In the cycle after that it compares each sum
that grew with ``QUANTUM`` times the number of other tenants with work, counted in
the dispatch cycle. A candidate is counted as having work, because it had work
a cycle before, so the count is at least two for every check. The cycles of
latency only delay the flag, as the next dispatch is at least 11 cycles away.

Fair queueing replaced the deficit round robin of the first plan. Under that plan a
tenant that gained work started above every deficit, so tenants with short jobs that
kept returning could starve a backlogged tenant, and a rate-limited tenant's weight
kept draining the others' deficits until they saturated.

DMA, ordering and flow control
==============================

Each client owns one AXI ID, so its responses return in order and need no reorder
buffer. A read client issues a request only when it has room for every beat, so
``RREADY`` never drops and one client never blocks another. Write data is buffered
whole before its address goes out. Requests are split at 16 beats and 4 KB
boundaries, and each piece is checked against the tenant's windows. A denied piece
never reaches AXI. The client gets an error response of the same length in order
with its other bursts.

Every client cuts its own bursts, but the window check is shared. The five read clients
share one check and the two write clients another, and each check takes one burst per
cycle, which is the rate of its address channel. The read check serves the weight stream
first while it holds fewer than its share of reads in flight (below), and otherwise all
five read clients in turn, so that above the share a burst of another client waits for
at most four other checks. A picked burst is compared with a copy of its tenant's four
windows taken in the cycle it was picked, so a window write applies to every burst
picked after it.

On the write side, the feed reads the beats of each accepted burst from its client's
buffer in address order. The write feed and the two write ports are laid out as
blocks of their own, with 30% of the cycle budgeted on each port, so every signal
between them starts or ends at a register inside the block. A write port takes client
beats into a two-beat intake queue whose ready depends on nothing but the queue, and
a beat that finds the queue empty is written to the buffer in the same cycle. The
buffer's two single-port banks (by beat parity) take turns. In one cycle bank 0 may
be read and bank 1 written, and in the next the other way round. Filling and draining
therefore never wait for each other, and each keeps one beat per cycle once running.
A run that starts on the wrong bank waits one cycle, which the intake queue hides from
the client.

The feed decides each read one cycle ahead, for the cycle in which the beat's bank is
on its read turn, and registers the read data as it arrives, before picking the
client. The beat then goes straight to the bus stage when that can take it, and
otherwise waits in a four-beat skid queue. A read is decided only while the beats on
their way and in the queue leave room for it. At one beat per cycle three beats are on
their way, and the fourth place covers a read that waits for its bank's turn after the
interconnect held ``WREADY`` low, so the beats of a burst still follow each other
without a gap. A beat reaches ``WDATA`` four cycles after its read is decided.

The read address channel gives the weight stream its first eight bursts in flight
(``WGT_FIRST_READS``) ahead of everything else. Past eight, a waiting descriptor, bias,
operand or state read goes first, the waiting clients take turns, and the weight stream
takes every read they leave. The decoder fetches weights far ahead, but a step cannot
start without its operand, state and bias loads, so these loads do not queue behind
weight bursts (DR-26 in Design review). Eight bursts of 16 beats still carry 0.45 beat
per cycle over the round trip, so the weight stream keeps moving while the others load.

At a round trip of about 286 cycles (256 of latency, 23 beats at 30% backpressure and a
few in the DMA), one beat per cycle for both engines needs 18 bursts in flight, and
the decoder keeps up to 24, which its 512-beat buffer holds. The DMA's weight port
takes as many bursts as the master has reads (32), so the decoder's limit governs.
The decoder cuts its own requests at 4 KB boundaries, which makes each request one
burst on the bus and its limit of 24 a limit on bursts. A matrix whose start is not a
multiple of 16 beats into its page, and that runs past the end of that page, has one
short burst there, and after it the bursts are 16 beats again up to the last.

The DMA counts reads and writes outstanding per tenant and per job slot. A job's
completion waits until its slot's count is zero, so an error completion never
overtakes the failed job's writes and never waits on another job of the tenant.

The AXI request and write-data stage has its own reset, ``axi_rst_n``. After a
block reset alone it finishes every write burst whose address was accepted, with
``WSTRB`` zero on the beats not yet presented, so the interconnect is never left
owed beats. The quiet period that follows drops late R and B responses. A reset
that also asserts ``axi_rst_n`` has cleared the memory side as well, so no quiet
period follows it.

When ``axi_rst_n`` is asserted alone, the memory system drops every burst we sent,
so none of them will be answered. Each client port then answers what it holds
itself, in order, as if the memory had returned errors. A read port plays out the
rest of every burst on its list and then the bursts still queued behind them, all
as zero error beats. A write port takes and drops the data of its queued bursts and
retires every burst with a bus error without waiting for a B response. A port takes
no new request until it is empty again, so a later request never mixes with these
answers. Its ``req_ready`` comes from registers only and cannot drop within the
cycle before the reset's first edge, so a request taken at that edge is one of those
it holds and is answered with them. This keeps the reset inputs off every path to a
client's ready. The per-slot outstanding counts then fall to zero through the normal
path, and the affected jobs end as they would after an SLVERR. For example, a
weight port with 24 bursts of 16 beats in flight and a 16-beat request queued
behind them answers 400 error beats.

Wide arithmetic
===============

At the slow corner a 32-bit add takes about 1.1 ns of the 2.5 ns cycle, so no
pipeline stage holds more than one add of that size. Addresses are 40 bits wide, and
every address add in the control path is split into a low part, whose carry is
registered, and an increment of the high part one stage later.

.. list-table::
   :header-rows: 1

   * - unit
     - add
     - split
   * - operand buffer loader, state prefetch
     - next request address
     - 24-bit low part, a carry costs one cycle without a request
   * - state writer
     - ring run start to address
     - 24-bit low part when the run is sealed, high part when it is taken
   * - job fetcher
     - ring entry and model header addresses
     - 24-bit low part in the context, high part when the request is loaded
   * - layer pipeline
     - h, output and c bases
     - 32-bit low parts in stages 4 and 5, high parts one stage later
   * - completion writer
     - ring record address
     - 16-bit granule low part at intake, high part in the address stage
   * - scheduler step build
     - x and output addresses, finish tag
     - 32-bit and 24-bit low parts, high parts one stage later

The token bucket level keeps its one-cycle update, so a take still shows in
``bucket_ok`` two cycles after it. Its 48-bit sums are instead built from 24-bit halves. The
three operands of the refill (level, rate and the negated spend) go through one row
of full adders, and the upper half is added for both values of the lower half's
carry and picked by it. The comparison with the refill headroom is made on the halves
in the same way.

Budgets
=======

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - reference layer-step, array cycles
     - 2,048 gate rows and 256 projection rows of 16 groups on each engine: 36,864
       (73,728 on one engine)
   * - reads per reference step at INT8
     - weights 36,864 beats, biases 576, x and h 1,024, cell records 2,048: 40,512
       beats, so at INT8 the read port, not the array, bounds the step
   * - reference steps within two jobs of many frames running side by side,
       256-cycle latency, no R back-pressure
     - at most 44,000 cycles per step at INT8 (the read port bounds it at 40,512), at
       most 39,000 with INT4 gate and projection matrices (the arrays bound it at
       36,864)
   * - dense LSTM rows of 1,024 columns in INT4, GRU rows of four groups, FC rows of
       one group, likewise
     - within 5% of the larger of the charge and the step's read beats
   * - doorbell to interrupt, reference step, 30% back-pressure
     - at most 64,000. The read port bounds it at about 57,900 (40,512 beats at 0.7
       beat per cycle), and the descriptor reads, the first operand load, the last
       writes and the completion come on top.
   * - traffic per reference step
     - weights 2.36 MB, biases 37 KB, x, h and outputs 128 KB, cell records 256 KB
   * - 1,024 live streams (16 batches x 5 layers x 100 frames/s)
     - 8,000 steps a second at 44,000 cycles: 352 M of 400 M cycles, and reads of
       20.7 GB/s of the port's 25.6 GB/s
   * - weight buffer
     - 512 beats, 24 bursts in flight (18 cover one beat per cycle)
   * - bias buffer
     - 32 beats in bursts of up to 8
   * - group queues
     - 2 x 128 groups
   * - reads in flight
     - 32 bursts of 1 KB cover 256 cycles at one beat per cycle

RAMs
====

.. list-table::
   :header-rows: 1

   * - RAM
     - size at full size
     - port use
   * - operand buffer
     - 2 halves x 2 copies x 16 banks x 64 x 512 bits
     - one port each; a half is read by the arrays or written, never both, and a
       write goes to both copies of its bank
   * - DMA write buffer, one per write client
     - 128 x 576 bits (a beat and its strobes) in two banks by beat parity
     - one port each; the banks take turns, one read while the other is written
   * - weight buffer
     - 512 x 512 bits in two banks of 256 by beat parity
     - one port each, so a write and a read can go on in the same cycle
   * - bias buffer
     - 32 x 512 bits, the first 32 words of a 64 x 512 RAM (the smallest macro
       depth)
     - one port, and the read ahead waits for a cycle without an arriving beat
   * - group queues, one per engine
     - 2 engines x 2 banks by slot parity x 64 x 314 bits (a ``wgroup_t``), each bank
       a ``bnp_ram_1r1w`` of five ``fakeregfile_64x64`` tiles, 20 macros in all
     - one write and one read port each, so a queue takes two groups and gives one
       per cycle, and a write never goes to the entry read in the same cycle
   * - state prefetch ring
     - 128 x 512 bits in two banks of 64 by beat parity
     - one port each, so a landing beat and a read of the other bank go on together
   * - state write rings (h state, output, cell records)
     - 3 x 64 x 512 bits
     - one port each
   * - descriptor table
     - 32 slots x 8 layers, one decoded layer entry each, in two RAMs (descriptor
       fields, and bases, charge and step bytes)
     - one port each, read together by the scheduler. The fetcher writes a layer's
       fields after its checks and its sums five cycles later.

Flops hold the accumulators, hold registers, MAC skid rows (two rows of 4,096 bits at
full size), tags, windows, buckets and counters.
At the proof size the descriptor table has 8 entries, and its RAMs are padded to 64,
the smallest macro depth, so that the table is a macro there too.
