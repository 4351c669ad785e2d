ROOT := ..
include $(ROOT)/tools/tools.mk

BUILD     := build/dv

# The testbenches compile at -O0, because their runs take seconds and their builds minutes.
VL_FLAGS  := --binary --assert --timing --timescale 1ns/1ps rtl/lint_waivers.vlt \
             -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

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
.PHONY: ctrl ctrl-sim valu vfma regs scalar vlsu dma agu jacc jacc-sim csr csr-sim model top top-sim top-sim-ci
valu:
	$(MAKE) -C unit/valu test
vfma:
	$(MAKE) -C unit/vfma test
regs:
	$(MAKE) -C unit/regs test
scalar:
	$(MAKE) -C unit/scalar test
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
top-sim-ci:
	$(MAKE) -C top test-sim-ci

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

# FETCH AND DECODE: PREEMPTION AND RESUME
FRONT_SEEDS := 1 2 3 4
FRONT_LIST  := dv/unit/fetch/front_files.f

$(ROOT)/$(BUILD)/front/tb: $(call list_sources,$(FRONT_LIST)) $(ROOT)/$(FRONT_LIST)
	@mkdir -p $(ROOT)/$(BUILD)
	cd $(ROOT) && verilator $(VL_FLAGS) --top-module tb_pds_front -f $(FRONT_LIST) \
	  --Mdir $(BUILD)/front -o tb > $(BUILD)/front.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/front.build.log; exit 1; }

front: $(ROOT)/$(BUILD)/front/tb
	@cd $(ROOT) && for seed in $(FRONT_SEEDS); do \
	  log=$(BUILD)/front.seed$$seed.log; \
	  $(BUILD)/front/tb +seed=$$seed > $$log 2>&1 && grep -q '^PASS$$' $$log \
	    || { echo "FAIL $$log"; tail -n 20 $$log; exit 1; }; \
	  grep '^tb_pds_front' $$log; \
	done

front-sim:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && for seed in 1 2; do \
	  $(call sim_run,$(FRONT_LIST),tb_pds_front,$$seed,,$(BUILD)/front_sim.seed$$seed) || exit 1; \
	done
.PHONY: front front-sim

# SCALAR SLOTS UNDER THE SECOND SIMULATOR
SCALAR_LIST  := dv/unit/scalar/files.f
SCALAR_SEEDS := 1 2 3 4

scalar-sim:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && for seed in $(SCALAR_SEEDS); do \
	  $(call sim_run,$(SCALAR_LIST),tb_pds_scalar,$$seed,,$(BUILD)/scalar_sim.seed$$seed) || exit 1; \
	done
.PHONY: scalar-sim

# CSR WALK UNDER THE SECOND SIMULATOR
CSR_LIST  := dv/unit/csr/files.f
CSR_SEEDS := 1 2

csr-sim:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && for seed in $(CSR_SEEDS); do \
	  $(call sim_run,$(CSR_LIST),tb_pds_csr,$$seed,,$(BUILD)/csr_sim.seed$$seed) || exit 1; \
	done

# COVERAGE
# Line and user coverage builds of the unit testbenches, kept under build/cov apart from the
# test builds. Each run writes its own data file, and dv/cov/report.py merges and checks them.
# The cover modules that are bound only in the top build are added where their unit is tested.
COV       := build/cov
# Under a make -j that hands out job slots each build takes one of them, so it compiles alone.
COV_JOBS  ?= $(if $(findstring --jobserver,$(MAKEFLAGS)),1,$(or $(BUILD_JOBS),2))
COV_FLAGS := --binary --assert --timing --timescale 1ns/1ps -Wno-fatal rtl/lint_waivers.vlt \
             --coverage-line --coverage-user --output-split-cfuncs 1000 -j $(COV_JOBS) \
             -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_XFLAGS := --x-assign unique --x-initial unique
comma      := ,
COV_RAND   := +verilator+rand+reset+2 +verilator+error+limit+100

VALU_SRC := rtl/common/pds_pkg.sv rtl/common/pds_fp_pkg.sv \
            $(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/rtl/common/pds_*_if.sv))) \
            rtl/valu/pds_valu_pkg.sv \
            $(filter-out %/pds_valu_pkg.sv,$(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/rtl/valu/*.sv)))) \
            rtl/checkers/pds_valu_chk.sv dv/unit/valu/tb_pds_valu.sv
VFMA_SEEDS := 1 2
JACC_RUNS  := 1 2 3 rate long

# $(call cov_build,NAME,TOP,SOURCES,EXTRA_FLAGS)
cov_build = mkdir -p $(ROOT)/$(COV)/$(1) && cd $(ROOT) && \
  verilator $(COV_FLAGS) $(4) --top-module $(2) $(3) --Mdir $(COV)/$(1)/obj -o tb \
    > $(COV)/$(1)/build.log 2>&1 || { tail -n 30 $(COV)/$(1)/build.log; exit 1; }

# $(call cov_run,NAME,RUN,ARGUMENTS,PASS_PATTERN), run from the repository root
cov_run = log=$(COV)/$(1)/$(2).log; rm -f $(COV)/$(1)/$(2).dat; \
  $(COV)/$(1)/obj/tb $(3) +verilator+coverage+file+$(COV)/$(1)/$(2).dat > $$log 2>&1; \
  grep -q -E '$(4)' $$log || { echo "FAIL $(1) $(2), see $$log"; tail -n 10 $$log; exit 1; }; \
  echo "pass $(1) $(2)"

COV_DATA := $(foreach config,$(FIFO_CONFIGS),$(foreach seed,$(FIFO_SEEDS),fifo_$(config)/seed$(seed).dat)) \
            $(foreach seed,$(RAM_SEEDS),ram/seed$(seed).dat) \
            $(foreach seed,$(CTRL_SEEDS),ctrl/seed$(seed).dat) \
            $(foreach seed,$(FETCH_SEEDS),fetch/seed$(seed).dat) \
            valu/seed1.dat $(foreach seed,$(VFMA_SEEDS),vfma/seed$(seed).dat) vlsu/run.dat \
            dma/seed1.dat agu/seed1.dat $(foreach run,$(JACC_RUNS),jacc/$(run).dat)
COV_UNITS := $(addprefix cov-fifo-,$(FIFO_CONFIGS)) $(addprefix cov-,ram ctrl fetch valu vfma vlsu dma agu jacc)

.PHONY: coverage coverage-units cov-top cov-return-probe $(COV_UNITS)

# The top-level build and runs take longest, so they are started first under make -j.
coverage: cov-top coverage-units
	@cd $(ROOT) && python3 dv/cov/report.py --list rtl/pds_top.f --waivers dv/cov/waivers.txt \
	  --points dv/cov/points.txt --out $(COV)/report.txt \
	  $(addprefix $(COV)/,$(COV_DATA)) $(COV)/top/data.list

coverage-units: $(COV_UNITS)

cov-top:
	$(MAKE) -C top test-cov

$(addprefix cov-fifo-,$(FIFO_CONFIGS)): cov-fifo-%:
	@$(call cov_build,fifo_$*,tb_pds_fifo,-f $(FIFO_LIST),-GWIDTH=$(call fifo_width,$*) -GDEPTH=$(call fifo_depth,$*))
	@cd $(ROOT) && for seed in $(FIFO_SEEDS); do $(call cov_run,fifo_$*,seed$$seed,+seed=$$seed,^PASS$$) || exit 1; done

cov-ram:
	@$(call cov_build,ram,tb_pds_ram,-f $(RAM_LIST))
	@cd $(ROOT) && for seed in $(RAM_SEEDS); do $(call cov_run,ram,seed$$seed,+seed=$$seed,^PASS$$) || exit 1; done

cov-ctrl:
	@$(call cov_build,ctrl,tb_pds_ctrl,-f $(CTRL_LIST))
	@cd $(ROOT) && for seed in $(CTRL_SEEDS); do $(call cov_run,ctrl,seed$$seed,+seed=$$seed,^PASS$$) || exit 1; done

cov-fetch:
	@$(call cov_build,fetch,tb_pds_fetch,-f $(FETCH_LIST))
	@cd $(ROOT) && for seed in $(FETCH_SEEDS); do $(call cov_run,fetch,seed$$seed,+seed=$$seed,^PASS$$) || exit 1; done

cov-valu:
	$(MAKE) -C unit/valu BUILD=$(abspath $(ROOT))/$(COV)/valu $(abspath $(ROOT))/$(COV)/valu/stim.hex
	@$(call cov_build,valu,tb_pds_valu,$(VALU_SRC) rtl/checkers/pds_vop_cov.sv)
	@cd $(ROOT) && $(call cov_run,valu,seed1,+stim=$(COV)/valu/stim.hex +expect=$(COV)/valu/expect.hex +ctx=$(COV)/valu/ctx.hex,^1 passed$(comma) 0 failed)

cov-vfma:
	$(MAKE) -C unit/vfma BUILD=$(abspath $(ROOT))/$(COV)/vfma vectors
	@$(call cov_build,vfma,tb_pds_vfma,-f dv/unit/vfma/files.f rtl/checkers/pds_vop_cov.sv)
	@cd $(ROOT) && for seed in $(VFMA_SEEDS); do $(call cov_run,vfma,seed$$seed,+vectors=$(COV)/vfma/vec_$$seed,^PASS$$) || exit 1; done

cov-vlsu:
	@$(call cov_build,vlsu,tb_pds_vlsu,-f dv/unit/vlsu/files.f rtl/checkers/pds_vop_cov.sv)
	@cd $(ROOT) && $(call cov_run,vlsu,run,,^vlsu: [0-9]* passed$(comma) 0 failed)

cov-dma:
	@$(call cov_build,dma,tb_pds_dma,-f dv/unit/dma/files.f rtl/checkers/pds_dma_channel_cov.sv,$(COV_XFLAGS))
	@cd $(ROOT) && $(call cov_run,dma,seed1,+seed=1 $(COV_RAND),^1 passed$(comma) 0 failed)

cov-agu:
	@$(call cov_build,agu,tb_pds_agu,-f dv/unit/agu/files.f,$(COV_XFLAGS))
	@cd $(ROOT) && $(call cov_run,agu,seed1,+seed=1 $(COV_RAND),^1 passed$(comma) 0 failed)

# A probe of the line counts Verilator gives to case arms that return from a function, against
# the same arms assigning a result. Each arm is taken 10 times.
cov-return-probe:
	@mkdir -p $(ROOT)/$(COV)/return_probe
	@cd $(ROOT) && verilator --binary --timing --coverage-line dv/cov/return_probe.sv --top-module return_probe \
	  --Mdir $(COV)/return_probe/obj -o tb > $(COV)/return_probe/build.log 2>&1 \
	  || { tail -n 30 $(COV)/return_probe/build.log; exit 1; }
	@cd $(ROOT) && $(COV)/return_probe/obj/tb +verilator+coverage+file+$(COV)/return_probe/run.dat \
	  > $(COV)/return_probe/run.log 2>&1 && python3 dv/cov/return_probe.py dv/cov/return_probe.sv $(COV)/return_probe/run.dat

cov-jacc:
	$(MAKE) -C unit/jacc BUILD=$(abspath $(ROOT))/$(COV)/jacc vectors \
	  $(abspath $(ROOT))/$(COV)/jacc/vec_rate/prog.hex $(abspath $(ROOT))/$(COV)/jacc/vec_long/prog.hex
	@$(call cov_build,jacc,tb_pds_jacc,-f dv/unit/jacc/files.f)
	@cd $(ROOT) && for run in $(JACC_RUNS); do $(call cov_run,jacc,$$run,+vectors=$(COV)/jacc/vec_$$run,^PASS$$) || exit 1; done
