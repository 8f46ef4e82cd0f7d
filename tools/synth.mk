# Synthesis with gatesyn against the ASAP7 slow corner

SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_SDC     ?= syn/ceu.sdc
SYNTH_THREADS ?= 2
SYNTH_SUMMARY  = $(BUILD)/syn/summary.txt

# Synthesize block $(1) with top $(2) into $(BUILD)/syn/$(1)
# The timing figure is the tool's estimate of the layout (FLOW-040), because
# the slacks of its reports take ideal clocks and unbuffered nets.
# $(3) holds the script's options and sources.
define synth_run
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/syn/$(1)
	@rm -f $(BUILD)/syn/$(1)/run.json $(BUILD)/syn/$(1)/$(1).v
	@echo "synth: $(1) ($(2))"
	@SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) --run-record $(BUILD)/syn/$(1)/run.json \
	  $(SYNTH_SCRIPT) $(1) $(2) $(BUILD)/syn/$(1) $(SYNTH_SDC) $(3) \
	  > $(BUILD)/syn/$(1)/synth.log 2>&1 || \
	  { grep -E '^ERROR' $(BUILD)/syn/$(1)/synth.log | head -5; \
	    echo "FAIL $(1) synthesis" >>$(SYNTH_SUMMARY); exit 1; }
	@grep -q '"end": *"pass"' $(BUILD)/syn/$(1)/run.json || \
	  { echo "FAIL $(1) run record"; echo "FAIL $(1) run record" >>$(SYNTH_SUMMARY); exit 1; }
	@line=$$(grep -o 'FLOW-040\] .*' $(BUILD)/syn/$(1)/synth.log | sed 's/^FLOW-040\] //; s/, by an estimate.*//'); \
	  test -n "$$line" || { echo "FAIL $(1) no timing estimate"; echo "FAIL $(1) no timing estimate" >>$(SYNTH_SUMMARY); exit 1; }; \
	  verdict=PASS; case "$$line" in *missed*) verdict=FAIL;; esac; \
	  macros=$$(awk '$$1 == "macros" { print $$2 }' $(BUILD)/syn/$(1)/results.txt); \
	  ideal=$$(awk '$$1 == "worst" && $$2 == "slack" { printf "%.0f", $$3 }' $(BUILD)/syn/$(1)/results.txt); \
	  test -n "$$ideal" || { echo "FAIL $(1) no ideal-clock slack"; echo "FAIL $(1) no ideal-clock slack" >>$(SYNTH_SUMMARY); exit 1; }; \
	  echo "$$verdict $(1): $$line, $$macros macros, worst slack $$ideal ps with ideal clocks"; \
	  echo "$$verdict $(1): $$line, $$macros macros, worst slack $$ideal ps with ideal clocks" >>$(SYNTH_SUMMARY); \
	  test $$verdict = PASS
endef
