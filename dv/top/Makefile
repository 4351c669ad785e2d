ROOT := ../..
include $(ROOT)/tools/top.mk

BUILD   := build/top
TB_BIN  := pds_top_tb
RTL_DIR := $(ROOT)/rtl

# TESTS, as NAME:SEED
RUNS := main_path:1 \
        first_access_after_reset:1 \
        reset_mid_traffic:1 reset_core_mid_traffic:1 reset_core_mid_traffic:2 \
        dma_refusals:1 \
        host_registers:1 host_reserved_offsets:1 irq_clear_race:1 push_race:1 dma_host_descriptors:1 \
        irq_clear_every_bit:1 push_race_order:1 window_dma_order:1 \
        random_lockstep:1 random_lockstep:2 random_lockstep:3 random_lockstep:4 \
        random_lockstep:5 random_lockstep:6 random_lockstep:7 random_lockstep:8 \
        random_runctl:1 random_runctl:2 random_runctl:3 random_runctl:4 \
        illegal_bundles:1 \
        random_illegal:1 random_illegal:2 random_illegal:3 random_illegal:4 random_illegal:5 \
        random_illegal:6 random_illegal:7 random_illegal:8 random_illegal:9 \
        random_dma_stop:1 random_dma_stop:2 \
        debug_run_control:1 \
        dma_wait_error:1 \
        gather_interlock:1 gather_interlock:2 \
        strided_bank_starvation:1 \
        port_collision_hold:1 port_collision_hold:2 \
        frm_kernel:1 \
        seg_chain:1 seg_chain:2 seg_chain:3 \
        sched_overlap:1 sched_overlap:2 sched_aging:1 sched_reset:1 \
        perf_gather:1 \
        commit_live_stream:1 commit_half_written:1 page_armed_withdraw:1 page_at_start:1 \
        bank_swap_next:1 \
        spmv_kernel_16:1 spmv_kernel_32:1 spmv_row_ptr_error:1 \
        jacc_batch:1 jacc_min_blocks:1 jacc_short_blocks:1 jacc_walk_error:1 \
        csr_spmv_ops:1 csr_spmv_ops:2 csr_spmv_shared_pop:1 csr_walk_error_irq:1 \
        csr_jacc_ops:1 csr_jacc_ops:2 csr_jacc_value_position:1 \
        issue_rate:1 \
        loop_nesting:1 loop_nesting:2 \
        scalar_corners_logic:1 scalar_corners_compare:1 scalar_corners_multiply:1 scalar_immediates:1 \
        scalar_bypass:1 branch_edges:1 loop_edges:1 config_edges:1 config_readback:1 rounding_modes:1 illegal_scalar:1 \
        sched_credit:1 \
        preempt_random:1 preempt_random:2 preempt_random:3 preempt_random:4 \
        preempt_random:5 preempt_random:6 preempt_random:7 preempt_random:8 \
        preempt_random:9 preempt_random:10 preempt_random:11 preempt_random:12 \
        preempt_sweep:1 preempt_gather:1 preempt_gather:2 \
        switch_pingpong:1 switch_pingpong:2 switch_dma:1 switch_dma_staging:1 switch_next:1 \
        switch_jacc_shape:1 switch_halt_bank:1 switch_halt_bank:2 \
        preempt_refused:1 \
        perf_switch:1 perf_switch_spmv:1 perf_switch_jacc:1 switch_busy_walk_resume:1 \
        preempt_spmv:1 preempt_spmv:2 preempt_jacc:1 \
        preempt_jacc_random:1 preempt_jacc_random:2 preempt_jacc_random:3 \
        preempt_jacc_random:4 preempt_jacc_random:5 preempt_jacc_random:12 \
        fresh_start_next:1 fresh_start_same_slot:1 fresh_start_preempted:1 resume_start:1 \
        page_random:1 page_random:2 page_random:3 page_random:4 page_random:5 \
        page_random:6 page_random:7 page_random:8 stream_pointer_affine:1 \
        resume_held_wait:1 \
        csr_pop_before_walk:1 csr_gather_before_walk:1 csr_val_before_walk:1 csr_scatter_before_walk:1 \
        jacc_rd_walk_error:1 jacc_rd_mode_write:1 jacc_rd_trailing_empty:1 csr_descriptor_during_walk:1 \
        jacc_walk_strided_rows:1 jacc_walk_strided_rows:2 jacc_any_order:1 jacc_any_order:2 \
        random_csr:1 random_csr:2 random_csr:3 \
        preempt_spmv_loads:1 csr_restart_after_error:1 \
        csr_error_prefetched:1 csr_error_prefetched:2 csr_error_prefetched_preempt:1 \
        vector_alu_edges:1 vector_fcmp_edges:1 vector_fma_edges:1 vector_fma_edges:2 \
        ls_address_edges:1 stream_edges:1 ls_bundle_rules:1 affine_stream_hold:1 \
        stream_wide_fields:1 column_stores:1 ls_extension_offsets:1 odd_address_sums:1 \
        window_byte_merge:1 \
        gather_retire_interlock:1 gather_retire_interlock:2 preempt_sched_phases:1 preempt_sched_phases:2 \
        perf_switch_drain:1 preempt_walk_gathers:8 preempt_walk_gathers:11 element_hold:1 element_hold_context:1 \
        walk_left_start_done:1 walk_left_start_abort:1 walk_left_next:1 walk_left_preempt:1 \
        dma_quiesce_writes:1 \
        fp_status_hold:1 jacc_status_hold:1 fp_status_preempt:1 \
        jacc_row_held:1 jacc_row_held:2 jacc_row_in_time:1 jacc_row_in_time:2 jacc_row_in_time:3 \
        jacc_walk_mode_write:1 jacc_walk_mode_write:2 jacc_pop_held:1 jacc_pop_held:2 \
        jacc_pop_ahead:1 jacc_pop_ahead:2 jacc_walk_left_launch:1 jacc_walk_left_launch:2

# Runs that fail because of the design stay in the list and are reported
# without failing the run. Each one is in the known-issues list of the README.
# An entry is TEST:SEED, or TEST for every seed.
# The core answers PREEMPT only after the save of the scalar-register row, so
# no host byte write in element_hold_context can meet that save.
KNOWN_ISSUES := element_hold_context

# The same list for the second simulator's build, where it differs.
KNOWN_ISSUES_SIM := $(KNOWN_ISSUES)

# Runs of a minute or more start first, longest first, so that none of them is left running
# alone at the end. An entry is TEST:SEED, or TEST for every seed of it, and the order comes
# from the CPU seconds of the coverage runs (TEST.seedN.cpu in the log folder).
FIRST_RUNS   := preempt_spmv_loads preempt_spmv jacc_batch preempt_random random_csr random_illegal \
                csr_restart_after_error switch_pingpong preempt_jacc page_random port_collision_hold \
                jacc_min_blocks csr_error_prefetched_preempt random_lockstep random_dma_stop \
                perf_switch_jacc perf_switch_spmv switch_busy_walk_resume dma_host_descriptors \
                vector_alu_edges vector_fcmp_edges vector_fma_edges
FIRST_LISTED := $(foreach first,$(FIRST_RUNS),$(filter $(first) $(first):%,$(RUNS)))
ORDERED_RUNS := $(FIRST_LISTED) $(filter-out $(FIRST_LISTED),$(RUNS))

# SECOND SIMULATOR IN CI
# CI runs the first seed in RUNS of each test named here, at least one test of every
# feature group, and make test runs all of RUNS.
CI_SIM_TESTS := main_path reset_mid_traffic illegal_bundles \
                random_lockstep \
                debug_run_control random_runctl \
                dma_refusals dma_wait_error \
                frm_kernel \
                sched_overlap gather_interlock \
                csr_spmv_ops csr_jacc_ops \
                commit_live_stream page_at_start bank_swap_next \
                preempt_gather switch_dma preempt_refused
first_seed   = $(firstword $(filter $(1):%,$(RUNS)))
CI_SIM_RUNS  := $(foreach test,$(CI_SIM_TESTS),$(call first_seed,$(test)))
CI_SIM_LOST  := $(strip $(foreach test,$(CI_SIM_TESTS),$(if $(call first_seed,$(test)),,$(test))))

# SOURCES
# Until the shipped list names the top, the units are taken from their folders.
SHIPPED     := $(shell sed -e 's|//.*||' $(RTL_DIR)/pds_top.f)
TOP_LISTED  := $(filter rtl/pds_top.sv,$(SHIPPED))
UNIT_DIRS   := agu ctrl decode dma fetch scalar valu vfma vlsu vrf
UNIT_PKGS   := $(patsubst $(ROOT)/%,%,$(wildcard $(addprefix $(RTL_DIR)/,$(addsuffix /*_pkg.sv,$(UNIT_DIRS)))))
UNIT_SRCS   := $(filter-out $(UNIT_PKGS),$(patsubst $(ROOT)/%,%,$(wildcard $(addprefix $(RTL_DIR)/,$(addsuffix /*.sv,$(UNIT_DIRS))))))
RTL_SRCS    := $(if $(TOP_LISTED),$(SHIPPED),$(SHIPPED) $(UNIT_PKGS) $(UNIT_SRCS) rtl/pds_top.sv)
MACROS      := $(patsubst $(ROOT)/%,%,$(wildcard $(RTL_DIR)/macros/*.sv))
CHECKERS    := $(patsubst $(ROOT)/%,%,$(wildcard $(RTL_DIR)/checkers/*.sv))
SV_SRCS     := $(RTL_SRCS) $(MACROS) $(CHECKERS) dv/tb/pds_monitor.sv

CPP_SRCS := $(wildcard $(ROOT)/dv/tb/*.cpp) $(wildcard $(ROOT)/dv/tests/*.cpp) \
            $(addprefix $(ROOT)/dv/model/,pds_model.cpp pds_units.cpp lockstep.cpp softfp.cpp) \
            $(ROOT)/dv/asm/pds_asm.cpp $(ROOT)/dv/gen/pds_gen.cpp
CPP_SRCS := $(patsubst $(ROOT)/%,%,$(CPP_SRCS))
INCLUDES := $(addprefix -I$(abspath $(ROOT))/dv/,tb tests model asm gen)

# Verilated code and the testbench are compiled at -O1 and the slow paths at -O0 to keep the
# build inside the time budget of the test target. No -O goes into CFLAGS, because those
# flags follow OPT_SLOW on the compile line and would override it.
# Under a make -j that hands out job slots, Verilator only writes the C++ and the compile is
# a sub-make that takes those slots, because a build with -j of its own would load more
# cores than the caller was given. The simulator's build cannot be split, so it gets -j 1.
IN_JOBSERVER := $(findstring --jobserver,$(MAKEFLAGS))
BUILD_JOBS   ?= $(if $(IN_JOBSERVER),1,$(shell nproc))
COMPILE_JOBS := $(if $(IN_JOBSERVER),,-j $(BUILD_JOBS))
OPT_TEST     := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_SOURCES := --cc --exe --assert --x-assign unique --x-initial unique \
              -Wno-fatal --top-module pds_top rtl/lint_waivers.vlt \
              -CFLAGS "-std=c++17 $(INCLUDES)" \
              $(SV_SRCS) $(CPP_SRCS) -o $(TB_BIN)
VL_ARGS := $(VL_SOURCES) --build -j $(BUILD_JOBS) -MAKEFLAGS "$(OPT_TEST)"

# $(call vl_build,MDIR,LOG,EXTRA_ARGUMENTS,OPT_LEVELS), run from the repository root
# Verilator joins its C++ files into as many as it has build jobs, one without -j, so the
# number of files is set here to keep the compile parallel.
vl_build = verilator $(VL_SOURCES) --output-groups 8 $(3) --Mdir $(1) > $(2) 2>&1 \
  && $(MAKE) --no-print-directory -C $(1) -f V$(TOP_MODULE).mk $(COMPILE_JOBS) $(4) >> $(2) 2>&1 \
  || { tail -n 40 $(2); exit 1; }
TOP_MODULE := pds_top

.PHONY: test test-sim test-sim-ci build build-sim build-trace

test: build
	@cd $(ROOT) && dv/tb/run_tests.sh $(BUILD)/vl/$(TB_BIN) $(BUILD)/logs "$(KNOWN_ISSUES)" $(ORDERED_RUNS)

test-sim: build-sim
	@cd $(ROOT) && dv/tb/run_tests.sh $(BUILD)/sim/$(TB_BIN) $(BUILD)/logs_sim "$(KNOWN_ISSUES_SIM)" $(ORDERED_RUNS)

# A name that is no longer in RUNS fails the target rather than shrinking the list.
test-sim-ci: build-sim
	@test -z "$(CI_SIM_LOST)" || { echo "CI_SIM_TESTS names tests that are not in RUNS: $(CI_SIM_LOST)"; exit 1; }
	@cd $(ROOT) && dv/tb/run_tests.sh $(BUILD)/sim/$(TB_BIN) $(BUILD)/logs_sim "$(KNOWN_ISSUES_SIM)" $(CI_SIM_RUNS)

HEADERS := $(wildcard $(addsuffix /*.h,$(addprefix $(ROOT)/dv/,tb tests model asm gen)))

build: $(ROOT)/$(BUILD)/vl/$(TB_BIN)

$(ROOT)/$(BUILD)/vl/$(TB_BIN): $(addprefix $(ROOT)/,$(SV_SRCS) $(CPP_SRCS)) $(HEADERS)
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && $(call vl_build,$(BUILD)/vl,$(BUILD)/build.log,,$(OPT_TEST))

build-sim:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && { $(call sim_verilate,$(VL_ARGS) --Mdir $(BUILD)/sim); } > $(BUILD)/build_sim.log 2>&1 \
	  || { tail -n 40 $(BUILD)/build_sim.log; exit 1; }

# Waveforms: the binary takes --vcd FILE.
build-trace:
	@mkdir -p $(ROOT)/$(BUILD)
	@cd $(ROOT) && verilator $(VL_ARGS) --trace --Mdir $(BUILD)/trace > $(BUILD)/build_trace.log 2>&1 \
	  || { tail -n 40 $(BUILD)/build_trace.log; exit 1; }

# COVERAGE
# A separate build with line and user coverage. The coverage set-up function is split, as
# the compiler takes many minutes over it in one piece. The runs are those of the test target,
# with the same verdicts and known issues, and each also writes its data file, listed in
# data.list for dv/cov/report.py. CI takes its Verilator verdicts from here.
# The model's fast paths are compiled twice, with the compiler's profile feedback. The first
# binary counts its branches over one training run (COV_TRAIN), and the second is compiled
# from those counts. The code of one clock edge is far larger than the instruction cache, and
# the profile cut the CPU time of ten of the longest runs by 46 %. Code that the training run
# never reached is compiled as without a profile. Only the machine code differs, so verdicts
# and coverage data are those of a plain build. The testbench is compiled once, for size.
COV         := build/cov/top
COV_TRAIN   := preempt_random:2
OPT_COV_TB  := OPT_FAST=-Os OPT_SLOW=-O0 OPT_GLOBAL=-O1
OPT_COV_GEN := OPT_FAST="-O2 -fprofile-generate -fprofile-update=single" OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
               USER_LDFLAGS=-fprofile-generate
OPT_COV_USE := OPT_FAST="-O2 -fprofile-use -fprofile-partial-training -Wno-missing-profile" OPT_SLOW=-O0 \
               OPT_GLOBAL=-O1
TB_OBJECTS  := $(notdir $(CPP_SRCS:.cpp=.o))
train_test   = $(word 1,$(subst :, ,$(COV_TRAIN)))
train_seed   = $(word 2,$(subst :, ,$(COV_TRAIN)))

# $(call cov_compile,MAKE_ARGUMENTS), run from the repository root
cov_compile = $(MAKE) --no-print-directory -C $(COV)/vl -f V$(TOP_MODULE).mk $(COMPILE_JOBS) $(1) >> $(COV)/build.log 2>&1 \
  || { tail -n 40 $(COV)/build.log; exit 1; }

# The model's fast objects are removed before each of its compiles, because a change of
# OPT_FAST alone rebuilds nothing.
cov_fast_clean = cd $(COV)/vl && find . -maxdepth 1 -name 'V$(TOP_MODULE)*.o' ! -name '*Slow*' -delete && \
  rm -f V$(TOP_MODULE)__pch.h.fast.gch $(TB_BIN)

.PHONY: build-cov test-cov

build-cov: $(ROOT)/$(COV)/vl/$(TB_BIN)

# The training run's verdict does not count, but a run that leaves no profile fails the build.
$(ROOT)/$(COV)/vl/$(TB_BIN): $(addprefix $(ROOT)/,$(SV_SRCS) $(CPP_SRCS)) $(HEADERS)
	@mkdir -p $(ROOT)/$(COV)
	@cd $(ROOT) && verilator $(VL_SOURCES) --output-groups 8 --coverage-line --coverage-user --output-split-cfuncs 1000 \
	  --Mdir $(COV)/vl > $(COV)/build.log 2>&1 || { tail -n 40 $(COV)/build.log; exit 1; }
	@cd $(ROOT) && $(call cov_compile,$(OPT_COV_TB) $(TB_OBJECTS))
	@cd $(ROOT) && rm -f $(COV)/vl/*.gcda && ($(cov_fast_clean)) && $(call cov_compile,$(OPT_COV_GEN))
	@cd $(ROOT) && $(COV)/vl/$(TB_BIN) --test $(train_test) --seed $(train_seed) +verilator+seed+$(train_seed) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(COV)/train.dat > $(COV)/train.log 2>&1; \
	  ls $(COV)/vl/*.gcda > /dev/null 2>&1 || { echo "training run $(COV_TRAIN) left no profile, see $(COV)/train.log"; exit 1; }
	@cd $(ROOT) && ($(cov_fast_clean)) && $(call cov_compile,$(OPT_COV_USE))

test-cov: build-cov
	@cd $(ROOT) && rm -f $(COV)/data.list && \
	  printf '$(COV)/data/%s.dat\n' $(subst :,.seed,$(RUNS)) > $(COV)/data.list && \
	  COVERAGE_DIR=$(COV)/data dv/tb/run_tests.sh $(COV)/vl/$(TB_BIN) $(COV)/logs "$(KNOWN_ISSUES)" $(ORDERED_RUNS)
