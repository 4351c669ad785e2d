ROOT   := $(abspath ../../..)
BUILD  := $(ROOT)/build/jacc
LIST   := dv/unit/jacc/files.f
SEEDS  := 1 2 3
JOBS   ?= 2

include $(ROOT)/tools/tools.mk

# -O1, because the long block runs take several times longer at -O0
VL_FLAGS := --binary --assert --timing --timescale 1ns/1ps --top-module tb_pds_jacc rtl/lint_waivers.vlt \
            -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

SOURCES := $(addprefix $(ROOT)/,$(shell sed -e 's|//.*||' $(ROOT)/$(LIST)))

.PHONY: test test-sim rate long vectors clean

# keep the vectors between runs
.SECONDARY:

test: $(BUILD)/obj/tb $(addprefix $(BUILD)/vec_,$(addsuffix /prog.hex,$(SEEDS)))
	@for seed in $(SEEDS); do \
	  log=$(BUILD)/run_$$seed.log; \
	  $(BUILD)/obj/tb +vectors=$(BUILD)/vec_$$seed > $$log 2>&1; \
	  grep '^tb_pds_jacc' $$log; \
	  grep -q '^PASS$$' $$log || { echo "FAIL seed $$seed, see $$log"; grep -m 20 -E 'MISMATCH|FAIL|rror' $$log; exit 1; }; \
	done

# The 65536-row blocks and the overflow, about 200,000 cycles.
long: $(BUILD)/obj/tb $(BUILD)/vec_long/prog.hex
	@log=$(BUILD)/run_long.log; \
	  $(BUILD)/obj/tb +vectors=$(BUILD)/vec_long > $$log 2>&1; \
	  grep '^tb_pds_jacc' $$log; \
	  grep -q '^PASS$$' $$log || { echo "FAIL long, see $$log"; grep -m 20 -E 'MISMATCH|FAIL|rror' $$log; exit 1; }

# Rows a cycle of 4096-row walks of each shape, read out as soon as decode allows.
rate: $(BUILD)/obj/tb $(BUILD)/vec_rate/prog.hex
	@log=$(BUILD)/run_rate.log; \
	  $(BUILD)/obj/tb +vectors=$(BUILD)/vec_rate > $$log 2>&1; \
	  grep '^tb_pds_jacc' $$log; \
	  grep -q '^PASS$$' $$log || { echo "FAIL rate, see $$log"; grep -m 20 -E 'MISMATCH|FAIL|rror' $$log; exit 1; }

# Second simulator, first seed
test-sim: $(BUILD)/vec_1/prog.hex
	@mkdir -p $(BUILD)
	@cd $(ROOT) && $(call sim_run,$(LIST),tb_pds_jacc,1,+vectors=$(BUILD)/vec_1,$(BUILD)/sim_1)

# VECTORS
vectors: $(addprefix $(BUILD)/vec_,$(addsuffix /prog.hex,$(SEEDS)))

$(BUILD)/vec_long/prog.hex: gen.py
	python3 gen.py --seed 1 --suite long --out $(BUILD)/vec_long

$(BUILD)/vec_rate/prog.hex: gen.py
	python3 gen.py --seed 1 --suite rate --out $(BUILD)/vec_rate

$(BUILD)/vec_%/prog.hex: gen.py
	python3 gen.py --seed $* --out $(BUILD)/vec_$*

# TESTBENCH
$(BUILD)/obj/tb: $(SOURCES) $(ROOT)/$(LIST)
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VL_FLAGS) -f $(LIST) --Mdir $(BUILD)/obj -o tb -j $(JOBS) \
	  > $(BUILD)/build.log 2>&1 || { tail -n 30 $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
