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
TEST_OPTIONS ?=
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

.PHONY: all lint test regress test-times elab coverage model synth pnr gate mutants mutant-proofs \
        formal formal-deep clean \
        tool-versions \
        tools-check

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: Verilator and slang on each shipped build, side by side
# ----------------------------------------------------------------------------

lint:
	@mkdir -p $(BUILD_DIR)/lint; \
	pids=""; \
	for config in $(CONFIG_NAMES); do \
	  case $$config in full) define="$(DEFINE_full)";; pnr) define="$(DEFINE_pnr)";; esac; \
	  plus=""; dash=""; \
	  if [ -n "$$define" ]; then plus="+define+$$define"; dash="-D $$define"; fi; \
	  verilator --lint-only -Wall --timing $$plus $(WAIVERS) $(LINT_SOURCES) $(LINT_TOP) \
	    > $(BUILD_DIR)/lint/$$config.verilator.log 2>&1 & \
	  pids="$$pids $$!"; \
	  slang -Werror --quiet $$dash $(filter-out %.vlt,$(LINT_SOURCES)) $(SLANG_TOP) \
	    > $(BUILD_DIR)/lint/$$config.slang.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	status=0; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	for config in $(CONFIG_NAMES); do \
	  for linter in verilator slang; do \
	    echo "lint $$config: $$linter"; \
	    cat $(BUILD_DIR)/lint/$$config.$$linter.log; \
	  done; \
	done; \
	echo "lint: generated register files"; \
	python3 scripts/gen_regs.py --check || status=1; \
	if [ $$status -ne 0 ]; then echo "lint: FAIL"; exit 1; fi; \
	echo "lint: PASS"

# ----------------------------------------------------------------------------
# Tests: the CI list, and the regression of both lists
# ----------------------------------------------------------------------------

# Longest first, by the processor times of an earlier full run
CI_LIST      := dv/tests.list
REGRESS_LIST := dv/regress.list
TEST_TIMES   := scripts/test_times.tsv
RUN_TESTS    := SIM_RUN=$(SIM_RUN) python3 scripts/run_tests.py --jobs $(JOBS) \
                --times $(TEST_TIMES) $(TEST_OPTIONS)

test:
	$(RUN_TESTS) --log-dir $(BUILD_DIR)/tests --list $(CI_LIST) $(TESTS)

regress:
	$(RUN_TESTS) --log-dir $(BUILD_DIR)/regress --list $(CI_LIST) --list $(REGRESS_LIST) $(TESTS)

# Runs the tests of both lists and records their times in the committed file
test-times:
	$(RUN_TESTS) --log-dir $(BUILD_DIR)/regress --list $(CI_LIST) --list $(REGRESS_LIST) \
	  --write-times $(TEST_TIMES) $(TESTS)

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
# Coverage: lines, branches and cover points of the tests, in Verilator
# ----------------------------------------------------------------------------

# COVERAGE_SCOPE is ci (the tests of dv/coverage_ci.txt, as CI runs it), test
# (the whole CI list) or regress (both lists). The tests marked xfail measure
# missed targets and are left out.
COVERAGE_SCOPE   ?= ci
COVERAGE_OPTIONS ?= --skip-xfail
COVERAGE_SELECT  := dv/coverage_ci.txt
COVERAGE_LISTS_ci      := --list $(CI_LIST) --select $(COVERAGE_SELECT)
COVERAGE_LISTS_test    := --list $(CI_LIST)
COVERAGE_LISTS_regress := --list $(CI_LIST) --list $(REGRESS_LIST)

coverage:
	@if [ -z "$(COVERAGE_LISTS_$(COVERAGE_SCOPE))" ]; then \
	  echo "coverage: COVERAGE_SCOPE must be ci, test or regress"; exit 1; fi
	python3 scripts/coverage.py --jobs $(JOBS) --out $(BUILD_DIR)/coverage/$(COVERAGE_SCOPE) \
	  --exclusions dv/coverage_exclusions.txt --times $(TEST_TIMES) \
	  $(COVERAGE_LISTS_$(COVERAGE_SCOPE)) $(COVERAGE_OPTIONS) $(TESTS)

# ----------------------------------------------------------------------------
# Protocol models, synthesis and layout (outside CI)
# ----------------------------------------------------------------------------

model:
	@if [ ! -x scripts/run_models.sh ]; then \
	  echo "model: scripts/run_models.sh is missing or not executable"; exit 1; fi
	scripts/run_models.sh

SYNTH_SDC    ?= $(wildcard syn/$(TOP).sdc)
SYNTH_F      ?= $(TOP_F)

FLOP_TARGET  := 28000
SYNTH_YOSYS  := $(BUILD_DIR)/synth/yosys

synth:
	$(call TOOLS_CHECK,$(SYNTHESIS) yosys)
	@if [ ! -f $(SYNTH_F) ]; then echo "synth: $(SYNTH_F) is missing"; exit 1; fi
	@if [ -z "$(SYNTH_SDC)" ]; then echo "synth: syn/$(TOP).sdc is missing"; exit 1; fi
	@if [ -z "$(SYNTH_REPORT)" ]; then echo "synth: SYNTH_REPORT is not set"; exit 1; fi
	$(SYNTH_RUN) $(BUILD_DIR)/synth/$(TOP) $(TOP) $(SYNTH_F) $(SYNTH_SDC)
	@rm -rf $(SYNTH_YOSYS) && mkdir -p $(SYNTH_YOSYS); \
	TMPDIR=/tmp FLOP_STAT_TOP=$(TOP) FLOP_STAT_LIST=$(SYNTH_F) FLOP_STAT_DEFINES= \
	  FLOP_STAT_OUT=$(SYNTH_YOSYS) \
	  yosys -q -l $(SYNTH_YOSYS)/yosys.log -c syn/flop_stat.tcl > /dev/null 2>&1; \
	echo $$? > $(SYNTH_YOSYS)/status
	$(SYNTH_REPORT) $(BUILD_DIR)/synth/$(TOP) $(SYNTH_YOSYS) $(FLOP_TARGET)

# The reduced build: synthesis, layout and its report check, equivalence of
# the routed netlist, then the gate-level tests. Every step runs, and the
# target fails if any of them failed.
PNR_DIR      := $(BUILD_DIR)/pnr
PNR_CONFIG   := syn/config.mk
GATE_JOBS    ?= 2

# Written out in both targets, because make -n would run a recipe line that
# calls $(MAKE), and with it the whole layout
GATE_RUN      = $(GATE_LIST) $(PNR_DIR)/synth/$(TOP).v $(PNR_DIR)/gate/netlist.f && \
                SIM_RUN=$(SIM_RUN) python3 scripts/run_tests.py --list dv/gate/gate.list \
                  --jobs $(GATE_JOBS) --timeout 14400 --log-dir $(BUILD_DIR)/gate \
                  --times $(TEST_TIMES)

pnr:
	$(call TOOLS_CHECK,$(SYNTHESIS) $(ROUTER) $(EQUIVALENCE) $(SIMULATOR))
	@status=0; \
	$(PNR_RUN) $(PNR_DIR) $(TOP_F) $(PNR_CONFIG) || status=1; \
	$(EQ_RUN) $(PNR_DIR) $(TOP_F) $(PNR_CONFIG) || status=1; \
	{ $(GATE_RUN); } || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: FAIL"; exit 1; fi; \
	echo "pnr: PASS"

# Tests of dv/gate/gate.list on the synthesized netlist that make pnr left
gate:
	$(call TOOLS_CHECK,$(SIMULATOR))
	$(GATE_RUN)

# ----------------------------------------------------------------------------
# Mutants of the units listed in dv/mutants_ci.txt
# ----------------------------------------------------------------------------

# A pass of make test on the same sources stands as the baseline of its test
mutants:
	SIM_RUN=$(SIM_RUN) python3 scripts/mutants.py run --table dv/mutants.tsv \
	  --units-file dv/mutants_ci.txt --jobs $(JOBS) --times $(TEST_TIMES) \
	  --baseline-results $(BUILD_DIR)/tests/results.tsv

# Miter proofs of the rows that no test can kill, also run by make mutants
mutant-proofs:
	TMPDIR=/tmp python3 scripts/mutant_sby.py all

# ----------------------------------------------------------------------------
# Formal proofs of formal/, each bounded or full as its file says
# ----------------------------------------------------------------------------

FORMAL_JOBS  ?= 2

formal:
	TMPDIR=/tmp python3 scripts/run_formal.py --dir formal --work $(BUILD_DIR)/formal \
	  --jobs $(FORMAL_JOBS) $(PROOFS)

# The deep bounded runs of the directory, outside CI
formal-deep:
	TMPDIR=/tmp python3 scripts/run_formal.py --dir formal --work $(BUILD_DIR)/formal \
	  --jobs $(FORMAL_JOBS) --limit 7200 --deep $(PROOFS)

clean:
	rm -rf $(BUILD_DIR)
