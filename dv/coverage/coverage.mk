# Code and cover point coverage

COV_DIR := build/coverage
COV_BIN := $(COV_DIR)/Veqr_tb
COV_JOBS ?= $(JOBS)
COV_SEED ?= $(TB_SEED)
COV_RUN := $(COV_DIR)/run_seed$(COV_SEED)
COV_BUILD := $(NUM_TONES)_$(MAX_WINDOW)_$(NUM_PEERS)

# Line counters stop Verilator from splitting the sequencer's decode blocks, so it reports a
# combinational loop (UNOPTFLAT) that the build without coverage does not have.
COV_VFLAGS := $(subst $(TB_DIR),$(COV_DIR),$(TB_VFLAGS)) --coverage-line --coverage-user -Wno-UNOPTFLAT

# Scenario names come from the stimulus tables. The catch-all job runs whatever the list misses.
COV_SCENARIOS := $(shell sed -n 's/^[[:space:]]*{"\([a-z0-9_]*\)", *build_.*/\1/p' dv/stim/*.c)
comma := ,
space := $(subst ,, )
COV_NAMES := $(subst $(space),$(comma),$(strip $(COV_SCENARIOS)))

.PHONY: coverage coverage-build coverage-report tb-suite

coverage-build: $(COV_BIN)

$(COV_BIN): $(TB_FILELISTS) $(TB_RTL) $(TB_SV) $(TB_LIB)
	@mkdir -p $(COV_DIR)
	@echo "coverage: building the testbench with line and user coverage"
	@rm -f $@
	$(VERILATOR) $(COV_VFLAGS) $(addprefix -f ,$(TB_FILELISTS)) $(TB_SV) $(abspath $(TB_LIB)) \
	  > $(COV_DIR)/build.log 2>&1 || { tail -40 $(COV_DIR)/build.log; exit 1; }
	@echo "coverage: testbench built"

# Run one scenario, keeping its own data file. A new binary runs the scenario again, so the data
# always comes from the current design and testbench.
$(COV_RUN)/%.dat: $(COV_BIN)
	@mkdir -p $(COV_RUN)
	@rm -f $@
	@echo "coverage: running $*"
	@start=$$(date +%s); \
	  $(COV_BIN) +verilator+rand+reset+2 +verilator+seed+$(COV_SEED) +seed=$(COV_SEED) \
	    +scenario=$* +verilator+coverage+file+$@.part > $(COV_RUN)/$*.log 2>&1; \
	  status=$$?; \
	  echo "coverage: $* finished with status $$status in $$(( $$(date +%s) - start )) s"; \
	  echo $$status > $(COV_RUN)/$*.status
	@test -s $@.part || { echo "coverage: $* wrote no coverage data"; exit 1; }
	@mv $@.part $@

# Run the scenarios that the name list does not know, if any
$(COV_RUN)/rest.dat: $(COV_BIN)
	@mkdir -p $(COV_RUN)
	@rm -f $@
	@$(COV_BIN) +verilator+rand+reset+2 +verilator+seed+$(COV_SEED) +seed=$(COV_SEED) \
	    +exclude=$(COV_NAMES) +verilator+coverage+file+$@.part > $(COV_RUN)/rest.log 2>&1; \
	  echo $$? > $(COV_RUN)/rest.status
	@if grep -q '^no scenario named' $(COV_RUN)/rest.log; then \
	  echo "coverage: every scenario is in the name list"; \
	  echo 0 > $(COV_RUN)/rest.status; rm -f $@.part; : > $@; \
	else \
	  echo "coverage: scenarios outside the name list ran in one job"; \
	  test -s $@.part || { echo "coverage: rest wrote no coverage data"; exit 1; }; \
	  mv $@.part $@; \
	fi

COV_DATA := $(addprefix $(COV_RUN)/,$(addsuffix .dat,$(call tb_first,$(COV_SCENARIOS)) rest))

# Run the default build's suite, one process per scenario, with coverage and assertions on. The
# test target passes or fails on the results, and the coverage target reads the same data.
# Scenarios keep going past a failure so that every result is reported.
tb-suite:
	@test "$(COV_BUILD)" = "8_256_7" || { echo "tb-suite: runs on the default build only, not $(COV_BUILD)"; exit 1; }
	@test -n "$(COV_SCENARIOS)" || { echo "tb-suite: no scenario names found in dv/stim"; exit 1; }
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_BIN)
	@echo "tb-suite: $(words $(COV_SCENARIOS)) scenarios on build $(COV_BUILD), seed $(COV_SEED), $(COV_JOBS) jobs"
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(COV_JOBS) $(COV_DATA); \
	  echo "tb-suite: simulation took $$(( $$(date +%s) - start )) s"
	@python3 dv/coverage/report.py --runs-only --runs $(COV_RUN) --scenarios $(COV_SCENARIOS) \
	  --known-failing $(TB_KNOWN_FAILING)

coverage-report:
	@files=$$(for file in $(COV_DATA); do [ -s $$file ] && echo $$file; done); \
	  test -n "$$files" || { echo "coverage: no coverage data in $(COV_RUN)"; exit 1; }; \
	  echo "coverage: merging $$(echo $$files | wc -w) data files"; \
	  verilator_coverage --write $(COV_DIR)/coverage.dat $$files
	@python3 dv/coverage/report.py --data $(COV_DIR)/coverage.dat --filelist rtl/eqr.f \
	  --exclusions dv/coverage/exclusions.txt --runs $(COV_RUN) --scenarios $(COV_SCENARIOS) --known-failing $(TB_KNOWN_FAILING) --limit 90 \
	  --detail $(COV_DIR)/uncovered.txt

# Take the suite's data when it is current, and run the suite first when it is not. A failed
# scenario still fails the report.
coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) tb-suite || \
	  echo "coverage: the suite failed, the report lists the failed scenarios"
	@rm -f $(COV_DIR)/coverage.dat
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-report
