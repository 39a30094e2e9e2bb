# Protocol models

SHELL := /bin/bash
RUMUR ?= rumur
CC ?= gcc
MODEL_CFLAGS = -O2 -mcx16 -pthread
OUT ?= ../build/model
LIMIT ?= 300

# Message model configurations, each a list of NAME=VALUE constant overrides
MSG_CONFIGS = window atomic credits join sync final
window_SET  = NREQ=1 NWALK=1 NWRITE=2 NSNOOP=2 STALL_HI=0 A_LO=1
atomic_SET  = NREQ=2 NWALK=2 NWRITE=1 NSNOOP=1 WC_REPLACE=false STALL_HI=0 A_HI=0 \
  AMO_ISSUE_WAIT=false
credits_SET = NREQ=2 NWALK=1 NWRITE=1 NSNOOP=1 WC_REPLACE=false A_LO=1
join_SET    = NREQ=3 NWALK=2 NWRITE=0 NINVAL=0 WC_REPLACE=false STALL_HI=0 A_LO=1 \
  WRITE_HI=1 AMO_ISSUE_WAIT=false
sync_SET    = NREQ=2 NWALK=2 NWRITE=0 NID=1 WC_REPLACE=false STALL_HI=0 A_HI=0
final_SET   = NREQ=2 NWALK=2 NWRITE=1 NSNOOP=1 NINVAL=0 WC_REPLACE=false STALL_HI=0 A_LO=1 \
  WRITE_HI=1 AMO_ISSUE_WAIT=false S2=true

# Pipeline model configurations
PIPE_CONFIGS = cycle amo restart close close2 second
cycle_SET   =
amo_SET     = NAMO=1 CRIT_BEAT=true NWRITE=1 NINVAL=0 NREQ=2
restart_SET = NSNOOP=2 NWRITE=2 NREQ=2 NINVAL=1
close_SET   = NPEND=2 NAMO=1 CRIT_BEAT=true NWRITE=0 NINVAL=0 NREQ=2
close2_SET  = NPEND=2 NAMO=1 CRIT_BEAT=true NWRITE=0 NINVAL=0 NREQ=2 S2=true
second_SET  = S2=true NAMO=1 CRIT_BEAT=true NWRITE=1 NINVAL=0 NREQ=1

# Turn NAME=VALUE into a sed edit of the constant NAME
override_const = -e 's/^\(  $(word 1,$(subst =, ,$(1))) *:\) *[^;]*;/\1 $(word 2,$(subst =, ,$(1)));/'

# Design rules whose removal each model must catch, as model:config:constant
MUTANTS = msg:window:HOLD_READS msg:window:WC_CASCADE msg:window:CR_IN_ORDER \
  msg:atomic:AMO_INVAL msg:atomic:SYNC_WAIT_AMO msg:credits:INVAL_DONE \
  msg:credits:SYNC_NO_DRAIN msg:join:AMO_AT_ISSUE msg:join:AMO_CLOSE \
  msg:atomic:STALE_DROP msg:sync:TRACK_AT_CREATE pipe:cycle:APPLY_CURRENT pipe:cycle:DROP_STEP \
  pipe:cycle:DROP_FILL pipe:cycle:CASCADE_LIVE pipe:cycle:INVAL_RESULT \
  pipe:cycle:WAKE_ON_INVALID pipe:amo:AMO_INV_AT_ISSUE pipe:restart:RESTART_COUNT pipe:close:AMO_CLOSE \
  msg:final:CLOSE_RESTART pipe:second:CLOSE_RESTART pipe:second:CLOSE_REPLAY

export window_SET atomic_SET credits_SET join_SET sync_SET final_SET cycle_SET amo_SET \
  restart_SET close_SET close2_SET second_SET

.PHONY: check check-msg check-pipe mutants clean
.SECONDARY:

check: check-msg check-pipe
	@echo "model: both models passed"

check-msg: $(foreach c,$(MSG_CONFIGS),$(OUT)/alb_msg_$(c).bin)
	@echo "model: running the message model ($(MSG_CONFIGS)), limit $(LIMIT) s"
	@timeout $(LIMIT) bash -c 'for c in $(MSG_CONFIGS); do $(call run_one,$(OUT)/alb_msg_$$c) || exit 1; done' \
	  || { echo "model: message model failed or ran past $(LIMIT) s"; exit 1; }

check-pipe: $(foreach c,$(PIPE_CONFIGS),$(OUT)/alb_pipe_$(c).bin)
	@echo "model: running the pipeline model ($(PIPE_CONFIGS)), limit $(LIMIT) s"
	@timeout $(LIMIT) bash -c 'for c in $(PIPE_CONFIGS); do $(call run_one,$(OUT)/alb_pipe_$$c) || exit 1; done' \
	  || { echo "model: pipeline model failed or ran past $(LIMIT) s"; exit 1; }

# Run one verifier, keep its log and pass only on a clean result
run_one = echo "model: $(1)"; \
  start=$$(date +%s); $(1).bin > $(1).log 2>&1; rc=$$?; end=$$(date +%s); \
  grep -E "states, .* rules fired" $(1).log | sed "s/^[[:space:]]*/model:   /"; \
  echo "model:   wall $$((end - start)) s"; \
  grep -q "No error found" $(1).log && [ $$rc -eq 0 ] \
  || { grep -A2 -E "error trace for|violated" $(1).log | grep -v "^--" | head -4; echo "model:   FAIL, trace in $(1).log"; false; }

# Check that each model fails with one design rule switched off
mutants: | $(OUT)
	@for m in $(MUTANTS); do \
	  IFS=: read -r model config name <<< "$$m"; \
	  base=$(OUT)/mutant_$${model}_$${name}; \
	  edits=(-e "s/^\(  $$name *:\) *[^;]*;/\1 false;/"); \
	  eval "sets=\$${$${config}_SET}"; \
	  for kv in $$sets; do \
	    edits+=(-e "s/^\(  $${kv%%=*} *:\) *[^;]*;/\1 $${kv#*=};/"); \
	  done; \
	  sed "$${edits[@]}" alb_$$model.m > $$base.m; \
	  $(RUMUR) --quiet --deadlock-detection stuck --output $$base.c $$base.m || exit 1; \
	  $(CC) $(MODEL_CFLAGS) -o $$base.bin $$base.c || exit 1; \
	  timeout $(LIMIT) $$base.bin > $$base.log 2>&1; \
	  if grep -q "error(s) found" $$base.log; then \
	    why=$$(grep -m1 violated $$base.log || grep -A2 'error trace for' $$base.log | tail -1); \
	    echo "model: $$model without $$name: caught, $$(echo $$why)"; \
	  else \
	    echo "model: $$model without $$name: NOT caught"; exit 1; \
	  fi; \
	done

$(OUT)/alb_msg_%.m: alb_msg.m | $(OUT)
	sed $(foreach kv,$($*_SET),$(call override_const,$(kv))) $< > $@

$(OUT)/alb_pipe_%.m: alb_pipe.m | $(OUT)
	sed -e '' $(foreach kv,$($*_SET),$(call override_const,$(kv))) $< > $@

$(OUT)/%.c: $(OUT)/%.m
	$(RUMUR) --quiet --deadlock-detection stuck --output $@ $<

$(OUT)/%.bin: $(OUT)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $<

$(OUT):
	mkdir -p $@

clean:
	rm -rf $(OUT)
