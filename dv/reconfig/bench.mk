BENCHES += reconfig
BIN_reconfig := build/reconfig/Vagd_reconfig_tb

RECONFIG_TESTS := quiet_switch under_load far_holds_credits far_load contest contest_swapped commit_held link_not_up \
  drain_timeout drain_timeout_far drain_timeout_lowered drain_done_at_timeout drain_after_timeout link_reset remote_basic remote_timeout remote_cancel remote_sb_failed \
  remote_response_first remote_cross remote_ack_lost propose_axi_credit propose_coh_stream_credit propose_skips_vc2 \
  propose_wait_timeout propose_wait_link_reset contest_waiting contest_waiting_loses
TESTS += $(foreach test,$(RECONFIG_TESTS),reconfig:$(test):1)
TESTS += $(foreach test,under_load contest remote_basic remote_response_first,reconfig:$(test):2)

RECONFIG_SOURCES := rtl/agd_pkg.sv rtl/agd_sync.sv rtl/agd_sideband.sv rtl/agd_reconfig.sv rtl/agd_remote.sv \
  dv/reconfig/agd_reconfig_tb.sv

$(BIN_reconfig): $(RECONFIG_SOURCES) dv/reconfig/reconfig_tb.cpp $(LINT_WAIVERS) dv/reconfig/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_reconfig_tb \
	  -Mdir build/reconfig -o Vagd_reconfig_tb $(RECONFIG_SOURCES) dv/reconfig/reconfig_tb.cpp
	$(call model_make,build/reconfig,Vagd_reconfig_tb)
