# synthesis at the ASAP7 slow corner

SYNTH_PLATFORM = $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS ?= 4

# standard cells first: the first library sets the time unit (ps)
SYNTH_CELL_LIBS = $(addprefix $(SYNTH_PLATFORM)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

# macros that the RAM wrappers instantiate, one for each model in rtl/models
SYNTH_MACROS = $(filter fakeram% fakeregfile%,$(basename $(notdir $(wildcard rtl/models/*.v))))
SYNTH_MACRO_LIBS = $(addprefix $(SYNTH_PLATFORM)/lib/NLDM/,$(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

SYNTH_LEFS = $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(SYNTH_PLATFORM)/lef/,$(addsuffix .lef,$(SYNTH_MACROS)))

# the platform's own exclusions
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call SYNTH_CMD,top,file_list,sdc,out_dir,parameters)
# exit 0 only if the run ends with no error and every SDC command ran
# (--run-record turns a failed SDC command into a non-zero exit)
SYNTH_CMD = set -o pipefail; \
  if [ -z "$(FLOW_HOME)" ]; then echo "synth: FLOW_HOME is not set"; exit 1; fi; \
  for file in $(SYNTH_LIBS) $(SYNTH_LEFS); do \
    [ -f $$file ] || { echo "synth: missing $$file"; exit 1; }; \
  done; \
  rm -rf $(4) && mkdir -p $(4) && \
  gatesyn --run-record $(4)/run.json tools/synth.tcl $(4) $(1) $(2) $(3) $(SYNTH_THREADS) \
    '$(5)' '$(SYNTH_LIBS)' '$(SYNTH_LEFS)' '$(SYNTH_DONT_USE)' 2>&1 | tee $(4)/synth.log && \
  cat $(4)/summary.txt
