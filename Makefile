# Trefoil-NVMe build and check targets

ROOT     := $(abspath .)
BUILD    ?= $(ROOT)/build
RTL      := $(ROOT)/rtl
TOP_F    := $(RTL)/tn_top.f
VLT      := $(RTL)/lint/verilator.vlt
JOBS     ?= $(shell nproc)
SHELL    := /bin/bash

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top model formal coverage mutants synth gl_test pnr clean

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

# Each suite ends with an 'N passed, N failed' line, and we add them up.
# A suite that printed no such line counts as one failure.
test:
	-$(MAKE) test-unit
	-$(MAKE) test-top
	@awk 'FNR == 1 { seen[FILENAME] = 0 } \
	     /^[0-9]+ passed, [0-9]+ failed/ { p[FILENAME] = $$1; f[FILENAME] = $$3; seen[FILENAME] = 1 } \
	     END { for (n in seen) { if (!seen[n]) { print n ": no result line"; fail++ } \
	           pass += p[n]; fail += f[n] } \
	           printf "%d passed, %d failed\n", pass, fail; exit (fail != 0) }' \
	     $(BUILD)/results-unit.txt $(BUILD)/results-top.txt

test-unit:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/results-unit.txt
	set -o pipefail; $(MAKE) -C dv/unit test BUILD=$(BUILD)/unit 2>&1 | tee $(BUILD)/results-unit.txt

test-top:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/results-top.txt
	set -o pipefail; $(MAKE) -C dv test BUILD=$(BUILD)/dv JOBS=$(JOBS) 2>&1 | tee $(BUILD)/results-top.txt

model:
	$(MAKE) -C model BUILD=$(BUILD)/model

formal:
	python3 dv/formal/run.py --build $(BUILD)/formal

coverage:
	python3 dv/coverage/run.py --build $(BUILD)/coverage -j $(JOBS)

mutants:
	python3 dv/mutants/run.py --ci --build $(BUILD)/mutants

synth:
	$(MAKE) -C syn synth BUILD=$(BUILD)/synth

gl_test:
	$(MAKE) -C syn gl_test BUILD=$(BUILD)/synth

pnr:
	$(MAKE) -C syn pnr BUILD=$(BUILD)/pnr

clean:
	rm -rf $(BUILD)
