ROOT  := ../..
BUILD := $(ROOT)/build/frm
TABLE := $(ROOT)/dv/tests/cases/frm_coeffs.txt

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

# One BLAS thread per design worker, to avoid oversubscribing the cores.
DESIGN := OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 python3 design_frm.py

.PHONY: check design table q15-study

check: design
	python3 check_frm.py $(TABLE)

# A fresh design must reproduce the committed table.
design:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/frm_coeffs.txt
	$(DESIGN) $(BUILD)/frm_coeffs.txt | tee $(BUILD)/design.log
	@diff -q $(BUILD)/frm_coeffs.txt $(TABLE) > /dev/null \
	  || { echo "FAIL committed table differs from a fresh design, run make table"; exit 1; }
	@echo "PASS committed table matches the design"

table:
	@mkdir -p $(BUILD)
	$(DESIGN) $(TABLE) | tee $(BUILD)/design.log

# Both filters in Q1.15. The design is expected to stop without meeting the budgets.
q15-study:
	@mkdir -p $(BUILD)/q15
	-$(DESIGN) --model-shift 15 --mask-shift 15 $(BUILD)/q15/frm_coeffs.txt 2>&1 \
	  | tee $(BUILD)/q15/design.log
