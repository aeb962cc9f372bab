# Balsamroot-MXU build targets: lint, elab, test, coverage, formal and mutants
# run in CI; model, synth, place, pnr and gate run outside it.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 4
TEST_JOBS ?= 4
INC := -Irtl/include
FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2
FORMAT_FILES := $(wildcard rtl/*.v dv/checkers/*.sv)
export TMPDIR := /tmp

.PHONY: all lint format elab test test-unit test-top test-perf test-att test-att-perf test-att-model coverage formal mutants model synth place pnr gate clean

all: lint elab test

lint:
	mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall $(INC) -f rtl/bmx.f --top-module bmx_top
	verilator --lint-only -Wall $(INC) -f rtl/bmx_array.f -GROWS=4 -GCOLS=4 --top-module bmx_array
	slang $(INC) -f rtl/bmx.f --top bmx_top -Wextra -Werror
	slang $(INC) -f rtl/bmx_array.f --top bmx_array -GROWS=4 -GCOLS=4 -Wextra -Werror
	verilator --lint-only -Wall $(INC) -f rtl/bmx_att.f --top-module bmx_att_top
	slang $(INC) -f rtl/bmx_att.f --top bmx_att_top -Wextra -Werror
	@test -n "$(FORMAT_FILES)" || { echo "no files to check for format"; exit 1; }
	@status=0; for file in $(FORMAT_FILES); do \
	  verible-verilog-format $(FORMAT_FLAGS) --verify $$file || { echo "$$file: differs from verible-verilog-format"; status=1; }; \
	done; exit $$status

format:
	verible-verilog-format $(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p "read_slang $(INC) -f rtl/bmx.f --top bmx_top; script syn/elab.ys"
	yosys -q -l $(BUILD)/elab/att_yosys.log -p "read_slang $(INC) -f rtl/bmx_att.f --top bmx_att_top; script syn/elab.ys"

# the unit testbenches and the two regressions run side by side. The matrix
# bench build followed by poison_sweep is the critical path, so the unit
# testbenches and the attention regression run at a lower priority to leave
# that test a core of its own.
ATT_TEST_JOBS ?= 1
MATRIX_TEST_JOBS ?= $(shell echo $$(( $(TEST_JOBS) > 1 ? $(TEST_JOBS) - $(ATT_TEST_JOBS) : 1 )))

test:
	@nice -n 5 $(MAKE) --no-print-directory test-unit & unit=$$!; \
	$(MAKE) --no-print-directory test-top TEST_JOBS=$(MATRIX_TEST_JOBS) & matrix=$$!; \
	nice -n 5 $(MAKE) --no-print-directory test-att TEST_JOBS=$(ATT_TEST_JOBS) & attention=$$!; \
	status=0; wait $$unit || status=1; wait $$matrix || status=1; wait $$attention || status=1; exit $$status

# every testbench is built with coverage counters, so make coverage reads
# what make test left and reruns only what is missing
test-unit:
	COVERAGE=1 dv/scripts/run_unit.sh $(BUILD)/unit $(JOBS)

# the known-issues list runs first and never fails the target; the
# regression and the long tests must all pass; TEST_JOBS tests run at once,
# the long ones first so that none of them starts last
test-top:
	COVERAGE=1 KNOWN=1 PARALLEL=$(TEST_JOBS) dv/scripts/run_tests.sh $(BUILD)/tb dv/tests/cases/known.list $(JOBS)
	COVERAGE=1 REUSE=1 PARALLEL=$(TEST_JOBS) dv/scripts/run_tests.sh $(BUILD)/tb <(cat dv/tests/cases/long.list dv/tests/cases/regress.list) $(JOBS)

test-perf:
	REUSE=1 PARALLEL=$(TEST_JOBS) dv/scripts/run_tests.sh $(BUILD)/tb dv/tests/cases/perf.list $(JOBS)

# the attention engine's testbench, in the same way
test-att:
	COVERAGE=1 BENCH=att KNOWN=1 PARALLEL=$(TEST_JOBS) dv/scripts/run_tests.sh $(BUILD)/att_tb dv/tests/cases/att_known.list $(JOBS)
	COVERAGE=1 BENCH=att REUSE=1 PARALLEL=$(TEST_JOBS) dv/scripts/run_tests.sh $(BUILD)/att_tb <(cat dv/tests/cases/att_long.list dv/tests/cases/att_regress.list) $(JOBS)

test-att-perf:
	BENCH=att REUSE=1 PARALLEL=$(TEST_JOBS) dv/scripts/run_tests.sh $(BUILD)/att_tb dv/tests/cases/att_perf.list $(JOBS)

# the attention reference model against its hand-worked cases and the
# float64 script, without the engine
test-att-model:
	BENCH=att-model PARALLEL=$(TEST_JOBS) dv/scripts/run_tests.sh $(BUILD)/att_tb_model dv/tests/cases/att_model.list $(JOBS)

# both engines against the same bar, with only the cover points that
# dv/coverage_waivers.tsv names left unhit
coverage:
	ls $(BUILD)/unit/*/coverage.*.dat >/dev/null 2>&1 || COVERAGE=1 dv/scripts/run_unit.sh $(BUILD)/unit $(JOBS)
	COVERAGE=1 REUSE=1 MISSING=1 PARALLEL=$(TEST_JOBS) dv/scripts/run_tests.sh $(BUILD)/tb <(cat dv/tests/cases/long.list dv/tests/cases/regress.list) $(JOBS)
	COVERAGE=1 BENCH=att REUSE=1 MISSING=1 PARALLEL=$(TEST_JOBS) dv/scripts/run_tests.sh $(BUILD)/att_tb <(cat dv/tests/cases/att_long.list dv/tests/cases/att_regress.list) $(JOBS)
	set -o pipefail; python3 scripts/coverage_report.py $(BUILD)/unit $(BUILD)/tb --att $(BUILD)/att_tb \
	  --missed $(BUILD)/coverage_missed.txt | tee $(BUILD)/coverage.txt

# SymbiYosys proofs at small sizes, four tasks at a time
formal:
	dv/scripts/run_formal.sh $(BUILD)/formal 4

# MUTANT_JOBS mutants at once, each top-level build with two compile jobs
MUTANT_JOBS ?= 4

mutants:
	python3 scripts/mutant_run.py -j $(MUTANT_JOBS) --build $(BUILD)/mutants

model:
	model/run.sh $(BUILD)/model

# SYNTH_TOP=bmx_att_top for the attention engine
SYNTH_TOP ?= bmx_top

synth:
	SYNTH_TOP=$(SYNTH_TOP) syn/synth.sh $(BUILD)/synth/$(SYNTH_TOP)

# one unit through the flow's global placement, for example
# make place UNIT=bmx_seq
UNIT ?= bmx_seq

place:
	syn/place.sh $(UNIT) $(BUILD)/pnr/$(UNIT)

# routing, the routed checks, and the reset check and one top-level test of
# the routed netlist, for UNIT alone or for every unit in turn
PNR_UNITS := bmx_seq bmx_row_acc bmx_array bmx_agen bmx_host bmx_racc bmx_epi bmx_axi bmx_spad
ifneq ($(filter command line environment,$(origin UNIT)),)
PNR_UNITS := $(UNIT)
endif

pnr:
	BUILD=$(BUILD) syn/pnr.sh $(PNR_UNITS)

# the reset check from unknown flop state on a netlist of UNIT, by default the
# one that synthesis wrote
GATE_NETLIST ?= $(BUILD)/pnr/$(UNIT)/results/asap7/$(UNIT)/base/1_2_yosys.v

gate:
	dv/gate/run_gate.sh $(UNIT) $(GATE_NETLIST) $(BUILD)/gate/$(UNIT)

clean:
	rm -rf $(BUILD)
