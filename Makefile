include tools/tools.mk
include tools/layout.mk

BUILD        := build
TOP          := pds_top
SHIPPED_LIST := rtl/pds_top.f
LINT_WAIVERS := rtl/lint_waivers.vlt
MACRO_MODELS := rtl/macros/fakeram7_2048x39.sv rtl/macros/fakeram7_256x256.sv
MACRO_CELLS  := $(basename $(notdir $(MACRO_MODELS)))
CHECKERS     := $(wildcard rtl/checkers/*.sv)

# Unit tests under dv/, appended to by each unit
TEST_TARGETS := fifo fifo-sim ram ram-sim ctrl ctrl-sim fetch fetch-sim front front-sim valu vfma regs scalar scalar-sim vlsu dma agu jacc jacc-sim csr csr-sim model top top-sim

# DESIGN TOPS
# Until the top module is listed, the common blocks are checked as tops of their own.
SHIPPED_SOURCES := $(shell sed -e 's|//.*||' $(SHIPPED_LIST))
COMMON_TOPS     := pds_fifo pds_ram_vmcol pds_ram_prog
DESIGN_TOPS     := $(if $(shell grep -l -E '^module $(TOP)\b' $(SHIPPED_SOURCES)),$(TOP),$(COMMON_TOPS))

# SYNTHESIS SETUP
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS     := $(addprefix $(ASAP7_LIB_DIR)/, \
                   asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   $(addsuffix .lib,$(MACRO_CELLS)))
DONT_USE      := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TOP     ?= $(TOP)
SDC           := syn/pds_top.sdc

# UNIT SYNTHESIS
# Each unit is synthesized alone with its interface ports as the top ports.
SYNTH_UNITS  := vfma valu scalar vrf jacc fetch
UNIT_SDC     := syn/pds_unit.sdc
UNIT_SOURCES  = rtl/common/pds_pkg.sv rtl/common/pds_fp_pkg.sv $(sort $(wildcard rtl/common/pds_*_if.sv)) $(UNIT_COMMON_$(1)) \
                $(wildcard rtl/$(1)/*_pkg.sv) $(filter-out %_pkg.sv,$(sort $(wildcard rtl/$(1)/*.sv)))
UNIT_COMMON_jacc := rtl/common/pds_fifo.sv
UNIT_COMMON_fetch := rtl/common/pds_ram_prog.sv rtl/common/pds_loop_end.sv
UNIT_COMMON_csr := rtl/common/pds_fifo.sv

.PHONY: lint lint-verilator lint-slang test test-units test-units-ci elab synth synth-units perf-gather perf-spmv perf-jacc perf-switch formal clean

lint: lint-verilator lint-slang

lint-verilator:
	@for top in $(DESIGN_TOPS); do \
	  echo "lint $$top"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -f $(SHIPPED_LIST) $(MACRO_MODELS) $(CHECKERS) \
	    --top-module $$top || exit 1; \
	done

lint-slang:
	slang -Werror -q -f $(SHIPPED_LIST) $(MACRO_MODELS) $(CHECKERS) $(addprefix --top ,$(DESIGN_TOPS))

test:
	$(MAKE) -C dv $(TEST_TARGETS)

# Every test but the top-level Verilator runs, which CI takes from the coverage build. The
# second simulator runs the short top-level list of dv/top/Makefile (CI_SIM_TESTS) here,
# and make test runs all of it.
test-units:
	$(MAKE) -C dv $(if $(filter top-sim,$(TEST_TARGETS)),top-sim-ci) $(filter-out top top-sim,$(TEST_TARGETS))

# The same less the unit tests of MUTANT_TESTS, which make mutants runs as its baselines (each
# one unmutated copy of the unit and its test, which fails that target when it fails). CI
# runs these two targets, so every unit test runs once.
test-units-ci:
	$(MAKE) -C dv $(if $(filter top-sim,$(TEST_TARGETS)),top-sim-ci) $(filter-out top top-sim $(MUTANT_TESTS),$(TEST_TARGETS))

# The front end of synthesis refuses latches, loops, and undriven or multiply driven nets.
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(DESIGN_TOPS); do \
	  $(call elab_run,$$top,$(SHIPPED_LIST),$(BUILD)/elab,$(MACRO_CELLS),$(MACRO_MODELS)) || exit 1; \
	done

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the flow with the ASAP7 platform" >&2; exit 1; }
	@mkdir -p $(BUILD)/synth
	@$(call synth_run,$(SYNTH_TOP),$(SHIPPED_LIST),$(SDC),$(BUILD)/synth,$(SLOW_LIBS),$(DONT_USE))

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

synth-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the flow with the ASAP7 platform" >&2; exit 1; }
	@mkdir -p $(BUILD)/synth_units/$*
	@printf '%s\n' $(call UNIT_SOURCES,$*) > $(BUILD)/synth_units/$*/files.f
	@$(call synth_run,pds_$*,$(BUILD)/synth_units/$*/files.f,$(UNIT_SDC),$(BUILD)/synth_units/$*,$(SLOW_LIBS),$(DONT_USE))

# LAYOUT
# The full design has about 1.4 million cells, more than one layout run can take, so every unit
# that pds_top instantiates is laid out alone from one configuration and one SDC, in the order
# below. Each unit's port delays come from a run of the whole design with the units kept in
# place (make pnr-ports).
# A unit is laid out and checked inside a generated shell (pds_<unit>_shell) that sizes its
# interfaces as pds_top does, because alone it would take each interface at its defaults.
PNR_UNITS     ?= agu decode ctx ctrl scalar dma csr jacc fetch vlsu vrf valu vfma
PNR_DIR       := $(BUILD)/pnr
LAYOUT_DIR    := syn/layout
LAYOUT_CONFIG := $(LAYOUT_DIR)/config.mk
LAYOUT_SDC    := $(LAYOUT_DIR)/unit.sdc
UNIT_MODULES  := $(addprefix pds_,$(PNR_UNITS))
UNIT_SHELL    := $(LAYOUT_DIR)/unit_shell.py

# $(call unit_shell_list,UNIT,DIR): the shell of pds_UNIT in DIR, and a file list of the
# shipped sources and the shell
unit_shell_list = python3 $(UNIT_SHELL) $(SHIPPED_LIST) rtl/$(TOP).sv pds_$(1) $(2)/pds_$(1)_shell.sv && \
  printf '%s\n' $(SHIPPED_SOURCES) $(2)/pds_$(1)_shell.sv > $(2)/files.f

.PHONY: pnr pnr-ports pnr-reset pnr-summary equiv gate gate-reset gate-main-path

# Every unit is run even after one fails, and the target fails at the end.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the flow with the ASAP7 platform" >&2; exit 1; }
	@test -n "$(strip $(PNR_UNITS))" || { echo "PNR_UNITS names no unit to lay out" >&2; exit 1; }
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || status=1; \
	done; $(MAKE) --no-print-directory pnr-summary; exit $$status

pnr-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the flow with the ASAP7 platform" >&2; exit 1; }
	@test -f $(LAYOUT_DIR)/ports/pds_$*.sdc || { echo "no port delays for pds_$* (make pnr-ports)" >&2; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth
	@git rev-parse HEAD > $(PNR_DIR)/$*/commit
	@git status --porcelain -- rtl syn | grep -q . && echo "dirty" >> $(PNR_DIR)/$*/commit || true
	@date +%s > $(PNR_DIR)/$*/start
	@$(call unit_shell_list,$*,$(PNR_DIR)/$*/synth)
	@echo "pnr $*: synthesis"
	@$(call pnr_synth_run,pds_$*_shell,$(PNR_DIR)/$*/synth/files.f,$(LAYOUT_SDC),$(PNR_DIR)/$*/synth,$(SLOW_LIBS),$(DONT_USE))
	@echo "pnr $*: layout"
	@$(call pnr_flow_run,$(LAYOUT_CONFIG),$*,$(PNR_DIR)/$*/synth/pds_$*_shell.v,$(PNR_DIR)/$*) \
	  || { echo "FAIL $*: layout flow stopped, see $(PNR_DIR)/$*/flow.log"; tail -n 5 $(PNR_DIR)/$*/flow.log; exit 1; }
	@echo $$(( $$(date +%s) - $$(cat $(PNR_DIR)/$*/start) )) > $(PNR_DIR)/$*/seconds
	@python3 $(LAYOUT_DIR)/check_layout.py $(PNR_DIR)/$*/reports/asap7/pds_$*_shell/base pds_$* $(PNR_DIR)/$*/summary.txt

pnr-summary:
	@for unit in $(PNR_UNITS); do \
	  if [ -f $(PNR_DIR)/$$unit/summary.txt ]; then \
	    echo "$$(tr '\n' ' ' < $(PNR_DIR)/$$unit/summary.txt)seconds $$(cat $(PNR_DIR)/$$unit/seconds)"; \
	  else echo "unit pds_$$unit result none"; fi; \
	done

# Port delays of every unit from the whole design's timing, written to $(LAYOUT_DIR)/ports
pnr-ports:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the flow with the ASAP7 platform" >&2; exit 1; }
	@mkdir -p $(BUILD)/borders
	@$(call top_borders_run,$(TOP),$(SHIPPED_LIST),$(SDC),$(BUILD)/borders,$(SLOW_LIBS),$(DONT_USE),$(UNIT_MODULES))
	@PORT_LIBS="$(SLOW_LIBS)" PORT_NETLIST=$(BUILD)/borders/$(TOP).v PORT_TOP=$(TOP) PORT_SDC=$(SDC) \
	  PORT_UNITS="$(UNIT_MODULES)" PORT_OUT_DIR=$(LAYOUT_DIR)/ports \
	  sta -no_splash -exit $(LAYOUT_DIR)/unit_ports.tcl > $(BUILD)/borders/ports.log 2>&1 \
	  || { tail -n 20 $(BUILD)/borders/ports.log; exit 1; }
	@grep -E '^pds_[a-z]+:' $(BUILD)/borders/ports.log
	@git rev-parse HEAD > $(BUILD)/borders/commit

# Worst setup and hold path from rst_ni into every unit, on the netlist of make pnr-ports
pnr-reset:
	@test -f $(BUILD)/borders/$(TOP).v || { echo "no netlist $(BUILD)/borders/$(TOP).v (make pnr-ports)" >&2; exit 1; }
	@PORT_LIBS="$(SLOW_LIBS)" PORT_NETLIST=$(BUILD)/borders/$(TOP).v PORT_TOP=$(TOP) PORT_SDC=$(SDC) \
	  PORT_UNITS="$(UNIT_MODULES)" \
	  sta -no_splash -exit $(LAYOUT_DIR)/reset_paths.tcl > $(BUILD)/borders/reset.log 2>&1 \
	  || { tail -n 20 $(BUILD)/borders/reset.log; exit 1; }
	@grep -E '^reset pds_[a-z]+:' $(BUILD)/borders/reset.log

# EQUIVALENCE
# Each routed netlist of make pnr against its RTL, with the RAM macros compared at their pins
EQUIV_UNITS ?= $(PNR_UNITS)
EQUIV_LIBS  := $(filter-out %/fakeram7_2048x39.lib %/fakeram7_256x256.lib,$(SLOW_LIBS))

equiv:
	@status=0; for unit in $(EQUIV_UNITS); do \
	  $(MAKE) --no-print-directory equiv-unit-$$unit || status=1; \
	done; exit $$status

# The macros' models declare their ports; the reference keeps them as black boxes.
equiv-unit-%:
	@mkdir -p $(BUILD)/equiv/shells/$*
	@$(call unit_shell_list,$*,$(BUILD)/equiv/shells/$*)
	@cat $(BUILD)/equiv/shells/$*/files.f > $(BUILD)/equiv/$*.f && printf '%s\n' $(MACRO_MODELS) >> $(BUILD)/equiv/$*.f
	@$(call equiv_run,pds_$*_shell,$(BUILD)/equiv/$*.f,$(PNR_DIR)/$*/results/asap7/pds_$*_shell/base/6_final.v,$(PNR_DIR)/$*/synth/stages,$(BUILD)/equiv/$*,$(EQUIV_LIBS),$(MACRO_CELLS))

# GATE LEVEL
# The synthesized pds_top is taken from an unknown state through reset in the four-state
# simulator (gate-reset), and runs main_path beside its RTL in the two-state build of the
# top-level testbench, with the ports compared in every cycle (gate-main-path). The netlist is
# that of make pnr-ports, with the units kept in place; GATE_NETLIST=build/synth/pds_top.v
# takes the flat one of make synth instead.
GATE_NETLIST ?= $(BUILD)/borders/$(TOP).v
GATE_DIR     := $(BUILD)/gate
GATE_CELLS   := $(GATE_DIR)/cells.v
GATE_LIBS    := $(filter-out %/fakeram7_2048x39.lib %/fakeram7_256x256.lib,$(SLOW_LIBS))
GATE_JOBS    ?= 2
GATE_CPP     := $(wildcard dv/tb/*.cpp) $(wildcard dv/tests/*.cpp) \
                $(addprefix dv/model/,pds_model.cpp pds_units.cpp lockstep.cpp softfp.cpp) \
                dv/asm/pds_asm.cpp dv/gen/pds_gen.cpp
GATE_INCLUDES := $(addprefix -I$(abspath .)/dv/,tb tests model asm gen)

gate: gate-reset gate-main-path

$(GATE_CELLS): $(GATE_LIBS)
	@mkdir -p $(GATE_DIR)
	@$(call gate_models_run,$(GATE_LIBS),$@)

$(GATE_DIR)/netlist.v: $(GATE_NETLIST)
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST) (make pnr-ports)" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	@python3 dv/gate/rename_netlist.py $(GATE_NETLIST) _gate $@

gate-reset: $(GATE_CELLS)
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST) (make pnr-ports)" >&2; exit 1; }
	@printf '%s\n' rtl/common/pds_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) $(MACRO_MODELS) \
	  dv/gate/pds_gate_reset_tb.sv > $(GATE_DIR)/reset.f
	@$(call sim_run,$(GATE_DIR)/reset.f,pds_gate_reset_tb,1,,$(GATE_DIR)/reset)

gate-main-path: $(GATE_CELLS) $(GATE_DIR)/netlist.v
	@$(call gate_verilate,--cc --exe --build -j $(GATE_JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module pds_gate_top --prefix Vpds_top $(LINT_WAIVERS) \
	  -CFLAGS "-std=c++17 -O1 $(GATE_INCLUDES)" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  $(SHIPPED_SOURCES) $(MACRO_MODELS) $(CHECKERS) dv/tb/pds_monitor.sv \
	  $(GATE_DIR)/netlist.v $(GATE_CELLS) dv/gate/pds_gate_top.sv $(GATE_CPP) \
	  -o pds_gate_tb --Mdir $(GATE_DIR)/vl,$(GATE_DIR)/build.log)
	@$(GATE_DIR)/vl/pds_gate_tb --test main_path --seed 1 > $(GATE_DIR)/main_path.log 2>&1; \
	  status=$$?; tail -n 2 $(GATE_DIR)/main_path.log; \
	  test $$status -eq 0 && grep -q '^PASS$$' $(GATE_DIR)/main_path.log

# GATHER THROUGHPUT
# Elements per cycle of three scheduler streams, checked in lock-step with the model
perf-gather:
	$(MAKE) -C dv/top build BUILD_JOBS=2
	@mkdir -p $(BUILD)/perf
	@$(BUILD)/top/vl/pds_top_tb --test perf_gather --seed 1 > $(BUILD)/perf/perf_gather.log 2>&1; \
	  status=$$?; grep '^perf_gather:' $(BUILD)/perf/perf_gather.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS$$' $(BUILD)/perf/perf_gather.log; then \
	    grep -m1 -E '^(FAIL|%Error)' $(BUILD)/perf/perf_gather.log; exit 1; fi

# SPMV AND JACC TARGETS
# Nonzeros per cycle of the SpMV kernel on two random matrices (a third run beside
# DMA writes to the same banks is reported without a target), and cycles of the
# 4,096-row bundle-adjustment batch, each checked in lock-step with the model
PERF_SPMV_TESTS := spmv_kernel_16 spmv_kernel_32 spmv_kernel_dma
PERF_JACC_TESTS := jacc_batch jacc_min_blocks

perf-spmv:
	$(MAKE) -C dv/top build BUILD_JOBS=2
	@$(call perf_runs,$(PERF_SPMV_TESTS),spmv_kernel)

perf-jacc:
	$(MAKE) -C dv/top build BUILD_JOBS=2
	@$(call perf_runs,$(PERF_JACC_TESTS),jacc_kernel)

# KERNEL SWITCH
# Cycles from the PREEMPT write to the other kernel's first bundle, in the
# specification's worst case and in a typical switch, and out of an SpMV and
# a JACC-mode CSR walk at its start, at a resume and in its loop, each
# checked in lock-step. A run fails past 256 cycles or when no switch could
# be measured.
PERF_SWITCH_TESTS := perf_switch perf_switch_spmv perf_switch_jacc perf_switch_drain

perf-switch:
	$(MAKE) -C dv/top build BUILD_JOBS=2
	@$(call perf_runs,$(PERF_SWITCH_TESTS),perf_switch)

# A run that fails prints no figure, and the target fails.
define perf_runs
mkdir -p $(BUILD)/perf; status=0; \
for test in $(1); do \
  log=$(BUILD)/perf/$$test.log; \
  $(BUILD)/top/vl/pds_top_tb --test $$test --seed 1 > $$log 2>&1; \
  grep '^$(2):' $$log; \
  if ! grep -q '^PASS$$' $$log; then echo "$$test: $$(grep -m1 -E '^(FAIL|%Error)' $$log || echo no PASS line)"; status=1; fi; \
done; exit $$status
endef

# COVERAGE
# Line, branch and cover-point coverage of the unit and top-level tests, from builds of their
# own under build/cov. The report is build/cov/report.txt.
.PHONY: coverage
coverage:
	$(MAKE) -C dv coverage

# Only the folders that these targets write, so that other work under build/ survives
CLEAN_DIRS := $(BUILD)/ci $(BUILD)/dv $(BUILD)/elab $(BUILD)/synth $(BUILD)/synth_units $(BUILD)/cov \
              $(BUILD)/pnr $(BUILD)/borders $(BUILD)/equiv $(BUILD)/gate

# FRM filter design, its committed table and the fixed-point model (outside CI, about four minutes)
frm-check:
	$(MAKE) -C dv/frm check

# FRM kernel on the core, with circular streams (in the test target) and with circular gathers
FRM_KERNEL_TESTS := frm_kernel frm_kernel_gather

.PHONY: frm-kernel
frm-kernel:
	$(MAKE) -C dv/top build
	@mkdir -p $(BUILD)/frm_kernel
	@for test in $(FRM_KERNEL_TESTS); do \
	  log=$(BUILD)/frm_kernel/$$test.log; \
	  $(BUILD)/top/vl/pds_top_tb --test $$test --seed 1 > $$log 2>&1; \
	  grep -q '^PASS$$' $$log || { echo "FAIL $$test, see $$log"; tail -n 3 $$log; exit 1; }; \
	  grep "^$$test:" $$log || { echo "FAIL $$test printed no cycle figures"; exit 1; }; \
	done

# MUTANTS
# Settled units whose own tests pass; their rows of dv/mutants/table.csv run here
MUTANT_TESTS    := fifo ctrl fetch valu vfma vlsu jacc dma csr agu regs scalar front
MUTANT_PARALLEL ?= $(shell nproc)
MUTANT_TIMEOUT  ?= 1200

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --tests $(MUTANT_TESTS) --parallel $(MUTANT_PARALLEL) --timeout $(MUTANT_TIMEOUT)

# One proof per row in dv/mutants/equiv, run one after another, with its <id>_base.sby where
# there is one; anything but a proof fails
MUTANT_PROOFS := $(sort $(filter-out %_base,$(basename $(notdir $(wildcard dv/mutants/equiv/m*.ys dv/mutants/equiv/m*.sby)))))

.PHONY: mutant-proofs
mutant-proofs:
	@status=0; for id in $(MUTANT_PROOFS); do python3 dv/mutants/equiv/prove.py $$id || status=1; done; exit $$status

# FORMAL
# Each entry is an .sby file under formal/ and its task, longest first. Under make -j the proofs
# take that make's job slots, and otherwise FORMAL_JOBS run at a time. A proof that ends in
# anything but PASS (a failure, a timeout, an unknown) fails the target.
FORMAL_RUNS := csr/csr_walk.sby:jacc_bmc csr/csr_walk.sby:value_mask csr/csr_walk.sby:value_bmc \
               csr/csr_engine.sby:bmc csr/csr_cursor.sby:index_progress dma/dma_own.sby:cover \
               csr/csr_cursor.sby:row_progress csr/csr_lines.sby:bmc \
               csr/csr_walk.sby:index_bmc csr/csr_walk.sby:row_bmc \
               csr/csr_rowwalk.sby:spmv_bmc \
               csr/csr_cursor.sby:index_bmc csr/csr_cursor.sby:value_bmc csr/csr_cursor.sby:row_bmc \
               csr/csr_rowwalk.sby:jacc_bmc \
               csr/csr_cursor.sby:row_content dma/dma_own.sby:own csr/csr_cursor.sby:row_cover \
               switch/switch.sby:cover csr/csr_lines.sby:cover switch/switch.sby:prove \
               csr/csr_walk.sby:index_cover csr/csr_walk.sby:value_cover csr/csr_walk.sby:row_cover \
               csr/csr_walk.sby:jacc_cover \
               csr/csr_rowwalk.sby:spmv_cover csr/csr_rowwalk.sby:jacc_cover \
               fifo/fifo.sby:depth4 fifo/fifo.sby:depth2

FORMAL_JOBS ?= 2

formal_name   = $(basename $(notdir $(word 1,$(subst :, ,$(1)))))_$(word 2,$(subst :, ,$(1)))
FORMAL_PROOFS := $(foreach run,$(FORMAL_RUNS),formal-proof-$(call formal_name,$(run)))

.PHONY: formal formal-start formal-check $(FORMAL_PROOFS)

formal:
	+@$(MAKE) --no-print-directory $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(FORMAL_JOBS)) formal-check

formal-start:
	@rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal && date +%s > $(BUILD)/formal/start

# A proof's own verdict is read by formal-check, so that every proof runs and is listed.
$(foreach run,$(FORMAL_RUNS),$(eval formal-proof-$(call formal_name,$(run)): formal-start ; \
  @formal/run_proof.sh formal/$(run) $(abspath $(BUILD))/formal > /dev/null || true))

formal-check: $(FORMAL_PROOFS)
	@cat $(BUILD)/formal/*.status; \
	echo "formal: $$(( $$(date +%s) - $$(cat $(BUILD)/formal/start) ))s"; \
	test $$(cat $(BUILD)/formal/*.status | wc -l) -eq $(words $(FORMAL_RUNS)) \
	  && ! grep -v -q ' PASS ' $(BUILD)/formal/*.status

# CI
# ci-CHECK runs one check under the job slots of the make that calls it, and leaves the check's
# exit code, wall seconds and processor seconds (user and system, of the check and every
# process it waited for) in build/ci, so that one make -j runs every check of CI.
ci-%: SHELL := /bin/bash
ci-%:
	+@mkdir -p $(BUILD)/ci && rm -f $(BUILD)/ci/$*.status $(BUILD)/ci/$*.seconds $(BUILD)/ci/$*.cpu; \
	start=$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time $(MAKE) --no-print-directory $* 2>&3; } 3>&2 2> $(BUILD)/ci/$*.times; status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(BUILD)/ci/$*.seconds; echo $$status > $(BUILD)/ci/$*.status; \
	awk '{ printf "%d\n", $$1 + $$2 + 0.5 }' $(BUILD)/ci/$*.times > $(BUILD)/ci/$*.cpu; \
	exit $$status

clean:
	rm -rf $(CLEAN_DIRS)
