CMDPROC_RTL := -f rtl/smn_cmdproc.f rtl/smn_ram_1r1w.v rtl/models/fakeregfile_64x64.v \
	rtl/checkers/smn_cmdproc_chk.sv rtl/checkers/smn_scoreboard_chk.sv
CMDPROC_CPP := dv/cmdproc/cmdproc_main.cpp

cmdproc_TOP := smn_cmdproc
cmdproc_RTL := $(CMDPROC_RTL)
cmdproc_CPP := $(CMDPROC_CPP)
cmdproc_FLAGS := -GHAS_SOFTMAX=1 -GHAS_LAYERNORM=1 \
	-CFLAGS -DSMN_HAS_SOFTMAX=1 -CFLAGS -DSMN_HAS_LAYERNORM=1

cmdproc_small_TOP := smn_cmdproc
cmdproc_small_RTL := $(CMDPROC_RTL)
cmdproc_small_CPP := $(CMDPROC_CPP)
cmdproc_small_FLAGS := -GNUM_PE=8 -GPE_MULTS=8 -GSPAD_DEPTH=256 \
	-CFLAGS -DSMN_NUM_PE=8 -CFLAGS -DSMN_PE_MULTS=8 -CFLAGS -DSMN_SPAD_DEPTH=256

cmdproc_wide_TOP := smn_cmdproc
cmdproc_wide_RTL := $(CMDPROC_RTL)
cmdproc_wide_CPP := $(CMDPROC_CPP)
cmdproc_wide_FLAGS := -GNUM_PE=8 -GPE_MULTS=32 -GSPAD_DEPTH=512 -GHAS_SOFTMAX=1 \
	-CFLAGS -DSMN_NUM_PE=8 -CFLAGS -DSMN_PE_MULTS=32 -CFLAGS -DSMN_SPAD_DEPTH=512 -CFLAGS -DSMN_HAS_SOFTMAX=1

TESTS += cmdproc_directed cmdproc_random cmdproc_faults cmdproc_abort cmdproc_reset \
	cmdproc_errors cmdproc_perf cmdproc_dispatch cmdproc_end_abort cmdproc_small_random \
	cmdproc_small_faults cmdproc_small_abort cmdproc_small_errors cmdproc_wide_random cmdproc_wide_errors \
	cmdproc_start_abort cmdproc_window

cmdproc_directed_MODEL := cmdproc
cmdproc_directed_ARGS := +mode=directed
cmdproc_random_MODEL := cmdproc
cmdproc_random_ARGS := +mode=random +jobs=16
cmdproc_faults_MODEL := cmdproc
cmdproc_faults_ARGS := +mode=faults +jobs=40
cmdproc_faults_SEED := 3
cmdproc_abort_MODEL := cmdproc
cmdproc_abort_ARGS := +mode=abort +jobs=16
cmdproc_abort_SEED := 5
cmdproc_reset_MODEL := cmdproc
cmdproc_reset_ARGS := +mode=reset +jobs=6
cmdproc_reset_SEED := 7
cmdproc_errors_MODEL := cmdproc
cmdproc_errors_ARGS := +mode=errors
cmdproc_perf_MODEL := cmdproc
cmdproc_perf_ARGS := +mode=perf
cmdproc_dispatch_MODEL := cmdproc
cmdproc_dispatch_ARGS := +mode=dispatch
cmdproc_window_MODEL := cmdproc
cmdproc_window_ARGS := +mode=window
cmdproc_end_abort_MODEL := cmdproc
cmdproc_end_abort_ARGS := +mode=end_abort +jobs=10
cmdproc_end_abort_SEED := 19
cmdproc_start_abort_MODEL := cmdproc
cmdproc_start_abort_ARGS := +mode=start_abort +jobs=12
cmdproc_start_abort_SEED := 23

cmdproc_small_random_MODEL := cmdproc_small
cmdproc_small_random_ARGS := +mode=random +jobs=16
cmdproc_small_faults_MODEL := cmdproc_small
cmdproc_small_faults_ARGS := +mode=faults +jobs=40
cmdproc_small_faults_SEED := 11
cmdproc_small_abort_MODEL := cmdproc_small
cmdproc_small_abort_ARGS := +mode=abort +jobs=12
cmdproc_small_abort_SEED := 13
cmdproc_small_errors_MODEL := cmdproc_small
cmdproc_small_errors_ARGS := +mode=errors

cmdproc_wide_random_MODEL := cmdproc_wide
cmdproc_wide_random_ARGS := +mode=random +jobs=12
cmdproc_wide_random_SEED := 17
cmdproc_wide_errors_MODEL := cmdproc_wide
cmdproc_wide_errors_ARGS := +mode=errors
