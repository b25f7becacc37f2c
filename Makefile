# Jerez-ICE build entry points. Run from the repository root.
#   make check     lint, elab, formal, test-rest, coverage and mutants (what CI runs; the
#                  top-level tests of the coverage lists run once, in coverage)
#   make lint      Verilator -Wall and slang on jice_top (default configuration) and on the
#                  wrapper with one engine per configuration, Verible format check
#   make elab      Yosys (read_slang) on the same two tops: no latch, combinational loop, undriven
#                  or multiply driven net
#   make test      every unit and top-level test, closing "N passed, N failed" line
#   make sim       the default top-level simulation at zonal-gateway
#   make vectors VECTORS=FILE   JSON Lines vectors through the top level as look-aside jobs
#   make perf      cycle measurements of the zonal-gateway targets (a MISSED target fails),
#                  the inline figures at body-controller as INFO; top_perf_next: the AES-CMAC
#                  and XPN targets
#   make regress [SEED=N]   the 10,000-job random acceptance run (SEED replaces the test's seed)
#   make formal    SymbiYosys proofs of the small control cells
#   make mutants   deliberate test bugs, each on a copy, against the test that should catch it
#   make coverage  line, branch and cover-point coverage of the top-level tests (build/cov)
#   make synth UNIT=aes|ghash|tag|core|ctx|top [CONFIG=zgw|bc|mid]   synthesis and timing on ASAP7
#   make pnr UNIT=<unit> [CONFIG=bc]   layout of one unit with the stock OpenROAD flow (hours;
#                  outside CI), then make pnr-report prints the table of every laid-out unit
#   make gatesim   the body-controller netlist of make synth UNIT=top CONFIG=bc, from X, through
#                  reset in Icarus with the platform's cell models (outside CI)
#   make format    reformat the SystemVerilog sources in place

SHELL    := bash
NPROC    := $(shell nproc)
# Model builds compile Verilator's runtime files (verilated.cpp and its siblings, the same in
# every model: 18 s of CPU time at -Os per model, 28 s with the constraint solver's interface)
# through ccache when it is installed, with the cache in build/ccache (a clean clone starts
# with an empty one), so a run compiles them once; a model's own files are compiled directly
# (dv/bin/objcache says why). Verilator's makefile reads OBJCACHE; make OBJCACHE= turns it off.
ifneq ($(shell command -v ccache),)
export OBJCACHE   := $(CURDIR)/dv/bin/objcache
export CCACHE_DIR := $(CURDIR)/build/ccache
endif
# One RTL file list for every configuration. Lint and elaboration tops: jice_top with its default
# configuration (zonal-gateway), and dv/elab/jice_elab_multi.sv with a zonal-gateway, a
# body-controller and a mid-range engine side by side (each top: name and extra sources).
RTL_INC   = -Irtl/common -Irtl/pkg
LINT_TOPS = jice_top: jice_elab_multi:dv/elab/jice_elab_multi.sv
SV_SRCS   = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
VERIBLE_FLAGS := --flagfile=lint/verible_format.flags
VECTORS  ?= dv/tests/cases/vectors.jsonl
UNIT     ?= aes

.PHONY: all check formal mutants coverage lint lint-verilator lint-slang lint-format elab test test-rest sim vectors perf regress synth \
        pnr pnr-report gatesim \
        format clean

all: check

# The test command of the README and of CI. The top-level tests of the coverage lists run once,
# on the coverage models of make coverage, which judges each with run_test's pass rule (a failing
# test fails make coverage); test-rest runs every other test. make test runs them all. The
# parts run one after the other, each ending with its wall time; the first that fails stops it.
CHECK_PARTS = lint elab formal test-rest coverage mutants
check:
	@for part in $(CHECK_PARTS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$part MUTANT_BASELINE_COV=build/cov; rc=$$?; \
	  echo "check: make $$part ended with exit code $$rc after $$(( $$(date +%s) - start )) s"; \
	  [ $$rc -eq 0 ] || exit $$rc; \
	done

# test-rest: the tests of the costliest models start first, one test per model before the tests
# that share it, so that no long build is left to run alone at the end and no job waits for a
# model that another builds.
# C++ optimization per model (CI_CXX_OPT, and CI_O1_TESTS at -O1): a build at -O0 costs about
# half the CPU time of one at -O1 (cmac_bc: 93 s against 178 s) and its runs about five to ten
# times as much, so a model is built at -O0 unless its tests' runs at -O1 cost more than about a
# sixth of its build. CI_O1_TESTS are those models: the crypto core's at body-controller (58 s
# of runs for a 178 s build), inline_bc (22 s, 97 s; 226 s of runs at -O0), inline_mid (16 s,
# 71 s) and the DMA units' (7 to 11 s for 30 to 64 s). Tests that share a model are listed
# together. make test builds all at -O1 (dv/bin/run_test's default). make mutants runs its
# baselines of unit tests at the same levels, on the models that test-rest built.
CI_FIRST_TESTS = cmac top_directed_mid core ram cmac_bc core_bc top_smoke_mid core_share \
                 ghash_take/zgw core_share_bc ghash_take
CI_CXX_OPT     = -O0
CI_O1_TESTS    = core_bc core_share_bc ghash_take inline_bc inline_mid rdma rdma_bc rdma_macro \
                 wdma wdma/cpl_page wdma_bc wdma_bc/cpl_page wdma_macro
# The C++ optimization of the mutants' copies (dv/mutants/run_mutants): -O0, but -O1 for
# inline_bc, whose run at -O0 (about 200 s) costs more than its build saves (about 25 s)
CI_MUTANT_O1   = inline_bc
CI_OPT_ENV     = TEST_CXX_OPT="$(CI_CXX_OPT)" TEST_O1="$(CI_O1_TESTS)"
test-rest:
	@python3 dv/vectors/gen_vectors.py --check
	@python3 dv/vectors/gen_macsec.py --check
	@python3 dv/vectors/gen_cmac.py --check
	@python3 dv/vectors/gen_macsec_xpn.py --check
	@dv/bin/gen_regs --check
	@TEST_EXCLUDE="$$(dv/bin/run_coverage --list)" TEST_FIRST="$(CI_FIRST_TESTS)" \
	  $(CI_OPT_ENV) dv/bin/run_tests dv

lint: lint-verilator lint-slang lint-format

# The two tops of lint-verilator and of elab run side by side (each is single-threaded); each
# log is printed whole once both have ended, and a failure of either fails the target.
lint-verilator:
	@mkdir -p build/lint; rm -f build/lint/*.rc; pids=""; for t in $(LINT_TOPS); do \
	  top=$${t%%:*}; \
	  ( verilator --lint-only -Wall $(RTL_INC) lint/verilator.vlt -f rtl/jice.f $${t#*:} \
	      --top-module $$top > build/lint/$$top.log 2>&1; echo $$? > build/lint/$$top.rc ) & \
	  pids="$$pids $$!"; \
	done; wait $$pids; fail=0; for t in $(LINT_TOPS); do \
	  top=$${t%%:*}; \
	  echo "lint: verilator -Wall, top $$top"; cat build/lint/$$top.log; \
	  [ "$$(cat build/lint/$$top.rc 2>/dev/null)" = 0 ] || { echo "lint: top $$top failed"; \
	    fail=1; }; \
	done; exit $$fail

lint-slang:
	@set -e; for t in $(LINT_TOPS); do \
	  echo "lint: slang, top $${t%%:*}"; \
	  slang -q $(RTL_INC) -f rtl/jice.f $${t#*:} --top $${t%%:*} -Winferred-latch \
	    -Werror=inferred-latch; \
	done

# --verify exits 0 on a file that Verible cannot parse (it leaves such a file unchanged), so
# each file is parsed first: a file the formatter cannot read fails the check. The formatter
# leaves long comments alone, so the 100-column limit is checked on every line as well.
lint-format:
	@echo "lint: verible-verilog-format --verify on $(words $(SV_SRCS)) files"
	@fail=0; for f in $(SV_SRCS); do \
	  if ! verible-verilog-syntax $$f >/dev/null 2>&1; then \
	    echo "cannot be parsed by Verible (format not checked): $$f"; fail=1; \
	  elif ! verible-verilog-format $(VERIBLE_FLAGS) --verify $$f >/dev/null 2>&1; then \
	    echo "needs formatting: $$f"; fail=1; \
	  fi; \
	done; \
	long=$$(awk 'length > 100 { print FILENAME ":" FNR ": " length " columns" }' $(SV_SRCS)); \
	if [ -n "$$long" ]; then echo "lines over 100 columns:"; echo "$$long"; fail=1; fi; \
	exit $$fail

elab:
	@mkdir -p build/elab; rm -f build/elab/*.rc; pids=""; for t in $(LINT_TOPS); do \
	  top=$${t%%:*}; \
	  ( yosys -q -l build/elab/$$top.log -p "read_slang -DJICE_NO_ASSERT $(RTL_INC) \
	      -f rtl/jice.f $${t#*:} --top $$top; hierarchy -check -top $$top; proc; \
	      check -assert" > /dev/null 2>&1; echo $$? > build/elab/$$top.rc ) & \
	  pids="$$pids $$!"; \
	done; wait $$pids; fail=0; for t in $(LINT_TOPS); do \
	  top=$${t%%:*}; \
	  echo "elab: yosys read_slang, hierarchy, proc, check -assert, top $$top"; \
	  if [ "$$(cat build/elab/$$top.rc 2>/dev/null)" = 0 ]; then echo "elab: top $$top clean"; \
	  else echo "elab: top $$top failed (log: build/elab/$$top.log)"; tail -20 build/elab/$$top.log; \
	    fail=1; fi; \
	done; exit $$fail

test:
	@python3 dv/vectors/gen_vectors.py --check
	@python3 dv/vectors/gen_macsec.py --check
	@python3 dv/vectors/gen_cmac.py --check
	@python3 dv/vectors/gen_macsec_xpn.py --check
	@dv/bin/gen_regs --check
	@dv/bin/run_tests dv

sim:
	@dv/bin/run_test dv/top/top_smoke && cat build/tests/top_smoke/run.log

vectors:
	@dv/bin/vectors $(VECTORS)

perf:
	@rc=0; for t in top_perf top_perf_bc top_perf_next top_perf_next_bc; do \
	  dv/bin/run_test dv/top/$$t || rc=1; grep '^PERF' build/tests/$$t/run.log; \
	done; exit $$rc

formal:
	@dv/formal/run_formal

# make check passes MUTANT_BASELINE_COV=build/cov: the top-level tests that its coverage part
# has just passed are the mutants' baselines of those tests (dv/mutants/run_mutants)
mutants:
	@$(CI_OPT_ENV) MUTANT_O1="$(CI_MUTANT_O1)" MUTANT_BASELINE_COV="$(MUTANT_BASELINE_COV)" \
	  dv/mutants/run_mutants

# Exit code 2 of run_coverage: the goals are met and a test of its lists is a listed known
# failure, which does not fail the run (as in run_tests); any other non-zero code does
coverage:
	@dv/bin/run_coverage; rc=$$?; [ $$rc -eq 0 ] || [ $$rc -eq 2 ]

regress:
	@TEST_TIMEOUT=7200 dv/bin/run_test dv/top/top_random +jobs=10000 +max_cycles=400000000 \
	  $(if $(SEED),+seed=$(SEED))

synth:
	@syn/run_synth $(UNIT) $(CONFIG)

pnr:
	@syn/run_pnr $(UNIT) $(or $(CONFIG),bc)

pnr-report:
	@python3 syn/pnr_report.py build/pnr/*/

gatesim:
	@dv/bin/run_gatesim

format:
	@for f in $(SV_SRCS); do verible-verilog-format $(VERIBLE_FLAGS) --inplace $$f; done

clean:
	rm -rf build
