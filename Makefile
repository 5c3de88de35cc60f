# Wateree-SYNP build, lint, elaboration and tests

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := wt_synp_top
RTL_F := rtl/wt_synp.f
VERILATOR ?= verilator
PYTHON ?= $(BUILD)/venv/bin/python

# Compiler cache for the Verilator builds. The mutant copies share the cache of
# this checkout, and paths under each copy are hashed relative to it, so a copy
# recompiles only the files its one-line change touches.
OBJCACHE ?= $(shell command -v ccache >/dev/null 2>&1 && echo ccache)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

.PHONY: all lint lint-verilator lint-slang elab test mutants coverage clean

all: lint elab test

# lint: Verilator -Wall and slang on the shipped build
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) rtl/lint/waivers.vlt -f $(RTL_F)

# Waivers: default arms of fully enumerated cases stay, so that an illegal state
# decodes safely; sized casts of constants stay explicit even where the width
# happens to be 32, which slang calls a useless cast
lint-slang:
	slang --top $(TOP) -f $(RTL_F) -Wextra -Wno-case-redundant-default -Wno-useless-cast -Werror

# elab: Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c scripts/elab.tcl

# test: top-level and filter unit tests on fixed seeds
TEST_LISTS := dv/budget/tests.txt dv/ctrl/tests.txt dv/elab/tests.txt dv/parser/tests.txt dv/filter/tests.txt dv/top/tests.txt

test: build-budget build-ctrl build-parser build-filter build-top
	scripts/run_tests.py $(addprefix --list ,$(TEST_LISTS)) --results $(BUILD)/results \
		--known dv/known_issues.txt

# mutants: every row of the table on its own copy, against its test or proof
# MUTANT_UNITS or MUTANT_ROWS (M09 M22, say) narrow a run to some rows, and CI leaves both empty
MUTANT_UNITS ?=
MUTANT_ROWS ?=
mutants:
	scripts/mutants.py run $(addprefix --list ,$(TEST_LISTS)) --units $(MUTANT_UNITS) \
		--rows $(MUTANT_ROWS)

include dv/top/top.mk
include dv/filter/filter.mk
include dv/budget/budget.mk
include dv/ctrl/ctrl.mk
include dv/parser/parser.mk
include formal/formal.mk
include dv/coverage/coverage.mk
-include syn/syn.mk

clean:
	rm -rf $(BUILD)/obj_* $(BUILD)/results $(BUILD)/elab
