# Mutant runs, included by the top-level Makefile after tools/tools.mk
# MUTANTS limits the run to some ids, for example make mutants MUTANTS="m03 m17"

MUTANTS ?=

.PHONY: mutants

mutants:
	$(call need,$(SIMULATOR))
	@BUILD_DIR=$(BUILD)/mutants \
	  SIM_TEST='$(call SIM_TEST,{files},{top},{seed})' \
	  mutants/run.sh $(MUTANTS)
