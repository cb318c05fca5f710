# OpenROAD flow settings for one block of Minas-RMT

PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7

export PLATFORM = asap7
export DESIGN ?= mns_ram_1r1w
export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)

# Sources from a file list, expanding nested -F lists, with paths relative
# to the list that names them
FLIST ?= $(PROJECT_ROOT)/rtl/common/common.f
expand_flist = $(foreach entry,$(shell sed -e 's#//.*##' -e 's#^[[:space:]]*-F[[:space:]]*#@#' $(1)),$(if $(filter @%,$(entry)),$(call expand_flist,$(dir $(1))$(patsubst @%,%,$(entry))),$(dir $(1))$(entry)))
export VERILOG_FILES = $(call expand_flist,$(FLIST))
# Only the default RAM takes default parameters
PARAMS ?= $(if $(filter mns_ram_1r1w,$(DESIGN)),DEPTH=1024 WIDTH=64)
export VERILOG_TOP_PARAMS = $(subst =, ,$(PARAMS))

# LAYOUT_SMALL=1 reads the packages at their reduced layout sizes
LAYOUT_SMALL ?= 0
export VERILOG_DEFINES = $(if $(filter 1,$(LAYOUT_SMALL)),-D MNS_LAYOUT_SMALL)
export SDC_FILE = $(PROJECT_ROOT)/syn/orfs/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Every macro that has a model in rtl/common/macros
MACROS := $(basename $(notdir $(wildcard $(PROJECT_ROOT)/rtl/common/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners, macros included
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# No adder map, adders take the generic mapping
export ADDER_MAP_FILE :=

# Repair hold to 50 ps, because the routes after each repair move the
# slack into the macros' data pins by a few tens of picoseconds
export HOLD_SLACK_MARGIN ?= 50

# Let legalization move a cell up to 1,000 um across and 200 um up or down.
# The egress places macros along the die edge, and twelve of its port
# buffers sat boxed in between them, beyond the default reach of 500 sites
# and 100 rows (27 um), so legalization failed there. Its largest move with
# these limits was 49 um. The clock tree and global routing steps call
# legalization without arguments, so a hook gives them the same reach.
export MNS_LEGALIZE_REACH ?= 1000 200
export DETAIL_PLACEMENT_ARGS ?= -max_displacement {$(MNS_LEGALIZE_REACH)}
export PRE_CTS_TCL = $(PROJECT_ROOT)/syn/orfs/legalize.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/syn/orfs/legalize.tcl

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
