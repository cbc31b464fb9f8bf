.PHONY: mutants

# MUTANTS="m03 m07" runs only those rows. Rows marked equivalent are proved, not run.
mutants:
	@equivalent=" $$(awk -F'\t' '$$10 ~ /^equivalent/ {print $$1}' dv/mutants/mutants.tsv | tr '\n' ' ')"; \
	if [[ -z "$(MUTANTS)" ]]; then \
	  dv/mutants/run.sh || exit 1; \
	  proved=$$equivalent; \
	else \
	  run=""; \
	  proved=""; \
	  for id in $(MUTANTS); do \
	    if [[ $$equivalent == *" $$id "* ]]; then proved="$$proved $$id"; else run="$$run $$id"; fi; \
	  done; \
	  if [[ -n $$run ]]; then dv/mutants/run.sh $$run || exit 1; fi; \
	fi; \
	for id in $$proved; do \
	  dv/mutants/prove.sh $$id || exit 1; \
	done
