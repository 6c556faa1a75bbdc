TMO_ROOT := $(CURDIR)

RTL_DIR      ?= $(TMO_ROOT)/rtl
RTL_FILELIST ?= $(RTL_DIR)/tmo_dpd.f
BUILD_DIR    ?= $(TMO_ROOT)/build
TOP          := tmo_dpd

# Test fragments append their targets here.
TEST_TARGETS :=
TEST_JOBS    ?= $(shell nproc)

# Units whose own tests pass and whose mutants are all killed, proved
# equivalent or waived (dv/mutants/waived.tsv). tmo_out, tmo_cap, tmo_div and
# tmo_adp drew no row.
MUTANT_UNITS := tmo_in tmo_bfg tmo_cnv tmo_csr tmo_aln tmo_lms tmo_lms_core

.DEFAULT_GOAL := help

include tools/tools.mk
include syn/asap7.mk
include syn/pnr.mk
include dv/tb/tb.mk
include dv/harness/harness.mk
include $(wildcard dv/unit/*/unit.mk)
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include dv/gls/gls.mk

# BUILDS
BUILDS               := full nocross noadp
BUILD_PARAMS_full    := CROSS_EN=1 ADP_EN=1
BUILD_PARAMS_nocross := CROSS_EN=0 ADP_EN=1
BUILD_PARAMS_noadp   := CROSS_EN=1 ADP_EN=0

LINT_DIR     := $(TMO_ROOT)/rtl/lint
RTL_SOURCES   = $(wildcard $(RTL_DIR)/*.v)

VERILATOR_TARGETS := $(addprefix lint-verilator-,$(BUILDS))
SLANG_TARGETS     := $(addprefix lint-slang-,$(BUILDS))
ELAB_TARGETS      := $(addprefix elab-,$(BUILDS))

.PHONY: help lint lint-verilator lint-slang lint-slang-tb lint-verible format-check test elab synth synth-unit \
  mutants check-tools clean $(VERILATOR_TARGETS) $(SLANG_TARGETS) $(ELAB_TARGETS)

help:
	@echo "make lint          Verilator -Wall and slang on every build, Verible lint and format"
	@echo "make test          every test target: $(or $(strip $(TEST_TARGETS)),none defined)"
	@echo "make elab          synthesis lint of every build: no latch, loop, undriven or multiply driven net"
	@echo "make synth         synthesis of the full build at the slow corner, into build/synth"
	@echo "make synth-unit    synthesis of SYNTH_UNIT ($(SYNTH_UNIT)) on its own, into build/synth/unit_<name>"
	@echo "make pnr           synthesis, layout, timing and equivalence of each unit in PNR_UNITS, into build/pnr"
	@echo "make gls           the synthesized netlist in the simulator: start from X, latency and random, into build/gls"
	@echo "make nmse          NMSE of the datapath against the double-precision model"
	@echo "make mutants       mutants of the units in MUTANT_UNITS: $(or $(strip $(MUTANT_UNITS)),none)"
	@echo "make formal        the SymbiYosys proofs of dv/formal/proofs.tsv"
	@echo "make coverage      line and branch coverage of rtl/ on every build, and the test plan's cover points"
	@echo "make adapt         the closed loop with the RTL, 20 blocks, one and four carriers"
	@echo "make delay         the delay sweep of the closed loop, 0 to 255.5 samples"
	@echo "make longrun       500 blocks of continuous adaptation on the model, with amplifier drift"
	@echo "make longrun-steady the same without amplifier drift"
	@echo "make longrun-rtl   100 blocks with the RTL in lockstep with the model"
	@echo "make longrun-ideal least-squares predistorters of the drifting amplifier beside make longrun's"
	@echo "make mutant_tb_T   one test T of the top-level testbench in the simulator, for a mutant row"
	@echo "make mutant_unit_U one run of a unit testbench in the simulator, for a mutant row"
	@echo "make format-check  Verible format check of rtl/*.v (part of lint)"
	@echo "make check-tools   the tools that CI needs are on PATH"
	@echo "make clean         remove build/"
	@echo "Builds: full ($(BUILD_PARAMS_full)), nocross ($(BUILD_PARAMS_nocross)), noadp ($(BUILD_PARAMS_noadp))"

# LINT
lint: lint-verilator lint-slang lint-slang-tb lint-verible format-check

lint-verilator: $(VERILATOR_TARGETS)

$(VERILATOR_TARGETS): lint-verilator-%:
	verilator --lint-only -Wall --Mdir $(BUILD_DIR)/lint/$* --top-module $(TOP) \
	  $(LINT_DIR)/verilator.vlt \
	  -F $(RTL_FILELIST) $(addprefix -G,$(BUILD_PARAMS_$*))
	@echo "lint: Verilator clean on the $* build"

lint-slang: $(SLANG_TARGETS)

$(SLANG_TARGETS): lint-slang-%:
	slang --quiet --top $(TOP) -F $(LINT_DIR)/slang.f -F $(RTL_FILELIST) \
	  $(addprefix -G ,$(BUILD_PARAMS_$*))
	@echo "lint: slang clean on the $* build"

# The testbench with its bound checkers, on the full build's defaults
lint-slang-tb:
	slang --quiet --top tb_top -F $(RTL_FILELIST) -F $(TMO_ROOT)/dv/tb/tb.f
	@echo "lint: slang clean on the testbench"

lint-verible:
	verible-verilog-lint --rules_config $(LINT_DIR)/verible.rules $(RTL_SOURCES)
	@echo "lint: Verible clean on $(words $(RTL_SOURCES)) files"

format-check:
	@status=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 \
	    || { echo "format: $$file differs from verible-verilog-format"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "format: $(words $(RTL_SOURCES)) files clean"; fi; \
	exit $$status

# TESTS
# Each target runs in a make of its own, so one failure does not stop the rest.
# The longest targets start first, so that none of them is left to run alone
# at the end. Their order comes from the seconds in build/test/results.txt.
TEST_FIRST   := test_tb test_unit_lms_core nmse closed-loop test_unit_aln
TEST_ORDERED  = $(filter $(TEST_FIRST),$(TEST_TARGETS)) $(filter-out $(TEST_FIRST),$(TEST_TARGETS))

test:
	@if [ -z "$(strip $(TEST_TARGETS))" ]; then \
	  echo "test: no test targets are defined"; exit 1; fi
	@mkdir -p $(BUILD_DIR)/test
	@rm -f $(BUILD_DIR)/test/results.txt
	@printf '%s\n' $(TEST_ORDERED) | xargs -P $(TEST_JOBS) -I {} \
	  $(MAKE) --no-print-directory test-one TEST_ONE={}
	@for name in $$(awk '$$1 == "FAIL" {print $$2}' $(BUILD_DIR)/test/results.txt); do \
	  echo "---- $$name, last lines of $(BUILD_DIR)/test/$$name.log"; \
	  tail -n 25 $(BUILD_DIR)/test/$$name.log; \
	done
	@passed=$$(grep -c '^PASS' $(BUILD_DIR)/test/results.txt); \
	failed=$$(grep -c '^FAIL' $(BUILD_DIR)/test/results.txt); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -eq $(words $(TEST_TARGETS))

# One target of make test, with its wall time and the CPU time of everything
# it started. The shell's times must go to a file, because a pipe or a
# command substitution runs it in a child that has no children of its own.
.PHONY: test-one
test-one:
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $(TEST_ONE) > $(BUILD_DIR)/test/$(TEST_ONE).log 2>&1; \
	then result=PASS; else result=FAIL; fi; \
	times > $(BUILD_DIR)/test/$(TEST_ONE).times; \
	cpu=$$(awk 'END { for (i = 1; i <= 2; i++) { split($$i, t, "m"); sum += t[1] * 60 + t[2] } \
	  printf "%.0f", sum }' $(BUILD_DIR)/test/$(TEST_ONE).times); \
	echo "$$result $(TEST_ONE) ($$(( $$(date +%s) - start )) s, $${cpu:-unknown} CPU s)" \
	  | tee -a $(BUILD_DIR)/test/results.txt

# SYNTHESIS LINT
elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@$(call tmo_elab,$(RTL_FILELIST),$(TOP),$(BUILD_PARAMS_$*),$(BUILD_DIR)/elab/$*.log)
	@echo "elab: the $* build is clean"

# SYNTHESIS
SYNTH_BUILD ?= full

SYNTH_UNITS ?= tmo_in tmo_bfg tmo_cnv tmo_out tmo_csr tmo_cap tmo_aln tmo_lms tmo_div
SYNTH_DIR   := $(BUILD_DIR)/synth

# The flat build gives the netlist and its figures. Keeping the units apart
# costs area and slack, so a second build does that only for the unit table.
synth:
	@$(call tmo_synth,$(RTL_FILELIST),$(TOP),$(BUILD_PARAMS_$(SYNTH_BUILD)),$(SYNTH_DIR),)
	@$(call tmo_synth,$(RTL_FILELIST),$(TOP),$(BUILD_PARAMS_$(SYNTH_BUILD)),$(SYNTH_DIR)/units,$(SYNTH_UNITS)) > /dev/null
	@{ echo; echo "per unit, from a second build with the units kept apart ($(SYNTH_DIR)/units):"; \
	  sed -n -E '/^(cells|area) /p; /^module/,/^$$/p' $(SYNTH_DIR)/units/summary.txt; } \
	  | tee -a $(SYNTH_DIR)/summary.txt

# One unit as the top, against the same constraints. Its ports then get the
# port budgets of the SDC, a third of the period on each side, although in
# the design most of them meet registers of the neighbouring units.
SYNTH_UNIT                ?= tmo_cnv
SYNTH_UNIT_PARAMS_tmo_cnv := CROSS_EN=1
SYNTH_UNIT_PARAMS_tmo_bfg := LANES=2 CROSS_EN=1

synth-unit:
	@$(call tmo_synth,$(RTL_FILELIST),$(SYNTH_UNIT),$(SYNTH_UNIT_PARAMS_$(SYNTH_UNIT)),$(SYNTH_DIR)/unit_$(SYNTH_UNIT),)

# MUTANTS
# Half the cores, because each simulator run takes two threads.
MUTANT_TIMEOUT ?= 600
MUTANT_JOBS    ?= $(shell cores=$$(nproc); echo $$(( cores > 3 ? cores / 2 : 1 )))

# An equivalence proof has a limit of its own, about six times the slowest of
# two runs of each proof alone on one core (159 s, on a machine loaded far
# past its cores). At that load a proof once took 760 s of wall time for
# 250 s of its own, so the limit leaves room for a busy CI machine. A proof
# that runs out of time or gives no answer fails the run.
MUTANT_PROOF_TIMEOUT ?= 900

mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then \
	  echo "mutants: no unit is listed in MUTANT_UNITS, so none can run"; exit 1; fi
	python3 dv/mutants/run_mutants.py --root $(TMO_ROOT) --units "$(MUTANT_UNITS)" \
	  --timeout $(MUTANT_TIMEOUT) --proof-timeout $(MUTANT_PROOF_TIMEOUT) --jobs $(MUTANT_JOBS)

check-tools:
	@$(tmo_check_tools)

clean:
	rm -rf $(BUILD_DIR)
