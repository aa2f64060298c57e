# Integrator and discriminator unit test

NUM_TONES ?= 8
MAX_WINDOW ?= 256
NUM_PEERS ?= 7
INTEG_SEED ?= 1

INTEG_DIR := dv/unit/integ
INTEG_BUILD := build/integ_unit/t$(NUM_TONES)_w$(MAX_WINDOW)_p$(NUM_PEERS)
INTEG_BIN := $(INTEG_BUILD)/Vtb_integ
INTEG_LIB := $(INTEG_BUILD)/libinteg_ref.a
INTEG_RTL := rtl/eqr_pkg.sv rtl/eqr_ram_1p.sv rtl/eqr_integ_lane.sv rtl/eqr_integrator.sv \
	rtl/eqr_booth_encoder.sv rtl/eqr_booth_rows.sv rtl/eqr_disc_lane.sv rtl/eqr_discriminator.sv
INTEG_SVA := rtl/sva/eqr_integrator_sva.sv rtl/sva/eqr_discriminator_sva.sv
INTEG_DEFINES := +define+EQR_NUM_TONES=$(NUM_TONES) +define+EQR_MAX_WINDOW=$(MAX_WINDOW) \
	+define+EQR_NUM_PEERS=$(NUM_PEERS)
INTEG_CFLAGS := -std=gnu11 -O2 -Wall -Wextra \
	-DEQR_NUM_TONES=$(NUM_TONES) -DEQR_MAX_WINDOW=$(MAX_WINDOW) -DEQR_NUM_PEERS=$(NUM_PEERS)

.PHONY: integ-build integ-test

$(INTEG_LIB): $(INTEG_DIR)/integ_ref.c $(INTEG_DIR)/integ.mk
	@mkdir -p $(INTEG_BUILD)/c
	@echo "integ-test: compiling the reference"
	gcc $(INTEG_CFLAGS) -c $(INTEG_DIR)/integ_ref.c -o $(INTEG_BUILD)/c/integ_ref.o
	rm -f $@
	ar rcs $@ $(INTEG_BUILD)/c/integ_ref.o

# Bound checkers and bench functions take whole buses and use part of them
$(INTEG_BIN): $(INTEG_RTL) $(INTEG_SVA) $(INTEG_DIR)/tb_integ.sv $(INTEG_LIB) $(INTEG_DIR)/integ.mk
	@echo "integ-test: building NUM_TONES=$(NUM_TONES) MAX_WINDOW=$(MAX_WINDOW)"
	@# Verilator does not track the C library, so drop the old binary to force a relink
	rm -f $@
	verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	  --x-assign unique --x-initial unique -O2 --timescale 1ns/1ps --top-module tb_integ \
	  $(INTEG_DEFINES) --Mdir $(INTEG_BUILD)/obj -o ../Vtb_integ \
	  $(INTEG_RTL) $(INTEG_SVA) $(INTEG_DIR)/tb_integ.sv $(abspath $(INTEG_LIB)) -LDFLAGS -lm \
	  > $(INTEG_BUILD)/build.log 2>&1 || { cat $(INTEG_BUILD)/build.log; exit 1; }
	@echo "integ-test: testbench built"

integ-build: $(INTEG_BIN)

integ-test: $(INTEG_BIN)
	$(INTEG_BIN) +verilator+rand+reset+2 +verilator+seed+$(INTEG_SEED) +seed=$(INTEG_SEED)
