# Synthesis, timing and layout on ASAP7 through the stock OpenROAD flow

SYN_DIR ?= $(BUILD_DIR)/syn
PNR_DIR ?= $(BUILD_DIR)/pnr
NUM_CORES ?= 4

SYN_CFGS ?= DhnFullCfg DhnPtrCfg
PNR_CFG ?= DhnFullPnrCfg

UNITS := dhn_region_filter dhn_victim_bi dhn_pm dhn_data_buffer dhn_dat_egress \
  dhn_mem_master dhn_sf_pipe dhn_poc dhn_ingress dhn_snoop dhn_atomic_alu dhn_io_port
SYN_UNITS ?= $(UNITS) dhn_slice
PNR_UNITS ?= $(UNITS)

# Four units stay past 40,000 cells at 512 sets, so they are laid out at
# reduced sizes: the POC, the region filter and the memory master with fewer
# entries, region registers and buffer lines, and the pipeline with 8 ways
PNR_CFG_dhn_poc ?= DhnFullPnrReducedCfg
PNR_CFG_dhn_region_filter ?= DhnFullPnrReducedCfg
PNR_CFG_dhn_mem_master ?= DhnFullPnrReducedCfg
PNR_CFG_dhn_sf_pipe ?= DhnFullPnrEightWayCfg
pnr_cfg = $(or $(PNR_CFG_$(1)),$(PNR_CFG))

# The write data and mask pins of the data buffer's eight macros need more hold
# buffers than the repair may add with the 20 ps margin, so it repairs 5 ps
# past zero, which still covers the routed wires at its macros' mask pins
PNR_HOLD_MARGIN_dhn_data_buffer ?= 5
pnr_hold = $(if $(PNR_HOLD_MARGIN_$(1)),HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN_$(1)))

# Setup is repaired past zero where a unit's first layout ended a few ps
# short, because the hold buffers on its outputs are added after the setup
# repair of clock tree synthesis
PNR_SETUP_MARGIN_dhn_victim_bi ?= 20
pnr_setup = $(if $(PNR_SETUP_MARGIN_$(1)),SETUP_SLACK_MARGIN=$(PNR_SETUP_MARGIN_$(1)))

# The region filter and the POC keep half of each routing layer from the
# global router, where the platform keeps a quarter. With a quarter, the
# first detailed-routing iteration left over 10,000 violations on both, most
# of them metal-2 end-of-line keep-outs at cell pins, and neither had
# converged when it was stopped. The region filter also takes two sites of padding
# on each side of a cell and a die sized for 30%.
PNR_UTIL_dhn_region_filter ?= 30
PNR_PAD_dhn_region_filter ?= 2
PNR_ROUTE_ADJUST_dhn_region_filter ?= 0.5
PNR_ROUTE_ADJUST_dhn_poc ?= 0.5
pnr_floorplan = $(if $(PNR_UTIL_$(1)),CORE_UTILIZATION=$(PNR_UTIL_$(1))) \
  $(if $(PNR_ROUTE_ADJUST_$(1)),DHN_ROUTING_ADJUSTMENT=$(PNR_ROUTE_ADJUST_$(1))) \
  $(if $(PNR_PAD_$(1)),CELL_PAD_IN_SITES_GLOBAL_PLACEMENT=$(PNR_PAD_$(1)) \
    CELL_PAD_IN_SITES_DETAIL_PLACEMENT=$(PNR_PAD_$(1)))

# Detailed routing holds a worker per thread, so the two largest layouts
# route with two threads to stay inside the machine's memory
PNR_CORES_dhn_sf_pipe ?= 2
PNR_CORES_dhn_poc ?= 2
pnr_cores = $(or $(PNR_CORES_$(1)),$(NUM_CORES))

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

# Timing alone of a unit ($(1)) already synthesized in a configuration ($(2)),
# against the present constraints. Synthesis reads only the clock period from
# the SDC, so a change of port budgets needs no new netlist.
define sta_unit
  ( work=$(abspath $(SYN_DIR))/$(1); report=$$work/$(2); \
    flow_args="WORK_HOME=$$work DESIGN_NAME=$(1) DHN_CFG=$(2) FLOW_VARIANT=$(2)"; \
    if [[ ! -f $$work/results/asap7/$(1)/$(2)/1_synth.odb ]]; then \
      echo "sta $(1) $(2): no netlist, run make synth-$(1) first"; exit 1; fi; \
    rm -f $$report/summary.txt; \
    echo "sta $(1) $(2)"; \
    if ! $(FLOW) $$flow_args RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta_slow \
        STA_REPORT_DIR=$$report run > $$report/sta.log 2>&1; then \
      rm -f $$report/summary.txt; \
      echo "sta $(1) $(2): timing failed, see $$report/sta.log"; exit 1; fi; \
    cat $$report/summary.txt )
endef

# One unit ($(1)) at 512 sets through the whole flow and the sign-off check
define pnr_unit
  ( work=$(abspath $(PNR_DIR))/$(1); report=$$work/$(call pnr_cfg,$(1)); \
    flow_args="WORK_HOME=$$work DESIGN_NAME=$(1) DHN_CFG=$(call pnr_cfg,$(1)) \
      FLOW_VARIANT=$(call pnr_cfg,$(1)) NUM_CORES=$(call pnr_cores,$(1)) $(call pnr_hold,$(1)) $(call pnr_setup,$(1)) \
      $(call pnr_floorplan,$(1))"; \
    mkdir -p $$report; rm -f $$report/summary.txt $$report/peak.txt; \
    echo "pnr $(1) $(call pnr_cfg,$(1))"; \
    if ! /usr/bin/time -f "peak_rss_kb %M" -o $$report/peak.txt \
        $(FLOW) $$flow_args finish > $$report/flow.log 2>&1; then \
      echo "pnr $(1): flow failed, see $$report/flow.log"; exit 1; fi; \
    if ! $(FLOW) $$flow_args RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check \
        STA_REPORT_DIR=$$report run > $$report/check.log 2>&1; then \
      echo "pnr $(1): check failed, see $$report/check.log and $$report/summary.txt"; exit 1; fi; \
    cat $$report/peak.txt >> $$report/summary.txt; \
    cat $$report/summary.txt )
endef

.PHONY: synth synth-summary pnr pnr-summary check-flow $(addprefix synth-,$(SYN_UNITS)) $(addprefix pnr-,$(PNR_UNITS)) \
  $(addprefix sta-,$(SYN_UNITS))

check-flow:
	@if [[ -z "$(FLOW_HOME)" || ! -f "$(FLOW_HOME)/Makefile" ]]; then \
	  echo "FLOW_HOME does not point to the OpenROAD flow"; exit 1; fi

$(addprefix synth-,$(SYN_UNITS)): synth-%: check-flow
	@failed=0; \
	for cfg in $(SYN_CFGS); do $(call synth_unit,$*,$$cfg) || failed=1; done; \
	exit $$failed

$(addprefix sta-,$(SYN_UNITS)): sta-%: check-flow
	@failed=0; \
	for cfg in $(SYN_CFGS); do $(call sta_unit,$*,$$cfg) || failed=1; done; \
	exit $$failed

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: check-flow
	@$(call pnr_unit,$*)

# Every unit runs even when an earlier one fails, and the summary follows
synth: check-flow
	@for unit in $(SYN_UNITS); do for cfg in $(SYN_CFGS); do \
	  $(call synth_unit,$$unit,$$cfg) || true; done; done
	@$(MAKE) --no-print-directory synth-summary

# Checks one summary ($(1)) against the keys it must hold ($(2)) and may hold
# ($(3)). Every line is a key and a value. An unknown key, a repeated key, a
# line without a value or a missing key prints the reason and fails, so a
# truncated or garbled report never passes as a short one.
define summary_check
  awk -v required="$(2)" -v optional="$(3)" ' \
    BEGIN { count = split(required, keys, " "); \
      for (i = 1; i <= count; i++) { need[keys[i]] = 1; allowed[keys[i]] = 1 } \
      count = split(optional, keys, " "); \
      for (i = 1; i <= count; i++) { allowed[keys[i]] = 1 } } \
    NF < 2 || !($$1 in allowed) { print FILENAME ":" FNR ": unparsed line: " $$0; bad = 1; next } \
    ($$1 in seen) { print FILENAME ":" FNR ": repeated " $$1; bad = 1 } \
    { seen[$$1] = 1 } \
    END { if (FNR == 0) { print FILENAME ": empty"; bad = 1 } \
      for (key in need) { if (!(key in seen)) { print FILENAME ": no " key; bad = 1 } } \
      exit bad }' $(1)
endef

# A path group's slack is a number or "none", and a group with a path names it
SYN_GROUPS := reg2reg in2reg reg2out in2out
SYN_KEYS := top config cells registers macros area_um2 nets_over_32_loads failing_endpoints \
  failing_cross_unit setup_slack_ps start end levels $(addsuffix _slack_ps,$(SYN_GROUPS))
SYN_MACRO_KEYS := to_mem_slack_ps from_mem_slack_ps
SYN_PATH_KEYS := $(addsuffix _path,$(SYN_GROUPS) to_mem from_mem)

# One line per unit and configuration from the timing summaries. A missing,
# truncated or unparsed summary, a wrong top or configuration, or negative or
# no setup slack fails the target.
synth-summary:
	@failed=0; mkdir -p $(SYN_DIR); \
	field() { awk -v key=$$1 '$$1 == key { $$1 = ""; sub(/^ /, ""); print }' $$2; }; \
	{ printf "%-18s %-12s %7s %9s %6s %8s %8s %6s  %s\n" unit config cells registers \
	    macros area_um2 slack_ps levels "worst setup path"; \
	  for unit in $(SYN_UNITS); do for cfg in $(SYN_CFGS); do \
	    summary=$(SYN_DIR)/$$unit/$$cfg/summary.txt; \
	    if [[ ! -f $$summary ]]; then \
	      printf "%-18s %-12s %s\n" $$unit $$cfg "FAILED, see $(SYN_DIR)/$$unit/$$cfg/"; \
	      failed=1; continue; fi; \
	    required="$(SYN_KEYS)"; \
	    if [[ "$$(field macros $$summary)" != 0 ]]; then required="$$required $(SYN_MACRO_KEYS)"; fi; \
	    for group in $(SYN_GROUPS) to_mem from_mem; do \
	      value=$$(field $${group}_slack_ps $$summary); \
	      if [[ -n "$$value" && "$$value" != none ]]; then required="$$required $${group}_path"; fi; \
	      if [[ -n "$$value" && ! "$$value" =~ ^(none|-?[0-9]+)$$ ]]; then \
	        echo "$$summary: $${group}_slack_ps is not a number: $$value"; failed=1; fi; \
	    done; \
	    $(call summary_check,$$summary,$$required,$(SYN_MACRO_KEYS) $(SYN_PATH_KEYS)) || failed=1; \
	    for key in cells registers macros area_um2 nets_over_32_loads failing_endpoints \
	        failing_cross_unit levels; do \
	      if [[ ! "$$(field $$key $$summary)" =~ ^[0-9]+$$ ]]; then \
	        echo "$$summary: $$key is not a count"; failed=1; fi; done; \
	    if [[ "$$(field top $$summary)" != $$unit || "$$(field config $$summary)" != $$cfg ]]; then \
	      echo "$$summary: not $$unit in $$cfg"; failed=1; fi; \
	    slack=$$(field setup_slack_ps $$summary); \
	    printf "%-18s %-12s %7s %9s %6s %8s %8s %6s  %s -> %s\n" $$unit $$cfg \
	      "$$(field cells $$summary)" "$$(field registers $$summary)" \
	      "$$(field macros $$summary)" "$$(field area_um2 $$summary)" "$$slack" \
	      "$$(field levels $$summary)" "$$(field start $$summary)" "$$(field end $$summary)"; \
	    if [[ ! "$$slack" =~ ^[0-9]+$$ ]]; then failed=1; fi; \
	  done; done; } > $(SYN_DIR)/summary.txt; \
	cat $(SYN_DIR)/summary.txt; \
	exit $$failed

# Every unit runs even when an earlier one fails, and the gate-level runs of
# the synthesized slice follow, since a release needs both
pnr: check-flow
	@failed=0; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || failed=1; done; \
	$(MAKE) --no-print-directory pnr-summary || failed=1; \
	$(MAKE) --no-print-directory gate || failed=1; \
	exit $$failed

# One line per laid-out unit from its check summary. A unit without a summary,
# a summary that is truncated, unparsed or for another top, an error line from
# the check, or a missed sign-off condition fails the target.
PNR_FIELDS := routed drc_errors cells macros area_um2 WC_setup_slack_ps WC_hold_slack_ps \
  BC_setup_slack_ps BC_hold_slack_ps WC_power_mw BC_power_mw peak_rss_kb
PNR_PATH_KEYS := $(foreach corner,WC BC,$(corner)_setup_path $(corner)_hold_path)

pnr-summary:
	@failed=0; mkdir -p $(PNR_DIR); \
	{ printf "%-18s %-22s %6s %4s %7s %6s %8s %8s %7s %8s %7s %6s %6s %9s\n" unit config \
	    routed drc cells macros area_um2 WC_setup WC_hold BC_setup BC_hold WC_mW BC_mW peak_kB; \
	  for pair in $(foreach unit,$(PNR_UNITS),$(unit):$(call pnr_cfg,$(unit))); do \
	    unit=$${pair%%:*}; cfg=$${pair#*:}; \
	    summary=$(PNR_DIR)/$$unit/$$cfg/summary.txt; \
	    if [[ ! -f $$summary ]]; then \
	      printf "%-18s %-22s %s\n" $$unit $$cfg "no summary, not laid out or check failed"; \
	      failed=1; continue; fi; \
	    required="top $(PNR_FIELDS)"; \
	    for key in $(PNR_PATH_KEYS); do \
	      value=$$(awk -v key=$${key%_path}_slack_ps '$$1 == key { print $$2 }' $$summary); \
	      if [[ -n "$$value" && "$$value" != none ]]; then required="$$required $$key"; fi; \
	    done; \
	    $(call summary_check,$$summary,$$required,error $(PNR_PATH_KEYS)) || failed=1; \
	    if grep '^error ' $$summary; then failed=1; fi; \
	    if [[ "$$(awk '$$1 == "top" { print $$2 }' $$summary)" != $$unit ]]; then \
	      echo "$$summary: not $$unit"; failed=1; fi; \
	    values=(); \
	    for key in $(PNR_FIELDS); do \
	      value=$$(awk -v key=$$key '$$1 == key { print $$2 }' $$summary); \
	      if [[ -z "$$value" || "$$value" == none ]]; then value=missing; failed=1; fi; \
	      values+=("$$value"); \
	    done; \
	    printf "%-18s %-22s %6s %4s %7s %6s %8s %8s %7s %8s %7s %6s %6s %9s\n" \
	      $$unit $$cfg "$${values[@]}"; \
	    if [[ "$${values[0]}" != yes || "$${values[1]}" != 0 ]]; then failed=1; fi; \
	    for slack in "$${values[@]:5:4}"; do \
	      if [[ ! "$$slack" =~ ^[0-9]+$$ ]]; then failed=1; fi; done; \
	    for count in "$${values[@]:1:3}" "$${values[11]}"; do \
	      if [[ ! "$$count" =~ ^[0-9]+$$ ]]; then failed=1; fi; done; \
	  done; } > $(PNR_DIR)/summary.txt; \
	cat $(PNR_DIR)/summary.txt; \
	exit $$failed
