# =============================================================================
# Makefile
# Lint, test, elaboration and model targets
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
VERIBLE    ?= verible-verilog-format
RUMUR      ?= rumur
CC         ?= cc

RTL_F      := rtl/snz_d2d.f
TOP        := snz_d2d_top
BUILDS     := large small
TOP_BUILDS := large small large_fec small_fec small_mix large_mix
SMALL_large := 0
SMALL_small := 1

# FEC builds are linted and elaborated beside the released builds
FEC_BUILDS := large_fec small_fec
SMALL_large_fec := 0
SMALL_small_fec := 1
FEC_large_fec   := 1
FEC_small_fec   := 1

VLINT      := rtl/lint/waivers.vlt

UNITS      := cxs_ingress cxs_egress packer unpacker lane link link_fec link_mgr fec selftest
TOP_TESTS  := $(shell cat dv/tests/*tests.txt 2>/dev/null | grep -v '^\s*\#' | awk '{print $$1}')

.PHONY: all lint format-check elab test test-unit test-top coverage coverage-report regress model mutants clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS) $(FEC_BUILDS))

# Verible format of every RTL file, with the settings in rtl/lint
format-check:
	VERIBLE_FORMAT=$(VERIBLE) scripts/check_format.sh

lint-%: format-check
	$(VERILATOR) --lint-only -Wall $(VLINT) -f $(RTL_F) --top-module $(TOP) -GSMALL=$(SMALL_$*) \
	  $(if $(FEC_$*),-GFEC=$(FEC_$*))
	$(SLANG) --quiet -f $(RTL_F) --top $(TOP) -G SMALL=$(SMALL_$*) $(if $(FEC_$*),-G FEC=$(FEC_$*))

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS) $(FEC_BUILDS))

# Yosys checks each distinct module for latches, conflicting or missing
# drivers and loops. Verilator orders the whole design and fails on a loop
# that crosses module ports.
elab-%:
	@mkdir -p $(BUILD)/elab/$*
	ELAB_DIR=$(BUILD)/elab/$* SMALL=$(SMALL_$*) FEC=$(or $(FEC_$*),0) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD)/elab/elab_$*.log -c syn/elab.tcl
	$(VERILATOR) --cc --timing -Wno-fatal -Wno-lint -Wno-style -Werror-UNOPTFLAT -Werror-ALWCOMBORDER \
	  -f $(RTL_F) --top-module $(TOP) -GSMALL=$(SMALL_$*) $(if $(FEC_$*),-GFEC=$(FEC_$*)) \
	  -j $(JOBS) -Mdir $(BUILD)/elab/$*/loops

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: test-unit test-top
	@scripts/summarize.sh $(BUILD)/results

test-unit: $(foreach u,$(UNITS),$(foreach b,$(BUILDS),unit-$(u)-$(b))) unit-cxs_ingress-nocheck \
  unit-packer-fec

unit-%:
	@mkdir -p $(BUILD)/results
	scripts/run_unit.sh $(word 1,$(subst -, ,$*)) $(word 2,$(subst -, ,$*)) $(BUILD)

# The FEC builds set FEC on both dies, the mix builds on die A only
test-top: $(foreach b,$(TOP_BUILDS),top-$(b))

top-%:
	@mkdir -p $(BUILD)/results
	scripts/run_top.sh $* $(BUILD)

# -----------------------------------------------------------------------------
# Coverage: every test of make test on instrumented builds, merged
# -----------------------------------------------------------------------------
COV_DIR    ?= $(BUILD)/coverage
EXCLUSIONS := dv/coverage/exclusions.txt

coverage:
	rm -rf $(COV_DIR)/results
	-COVERAGE=1 $(MAKE) -k BUILD=$(COV_DIR) test-unit test-top
	-scripts/summarize.sh $(COV_DIR)/results
	$(MAKE) coverage-report COV_DIR=$(COV_DIR)

# The report alone, from the data files that instrumented unit and top-level
# runs left in COV_DIR (CI reports from the runs of its own tests)
coverage-report:
	ls $(COV_DIR)/unit_*/coverage/*.dat $(COV_DIR)/top_*/coverage/*.dat 2>/dev/null | sort >$(COV_DIR)/inputs.txt
	test -s $(COV_DIR)/inputs.txt
	verilator_coverage --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/inputs.txt)
	rm -rf $(COV_DIR)/annotated
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat
	scripts/coverage_report.py $(COV_DIR)/merged.dat --exclusions $(EXCLUSIONS) \
	  --uncovered $(COV_DIR)/uncovered.txt

# -----------------------------------------------------------------------------
# Protocol models and the seed regression, outside CI
# -----------------------------------------------------------------------------
model:
	scripts/run_models.sh $(BUILD)/model

regress:
	scripts/run_regress.sh $(BUILD)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line test bugs, applied to copies
# -----------------------------------------------------------------------------
mutants:
	scripts/run_mutants.sh $(BUILD)

# -----------------------------------------------------------------------------
# Synthesis and timing on ASAP7, outside CI
# -----------------------------------------------------------------------------
include syn/synth.mk
include syn/pnr.mk
include dv/formal/formal.mk
include dv/gate/gate.mk
