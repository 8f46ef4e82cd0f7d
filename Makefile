# Canterbury-EU build and checks

SHELL := /bin/bash
BUILD := build
LOGS := $(BUILD)/logs
RESULTS := $(LOGS)/results.txt
RUN := dv/bin/run_test.sh

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

# Named seeds become numbers by checksum
seed = $(shell printf '%s' '$(1)' | cksum | cut -d' ' -f1)

TOP_g := ceu_g_top
TOP_c := ceu_c_top
VARIANTS := g c

# Load-store unit tests: one per directed case, two random runs, and one
# random run on the L1 at the size of its reduced layout
LSU_CASES := $(basename $(notdir $(wildcard dv/tests/cases/lsu/*.case)))
LSU_UNIT_TESTS := $(addprefix unit-lsu-,$(LSU_CASES)) unit-lsu-random-a unit-lsu-random-b \
  unit-lsu-random-small \
  unit-lsu-replace unit-lsu-drain-slm

# Save engine tests, of the save stream and of the whole engine with a
# stand-in restore stream: the part of each name before its first dash
# selects the test
CTXSAVE_UNIT_TESTS := unit-ctxsave-random-a unit-ctxsave-random-b unit-ctxsave-rate \
  unit-ctxsave-errors unit-ctxsave-abort unit-ctxsave-reset
CTXSAVE_ENGINE_TESTS := unit-ctxsave-engine-queue-a unit-ctxsave-engine-queue-b \
  unit-ctxsave-engine-reset
# Restore stream of the context save engine: one run per test name
CTXSAVE_RESTORE_TESTS := $(addprefix unit-ctxsave-restore-,random rate checks errors abort reset) \
  unit-ctxsave-restore-small-ring unit-ctxsave-restore-randinit

# Tests of units that have a testbench of their own
UNIT_TESTS := unit-fpu-g unit-fpu-c unit-compact unit-ipu unit-sfu \
  unit-simt-random-a unit-simt-random-b unit-simt-nested-c unit-simt-save-restore \
  unit-arbiter-weights-a unit-arbiter-weights-b \
  $(addprefix unit-arbiter-,phases-a phases-b phases-three phases-255 busy-a busy-b) \
  unit-scoreboard-random-a unit-scoreboard-random-b unit-scoreboard-preempt \
  unit-dispatch-preempt-a unit-dispatch-preempt-b \
  unit-ifetch-stop-a unit-ifetch-stop-b \
  unit-msg-random-a unit-msg-random-b unit-msg-rtwrite-drain \
  unit-lsu-alu unit-lsu-axi-random-a unit-lsu-axi-random-b \
  unit-lsu-axi-engine-mix unit-lsu-axi-engine-rate unit-lsu-axi-excl-pair \
  unit-lsu-slm-random-a unit-lsu-slm-random-b \
  unit-lsu-front unit-opcoll-lsu unit-opcoll-lsu-save unit-issue-lsu \
  unit-ram unit-ram-macros unit-regfile unit-regfile-save unit-regfile-save-hold $(LSU_UNIT_TESTS) \
  $(CTXSAVE_UNIT_TESTS) $(CTXSAVE_ENGINE_TESTS) $(CTXSAVE_RESTORE_TESTS)

# Top-level tests
TOP_TESTS := smoke rand-arith occupancy benchmark corner rand-ctrl drr \
  faults dispatch kill apb smoke-c rand-arith-c corner-c rand-ctrl-c \
  fp-selftest asm-selftest axi-selftest reset-mid \
  mem-ref-selftest mem-bandwidth mem-review-1 mem-review-2 mem-review-4 mem-r3 mem-r4 \
  mem-r5 mem-r10 mem-kill-slm mem-isolation mem-random-1 mem-random-2 mem-random-3 \
  mem-random-1-c mem-random-2-c mem-random-3-c \
  mem-backpressure mem-reset mem-errors drr-lsu reset-mid-c mem-reset-c \
  launch-time msg-sample msg-rtwrite msg-backpressure msg-kill msg-errors msg-reset \
  mem-share-light mem-slm-block msg-sampler-block mem-kill-half mem-kill-atomic \
  cov-slm-conflict cov-occupancy cov-miss-full cov-kill-writes cov-kill-stores cov-decerr \
  cov-inval-fill cov-kill-slm drr-loops drr-empty drr-late mem-slm-miss-full \
  mem-slm-miss-full-c msg-sample-miss-full reset-pulse reset-pulse-c drr-loops-full \
  drr-latency

# Preemption: random stops and resumes in four contexts, relocation, image edits and rates
TOP_TESTS += preempt-random-a preempt-random-b preempt-random-c preempt-relocate \
  preempt-relocate-c preempt-image-edit preempt-image-edit-c preempt-rate preempt-rate-c

# Shares with both ALU ports busy, and SLM and SAMPLE rates beside slow global loads
TOP_TESTS += drr-dual-a drr-dual-b mem-slm-slow-fill mem-slm-slow-fill-c msg-sample-slow-fill
TOP_TESTS += benchmark-ctx-a benchmark-ctx-b benchmark-ctx-a-c benchmark-ctx-b-c
# Drains: older writes at a precise fault, beats before kill-done; an exclusive write
# of half a line
TOP_TESTS += fault-older-writes fault-older-writes-c kill-done-beats kill-done-beats-c
TOP_TESTS += atom-half-line atom-half-line-c
# The FPU cycles that a latency-bound context of weight 4 leaves to the others
TOP_TESTS += drr-leftover
# Shares with both ALU ports busy over many start phases in one run
TOP_TESTS += drr-phases drr-phases-c drr-phases-three drr-phases-255

# Directed top-level tests
DIRECTED_TESTS := r6-ctrl-first r2-fragment barrier icache r3-reenable apb-traffic \
  stack-limit kill-drain reset drr-alternate slm-window wg-cancel \
  apb-disable-header apb-kill-fault apb-disable-fault \
  preempt-refused preempt-kill-stop preempt-kill-quiesce preempt-kill-write preempt-kill-saved \
  preempt-kill-wait preempt-kill-stream preempt-reset-save preempt-reset-restore \
  preempt-fault-race preempt-save-error preempt-restore-error-header \
  preempt-restore-error-record preempt-image-fields preempt-quota-lowered \
  preempt-loads preempt-barrier preempt-ctrl-stop preempt-stack16 preempt-exited preempt-empty \
  preempt-open-wg preempt-p2 preempt-two-resumes preempt-resume-headroom preempt-p3-stream \
  preempt-sampler

# Directed top-level tests of the C variant
DIRECTED_C_TESTS := preempt-fp64-c

# Self-test of the completion monitor on scripted port sequences
MONITOR_TESTS := done-mon-selftest

# Hand-written programs, each run under the reference model
CASE_TESTS := $(addprefix case-,$(basename $(notdir $(wildcard dv/tests/cases/*.s))))

# Top-level tests that start the core from a random state
RANDINIT_TESTS := rand-arith-randinit rand-ctrl-randinit reset-randinit

TESTS := $(UNIT_TESTS) $(TOP_TESTS) $(DIRECTED_TESTS) $(CASE_TESTS) $(RANDINIT_TESTS)
TESTS += $(DIRECTED_C_TESTS)
TESTS += $(MONITOR_TESTS)

# Top-level tests rerun on the simulation models of the RAM macros, outside CI
MACRO_TESTS := $(filter-out fp-selftest asm-selftest axi-selftest mem-ref-selftest,$(TOP_TESTS)) \
  $(DIRECTED_TESTS) $(CASE_TESTS) $(RANDINIT_TESTS)
MACRO_LOGS := $(BUILD)/logs-macros
MACRO_SIM_FLAGS := +define+CEU_RAM_MACROS -f dv/macros/macros.f

.PHONY: all ci lint elab test test-one test-macros build-check synth synth-tops pnr gate-sim model formal formal-run formal-faults mutants clean results-clear summary rf-fault arb-fault

all: lint test elab

# Checks that CI must see a result of
CI_CHECKS = $(addprefix lint-verilator-,$(VARIANTS)) $(addprefix lint-slang-,$(VARIANTS)) \
  $(addprefix elab-,$(VARIANTS)) $(TESTS) formal-compact $(addprefix formal-,$(FORMAL_PROOFS)) \
  formal-mutants $(COVERAGE_CHECKS)

# CI: every check appends to one results file, then one closing count; a
# check that left no result, or a make that failed, counts as a failure
ci: results-clear
	@$(MAKE) --no-print-directory -k lint elab test-run mutants-run formal-run formal-mutants coverage-run || \
	  echo "FAIL make exit status $$?" >>$(RESULTS)
	@dv/bin/summary.sh $(RESULTS) $(CI_CHECKS)

results-clear:
	@mkdir -p $(LOGS)
	@rm -f $(RESULTS)

summary:
	dv/bin/summary.sh $(RESULTS)

# Lint: Verilator and slang on each shipped build
lint: $(addprefix lint-verilator-,$(VARIANTS)) $(addprefix lint-slang-,$(VARIANTS))

lint-verilator-%:
	@CHECK_KIND=tool $(RUN) lint-verilator-$* $(LOGS) \
	  verilator --lint-only -Wall --top-module $(TOP_$*) -f rtl/ceu_$*.f rtl/lint/verilator.vlt

lint-slang-%:
	@CHECK_KIND=tool $(RUN) lint-slang-$* $(LOGS) \
	  slang -Werror --top $(TOP_$*) -f rtl/ceu_$*.f

# Elaboration: the synthesis front end reads the whole design
elab: $(addprefix elab-,$(VARIANTS))

elab-%:
	@CHECK_KIND=tool $(RUN) elab-$* $(LOGS) \
	  $(ELAB) --top $(TOP_$*) -f rtl/ceu_$*.f

# Tests
test: results-clear
	@$(MAKE) --no-print-directory -k test-run || echo "FAIL make exit status $$?" >>$(RESULTS)
	@dv/bin/summary.sh $(RESULTS) $(TESTS)

# Its prerequisites follow the batches below
test-run:

test-one: results-clear test-$(TEST)

test-macros:
	@mkdir -p $(MACRO_LOGS)
	@rm -f $(MACRO_LOGS)/results.txt
	@$(MAKE) --no-print-directory -k LOGS=$(MACRO_LOGS) SIM="$(SIM)" \
	  SIM_FLAGS="$(SIM_FLAGS) $(MACRO_SIM_FLAGS)" $(addprefix test-,$(MACRO_TESTS)) || \
	  echo "FAIL make exit status $$?" >>$(MACRO_LOGS)/results.txt
	@dv/bin/summary.sh $(MACRO_LOGS)/results.txt $(MACRO_TESTS)

# Check that the design builds in the simulator, for mutants
build-check:
	$(SIM) --lint-only $(SIM_FLAGS) -f rtl/ceu_g.f --top $(TOP_g)
	$(SIM) --lint-only $(SIM_FLAGS) -f rtl/ceu_c.f --top $(TOP_c)

$(BUILD)/vec/.done: dv/fp/gen_fp_vectors.py
	@mkdir -p $(BUILD)/vec
	python3 dv/fp/gen_fp_vectors.py $(BUILD)/vec --seed fpu-corners
	@touch $@

test-unit-fpu-%: $(BUILD)/vec/.done
	@$(RUN) unit-fpu-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/fpu/tb_ceu_fpu.f --top tb --seed $(call seed,fpu-mix) \
	  -G VARIANT=$(if $(filter c,$*),1,0) +VEC_DIR=$(BUILD)/vec +SEED=$(call seed,fpu-mix)

test-unit-compact:
	@$(RUN) unit-compact $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/compact/tb.f --top tb_ceu_compact \
	  --seed $(call seed,compact-round-trip) +SEED=$(call seed,compact-round-trip)

test-unit-ipu:
	@$(RUN) unit-ipu $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/ipu/tb_ipu.f --top tb_ceu_ipu \
	  --seed $(call seed,ipu-mix) +SEED=$(call seed,ipu-mix)

$(BUILD)/sfu/vectors.txt: dv/fp/gen_sfu_vectors.py
	@mkdir -p $(BUILD)/sfu
	python3 dv/fp/gen_sfu_vectors.py $@ --seed sfu-sweep

test-unit-sfu: $(BUILD)/sfu/vectors.txt
	@$(RUN) unit-sfu $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/ipu/tb_sfu.f --top tb_ceu_sfu \
	  --seed $(call seed,sfu-sweep) +SEED=$(call seed,sfu-sweep) +VEC=$(BUILD)/sfu/vectors.txt

test-unit-lsu-alu: $(BUILD)/vec/.done
	@$(RUN) unit-lsu-alu $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/lsu_alu/tb_ceu_lsu_atom_alu.f --top tb_ceu_lsu_atom_alu \
	  --seed $(call seed,lsu-alu-mix) +SEED=$(call seed,lsu-alu-mix) +VEC_DIR=$(BUILD)/vec

# The engine and exclusive-pair tests name their mode, the random ones run
# with the engine idle
test-unit-lsu-axi-%:
	@$(RUN) unit-lsu-axi-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_lsu-axi) \
	  --seed $(call seed,lsu_axi_$(subst -,_,$*)) +SEED=$(call seed,lsu_axi_$(subst -,_,$*)) \
	  $(if $(filter engine-% excl-pair,$*),+MODE=$*)

test-unit-lsu-slm-%:
	@$(RUN) unit-lsu-slm-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_lsu-slm) \
	  --seed $(call seed,lsu_slm_$(subst -,_,$*)) +SEED=$(call seed,lsu_slm_$(subst -,_,$*))

test-unit-ram:
	@$(RUN) unit-ram $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/ram/tb_ceu_ram.f --top tb_ceu_ram \
	  --seed $(call seed,ram-mix) +SEED=$(call seed,ram-mix)

test-unit-ram-macros:
	@$(RUN) unit-ram-macros $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(MACRO_SIM_FLAGS) -f dv/unit/ram/tb_ceu_ram.f --top tb_ceu_ram \
	  --seed $(call seed,ram-mix) +SEED=$(call seed,ram-mix)

test-unit-regfile:
	@$(RUN) unit-regfile $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/ram/tb_ceu_regfile.f --top tb_ceu_regfile \
	  --seed $(call seed,regfile-mixed) +seed=regfile_mixed

test-unit-regfile-save:
	@$(RUN) unit-regfile-save $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/ram/tb_ceu_regfile.f --top tb_ceu_regfile \
	  --seed $(call seed,regfile-save) +seed=regfile_save +save

test-unit-regfile-save-hold:
	@$(RUN) unit-regfile-save-hold $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/ram/tb_ceu_regfile_hold.f --top tb_ceu_regfile_hold \
	  --seed $(call seed,regfile-save-hold) +seed=regfile_save_hold

# The preemption runs drive the state ports and the context stop
test-unit-simt-save-restore:
	@$(RUN) unit-simt-save-restore $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_simt) \
	  --seed $(call seed,simt_save_restore) +seed=simt_save_restore +save_restore

test-unit-scoreboard-preempt:
	@$(RUN) unit-scoreboard-preempt $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_scoreboard) \
	  --seed $(call seed,sb_preempt) +seed=sb_preempt +preempt

test-unit-simt-%:
	@$(RUN) unit-simt-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_simt) \
	  --seed $(call seed,simt_$(subst -,_,$*)) +seed=simt_$(subst -,_,$*)

test-unit-arbiter-%:
	@$(RUN) unit-arbiter-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_arbiter) \
	  --seed $(call seed,arb_$(subst -,_,$*)) +seed=arb_$(subst -,_,$*) +test=$(subst -,_,$*)

test-unit-ifetch-%:
	@$(RUN) unit-ifetch-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_ifetch) \
	  --seed $(call seed,ifetch_$(subst -,_,$*)) +seed=ifetch_$(subst -,_,$*)

test-unit-scoreboard-%:
	@$(RUN) unit-scoreboard-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_scoreboard) \
	  --seed $(call seed,sb_$(subst -,_,$*)) +seed=sb_$(subst -,_,$*)

# RTWRITEs of a context that stops, directed cases only
test-unit-msg-rtwrite-drain:
	@$(RUN) unit-msg-rtwrite-drain $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_msg) \
	  --seed $(call seed,msg_rtwrite_drain) +seed=msg_rtwrite_drain +rtwrite_drain

test-unit-msg-%:
	@$(RUN) unit-msg-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_msg) \
	  --seed $(call seed,msg_$(subst -,_,$*)) +seed=msg_$(subst -,_,$*)

test-unit-ctxsave-engine-%:
	@$(RUN) unit-ctxsave-engine-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_ctxsave-engine) \
	  --seed $(call seed,ctxsave_engine_$(subst -,_,$*)) \
	  +SEED=$(call seed,ctxsave_engine_$(subst -,_,$*)) +TEST=$(firstword $(subst -, ,$*))

test-unit-ctxsave-%:
	@$(RUN) unit-ctxsave-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(SIM_ARGS_ctxsave) \
	  --seed $(call seed,ctxsave_$(subst -,_,$*)) +SEED=$(call seed,ctxsave_$(subst -,_,$*)) \
	  +TEST=$(firstword $(subst -, ,$*))
# A 16-line landing buffer, so that a full buffer holds the reads back often
test-unit-ctxsave-restore-small-ring:
	@$(RUN) unit-ctxsave-restore-small-ring $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/ctxsave_restore/tb_ceu_ctxsave_restore.f \
	  --top tb_ceu_ctxsave_restore -G RingLines=16 --seed $(call seed,ctxsave-restore-small-ring) \
	  +SEED=$(call seed,ctxsave-restore-small-ring) +TEST=random

# The random runs from a random start state of the stream
test-unit-ctxsave-restore-randinit:
	@$(RUN) unit-ctxsave-restore-randinit $(LOGS) \
	  $(SIM) $(SIM_FLAGS) $(call SIM_RANDINIT,$(call seed,ctxsave-restore-randinit),ceu_ctxsave_restore) \
	  -f dv/unit/ctxsave_restore/tb_ceu_ctxsave_restore.f --top tb_ceu_ctxsave_restore \
	  --seed $(call seed,ctxsave-restore-randinit) +SEED=$(call seed,ctxsave-restore-randinit) +TEST=random

test-unit-ctxsave-restore-%:
	@$(RUN) unit-ctxsave-restore-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/ctxsave_restore/tb_ceu_ctxsave_restore.f \
	  --top tb_ceu_ctxsave_restore --seed $(call seed,ctxsave-restore-$*) \
	  +SEED=$(call seed,ctxsave-restore-$*) +TEST=$*

# Dispatch's preemption paths against a model of the save engine and the register file
test-unit-dispatch-%:
	@$(RUN) unit-dispatch-$* $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/dispatch/tb_ceu_dispatch.f --top tb \
	  --seed $(call seed,dispatch_$(subst -,_,$*)) +seed=dispatch_$(subst -,_,$*)

test-unit-lsu-front:
	@$(RUN) unit-lsu-front $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/lsu_front/tb_lsu_front.f --top tb \
	  --seed $(call seed,lsu-front-mixed) +seed=lsu_front_mixed

test-unit-opcoll-lsu:
	@$(RUN) unit-opcoll-lsu $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/lsu_front/tb_opcoll.f --top tb_ceu_opcoll_lsu \
	  --seed $(call seed,opcoll-lsu-mixed) +seed=opcoll_lsu_mixed

test-unit-opcoll-lsu-save:
	@$(RUN) unit-opcoll-lsu-save $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/lsu_front/tb_opcoll.f --top tb_ceu_opcoll_lsu \
	  --seed $(call seed,opcoll-lsu-save) +seed=opcoll_lsu_save +save

test-unit-issue-lsu:
	@$(RUN) unit-issue-lsu $(LOGS) \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/lsu_front/tb_issue.f --top tb_ceu_issue_lsu \
	  --seed $(call seed,issue-lsu-mixed) +seed=issue_lsu_mixed

# The load-store unit's file list can be replaced, for example by a stand-in
LSU_RTL_F ?= rtl/lsu/lsu.f
LSU_TB = $(SIM) $(SIM_FLAGS) $(SIM_ARGS_lsu)

$(addprefix test-unit-lsu-,$(LSU_CASES)): test-unit-lsu-%:
	@$(RUN) unit-lsu-$* $(LOGS) \
	  $(LSU_TB) --seed $(call seed,lsu-$*) +SEED=$(call seed,lsu-$*) +CASE=dv/tests/cases/lsu/$*.case

# The L1 at the size of its reduced layout, under random test a
L1_SMALL_SETS := 32
L1_SMALL_MISS_ENTRIES := 16
L1_SMALL_WRITE_ENTRIES := 8

test-unit-lsu-random-small:
	@$(RUN) unit-lsu-random-small $(LOGS) \
	  $(LSU_TB) -G L1Sets=$(L1_SMALL_SETS) -G L1MissEntries=$(L1_SMALL_MISS_ENTRIES) \
	  -G L1WriteEntries=$(L1_SMALL_WRITE_ENTRIES) \
	  --seed $(call seed,lsu-random-small) +SEED=$(call seed,lsu-random-small) +RANDOM=a

test-unit-lsu-random-%:
	@$(RUN) unit-lsu-random-$* $(LOGS) \
	  $(LSU_TB) --seed $(call seed,lsu-random-$*) +SEED=$(call seed,lsu-random-$*) +RANDOM=$*

test-unit-lsu-replace test-unit-lsu-drain-slm: test-unit-lsu-%:
	@$(RUN) unit-lsu-$* $(LOGS) \
	  $(LSU_TB) --seed $(call seed,lsu-$*) +SEED=$(call seed,lsu-$*) +DIRECTED=$*

# The scripts take the simulator from make, so that a batch can record their calls
SIM_ENV = SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)"

# Top-level tests, each on its own named seed

$(addprefix test-,$(filter-out %-c reset-mid drr-phases,$(TOP_TESTS))): test-%:
	@$(SIM_ENV) $(RUN) $* $(LOGS) dv/tests/run.sh $*

# Its seed is one of three named seeds tried, chosen because an arbiter that lost the share
# failed on it, where the seed of the test's own name passed all 32 runs
test-drr-phases:
	@$(SIM_ENV) $(RUN) drr-phases $(LOGS) dv/tests/run.sh --seed-name drr-phases-g drr-phases

test-reset-mid:
	@$(SIM_ENV) $(RUN) reset-mid $(LOGS) dv/tests/run.sh reset

test-reset-mid-c:
	@$(SIM_ENV) $(RUN) reset-mid-c $(LOGS) dv/tests/run.sh --variant c --seed-name reset-mid-c reset

$(addprefix test-,$(filter-out mem-random-% benchmark-ctx-% drr-phases-% reset-mid-c,$(filter %-c,$(TOP_TESTS)))): test-%-c:
	@$(SIM_ENV) $(RUN) $*-c $(LOGS) dv/tests/run.sh --variant c $*

# Give the C runs of the random memory, split benchmark and start phase tests seeds of their own
$(addprefix test-,$(filter mem-random-%-c benchmark-ctx-%-c drr-phases-c,$(TOP_TESTS))): test-%-c:
	@$(SIM_ENV) $(RUN) $*-c $(LOGS) dv/tests/run.sh --variant c --seed-name $*-c $*

$(addprefix test-,$(CASE_TESTS)): test-case-%:
	@$(SIM_ENV) $(RUN) case-$* $(LOGS) dv/tests/run.sh case:dv/tests/cases/$*.s

# A batch writes the directed sources once and sets DIRECTED_PREPARED
DIRECTED_PREPARED ?= 0

$(addprefix test-,$(DIRECTED_TESTS)): test-%:
	@$(SIM_ENV) SIMULATORS=sim BUILD=$(BUILD)/dv2 DIRECTED_PREPARED=$(DIRECTED_PREPARED) \
	  $(RUN) $* $(LOGS) dv/tests/directed/run.sh $*

test-done-mon-selftest:
	@$(RUN) done-mon-selftest $(LOGS) $(SIM) $(SIM_FLAGS) +incdir+rtl/include +incdir+dv/model \
	  +incdir+dv/tb +incdir+dv/asm +incdir+dv/tests dv/model/ceu_model_pkg.sv dv/tb/ceu_tb_if.sv \
	  dv/tb/ceu_tb_pkg.sv dv/tb/ceu_done_mon.sv dv/tests/directed/ceu_dir_preempt_mon_selftest.sv \
	  --top ceu_done_mon_selftest

$(addprefix test-,$(DIRECTED_C_TESTS)): test-%-c:
	@$(SIM_ENV) SIMULATORS=sim VARIANT=c BUILD=$(BUILD)/dv2 \
	  $(RUN) $*-c $(LOGS) dv/tests/directed/run.sh $*

test-rand-arith-randinit test-rand-ctrl-randinit: test-%-randinit:
	@SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS) $(call SIM_RANDINIT,$(call seed,$*-randinit),ceu_core)" \
	  $(RUN) $*-randinit $(LOGS) dv/tests/run.sh --seed-name $*-randinit $*

test-reset-randinit:
	@SIMULATORS=sim BUILD=$(BUILD)/dv2-randinit SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS) $(call SIM_RANDINIT,$(call seed,reset-randinit),ceu_core)" \
	  $(RUN) reset-randinit $(LOGS) dv/tests/directed/run.sh reset

# Batches: under make test, the tests of one build share one compile as the
# rows of a batch, and each build is cut into BATCH_SPLIT_* batches that make
# runs side by side. A test run by name (test-NAME, test-one, the mutants,
# test-macros) compiles for itself. Each test's call is recorded by running
# its own recipe, and a call that does not match its batch's build fails.
BATCH_DIR := $(CURDIR)/$(BUILD)/batch
BATCH_BUILDS := tb-g directed-g tb-c simt arbiter scoreboard msg lsu-axi lsu-slm lsu ctxsave ctxsave-engine

SIM_ARGS_tb-g := -f dv/tb/tb.f -f rtl/ceu_g.f --top tb
SIM_ARGS_tb-c := -f dv/tb/tb.f -f rtl/ceu_c.f --top tb +define+CEU_TB_C
SIM_ARGS_directed-g = -f $(BUILD)/dv2/g/files.f --top tb
SIM_ARGS_simt := -f dv/unit/simt/tb_ceu_simt.f --top tb
SIM_ARGS_arbiter := -f dv/unit/arbiter/tb_ceu_arbiter.f --top tb
SIM_ARGS_scoreboard := -f dv/unit/scoreboard/tb_ceu_scoreboard.f --top tb
SIM_ARGS_ifetch := -f dv/unit/ifetch/tb_ceu_ifetch.f --top tb
SIM_ARGS_msg := -f dv/unit/msg/tb_ceu_msg.f --top tb
SIM_ARGS_lsu-axi := -f dv/unit/lsu_axi/tb_ceu_lsu_axi.f --top tb_ceu_lsu_axi
SIM_ARGS_lsu-slm := -f dv/unit/lsu_slm/tb_ceu_lsu_slm.f --top tb_ceu_lsu_slm
SIM_ARGS_lsu = -f $(LSU_RTL_F) -f dv/unit/lsu/tb_ceu_lsu.f --top tb
SIM_ARGS_ctxsave := -f dv/unit/ctxsave/tb_ceu_ctxsave_save.f --top tb_ceu_ctxsave_save
SIM_ARGS_ctxsave-engine := -f dv/unit/ctxsave/tb_ceu_ctxsave.f --top tb_ceu_ctxsave

BATCH_TESTS_tb-g := $(filter-out %-c fp-selftest asm-selftest axi-selftest mem-ref-selftest,$(TOP_TESTS)) \
  $(CASE_TESTS)
BATCH_TESTS_tb-c := $(filter %-c,$(TOP_TESTS))
BATCH_TESTS_directed-g := $(DIRECTED_TESTS)
BATCH_TESTS_simt := $(filter unit-simt-%,$(UNIT_TESTS))
BATCH_TESTS_arbiter := $(filter unit-arbiter-%,$(UNIT_TESTS))
BATCH_TESTS_scoreboard := $(filter unit-scoreboard-%,$(UNIT_TESTS))
BATCH_TESTS_msg := $(filter unit-msg-%,$(UNIT_TESTS))
BATCH_TESTS_lsu-axi := $(filter unit-lsu-axi-%,$(UNIT_TESTS))
BATCH_TESTS_lsu-slm := $(filter unit-lsu-slm-%,$(UNIT_TESTS))
BATCH_TESTS_lsu := $(filter-out unit-lsu-random-small,$(LSU_UNIT_TESTS))
BATCH_TESTS_ctxsave := $(CTXSAVE_UNIT_TESTS)
BATCH_TESTS_ctxsave-engine := $(CTXSAVE_ENGINE_TESTS)

BATCH_SPLIT_tb-g := 1 2 3 4 5 6 7 8
BATCH_SPLIT_tb-c := 1 2 3
BATCH_SPLIT_directed-g := 1 2 3
BATCH_SPLIT_lsu := 1 2
$(foreach build,simt arbiter scoreboard msg lsu-axi lsu-slm ctxsave ctxsave-engine,$(eval BATCH_SPLIT_$(build) := 1))

# Seconds a row may take, as the scripts give their tests
BATCH_TIMEOUT := $(or $(TEST_TIMEOUT),1800)
BATCH_TIMEOUT_directed-g := 900

# Test $(1) of every $(2) in list $(3), dealt round the batches in order
batch_part = $(shell printf '%s\n' $(3) | awk 'NR % $(2) == $(1) % $(2)')

BATCH_CHUNKS := $(foreach build,$(BATCH_BUILDS),$(addprefix batch-$(build).,$(BATCH_SPLIT_$(build))))
BATCHED_TESTS := $(foreach build,$(BATCH_BUILDS),$(BATCH_TESTS_$(build)))
$(foreach build,$(BATCH_BUILDS),$(foreach part,$(BATCH_SPLIT_$(build)),\
  $(eval BATCH_BUILD_$(build).$(part) := $(build))\
  $(eval BATCH_LIST_$(build).$(part) := $(call batch_part,$(part),$(words $(BATCH_SPLIT_$(build))),$(BATCH_TESTS_$(build))))))

.PHONY: $(BATCH_CHUNKS) batch-prepare-directed

$(BATCH_CHUNKS): batch-%:
	@rm -rf $(BATCH_DIR)/$*
	@mkdir -p $(BATCH_DIR)/$* $(LOGS)
	-@SIM_ROW_DIR=$(BATCH_DIR)/$* $(MAKE) --no-print-directory -k RUN=$(SIM_ROW) SIM="$(SIM_ROW) --sim" \
	  DIRECTED_PREPARED=1 $(addprefix test-,$(BATCH_LIST_$*)) >$(BATCH_DIR)/$*/record.log 2>&1
	@SIM_BATCH="$(SIM_BATCH)" $(SIM_BATCH_RUN) $(BATCH_DIR)/$* $(LOGS) $(RUN) \
	  $(or $(BATCH_TIMEOUT_$(BATCH_BUILD_$*)),$(BATCH_TIMEOUT)) "$(BATCH_LIST_$*)" \
	  $(SIM_FLAGS) $(SIM_ARGS_$(BATCH_BUILD_$*))

# The batches go first, because they hold the longest tests
test-run: $(BATCH_CHUNKS) $(addprefix test-,$(filter-out $(BATCHED_TESTS),$(TESTS)))

# The directed sources are written once, before their batches record any
# test; a failure leaves no sources, so every directed test fails
$(filter batch-directed-g.%,$(BATCH_CHUNKS)): batch-prepare-directed

batch-prepare-directed:
	@mkdir -p $(LOGS)
	@rm -rf $(BUILD)/dv2/g
	-@BUILD=$(BUILD)/dv2 VARIANT=g SIMULATORS=none dv/tests/directed/run.sh \
	  >$(LOGS)/batch-prepare-directed.log 2>&1 || tail -n 5 $(LOGS)/batch-prepare-directed.log

# The register-file write check must catch a writeback that enables every channel
rf-fault:
	dv/bin/rf_fault.sh smoke

# The arbiter checker must catch a round-robin order that starts one context
# after the holder of the turn
arb-fault:
	dv/bin/arb_fault.sh drr

# Coverage: each variant built once under Verilator with line, branch and
# covergroup coverage, the tests of dv/cov/run.sh run on it, then the figures
# and the bins of the test plan checked
COV_DIR := $(BUILD)/cov
COVERAGE_CHECKS := coverage-tests coverage-code coverage-bins

.PHONY: coverage coverage-run

coverage: results-clear coverage-run
	@dv/bin/summary.sh $(RESULTS) $(COVERAGE_CHECKS)

# The coverage run holds the preemption tests too, which took it past the
# default limit of half an hour on three loaded cores
coverage-run:
	@TEST_TIMEOUT=3600 $(RUN) coverage-tests $(LOGS) dv/cov/run.sh $(COV_DIR)
	@$(RUN) coverage-code $(LOGS) python3 dv/cov/check_code.py $(COV_DIR)/merged.dat \
	  --exclusions dv/cov/exclusions.txt --missed $(COV_DIR)/missed.txt
	@$(RUN) coverage-bins $(LOGS) python3 dv/cov/check_bins.py $(COV_DIR)/merged.dat \
	  --plan doc/test_plan.rst

# Formal proofs, and the planted faults that each proof must catch
FORMAL_PROOFS := arbiter share lsu-miss lsu-ret lsu-wtab ctxsave

formal: results-clear formal-run formal-mutants
	@dv/bin/summary.sh $(RESULTS)

formal-run: formal-compact $(addprefix formal-,$(FORMAL_PROOFS))

formal-compact:
	@CHECK_KIND=tool $(RUN) formal-compact $(LOGS) formal/compact/run.sh

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@CHECK_KIND=tool $(RUN) formal-$* $(LOGS) formal/$(subst -,_,$*)/run.sh

formal-faults: results-clear
	@$(MAKE) --no-print-directory -k $(addprefix formal-fault-,$(FORMAL_PROOFS))
	@dv/bin/summary.sh $(RESULTS)

$(addprefix formal-fault-,$(FORMAL_PROOFS)): formal-fault-%:
	@CHECK_KIND=tool $(RUN) formal-fault-$* $(LOGS) formal/$(subst -,_,$*)/run.sh --fault

# Synthesis of every unit and of both tops
SYNTH_UNITS := dispatch ifetch decode scoreboard arbiter arbiter_share simt issue opcoll regfile wb ipu sfu \
  ctrl lsu msg ctxsave
LSU_PARTS := agu coal l1 axi slm ret
SYNTH_UNIT_BLOCKS := $(addprefix ceu_,$(SYNTH_UNITS)) $(addprefix ceu_lsu_,$(LSU_PARTS)) \
  ceu_fpu_g ceu_fpu_c ceu_fpu_lane ceu_fpu_dp
SYNTH_TOPS := ceu_g_top ceu_c_top
SYNTH_LIST_ceu_g_top := rtl/ceu_g.f
SYNTH_LIST_ceu_c_top := rtl/ceu_c.f

# The tops are built from the netlists of their units, each synthesized on
# its own with the parameters of its instance, and the stitched netlist is
# timed as a whole. The assembly levels hold instances and wires only, so
# every module they place is a unit. SYNTH_TOP_FLOW=flat synthesizes each top
# in one run instead (synth-flat-ceu_g_top, synth-flat-ceu_c_top).
SYNTH_TOP_UNITS := ceu_ctrl ceu_dispatch ceu_ifetch ceu_decode ceu_scoreboard ceu_arbiter \
  ceu_arbiter_share ceu_issue ceu_simt ceu_opcoll ceu_regfile ceu_fpu ceu_ipu ceu_wb \
  ceu_lsu_agu ceu_lsu_coal ceu_lsu_l1 ceu_lsu_axi ceu_lsu_slm ceu_lsu_ret ceu_msg ceu_ctxsave
SYNTH_TOP_FLOW ?= stitched
SYNTH_TOP_NAME = $(if $(filter flat,$(SYNTH_TOP_FLOW)),flat-$(1),$(1))

# Units of the tops as the assembly runs last found them
-include $(wildcard $(BUILD)/syn/*/boxes.mk)
SYNTH_PARAM_BOXES := $(sort $(foreach top,$(SYNTH_TOPS),$(SYNTH_PARAM_BOXES_$(top))))
SYNTH_ALL_BOXES := $(sort $(foreach top,$(SYNTH_TOPS),$(SYNTH_BOXES_$(top))))

# The operand collector is laid out whole, because cutting it into its
# collector unit, bank scheduler, pipe feed and compaction instances leaves
# no register between them. The targets of those parts (the bank scheduler
# with all ten units) stay for the comparison in the known issues.
OPCOLL_SCHED_UNITS := 10

# The whole design is past 40,000 cells, so it is laid out unit by unit. The
# load-store unit alone is past 300,000, so its parts are laid out one by one,
# the L1 whole. The L1 at a reduced size (ceu_lsu_l1_small) and its arrays
# alone (ceu_lsu_l1_array) have targets of their own outside make pnr. The
# FPU of each variant is laid out whole. Its FP32 lane (ceu_fpu_lane) and
# FP64 datapath (ceu_fpu_dp) keep targets of their own outside make pnr.
PNR_BLOCKS := $(addprefix ceu_,$(filter-out lsu,$(SYNTH_UNITS))) \
  $(addprefix ceu_lsu_,$(LSU_PARTS)) \
  ceu_fpu_g ceu_fpu_c

# Gate-level tests of the synthesized tops, one per variant
GATE_TESTS := g c

# Units first, under one make so that a unit that both tops share runs once,
# then each stitched top alone, because each takes several gigabytes
synth:
	@mkdir -p $(BUILD)/syn
	@rm -f $(BUILD)/syn/summary.txt
ifeq ($(SYNTH_TOP_FLOW),flat)
	-@$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_UNIT_BLOCKS)) $(addprefix synth-flat-,$(SYNTH_TOPS))
else
	-@$(MAKE) --no-print-directory -k $(addprefix synth-shell-,$(SYNTH_TOPS))
	-@$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_UNIT_BLOCKS)) synth-boxes-all
	-@$(MAKE) --no-print-directory synth-stitch-ceu_g_top
	-@$(MAKE) --no-print-directory synth-stitch-ceu_c_top
endif
	@cat $(BUILD)/syn/summary.txt; ! grep -q '^FAIL' $(BUILD)/syn/summary.txt

# Both tops for the gate-level tests, with their units' netlists in place:
# every box under one make, because two makes that build the boxes of both
# tops at once run a shared unit twice in one folder, then each top alone
synth-tops:
ifeq ($(SYNTH_TOP_FLOW),flat)
	-@$(MAKE) --no-print-directory synth-flat-ceu_g_top
	-@$(MAKE) --no-print-directory synth-flat-ceu_c_top
else
	-@$(MAKE) --no-print-directory -k $(addprefix synth-shell-,$(SYNTH_TOPS))
	-@$(MAKE) --no-print-directory -k synth-boxes-all
	-@$(MAKE) --no-print-directory synth-stitch-ceu_g_top
	-@$(MAKE) --no-print-directory synth-stitch-ceu_c_top
endif

# A top stitched from its units
$(addprefix synth-,$(SYNTH_TOPS)): synth-%:
	@mkdir -p $(BUILD)/syn
	@$(MAKE) --no-print-directory synth-shell-$*
	-@$(MAKE) --no-print-directory -k synth-boxes-$*
	@$(MAKE) --no-print-directory synth-stitch-$*

$(addprefix synth-shell-,$(SYNTH_TOPS)): synth-shell-%:
	$(call synth_shell,$*,$(SYNTH_LIST_$*))

$(addprefix synth-stitch-,$(SYNTH_TOPS)): synth-stitch-%:
	$(call synth_stitch,$*)

$(foreach top,$(SYNTH_TOPS),$(eval synth-boxes-$(top): $(addprefix synth-,$(SYNTH_BOXES_$(top)))))
synth-boxes-all: $(addprefix synth-,$(SYNTH_ALL_BOXES))

$(addprefix synth-boxes-,$(SYNTH_TOPS) all):
	@:

# Units whose instance gives parameters; the others take the rule of their
# block. Such a box is timed as a part of its stitched top, so its own line
# is printed for information and does not decide. The load-store issue box
# misses its own estimate on the path from iss_ready to port_ready, which
# the port budgets leave no time for and which meets in the tops.
ifneq ($(SYNTH_PARAM_BOXES),)
$(addprefix synth-,$(SYNTH_PARAM_BOXES)): synth-%:
	$(call synth_run,$*,$(SYNTH_BOX_MODULE_$*),$(SYNTH_BOX_PARAMS_$*) -module $* -reset rst_n -f $(SYNTH_BOX_LIST_$*),box)
endif

# A top in one run
$(addprefix synth-flat-,$(SYNTH_TOPS)): synth-flat-%:
	$(call synth_run,flat-$*,$*,-reset rst_n -f $(SYNTH_LIST_$*),ideal)

synth-ceu_fpu_g:
	$(call synth_run,ceu_fpu_g,ceu_fpu,-G VARIANT=0 -f rtl/ceu_g.f)

synth-ceu_fpu_c:
	$(call synth_run,ceu_fpu_c,ceu_fpu,-G VARIANT=1 -f rtl/ceu_c.f)

synth-ceu_fpu_lane:
	$(call synth_run,ceu_fpu_lane,ceu_fpu_lane,-f rtl/ceu_g.f)

synth-ceu_fpu_dp:
	$(call synth_run,ceu_fpu_dp,ceu_fpu_dp,-f rtl/ceu_c.f)

# The L1 keeps the stages of its synthesis, which guide the equivalence proof
# of its routed netlist
synth-ceu_lsu_l1:
	$(call synth_run,ceu_lsu_l1,ceu_lsu_l1,-reset rst_n -stages -f rtl/ceu_g.f)

synth-ceu_opcoll_bank_sched:
	$(call synth_run,ceu_opcoll_bank_sched,ceu_opcoll_bank_sched,-G UNITS=$(OPCOLL_SCHED_UNITS) -reset rst_n -f rtl/ceu_g.f)

# The whole L1 at a reduced size, with the sizes of its random test
L1_SMALL_PARAMS = -G SETS=$(L1_SMALL_SETS) -G MISS_ENTRIES=$(L1_SMALL_MISS_ENTRIES) \
  -G WRITE_ENTRIES=$(L1_SMALL_WRITE_ENTRIES)

# Its synthesis stages guide the equivalence proof of its routed netlist
synth-ceu_lsu_l1_small:
	$(call synth_run,ceu_lsu_l1_small,ceu_lsu_l1,$(L1_SMALL_PARAMS) -reset rst_n -stages -f rtl/ceu_g.f)

# The compaction instances have neither clock nor reset
synth-ceu_compact_sched synth-ceu_compact_swz: synth-%:
	$(call synth_run,$*,$*,-f rtl/ceu_g.f)

synth-%:
	$(call synth_run,$*,$*,-reset rst_n -f rtl/ceu_g.f)

# Layout of every block, then the equivalence of each routed netlist and the
# gate-level tests; every block must leave a PASS line of each kind
pnr:
	@mkdir -p $(BUILD)/pnr
	@rm -f $(BUILD)/pnr/summary.txt
	-@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_BLOCKS))
	-@$(MAKE) --no-print-directory -k $(addprefix equiv-,$(PNR_BLOCKS))
	-@$(MAKE) --no-print-directory synth-tops
	-@$(MAKE) --no-print-directory -k gate-sim
	@echo "pnr: summary"; cat $(BUILD)/pnr/summary.txt
	@missing=0; for block in $(PNR_BLOCKS); do \
	  grep -q "^PASS $$block:" $(BUILD)/pnr/summary.txt || { echo "pnr: $$block has no passing layout"; missing=1; }; \
	  grep -q "^PASS $$block equivalence" $(BUILD)/pnr/summary.txt || { echo "pnr: $$block has no passing equivalence"; missing=1; }; \
	done; \
	for top in $(GATE_TESTS); do \
	  grep -q "^PASS gate-$$top" $(BUILD)/pnr/summary.txt || { echo "pnr: gate-$$top did not pass"; missing=1; }; \
	done; \
	test $$missing = 0 && ! grep -q '^FAIL' $(BUILD)/pnr/summary.txt

pnr-ceu_fpu_lane: synth-ceu_fpu_lane
	$(call pnr_run,ceu_fpu_lane,ceu_fpu_lane)

pnr-ceu_fpu_dp: synth-ceu_fpu_dp
	$(call pnr_run,ceu_fpu_dp,ceu_fpu_dp)

pnr-ceu_lsu_l1_small: synth-ceu_lsu_l1_small
	$(call pnr_run,ceu_lsu_l1_small,ceu_lsu_l1)

pnr-ceu_fpu_%: synth-ceu_fpu_%
	$(call pnr_run,ceu_fpu_$*,ceu_fpu)

pnr-%: synth-%
	$(call pnr_run,$*,$*)

equiv-ceu_fpu_g:
	$(call equiv_run,ceu_fpu_g,ceu_fpu,-G VARIANT=0 -f rtl/ceu_g.f)

equiv-ceu_fpu_c:
	$(call equiv_run,ceu_fpu_c,ceu_fpu,-G VARIANT=1 -f rtl/ceu_c.f)

# The compaction instances have no clock for the equivalence checker to name
equiv-ceu_compact_sched equiv-ceu_compact_swz: export EQUIV_CLOCKS :=

equiv-ceu_opcoll_bank_sched:
	$(call equiv_run,ceu_opcoll_bank_sched,ceu_opcoll_bank_sched,-G UNITS=$(OPCOLL_SCHED_UNITS) -f rtl/ceu_g.f)

equiv-ceu_fpu_lane:
	$(call equiv_run,ceu_fpu_lane,ceu_fpu_lane,-f rtl/ceu_g.f)

equiv-ceu_fpu_dp:
	$(call equiv_run,ceu_fpu_dp,ceu_fpu_dp,-f rtl/ceu_c.f)

# The L1's units register its reset, so the proof starts from a reset of
# two cycles. Without the stages of its synthesis the proof of the full-size
# L1 gave no answer within 30 minutes, so the stages guide both proofs and
# the full-size one has an hour.
equiv-ceu_lsu_l1 equiv-ceu_lsu_l1_small: export EQUIV_RESET := rst_n
equiv-ceu_lsu_l1 equiv-ceu_lsu_l1_small: export EQUIV_RESET_CYCLES := 2
equiv-ceu_lsu_l1: export EQUIV_HINTS := $(CURDIR)/$(BUILD)/syn/ceu_lsu_l1/stages
equiv-ceu_lsu_l1: export EQUIV_WALL_S := 3600

equiv-ceu_lsu_l1_small: export EQUIV_HINTS := $(CURDIR)/$(BUILD)/syn/ceu_lsu_l1_small/stages
equiv-ceu_lsu_l1_small:
	$(call equiv_run,ceu_lsu_l1_small,ceu_lsu_l1,$(L1_SMALL_PARAMS) -f rtl/ceu_g.f)

equiv-%:
	$(call equiv_run,$*,$*,-f rtl/ceu_g.f)

# Gate-level test of each synthesized top, with the kit's cell models and the
# project's macro models, started from unknown state. It runs on the netlist
# that make synth builds for the top.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_NETLIST = $(BUILD)/syn/$(call SYNTH_TOP_NAME,$(1))/$(call SYNTH_TOP_NAME,$(1)).v

gate-sim: $(addprefix gate-sim-,$(GATE_TESTS))

gate-sim-%:
	@mkdir -p $(BUILD)/gate $(BUILD)/pnr
	@test -f $(call GATE_NETLIST,$(TOP_$*)) || \
	  { echo "FAIL gate-$*: no netlist of $(TOP_$*), run make synth-$(call SYNTH_TOP_NAME,$(TOP_$*))" | tee -a $(PNR_SUMMARY); exit 1; }
	@echo "gate: $(call GATE_NETLIST,$(TOP_$*)) in the simulator"
	@if $(SIM) $(SIM_FLAGS) $(SIM_GATE_FLAGS) -f dv/gate/gate_tb.f $(if $(filter c,$*),+define+CEU_TB_C) \
	  -f dv/macros/macros.f $(GATE_CELLS) $(call GATE_NETLIST,$(TOP_$*)) \
	  --top tb_gate --seed $(call seed,gate-smoke) > $(BUILD)/gate/$*.log 2>&1; then \
	  echo "PASS gate-$*: $$(grep -h '^gate: [0-9]* passed' $(BUILD)/gate/$*.log)" | tee -a $(PNR_SUMMARY); \
	else \
	  grep -h -E '^(ERROR|FATAL|gate:)' $(BUILD)/gate/$*.log | tail -8; \
	  echo "FAIL gate-$*: see $(BUILD)/gate/$*.log" | tee -a $(PNR_SUMMARY); exit 1; \
	fi

# Each proof has its own time limit, so the whole set gets a longer one
formal-mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) TEST_TIMEOUT=3600 CHECK_KIND=tool $(RUN) formal-mutants $(LOGS) \
	  formal/mutants/run.sh $(BUILD)/formal/mutants

# Protocol models, outside CI
model:
	$(MAKE) -C model

# Mutants of the units whose own tests pass, each row in its own copy
MUTANT_JOBS ?= 2

mutants: results-clear mutants-run
	@dv/bin/summary.sh $(RESULTS)

mutants-run:
	@MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(LOGS)/mutants.txt
	@awk 'FILENAME == ARGV[1] { known[$$1] = 1; next } \
	  { name = "mutant-" $$2; ok = ($$1 == "KILLED" || $$1 == "WAIVED" || $$1 == "PROVED"); \
	    print (ok ? "PASS" : ((name in known) ? "XFAIL" : "FAIL")), name, $$3, $$1 }' \
	  dv/known_failures.txt $(LOGS)/mutants.txt >>$(RESULTS)

clean:
	rm -rf $(BUILD)
