# =============================================================================
# synth.mk
# Synthesis and slow-corner timing through the OpenROAD flow
# =============================================================================

FLOW_HOME     ?= /opt/orfs/flow
SYN_DIR       := $(abspath build/syn)
SYN_CONFIG    := $(abspath syn/config.mk)
SYN_STA       := $(abspath syn/sta.tcl)
SYN_PORTS     := $(abspath syn/ports.tcl)
SYN_FILE_LIST ?= rtl/snz_d2d.f

# Top parameters as "NAME VALUE" pairs, for example UNIT_PARAMS="RETRY_DEPTH 32"
UNIT_PARAMS   ?=

.PHONY: synth synth-fec synth-small synth-unit synth-ports synth-large-units synth-large-shell synth-large-link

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
# Worst path through named ports of the last synth-unit run of a unit
# -----------------------------------------------------------------------------
# For example UNIT=snz_link_rx_fec PORTS="i_nak_take". The worst path to each
# output or from each input is written to ports.txt beside summary.txt.
PORTS ?=

synth-ports:
	@test -n "$(UNIT)" || { echo "FAIL synth-ports needs UNIT=<module>"; exit 1; }
	@test -n "$(PORTS)" || { echo "FAIL synth-ports needs PORTS=<names>"; exit 1; }
	@test -s $(SYN_DIR)/$(UNIT)/results/asap7/$(UNIT)/base/1_synth.odb \
	  || { echo "FAIL no database of $(UNIT), run make synth-unit first"; exit 1; }
	@rm -f $(SYN_DIR)/$(UNIT)/ports.txt
	@env TMPDIR=/tmp SNZ_PORTS="$(PORTS)" $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SYN_CONFIG) DESIGN_NAME=$(UNIT) WORK_HOME=$(SYN_DIR)/$(UNIT) \
	  SNZ_FILE_LIST=$(abspath $(SYN_FILE_LIST)) SNZ_REPORT_DIR=$(SYN_DIR)/$(UNIT) \
	  run RUN_SCRIPT=$(SYN_PORTS) > $(SYN_DIR)/$(UNIT)/ports.log 2>&1 \
	  || { echo "FAIL port timing of $(UNIT), see $(SYN_DIR)/$(UNIT)/ports.log"; exit 1; }
	@test $$(grep -c '^port ' $(SYN_DIR)/$(UNIT)/ports.txt) -eq $(words $(PORTS)) \
	  || { echo "FAIL not every port of $(UNIT) reported"; exit 1; }
	@cat $(SYN_DIR)/$(UNIT)/ports.txt

# -----------------------------------------------------------------------------
# Whole large build, one unit netlist per distinct unit
# -----------------------------------------------------------------------------
# The units have the large build's parameters as their defaults, so the four
# ingress and the four egress ports share one netlist each. Each unit is
# synthesized alone and in parallel, the top level is read with the units as
# black boxes, and the linked netlist is timed at the slow corner.
#
# SYN_BUILD chooses the released large build or the large FEC build. A unit
# that the FEC build gives other parameters than its defaults is synthesized
# with the top level's values, and keeps its module name in the netlist.
SYN_BUILD   ?= large
SYN_JOBS    ?= 8

UNITS_large     := snz_unpacker snz_lane snz_packer snz_cxs_ingress snz_link_tx \
                   snz_link_rx snz_link_mgr snz_cxs_egress
UNITS_large_fec := snz_unpacker snz_lane snz_packer snz_cxs_ingress snz_link_tx_fec \
                   snz_link_rx_fec snz_fec_dec snz_fec_enc snz_link_mgr snz_cxs_egress

TOP_PARAMS_large     := SMALL 0
TOP_PARAMS_large_fec := SMALL 0 FEC 1

# Unit parameters that differ from the defaults
PARAMS_large_fec_snz_packer   := SLOT_LIMIT 13
PARAMS_large_fec_snz_link_mgr := FEC 1

LARGE_DIR    := $(SYN_DIR)/$(SYN_BUILD)
LARGE_UNITS  := $(UNITS_$(SYN_BUILD))
LARGE_PARAMS := $(TOP_PARAMS_$(SYN_BUILD))

synth:
	@test -n "$(LARGE_UNITS)" || { echo "FAIL no units for SYN_BUILD=$(SYN_BUILD)"; exit 1; }
	$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-large-units
	$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-large-link

# Large FEC build, into build/syn/large_fec
synth-fec:
	$(MAKE) --no-print-directory synth SYN_BUILD=large_fec

synth-large-units: $(addprefix synth-large-unit-,$(LARGE_UNITS)) synth-large-shell

# One unit netlist, with the peak memory of its run in time.txt
synth-large-unit-%:
	@rm -rf $(LARGE_DIR)/$*
	@mkdir -p $(LARGE_DIR)/$*
	@/usr/bin/time -v -o $(LARGE_DIR)/$*/time.txt env TMPDIR=/tmp SYNTH_HIERARCHICAL=1 \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
	  DESIGN_NAME=$* WORK_HOME=$(LARGE_DIR)/$* SNZ_FILE_LIST=$(abspath $(SYN_FILE_LIST)) \
	  SNZ_REPORT_DIR=$(LARGE_DIR)/$* VERILOG_TOP_PARAMS="$(PARAMS_$(SYN_BUILD)_$*)" \
	  synth > $(LARGE_DIR)/$*/synth.log 2>&1 \
	  || { echo "FAIL synthesis of $*, see $(LARGE_DIR)/$*/synth.log"; exit 1; }
	@test -s $(LARGE_DIR)/$*/results/asap7/$*/base/1_2_yosys.v \
	  || { echo "FAIL no netlist for $*"; exit 1; }
	@grep -E 'Elapsed|Maximum resident' $(LARGE_DIR)/$*/time.txt

# Linked netlist of the whole build, timed by syn/sta.tcl without the queries
# by path kind. Each unit netlist is flattened into one module, so that
# submodules of the same name in two units cannot meet, and the black box
# instances of the top level lose their parameters, which OpenSTA cannot read.
# OpenSTA only warns when an instance names a port that its unit lacks or
# connects a net of another width (STA-0201, STA-0200), so the target fails
# on either.
LINK_DIR     := $(LARGE_DIR)/link
LINK_RESULTS := $(LINK_DIR)/results/asap7/snz_d2d_top/base

synth-large-link: $(addprefix synth-large-flat-,$(LARGE_UNITS))
	@mkdir -p $(LINK_RESULTS)
	@perl -0pe 's/ #\(\n.*?\n  \) / /gs' $(LARGE_DIR)/shell/results/asap7/snz_d2d_top/base/1_2_yosys.v \
	  > $(LINK_DIR)/shell.v
	@! grep -q '#(' $(LINK_DIR)/shell.v || { echo "FAIL parameters left in the top level"; exit 1; }
	@cat $(addprefix $(LINK_DIR)/flat/,$(addsuffix .v,$(LARGE_UNITS))) $(LINK_DIR)/shell.v \
	  > $(LINK_RESULTS)/1_synth.v
	@cp $(SYN_CONFIG:config.mk=constraint.sdc) $(LINK_RESULTS)/1_synth.sdc
	@start=$$(date +%s); \
	/usr/bin/time -v -o $(LINK_DIR)/time.txt env TMPDIR=/tmp SNZ_NETLIST=1_synth.v SNZ_STA_KINDS=0 \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
	  DESIGN_NAME=snz_d2d_top WORK_HOME=$(LINK_DIR) SNZ_FILE_LIST=$(abspath $(SYN_FILE_LIST)) \
	  SNZ_REPORT_DIR=$(LINK_DIR) VERILOG_TOP_PARAMS="$(LARGE_PARAMS)" run RUN_SCRIPT=$(SYN_STA) \
	  > $(LINK_DIR)/sta.log 2>&1 || { echo "FAIL timing of the linked build, see $(LINK_DIR)/sta.log"; exit 1; }; \
	! grep -E 'STA-020[01]\]' $(LINK_DIR)/sta.log || { echo "FAIL unit ports differ from the top level"; exit 1; }; \
	grep -q '^worst_slack' $(LINK_DIR)/summary.txt || { echo "FAIL no slack reported"; exit 1; }; \
	echo "timing_s     $$(( $$(date +%s) - start ))" >> $(LINK_DIR)/summary.txt; \
	echo "timing_mem   $$(sed -n 's/.*Maximum resident set size (kbytes): //p' $(LINK_DIR)/time.txt) KB" \
	  >> $(LINK_DIR)/summary.txt; \
	for unit in $(LARGE_UNITS); do \
	  echo "unit         $$unit $$(sed -n -e 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' \
	    -e 's/.*Maximum resident set size (kbytes): \(.*\)/\1 KB/p' $(LARGE_DIR)/$$unit/time.txt | tr '\n' ' ')"; \
	done >> $(LINK_DIR)/summary.txt; \
	echo "sources_sha1 $$(sed -e 's://.*$$::' -e '/^\s*$$/d' $(SYN_FILE_LIST) | xargs cat | sha1sum | cut -c1-12)" \
	  >> $(LINK_DIR)/summary.txt; \
	cat $(LINK_DIR)/summary.txt

# One unit netlist in one module
synth-large-flat-%:
	@mkdir -p $(LINK_DIR)/flat
	@env TMPDIR=/tmp $(YOSYS) -q -l $(LINK_DIR)/flat/$*.log -p \
	  "read_verilog $(LARGE_DIR)/$*/results/asap7/$*/base/1_2_yosys.v; hierarchy -top $*; \
	   setattr -mod -unset keep_hierarchy; flatten; hierarchy -top $*; \
	   write_verilog -noattr $(LINK_DIR)/flat/$*.v" \
	  || { echo "FAIL flattening of $*"; exit 1; }

# Top level with every unit a black box: the wiring between the units
synth-large-shell:
	@rm -rf $(LARGE_DIR)/shell
	@mkdir -p $(LARGE_DIR)/shell
	@env TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SYN_CONFIG) DESIGN_NAME=snz_d2d_top WORK_HOME=$(LARGE_DIR)/shell \
	  SNZ_FILE_LIST=$(abspath $(SYN_FILE_LIST)) SNZ_REPORT_DIR=$(LARGE_DIR)/shell \
	  VERILOG_TOP_PARAMS="$(LARGE_PARAMS)" SYNTH_BLACKBOXES="$(LARGE_UNITS)" \
	  $(LARGE_DIR)/shell/results/asap7/snz_d2d_top/base/1_2_yosys.v > $(LARGE_DIR)/shell/synth.log 2>&1 \
	  || { echo "FAIL top level shell, see $(LARGE_DIR)/shell/synth.log"; exit 1; }

# -----------------------------------------------------------------------------
# Whole small build, in its own folder
# -----------------------------------------------------------------------------
synth-small:
	$(call syn_run,snz_d2d_top,SMALL 1,SYNTH_HIERARCHICAL=1,snz_d2d_top_small)
