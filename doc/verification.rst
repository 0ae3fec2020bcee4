Verification plan
=================

Simancas-NPU is verified by self-checking simulations on Verilator with
assertions enabled and a random initial state. Each unit has its own
testbench, and the whole block runs under a C++ harness that plays the host
and the memory. Expected values come from the C++ reference model or from an
implementation of the specification written independently of the RTL. A test
passes only when its binary exits 0 with ``PASS <test>`` as its last line.
Handshakes, FIFOs and invariants are held by concurrent assertions in
SystemVerilog checkers bound to the units (``rtl/checkers/``), and every
checker is active in every test that contains its unit.

Tests are registered in ``dv/<unit>/test.mk`` and run by ``make test``. A
test that fails on the design as it stands is listed in
``dv/known_failures.txt`` and stays in the suite.

Testbenches
-----------

================  ====================  ===========================================
testbench         top module            tests
================  ====================  ===========================================
array             ``smn_array``         ``array_<scenario>_<size>`` over nine
                                        sizes, ``array_bim_mult``
command           ``smn_cmdproc``       ``cmdproc_*`` on the default, smallest and
processor                               a wide build
control           ``smn_ctrl_tb``       ``ctrl_*`` (registers, command queue and
                                        error manager together)
DMA               ``smn_dma``           ``dma_<scenario>_s<seed>``, three seeds
scratchpad        ``smn_spad_tb``       ``spad_*`` at depths 2,048 and 256,
                                        ``spad_ram`` for the RAM wrappers
accumulator and   ``smn_requant_tb``    ``requant_*``
requantizer
softmax           ``smn_softmax``       ``softmax_*``
layer norm        ``smn_layernorm``     ``ln_*``
model             ``smn_model_shell``   ``model_selftest``, ``axi_mem_selftest``
top level         ``smn_npu_top``       ``top_*`` on the default build,
                                        ``top_d256_*`` on the smallest and
                                        ``top_<build>_layer_random`` on the others
================  ====================  ===========================================

Features and tests
------------------

========================================  =================================================
feature                                   tests
========================================  =================================================
GEMM in every mode, bias, requantization  ``top_gemm_random``, ``top_gemm_random_seed2``,
and GELU                                  ``top_gemm_boundary``, ``top_d256_gemm_boundary``,
                                          ``top_bias_latch``, ``array_random_*``,
                                          ``array_extremes_*``, ``array_pending_bias_*``,
                                          ``array_bim_mult``,
                                          ``requant_arith``, ``requant_traffic``,
                                          ``requant_pe8``, ``requant_pe16``
array throughput                          ``array_throughput_*``, ``top_perf_layer``,
                                          ``top_perf_layer_shared``,
                                          ``top_perf_tokens16``, ``top_perf_tokens32``
attention (QK, AV) and head offsets       ``top_qk_av_random``, ``top_attn_random``,
                                          ``top_attn_heads4``, ``top_attn_heads36``,
                                          ``top_attn_odd_length``, ``top_av_unsigned``,
                                          ``top_attn_cycles``, ``top_subword_heads``,
                                          ``top_d256_qk_av_random``,
                                          ``top_d256_attn_random``
softmax                                   ``softmax_rows``, ``softmax_keys``,
                                          ``softmax_equal``, ``softmax_stall``,
                                          ``softmax_throughput``, ``softmax_recip``,
                                          ``top_softmax_edges``, ``top_softmax_accuracy``
layer norm                                ``ln_hidden``, ``ln_extremes``, ``ln_random``,
                                          ``ln_inplace``, ``ln_backtoback``, ``ln_stalls``,
                                          ``ln_throughput``, ``ln_isqrt``, ``ln_ties``,
                                          ``top_layernorm_random``,
                                          ``top_layernorm_accuracy``,
                                          ``top_layernorm_ties``
whole layers and spills                   ``top_layer_target``, ``top_layer_random``,
                                          ``top_layer_boundary``, ``top_rows_chunked``,
                                          ``top_d256_layer_random``,
                                          ``top_d256_rows_chunked``,
                                          ``top_pe16_m16_d1024_layer_random``,
                                          ``top_pe8_m32_d512_layer_random``,
                                          ``top_pe32_m8_d2048_layer_random``
bytes outside a job's outputs             ``top_collateral_layer``,
                                          ``top_collateral_heads``,
                                          ``top_collateral_spill``
LOAD, STORE and memory-port rules         ``dma_load_*``, ``dma_store_*``,
                                          ``dma_load_stream_*``, ``dma_store_stream_*``,
                                          ``dma_outstanding_*``, ``dma_load_priority_*``,
                                          ``dma_store_release_*``, ``dma_load_wack_*``,
                                          ``top_store_load``, ``top_copy_range``
weight blocks, CRC and tag                ``dma_weight_*``, ``top_crc_mismatch``,
                                          ``top_ecc_prefetch``, ``top_crc_last_block``,
                                          ``top_tag_last_block``
tile reads of a block while the next      ``top_weight_blocks``,
block of its half is written              ``top_weight_block_acks``,
                                          ``top_d256_weight_blocks``
step window and ordering                  ``cmdproc_directed``, ``cmdproc_random``,
                                          ``cmdproc_dispatch``, ``cmdproc_window``,
                                          ``cmdproc_perf``, ``cmdproc_small_random``,
                                          ``cmdproc_wide_random``, ``top_sched_spill``,
                                          ``top_sched_waw``, ``top_sched_full``,
                                          ``top_load_overlap``
instruction checks                        ``cmdproc_errors``, ``cmdproc_small_errors``,
                                          ``cmdproc_wide_errors``, ``top_nofit``,
                                          ``top_malformed``, ``top_d256_nofit``,
                                          ``top_d256_malformed``, ``top_attn_nofit``
registers, ring and interrupts            ``ctrl_regs``, ``ctrl_ring``, ``ctrl_desc``,
                                          ``ctrl_random``, ``top_ring_control``,
                                          ``top_coalescing``, ``top_ring_tail_fetch``,
                                          ``top_ring_tail_running``,
                                          ``top_ring_tail_retire``,
                                          ``top_ring_size_write``
scratchpad arbitration, ECC and scrub     ``spad_random*``, ``spad_contention*``,
                                          ``spad_sweep*``, ``spad_stream*``,
                                          ``spad_scrub*``, ``spad_events*``,
                                          ``spad_erw*``, ``spad_ram``
group boundaries                          ``top_attn_group_cross``,
                                          ``top_layer_boundary``,
                                          ``top_attn_random_seed4``
double-bit errors and error rewrite       ``top_ecc_double``, ``top_error_rewrite``,
                                          ``top_subword_rewrite``, ``top_recovery_ecc``,
                                          ``top_drain_events_ecc``, ``spad_erw``
ECC errors in a word that a head slice    ``top_subword_shared``,
shares with other bytes                   ``top_subword_shared_single``
AXI errors and time-outs                  ``dma_errors_*``, ``dma_timeout_*``,
                                          ``dma_timeout_edge_*``, ``dma_poison_*``,
                                          ``top_slverr_read``, ``top_late_slverr``,
                                          ``top_slverr_drain``, ``top_axi_timeout``,
                                          ``top_end_decerr``, ``top_record_err``,
                                          ``top_record_timeout``,
                                          ``top_record_timeout_late``,
                                          ``top_record_timeout_wready``,
                                          ``top_record_orphan_reset``,
                                          ``top_fetch_orphan_reset``,
                                          ``top_fetch_orphan_abort``
retry and recovery                        ``top_recovery``, ``top_retry_exhaust``,
                                          ``top_layer_boundary_retry``, ``top_late_end``,
                                          ``top_late_boundary``, ``top_late_qk_end``,
                                          ``top_late_qk_boundary``,
                                          ``top_late_softmax_end``,
                                          ``top_late_softmax_boundary``,
                                          ``top_d256_late_end``,
                                          ``top_d256_late_boundary``
descriptor and mask fetch errors          ``top_fetch_retry``, ``top_fetch_fail``,
                                          ``top_fetch_abort``, ``top_fetch_watchdog``,
                                          ``top_engine_reset_fetch``
events, drain and fault accounting        ``ctrl_events``, ``ctrl_drain``,
                                          ``ctrl_random_events``, ``ctrl_errors``,
                                          ``dma_events_*``, ``top_drain_events``,
                                          ``top_fault_accounting``,
                                          ``top_fault_accounting_rows``,
                                          ``top_fault_accounting_withdrawn``,
                                          ``top_abort_read``,
                                          ``top_psum_drop_phases``,
                                          ``top_queue_full_slverr``, ``cmdproc_faults``,
                                          ``cmdproc_small_faults``, ``requant_parity``,
                                          ``requant_parity_pair``
watchdog, abort and resets                ``top_watchdog``, ``top_abort``,
                                          ``top_engine_reset``,
                                          ``top_engine_reset_midjob``,
                                          ``top_rst_n_midjob``, ``top_reset_random``,
                                          ``top_engine_reset_read``,
                                          ``top_rst_n_attention``,
                                          ``top_engine_reset_attention``,
                                          ``top_reset_traffic``,
                                          ``top_engine_reset_fetch``,
                                          ``top_engine_reset_first_cycle``,
                                          ``top_engine_reset_queued``,
                                          ``top_rst_n_one_cycle``, ``ctrl_reset``,
                                          ``ctrl_withdraw_record``,
                                          ``ctrl_withdraw_fetch``,
                                          ``cmdproc_abort``, ``cmdproc_small_abort``,
                                          ``cmdproc_reset``, ``array_abort_*``,
                                          ``spad_reset*``,
                                          ``cmdproc_start_abort``, ``cmdproc_end_abort``,
                                          ``dma_reset_*``, ``softmax_abort``,
                                          ``softmax_reset``, ``ln_abort``, ``ln_reset``,
                                          ``requant_abort``, ``requant_reset``
poisoned reads                            ``softmax_poison``, ``ln_poison``,
                                          ``requant_poison``, ``dma_poison_*``
reference model                           ``model_selftest``, ``axi_mem_selftest``
========================================  =================================================

The ``top_collateral_*`` tests load random bytes into every activation byte
and the parameter store, run whole layers, sparse heads of 12 and 36 bytes at
4-byte offsets and chunked layers with spills, and then read every activation
byte back with a STORE. Every byte a step writes must hold the model's value
and every other byte of the scratchpad, the parameter store and memory its
old value, the pad up to the row pitch of every output included.

Scratchpad requests
-------------------

The top-level builds bind a grant monitor (``smn_grant_trace`` in
``dv/top/``) to ``smn_npu_top`` beside the checkers. With ``+grant_trace`` it
hands the harness every handshake, read response and write acknowledgement
of the nine scratchpad ports, every transfer of the register and memory
ports, and every change of ``engine_rst_n``, ``engine_abort``, the engine
reset request and ``sweep_done``. The harness pairs each response with the
oldest read of its port that has not returned, so it knows for every
accepted read when it returned and whether it was poisoned. A double-bit
error planted by a bit flip counts as found by a read accepted after the
flip and before the first write to that word. A test that needs the
monitor fails when it has sent nothing.

The tests of the table below check these rules of the scratchpad ports.

* Every accepted read returns exactly once, with poison exactly when it
  found a planted error, and none is still out when ``engine_rst_n`` falls.
* Every read that found a planted error is logged as ``ECC_DOUBLE`` with its
  requester's unit, once for each such read, whether it was accepted before
  or after the abort, and no planted word is logged otherwise.
* A tile read of a weight block is accepted only after the acknowledgement
  of every DMA write to its words.

====================================  =======================================================
test                                  stimulus and checks
====================================  =======================================================
``top_weight_blocks``                 Eight GEMMs of two sub-stages with two to six blocks
                                      each, over four memory paces. The weight bursts are
                                      held, and block ``j+1`` is let go when the tile loader
                                      starts on block ``j``. Outputs match the
                                      model, and every GEMM must have a tile read of block
                                      ``j`` within four cycles of a DMA write of block
                                      ``j+1`` of the same half. A 64-byte tile read takes
                                      every bank of its row, so where a request is accepted
                                      only with its grant it never shares a cycle with a
                                      write to its half.
``top_d256_weight_blocks``            The same on the smallest build, whose 32-byte tile
                                      reads must share a cycle with such a write.
``top_weight_block_acks``             As ``top_weight_blocks``, and every tile read comes
                                      after the acknowledgement of the writes to its words.
``top_engine_reset_read``             A double-bit error in an X word and an engine reset
                                      written at ten placements from eight rows ahead of
                                      the word's read to five cycles after it. The reset
                                      ends without ``HALTED`` or an engine fault, the word
                                      is accounted for, and the next job matches the model.
                                      At least two resets must meet the read in flight.
``top_abort_read``                    The same with ``ABORT`` and two words in consecutive
                                      rows.
``top_rst_n_attention``               A layer with attention is reset by ``rst_n`` once the
                                      round's port (softmax, tile loader, layer norm,
                                      requantizer writes, DMA writes, stream) and three
                                      others (one for the layer norm) were served in the last
                                      16 cycles. Every ready and valid is low during the
                                      reset, and a register read and a doorbell are accepted
                                      in the first cycle after it. The next layer matches the
                                      model and the direct computation.
``top_engine_reset_attention``        As ``top_rst_n_attention`` with the engine reset. No
                                      memory address is presented from the abort to the end
                                      of the reset and no memory transfer is accepted while
                                      ``engine_rst_n`` is low. STATUS is polled through the
                                      reset, and a doorbell is accepted in the first cycle in
                                      which STATUS shows the reset done, which the polls
                                      before and after must confirm.
``top_fault_accounting``,             Also check every accepted read against the log with
``top_fault_accounting_rows``         the rules above.
``top_fault_accounting_withdrawn``    The same for a softmax beside an AV whose merged
                                      output words hold the banks of the score reads. At
                                      least one of eight jobs must have the second read of
                                      the planted block accepted before the abort and
                                      granted after it (four cycles before its data
                                      returns), and that read's word is logged as a
                                      secondary ``ECC_DOUBLE`` fault of the drained attempt.
====================================  =======================================================

Resets and weight faults
------------------------

The block has two resets, ``rst_n`` and the engine reset that a write to
``CTRL.ENGINE_RESET`` requests. Each is tested alone, in mid-traffic and with
an access in the first cycle after it ends. For the register port an engine
reset ends in the first cycle in which ``STATUS`` shows ``RESETTING`` clear
and ``SWEEP_DONE`` set. The tests take that cycle from the grant monitor's
records of ``engine_rst_n`` and ``sweep_done`` and confirm it with ``STATUS``
polls on both sides of it.

============ ================================ =============================== =================================
reset        alone                            in mid-traffic                  first cycle after it
============ ================================ =============================== =================================
``rst_n``    ``top_reset_traffic`` (at        ``top_reset_traffic``,          register read and write:
             power-on)                        ``top_rst_n_midjob``,           ``top_reset_traffic``,
                                              ``top_rst_n_attention``,        ``top_rst_n_midjob``,
                                              ``top_rst_n_one_cycle``         ``top_rst_n_one_cycle``;
                                                                              ``STATUS`` read and doorbell:
                                                                              ``top_rst_n_attention``
engine reset ``top_engine_reset_first_cycle`` ``top_engine_reset``,           ``STATUS`` read and doorbell:
             (no job active)                  ``top_engine_reset_midjob``,    ``top_engine_reset_attention``,
                                              ``top_engine_reset_read``,      ``top_engine_reset_first_cycle``;
                                              ``top_engine_reset_attention``, ``ENGINE_RESET`` write and an
                                              ``top_engine_reset_fetch``      orphan's read response:
                                                                              ``top_engine_reset_first_cycle``
============ ================================ =============================== =================================

No test presents a memory response in the first cycle after ``rst_n``.
``rst_n`` clears every orphan, so no transaction can be outstanding then, and
the specification does not allow the memory such a response.

===================================  ==========================================================
test                                 stimulus and checks
===================================  ==========================================================
``top_engine_reset_fetch``           The descriptor read of a job, and in other rounds its mask
                                     read, is held for a few hundred cycles and answered with
                                     OKAY or SLVERR while an engine reset written during the
                                     hold waits for it. The engine must not be reset before the
                                     response, the job must read nothing more, write nothing
                                     and retire ``ENGINE_RESET`` with the head advanced and the
                                     tag of its descriptor, or zero when the descriptor came
                                     with an error. An error is logged once, secondary, with
                                     the DMA, attempt 1 and its burst address. The job queued
                                     behind runs after the sweep and matches the model.
``top_crc_last_block``,              A GEMM of eight weight blocks, three a sub-stage, has a
``top_tag_last_block``               CRC mismatch, or a tag or length mismatch, in the last
                                     block of its second sub-stage or in its last block. That
                                     block's bursts and those of a LOAD after the GEMM are held
                                     until the tile loader is at work, and in every round
                                     weight writes must still wait for their acknowledgement
                                     when the block's last beat arrives. The fault is logged
                                     once with the DMA and the block's address within 2,000
                                     cycles of that beat, the port is quiet within 2,000
                                     cycles of the log entry, and the retry and the next job
                                     match the model.
``top_engine_reset_first_cycle``     Two engine resets with no job active, the second written
                                     in the first cycle after the first ends, which must start
                                     a new reset. A doorbell and a ``STATUS`` read in the
                                     first cycle after the second, and the job finds the
                                     scratchpad swept. Then a read is orphaned by its time-out
                                     and its response presented in the first cycle after the
                                     engine reset of the halted engine, beside a doorbell. It
                                     must be accepted in that cycle and dropped, no read may go
                                     out on its ID before its last beat, and the next job
                                     matches the model.
``top_engine_reset_queued``          Jobs that wait in the ring while an engine reset takes
                                     effect, with ``ENABLE`` set by the reset's own write or
                                     rung in right behind it, are not fetched before the
                                     sweep ends and then run. With the reset written 2 to 30
                                     cycles after a doorbell, the job is retired
                                     ``ENGINE_RESET`` exactly when its descriptor was read
                                     before the reset ended, and one reset retires one job at
                                     most. Every job that runs matches the model.
``top_rst_n_one_cycle``              ``rst_n`` low for one edge amid the reads and writes of
                                     two GEMMs, and then while an engine reset waits for a held
                                     read. Every ready and valid is low in the cycle it falls.
                                     A ``STATUS`` read and a ``RING_SIZE`` write are accepted
                                     in the first cycle after it, every register holds its
                                     reset value, the memory port stays idle without a ring,
                                     and the next job matches the model.
===================================  ==========================================================

A checker property that compares a signal with its value in the cycle before
must not take the state before a reset for the cause of what it sees in the
first cycle after it, because ``rst_n`` may last a single cycle (and in the
command queue's checker the engine reset counts as well). Where the
antecedent is an event that the reset itself can cause (a fall of
``job_active``, a move of the ring head), the property skips that cycle.
Where it is a flag that the reset clears (``hold_valid_reg``, a retirement,
a write acknowledgement), the consequent requires that the cycle before was
out of reset, so a flag left set by a missing reset still fails. A
comparison in the consequent of ``|=>`` needs neither, since an attempt that
spans a reset is disabled.

Ring and completion records
---------------------------

The ring tests read every descriptor fetch off the memory port's read
addresses (ID 0 within the ring), so a slot that is fetched without having
been submitted fails them even where its job's outputs come out the same.
Software's reads of the records and outputs are played by clearing them in
both memories, so a job that runs again also shows in the memory image.

===================================  ==========================================================
test                                 stimulus and checks
===================================  ==========================================================
``top_ring_tail_fetch``              Jobs in slots 0 to 2 of a ring of four run, then a job is
                                     submitted in slot 3 and ``RING_TAIL`` is written with 3
                                     while its descriptor read is held. Only slot 3 is fetched,
                                     its job retires once and matches the model, and the ring
                                     is then empty with ``RING_HEAD`` and ``RING_TAIL`` at 0 and
                                     the block idle for 1,000 cycles.
``top_ring_tail_running``            The same with a LOAD read of the job in slot 3 held and a
                                     second job queued in slot 0. The second job is withdrawn
                                     and never fetched.
``top_ring_tail_retire``             The record response of the running job is held and let
                                     go at a known cycle, with a second job queued behind it.
                                     ``RING_HEAD`` reads at offsets from that response first
                                     find the cycle of the head advance. ``RING_TAIL`` is then
                                     written to withdraw the queued job, one round for each
                                     of 30 cycles from six before that cycle on.
                                     The queued job must run and retire exactly when its
                                     descriptor was read, never when the write came two or
                                     more cycles before the advance, and the ring must end
                                     empty. Writes must land at every offset from two before
                                     the advance to two after it, and both outcomes must
                                     occur. Last, ``RING_TAIL`` is written with the retiring
                                     slot in each of the seven cycles up to and including that
                                     of the head advance. The queued job is then never
                                     fetched and the ring ends empty one slot on.
``top_record_timeout``               ``AXI_TIMEOUT`` of 150 to 400 and a job whose record write
                                     gets no response, with the next job queued behind it.
                                     ``STATUS`` is read in one of the cycles from
                                     ``AXI_TIMEOUT + 1`` to ``AXI_TIMEOUT + 3`` after the
                                     record's address handshake and must show ``BUSY`` until
                                     ``+2`` and ``HALTED`` from ``+3``. The log gains exactly
                                     one entry, a secondary ``AXI_TIMEOUT`` of the DMA at the
                                     record's address, and the counters and ``LAST_STATUS``
                                     match the model, which retires the job as after a
                                     ``RECORD_ERR``. The queued job is not fetched until an
                                     engine reset has ended, within 10,000 cycles and with
                                     the orphan outstanding. Its output then lands while no
                                     record address is issued on ID 4, and once the late
                                     response is given it retires and matches the model.
``top_record_timeout_late``          Three such jobs, read at ``+1``, ``+2`` and ``+3``, with
                                     the late response given after each engine reset, which
                                     leaves ``ENABLE`` clear. The response is taken with no
                                     fault, retirement or status change before the next job
                                     is enabled.
``top_record_timeout_wready``        As ``top_record_timeout`` with ``WREADY`` held low from
                                     the record's address on. The next job issues no write
                                     address until ``WREADY`` rises and the record's data has
                                     gone.
``top_record_orphan_reset``          ``AXI_TIMEOUT`` of 150 to 400 and a job whose record write
                                     never gets its response. The job retires
                                     ``ENGINE_FAULT`` with one secondary ``AXI_TIMEOUT`` logged,
                                     and an engine reset ends with the orphan outstanding. The
                                     next job's output must land and match the model while its
                                     record waits, with no address issued on ID 4. A second
                                     engine reset must then retire that job ``ENGINE_RESET``
                                     with no record, no log entry and its record bytes still
                                     zero, advance the head and end with ``STATUS`` showing
                                     ``SWEEP_DONE`` alone. The block stays idle for 1,000
                                     cycles, takes the late response with no fault, and runs a
                                     further job that matches the model.
``top_fetch_orphan_reset``           The same with the descriptor read of the first job held
                                     for good. It times out as a primary ``AXI_TIMEOUT`` of
                                     the DMA at the slot address with tag zero, and the job
                                     retires ``ENGINE_FAULT``. After the engine reset the next
                                     job is active with no read issued on ID 0 for 2,000 to
                                     3,000 cycles. A second engine reset retires it
                                     ``ENGINE_RESET`` with tag zero, no record and no log entry,
                                     and the checks after it are those of
                                     ``top_record_orphan_reset``.
``top_fetch_orphan_abort``           As ``top_fetch_orphan_reset`` with ``ABORT`` in place of
                                     the second engine reset. The job retires ``ABORTED`` and
                                     its record, the only write address issued for it, has
                                     tag zero.
``top_ring_size_write``              A ring of six runs five jobs, ``ENABLE`` is cleared and
                                     ``RING_SIZE`` is written with 2, 3, 4 and 5 in turn. No
                                     assertion may fail, a ``RING_HEAD`` read in the cycle
                                     after the write returns zero, as does ``RING_TAIL``, and
                                     GEMM jobs from slot 0 on, round the smaller ring and back
                                     to slot 0, match the model.
===================================  ==========================================================

Invariants
----------

The three invariants of the interface specification (Errors, Fault
accounting) are held as follows.

=====================================  ==============================  ===========================
invariant                              checker assertions              tests
=====================================  ==============================  ===========================
every accepted job retires exactly     ``smn_npu_top_chk``:            every ``top_*`` test, whose
once with a status                     ``accept_after_retire``,        harness counts every
                                       ``retire_once``,                completion record, among
                                       ``done_once``,                  them ``top_abort``,
                                       ``done_has_status``,            ``top_engine_reset_midjob``,
                                       ``active_until_done``,          ``top_retry_exhaust``,
                                       ``record_when_asked``           ``top_fetch_fail``
a corrected single-bit error never     ``smn_spad_bank_chk``:          ``top_ecc_single``,
changes an output                      ``c_fix`` (cover), and the      ``top_ecc_single_random``,
                                       harness compares every output   ``spad_scrub``,
                                       with the model                  ``spad_random``
no write address of a faulted attempt  ``smn_npu_top_chk``:            ``top_recovery``,
is issued after its fault is posted    ``no_write_after_fault``,       ``top_slverr_drain``,
                                       ``rewrite_in_drain``            ``top_late_end``,
                                                                       ``top_late_boundary``
=====================================  ==============================  ===========================

Cover points
------------

The cover points below are ``cover property`` statements of the checker
``smn_cover`` (``rtl/checkers/smn_cover.sv``) and, from
``c_tile_near_fill`` on, of the grant monitor, both bound to
``smn_npu_top`` in every top-level build. Each must be hit by at least one
passing test of ``make test``. A stall is a cycle with the valid of a port
high and its ready low.

=========================  ================================================================
cover point                shows
=========================  ================================================================
``c_axi_ar_stall``         the memory holds off a read address
``c_axi_aw_stall``         the memory holds off a write address
``c_axi_w_stall``          the memory holds off write data
``c_axil_r_stall``         the host holds off read data of the register port
``c_axil_b_stall``         the host holds off a write response of the register port
``c_spad_str_stall``       the array's activation stream waits for the scratchpad
``c_spad_tld_stall``       the tile loader waits for the scratchpad
``c_spad_rqr_stall``       a residual or GELU-table read of the requantizer waits
``c_spad_rqw_stall``       an output row write of the requantizer waits
``c_spad_smx_stall``       a softmax request waits
``c_spad_lnm_stall``       a layer-norm request waits
``c_spad_dmar_stall``      a STORE read of the DMA waits
``c_spad_dmaw_stall``      a LOAD write of the DMA waits
``c_spad_erw_burst``       two error-rewrite words are accepted in consecutive cycles
``c_dma_reads_full``       32 read bursts are outstanding on the memory port
``c_dma_writes_full``      32 write bursts are outstanding on the memory port
``c_event_queue_full``     the error manager's queue is full and an event waits
``c_window_full_waiting``  all eight entries of the step window are taken and a port's
                           next step is held back by an older entry
``c_window_wraps_group``   an accepted request window on the last row of a group runs past
                           lane 7, into row 0 of the next group
``c_softmax_one_row``      a SOFTMAX step of one row starts
``c_layernorm_one_row``    a LAYERNORM step of one row starts
``c_event_cmdq``           the command queue's event is taken
``c_event_cmdproc``        the command processor's event is taken
``c_event_dma``            the DMA's event is taken
``c_event_spad``           the scratchpad's event is taken
``c_event_accum``          the accumulator's event is taken
``c_event_watchdog``       the watchdog's event is taken
``c_event_dropped``        the accumulator drops a parity fault into ``FAULT_DROPPED``
``c_corrected``            a single-bit error is corrected and counted (class 0)
``c_class_logged``         a class 1 fault is logged
``c_class_job``            a class 2 fault is logged
``c_class_job_final``      a class 3 fault is logged
``c_class_engine``         a class 4 fault is logged
``c_retry``                a job restarts from its checkpoint after a drain
``c_retries_exhausted``    a job retires ``FAILED``
``c_drain_meets_event``    a unit presents an event while the engine drains
``c_reset_midjob``         ``rst_n`` falls while a job is active
``c_engine_reset_midjob``  an engine reset is requested while a job is active
``c_abort_midjob``         a software abort is requested while a job is active
``c_tile_near_fill``       a tile read of a weight half is accepted within four cycles of a
                           DMA write to the same half
``c_reset_read_pending``   an engine reset is requested while a read that the scratchpad
                           accepted has not returned
``c_reset_poison_return``  a poisoned read returns while an engine reset waits
``c_abort_read_returns``   a read returns while the engine is aborted
``c_rst_n_spad_busy``      ``rst_n`` falls while four or more scratchpad ports were served in
                           the last 16 cycles
``c_engine_reset_busy``    an engine reset is requested while four or more scratchpad ports
                           were served in the last 16 cycles
=========================  ================================================================

The unit checkers hold further cover points, such as ``c_merge`` and
``c_group_shared`` of the scratchpad and ``queue_full`` of the error manager.
They are recorded in the same data but are not targets.

Coverage
--------

``make COVERAGE=1 test`` builds the unit tests and the default build of the
top level with line and user coverage and writes ``coverage.dat`` into each
test folder under ``build/verilator-cov/``, apart from the plain runs in
``build/verilator/``. The four sweep builds of the top level
(``UNINSTRUMENTED_MODELS`` in the Makefile) run there uninstrumented. With
their data merged in, every unit's line and branch figures and the hit cover
points were the same as without it, so their instrumentation was dropped to
save compile and run time. ``make coverage`` then merges the data of the
passing instrumented tests into ``build/coverage/merged.dat`` and reports
line and branch coverage of the shipped RTL (the sources of
``rtl/smn_npu.f``) by unit and in total. It starts no test, so CI runs
``make COVERAGE=1 lint test elab coverage`` and every test runs once.

A line point is a block or a case item of the RTL, and a branch point is
one arm of an ``if`` or a ``?:``. A continuous assignment has no line point,
so a module built only of assignments and instances (``smn_npu_top``) has
none, although a ``?:`` in an assignment has its two branch points. A place
in the source is covered when any build or instance executes it.

The target is met when the totals of line and branch points each reach 90%
and every cover point above is hit. A point that no test reaches yet is
excepted when it is listed in ``dv/known_failures.txt`` as
``cover_<label>``, and it is reported. The target fails if a test has not
run, a passing test wrote no data, a data file cannot be read, or an
exclusion matches no point. Every point left uncovered is listed with its
source line in ``build/coverage/uncovered.txt``.

Points are excluded in ``dv/coverage/exclusions.txt``, one range of lines a
line (``rtl/<file>.v:<first>-<last>``) followed by the reason. An exclusion
needs a reason that holds for the design, such as code that only an untested
build reaches, and its line numbers must follow the file when it changes.

Formal properties
-----------------

The unit contracts of the microarchitecture manual that simulation checks
least well are proved on small instances of the units that keep them. Each
proof runs on a harness in ``dv/formal/`` that instantiates the unit at the
size given below, states the unit's input contract as assumptions and the
property as assertions, and starts from reset. A proof is unbounded, by
property-directed reachability (PDR) or by k-induction, unless the table says
otherwise. Each property is also a concurrent assertion in the unit's bound
checker, which runs in every simulation that contains the unit and in the
random testbench of each harness (``make formal-sim``).

======================  ===============================================  ====================  =====================
unit                    property                                         size                  proof
======================  ===============================================  ====================  =====================
FIFO                    every entry leaves once, oldest first, and the   4 entries of 4 bits   PDR
(``smn_fifo``)          count is the number held
scratchpad arbiter      a lane is granted to one requester at most and   4 requesters,         PDR
(``smn_spad_arb``)      never while busy, and a requester is granted     4 lanes
                        exactly when none of its lanes is busy or
                        wanted by a requester that has waited longer
scratchpad grants       an eligible buffer head is granted within the    3 ports, 2 groups     k-induction with room
(``smn_spad_grant``)    derived wait of 11 cycles and a request within   of 8 banks            kept and with room
                        23 cycles of its entry into the buffer, a bank                         changing (base case
                        and the parameter store have one owner in a                            40 cycles)
                        cycle, and no grant reaches a bank that a
                        read-modify-write still holds
scratchpad event        every word of a posted entry is presented once,  2 sources of 2        PDR
queues                  oldest entry first, lower sources first within   entries of 2 lanes,
(``smn_spad_events``)   a cycle and lowest address first within an       256 rows
                        entry, an entry waiting in a queue reaches the
                        output as soon as the output is free, and
                        ``posted`` minus ``taken`` is the number of
                        entries held
error manager log       every event taken, other than class 0, is        2 sources and the     bounded, 24 cycles
(``smn_errmgr``)        logged exactly once and in order, one entry in   watchdog
                        every cycle while any is held
error manager           the write gate is closed from the cycle after a  2 sources and the     PDR
write gate              job-fatal event (class 2 or more) is taken or    watchdog
                        the watchdog fires while a job runs, until
                        ``job_restart`` or ``retire_valid``
step window             the entering step records exactly the older      8 entries, ranges of  PDR
(``smn_scoreboard``)    steps it conflicts with by the table of the      3 bits
                        step window, a step waits only on older steps,
                        and the oldest step in the window never waits
======================  ===============================================  ====================  =====================

The harnesses assume what the neighbouring units guarantee. A requester
holds its request unchanged until the port's buffer accepts it, and the
buffer never withdraws an accepted request. The step
window starts a step only while ``head_go`` is high for its port, and the
units complete the steps of a port in the order they took them, with a
STORE read before it completes. The event queues are pushed only while they
have room, every entry holds at least one word, and the port carries every
entry with a word past lane 7 of the last row. The event proof starts each
entry in row 255 of group 0, at any lane, with lanes 0 and 1 only, so that
an entry starting at lane 7 carries into row 0 of group 1. The port may also
carry an entry none of whose words wraps, which must then stay in its row.
The remaining address bits and mask bits 2 to 7 are zero. Entries in other
rows and groups, and wraps into the next row of the same group, are checked
only by the bound checker in simulation. With all eight lanes, PDR had not
decided the order of the words after 20 minutes, so the full width is also
checked only there. The error manager's events carry three class bits, one
more code bit and one address bit. The log moves entries without reading them, so
these bits are enough for a watched entry to differ from those around it.

The log proof is bounded at 24 cycles from reset, because unbounded proofs
by PDR and by k-induction did not finish within ten minutes. The log holds at
most 16 events (the output register, the bundle being emitted and four queued
bundles of up to three events) and emits one in every cycle while it holds
any, so an event is logged at most 15 cycles after it is taken. Every
occupancy of the log can be reached within six cycles of reset. The rest of
the error manager reaches the log only through ``ev_ready`` and the
sweep flag that turns an engine fault into ``RESET_FAULT``, and both
take either value within a few cycles. Twenty-four cycles therefore cover the
whole stay of an event in the log from every state the log can be in.

The grant properties are proved by k-induction twice, once with the room
of every port held high and once (``spad_grant_room``) with the room of each
port changing in any cycle, as it does in the block with the requests in
flight, the event queue entries and the error manager's ``ev_ready``. The
second job also checks the first 40 cycles from reset as its base case.
Both check the wait that the microarchitecture manual derives for the
harness (three ports that may all merge, so at most 3 + 3 x 2 + 2 = 11
cycles for a head and 23 cycles for a request from its entry into the
buffer). The induction closes on invariants asserted in the harness: the
arbiters' age orders are strict orders, buffered heads and tails keep the
request contract, a closed port holds nothing and is not ready, and for
every eligible head the cycles it has waited plus the cycles it can still
wait stay within 11. The cycles it can still wait are up to 3 while a
read-modify-write holds a bank of it or of a head ahead of it, 3 for each
read-modify-write ahead of it and 1 for each head ahead of it. The
simulation checker asserts the strict age order as well (``a_arb_age_order``).
No cover shows that a wait of 11 cycles is reached.

The job ``errmgr_watchdog`` checks that the write gate is closed in the
cycle after the watchdog fires, also while the fault-log queue is full.

The step window proof takes the presence of each entry and the release of
a STORE's ranges from the design's own state, so it does not check that
completions retire the right entry. The bound checker of the step window
keeps its own copy of the window as well and checks in simulation that no
step starts while an older step it conflicts with still holds it back.
