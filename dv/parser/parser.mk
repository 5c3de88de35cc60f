# Parser unit testbench

PARSER_SRC := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' rtl/parser/parser.f) \
	dv/parser/wt_parser_tb_pkg.sv dv/parser/wt_parser_tb.sv

.PHONY: build-parser
build-parser: $(BUILD)/obj_parser/wt_parser_tb

$(BUILD)/obj_parser/wt_parser_tb: $(PARSER_SRC) rtl/lint/waivers.vlt dv/lint/tb.vlt dv/parser/wt_parser_tb.vlt
	$(VERILATOR) --binary --timing -Wall --assert -j $(JOBS) --top-module wt_parser_tb \
		-Mdir $(BUILD)/obj_parser -o wt_parser_tb rtl/lint/waivers.vlt dv/lint/tb.vlt \
		dv/parser/wt_parser_tb.vlt $(PARSER_SRC) \
		|| { echo "BUILD FAILED"; exit 1; }
