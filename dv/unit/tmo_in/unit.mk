# Ingress and swap queue unit test, in the simulator and in Verilator.

IN_ROOT := $(if $(TMO_ROOT),$(TMO_ROOT),.)

ifndef tmo_sim
include $(IN_ROOT)/tools/tools.mk
endif

IN_UNIT      := $(IN_ROOT)/dv/unit/tmo_in
IN_OUT       := $(IN_ROOT)/build/unit_in
IN_FILES     := $(IN_UNIT)/tmo_in_unit.f
IN_SEED      ?= 1
IN_CLOCKS    ?= 20000
IN_PLUSARGS   = +seed=$(IN_SEED) +clocks=$(IN_CLOCKS)
IN_TIMESCALE := --timescale 1ns/1ps
IN_VERILATOR ?= verilator
# The C++ is built without optimization, because its build takes minutes
# at the default and the run takes seconds either way.
IN_VL_FLAGS  ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# A run that loops on a failed assertion stops when its log reaches this size
# (KiB), so it cannot fill the disk.
IN_LOG_LIMIT ?= 204800

TEST_TARGETS += test_unit_in

.PHONY: test_unit_in
test_unit_in:
	@rm -rf $(IN_OUT)/logs
	@mkdir -p $(IN_OUT)/logs
	@echo "tmo_in: simulator, seed $(IN_SEED)"
	@(ulimit -f $(IN_LOG_LIMIT); \
	  $(call tmo_sim,$(IN_FILES),,tb_tmo_in,$(IN_SEED),$(IN_TIMESCALE) $(IN_PLUSARGS))) \
	  > $(IN_OUT)/logs/sim.log 2>&1; \
	echo $$? > $(IN_OUT)/logs/sim.rc
	@echo "tmo_in: Verilator, seed $(IN_SEED)"
	@(ulimit -f $(IN_LOG_LIMIT); \
	  $(IN_VERILATOR) --binary --assert --timing $(IN_TIMESCALE) -Wno-WIDTH --build-jobs 2 \
	    $(IN_VL_FLAGS) -F $(IN_FILES) --top-module tb_tmo_in --Mdir $(IN_OUT)/vl -o vsim \
	    > $(IN_OUT)/logs/verilate.txt 2>&1 && \
	  $(IN_OUT)/vl/vsim +verilator+seed+$(IN_SEED) $(IN_PLUSARGS)) \
	  > $(IN_OUT)/logs/vl.log 2>&1; \
	echo $$? > $(IN_OUT)/logs/vl.rc
	@echo "tmo_in: simulator from a random start state of tmo_in, seed $(IN_SEED)"
	@(ulimit -f $(IN_LOG_LIMIT); \
	  $(call tmo_sim_rand,$(IN_FILES),,tb_tmo_in,$(IN_SEED),tmo_in,$(IN_TIMESCALE) $(IN_PLUSARGS))) \
	  > $(IN_OUT)/logs/sim_random_start.log 2>&1; \
	echo $$? > $(IN_OUT)/logs/sim_random_start.rc
	@sh $(IN_UNIT)/tally.sh $(IN_OUT)/logs sim vl sim_random_start
