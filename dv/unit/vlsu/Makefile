ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/vlsu
TOP     := tb_pds_vlsu
FILES   := $(shell sed 's|^|$(ROOT)/|' files.f)
# -O1, because the test takes several times longer at -O0
VFLAGS   = --binary --timing --assert -O2 --top-module $(TOP) -Wno-fatal -Wno-lint -Wno-style \
           -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j $(JOBS) -Mdir $(BUILD)/obj_dir
COVERAGE ?= 0
JOBS    ?= $(shell nproc)

ifeq ($(COVERAGE),1)
VFLAGS += --coverage-line --coverage-user
endif

.PHONY: test coverage lint clean

test: $(BUILD)/obj_dir/V$(TOP)
	cd $(BUILD) && ./obj_dir/V$(TOP) | tee $(BUILD)/test.log
	grep -q "^vlsu: [0-9]* passed, 0 failed" $(BUILD)/test.log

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

clean:
	rm -rf $(BUILD)/obj_dir $(BUILD)/test.log
