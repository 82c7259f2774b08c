# Reference model self-test

TEST_NAMES += model

# Run the model's own checks and its accuracy measurements
test-model:
	@mkdir -p $(BUILD)/test/model
	@rm -f $(BUILD)/test/model/*.result
	@echo "test model: running"
	@python3 dv/model/selftest.py 2>&1 | tee $(BUILD)/test/model/selftest.log; \
	  $(call record_run,$(BUILD)/test/model/selftest.log,$${PIPESTATUS[0]}) > $(BUILD)/test/model/selftest.result

# Forward-backward check targets

TEST_NAMES += fb

# Measure the check's targets on the fixed-point and float64 models
test-fb:
	@mkdir -p $(BUILD)/test/fb
	@rm -f $(BUILD)/test/fb/*.result
	@echo "test fb: running"
	@python3 dv/model/fb_targets.py 2>&1 | tee $(BUILD)/test/fb/targets.log; \
	  $(call record_run,$(BUILD)/test/fb/targets.log,$${PIPESTATUS[0]}) > $(BUILD)/test/fb/targets.result

# Forward-backward check targets on the RTL
# The four chained pairs take about two minutes of processor time, so make test leaves them out.
FB_RTL_CASES ?= $(BUILD)/cases_fb_rtl

.PHONY: test-fb-rtl

test-fb-rtl: $(BUILD)/tb/obj/dof_tb_sim
	python3 dv/model/fb_rtl_targets.py write $(FB_RTL_CASES)
	+@TB_BUILD=$(BUILD)/tb TB_JOBS=$(JOBS) TB_KNOWN=/dev/null dv/tb/run_cases.sh --no-build $(FB_RTL_CASES); \
	  status=$$?; \
	  python3 dv/model/fb_rtl_targets.py measure $(FB_RTL_CASES) || status=1; \
	  exit $$status
