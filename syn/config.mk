# DESIGN
# The unit, its netlist and its size come from syn/pnr.mk.
export PLATFORM            = asap7
export DESIGN_NAME         = $(TMO_UNIT_TOP)
export DESIGN_NICKNAME     = $(TMO_UNIT)
export SYNTH_NETLIST_FILES = $(TMO_UNIT_NETLIST)
export SDC_FILE            = $(TMO_ROOT)/syn/tmo_dpd.sdc

# CORNERS
# Layout repairs against the slow corner and times both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Only tmo_cap holds the capture RAMs. Their library is single-corner, so
# both corners read the same file.
ifneq ($(strip $(TMO_UNIT_MACROS)),)
export ADDITIONAL_LEFS = $(foreach macro,$(TMO_UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TMO_UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= $(TMO_UNIT_UTILIZATION)
export PLACE_DENSITY    ?= $(TMO_UNIT_DENSITY)

# PINS
# Empty but for units with more port bits than the die edge holds at every
# second track.
export PLACE_PINS_ARGS = $(TMO_UNIT_PLACE_PINS_ARGS)
# The platform's pin layers (M4 and M5), with more for a unit whose ports
# outnumber what two layers hold along the edge of a die of its cells' size
ifneq ($(strip $(TMO_UNIT_PIN_LAYERS_H)),)
export IO_PLACER_H = $(TMO_UNIT_PIN_LAYERS_H)
export IO_PLACER_V = $(TMO_UNIT_PIN_LAYERS_V)
endif

# HOLD REPAIR
# Empty but for units whose hold repair needs more buffers than the flow's
# budget allows (syn/pnr_hold.tcl).
export POST_CTS_TCL            = $(TMO_UNIT_POST_CTS_TCL)
export TMO_HOLD_BUFFER_PERCENT = $(TMO_UNIT_HOLD_BUFFER_PERCENT)

# REPAIR MARGINS (ps)
export HOLD_SLACK_MARGIN  ?= 10
export SETUP_SLACK_MARGIN ?= 0
