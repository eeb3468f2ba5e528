# tool commands for the makefile

# simulator: compiles and runs in one call, exits 1 on $error or a failed assertion
SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps

# $(call SIM_SEED_FLAGS,seed)
SIM_SEED_FLAGS = --seed $(1)

# random start state of the listed modules: $(call SIM_RANDOM_INIT,seed,modules)
SIM_RANDOM_INIT = --two-state=random:$(1) $(foreach module,$(2),--two-state-module $(module))

# work files of one run go to its own folder: $(call SIM_WORK_FLAGS,dir)
SIM_WORK_FLAGS = --cache $(1)/cache

# $(call SIM_CMD,file_list,top,seed,dut_modules,run_dir,plusargs)
SIM_CMD = $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) $(call SIM_SEED_FLAGS,$(3)) \
  $(call SIM_RANDOM_INIT,$(3),$(4)) $(call SIM_WORK_FLAGS,$(5)) $(6)

# synthesis lint: refuses latches, combinational loops, undriven and multiply
# driven nets; macro models are read as trusted sources
# $(call ELAB_CMD,top,file_list,model_files)
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches \
  $(foreach file,$(3),--ours $(file)) -f $(2)

# version lines for the tool table
TOOL_VERSIONS = poppy --version; gatesyn --version; eqcheck --version; laypnr -version

include tools/synth.mk
include tools/pnr.mk
