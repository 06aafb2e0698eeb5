=========================
Besra-NPU interface
=========================

Besra-NPU runs recurrent-network layer-steps for up to 16 tenants. Software posts
jobs on a descriptor ring per tenant and rings a doorbell. The engine fetches the
job, its model header and layer descriptors from memory, runs the job's layer-steps
in wavefront order, writes outputs and per-stream state back to memory, and posts a
completion record on the tenant's completion ring. Everything the engine reads or
writes goes through one AXI4 master and is checked against the tenant's memory
windows.

This document is everything that can be seen at the ports. It is written so that a
bit-exact model and the tests can be built from it alone. Parameter names are those
of the full-size build (``LANES`` = 16, ``STREAMS`` = 64). The pnr build uses
``LANES`` = 4 and ``STREAMS`` = 8 and keeps every memory record in its full-size
layout, except the weight group, whose size follows ``LANES``.

Ports
=====

Everything runs on ``clk`` at 400 MHz. Both resets are synchronous and active low.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset value
     - meaning
   * - ``clk``
     - in
     - 1
     -
     - clock of the engine and both AXI ports
   * - ``rst_n``
     - in
     - 1
     -
     - block reset
   * - ``axi_rst_n``
     - in
     - 1
     -
     - memory-side reset, asserted together with the memory system's reset (see
       `Memory-side reset`_)
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - ready 0, valid 0
     - AXI4-Lite slave: ``awaddr`` and ``araddr`` 17 bits, ``awprot`` and ``arprot``
       3 bits (ignored), ``wdata`` and ``rdata`` 32 bits, ``wstrb`` 4 bits, ``bresp``
       and ``rresp`` 2 bits
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - valid 0, ready 0
     - AXI4 master: ``awid``, ``bid``, ``arid``, ``rid`` 4 bits, ``awaddr`` and
       ``araddr`` 40 bits, ``awlen`` and ``arlen`` 8 bits, ``awsize`` and ``arsize``
       3 bits (always 6), ``awburst`` and ``arburst`` 2 bits (always INCR),
       ``awcache`` and ``arcache`` 4 bits (always 0011), ``awprot`` and ``arprot``
       3 bits (always 000), ``wdata`` and ``rdata`` 512 bits, ``wstrb`` 64 bits,
       ``wlast``, ``rlast``, ``bresp`` and ``rresp`` 2 bits
   * - ``irq``
     - out
     - 16
     - 0
     - level interrupt per tenant

The AXI4 master issues only INCR bursts of full 64-byte beats, at most 16 beats,
never crossing a 4 KB boundary. It keeps at most 32 reads and 16 writes
outstanding, uses one ID per client (table below) and accepts read data of
different IDs interleaved. ``RREADY`` and ``BREADY`` are high whenever both resets
are released. Write data of a burst is sent only after its address, and every burst
is sent only when its whole data is buffered, so ``WVALID`` does not drop inside a
burst.

.. list-table::
   :header-rows: 1

   * - AXI ID
     - client
   * - 0
     - descriptor fetch (job descriptors, model headers, layer descriptors)
   * - 1
     - weight stream
   * - 2
     - bias stream
   * - 3
     - operand load (x_t and h_t-1)
   * - 4
     - state read (c_t-1, GRU h_t-1)
   * - 5
     - state write (h, c and layer outputs)
   * - 6
     - completion records

Register map
============

The AXI4-Lite slave decodes 17 address bits. The global page is at 0x00000 and the
page of tenant t at ``0x01000 * (t + 1)``. Only 32-bit aligned accesses are
decoded, and write strobes select the bytes written. An access to an address that
no table below lists, including the unlisted offsets inside a page and everything
from 0x11000 up, answers SLVERR, reads zero and changes nothing. An access to the
page of a tenant that is in reset answers SLVERR, reads zero and changes nothing.
The register interface works from the first cycle after ``rst_n`` is released.

Reads and writes are answered in the order they are accepted. ``AW`` and ``W`` are
accepted independently, and a write takes effect when both have been accepted.
A write counts as accepted in the cycle in which the later of its ``AW`` and ``W``
is accepted. A read accepted in that same cycle counts as accepted after the write,
so its R response follows the write's B response. Accesses take effect one at a
time in this order, and a read returns the value left by every write accepted
before it and by none accepted after it. For a write and a read of one register
this gives:

.. list-table::
   :header-rows: 1

   * - ``AR`` accepted
     - read returns
   * - before the later of ``AW`` and ``W``, including the cycle of the earlier one
       and any cycle between the two
     - the old value
   * - in the cycle of the later of ``AW`` and ``W``, or after it
     - the value the write leaves

Access types: RO read only (writes ignored without error), RW read and write, W1C
write one to clear, W1S write one to set.

Global page
-----------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - type
     - reset
     - meaning
   * - 0x000
     - ``ID``
     - 31:0
     - RO
     - 0x5550_4E42
     - block identification ("BNPU" in little-endian bytes)
   * - 0x004
     - ``CONFIG``
     - 7:0 lanes, 15:8 streams, 23:16 tenants, 27:24 minor release, 31:28 major
       release
     - RO
     - build values, release 1.0 (major 0x1, minor 0x0)
     - build parameters and the release of the block
   * - 0x008
     - ``STATUS``
     - 0 ``IDLE``, 1 ``QUIET``, 2 ``WAIT_OVERRUN``
     - RO, bit 2 W1C
     - 1, 0, 0 after a reset with ``axi_rst_n``
     - ``IDLE``: no job in any slot, no fetch in progress, nothing outstanding on the
       AXI4 master and no quiet period. ``QUIET``: the quiet period after a block
       reset alone runs (it reads zero after a reset that included ``axi_rst_n``).
       ``WAIT_OVERRUN``: the scheduler wait bound was exceeded (see `Scheduling`_)
   * - 0x00C
     - ``QUANTUM``
     - 23:0
     - RW
     - 36,864
     - nominal step charge in array cycles, used by the wait-bound monitor
   * - 0x010
     - ``CYCLES_LO``
     - 31:0
     - RO
     - 0
     - free-running cycle count, low word; a read snapshots the high word
   * - 0x014
     - ``CYCLES_HI``
     - 31:0
     - RO
     - 0
     - high word as of the last ``CYCLES_LO`` read
   * - 0x018
     - ``TENANT_ENABLE``
     - 15:0
     - RW
     - 0
     - bit t set: tenant t's doorbells are fetched
   * - 0x01C
     - ``DRAIN``
     - 15:0
     - RW
     - 0
     - bit t set: drain tenant t
   * - 0x020
     - ``ABORT``
     - 15:0
     - RW
     - 0
     - bit t set: abort and halt tenant t
   * - 0x024
     - ``RESET``
     - 15:0
     - W1S
     - 0
     - writing one starts a reset of tenant t; reads return ``IN_RESET``
   * - 0x028
     - ``DRAINED``
     - 15:0
     - RO
     - 0
     - tenant t drained
   * - 0x02C
     - ``HALTED``
     - 15:0
     - RO
     - 0
     - tenant t aborted and every job of it ended
   * - 0x030
     - ``IN_RESET``
     - 15:0
     - RO
     - 0
     - tenant t in reset
   * - 0x034
     - ``ENGINES``
     - 7:0
     - RO
     - 2
     - number of row engines
   * - 0x040 + 4t
     - ``WEIGHT[t]``
     - 7:0 weight, 31:16 rweight
     - RW
     - 0
     - scheduling weight (0 means no work is scheduled) and its reciprocal
       written by software, ``min(65535, round(65536 / weight))``, which must not be
       zero while the weight is not
   * - 0x080 + 8t
     - ``BUCKET_RATE[t]``
     - 15:0 rate, 31 limit enable
     - RW
     - 0
     - token-bucket refill in 1/256 byte per cycle; with limit enable clear the
       tenant is not limited
   * - 0x084 + 8t
     - ``BUCKET_DEPTH[t]``
     - 31:0
     - RW
     - 0
     - bucket depth in bytes
   * - 0x100 + 64t + 16w
     - ``WIN_BASE_LO[t][w]``
     - 31:6 (5:0 read zero)
     - RW
     - 0
     - window w base address bits 31:6
   * - 0x104 + 64t + 16w
     - ``WIN_BASE_HI[t][w]``
     - 7:0
     - RW
     - 0
     - base address bits 39:32
   * - 0x108 + 64t + 16w
     - ``WIN_LIMIT_LO[t][w]``
     - 31:6 (5:0 read 0x3F)
     - RW
     - 0x0000_003F
     - inclusive limit bits 31:6; the limit is the window's last byte
   * - 0x10C + 64t + 16w
     - ``WIN_LIMIT_HI[t][w]``
     - 7:0 limit bits 39:32, 16 read enable, 17 write enable
     - RW
     - 0
     - upper limit bits and permissions

Tenant page
-----------

Offsets are from the tenant's page base.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - type
     - reset
     - meaning
   * - 0x000
     - ``DRING_BASE_LO``
     - 31:6 (5:0 read zero)
     - RW
     - 0
     - descriptor ring base bits 31:6
   * - 0x004
     - ``DRING_BASE_HI``
     - 7:0
     - RW
     - 0
     - descriptor ring base bits 39:32
   * - 0x008
     - ``DRING_SIZE``
     - 15:0
     - RW
     - 0
     - ring entries (64 bytes each); 0 and 1 turn the ring off
   * - 0x00C
     - ``DRING_HEAD``
     - 15:0
     - RO
     - 0
     - index of the next entry the engine reads
   * - 0x010
     - ``DRING_TAIL``
     - 15:0
     - RW
     - 0
     - doorbell: index one past the last posted entry
   * - 0x020
     - ``CRING_BASE_LO``
     - 31:6 (5:0 read zero)
     - RW
     - 0
     - completion ring base bits 31:6
   * - 0x024
     - ``CRING_BASE_HI``
     - 7:0
     - RW
     - 0
     - completion ring base bits 39:32
   * - 0x028
     - ``CRING_SIZE``
     - 15:0
     - RW
     - 0
     - ring entries (16 bytes each); below 2 no job is fetched
   * - 0x02C
     - ``CRING_PROD``
     - 15:0
     - RO
     - 0
     - index of the next record the engine writes
   * - 0x030
     - ``CRING_CONS``
     - 15:0
     - RW
     - 0
     - index of the next record software reads
   * - 0x040
     - ``INT_STATUS``
     - 0 ``CPL``, 1 ``ERR``
     - W1C
     - 0
     - ``CPL``: a completion record was posted. ``ERR``: a bit of ``ERR_STATUS`` was set
   * - 0x044
     - ``INT_ENABLE``
     - 1:0
     - RW
     - 0
     - interrupt enables, same bits as ``INT_STATUS``
   * - 0x048
     - ``ERR_STATUS``
     - 0 ``DB_RANGE``, 1 ``DB_OVERRUN``, 2 ``CONS_RANGE``, 3 ``JOB_ERROR``,
       4 ``CPL_WRITE``
     - W1C
     - 0
     - sticky error causes (see `Errors`_)
   * - 0x050, 0x054
     - ``ARRAY_CYCLES``
     - 63:0
     - RO
     - 0
     - array cycles charged to the tenant
   * - 0x058, 0x05C
     - ``READ_BYTES``
     - 63:0
     - RO
     - 0
     - bytes of read bursts issued for the tenant
   * - 0x060, 0x064
     - ``WRITE_BYTES``
     - 63:0
     - RO
     - 0
     - bytes of write bursts issued for the tenant
   * - 0x068, 0x06C
     - ``JOBS``
     - 63:0
     - RO
     - 0
     - completion records posted
   * - 0x070, 0x074
     - ``ERRORS``
     - 63:0
     - RO
     - 0
     - error completions plus dropped doorbells
   * - 0x078, 0x07C
     - ``DENIALS``
     - 63:0
     - RO
     - 0
     - bursts denied by the firewall

Each 64-bit counter is read low word first. A read of the low word takes a snapshot
of the high word, and the next read of the high word returns that snapshot, so the
pair is consistent. Counters are not cleared by a tenant reset.

A counter read that is accepted after a read showing a record posted (the new
``CRING_PROD``, or ``INT_STATUS.CPL``) counts that record in ``JOBS`` and, for an
error completion, in ``ERRORS``. One accepted after a dropped doorbell write counts
the drop in ``ERRORS``. An event of ``ARRAY_CYCLES``, ``READ_BYTES``,
``WRITE_BYTES`` or ``DENIALS`` that comes at the time of a low-word read may fall on
either side of it, but the low word and its snapshot always form one value.

A write of one to a W1C bit clears only what was set before the write takes effect.
A cause that sets in the same cycle as the write takes effect, or later, reads one
afterwards, so no cause is lost to a clear. This holds for ``INT_STATUS``,
``ERR_STATUS`` and ``STATUS.WAIT_OVERRUN``.

``irq[t]`` is high while ``INT_STATUS & INT_ENABLE`` of tenant t is not zero.

Rings and doorbell
==================

A descriptor ring of size N holds at most N - 1 posted entries. Entry i lies at
``DRING_BASE + 64 * i``. Software writes the entries, then writes the index one
past the last one into ``DRING_TAIL``. Writing ``DRING_TAIL`` = T is checked as
follows, with all index differences taken modulo N:

* T >= N: the write is dropped, ``DB_RANGE`` and ``INT_STATUS.ERR`` are set, and
  ``ERRORS`` counts one.
* ``(T - tail) + (tail - head) > N - 1``: the doorbell claims more than the free
  entries. It is dropped, ``DB_OVERRUN`` and ``ERR`` are set, and ``ERRORS`` counts
  one.
* Otherwise the tail becomes T.

The check uses the head as it stands when the write takes effect, and an entry that
the engine finishes reading in that same cycle is not yet free. A tail computed
from a ``DRING_HEAD`` read accepted before the doorbell write therefore never fails
the overrun check.

``DRING_HEAD`` moves by one when the engine has read the entry. Until then the
entry belongs to the engine. Base and size may be changed only while head equals
tail and no job of the tenant is in a slot.

A completion ring of size M holds at most M - 1 unread records. Record i lies at
``CRING_BASE + 16 * i``. The engine reserves one completion entry for every job it
takes from the descriptor ring, and takes a job only while
``(prod - cons) + reserved < M - 1`` (modulo M). A tenant whose completion ring is
full therefore stops only its own fetching, and no completion is ever lost or
overwritten. Software reads records from ``cons`` and writes the new ``cons``. A
value of ``CRING_CONS`` >= M, or one that passes ``prod`` (``(new - cons) mod M``
greater than ``(prod - cons) mod M``), is dropped and sets ``CONS_RANGE``.
The check uses ``prod`` as it stands when the write takes effect. A record posted in
that same cycle does not count yet, so a write that names it is dropped. Software
must take the new ``cons`` from a ``CRING_PROD`` read accepted before the write, and
never from a record found in memory, which can be there before ``CRING_PROD`` moves.
A value from ``cons`` up to such a read's ``prod`` is always accepted.

A completion record is written, its B response is awaited, and only then does
``CRING_PROD`` move and ``INT_STATUS.CPL`` set. If the record's write gets an error
response or is denied by the firewall, ``CRING_PROD`` still moves,
``INT_STATUS.CPL`` sets as for any record, and ``CPL_WRITE`` sets. Every record
with a status other than 0, aborted jobs included, sets ``JOB_ERROR`` and
``INT_STATUS.ERR`` and counts in ``ERRORS``.

Bits of a register outside its fields are ignored on writes and read as zero, so an
index written with bits above 15 is taken modulo 2^16 before it is checked.

Memory formats
==============

Every pointer is a byte address of up to 40 bits and must be 64-byte aligned. All
multi-byte values are little-endian, and bit 0 of a record is bit 0 of its byte 0.

Job descriptor (64 bytes)
-------------------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 31:0
     - ``job_id``
     - copied into the completion record
   * - 47:32
     - ``stream_group``
     - batch identity; two jobs of a tenant on one group run one after the other
   * - 55:48
     - ``frames``
     - frame count, 1 to 64
   * - 63:56
     - reserved
     - ignored
   * - 127:64
     - ``active_mask``
     - bit s: stream s is written back
   * - 191:128
     - ``reset_mask``
     - bit s: stream s starts from zero state
   * - 255:192
     - ``model_ptr``
     - model header
   * - 319:256
     - ``input_ptr``
     - input frames of layer 0
   * - 383:320
     - ``output_ptr``
     - output frames of the last layer
   * - 447:384
     - ``state_ptr``
     - state region of the stream group
   * - 511:448
     - ``scratch_ptr``
     - scratch region for the outputs of every layer but the last

Model header (64 bytes) and layer descriptors (128 bytes)
---------------------------------------------------------

The model header holds ``magic`` (bits 31:0, 0x4D50_4E42), ``version`` (bits 63:32,
ignored) and ``layers`` (bits 71:64, 1 to 8). Layer descriptor l follows at
``model_ptr + 64 + 128 * l``.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 1:0
     - ``type``
     - 0 LSTM, 1 projected LSTM, 2 GRU, 3 FC
   * - 3:2
     - reserved
     - must be zero
   * - 4
     - ``gate_fmt``
     - format of the gate (or FC) matrix: 0 INT8, 1 INT4
   * - 5
     - ``proj_fmt``
     - format of the projection matrix
   * - 7:6
     - ``fc_act``
     - FC activation: 0 none, 1 ReLU, 2 sigmoid, 3 tanh
   * - 15:8
     - reserved
     - ignored
   * - 31:16
     - ``in_width`` (I)
     - input columns
   * - 47:32
     - ``cells`` (H)
     - LSTM and GRU cells, or FC output rows
   * - 63:48
     - ``proj`` (P)
     - projection width of a projected LSTM, otherwise 0
   * - 79:64
     - ``k_x``
     - nonzeros per row in the input columns
   * - 95:80
     - ``k_h``
     - nonzeros per row in the recurrent columns
   * - 111:96
     - ``k_p``
     - nonzeros per row of the projection matrix
   * - 127:112
     - reserved
     - ignored
   * - 191:128
     - ``gate_wptr``
     - gate or FC matrix weight groups
   * - 255:192
     - ``gate_bptr``
     - gate or FC bias array
   * - 319:256
     - ``proj_wptr``
     - projection matrix weight groups
   * - 383:320
     - ``proj_bptr``
     - projection bias array
   * - 639:384
     - ``gate_rq[8]``
     - requantization pairs; entry ``2 * gate + part`` at bits
       ``384 + 32 * (2 * gate + part)``, part 0 input, part 1 recurrent
   * - 671:640
     - ``proj_rq``
     - requantization of projection rows
   * - 703:672
     - ``out_rq``
     - output scale of h (LSTM, projected LSTM, GRU) or of FC rows after a sigmoid
       or tanh
   * - 1023:704
     - reserved
     - ignored

A requantization pair holds the multiplier M in bits 15:0 (unsigned) and the shift
S in bits 21:16; bits 31:22 are ignored.

The layer's widths follow from its type:

.. list-table::
   :header-rows: 1

   * - type
     - gate rows
     - recurrent width R
     - output width O
     - cell records C
   * - LSTM
     - 4H, interleaved i, f, g, o per cell
     - H
     - H
     - H
   * - projected LSTM
     - 4H, then a projection matrix of P rows over the H columns of m_t
     - P
     - P
     - H
   * - GRU
     - 3H, interleaved r, z, n per cell
     - H
     - H
     - H
   * - FC
     - H
     - 0
     - H
     - 0

A gate matrix row has ``K = k_x + k_h`` nonzeros. The first ``k_x`` lie in the
input columns ``[0, I)`` and the remaining ``k_h`` in the recurrent columns
``[I, I + R)``, where column ``I + j`` is element j of h_t-1. A projection row has
``k_p`` nonzeros in columns ``[0, H)`` of m_t.

Weight groups
-------------

A row's nonzeros are stored as groups of ``LANES`` entries in increasing order of
group. Entry j of every group lies in column bank j, that is, at column
``offset * LANES + j``. A row of K nonzeros has ``K / LANES`` groups, of which the
first ``k_x / LANES`` belong to the input part. Groups are packed continuously
across beats, row after row, and a matrix starts on a beat. Bits of a beat past the
matrix's last group are ignored, except the INT4 spare bits, which are reserved in
every beat.

INT8 matrices pack ``512 / (16 * LANES)`` groups per beat (2 at full size). Group g
of a beat occupies bits ``[16 * LANES * g +: 16 * LANES]`` and entry j of the group
bits ``[16 * j +: 16]`` of that, with the value in bits 7:0 (two's complement),
the offset in bits 13:8, bit 14 reserved and bit 15 the end-of-row flag in entry 0
(reserved in every other entry).

INT4 matrices pack ``480 / (10 * LANES)`` groups per beat (3 at full size). Group g
occupies bits ``[10 * LANES * g +: 10 * LANES]`` and entry j bits
``[10 * j +: 10]`` of that, with the value in bits 3:0 (two's complement,
sign-extended to INT8) and the offset in bits 9:4. The end-of-row flag of group g
is bit ``480 + g`` of the beat, and the bits from ``480 + groups per beat`` up are
the spare bits. In the last beat of a matrix the flags of the unused group slots are
ignored like the slots themselves.

The end-of-row flag is set in the last group of each row and clear in every other
group. Reserved bits must be zero.

Bias array
----------

Two signed 32-bit values per row, ``b_x`` then ``b_h``, 8 bytes per row and eight
rows per beat, starting at the pointer. The ``b_h`` of projection and FC rows is
ignored.

Column record and cell record
-----------------------------

A column record is 64 bytes holding one column of a batch, with stream s in byte s
as INT8. Input frames, h state, layer outputs and m_t all use column records, and a
frame of width W is W consecutive records. A cell record is 128 bytes holding one
cell of a batch, with stream s in bytes 2s and 2s + 1 as a signed 16-bit value with
11 fraction bits. It holds c for LSTM layers and the full-precision h for GRU
layers.

Completion record (16 bytes)
----------------------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 31:0
     - ``job_id``
     - from the job descriptor, or zero if the descriptor could not be read
   * - 39:32
     - ``status``
     - 0 OK, 1 descriptor invalid, 2 window denial, 3 bus error, 4 weight format,
       5 aborted
   * - 47:40
     - ``field``
     - with status 1, the code of the first failing field (table below), else 0
   * - 55:48
     - ``layer``
     - layer of the failing field or step, else 0
   * - 63:56
     - ``frame``
     - frame of the failing step, else 0
   * - 127:64
     - reserved
     - zero

The record is written with a one-beat burst whose strobes cover only its 16 bytes.

Validation
==========

The fetcher checks the job descriptor, the model header and every layer
descriptor before any step runs. Checks run in the order of the table and the first
failure is reported with status 1 and its field code. Layer fields are checked
layer by layer, in table order within a layer. A failing job is not run and writes
nothing but its completion.

.. list-table::
   :header-rows: 1

   * - code
     - field
     - rule
   * - 0x01
     - ``frames``
     - 1 to 64
   * - 0x02
     - ``active_mask``
     - not zero, and no bit at or above ``STREAMS``
   * - 0x08
     - ``reset_mask``
     - no bit at or above ``STREAMS``
   * - 0x03 to 0x07
     - ``model_ptr``, ``input_ptr``, ``output_ptr``, ``state_ptr``, ``scratch_ptr``
     - 64-byte aligned and below 2^40
   * - 0x10
     - ``magic``
     - 0x4D50_4E42
   * - 0x11
     - ``layers``
     - 1 to 8
   * - 0x20
     - ``type``
     - reserved bits 3:2 zero
   * - 0x21
     - ``in_width``
     - a nonzero multiple of ``LANES``; for l > 0 the check is 0x27 instead
   * - 0x22
     - ``cells``
     - not zero; gate rows at most 4,096; for a projected LSTM H at most ``MAX_COLS``
   * - 0x23
     - ``proj``
     - projected LSTM: not zero, at most 4,096; other types: 0
   * - 0x21
     - ``in_width`` with R
     - ``I + R`` at most ``MAX_COLS`` (1,024, or 256 in the pnr build)
   * - 0x24
     - ``k_x``
     - a multiple of ``LANES``, at most I
   * - 0x25
     - ``k_h``
     - a multiple of ``LANES``, at most R (zero for FC), and ``k_x + k_h`` not zero
   * - 0x26
     - ``k_p``
     - projected LSTM: a nonzero multiple of ``LANES``, at most H; other types: 0
   * - 0x27
     - chain
     - for l > 0, I equals the output width O of layer l - 1 (checked here, after
       ``k_p``, in place of the first 0x21 rule)
   * - 0x28 to 0x2B
     - ``gate_wptr``, ``gate_bptr``, ``proj_wptr``, ``proj_bptr``
     - 64-byte aligned and below 2^40 (projection pointers only for a projected LSTM)
   * - 0x2C
     - shifts
     - every S used by the layer type at most 47: LSTM and projected LSTM use
       ``gate_rq`` 0 to 7 and ``out_rq``, projected LSTM also ``proj_rq``, GRU uses
       ``gate_rq`` 0 to 5 and ``out_rq``, FC uses ``gate_rq[0]`` and, with sigmoid
       or tanh, ``out_rq``

A bus error or window denial on a descriptor read ends the job with status 3 or 2,
field 0.

Memory regions of a job
=======================

A job of L layers and F frames uses these addresses, with widths from the table
above.

* The state region holds, per layer l in order, R_l column records of h followed
  by C_l cell records: ``h_base(l) = state_ptr + 64 * sum_{j<l} (R_j + 2 * C_j)`` and
  ``c_base(l) = h_base(l) + 64 * R_l``.
* The scratch region holds, for every layer l < L - 1, all F frames of its output:
  ``out_base(l) = scratch_ptr + 64 * F * sum_{j<l} O_j``. The last layer writes to
  ``out_base(L-1) = output_ptr``.
* Layer 0 reads its input from ``x_base(0) = input_ptr`` and layer l > 0 from
  ``x_base(l) = out_base(l-1)``.
* Frame t of the input of layer l is at ``x_base(l) + 64 * t * I_l``, and frame t of
  its output at ``out_base(l) + 64 * t * O_l``.

Step (l, t) reads x_t, reads h_t-1 from ``h_base(l)``, reads c_t-1 from
``c_base(l)``, and writes h_t back to ``h_base(l)``, c_t to ``c_base(l)`` and its
output to frame t of ``out_base(l)``. For LSTM and GRU layers the output is h_t. A
projected LSTM's output and h state are the projection result, and m_t stays inside
the engine. An FC layer writes only its output.

Streams not in ``active_mask`` are never written: every write masks their bytes
with ``WSTRB``. For t = 0, streams in ``reset_mask`` read h_t-1 and c_t-1 as zero.
State written by one job is read by the next job of the same stream group, so state
carries across doorbells.

The engine reads only the beats that the job's descriptors, matrices, bias arrays
and regions occupy, so a window may end on the last beat of any of them.

Arithmetic
==========

A step computes every row of its matrices for all ``STREAMS`` streams. Rows of
inactive streams are computed like any other and simply not written. The notation
below uses integers throughout.

Accumulation
------------

For a gate or FC row with input-part entries (w_k, col_k) and recurrent-part
entries, and operand v[col] of one stream (x_t for columns below I, h_t-1 above):

* ``acc_x = sum w_k * v[col_k]`` over the input part, ``acc_h`` likewise over the
  recurrent part. INT8 values multiply INT8 operands; INT4 values are sign-extended
  first. The sums cannot overflow 32 bits.
* ``sx = sat32(acc_x + b_x)`` and ``sh = sat32(acc_h + b_h)``, saturating to
  ``[-2^31, 2^31 - 1]``.

Projection rows accumulate over m_t in the same way and use only ``sx``.

Requantization
--------------

``rq(v, M, S)`` multiplies v by the unsigned multiplier M to get the exact product
p, then divides by 2^S with round to nearest, ties to even: with
``q = floor(p / 2^S)`` and ``r = p - q * 2^S``, the result is q + 1 when
``r > 2^(S-1)``, or when ``r = 2^(S-1)`` and q is odd, and q otherwise. With S = 0
the result is p.

* ``sat24(v)`` clamps to ``[-2^23, 2^23 - 1]``.
* ``satA(v)`` clamps to ``[-32767, 32767]``, the activation input format (signed 16
  bits, 12 fraction bits, symmetric at ±(8 - 2^-12)).
* ``sat8(v)`` clamps to ``[-128, 127]``.
* ``satC(v)`` clamps to ``[-32768, 32767]``, the cell record format.

Gate pre-activation, for gate g of an LSTM or GRU row:

* ``qx = sat24(rq(sx, M[2g], S[2g]))`` and ``qh = sat24(rq(sh, M[2g+1], S[2g+1]))``
  (24-bit intermediates with 12 fraction bits).
* LSTM gates and GRU r and z: ``a = satA(qx + qh)``.
* GRU n (linear before reset): ``a = satA(qx + sat24(rq(qh, r, 14)))`` where r is
  the same stream's activated r gate of the same cell, as a Q14 value from 0 to
  16,384, used as the multiplier.

The two parts are saturated once, after the add, so a large input sum that the
recurrent sum cancels is kept.

Activation functions
--------------------

Sigmoid and tanh map the Q12 input a to a Q14 output. Both use 128 segments of
width 1/16 over ``|a|`` in [0, 8). The table has points
``B[k] = floor(f(k / 16) * 16384 + 0.5)`` for k = 0 to 128, where f is the exact
function, and ``D[k] = B[k+1] - B[k]``.

* ``m = |a|``, ``k = min(m >> 8, 127)``, ``u = m & 0xFF``.
* ``y = B[k] + ((D[k] * u + 128) >> 8)``.
* For a < 0: sigmoid gives ``16384 - y``, and tanh gives ``-y``.

The result is within 2^-10 of the exact function over every input.

LSTM cell
---------

With i, f, o sigmoid outputs and g a tanh output (Q14), and ``c_prev`` the cell
record value (Q11):

* ``c = satC(rq(8 * f * c_prev + i * g, 1, 17))``
* ``tc = tanh(satA(2 * c))``
* ``hq = rq(o * tc, 1, 14)`` (Q14)
* ``h = sat8(rq(hq, M_out, S_out))``

An LSTM layer writes h as its output and h state and c as its cell record. A
projected LSTM passes h to the projection as m_t and writes c.

GRU cell
--------

With z a sigmoid output, n a tanh output (Q14) and ``h_prev`` the GRU cell record
value (Q11):

* ``hc = satC(rq(8 * z * h_prev + (16384 - z) * n, 1, 17))``
* ``h = sat8(rq(hc, M_out, S_out))``

A GRU layer writes hc as its cell record and h as its output and h state. Its
recurrent operand is the INT8 h state.

Projection and FC rows
----------------------

* Projection row: ``h = sat8(rq(sx, M_p, S_p))``, written as output and h state.
* FC row with activation none: ``y = sat8(rq(sx, M[0], S[0]))``.
* FC row with ReLU: ``y = max(0, sat8(rq(sx, M[0], S[0])))``.
* FC row with sigmoid or tanh: ``a = satA(sat24(rq(sx, M[0], S[0])))``, then
  ``y = sat8(rq(f(a), M_out, S_out))`` with f the Q14 function above.

Scheduling
==========

The engine runs one layer-step at a time on its two row engines, which share the
step's units: the cells of a gate matrix and the rows of an FC or projection matrix,
unit u on engine ``u mod 2``. A step's charge, in array cycles, is

``charge = sum_m ceil(units_m / 2) * rows_per_unit_m * max(K_m / LANES, STREAMS / min(16, STREAMS))``

over its matrices (gate and projection), where ``units`` is the cell count of a gate
matrix and the row count of an FC or projection matrix, and ``rows_per_unit`` is 4
for an LSTM gate matrix, 3 for a GRU gate matrix and 1 otherwise. The reference step
(1,024 cells, projection 512, K = 256) is charged ``512 * 4 * 16 + 256 * 16 = 36,864``.
The charge is added to the tenant's
``ARRAY_CYCLES`` when the step is dispatched, so a step that is later killed stays
charged.

Within a job, step (l, t) is ready when layer l has finished exactly t frames, has
no step in flight, t is below the frame count, and l is 0 or layer l - 1 has
finished more than t frames. Among the ready steps of a job the scheduler picks the
one with the smallest ``l + t``, and the higher layer on a tie. A tenant with two
jobs alternates between them.

Across tenants the scheduler uses start-time fair queueing in virtual time. Tenant
t has a finish tag F_t, and the scheduler keeps a virtual time V, both 48-bit and
compared by their difference modulo 2^48.

* A tenant has work when its weight is not zero, its ``ABORT`` bit is clear, it is
  not in reset, and it holds a job. It is a candidate when it also has a ready step and its token
  bucket is not negative.
* Its start tag is ``S_t = max(F_t, V)``.
* The candidate with the smallest S is dispatched. A tie goes to the smaller F,
  then to round-robin order starting after the last tenant dispatched.
* Dispatching a step of charge c sets ``V = S_t`` and ``F_t = S_t + c * rweight_t``,
  with the rweight in force in the cycle of the dispatch.
* A tenant without work whose F is below V has F set to V, so a returning tenant
  keeps any debt it still has but earns no credit for idling.
* A tenant with work whose F is more than 2^46 below V, that is with
  ``(V - F_t) mod 2^48`` above 2^46 and below 2^47, has F set to ``V - 2^46``. Its
  start tag stays V. This keeps a tenant that holds work without being a candidate
  (because its bucket is negative, for example) from falling so far behind that its
  F compares as ahead of V.
* The two adjustments above are made in every cycle to each tenant that is not
  dispatched in that cycle, against V as it was before the cycle's dispatch.

Tenants that stay candidates therefore share array cycles in proportion to
``1 / rweight`` over any window longer than a few steps, a rate-limited tenant
changes nothing for the others, and a tenant that gains work after idling, with F_t
at or behind V, is dispatched after at most one step of each other tenant with work.
The steps are counted from the cycle in which it becomes a candidate. Steps already
dispatched by then are not counted, and there are at most two (the one running and
the one queued behind it).

The wait-bound monitor checks this bound. A tenant waits from the first cycle in
which it is a candidate with F_t at or behind V until its own dispatch. A tenant
that stops being a candidate before its dispatch, for example because its bucket
went negative, ends its wait, and a new wait starts when it is a candidate again. The monitor
adds up the charges of the steps of other tenants dispatched in that time, and sets
``WAIT_OVERRUN`` when a dispatch takes the sum past ``QUANTUM * n``, where n is the
number of other tenants with work in the cycle of that dispatch. For example, with
four other tenants backlogged and steps of 36,864 array cycles, a newcomer may see
four of their steps dispatched before its own, and a fifth would set the flag. In
cycles its dispatch can still come up to five steps after it became a candidate,
because a unit's queue holds the running step and the next one and takes a new step
only when the running one finishes. A tenant that becomes a candidate with debt is
not checked until V reaches its F, because the rules above may keep it waiting
longer.

Token buckets
-------------

A bucket's level counts 1/256 byte. While the tenant's limit is enabled, the level
rises by ``rate`` every cycle up to ``256 * depth``. When the limit is disabled the
level is held at ``256 * depth``. A dispatched step takes
``256 * step_bytes`` at dispatch, and every descriptor read and completion write
takes 256 times its bytes when it issues, at 64 bytes per beat (a completion
record's one-beat write takes 64). A tenant is a candidate only while its
level is zero or more. A step's bytes are counted from its layer descriptor as

``step_bytes = sum_m (wbytes_m + 8 * rows_m) + 64 * (I + 2 * R + O) + 256 * C``

where m runs over the step's matrices (the gate or FC matrix, and the projection
matrix of a projected LSTM), ``wbytes`` is ``2 * rows * K`` for an INT8 matrix and
``floor(5 * rows * K / 4)`` for an INT4 one, and I, R, O and C are the layer's
input width, recurrent width, output width and cell records. The terms count the
weights, the biases, x and h read, h and the output written, and the cell records
read and written.

Ordering and collisions
=======================

* A step's dependents are dispatched only after every write of the step has its B
  response. A layer therefore reads its own h and c and the layer below's output
  only after they are in memory.
* A completion record is written and its B response received before
  ``CRING_PROD`` moves and before ``INT_STATUS.CPL`` sets. A job's completion is
  written only after every read and write of the job has its response, including
  those of a failed or aborted job.
* A doorbell written while an entry is being fetched only moves the tail. The
  fetch in progress reads the entry at the head as it was when the fetch started.
* A tenant's second job on the same stream group is not started until every read
  and write of the first job has its response and the first job's completion
  record has been queued for writing. The record may be posted after the second
  job has started. Jobs on different stream groups of one tenant, and jobs of
  different tenants, may interleave in any order.
* The completion records of one tenant are posted in the order its jobs end, which
  may differ from the order of the descriptors when two jobs run at once.
* A register write takes effect before the write's B response. A write to a window,
  weight or bucket applies to every burst that enters the window check or step
  dispatched after it takes effect, and a burst that entered the check before is
  not checked again.
* A write to a tenant's page that takes effect after ``RESET`` is written is
  refused with SLVERR until ``IN_RESET`` clears; one that takes effect before it is
  cleared by the reset.
* Reads of one client return in order. Nothing else is assumed between clients, and
  no address is read and written by two steps in flight at once.

Errors
======

.. list-table::
   :header-rows: 1

   * - case
     - effect
   * - doorbell past the ring size or more than the free entries
     - doorbell dropped, ``DB_RANGE`` or ``DB_OVERRUN``, ``ERR`` interrupt
   * - descriptor field invalid
     - completion with status 1 and the field, job not run
   * - burst outside the tenant's windows
     - burst not sent; the client gets an error response of the burst's length in
       order with its other bursts, ``DENIALS`` counts one; in a step, status 2
   * - SLVERR or DECERR
     - the client gets the error; in a step, status 3
   * - a weight row with the end-of-row flag anywhere but after exactly K nonzeros,
       a reserved bit set, or a column outside its part
     - status 4
   * - a step error
     - the job ends with an error completion; the tenant's other job goes on

A burst passes the firewall when it lies wholly inside one of the tenant's four
windows, from its first byte to its last, and that window enables its direction.

A failed step stops its job. The engine kills the job's steps in flight, waits
until every read and write of the job has its response, and posts the error
completion with the layer and frame of the failing step. Nothing of the failed step
reaches another step: partial row sums, groups and gates are discarded. A failed or
aborted job leaves its stream group's state undefined. ``JOB_ERROR`` sets with
every error completion.

Drain, abort and reset of a tenant
----------------------------------

* **Drain.** With ``DRAIN[t]`` set, no new job of tenant t is fetched, and the jobs
  already fetched run to completion. ``DRAINED[t]`` is set while ``DRAIN[t]`` is
  set, the tenant has no job in a slot and no fetch in progress, and its last
  completion record has been posted. Clearing
  ``DRAIN[t]`` resumes fetching.
* **Abort.** With ``ABORT[t]`` set, fetching stops, no step of tenant t is
  dispatched, steps in flight are killed, and every job of the tenant ends with a
  status 5 completion (layer and frame 0) once its reads and writes have their
  responses. ``HALTED[t]`` is set once every job has ended and its record has been
  posted, and at once for a tenant without jobs. Clearing ``ABORT[t]`` resumes.
  A job that held a job slot in any cycle with ``ABORT[t]`` set still ends with
  status 5 when ``ABORT[t]`` is cleared before its end, so a short pulse of
  ``ABORT[t]`` aborts every job the tenant had in its slots.
* **Reset.** Writing one to ``RESET[t]`` sets ``IN_RESET[t]``, stops fetching,
  kills the tenant's jobs without completions, and cuts the tenant off the AXI4
  master. It waits until every read and write of the tenant that was issued on the
  master has its response. It then sets the tenant's ring indices (head,
  tail, producer, consumer and reservations) to zero, clears ``INT_STATUS``,
  ``ERR_STATUS`` and ``INT_ENABLE``, sets F_t to V, and clears ``IN_RESET[t]``.
  Ring bases and sizes, windows, weights and counters are kept. While
  ``IN_RESET[t]`` is set the tenant's page answers SLVERR.

  The cut takes effect one cycle before the RESET write's response can be given.
  From the cycle in which ``BVALID`` of that write first rises until ``IN_RESET[t]``
  reads zero, no ``ARVALID`` or ``AWVALID`` of a burst of tenant t rises. An
  address of the tenant that was already presented stays valid until accepted, and
  bursts already issued complete normally. Every request of the tenant that the DMA
  holds without having issued it, and every request that the tenant's units make
  during the reset, is answered inside the block as at a memory-side reset: a read
  gets its remaining beats as error beats with zero data, and a write has its data
  taken and dropped and gets an error response. These bursts are not counted in
  ``READ_BYTES``, ``WRITE_BYTES`` or ``DENIALS``, and the killed jobs still end
  without completions. Requests of other tenants are issued as before.

  The reset leaves the global page alone. ``TENANT_ENABLE[t]``, ``DRAIN[t]`` and
  ``ABORT[t]`` keep their values through the reset and can be written during it as
  at any other time. Such a write is answered OKAY and does not change the reset,
  and the killed jobs still end without completions. The bits apply again from the
  cycle in which ``IN_RESET[t]`` clears. A tenant whose enable bit is set then
  fetches as soon as a doorbell is written, and one whose ``ABORT[t]`` is still set
  stays halted until software clears it. The tenant's token bucket is left alone as
  well. Its level keeps refilling at ``rate`` during the reset and a negative level
  is not raised, so a reset does not let a tenant exceed its rate limit.

  ``RESET`` lies on the global page, so a write of one to ``RESET[t]`` while
  ``IN_RESET[t]`` is set is answered OKAY. It joins the reset in progress or starts
  one more right behind it. In both cases ``IN_RESET[t]`` stays set without a gap,
  and it clears only after the tenant has been cleared at least once after the
  write took effect. A zero bit in a ``RESET`` write does nothing.

A fetch that has started when ``DRAIN[t]``, ``ABORT[t]`` or ``TENANT_ENABLE[t]``
changes completes and takes its job, which then runs as any fetched job (under
``ABORT[t]`` it ends with status 5).

Other tenants are not affected by any of these: their outputs are the same as in a
run without the tenant, and their scheduling follows the rules above.

Block reset
-----------

Both resets are synchronous and sampled at the rising edge of ``clk``. In this
section the release edge of a reset is the first rising edge at which it is
sampled high again, and the first cycle after release is the cycle that begins at
that edge. A handshake completes at an edge where valid and ready are both high.

``rst_n`` clears all control state of the block and every register to its reset
value. At every edge where it is sampled low, the AXI4-Lite slave holds all its
ready and valid outputs low, so no transfer completes. Its ready outputs follow
``rst_n`` directly, so an address or write can be accepted at the release edge and
a register access works from the first cycle after release.

The master's bus stage is reset only by ``axi_rst_n``. While ``rst_n`` alone is
asserted in mid-traffic, the master behaves as follows:

* ``RREADY`` and ``BREADY`` are low, so no response is taken.
* No new ``ARVALID`` or ``AWVALID`` is raised. An address that was being presented
  stays valid, with its fields unchanged, until it is accepted.
* Every write burst whose address has been accepted is finished, so the memory
  never sees a short burst. A beat already presented keeps its data until it is
  taken, and the beats after it are sent with ``WDATA`` and ``WSTRB`` zero and
  ``WLAST`` on the burst's last beat.

After ``rst_n`` alone is released and the bus stage has no beat left to send, the
master issues nothing for a quiet period of 4,096 cycles, longer than the memory's
worst response time. During it ``STATUS.QUIET`` is set and every R or B response
left over from before the reset is accepted and dropped. Jobs may be posted during
the quiet period and start after it. ``STATUS.IDLE`` reads one only after the quiet
period. Software that can should drain every tenant before a block reset.

When both resets are asserted (power-up, or a reset of the memory system with the
block), nothing is left outstanding and no quiet period follows. ``RREADY`` and
``BREADY`` rise at the later of the two release edges, and ``ARVALID`` and
``AWVALID`` may be high from the first cycle after it.

Memory-side reset
-----------------

``axi_rst_n`` asserted alone resets the memory system and the master's bus stage
while the engine keeps running on ``rst_n``. Registers, windows, rings, counters and
the jobs in the slots are kept, and the AXI4-Lite slave works throughout.

From the first edge at which ``axi_rst_n`` is sampled low until its release edge,
the master holds ``ARVALID``, ``AWVALID``, ``WVALID``, ``RREADY`` and ``BREADY``
low. A write burst that was partly sent is abandoned, because the memory system is
in reset too and expects none of it.

Every DMA request that a unit had made before that first edge and that has not been
fully answered is answered as a bus error. A request counts as made before the first
edge when the DMA takes it at that edge or earlier, because the unit presented it in
the cycle before. This covers reads and writes, bursts already on the bus and bursts
still waiting to be issued, including bursts that the firewall would deny. For each
such request:

* a read gets all its remaining beats in order, as error beats with zero data;
* a write has all its data beats taken and dropped, and gets its response with a
  bus error.

A burst counts in ``READ_BYTES`` or ``WRITE_BYTES`` when it is first presented on AR
or AW, so one presented before the reset stays counted. A request answered inside
the block without being presented is not counted there or in ``DENIALS``.

Each read client gets at most one error beat per cycle, and a write burst is retired
per cycle once its data is in. Every read request of the reset is answered
within 2,048 cycles of the first edge, whether or not ``axi_rst_n`` is still low.
A unit's new requests are taken once all its requests from before the reset have
been answered. Those made while ``axi_rst_n`` is still low wait in the DMA and are
sent normally after release.

The bus errors end the affected jobs as in `Errors`_. Every job, of any tenant,
that had a read or write in flight at the first edge (taken by the DMA at or before
it and not fully answered) ends with a completion record of status 3 (bus error)
with the layer and frame of its failing step, unless it had already failed for
another cause. A descriptor read in flight ends its job with
status 3 and field 0, as in `Validation`_. The tenant sees the record on its completion ring,
``JOB_ERROR`` and ``INT_STATUS.ERR`` set, ``ERRORS`` counts one, and ``irq`` rises
if ``ERR`` is enabled. The records are written after release. A completion record
whose own write was in flight is lost with the memory contents, and its bus error is
handled as for any failed record write (see `Rings and doorbell`_). Jobs without a
read or write in flight at the first edge are not failed by the reset and go on,
with their later requests held until release.

There is no quiet period after ``axi_rst_n``, and a memory-side reset during the
quiet period of a block reset ends it, because the memory system has dropped
everything. ``RREADY`` and ``BREADY`` are high at the release edge, and ``ARVALID``
and ``AWVALID`` may be high from the first cycle after release. If a read burst, or a
write burst with its data in, waited during the reset, the first of each is
presented in that cycle.

The cases below sum up which port may complete a transfer.

.. list-table::
   :header-rows: 1

   * - reset asserted
     - AXI4-Lite slave
     - AXI4 master, AR and AW
     - AXI4 master, W
     - AXI4 master, R and B
   * - ``rst_n`` alone
     - nothing
     - only an address presented before the reset
     - a beat presented before the reset, then owed beats with zero strobes
     - nothing
   * - ``axi_rst_n`` alone
     - normal
     - nothing
     - nothing
     - nothing
   * - both
     - nothing
     - nothing
     - nothing
     - nothing

Limits
======

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - doorbell to interrupt (from the acceptance of the ``DRING_TAIL`` write to the
       rise of ``irq``), a job of one frame and one projected-LSTM layer (1,024
       cells, projection 512, 512 inputs, K = 256, 64 streams), 256-cycle memory
       latency, 30% backpressure
     - at most 64,000 cycles, within the 80,000 of the requirements (Requirements,
       Use cases)
   * - the same layer-step at INT8 within two jobs of many frames running side by
       side, 256-cycle latency, no backpressure on R
     - at most 44,000 cycles per step
   * - the same with INT4 gate and projection matrices
     - at most 39,000 cycles per step
   * - dense LSTM rows of 1,024 columns in INT4, GRU rows of four groups and FC rows
       of one group, under the same conditions
     - within 5% of the larger of the step's charge and its read beats
   * - fairness, four backlogged tenants 8:4:2:2
     - each share within 3 points of its weight over every 200,000-cycle window
       after warm-up
   * - newcomer wait
     - at most one step per other tenant with work, for a tenant that becomes a
       candidate with F_t at or behind V
   * - accuracy against floating point with dequantized weights
     - 99.9% of outputs within 3 output LSBs, none beyond 8
   * - activation functions
     - within 2^-10 over the whole input range

Memory latency is counted from the AR handshake to the first R beat of the burst,
and from the last W beat to the B response. The rates hold for any placement that
the memory formats allow.

A step's read beats are those its memory formats give: the weight and bias beats of
each matrix, one beat per column of x_t and h_t-1, and two beats per cell record.
