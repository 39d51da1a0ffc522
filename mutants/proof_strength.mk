# Planted bugs for the proofs, included by the top-level Makefile after formal/formal.mk
# PROOF_BUGS limits the run to some ids, for example make proof-strength PROOF_BUGS=p02

PROOF_BUGS ?=

.PHONY: proof-strength

proof-strength:
	$(call need,$(SBY))
	@BUILD_DIR=$(BUILD)/proof_strength SBY=$(SBY) mutants/proof_strength.sh $(PROOF_BUGS)
