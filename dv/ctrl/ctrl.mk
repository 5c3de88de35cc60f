# Register unit testbench

CTRL_SRC := rtl/wt_synp_pkg.sv $(shell sed -n 's/^\(rtl\/ctrl\/.*\.sv\)$$/\1/p' $(RTL_F)) \
	dv/ctrl/wt_ctrl_tb.sv

.PHONY: build-ctrl
build-ctrl: $(BUILD)/obj_ctrl/wt_ctrl_tb

$(BUILD)/obj_ctrl/wt_ctrl_tb: $(CTRL_SRC) rtl/lint/waivers.vlt dv/lint/tb.vlt dv/ctrl/wt_ctrl_tb.vlt
	$(VERILATOR) --binary --timing -Wall --assert -j $(JOBS) --top-module wt_ctrl_tb \
		-Mdir $(BUILD)/obj_ctrl -o wt_ctrl_tb rtl/lint/waivers.vlt dv/lint/tb.vlt dv/ctrl/wt_ctrl_tb.vlt $(CTRL_SRC) \
		|| { echo "BUILD FAILED"; exit 1; }
