# Unit testbenches for tn_qtab, tn_cq, tn_prp, tn_hif and tn_regs

HERE  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
UNITS ?= qtab cq prp hif regs
RTL   ?= $(abspath $(HERE)/../../rtl)
BUILD ?= $(abspath $(HERE)/../../build/unit)
JOBS  ?= 4

# Lint runs as its own target, so a warning here must not stop the build.
VFLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
          -Wno-fatal -Wno-lint -Wno-style --top-module
CXXFLAGS := -std=c++17 -O1 -I$(HERE)/common

.PHONY: build test run-one clean $(UNITS:%=build-%)

build: $(UNITS:%=build-%)

$(UNITS:%=build-%): build-%:
	mkdir -p $(BUILD)/$*
	rm -f $(BUILD)/$*/Vtn_$*
	verilator $(VFLAGS) tn_$* -Mdir $(BUILD)/$* \
	  -F $(RTL)/lib/lib.f -F $(RTL)/$*/$*.f \
	  $(if $(wildcard $(HERE)/../formal/bind/$*.f),-F $(HERE)/../formal/bind/$*.f) $(EXTRA_VFLAGS) \
	  -CFLAGS "$(CXXFLAGS)" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1" \
	  $(HERE)/$*/tb_$*.cpp -o Vtn_$* > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -30 $(BUILD)/$*/build.log; exit 1)

# A unit that does not build has all its tests counted as failed
test:
	-@$(MAKE) --no-print-directory -k build
	@python3 $(HERE)/run_tests.py --build $(BUILD) --units "$(UNITS)"

# One test: make run-one UNIT=qtab TEST=db_basic SEED=1
run-one: build-$(UNIT)
	$(BUILD)/$(UNIT)/Vtn_$(UNIT) +test=$(TEST) +seed=$(or $(SEED),1)

clean:
	rm -rf $(BUILD)
