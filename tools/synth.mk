# Synthesis of the full-size design, included by tools.mk.

# SYNTHESIS
# Full-size design at the slow corner with the table RAMs on the platform's macros.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_2*.lib*))
SYNTH_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram_512x8.lib $(ASAP7_LIB_DIR)/fakeram7_256x32.lib
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DIR := $(BUILD)/synth

.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	$(GATESYN) --top rjec_top $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --sdc syn/rjec.sdc --same-polarity --threads $(JOBS) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  -D RJEC_ASAP7_MACROS -F $(RTL_FILELIST) -o $(SYNTH_DIR)/rjec_top.v \
	  >$(SYNTH_DIR)/synth.log 2>&1 || { tail -40 $(SYNTH_DIR)/synth.log; false; }
	grep -E '^Note: \[FLOW-04[0-6]\]' $(SYNTH_DIR)/synth.log | tee $(SYNTH_DIR)/summary.txt
	grep -q 'FLOW-040' $(SYNTH_DIR)/summary.txt

