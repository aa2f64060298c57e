# Window queue flush unit test

WINDOW_DIR := dv/unit/window
WINDOW_BUILD := build/window_unit
WINDOW_BIN := $(WINDOW_BUILD)/Vtb_window
WINDOW_RTL := rtl/eqr_pkg.sv rtl/eqr_acq_window.sv

.PHONY: window-build window-test

$(WINDOW_BIN): $(WINDOW_RTL) $(WINDOW_DIR)/tb_window.sv $(WINDOW_DIR)/window.mk
	@mkdir -p $(WINDOW_BUILD)
	@echo "window-test: building the window queue testbench"
	verilator --binary -j 2 --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -O2 \
	  --timescale 1ns/1ps --top-module tb_window --Mdir $(WINDOW_BUILD)/obj -o ../Vtb_window \
	  $(WINDOW_RTL) $(WINDOW_DIR)/tb_window.sv \
	  > $(WINDOW_BUILD)/build.log 2>&1 || { cat $(WINDOW_BUILD)/build.log; exit 1; }

window-build: $(WINDOW_BIN)

window-test: $(WINDOW_BIN)
	@$(WINDOW_BIN) | tee $(WINDOW_BUILD)/run.log
	@grep -q "^window-test: PASSED" $(WINDOW_BUILD)/run.log
