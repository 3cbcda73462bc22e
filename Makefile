# Rendezvous-JEC build and check targets. Tool commands live in tools/tools.mk.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
ROOT := $(abspath .)
BUILD := $(ROOT)/build
PYTHON ?= python3
JOBS ?= $(shell nproc)

RTL_FILELIST := rtl/rjec.f
CONE_FILELIST := rtl/cone/rjec_cone.f
PUW_FILELIST := rtl/puw/rjec_puw.f
TAG_FILELIST := rtl/tag/rjec_tag.f
MENU_FILELIST := rtl/menu/rjec_menu.f

# Every block's constraints source their shared timing figures from here.
export RJEC_SYN_DIR := $(ROOT)/syn

BUILDS := full no_pileup no_residual bare
PARAMS_full := PileupPresent=1 ResidualPresent=1
PARAMS_no_pileup := PileupPresent=0 ResidualPresent=1
PARAMS_no_residual := PileupPresent=1 ResidualPresent=0
PARAMS_bare := PileupPresent=0 ResidualPresent=0

# Slang waivers
# unused-package-parameter: the package holds the whole register map and every width.
# case-redundant-default: every case keeps a default arm, also when it is unique and full.
# case-enum-explicit: default arms cover the enum values that need no action.
# useless-cast: width casts stay where today's widths happen to match, so the code
#   stays right when a table or field grows.
SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-case-redundant-default \
  -Wno-case-enum-explicit -Wno-useless-cast

include tools/tools.mk

.PHONY: all lint format-check test test-unit test-top test-model elab coverage formal mutants roms ci clean

all: lint test elab

# LINT
lint: format-check $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) \
  lint-cone-verilator lint-cone-slang lint-puw-verilator lint-puw-slang \
  lint-tag-verilator lint-tag-slang lint-menu-verilator lint-menu-slang

# Verible format of every RTL, proof and testbench SystemVerilog file, with the
# project's settings. Verify mode reports a file that needs formatting; it does
# not fail on a file it cannot parse, so any other message fails the check too.
FORMAT_FLAGS := lint/verible_format.flags
FORMAT_FILES = $(sort $(shell find rtl -name '*.sv' -o -name '*.svh') $(wildcard formal/*.sv) \
  $(shell find dv -name '*.sv'))

format-check:
	@command -v verible-verilog-format >/dev/null || \
	  { echo "format-check: verible-verilog-format not found (see tools/README.rst)"; exit 1; }
	@bad=0; \
	for f in $(FORMAT_FILES); do \
	  msg=$$(verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify "$$f" 2>&1 >/dev/null) \
	    && [ -z "$$msg" ] && continue; \
	  bad=1; \
	  if [ "$$msg" = "$$f: Needs formatting." ]; then \
	    echo "format-check: $$f is out of format"; \
	  else \
	    echo "format-check: $$f could not be checked:"; echo "$$msg"; \
	  fi; \
	done; \
	if [ "$$bad" -ne 0 ]; then \
	  echo "format-check: fix with verible-verilog-format --flagfile=$(FORMAT_FLAGS) --inplace FILE"; \
	  exit 1; \
	fi

lint-cone-verilator:
	verilator --lint-only -Wall --top-module rjec_cone_top lint/verilator.vlt -F $(CONE_FILELIST)

lint-cone-slang:
	slang --quiet -Weverything $(SLANG_WAIVERS) --top rjec_cone_top -F $(CONE_FILELIST)

lint-puw-verilator:
	verilator --lint-only -Wall --top-module rjec_puw_top lint/verilator.vlt -F $(PUW_FILELIST)

lint-puw-slang:
	slang --quiet -Weverything $(SLANG_WAIVERS) --top rjec_puw_top -F $(PUW_FILELIST)

lint-tag-verilator:
	verilator --lint-only -Wall --top-module rjec_tag_top lint/verilator.vlt -F $(TAG_FILELIST)

lint-tag-slang:
	slang --quiet -Weverything $(SLANG_WAIVERS) --top rjec_tag_top -F $(TAG_FILELIST)

lint-menu-verilator:
	verilator --lint-only -Wall --top-module rjec_menu_top lint/verilator.vlt -F $(MENU_FILELIST)

lint-menu-slang:
	slang --quiet -Weverything $(SLANG_WAIVERS) --top rjec_menu_top -F $(MENU_FILELIST)

lint-verilator-%:
	verilator --lint-only -Wall --top-module rjec_top $(addprefix -G,$(PARAMS_$*)) \
	  lint/verilator.vlt -F $(RTL_FILELIST)

lint-slang-%:
	slang --quiet -Weverything $(SLANG_WAIVERS) --top rjec_top \
	  $(addprefix -G ,$(PARAMS_$*)) -F $(RTL_FILELIST)

# TESTS
test: test-model
	$(PYTHON) dv/run_tests.py --sim $(SIM) -j $(JOBS)

test-unit:
	$(PYTHON) dv/run_tests.py --sim $(SIM) -j $(JOBS) --group unit --group cone_unit --group puw_unit \
	  --group tag_unit --group menu_unit

test-top:
	$(PYTHON) dv/run_tests.py --sim $(SIM) -j $(JOBS) --group top --group cone_top --group puw_top \
	  --group tag_top --group menu_top

test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests dv/cone/model/tests \
	  dv/puw/model/tests dv/tag/model/tests dv/menu/model/tests

# ELABORATION CHECK
elab: $(addprefix elab-,$(BUILDS)) elab-cone elab-puw elab-tag elab-menu

elab-cone:
	$(call elab_check,cone,,rjec_cone_top,$(CONE_FILELIST))

elab-puw:
	$(call elab_check,puw,,rjec_puw_top,$(PUW_FILELIST))

elab-tag:
	$(call elab_check,tag,,rjec_tag_top,$(TAG_FILELIST))

elab-menu:
	$(call elab_check,menu,,rjec_menu_top,$(MENU_FILELIST))

elab-%:
	$(call elab_check,$*,$(PARAMS_$*),rjec_top,$(RTL_FILELIST))

# COVERAGE
coverage:
	$(PYTHON) dv/coverage/collect.py -j $(JOBS)

# FORMAL PROOFS
formal:
	formal/run_formal.sh

# MUTANTS
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --sim $(SIM) -j $(JOBS)

# GENERATED TABLES
roms:
	$(PYTHON) rtl/gen/gen_roms.py
	$(PYTHON) rtl/gen/gen_puw_roms.py
	$(PYTHON) rtl/gen/gen_menu_roms.py

# Lint and the synthesis lint are short single-threaded runs, so they share the
# cores. The other stages fill every core themselves and run one after the other.
ci: check-tools
	$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target lint elab
	$(MAKE) --no-print-directory -j1 test mutants formal coverage

clean:
	rm -rf $(BUILD)
