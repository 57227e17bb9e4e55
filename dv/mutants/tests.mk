MUT_RUN := dv/mutants/run.sh

# every row of the table, as a report; not part of make test
.PHONY: mutants test-mutants
mutants:
	$(MUT_RUN)

test-mutants:
	$(MUT_RUN) --joined

TESTS += test-mutants
