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
tmo_sim = $(SIM_EXE) sim $(addprefix -F ,$(1)) $(2) --top $(3) --seed $(4) $(5)

# Simulation from a random start state of the named module:
# $(call tmo_sim_rand,FILELISTS,SOURCES,TOP,SEED,MODULE,EXTRA)
tmo_sim_rand = $(SIM_EXE) sim $(addprefix -F ,$(1)) $(2) --top $(3) --seed $(4) \
  --two-state=random:$(4) --two-state-module $(5) $(6)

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
# $(call tmo_synth,FILELIST,TOP,PARAMS,OUT_DIR,KEEP)
# KEEP names modules that stay apart in the netlist, for area per module.
# Settings come from syn/asap7.mk. The summary takes the layout estimate
# (FLOW-040) from the log beside the ideal-clock figures of the script.
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT  ?= medium
tmo_synth = mkdir -p $(4) && \
  TMO_TOP='$(2)' TMO_FILELIST='$(1)' TMO_PARAMS='$(3)' TMO_OUT='$(4)' \
  TMO_LIBS='$(WC_LIB_FILES)' TMO_DONT_USE='$(DONT_USE_CELLS)' \
  TMO_TIEHI='$(TIEHI_CELL_AND_PORT)' TMO_TIELO='$(TIELO_CELL_AND_PORT)' \
  TMO_SDC='$(SDC_FILE)' TMO_PERIOD='$(CLOCK_PERIOD)' TMO_THREADS='$(SYNTH_THREADS)' \
  TMO_EFFORT='$(SYNTH_EFFORT)' TMO_KEEP='$(5)' TMO_DEFINES='$(SYNTH_DEFINES)' \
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
