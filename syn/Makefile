# Synthesis, static timing and layout of tn_top on ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD ?= $(abspath $(SYN_DIR)/../build/syn)
NUM_CORES ?= $(shell nproc)
SHELL := /bin/bash

ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME must point to the OpenROAD flow scripts)
endif

# The flow runs in the build folder, and each of its stages reads the same
# design configuration and SDC.
ORFS = $(MAKE) --no-print-directory -C $(BUILD) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(BUILD) NUM_CORES=$(NUM_CORES)
ORFS_VAR = $$($(ORFS) print-$(1) | sed -n 's/^$(1): //p')

DESIGN ?= tn_top
RESULTS = $(BUILD)/results/asap7/$(DESIGN)/base
REPORTS = $(BUILD)/reports/asap7/$(DESIGN)/base
NETLIST = $(RESULTS)/1_2_yosys.v
STDCELL_V = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
port_msb = $$(sed -n 's/^ *[a-z]*put \[\([0-9]*\):0\] $(1);/\1/p' $(NETLIST))

.PHONY: synth sta pnr gl_reset_check gl_test gl_cells gl_reset_cells clean

# Full-size netlist, its slow-corner timing and its reset from unknown state
synth:
	mkdir -p $(BUILD)
	$(ORFS) synth
	$(MAKE) -f $(SYN_DIR)/Makefile sta gl_reset_check BUILD=$(BUILD)

# One unit alone at full size, with the same SDC
synth-%:
	mkdir -p $(BUILD)
	$(ORFS) TN_UNIT=$* synth
	$(MAKE) -f $(SYN_DIR)/Makefile sta BUILD=$(BUILD) DESIGN=tn_$*

sta:
	set -o pipefail; DESIGN=$(DESIGN) REPORT_DIR=$(REPORTS)/sta NETLIST=$(NETLIST) SDC_FILE=$(SYN_DIR)/tn_top.sdc \
	  WC_LIBS="$(call ORFS_VAR,WC_LIB_FILES)" \
	  sta -no_init -no_splash -exit $(SYN_DIR)/sta.tcl 2>&1 | tee $(REPORTS)/sta.log
	grep -E '^(Chip area|[[:space:]]+[0-9]+ +[0-9.E+-]* +cells$$)' $(REPORTS)/synth_stat.txt | tail -2
	cat $(REPORTS)/sta/timing_summary.txt
	@echo "failing endpoints: $$(($$(wc -l < $(REPORTS)/sta/failing_paths.txt) - 1))"

# Layout, one unit at a time
# The whole block is several times the 40,000 cells that the flow routes in
# about an hour, so each unit is laid out alone from the same configuration
# and SDC. Paths between units are timed by synth.
UNITS ?= top_core regs ctl pwr qtab arb sqf $(CMD_PARTS) prp $(DMA_PARTS) $(HIF_PARTS) cq irq

# tn_qtab keeps 58,000 cells at full size, most of them per-queue state, and
# tn_cmd 71,000, most of them in the per-tag and per-queue state around its
# context RAM. Both are laid out at the reduced sizes of the package (4
# queues, 16 tags), tn_qtab at 17,000 cells and tn_cmd at 60,000.
SMALL_UNITS ?= qtab cmd

# Even so, tn_cmd needs more memory and time than one layout may take beside
# another, and so do tn_hif and tn_dma at about 52,000 cells each, so pnr
# lays them out in parts from the same configuration and SDC. Every instance
# in a unit's cut list is laid out alone (cmd_mbox is u_mbox, a
# tn_cmd_mbox), and the core part is the unit without them. pnr-cmd, pnr-hif
# and pnr-dma still lay out the whole unit.
# tn_prp (45,000 cells with its SGL walker) is laid out whole. Cut at the
# walker, paths that cross the cut and come back took the 620 ps port budget
# at each crossing, and both parts failed setup on them.
CMD_CUT ?= dec mbox prep
HIF_CUT ?= wr rbuf
DMA_CUT ?= h2c c2h
CUT_cmd = $(CMD_CUT)
CUT_hif = $(HIF_CUT)
CUT_dma = $(DMA_CUT)

# The logic of tn_top itself, its reset synchronizer and the wake and idle
# terms between the units, is laid out as top_core, tn_top with every unit
# cut.
CUT_top = regs ctl pwr qtab arb sqf cmd prp dma hif cq irq

# The read buffer of tn_dma sits inside tn_hif_rd and holds 40 of the 55
# register files of tn_hif, so it is cut from there.
INSTANCE_hif_rbuf = u_rd/g_buf[2].u_rbuf

unit_of = $(firstword $(subst _, ,$(1)))
parts_of = $(addprefix $(1)_,$(CUT_$(1))) $(1)_core
instance_of = $(or $(INSTANCE_$(1)),u_$(patsubst $(call unit_of,$(1))_%,%,$(1)))
cut_of = $(foreach part,$(CUT_$(call unit_of,$(1))),$(call instance_of,$(call unit_of,$(1))_$(part)))
CMD_PARTS = $(call parts_of,cmd)
HIF_PARTS = $(call parts_of,hif)
DMA_PARTS = $(call parts_of,dma)

layout_args = $(if $(findstring _,$(1)),TN_PART=$(1) TN_CUT="$(call cut_of,$(1))",TN_UNIT=$(1)) \
  $(if $(filter $(call unit_of,$(1)),$(SMALL_UNITS)),TN_SMALL=1)

# Every unit is laid out even after one fails, and pnr fails at the end if
# any of them did.
pnr:
	failed=; for unit in $(UNITS); do \
	  $(MAKE) -f $(SYN_DIR)/Makefile pnr-$$unit BUILD=$(BUILD) NUM_CORES=$(NUM_CORES) || failed="$$failed $$unit"; \
	done; \
	for unit in $(UNITS); do cat $(BUILD)/pnr-$$unit.txt 2>/dev/null || echo "tn_$$unit: no result"; done; \
	if [ -n "$$failed" ]; then echo "failed layouts:$$failed"; exit 1; fi

pnr-%:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/pnr-$*.txt
	$(ORFS) $(call layout_args,$*) finish
	$(ORFS) $(call layout_args,$*) run RUN_SCRIPT=$(SYN_DIR)/pnr_corners.tcl RUN_LOG_NAME_STEM=7_corners > /dev/null
	set -o pipefail; $(SYN_DIR)/pnr_summary.sh $* $(BUILD)/logs/asap7/tn_$*/base | tee $(BUILD)/pnr-$*.txt

# Floorplan and pin placement of one unit or part, to check its die and
# pin slots before a layout
floorplan-%:
	mkdir -p $(BUILD)
	$(ORFS) $(call layout_args,$*) floorplan
	$(ORFS) $(call layout_args,$*) $(BUILD)/results/asap7/tn_$*/base/3_2_place_iop.odb

# Gate-level simulations of the synthesized netlist, in Icarus
# gl_reset_check releases reset from unknown state, and gl_test takes a
# Write and a Read, with PRPs and with SGLs, through bring-up, queue
# creation and MSI-X.
# gl_test starts every flop without reset at GL_FLOP_INIT (0 or 1), because
# datapath flops that the design writes before it reads still turn the
# synthesized adder and mux cones unknown while they are unknown. The value
# goes into a copy of the cell models, in the UDP of the flops without reset,
# in every file that defines that UDP.
GL_TESTS = gl_reset_check gl_test
GL_FLOP_INIT ?= 0
GL_CELLS = $(STDCELL_V)
GL_DEFINES =
gl_test: GL_CELLS = $(BUILD)/gl/cells
gl_test: GL_DEFINES = -DGL_MACRO_INIT="1'b$(GL_FLOP_INIT)"
gl_test: gl_cells
gl_reset_check: gl_reset_cells

gl_cells:
	mkdir -p $(BUILD)/gl/cells
	for file in $(STDCELL_V)/*RVT*.v; do \
	  sed "/^primitive altos_dff /,/^\ttable/s/^\tinput v, clk, d, xcr;/&\n\tinitial q = 1'b$(GL_FLOP_INIT);/" \
	    $$file > $(BUILD)/gl/cells/$$(basename $$file); \
	done
	cd $(BUILD)/gl/cells && test "$$(grep -c '^primitive altos_dff ' *.v)" = \
	  "$$(grep -c "^.initial q = 1'b$(GL_FLOP_INIT);" *.v)"

# gl_reset_check also looks at every flop with reset and every clock-gate
# enable, which the netlist names, so their list is made from it.
gl_reset_cells:
	mkdir -p $(BUILD)/gl
	python3 $(SYN_DIR)/gl_reset_cells.py $(NETLIST) $(BUILD)/gl/gl_reset_cells.svh

$(GL_TESTS):
	mkdir -p $(BUILD)/gl
	iverilog -g2012 -o $(BUILD)/gl/$@.vvp -s $@ -I$(SYN_DIR) -I$(BUILD)/gl \
	  -DBE_DESC_MSB=$(call port_msb,be_desc_o) -DBE_RSP_MSB=$(call port_msb,be_rsp_i) \
	  -DBE_CANCEL_MSB=$(call port_msb,be_cancel_o) $(GL_DEFINES) $(SYN_DIR)/$@.sv $(NETLIST) \
	  $(SYN_DIR)/models/*.v $(GL_CELLS)/*RVT*.v $(STDCELL_V)/empty.v
	set -o pipefail; vvp -n $(BUILD)/gl/$@.vvp | tee $(BUILD)/gl/$@.log
	grep -q '^PASS $@' $(BUILD)/gl/$@.log

clean:
	rm -rf $(BUILD)
