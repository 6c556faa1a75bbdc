COV_ROOT       := $(abspath $(if $(TMO_ROOT),$(TMO_ROOT),.))
COV_DIR        := $(COV_ROOT)/dv/coverage
COV_OUT        := $(abspath $(if $(BUILD_DIR),$(BUILD_DIR),$(COV_ROOT)/build))/coverage
COV_JOBS       ?= $(shell nproc)
COV_BUILDS     := full nocross noadp
COV_MIN_LINE   ?= 90
COV_MIN_BRANCH ?= 90

# BUILD FLAGS
# Line coverage triples the C++ compile time of the top-level testbench at
# the optimization of make test, while the runs take a minute in all. The
# coverage builds are therefore compiled without optimization, which costs
# less in compile time than it adds to the runs.
COV_OPT      ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COV_VL_FLAGS := --binary --assert --timing --coverage-line --coverage-user -Wno-fatal
COV_TB_JOBS  ?= 3
COV_UNIT_JOBS ?= 2

# KNOWN FAILURES
# Runs that fail for a listed known issue, as BUILD:TEST for the top level
# and unit:NAME for a unit run. They are left out of the figures, and the
# target says so on every run.
COV_KNOWN_FAIL ?= $(addprefix full:,$(TB_KNOWN_FAIL))

# TOP LEVEL
# The same sources, parameters, seeds and verdict as make test
cov_tb_tests = $(filter-out $(patsubst $(1):%,%,$(filter $(1):%,$(COV_KNOWN_FAIL))),$(2))

COV_TB_TESTS_full    := $(call cov_tb_tests,full,$(TB_TESTS) rand_init)
COV_TB_TESTS_nocross := $(call cov_tb_tests,nocross,$(TB_TESTS_REDUCED))
COV_TB_TESTS_noadp   := $(call cov_tb_tests,noadp,$(TB_TESTS_REDUCED))

COV_TB_RUNS := $(foreach build,$(COV_BUILDS), \
  $(foreach test,$(COV_TB_TESTS_$(build)),$(COV_OUT)/tb/$(build)/$(test).status))

define cov_tb_build_rules
$(COV_OUT)/tb/$(1)/build.rc: cov-force
	@mkdir -p $$(@D)
	@verilator $(COV_VL_FLAGS) $(COV_OPT) -O2 --x-assign unique --x-initial unique -Wno-lint \
	  -Wno-style --build-jobs $(COV_TB_JOBS) --top-module tb_top $(addprefix -G,$(TB_PARAMS_$(1))) \
	  $(addprefix -F ,$(TB_FILELISTS)) $(TB_MODEL) -Mdir $$(@D)/obj > $$(@D)/build.log 2>&1; \
	  echo $$$$? > $$@
	@if [ "$$$$(cat $$@)" != 0 ]; then echo "coverage: the top-level $(1) build failed, log in $$(@D)/build.log"; fi
endef

define cov_tb_run_rules
$(COV_OUT)/tb/$(1)/$(2).status: $(COV_OUT)/tb/$(1)/build.rc
	@rm -f $$(@D)/$(2).dat $$(@D)/$(2).log $$@
	@if [ "$$$$(cat $$<)" = 0 ]; then cd $$(@D) && ./obj/Vtb_top $(TB_VL_RUN) \
	  +verilator+coverage+file+$(2).dat $(call tb_plusargs,$(2)) $(TB_VL_RAND_$(2)) \
	  > $(2).log 2>&1; echo $$$$? > $(2).rc; \
	  else echo "the Verilator build failed" > $$(@D)/$(2).log; echo 1 > $$(@D)/$(2).rc; fi
	@$$(call tb_verdict,$$(@D)/$(2),coverage top $(1) $(2))
endef

$(foreach build,$(COV_BUILDS),$(eval $(call cov_tb_build_rules,$(build))))
$(foreach build,$(COV_BUILDS),$(foreach test,$(COV_TB_TESTS_$(build)), \
  $(eval $(call cov_tb_run_rules,$(build),$(test)))))

# UNITS
# A run is NAME:BUILDS, with the builds whose parameters it uses. Its entry
# COV_UNIT_NAME holds the top module, the Verilator arguments and the plusargs,
# separated by bars, from the variables of the unit's own fragment.
COV_UNIT_RUNS := lms:full lms_nocross:nocross lms_core:full lms_core_nocross:nocross \
  aln:full,nocross in:full,nocross,noadp cap:full,nocross csr_full:full csr_nocross:nocross \
  csr_noadp:noadp csr_satcnt:full,nocross,noadp

COV_CSR_ARGS := $(CSR_TIMESCALE) $(CSR_UNIT)/waivers.vlt -F $(CSR_FILES) $(CSR_TB) \
  --x-assign unique --x-initial unique

COV_UNIT_in               := tb_tmo_in|$(IN_TIMESCALE) -F $(IN_FILES) -Wno-WIDTH|$(IN_PLUSARGS)
COV_UNIT_csr_full         := tb_tmo_csr|$(COV_CSR_ARGS) -GCROSS_EN=1 -GADP_EN=1|$(CSR_VL_RUN)
COV_UNIT_csr_nocross      := tb_tmo_csr|$(COV_CSR_ARGS) -GCROSS_EN=0 -GADP_EN=1|$(CSR_VL_RUN)
COV_UNIT_csr_noadp        := tb_tmo_csr|$(COV_CSR_ARGS) -GCROSS_EN=1 -GADP_EN=0|$(CSR_VL_RUN)
COV_UNIT_csr_satcnt       := tb_tmo_csr_satcnt|--timescale 1ns/1ps $(COV_ROOT)/rtl/tmo_csr_satcnt.v \
  $(COV_ROOT)/dv/unit/tmo_csr/tb_tmo_csr_satcnt.sv|+seed=1
COV_UNIT_cap              := tb_tmo_cap|$(CAP_TIMESCALE) -F $(CAP_FILES) -Wno-WIDTH|$(CAP_PLUSARGS)
COV_UNIT_aln              := tb_tmo_aln|$(ALN_TIMESCALE) -F $(ALN_FILES) $(ALN_REF) \
  -Wno-WIDTH|$(ALN_PLUSARGS)
COV_UNIT_lms              := tb_tmo_lms|$(LMS_TIMESCALE) -F $(LMS_FILES) -Wno-WIDTH|$(LMS_PLUSARGS)
COV_UNIT_lms_nocross      := tb_tmo_lms_nocross|$(LMS_TIMESCALE) -F $(LMS_FILES) \
  -Wno-WIDTH|$(LMS_PLUSARGS)
COV_UNIT_lms_core         := tb_tmo_lms_core|$(LMSC_TIMESCALE) -F $(LMSC_FILES) $(LMSC_CPP) \
  -GCROSS_EN=1 -Wno-WIDTH|$(LMSC_PLUSARGS)
COV_UNIT_lms_core_nocross := tb_tmo_lms_core|$(LMSC_TIMESCALE) -F $(LMSC_FILES) $(LMSC_CPP) \
  -GCROSS_EN=0 -Wno-WIDTH|$(LMSC_PLUSARGS)

cov_empty :=
cov_space := $(cov_empty) $(cov_empty)
cov_comma := ,

cov_unit_name = $(firstword $(subst :, ,$(1)))
cov_unit_builds = $(subst $(cov_comma), ,$(word 2,$(subst :, ,$(1))))
cov_field = $(subst @, ,$(word $(2),$(subst |, ,$(subst $(cov_space),@,$(strip $(COV_UNIT_$(1)))))))

# PASS needs exit code 0 and a last "N passed, 0 failed" line with N above 0
cov_unit_verdict = if [ "$$(cat $(1).rc)" = 0 ] && grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1).log \
  | tail -n 1 | grep -q -E '^[1-9][0-9]* passed, 0 failed$$'; then result=PASS; else result=FAIL; fi; \
  echo $$result > $(1).status; echo "$$result coverage unit $(2)"

define cov_unit_rules
$(COV_OUT)/unit/$(1)/$(1).status: cov-force
	@mkdir -p $$(@D)
	@rm -f $$(@D)/$(1).dat $$(@D)/$(1).log $$@
	@verilator $(COV_VL_FLAGS) $(COV_OPT) --build-jobs $(COV_UNIT_JOBS) $(call cov_field,$(1),2) \
	  --top-module $(call cov_field,$(1),1) --Mdir $$(@D)/obj -o vsim > $$(@D)/build.log 2>&1; \
	  echo $$$$? > $$(@D)/build.rc
	@if [ "$$$$(cat $$(@D)/build.rc)" = 0 ]; then cd $$(@D) && ./obj/vsim \
	  +verilator+coverage+file+$(1).dat $(call cov_field,$(1),3) > $(1).log 2>&1; echo $$$$? > $(1).rc; \
	  else echo "the Verilator build failed, log in $$(@D)/build.log" > $$(@D)/$(1).log; \
	  echo 1 > $$(@D)/$(1).rc; fi
	@$$(call cov_unit_verdict,$$(@D)/$(1),$(1))
endef

COV_UNIT_RUNS   := $(foreach run,$(COV_UNIT_RUNS), \
  $(if $(filter unit:$(call cov_unit_name,$(run)),$(COV_KNOWN_FAIL)),,$(run)))
COV_UNIT_NAMES  := $(foreach run,$(COV_UNIT_RUNS),$(call cov_unit_name,$(run)))
COV_UNIT_STATUS := $(foreach name,$(COV_UNIT_NAMES),$(COV_OUT)/unit/$(name)/$(name).status)

$(foreach name,$(COV_UNIT_NAMES),$(eval $(call cov_unit_rules,$(name))))

# REPORT
cov_unit_args = $(foreach run,$(COV_UNIT_RUNS),$(foreach build,$(call cov_unit_builds,$(run)), \
  --run $(build):unit:$(call cov_unit_name,$(run)):$(COV_OUT)/unit/$(call \
    cov_unit_name,$(run))/$(call cov_unit_name,$(run))))
cov_tb_args = $(foreach build,$(COV_BUILDS),$(foreach test,$(COV_TB_TESTS_$(build)), \
  --run $(build):top:$(test):$(COV_OUT)/tb/$(build)/$(test)))
COV_PLAN_LOGS = $(foreach test,$(COV_TB_TESTS_full),$(COV_OUT)/tb/full/$(test).log)

.PHONY: coverage coverage-report cov-runs cov-force
cov-force:

# Make starts prerequisites in the order given. The tmo_lms_core runs are the
# longest chains, a build and a run of minutes each, so they go first, then
# the top-level builds that the most runs wait on.
COV_UNIT_FIRST  := lms_core lms_core_nocross
COV_FIRST       := $(foreach name,$(filter $(COV_UNIT_FIRST),$(COV_UNIT_NAMES)), \
  $(COV_OUT)/unit/$(name)/$(name).status)

cov-runs: $(COV_FIRST) $(foreach build,$(COV_BUILDS),$(COV_OUT)/tb/$(build)/build.rc) \
  $(filter-out $(COV_FIRST),$(COV_UNIT_STATUS)) $(COV_TB_RUNS)

cov_report = status=0; \
  python3 $(COV_DIR)/cov_report.py --root $(COV_ROOT) --out $(COV_OUT) \
    --exclusions $(COV_DIR)/exclusions.txt --builds "$(COV_BUILDS)" \
    --min-line $(COV_MIN_LINE) --min-branch $(COV_MIN_BRANCH) \
    $(cov_tb_args) $(cov_unit_args) || status=1; \
  python3 $(COV_DIR)/cover_points.py --plan $(COV_ROOT)/doc/test_plan.rst --out $(COV_OUT) \
    $(COV_PLAN_LOGS) || status=1

# Builds stay in place between runs, since Verilator skips a build whose
# sources did not change. Every result is removed first.
coverage:
	@start=$$(date +%s); \
	rm -f $(COV_OUT)/*.txt; \
	if [ -n "$(strip $(COV_KNOWN_FAIL))" ]; then \
	  echo "coverage: left out as known failures: $(strip $(COV_KNOWN_FAIL))"; fi; \
	$(MAKE) --no-print-directory -k -j $(COV_JOBS) cov-runs || true; \
	echo "coverage: builds and runs took $$(( $$(date +%s) - start )) s"; \
	$(cov_report); \
	echo "coverage: took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# The report alone, from the results of the last make coverage, after a
# change of the exclusions or the test plan
coverage-report:
	@$(cov_report); exit $$status
