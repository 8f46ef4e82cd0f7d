# Layout under OpenROAD-flow-scripts, with laypnr as the router

PNR_EXE     := $(shell command -v $(PNR))
PNR_CONFIG  := $(CURDIR)/syn/pnr/config.mk
PNR_SIGNOFF := $(CURDIR)/syn/pnr/signoff.tcl
PNR_CHECK   := syn/pnr/check_layout.py
PNR_CORES   ?= 2
PNR_FLOW_ARGS ?=
PNR_SUMMARY  = $(BUILD)/pnr/summary.txt
EQUIV_SCRIPT := tools/equiv.sh

# Flow call for block $(1) with top $(2), then the flow target $(3). The
# flow's own makefile runs its stages one at a time, because under a parallel
# make it asks for stage files before they are written.
pnr_flow = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$(1) \
	  DESIGN_NAME=$(2) \
	  DESIGN_NICKNAME=$(1) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/syn/$(1)/$(1).v \
	  OPENROAD_EXE=$(PNR_EXE) \
	  NUM_CORES=$(PNR_CORES) \
	  $(PNR_FLOW_ARGS) \
	  $(3)

# Lay out block $(1) with top $(2) from the netlist in $(BUILD)/syn/$(1) in
# a clean folder, time it at both corners on its extracted parasitics, and
# check the flow's reports
define pnr_run
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "pnr: $(PNR) not found"; exit 1; }
	@test -f $(BUILD)/syn/$(1)/$(1).v || { echo "pnr: no netlist for $(1), run synthesis first"; exit 1; }
	@rm -rf $(BUILD)/pnr/$(1)
	@mkdir -p $(BUILD)/pnr/$(1)
	@echo "pnr: $(1) ($(2)) in $(BUILD)/pnr/$(1)"
	@$(call pnr_flow,$(1),$(2),all) > $(BUILD)/pnr/$(1)/flow.log 2>&1 || \
	  { tail -20 $(BUILD)/pnr/$(1)/flow.log; echo "FAIL $(1): flow stopped" | tee -a $(PNR_SUMMARY); exit 1; }
	@echo "pnr: $(1) routed, timing both corners"
	@$(call pnr_flow,$(1),$(2),RUN_SCRIPT=$(PNR_SIGNOFF) run) > $(BUILD)/pnr/$(1)/signoff.log 2>&1 || \
	  { tail -20 $(BUILD)/pnr/$(1)/signoff.log; echo "FAIL $(1): sign-off run stopped" | tee -a $(PNR_SUMMARY); exit 1; }
	@python3 $(PNR_CHECK) $(1) $(BUILD)/pnr/$(1)/logs/asap7/$(1)/base/5_2_route.log \
	  $(BUILD)/pnr/$(1)/signoff.log | tee -a $(PNR_SUMMARY); exit $${PIPESTATUS[0]}
endef

# Prove the routed netlist of block $(1), top $(2), equal to its RTL; $(3)
# holds the read options
define equiv_run
	@mkdir -p $(BUILD)/pnr/$(1)
	@$(EQUIV_SCRIPT) $(1) $(2) $(BUILD)/pnr/$(1)/results/asap7/$(1)/base/6_final.v \
	  $(BUILD)/equiv/$(1) $(3) | tee $(BUILD)/pnr/$(1)/equiv.log; status=$${PIPESTATUS[0]}; \
	  grep -E '^(PASS|FAIL) ' $(BUILD)/pnr/$(1)/equiv.log >>$(PNR_SUMMARY); exit $$status
endef

# Gate-level simulation: the kit's cell models without their timing
SIM_GATE_FLAGS := -nospecify
