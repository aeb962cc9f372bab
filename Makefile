# Balsamroot-MXU build targets: lint, elab and test run in CI; model, synth
# and place run outside it.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 4
INC := -Irtl/include
FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2
FORMAT_FILES := $(wildcard rtl/*.v dv/checkers/*.sv)
export TMPDIR := /tmp

.PHONY: all lint format elab test test-unit test-top test-perf mutants mutants-all model synth place clean

all: lint elab test

lint:
	mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall $(INC) -f rtl/bmx.f --top-module bmx_top
	verilator --lint-only -Wall $(INC) -f rtl/bmx_array.f -GROWS=4 -GCOLS=4 --top-module bmx_array
	slang $(INC) -f rtl/bmx.f --top bmx_top -Wextra -Werror
	slang $(INC) -f rtl/bmx_array.f --top bmx_array -GROWS=4 -GCOLS=4 -Wextra -Werror
	@test -n "$(FORMAT_FILES)" || { echo "no files to check for format"; exit 1; }
	@status=0; for file in $(FORMAT_FILES); do \
	  verible-verilog-format $(FORMAT_FLAGS) --verify $$file || { echo "$$file: differs from verible-verilog-format"; status=1; }; \
	done; exit $$status

format:
	verible-verilog-format $(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

test: test-unit test-top

test-unit:
	dv/scripts/run_unit.sh $(BUILD)/unit $(JOBS)

# the known-issues list runs first and never fails the target; the
# regression and the long tests must all pass
test-top:
	KNOWN=1 dv/scripts/run_tests.sh $(BUILD)/tb dv/tests/cases/known.list $(JOBS)
	REUSE=1 dv/scripts/run_tests.sh $(BUILD)/tb <(cat dv/tests/cases/regress.list dv/tests/cases/long.list) $(JOBS)

test-perf:
	REUSE=1 dv/scripts/run_tests.sh $(BUILD)/tb dv/tests/cases/perf.list $(JOBS)

# mutant rows of the units whose share is complete: the array and the row
# accumulate units (row 16 is waived as equivalent, see the mutants page)
MUTANTS_CI := 4 6 8 9 17 18 19 20 21 22 23 24 25

mutants:
	python3 scripts/mutants.py run -j $(JOBS) --build $(BUILD)/mutants $(MUTANTS_CI)

mutants-all:
	python3 scripts/mutants.py run -j $(JOBS) --build $(BUILD)/mutants-all

model:
	model/run.sh $(BUILD)/model

synth:
	syn/synth.sh $(BUILD)/synth

# one unit through the flow's global placement, for example
# make place UNIT=bmx_seq
UNIT ?= bmx_seq

place:
	syn/place.sh $(UNIT) $(BUILD)/pnr/$(UNIT)

clean:
	rm -rf $(BUILD)
