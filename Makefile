# ============================================================================
# Makefile
# Lint, test, elaboration, formal, mutant and coverage targets
# ============================================================================

SHELL := /bin/bash

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

SEED         ?= 1
JOBS         ?= $(shell nproc)
TEST_TIMEOUT ?= 3600

# Top-level cases, run from one shared binary built from TOP_TB_F with
# +case=<name>
TOP_TESTS    ?= $(basename $(notdir $(wildcard dv/tests/cases/*.json)))
TOP_TB_F     ?= dv/tb/tb_top.f
TOP_MODULE   ?= tb_top

export SEED JOBS TEST_TIMEOUT TOP_TESTS TOP_TB_F TOP_MODULE TOP_OPT TOP_THREADS COVERAGE_CASES

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: check lint test elab formal mutants coverage synth pnr gls pe-chk clean

check:
	@scripts/check.sh

lint:
	@scripts/lint.sh

test:
	@scripts/run_tests.sh $(TESTS)

elab:
	@scripts/elab.sh

formal:
	@scripts/formal.sh

# Outside CI: the OpenROAD flow on ASAP7
synth:
	@scripts/flow.sh synth

pnr:
	@scripts/flow.sh pnr

# Unit netlists from reset in Icarus, then one top-level case with them. The
# case runs even when a reset check fails, and either failure fails the target.
gls:
	@status=0; scripts/gls.sh reset || status=1; scripts/gls.sh top || status=1; exit $$status

mutants:
	@scripts/mutants_run.sh

# Outside CI: a top build with the PE checkers bound, on short cases
PE_CHK_CASES ?= gemm_single_tile_store

pe-chk:
	@OUT=build/pe_chk TOP_TB_F=dv/tb/tb_top_pe_chk.f scripts/run_tests.sh $(PE_CHK_CASES)

coverage:
	@scripts/coverage.sh

clean:
	rm -rf build
