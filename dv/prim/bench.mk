BENCHES += prim
BIN_prim := build/prim/Vagd_prim_tb

PRIM_TESTS := fifo_random fifo_reset skid_random skid_throughput skid_flush ram_1p_random \
  ram_1r1w_random sync_delay rst_sync
TESTS += $(foreach test,$(PRIM_TESTS),prim:$(test):1 prim:$(test):2 prim:$(test):3)

PRIM_SOURCES := rtl/agd_sync.sv rtl/agd_rst_sync.sv rtl/agd_ram_1p.sv rtl/agd_ram_1r1w.sv \
  rtl/agd_fifo.sv rtl/agd_skid.sv dv/prim/agd_prim_tb.sv

$(BIN_prim): $(PRIM_SOURCES) $(LINT_WAIVERS) dv/prim/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --main --exe --timing --no-sched-zero-delay --top-module agd_prim_tb \
	  -Mdir build/prim $(PRIM_SOURCES)
	$(call model_make,build/prim,Vagd_prim_tb)
