# =============================================================================
# formal.mk
# SymbiYosys proofs of the credit, window and buffer invariants
# =============================================================================

.PHONY: formal

formal:
	dv/formal/run_formal.sh $(BUILD)
