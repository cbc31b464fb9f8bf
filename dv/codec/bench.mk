BENCHES += codec
BIN_codec := build/codec/Vagd_codec_top

CODEC_TESTS := crc_examples scrambler_examples reset_valid
CODEC_RANDOM_TESTS := crc_gen_x32 crc_gen_x8 crc_gen_flush_x32 crc_gen_flush_x8 crc_chk_x32 crc_chk_x8 scrambler_random \
  prbs_lock prbs_errors prbs_hold prbs_unlock
TESTS += $(foreach test,$(CODEC_TESTS),codec:$(test):1)
TESTS += $(foreach test,$(CODEC_RANDOM_TESTS),codec:$(test):1 codec:$(test):2)

CODEC_RTL := rtl/agd_pkg.sv rtl/agd_crc_core.sv rtl/agd_crc_gen.sv rtl/agd_crc_chk.sv \
  rtl/agd_scrambler.sv rtl/agd_prbs_chk.sv
CODEC_SOURCES := dv/codec/agd_codec_top.sv dv/codec/codec_main.cpp

$(BIN_codec): $(CODEC_RTL) $(CODEC_SOURCES) $(LINT_WAIVERS) dv/codec/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_codec_top \
	  -Mdir build/codec -CFLAGS -std=c++17 -LDFLAGS -lz $(CODEC_RTL) $(CODEC_SOURCES)
	$(call model_make,build/codec,Vagd_codec_top)
