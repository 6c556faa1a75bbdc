TB_MAKEFILE := $(abspath $(lastword $(MAKEFILE_LIST)))
TB_ROOT     := $(abspath $(if $(TMO_ROOT),$(TMO_ROOT),$(CURDIR)))
TB_RTL_F    ?= $(abspath $(if $(RTL_FILELIST),$(RTL_FILELIST),$(TB_ROOT)/rtl/tmo_dpd.f))
TB_OUT      ?= $(abspath $(if $(BUILD_DIR),$(BUILD_DIR),$(TB_ROOT)/build))/tb
TB_JOBS     ?= $(shell nproc)

ifeq ($(origin tmo_sim),undefined)
include $(TB_ROOT)/tools/tools.mk
endif

TB_FILELISTS := $(TB_RTL_F) $(TB_ROOT)/dv/tb/tb.f
TB_MODEL     := $(addprefix $(TB_ROOT)/dv/model/, \
  tmo_model.cpp tmo_block_model.cpp tmo_datapath.cpp tmo_swapq.cpp tmo_div_model.cpp \
  tmo_cap_model.cpp tmo_aln_model.cpp tmo_lms_model.cpp tmo_adp_model.cpp)


# TESTS AND BUILDS
TB_TESTS := regs rw_same swap_odd swap_wrap push_order sync_jump sync_reload \
  sync_in_check flush_far order_rule far_push far_order push_syncs sync_gap shadow_write \
  sat_bfg worst_sum sat_cnt cnv_cancel bypass latency txon reset_mid random adp_own adp_txon adp_bypass adp_gap adp_sync \
  adp_zero adp_low
TB_TESTS += adp_err_first adp_revert adp_norm adp_abort adp_fire_edge adp_gain_wr \
  adp_restart adp_reset
TB_TESTS += reset_sat adp_sync_push adp_peak adp_arm_sync adp_passes adp_reason \
  adp_rev_sync
TB_TESTS += adp_sync_end adp_vsat adp_csat adp_gain_q47
TB_TESTS_REDUCED := regs latency random
# Without cross terms the engine writes 35 terms and the cross-term banks are
# not built, so full blocks and the reset of saturating traffic run there too
TB_TESTS_nocross := $(TB_TESTS_REDUCED) adp_gain_wr reset_sat adp_passes
TB_TESTS_nocross += adp_csat
TB_TESTS_noadp   := $(TB_TESTS_REDUCED)

# Tests that fail on a fault the RTL owner has been given. Their runs are
# reported as known failures and do not fail test_tb; one that passes is
# reported too, so that it can leave the list.
TB_KNOWN_FAIL :=
TB_SEED := 1
TB_SEED_random := 11
TB_SEED_rand_init := 5

TB_PARAMS_full    := CROSS_EN=1 ADP_EN=1
TB_PARAMS_nocross := CROSS_EN=0 ADP_EN=1
TB_PARAMS_noadp   := CROSS_EN=1 ADP_EN=0

tb_seed = $(or $(TB_SEED_$(1)),$(TB_SEED))
tb_plusargs = +TEST=$(1) +SEED=$(call tb_seed,$(1))
tb_args = $(addprefix -G,$(TB_PARAMS_$(1))) $(call tb_plusargs,$(2))

TB_RUNS := $(foreach sim,sim vl, \
  $(foreach test,$(TB_TESTS) rand_init,$(TB_OUT)/$(sim)/full/$(test).status) \
  $(foreach build,nocross noadp, \
    $(foreach test,$(TB_TESTS_$(build)),$(TB_OUT)/$(sim)/$(build)/$(test).status)))

# VERILATOR
# One binary a build. X-initial unique lets rand_init start the registers at
# random values while the other runs start them at zero.
TB_VL_FLAGS := --binary --assert --timing -O2 --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --build-jobs $(TB_JOBS) --top-module tb_top
TB_VL_RUN   := +verilator+error+limit+100000

TB_VL_RAND_rand_init := +verilator+rand+reset+2 +verilator+seed+$(TB_SEED_rand_init)

# MODEL LIBRARY
# The simulator would compile the C++ model again in every run, so the test
# runs load it as one library built here.
TB_MODEL_LIB      := $(TB_OUT)/model/libtmo_model.so
TB_MODEL_CXXFLAGS ?= -O2 -std=c++17

$(TB_MODEL_LIB): $(TB_MODEL) $(wildcard $(TB_ROOT)/dv/model/*.h)
	@mkdir -p $(@D)
	$(CXX) $(TB_MODEL_CXXFLAGS) -shared -fPIC -o $@ $(TB_MODEL)

# Simulator command of one run, rand_init from a random state of tmo_dpd:
# $(call tb_sim_cmd,BUILD,TEST[,MODEL]), the model sources unless MODEL is given
tb_sim_cmd = $(if $(filter rand_init,$(2)),$(call tb_sim_rand,$(1),$(2),$(3)),$(call tb_sim_plain,$(1),$(2),$(3)))
tb_sim_plain = $(call tmo_sim,$(TB_FILELISTS),$(or $(3),$(TB_MODEL)),tb_top,$(call tb_seed,$(2)),$(call tb_args,$(1),$(2)))
tb_sim_rand = $(call tmo_sim_rand,$(TB_FILELISTS),$(or $(3),$(TB_MODEL)),tb_top,$(call tb_seed,$(2)),tmo_dpd,$(call tb_args,$(1),$(2)))

# PASS needs exit code 0 and the summary line of the testbench
tb_verdict = if [ "$$(cat $(1).rc)" = 0 ] && grep -q 'result=PASS' $(1).log; then result=PASS; \
  else result=FAIL; fi; echo $$result > $(1).status; \
  echo "$$result $(2) $$(grep -o 'cycles=[0-9]*' $(1).log | head -n 1)"

define tb_build_rules
$(TB_OUT)/vl/$(1)/build.rc: tb-force
	@mkdir -p $$(@D)
	@verilator $(TB_VL_FLAGS) $(addprefix -G,$(TB_PARAMS_$(1))) $(addprefix -F ,$(TB_FILELISTS)) \
	  $(TB_MODEL) -Mdir $$(@D)/obj > $$(@D)/build.log 2>&1; echo $$$$? > $$@
	@if [ "$$$$(cat $$@)" != 0 ]; then echo "Verilator build $(1) failed, log in $$(@D)/build.log"; \
	  grep -m 10 '%Error' $$(@D)/build.log; fi
endef

define tb_run_rules
.PHONY: tb-sim-$(1)-$(2) tb-vl-$(1)-$(2)
tb-sim-$(1)-$(2): $(TB_OUT)/sim/$(1)/$(2).status
tb-vl-$(1)-$(2): $(TB_OUT)/vl/$(1)/$(2).status

$(TB_OUT)/sim/$(1)/$(2).status: tb-force $(TB_MODEL_LIB)
	@mkdir -p $$(@D)
	@cd $$(@D) && $$(call tb_sim_cmd,$(1),$(2),$(TB_MODEL_LIB)) > $(2).log 2>&1; echo $$$$? > $(2).rc
	@$$(call tb_verdict,$$(@D)/$(2),simulator $(1) $(2))

$(TB_OUT)/vl/$(1)/$(2).status: $(TB_OUT)/vl/$(1)/build.rc
	@if [ "$$$$(cat $$<)" = 0 ]; then cd $$(@D) && ./obj/Vtb_top $(TB_VL_RUN) \
	  +verilator+coverage+file+$(2).dat $(call tb_plusargs,$(2)) $(TB_VL_RAND_$(2)) \
	  > $(2).log 2>&1; echo $$$$? > $(2).rc; \
	  else echo "the Verilator build failed" > $$(@D)/$(2).log; echo 1 > $$(@D)/$(2).rc; fi
	@$$(call tb_verdict,$$(@D)/$(2),Verilator $(1) $(2))
endef

$(foreach build,full nocross noadp,$(eval $(call tb_build_rules,$(build))))
$(foreach test,$(TB_TESTS) rand_init,$(eval $(call tb_run_rules,full,$(test))))
$(foreach build,nocross noadp,$(foreach test,$(TB_TESTS_$(build)), \
  $(eval $(call tb_run_rules,$(build),$(test)))))

.PHONY: test_tb tb-runs tb-force
tb-force:

# Make starts prerequisites in the order given. Every Verilator run waits on
# a build of minutes, so the builds start first, and the adaptation tests,
# the longest runs, start ahead of the rest.
TB_VL_BUILDS := $(foreach build,full nocross noadp,$(TB_OUT)/vl/$(build)/build.rc)
TB_RUNS_LONG := $(foreach run,$(filter $(TB_OUT)/sim/%,$(TB_RUNS)),$(if $(filter adp_%,$(notdir $(run))),$(run)))

tb-runs: $(TB_VL_BUILDS) $(TB_RUNS_LONG) $(filter-out $(TB_RUNS_LONG),$(TB_RUNS))

# Every run is counted from its status file, so a run that never finished
# counts as failed.
test_tb:
	@rm -f $(TB_RUNS) $(TB_RUNS:.status=.log) $(TB_RUNS:.status=.dat)
	@$(MAKE) --no-print-directory -f $(TB_MAKEFILE) -k -j $(TB_JOBS) TMO_ROOT=$(TB_ROOT) \
	  TB_RTL_F=$(TB_RTL_F) TB_OUT=$(TB_OUT) tb-runs || true
	@passed=0; failed=0; known=0; \
	for status in $(TB_RUNS); do \
	  test=$$(basename $$status .status); \
	  if [ -f $$status ] && [ "$$(cat $$status)" = PASS ]; then passed=$$((passed + 1)); \
	    case " $(TB_KNOWN_FAIL) " in *" $$test "*) \
	      echo "known failure now passes: $${status%.status}.log";; esac; \
	  else case " $(TB_KNOWN_FAIL) " in \
	    *" $$test "*) known=$$((known + 1)); echo "known failure: $${status%.status}.log";; \
	    *) failed=$$((failed + 1)); echo "failed: $${status%.status}.log";; esac; fi; \
	done; \
	cat $(TB_OUT)/sim/full/*.log $(TB_OUT)/vl/full/*.log 2>/dev/null | \
	  awk '$$1 == "TB_COVER" && NF == 3 { hits[$$2] += $$3 } \
	    END { n = 0; m = 0; for (p in hits) { n++; if (hits[p] == 0) { m++; print "cover point not hit: " p } } \
	    print "cover points hit on the full build: " n - m " of " n }'; \
	dats=$$(ls $(TB_OUT)/vl/*/*.dat 2>/dev/null); \
	if [ -n "$$dats" ]; then verilator_coverage --write $(TB_OUT)/coverage.dat $$dats > /dev/null 2>&1; \
	  verilator_coverage --annotate-min 1 $(TB_OUT)/coverage.dat 2>/dev/null | grep covergroup; fi; \
	echo "$$passed passed, $$failed failed, $$known known failures ($(or $(strip $(TB_KNOWN_FAIL)),none listed))"; \
	test $$failed -eq 0

TEST_TARGETS += test_tb
