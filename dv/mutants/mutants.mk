# Mutation runs

MUTANTS ?=

.PHONY: mutants

# Run the rows of the units in dv/mutants/active_units.txt, or the rows
# listed in MUTANTS (ids separated by commas, or all)
mutants:
	@JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR) dv/mutants/run $(MUTANTS)
