# Top-level scenario tests

TEST_NAMES += top
TOP_CASES ?= $(BUILD)/cases
GEN_JOBS ?= $(JOBS)
TOP_RELEASE ?= 3

.PHONY: top-cases test-top hd-cases test-hd

# Write the runnable case folders from the reference model
top-cases:
	python3 dv/model/gen_cases.py $(TOP_CASES) --release $(TOP_RELEASE) --jobs $(GEN_JOBS)
	python3 dv/model/gen_extra.py $(TOP_CASES)
	python3 dv/model/gen_registers.py $(TOP_CASES)

# Build the simulator once for the directed, random and full-HD cases
TB_SIM := $(BUILD)/tb/obj/dof_tb_sim
TB_SOURCES = $(call list_sources,rtl/dof_top.f) $(call list_sources,rtl/dof_chk.f) \
  $(call list_sources,dv/tb/dof_tb.f) rtl/lint_waivers.vlt $(SIM_FLAG_FILE) $(COV_FLAG_FILE)

$(TB_SIM): $(TB_SOURCES)
	+TB_BUILD=$(BUILD)/tb TB_JOBS=$(JOBS) TB_COV_DATA=$(TB_COV_DATA) dv/tb/run_cases.sh --build-only

# Record one result per case and one per measured case; known issues are reported and not recorded
# Under make test COVERAGE=1 the simulator is built with coverage and each case leaves its data in
# TB_COV_DATA.
test-top: top-cases $(TB_SIM)
	@mkdir -p $(BUILD)/test/top
	+@TB_BUILD=$(BUILD)/tb TB_JOBS=$(JOBS) TB_RESULTS=$(BUILD)/test/top \
	  TB_COV_DATA=$(TB_COV_DATA) TB_COV_DONE=$(if $(TB_COV_DATA),$(TB_COV_DATA)/top.done) \
	  dv/tb/run_cases.sh --no-build --run-known $(TOP_CASES); \
	  status=$$?; \
	  python3 dv/model/measure_cases.py $(TOP_CASES) --results $(BUILD)/test/top \
	    || { status=1; echo "0 1" > $(BUILD)/test/top/measure_exit.result; }; \
	  exit $$status

# Full-HD jobs: the speed and traffic targets, and error containment compared against the error-free run
# Known issues run and count here too, because the containment cases compare against hd_speed.
HD_CASES ?= $(BUILD)/cases_hd
HD_NAMES := hd_speed hd_speed_wready50 hd_traffic_full hd_read_error hd_write_error hd_write_timeout \
  hd_fb_speed hd_fb_early_stop hd_fb_read50 hd_fb_read_error hd_fb_context

# Rules that need more tiles or pixels than the frames of make test (doc/signoff.rst, Checks with limits)
HD_NAMES += hd_residual_high_word hd_read_error_count hd_progress_tile_fields hd_reject_thresh_exact \
  hd_stop_thresh_exact hd_guard_thresh_exact

hd-cases:
	python3 dv/model/gen_cases.py $(HD_CASES) $(HD_NAMES) --jobs $(GEN_JOBS)

test-hd: hd-cases $(TB_SIM)
	@mkdir -p $(BUILD)/test/hd
	@rm -f $(BUILD)/test/hd/*.result
	+@TB_BUILD=$(BUILD)/tb TB_JOBS=$(JOBS) TB_RESULTS=$(BUILD)/test/hd TB_KNOWN=/dev/null dv/tb/run_cases.sh --no-build $(HD_CASES); \
	  python3 dv/model/measure_cases.py $(HD_CASES) --results $(BUILD)/test/hd --known ""; \
	  cat $(BUILD)/test/hd/*.result | awk '{passed += $$1; failed += $$2} \
	    END {printf "test-hd: %d passed, %d failed\n", passed, failed; exit (failed > 0 || passed == 0)}'

# One-level 1080p jobs, which miss the L0 pass limit and are known issues
# They run counted, so the target fails for as long as they miss. Every failed check is listed at
# the end. HD_SLOW_NAMES may name one of them alone.
HD_SLOW_CASES ?= $(BUILD)/cases_hd_slow
HD_SLOW_NAMES ?= r1_1080p r1_frame_1080p
HD_SLOW_FOLDERS = $(addprefix $(HD_SLOW_CASES)/,$(HD_SLOW_NAMES))

.PHONY: hd-slow-cases test-hd-slow

hd-slow-cases:
	python3 dv/model/gen_cases.py $(HD_SLOW_CASES) $(HD_SLOW_NAMES) --jobs $(GEN_JOBS)

test-hd-slow: hd-slow-cases $(TB_SIM)
	@mkdir -p $(BUILD)/test/hd-slow
	@rm -f $(BUILD)/test/hd-slow/*.result
	+@TB_BUILD=$(BUILD)/tb TB_JOBS=$(JOBS) TB_RESULTS=$(BUILD)/test/hd-slow TB_KNOWN=/dev/null \
	  dv/tb/run_cases.sh --no-build $(HD_SLOW_FOLDERS); \
	  python3 dv/model/measure_cases.py $(HD_SLOW_FOLDERS) --results $(BUILD)/test/hd-slow --known ""; \
	  for name in $(HD_SLOW_NAMES); do \
	    grep -h '] FAIL ' $(BUILD)/tb/logs/$$name.log | sed "s/^/test-hd-slow: $$name /"; \
	  done; \
	  cat $(BUILD)/test/hd-slow/*.result | awk '{passed += $$1; failed += $$2} \
	    END {printf "test-hd-slow: %d passed, %d failed\n", passed, failed; exit (failed > 0 || passed == 0)}'

# A short set of cases for the mutant runs of units tested only at the top level
TOP_QUICK := r1_one_tile r1_prior r1_mask_holes r1_partial_edges r1_depth12 r1_abort r1_read_error \
  r1_write_timeout r1_queue_sets r1_early_stop r1_guard_sums r2_first_of_level r2_prior_three_level
TOP_QUICK_CASES ?= $(BUILD)/cases_quick

.PHONY: test-top-quick

test-top-quick:
	python3 dv/model/gen_cases.py $(TOP_QUICK_CASES) $(TOP_QUICK)
	@mkdir -p $(BUILD)/test/top-quick
	+TB_BUILD=$(BUILD)/tb TB_JOBS=$(JOBS) TB_RESULTS=$(BUILD)/test/top-quick dv/tb/run_cases.sh $(TOP_QUICK_CASES)
