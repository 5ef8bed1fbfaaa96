# sign-off checks: coverage, formal proofs and mutants

SIGNOFF_JOBS ?= $(JOBS)
COVERAGE_DIRS ?= $(TEST_DIRS)

# unit folders first, so that their models build beside the top level's
EQ_COVERAGE_DIRS ?= $(filter dv/tests/unit/%,$(EQ_TEST_DIRS)) $(filter-out dv/tests/unit/%,$(EQ_TEST_DIRS))
CD_COVERAGE_DIRS ?= $(filter dv/tests/unit/%,$(CD_TEST_DIRS)) $(filter-out dv/tests/unit/%,$(CD_TEST_DIRS))

# each block's folders and report, Neath-CPR's in the coverage folder itself
COVERAGE_BLOCKS ?= nc $(if $(EQ_COVERAGE_DIRS),eq) $(if $(CD_COVERAGE_DIRS),cd)
COVERAGE_DIRS_nc ?= $(COVERAGE_DIRS)
COVERAGE_DIRS_eq ?= $(EQ_COVERAGE_DIRS)
COVERAGE_DIRS_cd ?= $(CD_COVERAGE_DIRS)
coverage_build = $(BUILD)/coverage$(if $(filter-out nc,$(1)),/$(1))

.PHONY: coverage formal mutants mutants-draw

# Coverage replays the runs that make test recorded, so it runs after it. The
# blocks are measured at once and share one folder of models, because each
# waits mostly on its model builds.
coverage:
	@start=$$(date +%s); status=0; pids=; mkdir -p $(BUILD)/coverage; \
	export SIM_MODELS=$(abspath $(BUILD)/coverage/models); \
	$(foreach block,$(COVERAGE_BLOCKS),$(PYTHON) dv/coverage/run.py --block $(block) \
	  --build $(call coverage_build,$(block)) --records $(BUILD)/test --jobs $(SIGNOFF_JOBS) \
	  $(COVERAGE_DIRS_$(block)) > $(BUILD)/coverage/$(block).log 2>&1 & pids="$$pids $$!";) \
	for pid in $$pids; do wait $$pid || status=1; done; \
	cat $(foreach block,$(COVERAGE_BLOCKS),$(BUILD)/coverage/$(block).log); \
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
