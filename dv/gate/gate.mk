# =============================================================================
# gate.mk
# Gate-level simulation of the small-build netlist
# =============================================================================

GATE_DIR := $(BUILD)/gate

export GATE_SYN_DIR ?= $(SYN_DIR)/snz_d2d_top_small

.PHONY: gate gate-netlist gate-test gate-reset

gate: gate-test gate-reset

gate-netlist:
	dv/gate/run_gate.sh netlist $(GATE_DIR)

gate-test: gate-netlist
	dv/gate/run_gate.sh test $(GATE_DIR)

gate-reset: gate-netlist
	dv/gate/run_gate.sh reset $(GATE_DIR)
