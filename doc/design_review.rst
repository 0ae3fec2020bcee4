Design review
=============

The design was reviewed before the RTL was written, by reviewers who had no
part in it and who worked from the requirements and the design description
alone. They worked concrete cases through the design and recomputed its
budgets. Each finding below is one case that failed on the design as written.
A second review added the cases R-01 to R-06, a review of the overlapped
step start, the weight prefetch ahead of dispatch and spills added DR-15 to
DR-19, and a review of the scratchpad ports with request buffers and a
registered ready added DR-20 and DR-21. Every finding was fixed in the design description before the RTL of
the design, or of the change it was found in, was written, or in the
specification where the description left the behaviour open.

The last column names the test or run that covers the fix. The tests are
registered under ``make test``.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - The softmax maximum is taken over masked keys and keys past the
       sequence length. With live scores 0 and -16 and a padding key at 100,
       every live key looks up an exponential of zero, the sum is zero and
       the reciprocal is undefined.
     - high
     - Masked keys and keys past the sequence length are forced to the
       minimum score before the maximum, and their probability is zero. The
       largest live key always adds the table's top entry.
     - ``model_selftest`` checks the rule in the reference model,
       ``softmax_keys`` and ``softmax_equal`` in the softmax unit, and
       ``top_softmax_edges`` and ``top_softmax_accuracy`` at the top level.
   * - DR-02
     - A STORE to memory and a later LOAD of the same memory have disjoint
       scratchpad ranges, so the LOAD reads stale memory. The next job, or
       software after the done interrupt, can also read a job's output before
       it lands.
     - high
     - The scoreboard holds the memory ranges of LOAD and STORE. A STORE
       completes at its last write response. END waits for every write
       response before the completion record is written.
     - ``top_store_load``, ``cmdproc_random``, ``top_late_slverr``
   * - DR-03
     - SRAM never written since power-up holds random check bits, so reads
       and sub-word writes find double-bit errors, and the scrubber would
       fail every job.
     - high
     - An initialization sweep writes every bank, the parameter store and the
       partial-sum banks after ``rst_n`` and after each engine reset, before
       the first descriptor fetch. A double-bit error found by the scrubber is
       logged and aborts nothing. Rows and keys past the sequence length are
       read as zeros.
     - ``top_reset_random``, ``spad_sweep``, ``spad_scrub``,
       ``requant_reset``, ``array_random_*``
   * - DR-04
     - Head size 8 puts two heads in one 16-lane chunk, so every score mixes
       heads. Head size 20 starts a head in mid-word, across a 32-byte line.
     - high
     - Requests are windows at any 8-byte boundary, the stream and tile loader
       shift by 4 bytes, and lanes past the head size are zero in both
       operands. Narrow output slices use the sub-word read-modify-write.
     - ``array_random_*`` and ``array_extremes_*`` (QK and AV with shifted
       slices and clipped lanes), ``requant_arith`` (shifted destinations),
       ``spad_random``, and at the top level ``top_attn_random``,
       ``top_attn_heads4`` and ``top_attn_heads36``.
   * - DR-05
     - With hidden 64, sequence 8 and short memory latency, a later weight
       block overwrites the biases of a block whose last bank is still being
       drained. The CRC passed, so the wrong bias is silent.
     - high
     - The tile loader reads the biases with the first tile of each pass and
       hands them to the partial-sum bank's context. The requantizer never
       reads a weight half.
     - ``top_bias_latch``, ``array_pending_bias_*``
   * - DR-06
     - The write gate is never reopened, so a retry's STOREs hang, and the
       failed job's completion record is gated too.
     - high
     - The gate is per attempt. It closes when the fault is posted and reopens
       at the restart or the retirement. The completion record is never
       gated.
     - ``top_slverr_read``, ``top_ecc_double``, ``ctrl_errors``,
       ``dma_poison_*``
   * - DR-07
     - After a response time-out, an engine reset waits for a response that
       never comes, or a late response on a reused ID is taken as the next
       job's data.
     - high
     - Outstanding counts per ID survive the engine reset. A timed-out
       transaction is orphaned, its late response accepted and dropped, and
       its ID is not reused until the response has arrived.
     - ``dma_timeout_*``, ``top_axi_timeout``
   * - DR-08
     - A descriptor prefetched during a job charges its fetch error to the
       running job, and END does not wait for data write responses, so a late
       SLVERR lands after the job reported OK.
     - high
     - A descriptor is fetched only after the previous job retires. END waits
       for every write response, and faults during a retirement are logged as
       secondary.
     - ``top_late_slverr``, ``ctrl_ring``, ``ctrl_errors``
   * - DR-09
     - With ``SPAD_DEPTH`` 256 a weight half is 16 KiB, which a hidden-1,024
       block overruns, and the parameter store shrinks below gamma and beta.
     - high
     - The parameter store is 16 KiB in every build. A step that does not fit
       the build is rejected at decode with ``NO_FIT`` and no retry.
     - ``top_d256_nofit``, ``cmdproc_small_faults``
   * - DR-10
     - 16 write bursts in flight at 200 cycles of latency give 62% of the
       port, so stores run slow.
     - medium
     - 32 write bursts in flight, like reads.
     - ``dma_outstanding_*`` (32 reached, never exceeded, one beat per cycle
       at 200 cycles)
   * - DR-11
     - Start-up is three latencies in series plus input, about 1,450 cycles,
       and a first sub-stage of many blocks holds the array for thousands of
       cycles.
     - medium
     - Each block is usable as soon as its own CRC passes. The budget is
       revised to 1,450 cycles.
     - ``dma_weight_*``, ``cmdproc_perf``, ``top_perf_layer``
   * - DR-12
     - Softmax and layer norm with two rows in flight take about 9 cycles per
       64-key row, so attention times V waits for softmax.
     - medium
     - Both units are a pipeline of passes with a row buffer each and a
       pipelined reciprocal or inverse square root, at a stated rate.
     - ``softmax_throughput`` (softmax), ``ln_throughput`` (layer norm),
       ``top_attn_cycles`` (attention at the top level).
   * - DR-13
     - At 16 tokens, headers and biases push weight traffic above the port,
       and Q and K in one group make the stream and the tile loader share
       banks.
     - medium
     - The claim is restated with the overhead. Weight traffic is 512 bytes
       per cycle divided by ``L``, plus about 1% for headers and biases at
       ``K`` of 1,024, so at 16 tokens it exceeds the port and the array
       misses the 85% target, and from 32 tokens up it hides behind
       compute. Programs place the stream source, the stationary operand and
       the destination in different groups.
     - ``top_perf_tokens16`` (fails, a known issue), ``top_perf_tokens32``
       and ``top_perf_layer`` measure the busy fraction at 16, 32 and 64
       tokens.
   * - DR-14
     - A 32-lane requantizer costs as many partial-product bits as the array
       while busy an eighth of the time, and its rounding shift has no stage.
     - medium
     - ``NUM_PE/2`` lanes drain a row in two cycles, the multiply is 32 x 32
       in three stages, and rounding and saturation have a stage of their
       own.
     - ``requant_arith``, ``make synth``
   * - R-01
     - With hidden 64 and sequence 64, the first tile of pass 2 is preloaded
       while bank 0 still drains, and its biases enter bank 0's latch, so the
       last rows of pass 0 get the wrong biases.
     - high
     - Preloaded biases wait in the array with the shadow tile and enter a
       bank's context only when the array takes the released bank.
     - ``array_pending_bias_*``, ``top_bias_latch``
   * - R-02
     - An engine reset cuts off an orphaned write burst after three of eight
       beats, and the next write's data is taken as the old burst's beats.
     - high
     - The W channel and the beats of issued bursts are outside the engine
       reset, and no write address is issued until every orphaned burst has
       sent its last beat.
     - ``dma_timeout_*``, ``dma_reset_*``
   * - R-03
     - After an engine reset the interrupted job is fetched again and retires
       twice, or never retires.
     - high
     - An engine reset or an engine-fatal fault retires the running job once
       with its status in the registers, and the head advances. Head and tail
       survive the engine reset.
     - ``top_engine_reset``, ``top_axi_timeout``, ``ctrl_errors``,
       ``ctrl_reset``
   * - R-04
     - A sub-word write to a word with a double-bit error either hides the
       error or leaves the word bad, so every retry fails.
     - high
     - The read half raises the job-fatal event and the word is still
       written, with zeros in the bytes not written and valid check bits, so
       the retry finds it clean.
     - ``spad_random`` (double-bit flips under partial writes),
       ``top_subword_rewrite``.
   * - R-05
     - A head of 36 dimensions starts 4 bytes into a word, so 32 dimensions
       span five words, more than a 32-byte window.
     - high
     - The tile loader reads 64-byte windows for V, and the requantizer
       writes each output row as one 64-byte window with byte strobes.
     - ``array_random_*`` (AV with shifted slices), ``requant_arith``,
       ``top_attn_heads36``.
   * - R-06
     - Program prefetch reads past END into memory that answers DECERR, so a
       correct job always fails.
     - high
     - The descriptor carries the program length, nothing past it is fetched,
       and END waits until no program fetch is outstanding.
     - ``top_end_decerr``
   * - DR-15
     - A stream read finds a double-bit error and the drain starts. The last
       two read bursts return SLVERR on their last beats one cycle apart, the
       DMA hands over the first and holds the second, and its outstanding
       count reaches zero, so the drain ends. The held SLVERR is then taken
       as a fault of the retry, which had none, and aborts it.
     - high
     - A unit holds every event until the error manager takes it and keeps
       ``idle`` low meanwhile. A drain ends only when no unit holds an event
       and every fault taken has been logged, so every event of the drained
       attempt is logged as secondary with that attempt's number.
     - ``ctrl_drain``, ``ctrl_events``, ``top_drain_events``,
       ``top_slverr_drain``
   * - DR-16
     - Hidden 192 with 16 heads writes 12-byte head slices, so some output
       words are reached only by sub-word writes. A double-bit error in such
       a word fails the job, and every retry's first sub-word write meets it
       again.
     - high
     - Before a retry the drain rewrites every word whose double-bit error
       the attempt reported with zero and valid check bits. More than eight
       such words, or a dropped fault, retire the job ``FAILED``.
     - ``ctrl_drain``, ``top_error_rewrite``, ``top_subword_rewrite``,
       ``top_subword_heads``
   * - DR-17
     - A read error on job N+1's descriptor was retried from the checkpoint,
       which still pointed into job N's program, so job N's program ran again
       and wrote a success record into job N+1's slot.
     - high
     - A descriptor or mask read error is retried by fetching the same slot
       again, as an attempt of that slot's job, and the checkpoint is set to
       instruction 0 only when a descriptor has been accepted.
     - ``ctrl_drain``, ``top_fetch_retry``, ``top_fetch_fail``
   * - DR-18
     - With the weight prefetch free to run ahead, the first two sub-stages
       compete with the job's input load, which lands 500 to 2,100 cycles
       late.
     - medium
     - The DMA issues read bursts of LOAD commands ahead of weight bursts.
     - ``dma_load_priority_s1`` to ``dma_load_priority_s3``
   * - DR-19
     - A spill buffer reused by the next chunk waited for the STORE's last
       write response although its data had left the scratchpad, which
       idles the array for about 3,200 cycles at sequence 512.
     - medium
     - A STORE releases its scratchpad range when its last beat has been read
       from the scratchpad. Its memory range, BOUNDARY and END still wait for
       the last write response.
     - ``dma_store_release_s1`` to ``dma_store_release_s3``,
       ``cmdproc_window``, ``top_sched_spill``
   * - DR-20
     - The tile loader's whole-group reads of block j hold off the DMA's
       writes of block j+1 in the same weight half, so the last bias beats
       of block j+1 still wait in the ``dmaw`` buffer when its CRC passes.
       The block is marked readable, the loader's read of its biases is
       granted ahead of the buffered writes and returns the previous
       sub-stage's words with valid check bits, and the job retires ``OK``
       with wrong outputs.
     - high
     - A block becomes readable only after its CRC and tag check and the
       scratchpad's acknowledgement of its last write. The DMA counts its
       unacknowledged writes and is idle only at zero. A checker assertion
       fails when a tile read meets a word with an unacknowledged write.
     - ``top_weight_blocks``, ``top_d256_weight_blocks`` and
       ``top_weight_block_acks`` at the top level, ``dma_weight_wack_*`` in
       the DMA, and the assertion ``a_tile_read_after_write`` of the
       scratchpad's checker in every test that contains the scratchpad.
   * - DR-21
     - An engine reset is requested while a port holds a buffered read of a
       word with a double-bit error. The read still completes, and its
       event reaches the error manager during the reset and is taken as a
       fault of the reset, so the reset ends in an engine-fatal halt. The
       reset could also drop a buffered request or a held event.
     - medium
     - The engine reset waits until every port buffer is empty and no
       source holds an event. Events of the aborted attempt are secondary,
       and only a fault of the reset's own sweep is engine-fatal. The drain
       before a retry waits for the same condition.
     - ``top_engine_reset_read``, ``top_engine_reset_attention`` and
       ``top_abort_read`` at the top level, and ``ctrl_reset_wait`` in the
       error manager.
