BENCHES += align
BIN_align := build/align/Vagd_align_tb

ALIGN_TESTS := skew_sweep skew_sweep_x16 skew_sweep_x8 skew_sweep_small \
  skew_overflow skew_overflow_small overflow_blame overflow_blame_small \
  slip_insert slip_delete slip_valid_drop slip_insert_small slip_delete_small \
  marker_error marker_error_small majority majority_x8 majority_small \
  prbs_train prbs_train_small hot_redundant hot_redundant_small spare_skip spare_skip_small \
  spare_lookalike spare_lookalike_small spare_stuck spare_stuck_small \
  map_spare map_spare_x16 map_spare_x8 map_spare_small \
  epoch_change epoch_change_small latency latency_small \
  loop loop_x16 loop_x8 loop_small drop_outside_active drop_outside_active_small
TESTS += $(foreach test,$(ALIGN_TESTS),align:$(test):1)

ALIGN_RTL := rtl/agd_pkg.sv rtl/agd_scrambler.sv rtl/agd_prbs_chk.sv rtl/agd_lane_map.sv \
  rtl/agd_deskew_lane.sv rtl/agd_deskew.sv rtl/agd_lane_dist.sv
ALIGN_SOURCES := $(ALIGN_RTL) dv/align/agd_align_tb.sv
ALIGN_DEFAULT_LIB := build/align/default/Vagd_align_default__ALL.a

# Both configurations are built as separate models and linked into one binary.
$(ALIGN_DEFAULT_LIB): $(ALIGN_SOURCES) $(LINT_WAIVERS) dv/align/bench.mk
	rm -rf build/align/default
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --top-module agd_align_tb \
	  --prefix Vagd_align_default -Mdir build/align/default $(ALIGN_SOURCES)
	$(call model_make,build/align/default,Vagd_align_default)

$(BIN_align): $(ALIGN_DEFAULT_LIB) dv/align/agd_align_tb.cpp dv/align/lane_model.h
	rm -rf build/align/small
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_align_tb -GSmall=1 \
	  --prefix Vagd_align_small -Mdir build/align/small -o ../Vagd_align_tb \
	  -CFLAGS -I../default -CFLAGS -I../../../dv/align \
	  -LDFLAGS ../default/Vagd_align_default__ALL.a -LDFLAGS -lz \
	  $(ALIGN_SOURCES) dv/align/agd_align_tb.cpp
	$(call model_make,build/align/small,Vagd_align_small)
