# ============================================================================
# tools.mk : Commands of the EDA tools used by the Makefile
# ============================================================================

# The Makefile names only the variables below. Every command, option and
# message of the simulator, synthesis, the router and the equivalence checker
# stays in this folder.

TOOLS_DIR       := tools

# ----------------------------------------------------------------------------
# Programs
# ----------------------------------------------------------------------------

SIMULATOR       ?= poppy
SYNTHESIS       ?= gatesyn
ROUTER          ?= laypnr
EQUIVALENCE     ?= eqcheck
TOOL_PROGRAMS   := $(SIMULATOR) $(SYNTHESIS) $(ROUTER) $(EQUIVALENCE)

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------

# sim_run.sh FILELIST TOP SEED LOG [+plusarg ...]
SIM_RUN         := $(TOOLS_DIR)/sim_run.sh
# elab.sh OUTDIR TOP FILELIST [+define+NAME ...]
ELAB_RUN        := $(TOOLS_DIR)/elab.sh
# synth.sh OUTDIR TOP FILELIST [+define+NAME ...]
SYNTH_RUN       := $(TOOLS_DIR)/synth.sh
# synth_report.sh SYNTHDIR YOSYSDIR TARGET
SYNTH_REPORT    := $(TOOLS_DIR)/synth_report.sh
# pnr.sh OUTDIR FILELIST CONFIG
PNR_RUN         := $(TOOLS_DIR)/pnr.sh
# eq.sh OUTDIR FILELIST CONFIG
EQ_RUN          := $(TOOLS_DIR)/eq.sh
# gate_list.sh NETLIST OUTLIST
GATE_LIST       := $(TOOLS_DIR)/gate_list.sh

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

# Fails with a message naming every program that is not on PATH
TOOLS_CHECK      = @missing=""; \
                   for program in $(1); do \
                     command -v $$program > /dev/null || missing="$$missing $$program"; \
                   done; \
                   if [ -n "$$missing" ]; then \
                     echo "missing programs:$$missing"; exit 1; \
                   fi

tool-versions:
	@$(SIMULATOR) --version
	@$(SYNTHESIS) --version
	@$(ROUTER) -version
	@$(EQUIVALENCE) --version

tools-check:
	$(call TOOLS_CHECK,$(SIMULATOR) $(SYNTHESIS))
	@echo "tools-check: $(SIMULATOR) and $(SYNTHESIS) found"
