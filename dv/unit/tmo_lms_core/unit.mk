# Adaptation arithmetic unit test against the bit-exact reference, in the simulator and in
# Verilator, with and without cross terms.

LMSC_ROOT := $(if $(TMO_ROOT),$(TMO_ROOT),.)

ifndef tmo_sim
include $(LMSC_ROOT)/tools/tools.mk
endif

LMSC_UNIT      := $(LMSC_ROOT)/dv/unit/tmo_lms_core
LMSC_OUT       := $(LMSC_ROOT)/build/unit_lms_core
LMSC_FILES     := $(LMSC_UNIT)/tmo_lms_core_unit.f
LMSC_CPP       := $(LMSC_UNIT)/lms_ref.cpp $(LMSC_ROOT)/dv/model/tmo_datapath.cpp
LMSC_SEED      ?= 1
LMSC_PLUSARGS   = +seed=$(LMSC_SEED)
LMSC_TIMESCALE := --timescale 1ns/1ps
LMSC_VERILATOR ?= verilator
LMSC_VL_FLAGS  ?=

# A run that loops on a failed assertion stops when its log reaches this size (KiB).
LMSC_LOG_LIMIT ?= 204800

TEST_TARGETS += test_unit_lms_core

# $(call lmsc_vl,CROSS_EN,RUN)
lmsc_vl = (ulimit -f $(LMSC_LOG_LIMIT); \
  $(LMSC_VERILATOR) --binary --assert --timing $(LMSC_TIMESCALE) -Wno-WIDTH --build-jobs 2 \
    $(LMSC_VL_FLAGS) -GCROSS_EN=$(1) -F $(LMSC_FILES) $(LMSC_CPP) --top-module tb_tmo_lms_core \
    --Mdir $(LMSC_OUT)/vl_$(1) -o vsim > $(LMSC_OUT)/logs/verilate_$(1).txt 2>&1 && \
  $(LMSC_OUT)/vl_$(1)/vsim +verilator+seed+$(LMSC_SEED) $(LMSC_PLUSARGS)) \
  > $(LMSC_OUT)/logs/$(2).log 2>&1; echo $$? > $(LMSC_OUT)/logs/$(2).rc

# $(call lmsc_run,CROSS_EN,RUN)
lmsc_run = (ulimit -f $(LMSC_LOG_LIMIT); \
  $(call tmo_sim,$(LMSC_FILES),$(LMSC_CPP),tb_tmo_lms_core,$(LMSC_SEED),-G CROSS_EN=$(1) \
    $(LMSC_TIMESCALE) $(LMSC_PLUSARGS))) \
  > $(LMSC_OUT)/logs/$(2).log 2>&1; echo $$? > $(LMSC_OUT)/logs/$(2).rc

# The runs are independent, so they go LMSC_JOBS at a time, the two
# Verilator builds of minutes first.
LMSC_JOBS  ?= 2
LMSC_RUNS  := sim_cross sim_nocross sim_random_start vl_cross vl_nocross
LMSC_FIRST := vl_cross vl_nocross
LMSC_TOP   := $(firstword $(MAKEFILE_LIST))

.PHONY: test_unit_lms_core $(addprefix lmsc-,$(LMSC_RUNS))
test_unit_lms_core:
	@rm -rf $(LMSC_OUT)/logs
	@mkdir -p $(LMSC_OUT)/logs
	@$(MAKE) --no-print-directory -f $(LMSC_TOP) -j $(LMSC_JOBS) \
	  $(addprefix lmsc-,$(LMSC_FIRST) $(filter-out $(LMSC_FIRST),$(LMSC_RUNS)))
	@sh $(LMSC_UNIT)/tally.sh $(LMSC_OUT)/logs $(LMSC_RUNS)

lmsc-sim_cross:
	@echo "tmo_lms_core: simulator, cross terms, seed $(LMSC_SEED)"
	@$(call lmsc_run,1,sim_cross)

lmsc-sim_nocross:
	@echo "tmo_lms_core: simulator, no cross terms, seed $(LMSC_SEED)"
	@$(call lmsc_run,0,sim_nocross)

lmsc-sim_random_start:
	@echo "tmo_lms_core: simulator from a random start state of tmo_lms_core, seed $(LMSC_SEED)"
	@(ulimit -f $(LMSC_LOG_LIMIT); \
	  $(call tmo_sim_rand,$(LMSC_FILES),$(LMSC_CPP),tb_tmo_lms_core,$(LMSC_SEED),tmo_lms_core,$(LMSC_TIMESCALE) $(LMSC_PLUSARGS))) \
	  > $(LMSC_OUT)/logs/sim_random_start.log 2>&1; \
	echo $$? > $(LMSC_OUT)/logs/sim_random_start.rc

lmsc-vl_cross:
	@echo "tmo_lms_core: Verilator, cross terms, seed $(LMSC_SEED)"
	@$(call lmsc_vl,1,vl_cross)

lmsc-vl_nocross:
	@echo "tmo_lms_core: Verilator, no cross terms, seed $(LMSC_SEED)"
	@$(call lmsc_vl,0,vl_nocross)
