# Unit testbenches for tn_qtab, tn_cq, tn_prp, tn_hif, tn_dma, tn_regs, tn_sqf, tn_irq, tn_arb and tn_ram_fifo

HERE  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
UNITS ?= qtab cq prp hif dma regs sqf irq arb ram_fifo ram_fifo_bypass
RTL   ?= $(abspath $(HERE)/../../rtl)
BUILD ?= $(abspath $(HERE)/../../build/unit)
JOBS  ?= 4

# Lint runs as its own target, so a warning here must not stop the build.
VFLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
          -Wno-fatal -Wno-lint -Wno-style --top-module
CXXFLAGS := -std=c++17 -O1 -I$(HERE)/common

# A library block has no file list of its own and is built once per
# configuration. Its parameters go to the model (-G) and to the bench (-DTB_).
TOP_ram_fifo_bypass := ram_fifo
CONFIG_ram_fifo := WIDTH=32 DEPTH=8 BYPASS=0
CONFIG_ram_fifo_bypass := WIDTH=32 DEPTH=6 BYPASS=1

top = $(or $(TOP_$(1)),$(1))

.PHONY: build test run-one list clean $(UNITS:%=build-%)

build: $(UNITS:%=build-%)

$(UNITS:%=build-%): build-%:
	mkdir -p $(BUILD)/$*
	rm -f $(BUILD)/$*/Vtn_$*
	verilator $(VFLAGS) tn_$(call top,$*) -Mdir $(BUILD)/$* \
	  -F $(RTL)/lib/lib.f $(if $(wildcard $(RTL)/$*/$*.f),-F $(RTL)/$*/$*.f) \
	  $(if $(wildcard $(HERE)/../formal/bind/$*.f),-F $(HERE)/../formal/bind/$*.f) \
	  $(addprefix -G,$(CONFIG_$*)) $(EXTRA_VFLAGS) \
	  -CFLAGS "$(CXXFLAGS) $(addprefix -DTB_,$(CONFIG_$*))" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1" \
	  $(HERE)/$(call top,$*)/tb_$(call top,$*).cpp -o Vtn_$* > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -30 $(BUILD)/$*/build.log; exit 1)

# A unit that does not build has all its tests counted as failed
test:
	-@$(MAKE) --no-print-directory -k build
	@python3 $(HERE)/run_tests.py --build $(BUILD) --units "$(UNITS)"

# The benches the suite builds, for the coverage build
list:
	@echo $(UNITS)

# One test: make run-one UNIT=qtab TEST=db_basic SEED=1
run-one: build-$(UNIT)
	$(BUILD)/$(UNIT)/Vtn_$(UNIT) +test=$(TEST) +seed=$(or $(SEED),1)

clean:
	rm -rf $(BUILD)
