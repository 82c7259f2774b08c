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
