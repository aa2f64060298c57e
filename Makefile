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

# Side-by-side jobs of lint, elab, the unit tests and the proofs
JOBS ?= $(shell nproc)

FORMAT_FILES := $(sort $(wildcard rtl/*.sv rtl/sva/*.sv))

.PHONY: all lint lint-format lint-verilator lint-slang test unit-test elab mutants clean

all: lint test elab

# Run every lint job side by side, each job's output kept together
lint:
	@echo "lint: format, Verilator and slang on $(words $(BUILDS)) builds, $(JOBS) jobs"
	@$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget lint-format \
	  $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-checkers-,$(BUILDS)) \
	  $(addprefix lint-slang-,$(BUILDS))
	@echo "lint: passed on $(words $(BUILDS)) builds"

lint-format:
	@command -v verible-verilog-format >/dev/null || { echo "lint: verible-verilog-format is missing"; exit 1; }
	@test -n "$(FORMAT_FILES)" || { echo "lint: no SystemVerilog files found"; exit 1; }
	@failed=0; \
	for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "lint: $$file is not formatted"; failed=1; }; \
	done; \
	[ $$failed -eq 0 ] || exit 1
	@echo "lint: $(words $(FORMAT_FILES)) files formatted"

lint-verilator:
	@$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget $(addprefix lint-verilator-,$(BUILDS)) \
	  $(addprefix lint-checkers-,$(BUILDS))
	@echo "lint: verilator passed on $(words $(BUILDS)) builds"

lint-slang:
	@$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget $(addprefix lint-slang-,$(BUILDS))
	@echo "lint: slang passed on $(words $(BUILDS)) builds"

lint-verilator-%:
	@b=$*; echo "lint: verilator build $$b"; \
	  verilator --lint-only -Wall --top-module eqr_top -f $(RTL_F) $(call defines,+define+)

lint-checkers-%:
	@b=$*; echo "lint: verilator build $$b with bound checkers, whose ports take whole structs"; \
	  verilator --lint-only -Wall -Wno-UNUSEDSIGNAL --top-module eqr_top -f $(RTL_F) -f $(SVA_F) \
	    $(call defines,+define+)

lint-slang-%:
	@b=$*; echo "lint: slang build $$b"; \
	  slang -q --top eqr_top -f $(RTL_F) -f $(SVA_F) $(call defines,-D)

elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget $(addprefix elab-,$(BUILDS))
	@echo "elab: passed on $(words $(BUILDS)) builds"

elab-%:
	@b=$*; echo "elab: yosys build $$b"; \
	  DEFS=$(call defines,-D); \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$b.log \
	    -p "read_slang $$DEFS --top eqr_top $$(tr '\n' ' ' < $(RTL_F)); tcl syn/elab_check.tcl" \
	    || { echo "elab: build $$b FAILED, see $(BUILD)/elab/$$b.log"; exit 1; }

include dv/model/model.mk
include dv/unit/nco/nco.mk
include dv/unit/seq/seq.mk
include dv/unit/integ/integ.mk
include dv/unit/window/window.mk
include dv/tb.mk
include dv/coverage/coverage.mk
include formal/formal.mk
include syn/units.mk
include syn/synth.mk
include dv/netlist/netlist.mk

# The default build's suite runs once, with coverage and assertions on, and make coverage reads
# its data. Another build runs its suite in one process.
test: unit-test $(if $(filter 8_256_7,$(NUM_TONES)_$(MAX_WINDOW)_$(NUM_PEERS)),tb-suite,tb-test) tb-test-ends

unit-test:
	@$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget model-test nco-test integ-test seq-test window-test

# Mutants of the units whose tests run in CI, each copy built with two jobs
MUTANT_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

mutants:
	TB_JOBS=2 python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
