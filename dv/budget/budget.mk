# Stored-state budget check, computed from the configuration

.PHONY: build-budget
build-budget: $(BUILD)/obj_budget/wt_state_bits_tb

$(BUILD)/obj_budget/wt_state_bits_tb: rtl/wt_synp_pkg.sv dv/budget/wt_state_bits_tb.sv dv/lint/tb.vlt
	$(VERILATOR) --binary -Wall --top-module wt_state_bits_tb -Mdir $(BUILD)/obj_budget \
		-o wt_state_bits_tb dv/lint/tb.vlt rtl/wt_synp_pkg.sv dv/budget/wt_state_bits_tb.sv \
		|| { echo "BUILD FAILED"; exit 1; }
