.PHONY: formal

# FORMAL="credit:prove" runs only the named tasks.
formal:
	@dv/formal/run.sh $(FORMAL)
