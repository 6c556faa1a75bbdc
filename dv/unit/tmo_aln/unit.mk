# Alignment and divider unit test, in the simulator and in Verilator.

ALN_ROOT := $(if $(TMO_ROOT),$(TMO_ROOT),.)

ifndef tmo_sim
include $(ALN_ROOT)/tools/tools.mk
endif

ALN_UNIT      := $(ALN_ROOT)/dv/unit/tmo_aln
ALN_OUT       := $(ALN_ROOT)/build/unit_aln
ALN_FILES     := $(ALN_UNIT)/tmo_aln_unit.f
ALN_REF       := $(ALN_UNIT)/tmo_aln_ref.cpp
ALN_SEED      ?= 1
ALN_PLUSARGS   = +seed=$(ALN_SEED)
ALN_TIMESCALE := --timescale 1ns/1ps
ALN_VERILATOR ?= verilator
ALN_VL_FLAGS  ?=

# A run that loops on a failed assertion stops when its log reaches this size
# (KiB), so it cannot fill the disk. The Verilator build is left out, because
# its precompiled headers are larger.
ALN_LOG_LIMIT ?= 20480

TEST_TARGETS += test_unit_aln

.PHONY: test_unit_aln
test_unit_aln:
	@rm -rf $(ALN_OUT)/logs $(ALN_OUT)/vl
	@mkdir -p $(ALN_OUT)/logs
	@echo "tmo_aln: simulator, seed $(ALN_SEED)"
	@(ulimit -f $(ALN_LOG_LIMIT); \
	  $(call tmo_sim,$(ALN_FILES),$(ALN_REF),tb_tmo_aln,$(ALN_SEED),$(ALN_TIMESCALE) $(ALN_PLUSARGS))) \
	  > $(ALN_OUT)/logs/sim.log 2>&1; \
	echo $$? > $(ALN_OUT)/logs/sim.rc
	@echo "tmo_aln: Verilator, seed $(ALN_SEED)"
	@($(ALN_VERILATOR) --binary --assert --timing $(ALN_TIMESCALE) -Wno-WIDTH --build-jobs 2 \
	    $(ALN_VL_FLAGS) -F $(ALN_FILES) $(ALN_REF) --top-module tb_tmo_aln --Mdir $(ALN_OUT)/vl -o vsim \
	    > $(ALN_OUT)/logs/verilate.txt 2>&1 && \
	  (ulimit -f $(ALN_LOG_LIMIT); $(ALN_OUT)/vl/vsim +verilator+seed+$(ALN_SEED) $(ALN_PLUSARGS))) \
	  > $(ALN_OUT)/logs/vl.log 2>&1; \
	echo $$? > $(ALN_OUT)/logs/vl.rc
	@echo "tmo_aln: simulator from a random start state of tmo_aln and tmo_div, seed $(ALN_SEED)"
	@(ulimit -f $(ALN_LOG_LIMIT); \
	  $(call tmo_sim_rand,$(ALN_FILES),$(ALN_REF),tb_tmo_aln,$(ALN_SEED),tmo_aln,--two-state-module tmo_div \
	    $(ALN_TIMESCALE) $(ALN_PLUSARGS))) \
	  > $(ALN_OUT)/logs/sim_random_start.log 2>&1; \
	echo $$? > $(ALN_OUT)/logs/sim_random_start.rc
	@sh $(ALN_UNIT)/tally.sh $(ALN_OUT)/logs sim vl sim_random_start
