# Gradient filter unit test

TEST_NAMES += grad
grad_TOP := dof_grad_tb
grad_SEEDS := 1 2
grad_CASES := $(BUILD)/test/grad/cases
grad_FILES := \
  rtl/pkg/dof_pkg.sv \
  rtl/if/dof_stream_if.sv \
  rtl/if/dof_job_if.sv \
  rtl/if/dof_pass_if.sv \
  rtl/common/dof_fifo.sv \
  rtl/common/dof_rf_1r1w.sv \
  rtl/grad/dof_grad_seed_rom.sv \
  rtl/grad/dof_grad_pe.sv \
  rtl/grad/dof_grad.sv \
  rtl/common/dof_skid.sv \
  rtl/common/dof_sp_ram.sv \
  rtl/chk/dof_fifo_chk.sv \
  rtl/chk/dof_skid_chk.sv \
  rtl/chk/dof_sp_ram_chk.sv \
  rtl/chk/dof_rf_1r1w_chk.sv \
  rtl/chk/dof_bind_common.sv \
  dv/unit/grad/dof_grad_tb.sv

# Write the cases from the fixed-point model
$(grad_CASES)/cases.txt: dv/unit/grad/grad_case.py dv/model/dof_fixed.py
	@echo "test grad: writing cases"
	@mkdir -p $(@D)
	python3 dv/unit/grad/grad_case.py $(@D)

# Run each seed over every case
test-grad: $(BUILD)/test/grad/sim $(grad_CASES)/cases.txt
	@rm -f $(BUILD)/test/grad/*.result
	@for seed in $(grad_SEEDS); do \
	  echo "test grad: seed $$seed"; \
	  $< $(SIM_RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed +cases=$(grad_CASES) 2>&1 | \
	    tee $(BUILD)/test/grad/seed$$seed.log; \
	  $(call record_run,$(BUILD)/test/grad/seed$$seed.log,$${PIPESTATUS[0]}) > $(BUILD)/test/grad/seed$$seed.result; \
	done
