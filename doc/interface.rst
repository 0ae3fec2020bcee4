Simancas-NPU interface specification
=====================================

Simancas-NPU runs transformer-encoder layer programs on 8-bit activations and
4-bit weights. Software places job descriptors in a ring in memory and rings a
doorbell. The block fetches each job's descriptor, token mask and layer
program over its AXI4 memory port, computes in its 1 MiB scratchpad, writes
results back to memory and reports each job with a completion record. This
document specifies the block as it is seen at its ports. The
arithmetic follows "Hardware Acceleration of Fully Quantized BERT for
Efficient Natural Language Processing", sections II and III, and is fixed here
bit for bit.

Build parameters
----------------

============== ======= ====================== ====================================
parameter      default legal values           meaning
============== ======= ====================== ====================================
``NUM_PE``     32      8, 16, 32              processing elements, output columns
                                              of a tile
``PE_MULTS``   32      8, 16, 32              8x4 multipliers per element
``SPAD_DEPTH`` 2048    256 to 2048, power     words per scratchpad bank
                       of two
============== ======= ====================== ====================================

The default build accepts every job size in this document. A smaller build
rejects a step that does not fit it (see Errors). The register ``BUILD`` shows
the parameters.

Ports
-----

There is one clock, ``clk``, and one synchronous active-low reset, ``rst_n``.
Every output is driven from a register, from inputs of the same port, or
from ``rst_n``, which holds the ready and valid outputs low in the same cycle.
Every input is sampled on the rising edge of ``clk``.

============== ====== ========================================================
signal         dir    meaning
============== ====== ========================================================
``clk``        in     clock, 400 MHz target
``rst_n``      in     synchronous reset, active low
``s_axil_*``   slave  AXI4-Lite register port, 12-bit address, 32-bit data
``m_axi_*``    master AXI4 memory port, 40-bit address, 256-bit data,
                      3-bit ID
``irq_done``   out    completion interrupt, level, active high
``irq_fault``  out    fault interrupt, level, active high
============== ====== ========================================================

The register port has the AXI4-Lite channels ``aw``, ``w``, ``b``, ``ar`` and
``r`` with the usual signals (``awaddr``, ``awprot``, ``wdata``, ``wstrb``,
``bresp``, ``araddr``, ``arprot``, ``rdata``, ``rresp``). The memory port has
``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awcache``,
``awprot``, ``wdata``, ``wstrb``, ``wlast``, ``bid``, ``bresp``, ``arid``,
``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arcache``, ``arprot``,
``rid``, ``rdata``, ``rresp`` and ``rlast`` with their valid and ready
signals.

Memory port rules
~~~~~~~~~~~~~~~~~

Every burst is INCR, 32 bytes per beat (``axsize`` 5), one to eight beats,
aligned to 32 bytes, and never crosses a 4 KiB boundary. ``axcache`` is
``0011`` and ``axprot`` is ``000``. Write strobes are all ones. Each source
has its own ID, so the data of one source returns in order while sources may
interleave.

==== ==================================================================
ID   source
==== ==================================================================
0    descriptor, token mask and program fetch
1    activation and parameter load (LOAD, LOAD_PARAM)
2    weight prefetch
3    activation store (STORE)
4    completion record
==== ==================================================================

At most 32 read bursts and 32 write bursts are outstanding at once. A write
burst's address is issued only when all its data is held inside the block,
and its data follows in address order with no gap caused by the block's own
scratchpad. A response with ``SLVERR`` or ``DECERR`` is a fault (see Errors).
``EXOKAY`` is treated as ``OKAY``.

A transaction that has no response (its last R beat, or its B) within
``AXI_TIMEOUT`` cycles of its address handshake is orphaned. Its late
response is still accepted, because ``rready`` and ``bready`` stay high for
it, and then dropped. No new transaction is issued on an ID that has an
orphan, and no new write address is issued until every orphaned write burst
has sent its last data beat. An orphan ends when its late response has been
accepted, or at ``rst_n``. An engine reset leaves it. A request held back by
an orphan waits until the orphan ends. A descriptor or mask fetch is
withdrawn instead when its job is aborted (``ABORT``, a fault's drain or
``ENGINE_RESET``), and a completion record when an ``ENGINE_RESET`` takes
effect (see Resets).

The memory must present a response only on an ID that has a transaction
outstanding. A response in the first cycle after ``rst_n``, or one to a
transaction issued before ``rst_n``, is therefore not allowed.

Register port rules
~~~~~~~~~~~~~~~~~~~

Registers are 32 bits wide at word-aligned offsets of a 4 KiB space. Byte
strobes are honoured on every field. A byte whose strobe is clear keeps its
value, and a W1C or W1P bit in it does nothing. A partial write to
``RING_TAIL`` is checked against ``RING_SIZE`` after its bytes have been
merged into the register's value. Reads of unmapped offsets return
zero and writes to them are ignored, and every response is ``OKAY``. A write
and a read may be outstanding at once. Each completes independently, and a
read issued in the same cycle as a write to the same register returns the
value before the write.

Registers
---------

All registers are reset by ``rst_n`` only. Access types are RO (read only),
RW (read and write), W1C (write one to clear) and W1P (write one to start, reads
zero).

========== ================= ====== ============ ===============================================
offset     name              access reset        fields
========== ================= ====== ============ ===============================================
``0x000``  ``ID``            RO     version      [3:0] minor version, [7:4] major version,
                                                 [31:8] block code
``0x004``  ``BUILD``         RO     build        [7:0] ``NUM_PE``, [15:8] ``PE_MULTS``,
                                                 [31:16] ``SPAD_DEPTH``
``0x008``  ``CTRL``          RW     0            [0] ``ENABLE`` (RW), [1] ``ENGINE_RESET``
                                                 (W1P), [2] ``ABORT`` (W1P)
``0x00C``  ``STATUS``        RO     0            [0] ``SWEEP_DONE``, [1] ``BUSY``,
                                                 [2] ``HALTED``, [3] ``RESETTING``
``0x010``  ``RING_BASE_LO``  RW     0            [31:6] ring base address bits [31:6]
``0x014``  ``RING_BASE_HI``  RW     0            [7:0] ring base address bits [39:32]
``0x018``  ``RING_SIZE``     RW     0            [15:0] slots in the ring
``0x01C``  ``RING_HEAD``     RO     0            [15:0] next slot the block will fetch
``0x020``  ``RING_TAIL``     RW     0            [15:0] slot after the last submitted job
                                                 (the doorbell)
``0x024``  ``RETRY_LIMIT``   RW     2            [7:0] retries allowed after a
                                                 retryable fault
``0x028``  ``WATCHDOG``      RW     0            cycles an attempt may take, 0 disables
``0x02C``  ``AXI_TIMEOUT``   RW     4096         response time-out in cycles, 0 disables
``0x030``  ``IRQ_STATUS``    W1C    0            [0] ``DONE``, [1] ``FAULT``
``0x034``  ``IRQ_ENABLE``    RW     0            [0] ``DONE``, [1] ``FAULT``
``0x038``  ``COAL_COUNT``    RW     1            [15:0] completions per ``DONE``, 0 acts as 1
``0x03C``  ``COAL_TIMEOUT``  RW     0            cycles a counted completion may wait,
                                                 0 disables
``0x040``  ``LAST_STATUS``   RO     0            [7:0] status, [15:8] retries, [23:16] first
                                                 fault code, [27:24] first fault unit
``0x044``  ``LAST_TAG``      RO     0            tag of the last retired job
``0x048``  ``JOBS_DONE``     RO     0            jobs retired
``0x04C``  ``SAT_TOTAL``     RO     0            saturated elements, all jobs
``0x050``  ``ECC_CORR``      RO     0            single-bit errors corrected
``0x054``  ``ECC_ADDR``      RO     0            [20:0] scratchpad address of the last one
``0x058``  ``ARRAY_BUSY``    RO     0            cycles in which a real row entered the array
``0x05C``  ``GEMM_CYCLES``   RO     0            cycles in which a GEMM step was in progress
``0x060``  ``JOB_CYCLES``    RO     0            cycles in which a job was active
``0x080``  ``FAULT_COUNT``   RO     0            faults logged
``0x084``  ``FAULT_SEL``     RW     0            [3:0] fault log entry shown below
``0x088``  ``FAULT_INFO``    RO     0            [3:0] unit, [6:4] class, [7] secondary,
                                                 [15:8] code, [23:16] attempt, [31] valid
``0x08C``  ``FAULT_ADDR_LO`` RO     0            fault address [31:0]
``0x090``  ``FAULT_ADDR_HI`` RO     0            [7:0] fault address [39:32]
``0x094``  ``FAULT_JOB``     RO     0            tag of the job that was running
``0x098``  ``FAULT_ACK``     RW     0            ``FAULT_COUNT`` value up to which software
                                                 has read the log
``0x09C``  ``FAULT_LOST``    RO     0            faults logged while the log was full
``0x0A0``  ``FAULT_DROPPED`` RO     0            faults counted instead of reported
========== ================= ====== ============ ===============================================

Counters are 32 bits and wrap. Reserved bits read zero.

``ID`` identifies the block and the version of its design. The block code is
0x534D4E, which is ASCII ``SMN``, and the version numbers are binary. The
design before its first release is version 0.1, so its ``ID`` reads
0x534D4E01, and release 1.0 reads 0x534D4E10.

``BUSY`` is set while a job is active, from the start of its descriptor fetch
until it retires. ``SWEEP_DONE`` is set when the initialization sweep has
finished (see Resets). ``HALTED`` is set by an engine-fatal fault and cleared
by an engine reset. A job's engine-fatal fault sets it when the fault is
taken, before the job has drained and retired, so ``HALTED`` can be seen
while ``BUSY`` is still set and ``LAST_STATUS`` still shows the job retired
before. ``LAST_STATUS`` shows the job's ``ENGINE_FAULT`` from the cycle after
``BUSY`` clears, so a read of it issued after a ``STATUS`` read that showed
``BUSY`` clear returns that status. A ``RECORD_ERR`` is taken after its job
has retired, so ``BUSY`` clears first, two cycles after the record's error
response, and ``HALTED`` rises three cycles after that response, when
``LAST_STATUS`` already shows ``ENGINE_FAULT``. No job is fetched in between.
``RESETTING`` is set from an
``ENGINE_RESET`` write until the engine reset and its sweep have finished.

The fault log keeps the last 16 faults. Attempts are numbered from 1, and
``FAULT_JOB`` is zero for a fault while no job is active or before a job's
descriptor has been read. Fault number ``n``, counted from zero
since ``rst_n``, is written to entry ``n mod 16``, so ``FAULT_COUNT`` tells
which entry is the newest. ``FAULT_SEL`` selects the entry that
``FAULT_INFO``, ``FAULT_ADDR_LO``, ``FAULT_ADDR_HI`` and ``FAULT_JOB`` show.
An entry is valid once it has been written.

Software acknowledges the faults it has read by writing the ``FAULT_COUNT``
value it read them up to into ``FAULT_ACK``. The log is full when
``(FAULT_COUNT - FAULT_ACK) mod 2^32`` is 16 or more. A fault logged while the
log is full still takes entry ``n mod 16``, which overwrites the oldest
unacknowledged fault, and ``FAULT_LOST`` counts one. With ``FAULT_ACK`` never
written, ``FAULT_LOST`` is ``FAULT_COUNT - 16`` once more than 16 faults have
been logged. ``FAULT_DROPPED`` counts the faults that a unit could not report
as events (see Errors). ``FAULT_COUNT``, ``FAULT_LOST`` and ``FAULT_DROPPED``
wrap like every counter.

Interrupts
~~~~~~~~~~

``irq_done`` is ``IRQ_STATUS.DONE`` and ``IRQ_ENABLE.DONE``, and ``irq_fault``
is ``IRQ_STATUS.FAULT`` and ``IRQ_ENABLE.FAULT``. ``FAULT`` is set in the cycle
after a fault is logged. Each retired job is counted as a completion after
its head advance. ``DONE`` is set when the completions counted since the last
time ``DONE`` was set are at or above ``COAL_COUNT``, or when ``COAL_TIMEOUT``
is not zero, at least one completion is counted, and ``COAL_TIMEOUT + 1`` cycles
have passed since the oldest of them was counted. Setting
``DONE`` restarts the count. A write of one to a bit of ``IRQ_STATUS`` in the
same cycle as the block sets it leaves it set.

Job ring
--------

The ring is ``RING_SIZE`` slots of 64 bytes from the ring base, which is a
multiple of 64. Slot ``i`` is at ``base + 64 * i``. It holds the descriptor in
bytes 0 to 31 and receives the completion record in bytes 32 to 63.

Software writes descriptors into the slots from ``RING_TAIL`` on and then
writes the index after the last one to ``RING_TAIL``. The ring is empty when
head and tail are equal, so it holds at most ``RING_SIZE - 1`` jobs. A write of
a value not below ``RING_SIZE`` to ``RING_TAIL`` is ignored. Where software has
moved the tail back onto the slot of the active job, the block advances
``RING_TAIL`` with ``RING_HEAD`` when that job retires, so the ring is left
empty.

While ``CTRL.ENABLE`` is set, ``STATUS.SWEEP_DONE`` is set, the engine is not
halted or resetting, no job is active and head differs from tail, the block
accepts the job in slot ``head``. It fetches the descriptor and then the
token mask. A job is active from the start of this fetch until it retires.
The block fetches a descriptor only after the previous job has retired, so
all traffic and faults at any time belong to one job.

When a job retires, the block writes its completion record into the slot
(except for the engine statuses below), waits for the record's write
response, advances ``RING_HEAD`` by one (from ``RING_SIZE - 1`` to 0) and then
counts the completion. Every accepted job retires exactly once.

``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` can be written only
while ``CTRL.ENABLE`` is clear and no job is active. Writes at other times are
ignored. A write to ``RING_SIZE`` sets head and tail to zero, and
``RING_HEAD`` reads zero from the cycle after the write. Clearing
``ENABLE`` lets the running job finish and stops the next fetch.

Meeting requests on the ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ==============================================
case                                             outcome
================================================ ==============================================
doorbell write while a descriptor fetch is       the fetched job runs, and the new tail is used
in flight                                        for the next decision
tail moved back to the head while the head       the job already being fetched runs and retires
slot is being fetched                            once, and the tail advances with the head,
                                                 which leaves the ring empty
tail moved back to the head while the head       the job runs and retires once, and the tail
slot's job runs, including the cycle of its      advances with the head, which leaves the ring
head advance                                     empty
register write while a job runs                  takes effect in the next cycle, with
                                                 ``RETRY_LIMIT`` read at each retry
                                                 decision and ``WATCHDOG`` and ``AXI_TIMEOUT``
                                                 compared every cycle
``ABORT`` with no job active                     ignored
``ABORT`` during the descriptor or mask fetch    the beats in flight are received, the job does
                                                 not start and retires ``ABORTED`` with a record
``ENGINE_RESET`` while resetting                 ignored, but a write in the last cycle of
                                                 ``RESETTING`` takes effect after it and starts
                                                 a second reset
``ABORT`` in the same cycle as a class 2 or 3    the fault is logged, the job retires as aborted
fault, or during its drain
``ABORT`` in the same cycle as a class 4 fault   the fault is logged, the job retires with
                                                 ``ENGINE_FAULT``
class 4 fault during the drain of a class 2 or   the job retires with ``ENGINE_FAULT`` and no
3 fault or of an ``ABORT``                       record, and the engine halts
``ENGINE_RESET`` during the drain of a class 4   the job retires with ``ENGINE_RESET``, or with
fault                                            ``ENGINE_FAULT`` if its drain ended before the
                                                 request took effect, and the reset then runs
                                                 and clears ``HALTED``
================================================ ==============================================

Descriptor
~~~~~~~~~~

Words are 32-bit little-endian. Every field marked reserved must be zero.

====== ======== ==========================================================
offset name     fields
====== ======== ==========================================================
0x00   TAG      job tag, copied into the record and the fault log
0x04   PROG_LO  program address [31:0], a multiple of 64
0x08   PROG_HI  [7:0] program address [39:32], [15:8] reserved,
                [31:16] program length in instructions, 1 or more
0x0C   MASK_LO  token mask address [31:0], a multiple of 64
0x10   MASK_HI  [7:0] mask address [39:32], [31:8] reserved
0x14   SHAPE    [9:0] sequence length ``L``, 8 to 512, [15:10] reserved,
                [20:16] heads, 1 to 16, [31:21] reserved
0x18   WIDTH    [10:0] hidden size, 64 to 1,024 in steps of 64,
                [15:11] reserved, [28:16] feed-forward width, 32 to
                4,096 in steps of 32, [31:29] reserved
0x1C   FLAGS    reserved
====== ======== ==========================================================

The heads must divide the hidden size. The token mask is 64 bytes. Bit
``t mod 8`` of byte ``t / 8`` is set when token ``t`` is valid and clear when
it is padding. Tokens at or past ``L`` are padding whatever their bit.

Completion record
~~~~~~~~~~~~~~~~~

The record is one 32-byte write at slot offset 32.

====== ==========================================================
offset fields
====== ==========================================================
0x20   [7:0] status, [15:8] retries, [23:16] first fault code,
       [27:24] first fault unit, [30:28] first fault class,
       [31] one
0x24   job tag
0x28   saturated elements of the last attempt
0x2C   cycles from the start of the descriptor fetch to retirement
0x30   first fault address [31:0]
0x34   [7:0] first fault address [39:32], [31:8] zero
0x38   zero
0x3C   zero
====== ==========================================================

The first fault is the first fault of the job that was not secondary. Its
fields are zero when the job had none.

====== ================= ==========================================================
status name              meaning
====== ================= ==========================================================
0x01   ``OK``            END reached and every write of the job has landed
0x02   ``FAILED``        a retryable fault recurred past ``RETRY_LIMIT``
0x03   ``REJECTED``      malformed descriptor or program, a step that does not fit
                         the build or a mask with no valid token, not retried
0x04   ``ABORTED``       software abort
0x05   ``ENGINE_FAULT``  an engine-fatal fault, no record written
0x06   ``ENGINE_RESET``  an engine reset retired the job, no record written
====== ================= ==========================================================

For ``ENGINE_FAULT`` and ``ENGINE_RESET`` the status appears only in
``LAST_STATUS``, ``LAST_TAG`` and the fault log, and the head still advances.
Software resubmits such a job if it wants it run.

Scratchpad
----------

Programs address a 21-bit scratchpad space.

=================== ============== ===============================================
address             region         notes
=================== ============== ===============================================
0x00000 to 0x1FFFF  weight half 0  group 0, filled by weight prefetch only
0x20000 to 0x3FFFF  weight half 1  group 1, filled by weight prefetch only
0x40000 to 0xFFFFF  activations    groups 2 to 7, 768 KiB
0x100000 to         parameter      16 KiB, offset in bits [13:0]
0x103FFF            store
=================== ============== ===============================================

Within groups, bits [19:17] select the group, bits [16:6] the row, bits
[5:3] the bank and bits [2:0] the byte. A build with ``SPAD_DEPTH`` below
2,048 has rows 0 to ``SPAD_DEPTH - 1`` of each group only. Every word holds
64 data bits and 8 check bits of a Hsiao SECDED code. A single-bit error is
corrected on every read. A double-bit error is a fault, and data read with
one never leaves the block. Each word read with a double-bit error is one
``ECC_DOUBLE`` fault, so a request that meets several such words reports
each of them, in address order. GEMM, QK and AV read only the words that
hold bytes of their operand rows and head slices, so a double-bit error in
a word outside them raises no fault.

An output row that starts or ends inside a word shares that word with bytes
outside the output. This is the case for QK and SOFTMAX rows when ``L`` is
not a multiple of 8, and for AV rows when the ``O`` address or ``dh`` is not
a multiple of 8 (a head 4 bytes into a word, or a 12-byte head). The step
writes such a word by a read-modify-write, and the read is checked like
every other read. A single-bit error is corrected and counted in
``ECC_CORR`` with the word's address in ``ECC_ADDR``, and the bytes outside
the output keep their values. A double-bit error is an ``ECC_DOUBLE`` fault
of the writing step. It is logged with the unit that writes the step's
output (the requantizer for QK and AV, the softmax unit for SOFTMAX) and the
word's byte address, and the job is retried like any other class 2 fault.
The step completes only after its last write, so the fault is taken before
a later BOUNDARY or END lets the job on. The bytes of that word outside the
output are lost, because the error rewrite leaves the whole word zero and
the retry writes only the outputs of the steps from the checkpoint on.

The parameter store holds the tables and the layer-norm scale and shift.

============== ========= ===========================================
offset         bytes     contents
============== ========= ===========================================
0x0000         256       GELU table, int8, entry ``i`` at offset ``i``
0x0100         256       exponential table, uint8
0x0200         15,872    free, gamma and beta vectors by program
============== ========= ===========================================

Two steps that touch the same scratchpad bytes are ordered by the
scoreboard in program order (see Program semantics). Within one step the
block never reads a byte it has written in that step, except where stated.
A scrubber walks the parameter store in idle cycles and corrects single-bit
errors in place without ever overwriting a newer write.

Layer programs
--------------

A program is a list of 64-byte instructions at a 64-byte-aligned address,
as many as the descriptor's program length. The block fetches ahead of
execution but never past the program length. A program that reaches its
length without END is malformed (``BAD_INSTR`` at the address after its last
instruction). Words are 32-bit
little-endian. Word 0 holds the opcode in [7:0], flags in [15:8] and zero in
[31:16]. Fields not listed are reserved and must be zero. Scratchpad
addresses are in the 21-bit space above.

========= =============== ==========================================================
opcode    name            action
========= =============== ==========================================================
0x01      ``LOAD``        2-D copy from memory to the activation region
0x02      ``STORE``       2-D copy from the activation region to memory
0x03      ``LOAD_PARAM``  copy from memory to the parameter store
0x10      ``GEMM``        ``Y = X W`` with bias, optional GELU or residual, 8x4
0x11      ``QK``          scores of one head, 8x8
0x12      ``AV``          probabilities times values of one head, 8x8
0x20      ``SOFTMAX``     masked row softmax
0x21      ``LAYERNORM``   row layer normalization
0x30      ``BOUNDARY``    wait for every earlier step, then set the checkpoint
0x3F      ``END``         wait for every earlier step, then retire the job
========= =============== ==========================================================

GEMM, QK, AV, SOFTMAX and LAYERNORM compute ``R`` rows, from 1 to the
sequence length ``L``. A rows field of 0 selects ``L``, and a value above
``L`` is ``BAD_INSTR``. Row ``i < R`` of every tensor the step reads or writes
starts at the tensor's address plus ``i`` times its pitch, except the keys
``K`` and values ``V``, which always have ``L`` rows. A program splits a
layer's tokens into chunks by giving each chunk's steps the addresses of its
first row and its row count.

A step writes the bytes of its output rows and leaves every other byte of
the scratchpad, the parameter store and memory unchanged, except in a word
with a double-bit error that it writes in part (see Scratchpad). Output row
``i`` starts at the output's address plus ``i`` times its pitch or stride
and holds the bytes given below. The bytes between the end of one output
row and the start of the next, such as the pad up to the row pitch or the
other heads of a row, are not written, and neither are rows at or past the
row count.

============== ================= ========== ==============
step           output            rows       bytes of a row
============== ================= ========== ==============
``LOAD``       scratchpad        rows       row bytes
``STORE``      memory            rows       row bytes
``LOAD_PARAM`` parameter store   1          row bytes
``GEMM``       ``Y``             ``R``      ``N``
``QK``         ``S``             ``R``      ``L``
``AV``         ``O``             ``R``      ``dh``
``SOFTMAX``    ``P``             ``R``      ``L``
``LAYERNORM``  destination       ``R``      ``H``
============== ================= ========== ==============

LOAD and STORE
~~~~~~~~~~~~~~

==== ==============================================================
word fields
==== ==============================================================
1    memory address [31:0]
2    [7:0] memory address [39:32]
3    [20:0] scratchpad address
4    [15:0] row bytes, [31:16] rows, 1 or more
5    memory row stride in bytes
6    [20:0] scratchpad row stride in bytes
==== ==============================================================

Addresses, row bytes and strides are multiples of 32, and row bytes is not
zero. Row ``r`` moves ``row bytes`` bytes between memory address
``mem + r * mem_stride`` and scratchpad address ``spad + r * spad_stride``.
Rows move in order of ``r``. Where rows land on the same bytes, as with a
scratchpad stride below the row bytes (or 0) in a LOAD or such a memory
stride in a STORE, the bytes of the last such row remain.
Every scratchpad byte must lie in the activation region. A LOAD completes
when its last byte has been written into the scratchpad, and a STORE when
its last write response has returned.

LOAD_PARAM
~~~~~~~~~~

Words 1, 2 and 4 are as for LOAD with rows equal to 1. Word 3 [13:0] is the
parameter-store offset, a multiple of 32, and the copy must end at or before
offset 16,384.

GEMM
~~~~

==== ==============================================================
word fields
==== ==============================================================
0    flags [8] ``GELU``, [9] ``RESIDUAL`` (bits 0 and 1 of the flags byte)
1    weight address [31:0], a multiple of 32
2    [7:0] weight address [39:32], [31:16] weight tag
3    [20:0] ``X`` address
4    [20:0] ``Y`` address
5    [20:0] residual address
6    [15:0] ``K``, [31:16] ``N``
7    [15:0] ``X`` row pitch, [31:16] ``Y`` row pitch (also the residual's)
8    requantization factor ``M``, signed
9    [5:0] ``shift``, [13:8] ``rshift``, [23:16] residual scale ``R``, unsigned
10   [7:0] weight blocks per sub-stage, 1 or more
11   [9:0] rows ``R``
==== ==============================================================

``X`` is ``R x K`` int8 and ``Y`` is ``R x N`` int8, and so is the residual.
``K`` and ``N`` are 32 to 4,096 in steps of 32 and
multiples of ``NUM_PE``. ``K`` is a multiple of ``PE_MULTS``. Addresses and
pitches are multiples of 32, the ``X`` pitch is at least ``K`` and the ``Y``
pitch at least ``N``. All three tensors lie in the activation region, and
``Y`` does not overlap ``X`` or the residual. GELU and RESIDUAL are not both
set. Row ``i`` of a tensor starts at its address plus ``i`` times its pitch.

The weights are ``N / NUM_PE`` blocks back to back in memory from the weight
address, one per group of ``NUM_PE`` output columns (an N-tile). Blocks are
loaded in sub-stages of ``blocks per sub-stage`` blocks into one 128 KiB weight
half (``64 * SPAD_DEPTH`` bytes in a smaller build), alternating halves, while
the array computes from the other half. The payloads of a sub-stage's blocks
must fit in one half, where they are stored without their headers.
The last sub-stage of a GEMM may hold fewer
blocks, and the fit check uses the size of the largest sub-stage the GEMM
actually has.

Weight block
~~~~~~~~~~~~

A block is a 32-byte header followed by the payload.

======= =========================================================
offset  contents
======= =========================================================
0x00    payload length in bytes, ``K * NUM_PE / 2 + 4 * NUM_PE``
0x04    tag: [15:0] block index ``b`` within the GEMM, [31:16] the
        instruction's weight tag
0x08    CRC-32 of the payload
0x0C    zero, 20 bytes
0x20    payload
======= =========================================================

The CRC is the zlib CRC-32 (reflected polynomial 0xEDB88320, initial value
and final inversion of all ones) over the payload bytes in address order.
The payload holds ``K / PE_MULTS`` tiles of ``NUM_PE * PE_MULTS / 2`` bytes
and then ``NUM_PE`` 32-bit little-endian biases, bias ``p`` for column
``b * NUM_PE + p``. Tile ``c`` holds the weights of rows ``c * PE_MULTS`` to
``c * PE_MULTS + PE_MULTS - 1`` of ``W``. Nibble ``i = p * PE_MULTS + m`` of the
tile is ``W[c * PE_MULTS + m][b * NUM_PE + p]`` as a 4-bit two's-complement
value, in byte ``i / 2``, low nibble first.

A block is used only after its length, tag and CRC have matched.

QK
~~

==== ==============================================================
word fields
==== ==============================================================
3    [20:0] ``Q`` address
4    [20:0] ``S`` address
5    [20:0] ``K`` address
6    [15:0] head size ``dh``
7    [15:0] ``Q`` and ``K`` row pitch, [31:16] ``S`` row pitch
8    requantization factor ``M``, signed
9    [5:0] ``shift``
11   [9:0] rows ``R``
==== ==============================================================

``dh`` equals the hidden size divided by the heads. The ``Q`` and ``K``
addresses are multiples of 4 (a head is a column offset into a row), the
``S`` address is a multiple of 32, pitches are multiples of 32, the ``Q`` and
``K`` pitch is at least ``dh`` and the ``S`` pitch at least ``L``. ``Q`` has
``R`` rows of ``dh`` bytes, ``K`` has ``L`` rows of ``dh`` bytes and ``S`` has
``R`` rows of ``L`` bytes. All three lie in the activation region, and ``S``
overlaps neither ``Q`` nor ``K``. For ``i < R`` and ``j < L``, ``S[i][j]`` is
the requantized (no bias, no residual) value of
``sum(Q[i][d] * K[j][d], d < dh)`` with both operands signed.

AV
~~

==== ==============================================================
word fields
==== ==============================================================
3    [20:0] ``P`` address
4    [20:0] ``O`` address
5    [20:0] ``V`` address
6    [15:0] head size ``dh``
7    [15:0] ``P`` row pitch, [31:16] ``V`` and ``O`` row pitch
8    requantization factor ``M``, signed
9    [5:0] ``shift``
11   [9:0] rows ``R``
==== ==============================================================

``dh`` equals the hidden size divided by the heads. The ``P`` address is a
multiple of 32, the ``V`` and ``O`` addresses multiples of 4, pitches are
multiples of 32, the ``P`` pitch is at least ``L`` and the ``V`` and ``O``
pitch at least ``dh``. ``P`` has ``R`` rows of ``L`` bytes, ``V`` has ``L``
rows of ``dh`` bytes and ``O`` has ``R`` rows of ``dh`` bytes. All three lie in
the activation region, and ``O`` overlaps neither ``P`` nor ``V``. For
``i < R`` and ``d < dh``, ``O[i][d]`` is the requantized value of
``sum(P[i][j] * V[j][d], j < L)`` with ``P`` unsigned and ``V`` signed.

SOFTMAX
~~~~~~~

==== ==============================================================
word fields
==== ==============================================================
3    [20:0] ``S`` address
4    [20:0] ``P`` address
7    [15:0] ``S`` row pitch, [31:16] ``P`` row pitch
11   [9:0] rows ``R``
==== ==============================================================

Addresses and pitches are multiples of 32 and pitches at least ``L``.
``S`` and ``P`` have ``R`` rows of ``L`` bytes and lie in the activation
region. ``P`` either has the address and pitch of ``S`` (in place) or
overlaps it nowhere. Row ``i < R`` of ``P`` is computed from row ``i`` of
``S`` and the token mask as given under Arithmetic.

LAYERNORM
~~~~~~~~~

==== ==============================================================
word fields
==== ==============================================================
3    [20:0] source address
4    [20:0] destination address
5    [13:0] gamma offset in the parameter store
6    [13:0] beta offset in the parameter store
7    [15:0] source row pitch, [31:16] destination row pitch
9    [5:0] ``shift``
11   [9:0] rows ``R``
==== ==============================================================

Addresses, pitches and the gamma and beta offsets are multiples of 32, and
pitches are at least the hidden size ``H``. Source and destination have ``R``
rows of ``H`` bytes and lie in the activation region. The destination either
has the address and pitch of the source (in place) or overlaps it nowhere.
Gamma and beta are ``H`` int8 values each at their offsets in the parameter
store, and each vector ends at or before offset 16,384. Rows ``i < R`` are
normalized over ``H`` elements.

BOUNDARY and END
~~~~~~~~~~~~~~~~

Both have no fields and wait until every earlier step has completed,
including every write response of every STORE. BOUNDARY then makes the next
instruction the checkpoint. END then retires the job as ``OK``. END also
waits until no program fetch is outstanding.

Program semantics
~~~~~~~~~~~~~~~~~

Every instruction behaves as if the program ran in order, one instruction at
a time. The block overlaps steps only where this cannot be seen. A step waits
while a scratchpad range it reads or writes overlaps a range written by an
older unfinished step, or a range it writes overlaps one read by an older
unfinished step. LOAD and STORE also hold their memory ranges in the same
way, so a LOAD of memory that an earlier STORE writes sees the stored data.
The memory that holds the descriptor, mask, program and weights must not be
written by the job. A program loads everything a layer needs after its
BOUNDARY and does not overwrite its own input in memory, so a retry from the
checkpoint gives the same result. The checkpoint at job start is
instruction 0.

Arithmetic
----------

All values are two's complement unless called unsigned.

``rhaz(v, s)`` rounds half away from zero. It is ``v`` when ``s`` is 0,
``(v + 2^(s-1)) >> s`` when ``v`` is not negative, and
``-((-v + 2^(s-1)) >> s)`` when ``v`` is negative, computed without overflow.
``sat32`` and ``sat8`` clip to the signed 32-bit and 8-bit ranges.

Products
~~~~~~~~

Each processing element holds ``PE_MULTS`` multipliers of an 8-bit operand
(signed or unsigned) by a 4-bit nibble (signed or unsigned) and two adder
trees, A over multipliers 0 to ``PE_MULTS/2 - 1`` and B over the rest. In 8x4
mode (GEMM) every multiplier takes its own K index, activations and nibbles
are signed, and the element adds ``A + B``. In 8x8 mode (QK and AV) lanes
``j`` and ``j + PE_MULTS/2`` take the same K index, the stationary byte is split
into its low nibble, unsigned, in tree A and its high nibble, signed, in tree
B, and the element adds ``A + (B << 4)``. This equals the full 8x8 product.
Accumulation is exact in 32 bits for every legal size.

Requantization
~~~~~~~~~~~~~~

For every written output element with accumulator ``acc``:

1. ``s = sat32(acc + bias)``, with the block's bias for GEMM and zero for QK
   and AV.
2. ``q = rhaz(s * M, shift)``, with the product in 64 bits.
3. For a RESIDUAL GEMM, ``q = q + rhaz(r * R, rshift)`` where ``r`` is the
   int8 residual element at the same row and column.
4. ``y = sat8(q)``.
5. For a GELU GEMM, ``y = GELU[y mod 256]``, the table entry at the byte
   value of ``y``.

An element counts one saturation when step 1 or step 4 clipped. Only written
elements count. The count of the last attempt goes into the record and every
count into ``SAT_TOTAL``.

Softmax
~~~~~~~

For row ``i``, key ``j`` is valid when ``j < L`` and mask bit ``j`` is set.

1. ``x_j = S[i][j]`` for a valid key and -128 otherwise.
2. ``mx = max(x_j)``.
3. ``e_j = EXP[mx - x_j]`` for a valid key and 0 otherwise.
4. ``sum`` is the sum of ``e_j`` (17 bits).
5. ``recip = floor(2^24 / sum)``, or 0 when ``sum`` is 0.
6. ``P[i][j] = min(255, (e_j * recip + 2^15) >> 16)``, unsigned.

A job whose mask has no valid token below ``L`` is rejected.

Layer norm
~~~~~~~~~~

For row ``x`` of ``H`` int8 values, with ``gamma`` and ``beta`` int8:

1. ``S1 = sum(x_k)`` and ``S2 = sum(x_k * x_k)``.
2. ``V = H * S2 - S1 * S1``, which is ``H^2`` times the variance.
3. ``r`` is the largest integer with ``r * r * V <= 2^62``, and 0 when ``V`` is
   0. This is ``floor(2^31 / sqrt(V))``.
4. ``z_k = (H * x_k - S1) * r``, so ``z_k / 2^31`` is the normalized value.
5. ``y_k = sat8(rhaz(z_k * gamma_k, shift) + beta_k)``.

A row of equal values gives ``beta`` exactly.

Errors
------

Every fault is an event with a code, a class, a unit and an address. The
class is bits [6:4] of the code.

===== ========= ============================
class name      action
===== ========= ============================
0     corrected counted, not logged
1     logged    logged, fault interrupt, no abort
2     job       logged, abort, drain, retry from the checkpoint while retries remain,
                else retire ``FAILED``
3     job-final logged, abort, drain, retire ``REJECTED``
4     engine    logged, abort, drain what can drain, retire ``ENGINE_FAULT``, halt
===== ========= ============================

==== ==================== ===== ======================= ==========================================
code name                 class unit                    address
==== ==================== ===== ======================= ==========================================
0x01 ECC_SINGLE           0     (counted in ECC_CORR)   scratchpad address in ``ECC_ADDR``
0x02 SATURATION           0     (counted)               none
0x10 SCRUB_DOUBLE         1     scrubber                parameter-store address
0x20 ECC_DOUBLE           2     unit whose read or      scratchpad byte address of the word
                                read-modify-write found
                                it
0x21 PSUM_PARITY          2     accumulator             {bank, row, column}
0x22 CRC_MISMATCH         2     DMA                     memory address of the block
0x23 TAG_MISMATCH         2     DMA                     memory address of the block (tag or
                                                        length)
0x24 RD_SLVERR            2     DMA                     burst address
0x25 RD_DECERR            2     DMA                     burst address
0x26 WR_SLVERR            2     DMA                     burst address
0x27 WR_DECERR            2     DMA                     burst address
0x28 WATCHDOG             2     error manager           zero
0x30 BAD_DESC             3     command queue           slot address
0x31 BAD_INSTR            3     command processor       instruction address
0x32 NO_FIT               3     command processor       instruction address
0x33 MASK_EMPTY           3     command queue           mask address
0x34 NOT_BUILT            3     command processor       instruction address
0x40 AXI_TIMEOUT          4     DMA                     transaction address
0x41 RECORD_ERR           4     command queue           record address
0x42 RESET_FAULT          4     unit that reported it   as reported
==== ==================== ===== ======================= ==========================================

======= ===========
unit    name
======= ===========
0       registers
1       command queue
2       command processor
3       DMA
4       scratchpad
5       matrix array
6       accumulator
7       requantizer
8       softmax
9       layer norm
10      error manager
11      scrubber
======= ===========

A partial-sum read covers one row of one bank, whether the accumulate step
or the drain issues it. A read that finds parity mismatches in one or more
columns is one ``PSUM_PARITY`` fault, and its address gives the bank, the row
and the lowest mismatching column.

Read errors on a descriptor, mask or program fetch are class 2 like any other
read error, and the retry fetches again. A read error on the descriptor or the
mask is a fault of the job in the slot being fetched. Its retry fetches the
descriptor and the mask of that slot again, and at the retry limit the job
retires ``FAILED`` with its record in that slot and the head advances. The
tag of a job whose descriptor never arrived without an error is zero in its
record, ``LAST_TAG`` and the fault log. A job's
program starts at instruction 0 only once its descriptor and mask have been
accepted, so the program of an earlier job never runs again. A read error on
the program fetch is retried from the checkpoint like any other fault.

An instruction is ``BAD_INSTR`` when it breaks a rule of its format in every
build: an unknown opcode, a reserved bit set, a misaligned address or pitch,
a size out of range, or a range outside its region. It is ``NO_FIT`` when it
is legal but exceeds this build: a scratchpad row at or past ``SPAD_DEPTH``, a
sub-stage larger than a weight half, or ``K`` or ``N`` that is not a multiple
of ``PE_MULTS`` or ``NUM_PE``. An instruction that is both is ``BAD_INSTR``. A
legal instruction of a unit not in this build is ``NOT_BUILT``, which is
checked after ``BAD_INSTR`` and before ``NO_FIT``. In this release every
instruction is built, so no instruction is ``NOT_BUILT``.

A range above is the bytes from a tensor's address to the end of its last
row's bytes, that is ``addr`` to ``addr + (rows - 1) * pitch + row bytes``.
Two tensors overlap when their ranges share a byte. The region rules and
the overlap rules are ``BAD_INSTR``. A range that reaches a row at or past
``SPAD_DEPTH`` in a smaller build is ``NO_FIT``.

Sequencing
~~~~~~~~~~

A unit reports a fault as an event and holds it until the error manager
takes it, so no fault is lost while the error manager is busy. A fault
reaches the error manager in the cycle in which it is taken. The error
manager takes every fault presented to it in one cycle, and it logs one
fault per cycle in the order they were taken. Faults taken in the same cycle
are logged in the order of their sources: command queue, command processor,
DMA, scratchpad, accumulator and the watchdog. A fault
of class 1 or higher is logged in the cycle after it is taken when no
earlier fault is waiting to be logged, and otherwise in the cycle after the
last of those.

For class 2 and higher the write gate closes in the cycle after the fault
reaches the error manager. No write address of the faulted attempt is issued
from then on, while write bursts whose address was already issued complete
with their data. On ``m_axi_aw`` the last such address is presented at the
latest in the cycle in which the gate closes, and an address already
presented keeps ``awvalid`` until ``awready``. The error manager then aborts
the engine. The command
processor stops dispatching, the command queue ends a descriptor or mask
fetch once its beats in flight have arrived, every unit discards its work,
and the DMA accepts and drops outstanding read data and collects the write
responses of issued bursts. The drain ends when every unit is idle, no AXI
transaction is outstanding (orphans excepted), no unit holds an event, every
fault taken has been logged and the words of the error rewrite below have
been written. The scoreboard, weight halves and partial-sum banks are then
empty again, and every fault of the drained attempt has been logged with
that attempt's number. Then:

* for class 2 with fewer retries so far than ``RETRY_LIMIT`` and a complete
  error rewrite, the retry count rises, the write gate reopens and the
  command processor restarts at the checkpoint;
* otherwise the job retires with ``FAILED`` (class 2), ``REJECTED`` (class 3)
  or ``ENGINE_FAULT`` (class 4, with ``HALTED`` already set), and the next
  job may start unless the engine is halted.

Of the faults that reach the error manager in the same cycle, the first in
source order becomes the job's first fault if it has none, and the most
severe class decides the action. Faults that arrive during a drain or a
retirement, or while no job is active, are logged with the secondary bit and
start nothing. Their attempt is the one being drained or retired, and 0 when
no job is active. A class 4 fault during a drain retires the job with
``ENGINE_FAULT`` and no record, whether the drain was started by a class 2 or
3 fault or by ``ABORT``, and still halts the engine,
except during an engine reset (see Resets). The completion record write is
never gated. A record write that gets an error
response is a ``RECORD_ERR`` fault. The head still advances, ``LAST_STATUS``
shows ``ENGINE_FAULT`` and the engine halts.
A record write that has no response within ``AXI_TIMEOUT`` cycles is logged
once, as a secondary ``AXI_TIMEOUT`` of the DMA with the record's address,
and not as a ``RECORD_ERR``. The job retires as after a ``RECORD_ERR``.
``BUSY`` clears ``AXI_TIMEOUT + 2`` cycles after the record's address
handshake, ``HALTED`` rises in the next cycle and no job is fetched in
between.

A software ``ABORT`` drains the same way and retires the job as ``ABORTED``
with no retry and no log entry. The write gate is closed during every drain,
including those of a software abort and an engine reset, and reopens at the
restart or at the retirement. The ``WATCHDOG`` counts the cycles of the
current attempt and stops when the attempt faults or is aborted, so it does
not fire during a drain.

Error rewrite
~~~~~~~~~~~~~

A scratchpad word with a double-bit error keeps it until it is written
again. In every drain, once the units are idle and every fault has been
logged, the error manager writes zero with valid check bits into each word
(parameter store included) whose ``ECC_DOUBLE`` fault was taken from the
start of the attempt to the end of its drain. A retry therefore never meets a
double-bit error that its attempt reported. A word reported more than once is
written once.

The error manager holds eight distinct word addresses per attempt. When an
attempt reports more than eight distinct words, or a fault of the attempt was
dropped (see Fault accounting), the rewrite is incomplete. The first eight
words are written, and a drain that would have retried retires the job
``FAILED`` instead, whatever ``RETRY_LIMIT`` allows. The other words keep
their errors until a write, such as a later job's ``LOAD``, replaces them, or
the sweep of the next engine reset.

Fault accounting
~~~~~~~~~~~~~~~~

Every fault of class 1 or higher that a unit reports is logged exactly once
and counted in ``FAULT_COUNT``. A fault logged while the log is full
overwrites the oldest unacknowledged entry and is counted in ``FAULT_LOST``
as well (see Registers). Corrected errors and saturations are class 0. They
are counted in ``ECC_CORR`` and ``SAT_TOTAL`` and never logged.

The accumulator alone may count a fault instead of reporting it, because it
cannot stall the array. It holds two ``PSUM_PARITY`` events, and a parity
fault that it finds while both are held is counted in ``FAULT_DROPPED``. A
dropped fault is not logged, never becomes a first fault
and makes the attempt's error rewrite incomplete. A drop while an attempt
runs fails that attempt like a class 2 fault. The faults of class 1 or higher
reported since ``rst_n`` are therefore ``FAULT_COUNT + FAULT_DROPPED``, of
which ``FAULT_LOST`` can no longer be read.

Each of these holds at all times:

* every accepted job retires exactly once with a status;
* a corrected single-bit error never changes an output;
* no write address of a faulted attempt is issued after its fault is posted.

Resets
------

``rst_n`` resets the whole block. While it is low no port accepts a
transfer, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``m_axi_rready`` and ``m_axi_bready`` are low, and no valid is asserted. In the
first cycle after ``rst_n`` rises the register port accepts requests and
reads return the reset values. The memory port is idle until a job starts.

After ``rst_n`` and after every engine reset, the block writes zero with
valid check bits into every scratchpad word, the parameter store and the
partial-sum banks, then sets ``SWEEP_DONE``. This takes about 2,048 cycles.
No job starts before it ends, so no read meets a word that was never
written. The register port works during the sweep.

An engine reset is requested by writing one to ``CTRL.ENGINE_RESET``. The
request takes effect in the cycle after the write, like every register write.
A job that is active in that cycle, because its descriptor fetch has started,
is aborted and drained as for a software abort and retires with
``ENGINE_RESET``, without a record, and the head advances. A job whose END
has completed, or whose drain has ended in its retirement, before that cycle
is not aborted. It retires with the status already decided, with a record
where that status has one, and the reset waits for it. If its record waits
to be issued in that cycle or later, the record is withdrawn and the job
retires ``ENGINE_RESET`` without one. When no AXI
transaction is outstanding other than orphans, the scratchpad has completed
every access it accepted and no unit holds an event, every unit except the
register file, the ring head and tail, the fault log, the counters and the
DMA's outstanding-transaction tracking is reset, ``HALTED`` clears and the
sweep runs. ``RESETTING`` is set from the request until ``SWEEP_DONE``. The
register port accepts transfers throughout. The memory port keeps accepting
the responses of orphaned transactions and completes the data of write bursts
whose address was issued, so no write data is ever cut off.

No job is accepted from the request until ``SWEEP_DONE``. A job that was not
active when the request took effect stays in the ring, and its slot is
fetched after the sweep and runs like any other. This holds for a job that
the same ``CTRL`` write enables. An engine reset therefore retires at most
one job, the one whose fetch had started, and never charges a fault to a job
that starts after it.

Faults that arrive from the request until the units are reset belong to the
work that the reset aborted, such as a double-bit error found by a read that
had started before the request. This includes the cycle in which the request
takes effect. They are logged with the secondary bit and their own codes,
never become a job's first fault and never halt the engine, whatever their
class. Only a class 4 fault reported while the reset's own sweep runs is
logged as ``RESET_FAULT``, and it leaves the engine halted when the sweep
ends.
