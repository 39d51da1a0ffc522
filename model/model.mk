# Murphi models of the load-store unit protocol, run outside CI
#
# Each clean model must finish with no error. Each variant either restores a
# rule as the plan first stated it or plants a protocol bug, and the checker
# must reject it. Any other outcome, a missing tool or a time-out fails.

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_BUILD := $(BUILD)/model
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# One MSHR of one target, so that A3 stalls for an MSHR or a target with
# only two PMT entries
MODEL_SMALL := NUM_MSHRS=1,NUM_TARGETS=1

# name:model:expected result[:constant=value,...]
MODEL_RUNS := \
  message:lsu_message:pass \
  message_plan_store_invalidate:lsu_message:error:FIX_STORE_INVALIDATE=0 \
  message_plan_complete:lsu_message:error:FIX_COMPLETE_AFTER_A3=0 \
  message_bug_merge_closed:lsu_message:error:BUG_MERGE_CLOSED=1 \
  message_bug_store_no_stale:lsu_message:error:BUG_STORE_NO_STALE=1 \
  message_bug_invalidate_no_stale:lsu_message:error:BUG_INVALIDATE_NO_STALE=1 \
  message_bug_no_ack_wait:lsu_message:error:BUG_NO_ACK_WAIT=1 \
  message_bug_second_open_mshr:lsu_message:error:BUG_SECOND_OPEN_MSHR=1 \
  pipeline:lsu_pipeline:pass \
  pipeline_small:lsu_pipeline:pass:$(MODEL_SMALL),CHECK_LIVENESS=1 \
  pipeline_plan_complete:lsu_pipeline:error:FIX_COMPLETE_AFTER_A3=0 \
  pipeline_plan_invalidate_install:lsu_pipeline:error:FIX_INVALIDATE_OVER_INSTALL=0 \
  pipeline_bug_merge_closed:lsu_pipeline:error:BUG_MERGE_CLOSED=1 \
  pipeline_bug_store_no_stale:lsu_pipeline:error:BUG_STORE_NO_STALE=1 \
  pipeline_bug_fill_not_first:lsu_pipeline:error:$(MODEL_SMALL),BUG_FILL_NOT_FIRST=1 \
  pipeline_bug_no_ack_wait:lsu_pipeline:error:BUG_NO_ACK_WAIT=1

.PHONY: model

model:
	$(call need,$(RUMUR) $(MODEL_CC) timeout)
	@rm -rf $(MODEL_BUILD)
	@status=0; \
	for run in $(MODEL_RUNS); do \
	  name=$$(echo $$run | cut -d: -f1); \
	  file=$$(echo $$run | cut -d: -f2); \
	  expect=$$(echo $$run | cut -d: -f3); \
	  settings=$$(echo $$run | cut -d: -f4); \
	  RUMUR=$(RUMUR) CC=$(MODEL_CC) MODEL_THREADS=$(MODEL_THREADS) MODEL_TIMEOUT=$(MODEL_TIMEOUT) \
	    sh model/run.sh $(MODEL_BUILD) $$name model/$$file.m $$expect $$settings || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "model: FAILED"; exit 1; fi; \
	echo "model: passed"
