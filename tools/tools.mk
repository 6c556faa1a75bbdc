# Tool commands for the make targets. Only this folder names the tools.

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Simulation: $(call tmo_sim,FILELISTS,SOURCES,TOP,SEED,EXTRA)
# FILELISTS are option files whose paths are relative to themselves.
SIM_EXE ?= poppy
tmo_sim = $(SIM_EXE) sim $(addprefix -F ,$(1)) $(2) --top $(3) --seed $(4) $(5)

# Simulation from a random start state of the named module:
# $(call tmo_sim_rand,FILELISTS,SOURCES,TOP,SEED,MODULE,EXTRA)
tmo_sim_rand = $(SIM_EXE) sim $(addprefix -F ,$(1)) $(2) --top $(3) --seed $(4) \
  --two-state=random:$(4) --two-state-module $(5) $(6)
