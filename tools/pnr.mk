# Layout under OpenROAD-flow-scripts, with laypnr as the router

PNR_EXE     := $(shell command -v $(PNR))
PNR_CONFIG  := $(CURDIR)/syn/pnr/config.mk
PNR_SIGNOFF := $(CURDIR)/syn/pnr/signoff.tcl
PNR_CORES   ?= 2
PNR_FLOW_ARGS ?=
PNR_SUMMARY  = $(BUILD)/pnr/summary.txt

# Flow call for block $(1) with top $(2), then the flow target $(3)
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$(1) \
	  DESIGN_NAME=$(2) \
	  DESIGN_NICKNAME=$(1) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/syn/$(1)/$(1).v \
	  OPENROAD_EXE=$(PNR_EXE) \
	  NUM_CORES=$(PNR_CORES) \
	  $(PNR_FLOW_ARGS) \
	  $(3)

# Lay out block $(1) with top $(2) from the netlist in $(BUILD)/syn/$(1),
# then time it at both corners on its extracted parasitics
define pnr_run
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "pnr: $(PNR) not found"; exit 1; }
	@test -f $(BUILD)/syn/$(1)/$(1).v || { echo "pnr: no netlist for $(1), run synthesis first"; exit 1; }
	@mkdir -p $(BUILD)/pnr/$(1)
	@echo "pnr: $(1) ($(2)) in $(BUILD)/pnr/$(1)"
	@$(call pnr_flow,$(1),$(2),all) > $(BUILD)/pnr/$(1)/flow.log 2>&1 || \
	  { tail -20 $(BUILD)/pnr/$(1)/flow.log; echo "FAIL $(1) flow" >>$(PNR_SUMMARY); exit 1; }
	@echo "pnr: $(1) routed, timing both corners"
	@$(call pnr_flow,$(1),$(2),RUN_SCRIPT=$(PNR_SIGNOFF) run) > $(BUILD)/pnr/$(1)/signoff.log 2>&1 || \
	  { tail -20 $(BUILD)/pnr/$(1)/signoff.log; echo "FAIL $(1) sign-off run" >>$(PNR_SUMMARY); exit 1; }
	@drc=$$(grep 'DRT-0199' $(BUILD)/pnr/$(1)/logs/asap7/$(1)/base/5_2_route.log | tail -1 | \
	    sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p'); \
	  awk -v block=$(1) -v drc=$$drc ' \
	    $$1 == "signoff" && $$2 == "unrouted_nets" { unrouted = $$3; seen_nets = 1 } \
	    $$1 == "signoff" && NF == 4 { slack[$$2 " " $$3] = $$4; count++ } \
	    END { \
	      ok = seen_nets && count == 4 && unrouted == 0 && drc == 0; \
	      for (key in slack) if (slack[key] < 0) ok = 0; \
	      printf "%s %s: unrouted %s, drc %s, WC setup %s hold %s, BC setup %s hold %s\n", \
	        ok ? "PASS" : "FAIL", block, unrouted, drc, \
	        slack["WC setup"], slack["WC hold"], slack["BC setup"], slack["BC hold"]; \
	      exit !ok }' $(BUILD)/pnr/$(1)/signoff.log > $(BUILD)/pnr/$(1)/verdict.txt; \
	  status=$$?; cat $(BUILD)/pnr/$(1)/verdict.txt | tee -a $(PNR_SUMMARY); exit $$status
endef
