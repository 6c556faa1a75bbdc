# LAYOUT
# Each unit is synthesized alone, laid out by the stock flow with
# syn/config.mk, timed at both corners and proved equal to its RTL.
PNR_DIR    := $(BUILD_DIR)/pnr
PNR_CONFIG := $(TMO_ROOT)/syn/config.mk
PNR_UNITS  ?= $(PNR_ALL_UNITS)

# Every unit that has a layout target, pnr-<unit>. tmo_aln, tmo_bfg, tmo_cnv,
# tmo_lms, tmo_lms_core and the top are too large to lay out whole, so their
# sub-units and their shells (below) stand in for them.
PNR_ALN_UNITS := tmo_aln_sq tmo_aln_wmul tmo_aln_coarse tmo_aln_farrow tmo_aln_pow8 \
  tmo_aln_corr3 tmo_aln_err tmo_aln_fine tmo_aln_gain
PNR_LMS_UNITS := tmo_lms_regs tmo_lms_seq tmo_lms_wb
PNR_CORE_UNITS := tmo_lms_pre tmo_lms_ldl tmo_lms_dc tmo_lms_mul tmo_lms_upd tmo_lms_pred \
  tmo_lms_wsum

# SHELLS
# A unit that is laid out as its sub-units also has logic of its own outside
# them: the top's reset synchronizer, the sequencing of tmo_aln, the
# histories and cross-term operands of tmo_bfg, the final adds and rounding
# of tmo_cnv, the operand FIFOs and steering of tmo_lms_core and tmo_lms_mac.
# Its shell, <unit>_shell, is the unit synthesized with the sub-units of
# PNR_BOXES_<unit> as black boxes, whose pins syn/pnr_cut.py then turns into
# ports of the shell, so that the shell holds that logic and nothing else. A
# port that is only a wire from an input, such as a bus from one sub-unit to
# the next, is left out of the layout and put back on the routed netlist for
# the proof, which compares every pin of every box. tmo_lms has no shell: its
# sub-units leave no cell in it, only wires.
PNR_SHELL_UNITS := tmo_dpd_shell tmo_adp_shell tmo_aln_shell tmo_bfg_shell tmo_cnv_shell \
  tmo_lms_core_shell tmo_lms_mac_shell
PNR_TOP_tmo_dpd_shell       := tmo_dpd
PNR_TOP_tmo_adp_shell       := tmo_adp
PNR_TOP_tmo_aln_shell       := tmo_aln
PNR_TOP_tmo_bfg_shell       := tmo_bfg
PNR_TOP_tmo_cnv_shell       := tmo_cnv
PNR_TOP_tmo_lms_core_shell  := tmo_lms_core
PNR_TOP_tmo_lms_mac_shell   := tmo_lms_mac
PNR_BOXES_tmo_dpd_shell     := tmo_in tmo_bfg tmo_cnv tmo_out tmo_csr tmo_adp
PNR_BOXES_tmo_adp_shell     := tmo_aln tmo_cap tmo_div tmo_lms
PNR_BOXES_tmo_aln_shell     := $(PNR_ALN_UNITS)
PNR_BOXES_tmo_bfg_shell     := tmo_bfg_lane
PNR_BOXES_tmo_cnv_shell     := tmo_cnv_bank tmo_cnv_slice tmo_cnv_tree
PNR_BOXES_tmo_lms_core_shell := tmo_bfg tmo_lms_dc tmo_lms_ldl tmo_lms_mac tmo_lms_mul tmo_lms_pre
PNR_BOXES_tmo_lms_mac_shell := tmo_lms_pred tmo_lms_upd tmo_lms_wsum
PNR_PARAMS_tmo_dpd_shell    := CROSS_EN=1 ADP_EN=1
PNR_PARAMS_tmo_bfg_shell    := LANES=2 CROSS_EN=1

PNR_ALL_UNITS := tmo_in tmo_out tmo_csr tmo_div tmo_cap tmo_cnv_bank $(PNR_ALN_UNITS) \
  $(PNR_LMS_UNITS) $(PNR_CORE_UNITS) tmo_bfg_lane tmo_cnv_slice tmo_cnv_tree $(PNR_SHELL_UNITS)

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

# A shell holds few cells and many ports (tmo_aln: 1,573 cells and 1,636
# port bits; tmo_lms_mac: 21,697 and 21,684), so its die is set by its edge,
# not by its cells: the larger shells take every track and all of them a low
# utilization.
PNR_PINS_tmo_bfg_shell       := $(PNR_PINS_WIDE)
PNR_PINS_tmo_lms_core_shell  := $(PNR_PINS_WIDE)
PNR_PINS_tmo_lms_mac_shell   := $(PNR_PINS_WIDE)
PNR_UTILIZATION_tmo_dpd_shell      := 1
PNR_UTILIZATION_tmo_adp_shell      := 8
PNR_UTILIZATION_tmo_aln_shell      := 10
PNR_UTILIZATION_tmo_bfg_shell      := 8
PNR_UTILIZATION_tmo_cnv_shell      := 1.5
PNR_UTILIZATION_tmo_lms_core_shell := 4
PNR_UTILIZATION_tmo_lms_mac_shell  := 10
PNR_PIN_LAYERS_H_tmo_lms_mac_shell := M4 M6
PNR_PIN_LAYERS_V_tmo_lms_mac_shell := M5 M7

# The input hold paths of tmo_lms_pred and tmo_lms_pre (2,688 and 2,604
# product bits) need more hold buffers than the flow's repair adds (it
# stopped at 2,789 and 4,185 with 1,469 and 1,480 ends still missing), so
# syn/pnr_hold.tcl repairs them again with a budget of
# PNR_HOLD_BUFFERS_<unit> percent of the cells. tmo_cap is the same: its
# repair stopped at its limit of 1,593 buffers with input ends up to 17.4 ps
# short at the fast corner (the capture start index and shift).
PNR_HOLD_BUFFERS_tmo_lms_pred := 100
PNR_HOLD_BUFFERS_tmo_lms_pre  := 100
PNR_HOLD_BUFFERS_tmo_cap      := 100
# The shells of tmo_bfg, tmo_cnv and tmo_lms_mac load thousands of input bits
# straight into registers (the histories of tmo_bfg, the slice rows and tree
# sums of tmo_cnv, the operands of tmo_lms_mac), so they take the same second
# repair.
PNR_HOLD_BUFFERS_tmo_bfg_shell     := 100
PNR_HOLD_BUFFERS_tmo_cnv_shell     := 100
PNR_HOLD_BUFFERS_tmo_lms_mac_shell := 100

PNR_UTILIZATION ?= 40
PNR_DENSITY     ?= 0.60

pnr_top         = $(or $(PNR_TOP_$(1)),$(1))
pnr_utilization = $(or $(PNR_UTILIZATION_$(1)),$(PNR_UTILIZATION))
pnr_density     = $(or $(PNR_DENSITY_$(1)),$(PNR_DENSITY))
pnr_macro_libs  = $(foreach macro,$(PNR_MACROS_$(1)),$(LIB_DIR)/$(macro).lib)

# The netlist that is laid out, the reference of the proof and the routed
# netlist that it proves: those of the shell for a unit with boxes.
pnr_netlist = $(if $(PNR_BOXES_$(1)),$(PNR_DIR)/$(1)/cut/shell.v,$(PNR_DIR)/$(1)/synth/$(call pnr_top,$(1)).v)
pnr_ref_dir = $(if $(PNR_BOXES_$(1)),$(PNR_DIR)/$(1)/cut/ref,$(PNR_DIR)/$(1)/ref)
pnr_routed  = $(if $(PNR_BOXES_$(1)),$(PNR_DIR)/$(1)/cut/routed.v,$(PNR_DIR)/$(1)/report/routed.v)

# One step of syn/pnr_cut.py: $(call pnr_cut,UNIT,MODE,IN,OUT)
PNR_YOSYS ?= yosys
pnr_cut = TMO_CUT_MODE=$(2) TMO_CUT_TOP=$(call pnr_top,$(1)) TMO_CUT_IN=$(3) TMO_CUT_OUT=$(4) \
  TMO_CUT_BOXES=$(PNR_DIR)/$(1)/ref/ref.v.boxes TMO_CUT_RECORD=$(PNR_DIR)/$(1)/cut/record.json \
  TMO_CUT_BUFFER='$(BUFFER_CELL_AND_PORTS)' \
  $(PNR_YOSYS) -q -y $(TMO_ROOT)/syn/pnr_cut.py >> $(PNR_DIR)/$(1)/cut/cut.log 2>&1 \
  || { tail -n 20 $(PNR_DIR)/$(1)/cut/cut.log; echo "pnr: $(1) $(2) of the shell failed"; exit 1; }

# The shell and its reference, from the netlist and the reference with boxes
pnr_shell = mkdir -p $(PNR_DIR)/$(1)/cut/ref && rm -f $(PNR_DIR)/$(1)/cut/cut.log && \
  $(call pnr_cut,$(1),cut,$(PNR_DIR)/$(1)/synth/$(call pnr_top,$(1)).v,$(PNR_DIR)/$(1)/cut/shell.v) && \
  $(call pnr_cut,$(1),ref,$(PNR_DIR)/$(1)/ref/ref.v,$(PNR_DIR)/$(1)/cut/ref/ref.v) && \
  cp $(PNR_DIR)/$(1)/ref/ref.v.boxes $(PNR_DIR)/$(1)/cut/ref/ref.v.boxes && \
  grep '^pnr_cut:' $(PNR_DIR)/$(1)/cut/cut.log

# The flow's variables for one unit: $(call pnr_vars,UNIT)
pnr_vars = TMO_ROOT=$(TMO_ROOT) TMO_UNIT=$(1) TMO_UNIT_TOP=$(call pnr_top,$(1)) \
  TMO_UNIT_NETLIST=$(call pnr_netlist,$(1)) \
  TMO_UNIT_MACROS='$(PNR_MACROS_$(1))' TMO_UNIT_UTILIZATION=$(call pnr_utilization,$(1)) \
  TMO_UNIT_DENSITY=$(call pnr_density,$(1)) TMO_UNIT_PLACE_PINS_ARGS='$(PNR_PINS_$(1))' \
  TMO_UNIT_PIN_LAYERS_H='$(PNR_PIN_LAYERS_H_$(1))' TMO_UNIT_PIN_LAYERS_V='$(PNR_PIN_LAYERS_V_$(1))' \
  TMO_UNIT_POST_CTS_TCL=$(if $(PNR_HOLD_BUFFERS_$(1)),$(TMO_ROOT)/syn/pnr_hold.tcl) \
  TMO_UNIT_HOLD_BUFFER_PERCENT=$(PNR_HOLD_BUFFERS_$(1))

# Seconds since a start time, appended to the unit's times.txt
pnr_time = echo "$(2) $$(( $$(date +%s) - $(3) )) s" >> $(PNR_DIR)/$(1)/times.txt

# The proof of the routed netlist: $(call pnr_proof,UNIT)
# A shell's routed netlist first gets back the ports that were only wires.
pnr_proof = start=$$(date +%s); mkdir -p $(PNR_DIR)/$(1)/lec; rm -f $(PNR_DIR)/$(1)/lec/lec.txt; \
  sed -i '/^equivalence /d' $(PNR_DIR)/$(1)/times.txt; \
  $(if $(PNR_BOXES_$(1)),( $(call pnr_cut,$(1),restore,$(PNR_DIR)/$(1)/report/routed.v,$(call pnr_routed,$(1))) ) &&) \
  $(call tmo_lec,$(PNR_DIR)/$(1)/lec,$(call pnr_top,$(1)),$(call pnr_ref_dir,$(1)),$(call pnr_routed,$(1)),$(WC_NLDM_LIB_FILES) $(call pnr_macro_libs,$(1)),$(PNR_DIR)/$(1)/synth/stages); \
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
	  $(call tmo_synth,$(RTL_FILELIST),$(call pnr_top,$*),$(PNR_PARAMS_$*),$(PNR_DIR)/$*/synth,,$(PNR_DIR)/$*/synth/stages,$(PNR_BOXES_$*)) > /dev/null \
	  && $(call pnr_time,$*,synthesis,$$start)
	@$(call tmo_ref,$(RTL_FILELIST),$(call pnr_top,$*),$(PNR_PARAMS_$*),$(PNR_DIR)/$*/ref,$(call pnr_macro_libs,$*),$(PNR_BOXES_$*))
	@$(if $(PNR_BOXES_$*),$(call pnr_shell,$*))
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
