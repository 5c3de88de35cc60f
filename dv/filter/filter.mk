# Filter unit testbench, one binary per configuration (0 small, 1 mid-size, 2 full size)

FILTER_SRC := rtl/wt_synp_pkg.sv rtl/common/wt_ram_sp.sv rtl/common/wt_ram_1r1w.sv \
	rtl/common/wt_fifo.sv $(shell sed -n 's/^\(rtl\/filter\/.*\.sv\)$$/\1/p' $(RTL_F)) \
	dv/filter/wt_filter_tb_pkg.sv dv/filter/wt_filter_tb.sv
FILTER_BINS := $(foreach c,0 1 2,$(BUILD)/obj_filter$(c)/wt_filter_tb)

.PHONY: build-filter
build-filter: $(FILTER_BINS)

$(BUILD)/obj_filter%/wt_filter_tb: $(FILTER_SRC) rtl/lint/waivers.vlt
	$(VERILATOR) --binary --timing -Wall --assert --x-initial unique --x-assign unique \
		-j $(JOBS) --top-module wt_filter_tb \
		-GCONFIG=$* -Mdir $(BUILD)/obj_filter$* -o wt_filter_tb rtl/lint/waivers.vlt dv/lint/tb.vlt $(FILTER_SRC) \
		|| { echo "BUILD FAILED"; exit 1; }
