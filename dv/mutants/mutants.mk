.PHONY: mutants

# MUTANTS="m03 m07" runs only those rows
mutants:
	@dv/mutants/run.sh $(MUTANTS)
