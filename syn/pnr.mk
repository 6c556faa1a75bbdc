# LAYOUT
# Each unit is synthesized alone, laid out by the stock flow with
# syn/config.mk, timed at both corners and proved equal to its RTL.
PNR_DIR    := $(BUILD_DIR)/pnr
PNR_CONFIG := $(TMO_ROOT)/syn/config.mk
PNR_UNITS  ?= $(PNR_ALL_UNITS)

# Every unit that has a layout target, pnr-<unit>. tmo_aln, tmo_lms and
# tmo_lms_core are too large to lay out whole, so their sub-units stand in
# for them.
PNR_ALN_UNITS := tmo_aln_sq tmo_aln_wmul tmo_aln_coarse tmo_aln_farrow tmo_aln_pow8 \
  tmo_aln_corr3 tmo_aln_err tmo_aln_fine tmo_aln_gain
PNR_LMS_UNITS := tmo_lms_regs tmo_lms_seq tmo_lms_wb
PNR_CORE_UNITS := tmo_lms_pre tmo_lms_ldl tmo_lms_dc tmo_lms_mul tmo_lms_upd tmo_lms_pred \
  tmo_lms_wsum
PNR_ALL_UNITS := tmo_in tmo_out tmo_csr tmo_div tmo_cap tmo_cnv_bank $(PNR_ALN_UNITS) \
  $(PNR_LMS_UNITS) $(PNR_CORE_UNITS) tmo_bfg_lane tmo_cnv_slice tmo_cnv_tree

# UNITS
# PNR_TOP_<unit> is the module (the unit's own name by default),
# PNR_PARAMS_<unit> its parameters and PNR_MACROS_<unit> its RAM macros.
# The parameters are those of the full build's instances, and of its largest
# instance where there are several (the slice of eight terms, the update of
# three terms, the weighted sum of six products).
#
# The bank is the exception. With its 47 terms it synthesizes to 47,000 cells
# and grows to 62,000 in layout, above the 40,000 at which a unit may be
# shrunk, so it is laid out with 28 terms. Both lanes, both banks, both write
# ports, the split address decode and every per-term path stay as they are.
# The multiplier array of tmo_lms_core is 64 units (80,000 cells), each a
# register, a product and a register with nothing shared, so 16 of them stand
# for all 64.
PNR_PARAMS_tmo_csr       := CROSS_EN=1 ADP_EN=1
PNR_PARAMS_tmo_cnv_bank  := TERMS=28 LANES=2 CSLOT_W=56
PNR_PARAMS_tmo_cnv_slice := TERMS=8 SLOT_W=55 CSLOT_W=56 ACC_W=40
PNR_PARAMS_tmo_cnv_tree  := ROWS=14 WIDTH=40 STAGES=2
PNR_PARAMS_tmo_bfg_lane  := CROSS_EN=1
PNR_PARAMS_tmo_lms_wb    := CROSS_EN=1
PNR_PARAMS_tmo_lms_ldl   := CROSS_EN=1
PNR_PARAMS_tmo_lms_dc    := CROSS_EN=1
PNR_PARAMS_tmo_lms_mul   := MULS=16
PNR_PARAMS_tmo_lms_upd   := TERMS=3
PNR_PARAMS_tmo_lms_wsum  := PRODS=6
PNR_MACROS_tmo_cap       := fakeram7_2048x39

# Units that sit between the engine's sequencer and its multiplier array have
# thousands of port bits (8,050 in tmo_lms_dc, 7,261 in tmo_lms_pre, 2,774 in
# tmo_lms_pred), more than the die edge holds at every second track, so their
# pins take every track and the two largest a lower utilization.
PNR_PINS_WIDE := -min_distance 1 -min_distance_in_tracks
PNR_PINS_tmo_lms_dc   := $(PNR_PINS_WIDE)
PNR_PINS_tmo_lms_pre  := $(PNR_PINS_WIDE)
PNR_PINS_tmo_lms_pred := $(PNR_PINS_WIDE)
PNR_UTILIZATION_tmo_lms_dc  := 25
PNR_UTILIZATION_tmo_lms_pre := 18

# The input hold paths of tmo_lms_pred and tmo_lms_pre (2,688 and 2,604
# product bits) need more hold buffers than the flow's repair adds (it
# stopped at 2,789 and 4,185 with 1,469 and 1,480 ends still missing), so
# syn/pnr_hold.tcl repairs them again with a budget of
# PNR_HOLD_BUFFERS_<unit> percent of the cells.
PNR_HOLD_BUFFERS_tmo_lms_pred := 100
PNR_HOLD_BUFFERS_tmo_lms_pre  := 100

PNR_UTILIZATION ?= 40
PNR_DENSITY     ?= 0.60

pnr_top         = $(or $(PNR_TOP_$(1)),$(1))
pnr_utilization = $(or $(PNR_UTILIZATION_$(1)),$(PNR_UTILIZATION))
pnr_density     = $(or $(PNR_DENSITY_$(1)),$(PNR_DENSITY))
pnr_macro_libs  = $(foreach macro,$(PNR_MACROS_$(1)),$(LIB_DIR)/$(macro).lib)

# The flow's variables for one unit: $(call pnr_vars,UNIT)
pnr_vars = TMO_ROOT=$(TMO_ROOT) TMO_UNIT=$(1) TMO_UNIT_TOP=$(call pnr_top,$(1)) \
  TMO_UNIT_NETLIST=$(PNR_DIR)/$(1)/synth/$(call pnr_top,$(1)).v \
  TMO_UNIT_MACROS='$(PNR_MACROS_$(1))' TMO_UNIT_UTILIZATION=$(call pnr_utilization,$(1)) \
  TMO_UNIT_DENSITY=$(call pnr_density,$(1)) TMO_UNIT_PLACE_PINS_ARGS='$(PNR_PINS_$(1))' \
  TMO_UNIT_POST_CTS_TCL=$(if $(PNR_HOLD_BUFFERS_$(1)),$(TMO_ROOT)/syn/pnr_hold.tcl) \
  TMO_UNIT_HOLD_BUFFER_PERCENT=$(PNR_HOLD_BUFFERS_$(1))

# Seconds since a start time, appended to the unit's times.txt
pnr_time = echo "$(2) $$(( $$(date +%s) - $(3) )) s" >> $(PNR_DIR)/$(1)/times.txt

# The proof of the routed netlist: $(call pnr_proof,UNIT)
pnr_proof = start=$$(date +%s); mkdir -p $(PNR_DIR)/$(1)/lec; \
  sed -i '/^equivalence /d' $(PNR_DIR)/$(1)/times.txt; \
  $(call tmo_lec,$(PNR_DIR)/$(1)/lec,$(call pnr_top,$(1)),$(PNR_DIR)/$(1)/ref,$(PNR_DIR)/$(1)/report/routed.v,$(WC_NLDM_LIB_FILES) $(call pnr_macro_libs,$(1)),$(PNR_DIR)/$(1)/synth/stages); \
  status=$$?; $(call pnr_time,$(1),equivalence,$$start); exit $$status

PNR_TARGETS := $(addprefix pnr-,$(PNR_ALL_UNITS))

$(PNR_TARGETS): SYNTH_THREADS = $(PNR_THREADS)

.PHONY: pnr pnr-table $(PNR_TARGETS) $(addprefix pnr-proof-,$(PNR_ALL_UNITS))

# Every unit runs even after one fails, and the table then fails on it.
pnr:
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)); status=$$?; \
	  python3 $(TMO_ROOT)/syn/pnr_table.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
	  exit $$status

# PNR_TABLE_ARGS=--rst prints the table as the README holds it.
PNR_TABLE_ARGS ?=

pnr-table:
	@python3 $(TMO_ROOT)/syn/pnr_table.py $(PNR_TABLE_ARGS) $(PNR_DIR) $(PNR_UNITS)

$(PNR_TARGETS): pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@start=$$(date +%s); \
	  $(call tmo_synth,$(RTL_FILELIST),$(call pnr_top,$*),$(PNR_PARAMS_$*),$(PNR_DIR)/$*/synth,,$(PNR_DIR)/$*/synth/stages) > /dev/null \
	  && $(call pnr_time,$*,synthesis,$$start)
	@$(call tmo_ref,$(RTL_FILELIST),$(call pnr_top,$*),$(PNR_PARAMS_$*),$(PNR_DIR)/$*/ref,$(call pnr_macro_libs,$*))
	@start=$$(date +%s); \
	  TMO_RESET_TIMED=1 $(call tmo_pnr,$(PNR_CONFIG),$(PNR_DIR)/$*/flow,finish,$(call pnr_vars,$*)) \
	    > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/flow.log; echo "pnr: $* layout failed, log in $(PNR_DIR)/$*/flow.log"; exit 1; }; \
	  $(call pnr_time,$*,layout,$$start)
	@TMO_RESET_TIMED=1 TMO_REPORT_DIR=$(PNR_DIR)/$*/report \
	  $(call tmo_pnr,$(PNR_CONFIG),$(PNR_DIR)/$*/flow,run,$(call pnr_vars,$*) \
	    RUN_SCRIPT=$(TMO_ROOT)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=7_tmo_report) \
	    > $(PNR_DIR)/$*/report.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/report.log; echo "pnr: $* report failed"; exit 1; }
	@cat $(PNR_DIR)/$*/report/layout.rpt
	@$(call pnr_proof,$*)

# The proof alone, on the files of an earlier layout
$(addprefix pnr-proof-,$(PNR_ALL_UNITS)): pnr-proof-%:
	@$(call pnr_proof,$*)
