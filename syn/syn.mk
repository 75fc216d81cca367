# Synthesis, timing and layout on ASAP7 through the stock OpenROAD flow

SYN_DIR ?= $(BUILD_DIR)/syn
PNR_DIR ?= $(BUILD_DIR)/pnr
NUM_CORES ?= 4

SYN_CFGS ?= DhnFullCfg DhnPtrCfg
PNR_CFG ?= DhnFullPnrCfg

SYN_UNITS ?= dhn_region_filter dhn_victim_bi dhn_pm dhn_data_buffer dhn_dat_egress \
  dhn_mem_master dhn_sf_pipe dhn_poc dhn_ingress dhn_snoop dhn_atomic_alu dhn_io_port
PNR_UNITS ?= $(SYN_UNITS)

# Yosys's abc hangs when TERM is unset or dumb, or TMPDIR is long
FLOW = env TMPDIR=/tmp TERM=xterm $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(NUM_CORES)

# One unit ($(1)) in one configuration ($(2)) through the flow's synthesis
# and our slow-corner timing. Both are usually shell variables.
define synth_unit
  ( work=$(abspath $(SYN_DIR))/$(1); report=$$work/$(2); \
    flow_args="WORK_HOME=$$work DESIGN_NAME=$(1) DHN_CFG=$(2) FLOW_VARIANT=$(2)"; \
    mkdir -p $$report; rm -f $$report/summary.txt; \
    echo "synth $(1) $(2)"; \
    if ! $(FLOW) $$flow_args synth > $$report/flow.log 2>&1; then \
      echo "synth $(1) $(2): flow failed, see $$report/flow.log"; exit 1; fi; \
    if ! $(FLOW) $$flow_args RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta_slow \
        STA_REPORT_DIR=$$report run > $$report/sta.log 2>&1; then \
      rm -f $$report/summary.txt; \
      echo "synth $(1) $(2): timing failed, see $$report/sta.log"; exit 1; fi; \
    cat $$report/summary.txt )
endef

# One unit at 512 sets through the whole flow and the sign-off check
define pnr_unit
  ( work=$(abspath $(PNR_DIR))/$(1); report=$$work/$(PNR_CFG); \
    flow_args="WORK_HOME=$$work DESIGN_NAME=$(1) DHN_CFG=$(PNR_CFG) FLOW_VARIANT=$(PNR_CFG)"; \
    mkdir -p $$report; rm -f $$report/summary.txt; \
    echo "pnr $(1) $(PNR_CFG)"; \
    if ! $(FLOW) $$flow_args finish > $$report/flow.log 2>&1; then \
      echo "pnr $(1): flow failed, see $$report/flow.log"; exit 1; fi; \
    if ! $(FLOW) $$flow_args RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check \
        STA_REPORT_DIR=$$report run > $$report/check.log 2>&1; then \
      echo "pnr $(1): check failed, see $$report/check.log and $$report/summary.txt"; exit 1; fi; \
    cat $$report/summary.txt )
endef

.PHONY: synth pnr check-flow $(addprefix synth-,$(SYN_UNITS)) $(addprefix pnr-,$(PNR_UNITS))

check-flow:
	@if [[ -z "$(FLOW_HOME)" || ! -f "$(FLOW_HOME)/Makefile" ]]; then \
	  echo "FLOW_HOME does not point to the OpenROAD flow"; exit 1; fi

$(addprefix synth-,$(SYN_UNITS)): synth-%: check-flow
	@failed=0; \
	for cfg in $(SYN_CFGS); do $(call synth_unit,$*,$$cfg) || failed=1; done; \
	exit $$failed

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: check-flow
	@$(call pnr_unit,$*)

# Every unit runs even when an earlier one fails. A unit without a summary,
# or with negative or no setup slack, fails the target.
synth: check-flow
	@for unit in $(SYN_UNITS); do for cfg in $(SYN_CFGS); do \
	  $(call synth_unit,$$unit,$$cfg) || true; done; done
	@failed=0; \
	field() { awk -v key=$$1 '$$1 == key { $$1 = ""; sub(/^ /, ""); print }' $$2; }; \
	{ printf "%-18s %-12s %7s %9s %6s %8s %8s %6s  %s\n" unit config cells registers \
	    macros area_um2 slack_ps levels "worst setup path"; \
	  for unit in $(SYN_UNITS); do for cfg in $(SYN_CFGS); do \
	    summary=$(SYN_DIR)/$$unit/$$cfg/summary.txt; \
	    if [[ ! -f $$summary ]]; then \
	      printf "%-18s %-12s %s\n" $$unit $$cfg "FAILED, see $(SYN_DIR)/$$unit/$$cfg/"; \
	      failed=1; continue; fi; \
	    slack=$$(field setup_slack_ps $$summary); \
	    printf "%-18s %-12s %7s %9s %6s %8s %8s %6s  %s -> %s\n" $$unit $$cfg \
	      "$$(field cells $$summary)" "$$(field registers $$summary)" \
	      "$$(field macros $$summary)" "$$(field area_um2 $$summary)" "$$slack" \
	      "$$(field levels $$summary)" "$$(field start $$summary)" "$$(field end $$summary)"; \
	    if [[ ! "$$slack" =~ ^[0-9]+$$ ]]; then failed=1; fi; \
	  done; done; } > $(SYN_DIR)/summary.txt; \
	cat $(SYN_DIR)/summary.txt; \
	exit $$failed

pnr: check-flow
	@failed=0; \
	for unit in $(PNR_UNITS); do $(call pnr_unit,$$unit) || failed=1; done; \
	exit $$failed
