# Formal proofs at the proof size, included by the top-level Makefile
#
# Every proof is one .sby file, or one task of it. A proof passes only when the
# solver returns PASS. FAIL, UNKNOWN, ERROR and TIMEOUT all fail the target.
# A cover task passes when every cover statement is reached.

SBY ?= sby
BUILD ?= build
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS ?= $(shell nproc)

# Proofs as file or file.task
FORMAL_PROOFS := \
  scheduler.stack \
  scheduler.barrier \
  caps.stack \
  caps.barrier \
  result_queue.fair \
  result_queue.order \
  div_stack.warp0 \
  div_stack.warp1 \
  div_stack.warp2 \
  div_stack.warp3 \
  div_barrier.accounting \
  div_barrier.yield \
  div_barrier.election \
  div_barrier.pc_row \
  collector \
  bank_arbiter.prove \
  bank_arbiter.cover \
  bank_arbiter.collector_cover \
  writeback.no_mma \
  writeback.no_lsu \
  writeback.no_sfu \
  rf_bank \
  read_order.step \
  read_order.eligible \
  read_order.reads \
  read_order.cover \
  lsu_results.prove \
  lsu_results.cover \
  lsu_mshr.prove \
  lsu_mshr.trace \
  lsu_mshr.cover \
  lsu_fill.prove \
  lsu_fill.trace \
  lsu_fill.cover \
  lsu_split.prove \
  lsu_split.cover \
  lsu_stall.bound \
  lsu_stall.cover \
  mma_order.prove \
  mma_order.cover \
  mma_credits.prove \
  mma_credits.trace \
  mma_credits.cover \
  mma_stall.prove \
  mma_stall.cover \
  mma_passes.prove \
  mma_passes.trace \
  mma_passes.cover

formal_file = $(firstword $(subst ., ,$(1)))
formal_task = $(word 2,$(subst ., ,$(1)))

.PHONY: formal formal-run $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	@command -v $(SBY) >/dev/null 2>&1 || { echo "error: $(SBY) is not installed or not on PATH" >&2; exit 1; }
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -f formal/formal.mk BUILD=$(BUILD) SBY=$(SBY) \
	  -k -j$(FORMAL_JOBS) formal-run >/dev/null 2>&1 || true
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ -f $(FORMAL_BUILD)/$$proof.result ]; then \
	    line=$$(cat $(FORMAL_BUILD)/$$proof.result); \
	  else \
	    line="$$proof ERROR (no result)"; \
	  fi; \
	  echo "formal: $$line"; \
	  case "$$line" in *" PASS "*) ;; *) status=1 ;; esac; \
	done; \
	if [ $$status -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	echo "formal: passed"

formal-run: $(addprefix formal-,$(FORMAL_PROOFS))

# One proof: run the task, then write one line with its result, its kind
# (induction or the bounded depth) and its run time
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@file=formal/$(call formal_file,$*).sby; \
	task=$(call formal_task,$*); \
	mode=$$(sed -n "s/^\($$task: *\)\{0,1\}mode *//p" $$file | head -n 1); \
	depth=$$(sed -n "s/^\($$task: *\)\{0,1\}depth *//p" $$file | head -n 1); \
	case "$$mode" in \
	  prove) kind="proved by induction" ;; \
	  cover) kind="covered within depth $$depth" ;; \
	  *) kind="bounded, depth $$depth" ;; \
	esac; \
	start=$$(date +%s); \
	rm -rf $(FORMAL_BUILD)/$*; \
	$(SBY) -f -d $(FORMAL_BUILD)/$* $$file $$task >$(FORMAL_BUILD)/$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(cut -d ' ' -f 1 $(FORMAL_BUILD)/$*/status 2>/dev/null || echo ERROR); \
	echo "$* $$result ($$kind, $${seconds} s)" >$(FORMAL_BUILD)/$*.result; \
	[ "$$result" = PASS ]
