# Capture unit test, in the simulator, in Verilator and from a random start state.

CAP_ROOT := $(if $(TMO_ROOT),$(TMO_ROOT),.)

ifndef tmo_sim
include $(CAP_ROOT)/tools/tools.mk
endif

CAP_UNIT      := $(CAP_ROOT)/dv/unit/tmo_cap
CAP_OUT       := $(CAP_ROOT)/build/cap/unit
CAP_FILES     := $(CAP_UNIT)/tmo_cap_unit.f
CAP_SEED      ?= 1
CAP_BLOCKS    ?= 150
CAP_PLUSARGS   = +seed=$(CAP_SEED) +blocks=$(CAP_BLOCKS)
CAP_TIMESCALE := --timescale 1ns/1ps
CAP_VERILATOR ?= verilator
# The C++ is built without optimization, because its build takes minutes
# at the default and the run then takes about a minute of CPU.
CAP_VL_FLAGS  ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# A run that loops on a failed assertion stops when its log reaches this size
# (KiB), so it cannot fill the disk. The Verilator build is left out, because
# its precompiled headers are larger.
CAP_LOG_LIMIT ?= 51200

TEST_TARGETS += test_unit_cap

.PHONY: test_unit_cap
test_unit_cap:
	@rm -rf $(CAP_OUT)/logs
	@mkdir -p $(CAP_OUT)/logs
	@echo "tmo_cap: simulator, seed $(CAP_SEED)"
	@(ulimit -f $(CAP_LOG_LIMIT); cd $(CAP_OUT) && \
	  $(call tmo_sim,$(CAP_FILES),,tb_tmo_cap,$(CAP_SEED),$(CAP_TIMESCALE) $(CAP_PLUSARGS))) \
	  > $(CAP_OUT)/logs/sim.log 2>&1; \
	echo $$? > $(CAP_OUT)/logs/sim.rc
	@echo "tmo_cap: Verilator, seed $(CAP_SEED)"
	@$(CAP_VERILATOR) --binary --assert --timing $(CAP_TIMESCALE) -Wno-WIDTH --build-jobs 2 \
	    $(CAP_VL_FLAGS) -F $(CAP_FILES) --top-module tb_tmo_cap --Mdir $(CAP_OUT)/vl -o vsim \
	    > $(CAP_OUT)/logs/verilate.txt 2>&1 \
	  && (ulimit -f $(CAP_LOG_LIMIT); $(CAP_OUT)/vl/vsim +verilator+seed+$(CAP_SEED) $(CAP_PLUSARGS)) \
	  > $(CAP_OUT)/logs/vl.log 2>&1; \
	echo $$? > $(CAP_OUT)/logs/vl.rc
	@echo "tmo_cap: simulator from a random start state of tmo_cap, seed $(CAP_SEED)"
	@(ulimit -f $(CAP_LOG_LIMIT); cd $(CAP_OUT) && \
	  $(call tmo_sim_rand,$(CAP_FILES),,tb_tmo_cap,$(CAP_SEED),tmo_cap,$(CAP_TIMESCALE) $(CAP_PLUSARGS))) \
	  > $(CAP_OUT)/logs/sim_random_start.log 2>&1; \
	echo $$? > $(CAP_OUT)/logs/sim_random_start.rc
	@sh $(CAP_UNIT)/tally.sh $(CAP_OUT)/logs sim vl sim_random_start
