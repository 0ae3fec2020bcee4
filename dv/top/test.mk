# model self-test, with the float and NumPy bounds on its results
MODEL_CPP := dv/model/smn_model.cpp dv/model/smn_arith.cpp dv/model/smn_image.cpp
DV_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/top -LDFLAGS -lz

TESTS += model_selftest
model_selftest_TOP := smn_model_shell
model_selftest_RTL := dv/model/smn_model_shell.v
model_selftest_CPP := dv/model/model_test.cpp $(MODEL_CPP)
model_selftest_FLAGS := $(DV_CFLAGS)
model_selftest_POST := python3 $(CURDIR)/dv/scripts/check_nonlinear.py nonlinear_rows.txt && \
	python3 $(CURDIR)/dv/scripts/check_gemm.py model_gemm_*.txt

# memory slave against a scripted master
TESTS += axi_mem_selftest
axi_mem_selftest_MODEL := model_selftest_shell
model_selftest_shell_TOP := smn_model_shell
model_selftest_shell_RTL := dv/model/smn_model_shell.v
model_selftest_shell_CPP := dv/top/axi_mem_test.cpp
model_selftest_shell_FLAGS := $(DV_CFLAGS)

# top level, default build
TOP_CPP := dv/top/smn_top_tb.cpp dv/top/attn_cases.cpp dv/top/layer_cases.cpp $(MODEL_CPP)
TOP_CPP += dv/top/fault_cases.cpp dv/top/read_fault_cases.cpp dv/top/smn_trace.cpp
TOP_CASES := gemm_random gemm_boundary store_load late_slverr reset_random reset_traffic ecc_double \
	ecc_single crc_mismatch slverr_read nofit malformed engine_reset axi_timeout end_decerr bias_latch \
	perf_layer perf_layer_shared ring_control abort watchdog coalescing record_err retry_exhaust \
	sched_spill sched_waw sched_full
FAULT_CASES := ecc_prefetch slverr_drain rst_n_midjob engine_reset_midjob recovery late_end late_boundary \
	fetch_abort fetch_watchdog drain_events fetch_retry fetch_fail ecc_single_random load_overlap \
	fault_accounting error_rewrite late_qk_end late_qk_boundary subword_rewrite subword_heads \
	late_softmax_end late_softmax_boundary drain_events_ecc
FAULT_CASES += spill_write_error spill_read_error ecc_attention_reads fault_accounting_rows fault_accounting_withdrawn \
	unused_words ecc_words subword_shared subword_shared_single
TOP_CASES += $(FAULT_CASES)
GEMM_CHECK := python3 $(CURDIR)/dv/scripts/check_gemm.py gemm_*.txt

top_default_TOP := smn_npu_top
top_default_RTL := -f rtl/build_default.f -f rtl/smn_models.f -f rtl/smn_checkers.f dv/top/smn_grant_trace.sv
top_default_CPP := $(TOP_CPP)
top_default_FLAGS := $(DV_CFLAGS)

TESTS += $(addprefix top_,$(TOP_CASES)) top_gemm_random_seed2
$(foreach case,$(TOP_CASES),$(eval top_$(case)_MODEL := top_default))
top_gemm_random_seed2_MODEL := top_default
top_gemm_random_seed2_SEED := 2
top_gemm_random_seed2_ARGS := +case=gemm_random
top_gemm_random_POST := $(GEMM_CHECK)
top_gemm_random_seed2_POST := $(GEMM_CHECK)
top_gemm_boundary_POST := $(GEMM_CHECK)
top_bias_latch_POST := $(GEMM_CHECK)
top_perf_layer_POST := $(GEMM_CHECK)
top_perf_layer_shared_POST := $(GEMM_CHECK)
top_abort_POST := $(GEMM_CHECK)
top_watchdog_POST := $(GEMM_CHECK)
top_record_err_POST := $(GEMM_CHECK)
top_retry_exhaust_POST := $(GEMM_CHECK)

# The simulator lists no scopes, so the harness finds the RAM models by the
# names in this list. A Verilator run with +sram_scopes_write=FILE writes it
# from the scope dump, and every Verilator run compares the two.
SRAM_SCOPES := +sram_scopes=$(CURDIR)/dv/top/sram_scopes_default.txt
$(foreach test,$(addprefix top_,$(TOP_CASES)) top_gemm_random_seed2,$(eval $(test)_ARGS += $(SRAM_SCOPES)))
$(foreach case,$(FAULT_CASES),$(eval top_$(case)_ARGS += +case=$(case)))
TESTS += top_recovery_ecc
top_recovery_ecc_MODEL := top_default
top_recovery_ecc_ARGS := +case=recovery +kinds=1 +placements=64 $(SRAM_SCOPES)
# other chunkings and faulted chunks of the spill cases
TESTS += top_spill_write_error_seed2 top_spill_read_error_seed2
top_spill_write_error_seed2_MODEL := top_default
top_spill_write_error_seed2_SEED := 2
top_spill_write_error_seed2_ARGS := +case=spill_write_error $(SRAM_SCOPES)
top_spill_read_error_seed2_MODEL := top_default
top_spill_read_error_seed2_SEED := 2
top_spill_read_error_seed2_ARGS := +case=spill_read_error $(SRAM_SCOPES)
# the last key in the middle of a group
TESTS += top_unused_words_mid_group
top_unused_words_mid_group_MODEL := top_default
top_unused_words_mid_group_ARGS := +case=unused_words +group_end=0 $(SRAM_SCOPES)
# a seed whose status poll sees HALTED while the timed-out job still drains
TESTS += top_axi_timeout_seed1006
top_axi_timeout_seed1006_MODEL := top_default
top_axi_timeout_seed1006_SEED := 1006
top_axi_timeout_seed1006_ARGS := +case=axi_timeout $(SRAM_SCOPES)
# a seed that once placed the second faulty write burst beyond the writes
# in flight
TESTS += top_slverr_drain_seed1013
top_slverr_drain_seed1013_MODEL := top_default
top_slverr_drain_seed1013_SEED := 1013
top_slverr_drain_seed1013_ARGS := +case=slverr_drain $(SRAM_SCOPES)

# top level, smallest build
top_d256_TOP := smn_npu_top
top_d256_RTL := -f rtl/build_pe8_m8_d256.f -f rtl/smn_models.f -f rtl/smn_checkers.f dv/top/smn_grant_trace.sv
top_d256_CPP := $(TOP_CPP)
top_d256_FLAGS := $(DV_CFLAGS) -CFLAGS -DSMN_NUM_PE=8 -CFLAGS -DSMN_PE_MULTS=8 -CFLAGS -DSMN_SPAD_DEPTH=256

D256_CASES := nofit gemm_boundary malformed
TESTS += $(addprefix top_d256_,$(D256_CASES))
$(foreach case,$(D256_CASES),$(eval top_d256_$(case)_MODEL := top_d256))
top_d256_gemm_boundary_POST := $(GEMM_CHECK)

D256_FAULT_CASES := late_end late_boundary
TESTS += $(addprefix top_d256_,$(D256_FAULT_CASES))
$(foreach case,$(D256_FAULT_CASES),$(eval top_d256_$(case)_MODEL := top_d256))
$(foreach case,$(D256_FAULT_CASES),$(eval top_d256_$(case)_ARGS += +case=$(case) +sram_scopes=$(CURDIR)/dv/top/sram_scopes_d256.txt))

# attention, layer norm and whole layers, named by build: top_ is the
# default build, top_d256_ the smallest and the others their file lists
ATTN_CASES := qk_av_random attn_group_cross copy_range attn_random attn_heads36 attn_heads4 attn_odd_length softmax_edges softmax_accuracy av_unsigned \
	attn_cycles attn_nofit layernorm_random layernorm_accuracy layer_target layer_random layer_boundary layer_boundary_retry rows_chunked
D256_ATTN_CASES := qk_av_random copy_range attn_random attn_nofit attn_heads36 attn_heads4 layernorm_random layer_random rows_chunked
NONLINEAR_CHECK := python3 $(CURDIR)/dv/scripts/check_nonlinear.py

TESTS += $(addprefix top_,$(ATTN_CASES)) $(addprefix top_d256_,$(D256_ATTN_CASES))
$(foreach case,$(ATTN_CASES),$(eval top_$(case)_MODEL := top_default)$(eval top_$(case)_ARGS := +case=$(case)))
$(foreach case,$(D256_ATTN_CASES),$(eval top_d256_$(case)_MODEL := top_d256)$(eval top_d256_$(case)_ARGS := +case=$(case)))
# a seed whose first job's scores span two groups
TESTS += top_attn_random_seed4
top_attn_random_seed4_MODEL := top_default
top_attn_random_seed4_SEED := 4
top_attn_random_seed4_ARGS := +case=attn_random

# long random runs
$(foreach test,top_attn_random top_attn_random_seed4 top_d256_attn_random top_layer_random top_d256_layer_random,$(eval $(test)_ARGS += +max_cycles=12000000))
top_softmax_accuracy_POST := $(NONLINEAR_CHECK) --only softmax softmax_rows.txt
top_layernorm_accuracy_POST := $(NONLINEAR_CHECK) --only layernorm layernorm_rows.txt

# the other shipped builds, one model each
define top_build
top_$(1)_TOP := smn_npu_top
top_$(1)_RTL := -f rtl/build_$(1).f -f rtl/smn_models.f -f rtl/smn_checkers.f
top_$(1)_CPP := $$(TOP_CPP)
top_$(1)_FLAGS := $$(DV_CFLAGS) -CFLAGS -DSMN_NUM_PE=$(2) -CFLAGS -DSMN_PE_MULTS=$(3) -CFLAGS -DSMN_SPAD_DEPTH=$(4)
TESTS += top_$(1)_layer_random
top_$(1)_layer_random_MODEL := top_$(1)
top_$(1)_layer_random_ARGS := +case=layer_random +max_cycles=12000000
top_$(1)_layer_random_SEED := $(5)
endef
# each build draws its own layers
$(eval $(call top_build,pe16_m16_d1024,16,16,1024,3))
$(eval $(call top_build,pe8_m32_d512,8,32,512,5))
$(eval $(call top_build,pe32_m8_d2048,32,8,2048,7))

# chunked layers with spills: the largest layer on the model against NumPy,
# and the same programs on the design
TESTS += model_layer_max
model_layer_max_TOP := smn_model_shell
model_layer_max_RTL := dv/model/smn_model_shell.v
model_layer_max_CPP := dv/top/spill_model_test.cpp $(MODEL_CPP)
model_layer_max_FLAGS := $(DV_CFLAGS)
model_layer_max_POST := python3 $(CURDIR)/dv/scripts/check_layer.py layer_max layer_small_*

top_default_CPP += dv/top/spill_cases.cpp
top_d256_CPP += dv/top/spill_cases.cpp
TESTS += top_layer_chunked top_d256_layer_spill top_d256_layer_spill_chunk12 top_d256_gemm_group_end
top_layer_chunked_MODEL := top_default
top_layer_chunked_ARGS := +case=layer_chunked +max_cycles=12000000
top_d256_layer_spill_MODEL := top_d256
top_d256_layer_spill_ARGS := +case=layer_spill +max_cycles=12000000
# a last chunk of 8 rows, and a feed-forward hidden tensor short of a whole group
top_d256_layer_spill_chunk12_MODEL := top_d256
top_d256_layer_spill_chunk12_ARGS := +case=layer_spill +chunk=12 +max_cycles=12000000
top_d256_gemm_group_end_MODEL := top_d256
top_d256_gemm_group_end_ARGS := +case=gemm_group_end

# every scratchpad read with a double-bit error reported, also when the
# abort meets later requests in the bank pipeline
top_default_CPP += dv/top/event_cases.cpp
top_d256_CPP += dv/top/event_cases.cpp
TESTS += top_event_reads top_d256_event_reads
top_event_reads_MODEL := top_default
top_event_reads_ARGS := +case=event_reads $(SRAM_SCOPES)
top_d256_event_reads_MODEL := top_d256
top_d256_event_reads_ARGS := +case=event_reads +sram_scopes=$(CURDIR)/dv/top/sram_scopes_d256.txt

# partial-sum parity faults, drops and bursts of events from two sources
COVER_CASES := psum_parity psum_dropped psum_overlap psum_three_sources event_burst event_burst_words
top_default_CPP += dv/top/cover_cases.cpp
TESTS += $(addprefix top_,$(COVER_CASES))
$(foreach case,$(COVER_CASES),$(eval top_$(case)_MODEL := top_default)$(eval top_$(case)_ARGS := +case=$(case) $(SRAM_SCOPES)))

# layer-norm products exactly half way after the shift
top_default_CPP += dv/top/norm_tie_cases.cpp
TESTS += top_layernorm_ties
top_layernorm_ties_MODEL := top_default
top_layernorm_ties_ARGS := +case=layernorm_ties

# bursts of events from several sources, up to a full event queue and a drop
BURST_CASES := psum_drop_phases queue_full_slverr
top_default_CPP += dv/top/burst_cases.cpp
TESTS += $(addprefix top_,$(BURST_CASES))
$(foreach case,$(BURST_CASES),$(eval top_$(case)_MODEL := top_default)$(eval top_$(case)_ARGS := +case=$(case) $(SRAM_SCOPES)))

# the longest runs, whose builds start first
TESTS_FIRST += top_d256_layer_spill_chunk12 top_d256_layer_spill top_layer_random top_d256_layer_random \
	top_attn_random top_attn_random_seed4 top_d256_attn_random top_pe16_m16_d1024_layer_random \
	top_pe8_m32_d512_layer_random top_pe32_m8_d2048_layer_random

# every scratchpad and memory byte outside a job's outputs left as it was
COLLATERAL_CASES := collateral_layer collateral_heads collateral_spill
top_default_CPP += dv/top/collateral_cases.cpp
TESTS += $(addprefix top_,$(COLLATERAL_CASES))
$(foreach case,$(COLLATERAL_CASES),$(eval top_$(case)_MODEL := top_default)$(eval top_$(case)_ARGS := +case=$(case) +max_cycles=12000000 $(SRAM_SCOPES)))

# the scratchpad's request rules, seen by the grant monitor: tile reads of
# a weight half beside the DMA's writes of its next block, engine resets and
# aborts beside a faulty read and resets amid attention traffic
top_default_CPP += dv/top/spad_rule_cases.cpp
top_d256_CPP += dv/top/spad_rule_cases.cpp
SPAD_RULE_CASES := weight_blocks engine_reset_read abort_read rst_n_attention engine_reset_attention
TESTS += $(addprefix top_,$(SPAD_RULE_CASES))
$(foreach case,$(SPAD_RULE_CASES),$(eval top_$(case)_MODEL := top_default)$(eval top_$(case)_ARGS := +case=$(case) +grant_trace $(SRAM_SCOPES)))
# tile reads only after the acknowledgement of the weight writes to their words
TESTS += top_weight_block_acks
top_weight_block_acks_MODEL := top_default
top_weight_block_acks_ARGS := +case=weight_blocks +check_acks=1 +grant_trace $(SRAM_SCOPES)
# a seed on which no round once read STATUS in the first cycle after the
# engine reset ended
TESTS += top_engine_reset_attention_seed1015
top_engine_reset_attention_seed1015_MODEL := top_default
top_engine_reset_attention_seed1015_SEED := 1015
top_engine_reset_attention_seed1015_ARGS := +case=engine_reset_attention +grant_trace $(SRAM_SCOPES)
# 32-byte tile reads, which can share a cycle with a weight write of their half
TESTS += top_d256_weight_blocks
top_d256_weight_blocks_MODEL := top_d256
top_d256_weight_blocks_ARGS := +case=weight_blocks +same_cycle=1 +grant_trace
# the fault-accounting cases check every accepted read against the log as well
$(foreach case,fault_accounting fault_accounting_rows fault_accounting_withdrawn,$(eval top_$(case)_ARGS += +grant_trace))
# a seed on which the scrubber's next pass met a planted parameter word while
# the job that rewrites the words ran, so that job retired with the scrubber's
# fault as its first fault
TESTS += top_fault_accounting_seed1054
top_fault_accounting_seed1054_MODEL := top_default
top_fault_accounting_seed1054_SEED := 1054
top_fault_accounting_seed1054_ARGS := +case=fault_accounting +grant_trace $(SRAM_SCOPES)
# a seed on which the doorbell's write response came 7 cycles after the write
# was taken, so the first watchdog interval looked short when it was measured
# from the response instead of from the descriptor fetch
TESTS += top_watchdog_seed1058
top_watchdog_seed1058_MODEL := top_default
top_watchdog_seed1058_SEED := 1058
top_watchdog_seed1058_ARGS := +case=watchdog $(SRAM_SCOPES)
top_watchdog_seed1058_POST := $(GEMM_CHECK)

# engine resets met by a fetch, weight faults in the last block of a
# sub-stage, and the first cycle after each reset
top_default_CPP += dv/top/edge_cases.cpp
EDGE_CASES := engine_reset_fetch crc_last_block tag_last_block engine_reset_first_cycle engine_reset_queued
TESTS += $(addprefix top_,$(EDGE_CASES)) top_rst_n_one_cycle
$(foreach case,$(EDGE_CASES),$(eval top_$(case)_MODEL := top_default)$(eval top_$(case)_ARGS := +case=$(case) +grant_trace))
top_rst_n_one_cycle_MODEL := top_default
top_rst_n_one_cycle_ARGS := +case=rst_n_one_cycle

# one GEMM of K 1,024 and N 512 at 16 and 32 tokens for each sub-stage size,
# on the memory of the target layer, against the busy target of the layer's GEMMs
top_default_CPP += dv/top/perf_cases.cpp
TESTS += top_perf_tokens16 top_perf_tokens32
top_perf_tokens16_MODEL := top_default
top_perf_tokens16_ARGS := +case=perf_tokens16
top_perf_tokens16_POST := $(GEMM_CHECK)
top_perf_tokens32_MODEL := top_default
top_perf_tokens32_ARGS := +case=perf_tokens32
top_perf_tokens32_POST := $(GEMM_CHECK)

# doorbells that move the tail back onto an active job, completion records
# orphaned by the time-out, RING_SIZE written below the head, and a record or
# descriptor read held back by an orphan and withdrawn
top_default_CPP += dv/top/ring_cases.cpp
RING_CASES := ring_tail_fetch ring_tail_running ring_tail_retire record_timeout record_timeout_late \
	record_timeout_wready ring_size_write record_orphan_reset fetch_orphan_reset fetch_orphan_abort
TESTS += $(addprefix top_,$(RING_CASES))
$(foreach case,$(RING_CASES),$(eval top_$(case)_MODEL := top_default)$(eval top_$(case)_ARGS := +case=$(case) +max_cycles=2000000))
# each draws its own AXI_TIMEOUT
top_record_timeout_late_SEED := 2
top_record_timeout_wready_SEED := 3
