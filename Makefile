# ============================================================================
# Makefile : Lint, test, elaboration, synthesis and mutants of Malkoha-HN
# ============================================================================

include tools/tools.mk

SHELL        := /bin/bash
BUILD_DIR    := build
TOP          ?= mhn_top
TOP_F        := rtl/mhn_top.f
COMMON_F     := rtl/common.f
PKG          := rtl/mhn_pkg.sv
WAIVERS      := $(wildcard rtl/lint_waivers.vlt)
COMMON_TOPS  := mhn_sp_ram mhn_secded_enc mhn_secded_dec mhn_plru_tree \
                mhn_rr_arb mhn_fifo mhn_skid mhn_rst_sync
TESTS        ?=
JOBS         ?= $(shell nproc)

# Shipped builds: the full configuration and the reduced layout build
CONFIG_NAMES := full pnr
DEFINE_full  :=
DEFINE_pnr   := MHN_CFG_PNR

# Before the top level exists, the common cells stand in for the design
ifneq ($(wildcard $(TOP_F)),)
  LINT_SOURCES := -f $(TOP_F)
  LINT_TOP     := --top-module $(TOP)
  SLANG_TOP    := --top $(TOP)
  ELAB_TOPS    := $(TOP)
  ELAB_F       := $(TOP_F)
else
  LINT_SOURCES := rtl/common_lint.vlt -f $(COMMON_F) $(PKG)
  LINT_TOP     :=
  SLANG_TOP    :=
  ELAB_TOPS    := $(COMMON_TOPS)
  ELAB_F       := $(COMMON_F)
endif

.PHONY: all lint test elab model synth pnr mutants clean tool-versions tools-check

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: Verilator and slang on each shipped build
# ----------------------------------------------------------------------------

lint:
	@status=0; \
	for config in $(CONFIG_NAMES); do \
	  case $$config in full) define="$(DEFINE_full)";; pnr) define="$(DEFINE_pnr)";; esac; \
	  plus=""; dash=""; \
	  if [ -n "$$define" ]; then plus="+define+$$define"; dash="-D $$define"; fi; \
	  echo "lint $$config: verilator"; \
	  verilator --lint-only -Wall --timing $$plus $(WAIVERS) $(LINT_SOURCES) $(LINT_TOP) \
	    || status=1; \
	  echo "lint $$config: slang"; \
	  slang -Werror --quiet $$dash $(filter-out %.vlt,$(LINT_SOURCES)) $(SLANG_TOP) \
	    || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: FAIL"; exit 1; fi; \
	echo "lint: PASS"

# ----------------------------------------------------------------------------
# Tests of dv/tests.list, in parallel
# ----------------------------------------------------------------------------

test:
	SIM_RUN=$(SIM_RUN) python3 scripts/run_tests.py --jobs $(JOBS) --log-dir $(BUILD_DIR)/tests $(TESTS)

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------

elab:
	$(call TOOLS_CHECK,$(SYNTHESIS))
	@status=0; \
	for top in $(ELAB_TOPS); do \
	  $(ELAB_RUN) $(BUILD_DIR)/elab $$top $(ELAB_F) || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "elab: FAIL"; exit 1; fi; \
	echo "elab: PASS"

# ----------------------------------------------------------------------------
# Protocol models, synthesis and layout (outside CI)
# ----------------------------------------------------------------------------

model:
	@if [ ! -x scripts/run_models.sh ]; then \
	  echo "model: scripts/run_models.sh is missing or not executable"; exit 1; fi
	scripts/run_models.sh

SYNTH_SDC    ?= $(wildcard syn/$(TOP).sdc)
SYNTH_F      ?= $(TOP_F)

synth:
	$(call TOOLS_CHECK,$(SYNTHESIS))
	@if [ ! -f $(SYNTH_F) ]; then echo "synth: $(SYNTH_F) is missing"; exit 1; fi
	$(SYNTH_RUN) $(BUILD_DIR)/synth/$(TOP) $(TOP) $(SYNTH_F) $(SYNTH_SDC)

pnr:
	@echo "pnr: not yet set up, because the top level does not exist yet"
	@exit 1

# ----------------------------------------------------------------------------
# Mutants of the units listed in dv/mutants_ci.txt
# ----------------------------------------------------------------------------

mutants:
	SIM_RUN=$(SIM_RUN) python3 scripts/mutants.py run --table dv/mutants.tsv \
	  --units-file dv/mutants_ci.txt --jobs $(JOBS)

clean:
	rm -rf $(BUILD_DIR)
