BENCHES += packer
BIN_packer := build/packer/Vagd_packer_tb

PACKER_TESTS := random credit flush reset lone latency saturate saturate_mixed wrr b_free fast_cap fast_cap_zero
TESTS += $(foreach test,$(PACKER_TESTS),packer:$(test):1 packer:$(test)_small:1)
TESTS += $(foreach test,random credit flush reset,packer:$(test):2 packer:$(test)_small:2)
TESTS += packer:ports:1 packer:ports:2
TESTS += packer:lone_stream:1 packer:lone_data:1
TESTS += packer:lone_flush:1 packer:lone_flush:2 packer:lone_flush_small:1 packer:lone_flush_small:2
TESTS += packer:hand_over_small:1 packer:hand_over_small:2

PACKER_RTL := rtl/agd_pkg.sv rtl/agd_skid.sv rtl/agd_packer_queue.sv rtl/agd_packer_alloc.sv \
  rtl/agd_packer_xbar.sv rtl/agd_packer.sv rtl/agd_str_port.sv rtl/agd_coh_port.sv
PACKER_SOURCES := $(PACKER_RTL) dv/packer/agd_packer_bench.sv dv/packer/agd_port_bench.sv \
  dv/packer/agd_packer_tb.sv

$(BIN_packer): $(PACKER_SOURCES) $(LINT_WAIVERS) dv/packer/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --main --exe --timing --top-module agd_packer_tb \
	  -Mdir build/packer $(PACKER_SOURCES)
	$(call model_make,build/packer,Vagd_packer_tb)
