# Trefoil-NVMe build and check targets

ROOT     := $(abspath .)
BUILD    ?= $(ROOT)/build
RTL      := $(ROOT)/rtl
TOP_F    := $(RTL)/tn_top.f
VLT      := $(RTL)/lint/verilator.vlt
JOBS     ?= $(shell nproc)
SHELL    := /bin/bash

# Every Verilator build of a run goes through one compiler cache in the build
# folder, so the unit benches share the Verilator runtime and a mutant copy
# compiles only the files its fault changed. Depend mode hashes the compiler's
# own dependency output instead of running the preprocessor on every miss.
# The mtime sloppiness is needed because Verilator writes the headers just
# before they are compiled, which would otherwise turn off direct hits.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(BUILD)/ccache
export CCACHE_DEPEND := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all lint lint-verilator lint-slang elab test suites test-unit test-top sweep model formal coverage mutants synth gl_test pnr clean

all: lint test elab

# Lint both shipped builds: release sizes and the reduced proof sizes
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall $(VLT) -F $(TOP_F) --top-module tn_top
	verilator --lint-only -Wall -DTN_SMALL $(VLT) -F $(TOP_F) --top-module tn_top
	@echo "lint-verilator: clean"

# slang with every warning, as errors. Waived: unused-package-parameter,
# because tn_pkg holds every size and code and a build uses some of them,
# and unused-def, because the library offers both RAM wrappers and a build
# may use only one.
SLANG_FLAGS := -Weverything -Werror -Wno-unused-package-parameter -Wno-unused-def

lint-slang:
	slang $(SLANG_FLAGS) -F $(TOP_F) --top tn_top -q
	slang $(SLANG_FLAGS) -DTN_SMALL -F $(TOP_F) --top tn_top -q
	@echo "lint-slang: clean"

# Yosys reads the whole design and checks its structure
elab:
	mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && TN_TOP_F=$(TOP_F) yosys -q -l elab.log -c $(ROOT)/syn/elab.tcl
	@echo "elab: clean"

# When coverage is among the goals, the suites are built and run once with
# coverage on, and test takes its results from that run.
COVERAGE ?= $(if $(filter coverage,$(MAKECMDGOALS)),1)
COV_DIR  := $(BUILD)/coverage
COV_HOOK := $(ROOT)/dv/coverage/tn_cov_dump.cpp

ifeq ($(COVERAGE),)
UNIT_BUILD := $(BUILD)/unit
TOP_BUILD  := $(BUILD)/dv
else
UNIT_BUILD := $(COV_DIR)/unit
TOP_BUILD  := $(COV_DIR)/top
UNIT_COV   := TN_COVERAGE_DIR=$(COV_DIR)/dat/unit
TOP_COV    := TN_COVERAGE_DIR=$(COV_DIR)/dat/top
endif

# Each suite ends with an 'N passed, N failed' line, and we add them up.
# A suite that printed no such line counts as one failure.
test: suites
	@awk 'FNR == 1 { seen[FILENAME] = 0 } \
	     /^[0-9]+ passed, [0-9]+ failed/ { p[FILENAME] = $$1; f[FILENAME] = $$3; seen[FILENAME] = 1 } \
	     END { for (n in seen) { if (!seen[n]) { print n ": no result line"; fail++ } \
	           pass += p[n]; fail += f[n] } \
	           printf "%d passed, %d failed\n", pass, fail; exit (fail != 0) }' \
	     $(BUILD)/results-unit.txt $(BUILD)/results-top.txt

# Counters of an earlier run must not be merged into this one
suites:
	rm -rf $(COV_DIR)/dat
	-$(MAKE) test-unit COVERAGE=$(COVERAGE)
	-$(MAKE) test-top COVERAGE=$(COVERAGE)

test-unit:
	mkdir -p $(BUILD) $(if $(COVERAGE),$(COV_DIR)/dat/unit)
	rm -f $(BUILD)/results-unit.txt
	set -o pipefail; $(UNIT_COV) $(MAKE) -C dv/unit test BUILD=$(UNIT_BUILD) \
	  $(if $(COVERAGE),EXTRA_VFLAGS="--coverage-line --coverage-user $(COV_HOOK)") \
	  2>&1 | tee $(BUILD)/results-unit.txt

test-top:
	mkdir -p $(BUILD) $(if $(COVERAGE),$(COV_DIR)/dat/top)
	rm -f $(BUILD)/results-top.txt
	set -o pipefail; $(TOP_COV) $(MAKE) -C dv test BUILD=$(TOP_BUILD) JOBS=$(JOBS) COVERAGE=$(COVERAGE) \
	  2>&1 | tee $(BUILD)/results-top.txt

# Seed sweep of top-level tests, outside CI. For example:
#   make sweep SWEEP_TESTS="mix_random mix_random_x3" SWEEP_SEEDS=2000-2199
SWEEP_TESTS ?= mix_random
SWEEP_SEEDS ?= 2000-2009
SWEEP_BUILD := $(BUILD)/sweep

sweep:
	mkdir -p $(SWEEP_BUILD)
	seeds="$$(seq -s ' ' $(subst -, ,$(SWEEP_SEEDS)))" && \
	  for name in $(SWEEP_TESTS); do echo "$$name $$seeds"; done > $(SWEEP_BUILD)/suite.txt
	set -o pipefail; $(MAKE) -C dv test BUILD=$(SWEEP_BUILD) JOBS=$(JOBS) SUITE=$(SWEEP_BUILD)/suite.txt \
	  2>&1 | tee $(SWEEP_BUILD)/results.txt

model:
	$(MAKE) -C model BUILD=$(BUILD)/model

formal:
	python3 dv/formal/run.py --build $(BUILD)/formal -j $(JOBS)

coverage: suites
	python3 dv/coverage/run.py --build $(COV_DIR) \
	  --results $(BUILD)/results-unit.txt $(BUILD)/results-top.txt

mutants:
	python3 dv/mutants/run.py --ci --build $(BUILD)/mutants -j $(JOBS)

synth:
	$(MAKE) -C syn synth BUILD=$(BUILD)/synth

gl_test:
	$(MAKE) -C syn gl_test BUILD=$(BUILD)/synth

pnr:
	$(MAKE) -C syn pnr BUILD=$(BUILD)/pnr

clean:
	rm -rf $(BUILD)
