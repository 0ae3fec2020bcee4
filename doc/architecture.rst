Architecture
============

Simancas-NPU runs one transformer-encoder layer program at a time. A job
descriptor in a ring in memory names the program, the sequence length, the
layer sizes and a token mask. The command queue fetches the descriptor and
the mask and starts the job. The command processor fetches the program,
checks every instruction and starts each step on the unit that runs it.
GEMM, QK and AV run on the matrix array, whose partial sums the accumulator
holds until the requantizer turns them into int8 rows. SOFTMAX runs on the
softmax unit, LAYERNORM on the layer-norm unit, and LOAD, STORE and the
weight prefetch on the DMA. All of these units meet in a 1 MiB scratchpad
protected by SECDED.

Every fault becomes an event that the error manager logs, and a job-fatal
event aborts the job, drains the engine and restarts the job from its last
layer boundary. The error manager takes events from the command queue, the
command processor, the DMA, the scratchpad and the accumulator, and drives
the engine abort. The softmax and layer-norm units have no events of their
own, because the scratchpad reports the faults found on their reads. The
diagram leaves out the event and abort connections.

.. code-block:: text

                s_axil                                      m_axi (256 bit)
                  |                                               |
          +-------+-------+                               +-------+-------+
          |   smn_regs    |                               |    smn_dma    |
          +-------+-------+                               | rd, wr, crc32 |
                  |                                       +---+---+---+---+
          +-------+-------+    descriptors, masks,            |   |   |
          |   smn_cmdq    +---- records ----------------------+   |   |
          +-------+-------+                                       |   |
                  | jobs            program, load, store,         |   |
          +-------+-------+         weight prefetch               |   |
          |  smn_cmdproc  +---------------------------------------+   |
          | tile_seq, sb  +-----------------+                         |
          +--+---------+--+    row steps    |                         |
             |         |           +--------+---------+               |
       tiles |         | contexts  |                  |               |
      +------+--+      |    +------+------+   +-------+-------+       |
      |smn_array|      |    | smn_softmax |   | smn_layernorm |       |
      | pe, tld |      |    +------+------+   +-------+-------+       |
      +--+---+--+      |           |                  |               |
         |   | rows    |           |                  |               |
         | +-v-------+ |           |                  |               |
         | |smn_accum| |           |                  |               |
         | +----+----+ |           |                  |               |
         |      | sums |           |                  |               |
         | +----v------v-+         |                  |               |
         | | smn_requant |         |                  |               |
         | +------+------+         |                  |               |
         |        |                |                  |               |
      +--+--------+----------------+------------------+---------------+--+
      |                             smn_spad                             |
      |       8 groups x 8 banks, SECDED, parameter store, scrub         |
      +------------------------------------------------------------------+
                                       | erw
                    +------------------+------------------+
                    |             smn_errmgr              |
                    | events, fault log, write gate,      |
                    | abort, drain, error rewrite, retry  |
                    +-------------------------------------+

Dataflow of a GEMM
------------------

A GEMM step computes ``Y = X W`` for ``L`` tokens. Output columns are taken in
N-tiles of ``NUM_PE`` columns, tokens in passes of up to 64 rows (one
partial-sum bank), and the reduction in K chunks of ``PE_MULTS``. For each
N-tile and each pass the array applies one stationary weight tile per K chunk
to the pass's rows, one row per cycle. The first chunk writes the bank and
later chunks add into it. When the last chunk ends, the requantizer drains
the bank while the array fills the other one.

Weights come in blocks, one per N-tile, each checked by a CRC-32 and a tag
before it is used. A sub-stage of one or more blocks fills one 128 KiB weight
half while the array computes from the other half. The array starts on a
block as soon as that block has been checked and the scratchpad has
acknowledged the write of its last beat.

The reads of a sub-stage start only when its half has been released, so the
memory latency is paid once per sub-stage. Weight traffic hides behind compute
from 32 tokens up, where the array is busy 99.3% of a GEMM's cycles (K 1,024,
N 512, 200 cycles of memory latency). At 16 tokens a block of 517 beats feeds
512 array rows, and the array is busy at most 81.6%, short of the 85% target.
Both figures are measured by ``make test`` (``top_perf_tokens32``,
``top_perf_tokens16``).

The array is 32 processing elements of 32 bit-split 8x4 multipliers, each
multiplier with a sign control on both operands and each element with two
adder trees whose outputs meet after a 4-bit shift in 8x8 mode ("Hardware
Acceleration of Fully Quantized BERT for Efficient Natural Language
Processing", section III-B). The stationary tile is double-buffered, so tiles
change without a bubble.

Attention, softmax and layer norm
---------------------------------

QK and AV run on the same array in 8x8 mode, one head per step. For QK the
stationary tile holds the keys of ``NUM_PE`` tokens and the stream carries
one query row per cycle, so each pass writes ``NUM_PE`` scores of up to 64
query rows. For AV the stationary tile holds ``PE_MULTS/2`` keys of ``NUM_PE``
value columns and the stream carries the unsigned probability rows. A head is
a column offset into the Q, K, V and output rows, a multiple of 4 bytes. The
stream and the tile loader read 32-byte or 64-byte windows from the 8-byte
boundary below the head and shift by 4 bytes where needed, and an output slice
narrower than a word is written by the scratchpad's read-modify-write. Keys at
or past the sequence length and lanes past the head size are zero in both
operands.

The softmax unit takes one step of rows at a time. Each row passes three
stages, each with its own row buffer: the row maximum over the valid keys,
the exponential lookup and the 17-bit sum, and the normalization by a
pipelined reciprocal followed by the probability write. A 64-key row retires
every 4 cycles with a free port, faster than QK produces the next head.

The layer-norm unit follows the three-stage pipeline of "Hardware
Acceleration of Fully Quantized BERT for Efficient Natural Language
Processing" (section III-B). Stage one reads a row into the row buffer and
forms its sum and sum of squares. Stage two forms the variance term exactly
and its inverse square root one result bit per pipeline stage of two
cycles. Stage three applies the centred value, the inverse square root,
gamma, the rounding shift and beta in 32 lanes. Its scratchpad port moves
64 bytes a cycle, so a row of 256 or more elements keeps 32 elements a
cycle.

Budget of the target layer
--------------------------

The target layer is sequence 64, hidden 256, feed-forward 1,024 and 4 heads,
behind a memory with 200 cycles of latency, in at most 64,000 cycles. The
projection and feed-forward GEMMs need 12,288 + 4,096 + 32,768 cycles at full
rate, attention about 4,400 and the two layer norms about 1,100. Start-up and
the final store add about 2,350. The array must be busy in at least 85% of the
cycles of the projection and feed-forward GEMMs.

Clocking and timing
-------------------

There is one clock at 400 MHz (2.5 ns). At the slow corner a 32-bit add
takes about 1.1 ns, so the adder trees, the requantizer's 32 x 32 multiply and
the scratchpad crossbar are pipelined with registers around every RAM macro.
The scratchpad uses 130 ``fakeram7_2048x39`` macros. The partial-sum banks
use 34 ``fakeregfile_64x64`` macros, the layer-norm row buffer with gamma and
beta 16, the softmax rings 8, and the command processor's program buffer and
the DMA's write buffer 4 each. All are reached through the RAM wrappers.

The scratchpad's macros spread it over about 1 mm, so it is timed on its own
under the block's port budgets. Every port takes its requests into a buffer
of two entries whose ready comes from a register, and no path runs from a
requester through the scratchpad and back within one cycle. Read data
returns in order on each port, after a delay that grows while a request
waits for its grant, so every requester matches responses to its requests
in order and never by their latency. Writes are acknowledged in order on
each port once they have reached their banks.

Errors and recovery
-------------------

A unit that reports a fault holds it as an event until the error manager
takes it. The manager logs one fault a cycle, closes the write gate of a faulted attempt,
aborts the engine and waits until every unit is idle, no AXI transaction is
outstanding and no unit holds an event. A request that the scratchpad has
accepted is never withdrawn, so the reads and writes buffered at the abort
complete during the drain, and the faults of those reads are logged with the
drained attempt. The manager then rewrites every word whose double-bit
error the attempt reported, so a word that the layer reaches only by
sub-word writes cannot fault again, and restarts the job from its last
BOUNDARY or retires it. A step completes only after the scratchpad has
acknowledged its last write, so a fault found by a read-modify-write is an
event of that step and never passes BOUNDARY or END. A read error on a
descriptor is retried by fetching the same ring slot again.

A software engine reset aborts and drains the running job in the same way.
It then waits until every scratchpad port buffer is empty and no unit holds
an event before it resets the engine, because the buffers and the held
events are lost in that reset. Faults of the aborted work that arrive
meanwhile are logged as secondary and never halt the engine. Only a fault
of the reset's own sweep does.
