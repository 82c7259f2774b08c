# Pyramid unit test

TEST_NAMES += pyr
pyr_TOP := dof_pyr_tb
pyr_SEEDS := 1 2
pyr_CASES := $(BUILD)/test/pyr/cases
pyr_FILES := \
  rtl/pkg/dof_pkg.sv \
  rtl/if/dof_job_if.sv \
  rtl/if/dof_mem_port_if.sv \
  rtl/common/dof_sp_ram.sv \
  rtl/common/dof_rf_1r1w.sv \
  rtl/common/dof_fifo.sv \
  rtl/common/dof_skid.sv \
  rtl/chk/dof_sp_ram_chk.sv \
  rtl/chk/dof_rf_1r1w_chk.sv \
  rtl/chk/dof_fifo_chk.sv \
  rtl/chk/dof_skid_chk.sv \
  rtl/chk/dof_bind_common.sv \
  $(shell grep '^rtl/pyr/' rtl/dof_top.f) \
  $(shell grep '^rtl/chk/.*pyr' rtl/dof_chk.f) \
  dv/unit/pyr/dof_pyr_tb.sv

# Write the cases from the fixed-point model
$(pyr_CASES)/cases.txt: dv/unit/pyr/pyr_case.py dv/model/dof_fixed.py
	@echo "test pyr: writing cases"
	@mkdir -p $(@D)
	python3 dv/unit/pyr/pyr_case.py $(@D)

# Run each seed over every case
test-pyr: $(BUILD)/test/pyr/sim $(pyr_CASES)/cases.txt
	@rm -f $(BUILD)/test/pyr/*.result
	@for seed in $(pyr_SEEDS); do \
	  echo "test pyr: seed $$seed"; \
	  $< $(SIM_RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed +cases=$(pyr_CASES) 2>&1 | \
	    tee $(BUILD)/test/pyr/seed$$seed.log; \
	  $(call record_run,$(BUILD)/test/pyr/seed$$seed.log,$${PIPESTATUS[0]}) > $(BUILD)/test/pyr/seed$$seed.result; \
	done
