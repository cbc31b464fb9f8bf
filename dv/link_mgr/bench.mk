BENCHES += link_mgr
BIN_link_mgr := build/link_mgr/Vagd_link_mgr_tb

LINK_MGR_TESTS := bringup bringup_skewed spare degrade_cut degrade_max_width lane_disable \
  max_width_live lane_disable_live \
  too_few_lanes param_mismatch sideband_fail down_retrain far_reset_a far_reset_b reset_both reset_random \
  retrain_crc retrain_replay retrain_both_ends retrain_same_direction sw_retrain sw_retrain_rx_align sw_retrain_tx_align \
  sw_retrain_tx_train sw_retrain_far_align sw_retrain_cross_lost lane_fail overflow_fail \
  crc_marker_req cut_active misaligned stale_status far_reset_map far_reset_retrain far_reset_map_queued \
  hello_twice reset_maps prbs_count_active down_each down_both \
  lock_wait_first_lock lock_wait_early_lock lock_wait_no_lock lock_wait_retry lock_wait_link_down \
  lock_wait_retrain
TESTS += $(foreach test,$(LINK_MGR_TESTS),link_mgr:$(test):1)
TESTS += $(foreach test,bringup spare reset_random retrain_both_ends,link_mgr:$(test):2)

BENCHES += link_mgr_small
BIN_link_mgr_small := build/link_mgr_small/Vagd_link_mgr_tb
TESTS += $(foreach test,$(LINK_MGR_TESTS),link_mgr_small:$(test):1)

LINK_MGR_SOURCES := rtl/agd_pkg.sv rtl/agd_sync.sv rtl/agd_sideband.sv rtl/agd_link_mgr_lanes.sv \
  rtl/agd_link_mgr_tx.sv rtl/agd_link_mgr_rx.sv rtl/agd_link_mgr.sv dv/link_mgr/agd_link_mgr_tb.sv

$(BIN_link_mgr): $(LINK_MGR_SOURCES) dv/link_mgr/link_mgr_tb.cpp $(LINT_WAIVERS) dv/link_mgr/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_link_mgr_tb \
	  -Mdir build/link_mgr -o Vagd_link_mgr_tb $(LINK_MGR_SOURCES) dv/link_mgr/link_mgr_tb.cpp
	$(call model_make,build/link_mgr,Vagd_link_mgr_tb)

$(BIN_link_mgr_small): $(LINK_MGR_SOURCES) dv/link_mgr/link_mgr_tb.cpp $(LINT_WAIVERS) dv/link_mgr/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_link_mgr_tb -GSmall=1 \
	  -CFLAGS -DAGD_SMALL -Mdir build/link_mgr_small -o Vagd_link_mgr_tb \
	  $(LINK_MGR_SOURCES) dv/link_mgr/link_mgr_tb.cpp
	$(call model_make,build/link_mgr_small,Vagd_link_mgr_tb)
