.PHONY: mutants

# MUTANTS="m03 m07" runs only those rows. Rows marked equivalent are proved, not run.
mutants:
	@dv/mutants/run.sh $(MUTANTS)
	@if [[ -z "$(MUTANTS)" ]]; then \
	  for id in $$(awk -F'\t' '$$10 ~ /^equivalent/ {print $$1}' dv/mutants/mutants.tsv); do \
	    dv/mutants/prove.sh $$id || exit 1; \
	  done; \
	fi
