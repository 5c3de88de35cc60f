# Coverage of the RTL from one instrumented test pass

COVERAGE ?= 0
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_FILTER_SRC := dv/coverage/wt_cov_run.sv dv/coverage/wt_cov_command.sv \
	dv/coverage/wt_cov_chain.sv dv/coverage/wt_cov_filter_bind.sv dv/coverage/wt_cov_dpi.cpp
COVERAGE_TOP_SRC := $(COVERAGE_FILTER_SRC) dv/coverage/wt_cov_parser.sv \
	dv/coverage/wt_cov_cookie.sv dv/coverage/wt_cov_verdict.sv dv/coverage/wt_cov_drops.sv \
	dv/coverage/wt_cov_top_bind.sv
COVERAGE_BINS := $(BUILD)/obj_top/wt_synp_tb $(FILTER_BINS)

.PHONY: coverage coverage-check coverage-clean coverage-clean-all

# A binary is rebuilt whenever it was built in the other mode.
$(BUILD)/coverage_mode.$(COVERAGE):
	mkdir -p $(BUILD)
	rm -f $(BUILD)/coverage_mode.*
	touch $@

$(COVERAGE_BINS): $(BUILD)/coverage_mode.$(COVERAGE)

ifeq ($(COVERAGE),1)
$(COVERAGE_BINS): VERILATOR += --coverage-line --coverage-user \
	+define+WT_COVERAGE_DIR=\"$(abspath $(COVERAGE_DATA))\" dv/coverage/coverage.vlt
$(BUILD)/obj_top/wt_synp_tb: TOP_TB_SRC += $(COVERAGE_TOP_SRC)
$(BUILD)/obj_top/wt_synp_tb: $(COVERAGE_TOP_SRC) dv/coverage/coverage.vlt
$(FILTER_BINS): FILTER_SRC += $(COVERAGE_FILTER_SRC)
$(FILTER_BINS): $(COVERAGE_FILTER_SRC) dv/coverage/coverage.vlt

# every run of this test pass writes one data file into an empty folder
test: coverage-clean
endif

coverage-clean:
	rm -rf $(COVERAGE_DIR)
	mkdir -p $(COVERAGE_DATA)

coverage-check:
	dv/coverage/coverage_report.py --data $(COVERAGE_DATA) --output $(COVERAGE_DIR) \
		--exclusions dv/coverage/exclusions.txt --list dv/top/tests.txt --list dv/filter/tests.txt

# the test verdict comes from the same run, so a failing test fails this target too
coverage:
	$(MAKE) test COVERAGE=1; tests=$$?; $(MAKE) coverage-check && exit $$tests

clean: coverage-clean-all

coverage-clean-all:
	rm -rf $(COVERAGE_DIR) $(BUILD)/coverage_mode.*
