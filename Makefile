SHELL := bash
.SHELLFLAGS := -o pipefail -c
.SUFFIXES:
.DELETE_ON_ERROR:
.DEFAULT_GOAL := all

BUILD ?= build
SIM ?= verilator
SEED ?= 1
TEST_TIMEOUT ?= 900
# COVERAGE=1 instruments the test builds for line and branch coverage,
# which costs about four times the compile time of the top level
COVERAGE ?= 0

TOP := smn_npu_top
SWEEPS := default pe8_m8_d256 pe16_m16_d1024 pe8_m32_d512 pe32_m8_d2048
MACROS := fakeram7_2048x39 fakeregfile_64x64

RTL_LIST := rtl/smn_npu.f
MODEL_LIST := rtl/smn_models.f
CHECKER_LIST := rtl/smn_checkers.f
WAIVERS := rtl/lint/verilator.vlt
MODEL_FILES = $(filter %.v %.sv,$(shell sed 's://.*::' $(MODEL_LIST)))

VERILATOR ?= verilator
SLANG ?= slang

# simulator front ends, selected by SIM
SIM_VERILATE_verilator := $(VERILATOR)
SIM_COVERAGE_verilator := --coverage-line --coverage-user

include tools/tools.mk

VERILATE = $(SIM_VERILATE_$(SIM))
SIM_COVERAGE = $(if $(filter 1,$(COVERAGE)),$(SIM_COVERAGE_$(SIM)))

.PHONY: all lint test elab mutants clean FORCE
all: lint test elab

# lint

LINT_FLAGS := --lint-only -Wall --assert +1364-2005ext+v
LINT_TARGETS := $(addprefix lint-verilator-,$(SWEEPS)) $(addprefix lint-slang-,$(SWEEPS))
.PHONY: $(LINT_TARGETS) lint-lists lint-waivers

lint: $(LINT_TARGETS) lint-lists lint-waivers

$(addprefix lint-verilator-,$(SWEEPS)): lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	@if $(VERILATOR) $(LINT_FLAGS) --Mdir $(BUILD)/lint/verilator_$* $(WAIVERS) \
	    -f rtl/build_$*.f -f $(MODEL_LIST) -f $(CHECKER_LIST) \
	    > $(BUILD)/lint/verilator_$*.log 2>&1; then \
	  echo "lint: verilator $* clean"; \
	else \
	  grep -E '^%(Error|Warning)' $(BUILD)/lint/verilator_$*.log | head -n 40; \
	  echo "lint: verilator $* failed, see $(BUILD)/lint/verilator_$*.log"; exit 1; \
	fi

$(addprefix lint-slang-,$(SWEEPS)): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	@if $(SLANG) -Werror --error-limit=100 \
	    -f rtl/build_$*.f -f $(MODEL_LIST) -f $(CHECKER_LIST) \
	    > $(BUILD)/lint/slang_$*.log 2>&1; then \
	  echo "lint: slang $* clean"; \
	else \
	  grep -E 'error|warning' $(BUILD)/lint/slang_$*.log | head -n 40; \
	  echo "lint: slang $* failed, see $(BUILD)/lint/slang_$*.log"; exit 1; \
	fi

# every source under rtl/ must sit in exactly one file list
lint-lists:
	@listed=$$(sed 's://.*::' rtl/*.f | tr -s ' \t' '\n\n' | grep -E '\.s?v$$' | sort); \
	onDisk=$$(find rtl -name '*.v' -o -name '*.sv' | sort); \
	status=0; \
	for file in $$(comm -13 <(echo "$$listed" | sort -u) <(echo "$$onDisk")); do \
	  echo "lint: $$file is in no file list"; status=1; \
	done; \
	for file in $$(echo "$$listed" | uniq -d); do \
	  echo "lint: $$file is in more than one file list"; status=1; \
	done; \
	for file in $$listed; do \
	  [ -f "$$file" ] || { echo "lint: $$file is listed but missing"; status=1; }; \
	done; \
	[ $$status = 0 ] && echo "lint: file lists complete"; exit $$status

# every waiver gives its reason in a comment on its own line
lint-waivers:
	@if grep -nE '^\s*lint_off' $(WAIVERS) | grep -v '//'; then \
	  echo "lint: the waivers above give no reason"; exit 1; \
	fi
	@echo "lint: waivers give their reasons"

# synthesis lint

ELAB_TARGETS := $(addprefix elab-,$(SWEEPS))
.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD)/elab
	@if $(call synth_lint,rtl/build_$*.f) > $(BUILD)/elab/$*.log 2>&1; then \
	  echo "elab: $* clean"; \
	else \
	  grep -E 'ERROR|Warning' $(BUILD)/elab/$*.log | head -n 40; \
	  echo "elab: $* failed, see $(BUILD)/elab/$*.log"; exit 1; \
	fi

# tests
#
# Each dv/<unit>/test.mk appends names to TESTS and describes them:
#   <test>_MODEL   build shared by several tests (default: the test name)
#   <test>_ARGS    plusargs of the run
#   <test>_SEED    seed of the run (default: SEED)
#   <test>_POST    command run in the test folder after a passing run
# and each build <model> it names:
#   <model>_TOP    top module
#   <model>_RTL    Verilog sources and file lists
#   <model>_CPP    C++ sources of the harness
#   <model>_FLAGS  extra Verilator options, such as -G overrides,
#                  -CFLAGS for include folders or -LDFLAGS -lz
# A test passes only if its binary exits 0 with the line "PASS <test>" last.

# a test listed here still runs and is reported, but does not fail the
# target; each line names one test and the reason sits in README.md
KNOWN_FAILURES := dv/known_failures.txt

TESTS :=
include $(sort $(wildcard dv/*/test.mk))

# formal proofs
include $(wildcard dv/formal/*.mk)

# instrumented runs keep their own folder, so the two kinds never mix
TEST_DIR := $(BUILD)/$(SIM)$(if $(filter 1,$(COVERAGE)),-cov)
# Harness files are named by their real path, because a mutant's copy of the
# tree links to them and its compiles should hit the compiler cache. Large
# model functions are split, which halves the compile time of an instrumented
# build and leaves its results and coverage data unchanged.
VERILATE_FLAGS := --cc --exe -Wno-fatal --assert \
	--x-assign unique --x-initial unique --output-split-cfuncs 3000 \
	-CFLAGS "-std=c++17 -I$(realpath dv/common) -I$(realpath include)"
# The same runtime and harness files are compiled for every build and every
# mutant, so even a clean run gains from a compiler cache. The cache sits in
# the build folder, and the builds go without it where ccache is missing.
ifndef OBJCACHE
OBJCACHE := $(if $(shell command -v ccache),ccache)
endif
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# the harness and the fast model files at -O2; the large generated files of
# settings and initial values, which run once, at -O0
MODEL_MAKE_FLAGS := OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(OBJCACHE)

model_of = $(or $($(1)_MODEL),$(1))

# The sweep builds of the top level run uninstrumented. Their tests reach no
# line, branch or cover point that the default build and the unit tests
# leave unhit, so they are spared the cost of the instrumentation.
UNINSTRUMENTED_MODELS := top_d256 top_pe16_m16_d1024 top_pe8_m32_d512 top_pe32_m8_d2048
model_coverage = $(if $(filter $(1),$(UNINSTRUMENTED_MODELS)),,$(SIM_COVERAGE))
COVERED_TESTS = $(foreach test,$(TESTS),$(if $(filter $(call model_of,$(test)),$(UNINSTRUMENTED_MODELS)),,$(test)))
MODELS := $(sort $(foreach test,$(TESTS),$(call model_of,$(test))))

# A run keeps the digest of the sources with its seed and arguments, so that
# a later step can take its result instead of running it again. The digest
# is worked out once per call, and only when a recipe asks for it.
SOURCES_DIGEST = $(eval SOURCES_DIGEST := $$(shell find -L rtl dv include tools Makefile -type f \
	! -path '*/__pycache__/*' | LC_ALL=C sort | xargs sha256sum | sha256sum | cut -c1-16))$(SOURCES_DIGEST)
run_key = $(strip $(SOURCES_DIGEST) seed=$(or $($(1)_SEED),$(SEED)) $($(1)_ARGS))

# a build writes "ok" or "failed" into its stamp and never stops make
define model_rule
$(TEST_DIR)/model/$(1)/stamp: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@if [ -z "$$($(1)_TOP)" ] || [ -z "$$($(1)_CPP)" ]; then \
	  echo "build $(1): $(1)_TOP or $(1)_CPP is not set" > $$(@D)/build.log; \
	  echo failed > $$@; \
	elif $$(VERILATE) $$(VERILATE_FLAGS) $$(call model_coverage,$(1)) $$(WAIVERS) \
	    --Mdir $$(@D)/obj --top-module $$($(1)_TOP) -o V$(1) \
	    $$($(1)_FLAGS) $$($(1)_RTL) $$(foreach file,$$($(1)_CPP),$$(or $$(realpath $$(file)),$$(abspath $$(file)))) \
	    > $$(@D)/build.log 2>&1 && \
	  $$(MAKE) -C $$(@D)/obj -f V$$($(1)_TOP).mk $$(MODEL_MAKE_FLAGS) \
	    >> $$(@D)/build.log 2>&1; then \
	  echo ok > $$@; \
	else \
	  echo failed > $$@; \
	fi
endef
$(foreach model,$(MODELS),$(eval $(call model_rule,$(model))))

# a run writes "<kind> <line>" into its status, kind being pass, fail,
# build or timeout
define test_rule
$(TEST_DIR)/$(1)/status: $(TEST_DIR)/model/$(call model_of,$(1))/stamp
	@mkdir -p $$(@D)
	@rm -f $$@ $$(@D)/coverage.dat $$(@D)/run.key
	@model=$(TEST_DIR)/model/$(call model_of,$(1)); \
	seed=$$(or $$($(1)_SEED),$$(SEED)); \
	if [ "$$$$(cat $$$$model/stamp)" != ok ]; then \
	  echo "build FAIL $(1): build failed, see $$$$model/build.log" > $$@; \
	else \
	  ( cd $$(@D) && timeout $$(TEST_TIMEOUT) $$(abspath $$(TEST_DIR))/model/$(call model_of,$(1))/obj/V$(call model_of,$(1)) \
	      +verilator+rand+reset+2 +verilator+seed+$$$$seed +seed=$$$$seed +test=$(1) \
	      $$($(1)_ARGS) ) > $$(@D)/run.log 2>&1; \
	  code=$$$$?; \
	  last=$$$$(tail -n 1 $$(@D)/run.log); \
	  if [ $$$$code = 124 ]; then \
	    echo "timeout FAIL $(1): no result within $$(TEST_TIMEOUT) s" > $$@; \
	  elif [ $$$$code = 0 ] && [ "$$$$last" = "PASS $(1)" ]; then \
	    post='$$($(1)_POST)'; \
	    if [ -n "$$$$post" ] && ! ( cd $$(@D) && eval "$$$$post" ) >> $$(@D)/run.log 2>&1; then \
	      echo "fail FAIL $(1): post-run check failed, see $$(@D)/run.log" > $$@; \
	    else \
	      echo "pass PASS $(1)" > $$@; \
	    fi; \
	  elif [ "$$$${last#FAIL $(1)}" != "$$$$last" ]; then \
	    echo "fail $$$$last" > $$@; \
	  else \
	    echo "fail FAIL $(1): ended with exit code $$$$code, see $$(@D)/run.log" > $$@; \
	  fi; \
	fi; \
	echo '$$(call run_key,$(1))' > $$(@D)/run.key; \
	cut -d ' ' -f 2- $$@
endef
$(foreach test,$(TESTS),$(eval $(call test_rule,$(test))))

# the longest tests first, so that their builds start at once
TEST_ORDER := $(filter $(TESTS),$(TESTS_FIRST)) $(filter-out $(TESTS_FIRST),$(TESTS))
TEST_STATUS := $(foreach test,$(TEST_ORDER),$(TEST_DIR)/$(test)/status)

test: $(TEST_STATUS)
	@if [ -z "$(strip $(VERILATE))" ]; then \
	  echo "test: no simulator front end for SIM=$(SIM)"; echo "0 passed, 0 failed"; exit 1; \
	fi
	@if [ -z "$(strip $(TESTS))" ]; then \
	  echo "test: no tests are registered"; echo "0 passed, 0 failed"; exit 1; \
	fi
	@passed=0; failed=0; known=0; \
	for test in $(TESTS); do \
	  status=$$(cut -d ' ' -f 1 $(TEST_DIR)/$$test/status); \
	  if [ "$$status" = pass ]; then \
	    passed=$$((passed + 1)); \
	  elif grep -qx "$$test" <(sed 's/#.*//; s/[[:space:]]*$$//' $(KNOWN_FAILURES)); then \
	    known=$$((known + 1)); echo "known failure: $$test"; \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$known known failures, listed in $(KNOWN_FAILURES)"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed = 0 ]

# The largest legal layer on the default build takes about 8 million
# cycles, so it runs by hand and not in the test suite.
# LAYER_MAX_ARGS=+prefix=N runs its first N instructions only.
LAYER_MAX_ARGS ?=
.PHONY: layer-max
layer-max: $(TEST_DIR)/model/top_default/stamp
	@if [ "$$(cat $<)" != ok ]; then echo "layer-max: build failed, see $(<D)/build.log"; exit 1; fi
	@mkdir -p $(TEST_DIR)/layer_max
	@cd $(TEST_DIR)/layer_max && $(abspath $(TEST_DIR))/model/top_default/obj/Vtop_default \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) +test=layer_max +case=layer_max \
	  +max_cycles=40000000 $(LAYER_MAX_ARGS) > run.log 2>&1; \
	  code=$$?; grep -E '^(L |activation|running|largest|[0-9]+ cycles|error)' run.log; tail -n 1 run.log; \
	  [ $$code = 0 ] && [ "$$(tail -n 1 run.log)" = "PASS layer_max" ]

include dv/coverage/coverage.mk

.PHONY: run-keys
run-keys:
	@$(foreach test,$(TESTS),echo '$(test) $(call run_key,$(test))';)

# mutants

mutants:
	@BUILD=$(BUILD) dv/mutants/run --enabled

clean:
	rm -rf $(BUILD)

FORCE:
