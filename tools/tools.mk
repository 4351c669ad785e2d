TOOLS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# SIMULATOR
# $(call sim_run,FILE_LIST,TOP,SEED,PARAMETERS,LOG_BASE), run from the repository root
sim_param = -G $(1)

sim_run = command -v poppy > /dev/null || { echo "poppy not found" >&2; exit 1; }; \
  poppy sim -f $(1) --top $(2) --timescale 1ns/1ps --seed $(3) +seed=$(3) $(4) \
    --status $(5).status --status-ended > $(5).log 2>&1; \
  $(TOOLS)/sim_verdict.sh $$? $(5)

# ELABORATION CHECK
# Reads that can pass the end of an array (SV-276) and arrays read inside a function
# (SV-222) are only warnings of the tool, and the log check refuses them.
ELAB_REFUSED_CODES := SV-276 SV-222

# $(call elab_run,TOP,FILE_LIST,OUT_DIR,BLACKBOX_MODULES,BLACKBOX_SOURCES)
elab_run = command -v gatesyn > /dev/null || { echo "gatesyn not found" >&2; exit 1; }; \
  rm -f $(3)/$(1).run.json; \
  gatesyn --run-record $(3)/$(1).run.json lint --top $(1) --rules chip --no-latches \
    $(foreach box,$(4),--blackbox $(box)) $(foreach src,$(5),--ours $(src)) \
    -f $(2) > $(3)/$(1).log 2>&1; \
  python3 $(TOOLS)/run_record.py $$? $(3)/$(1).run.json lint $(3)/$(1).log && \
  python3 $(TOOLS)/log_codes.py $(3)/$(1).log $(ELAB_REFUSED_CODES)

# SYNTHESIS
# The machine is shared, so a run takes at most four threads.
SYNTH_THREADS ?= 4

# $(call synth_run,TOP,FILE_LIST,SDC,OUT_DIR,LIBERTY_FILES,DONT_USE)
synth_run = command -v gatesyn > /dev/null || { echo "gatesyn not found" >&2; exit 1; }; \
  rm -f $(4)/$(1).run.json; \
  gatesyn --run-record $(4)/$(1).run.json $(TOOLS)/synth.tcl $(1) $(2) $(3) $(4) \
    "$(5)" "$(6)" $(SYNTH_THREADS) > $(4)/synth.log 2>&1; \
  python3 $(TOOLS)/run_record.py $$? $(4)/$(1).run.json script $(4)/synth.log && \
  $(TOOLS)/synth_reports.sh $(4) $(1)
