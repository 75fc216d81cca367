# Coherence protocol models, checked with rumur

SHELL := bash
.SHELLFLAGS := -euo pipefail -c

RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
TIMEOUT ?= 300
BUILD ?= ../build/model

# Runs of the message model, each a set of constant overrides
MESSAGE := line chain io atomic pointer ecc two_lines table
message_line := ADDRS=1 TRACKER=1 CHAIN=2 IO_PORT=false ATOMICS=false MAKE_UNIQUE=false
message_chain := ADDRS=1 IO_PORT=false ATOMICS=false CLEAN_UNIQUE=false
message_io := ADDRS=1 TRACKER=1 CHAIN=2 CLEAN_UNIQUE=false MAKE_UNIQUE=false ATOMICS=false \
  EVICTS=false
message_atomic := ADDRS=1 TRACKER=1 CHAIN=2 CLEAN_UNIQUE=false MAKE_UNIQUE=false IO_WRITES=false \
  ANY_VICTIM=false
message_pointer := ADDRS=1 TRACKER=1 CHAIN=2 IO_PORT=false ATOMICS=false MAKE_UNIQUE=false \
  POINTER=true ANY_VICTIM=false
message_ecc := AGENTS=2 ADDRS=1 SF_WAYS=2 TRACKER=1 CHAIN=2 ATOMICS=false IO_WRITES=false ECC=true
message_two_lines := AGENTS=2 TRACKER=1 CHAIN=2 READ_UNIQUE=false CLEAN_UNIQUE=false \
  MAKE_UNIQUE=false EVICTS=false ATOMICS=false IO_PORT=false ANY_VICTIM=false
message_table := AGENTS=2 SF_WAYS=2 TRACKER=1 CHAIN=2 MAKE_UNIQUE=false \
  EVICTS=false ATOMICS=false IO_PORT=false ANY_VICTIM=false

# Runs of the pipeline model
PIPELINE := regions victims widening errors
pipeline_regions := SET0_LINES=2 SET1_LINES=1 ENTRIES=2 ATOMICS=false HANDOFF=false
pipeline_victims := WAYS=1 SET0_LINES=2 SET1_LINES=0 ATOMICS=false
pipeline_widening := WAYS=1 SET0_LINES=3 SET1_LINES=0 ENTRIES=2 ATOMICS=false EVICTS=false
pipeline_errors := SET0_LINES=2 SET1_LINES=0 ENTRIES=2 ERRORS=1

# Counterexamples: one fix removed, and the error the run must report
CASES := buffer coarse ecc_comp ecc_grant rebuild saturation correct \
  table_hazard table_chain table_victim table_wake write_b wb_shared
case_buffer := message AGENTS=2 ADDRS=1 IO_PORT=false ATOMICS=false FIX_BUFFER=false
case_buffer_error := deadlock
case_coarse := message ADDRS=1 IO_PORT=false ATOMICS=false MAKE_UNIQUE=false POINTER=true \
  ANY_VICTIM=false FIX_COARSE=false
case_coarse_error := CleanUnique granted to an agent that lost the line
case_ecc_comp := message AGENTS=2 ADDRS=1 SF_WAYS=2 TRACKER=1 CHAIN=2 ATOMICS=false \
  IO_WRITES=false ECC=true ECC_WB=0
case_ecc_comp_error := WriteBackFull dropped the only dirty copy
case_ecc_grant := message AGENTS=2 ADDRS=1 SF_WAYS=2 TRACKER=1 CHAIN=2 ATOMICS=false \
  IO_WRITES=false ECC=true ECC_WB=1
case_ecc_grant_error := WbGrant to an agent that is no longer the owner
case_rebuild := message AGENTS=2 ADDRS=1 SF_WAYS=2 TRACKER=1 CHAIN=2 ATOMICS=false \
  IO_WRITES=false ECC=true FIX_REBUILD=false
case_rebuild_error := memory read returned stale data
case_saturation := pipeline SET0_LINES=2 SET1_LINES=1 ENTRIES=2 ATOMICS=false FIX_SATURATION=false
case_saturation_error := region count overflow
case_correct := pipeline SET0_LINES=2 SET1_LINES=0 ENTRIES=2 ERRORS=1 FIX_CORRECT=false
case_correct_error := cycles without a decision
case_table_hazard := message AGENTS=2 ADDRS=1 IO_PORT=false ATOMICS=false ANY_VICTIM=false \
  FIX_TABLE_HAZARD=false
case_table_hazard_error := snoop to an agent that holds nothing
case_table_chain := message AGENTS=2 ADDRS=1 IO_PORT=false ATOMICS=false ANY_VICTIM=false \
  FIX_TABLE_CHAIN=false
case_table_chain_error := snoop to an agent that holds nothing
case_table_victim := message AGENTS=2 ADDRS=1 IO_PORT=false ATOMICS=false FIX_TABLE_VICTIM=false
case_table_victim_error := snoop to an agent that holds nothing
case_table_wake := pipeline WAYS=1 SET0_LINES=2 SET1_LINES=0 ATOMICS=false FIX_TABLE_WAKE=false
case_table_wake_error := cycles without a decision
case_write_b := message AGENTS=2 ADDRS=1 IO_PORT=false CLEAN_UNIQUE=false MAKE_UNIQUE=false \
  ANY_VICTIM=false FIX_WRITE_B=false
case_write_b_error := memory read returned stale data
case_wb_shared := message ADDRS=1 TRACKER=1 CHAIN=2 IO_PORT=false ATOMICS=false MAKE_UNIQUE=false \
  ANY_VICTIM=false WB_SHARED=1
case_wb_shared_error := WriteBackFull arrives at an S entry

.PHONY: all message pipeline counterexamples clean
all: message pipeline

message: $(addprefix message-,$(MESSAGE))
pipeline: $(addprefix pipeline-,$(PIPELINE))
counterexamples: $(addprefix case-,$(CASES))

# Build one run: override the constants, generate and compile the verifier.
# $(1) model, $(2) run name, $(3) NAME=VALUE overrides
define build
@mkdir -p $(BUILD)
@cp $(1).m $(BUILD)/$(2).m
@for setting in $(3); do \
  name=$${setting%%=*}; value=$${setting#*=}; \
  sed -i "s/^\(\s*$$name\s*:\s*\)[^;]*;/\1$$value;/" $(BUILD)/$(2).m; \
  grep -q "^\s*$$name\s*:\s*$$value;" $(BUILD)/$(2).m \
    || { echo "$(2): no constant $$name"; exit 1; }; \
done
@$(RUMUR) --quiet --deadlock-detection stuck --output $(BUILD)/$(2).c $(BUILD)/$(2).m
@$(CC) $(CFLAGS) -o $(BUILD)/$(2).verifier $(BUILD)/$(2).c -lpthread
endef

# A run passes only when the verifier finishes in time with no error
define check
$(call build,$(1),$(2),$(3))
@start=$$(date +%s); status=0; \
timeout $(TIMEOUT) $(BUILD)/$(2).verifier > $(BUILD)/$(2).log 2>&1 || status=$$?; \
seconds=$$(( $$(date +%s) - start )); \
states=$$(sed -n 's/^\s*\([0-9][0-9]*\) states, \([0-9]*\) rules fired.*/\1 states, \2 rules/p' $(BUILD)/$(2).log); \
if [ $$status -eq 124 ]; then echo "$(2): FAIL, not finished in $(TIMEOUT) s"; exit 1; fi; \
if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$(2).log || [ -z "$$states" ] \
   || [ "$${states%% *}" -eq 0 ]; then \
  echo "$(2): FAIL, see $(BUILD)/$(2).log"; grep -A2 "error trace for" $(BUILD)/$(2).log || true; exit 1; \
fi; \
echo "$(2): pass, $$states, $$seconds s"
endef

# A counterexample run passes only when the verifier reports the expected error
define expect
$(call build,$(1),$(2),$(3))
@start=$$(date +%s); status=0; \
timeout $(TIMEOUT) $(BUILD)/$(2).verifier > $(BUILD)/$(2).log 2>&1 || status=$$?; \
seconds=$$(( $$(date +%s) - start )); \
if [ $$status -eq 124 ]; then echo "$(2): FAIL, not finished in $(TIMEOUT) s"; exit 1; fi; \
grep -A2 "error trace for" $(BUILD)/$(2).log > $(BUILD)/$(2).error || true; \
if [ $$status -eq 0 ] || ! grep -qF "$(4)" $(BUILD)/$(2).error; then \
  echo "$(2): FAIL, expected \"$(4)\", see $(BUILD)/$(2).log"; exit 1; \
fi; \
echo "$(2): counterexample reproduced ($(4)), $$seconds s"
endef

message-%: message.m
	$(call check,message,message_$*,$(message_$*))

pipeline-%: pipeline.m
	$(call check,pipeline,pipeline_$*,$(pipeline_$*))

case-%: message.m pipeline.m
	$(call expect,$(firstword $(case_$*)),case_$*,$(wordlist 2,100,$(case_$*)),$(case_$*_error))

clean:
	rm -rf $(BUILD)
