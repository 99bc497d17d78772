# MUTANTS
# make mutants runs the rows marked for CI, and MUTANT_ROWS=all runs them all.
MUTANT_ROWS ?= ci
export MUTANT_ROWS
