# one config for every block run through the flow; DESIGN and SYMS pick the block
DESIGN ?= kb_rx
SYMS ?= 32
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)_s$(SYMS)
export VERILOG_FILES = $(shell grep -v '^\s*\#' $(REPO)/rtl/kb_rx.f | grep '\.v$$' | grep -v '_model\.v$$' | sed 's|^|$(REPO)/|')
export VERILOG_INCLUDE_DIRS = $(REPO)/rtl/include
export VERILOG_TOP_PARAMS = SYMS_PER_CLK $(SYMS)
export SDC_FILE = $(REPO)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 1

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
