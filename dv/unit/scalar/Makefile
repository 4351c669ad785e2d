ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/scalar
LIST  := dv/unit/scalar/files.f
SEEDS := 1 2 3 4
JOBS  ?= 2

VL_FLAGS := --binary --assert --timing --timescale 1ns/1ps --top-module tb_pds_scalar \
            -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

SOURCES := $(addprefix $(ROOT)/,$(shell sed -e 's|//.*||' $(ROOT)/$(LIST)))

.PHONY: test clean

test: $(BUILD)/obj/tb
	@for seed in $(SEEDS); do \
	  log=$(BUILD)/run_$$seed.log; \
	  $(BUILD)/obj/tb +seed=$$seed > $$log 2>&1; \
	  grep '^tb_pds_scalar.*checks' $$log; \
	  grep -q '^PASS$$' $$log || { echo "FAIL seed $$seed, see $$log"; grep -m 20 MISMATCH $$log; exit 1; }; \
	done

$(BUILD)/obj/tb: $(SOURCES) $(ROOT)/$(LIST)
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VL_FLAGS) -f $(LIST) --Mdir $(BUILD)/obj -o tb -j $(JOBS) \
	  > $(BUILD)/build.log 2>&1 || { tail -n 30 $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
