ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/csr
SEEDS ?= 1 2 3 4 5
TOP   := tb_pds_csr
JOBS  ?= 2

FILES := $(addprefix $(ROOT)/,$(shell cat files.f))

# -O1, because the five walks take several times longer at -O0
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   -O1 -j $(JOBS) --x-assign unique --x-initial unique \
                   -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                   --top-module $(TOP) -Mdir $(BUILD)/obj

.PHONY: test build clean

test: build
	@for seed in $(SEEDS); do \
	  log=$(BUILD)/run.seed$$seed.log; \
	  $(BUILD)/obj/V$(TOP) +seed=$$seed +verilator+rand+reset+2 +verilator+error+limit+100 > $$log 2>&1 \
	    && grep -q '^PASS$$' $$log && ! grep -q '%Error' $$log || { echo "FAIL $$log"; grep -m 10 '%Error' $$log; tail -n 30 $$log; exit 1; }; \
	  grep '^tb_pds_csr' $$log; \
	done

build: $(BUILD)/obj/V$(TOP)

$(BUILD)/obj/V$(TOP): $(FILES) files.f
	mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) $(FILES) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

clean:
	rm -rf $(BUILD)
