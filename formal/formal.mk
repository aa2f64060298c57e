# SymbiYosys proofs at small sizes

FORMAL_DIR := build/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_TIMEOUT ?= 360

.PHONY: formal

# A proof passes only on a PASS status from SymbiYosys. An undecided proof, an error or the time
# limit fails the target.
formal:
	@mkdir -p $(FORMAL_DIR)
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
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
	  if [ "$$status" = "PASS" ]; then \
	    passed=$$((passed + 1)); echo "formal: $$proof PASS, $$kind, in $${seconds} s"; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "formal: $$proof FAILED ($${status:-time limit or error}) in $${seconds} s, see $(FORMAL_DIR)/$$proof.log"; \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
