# Tool commands for the make targets. Only this folder names the tools.

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

SIM_EXE ?= poppy
SYN_EXE ?= gatesyn
PNR_EXE ?= laypnr
LEC_EXE ?= eqcheck

# Executables that the CI machine must already hold.
TMO_TOOLS := $(SIM_EXE) $(SYN_EXE) verilator slang verible-verilog-lint verible-verilog-format \
  yosys sby

# SIMULATION
# $(call tmo_sim,FILELISTS,SOURCES,TOP,SEED,EXTRA)
# FILELISTS are option files whose paths are relative to themselves.
# SOURCES may name a shared library of C code (NAME.so) built beforehand,
# which is loaded instead of compiled in every run.
tmo_sim_sources = $(filter-out %.so,$(1)) $(foreach lib,$(filter %.so,$(1)),-sv_lib $(basename $(lib)))
tmo_sim = $(SIM_EXE) sim $(addprefix -F ,$(1)) $(call tmo_sim_sources,$(2)) --top $(3) --seed $(4) $(5)

# Simulation from a random start state of the named module:
# $(call tmo_sim_rand,FILELISTS,SOURCES,TOP,SEED,MODULE,EXTRA)
tmo_sim_rand = $(SIM_EXE) sim $(addprefix -F ,$(1)) $(call tmo_sim_sources,$(2)) --top $(3) --seed $(4) \
  --two-state=random:$(4) --two-state-module $(5) $(6)

# Gate-level simulation of a netlist with the kit's cell models, in four
# states from X: $(call tmo_sim_gl,FILELISTS,SOURCES,TOP,SEED,EXTRA)
# The specify blocks and timing checks are left out, so every cell switches
# in zero time. The cell models set their own time unit, so the testbench
# gets one here.
SIM_GL_THREADS ?= 2
tmo_sim_gl = $(SIM_EXE) sim $(addprefix -F ,$(1)) $(2) --top $(3) --seed $(4) \
  -nospecify -notimingchecks --timescale 1ns/1ps \
  --threads $(SIM_GL_THREADS) --build-threads $(SIM_GL_THREADS) $(5)

# Status of a run: $(call tmo_sim_status,FILE) gives the options that write
# it to FILE, and $(call tmo_sim_refused,FILE) is a shell test that holds when
# the sources did not build. FILE then starts with "refused", and with "ran"
# once the run started. A run killed from outside (a file size limit) leaves
# no status, which counts as built.
tmo_sim_status = --status $(1)
tmo_sim_refused = [ "$$(head -n 1 $(1) 2>/dev/null | cut -d ' ' -f 1)" = refused ]

# SYNTHESIS LINT
# $(call tmo_elab,FILELIST,TOP,PARAMS,LOG)
# The chip rules refuse undriven and multiply driven nets and loops, and
# --no-latches refuses latches and clock gates. A clock gate wrapper, once
# there is one, must be named with --gate. --no-guess turns guessed text into
# errors. Any other warning fails the
# target too, because each one marks a place where simulation and netlist can
# differ (SV-276, a read past the end of a vector, for one).
ELAB_BLACKBOXES ?=
tmo_elab = $(SYN_EXE) --no-guess lint --top $(2) --rules chip --no-latches --language 1364-2005 \
  $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) $(addprefix -G ,$(3)) -F $(1) > $(4) 2>&1 \
  && ! grep -q '^Warning:' $(4) \
  || { cat $(4); echo "elab: $(2) $(3) failed, log in $(4)"; exit 1; }

# SYNTHESIS
# $(call tmo_synth,FILELIST,TOP,PARAMS,OUT_DIR,KEEP,STAGES,BOXES)
# KEEP names modules that stay apart in the netlist, for area per module.
# STAGES, when given, is a folder for the stage files of an equivalence proof.
# BOXES names modules left as black boxes, each set of parameters a box of
# its own (name__hash, as tmo_ref writes them).
# Settings come from syn/asap7.mk, SYNTH_AIM among them, the share of the
# period that the estimate after layout must meet. The summary takes the layout estimate
# (FLOW-040) from the log beside the ideal-clock figures of the script.
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT  ?= medium
tmo_synth = mkdir -p $(4) && \
  TMO_TOP='$(2)' TMO_FILELIST='$(1)' TMO_PARAMS='$(3)' TMO_OUT='$(4)' \
  TMO_LIBS='$(WC_LIB_FILES)' TMO_DONT_USE='$(DONT_USE_CELLS)' \
  TMO_TIEHI='$(TIEHI_CELL_AND_PORT)' TMO_TIELO='$(TIELO_CELL_AND_PORT)' \
  TMO_SDC='$(SDC_FILE)' TMO_PERIOD='$(CLOCK_PERIOD)' TMO_THREADS='$(SYNTH_THREADS)' \
  TMO_EFFORT='$(SYNTH_EFFORT)' TMO_AIM='$(SYNTH_AIM)' TMO_KEEP='$(5)' TMO_DEFINES='$(SYNTH_DEFINES)' TMO_STAGES='$(6)' \
  TMO_BLACKBOX='$(7)' \
  $(SYN_EXE) $(TOOLS_DIR)synth.tcl > $(4)/synth.log 2>&1 \
  || { tail -n 40 $(4)/synth.log; echo "synth: failed, log in $(4)/synth.log"; exit 1; } ; \
  { echo; sed -n -E \
      -e 's/.*FLOW-040.*met with ([0-9.]+) ps to spare.*/worst setup slack   +\1 ps (estimate after layout)/p' \
      -e 's/.*FLOW-040.*missed by ([0-9.]+) ps.*/worst setup slack   -\1 ps (estimate after layout)/p' \
      $(4)/synth.log; grep -h -E 'FLOW-04[0-6]' $(4)/synth.log | sed 's/^Note: */  /'; } >> $(4)/summary.txt; \
  cat $(4)/summary.txt

# TOOL CHECK
tmo_check_tools = for tool in $(TMO_TOOLS); do \
    if command -v $$tool > /dev/null 2>&1; then echo "found $$tool"; \
    else echo "missing $$tool"; missing=1; fi; \
  done; test -z "$$missing"

# EQUIVALENCE REFERENCE
# $(call tmo_ref,FILELIST,TOP,PARAMS,OUT_DIR,LIBS,BOXES)
# The RTL as one flat module of word-level cells. Cells of LIBS (the RAM
# macros) and the modules of BOXES stay boxes, so the proof compares them at
# their pins. OUT_DIR/ref.v.boxes gets the ports of every box.
tmo_ref = mkdir -p $(4) && $(SYN_EXE) ref --top $(2) $(addprefix -G ,$(3)) \
  $(addprefix -D ,$(SYNTH_DEFINES)) $(addprefix --lib ,$(5)) \
  $(addprefix --blackbox ,$(6)) $(if $(strip $(6)),--boxes-by-parameters) -F $(1) \
  -o $(4)/ref.v --findings $(4)/ref.findings > $(4)/ref.log 2>&1 \
  || { tail -n 20 $(4)/ref.log; echo "ref: $(2) failed, log in $(4)/ref.log"; exit 1; }

# LAYOUT
# $(call tmo_pnr,CONFIG,WORK_DIR,TARGETS,VARIABLES)
# The stock flow with the router as its OpenROAD. VARIABLES are extra
# make variables for the flow (the unit, its netlist and its die). The flow
# runs its steps one at a time (-j1) even under make -j, whose parallel jobs
# would start steps that its rules do not order.
PNR_FLOW_HOME ?= $(FLOW_HOME)
PNR_THREADS   ?= 3
tmo_pnr = $(MAKE) --no-print-directory -j1 -f $(PNR_FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(1) WORK_HOME=$(2) FLOW_HOME=$(PNR_FLOW_HOME) \
  OPENROAD_EXE=$$(command -v $(PNR_EXE)) NUM_CORES=$(PNR_THREADS) $(4) $(3)

# EQUIVALENCE OF A ROUTED NETLIST
# $(call tmo_lec,DIR,TOP,REF_DIR,NETLIST,LIBS,STAGES)
# REF_DIR holds the output of tmo_ref. The proof runs in DIR, the absolute
# path of a real folder, with the inputs copied one folder below it.
# Synthesis renames and merges registers, and ties off unreset pipeline bits
# that only ever load a constant (bit 1 of a square), which differ from the
# RTL's power-up value until their first load. The proof therefore matches
# registers itself and shows that every power-up of the netlist behaves as
# some power-up of the RTL, on every input sequence, reset included (mode
# replace). Fill, tap and decap cells are left out of the netlist before it
# comes here.
# DIR/lec.txt gets one line: "proved", or "not proved" with the exit code
# (1 not equivalent, 2 no answer, 3 to 5 refused or not run).
PNR_LEC_WALL ?= 1800
tmo_lec = status=5; dir=$$(realpath $(1)) && rm -rf $$dir/in $$dir/job.yaml $$dir/lec.txt && \
  mkdir -p $$dir/in && \
  cp $(3)/ref.v $(3)/ref.v.boxes $(4) $$dir/in/ && \
  cp -r $(6) $$dir/in/stages && \
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/$(notdir $(4))', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(2)'"; \
    echo "verilog_design2_top: '$(2)'"; \
    echo "liberty_files: [$$(echo $(5) | sed 's/ /, /g')]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "hints: ['in/stages']"; \
    echo "report_json: 'lec.json'"; \
    echo "log_file: 'lec.log'"; \
    echo "threads: $(PNR_THREADS)"; \
    echo "budget_wall_s: $(PNR_LEC_WALL)"; } > $$dir/job.yaml && \
  cd $$dir && { $(LEC_EXE) --config job.yaml > lec.out 2>&1; status=$$?; } ; \
  if [ $$status -eq 0 ]; then echo proved > $(1)/lec.txt; \
  else echo "not proved ($$status)" > $(1)/lec.txt; tail -n 20 $(1)/lec.out; fi; \
  echo "lec: $(2) $$(cat $(1)/lec.txt)"; test $$status -eq 0
