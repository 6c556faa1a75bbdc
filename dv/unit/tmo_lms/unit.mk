# Adaptation engine unit test, in the simulator and in Verilator.

LMS_ROOT := $(if $(TMO_ROOT),$(TMO_ROOT),.)

ifndef tmo_sim
include $(LMS_ROOT)/tools/tools.mk
endif

LMS_UNIT      := $(LMS_ROOT)/dv/unit/tmo_lms
LMS_OUT       := $(LMS_ROOT)/build/unit_lms
LMS_FILES     := $(LMS_UNIT)/lms_unit.f
LMS_SEED      ?= 1
LMS_PLUSARGS   = +seed=$(LMS_SEED)
LMS_TIMESCALE := --timescale 1ns/1ps
LMS_VERILATOR ?= verilator
# The testbench's C++ takes over ten minutes to compile with optimization and
# runs in under a second, so it is built without.
LMS_VL_FLAGS  ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# A run that loops on a failed assertion stops when its log reaches this size
# (KiB), so it cannot fill the disk.
LMS_LOG_LIMIT ?= 204800

TEST_TARGETS += test_unit_lms

.PHONY: test_unit_lms
test_unit_lms:
	@rm -rf $(LMS_OUT)/logs
	@mkdir -p $(LMS_OUT)/logs
	@echo "tmo_lms: simulator, seed $(LMS_SEED)"
	@(ulimit -f $(LMS_LOG_LIMIT); \
	  $(call tmo_sim,$(LMS_FILES),,tb_tmo_lms,$(LMS_SEED),$(LMS_TIMESCALE) $(LMS_PLUSARGS))) \
	  > $(LMS_OUT)/logs/sim.log 2>&1; \
	echo $$? > $(LMS_OUT)/logs/sim.rc
	@echo "tmo_lms: simulator without cross terms, seed $(LMS_SEED)"
	@(ulimit -f $(LMS_LOG_LIMIT); \
	  $(call tmo_sim,$(LMS_FILES),,tb_tmo_lms_nocross,$(LMS_SEED),$(LMS_TIMESCALE) $(LMS_PLUSARGS))) \
	  > $(LMS_OUT)/logs/sim_nocross.log 2>&1; \
	echo $$? > $(LMS_OUT)/logs/sim_nocross.rc
	@echo "tmo_lms: Verilator, seed $(LMS_SEED)"
	@(ulimit -f $(LMS_LOG_LIMIT); \
	  $(LMS_VERILATOR) --binary --assert --timing $(LMS_TIMESCALE) -Wno-WIDTH --build-jobs 2 \
	    $(LMS_VL_FLAGS) -F $(LMS_FILES) --top-module tb_tmo_lms --Mdir $(LMS_OUT)/vl -o vsim \
	    > $(LMS_OUT)/logs/verilate.txt 2>&1 && \
	  $(LMS_OUT)/vl/vsim +verilator+seed+$(LMS_SEED) $(LMS_PLUSARGS)) \
	  > $(LMS_OUT)/logs/vl.log 2>&1; \
	echo $$? > $(LMS_OUT)/logs/vl.rc
	@echo "tmo_lms: simulator from a random start state of tmo_lms, seed $(LMS_SEED)"
	@(ulimit -f $(LMS_LOG_LIMIT); \
	  $(call tmo_sim_rand,$(LMS_FILES),,tb_tmo_lms,$(LMS_SEED),tmo_lms,$(LMS_TIMESCALE) $(LMS_PLUSARGS))) \
	  > $(LMS_OUT)/logs/sim_random_start.log 2>&1; \
	echo $$? > $(LMS_OUT)/logs/sim_random_start.rc
	@sh $(LMS_UNIT)/tally.sh $(LMS_OUT)/logs sim sim_nocross vl sim_random_start
