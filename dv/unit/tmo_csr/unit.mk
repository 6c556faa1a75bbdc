CSR_ROOT := $(abspath $(if $(TMO_ROOT),$(TMO_ROOT),.))

ifndef tmo_sim
include $(CSR_ROOT)/tools/tools.mk
endif

CSR_UNIT := $(CSR_ROOT)/dv/unit/tmo_csr
CSR_OUT := $(CSR_ROOT)/build/csr
CSR_LOGS := $(CSR_OUT)/logs
CSR_SEED ?= 1
CSR_BUILDS := 1_1 0_0
CSR_FILES := $(CSR_UNIT)/csr.f
CSR_TB := $(CSR_UNIT)/tb_tmo_csr.sv
CSR_TIMESCALE := --timescale 1ns/1ps
CSR_VERILATOR ?= verilator
# The C++ is built without optimization, because its build takes minutes
# at the default and the run takes seconds either way.
CSR_VL_FLAGS := --binary --assert --timing $(CSR_TIMESCALE) -j 2 --top-module tb_tmo_csr \
  --x-assign unique --x-initial unique -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
CSR_VL_RUN := +verilator+seed+$(CSR_SEED) +verilator+rand+reset+2 +verilator+error+limit+100

TEST_TARGETS += test_unit_csr

.PHONY: test_unit_csr
test_unit_csr:
	@rm -rf $(CSR_LOGS)
	@mkdir -p $(CSR_LOGS)
	@for build in $(CSR_BUILDS); do \
	  cross=$${build%_*}; \
	  adp=$${build#*_}; \
	  echo "tmo_csr: simulator, CROSS_EN=$$cross ADP_EN=$$adp"; \
	  (cd $(CSR_OUT) && $(call tmo_sim,$(CSR_FILES),$(CSR_TB),tb_tmo_csr,$(CSR_SEED),$(CSR_TIMESCALE) -G CROSS_EN=$$cross -G ADP_EN=$$adp)) \
	    > $(CSR_LOGS)/sim_$$build.log 2>&1; \
	  echo $$? > $(CSR_LOGS)/sim_$$build.rc; \
	  echo "tmo_csr: Verilator, CROSS_EN=$$cross ADP_EN=$$adp"; \
	  ($(CSR_VERILATOR) $(CSR_VL_FLAGS) -GCROSS_EN=$$cross -GADP_EN=$$adp $(CSR_UNIT)/waivers.vlt \
	    -F $(CSR_FILES) $(CSR_TB) --Mdir $(CSR_OUT)/vl_$$build -o vsim \
	    > $(CSR_LOGS)/verilate_$$build.txt 2>&1 && \
	    $(CSR_OUT)/vl_$$build/vsim $(CSR_VL_RUN)) > $(CSR_LOGS)/vl_$$build.log 2>&1; \
	  echo $$? > $(CSR_LOGS)/vl_$$build.rc; \
	done
	@echo "tmo_csr: simulator from a random start state, CROSS_EN=1 ADP_EN=1"
	@(cd $(CSR_OUT) && $(call tmo_sim_rand,$(CSR_FILES),$(CSR_TB),tb_tmo_csr,$(CSR_SEED),tmo_csr,$(CSR_TIMESCALE))) \
	  > $(CSR_LOGS)/sim_random_start.log 2>&1; \
	echo $$? > $(CSR_LOGS)/sim_random_start.rc
	@echo "tmo_csr: C register header"
	@python3 $(CSR_UNIT)/regs_match.py $(CSR_ROOT)/rtl/include/tmo_regs.vh \
	  $(CSR_ROOT)/sw/tmo_dpd_regs.h $(CSR_OUT)/regs > $(CSR_LOGS)/regs_header.log 2>&1; \
	echo $$? > $(CSR_LOGS)/regs_header.rc
	@sh $(CSR_UNIT)/tally.sh $(CSR_LOGS)
