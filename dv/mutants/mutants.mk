# mutant runs, included by the Makefile

# units whose own tests pass; a unit joins when its unit test first passes
MUTANT_UNITS ?= issue lane diag_log access scheduler infra
MUTANT_JOBS ?= 3

.PHONY: mutants mutants-check

mutants:
	$(PYTHON) scripts/mutants.py run $(addprefix --unit ,$(MUTANT_UNITS)) --jobs $(MUTANT_JOBS)

mutants-check:
	$(PYTHON) scripts/mutants.py check
