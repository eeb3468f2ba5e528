# layout and netlist checks of one unit at a time

PNR_EXE := $(shell command -v laypnr)
PNR_CORES ?= 4

# the flow's last step: finish, or an earlier one such as place or cts
PNR_FLOW_TARGET ?= finish
PNR_CONFIG = $(abspath syn/pnr/config.mk)
PNR_SDC = syn/pnr/constraint.sdc

# unit synthesis: the netlist, its inner stages for the equivalence check and
# the macros it places
# $(call PNR_SYNTH_CMD,module,parameters,dir)
PNR_SYNTH_CMD = gatesyn --run-record $(3)/run.json --top $(1) \
  $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) $(foreach lef,$(SYNTH_LEFS),--lef $(lef)) \
  $(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') \
  --sdc $(PNR_SDC) --same-polarity --threads $(PNR_CORES) \
  --stages $(3)/stages --stat $(3)/stat.txt --removed $(3)/removed.txt \
  $(foreach parameter,$(2),-G $(parameter)) -o $(3)/$(1).v -f $(RTL_F) >$(3)/synth.log 2>&1 \
  && { grep -o '\bfake[a-z0-9_]*' $(3)/$(1).v | sort -u >$(3)/macros.txt || true; }

# the stock flow through the router; TMPDIR is kept short for the flow's own abc,
# and the macro lists go on one line because a unit may place several kinds
# $(call PNR_FLOW_CMD,unit,module,dir)
PNR_FLOW_CMD = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(abspath $(3)/flow) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  PNR_UNIT=$(1) PNR_TOP=$(2) PNR_NETLIST=$(abspath $(3)/$(2).v) \
  PNR_MACROS="$$(tr '\n' ' ' <$(3)/macros.txt)" PNR_MACRO_LEFS="$$(tr '\n' ' ' <$(3)/macro_lefs.txt)" \
  $(PNR_FLOW_TARGET) >$(3)/flow.log 2>&1

# equivalence of the routed netlist with the RTL, on the layout's threads; the
# checker refuses inputs in its working folder, so it runs in eq/ with its
# inputs in eq/in
# $(call PNR_EQ_CMD,module,parameters,dir)
PNR_EQ_CMD = rm -rf $(3)/eq && mkdir -p $(3)/eq/in && \
  gatesyn ref --top $(1) $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
    $(foreach parameter,$(2),-G $(parameter)) --findings $(3)/eq/in/findings.txt \
    -o $(3)/eq/in/ref.v -f $(RTL_F) >$(3)/eq/ref.log 2>&1 && \
  cp $(3)/flow/results/asap7/*/base/6_final.v $(3)/eq/in/routed.v && \
  cp -r $(3)/stages $(3)/eq/in/stages && \
  EQ_THREADS=$(PNR_CORES) tools/pnr_eq_job.sh $(1) $(3)/eq/in '$(SYNTH_LIBS)' >$(3)/eq/job.yaml && \
  { cd $(3)/eq && eqcheck --config job.yaml >eq.log 2>&1; \
    case $$? in 0) echo equal;; 1) echo different;; 2) echo undecided;; *) echo refused;; esac \
    >$(abspath $(3))/eq/result.txt; }


# gate-level simulation of the top at the layout size: the table unit and the
# watchdog keep their ports so that the testbench can still watch the commit
# interface and the watchdog's hole input and outputs
GLS_KEEP = aw_inst_tbl aw_stale_wd
GLS_THREADS ?= 1

# $(call GLS_SYNTH_CMD,top,parameters,dir)
GLS_SYNTH_CMD = gatesyn --run-record $(3)/run.json --top $(1) \
  $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) $(foreach lef,$(SYNTH_LEFS),--lef $(lef)) \
  $(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') \
  --sdc $(SYNTH_SDC) --same-polarity $(foreach module,$(GLS_KEEP),--keep $(module)) --keep-ports --threads $(GLS_THREADS) \
  $(foreach parameter,$(2),-G $(parameter)) -o $(3)/$(1)_gates.v -f $(RTL_F) >$(3)/synth.log 2>&1 \
  && sed -i 's/^module $(1) *(/module $(1)_gates (/' $(3)/$(1)_gates.v \
  && grep -q '^module $(1)_gates (' $(3)/$(1)_gates.v

# cell models of the kit, without timing
GLS_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# every register starts unknown: no random start state
# $(call GLS_SIM_CMD,file_list,seed,dir,plusargs)
GLS_SIM_CMD = $(SIM) $(SIM_FLAGS) -nospecify -f $(1) --top tb_top $(call SIM_SEED_FLAGS,$(2)) \
  $(call SIM_WORK_FLAGS,$(3)) $(4)
