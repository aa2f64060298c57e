# Eder-QRS build, lint and test

NUM_TONES ?= 8
MAX_WINDOW ?= 256
NUM_PEERS ?= 7

BUILD := build
RTL_F := rtl/eqr.f
SVA_F := rtl/eqr_sva.f

# Shipped builds: default and each range end
BUILDS := 8_256_7 1_256_7 8_64_7 8_512_7 8_256_0

# Build name to defines, for example 8_256_7
defines = $$(echo $$b | awk -F_ '{printf "$(1)EQR_NUM_TONES=%s $(1)EQR_MAX_WINDOW=%s $(1)EQR_NUM_PEERS=%s", $$1, $$2, $$3}')

.PHONY: all lint lint-verilator lint-slang test elab mutants clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint: verilator build $$b"; \
	  verilator --lint-only -Wall --top-module eqr_top -f $(RTL_F) $(call defines,+define+) || exit 1; \
	  echo "lint: verilator build $$b with bound checkers, whose ports take whole structs"; \
	  verilator --lint-only -Wall -Wno-UNUSEDSIGNAL --top-module eqr_top -f $(RTL_F) -f $(SVA_F) \
	    $(call defines,+define+) || exit 1; \
	done
	@echo "lint: verilator passed on $(words $(BUILDS)) builds"

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint: slang build $$b"; \
	  slang -q --top eqr_top -f $(RTL_F) -f $(SVA_F) $(call defines,-D) || exit 1; \
	done
	@echo "lint: slang passed on $(words $(BUILDS)) builds"

elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab: yosys build $$b"; \
	  DEFS=$(call defines,-D); \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$b.log \
	    -p "read_slang $$DEFS --top eqr_top $$(tr '\n' ' ' < $(RTL_F)); tcl syn/elab_check.tcl" \
	    || { echo "elab: build $$b FAILED, see $(BUILD)/elab/$$b.log"; exit 1; }; \
	done
	@echo "elab: passed on $(words $(BUILDS)) builds"

include dv/model/model.mk
include dv/unit/nco/nco.mk
include dv/unit/seq/seq.mk
include dv/unit/integ/integ.mk
include dv/tb.mk
include dv/coverage/coverage.mk
include formal/formal.mk
include syn/synth.mk
include dv/netlist/netlist.mk

test: model-test nco-test integ-test seq-test tb-test tb-test-ends

# Mutants of the units whose tests run in CI
mutants:
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)

MUTANT_JOBS ?= 4

clean:
	rm -rf $(BUILD)
