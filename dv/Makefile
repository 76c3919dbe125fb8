# Top-level testbench of tn_top

MAKEFLAGS += --no-print-directory

DV := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD ?= $(abspath $(DV)/../build/dv)
RTL_F ?= $(abspath $(DV)/../rtl/tn_top.f)
JOBS ?= $(shell nproc)
SUITE ?= $(DV)/tests/cases/suite.txt
COVERAGE ?=

TB_SRCS := $(wildcard $(DV)/tb/*.cpp)
TB_HDRS := $(wildcard $(DV)/tb/*.h)
RTL_SRCS := $(shell find $(DV)/../rtl $(DV)/formal/bind $(DV)/formal/checkers -name '*.sv' -o -name '*.svh' -o -name '*.f')

# Lint warnings are reported by the lint target, so they must not stop a
# simulation build here. verilated.h includes vl_print.h, so Verilator's own
# printing reaches the testbench, which reads the failed assertion's name.
VFLAGS := --cc --exe --build --top-module tn_top \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-std=c++20 -O2 -I$(DV)/tb -DVL_VERILATED_INCLUDE=\\\"vl_print.h\\\"" \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" $(EXTRA_VFLAGS)

# A coverage build also writes the counters of each run, from the final
# blocks of tn_top, into the folder named by TN_COVERAGE_DIR.
ifneq ($(COVERAGE),)
VFLAGS += --coverage-line --coverage-user
COV_SRCS := $(DV)/coverage/tn_cov_final.sv $(DV)/coverage/tn_cov_dump.cpp
endif

# The formal checkers are bound into every simulation build, so each proved
# property also runs as concurrent SVA in every test.
BIND_F := $(abspath $(DV)/formal/bind/top.f)

SIM := $(BUILD)/obj/Vtn_top
FLAGS := $(BUILD)/obj/flags

.PHONY: build test clean

build: $(SIM)

# The flags file is rewritten only when the command changes, so that a
# coverage build and a plain one never share objects.
COMMAND := verilator $(VFLAGS) -Mdir $(BUILD)/obj -F $(RTL_F) -F $(BIND_F) $(TB_SRCS) $(COV_SRCS) -o Vtn_top
ifneq ($(filter build test,$(or $(MAKECMDGOALS),build)),)
$(shell mkdir -p $(BUILD)/obj; echo '$(COMMAND)' | cmp -s - $(FLAGS) || echo '$(COMMAND)' > $(FLAGS))
endif

$(SIM): $(TB_SRCS) $(TB_HDRS) $(RTL_SRCS) $(COV_SRCS) $(FLAGS)
	$(COMMAND) -j $(JOBS)

test: build
	python3 $(DV)/run_tests.py --sim $(SIM) --suite $(SUITE) \
	  --known $(DV)/known_issues.txt --logs $(BUILD)/logs -j $(JOBS)

clean:
	rm -rf $(BUILD)
