# Planted-fault runs

.PHONY: mutants mutants-draw
mutants:
	@python3 scripts/mutants_run.py

# Repeat the first draw, or name groups as GROUP:COUNT in MUTANT_GROUPS
mutants-draw:
	@python3 scripts/mutants_draw.py $(or $(MUTANT_GROUPS),30)
