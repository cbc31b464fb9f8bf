BENCHES += replay
BIN_replay := build/replay/Vagd_replay_tb

REPLAY_TESTS := basic quiet idle_timing idle_counts nak_wrap timer window ack_window resume_dup escalate link_hold \
  crc_retrain poison poison_retrain poison_both_retrain poison_retrain_write poison_same_seq poison_duplicate flush late_read
REPLAY_RANDOM_TESTS := random_errors random_slow random_mix random_cut
REPLAY_SEEDS := 1 2 3
TESTS += $(foreach test,$(REPLAY_TESTS),replay:$(test):1 replay:$(test)_small:1)
TESTS += $(foreach test,$(REPLAY_RANDOM_TESTS),$(foreach seed,$(REPLAY_SEEDS),\
  replay:$(test):$(seed) replay:$(test)_small:$(seed)))

REPLAY_RTL := rtl/agd_pkg.sv rtl/agd_ram_1p.sv rtl/agd_replay_buf.sv rtl/agd_replay_tx.sv rtl/agd_replay_rx.sv \
  rtl/agd_replay.sv
REPLAY_SOURCES := $(REPLAY_RTL) dv/replay/agd_replay_tb.sv
REPLAY_DEFAULT_LIB := build/replay/default/Vagd_replay_default__ALL.a

# Both configurations are built as separate models and linked into one binary.
$(REPLAY_DEFAULT_LIB): $(REPLAY_SOURCES) $(LINT_WAIVERS) dv/replay/bench.mk
	@mkdir -p build/replay
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --top-module agd_replay_tb \
	  --prefix Vagd_replay_default -Mdir build/replay/default $(REPLAY_SOURCES)
	$(call model_make,build/replay/default,Vagd_replay_default)

$(BIN_replay): $(REPLAY_DEFAULT_LIB) dv/replay/agd_replay_tb.cpp dv/replay/agd_replay_bench.h
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_replay_tb -GSmall=1 \
	  --prefix Vagd_replay_small -Mdir build/replay/small -o ../Vagd_replay_tb \
	  -CFLAGS -I../default -CFLAGS -I../../../dv/replay \
	  -LDFLAGS ../default/Vagd_replay_default__ALL.a \
	  $(REPLAY_SOURCES) dv/replay/agd_replay_tb.cpp
	$(call model_make,build/replay/small,Vagd_replay_small)
