# SymbiYosys proofs at small sizes

FORMAL_DIR := build/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_TIMEOUT ?= 360

# Proofs that fail and stand in the known-issues list; they run and report, but do not fail the target
FORMAL_KNOWN := stream_records

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_DIR)
	@passed=0; failed=0; unknown=0; \
	for proof in $(FORMAL_PROOFS); do \
	  echo "formal: $$proof running"; \
	  start=$$(date +%s); \
	  ( cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d ../$(FORMAL_DIR)/$$proof $$proof.sby \
	    > ../$(FORMAL_DIR)/$$proof.log 2>&1 ); \
	  seconds=$$(( $$(date +%s) - start )); \
	  status=$$(cat $(FORMAL_DIR)/$$proof/status 2>/dev/null | cut -d' ' -f1); \
	  if [ "$$status" = "PASS" ]; then \
	    passed=$$((passed + 1)); echo "formal: $$proof PASS in $${seconds} s"; \
	  else \
	    failed=$$((failed + 1)); echo "formal: $$proof FAILED ($${status:-timeout or error}) in $${seconds} s, see $(FORMAL_DIR)/$$proof.log"; \
	    case " $(FORMAL_KNOWN) " in *" $$proof "*) echo "formal: $$proof is listed in the known issues";; *) unknown=$$((unknown + 1));; esac; \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	echo "formal: $$unknown failures not listed in the known issues"; \
	[ $$unknown -eq 0 ]
