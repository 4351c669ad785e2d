# Unit test of pds_valu against the Python model (softfloatpy for floating point).

ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/valu
OPS     ?= 4000
SEED    ?= 1
PYTHON  ?= python3

RTL := $(ROOT)/rtl/common/pds_pkg.sv \
       $(ROOT)/rtl/common/pds_fp_pkg.sv \
       $(wildcard $(ROOT)/rtl/common/pds_*_if.sv) \
       $(ROOT)/rtl/valu/pds_valu_pkg.sv \
       $(filter-out %/pds_valu_pkg.sv,$(wildcard $(ROOT)/rtl/valu/*.sv)) \
       $(ROOT)/rtl/checkers/pds_valu_chk.sv

JOBS    ?= 2

VFLAGS := --binary --timing -Wno-fatal -Wno-lint -Wno-style --assert \
          --top-module tb_pds_valu -j $(JOBS) --Mdir $(BUILD)/obj \
          -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test deps clean

test: $(BUILD)/obj/Vtb_pds_valu $(BUILD)/stim.hex
	cd $(BUILD) && ./obj/Vtb_pds_valu +stim=stim.hex +expect=expect.hex +ctx=ctx.hex | tee sim.log
	grep -q "^1 passed, 0 failed" $(BUILD)/sim.log

deps:
	$(PYTHON) -c "import softfloatpy" 2>/dev/null || $(PYTHON) -m pip install --quiet softfloatpy

$(BUILD)/stim.hex: gen.py valu_model.py | deps
	mkdir -p $(BUILD)
	$(PYTHON) gen.py --ops $(OPS) --seed $(SEED) --out $(BUILD)

$(BUILD)/obj/Vtb_pds_valu: $(RTL) tb_pds_valu.sv
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) tb_pds_valu.sv

clean:
	rm -rf $(BUILD)
