# =============================================================================
# Makefile : lint, test, coverage, elab, formal, mutants, synth and layout entry points
# =============================================================================

SHELL      := /bin/bash
export TMPDIR := /tmp

TOP        := cht_tm
FILELIST   := rtl/cht_tm.f
BUILDS     := large small
JOBS       ?= $(shell nproc)
COVERAGE   ?= 0

.PHONY: all lint lint-verilator lint-slang test coverage elab formal mutants model synth pnr clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "verilator -Wall, $$build build"; \
	  verilator --lint-only -Wall --timing rtl/lint/waivers.vlt -f $(FILELIST) \
	    --top-module $(TOP) +define+CHT_BUILD_$${build^^} || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "slang, $$build build"; \
	  slang -q -f $(FILELIST) --top $(TOP) -D CHT_BUILD_$${build^^} || exit 1; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# COVERAGE=1 builds every test with line, branch and cover point coverage,
# and make coverage then merges the data of the passing tests and checks it.
# The mutant builds must be run with COVERAGE=1 as well, or they miss the
# objects of the test builds in the compiler cache.
test:
	python3 scripts/run_tests.py --jobs $(JOBS) $(if $(filter 1,$(COVERAGE)),--coverage) $(TESTS)

coverage:
	python3 scripts/coverage.py

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------

elab:
	@for build in $(BUILDS); do \
	  echo "yosys elaboration, $$build build"; \
	  CHT_BUILD=$$build yosys -q -c syn/elab.tcl || exit 1; \
	done

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------

formal:
	bash scripts/run_formal.sh

# -----------------------------------------------------------------------------
# Mutants and model checking
# -----------------------------------------------------------------------------

mutants:
	python3 scripts/mutants.py run

# -----------------------------------------------------------------------------
# Synthesis and layout
# -----------------------------------------------------------------------------

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf build
