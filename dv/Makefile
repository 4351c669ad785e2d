ROOT := ..
include $(ROOT)/tools/tools.mk

BUILD     := build/dv
VL_FLAGS  := --binary --assert --timing --timescale 1ns/1ps rtl/lint_waivers.vlt

# FIFO widths and depths, as WIDTHxDEPTH
FIFO_CONFIGS := 8x4 33x2 64x16
FIFO_SEEDS   := 1 2 3 4 5
FIFO_LIST    := dv/unit/fifo/files.f
RAM_SEEDS    := 1 2
RAM_LIST     := dv/unit/ram/files.f

fifo_width = $(word 1,$(subst x, ,$(1)))
fifo_depth = $(word 2,$(subst x, ,$(1)))
list_sources = $(addprefix $(ROOT)/,$(shell sed -e 's|//.*||' $(ROOT)/$(1)))

.PHONY: fifo fifo-sim ram ram-sim

# keep the test binaries between runs
.SECONDARY:

# FIFO
fifo: $(addprefix fifo-vl-,$(FIFO_CONFIGS))
fifo-sim: $(addprefix fifo-sim-,$(FIFO_CONFIGS))

$(ROOT)/$(BUILD)/fifo_%/tb: $(call list_sources,$(FIFO_LIST)) $(ROOT)/$(FIFO_LIST)
	@mkdir -p $(ROOT)/$(BUILD)
	cd $(ROOT) && verilator $(VL_FLAGS) --top-module tb_pds_fifo -f $(FIFO_LIST) \
	  -GWIDTH=$(call fifo_width,$*) -GDEPTH=$(call fifo_depth,$*) \
	  --Mdir $(BUILD)/fifo_$* -o tb > $(BUILD)/fifo_$*.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/fifo_$*.build.log; exit 1; }

fifo-vl-%: $(ROOT)/$(BUILD)/fifo_%/tb
	@cd $(ROOT) && for seed in $(FIFO_SEEDS); do \
	  log=$(BUILD)/fifo_$*.seed$$seed.log; \
	  $(BUILD)/fifo_$*/tb +seed=$$seed > $$log 2>&1 && grep -q '^PASS$$' $$log \
	    || { echo "FAIL $$log"; tail -n 20 $$log; exit 1; }; \
	  grep '^tb_pds_fifo' $$log; \
	done

fifo-sim-%:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && for seed in $(FIFO_SEEDS); do \
	  $(call sim_run,$(FIFO_LIST),tb_pds_fifo,$$seed,$(call sim_param,WIDTH=$(call fifo_width,$*)) $(call sim_param,DEPTH=$(call fifo_depth,$*)),$(BUILD)/fifo_sim_$*.seed$$seed) \
	    || exit 1; \
	done

# RAM WRAPPERS
ram: $(ROOT)/$(BUILD)/ram/tb
	@cd $(ROOT) && for seed in $(RAM_SEEDS); do \
	  log=$(BUILD)/ram.seed$$seed.log; \
	  $(BUILD)/ram/tb +seed=$$seed > $$log 2>&1 && grep -q '^PASS$$' $$log \
	    || { echo "FAIL $$log"; tail -n 20 $$log; exit 1; }; \
	  grep '^tb_pds_ram' $$log; \
	done

$(ROOT)/$(BUILD)/ram/tb: $(call list_sources,$(RAM_LIST)) $(ROOT)/$(RAM_LIST)
	@mkdir -p $(ROOT)/$(BUILD)
	cd $(ROOT) && verilator $(VL_FLAGS) --top-module tb_pds_ram -f $(RAM_LIST) \
	  --Mdir $(BUILD)/ram -o tb > $(BUILD)/ram.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/ram.build.log; exit 1; }

ram-sim:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && for seed in $(RAM_SEEDS); do \
	  $(call sim_run,$(RAM_LIST),tb_pds_ram,$$seed,,$(BUILD)/ram_sim.seed$$seed) || exit 1; \
	done

# HOST CONTROL BLOCK
CTRL_SEEDS := 1 2 3
CTRL_LIST  := dv/unit/ctrl/files.f

$(ROOT)/$(BUILD)/ctrl/tb: $(call list_sources,$(CTRL_LIST)) $(ROOT)/$(CTRL_LIST)
	@mkdir -p $(ROOT)/$(BUILD)
	cd $(ROOT) && verilator $(VL_FLAGS) --top-module tb_pds_ctrl -f $(CTRL_LIST) \
	  --Mdir $(BUILD)/ctrl -o tb > $(BUILD)/ctrl.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/ctrl.build.log; exit 1; }

ctrl: $(ROOT)/$(BUILD)/ctrl/tb
	@cd $(ROOT) && for seed in $(CTRL_SEEDS); do \
	  log=$(BUILD)/ctrl.seed$$seed.log; \
	  $(BUILD)/ctrl/tb +seed=$$seed > $$log 2>&1 && grep -q '^PASS$$' $$log \
	    || { echo "FAIL $$log"; tail -n 20 $$log; exit 1; }; \
	  grep -i 'checks' $$log | tail -n 1; \
	done

ctrl-sim:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && for seed in $(CTRL_SEEDS); do \
	  $(call sim_run,$(CTRL_LIST),tb_pds_ctrl,$$seed,,$(BUILD)/ctrl_sim.seed$$seed) || exit 1; \
	done

# UNITS WITH MAKEFILES OF THEIR OWN
.PHONY: ctrl ctrl-sim valu vfma vlsu dma agu jacc jacc-sim csr csr-sim model top top-sim
valu:
	$(MAKE) -C unit/valu test
vfma:
	$(MAKE) -C unit/vfma test
vlsu:
	$(MAKE) -C unit/vlsu test
dma:
	$(MAKE) -C unit/dma test BUILD=$(abspath $(ROOT))/build/dma
agu:
	$(MAKE) -C unit/agu test BUILD=$(abspath $(ROOT))/build/agu
jacc:
	$(MAKE) -C unit/jacc test rate long
jacc-sim:
	$(MAKE) -C unit/jacc test-sim
csr:
	$(MAKE) -C unit/csr test BUILD=$(abspath $(ROOT))/build/csr
model:
	$(MAKE) -C model test
top:
	$(MAKE) -C top test
top-sim:
	$(MAKE) -C top test-sim

# FETCH ALIGN BUFFER
FETCH_SEEDS := 1 2 3 4
FETCH_LIST  := dv/unit/fetch/files.f

$(ROOT)/$(BUILD)/fetch/tb: $(call list_sources,$(FETCH_LIST)) $(ROOT)/$(FETCH_LIST)
	@mkdir -p $(ROOT)/$(BUILD)
	cd $(ROOT) && verilator $(VL_FLAGS) --top-module tb_pds_fetch -f $(FETCH_LIST) \
	  --Mdir $(BUILD)/fetch -o tb > $(BUILD)/fetch.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/fetch.build.log; exit 1; }

fetch: $(ROOT)/$(BUILD)/fetch/tb
	@cd $(ROOT) && for seed in $(FETCH_SEEDS); do \
	  log=$(BUILD)/fetch.seed$$seed.log; \
	  $(BUILD)/fetch/tb +seed=$$seed > $$log 2>&1 && grep -q '^PASS$$' $$log \
	    || { echo "FAIL $$log"; tail -n 20 $$log; exit 1; }; \
	  grep '^tb_pds_fetch' $$log; \
	done

fetch-sim:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && for seed in 1 2; do \
	  $(call sim_run,$(FETCH_LIST),tb_pds_fetch,$$seed,,$(BUILD)/fetch_sim.seed$$seed) || exit 1; \
	done
.PHONY: fetch fetch-sim

# CSR WALK UNDER THE SECOND SIMULATOR
CSR_LIST  := dv/unit/csr/files.f
CSR_SEEDS := 1 2

csr-sim:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && for seed in $(CSR_SEEDS); do \
	  $(call sim_run,$(CSR_LIST),tb_pds_csr,$$seed,,$(BUILD)/csr_sim.seed$$seed) || exit 1; \
	done
