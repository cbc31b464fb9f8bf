SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := test

NPROC := $(shell nproc)
BUILD := build
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys

# DESIGN FILES
RTL_LIST := rtl/agd.f
RTL_FILES := $(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(RTL_LIST))
LINT_WAIVERS := rtl/lint_waivers.vlt
TOP := $(if $(filter rtl/agd_adapter.sv,$(RTL_FILES)),agd_adapter)
# The 8-lane build of the layouts and the gate-level tests has a top of its own.
TOP_FILES := $(if $(TOP),syn/agd_adapter_small.sv)
SHIPPED_TOPS := $(if $(TOP),$(TOP) agd_adapter_small)
MODULES := $(patsubst rtl/%.sv,%,$(filter-out %_pkg.sv,$(RTL_FILES)))
DESIGN_TOPS := $(or $(SHIPPED_TOPS),$(MODULES))
SLANG_TOPS := $(foreach top,$(SHIPPED_TOPS),--top $(top))

# A width cast that does nothing at one parameter set is needed at another.
SLANG_FLAGS := -Werror -q -Wextra -Wno-useless-cast

# RAM wrappers at every macro shape, read with SYNTHESIS defined
MACRO_CHECK_FILES := syn/fakeram_stubs.sv syn/agd_ram_macro_check.sv
MACRO_CHECK_TOP := agd_ram_macro_check

# SIMULATION FLAGS
VERILATOR_FLAGS := --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps $(LINT_WAIVERS)

# MODEL BUILD
# Verilator only writes the C++ and its makefile, and this make compiles it in a recursive
# make, so the compiles of every bench share the job slots of make -j. Verilator's own --build
# would start each make with a fixed job count. The model files are left ungrouped (no
# --build-jobs), so a large bench spreads over every slot.
# $(call model_make,<model directory>,<prefix>)
# Slow files hold the constructors and the coverage tables, run once per test, and the largest
# of them took more than 6 minutes at -O1, so they are compiled without optimization.
MODEL_OPT := OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2
model_make = $(MAKE) --no-print-directory -C $(1) -f $(2).mk $(MODEL_OPT)

# COVERAGE
# Every bench is built with line, branch and cover point counters, so each run of make test
# leaves one data file per test for make coverage to merge. COVERAGE=0 builds without them,
# which the mutant runs use.
COVERAGE ?= 1
COVER_POINTS := dv/coverage/agd_cover.sv
COVER_CONFIG := dv/coverage/agd_cover.vlt
COVER_EXCLUSIONS := dv/coverage/exclusions.txt
ifeq ($(COVERAGE),1)
VERILATOR_FLAGS += --coverage-line --coverage-user $(COVER_CONFIG) $(COVER_POINTS)
endif

# TESTBENCHES
# Each dv/<bench>/bench.mk adds its name to BENCHES, sets BIN_<bench> to its binary
# build/<bench>/V<top>, gives the rule for it and adds <bench>:<test>:<seed> to TESTS.
BENCHES :=
TESTS :=
-include dv/*/bench.mk

# ONLY=<bench> limits make test to some benches. The link benches take longest to build and
# run, so they start first.
RUN_BENCHES := $(if $(ONLY),$(filter $(ONLY),$(BENCHES)),$(BENCHES))
SLOW_BENCHES := link link_small
BUILD_ORDER := $(filter $(SLOW_BENCHES),$(RUN_BENCHES)) $(filter-out $(SLOW_BENCHES),$(RUN_BENCHES))
RUN_TESTS := $(foreach bench,$(BUILD_ORDER),$(filter $(bench):%,$(TESTS)))
BENCH_TARGETS := $(addprefix bench-,$(BENCHES))

.PHONY: lint elab test coverage benches model clean $(BENCH_TARGETS)

$(foreach bench,$(BENCHES),$(BIN_$(bench))) $(ALIGN_DEFAULT_LIB) $(REPLAY_DEFAULT_LIB) $(UNPACK_DEFAULT_LIB) \
  $(LINK_PKG_LIBS): $(COVER_POINTS) $(COVER_CONFIG)

lint:
	@mkdir -p $(BUILD)/lint
	@for top in $(DESIGN_TOPS); do \
	  echo "verilator lint $$top"; \
	  $(VERILATOR) --lint-only --quiet -Wall $(LINT_WAIVERS) -f $(RTL_LIST) $(TOP_FILES) \
	    --top-module $$top -Mdir $(BUILD)/lint; \
	done
	@echo "slang lint"
	@$(SLANG) $(SLANG_FLAGS) -f $(RTL_LIST) $(TOP_FILES) $(SLANG_TOPS)
	@echo "slang lint with SYNTHESIS"
	@$(SLANG) $(SLANG_FLAGS) -DSYNTHESIS -f $(RTL_LIST) $(TOP_FILES) $(MACRO_CHECK_FILES) \
	  $(SLANG_TOPS) --top $(MACRO_CHECK_TOP)
	@echo "verible format"
	@unformatted=""; \
	for file in $(RTL_FILES) $(TOP_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file >/dev/null 2>&1 || unformatted="$$unformatted $$file"; \
	done; \
	if [[ -n $$unformatted ]]; then echo "not formatted by Verible:$$unformatted"; exit 1; fi

elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(DESIGN_TOPS); do \
	  echo "yosys elab $$top"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$top.log \
	    -p "read_slang -f $(RTL_LIST) $(TOP_FILES) syn/fakeram_stubs.sv --top $$top --ignore-assertions --ignore-timing; script syn/elab.ys" \
	    > /dev/null; \
	done
	@echo "yosys elab $(MACRO_CHECK_TOP) with SYNTHESIS"
	@$(YOSYS) -q -l $(BUILD)/elab/$(MACRO_CHECK_TOP).log \
	  -p "read_slang -DSYNTHESIS -f $(RTL_LIST) $(MACRO_CHECK_FILES) --top $(MACRO_CHECK_TOP) --ignore-assertions --ignore-timing; script syn/elab.ys" \
	  > /dev/null

# The benches build at once on NPROC job slots. A bench that fails to build loses its binary,
# so its tests fail in the run.
test:
	@mkdir -p $(BUILD) $(addprefix $(BUILD)/,$(RUN_BENCHES))
	@$(MAKE) --no-print-directory -j$(NPROC) $(addprefix bench-,$(BUILD_ORDER))
	@dv/run_tests.sh $(BUILD) $(foreach bench,$(RUN_BENCHES),$(bench)=$(BIN_$(bench))) -- $(RUN_TESTS)

$(BENCH_TARGETS): bench-%:
	@$(MAKE) --no-print-directory $(BIN_$*) || { rm -f $(BIN_$*); echo "bench $* did not build"; }

# COVERAGE_STRICT=1 also fails on a figure below the target.
coverage: test
	@dv/coverage/report.py --build $(BUILD) --rtl $(RTL_LIST) --points $(COVER_POINTS) \
	  --exclusions $(COVER_EXCLUSIONS) $(if $(filter 1,$(COVERAGE_STRICT)),--strict) \
	  $(foreach bench,$(RUN_BENCHES),--bench $(bench))

benches: $(foreach bench,$(RUN_BENCHES),$(BIN_$(bench)))

-include dv/model/model.mk
ifeq ($(wildcard dv/model/model.mk),)
model:
	@echo "dv/model/model.mk is missing"; exit 1
endif

-include dv/formal/formal.mk
ifeq ($(wildcard dv/formal/formal.mk),)
formal:
	@echo "dv/formal/formal.mk is missing"; exit 1
endif

-include dv/mutants/mutants.mk
-include syn/synth.mk
-include syn/hier.mk
-include syn/gate.mk

clean:
	rm -rf $(BUILD)
