# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

SYN_DIR   := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
REPO_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

# =============================================================================
# Design
# =============================================================================
export PLATFORM             = asap7
export DESIGN_NAME         ?= pyl_link
export DESIGN_NICKNAME     ?= $(DESIGN_NAME)

# The transaction layer and its units come from their own file list
FILE_LIST                   = $(if $(filter pyl_tl%,$(DESIGN_NAME)),rtl/pyl_tl.f,rtl/pyl_link.f)
export VERILOG_FILES        = $(addprefix $(REPO_ROOT)/,$(filter rtl/%.sv,$(file < $(REPO_ROOT)/$(FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export VERILOG_DEFINES      = -DPYL_ASAP7_MACROS -DPYL_ASAP7_CELLS
export SDC_FILE             = $(SYN_DIR)/constraint.sdc

# =============================================================================
# Synthesis
# =============================================================================
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =

# Units stay whole so that cell counts and path names follow the RTL
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 500

# The transaction layer's units hold little logic of their own beside their
# sub-modules and would be dissolved into the top, which hides their ports
# from the check for paths through a unit
ifeq ($(DESIGN_NAME),pyl_tl)
export SYNTH_KEEP_MODULES      = pyl_tl_req$$pyl_tl.u_req pyl_tl_tx$$pyl_tl.u_tx \
                                 pyl_tl_rx$$pyl_tl.u_rx pyl_tl_cpl$$pyl_tl.u_cpl \
                                 pyl_tl_regs$$pyl_tl.u_regs
endif

# =============================================================================
# Corners
# =============================================================================
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Macros
# =============================================================================
MACRO_NAMES                 = fakeram7_256x256 fakeregfile_128x64

export ADDITIONAL_LEFS      = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY      = fake.*
export MACRO_PLACE_HALO     = 2 2

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION    ?= 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY       ?= 0.60

# Hold is repaired after clock tree synthesis and global routing, not after
# detailed routing, so it keeps 20 ps for what detailed routing moves
export HOLD_SLACK_MARGIN    = 20

# The decoder brings about 2,500 flit and lane pins to a small core, and at
# 40 % its detailed routing did not converge (1,675 violations after two
# passes, most of them M2 end-of-line keep-outs next to the flit registers).
# It gets a larger core and an even spread instead.
ifeq ($(DESIGN_NAME),pyl_rx_decoder)
export CORE_UTILIZATION     = 30
export PLACE_DENSITY        = 0.45
endif

# The unpacker has about 4,500 pins, more than a 40 % core has places for on
# its edges, so its core is sized by its pins
ifeq ($(DESIGN_NAME),pyl_rx_unpacker)
export CORE_UTILIZATION     = 15
endif

# The retry controller's two RAM macros leave narrow channels at the default
# halo, and its detailed routing was still clearing violations beside them
# when it ran out of memory. Wider halos and a lower density open them up.
ifeq ($(DESIGN_NAME),pyl_retry)
export MACRO_PLACE_HALO     = 6 6
export PLACE_DENSITY        = 0.50
endif

# With the halos above the retry controller routed clean, but detailed routing
# took 21.5 ps of hold from one path at the fast corner (-1.5 ps left), so its
# hold repair keeps twice the margin
ifeq ($(DESIGN_NAME),pyl_retry)
export HOLD_SLACK_MARGIN    = 40
endif

# The tracker's sixteen register-file macros crowd a 40 % core, and its
# detailed routing cleared violations slowly (887 left in the fifth pass).
# It gets channels around every macro and a larger core.
ifeq ($(DESIGN_NAME),pyl_rx_tracker)
export MACRO_PLACE_HALO     = 5 5
export CORE_UTILIZATION     = 30
export PLACE_DENSITY        = 0.50
endif
