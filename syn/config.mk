# OpenROAD flow configuration for a Duncannon-HN unit or the slice on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= dhn_region_filter
export DESIGN_NICKNAME = $(DESIGN_NAME)
export DHN_CFG ?= DhnFullCfg

DHN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources
#
# The ASAP7 list comes first and wins over generic files of the same name, so
# the RAM and clock-gate wrappers map onto macros and the platform's gate. A
# unit's own list sits beside its module and is named after its folder
# (rtl/pm/pm.f), and the slice uses the Full-map build list.
DHN_UNIT_DIR = $(patsubst %/,%,$(dir $(firstword $(wildcard $(DHN_ROOT)/rtl/*/$(DESIGN_NAME).sv))))
DHN_FILE_LIST ?= $(if $(filter dhn_slice,$(DESIGN_NAME)),$(DHN_ROOT)/rtl/dhn_full.f,$(DHN_UNIT_DIR)/$(notdir $(DHN_UNIT_DIR)).f)

# Files of a list, following -f and dropping +define+ and comments
dhn_read_list = $(addprefix $(DHN_ROOT)/,$(shell cd $(DHN_ROOT) && awk ' \
  function read(list, line, words, count, i) { \
    while ((getline line < list) > 0) { \
      sub(/\/\/.*/, "", line); count = split(line, words); \
      for (i = 1; i <= count; i++) { \
        if (words[i] == "-f") { i++; read(words[i]) } \
        else if (words[i] !~ /^\+/) { print words[i] } } } \
    close(list) } \
  BEGIN { read(ARGV[1]) }' $(1)))
dhn_unique = $(if $(1),$(firstword $(1)) $(call dhn_unique,$(filter-out $(firstword $(1)),$(1))))
DHN_COMMON_FILES = $(call dhn_read_list,$(DHN_ROOT)/rtl/asap7.f)
DHN_UNIT_FILES = $(call dhn_read_list,$(DHN_FILE_LIST))

export VERILOG_FILES = $(DHN_COMMON_FILES) \
  $(filter-out $(addprefix %/,$(notdir $(DHN_COMMON_FILES))),$(call dhn_unique,$(DHN_UNIT_FILES)))
export VERILOG_TOP_PARAMS = CFG dhn_pkg::$(DHN_CFG)
export SDC_FILE = $(DHN_ROOT)/syn/constraint.sdc
export DHN_PORT_SPLITS = $(DHN_ROOT)/syn/port_splits.tcl

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# The flow maps with abc even under -noabc, and abc had not finished the
# flattened slice after 105 minutes. The slice keeps its hierarchy, so abc
# maps one module at a time. Modules under the keep size (in NAND2
# equivalents) are flattened into their parent, and every unit is above it.
ifeq ($(DESIGN_NAME),dhn_slice)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
endif

# Macros behind dhn_sram_1p and dhn_sram_1r1w
DHN_MACROS = fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram_256x64 \
  fakeram_256x128 fakeram7_2048x39 fakeram7_64x256 fakeram_512x8 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(DHN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DHN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Units have thousands of ports on a small die, so pins go one track apart.
# The router needs extra iterations to clear the pins' spacing at the edge.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Global routing keeps DHN_ROUTING_ADJUSTMENT of each layer's tracks free
export FASTROUTE_TCL = $(DHN_ROOT)/syn/fastroute.tcl
export DHN_ROUTING_ADJUSTMENT ?= 0.25

# Hold is repaired 20 ps past zero, because the repair after clock tree
# synthesis and global routing sees estimated wires, and the ingress's first
# layout ended 1 ps short of hold at a macro's address pin once routed.
export HOLD_SLACK_MARGIN ?= 20
export PRE_CTS_TCL = $(DHN_ROOT)/syn/hold_repair.tcl
