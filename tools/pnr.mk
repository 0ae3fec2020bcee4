LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# layout of one unit at a time, smallest first
PNR_UNITS ?= smn_cmdq smn_regs smn_errmgr smn_accum smn_cmdproc smn_softmax smn_dma \
	smn_requant smn_layernorm smn_array smn_spad
PNR_CORES ?= 2
PNR_CONFIG := syn/layout/config.mk
PNR_EQ_BUDGET ?= 3600
EQ_LIBS := $(filter-out $(addprefix %/,$(addsuffix .lib,$(MACROS))),$(SYNTH_LIBS))

# a unit with a file list in the layout folder is laid out at the reduced
# size that the list sets
PNR_LIST = $(or $(wildcard $(dir $(PNR_CONFIG))$(UNIT).f),$(UNIT_LIST))

# pnr_synth,unit,folder: synthesis with the stages that guide eqcheck
pnr_synth = mkdir -p $(2)/synth && \
	printf '+incdir+rtl\n%s\n-f rtl/smn_ram.f\n' "$(if $(PNR_LIST),-f $(PNR_LIST),rtl/$(1).v)" \
	  > $(2)/synth/unit.f && \
	rm -rf $(2)/synth/stages && export SYNTH_STAGES=$(2)/synth/stages && \
	$(call synth_run,$(1),$(2)/synth/unit.f,$(2)/synth)

# pnr_flow,unit,folder: the stock flow on laypnr, from the netlist to the
# final report
pnr_flow = rm -rf $(2)/flow && mkdir -p $(2)/flow && \
	echo "pnr: layout of $(1), log in $(2)/flow/flow.log" && \
	env MAKEFLAGS= MAKELEVEL= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) LAYOUT_UNIT=$(1) \
	  WORK_HOME=$(abspath $(2)/flow) FLOW_VARIANT=base \
	  SYNTH_NETLIST_FILES=$(abspath $(2)/synth/$(1).v) \
	  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
	  finish > $(2)/flow/flow.log 2>&1 \
	|| { tail -n 30 $(2)/flow/flow.log; echo "pnr: the flow failed on $(1)"; exit 1; }

# pnr_summary,unit,folder: every section must be there, and a miss fails
PNR_SECTIONS := signal nets|unrouted nets|router violations|setup slack WC|hold slack WC|setup slack BC|hold slack BC|input launch slack WC|input launch slack BC|cells|macros|cell area|macro area|core area
pnr_summary = summary=$(2)/flow/reports/asap7/$(1)/base/6_summary.txt; \
	[ -f $$summary ] || { echo "pnr: no summary of $(1)"; exit 1; }; \
	sed 's/^/pnr: $(1) /' $$summary; \
	status=0; \
	sections='$(PNR_SECTIONS)'; IFS='|'; for section in $$sections; do \
	  grep -q "^$$section: " $$summary || { echo "pnr: $(1) has no $$section"; status=1; }; \
	done; unset IFS; \
	awk -F': ' '/^unrouted nets|^router violations/ && $$2 != 0 { exit 1 } \
	  /slack/ && $$2 < 0 { exit 1 }' $$summary || { echo "pnr: $(1) misses"; status=1; }; \
	[ $$status = 0 ]

# pnr_eqcheck,unit,folder: the routed netlist against the RTL, with free
# registers and from reset, each in eq/<mode>; eqcheck wants its inputs one
# folder below the folder it runs in
PNR_EQ_RESET_CYCLES ?= 2
PNR_EQ_MODES ?= replace reset
pnr_eq_job = { echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(EQ_LIBS)))]"; \
	  echo "mode: $(2)"; \
	  $(if $(filter reset,$(2)),echo "reset: {rst_n: 0}"; echo "reset_cycles: $(PNR_EQ_RESET_CYCLES)";) \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
	  echo "threads: $(PNR_CORES)"; \
	}
# pnr_eq_boxes,stages,boxes: the stages instantiate the macros but do not
# define them, and eqcheck leaves out a ladder with an undefined module, so
# every stage takes the black boxes of the reference
pnr_eq_boxes = find $(1) -type f \( -name '*.v' -o -name '*.v.gz' \) | while read -r stage; do \
	  case $$stage in \
	    *.gz) { gzip -dc $$stage && cat $(2); } | gzip > $$stage.boxed && mv $$stage.boxed $$stage ;; \
	    *) cat $(2) >> $$stage ;; \
	  esac || exit 1; \
	done
pnr_eq_mode = eq=$(2)/eq/$(3) && rm -rf $$eq && mkdir -p $$eq/in && \
	$(GATESYN) ref --top $(1) --ignore-assertions \
	  $(foreach macro,$(MACROS),--blackbox $(macro)) \
	  --findings $$eq/in/ref.found -o $$eq/in/ref.v -f $(2)/synth/unit.f $(MODEL_FILES) \
	  > $$eq/ref.log 2>&1 \
	|| { tail -n 20 $$eq/ref.log; echo "eqcheck: no reference of $(1)"; exit 1; }; \
	cp $(2)/flow/results/asap7/$(1)/base/6_final.v $$eq/in/net.v && \
	cp -r $(2)/synth/stages $$eq/in/stages && \
	$(call pnr_eq_boxes,$$eq/in/stages,$$eq/in/ref.v.boxes) && \
	$(call pnr_eq_job,$(1),$(3)) > $$eq/job.yaml && \
	( cd $$eq && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 ); code=$$?; \
	tail -n 3 $$eq/eqcheck.log | sed 's/^/eqcheck: $(1) $(3) /'; \
	if [ $$code = 0 ]; then echo "eqcheck: $(1) equal in mode $(3)"; \
	else echo "eqcheck: $(1) not proved in mode $(3), exit code $$code, see $$eq/eqcheck.log"; exit 1; fi
pnr_eqcheck = status=0; \
	$(foreach mode,$(PNR_EQ_MODES),( $(call pnr_eq_mode,$(1),$(2),$(mode)) ) || status=1;) \
	[ $$status = 0 ]

comma := ,
space := $(subst ,, )

.PHONY: pnr pnr-unit equiv
pnr:
	@if [ -n "$(UNIT)" ]; then \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT); \
	else \
	  failed=""; \
	  for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed="$$failed $$unit"; \
	  done; \
	  if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	  echo "pnr: every unit passed"; \
	fi

# synthesis of a layout run keeps to the cores that the run is given
pnr-unit: SYNTH_THREADS = $(PNR_CORES)
pnr-unit:
	@if [ -z "$(UNIT)" ]; then echo "pnr: give UNIT=<module>"; exit 1; fi
	@$(call pnr_synth,$(UNIT),$(BUILD)/pnr/$(UNIT))
	@$(call pnr_flow,$(UNIT),$(BUILD)/pnr/$(UNIT))
	@status=0; \
	( $(call pnr_summary,$(UNIT),$(BUILD)/pnr/$(UNIT)) ) || status=1; \
	( $(call pnr_eqcheck,$(UNIT),$(BUILD)/pnr/$(UNIT)) ) || status=1; \
	exit $$status

# the last routed netlist of a unit again
equiv:
	@if [ -z "$(UNIT)" ]; then echo "equiv: give UNIT=<module>"; exit 1; fi
	@$(call pnr_eqcheck,$(UNIT),$(BUILD)/pnr/$(UNIT))
