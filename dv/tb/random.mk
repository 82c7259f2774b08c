# Random scenarios

TEST_NAMES += random
RANDOM_CASES ?= $(BUILD)/cases_random
RANDOM_SEEDS ?= 1-12
RANDOM_WORK ?= 16

.PHONY: random-cases test-random

# Write the fixed random sets from the reference model: one-level jobs, and jobs of one to three levels
random-cases:
	rm -rf $(RANDOM_CASES)
	python3 dv/model/gen_random.py $(RANDOM_CASES) --seeds $(RANDOM_SEEDS) --work $(RANDOM_WORK) --rotate --jobs $(GEN_JOBS)
	python3 dv/model/gen_random.py $(RANDOM_CASES) --seeds $(RANDOM_SEEDS) --work $(RANDOM_WORK) --rotate --jobs $(GEN_JOBS) \
	  --levels 3 --prefix rml

# Record one result per scenario; the logs go to their own folder, so they never race test-top
test-random: random-cases $(TB_SIM)
	@mkdir -p $(BUILD)/test/random
	+@TB_BUILD=$(BUILD)/tb TB_LOGS=$(BUILD)/tb_random/logs TB_JOBS=$(JOBS) TB_RESULTS=$(BUILD)/test/random \
	  TB_COV_DATA=$(TB_COV_DATA) TB_COV_DONE=$(if $(TB_COV_DATA),$(TB_COV_DATA)/random.done) \
	  dv/tb/run_cases.sh --no-build $(RANDOM_CASES); \
	  status=$$?; \
	  python3 dv/model/measure_cases.py $(RANDOM_CASES) --results $(BUILD)/test/random \
	    || { status=1; echo "0 1" > $(BUILD)/test/random/measure_exit.result; }; \
	  exit $$status
