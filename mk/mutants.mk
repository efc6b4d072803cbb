# Planted-fault runs

.PHONY: mutants mutants-draw
mutants:
	@python3 scripts/mutants_run.py

mutants-draw:
	@python3 scripts/mutants_draw.py 30
