GLS_DIR      := $(TMO_ROOT)/dv/gls
GLS_OUT      := $(BUILD_DIR)/gls
GLS_BUILD    ?= full
GLS_NETLIST  ?= $(BUILD_DIR)/synth/$(TOP).v
GLS_JOBS     ?= 3
GLS_TIMEOUT  ?= 3600

# RUNS
# compile ends at time zero and gives the compile time and memory of the
# netlist alone. xstart is the start from X, and xstart_rtl the same test on
# the RTL. The others are tests of the top-level testbench with their seeds
# of make test.
GLS_TESTS ?= latency random
GLS_RUNS  := compile xstart xstart_rtl $(GLS_TESTS)

# CELL MODELS
# The kit's functional models of the library that synthesis maps to, one file
# for each of the five groups, and a model of the capture RAM macro.
GLS_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
GLS_CELLS       := $(sort $(wildcard \
  $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_$(ASAP7_USE_VT)_TT_*.v))
GLS_SOURCES      = $(GLS_CELLS) $(GLS_NETLIST) $(GLS_DIR)/fakeram7_2048x39.v

gls_cmd_compile = $(call tmo_sim_gl,,$(GLS_SOURCES) $(GLS_DIR)/tb_gls_compile.sv,tb_gls_compile,1,)
gls_cmd_xstart = $(call tmo_sim_gl,$(GLS_DIR)/gls_xstart.f,$(GLS_SOURCES),tb_gls_xstart,1,)
gls_cmd_test = $(call tmo_sim_gl,$(GLS_DIR)/gls_tb.f,$(GLS_SOURCES) $(TB_MODEL),tb_top, \
  $(call tb_seed,$(1)),$(call tb_args,$(GLS_BUILD),$(1)))
gls_cmd_xstart_rtl = $(call tmo_sim_gl,$(RTL_FILELIST) $(GLS_DIR)/gls_xstart.f,,tb_gls_xstart,1,)
gls_cmd = $(if $(filter compile xstart xstart_rtl,$(1)),$(gls_cmd_$(1)),$(call gls_cmd_test,$(1)))

.PHONY: gls gls-netlist gls-runs $(addprefix gls-,$(GLS_RUNS))

# NETLIST
# Synthesis runs only when the netlist is missing or older than the RTL. A
# netlist of another build is refused, because the testbench is told the
# build by parameters.
$(GLS_NETLIST): $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/include/*.vh)
	@echo "gls: synthesis of the $(GLS_BUILD) build into $(@D)"
	@$(call tmo_synth,$(RTL_FILELIST),$(TOP),$(BUILD_PARAMS_$(GLS_BUILD)),$(@D),)

gls-netlist: $(GLS_NETLIST)
	@built=$$(sed -n -E 's/^parameters +//p' $(dir $(GLS_NETLIST))summary.txt 2>/dev/null); \
	if [ "$$built" != "$(BUILD_PARAMS_$(GLS_BUILD))" ]; then \
	  echo "gls: $(GLS_NETLIST) is of the build '$$built', not $(GLS_BUILD)" \
	    "($(BUILD_PARAMS_$(GLS_BUILD))); run make synth SYNTH_BUILD=$(GLS_BUILD)"; exit 1; fi
	@if [ "$(words $(GLS_CELLS))" != "$(words $(GLS_CELL_GROUPS))" ]; then \
	  echo "gls: expected $(words $(GLS_CELL_GROUPS)) cell model files in" \
	    "$(PLATFORM_DIR)/verilog/stdcell, found $(words $(GLS_CELLS))"; exit 1; fi
	@echo "gls: netlist $(GLS_NETLIST), $$(awk '$$1 == "cells" { print $$2; exit }' \
	  $(dir $(GLS_NETLIST))summary.txt) cells"

# ONE RUN
# PASS needs exit code 0 and the summary line of the testbench. A run stopped
# by GLS_TIMEOUT leaves exit code 124 and fails.
define gls_run_rule
gls-$(1): $(GLS_OUT)/$(1)/status

$(GLS_OUT)/$(1)/status: gls-netlist
	@mkdir -p $$(@D)
	@rm -f $$@ $$(@D)/run.log $$(@D)/time.txt
	@cd $$(@D) && /usr/bin/time -o time.txt -f '%e %M' timeout $(GLS_TIMEOUT) \
	  $$(call gls_cmd,$(1)) > run.log 2>&1; echo $$$$? > rc
	@if [ "$$$$(cat $$(@D)/rc)" = 0 ] && grep -q -E '^(TB_SUMMARY|GLS_XSTART|GLS_COMPILE) .*result=PASS' $$(@D)/run.log; \
	then echo PASS > $$@; else echo FAIL > $$@; fi
	@echo "gls: $$$$(cat $$@) $(1) $$$$(grep -o -m 1 'cycles=[0-9]*' $$(@D)/run.log)" \
	  "$$$$(tail -n 1 $$(@D)/time.txt 2>/dev/null | awk 'NF == 2 { printf "%.0f s, %.0f MB", $$$$1, $$$$2 / 1024 }')"
endef

$(foreach run,$(GLS_RUNS),$(eval $(call gls_run_rule,$(run))))

gls-runs: $(addprefix $(GLS_OUT)/,$(addsuffix /status,$(GLS_RUNS)))

# ALL RUNS
# Each run is counted from its status file, so one that never finished fails.
# time.txt ends with the seconds and peak kB, after a line on a non-zero exit.
gls:
	@$(MAKE) --no-print-directory gls-netlist
	@rm -f $(addprefix $(GLS_OUT)/,$(addsuffix /status,$(GLS_RUNS)))
	@$(MAKE) --no-print-directory -k -j $(GLS_JOBS) gls-runs || true
	@mkdir -p $(GLS_OUT)
	@{ printf '%-14s %-6s %10s %9s %9s\n' run result cycles seconds 'peak MB'; \
	  for run in $(GLS_RUNS); do \
	    dir=$(GLS_OUT)/$$run; \
	    result=$$(cat $$dir/status 2>/dev/null || echo FAIL); \
	    cycles=$$(grep -o -m 1 'cycles=[0-9]*' $$dir/run.log 2>/dev/null | cut -d = -f 2); \
	    figures=$$(tail -n 1 $$dir/time.txt 2>/dev/null | awk 'NF == 2 { printf "%.0f %.0f", $$1, $$2 / 1024 }'); \
	    printf '%-14s %-6s %10s %9s %9s\n' $$run $$result $${cycles:--} $${figures:-- -}; \
	  done; } | tee $(GLS_OUT)/results.txt; \
	passed=$$(awk 'NR > 1 && $$2 == "PASS"' $(GLS_OUT)/results.txt | wc -l); \
	echo "gls: $$passed of $(words $(GLS_RUNS)) runs passed"; \
	test $$passed -eq $(words $(GLS_RUNS))
