# =============================================================================
# synth.mk
# Synthesis and slow-corner timing through the OpenROAD flow
# =============================================================================

FLOW_HOME     ?= /opt/orfs/flow
SYN_DIR       := $(abspath build/syn)
SYN_CONFIG    := $(abspath syn/config.mk)
SYN_STA       := $(abspath syn/sta.tcl)
SYN_FILE_LIST ?= rtl/snz_d2d.f

# Top parameters as "NAME VALUE" pairs, for example UNIT_PARAMS="RETRY_DEPTH 32"
UNIT_PARAMS   ?=

.PHONY: synth synth-small synth-unit

# -----------------------------------------------------------------------------
# Flow call for one design: $(1) module, $(2) top parameters, $(3) flow
# settings, $(4) folder under build/syn (the module name if empty)
# -----------------------------------------------------------------------------
# Every run is hierarchical. Modules above the platform's size threshold keep
# their own hierarchy through mapping, so ABC never sees the whole flat
# netlist. A flat run of the unpacker alone spent more than 17 minutes in ABC
# on 316,000 gates.
# TMPDIR is short because yosys-abc can hang on a long one.
define syn_run
	@rm -rf $(SYN_DIR)/$(or $(4),$(1))
	@mkdir -p $(SYN_DIR)/$(or $(4),$(1))
	@start=$$(date +%s); \
	orfs="env TMPDIR=/tmp $(3) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SYN_CONFIG) DESIGN_NAME=$(1) WORK_HOME=$(SYN_DIR)/$(or $(4),$(1)) \
	  SNZ_FILE_LIST=$(abspath $(SYN_FILE_LIST)) SNZ_REPORT_DIR=$(SYN_DIR)/$(or $(4),$(1))"; \
	$$orfs VERILOG_TOP_PARAMS="$(2)" synth > $(SYN_DIR)/$(or $(4),$(1))/synth.log 2>&1 \
	  || { echo "FAIL synthesis of $(1), see $(SYN_DIR)/$(or $(4),$(1))/synth.log"; exit 1; }; \
	$$orfs VERILOG_TOP_PARAMS="$(2)" run RUN_SCRIPT=$(SYN_STA) > $(SYN_DIR)/$(or $(4),$(1))/sta.log 2>&1 \
	  || { echo "FAIL timing of $(1), see $(SYN_DIR)/$(or $(4),$(1))/sta.log"; exit 1; }; \
	grep -q '^worst_slack' $(SYN_DIR)/$(or $(4),$(1))/summary.txt \
	  || { echo "FAIL no slack reported for $(1)"; exit 1; }; \
	echo "runtime_s    $$(( $$(date +%s) - start ))" >> $(SYN_DIR)/$(or $(4),$(1))/summary.txt; \
	echo "sources_sha1 $$(sed -e 's://.*$$::' -e '/^\s*$$/d' $(SYN_FILE_LIST) | xargs cat | sha1sum | cut -c1-12)" \
	  >> $(SYN_DIR)/$(or $(4),$(1))/summary.txt; \
	cat $(SYN_DIR)/$(or $(4),$(1))/summary.txt
endef

# -----------------------------------------------------------------------------
# One unit alone, at its default parameters
# -----------------------------------------------------------------------------
synth-unit:
	@test -n "$(UNIT)" || { echo "FAIL synth-unit needs UNIT=<module>"; exit 1; }
	$(call syn_run,$(UNIT),$(UNIT_PARAMS),SYNTH_HIERARCHICAL=1)

# -----------------------------------------------------------------------------
# Whole large build
# -----------------------------------------------------------------------------
synth:
	$(call syn_run,snz_d2d_top,SMALL 0,SYNTH_HIERARCHICAL=1)

# -----------------------------------------------------------------------------
# Whole small build, in its own folder
# -----------------------------------------------------------------------------
synth-small:
	$(call syn_run,snz_d2d_top,SMALL 1,SYNTH_HIERARCHICAL=1,snz_d2d_top_small)
