# Cheongju-RoE build, lint and test targets

CJ_ROOT := $(abspath .)
export CJ_ROOT
BUILD   ?= $(CJ_ROOT)/build
TOP     := cj_roe_top
RTL_F   := rtl/cj_roe_top.f
PYTHON  ?= python3
JOBS    ?= $(shell nproc)

# Compiler cache shared by the test build and the mutant copies
CJ_CCACHE_DIR ?= $(BUILD)/ccache
export CJ_CCACHE_DIR

# Mutant rows of these tests run; empty means every row
MUTANT_TESTS ?=

# Mutant copies at once; empty means one less than the cores, two at least
MUTANT_JOBS ?=

# Top-level bench builds of mutant copies at once
MUTANT_BUILDS ?= 3

# Proofs that run at once
FORMAL_JOBS ?= 2

# Coverage report over these tests; empty means all of dv/tests.txt
COVERAGE_TESTS ?=

.PHONY: all lint lint-verilator lint-slang lint-format lint-docs regs elab ram-macros test test-long coverage mutants model formal synth timing pnr clean

all: lint elab test

lint: lint-verilator lint-slang lint-format lint-docs

lint-verilator:
	verilator --lint-only -Wall -f $(RTL_F) --top-module $(TOP)

lint-slang:
	slang -f $(RTL_F) --top $(TOP) -Wextra -Werror --error-limit=50

# Every RTL source in Verible's default format
lint-format:
	@status=0; for file in $(filter-out rtl/include/cj_regmap.vh,$(wildcard rtl/*.v rtl/include/*.vh)); do \
	  verible-verilog-format --verify $$file > /dev/null || { echo "not in Verible format: $$file"; status=1; }; \
	done; exit $$status

# Generated register files against their table, the table against the
# register chapter, and top-level ports against the interface chapter
lint-docs:
	rm -rf $(BUILD)/regs
	$(PYTHON) dv/scripts/gen_regs.py --root $(CJ_ROOT) --out $(BUILD)/regs
	diff -u sw/cj_roe_regs.h $(BUILD)/regs/sw/cj_roe_regs.h
	diff -u rtl/include/cj_regmap.vh $(BUILD)/regs/rtl/include/cj_regmap.vh
	diff -u dv/tb/cj_tb_regs.svh $(BUILD)/regs/dv/tb/cj_tb_regs.svh
	$(PYTHON) dv/scripts/gen_regs.py --root $(CJ_ROOT) --check
	$(PYTHON) dv/scripts/check_top_ports.py --root $(CJ_ROOT)

# Rewrites the register header, map and testbench constants from the table
regs:
	$(PYTHON) dv/scripts/gen_regs.py --root $(CJ_ROOT)

elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -s syn/elab.ys

ram-macros:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/ram_sp_macros.log -s syn/ram_sp_macros.ys

# The benches are always built with coverage, so one run of make test leaves
# the data that make coverage merges and checks
test:
	$(PYTHON) dv/run_tests.py --coverage --build $(BUILD) --jobs $(JOBS) --timeout 2400

test-long:
	$(PYTHON) dv/run_tests.py --coverage --build $(BUILD) --jobs $(JOBS) --timeout 5400 --list dv/tests_long.txt

coverage:
	$(PYTHON) dv/scripts/coverage_report.py --build $(BUILD) $(COVERAGE_TESTS)

# Copies are built like make test, so the compiler cache serves them
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --coverage --build $(BUILD)/mutants --tests "$(MUTANT_TESTS)" --builds $(MUTANT_BUILDS) $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

model:
	mkdir -p $(BUILD)/model
	$(MAKE) -C model BUILD=$(BUILD)/model

formal:
	$(MAKE) -C formal formal JOBS=$(FORMAL_JOBS)

synth:
	$(MAKE) -C syn synth SYN_BUILD=$(BUILD)/syn

timing:
	$(MAKE) -C syn timing SYN_BUILD=$(BUILD)/syn

pnr:
	$(MAKE) -C syn pnr SYN_BUILD=$(BUILD)/syn

clean:
	rm -rf $(BUILD)
