# one-line RTL mutants, each planted in its own copy of the tree under build/mut, whatever BUILD says
MUTANTS       := $(PYTHON) scripts/mutants.py
MUT_TIMEOUT   ?= 3600
MUT_JOBS      ?= 1

.PHONY: mutants mutants-dry mutants-eqy

# targets that have just passed unmutated in this tree, which the runner need not run again
MUT_PASSED    ?=

# Every row of the table runs its target, or its proof where dv/mutants/eqy has one, and the
# counts close the output. Fails on an open row: a survivor neither waived nor proved, a build
# error, a time-out, or a row held out of CI.
mutants:
	$(MUTANTS) run --timeout $(MUT_TIMEOUT) --jobs $(MUT_JOBS) $(if $(MUT_PASSED),--passed $(MUT_PASSED))

# proves each mutant that has dv/mutants/eqy/<id>.eqy or <id>.sby equivalent; an undecided proof fails
mutants-eqy:
	$(MUTANTS) eqy --timeout $(MUT_TIMEOUT) --jobs $(MUT_JOBS)

# plants every row where its old text and context match exactly once, without building or running anything
mutants-dry:
	$(MUTANTS) dry
