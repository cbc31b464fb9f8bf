BENCHES += regs
BIN_regs := build/regs/Vagd_regs_tb

REGS_TESTS := reset access errors counters irq errlog remote down_events
TESTS += $(foreach test,$(REGS_TESTS),regs:$(test):1) regs:counter_saturate:1

BENCHES += regs_small
BIN_regs_small := build/regs_small/Vagd_regs_tb
TESTS += $(foreach test,$(REGS_TESTS),regs_small:$(test):1)

REGS_SOURCES := rtl/agd_pkg.sv rtl/agd_regs_count.sv rtl/agd_regs_log.sv rtl/agd_regs.sv \
  dv/regs/agd_regs_tb.sv

$(BIN_regs): $(REGS_SOURCES) dv/regs/regs_tb.cpp sw/agd_regs.h $(LINT_WAIVERS) dv/regs/bench.mk
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_regs_tb \
	  -CFLAGS -I$(CURDIR)/sw -Mdir build/regs -o Vagd_regs_tb $(REGS_SOURCES) dv/regs/regs_tb.cpp
	$(call model_make,build/regs,Vagd_regs_tb)

$(BIN_regs_small): $(REGS_SOURCES) dv/regs/regs_tb.cpp sw/agd_regs.h $(LINT_WAIVERS) dv/regs/bench.mk
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_regs_tb -GSmall=1 \
	  -CFLAGS -DAGD_SMALL -CFLAGS -I$(CURDIR)/sw -Mdir build/regs_small -o Vagd_regs_tb \
	  $(REGS_SOURCES) dv/regs/regs_tb.cpp
	$(call model_make,build/regs_small,Vagd_regs_tb)
