BENCHES += axi_mgr
BIN_axi_mgr := build/axi_mgr/Vagd_axi_mgr_tb

AXI_MGR_TESTS := random one_id rate b_under_r_stall flush_write flush_twice flush_read reset
TESTS += $(foreach test,$(AXI_MGR_TESTS),axi_mgr:$(test):1)
TESTS += $(foreach test,random flush_write flush_twice flush_read,axi_mgr:$(test):2 axi_mgr:$(test):3)

AXI_MGR_RTL := rtl/agd_pkg.sv rtl/agd_fifo.sv rtl/agd_skid.sv rtl/agd_axi_mgr_tags.sv \
  rtl/agd_axi_mgr_rsp.sv rtl/agd_axi_mgr.sv
AXI_MGR_SOURCES := $(AXI_MGR_RTL) dv/axi_mgr/agd_axi_mgr_tb.sv

$(BIN_axi_mgr): $(AXI_MGR_SOURCES) $(LINT_WAIVERS) dv/axi_mgr/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --main --exe --timing --top-module agd_axi_mgr_tb \
	  -Mdir build/axi_mgr $(AXI_MGR_SOURCES)
	$(call model_make,build/axi_mgr,Vagd_axi_mgr_tb)
