# Warp unit test

TEST_NAMES += warp
warp_TOP := dof_warp_tb
warp_SEEDS := 1 2
warp_CASES := $(BUILD)/test/warp/cases
warp_FILES := \
  rtl/pkg/dof_pkg.sv \
  $(wildcard rtl/warp/*_pkg.sv) \
  rtl/if/dof_stream_if.sv \
  rtl/if/dof_job_if.sv \
  rtl/if/dof_pass_if.sv \
  rtl/common/dof_fifo.sv \
  rtl/common/dof_skid.sv \
  rtl/common/dof_sp_ram.sv \
  rtl/common/dof_rf_1r1w.sv \
  $(filter-out %_pkg.sv,$(wildcard rtl/warp/*.sv)) \
  rtl/chk/dof_fifo_chk.sv \
  rtl/chk/dof_skid_chk.sv \
  rtl/chk/dof_sp_ram_chk.sv \
  rtl/chk/dof_rf_1r1w_chk.sv \
  rtl/chk/dof_bind_common.sv \
  $(wildcard rtl/chk/dof_warp_chk.sv) \
  $(wildcard rtl/chk/dof_bind_warp.sv) \
  dv/unit/warp/dof_warp_tb.sv

# Write the cases from the fixed-point model
$(warp_CASES)/cases.txt: dv/unit/warp/warp_case.py dv/model/dof_fixed.py
	@echo "test warp: writing cases"
	@mkdir -p $(@D)
	python3 dv/unit/warp/warp_case.py $(@D)

# Run each seed over every case
test-warp: $(BUILD)/test/warp/sim $(warp_CASES)/cases.txt
	@rm -f $(BUILD)/test/warp/*.result
	@for seed in $(warp_SEEDS); do \
	  echo "test warp: seed $$seed"; \
	  $< $(SIM_RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed +cases=$(warp_CASES) 2>&1 | \
	    tee $(BUILD)/test/warp/seed$$seed.log; \
	  $(call record_run,$(BUILD)/test/warp/seed$$seed.log,$${PIPESTATUS[0]}) > $(BUILD)/test/warp/seed$$seed.result; \
	done
	@cat $(BUILD)/test/warp/*.result | \
	  awk '{passed += $$1; failed += $$2} END {printf "%d passed, %d failed\n", passed, failed}'
