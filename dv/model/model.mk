MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODELS := agd_replay agd_reconfig agd_replay_pipe

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -std=gnu11 -O2 -mcx16

# The seen-state set starts at this size, so the checkers do not spend their time growing it.
MODEL_SET_BYTES ?= 268435456

# A checker still running after this many seconds fails; each model is sized to
# finish in well under five minutes on 8 cores.
MODEL_TIMEOUT ?= 900

MODEL_SOURCES := $(addprefix $(MODEL_BUILD)/,$(addsuffix .c,$(MODELS)))
MODEL_CHECKERS := $(addprefix $(MODEL_BUILD)/,$(MODELS))

.PHONY: model

$(MODEL_SOURCES): $(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	@command -v $(RUMUR) > /dev/null || { echo "rumur not found (Debian package rumur)"; exit 1; }
	$(RUMUR) --quiet --colour off --set-capacity $(MODEL_SET_BYTES) --output $@ $<

$(MODEL_CHECKERS): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# The checker must exit 0 and print its closing report, or the model fails.
model: $(MODEL_CHECKERS)
	@passed=0; failed=0; \
	for name in $(MODELS); do \
	  log=$(MODEL_BUILD)/$$name.log; \
	  start=$$(date +%s); \
	  if timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$name > $$log 2>&1 \
	     && grep -q 'No error found' $$log \
	     && grep -q 'State Space Explored' $$log; then \
	    result=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $$log | sed -e 's/^[[:space:]]*//' || true); \
	    echo "PASS $$name: $$result (wall $$(( $$(date +%s) - start )) s)"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "FAIL $$name (see $$log)"; \
	    grep -E -m 1 'Assertion failed|failed$$|violated|deadlock|undefined value' $$log || true; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "model: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
