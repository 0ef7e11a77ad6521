MUTANTS_DIR := $(REPO)/dv/mutants

.PHONY: mutants
mutants:
	REPO=$(REPO) BUILD=$(BUILD) bash $(MUTANTS_DIR)/run.sh $(if $(MUTANT_JOBS),-j $(MUTANT_JOBS)) \
	  -u $(MUTANTS_DIR)/enabled_units.txt
