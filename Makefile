# Redondo-DCLS build and check targets
SHELL := /bin/bash
BUILD_DIR ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator

RTL_FULL := rtl/full.f
RTL_REDUCED := rtl/reduced.f

.PHONY: all lint lint-full lint-reduced test elab model clean unit top

all: lint elab test

lint: lint-full lint-reduced

lint-full lint-reduced: lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f rtl/$*.f -f rtl/sim.f --top-module rdd_top
	slang -q --top rdd_top -f rtl/$*.f -f rtl/sim.f

elab:
	@mkdir -p $(BUILD_DIR)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/elab/elab.log -s syn/elab.ys

# Unit and top-level simulations; NAME selects one test, for example NAME=unit/rcm
test:
	dv/run_tests.sh $(BUILD_DIR)/sim $(NAME)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD_DIR)
