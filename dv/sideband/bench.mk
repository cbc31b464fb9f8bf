BENCHES += sideband
BIN_sideband := build/sideband/Vagd_sideband_tb

SIDEBAND_TESTS := basic same_cycle ack_first ack_before_resend crc_errors lost_frames duplicates retry_limit retry_limit_zero retry_limit_lowered \
  hello_after_reset first_cycle priority phase_shift random_mix pre_reset_frame stale_ack both_reset cancel \
  cut_frame reset_in_frame in_step hello_fixed_cycle out_of_step_hold reset_hello_hold late_timeout
TESTS += $(foreach test,$(SIDEBAND_TESTS),sideband:$(test):1 sideband:$(test):2 sideband:$(test):3)

SIDEBAND_SOURCES := rtl/agd_pkg.sv rtl/agd_sync.sv rtl/agd_sideband.sv dv/sideband/agd_sideband_tb.sv

$(BIN_sideband): $(SIDEBAND_SOURCES) dv/sideband/sideband_tb.cpp $(LINT_WAIVERS) dv/sideband/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --cc --exe --top-module agd_sideband_tb \
	  -Mdir build/sideband -o Vagd_sideband_tb $(SIDEBAND_SOURCES) dv/sideband/sideband_tb.cpp
	$(call model_make,build/sideband,Vagd_sideband_tb)
