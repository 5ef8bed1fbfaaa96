# sign-off checks: coverage, formal proofs and mutants

SIGNOFF_JOBS ?= $(JOBS)
COVERAGE_DIRS ?= $(TEST_DIRS)

.PHONY: coverage formal mutants mutants-draw

# runs alike share one compiled model, also across the runners' processes
coverage:
	@start=$$(date +%s); status=0; \
	SIM_MODELS=$(abspath $(BUILD)/coverage/models) $(PYTHON) dv/coverage/run.py --build $(BUILD)/coverage --jobs $(SIGNOFF_JOBS) \
	  $(COVERAGE_DIRS) || status=$$?; \
	echo "coverage: $$(($$(date +%s) - start)) s"; exit $$status

formal:
	@start=$$(date +%s); status=0; \
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(SIGNOFF_JOBS) || status=$$?; \
	echo "formal: $$(($$(date +%s) - start)) s"; exit $$status

mutants:
	@start=$$(date +%s); status=0; \
	SIM_MODELS=$(abspath $(BUILD)/mutants/models) $(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(SIGNOFF_JOBS) || status=$$?; \
	echo "mutants: $$(($$(date +%s) - start)) s"; exit $$status

# adds the share of newly committed RTL files to the table, never rewrites a row
mutants-draw:
	$(PYTHON) dv/mutants/draw.py --append
