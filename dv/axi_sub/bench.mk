BENCHES += axi_sub
BIN_axi_sub := build/axi_sub/Vagd_axi_sub_tb

AXI_SUB_TESTS := random quiesce toggle close tags tag_return bstall rate linkdown flush reset
TESTS += $(foreach test,$(AXI_SUB_TESTS),axi_sub:$(test):1) axi_sub:random:2 axi_sub:linkdown:2 \
  axi_sub:flush:2

AXI_SUB_SOURCES := rtl/agd_pkg.sv rtl/agd_fifo.sv rtl/agd_ram_1r1w.sv rtl/agd_axi_sub_first.sv rtl/agd_axi_sub_tags.sv \
  rtl/agd_axi_sub_order.sv rtl/agd_axi_sub_rd.sv rtl/agd_axi_sub_wdata.sv rtl/agd_axi_sub_wresp.sv \
  rtl/agd_axi_sub.sv dv/axi_sub/agd_axi_sub_tb.sv

$(BIN_axi_sub): $(AXI_SUB_SOURCES) $(LINT_WAIVERS) dv/axi_sub/bench.mk
	$(VERILATOR) $(VERILATOR_FLAGS) --main --exe --timing --top-module agd_axi_sub_tb \
	  -Mdir build/axi_sub $(AXI_SUB_SOURCES)
	$(call model_make,build/axi_sub,Vagd_axi_sub_tb)
