# ============================================================================
# Makefile : build, lint and test targets for Lynton-BPD
# ============================================================================

SHELL  := /bin/bash
BUILDS := small large
# Post-processor blocks that lbp_top does not instantiate yet, linted alone
UNPLACED := $(basename $(notdir $(wildcard rtl/core/lbp_osd.v rtl/core/lbp_osd_*.v)))
PYTHON ?= python3

.PHONY: all lint test elab coverage test-unit test-model test-top accuracy \
        lengths perf perf-short perf-model mutants formal synth pnr gls clean regress-long \
        accuracy-rtl loads-large engine-large

all: lint elab test

# ----------------------------------------------------------------------------
# Lint: Verible format, then Verilator -Wall and slang on each build
# ----------------------------------------------------------------------------
lint:
	@echo "lint verible-verilog-format"; fails=0; \
	for f in $$(git ls-files 'rtl/*.v'); do \
	  verible-verilog-format --flagfile=rtl/lint/verible_format.flags --verify $$f > /dev/null \
	    || { echo "format differs: $$f"; fails=1; }; \
	done; exit $$fails
	@set -e; for b in $(BUILDS); do \
	  echo "lint verilator $$b"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/lbp_$$b.f --top-module lbp_top; \
	  echo "lint slang $$b"; \
	  slang -q --error-limit 50 -f rtl/lbp_$$b.f --top lbp_top; \
	done
	@set -e; for b in $(BUILDS); do for m in $(UNPLACED); do \
	  echo "lint verilator slang $$b $$m"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt +incdir+rtl/include \
	    +incdir+rtl/include/$$b rtl/core/lbp_osd*.v rtl/core/lbp_stall.v --top-module $$m; \
	  slang -q --error-limit 50 -Irtl/include -Irtl/include/$$b rtl/core/lbp_osd*.v rtl/core/lbp_stall.v \
	    --top $$m; \
	done; done

# ----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design of each build
# ----------------------------------------------------------------------------
elab:
	@set -e; mkdir -p build/elab; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  BUILD=$$b yosys -q -l build/elab/$$b.log -c syn/elab.tcl; \
	done
	@set -e; for b in $(BUILDS); do \
	  echo "elab $$b lbp_osd"; \
	  BUILD=$$b UNPLACED_TOP=lbp_osd yosys -q -l build/elab/$${b}_lbp_osd.log -c syn/elab.tcl; \
	done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	@bash dv/scripts/run_tests.sh

test-unit:
	@bash dv/scripts/run_tests.sh unit

test-model:
	@bash dv/scripts/run_tests.sh model

test-top:
	@bash dv/scripts/run_tests.sh top

# Line, branch and cover point figures over the runs of make test
coverage: test
	@$(PYTHON) dv/scripts/coverage.py

accuracy:
	PYTHONPATH=. $(PYTHON) -m dv.model.accuracy --instances 20000

# Outside CI: several thousand random windows, and accuracy instances in RTL
REGRESS_SEEDS   ?= 200
REGRESS_OSD_SEEDS ?= 40
ACCURACY_ORDERS ?= flooding layered
ACCURACY_JOBS   ?= 500
ACCURACY_OSD    ?= 1

regress-long:
	@bash dv/scripts/run_regress.sh long $(REGRESS_SEEDS) small $(REGRESS_OSD_SEEDS)

accuracy-rtl:
	@bash dv/scripts/run_regress.sh accuracy "$(ACCURACY_ORDERS)" $(ACCURACY_JOBS) $(ACCURACY_OSD)

# The engine control unit test at the large build's sizes
engine-large:
	@LBP_COVERAGE=0 bash dv/scripts/run_unit.sh engine_ctrl baseline large

loads-large:
	@set -e; for c in observable_positions_large load_stop_large failed_load_then_smaller_large; do \
	  bash dv/scripts/run_case.sh $$c large; \
	done

lengths:
	PYTHONPATH=. $(PYTHON) -m dv.model.compiler --build small
	PYTHONPATH=. $(PYTHON) -m dv.model.compiler --build large

# ----------------------------------------------------------------------------
# Performance: iteration period and window latency on the large build
# ----------------------------------------------------------------------------
# PERF_CODES picks the codes, for example PERF_CODES=w32,hgp
PERF_CODES ?= random,qc,w32,hgp,w32c12,qcnohint,osd

perf:
	PYTHONPATH=. $(PYTHON) -m dv.model.perf --form full --codes $(PERF_CODES)

perf-short:
	PYTHONPATH=. $(PYTHON) -m dv.model.perf --form short --codes $(PERF_CODES)

perf-model:
	PYTHONPATH=. $(PYTHON) -m dv.model.perf --form full --model-only --codes $(PERF_CODES)

mutants:
	@bash dv/mutants/run_mutants.sh

# ----------------------------------------------------------------------------
# Formal: SymbiYosys proofs of dv/formal at small sizes
# ----------------------------------------------------------------------------
# At most three tasks at once, fewer on a machine of fewer cores
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$((n < 3 ? n : 3)))
formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run_formal.sh

# ----------------------------------------------------------------------------
# Synthesis: ORFS and OpenSTA at the slow corner, outside CI
# ----------------------------------------------------------------------------
# SYNTH_RUNS picks the runs, for example SYNTH_RUNS="large:lbp_vpu", and
# SYNTH_JOBS the number of flows run at once
SYNTH_JOBS ?= 1
synth:
	@SYNTH_JOBS=$(SYNTH_JOBS) bash syn/run_synth.sh $(SYNTH_RUNS)

# ----------------------------------------------------------------------------
# Layout and gate-level simulation, outside CI
# ----------------------------------------------------------------------------
# PNR_RUNS picks the layout runs, for example PNR_RUNS="small:lbp_loader",
# and PNR_CORES the cores of each. PNR_STEP=ports stops every run after
# its port-path check. gls needs the netlist of
# make synth SYNTH_RUNS=small:lbp_top.
PNR_CORES ?= 3
PNR_STEP  ?=
pnr:
	@PNR_CORES=$(PNR_CORES) PNR_STEP=$(PNR_STEP) bash syn/run_pnr.sh $(PNR_RUNS)

gls:
	@bash dv/scripts/run_gls.sh all

clean:
	rm -rf build
