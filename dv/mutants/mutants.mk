# Mutation runs

MUTANTS ?=

.PHONY: mutants

# Run the rows of the units in dv/mutants/active_units.txt, or the rows
# listed in MUTANTS (ids separated by commas, or all)
mutants:
	@JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR) dv/mutants/run $(MUTANTS)

.PHONY: mutants-check

# Check that the line of every row holds its old text, without running it
mutants-check:
	@dv/mutants/run --check $(MUTANTS)

.PHONY: checker-faults

# Apply each deliberate test bug of dv/mutants/checker_faults.tsv to a copy
# of the RTL and expect its bound checker to fire
checker-faults:
	@BUILD_DIR=$(BUILD_DIR) SIM_BUILD_JOBS=$(SIM_BUILD_JOBS) dv/mutants/checker_faults
