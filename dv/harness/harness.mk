# Paths come from the top Makefile when it includes this file. Used alone
# (make -f dv/harness/harness.mk), it must run from the repository root.

TMO_ROOT     ?= $(CURDIR)
RTL_DIR      ?= $(TMO_ROOT)/rtl
RTL_FILELIST ?= $(RTL_DIR)/tmo_dpd.f
BUILD_DIR    ?= $(TMO_ROOT)/build

HARNESS_SRC   := $(TMO_ROOT)/dv/harness
HARNESS_BUILD := $(BUILD_DIR)/harness
MODEL_SRC     := $(TMO_ROOT)/dv/model
PY_SRC        := $(TMO_ROOT)/dv/py
CASE_SRC      := $(TMO_ROOT)/dv/tests/cases

MODEL_SOURCES := $(addprefix $(MODEL_SRC)/,tmo_model.cpp tmo_block_model.cpp tmo_datapath.cpp \
  tmo_swapq.cpp tmo_dmodel.cpp tmo_div_model.cpp tmo_cap_model.cpp tmo_aln_model.cpp tmo_lms_model.cpp \
  tmo_adp_model.cpp)
MODEL_HEADERS := $(wildcard $(MODEL_SRC)/*.h)

# The file list alone names the design, with paths relative to itself.
RTL_LIST_DIR   = $(dir $(RTL_FILELIST))
RTL_INPUTS     = $(RTL_FILELIST) $(addprefix $(RTL_LIST_DIR),$(filter %.v,$(shell cat $(RTL_FILELIST)))) \
  $(wildcard $(RTL_LIST_DIR)include/*.vh)

HARNESS_CASES  := $(sort $(wildcard $(CASE_SRC)/nmse_*.case))
HARNESS_NAMES  := $(notdir $(HARNESS_CASES:.case=))
HARNESS_INPUTS := $(addprefix $(HARNESS_BUILD)/,$(addsuffix .s16,$(HARNESS_NAMES)))
HARNESS_CROSS  := 0 1
HARNESS_EXES   := $(foreach c,$(HARNESS_CROSS),$(HARNESS_BUILD)/cross$(c)/tmo_harness)
HARNESS_JOBS   ?= $(shell nproc)
HARNESS_VFLAGS ?=

CXX_FLAGS_HARNESS := -O2 -std=c++17

# The register header of sw/ once it exists, else a copy of the offsets made
# from tmo_regs.vh inside the build folder.
REGS_HEADER := $(wildcard $(TMO_ROOT)/sw/tmo_dpd_regs.h)
ifeq ($(REGS_HEADER),)
REGS_INCLUDE := $(HARNESS_BUILD)/include
REGS_HEADER  := $(REGS_INCLUDE)/tmo_dpd_regs.h
else
REGS_INCLUDE := $(TMO_ROOT)/sw
endif

.PHONY: harness-build model-test nmse

TEST_TARGETS += model-test nmse

$(HARNESS_BUILD)/include/tmo_dpd_regs.h: $(RTL_DIR)/include/tmo_regs.vh
	@mkdir -p $(dir $@)
	{ echo '#ifndef TMO_DPD_REGS_H'; echo '#define TMO_DPD_REGS_H'; \
	  sed -n "s/^localparam \[11:0\] *\(TMO_REG_[A-Z0-9_]*\) *= *12'h\([0-9A-Fa-f]*\);.*/#define \1 0x\2u/p" $<; \
	  echo '#endif'; } > $@

# MODEL SELF-TESTS
MODEL_TESTS := $(addprefix $(HARNESS_BUILD)/model/,test_model test_adp_model)

$(MODEL_TESTS): $(HARNESS_BUILD)/model/%: $(MODEL_SRC)/%.cpp $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(CXX_FLAGS_HARNESS) -Wall -Wextra -I$(MODEL_SRC) -o $@ $(MODEL_SRC)/$*.cpp $(MODEL_SOURCES)

model-test: $(MODEL_TESTS)
	@for t in $(MODEL_TESTS); do $$t || exit 1; done

# VERILATOR BUILDS, one for each CROSS_EN
$(HARNESS_BUILD)/cross%/tmo_harness: $(HARNESS_SRC)/tmo_harness.cpp $(MODEL_SOURCES) $(MODEL_HEADERS) \
    $(REGS_HEADER) $(RTL_INPUTS)
	@mkdir -p $(dir $@)
	verilator --cc --exe --build -j $(HARNESS_JOBS) --top-module tmo_dpd --Mdir $(dir $@) \
	  -F $(RTL_FILELIST) -GCROSS_EN=$* -GADP_EN=1 \
	  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique $(HARNESS_VFLAGS) \
	  -CFLAGS "$(CXX_FLAGS_HARNESS) -I$(MODEL_SRC) -I$(REGS_INCLUDE)" -MAKEFLAGS "OPT_FAST=-O2" \
	  -o tmo_harness $(HARNESS_SRC)/tmo_harness.cpp $(MODEL_SOURCES) > $(dir $@)build.log 2>&1 \
	  || { tail -n 40 $(dir $@)build.log; echo "harness: the CROSS_EN=$* build failed"; exit 1; }

harness-build: $(HARNESS_EXES)

# OFDM INPUTS
$(HARNESS_BUILD)/%.s16: $(CASE_SRC)/%.case $(PY_SRC)/ofdm.py
	@mkdir -p $(dir $@)
	python3 $(PY_SRC)/ofdm.py --case $< --out $@

# NMSE CASES
# Every case runs, and the last line counts them.
nmse: $(HARNESS_EXES) $(HARNESS_INPUTS)
	@pass=0; fail=0; \
	for name in $(HARNESS_NAMES); do \
	  case_file=$(CASE_SRC)/$$name.case; \
	  cross=$$(awk '$$1 == "cross" {print $$2}' $$case_file); \
	  if $(HARNESS_BUILD)/cross$${cross:-1}/tmo_harness --case $$case_file \
	       --input $(HARNESS_BUILD)/$$name.s16 --outdir $(HARNESS_BUILD); \
	  then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0 && test $$pass -gt 0

# CLOSED LOOP AND DELAY SWEEP
# The loop harness runs the block with a behavioural amplifier and an
# observation receiver around it. The DUT is the Verilator build (rtl) or the
# bit-true model alone (model), chosen with LOOP_DUT.
LOOP_BUILD   := $(BUILD_DIR)/loop
LOOP_SOURCES := $(addprefix $(HARNESS_SRC)/,tmo_loop.cpp tmo_pa.cpp tmo_obs.cpp)
LOOP_HEADERS := $(addprefix $(HARNESS_SRC)/,tmo_pa.h tmo_obs.h)
LOOP_DUT     ?= rtl
LOOP_FLAGS   ?=
ADAPT_BLOCKS ?= 20
ADAPT_CASES  := adapt_1c adapt_4c
DELAY_CASES  := delay_1c delay_4c

.PHONY: loop-build loop-self-test adapt adapt-short delay closed-loop longrun longrun-steady longrun-rtl longrun-replay \
  longrun-ideal

# About a minute each on the RTL, both carrier layouts side by side. The two
# share one Verilator build, so the test run takes them in one make, one
# after the other.
TEST_TARGETS += closed-loop

closed-loop:
	$(MAKE) --no-print-directory adapt
	$(MAKE) --no-print-directory delay

$(LOOP_BUILD)/model/tmo_loop: $(LOOP_SOURCES) $(LOOP_HEADERS) $(MODEL_SOURCES) $(MODEL_HEADERS) $(REGS_HEADER)
	@mkdir -p $(dir $@)
	$(CXX) $(CXX_FLAGS_HARNESS) -Wall -Wextra -I$(MODEL_SRC) -I$(REGS_INCLUDE) -I$(HARNESS_SRC) -o $@ \
	  $(LOOP_SOURCES) $(MODEL_SOURCES)

$(LOOP_BUILD)/rtl/tmo_loop: $(LOOP_SOURCES) $(LOOP_HEADERS) $(HARNESS_SRC)/tmo_loop.vlt $(MODEL_SOURCES) \
    $(MODEL_HEADERS) $(REGS_HEADER) $(RTL_INPUTS)
	@mkdir -p $(dir $@)
	verilator --cc --exe --build --vpi -j $(HARNESS_JOBS) --top-module tmo_dpd --Mdir $(dir $@) \
	  $(HARNESS_SRC)/tmo_loop.vlt -F $(RTL_FILELIST) -GCROSS_EN=1 -GADP_EN=1 \
	  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique $(HARNESS_VFLAGS) \
	  -CFLAGS "$(CXX_FLAGS_HARNESS) -DTMO_LOOP_RTL -I$(MODEL_SRC) -I$(REGS_INCLUDE) -I$(HARNESS_SRC)" \
	  -MAKEFLAGS "OPT_FAST=-O2" -o tmo_loop $(LOOP_SOURCES) $(MODEL_SOURCES) > $(dir $@)build.log 2>&1 \
	  || { tail -n 40 $(dir $@)build.log; echo "loop: the Verilator build failed"; exit 1; }

loop-build: $(LOOP_BUILD)/model/tmo_loop $(LOOP_BUILD)/rtl/tmo_loop

$(LOOP_BUILD)/%.s16: $(CASE_SRC)/%.case $(PY_SRC)/ofdm.py
	@mkdir -p $(dir $@)
	python3 $(PY_SRC)/ofdm.py --case $< --out $@

loop-self-test: $(LOOP_BUILD)/model/tmo_loop
	$< --self-test

# Both carrier layouts run side by side, and the last line counts them.
adapt: $(LOOP_BUILD)/$(LOOP_DUT)/tmo_loop $(LOOP_BUILD)/model/tmo_loop $(ADAPT_CASES:%=$(LOOP_BUILD)/%.s16)
	$(LOOP_BUILD)/model/tmo_loop --self-test
	python3 $(PY_SRC)/loop_run.py --exe $(LOOP_BUILD)/$(LOOP_DUT)/tmo_loop --dut $(LOOP_DUT) \
	  --build $(LOOP_BUILD) --case-dir $(CASE_SRC) --blocks $(ADAPT_BLOCKS) $(LOOP_FLAGS) $(ADAPT_CASES)

# Three blocks with weaker targets, for a quick check of the whole loop.
adapt-short: $(LOOP_BUILD)/$(LOOP_DUT)/tmo_loop $(ADAPT_CASES:%=$(LOOP_BUILD)/%.s16)
	python3 $(PY_SRC)/loop_run.py --exe $(LOOP_BUILD)/$(LOOP_DUT)/tmo_loop --dut $(LOOP_DUT) \
	  --build $(LOOP_BUILD) --case-dir $(CASE_SRC) --blocks 3 --nmse-max -35 --acpr-gain 10 --tag short \
	  $(LOOP_FLAGS) $(ADAPT_CASES)

delay: $(LOOP_BUILD)/$(LOOP_DUT)/tmo_loop $(DELAY_CASES:%=$(LOOP_BUILD)/%.s16)
	python3 $(PY_SRC)/loop_run.py --exe $(LOOP_BUILD)/$(LOOP_DUT)/tmo_loop --dut $(LOOP_DUT) \
	  --build $(LOOP_BUILD) --case-dir $(CASE_SRC) $(LOOP_FLAGS) $(DELAY_CASES)

# LONG RUNS, outside CI
# 500 blocks from zero coefficients on the bit-true model, with the amplifier
# drifting and one observation gain step, both carrier layouts side by side.
# Every block from the 21st on must meet both targets and COEF_NORM must not
# rise over the second half. Ten to twenty minutes, depending on the load.
LONGRUN_CASES        := longrun_1c longrun_4c
LONGRUN_STEADY_CASES := longrun_steady_1c longrun_steady_4c
LONGRUN_RTL_CASES    := longrun_rtl_1c longrun_rtl_4c
LONGRUN_FLAGS        := --every-from 21 --drop-windows

longrun: $(LOOP_BUILD)/model/tmo_loop $(LONGRUN_CASES:%=$(LOOP_BUILD)/%.s16)
	python3 $(PY_SRC)/loop_run.py --exe $(LOOP_BUILD)/model/tmo_loop --dut model \
	  --build $(LOOP_BUILD) --case-dir $(CASE_SRC) --print-every 25 $(LONGRUN_FLAGS) $(LOOP_FLAGS) $(LONGRUN_CASES)

# The same without the amplifier drift, to tell the engine's own trend from
# the amplifier's.
longrun-steady: $(LOOP_BUILD)/model/tmo_loop $(LONGRUN_STEADY_CASES:%=$(LOOP_BUILD)/%.s16)
	python3 $(PY_SRC)/loop_run.py --exe $(LOOP_BUILD)/model/tmo_loop --dut model \
	  --build $(LOOP_BUILD) --case-dir $(CASE_SRC) --print-every 25 $(LONGRUN_FLAGS) $(LOOP_FLAGS) \
	  $(LONGRUN_STEADY_CASES)

# The same over 100 blocks with the Verilator build in lockstep with the
# model, which compares every output sample and every block's results.
longrun-rtl: $(LOOP_BUILD)/rtl/tmo_loop $(LONGRUN_RTL_CASES:%=$(LOOP_BUILD)/%.s16)
	python3 $(PY_SRC)/loop_run.py --exe $(LOOP_BUILD)/rtl/tmo_loop --dut rtl \
	  --build $(LOOP_BUILD) --case-dir $(CASE_SRC) --print-every 10 $(LONGRUN_FLAGS) $(LOOP_FLAGS) $(LONGRUN_RTL_CASES)

# The cases of longrun-rtl on the model alone, on the timing that the last
# make longrun-rtl wrote, which must give the design's blocks word for word.
# A few minutes.
longrun-replay: $(LOOP_BUILD)/model/tmo_loop $(LONGRUN_RTL_CASES:%=$(LOOP_BUILD)/%.s16)
	python3 $(PY_SRC)/loop_run.py --exe $(LOOP_BUILD)/model/tmo_loop --dut model --replay \
	  --build $(LOOP_BUILD) --case-dir $(CASE_SRC) --print-every 10 $(LONGRUN_FLAGS) $(LOOP_FLAGS) $(LONGRUN_RTL_CASES)

# The least-squares predistorter of the same basis on the drifting amplifier,
# plain and with three ridges, beside the coefficients of the last make
# longrun. A few minutes for the two cases.
longrun-ideal: $(LONGRUN_CASES:%=$(LOOP_BUILD)/%.s16)
	@for name in $(LONGRUN_CASES); do \
	  python3 $(HARNESS_SRC)/ideal_dpd.py --case $(CASE_SRC)/$$name.case --input $(LOOP_BUILD)/$$name.s16 \
	    --rundir $(LOOP_BUILD)/$$name-model || exit 1; \
	done
