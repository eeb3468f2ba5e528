SHELL := /bin/bash
.DEFAULT_GOAL := test

NPROC := $(shell nproc)
BUILD := build

# design under lint and synthesis lint
RTL_F ?= rtl/aw_ptr.f
MODELS_F ?= rtl/aw_ptr_models.f
TOP ?= aw_ptr_top

# test runs
TEST_TIMEOUT ?= 300
TEST_SIM ?= sim
KNOWN_ISSUES := dv/known_issues.txt

# Murphi models
MODEL_TIMEOUT ?= 300

# synthesis: full size at the top's default parameters unless SYNTH_PARAMS
# gives others, such as "N_INST=1024 BUF_CELLS=256"
SYNTH_SDC := syn/aw_ptr.sdc
SYNTH_PARAMS ?=
SYNTH_DIR ?= $(BUILD)/synth

include tools/tools.mk

# source files named in a file list, without options and comments
list_sources = $(filter %.v %.sv,$(shell sed -e 's|//.*||' -e 's|\#.*||' $(1)))
MODEL_FILES := $(call list_sources,$(MODELS_F))

# test registry: each fragment appends to TESTS and defines NAME_F, NAME_TOP,
# NAME_DUT, NAME_SEEDS and NAME_ARGS (and may set NAME_TIMEOUT)
TESTS :=
include $(wildcard dv/unit/*/tests.mk dv/top/tests.mk)

SELECTED_TESTS := $(if $(T),$(T),$(TESTS))
UNKNOWN_TESTS := $(filter-out $(TESTS),$(SELECTED_TESTS))
TEST_DIR := $(BUILD)/$(if $(filter verilator,$(TEST_SIM)),vtest,test)
RUNS := $(foreach test,$(SELECTED_TESTS),\
  $(foreach seed,$($(test)_SEEDS),$(TEST_DIR)/$(test)/$(seed)/result))

# Verilator build and run of one test: $(call VERILATOR_CMD,list,top,seed,dir,plusargs)
VERILATOR := verilator
VERILATOR_CMD = $(VERILATOR) --binary --assert --timing --timescale 1ns/1ps \
  --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style -j 1 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -f $(1) --top-module $(2) -Mdir $(4)/obj -o sim >$(4)/build.log 2>&1 \
  && $(4)/obj/sim +verilator+seed+$(3) +verilator+rand+reset+2 $(5)

run_name = $(word 3,$(subst /, ,$(1)))
run_seed = $(word 4,$(subst /, ,$(1)))
run_command = $(if $(filter verilator,$(TEST_SIM)),\
  bash -c '$(call VERILATOR_CMD,$($(2)_F),$($(2)_TOP),$(3),$(4),$($(2)_ARGS))',\
  $(call SIM_CMD,$($(2)_F),$($(2)_TOP),$(3),$($(2)_DUT),$(4),$($(2)_ARGS)))

.PHONY: lint test test-verilator test-runs elab synth model mutants clean FORCE

lint:
	@status=0; \
	echo "lint: Verilator -Wall on $(RTL_F), top $(TOP)"; \
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) lint/verilator.vlt \
	  -f $(RTL_F) -f $(MODELS_F) || status=1; \
	echo "lint: slang on $(RTL_F), top $(TOP)"; \
	slang -q --top $(TOP) -f lint/slang.args -f $(RTL_F) -f $(MODELS_F) || status=1; \
	if [ $$status -eq 0 ]; then echo "lint: passed"; else echo "lint: failed"; fi; \
	exit $$status

test:
ifneq ($(UNKNOWN_TESTS),)
	@echo "test: not registered: $(UNKNOWN_TESTS)"; exit 1
endif
	@rm -f $(RUNS)
	@$(MAKE) --no-print-directory -k -j$(NPROC) test-runs
	@scripts/test_summary.sh $(KNOWN_ISSUES) $(RUNS)

test-verilator:
	@$(MAKE) --no-print-directory test TEST_SIM=verilator

test-runs: $(RUNS)

$(TEST_DIR)/%/result: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)
	@scripts/run_test.sh $@ $(or $($(call run_name,$@)_TIMEOUT),$(TEST_TIMEOUT)) \
	  $(call run_name,$@) $(call run_seed,$@) -- \
	  $(call run_command,$@,$(call run_name,$@),$(call run_seed,$@),$(@D))

elab:
	$(call ELAB_CMD,$(TOP),$(RTL_F),$(MODEL_FILES))

synth:
	@$(call SYNTH_CMD,$(TOP),$(RTL_F),$(SYNTH_SDC),$(SYNTH_DIR),$(SYNTH_PARAMS))

model:
	@scripts/run_models.sh $(BUILD)/model $(MODEL_TIMEOUT) $(wildcard model/*.m)

mutants:
	@if [ -f dv/mutants/run.sh ]; then \
	  bash dv/mutants/run.sh; \
	else \
	  echo "mutants: no table yet"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)

FORCE:
