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
# standard cells first, because the first library sets the time unit (ps),
# and the macro libraries, which are in ns, last
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(MACROS)))
# the platform's own list, and the flip-flop with asynchronous set and clear
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* DFFASRHQN*
SYNTH_SDC ?= syn/smn_npu_top.sdc
SYNTH_BUILD ?= default
SYNTH_THREADS ?= $(shell nproc)
SYNTH_SCRIPT := tools/synth.tcl

# synth_run,top,file list,build folder
synth_run = if [ ! -d "$(ASAP7_LIB_DIR)" ]; then \
	  echo "synth: no ASAP7 Liberty folder $(ASAP7_LIB_DIR) (set FLOW_HOME)"; exit 1; fi; \
	mkdir -p $(3) && \
	SYNTH_TOP=$(1) SYNTH_LIST=$(2) SYNTH_OUT=$(3) SYNTH_SDC=$(SYNTH_SDC) \
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	SYNTH_THREADS=$(SYNTH_THREADS) \
	$(GATESYN) $(SYNTH_SCRIPT) > $(3)/synth.log 2>&1 \
	|| { tail -n 20 $(3)/synth.log; echo "synth: $(1) failed, see $(3)/synth.log"; exit 1; }; \
	$(GATESYN) reset-check $(foreach lib,$(filter-out $(addprefix %/,$(addsuffix .lib,$(MACROS))),$(SYNTH_LIBS)),--lib $(lib)) \
	  $(foreach macro,$(MACROS),--macro-lib $(ASAP7_LIB_DIR)/$(macro).lib) \
	  --top $(1) --cycles 4 --clock clk --reset rst_n -o $(3)/reset_check.txt $(3)/$(1).v \
	  >> $(3)/synth.log 2>&1 || echo "synth: the reset check of $(1) did not run"; \
	grep -h -E 'FLOW-04[0-2]' $(3)/synth.log; \
	grep -h -E '^(cells|registers|area|worst slack|cpu|peak)' $(3)/results.txt; \
	echo "unknown after 4 reset cycles: $$(sed -n 1p $(3)/reset_check.txt) register bits in $$(sed -n 2p $(3)/reset_check.txt) registers"; \
	echo "macros: $$(grep -h -o -E '^ *[0-9]+ +[0-9.]+ +fake[a-z0-9_x]+' $(3)/cells.txt \
	  | awk '{printf "%s %s  ", $$1, $$3}')"

.PHONY: synth synth-unit
synth:
	@$(call synth_run,$(TOP),rtl/build_$(SYNTH_BUILD).f,$(BUILD)/synth/$(SYNTH_BUILD))

# one unit under the same constraints, from the file list that holds it;
# modules that no list names are found in rtl/ by name
UNIT ?=
UNIT_LIST = $(or $(SYNTH_UNIT_LIST),$(firstword $(shell grep -l -E '^rtl/$(UNIT)\.v$$' \
	$(filter-out rtl/smn_npu.f rtl/build_%.f,$(wildcard rtl/*.f)))))
synth-unit:
	@if [ -z "$(UNIT)" ]; then echo "synth-unit: give UNIT=<module>"; exit 1; fi
	@mkdir -p $(BUILD)/synth/$(UNIT)
	@printf '+incdir+rtl\n%s\n-f rtl/smn_ram.f\n' "$(if $(UNIT_LIST),-f $(UNIT_LIST),rtl/$(UNIT).v)" \
	  > $(BUILD)/synth/$(UNIT)/unit.f
	@$(call synth_run,$(UNIT),$(BUILD)/synth/$(UNIT)/unit.f,$(BUILD)/synth/$(UNIT))

# tools the flow needs
.PHONY: check-tools
check-tools:
	@status=0; \
	for tool in $(VERILATOR) $(SLANG) $(GATESYN) $(POPPY) $(LAYPNR) $(EQCHECK); do \
	  if command -v $$tool > /dev/null; then \
	    echo "found $$tool: $$($$tool --version 2>&1 | head -n 1)"; \
	  else \
	    echo "missing tool: $$tool is not on PATH"; status=1; \
	  fi; \
	done; \
	exit $$status

# formal properties in the simulator: every formal wrapper under random
# stimulus in four states, with the bound checkers of its unit
FORMAL_SIM_JOBS ?= fifo spad_arb spad_events spad_grant errmgr scoreboard
FORMAL_SIM_SEEDS ?= 1 2 3

.PHONY: formal-sim
formal-sim:
	@mkdir -p $(BUILD)/formal-sim
	@passed=0; failed=0; \
	for job in $(FORMAL_SIM_JOBS); do \
	  for seed in $(FORMAL_SIM_SEEDS); do \
	    log=$(BUILD)/formal-sim/$${job}_s$$seed.log; \
	    $(POPPY) sim -f dv/formal/$$job.f --top tb_$$job --seed $$seed > $$log 2>&1; \
	    code=$$?; \
	    if [ $$code = 0 ] && [ "$$(tail -n 1 $$log)" = "PASS tb_$$job" ]; then \
	      passed=$$((passed + 1)); echo "PASS tb_$$job seed $$seed"; \
	    else \
	      failed=$$((failed + 1)); echo "FAIL tb_$$job seed $$seed: exit code $$code, see $$log"; \
	    fi; \
	  done; \
	done; \
	echo "formal-sim: $$passed passed, $$failed failed"; \
	[ $$failed = 0 ]

# gate-level runs
include tools/gls.mk

# layout and equivalence
include tools/pnr.mk
