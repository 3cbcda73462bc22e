# Synthesis of the full-size design, included by tools.mk.

# SYNTHESIS
# Full-size design at the slow corner with the table RAMs on the platform's macros.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_2*.lib*))
SYNTH_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram_512x8.lib $(ASAP7_LIB_DIR)/fakeram7_256x32.lib
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DIR := $(BUILD)/synth

.PHONY: synth synth-engine
synth: synth-engine synth-cone synth-puw synth-tag synth-menu

synth-engine:
	mkdir -p $(SYNTH_DIR)
	$(GATESYN) --top rjec_top $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --sdc syn/rjec.sdc --same-polarity --threads $(JOBS) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  -D RJEC_ASAP7_MACROS -F $(RTL_FILELIST) -o $(SYNTH_DIR)/rjec_top.v \
	  >$(SYNTH_DIR)/synth.log 2>&1 || { tail -40 $(SYNTH_DIR)/synth.log; false; }
	grep -E '^Note: \[FLOW-04[0-6]\]' $(SYNTH_DIR)/synth.log | tee $(SYNTH_DIR)/summary.txt
	grep -q 'FLOW-040' $(SYNTH_DIR)/summary.txt

# CONE FINDER
# Same corner and cells as above, with the finder's own constraints. While the
# block is incomplete, a unit can be taken alone, for example
# SYNTH_CONE_TOP=rjec_cone_search with a file list of its sources.
SYNTH_CONE_TOP ?= rjec_cone_top
SYNTH_CONE_FILELIST ?= rtl/cone/rjec_cone.f
SYNTH_CONE_DIR = $(BUILD)/synth-cone

.PHONY: synth-cone
synth-cone:
	mkdir -p $(SYNTH_CONE_DIR)
	$(GATESYN) --top $(SYNTH_CONE_TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS)) \
	  --sdc syn/rjec_cone.sdc --same-polarity --threads $(JOBS) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  -F $(SYNTH_CONE_FILELIST) -o $(SYNTH_CONE_DIR)/$(SYNTH_CONE_TOP).v \
	  >$(SYNTH_CONE_DIR)/synth.log 2>&1 || { tail -40 $(SYNTH_CONE_DIR)/synth.log; false; }
	grep -E '^Note: \[FLOW-04[0-6]\]' $(SYNTH_CONE_DIR)/synth.log | tee $(SYNTH_CONE_DIR)/summary.txt
	grep -q 'FLOW-040' $(SYNTH_CONE_DIR)/summary.txt

# WEIGHTING UNIT
# Same corner and cells, with the weighting unit's constraints. A unit can be
# taken alone, for example SYNTH_PUW_TOP=rjec_puw_decide, and each top gets a
# folder of its own.
SYNTH_PUW_TOP ?= rjec_puw_top
SYNTH_PUW_FILELIST ?= rtl/puw/rjec_puw.f
SYNTH_PUW_DIR = $(BUILD)/synth-puw/$(SYNTH_PUW_TOP)

.PHONY: synth-puw
synth-puw:
	mkdir -p $(SYNTH_PUW_DIR)
	$(GATESYN) --top $(SYNTH_PUW_TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS)) \
	  --sdc syn/rjec_puw.sdc --same-polarity --threads $(JOBS) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  -F $(SYNTH_PUW_FILELIST) -o $(SYNTH_PUW_DIR)/$(SYNTH_PUW_TOP).v \
	  >$(SYNTH_PUW_DIR)/synth.log 2>&1 || { tail -40 $(SYNTH_PUW_DIR)/synth.log; false; }
	grep -E '^Note: \[FLOW-04[0-6]\]' $(SYNTH_PUW_DIR)/synth.log | tee $(SYNTH_PUW_DIR)/summary.txt
	grep -q 'FLOW-040' $(SYNTH_PUW_DIR)/summary.txt

# JET TAGGER
# Same corner and cells, with the tagger's constraints and its release line on
# the platform's 128 x 64 register file. A unit can be taken
# alone, for example SYNTH_TAG_TOP=rjec_tag_forest with a file list of its
# sources, and each top gets a folder of its own.
SYNTH_TAG_TOP ?= rjec_tag_top
SYNTH_TAG_FILELIST ?= rtl/tag/rjec_tag.f
SYNTH_TAG_DIR = $(BUILD)/synth-tag/$(SYNTH_TAG_TOP)
SYNTH_TAG_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib

.PHONY: synth-tag
synth-tag:
	mkdir -p $(SYNTH_TAG_DIR)
	$(GATESYN) --top $(SYNTH_TAG_TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_TAG_MACRO_LIBS)) \
	  --sdc syn/rjec_tag.sdc --same-polarity --threads $(JOBS) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  -D RJEC_ASAP7_MACROS -F $(SYNTH_TAG_FILELIST) -o $(SYNTH_TAG_DIR)/$(SYNTH_TAG_TOP).v \
	  >$(SYNTH_TAG_DIR)/synth.log 2>&1 || { tail -40 $(SYNTH_TAG_DIR)/synth.log; false; }
	grep -E '^Note: \[FLOW-04[0-6]\]' $(SYNTH_TAG_DIR)/synth.log | tee $(SYNTH_TAG_DIR)/summary.txt
	grep -q 'FLOW-040' $(SYNTH_TAG_DIR)/summary.txt

# MENU UNIT
# Same corner and cells, with the menu unit's constraints and its decision line
# on the platform's 128 x 64 register file. A unit can be taken alone, for
# example SYNTH_MENU_TOP=rjec_menu_pairs, and each top gets a folder of its own.
SYNTH_MENU_TOP ?= rjec_menu_top
SYNTH_MENU_FILELIST ?= rtl/menu/rjec_menu.f
SYNTH_MENU_DIR = $(BUILD)/synth-menu/$(SYNTH_MENU_TOP)

.PHONY: synth-menu
synth-menu:
	mkdir -p $(SYNTH_MENU_DIR)
	$(GATESYN) --top $(SYNTH_MENU_TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_TAG_MACRO_LIBS)) \
	  --sdc syn/rjec_menu.sdc --same-polarity --threads $(JOBS) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  -D RJEC_ASAP7_MACROS -F $(SYNTH_MENU_FILELIST) -o $(SYNTH_MENU_DIR)/$(SYNTH_MENU_TOP).v \
	  >$(SYNTH_MENU_DIR)/synth.log 2>&1 || { tail -40 $(SYNTH_MENU_DIR)/synth.log; false; }
	grep -E '^Note: \[FLOW-04[0-6]\]' $(SYNTH_MENU_DIR)/synth.log | tee $(SYNTH_MENU_DIR)/summary.txt
	grep -q 'FLOW-040' $(SYNTH_MENU_DIR)/summary.txt
