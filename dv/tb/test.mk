# Top-level scenario tests

TEST_NAMES += top
TOP_CASES ?= $(BUILD)/cases

.PHONY: top-cases test-top

# Write the runnable case folders from the reference model
top-cases:
	python3 dv/model/gen_cases.py $(TOP_CASES)
	python3 dv/model/gen_extra.py $(TOP_CASES)

# Record one result per case; known issues are reported and not recorded
test-top: top-cases
	@mkdir -p $(BUILD)/test/top
	TB_BUILD=$(BUILD)/tb TB_JOBS=$(JOBS) TB_RESULTS=$(BUILD)/test/top dv/tb/run_cases.sh $(TOP_CASES)

# A short set of cases for the mutant runs of units tested only at the top level
TOP_QUICK := r1_one_tile r1_prior r1_mask_holes r1_partial_edges r1_depth12 r1_abort r1_read_error \
  r1_write_timeout r1_queue_sets r1_early_stop r1_guard_sums
TOP_QUICK_CASES ?= $(BUILD)/cases_quick

.PHONY: test-top-quick

test-top-quick:
	python3 dv/model/gen_cases.py $(TOP_QUICK_CASES) $(TOP_QUICK)
	@mkdir -p $(BUILD)/test/top-quick
	TB_BUILD=$(BUILD)/tb TB_JOBS=$(JOBS) TB_RESULTS=$(BUILD)/test/top-quick dv/tb/run_cases.sh $(TOP_QUICK_CASES)
