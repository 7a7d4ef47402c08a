# mutant runs, included by the Makefile

# units whose own tests pass; a unit joins when its unit test first passes
MUTANT_UNITS ?= issue lane diag_log access scheduler infra bira repair online apb powerup core shell pool ecc record
MUTANT_JOBS ?= $(shell nproc)

.PHONY: mutants mutants-check mutants-draw

mutants:
	$(PYTHON) scripts/mutants.py run $(addprefix --unit ,$(MUTANT_UNITS)) --jobs $(MUTANT_JOBS)

mutants-check:
	$(PYTHON) scripts/mutants.py check

# make mutants-draw DRAW="bira online repair" ROWS=16 adds rows for units not drawn yet, and
# SINCE=<commit> draws on the lines changed since that commit in units drawn before too
mutants-draw:
	$(PYTHON) scripts/mutant_draw.py $(DRAW) --rows $(ROWS) $(if $(SINCE),--changed-since $(SINCE))
