# Layout, equivalence and netlist checks, included by tools.mk.

# BLOCKS
# The engine's steps are pnr-*, the cone finder's pnr-cone-*, the weighting
# unit's pnr-puw-* and the jet tagger's pnr-tag-*. One recipe serves all four,
# and each step takes its block's settings below.
PNR_ENGINE_STEPS := pnr-synth pnr-layout pnr-check pnr-equivalence pnr-reset pnr-netlist-test
PNR_CONE_STEPS := $(subst pnr-,pnr-cone-,$(PNR_ENGINE_STEPS))
PNR_PUW_STEPS := $(subst pnr-,pnr-puw-,$(PNR_ENGINE_STEPS))
PNR_TAG_STEPS := $(subst pnr-,pnr-tag-,$(PNR_ENGINE_STEPS))

$(PNR_ENGINE_STEPS): PNR_TOP = rjec_top
$(PNR_ENGINE_STEPS): PNR_DIR = $(BUILD)/pnr
$(PNR_ENGINE_STEPS): PNR_FILELIST = $(RTL_FILELIST)
$(PNR_ENGINE_STEPS): PNR_SDC = syn/rjec.sdc
$(PNR_ENGINE_STEPS): PNR_CONFIG = syn/config.mk
$(PNR_ENGINE_STEPS): PNR_MACRO_LIBS = $(SYNTH_MACRO_LIBS)
$(PNR_ENGINE_STEPS): PNR_DEFINES = RJEC_ASAP7_MACROS
$(PNR_ENGINE_STEPS): PNR_SIM_MODELS = $(ROOT)/dv/gate/rjec_fakeram_models.v
$(PNR_ENGINE_STEPS): PNR_RESET_TB = rjec_reset_tb
$(PNR_ENGINE_STEPS): PNR_NETLIST_TB = rjec_netlist_tb
$(PNR_ENGINE_STEPS): PNR_TEST_MODULE = test_top_throughput
$(PNR_ENGINE_STEPS): PNR_TEST_NAME = back_to_back_full_slots
# The RTL proof takes x as any value, because the reads past the edge table
# and the knot RAM (SV-276) are x in the reference and free in synthesis.
$(PNR_ENGINE_STEPS): PNR_RTL_CLAIMS = mode:~replace golden_x:~dont_care coarse_cells:~true \
  reset:~{rst_ni:~0} reset_cycles:~4 hints:~['in/stages']

$(PNR_CONE_STEPS): PNR_TOP = rjec_cone_top
$(PNR_CONE_STEPS): PNR_DIR = $(BUILD)/pnr-cone
$(PNR_CONE_STEPS): PNR_FILELIST = $(CONE_FILELIST)
$(PNR_CONE_STEPS): PNR_SDC = syn/rjec_cone.sdc
$(PNR_CONE_STEPS): PNR_CONFIG = syn/cone_config.mk
$(PNR_CONE_STEPS): PNR_MACRO_LIBS =
$(PNR_CONE_STEPS): PNR_DEFINES =
$(PNR_CONE_STEPS): PNR_SIM_MODELS =
$(PNR_CONE_STEPS): PNR_RESET_TB = rjec_cone_reset_tb
$(PNR_CONE_STEPS): PNR_NETLIST_TB = rjec_cone_netlist_tb
$(PNR_CONE_STEPS): PNR_TEST_MODULE = cone.top.test_cone_throughput
$(PNR_CONE_STEPS): PNR_TEST_NAME = full_slots
$(PNR_CONE_STEPS): PNR_RTL_CLAIMS = mode:~replace golden_x:~free coarse_cells:~true \
  reset:~{rst_ni:~0} reset_cycles:~4 hints:~['in/stages']

$(PNR_PUW_STEPS): PNR_TOP = rjec_puw_top
$(PNR_PUW_STEPS): PNR_DIR = $(BUILD)/pnr-puw
$(PNR_PUW_STEPS): PNR_FILELIST = $(PUW_FILELIST)
$(PNR_PUW_STEPS): PNR_SDC = syn/rjec_puw.sdc
$(PNR_PUW_STEPS): PNR_CONFIG = syn/puw_config.mk
$(PNR_PUW_STEPS): PNR_MACRO_LIBS =
$(PNR_PUW_STEPS): PNR_DEFINES =
$(PNR_PUW_STEPS): PNR_SIM_MODELS =
$(PNR_PUW_STEPS): PNR_RESET_TB = rjec_puw_reset_tb
$(PNR_PUW_STEPS): PNR_NETLIST_TB = rjec_puw_netlist_tb
$(PNR_PUW_STEPS): PNR_TEST_MODULE = puw.top.test_puw_throughput
$(PNR_PUW_STEPS): PNR_TEST_NAME = full_slots
$(PNR_PUW_STEPS): PNR_RTL_CLAIMS = mode:~replace golden_x:~free coarse_cells:~true \
  reset:~{rst_ni:~0} reset_cycles:~4 hints:~['in/stages']

$(PNR_TAG_STEPS): PNR_TOP = rjec_tag_top
$(PNR_TAG_STEPS): PNR_DIR = $(BUILD)/pnr-tag
$(PNR_TAG_STEPS): PNR_FILELIST = $(TAG_FILELIST)
$(PNR_TAG_STEPS): PNR_SDC = syn/rjec_tag.sdc
$(PNR_TAG_STEPS): PNR_CONFIG = syn/tag_config.mk
$(PNR_TAG_STEPS): PNR_MACRO_LIBS = $(SYNTH_TAG_MACRO_LIBS)
$(PNR_TAG_STEPS): PNR_DEFINES = RJEC_ASAP7_MACROS
$(PNR_TAG_STEPS): PNR_SIM_MODELS = $(ROOT)/dv/gate/rjec_fakeregfile_model.v
$(PNR_TAG_STEPS): PNR_RESET_TB = rjec_tag_reset_tb
$(PNR_TAG_STEPS): PNR_NETLIST_TB = rjec_tag_netlist_tb
$(PNR_TAG_STEPS): PNR_TEST_MODULE = tag.top.test_tag_throughput
$(PNR_TAG_STEPS): PNR_TEST_NAME = full_slots
$(PNR_TAG_STEPS): PNR_RTL_CLAIMS = mode:~replace golden_x:~free coarse_cells:~true \
  reset:~{rst_ni:~0} reset_cycles:~4 hints:~['in/stages']

# LAYOUT
# Synthesis for the layout keeps its inner stages, which guide the equivalence
# proof. The stock flow places and routes on laypnr from the block's config.
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_NETLIST = $(PNR_DIR)/synth/$(PNR_TOP).v
PNR_FLOW_DIR = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW_DIR)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_FLOW_DIR)/reports/asap7/$(PNR_TOP)/base
PNR_LOGS = $(PNR_FLOW_DIR)/logs/asap7/$(PNR_TOP)/base
PNR_EQ_DIR = $(PNR_DIR)/eqcheck
PNR_WC_LIBS = $(SYNTH_CELL_LIBS) $(PNR_MACRO_LIBS)
PNR_BC_LIBS = $(subst _SS_,_FF_,$(PNR_WC_LIBS))
PNR_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
comma := ,
PNR_FLOW = $(MAKE) -C $(PNR_FLOW_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/$(PNR_CONFIG) WORK_HOME=$(PNR_FLOW_DIR) \
  SYNTH_NETLIST_FILES=$(PNR_NETLIST) NUM_CORES=$(JOBS) \
  OPENROAD_EXE=$$(command -v $(LAYPNR))

.PHONY: pnr pnr-engine pnr-cone pnr-puw pnr-tag $(PNR_ENGINE_STEPS) $(PNR_CONE_STEPS) \
  $(PNR_PUW_STEPS) $(PNR_TAG_STEPS)
pnr: pnr-engine pnr-cone pnr-puw pnr-tag
pnr-engine: pnr-check pnr-equivalence pnr-reset pnr-netlist-test
pnr-cone: pnr-cone-check pnr-cone-equivalence pnr-cone-reset pnr-cone-netlist-test
pnr-puw: pnr-puw-check pnr-puw-equivalence pnr-puw-reset pnr-puw-netlist-test
pnr-tag: pnr-tag-check pnr-tag-equivalence pnr-tag-reset pnr-tag-netlist-test

pnr-layout: pnr-synth
pnr-check pnr-equivalence pnr-reset: pnr-layout
pnr-netlist-test: pnr-synth
pnr-cone-layout: pnr-cone-synth
pnr-cone-check pnr-cone-equivalence pnr-cone-reset: pnr-cone-layout
pnr-cone-netlist-test: pnr-cone-synth
pnr-puw-layout: pnr-puw-synth
pnr-puw-check pnr-puw-equivalence pnr-puw-reset: pnr-puw-layout
pnr-puw-netlist-test: pnr-puw-synth
pnr-tag-layout: pnr-tag-synth
pnr-tag-check pnr-tag-equivalence pnr-tag-reset: pnr-tag-layout
pnr-tag-netlist-test: pnr-tag-synth

pnr-synth pnr-cone-synth pnr-puw-synth pnr-tag-synth:
	mkdir -p $(PNR_DIR)/synth
	rm -rf $(PNR_DIR)/synth/stages
	$(GATESYN) --top $(PNR_TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(PNR_MACRO_LIBS)) \
	  --sdc $(PNR_SDC) --same-polarity --threads $(JOBS) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  $(addprefix -D ,$(PNR_DEFINES)) -F $(PNR_FILELIST) --stages $(PNR_DIR)/synth/stages \
	  -o $(PNR_NETLIST) >$(PNR_DIR)/synth/synth.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/synth/synth.log; false; }
	grep -E '^Note: \[FLOW-04[0-6]\]' $(PNR_DIR)/synth/synth.log | tee $(PNR_DIR)/synth/summary.txt
	grep -q 'FLOW-040' $(PNR_DIR)/synth/summary.txt

pnr-layout pnr-cone-layout pnr-puw-layout pnr-tag-layout:
	rm -rf $(PNR_FLOW_DIR)
	mkdir -p $(PNR_FLOW_DIR)
	start=$$(date +%s) && $(PNR_FLOW) finish >$(PNR_DIR)/flow.log 2>&1 \
	  || { tail -60 $(PNR_DIR)/flow.log; false; }; \
	  echo "layout wall time $$(( $$(date +%s) - start )) s" | tee $(PNR_DIR)/flow-time.txt

pnr-check pnr-cone-check pnr-puw-check pnr-tag-check:
	CORNERS='WC BC' WC_LIB_FILES='$(PNR_WC_LIBS)' BC_LIB_FILES='$(PNR_BC_LIBS)' \
	  RESULTS_DIR=$(PNR_RESULTS) REPORTS_DIR=$(PNR_REPORTS) LOG_DIR=$(PNR_LOGS) \
	  $(LAYPNR) -exit syn/layout_check.tcl >$(PNR_DIR)/check.log 2>&1 \
	  || { grep -E '^(FAIL|Error)' $(PNR_DIR)/check.log; false; }
	grep -E '^(cells|routed nets|router DRC|port delays|WC|BC|IR drop|PASS)' $(PNR_DIR)/check.log | tee $(PNR_DIR)/summary.txt

# Equivalence job: $(1) folder, $(2) golden files, $(3) claim lines
define eqcheck_job
{ echo "input_paths:"; \
  echo "  - [$(2)]"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(PNR_TOP)'"; \
  echo "verilog_design2_top: '$(PNR_TOP)'"; \
  echo "liberty_files: [$(subst $() ,$(comma) ,$(foreach lib,$(PNR_WC_LIBS),'$(lib)'))]"; \
  echo "clock: ['clk_i']"; \
  $(foreach line,$(3),echo "$(subst ~, ,$(line))";) \
  echo "threads: $(JOBS)"; \
  echo "budget_wall_s: 3000"; \
  echo "report_json: report.json"; \
  echo "log_file: eqcheck.log"; } >$(1)/job.yaml
cd $(1) && $(EQCHECK) --config job.yaml >run.log 2>&1 || { tail -20 run.log; false; }
grep 'Verdict' $(1)/run.log
endef

# The routed netlist is proved against the synthesized one register by register,
# then against the RTL. eqcheck refuses inputs in its working folder, so they sit
# one folder below.
pnr-equivalence pnr-cone-equivalence pnr-puw-equivalence \
  pnr-tag-equivalence:
	rm -rf $(PNR_EQ_DIR)
	mkdir -p $(PNR_EQ_DIR)/layout/in $(PNR_EQ_DIR)/rtl/in
	$(GATESYN) ref --top $(PNR_TOP) $(addprefix --lib ,$(PNR_MACRO_LIBS)) \
	  $(addprefix -D ,$(PNR_DEFINES)) -F $(PNR_FILELIST) --findings $(PNR_EQ_DIR)/rtl/in/findings.txt \
	  -o $(PNR_EQ_DIR)/rtl/in/ref.v >$(PNR_EQ_DIR)/ref.log 2>&1 || { cat $(PNR_EQ_DIR)/ref.log; false; }
	cp $(PNR_EQ_DIR)/rtl/in/ref.v.boxes $(PNR_EQ_DIR)/layout/in/
	cp $(PNR_NETLIST) $(PNR_EQ_DIR)/layout/in/synth.v
	cp -r $(PNR_DIR)/synth/stages $(PNR_EQ_DIR)/rtl/in/stages
	for folder in layout rtl; do cp $(PNR_RESULTS)/6_final.v $(PNR_EQ_DIR)/$$folder/in/net.v; done
	$(call eqcheck_job,$(PNR_EQ_DIR)/layout,'in/synth.v'$(comma) 'in/ref.v.boxes',registers:~paired)
	$(call eqcheck_job,$(PNR_EQ_DIR)/rtl,'in/ref.v'$(comma) 'in/ref.v.boxes',$(PNR_RTL_CLAIMS))

# The synthesized and the routed netlist leave reset from an unknown state.
# A loop's status is that of its last pass, so each pass leaves the loop's
# subshell on its own failure, and both passes must report known outputs.
pnr-reset pnr-cone-reset pnr-puw-reset pnr-tag-reset:
	( for netlist in $(PNR_NETLIST) $(PNR_RESULTS)/6_final.v; do \
	    echo "$$netlist"; \
	    $(POPPY) sim -nospecify --seed 1 --top $(PNR_RESET_TB) $(PNR_CELL_MODELS) \
	      $(PNR_SIM_MODELS) $$netlist dv/gate/$(PNR_RESET_TB).sv || exit 1; \
	  done ) >$(PNR_DIR)/reset.log 2>&1 || { tail -20 $(PNR_DIR)/reset.log; false; }
	grep -E '^/|control outputs' $(PNR_DIR)/reset.log
	test "$$(grep -c 'control outputs known' $(PNR_DIR)/reset.log)" -eq 2

# NETLIST TEST
# The block's top-level throughput test on the synthesized netlist, from an
# unknown state. Only the named test runs, because the weighting unit's module
# holds a second one. Poppy exits 0 when a cocotb test fails, so the results
# file decides.
PNR_TEST_DIR = $(PNR_DIR)/netlist-test

pnr-netlist-test pnr-cone-netlist-test pnr-puw-netlist-test \
  pnr-tag-netlist-test:
	rm -rf $(PNR_TEST_DIR)
	mkdir -p $(PNR_TEST_DIR)
	cd $(PNR_TEST_DIR) && start=$$(date +%s) && status=0 && \
	  python_bin=$$(command -v $(PYTHON)) && \
	  COCOTB_TEST_MODULES=$(PNR_TEST_MODULE) COCOTB_TOPLEVEL=$(PNR_NETLIST_TB) \
	  COCOTB_TEST_FILTER='\.$(PNR_TEST_NAME)$$' \
	  COCOTB_RANDOM_SEED=2 COCOTB_RESULTS_FILE=$(PNR_TEST_DIR)/results.xml \
	  PYGPI_PYTHON_BIN=$$python_bin \
	  GPI_USERS="$$($$python_bin -m cocotb_tools.config --libpython);$$($$python_bin -m cocotb_tools.config --pygpi-entry-point)" \
	  PYTHONPATH=$(ROOT)/dv:$(ROOT)/dv/model:$(ROOT)/dv/top \
	  $(POPPY) sim -nospecify --timescale 1ns/1ps -vpi $$(cocotb-config --lib-name-path vpi icarus) \
	    --seed 2 --top $(PNR_NETLIST_TB) $(PNR_CELL_MODELS) $(PNR_SIM_MODELS) \
	    $(PNR_NETLIST) $(ROOT)/dv/gate/$(PNR_NETLIST_TB).sv >sim.log 2>&1 || status=$$?; \
	  echo $$status >sim.rc; echo "wall time $$(( $$(date +%s) - start )) s" >time.txt
	$(PYTHON) dv/gate/check_results.py $(PNR_TEST_DIR) $(PNR_TEST_NAME) | tee $(PNR_TEST_DIR)/summary.txt
	cat $(PNR_TEST_DIR)/time.txt
