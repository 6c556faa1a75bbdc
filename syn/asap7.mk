FLOW_HOME    ?= /opt/orfs/flow
PLATFORM     := asap7
PLATFORM_DIR := $(FLOW_HOME)/platforms/$(PLATFORM)
LIB_DIR      := $(PLATFORM_DIR)/lib/NLDM

ASAP7_USE_VT := RVT
CORNER       := WC
CORNERS      := WC BC

# SLOW AND FAST LIBRARIES
# The first file sets the time unit (ps).
WC_NLDM_LIB_FILES := \
  $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
BC_NLDM_LIB_FILES := \
  $(LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz

# The capture RAMs map to the platform's 2,048 x 39 macro, whose library goes
# last.
ADDITIONAL_LIBS ?= $(LIB_DIR)/fakeram7_2048x39.lib
SYNTH_DEFINES   ?= TMO_RAM_MACRO=1
WC_LIB_FILES    := $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
BC_LIB_FILES    := $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# CELLS
DONT_USE_CELLS      := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
TIEHI_CELL_AND_PORT := TIEHIx1_ASAP7_75t_R H
TIELO_CELL_AND_PORT := TIELOx1_ASAP7_75t_R L
# The buffer that joins a port of a layout shell to another port's net
BUFFER_CELL_AND_PORTS := BUFx2_ASAP7_75t_R A Y

# SYNTHESIS
# Synthesis trades any slack of its estimate after layout for area, which
# left the ideal-clock paths of the full build 236 to 251 ps short. Aiming
# the estimate at 92% of the period keeps that margin in the netlist.
SYNTH_AIM ?= 0.92

# DESIGN
DESIGN_NAME  := tmo_dpd
SDC_FILE     := $(TMO_ROOT)/syn/tmo_dpd.sdc
CLOCK_PERIOD := 2034
