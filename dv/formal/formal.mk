# PROOFS
# Each proof is one SymbiYosys task named in dv/formal/proofs.tsv. The run
# fails on any failed, undecided, timed-out or broken proof.
FORMAL_JOBS    ?= 3
FORMAL_TIMEOUT ?= 900
FORMAL_DIR     := $(BUILD_DIR)/formal
PROOFS         ?=

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_DIR)
	python3 $(TMO_ROOT)/dv/formal/run_proofs.py --root $(TMO_ROOT) --out $(FORMAL_DIR) \
	  --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) --only "$(PROOFS)"
