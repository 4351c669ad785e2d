ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD := $(ROOT)/build/model
DV    := $(ROOT)/dv

CXX      ?= g++
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
PYTHON   ?= python3
VECTORS  ?= 1000
SEEDS    ?= 40
REPLAYS  ?= 10
REF_SCALE ?= 40

LIB_SRC := $(DV)/model/pds_model.cpp $(DV)/model/pds_units.cpp $(DV)/model/lockstep.cpp $(DV)/model/softfp.cpp \
           $(DV)/asm/pds_asm.cpp $(DV)/gen/pds_gen.cpp
LIB_OBJ := $(patsubst $(DV)/%.cpp,$(BUILD)/%.o,$(LIB_SRC))
HEADERS := $(wildcard $(DV)/model/*.h $(DV)/asm/*.h $(DV)/gen/*.h $(DV)/model/test/*.h)

.PHONY: all test softfp-test isa-test hand-test ref-test gen-test sparse-test switch-test clean

all: $(BUILD)/pds_gen $(BUILD)/softfp_test $(BUILD)/isa_test $(BUILD)/hand_test $(BUILD)/ref_test $(BUILD)/gen_test \
     $(BUILD)/sparse_test $(BUILD)/switch_test

test: softfp-test isa-test hand-test ref-test gen-test sparse-test switch-test

$(BUILD)/%.o: $(DV)/%.cpp $(HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(BUILD)/libpdsmodel.a: $(LIB_OBJ)
	ar rcs $@ $^

$(BUILD)/pds_gen: $(DV)/gen/gen_main.cpp $(BUILD)/libpdsmodel.a
	$(CXX) $(CXXFLAGS) $< $(BUILD)/libpdsmodel.a -o $@

$(BUILD)/%_test: $(DV)/model/test/%_test.cpp $(BUILD)/libpdsmodel.a $(HEADERS)
	$(CXX) $(CXXFLAGS) $< $(BUILD)/libpdsmodel.a -o $@

# SoftFloat reference vectors, made on every run from a fixed seed
$(BUILD)/softfp_vectors.txt: $(DV)/model/test/softfp_vectors.py
	@mkdir -p $(BUILD)
	$(PYTHON) -c "import softfloatpy" 2>/dev/null || $(PYTHON) -m pip install --quiet softfloatpy
	$(PYTHON) $< $@.tmp $(VECTORS) && mv $@.tmp $@

# Independent Python references for the ALU, accumulators and streams
$(BUILD)/ref_vectors.txt: $(DV)/model/test/ref_vectors.py
	@mkdir -p $(BUILD)
	$(PYTHON) -c "import softfloatpy" 2>/dev/null || $(PYTHON) -m pip install --quiet softfloatpy
	$(PYTHON) $< $@.tmp $(REF_SCALE) && mv $@.tmp $@

softfp-test: $(BUILD)/softfp_test $(BUILD)/softfp_vectors.txt
	$(BUILD)/softfp_test $(BUILD)/softfp_vectors.txt

isa-test: $(BUILD)/isa_test
	$(BUILD)/isa_test

hand-test: $(BUILD)/hand_test
	$(BUILD)/hand_test

ref-test: $(BUILD)/ref_test $(BUILD)/ref_vectors.txt
	$(BUILD)/ref_test $(BUILD)/ref_vectors.txt

# Hand-worked CSR and JACC cases, then the SpMV kernel against SciPy and
# JACC readouts against exact sums in Python
sparse-test: $(BUILD)/sparse_test
	$(BUILD)/sparse_test $(BUILD)/spmv.txt
	$(PYTHON) $(DV)/model/test/spmv_check.py $(BUILD)/spmv.txt

switch-test: $(BUILD)/switch_test
	$(BUILD)/switch_test

gen-test: $(BUILD)/gen_test
	$(BUILD)/gen_test $(SEEDS) $(REPLAYS)

clean:
	rm -rf $(BUILD)
