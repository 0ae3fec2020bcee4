Programming model
=================

Software drives Simancas-NPU through its registers and a ring of job
descriptors in memory. The register offsets, fields and codes are defined
in the software header ``include/smn_regs.h``, and their meaning is given in
the interface specification (Registers, Job ring).

Bring-up
--------

After reset, software waits for ``STATUS.SWEEP_DONE``, writes the ring base
and size while ``CTRL.ENABLE`` is clear, sets ``RETRY_LIMIT``, ``WATCHDOG`` and
``AXI_TIMEOUT`` as the system needs, enables the interrupts it uses in
``IRQ_ENABLE`` and sets ``CTRL.ENABLE``.

Submitting jobs
---------------

For each job, software writes a descriptor into slot ``RING_TAIL``, clears the
completion record half of the slot, and writes the next index to
``RING_TAIL``. Several jobs may be submitted with one doorbell write. The
block runs jobs in ring order, one at a time. A job is finished when bit 31 of
its record's first word is set, or when ``RING_HEAD`` has moved past its slot.
A job retired with ``ENGINE_FAULT`` or ``ENGINE_RESET`` has no record, and its
status is in ``LAST_STATUS`` and the fault log.

With ``COAL_COUNT`` set to ``n``, ``irq_done`` rises after every ``n``
completions, and ``COAL_TIMEOUT`` bounds the wait of the last few. Software
clears ``IRQ_STATUS.DONE`` by writing one to it and then reads the records.

Writing a layer program
-----------------------

A program loads what the layer needs, computes, stores the result and ends.
BOUNDARY instructions split it into layers that can be rerun. Each part after
a boundary loads its own inputs from memory and never overwrites memory it
reads, because a retry after a fault restarts at the last boundary.

A projection followed by a feed-forward pair looks like this::

    LOAD_PARAM  gelu_table -> param 0x000, 256 bytes
    LOAD        x          -> 0x40000, L rows of 256 bytes
    GEMM        X 0x40000, W wq, Y 0x60000, K 256, N 256
    GEMM        X 0x60000, W w1, Y 0x80000, K 256, N 1024, GELU
    GEMM        X 0x80000, W w2, Y 0xC0000, K 1024, N 256, RESIDUAL 0x60000
    STORE       0xC0000    -> y, L rows of 256 bytes
    END

Independent steps overlap. The block holds back a step only while it would
read or write scratchpad bytes (or, for LOAD and STORE, memory) that an older
unfinished step writes or reads. The array is fastest when a GEMM's input,
weights and output lie in different scratchpad groups, since each group
serves 64 bytes per cycle.

Attention
---------

Q, K and V come from three projections into tensors of ``L`` rows of ``H``
bytes, and a head is a column offset into them. Head ``h`` of Q starts at
``Q + h * dh`` with the row pitch of the whole tensor. QK takes Q and K with
one pitch, and AV takes V and O with one pitch, so Q and K are laid out
alike, and so are V and the attention output O. Each head needs its own
score rows of ``L`` bytes (pitch at least ``L``, a multiple of 32), which
SOFTMAX can turn into probabilities in place.

The array runs GEMM, QK and AV steps one at a time in program order, and
the softmax unit runs beside it. AV of a head can start only when SOFTMAX of
that head has written its last row, which is several hundred cycles after
QK of the head has completed. A program therefore places QK and SOFTMAX of
the next head ahead of AV of the current one, so that the array computes
the next head's scores while the softmax unit runs. This needs a score
buffer for each head. The buffers of consecutive heads are placed in
different groups, because the softmax of one head runs beside QK and AV of
its neighbours, and in one group they would share its banks. For ``L`` of
64, hidden 256 and 4 heads, with the scores of odd heads behind X::

    LOAD_PARAM  gelu_table, exp_table -> param 0x000, 512 bytes
    LOAD        x  -> 0x40000, L rows of 256 bytes
    GEMM        X 0x40000, W wq, Y 0x60000, K 256, N 256
    GEMM        X 0x40000, W wk, Y 0x80000, K 256, N 256
    GEMM        X 0x40000, W wv, Y 0xA0000, K 256, N 256
    QK          Q 0x60000, K 0x80000, S0, pitches 256 and 64, dh 64
    SOFTMAX     S0 -> P in place
    for h = 0 to 3:
        QK      Q 0x60000 + 64 (h+1), K 0x80000 + 64 (h+1),
                S(h+1)                                     (h < 3 only)
        SOFTMAX S(h+1) -> P in place                       (h < 3 only)
        AV      P S(h), V 0xA0000 + 64 h, O 0xE0000 + 64 h
    GEMM        X 0xE0000, W wo, Y 0x64000, RESIDUAL 0x40000
    ...

Here S0 to S3 are 0xC0000, 0x44000, 0xC1000 and 0x45000.

The heads' AV steps write columns of the same O rows, so each waits for the
last write of the one before. A score buffer shared by all heads saves
space, but then each head must run QK, SOFTMAX and AV before the next
head's QK, since that QK would overwrite scores that AV still reads. The
array then waits for every softmax.

Splitting a layer into chunks of rows
-------------------------------------

GEMM, QK, AV, SOFTMAX and LAYERNORM compute ``R`` rows, given in the rows
field (word 11, where 0 selects ``L``). When the tensors of all ``L`` tokens do
not fit the activation region, the program runs the layer in chunks of
``R`` rows. Each step of a chunk is given the address of the chunk's first
row, that is the tensor's address plus the first row times the pitch, and
the chunk's row count. The last chunk may have fewer rows.

Every step of the layer works row by row except QK and AV, which read the
keys K and values V of all ``L`` tokens. A chunked program therefore
computes K and V first, chunk by chunk into full tensors, and then takes
each chunk of queries through attention, the output projection and the
layer norms.

Tensors that are needed later but whose space is needed now are spilled. A
STORE writes them to memory and a LOAD brings them back. A common split
keeps K and V while the attention half of every chunk runs, stores each
chunk's first layer-norm output, and then runs the feed-forward half of
every chunk in the space that K and V held::

    LOAD_PARAM  tables -> param 0x000, 512 bytes
    LOAD_PARAM  gamma1, beta1, gamma2, beta2 -> param 0x200, 4 H bytes
    for each chunk c of R rows:
        LOAD    x + c R H -> X, R rows
        GEMM    X, W wk, Y K + c R H, rows R
        GEMM    X, W wv, Y V + c R H, rows R
    for each chunk c:
        LOAD    x + c R H -> X, R rows
        GEMM    X, W wq, Y Q, rows R
        QK, SOFTMAX and AV of every head, rows R (K and V have L rows)
        GEMM    X O, W wo, Y A, RESIDUAL X, rows R
        LAYERNORM A -> N, rows R
        STORE   N -> spill + c R H, R rows
    for each chunk c:
        LOAD    spill + c R H -> N, R rows
        GEMM    X N, W w1, Y F, GELU, rows R
        GEMM    X F, W w2, Y Z, RESIDUAL N, rows R
        LAYERNORM Z -> Y, rows R
        STORE   Y -> y + c R H, R rows
    END

Reusing scratchpad space and spill memory needs no waits in the program,
because a step is held while an older step still reads or writes the same
bytes, and a LOAD of memory that an earlier STORE writes sees the stored
data. The spill area must not be the layer's input, so that a retry from
the last BOUNDARY reads the same input again.

In a build with ``SPAD_DEPTH`` below 2,048, every tensor's range, from its
address to the end of its last row, must lie within the built rows of one
group (``64 * SPAD_DEPTH`` bytes from the group's base), or the step is
rejected with ``NO_FIT``. Chunks of fewer rows are the usual way to fit a
layer into such a build.

Keys and values that do not fit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

K and V of all ``L`` tokens may not fit beside a chunk's tensors. In the
largest layer (512 tokens, hidden 1,024) each takes 512 KiB, and in a build
with ``SPAD_DEPTH`` below 2,048 a tensor of more than one group's built rows
cannot be placed at all. The program then stores K and V to memory as it
computes them and loads the columns of one head at a time.

A 2-D LOAD of ``L`` rows of ``dh`` bytes, with memory stride ``H`` and
scratchpad stride ``dh``, places a head's keys in a compact buffer. QK takes
one pitch for Q and K, and AV one for V and O, so the head's queries and
attention output are compact as well. The chunk's queries are stored after
their projection and loaded a head at a time. Each head's output is stored
into its columns of an attention tensor in memory, which the chunk loads
back as whole rows before the output projection::

    for each chunk c:
        LOAD    x + c R H -> X, R rows
        GEMM    X, W wk, Y Kc, rows R
        STORE   Kc -> k + c R H, R rows
        GEMM    X, W wv, Y Vc, rows R
        STORE   Vc -> v + c R H, R rows
    for each chunk c:
        LOAD    x + c R H -> X, R rows
        GEMM    X, W wq, Y Q, rows R
        STORE   Q -> q + c R H, R rows
        for each head h:
            LOAD    k + h dh -> Kh, L rows of dh bytes, strides H and dh
            LOAD    v + h dh -> Vh, L rows of dh bytes, strides H and dh
            LOAD    q + c R H + h dh -> Qh, R rows of dh bytes, strides H and dh
            QK      Q Qh, K Kh, S, pitches dh and L, rows R
            SOFTMAX S -> P in place, rows R
            AV      P, V Vh, O Oh, pitches L and dh, rows R
            STORE   Oh -> a + c R H + h dh, R rows of dh bytes, strides H and dh
        LOAD    a + c R H -> A, R rows
        GEMM    X A, W wo, Y Z, RESIDUAL X, rows R
        LAYERNORM Z -> N, rows R
        STORE   N -> spill + c R H, R rows
    the feed-forward half of every chunk, as above

LOAD and STORE move whole 32-byte units. When ``dh`` is not a multiple of
32, heads are therefore moved in groups of ``32 / gcd(dh, 32)`` heads (two
heads of 48 bytes, four of 24), whose columns start and end on a 32-byte
boundary. Each head of a group is addressed at its offset in the compact
buffers, and the group's output is stored once all its AV steps have
written their columns.

Two sets of head buffers, used in turn, let the next head's loads run while
the current head computes. The block holds a LOAD only until the older
steps that read its buffer have finished. In a smaller build a head's K and
V buffers (``L`` rows of ``dh`` bytes) must each lie within one group.

Preparing weights
-----------------

Each GEMM's weight matrix ``W`` (``K x N``, int4) is packed into ``N / NUM_PE``
blocks in the order the array reads them, with the column biases after the
tiles, as given in the interface specification (Weight block). The packing
depends on ``NUM_PE`` and ``PE_MULTS`` (register ``BUILD``). The weight tag in
the GEMM instruction and the block index form each block's tag, so a block
fetched from a wrong address is caught even when its CRC is valid.
The number of blocks per sub-stage trades prefetch depth against the wait for
the first block. One or two blocks per sub-stage keep the array busy for
``L`` of 32 and more. At ``L`` of 16 a GEMM waits for its weights at any
setting, and two blocks per sub-stage keep the array busiest (81.6% of GEMM
cycles, against 78.9% at one, 71.4% at four and 69.5% at seven, for ``K`` of
1,024, measured by ``make test`` in ``top_perf_tokens16``).

Handling faults
---------------

Faults that the block can recover from are retried without software. A job
that still fails retires with ``FAILED`` and its first fault in the record.
Software reads ``FAULT_COUNT`` and the fault log for every fault, including
corrected and secondary ones. After ``ENGINE_FAULT`` the engine is halted.
``STATUS.HALTED`` can be set while the faulted job still drains (see the
interface specification, Registers), so software that sees it first waits
until ``STATUS.BUSY`` clears and then reads ``LAST_STATUS``. It then writes
``CTRL.ENGINE_RESET``, waits until ``STATUS.RESETTING`` clears and resubmits
the jobs it still needs. The reset may log secondary faults of the work it
aborted, and these leave the engine running. If ``STATUS.HALTED`` is still
set once ``RESETTING`` has cleared, the reset's own sweep failed, and the
fault log holds its ``RESET_FAULT``.
