ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/vlsu
TOP     := tb_pds_vlsu
FILES   := $(shell sed 's|^|$(ROOT)/|' files.f)

# -O1, because the test takes several times longer at -O0
VFLAGS   = --binary --timing --assert -O2 --top-module $(TOP) -Wno-fatal -Wno-lint -Wno-style \
           -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j $(JOBS) -Mdir $(BUILD)/obj_dir
COVERAGE ?= 0
JOBS    ?= $(shell nproc)

# The scheduler alone, at the read latency of the design and one cycle more
SCHED_TOP   := tb_pds_vlsu_sched
SCHED_FILES := $(shell sed 's|^|$(ROOT)/|' files_sched.f)
SCHED_RUNS  := 1:1 1:2 2:3
VFLAGS_SCHED = --binary --timing --assert -O2 --top-module $(SCHED_TOP) -Wno-fatal -Wno-lint -Wno-style \
           -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j $(JOBS)

ifeq ($(COVERAGE),1)
VFLAGS += --coverage-line --coverage-user
endif

.PHONY: test test-sched coverage lint clean

test: $(BUILD)/obj_dir/V$(TOP) test-sched
	cd $(BUILD) && ./obj_dir/V$(TOP) | tee $(BUILD)/test.log
	grep -q "^vlsu: [0-9]* passed, 0 failed" $(BUILD)/test.log

# Each run is LATENCY:SEED
test-sched: $(foreach run,$(SCHED_RUNS),$(BUILD)/sched_lat$(word 1,$(subst :, ,$(run)))/V$(SCHED_TOP))
	set -e; for run in $(SCHED_RUNS); do \
	  lat=$${run%%:*}; seed=$${run##*:}; log=$(BUILD)/sched_lat$$lat.seed$$seed.log; \
	  $(BUILD)/sched_lat$$lat/V$(SCHED_TOP) +seed=$$seed > $$log 2>&1 || { tail -n 20 $$log; exit 1; }; \
	  grep "^vlsu_sched:" $$log; \
	  grep -q "^vlsu_sched: [0-9]* passed, 0 failed" $$log; \
	done

$(BUILD)/sched_lat%/V$(SCHED_TOP): $(SCHED_FILES) files_sched.f
	mkdir -p $(BUILD)/sched_lat$*
	verilator $(VFLAGS_SCHED) -GRDATA_LAT=$* -Mdir $(BUILD)/sched_lat$* $(SCHED_FILES)

# Line and branch coverage of a separate build, annotated per source line
coverage:
	$(MAKE) test COVERAGE=1 BUILD=$(BUILD)/cov
	cd $(BUILD)/cov && verilator_coverage --annotate annotated --annotate-all --annotate-min 1 coverage.dat

$(BUILD)/obj_dir/V$(TOP): $(FILES) files.f
	mkdir -p $(BUILD)/obj_dir
	verilator $(VFLAGS) $(FILES)

# Blocks with plain ports are linted alone. The top and its checker have
# interface ports, so they are elaborated under the testbench, and only
# warnings in their own files count: the other interface signals belong to
# units that this test does not contain.
BLOCKS  := pds_vlsu_fixed pds_vlsu_port pds_vlsu_arb pds_vlsu_sched pds_vlsu_bank
COMMON  := $(ROOT)/rtl/common/pds_pkg.sv $(ROOT)/rtl/macros/fakeram7_2048x39.sv \
           $(ROOT)/rtl/common/pds_ram_vmcol.sv
WAIVERS := $(ROOT)/rtl/lint_waivers.vlt
PICK    := $(ROOT)/rtl/vlsu/pds_vlsu_pick.sv

lint:
	set -e; for m in $(BLOCKS); do \
	  verilator --lint-only -Wall $(WAIVERS) --top-module $$m $(COMMON) $(PICK) $(ROOT)/rtl/vlsu/$$m.sv; \
	  slang --top $$m $(COMMON) $(PICK) $(ROOT)/rtl/vlsu/$$m.sv; \
	done
	verilator --lint-only -Wall $(WAIVERS) --top-module pds_vlsu_chk $(ROOT)/rtl/common/pds_pkg.sv \
	  $(ROOT)/rtl/checkers/pds_vlsu_chk.sv
	mkdir -p $(BUILD)
	verilator --lint-only -Wall -Wno-fatal $(WAIVERS) --top-module $(TOP) $(FILES) > $(BUILD)/lint.log 2>&1
	! grep -E "^%(Warning|Error)[^:]*: [^:]*(rtl/vlsu/|pds_vlsu_chk)" $(BUILD)/lint.log
	slang --top $(TOP) $(FILES)
	slang --top $(SCHED_TOP) $(SCHED_FILES)

clean:
	rm -rf $(BUILD)/obj_dir $(BUILD)/test.log $(BUILD)/sched_lat* $(BUILD)/sched_*.log
