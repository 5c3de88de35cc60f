# Top-level testbench: one binary, tests chosen by plusarg

TOP_TB_SRC := dv/common/wt_tb_pkg.sv dv/top/wt_synp_tb.sv dv/common/wt_tb_dpi.c
TOP_TB_DEPS := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_F)) $(wildcard dv/common/*) \
	$(wildcard dv/top/*.sv dv/top/*.svh) sw/wt_synp_regs.h

.PHONY: build-top
build-top: $(BUILD)/obj_top/wt_synp_tb

$(BUILD)/obj_top/wt_synp_tb: $(TOP_TB_DEPS) rtl/lint/waivers.vlt dv/top/wt_synp_tb.vlt
	$(VERILATOR) --binary --timing -Wall --assert -j $(JOBS) --output-split 20000 \
		--top-module wt_synp_tb -Mdir $(BUILD)/obj_top -Idv/common -Idv/top \
		-CFLAGS "-I$(CURDIR)/sw -O1" -LDFLAGS -lcrypto -o wt_synp_tb \
		rtl/lint/waivers.vlt dv/top/wt_synp_tb.vlt -f $(RTL_F) $(TOP_TB_SRC) \
		|| { echo "BUILD FAILED"; exit 1; }
