# =============================================================================
# formal.mk
# SymbiYosys proofs of the credit, window and buffer invariants
# =============================================================================

.PHONY: formal

formal:
	dv/formal/run_formal.sh $(BUILD)

# Planted window faults, each on a copy, outside CI
.PHONY: formal-planted

formal-planted:
	dv/formal/run_planted.sh $(BUILD)
