# Register header test

TEST_NAMES += regs

test-regs:
	@mkdir -p $(BUILD)/test/regs
	@rm -f $(BUILD)/test/regs/*.result
	@echo "test regs: header against the register map"
	@python3 sw/test/test_dof_regs.py 2>&1 | tee $(BUILD)/test/regs/run.log; \
	  $(call record_run,$(BUILD)/test/regs/run.log,$${PIPESTATUS[0]}) > $(BUILD)/test/regs/run.result
