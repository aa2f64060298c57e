# Netlist tests of the laid-out units

# Every unit under eqr_top must have its netlist tested, each at its layout size from
# syn/units.mk
NETLIST_UNITS ?= $(EQR_UNITS)
NETLIST_WORK ?= $(SYN_WORK)
NETLIST_BUILD := $(BUILD)/netlist
CELL_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
SRAM_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

# Top-level scenario run with each unit's netlist in place of its RTL
NETLIST_SCENARIO_eqr_link := link_exchange
NETLIST_SCENARIO_eqr_stream := backpressure
NETLIST_SCENARIO_eqr_sequencer := feedback_latency
NETLIST_SCENARIO_eqr_host := registers,access_after_reset
NETLIST_SCENARIO_eqr_acq_front := cable_delay
NETLIST_SCENARIO_eqr_demod := band_edge
NETLIST_SCENARIO_eqr_integrator := early_first_cycle
NETLIST_SCENARIO_eqr_discriminator := disc_edges

netlist_file = $(NETLIST_WORK)/$(1)/results/ihp-sg13g2/eqr/$(1)/1_2_yosys.v

# SRAM macros that a netlist uses, with their functional cores
sram_macros = $(sort $(shell grep -s -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(1)))
sram_models = $(if $(call sram_macros,$(1)),$(foreach macro,$(call sram_macros,$(1)),$(SRAM_VERILOG)/$(macro).v) \
  $(SRAM_VERILOG)/RM_IHPSG13_1P_core_behavioral_bm_bist.v $(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v)

.PHONY: netlist-test netlist-units

netlist-test: netlist-units $(addprefix netlist-reset-,$(NETLIST_UNITS)) $(addprefix netlist-top-,$(NETLIST_UNITS))
	@echo "netlist-test: passed on $(NETLIST_UNITS)"

# Fail for a unit under eqr_top that is left out or lacks a testbench or a scenario
netlist-units:
	@test -n "$(EQR_UNITS)" || { echo "netlist: no units found in rtl/eqr_top.sv"; exit 1; }
	@test -z "$(filter-out $(NETLIST_UNITS),$(EQR_UNITS))" || \
	  { echo "netlist: $(filter-out $(NETLIST_UNITS),$(EQR_UNITS)) under eqr_top left out of NETLIST_UNITS"; exit 1; }
	@failed=0; \
	for unit in $(EQR_UNITS); do \
	  test -f dv/netlist/$${unit}_netlist_tb.sv || { echo "netlist: no testbench for $$unit"; failed=1; }; \
	done; \
	[ $$failed -eq 0 ]
	@test -z "$(strip $(foreach unit,$(EQR_UNITS),$(if $(NETLIST_SCENARIO_$(unit)),,$(unit))))" || \
	  { echo "netlist: no top-level scenario for $(strip $(foreach unit,$(EQR_UNITS),$(if $(NETLIST_SCENARIO_$(unit)),,$(unit))))"; exit 1; }
	@echo "netlist: every unit under eqr_top has a testbench and a scenario ($(EQR_UNITS))"

netlist-present-%: syn-flow-check
	@test -f $(call netlist_file,$*) || { echo "netlist: $(call netlist_file,$*) is missing, run make pnr first"; exit 1; }

# Reset from X and a directed test in Icarus
netlist-reset-%: netlist-present-%
	@test -f dv/netlist/$*_netlist_tb.sv || { echo "netlist: no testbench for $*"; exit 1; }
	@mkdir -p $(NETLIST_BUILD)
	@echo "netlist: compiling the $* netlist with Icarus at $(call unit_size,$*)"
	@iverilog -g2012 -gno-specify -DFUNCTIONAL $(call unit_defines,$*) -o $(NETLIST_BUILD)/$*.vvp rtl/eqr_pkg.sv \
	  $(call netlist_file,$*) $(CELL_VERILOG)/sg13g2_stdcell.v $(CELL_VERILOG)/sg13g2_udp.v \
	  $(call sram_models,$(call netlist_file,$*)) dv/netlist/$*_netlist_tb.sv \
	  2> $(NETLIST_BUILD)/$*_compile.log || { cat $(NETLIST_BUILD)/$*_compile.log; exit 1; }
	@vvp -n $(NETLIST_BUILD)/$*.vvp | tee $(NETLIST_BUILD)/$*_reset.log
	@grep -q "^netlist: $* PASSED" $(NETLIST_BUILD)/$*_reset.log

# One top-level scenario in Verilator. Every RTL module that the netlist defines
# under its plain name is dropped from the file list, and so is the unit's bound
# checker, which reads signals that synthesis renames. Uniquified modules carry
# escaped names (\eqr_nco$...) that clash with no RTL module, so their RTL stays
# in. A plain name without its own file in the list fails the run, because that
# RTL could not be dropped. The SRAM models truncate one parameter, which
# Verilator would stop on.
netlist-top-%: netlist-present-%
	@test -n "$(NETLIST_SCENARIO_$*)" || { echo "netlist: no top-level scenario for $*"; exit 1; }
	@mkdir -p $(NETLIST_BUILD)
	@python3 dv/netlist/cell_models.py $(CELL_VERILOG)/sg13g2_stdcell.v $(CELL_VERILOG)/sg13g2_udp.v \
	  $(NETLIST_BUILD)/sg13g2_cells.v
	@sed -n 's/^module \([A-Za-z_][A-Za-z0-9_$$]*\)[[:space:]]*[(;].*/rtl\/\1.sv/p' $(call netlist_file,$*) \
	  > $(NETLIST_BUILD)/$*_replaced.txt
	@sed -e 's/\/\/.*//' -e 's/[[:space:]]*$$//' -e '/^$$/d' $(RTL_F) > $(NETLIST_BUILD)/$*_rtl.f
	@grep -q -x -F "rtl/$*.sv" $(NETLIST_BUILD)/$*_replaced.txt || \
	  { echo "netlist: $(call netlist_file,$*) defines no plain module $*"; exit 1; }
	@missing=$$(grep -v -x -F -f $(NETLIST_BUILD)/$*_rtl.f $(NETLIST_BUILD)/$*_replaced.txt || [ $$? -eq 1 ]) || exit 1; \
	  test -z "$$missing" || \
	  { echo "netlist: the $* netlist defines modules without a file in $(RTL_F):" $$missing; exit 1; }
	@echo "netlist: the $* netlist replaces" $$(cat $(NETLIST_BUILD)/$*_replaced.txt) \
	  "and keeps $$(grep -c '^module \\' $(call netlist_file,$*)) escaped modules"
	@grep -v -x -F -f $(NETLIST_BUILD)/$*_replaced.txt $(NETLIST_BUILD)/$*_rtl.f > $(NETLIST_BUILD)/$*_top.f
	@echo "$(call netlist_file,$*)" >> $(NETLIST_BUILD)/$*_top.f
	@echo "$(abspath $(NETLIST_BUILD))/sg13g2_cells.v" >> $(NETLIST_BUILD)/$*_top.f
	@for model in $(call sram_models,$(call netlist_file,$*)); do echo $$model >> $(NETLIST_BUILD)/$*_top.f; done
	@printf '`verilator_config\nlint_off -rule WIDTHTRUNC -file "$(SRAM_VERILOG)/*"\n' > $(NETLIST_BUILD)/sram_models.vlt
	@echo "$(abspath $(NETLIST_BUILD))/sram_models.vlt" >> $(NETLIST_BUILD)/$*_top.f
	@grep -v -x "rtl/sva/$*_sva.sv" $(SVA_F) > $(NETLIST_BUILD)/$*_sva.f
	@echo "netlist: top-level scenario $(NETLIST_SCENARIO_$*) with the $* netlist at $(call unit_size,$*)"
	@$(MAKE) --no-print-directory tb-test $(call unit_size,$*) TB_DIR=$(NETLIST_BUILD)/tb_$* VERILATOR="verilator +define+FUNCTIONAL" \
	  TB_FILELISTS="$(NETLIST_BUILD)/$*_top.f $(NETLIST_BUILD)/$*_sva.f" SCENARIO=$(NETLIST_SCENARIO_$*)

# Check a testbench on the unit's RTL in Verilator, which starts from random
# values instead of X, so only the directed test means anything here
netlist-rtl-%:
	@test -f dv/netlist/$*_netlist_tb.sv || { echo "netlist: no testbench for $*"; exit 1; }
	@mkdir -p $(NETLIST_BUILD)/rtl_$*
	@echo "netlist: building the $* testbench on the RTL at $(call unit_size,$*)"
	@$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
	  --timescale 1ns/1ps --top-module $*_netlist_tb --Mdir $(NETLIST_BUILD)/rtl_$* -o V$*_netlist_tb \
	  --build-jobs $(TB_JOBS) $(call unit_defines,$*) -f $(RTL_F) dv/netlist/$*_netlist_tb.sv \
	  > $(NETLIST_BUILD)/rtl_$*/build.log 2>&1 || { tail -40 $(NETLIST_BUILD)/rtl_$*/build.log; exit 1; }
	@$(NETLIST_BUILD)/rtl_$*/V$*_netlist_tb +verilator+rand+reset+2 | tee $(NETLIST_BUILD)/rtl_$*/run.log
	@grep -q "^netlist: $* PASSED" $(NETLIST_BUILD)/rtl_$*/run.log
