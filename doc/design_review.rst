=============
Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the
requirements and the plan. Each finding below is a case that broke the plan, worked
through step by step, with the fix that the plan now carries and the test or run that
covers it. A second reading of the fixed plan found DR-14 to DR-18, and DR-19 came
from a top-level test once the RTL ran. The review of the second row engine's plan
gave DR-20 to DR-24 (see Second row engine). The last column names tests that run the
case and pass today, except one in the section Second row engine, which says so. A
unit test named here runs at the pnr size under ``make test`` and at full size under
``make test-full``. Where a case has no directed test yet, the column says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - Back-to-back projected steps: when one step's projection frees its m_t half,
       the loader can put the next step's operands into the half that a third step's
       cell update is about to fill with m_t, mixing two tenants' data.
     - high
     - The operand buffer allocates both halves. A projected step claims the free
       half for m_t in the cycle it becomes the running step, and the loader only
       takes a half that is neither loaded nor claimed.
     - ``opbuf`` unit test (twelve projected steps back to back) with the half checkers of
       ``bnp_opbuf_sva``; top-level ``two_tenants``, bit-exact
   * - DR-02
     - The last gate rows of a projected step are still in the activation and cell
       pipelines when projection row 0 reads the m_t half, so it reads stale values
       and the late m_t write lands on a half being read.
     - high
     - Projection starts only after the cell update reports the step's last m_t
       written.
     - ``opbuf`` unit test (projection waits for the last m_t); top-level ``ref_step``, bit-
       exact
   * - DR-03
     - An input sum of +12 and a recurrent sum of -11.5, each saturated to ±8 before
       the add, give 0 instead of 0.5. The GRU candidate's recurrent part is clipped
       the same way before the multiply by r.
     - high
     - Both parts are requantized into 24-bit intermediates, added (GRU after the r
       multiply) and saturated once.
     - ``act`` unit test (full-range and cancelling sums, GRU n rows); ``ref_model``
       (SystemVerilog model against the Python model)
   * - DR-04
     - A pre-activation of -8 saturates to 0x8000, whose magnitude indexes segment
       128 of a 128-entry table, so sigmoid(-8) reads as 0.5.
     - high
     - Symmetric saturation at ±(8 - 2^-12) and the segment index clamped at 127.
     - ``act_table`` over all 65,536 inputs of both functions; ``cell`` unit test (c at both
       rails)
   * - DR-05
     - One-beat writes of every column record, at 16 writes outstanding and about
       260 cycles of B latency, allow one record per 16 cycles against two needed,
       stretching the reference step to about 85,000 cycles.
     - medium
     - The state manager merges each destination's records into 16-beat bursts and
       flushes at the end of the step.
     - ``state`` unit test (16-beat bursts); top-level ``bandwidth`` (every state write burst
       is 16 beats) and ``ref_step``
   * - DR-06
     - A tenant's bucket at 8 bytes per cycle holds back its weight bursts while its
       step holds the only engine: the step takes 295,000 cycles while charged
       73,728, and every other tenant waits four times longer.
     - high
     - The bucket gates dispatch: a step's bytes are taken at dispatch, and a tenant
       is a candidate only while its bucket is not negative.
     - ``sched`` unit test (rate-limited tenant); ``dma`` unit test (bucket levels); top-
       level ``bucket_limit``
   * - DR-07
     - SLVERR on the beat with groups 6 and 7 of a row kills tenant A's step, and
       tenant B's next step adds onto the six groups left in the accumulators. The
       decoder's group count and the gathered gates leak the same way.
     - high
     - The first group of each row loads the accumulators, and every unit clears its
       per-row and per-cell state at step start and kill.
     - ``mac`` unit test (start of row after a killed partial row); ``wdec`` unit test
       (faults and kills in mid-step); top-level ``slverr_ordering`` (SLVERR in mid-
       row, then another tenant's step bit-exact)
   * - DR-08
     - A tenant set to weight 0 while holding a ready step makes "no candidate has
       credit" true every cycle, and another tenant's deficit grows until it wraps.
     - high
     - Weight 0 means no work. Fair queueing (DR-14) has no deficits to wrap, and
       tags are compared by difference.
     - ``sched`` unit test (a weight-0 tenant is never dispatched, weights reset between
       phases); top-level ``corner`` (weight set to zero while the tenant holds a ready step:
       it is not dispatched again, the other tenant runs at least as fast, and once the weight
       is back it waits for at most one step of the other). The ``sched`` unit test also drives V
       past 2^48 while a tenant holds work without being a candidate
   * - DR-09
     - With the block reset alone in mid-traffic, late R beats on a reused ID are
       taken as a new step's weights, and late B responses underflow the outstanding
       counts.
     - high
     - After reset the master issues nothing for a quiet period of 4,096 cycles and
       drops every R and B left over; idle status follows.
     - ``dma`` unit test (block resets with the memory not reset); top-level ``block_reset``
   * - DR-10
     - A burst denied by the firewall gets an error response at once, ahead of an
       earlier burst of the same client, so errors and data are matched to the wrong
       bursts.
     - high
     - The denied burst's error response is returned in order with the client's
       other bursts.
     - ``dma`` unit test (denials in order with data on one client); top-level ``isolation``
       (weights outside the windows)
   * - DR-11
     - Eight weight bursts in flight at a 286-cycle round trip give 0.448 beat per
       cycle against 0.5 needed, and a fair share of the read port while operands
       load gives 0.175, so the reference step takes about 85,700 cycles.
     - high
     - The weight stream goes first on the read port up to eight bursts in flight and
       takes every read that the other clients leave, with up to 24 bursts in flight,
       which the DMA's weight port carries in full (DR-26). Eight is its floor only
       while the other clients load, and between their loads it holds up to 24.
     - ``dma`` unit test (32 weight reads in flight with the weight stream alone);
       top-level ``ref_step`` and ``bandwidth``
   * - DR-12
     - Plain deficit round robin with one step per pick gives the round A B C D A B
       A B A A A A, and A's share over a sliding 200,000-cycle window reaches 55.3%,
       5.3 points off.
     - high
     - Tenants are interleaved smoothly by virtual-time tags (DR-14).
     - ``sched`` unit test; top-level ``fairness`` (worst share error 1.1 points over
       200,000-cycle windows)
   * - DR-13
     - A newcomer that arrives while a step runs and the next is chosen waits for
       both and then for up to three tenants ahead in round-robin order: five steps
       against a bound of four.
     - high
     - A tenant that gains work starts at the current virtual time, so it is
       dispatched after at most one step of each other tenant.
     - ``sched`` unit test and the bound checker in ``bnp_sched_sva``; top-level ``fairness``
       (newcomer after 2 steps of others)
   * - DR-14
     - Tenants that post short jobs and rejoin repeatedly were each placed one above
       the largest deficit, ahead of a backlogged tenant, which then never ran.
     - high
     - Start-time fair queueing: a rejoining tenant starts at the later of its own
       finish tag and the virtual time, so debt survives idling.
     - ``sched`` unit test (three rejoining tenants against a backlogged one); top-level
       ``fairness`` (backlogged share 24.9%)
   * - DR-15
     - A block reset in the middle of a write burst leaves the interconnect owed W
       beats, so the first write after the quiet period becomes the tail of the old
       burst.
     - high
     - The AXI request and write-data stage has its own reset (``axi_rst_n``). After
       a block reset alone it completes owed bursts with ``WSTRB`` zero and keeps a
       presented address valid until accepted.
     - ``dma`` unit test (rst_n alone in mid write burst, memory not reset: whole bursts,
       owed beats strobed zero)
   * - DR-16
     - An error completion could overtake the failed job's writes, or wait forever
       on a per-tenant count that the tenant's other job keeps above zero.
     - high
     - Outstanding transactions are counted per job slot too, and a job's completion
       waits for its own slot's count to reach zero.
     - ``sched`` unit test (completion after the slot is idle); top-level ``slverr_ordering``
       (record after the last B of the failed job)
   * - DR-17
     - A rate-limited tenant with work still added its weight to W, so the others'
       deficits drained until they saturated and their 2:1 ratio became 1:1.
     - high
     - With fair-queueing tags a tenant that is not a candidate changes nothing for
       the others.
     - ``sched`` unit test (a rate-limited fifth tenant); top-level ``bucket_limit`` (66.8%
       against 66.7%)
   * - DR-18
     - Nothing said what a full completion ring does: overwriting loses a record, and
       holding the shared completion writer stops every other tenant.
     - medium
     - A completion consumer index per tenant, and one completion entry reserved
       before each job is fetched. A tenant without room stops only its own
       fetching.
     - ``host_if`` unit test (ring room and reservations); ``job_fetch`` unit test; top-level
       ``cpl_ring_full``
   * - DR-19
     - Tenant 4 has seven writes open with their B responses held by the memory when
       ``RESET[4]`` is written. The write is answered, and 6 and 10 cycles later two
       more write bursts of tenant 4 (one request split at a 4 KB boundary, with
       strobed data) still go out, because they were already queued in the DMA.
     - high
     - The reset cuts the tenant off the master from the cycle after the write takes
       effect, one cycle before its response can be valid. Bursts of the tenant held
       in the DMA are answered inside the block as at a memory-side reset, uncounted,
       and issued bursts are still waited for.
     - ``dma`` unit test (tenant reset with bursts on the bus and queued behind other
       tenants: none issued after the cut, the held ones answered, the others
       bit-exact); ``contain`` unit test (cut timing); top-level ``reset_writes``

Second row engine
=================

The plan of the second row engine was reviewed in the same way, by a reviewer who had
the requirements, the plan and our architecture and interface documents. No case showed
a deadlock between the engines, a break of order at the deal and merge points, or a race
on an operand half. The five findings of that review are about rates and register
space, and the plan carries each fix. The plan's review (Design review of the architecture plan,
section Second row engine) numbers them DR-14 to DR-18. They are DR-20 to DR-24 here,
because this document had already used DR-14 to DR-19. DR-25 and DR-26 were not in the
plan's review. ``rate_fc`` found DR-25, and ``rate_gru_offset`` found DR-26.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-20
     - An eight-beat bias buffer filled in four-beat bursts holds 64 rows of biases
       between the buffer and the bus. At a 270-cycle round trip that gives about 0.24
       rows per cycle, and two engines on one-group rows take 0.5. An FC layer of
       1,024 rows with K = 16 in INT8 (charge 2,048) would take about 4,300 cycles, and
       a GRU of four-group rows would miss its bound by 2.1 times.
     - high
     - The bias buffer holds 32 beats in bursts of up to 8, in the same 64-word RAM.
       Bias bursts are among the eight reads left outside the weight cap.
     - top-level ``rate_gru`` (5,425 cycles per step against a bound of 5,578) and
       ``rate_fc`` (2,047 against 2,150)
   * - DR-21
     - If both groups of a cycle are cut from one INT4 beat, the decoder gives two
       groups and then one, 1.5 groups per cycle. The 73,728 groups of the INT4
       reference step then take 49,152 cycles against a target of 39,000.
     - high
     - Each pair is cut from a window of two consecutive beats, and each group takes
       its end-of-row flag from its own beat.
     - ``wdec`` unit test (pairs across two beats, 1.95 groups per cycle on INT4 and
       dense INT4 steps); top-level ``rate_ref_int4`` and ``rate_lstm_dense``
   * - DR-22
     - The decoder works through one unit at a time, so both groups of a cycle go to
       one engine. A group queue with one write port would hold the decoder to one
       group per cycle, the rate of one engine.
     - medium
     - Each group queue is two 1R1W banks by slot parity, written two at a time and
       read alternately. This also covers units with an odd group count (a GRU cell
       with K = 48 has nine groups).
     - ``wdec`` unit test (1.95 groups per cycle with neither engine starved, both
       queues full, GRU rows of three groups); top-level ``rate_ref_int8`` and
       ``shapes`` (GRU rows of three and nine groups)
   * - DR-23
     - A GRU with I = H = 512 and K = 64 in INT4 reads 4,288 beats per step against a
       charge of 3,072 array cycles, so no design can come within 5% of the charge.
     - medium
     - The targets of short rows are stated against the larger of the charge and the
       step's read beats.
     - top-level ``rate_gru``, ``rate_fc`` and ``rate_lstm_dense``, each of which
       prints the charge, the read beats and its bound
   * - DR-24
     - ``CONFIG`` uses all 32 bits, so the engine count has no field there without
       moving one that software of the first release reads.
     - medium
     - A read-only global register ``ENGINES`` at 0x034. ``CONFIG`` keeps its fields
       and may change only in its minor release.
     - ``host_if`` unit test (read after reset, a write that changes nothing);
       top-level ``engines_reg`` (read, writes to ``ENGINES`` and ``CONFIG`` that change
       nothing, the register header)
   * - DR-25
     - Two engines on FC rows of one group missed the FC bound with the bias fix in
       place. The MAC array had one skid row at full size, so its row credits did not
       cover the round trip from the operand read to the activation unit's take, and a
       one-group row issued every 5.5 cycles instead of every 4. A load behind the
       running step kept one request in flight, which could not bring in the next
       step's 512 input beats while the short FC step ran.
     - high
     - The MAC array keeps two skid rows at full size (8,192 bits of flops), so it has
       three row credits. A load behind a running step keeps one more request for each
       group by which that step's longest rows fall short of ``ACT_CHUNKS``, four behind
       one-group rows at full size (Besra-NPU architecture, Operand-half allocation).
     - top-level ``rate_fc`` (2,047 cycles per step against a bound of 2,150);
       ``opbuf`` unit test (the prefetch limit of each row length)
   * - DR-26
     - With the weight stream first on every read that frees, it holds up to 24 of the
       master's 32 reads, and a GRU step of four-group rows (operand and state reads
       2,048 of its 5,312 beats) loads the next step's operands late. Then the weight
       buffer fills while the array waits, the weight reads stop, and the read port
       idles for about a round trip each step. With every buffer 960 bytes past a 4 KB
       boundary and a memory that serves reads oldest first, the step took 5,671 cycles
       against a bound of 5,578.
     - high
     - The weight stream goes first only up to eight bursts in flight
       (``WGT_FIRST_READS``). Past that a waiting read of another client goes first,
       and the weight stream takes the reads that are left. The read window check
       gives the weight stream first call on the same condition and otherwise takes
       all five read clients in turn.
     - top-level ``rate_gru_offset`` (5,335 cycles per step against a bound of 5,578)
       and the other rate tests; checker ``bnp_dma_sva`` (the weight stream passes no
       waiting read past its share)
