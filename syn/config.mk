# =============================================================================
# config.mk : OpenROAD flow settings for qm_top and its units
# =============================================================================

QM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Design and sources
# -----------------------------------------------------------------------------
DESIGN  ?= qm_top
QM_UNIT := $(patsubst qm_%,%,$(DESIGN))

# qm_top takes rtl/qm.f with all the unit lists it names, and a unit takes
# only the common files of rtl/qm.f and its own list, so a change in another
# unit neither breaks nor reruns its synthesis.
QM_FLIST_ROOT := $(QM_ROOT)/
include $(QM_ROOT)/syn/flist.mk

# A layout block of syn/pnr_blocks.txt names its top module, parameters and
# the cells left out, and applies only to a layout run (QM_PNR set). A block
# below a unit takes the list of the unit whose folder holds the module.
QM_PNR        ?=
QM_BLOCK_LINE := $(if $(QM_PNR),$(shell awk '$$1 == "$(DESIGN)"' $(QM_ROOT)/syn/pnr_blocks.txt))
QM_MODULE     := $(or $(word 2,$(QM_BLOCK_LINE)),$(DESIGN))
QM_UNIT_LIST  := $(wildcard $(QM_ROOT)/rtl/$(QM_UNIT)/$(DESIGN).f)
ifeq ($(QM_UNIT_LIST),)
  QM_BLOCK_DIR := $(notdir $(patsubst %/,%,$(dir $(firstword $(wildcard $(QM_ROOT)/rtl/*/$(QM_MODULE).v)))))
  QM_UNIT_LIST := $(wildcard $(QM_ROOT)/rtl/$(QM_BLOCK_DIR)/qm_$(QM_BLOCK_DIR).f)
endif
ifeq ($(DESIGN),qm_top)
  QM_SOURCES := $(call qm_flist,$(QM_ROOT)/rtl/qm.f) $(call qm_flist,$(QM_UNIT_LIST))
else
  QM_SOURCES := $(call qm_common,$(QM_ROOT)/rtl/qm.f) $(call qm_flist,$(QM_UNIT_LIST))
endif

export PLATFORM             = asap7
export DESIGN_NAME          = $(QM_MODULE)
export DESIGN_NICKNAME      = $(DESIGN)
export VERILOG_FILES       := $(sort $(QM_SOURCES))
export VERILOG_INCLUDE_DIRS = $(QM_ROOT)/rtl/include
export VERILOG_DEFINES      = -DQM_ASAP7_MACROS
export SDC_FILE             = $(QM_ROOT)/syn/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# The share pass looks for operators under exclusive conditions across the 64
# blend lanes and did not finish in 26 minutes. Sharing would only put muxes
# in front of the pipelined shifters and adders, so qm_blend skips it. Each
# sample lane also stays a module of its own, so that abc maps 32 small
# netlists instead of one flat one. slang names a module after its instance.
ifeq ($(DESIGN),qm_blend)
  QM_BLEND_LANES := $(shell seq 0 15)
  export SYNTH_ARGS         = -noabc -noshare
  export SYNTH_KEEP_MODULES = $(foreach lane,$(QM_BLEND_LANES), \
    qm_blend_f16$$qm_blend.gen_lane[$(lane)].u_f16 qm_blend_u8$$qm_blend.gen_lane[$(lane)].u_u8)
endif

# A sample lane can be synthesized alone (DESIGN=qm_blend_f16 or qm_blend_u8)
# from the unit's list, with the settings of the whole unit.
ifneq ($(filter qm_blend_f16 qm_blend_u8,$(QM_MODULE)),)
  QM_SOURCES   := $(call qm_common,$(QM_ROOT)/rtl/qm.f) $(call qm_flist,$(QM_ROOT)/rtl/blend/qm_blend.f)
  export VERILOG_FILES := $(sort $(QM_SOURCES))
  export SYNTH_ARGS     = -noabc -noshare
endif

# qm_top is synthesized bottom-up. Its own run maps only the logic outside
# the units, which stay black boxes and are linked from their own netlists
# for timing.
ifeq ($(DESIGN),qm_top)
  export SYNTH_BLACKBOXES = $(filter-out qm_top,$(foreach dir,$(notdir $(wildcard $(QM_ROOT)/rtl/*)),$(if \
    $(wildcard $(QM_ROOT)/rtl/$(dir)/qm_$(dir).f),qm_$(dir))))
endif

# The blend maps with the area script of abc. On an RGBA16F lane it took a
# third of the CPU time of the speed script and left more setup slack.
ifneq ($(filter qm_blend qm_blend_f16 qm_blend_u8,$(QM_MODULE)),)
  export ABC_AREA = 1
endif

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The macro Liberty files hold a single typical corner, so the same view is
# used at WC and BC. Setup is closed at WC and hold at BC.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
QM_MACROS  = fakeregfile_128x64 fakeregfile_64x64 fakeram_256x64
QM_ASAP7  := $(FLOW_HOME)/platforms/asap7

export ADDITIONAL_LEFS  = $(foreach macro,$(QM_MACROS),$(QM_ASAP7)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(QM_MACROS),$(QM_ASAP7)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Layout blocks
# -----------------------------------------------------------------------------
# Parameters go to the top module. The cells left out are cut in the
# elaborated block before synthesis, and their lanes of a unit-wide run are
# not kept as modules.
QM_BLOCK_PARAMS := $(word 4,$(QM_BLOCK_LINE))
QM_BLOCK_CUT    := $(word 5,$(QM_BLOCK_LINE))
QM_COMMA        := ,

ifneq ($(filter-out -,$(QM_BLOCK_PARAMS)),)
  export VERILOG_TOP_PARAMS = $(subst =, ,$(subst $(QM_COMMA), ,$(QM_BLOCK_PARAMS)))
endif
ifneq ($(filter-out -,$(QM_BLOCK_CUT)),)
  export QM_PNR_CUT            = $(subst $(QM_COMMA), ,$(QM_BLOCK_CUT))
  export SYNTH_CANONICALIZE_TCL = $(QM_ROOT)/syn/pnr_cut.tcl
  export SYNTH_KEEP_MODULES     =
endif

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# syn/pnr_die.sh writes a die sized for the pins and cells of the synthesized
# block. Without it the core is sized from the utilization.
QM_DIE_FILE = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN)/base/qm_die.mk
-include $(QM_DIE_FILE)

ifeq ($(CORE_AREA),)
  export CORE_UTILIZATION ?= 40
endif

# Pins go on two layers per edge, three tracks apart, so that a block with
# wide buses gets a die sized for its cells rather than a sparse one, whose
# long clock wires cost hundreds of picoseconds of skew.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks
export CORE_ASPECT_RATIO ?= 1

# Hold is repaired to 15 ps above zero. Routing and the final extraction
# moved hold by a few picoseconds after a repair to zero, and qm_zs_out then
# missed by 0.4 ps at BC on an input to a register-file macro.
export HOLD_SLACK_MARGIN ?= 15
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60

# The machine is shared, so a run takes four cores unless told otherwise.
export NUM_CORES ?= 4
