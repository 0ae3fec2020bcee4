# gate-level runs of a synthesized build in Poppy
GLS_BUILD ?= default
# the GEMM test of each build, with its post-run check
GLS_TEST_default := top_gemm_boundary
GLS_TEST_pe8_m8_d256 := top_d256_gemm_boundary
GLS_TEST ?= $(GLS_TEST_$(GLS_BUILD))
GLS_RESET_CYCLES ?= 1 8
# plusargs added to the test's own, such as a RAM scope list for a test
# whose arguments lack one
GLS_ARGS ?=
GLS_NETLIST = $(BUILD)/synth/$(GLS_BUILD)/$(TOP).v
GLS_DIR = $(BUILD)/gls/$(GLS_BUILD)

# ASAP7 cell models without timing, and the project's own RAM models with
# their testbench hooks
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v

# every valid, ready and interrupt output of the netlist
gls_controls = awk '$$1 == "output" { gsub(";", "", $$NF); print $$NF }' $(GLS_NETLIST) \
	| grep -E '(valid|ready)$$|^irq_'

.PHONY: gls gls-x gls-netlist

gls-netlist:
	@if [ ! -d "$(GLS_CELL_DIR)" ]; then \
	  echo "gls: no ASAP7 cell models in $(GLS_CELL_DIR) (set FLOW_HOME)"; exit 1; fi
	@if [ ! -f "$(GLS_NETLIST)" ]; then \
	  $(MAKE) --no-print-directory synth SYNTH_BUILD=$(GLS_BUILD); fi
	@mkdir -p $(GLS_DIR)
	@printf '%s\n' $(GLS_CELLS) $(GLS_NETLIST) > $(GLS_DIR)/netlist.f

# one top-level test through the C++ harness, passed by its own last line
# and its post-run check
gls_model = $(call model_of,$(GLS_TEST))

gls:
	@if [ -z "$(GLS_TEST)" ]; then echo "gls: no test for build $(GLS_BUILD), give GLS_TEST"; exit 1; fi
	@if [ -z "$(filter rtl/build_$(GLS_BUILD).f,$($(gls_model)_RTL))" ]; then \
	  echo "gls: $(GLS_TEST) is not a test of build $(GLS_BUILD)"; exit 1; fi
	@$(MAKE) --no-print-directory gls-netlist
	@dir=$(GLS_DIR)/$(GLS_TEST); \
	rm -rf $$dir; mkdir -p $$dir/run; \
	start=$$(date +%s); \
	if ! $(POPPY) verilate $(VERILATE_FLAGS) \
	    --Mdir $$dir/obj --top-module $(TOP) -o Vgls \
	    $($(gls_model)_FLAGS) -f $(GLS_DIR)/netlist.f -f $(MODEL_LIST) \
	    $(abspath $($(gls_model)_CPP)) > $$dir/build.log 2>&1 || \
	  ! $(MAKE) -C $$dir/obj -f V$(TOP).mk $(MODEL_MAKE_FLAGS) >> $$dir/build.log 2>&1; then \
	  echo "gls: FAIL $(GLS_TEST): build failed, see $$dir/build.log"; exit 1; \
	fi; \
	built=$$(date +%s); \
	( cd $$dir/run && timeout $(TEST_TIMEOUT) ../obj/Vgls \
	    +verilator+rand+reset+2 +verilator+seed+$(or $($(GLS_TEST)_SEED),$(SEED)) \
	    +seed=$(or $($(GLS_TEST)_SEED),$(SEED)) +test=$(GLS_TEST) $($(GLS_TEST)_ARGS) $(GLS_ARGS) ) > $$dir/run.log 2>&1; \
	code=$$?; \
	finished=$$(date +%s); \
	last=$$(tail -n 1 $$dir/run.log); \
	echo "gls: $(GLS_BUILD) netlist, build $$((built - start)) s, run $$((finished - built)) s, $$(grep -m 1 '^cycles:' $$dir/run.log)"; \
	if [ $$code != 0 ] || [ "$$last" != "PASS $(GLS_TEST)" ]; then \
	  echo "gls: FAIL $(GLS_TEST): exit code $$code, last line '$$last', see $$dir/run.log"; exit 1; \
	fi; \
	post='$($(GLS_TEST)_POST)'; \
	if [ -n "$$post" ] && ! ( cd $$dir/run && eval "$$post" ) >> $$dir/run.log 2>&1; then \
	  echo "gls: FAIL $(GLS_TEST): post-run check failed, see $$dir/run.log"; exit 1; \
	fi; \
	echo "gls: PASS $(GLS_TEST)"

# the netlist from unknown state: four states, no timing, every register,
# net and RAM word at X, then reset for each length of GLS_RESET_CYCLES
gls-x: gls-netlist
	@controls=$$($(gls_controls)); \
	if [ -z "$$controls" ]; then echo "gls-x: no control outputs found in $(GLS_NETLIST)"; exit 1; fi; \
	printf '%s\n' +incdir+$(abspath rtl) $(abspath $(MODEL_FILES)) $(abspath dv/gls/tb_gls_reset.sv) > $(GLS_DIR)/reset.f; \
	failed=0; \
	for cycles in $(GLS_RESET_CYCLES); do \
	  log=$(GLS_DIR)/reset_$$cycles.log; \
	  start=$$(date +%s); \
	  $(POPPY) sim -f $(GLS_DIR)/netlist.f -f $(GLS_DIR)/reset.f --top tb_gls_reset \
	    -nospecify --timescale 1ns/1ps -GRESET_CYCLES=$$cycles > $$log 2>&1; \
	  code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  missing=""; \
	  for name in $$controls; do \
	    grep -q -E "^first cycle: $$name [01]$$" $$log || missing="$$missing $$name"; \
	  done; \
	  if [ $$code = 0 ] && [ "$$(tail -n 1 $$log)" = "PASS tb_gls_reset" ] && [ -z "$$missing" ]; then \
	    echo "gls-x: PASS reset held $$cycles cycles, $$(echo $$controls | wc -w) control outputs known, $$seconds s"; \
	  else \
	    failed=1; \
	    echo "gls-x: FAIL reset held $$cycles cycles: exit code $$code, unknown or unreported:$${missing:- none}, see $$log"; \
	  fi; \
	done; \
	[ $$failed = 0 ]
