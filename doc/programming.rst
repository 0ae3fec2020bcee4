Programming model
=================

Software drives Simancas-NPU through its registers and a ring of job
descriptors in memory. The register offsets, fields and codes are in
``include/smn_regs.h``, and their meaning is given in the interface
specification.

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
It is split by BOUNDARY instructions into layers that can be rerun: each part
after a boundary loads its own inputs from memory and never overwrites memory
it reads. A retry after a fault restarts at the last boundary.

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

Preparing weights
-----------------

Each GEMM's weight matrix ``W`` (``K x N``, int4) is packed into ``N / NUM_PE``
blocks in the order the array reads them, as given under Weight block in the
interface specification, with the column biases after the tiles. The packing
depends on ``NUM_PE`` and ``PE_MULTS`` (register ``BUILD``). The weight tag in
the GEMM instruction and the block index form each block's tag, so a block
fetched from a wrong address is caught even when its CRC is valid.
``blocks per sub-stage`` trades prefetch depth against the wait for the first
block: one or two blocks per sub-stage is enough for ``L`` of 16 and more.

Handling faults
---------------

Faults that the block can recover from are retried without software. A job
that still fails retires with ``FAILED`` and its first fault in the record.
Software reads ``FAULT_COUNT`` and the fault log for every fault, including
corrected and secondary ones. After ``ENGINE_FAULT`` the engine is halted.
Software then writes ``CTRL.ENGINE_RESET``, waits until ``STATUS.RESETTING``
clears and resubmits the jobs it still needs.
