ROOT   := $(abspath ../../..)
BUILD  := $(ROOT)/build/vfma
LIST   := dv/unit/vfma/files.f
SEEDS  := 1 2
JOBS   ?= 8

VL_FLAGS := --binary --assert --timing --timescale 1ns/1ps --top-module tb_pds_vfma \
            -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

SOURCES := $(addprefix $(ROOT)/,$(shell sed -e 's|//.*||' $(ROOT)/$(LIST)))

.PHONY: test vectors lint clean

test: $(BUILD)/obj/tb $(addprefix $(BUILD)/vec_,$(addsuffix /stim.hex,$(SEEDS)))
	@for seed in $(SEEDS); do \
	  log=$(BUILD)/run_$$seed.log; \
	  $(BUILD)/obj/tb +vectors=$(BUILD)/vec_$$seed > $$log 2>&1; \
	  grep '^tb_pds_vfma' $$log; \
	  grep -q '^PASS$$' $$log || { echo "FAIL seed $$seed, see $$log"; grep -m 20 MISMATCH $$log; exit 1; }; \
	done

# VECTORS
vectors: $(addprefix $(BUILD)/vec_,$(addsuffix /stim.hex,$(SEEDS)))

$(BUILD)/vec_%/stim.hex: gen_vectors.py
	python3 gen_vectors.py --seed $* --out $(BUILD)/vec_$*

# TESTBENCH
$(BUILD)/obj/tb: $(SOURCES) $(ROOT)/$(LIST)
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VL_FLAGS) -f $(LIST) --Mdir $(BUILD)/obj -o tb -j $(JOBS) \
	  > $(BUILD)/build.log 2>&1 || { tail -n 30 $(BUILD)/build.log; exit 1; }

# LINT
# Linted with pds_vfma as the top, so the interface signals this slot neither drives nor
# reads are reported inside the interface files. Those reports are counted and left out.
RTL := $(shell sed -n -e '/^rtl\//p' $(ROOT)/$(LIST))

lint:
	@cd $(ROOT) && verilator --lint-only -Wall rtl/lint_waivers.vlt $(RTL) --top-module pds_vfma \
	  > $(BUILD)/lint.log 2>&1; \
	  grep '^%Warning' $(BUILD)/lint.log | grep -v -c 'rtl/common/pds_[a-z_]*_if.sv' > $(BUILD)/lint.count; \
	  if [ "$$(cat $(BUILD)/lint.count)" != 0 ] || grep -q '^%Error-' $(BUILD)/lint.log; then \
	    cat $(BUILD)/lint.log; exit 1; fi; \
	  echo "verilator: $$(grep -c '^%Warning' $(BUILD)/lint.log) reports, all on interface signals outside this slot"
	cd $(ROOT) && slang -Wextra -Werror -q $$(sed -e 's|//.*||' $(LIST)) --top tb_pds_vfma

clean:
	rm -rf $(BUILD)
