# Synthesis with gatesyn against the ASAP7 slow corner

SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_SDC     ?= syn/ceu.sdc
SYNTH_THREADS ?= 2
SYNTH_SUMMARY  = $(BUILD)/syn/summary.txt

# Synthesize block $(1) with top $(2) into $(BUILD)/syn/$(1)
# The timing figure is the tool's estimate of the layout (FLOW-040), because
# the slacks of its reports take ideal clocks and unbuffered nets.
# $(3) holds the script's options and sources. With $(4) = ideal, a block
# also fails when its worst slack with ideal clocks is negative. With
# $(4) = box, the block is a unit box of a top, whose timing is decided by
# the stitched top, and its line is marked INFO instead of PASS or FAIL.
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
	  ideal=$$(awk '$$1 == "worst" && $$2 == "slack" { print $$3 }' $(BUILD)/syn/$(1)/results.txt); \
	  test -n "$$ideal" || { echo "FAIL $(1) no ideal-clock slack"; echo "FAIL $(1) no ideal-clock slack" >>$(SYNTH_SUMMARY); exit 1; }; \
	  test "$(4)" = ideal && awk -v slack=$$ideal 'BEGIN { exit !(slack !~ /^-?[0-9.]+$$/ || slack < 0) }' && verdict=FAIL; \
	  ideal=$$(awk -v slack=$$ideal 'BEGIN { if (slack ~ /^-?[0-9.]+$$/) printf "%.0f", slack; else printf "%s", slack }'); \
	  note=; test "$(4)" = box && { note=" (own estimate $$verdict, not deciding: the box is timed as a part of its top)"; verdict=INFO; }; \
	  echo "$$verdict $(1): $$line, $$macros macros, worst slack $$ideal ps with ideal clocks$$note"; \
	  echo "$$verdict $(1): $$line, $$macros macros, worst slack $$ideal ps with ideal clocks$$note" >>$(SYNTH_SUMMARY); \
	  test $$verdict != FAIL
endef

# Assembly levels of top $(1) from file list $(2), with every unit of
# $(SYNTH_TOP_UNITS) left as a black box. A box with parameters is named per
# set (SV-071), and boxes.mk gives make each box's module and parameters.
STITCH_SCRIPT := tools/stitch.tcl

define synth_shell
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/syn/$(1)/shell
	@rm -f $(BUILD)/syn/$(1)/boxes.mk $(BUILD)/syn/$(1)/shell/run.json $(BUILD)/syn/$(1)/shell/$(1)_shell.v
	@echo "synth: $(1) assembly levels"
	@SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) --run-record $(BUILD)/syn/$(1)/shell/run.json \
	  $(SYNTH_SCRIPT) $(1)_shell $(1) $(BUILD)/syn/$(1)/shell $(SYNTH_SDC) -boxes \
	  $(addprefix -blackbox ,$(SYNTH_TOP_UNITS)) -f $(2) \
	  > $(BUILD)/syn/$(1)/shell/synth.log 2>&1 || \
	  { grep -E '^ERROR' $(BUILD)/syn/$(1)/shell/synth.log | head -5; \
	    echo "FAIL $(1) assembly netlist"; echo "FAIL $(1) assembly netlist" >>$(SYNTH_SUMMARY); exit 1; }
	@grep -q '"end": *"pass"' $(BUILD)/syn/$(1)/shell/run.json || \
	  { echo "FAIL $(1) assembly run record"; echo "FAIL $(1) assembly run record" >>$(SYNTH_SUMMARY); exit 1; }
	@awk -v top=$(1) -v list=$(2) -v units="$(SYNTH_TOP_UNITS)" ' \
	  BEGIN { split(units, names, " "); for (i in names) unit[names[i]] = 1 } \
	  FILENAME ~ /synth.log$$/ && /^Note: \[SV-071\]/ { \
	    box = $$4; module[box] = $$7; rest = $$0; params[box] = ""; \
	    while (match(rest, /\.[A-Za-z_][A-Za-z_0-9]*\([^()]*\)/)) { \
	      pair = substr(rest, RSTART + 1, RLENGTH - 2); rest = substr(rest, RSTART + RLENGTH); \
	      sub(/\(/, "=", pair); gsub(/\047/, "\\\047", pair); params[box] = params[box] " -G " pair } \
	    next } \
	  FILENAME ~ /area.txt$$/ && NF == 3 && $$1 ~ /^[0-9]+$$/ && $$2 ~ /^[0-9.]+$$/ && $$3 != "cells" { \
	    name = $$3; base = name; sub(/__[0-9a-f]+$$/, "", base); \
	    if (base in unit) { boxes = boxes " " name; if (name != base) { hashed[name] = base } } \
	    else if (name !~ /^TIE(HI|LO)/) { other = other " " name } } \
	  END { \
	    if (boxes == "") { print "no units in the assembly netlist of " top > "/dev/stderr"; exit 1 } \
	    if (other != "") { print "logic outside the units of " top ":" other > "/dev/stderr"; exit 1 } \
	    print "SYNTH_BOXES_" top " :=" boxes; \
	    for (name in hashed) { \
	      if (!(name in module) || module[name] != hashed[name]) { \
	        print "no parameters of " name > "/dev/stderr"; exit 1 } \
	      print "SYNTH_PARAM_BOXES_" top " += " name; \
	      print "SYNTH_BOX_MODULE_" name " := " module[name]; \
	      print "SYNTH_BOX_PARAMS_" name " :=" params[name]; \
	      print "SYNTH_BOX_LIST_" name " := " list } }' \
	  $(BUILD)/syn/$(1)/shell/synth.log $(BUILD)/syn/$(1)/shell/area.txt > $(BUILD)/syn/$(1)/boxes.mk.part || \
	  { rm -f $(BUILD)/syn/$(1)/boxes.mk.part; \
	    echo "FAIL $(1) assembly netlist"; echo "FAIL $(1) assembly netlist" >>$(SYNTH_SUMMARY); exit 1; }
	@mv $(BUILD)/syn/$(1)/boxes.mk.part $(BUILD)/syn/$(1)/boxes.mk
	@echo "synth: $(1) holds $$(wc -w < <(sed -n 's/^SYNTH_BOXES_[a-z_0-9]* :=//p' $(BUILD)/syn/$(1)/boxes.mk)) units, \
	  $$(grep -c '^SYNTH_PARAM_BOXES' $(BUILD)/syn/$(1)/boxes.mk) of them with parameters of their own"
endef

# Stitch top $(1) from its assembly netlist and its units' netlists. The
# first run times the netlist exactly as it stands (link_design -as_written),
# wide nets unbuffered. The second keeps its cells, drops those that no output
# reads and leaves the buffers to layout, as the runs of the units do; its
# estimate (FLOW-040) and its worst slack with ideal clocks, in which every
# path between units is timed from register to register, make the summary
# line. A top passes only if both are met.
define synth_stitch
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@rm -f $(BUILD)/syn/$(1)/$(1).v $(BUILD)/syn/$(1)/timing.json $(BUILD)/syn/$(1)/estimate.json \
	  $(BUILD)/syn/$(1)/results.txt $(BUILD)/syn/$(1)/estimate_results.txt $(BUILD)/syn/$(1)/timing.txt \
	  $(BUILD)/syn/$(1)/endpoints.txt $(BUILD)/syn/$(1)/estimate_timing.txt $(BUILD)/syn/$(1)/estimate_endpoints.txt
	@test -f $(BUILD)/syn/$(1)/shell/$(1)_shell.v -a -n "$(SYNTH_BOXES_$(1))" || \
	  { echo "FAIL $(1) no assembly netlist"; echo "FAIL $(1) no assembly netlist" >>$(SYNTH_SUMMARY); exit 1; }
	@missing=; for box in $(SYNTH_BOXES_$(1)); do \
	  test -f $(BUILD)/syn/$$box/$$box.v || missing="$$missing $$box"; done; \
	  test -z "$$missing" || { echo "FAIL $(1) no netlist of$$missing"; \
	    echo "FAIL $(1) no netlist of$$missing" >>$(SYNTH_SUMMARY); exit 1; }
	@cat $(BUILD)/syn/$(1)/shell/$(1)_shell.v $(foreach box,$(SYNTH_BOXES_$(1)),$(BUILD)/syn/$(box)/$(box).v) \
	  > $(BUILD)/syn/$(1)/$(1).v.part && mv $(BUILD)/syn/$(1)/$(1).v.part $(BUILD)/syn/$(1)/$(1).v
	@echo "synth: $(1) stitched from $(words $(SYNTH_BOXES_$(1))) unit netlists, timing with ideal clocks"
	@SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) --run-record $(BUILD)/syn/$(1)/timing.json \
	  $(STITCH_SCRIPT) timing $(1) $(1) $(BUILD)/syn/$(1) $(SYNTH_SDC) $(BUILD)/syn/$(1)/$(1).v \
	  > $(BUILD)/syn/$(1)/timing.log 2>&1 && grep -q '"end": *"pass"' $(BUILD)/syn/$(1)/timing.json || \
	  { grep -E '^ERROR' $(BUILD)/syn/$(1)/timing.log | head -5; \
	    echo "FAIL $(1) stitched timing"; echo "FAIL $(1) stitched timing" >>$(SYNTH_SUMMARY); exit 1; }
	@echo "synth: $(1) layout estimate of the stitched cells"
	@SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) --run-record $(BUILD)/syn/$(1)/estimate.json \
	  $(STITCH_SCRIPT) estimate $(1) $(1) $(BUILD)/syn/$(1) $(SYNTH_SDC) $(BUILD)/syn/$(1)/$(1).v \
	  > $(BUILD)/syn/$(1)/estimate.log 2>&1 && grep -q '"end": *"pass"' $(BUILD)/syn/$(1)/estimate.json || \
	  { grep -E '^ERROR' $(BUILD)/syn/$(1)/estimate.log | head -5; \
	    echo "FAIL $(1) stitched estimate"; echo "FAIL $(1) stitched estimate" >>$(SYNTH_SUMMARY); exit 1; }
	@line=$$(grep -o 'FLOW-040\] .*' $(BUILD)/syn/$(1)/estimate.log | sed 's/^FLOW-040\] //; s/, by an estimate.*//'); \
	  test -n "$$line" || { echo "FAIL $(1) no timing estimate"; echo "FAIL $(1) no timing estimate" >>$(SYNTH_SUMMARY); exit 1; }; \
	  ideal=$$(awk '$$1 == "worst" && $$2 == "slack" && $$3 ~ /^-?[0-9.]+$$/ { print $$3 }' $(BUILD)/syn/$(1)/estimate_results.txt); \
	  test -n "$$ideal" || { echo "FAIL $(1) no ideal-clock slack"; echo "FAIL $(1) no ideal-clock slack" >>$(SYNTH_SUMMARY); exit 1; }; \
	  macros=$$(awk '$$1 == "macros" { print $$2 }' $(BUILD)/syn/$(1)/results.txt); \
	  awk '$$1 == "cells" { cells = $$2 } $$1 == "registers" { registers = $$2 } \
	    $$1 == "worst" && $$2 == "slack" { slack = $$3 } \
	    END { printf "synth: $(1) as stitched: %s cells, %s registers, worst slack %.0f ps with ideal clocks and wide nets unbuffered\n", \
	      cells, registers, slack }' $(BUILD)/syn/$(1)/results.txt; \
	  verdict=PASS; case "$$line" in *missed*) verdict=FAIL;; esac; \
	  awk -v slack=$$ideal 'BEGIN { exit !(slack < 0) }' && verdict=FAIL; \
	  ideal=$$(awk -v slack=$$ideal 'BEGIN { printf "%.0f", slack }'); \
	  echo "$$verdict $(1): $$line, $$macros macros, worst slack $$ideal ps with ideal clocks"; \
	  echo "$$verdict $(1): $$line, $$macros macros, worst slack $$ideal ps with ideal clocks" >>$(SYNTH_SUMMARY); \
	  test $$verdict = PASS
endef
