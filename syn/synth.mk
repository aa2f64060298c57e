# Synthesis and layout through the OpenROAD flow

SYN_CONFIG := $(abspath syn/config.mk)
SYN_WORK := $(abspath $(BUILD))/synth
SYN_FLOW = env TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG)

# Layout runs a reduced build, because the full one is far past what routes in an hour
PNR_SIZE := EQR_NUM_TONES=1 EQR_MAX_WINDOW=64 EQR_NUM_PEERS=1

SYN_FULL = $(SYN_FLOW) WORK_HOME=$(SYN_WORK)/full FLOW_VARIANT=full
SYN_REDUCED = $(SYN_FLOW) WORK_HOME=$(SYN_WORK)/reduced FLOW_VARIANT=reduced $(PNR_SIZE)

.PHONY: synth pnr syn-flow-check

syn-flow-check:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	@test -n "$(PDK_ROOT)" -a -d "$(PDK_ROOT)/ihp-sg13g2" || { echo "synth: PDK_ROOT holds no ihp-sg13g2"; exit 1; }

synth: syn-flow-check
	@echo "synth: synthesizing the full default build"
	@$(SYN_FULL) synth
	@echo "synth: timing the netlist at the slow and fast corners"
	@$(SYN_FULL) RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=eqr_sta run
	@python3 syn/check_reports.py $(SYN_WORK)/full/reports/ihp-sg13g2/eqr/full

pnr: syn-flow-check
	@echo "pnr: placing and routing the reduced build ($(PNR_SIZE))"
	@$(SYN_REDUCED)
	@echo "pnr: timing the routed design at the slow and fast corners"
	@$(SYN_REDUCED) EQR_SIGNOFF=1 RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=eqr_sta run
	@python3 syn/check_reports.py --signoff $(SYN_WORK)/reduced/reports/ihp-sg13g2/eqr/reduced
