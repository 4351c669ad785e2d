ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/dma
SEED  ?= 1
JOBS  ?= 2

FILES := $(addprefix $(ROOT)/,$(shell cat files.f))

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   -O1 -j $(JOBS) --x-assign unique --x-initial unique \
                   -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                   --top-module tb_pds_dma -Mdir $(BUILD)/obj

.PHONY: test build clean

test: build
	cd $(BUILD) && ./obj/Vtb_pds_dma +seed=$(SEED) +verilator+rand+reset+2 +verilator+error+limit+100 | tee run.log
	grep -q '^1 passed, 0 failed' $(BUILD)/run.log
	! grep -q '%Error' $(BUILD)/run.log

build: $(BUILD)/obj/Vtb_pds_dma

$(BUILD)/obj/Vtb_pds_dma: $(FILES)
	mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) $(FILES) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

clean:
	rm -rf $(BUILD)
