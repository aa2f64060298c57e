# SymbiYosys proofs at small sizes

FORMAL_DIR := build/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_TIMEOUT ?= 360
FORMAL_JOBS ?= $(JOBS)

.PHONY: formal

# Run the proofs side by side. A proof passes only on a PASS status from SymbiYosys. An undecided
# proof, an error or the time limit fails the target.
formal:
	@test -n "$(FORMAL_PROOFS)" || { echo "formal: no proof found in formal/"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.result
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) || true
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ "$$(cat $(FORMAL_DIR)/$$proof.result 2>/dev/null)" = "PASS" ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "formal: $$proof did not pass"; \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-%:
	@proof=$*; \
	  mode=$$(awk '$$1 == "mode" {print $$2}' formal/$$proof.sby); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' formal/$$proof.sby); \
	  case "$$mode" in \
	    bmc) kind="bounded at depth $$depth";; \
	    cover) kind="every cover reached within depth $$depth";; \
	    *) kind="unbounded";; \
	  esac; \
	  echo "formal: $$proof running, $$kind"; \
	  start=$$(date +%s); \
	  ( cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d ../$(FORMAL_DIR)/$$proof $$proof.sby \
	    > ../$(FORMAL_DIR)/$$proof.log 2>&1 ); \
	  seconds=$$(( $$(date +%s) - start )); \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$$proof/status 2>/dev/null); \
	  echo "$${status:-ERROR}" > $(FORMAL_DIR)/$$proof.result; \
	  if [ "$$status" = "PASS" ]; then \
	    echo "formal: $$proof PASS, $$kind, in $${seconds} s"; \
	  else \
	    echo "formal: $$proof FAILED ($${status:-time limit or error}) in $${seconds} s, see $(FORMAL_DIR)/$$proof.log"; \
	    exit 1; \
	  fi
