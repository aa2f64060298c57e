# NCO unit test

NCO_DIR := dv/unit/nco
NCO_BUILD := $(BUILD)/nco
NCO_SRC := rtl/eqr_pkg.sv rtl/eqr_booth_encoder.sv rtl/eqr_booth_rows.sv rtl/eqr_nco_table.sv \
  rtl/eqr_nco_slope.sv rtl/eqr_nco_quadrant.sv \
  rtl/eqr_nco.sv $(NCO_DIR)/tb_nco.sv

.PHONY: nco-build nco-test

nco-build: $(NCO_BUILD)/Vtb_nco

# Package parameters that only other units use are not reported in this build

$(NCO_BUILD)/Vtb_nco: $(NCO_SRC)
	@mkdir -p $(NCO_BUILD)
	@echo "nco-test: building the testbench"
	verilator --binary --timing -Wall -Wno-UNUSEDPARAM --top-module tb_nco \
	  --x-assign unique --x-initial unique -O2 \
	  --Mdir $(NCO_BUILD)/obj -o ../Vtb_nco $(NCO_SRC) > $(NCO_BUILD)/build.log
	@echo "nco-test: testbench built"

nco-test: $(NCO_BUILD)/Vtb_nco
	python3 $(NCO_DIR)/nco_check.py --sim $(NCO_BUILD)/Vtb_nco --work $(NCO_BUILD) \
	  --generator scripts/gen_nco_table.py --table rtl/eqr_nco_table.sv
