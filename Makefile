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
VERILATOR_FLAGS := --binary --assert --timing --timescale 1ns/1ps \
  --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style -j 1 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
VERILATOR_CMD = $(VERILATOR) $(VERILATOR_FLAGS) \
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

# coverage: the runs below, built with line, branch and user coverage once per
# testbench, each on the first seed of its test unless NAME_COV_SEEDS is set
COV_DIR := $(BUILD)/coverage
COV_JOBS ?= $(NPROC)
COV_TIMEOUT ?= 900
# compile jobs of the top-level build, the longest one
COV_BUILD_JOBS ?= 4
COV_MIN_LINE ?= 90
COV_MIN_BRANCH ?= 90
COV_EXCLUSIONS := dv/coverage/exclusions.txt
VERILATOR_COVERAGE := verilator_coverage

# top-level runs come first, the longest at the head, so that the top build
# starts first and the unit builds fill the other cores meanwhile
COV_TESTS ?= feed_session_gap feed_watermark top_recovery top_stale top_events feed_corrupt feed_forged \
  feed_retry_dead feed_gaps_nine feed_holes33 feed_below_e top_order_gate top_gap_threshold top_apb_regs \
  top_kills top_backpressure top_reset_mid top_credit top_rate top_auto_kill top_pin_busy top_smoke \
  feed_seq_chaos ctrl_wd ctrl_wd_flood ctrl_kill ctrl_apb gap_rec_random inst_tbl_random pkt_buf line_rx_causes \
  line_rx_random msg_dec_random risk_pipe_directed risk_pipe_random common_stream

cov_seeds = $(or $($(1)_COV_SEEDS),$(firstword $($(1)_SEEDS)))
cov_corpus = $(foreach pair,$(FEED_CORPUS_TESTS),$(if $(filter $(1),$(firstword $(subst :, ,$(pair)))),\
  $(CORPUS_DIR)/$(lastword $(subst :, ,$(pair))).txt)) $(if $(filter top_order_rate_feed,$(1)),$(CORPUS_DIR)/msgs.txt)
COV_RUNS := $(foreach test,$(COV_TESTS),$(foreach seed,$(call cov_seeds,$(test)),$(COV_DIR)/run/$(test)/$(seed)/result))
UNKNOWN_COV_TESTS := $(filter-out $(TESTS),$(COV_TESTS))

.PHONY: coverage coverage-runs coverage-report

coverage:
ifneq ($(UNKNOWN_COV_TESTS),)
	@echo "coverage: not registered: $(UNKNOWN_COV_TESTS)"; exit 1
endif
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@$(MAKE) --no-print-directory -k -j$(COV_JOBS) coverage-runs; \
	$(MAKE) --no-print-directory coverage-report

# the report alone, on the runs already in COV_DIR
coverage-report:
	@status=0; \
	scripts/test_summary.sh /dev/null $(COV_RUNS) | tee $(COV_DIR)/runs.txt; \
	[ "$${PIPESTATUS[0]}" -eq 0 ] || status=1; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat \
	  $(patsubst %/result,%/coverage.dat,$(COV_RUNS)) >$(COV_DIR)/merge.log 2>&1 \
	  || { echo "coverage: merge failed ($(COV_DIR)/merge.log)"; status=1; }; \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  >>$(COV_DIR)/merge.log 2>&1 || { echo "coverage: annotation failed ($(COV_DIR)/merge.log)"; status=1; }; \
	python3 scripts/coverage_report.py $(COV_DIR)/merged.dat $(RTL_F) $(COV_EXCLUSIONS) $(COV_DIR) \
	  $(COV_MIN_LINE) $(COV_MIN_BRANCH) || status=1; \
	exit $$status

coverage-runs: $(COV_RUNS)

# one build per testbench top, with the file list of the first test that names it
$(foreach test,$(COV_TESTS),$(if $(COV_F_$($(test)_TOP)),,$(eval COV_F_$($(test)_TOP) := $($(test)_F))))

$(COV_DIR)/bench/%/obj/sim:
	@mkdir -p $(COV_DIR)/bench/$*
	@echo "coverage: building $*"
	@$(VERILATOR) $(VERILATOR_FLAGS) --build-jobs $(if $(filter tb_top,$*),$(COV_BUILD_JOBS),1) --coverage-line --coverage-user -f $(COV_F_$*) --top-module $* \
	  -Mdir $(@D) -o sim >$(COV_DIR)/bench/$*/build.log 2>&1 \
	  || { echo "coverage: build of $* failed ($(COV_DIR)/bench/$*/build.log)"; exit 1; }

$(foreach test,$(COV_TESTS),$(foreach seed,$(call cov_seeds,$(test)),\
  $(eval $(COV_DIR)/run/$(test)/$(seed)/result: $(COV_DIR)/bench/$($(test)_TOP)/obj/sim $(call cov_corpus,$(test)))))

$(COV_DIR)/run/%/result:
	@rm -rf $(@D) && mkdir -p $(@D)
	@scripts/run_test.sh $@ $(or $($(firstword $(subst /, ,$*))_COV_TIMEOUT),$(COV_TIMEOUT)) \
	  $(firstword $(subst /, ,$*)) $(lastword $(subst /, ,$*)) -- \
	  $(COV_DIR)/bench/$($(firstword $(subst /, ,$*))_TOP)/obj/sim +verilator+seed+$(lastword $(subst /, ,$*)) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(@D)/coverage.dat $($(firstword $(subst /, ,$*))_ARGS)
