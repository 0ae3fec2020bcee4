GATESYN ?= gatesyn
POPPY ?= poppy

# simulator
SIM_VERILATE_poppy := $(POPPY) verilate
SIM_COVERAGE_poppy :=

# synthesis lint of one file list
synth_lint = $(GATESYN) lint --rules chip --no-latches \
	$(foreach file,$(MODEL_FILES),--ours $(file)) \
	$(foreach macro,$(MACROS),--blackbox $(macro)) \
	-f $(1)

# synthesis at the slow corner
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/fakeram7_2048x39.lib
SYNTH_SDC ?= syn/smn_npu_top.sdc
SYNTH_BUILD ?= default
SYNTH_THREADS ?= $(shell nproc)

# the platform has no Liberty model of the register file macro, so it is
# kept as a black box declared by its simulation model
.PHONY: synth
synth: $(SYNTH_SDC)
	@mkdir -p $(BUILD)/synth/$(SYNTH_BUILD)
	$(GATESYN) --top $(TOP) $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
	  --sdc $(SYNTH_SDC) --same-polarity --threads $(SYNTH_THREADS) \
	  --blackbox fakeregfile_64x64 rtl/models/fakeregfile_64x64.v \
	  -f rtl/build_$(SYNTH_BUILD).f \
	  -o $(BUILD)/synth/$(SYNTH_BUILD)/$(TOP).v \
	  > $(BUILD)/synth/$(SYNTH_BUILD)/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth/$(SYNTH_BUILD)/synth.log; exit 1; }
	@grep -E 'FLOW-040|ERROR' $(BUILD)/synth/$(SYNTH_BUILD)/synth.log || true

# tools the flow needs
.PHONY: check-tools
check-tools:
	@status=0; \
	for tool in $(VERILATOR) $(SLANG) $(GATESYN) $(POPPY); do \
	  if command -v $$tool > /dev/null; then \
	    echo "found $$tool: $$($$tool --version 2>&1 | head -n 1)"; \
	  else \
	    echo "missing tool: $$tool is not on PATH"; status=1; \
	  fi; \
	done; \
	exit $$status
