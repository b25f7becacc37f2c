# Jerez-ICE build entry points. Run from the repository root.
#   make lint      Verilator -Wall and slang on each shipped configuration, Verible format check
#   make elab      Yosys (read_slang): no latch, combinational loop, undriven or multiply driven net
#   make test      every unit and top-level test, closing "N passed, N failed" line
#   make sim       the default top-level simulation at zonal-gateway
#   make vectors VECTORS=FILE   JSON Lines vectors through the top level as look-aside jobs
#   make perf      cycle measurements of the zonal-gateway targets
#   make regress   the 10,000-job random acceptance run
#   make formal    SymbiYosys proofs of the small control cells
#   make mutants   deliberate test bugs, each on a copy, against the test that should catch it
#   make coverage  line, branch and cover-point coverage of the top-level tests (build/cov)
#   make synth UNIT=aes|ghash   synthesis and timing of one unit on ASAP7 (syn/)
#   make format    reformat the SystemVerilog sources in place

SHELL    := bash
CONFIGS  ?= zgw bc
NPROC    := $(shell nproc)
SV_SRCS   = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
VERIBLE_FLAGS := --flagfile=lint/verible_format.flags
VECTORS  ?= dv/tests/cases/vectors.jsonl
UNIT     ?= aes

.PHONY: all check formal mutants coverage lint lint-verilator lint-slang lint-format elab test sim vectors perf regress synth \
        format clean

all: check

# The test command of the README and of CI
check: lint elab formal test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@set -e; for c in $(CONFIGS); do \
	  echo "lint: verilator -Wall, configuration $$c"; \
	  verilator --lint-only -Wall -Irtl/common lint/verilator.vlt -f rtl/jice_$$c.f \
	    --top-module jice_top; \
	done

lint-slang:
	@set -e; for c in $(CONFIGS); do \
	  echo "lint: slang, configuration $$c"; \
	  slang -q -Irtl/common -f rtl/jice_$$c.f --top jice_top -Winferred-latch \
	    -Werror=inferred-latch; \
	done

lint-format:
	@echo "lint: verible-verilog-format --verify on $(words $(SV_SRCS)) files"
	@fail=0; for f in $(SV_SRCS); do \
	  verible-verilog-format $(VERIBLE_FLAGS) --verify $$f >/dev/null 2>&1 || \
	    { echo "needs formatting: $$f"; fail=1; }; \
	done; exit $$fail

elab:
	@set -e; for c in $(CONFIGS); do \
	  echo "elab: yosys read_slang, hierarchy, proc, check -assert, configuration $$c"; \
	  mkdir -p build/elab; \
	  yosys -q -l build/elab/$$c.log -p "read_slang -DJICE_NO_ASSERT -Irtl/common \
	    -f rtl/jice_$$c.f --top jice_top; hierarchy -check -top jice_top; proc; \
	    check -assert" >/dev/null; \
	  echo "elab: configuration $$c clean"; \
	done

test:
	@python3 dv/vectors/gen_vectors.py --check
	@dv/bin/run_tests dv

sim:
	@dv/bin/run_test dv/top/top_smoke && cat build/tests/top_smoke/run.log

vectors:
	@dv/bin/vectors $(VECTORS)

perf:
	@dv/bin/run_test dv/top/top_perf; rc=$$?; grep '^PERF' build/tests/top_perf/run.log; exit $$rc

formal:
	@dv/formal/run_formal

mutants:
	@dv/mutants/run_mutants

coverage:
	@dv/bin/run_coverage

regress:
	@TEST_TIMEOUT=7200 dv/bin/run_test dv/top/top_random +jobs=10000 +max_cycles=400000000

synth:
	@syn/run_synth $(UNIT)

format:
	@for f in $(SV_SRCS); do verible-verilog-format $(VERIBLE_FLAGS) --inplace $$f; done

clean:
	rm -rf build
