# OpenROAD flow design configuration for tn_top on ASAP7

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)
TN_TOP_F ?= $(RTL_DIR)/tn_top.f

# Source list
# A .f line is a source path relative to the list, an +incdir+ or a nested
# -F list. Nested lists are expanded here so the flow sees plain files.
f_words = $(if $(1),$(shell sed -e 's/^-F[[:space:]]*/-F:/' $(1)))
f_path = $(if $(filter /%,$(2)),$(2),$(abspath $(dir $(1))$(2)))
expand_f = $(foreach word,$(call f_words,$(1)),$(if $(filter -F:%,$(word)),$(call expand_f,$(call f_path,$(1),$(patsubst -F:%,%,$(word)))),$(if $(filter +incdir+%,$(word)),,$(call f_path,$(1),$(word)))))

# TN_UNIT names one unit (dma, say) to lay it out alone. TN_SMALL=1 builds
# the reduced sizes of the package, for units too large to lay out at full size.
TN_UNIT ?=
TN_SMALL ?=

# TN_PART names one part of a unit that is laid out in parts. cmd_mbox is
# the submodule tn_cmd_mbox alone, and cmd_core is tn_cmd without the
# instances listed in TN_CUT. An instance below the top is given by its path
# (u_rd/g_buf[2].u_rbuf).
TN_PART ?=
TN_CUT ?=
# top_core is the logic of tn_top itself, read from the whole design with
# every unit cut.
ifneq ($(TN_PART),)
  PART_UNIT := $(firstword $(subst _, ,$(TN_PART)))
  PART_TOP = $(if $(filter %_core,$(TN_PART)),tn_$(PART_UNIT),tn_$(TN_PART))
  export DESIGN_NICKNAME = tn_$(TN_PART)
  ifneq ($(PART_UNIT),top)
    TN_UNIT := $(PART_UNIT)
  endif
endif
# hif_rbuf is the read buffer of tn_dma inside tn_hif_rd. Its instance sets
# DEPTH to 64 reads of 16 beats, not the default of 64 beats, so the part
# top takes the value slang elaborates for that instance.
ifeq ($(TN_PART),hif_rbuf)
  RBUF_PARAMS := $(shell python3 $(SYN_DIR)/part_params.py tn_hif 'u_rd.g_buf[2].u_rbuf' DEPTH -- \
    -D TN_ASAP7 --ignore-unknown-modules -F $(RTL_DIR)/lib/lib.f -F $(RTL_DIR)/hif/hif.f)
  ifeq ($(RBUF_PARAMS),)
    $(error the DEPTH of the tn_hif read buffer of tn_dma could not be read from the RTL)
  endif
  export VERILOG_TOP_PARAMS = $(RBUF_PARAMS)
endif
ifneq ($(filter %_core,$(TN_PART)),)
  export TN_CUT
  export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/cut_instances.tcl
endif

ifneq ($(TN_UNIT),)
  UNIT_FILES = $(call expand_f,$(RTL_DIR)/lib/lib.f) $(call expand_f,$(RTL_DIR)/$(TN_UNIT)/$(TN_UNIT).f)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(or $(PART_TOP),$(if $(TN_UNIT),tn_$(TN_UNIT),tn_top))
export VERILOG_FILES = $(if $(TN_UNIT),$(UNIT_FILES),$(call expand_f,$(TN_TOP_F)))
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)/include
export VERILOG_DEFINES = -D TN_ASAP7 $(if $(TN_SMALL),-D TN_SMALL)
export SDC_FILE = $(SYN_DIR)/tn_top.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Memory macros used by the RAM wrappers
MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
         fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
         fakeram7_256x32 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The namespace table enters tn_cmd_dec on 2,112 pins, which need a larger
# die edge than 40% utilization gives its 8,800 cells.
ifeq ($(TN_PART),cmd_dec)
  export CORE_UTILIZATION ?= 14
endif
# top_core is about 250 cells of glue between 800 pins, so its die is sized
# for the pins.
ifeq ($(TN_PART),top_core)
  export CORE_UTILIZATION ?= 4
endif
# The read buffer part is 40 register files and little logic. At 40% the
# channels between the tiles were too narrow for the buffers on the tile
# pins, and detailed placement left 49 of them unplaced (DPL-0036). At 30%
# with the 2 um halo, global routing still overflowed (94 edges).
ifeq ($(TN_PART),hif_rbuf)
  export CORE_UTILIZATION ?= 30
  export MACRO_PLACE_HALO ?= 4 4
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO ?= 2 2

# Hold is repaired after clock tree synthesis and again after global routing,
# and detailed routing still takes a picosecond or two from short paths, so
# we repair with a margin. At 20 ps the repair hits the flow's buffer limit
# on the small units, whose inputs mostly go straight into flops.
# In tn_prp the clock of the entry RAM tiles comes over a long wire that
# detailed routing made about 15 ps slower than the global route had it, and
# the flop to tile address paths then failed hold at BC by up to 10 ps, so
# tn_prp is repaired with 20 ps. The carry RAM tiles of dma_h2c showed the
# same failure, by up to 8.5 ps on the read address, with 5 ps.
HOLD_MARGIN_UNITS = prp dma_h2c
export HOLD_SLACK_MARGIN ?= $(if $(filter $(TN_UNIT) $(TN_PART),$(HOLD_MARGIN_UNITS)),20,5)

# In tn_sqf one of the dummy loads that CTS adds to balance its tree could not
# be legally placed (DPL-0036 in the detailed placement after CTS), so the
# tree of tn_sqf is built without dummy loads.
CTS_NO_DUMMY_UNITS = sqf
ifneq ($(filter $(TN_UNIT),$(CTS_NO_DUMMY_UNITS)),)
  export CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
endif
