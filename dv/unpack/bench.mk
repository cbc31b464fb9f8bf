BENCHES += unpack
BIN_unpack := build/unpack/Vagd_unpack_tb

UNPACK_TESTS := random random_small flush flush_small overrun overrun_small disable disable_small \
  backpressure backpressure_small reset reset_small counts counts_small
TESTS += $(foreach test,$(UNPACK_TESTS),unpack:$(test):1) \
  $(foreach seed,2 3,unpack:random:$(seed) unpack:random_small:$(seed)) \
  unpack:reset:4 unpack:counts_small:4

UNPACK_RTL := rtl/agd_pkg.sv rtl/agd_ram_1r1w.sv rtl/agd_unpacker_route.sv rtl/agd_unpacker_asm.sv rtl/agd_unpacker_rxbuf.sv \
  rtl/agd_unpacker.sv rtl/agd_credit.sv
UNPACK_SOURCES := $(UNPACK_RTL) dv/unpack/agd_unpack_tb.sv
UNPACK_DEFAULT_LIB := build/unpack/default/Vagd_unpack_default__ALL.a

# Both configurations are built as separate models and linked into one binary.
$(UNPACK_DEFAULT_LIB): $(UNPACK_SOURCES) $(LINT_WAIVERS) dv/unpack/bench.mk
	@mkdir -p build/unpack
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --top-module agd_unpack_tb \
	  --prefix Vagd_unpack_default -Mdir build/unpack/default $(UNPACK_SOURCES)
	$(call model_make,build/unpack/default,Vagd_unpack_default)

$(BIN_unpack): $(UNPACK_DEFAULT_LIB) dv/unpack/agd_unpack_tb.cpp
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_unpack_tb -GSmall=1 \
	  --prefix Vagd_unpack_small -Mdir build/unpack/small -o ../Vagd_unpack_tb \
	  -CFLAGS -I../default -LDFLAGS ../default/Vagd_unpack_default__ALL.a \
	  $(UNPACK_SOURCES) dv/unpack/agd_unpack_tb.cpp
	$(call model_make,build/unpack/small,Vagd_unpack_small)
