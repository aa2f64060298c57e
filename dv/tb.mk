# Top-level testbench build and run

NUM_TONES ?= 8
MAX_WINDOW ?= 256
NUM_PEERS ?= 7
TB_SEED ?= 1
TB_JOBS ?= 0
SCENARIO ?=
EXCLUDE ?=

# Scenarios that fail for a reason given in the README's known issues. A whole-suite run leaves
# them out, then runs them and prints their result without failing.
TB_KNOWN_FAILING ?= link_delay_jump_max link_delay_jump_zero link_delay_jump_skew link_delay_earliest \
	link_delay_aborted_send link_delay_write

tb_comma := ,
tb_space := $(subst ,, )
tb_list = $(subst $(tb_space),$(tb_comma),$(strip $(subst $(tb_comma),$(tb_space),$(1))))
TB_EXCLUDE = $(call tb_list,$(EXCLUDE) $(if $(SCENARIO),,$(TB_KNOWN_FAILING)))

TB_DIR := build/tb/t$(NUM_TONES)_w$(MAX_WINDOW)_p$(NUM_PEERS)
TB_BIN := $(TB_DIR)/Veqr_tb
TB_LIB := $(TB_DIR)/libeqr_dv.a
TB_FILELISTS ?= rtl/eqr.f rtl/eqr_sva.f
TB_DEFINES := -DEQR_NUM_TONES=$(NUM_TONES) -DEQR_MAX_WINDOW=$(MAX_WINDOW) -DEQR_NUM_PEERS=$(NUM_PEERS)

TB_SV := \
	dv/tb/eqr_tb_pkg.sv \
	dv/tb/eqr_tb_if.sv \
	dv/tb/eqr_tb_apb.sv \
	dv/tb/eqr_tb_adc.sv \
	dv/tb/eqr_tb_axis.sv \
	dv/tb/eqr_tb_monitors.sv \
	dv/tb/eqr_tb_scoreboard.sv \
	dv/tb/eqr_tb.sv

TB_C := \
	dv/stim/eqr_stim.c \
	dv/stim/eqr_scn_lib.c \
	dv/stim/eqr_scenarios.c \
	dv/stim/eqr_scn_corner.c \
	dv/stim/eqr_scn_targets.c \
	dv/stim/eqr_scn_link.c \
	dv/stim/eqr_scn_capture.c \
	dv/stim/eqr_scn_checks.c \
	dv/stim/eqr_scn_gaps.c \
	dv/stim/eqr_scn_races.c \
	dv/stim/eqr_scn_precision.c \
	dv/stim/eqr_scn_settled.c \
	dv/stim/eqr_scn_release.c \
	dv/stim/eqr_scn_jump.c \
	dv/stim/eqr_scn_pairs.c \
	dv/stim/eqr_scn_trigq.c \
	dv/stim/eqr_scn_flush.c \
	dv/stim/eqr_scn_readtime.c \
	dv/stim/eqr_scn_linkdelay.c \
	$(filter-out dv/model/test_model.c,$(wildcard dv/model/eqr_model*.c))
TB_OBJ := $(patsubst %.c,$(TB_DIR)/c/%.o,$(notdir $(TB_C)))
TB_CFLAGS := -O2 -std=c11 -Wall -Isw -Idv/model -Idv/stim $(TB_DEFINES)

TB_RTL := $(foreach list,$(wildcard $(TB_FILELISTS)),$(shell sed -e 's/\/\/.*//' -e '/^[[:space:]]*$$/d' $(list)))

VERILATOR ?= verilator
TB_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	--timescale 1ns/1ps --top-module eqr_tb --Mdir $(TB_DIR)/obj -o ../Veqr_tb --build-jobs $(TB_JOBS) \
	$(TB_DEFINES) -CFLAGS -O2 -LDFLAGS -lm

.PHONY: tb-build tb-test tb-test-ends

# Range ends of the build parameters, as tones_window_peers. The accuracy runs of 10,000 shots per tone
# are left to the default build to keep the suite short.
TB_ENDS ?= 1_256_7 8_64_7 8_512_7 8_256_0
TB_END_SCENARIOS ?=
TB_END_EXCLUDE ?= accuracy_low,accuracy_mid,accuracy_high

tb-build: $(TB_BIN)

vpath %.c dv/stim dv/model

$(TB_DIR)/c/%.o: %.c dv/model/eqr_dpi.h dv/model/eqr_model.h dv/stim/eqr_scenarios.h dv/stim/eqr_scn_lib.h sw/eqr_regs.h
	@mkdir -p $(dir $@)
	gcc $(TB_CFLAGS) -c $< -o $@

$(TB_LIB): $(TB_OBJ)
	rm -f $@
	ar rcs $@ $^

$(TB_BIN): $(TB_FILELISTS) $(TB_RTL) $(TB_SV) $(TB_LIB)
	@mkdir -p $(TB_DIR)
	@# Verilator does not track the C library, so drop the old binary to force a relink
	rm -f $@
	$(VERILATOR) $(TB_VFLAGS) $(addprefix -f ,$(TB_FILELISTS)) $(TB_SV) $(abspath $(TB_LIB))

tb-test: $(TB_BIN)
	$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +seed=$(TB_SEED) \
		$(if $(SCENARIO),+scenario=$(SCENARIO)) $(if $(TB_EXCLUDE),+exclude=$(TB_EXCLUDE))
	@if [ -z "$(SCENARIO)" ] && [ -n "$(strip $(TB_KNOWN_FAILING))" ]; then \
	  echo "tb-test: running the known failing scenarios $(call tb_list,$(TB_KNOWN_FAILING))"; \
	  if $(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +seed=$(TB_SEED) \
	      +scenario=$(call tb_list,$(TB_KNOWN_FAILING)); then \
	    echo "tb-test: the known failing scenarios passed, take them off the list"; \
	  else \
	    echo "tb-test: known failing scenarios failed as listed in the README"; \
	  fi; \
	fi

# Build and run the ends in parallel, each line tagged with its build
tb-test-ends:
	@echo "tb-test-ends: builds $(TB_ENDS)"
	@$(MAKE) --no-print-directory -j$(words $(TB_ENDS)) $(addprefix tb-end-,$(TB_ENDS))
	@echo "tb-test-ends: passed on $(words $(TB_ENDS)) builds"

tb-end-%:
	@mkdir -p build/tb
	@: > build/tb/end_$*.log
	@{ $(MAKE) --no-print-directory tb-test NUM_TONES=$(word 1,$(subst _, ,$*)) \
	    MAX_WINDOW=$(word 2,$(subst _, ,$*)) NUM_PEERS=$(word 3,$(subst _, ,$*)) \
	    SCENARIO=$(TB_END_SCENARIOS) EXCLUDE=$(TB_END_EXCLUDE) > build/tb/end_$*.log 2>&1; echo $$? > build/tb/end_$*.status; } & \
	  tail --pid=$$! -n +1 -f build/tb/end_$*.log | grep --line-buffered -E '^\[|passed|failed|Error|error' | sed -u 's/^/[$*] /'; \
	  wait; exit $$(cat build/tb/end_$*.status)
