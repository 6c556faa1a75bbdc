MUTANT_TEST_DIR  := $(BUILD_DIR)/mutant_tests
MUTANT_LOG_LIMIT ?= 20480
MUTANT_UNIT_PASS  = ^[0-9]+ passed, 0 failed$$

# $(call mutant_run,NAME,COMMAND)
# Each target makes one run of an existing test in the simulator alone, with
# the commands of its own fragment, and ends with PASS or FAIL. A run that the
# simulator refused to build prints "mutant: no build" instead, which
# run_mutants.py does not count as a kill.
define mutant_run
	@mkdir -p $(MUTANT_TEST_DIR)
	@rm -f $(addprefix $(MUTANT_TEST_DIR)/$(1).,log rc status)
	@cd $(MUTANT_TEST_DIR) && (ulimit -f $(MUTANT_LOG_LIMIT); $(2) $(call tmo_sim_status,$(1).status)) \
	  > $(1).log 2>&1; echo $$? > $(1).rc
	@cd $(MUTANT_TEST_DIR) && if $(call tmo_sim_refused,$(1).status); then \
	  echo "mutant: no build, log in $(MUTANT_TEST_DIR)/$(1).log"; tail -n 10 $(1).log; exit 1; fi
endef

# $(call mutant_verdict,NAME,PATTERN): exit status 0 and a line that matches
define mutant_verdict
	@cd $(MUTANT_TEST_DIR) && if [ "$$(cat $(1).rc)" = 0 ] && grep -qE '$(2)' $(1).log; then \
	  echo "PASS $(1)"; \
	else \
	  echo "FAIL $(1) (exit status $$(cat $(1).rc), log in $(MUTANT_TEST_DIR)/$(1).log)"; \
	  grep -m 5 -E 'FAIL|[Ee]rror|watchdog' $(1).log; exit 1; \
	fi
endef

# TOP-LEVEL TESTBENCH
# One named test on the full build.
MUTANT_TB_TARGETS := $(addprefix mutant_tb_,$(TB_TESTS) rand_init)

.PHONY: $(MUTANT_TB_TARGETS)
$(MUTANT_TB_TARGETS): mutant_tb_%:
	$(call mutant_run,tb_$*,$(call tb_sim_cmd,full,$*))
	$(call mutant_verdict,tb_$*,result=PASS)

# UNIT TESTBENCHES
.PHONY: mutant_unit_in mutant_unit_in_random_start mutant_unit_csr mutant_unit_csr_random_start
.PHONY: mutant_unit_aln mutant_unit_lms mutant_unit_lms_core mutant_unit_lms_core_random_start

mutant_unit_in:
	$(call mutant_run,unit_in,$(call tmo_sim,$(IN_FILES),,tb_tmo_in,$(IN_SEED),$(IN_TIMESCALE) $(IN_PLUSARGS)))
	$(call mutant_verdict,unit_in,$(MUTANT_UNIT_PASS))

mutant_unit_in_random_start:
	$(call mutant_run,unit_in_random_start,$(call tmo_sim_rand,$(IN_FILES),,tb_tmo_in,$(IN_SEED),tmo_in,$(IN_TIMESCALE) $(IN_PLUSARGS)))
	$(call mutant_verdict,unit_in_random_start,$(MUTANT_UNIT_PASS))

mutant_unit_csr:
	$(call mutant_run,unit_csr,$(call tmo_sim,$(CSR_FILES),$(CSR_TB),tb_tmo_csr,$(CSR_SEED),$(CSR_TIMESCALE) -G CROSS_EN=1 -G ADP_EN=1))
	$(call mutant_verdict,unit_csr,$(MUTANT_UNIT_PASS))

mutant_unit_csr_random_start:
	$(call mutant_run,unit_csr_random_start,$(call tmo_sim_rand,$(CSR_FILES),$(CSR_TB),tb_tmo_csr,$(CSR_SEED),tmo_csr,$(CSR_TIMESCALE)))
	$(call mutant_verdict,unit_csr_random_start,$(MUTANT_UNIT_PASS))

mutant_unit_aln:
	$(call mutant_run,unit_aln,$(call tmo_sim,$(ALN_FILES),$(ALN_REF),tb_tmo_aln,$(ALN_SEED),$(ALN_TIMESCALE) $(ALN_PLUSARGS)))
	$(call mutant_verdict,unit_aln,$(MUTANT_UNIT_PASS))

mutant_unit_lms:
	$(call mutant_run,unit_lms,$(call tmo_sim,$(LMS_FILES),,tb_tmo_lms,$(LMS_SEED),$(LMS_TIMESCALE) $(LMS_PLUSARGS)))
	$(call mutant_verdict,unit_lms,$(MUTANT_UNIT_PASS))

mutant_unit_lms_core:
	$(call mutant_run,unit_lms_core,$(call tmo_sim,$(LMSC_FILES),$(LMSC_CPP),tb_tmo_lms_core,$(LMSC_SEED),-G CROSS_EN=1 $(LMSC_TIMESCALE) $(LMSC_PLUSARGS)))
	$(call mutant_verdict,unit_lms_core,$(MUTANT_UNIT_PASS))

mutant_unit_lms_core_random_start:
	$(call mutant_run,unit_lms_core_random_start,$(call tmo_sim_rand,$(LMSC_FILES),$(LMSC_CPP),tb_tmo_lms_core,$(LMSC_SEED),tmo_lms_core,$(LMSC_TIMESCALE) $(LMSC_PLUSARGS)))
	$(call mutant_verdict,unit_lms_core_random_start,$(MUTANT_UNIT_PASS))
