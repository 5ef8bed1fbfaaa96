# sign-off checks: coverage, formal proofs and mutants

SIGNOFF_JOBS ?= $(JOBS)
COVERAGE_DIRS ?= $(TEST_DIRS)

# unit folders first, so that their models build beside the top level's
EQ_COVERAGE_DIRS ?= $(filter dv/tests/unit/%,$(EQ_TEST_DIRS)) $(filter-out dv/tests/unit/%,$(EQ_TEST_DIRS))

.PHONY: coverage formal mutants mutants-draw

# Runs alike share one compiled model, also across processes, and the equalizer
# is measured beside Neath-CPR, because both wait mostly on their model builds.
coverage:
	@start=$$(date +%s); status=0; mkdir -p $(BUILD)/coverage; \
	export SIM_MODELS=$(abspath $(BUILD)/coverage/models); \
	$(PYTHON) dv/coverage/run.py --build $(BUILD)/coverage --jobs $(SIGNOFF_JOBS) $(COVERAGE_DIRS) \
	  > $(BUILD)/coverage/nc.log 2>&1 & block=$$!; \
	$(if $(EQ_COVERAGE_DIRS),$(PYTHON) dv/coverage/run.py --block eq --build $(BUILD)/coverage/eq \
	  --jobs $(SIGNOFF_JOBS) $(EQ_COVERAGE_DIRS) > $(BUILD)/coverage/eq.log 2>&1 || status=1;) \
	wait $$block || status=1; \
	cat $(BUILD)/coverage/nc.log $(if $(EQ_COVERAGE_DIRS),$(BUILD)/coverage/eq.log); \
	echo "coverage: $$(($$(date +%s) - start)) s"; exit $$status

formal:
	@start=$$(date +%s); status=0; \
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(SIGNOFF_JOBS) || status=$$?; \
	echo "formal: $$(($$(date +%s) - start)) s"; exit $$status

# Neath-CPR's table, and each companion block's once it has one
MUTANT_BLOCKS = nc $(if $(wildcard dv/mutants/eq_mutants.csv),eq) $(if $(wildcard dv/mutants/cd_mutants.csv),cd)

# both tables at once, because each ends in a tail of its slowest tests
mutants:
	@start=$$(date +%s); status=0; pids=; mkdir -p $(BUILD)/mutants; \
	for block in $(MUTANT_BLOCKS); do \
	  SIM_MODELS=$(abspath $(BUILD)/mutants/models) $(PYTHON) dv/mutants/run.py --block $$block \
	    --build $(BUILD)/mutants/$$block --jobs $(SIGNOFF_JOBS) > $(BUILD)/mutants/$$block.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	cat $(addprefix $(BUILD)/mutants/,$(addsuffix .log,$(MUTANT_BLOCKS))); \
	echo "mutants: $$(($$(date +%s) - start)) s"; exit $$status

# adds the share of newly committed RTL files to the table, never rewrites a row
mutants-draw:
	$(PYTHON) dv/mutants/draw.py --append
	$(PYTHON) dv/mutants/draw.py --block eq --append
	$(PYTHON) dv/mutants/draw.py --block cd --append
