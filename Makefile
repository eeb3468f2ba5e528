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

# formal proofs: each dv/formal/*.sby, a few at a time, each within the time-out
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS ?= 4
# the longest proofs start first, so that the short ones fill the other jobs
FORMAL_FIRST := $(addprefix dv/formal/,pkt_free.sby credit_ledger.sby kill_pin.sby credit_limit.sby \
  order_latency.sby kill_evt_kept.sby kill_evt_kept_cover.sby kill_evt_lag.sby kill_evt_lag_cover.sby)
FORMAL_PROOFS ?= $(FORMAL_FIRST) $(filter-out $(FORMAL_FIRST),$(wildcard dv/formal/*.sby))

# synthesis: full size at the top's default parameters unless SYNTH_PARAMS
# gives others, such as "N_INST=1024 BUF_CELLS=256"
SYNTH_SDC := syn/aw_ptr.sdc
SYNTH_PARAMS ?=
SYNTH_DIR ?= $(BUILD)/synth

# layout: each unit of the top at the layout size, one at a time, outside CI
PNR_DIR ?= $(BUILD)/pnr
PNR_UNITS ?= u_msg_dec u_ord_parse u_rx_a u_ctrl u_kill_ctl u_risk_pipe u_inst_tbl \
  u_feed_seq u_stale_wd u_pkt_buf
PNR_LAYOUT_SIZE := N_INST=1024 BUF_CELLS=256
u_rx_a_MODULE := aw_line_rx
u_rx_a_PARAMS := LINE=0 BUF_CELLS=256
u_pkt_buf_MODULE := aw_pkt_buf
u_pkt_buf_PARAMS := BUF_CELLS=256
u_feed_seq_MODULE := aw_feed_seq
u_feed_seq_PARAMS := BUF_CELLS=256
u_msg_dec_MODULE := aw_msg_dec
u_msg_dec_PARAMS :=
u_inst_tbl_MODULE := aw_inst_tbl
u_inst_tbl_PARAMS := N_INST=1024
u_stale_wd_MODULE := aw_stale_wd
u_stale_wd_PARAMS :=
u_ord_parse_MODULE := aw_ord_parse
u_ord_parse_PARAMS := N_INST=1024
u_risk_pipe_MODULE := aw_risk_pipe
u_risk_pipe_PARAMS := N_INST=1024
u_kill_ctl_MODULE := aw_kill_ctl
u_kill_ctl_PARAMS := N_INST=1024
u_ctrl_MODULE := aw_ctrl
u_ctrl_PARAMS := N_INST=1024 BUF_CELLS=256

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

.PHONY: lint test test-verilator test-runs elab synth pnr pnr-unit pnr-synth pnr-layout pnr-eq \
  pnr-table gls gls-netlist gls-sim model formal mutants clean FORCE

# the Verilator and slang passes run side by side, each to its own log,
# which is printed once both have ended
LINT_DIR := $(BUILD)/lint

lint:
	@mkdir -p $(LINT_DIR); \
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) lint/verilator.vlt \
	  -f $(RTL_F) -f $(MODELS_F) >$(LINT_DIR)/verilator.log 2>&1 & verilator_pid=$$!; \
	slang -q --top $(TOP) -f lint/slang.args -f $(RTL_F) -f $(MODELS_F) \
	  >$(LINT_DIR)/slang.log 2>&1 & slang_pid=$$!; \
	status=0; \
	wait $$verilator_pid || status=1; \
	echo "lint: Verilator -Wall on $(RTL_F), top $(TOP)"; \
	cat $(LINT_DIR)/verilator.log; \
	wait $$slang_pid || status=1; \
	echo "lint: slang on $(RTL_F), top $(TOP)"; \
	cat $(LINT_DIR)/slang.log; \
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

# the unit table counts each logic cell with the unit of the register or macro
# it feeds, and lists the largest register groups of each unit
synth:
	@$(call SYNTH_CMD,$(TOP),$(RTL_F),$(SYNTH_SDC),$(SYNTH_DIR),$(SYNTH_PARAMS))
	@scripts/netlist_units.py $(SYNTH_DIR)/$(TOP).v 8 >$(SYNTH_DIR)/units.txt \
	  || { echo "synth: the unit table could not be written"; exit 1; }
	@sed -n '1,/^total /p' $(SYNTH_DIR)/units.txt

# pnr runs every unit in turn, and fails if any step of any unit fails or
# the table finds a missing or unreadable report; PNR_ONE=unit runs one unit
PNR_UNIT_DIR = $(PNR_DIR)/$(PNR_ONE)
PNR_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
PNR_ONE_MODULE = $($(PNR_ONE)_MODULE)
PNR_ONE_PARAMS = $($(PNR_ONE)_PARAMS)

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_ONE=$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-table || status=1; \
	exit $$status

pnr-unit:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-layout
	@$(MAKE) --no-print-directory pnr-eq

pnr-synth:
	@if [ -z "$(PNR_ONE_MODULE)" ]; then echo "pnr: unknown unit '$(PNR_ONE)'"; exit 1; fi
	@rm -rf $(PNR_UNIT_DIR) && mkdir -p $(PNR_UNIT_DIR)
	@echo "pnr: $(PNR_ONE): synthesis of $(PNR_ONE_MODULE) $(PNR_ONE_PARAMS)"
	@$(call PNR_SYNTH_CMD,$(PNR_ONE_MODULE),$(PNR_ONE_PARAMS),$(PNR_UNIT_DIR)) \
	  || { echo "pnr: $(PNR_ONE): synthesis failed, see $(PNR_UNIT_DIR)/synth.log"; exit 1; }

pnr-layout:
	@echo "pnr: $(PNR_ONE): layout"
	@rm -rf $(PNR_UNIT_DIR)/flow $(PNR_UNIT_DIR)/lef $(PNR_UNIT_DIR)/eq
	@syn/pnr/macro_abstract.sh $(PNR_PLATFORM_DIR)/lef $(abspath $(PNR_UNIT_DIR))/lef \
	  $$(cat $(PNR_UNIT_DIR)/macros.txt) >$(PNR_UNIT_DIR)/macro_lefs.txt
	@$(call PNR_FLOW_CMD,$(PNR_ONE),$(PNR_ONE_MODULE),$(PNR_UNIT_DIR)) \
	  || { echo "pnr: $(PNR_ONE): layout failed, see $(PNR_UNIT_DIR)/flow.log"; exit 1; }

pnr-eq:
	@echo "pnr: $(PNR_ONE): equivalence of the routed netlist"
	@$(call PNR_EQ_CMD,$(PNR_ONE_MODULE),$(PNR_ONE_PARAMS),$(PNR_UNIT_DIR)) \
	  || { echo "pnr: $(PNR_ONE): equivalence check did not run"; exit 1; }
	@result=$$(cat $(PNR_UNIT_DIR)/eq/result.txt); \
	if [ "$$result" != equal ]; then echo "pnr: $(PNR_ONE): equivalence $$result"; exit 1; fi

pnr-table:
	@scripts/pnr_table.py $(PNR_DIR) $(PNR_UNITS)

# gate-level run of one top-level test on the netlist of the top at the layout
# size, from unknown register values, with a check that every control output
# is known once reset is released
GLS_DIR ?= $(BUILD)/gls
GLS_TEST ?= top_smoke
GLS_SEED ?= 1
GLS_TIMEOUT ?= 7200
GLS_N_INST := 1024
GLS_BUF_CELLS := 256
GLS_RUN = $(GLS_DIR)/$(GLS_TEST)/$(GLS_SEED)

gls:
	@$(MAKE) --no-print-directory gls-netlist
	@$(MAKE) --no-print-directory gls-sim

gls-netlist:
	@rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)
	@echo "gls: synthesis of $(TOP) at N_INST=$(GLS_N_INST) BUF_CELLS=$(GLS_BUF_CELLS)"
	@$(call GLS_SYNTH_CMD,$(TOP),N_INST=$(GLS_N_INST) BUF_CELLS=$(GLS_BUF_CELLS),$(GLS_DIR)) \
	  || { echo "gls: synthesis failed, see $(GLS_DIR)/synth.log"; exit 1; }

gls-sim:
	@test -f $(GLS_DIR)/$(TOP)_gates.v || { echo "gls: no netlist, run make gls-netlist"; exit 1; }
	@scripts/gls_wrapper.py rtl/top/$(TOP).v $(TOP)_gates $(GLS_N_INST) $(GLS_BUF_CELLS) \
	  >$(GLS_DIR)/$(TOP)_wrapper.v
	@{ echo "+define+AW_N_INST=$(GLS_N_INST)+AW_BUF_CELLS=$(GLS_BUF_CELLS)"; \
	  echo "+incdir+rtl/include"; \
	  for file in $(GLS_CELL_MODELS); do echo $$file; done; \
	  echo "-f $(MODELS_F)"; \
	  echo "$(GLS_DIR)/$(TOP)_gates.v"; \
	  echo "$(GLS_DIR)/$(TOP)_wrapper.v"; \
	  echo "dv/gls/aw_gls_known_chk.sv"; \
	  echo "dv/gls/aw_gls_binds.sv"; \
	  sed -e '\|^-f $(RTL_F)|d' -e '\|^-f dv/sva/aw_sva.f|d' $($(GLS_TEST)_F); \
	} >$(GLS_DIR)/gls.f
	@rm -rf $(GLS_RUN) && mkdir -p $(GLS_RUN)
	@echo "gls: $(GLS_TEST) seed $(GLS_SEED) on the netlist"
	@scripts/run_test.sh $(GLS_RUN)/result $(GLS_TIMEOUT) $(GLS_TEST)_gates $(GLS_SEED) -- \
	  $(call GLS_SIM_CMD,$(GLS_DIR)/gls.f,$(GLS_SEED),$(GLS_RUN),$($(GLS_TEST)_ARGS))
	@cat $(GLS_RUN)/result; grep -q '^PASS' $(GLS_RUN)/result

model:
	@scripts/run_models.sh $(BUILD)/model $(MODEL_TIMEOUT) $(wildcard model/*.m)

formal:
	@KNOWN_ISSUES=$(KNOWN_ISSUES) scripts/formal.sh $(FORMAL_DIR) $(FORMAL_TIMEOUT) $(FORMAL_JOBS) $(FORMAL_PROOFS)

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
# tests listed in dv/known_issues.txt stay out of this set, because a failed run fails the target
# every run of the set hits a line, branch or cover point that no other run of it hits
COV_TESTS ?= feed_retry_dead feed_session_gap feed_corrupt feed_watermark top_gap_threshold top_rate \
  top_reset_mid top_cov_no_slot top_credit feed_holes33 feed_below_e top_auto_kill top_apb_regs top_no_cell \
  top_backpressure feed_forged top_events top_cov_overflow top_pin_busy top_line_outcomes top_claim_gap_large \
  top_kills feed_seq_chaos ctrl_wd_flood ctrl_wd pkt_buf msg_dec_random ctrl_apb ctrl_kill risk_pipe_random \
  gap_rec_random ctrl_wd_park ctrl_kill_rejwr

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
