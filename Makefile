# Redondo-DCLS build and check targets
SHELL := /bin/bash
BUILD_DIR ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator

RTL_FULL := rtl/full.f
RTL_REDUCED := rtl/reduced.f

.PHONY: all lint lint-full lint-reduced lint-triple lint-triple-full lint-triple-reduced elab-triple test sweep measure elab formal mutants coverage model synth pnr gls clean

all: lint elab test

lint: lint-full lint-reduced lint-triple
	python3 dv/mutants/operators.py check dv/mutants/mutants.tsv

lint-full lint-reduced: lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f rtl/$*.f -f rtl/sim.f --top-module rdd_top
	slang -q --top rdd_top -f rtl/$*.f -f rtl/sim.f

# Triple-core builds, full size and reduced
TRIPLE_LIST_full := rtl/triple.f
TRIPLE_LIST_reduced := rtl/triple_reduced.f

lint-triple: lint-triple-full lint-triple-reduced

lint-triple-full lint-triple-reduced: lint-triple-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(TRIPLE_LIST_$*) -f rtl/sim.f --top-module rdd_top
	slang -q --top rdd_top -f $(TRIPLE_LIST_$*) -f rtl/sim.f

elab: elab-triple
	@mkdir -p $(BUILD_DIR)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/elab/elab.log -s syn/elab.ys

elab-triple:
	@mkdir -p $(BUILD_DIR)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/elab/elab_triple.log -s syn/elab_triple.ys

# Unit and top-level simulations, built with coverage unless RDD_COVERAGE=0; NAME selects
# tests, for example NAME=unit/rcm
test:
	dv/run_tests.sh $(BUILD_DIR)/sim '$(NAME)'

# Top-level and reduced lines again with SEEDS more seeds each (outside CI), for example
# make sweep SEEDS=10 NAME='reduced/.*'
SEEDS ?= 10
sweep:
	RDD_COVERAGE=0 RDD_SEEDS=$(SEEDS) dv/run_tests.sh $(BUILD_DIR)/sweep '$(NAME)'

# Target figures from the top-level tests that measure them
MEASURE_TESTS := top/(cmp_.*|sig_.*|stall|program_.*|split_.*)|top3/(vote_.*|droop_.*|stall|program_.*)
# The figures are printed even when a test fails, and the target then fails with it. A listed
# known failure does not fail dv/run_tests.sh, so it does not fail this target either. The logs
# are globbed by the shell because make expands the recipe before the tests write them.
measure:
	@dv/run_tests.sh $(BUILD_DIR)/sim '$(MEASURE_TESTS)'; status=$$?; \
	cat $(BUILD_DIR)/sim/top/*.log $(BUILD_DIR)/sim/top3/*.log 2>/dev/null | awk '$$1 == "MEASURE" { n[$$2]++; v = $$3 + 0; \
	  if (!($$2 in lo) || v < lo[$$2]) lo[$$2] = v; if (!($$2 in hi) || v > hi[$$2]) hi[$$2] = v } \
	  END { if (length(n) == 0) { print "no measurement found"; exit 1 } \
	  for (k in n) printf "%-20s runs %3d  min %8.2f  max %8.2f\n", k, n[k], lo[k], hi[k] }' || status=1; \
	[ $$status = 0 ] || echo "make measure: a measurement test failed, see above" >&2; \
	exit $$status

# Line, branch, expression and cover-point figures from the data that make test left
coverage:
	python3 dv/coverage/report.py $(BUILD_DIR)/sim

# Deliberate one-line faults, each on a copy of the tree against its test
mutants:
	dv/mutants/run.sh

# SymbiYosys proofs on the reduced build
formal:
	formal/run.sh

# rumur comes from Debian; install it where it is missing
model:
	@command -v rumur >/dev/null || { apt-get update -qq && \
	  DEBIAN_FRONTEND=noninteractive apt-get install -y -qq rumur >/dev/null; } || \
	  { echo "make model: rumur is missing and apt-get could not install it" >&2; exit 1; }
	@command -v rumur >/dev/null || { echo "make model: rumur still not found" >&2; exit 1; }
	$(MAKE) -C model

# ASAP7 synthesis and timing (RDD_SIZE=triple for the triple build), layout unit by unit, and
# the gate-level checks (outside CI)
synth:
	syn/synth.sh $(BUILD_DIR)/syn

pnr: synth
	syn/pnr.sh $(BUILD_DIR)/syn
	RDD_SYN_DIR=$(BUILD_DIR)/syn RDD_GLS_DIR=$(BUILD_DIR)/gls syn/gls/run.sh

gls:
	RDD_SYN_DIR=$(BUILD_DIR)/syn RDD_GLS_DIR=$(BUILD_DIR)/gls syn/gls/run.sh

clean:
	rm -rf $(BUILD_DIR)
