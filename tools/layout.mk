# LAYOUT, EQUIVALENCE AND GATE-LEVEL RECIPES
# Included by the top Makefile after tools.mk. Every call is made from the repository root.

LAYOUT_EXE := $(shell command -v laypnr)

# The machine is shared, so the router and placer take at most four threads.
NUM_CORES ?= 4

# $(call pnr_synth_run,TOP,FILE_LIST,SDC,OUT_DIR,LIBERTY_FILES,DONT_USE)
# The unit name and the SDC's path reach the constraints through DESIGN_NAME and SDC_FILE, as
# in the flow.
pnr_synth_run = command -v gatesyn > /dev/null || { echo "gatesyn not found" >&2; exit 1; }; \
  rm -rf $(4)/stages $(4)/$(1).run.json; \
  DESIGN_NAME=$(1) SDC_FILE=$(abspath $(3)) gatesyn --run-record $(4)/$(1).run.json $(TOOLS)/pnr_synth.tcl $(1) $(2) $(3) $(4) \
    "$(5)" "$(6)" $(SYNTH_THREADS) > $(4)/synth.log 2>&1; \
  python3 $(TOOLS)/run_record.py $$? $(4)/$(1).run.json script $(4)/synth.log

# $(call pnr_flow_run,CONFIG,UNIT,NETLIST,WORK_DIR)
pnr_flow_run = test -n "$(LAYOUT_EXE)" || { echo "laypnr not found" >&2; exit 1; }; \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) UNIT=$(2) \
    WORK_HOME=$(abspath $(4)) SYNTH_NETLIST_FILES=$(abspath $(3)) OPENROAD_EXE=$(LAYOUT_EXE) \
    NUM_CORES=$(NUM_CORES) finish > $(4)/flow.log 2>&1

# $(call top_borders_run,TOP,FILE_LIST,SDC,OUT_DIR,LIBERTY_FILES,DONT_USE,UNIT_MODULES)
# The units are kept in place in a run of the whole design, so that their ports can be timed.
top_borders_run = command -v gatesyn > /dev/null || { echo "gatesyn not found" >&2; exit 1; }; \
  rm -f $(4)/$(1).run.json; \
  gatesyn --run-record $(4)/$(1).run.json $(TOOLS)/borders.tcl $(1) $(2) $(3) $(4) \
    "$(5)" "$(6)" $(SYNTH_THREADS) "$(7)" > $(4)/synth.log 2>&1; \
  python3 $(TOOLS)/run_record.py $$? $(4)/$(1).run.json script $(4)/synth.log

# $(call equiv_run,TOP,FILE_LIST,NETLIST,STAGES,OUT_DIR,LIBERTY_FILES,BLACKBOX_MODULES)
equiv_run = $(TOOLS)/equiv.sh $(1) $(2) $(3) $(4) $(5) "$(6)" "$(7)"

# GATE LEVEL
# $(call gate_models_run,LIBERTY_FILES,OUT_FILE): simulation models of the cells, without delays
gate_models_run = command -v gatesyn > /dev/null || { echo "gatesyn not found" >&2; exit 1; }; \
  gatesyn models $(foreach lib,$(1),--lib $(lib)) -o $(2) > $(2).log 2>&1 \
  || { tail -n 5 $(2).log; exit 1; }

# $(call gate_verilate,VERILATOR_ARGUMENTS,LOG)
gate_verilate = command -v poppy > /dev/null || { echo "poppy not found" >&2; exit 1; }; \
  poppy verilate $(1) > $(2) 2>&1 || { tail -n 40 $(2); exit 1; }
