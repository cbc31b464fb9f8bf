BENCHES += link link_small
BIN_link := build/link/Vagd_link_tb
BIN_link_small := build/link_small/Vagd_link_tb

LINK_TESTS := format bringup traffic bit_errors nak_wrap spare_bringup stuck_zero degrade_x16 degrade_x8 \
  reset_a reset_b reset_both reset_repeat lane_cut lane_cut_both degrade_marker_error \
  cut_during_replay slip skew_over_bound sideband_errors marginal_lane payload_x32 payload_ber \
  latency_x32 latency_x16 latency_x8 credit_start poison poison_retrain stack_toggle repair_min_timer \
  width_change_marker_error
LINK_TESTS += reg_map irq counters errlog_wrap reconfig_stall drain_far_buffer drain_timeout enable_idle_link \
  commit_back_to_back commit_both_ends lane_disable_both width_cycle remote_access remote_sideband_errors \
  remote_far_reset reset_remote_pending apb_after_reset
LINK_TESTS += axi_model axi_random axi_outstanding axi_b_under_r_stall axi_linkdown_retrain axi_far_reset \
  axi_reset_local axi_stack_toggle
LINK_TESTS += lone_stream_x32
LINK_TESTS += reset_first_cycle_all reset_during_replay reset_during_width_change reset_during_drain
LINK_TESTS += soak_mixed reconfig_stall_axi repair_both_same_cycle drain_coh_credits
LINK_TESTS += down_sideband_reset down_sideband_active down_sideband_train down_sideband_retrain \
  down_reset_in_retrain down_reset_in_align remap_before_ready lane_disable_in_align
LINK_TESTS += poison_far_retrain poison_near_retrain poison_both_retrain poison_lane_cut repair_after_commit repair_remote_burst \
  repair_commit_queued counters_saturate poison_far_retrain_checked
LINK_TESTS += spec_credit_registers spec_pstrb_commands spec_lost_flits spec_quiesce_hold spec_sideband_frames \
  spec_axi_request_turns spec_axi_w_ahead spec_down_cause_two spec_spare_disable spec_loopback_pin spec_crc_streak \
  spec_remote_timeout spec_axi_manager_w spec_commit_before_link_up spec_reset_outputs spec_axi_quiesce
LINK_TESTS += plan_duplicates plan_lane_threshold plan_skew_bound plan_sideband_retry plan_param_mismatch \
  plan_lanes_failed_together plan_drain_timeout_ends plan_spare_errors plan_replay_escalation \
  plan_poison_hold plan_sideband_order plan_response_first plan_stale_response \
  plan_link_reset_cancel
LINK_TESTS += retrain_command_x32 retrain_command_x16 retrain_command_x8 retrain_lane_x32 retrain_lane_x16 \
  retrain_lane_x8 retrain_width_x32 retrain_width_x16 retrain_width_x8 retrain_command_ber retrain_stale_request
LINK_TESTS += review_retrain_cross review_retrain_cross_lost_a review_retrain_cross_clean review_remote_ack_lost \
  review_remote_cross
LINK_TESTS += review_spare_stuck_marker review_repair_remote_cross
LINK_TESTS += hazard_fast_cap_zero hazard_axi_disable_read hazard_axi_disable_write hazard_prbs_burst \
  hazard_second_down
LINK_TESTS += hazard_sideband_reset_cut hazard_sideband_reset_map hazard_reset_far_frame
LINK_TESTS += hazard_reset_quiet_wire hazard_reset_repair hazard_reset_repair_any hazard_reset_far_resend \
  hazard_reset_first_slot
LINK_TESTS += hazard_reset_late_far_frame
TESTS += $(foreach test,$(LINK_TESTS),link:$(test):1)
TESTS += link:reg_map:2 link:reg_map:3 link:axi_random:3
TESTS += link:bringup:5
TESTS += $(foreach seed,2 3 4 5 6 7 8,link:latency_x32:$(seed) link:latency_x16:$(seed) link:latency_x8:$(seed))
TESTS += $(foreach seed,1 2 3,link:storm_reconfig:$(seed) link:storm_reset:$(seed))
TESTS += link:storm_align_retrain:1 link:storm_align_rx_retrain:1

# AgdSmallCfg, the configuration make pnr builds
LINK_SMALL_TESTS := format bringup traffic bit_errors nak_wrap spare_bringup stuck_zero reset_a reset_b \
  reset_both slip lane_cut marginal_lane payload_x8 latency_x8 credit_start
LINK_SMALL_TESTS += reg_map irq counters drain_far_buffer enable_idle_link commit_both_ends lane_disable_both \
  remote_access apb_after_reset
LINK_SMALL_TESTS += axi_model axi_random axi_outstanding axi_b_under_r_stall axi_far_reset axi_reset_local
LINK_SMALL_TESTS += reset_first_cycle_all reset_during_replay reset_during_drain
LINK_SMALL_TESTS += soak_mixed reconfig_stall_axi repair_both_same_cycle drain_coh_credits
LINK_SMALL_TESTS += down_sideband_reset down_sideband_active down_sideband_train down_sideband_retrain \
  down_reset_in_retrain down_reset_in_align lane_disable_in_align
LINK_SMALL_TESTS += poison_far_retrain poison_near_retrain poison_both_retrain poison_lane_cut repair_after_commit \
  repair_remote_burst repair_commit_queued counters_saturate poison_far_retrain_checked
LINK_SMALL_TESTS += retrain_command_x8 retrain_lane_x8 retrain_command_ber
LINK_SMALL_TESTS += errlog_wrap drain_timeout reconfig_stall remote_sideband_errors remote_far_reset \
  reset_remote_pending remap_before_ready
LINK_SMALL_TESTS += spec_credit_registers spec_pstrb_commands spec_lost_flits spec_quiesce_hold spec_sideband_frames \
  spec_axi_request_turns spec_axi_w_ahead spec_down_cause_two spec_spare_disable spec_loopback_pin spec_crc_streak \
  spec_remote_timeout spec_axi_manager_w spec_commit_before_link_up spec_reset_outputs spec_axi_quiesce
LINK_SMALL_TESTS += plan_duplicates plan_lane_threshold plan_skew_bound plan_sideband_retry plan_param_mismatch \
  plan_lanes_failed_together plan_drain_timeout_ends plan_spare_errors plan_replay_escalation \
  plan_poison_hold plan_sideband_order plan_response_first plan_stale_response \
  plan_link_reset_cancel
LINK_SMALL_TESTS += cut_during_replay poison stack_toggle sideband_errors reset_repeat commit_back_to_back
LINK_SMALL_TESTS += repair_min_timer degrade_marker_error axi_linkdown_retrain axi_stack_toggle payload_axi_x8
LINK_SMALL_TESTS += review_retrain_cross review_retrain_cross_lost_a review_retrain_cross_clean review_remote_ack_lost \
  review_remote_cross
LINK_SMALL_TESTS += review_spare_stuck_marker review_repair_remote_cross
LINK_SMALL_TESTS += hazard_fast_cap_zero hazard_axi_disable_read hazard_axi_disable_write hazard_prbs_burst \
  hazard_second_down
LINK_SMALL_TESTS += hazard_sideband_reset_cut hazard_sideband_reset_map hazard_reset_far_frame
LINK_SMALL_TESTS += hazard_reset_quiet_wire hazard_reset_repair hazard_reset_repair_any hazard_reset_far_resend \
  hazard_reset_first_slot
LINK_SMALL_TESTS += hazard_reset_late_far_frame
TESTS += $(foreach test,$(LINK_SMALL_TESTS),link_small:$(test):1)
TESTS += link_small:reg_map:2 link_small:reg_map:3 link_small:remote_access:3
TESTS += $(foreach seed,2 3 4 5 6 7 8,link_small:latency_x8:$(seed))
TESTS += link_small:axi_random:3
TESTS += $(foreach seed,1 2,link_small:storm_reconfig:$(seed) link_small:storm_reset:$(seed))
TESTS += link_small:storm_align_retrain:1 link_small:storm_align_rx_retrain:1

LINK_RTL ?= $(RTL_FILES)
LINK_CPP := $(addprefix dv/link/,agd_link_bench.cpp agd_link_check.cpp agd_link_format.cpp \
  agd_link_format_test.cpp agd_link_model.cpp agd_link_monitor.cpp agd_link_phy.cpp agd_link_tests.cpp)
LINK_CPP += dv/link/agd_link_regs.cpp dv/link/agd_link_reg_tests.cpp
LINK_CPP += dv/link/agd_link_axi.cpp dv/link/agd_link_axi_tests.cpp
LINK_CPP += dv/link/agd_link_reset_tests.cpp
LINK_CPP += dv/link/agd_link_soak_tests.cpp
LINK_CPP += dv/link/agd_link_down_tests.cpp
LINK_CPP += dv/link/agd_link_fault_tests.cpp
LINK_CPP += dv/link/agd_link_retrain_tests.cpp
LINK_CPP += dv/link/agd_link_spec_tests.cpp
LINK_CPP += dv/link/agd_link_plan_tests.cpp
LINK_CPP += dv/link/agd_link_storm_tests.cpp
LINK_CPP += dv/link/agd_link_review_tests.cpp
LINK_CPP += dv/link/agd_link_hazard_tests.cpp
LINK_CPP += dv/link/agd_link_budget_tests.cpp
LINK_CPP += dv/link/agd_link_sideband_tests.cpp
LINK_CPP += dv/link/agd_link_reset_repair_tests.cpp
LINK_CPP += dv/link/agd_link_reset_slot_tests.cpp
LINK_CPP += dv/link/agd_link_reset_late_tests.cpp
LINK_HEADERS := $(wildcard dv/link/*.h) sw/agd_regs.h
LINK_PKG_LIBS := build/link/pkg/Vagd_link_pkg_vectors__ALL.a build/link_small/pkg/Vagd_link_pkg_vectors__ALL.a
LINK_SMALL_FLAGS := -GSmall=1 -CFLAGS -DAGD_LINK_SMALL

# The package functions are verilated apart and linked in, for the format test
$(LINK_PKG_LIBS): build/%/pkg/Vagd_link_pkg_vectors__ALL.a: rtl/agd_pkg.sv dv/link/agd_link_pkg_vectors.sv \
  dv/link/bench.mk
	@mkdir -p build/$*/pkg
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --top-module agd_link_pkg_vectors \
	  -Mdir build/$*/pkg rtl/agd_pkg.sv dv/link/agd_link_pkg_vectors.sv
	$(call model_make,build/$*/pkg,Vagd_link_pkg_vectors)

# One C++ source for both benches; the small one is verilated and compiled at AgdSmallCfg
$(BIN_link) $(BIN_link_small): build/%/Vagd_link_tb: $(LINK_RTL) dv/link/agd_link_tb.sv $(LINK_CPP) $(LINK_HEADERS) \
  build/%/pkg/Vagd_link_pkg_vectors__ALL.a $(LINT_WAIVERS) dv/link/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_link_tb -Mdir build/$* \
	  $(if $(filter link_small,$*),$(LINK_SMALL_FLAGS)) \
	  -CFLAGS -Ipkg -CFLAGS -I$(CURDIR)/sw -LDFLAGS pkg/Vagd_link_pkg_vectors__ALL.a -LDFLAGS -lz \
	  $(LINK_RTL) dv/link/agd_link_tb.sv $(LINK_CPP)
	$(call model_make,build/$*,Vagd_link_tb)
