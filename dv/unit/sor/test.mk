# SOR cascade unit test

TEST_NAMES += sor
sor_TOP := dof_sor_tb
sor_SEEDS := 1 2
sor_CASES := $(BUILD)/test/sor/cases
sor_FILES := \
  rtl/pkg/dof_pkg.sv \
  rtl/if/dof_stream_if.sv \
  rtl/if/dof_job_if.sv \
  rtl/if/dof_pass_if.sv \
  rtl/common/dof_rf_1r1w.sv \
  rtl/common/dof_fifo.sv \
  rtl/common/dof_skid.sv \
  rtl/common/dof_sp_ram.sv \
  rtl/sor/dof_sor_pkg.sv \
  rtl/sor/dof_sor_pe.sv \
  rtl/sor/dof_sor_sum.sv \
  rtl/sor/dof_sor_meas.sv \
  rtl/sor/dof_sor_lag.sv \
  rtl/sor/dof_sor_stage.sv \
  rtl/sor/dof_sor.sv \
  rtl/chk/dof_rf_1r1w_chk.sv \
  rtl/chk/dof_fifo_chk.sv \
  rtl/chk/dof_skid_chk.sv \
  rtl/chk/dof_sp_ram_chk.sv \
  rtl/chk/dof_bind_common.sv \
  rtl/chk/dof_sor_lag_chk.sv \
  rtl/chk/dof_sor_stage_chk.sv \
  rtl/chk/dof_sor_chk.sv \
  rtl/chk/dof_bind_sor.sv \
  dv/unit/sor/dof_sor_tb.sv

# Write the cases from the fixed-point model
$(sor_CASES)/cases.txt: dv/unit/sor/sor_case.py dv/model/dof_fixed.py
	@echo "test sor: writing cases"
	@mkdir -p $(@D)
	python3 dv/unit/sor/sor_case.py $(@D)

# Run each seed over every case
test-sor: $(BUILD)/test/sor/sim $(sor_CASES)/cases.txt
	@rm -f $(BUILD)/test/sor/*.result
	@for seed in $(sor_SEEDS); do \
	  echo "test sor: seed $$seed"; \
	  $< $(SIM_RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed +cases=$(sor_CASES) 2>&1 | \
	    tee $(BUILD)/test/sor/seed$$seed.log; \
	  $(call record_run,$(BUILD)/test/sor/seed$$seed.log,$${PIPESTATUS[0]}) > $(BUILD)/test/sor/seed$$seed.result; \
	done
