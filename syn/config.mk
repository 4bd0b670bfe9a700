# DESIGN picks the block, and SYMS, NPTS, VECTORING or PARAMS its size
DESIGN ?= kb_ctl
SYMS ?= 32
NPTS ?= 64
VECTORING ?= 0
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# top parameters and result folder name per block, or PARAMS for a submodule
# given as name=value pairs
space := $(subst ,, )
ifneq ($(strip $(PARAMS)),)
  BLOCK_PARAMS = $(subst =, ,$(PARAMS))
  BLOCK_SIZE = $(subst $(space),_,$(subst =,,$(strip $(PARAMS))))
else ifeq ($(DESIGN),kb_fft)
  BLOCK_PARAMS = NPTS $(NPTS) W 16 INVERSE 0
  BLOCK_SIZE = n$(NPTS)
else ifeq ($(DESIGN),kb_cordic)
  BLOCK_PARAMS = W 16 PW 16 VECTORING $(VECTORING)
  BLOCK_SIZE = v$(VECTORING)
else ifeq ($(DESIGN),kb_cmul)
  BLOCK_PARAMS = A_W 16 B_W 16 P_W 16 SHIFT 15
  BLOCK_SIZE = 16
else
  BLOCK_PARAMS = SYMS_PER_CLK $(SYMS)
  BLOCK_SIZE = s$(SYMS)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)_$(BLOCK_SIZE)$(if $(strip $(BLACK_BOX_MODULES)),_own)
export WORK_HOME ?= $(REPO)/build/syn

export VERILOG_FILES = $(shell grep -v '^\s*\#' $(REPO)/rtl/kb_rx.f | grep '\.v$$' | sed 's|^|$(REPO)/|')
export VERILOG_INCLUDE_DIRS = $(REPO)/rtl/include
export VERILOG_TOP_PARAMS = $(BLOCK_PARAMS)
export SDC_FILE = $(REPO)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# the large build unrolls loops of 4,096 lanes and more, past the frontend's default of 4,000
export SYNTH_SLANG_ARGS = --unroll-limit 100000
export ADDER_MAP_FILE =

# Modules of BLACK_BOX_MODULES are left unelaborated and kept as cells of the
# timing models named in BOX_MODELS, which their own entries wrote to MODEL_DIR
export BLACK_BOX_MODULES ?=
export BOX_MODELS ?=
export MODEL_DIR ?= $(WORK_HOME)/models
ifneq ($(strip $(BLACK_BOX_MODULES)),)
  export SYNTH_CANONICALIZE_TCL = $(REPO)/syn/black_box.tcl
  SYNTH_SLANG_ARGS += $(foreach module,$(BLACK_BOX_MODULES),--blackboxed-module $(module))
endif

# both corners, slow one for setup and fast one for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MACRO_LIBS) $(BOX_MODELS:%=$(MODEL_DIR)/%_BC.lib)
export MACRO_PLACE_HALO = 2 2
# a box is laid out in its own block, so its cell stays empty in the parent's GDS
export GDS_ALLOW_EMPTY = $(subst $(space),|,$(strip fake.* $(BOX_MODELS)))

# register file macros behind kb_ram_1r1w, and the slow corner of each box for synthesis
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) \
  $(BOX_MODELS:%=$(MODEL_DIR)/%.lef)
export ADDITIONAL_LIBS = $(MACRO_LIBS) $(BOX_MODELS:%=$(MODEL_DIR)/%_WC.lib)

# power grid with boxes
export PDN_TCL = $(REPO)/syn/pdn.tcl

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
