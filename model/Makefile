# LSU protocol models

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD := $(ROOT)/build/model
RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
TIME_LIMIT ?= 300

MSG := $(ROOT)/model/lsu_msg.m
PIPE := $(ROOT)/model/lsu_pipe.m

set = -e 's/^  $(1) : [a-z0-9]*;/  $(1) : $(2);/'

# Build one configuration of a model: name, model, constant edits, deadlock
# mode, checker threads
define build_config
	@mkdir -p $(BUILD)
	@sed $(3) $(2) > $(BUILD)/$(1).m
	@$(RUMUR) --quiet --threads $(5) --deadlock-detection $(4) \
	  --output $(BUILD)/$(1).c $(BUILD)/$(1).m
	@$(CC) -O2 -mcx16 -o $(BUILD)/$(1) $(BUILD)/$(1).c -lpthread
endef

# Run a configuration that must find no error: name, model, edits, deadlock mode
define expect_pass
	$(call build_config,$(1),$(2),$(3),$(4),$(THREADS))
	@echo "model $(1): running"
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $(BUILD)/$(1) > $(BUILD)/$(1).log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(BUILD)/$(1).log | tail -1); \
	if [ $$rc -eq 124 ]; then echo "model $(1): FAIL, not finished in $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$(1).log; then \
	  echo "model $(1): FAIL, see $(BUILD)/$(1).log"; \
	  grep -A2 'error trace for' $(BUILD)/$(1).log | tail -1; exit 1; fi; \
	echo "model $(1): pass, $$states, $$secs s"
endef

# Run a configuration with a rule removed, which must find the named error.
# Edits that leave the source unchanged are refused, so a renamed constant
# cannot quietly run the full model instead. One checker thread keeps the
# search order, and so the first error found, the same from run to run.
define expect_fail
	$(call build_config,$(1),$(2),$(3),$(4),1)
	@if cmp -s $(2) $(BUILD)/$(1).m; then \
	  echo "model $(1): FAIL, the constant edits changed nothing"; exit 1; fi
	@echo "model $(1): running, expected to fail"
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $(BUILD)/$(1) > $(BUILD)/$(1).log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then echo "model $(1): FAIL, not finished in $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$rc -eq 0 ]; then echo "model $(1): FAIL, no counterexample found"; exit 1; fi; \
	if ! grep -A2 'error trace for' $(BUILD)/$(1).log | grep -q '$(5)'; then \
	  echo "model $(1): FAIL, expected \"$(5)\""; \
	  grep -A2 'error trace for' $(BUILD)/$(1).log | tail -1; exit 1; fi; \
	echo "model $(1): counterexample found as expected ($(5)), $$secs s"
endef

.PHONY: all msg pipe counterexamples msg-counterexamples pipe-counterexamples clean

all: msg pipe counterexamples

# Full models, one run per environment event (kill or rewrite)
msg:
	$(call expect_pass,lsu_msg_kill,$(MSG),$(call set,EVENT,1),stuck)
	$(call expect_pass,lsu_msg_rewrite,$(MSG),$(call set,EVENT,2),stuck)

pipe:
	$(call expect_pass,lsu_pipe_kill,$(PIPE),$(call set,EVENT,1),off)
	$(call expect_pass,lsu_pipe_rewrite,$(PIPE),$(call set,EVENT,2),off)

counterexamples: msg-counterexamples pipe-counterexamples

msg-counterexamples:
	$(call expect_fail,msg_case_a,$(MSG),$(call set,FIX_A,false),stuck,load returned the value of a younger write)
	$(call expect_fail,msg_case_b,$(MSG),$(call set,FIX_B,false),stuck,writes of a warp reached memory out of program order)
	$(call expect_fail,msg_case_c,$(MSG),$(call set,FIX_C,false) $(call set,EVENT,2),stuck,L1 line differs from memory)
	$(call expect_fail,msg_case_d,$(MSG),$(call set,FIX_D,false),stuck,load missed an earlier write)
	$(call expect_fail,msg_r5_burst,$(MSG),$(call set,REVIEWED_R5_BURST,false),stuck,L1 line differs from memory)
	$(call expect_fail,msg_r5_atomic,$(MSG),$(call set,REVIEWED_R5_ATOMIC,false),stuck,L1 line differs from memory)
	$(call expect_fail,msg_r4_no_monitor,$(MSG),$(call set,REVIEWED_R4,false) $(call set,SLAVE_FORCE,2),stuck,L1 line differs from memory)
	$(call expect_fail,msg_r4_read_error,$(MSG),$(call set,REVIEWED_R4,false) $(call set,SLAVE_FORCE,3),stuck,atomic did not end within the retry limit)
	$(call expect_fail,msg_r4_write_error,$(MSG),$(call set,REVIEWED_R4,false) $(call set,SLAVE_FORCE,4),stuck,atomic did not end within the retry limit)
	$(call expect_fail,msg_r4_no_limit,$(MSG),$(call set,ENFORCE_LIMIT,false) $(call set,SLAVE_FORCE,1),stuck,atomic did not end within the retry limit)

pipe-counterexamples:
	$(call expect_fail,pipe_case_a,$(PIPE),$(call set,FIX_A,false),off,load returned the value of a younger write)
	$(call expect_fail,pipe_case_b,$(PIPE),$(call set,FIX_B,false),off,writes of a warp reached memory out of program order)
	$(call expect_fail,pipe_case_c,$(PIPE),$(call set,FIX_C,false) $(call set,EVENT,2),off,L1 line differs from memory)
	$(call expect_fail,pipe_case_d,$(PIPE),$(call set,FIX_D,false),off,load missed an earlier write)
	$(call expect_fail,pipe_fill_race_load,$(PIPE),$(call set,PIPE_REPLAY,false),off,load waits on a miss entry that has no read for it)
	$(call expect_fail,pipe_fill_race_write,$(PIPE),$(call set,PIPE_REPLAY_WRITES,false),off,L1 line differs from memory)
	$(call expect_fail,pipe_fill_race_tag,$(PIPE),$(call set,PIPE_REPLAY_TAG,false),off,L1 line differs from memory)
	$(call expect_fail,pipe_replay_order,$(PIPE),$(call set,PIPE_SQUASH,false),off,warp requests out of program order)
	$(call expect_fail,pipe_fill_stage_mark,$(PIPE),$(call set,FILL_STAGE_MARK,false),off,L1 line differs from memory)
	$(call expect_fail,pipe_r5_burst,$(PIPE),$(call set,REVIEWED_R5_BURST,false),off,L1 line differs from memory)
	$(call expect_fail,pipe_r5_atomic,$(PIPE),$(call set,REVIEWED_R5_ATOMIC,false),off,L1 line differs from memory)
	$(call expect_fail,pipe_r4_no_monitor,$(PIPE),$(call set,REVIEWED_R4,false) $(call set,SLAVE_FORCE,2),off,L1 line differs from memory)
	$(call expect_fail,pipe_r4_read_error,$(PIPE),$(call set,REVIEWED_R4,false) $(call set,SLAVE_FORCE,3),off,atomic did not end within the retry limit)
	$(call expect_fail,pipe_r4_write_error,$(PIPE),$(call set,REVIEWED_R4,false) $(call set,SLAVE_FORCE,4),off,atomic did not end within the retry limit)
	$(call expect_fail,pipe_r4_no_limit,$(PIPE),$(call set,ENFORCE_LIMIT,false) $(call set,SLAVE_FORCE,1),off,atomic did not end within the retry limit)

clean:
	rm -rf $(BUILD)
