# GATE-LEVEL TESTS OF THE SMALL NETLIST
# make gate runs the link test on two netlists under Verilator and the reset from unknown
# state under Icarus. Both take the synthesis netlist of make synth SYN_CFG=small.
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST ?= $(SYN_BUILD)/results/asap7/agd_adapter/small/1_2_yosys.v
GATE_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIBERTY = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_,AO_RVT_TT_nldm_211120.lib.gz \
  INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib \
  SIMPLE_RVT_TT_nldm_211120.lib.gz)
GATE_TEST ?= bringup
GATE_SEED ?= 1
GATE_TIMEOUT ?= 14400
GATE_LINK_BIN := $(GATE_BUILD)/link/Vagd_link_tb
GATE_PKG_LIB := $(GATE_BUILD)/link/pkg/Vagd_link_pkg_vectors__ALL.a
GATE_X_SIM := $(GATE_BUILD)/x/agd_gate_xtb.vvp

# Netlist warnings are expected, and the C++ of 700,000 cells is compiled at low
# optimization to keep the build within the hour.
GATE_VERILATOR_FLAGS := --timescale 1ns/1ps --x-assign unique --x-initial unique \
  --build-jobs $(NPROC) -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

.PHONY: gate gate-link gate-x

gate:
	@status=0; \
	$(MAKE) --no-print-directory gate-link || status=1; \
	$(MAKE) --no-print-directory gate-x || status=1; \
	exit $$status

$(GATE_NETLIST):
	@echo "no netlist $@, run make synth SYN_CFG=small first"
	@exit 1

# CELL MODELS
# Verilator cannot run the table primitives of the PDK models, so the netlist is flattened
# with cell models built from the Liberty functions. A cell without a function stops it.
$(GATE_BUILD)/agd_adapter_small_flat.v: $(GATE_NETLIST) syn/fakeram_stubs.sv
	@mkdir -p $(GATE_BUILD)
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1; }
	@echo "flatten $(GATE_NETLIST) with Liberty cell functions"
	@$(YOSYS) -q -l $(GATE_BUILD)/flatten.log -p "read_liberty -ignore_miss_func $(GATE_LIBERTY); \
	  read_verilog -sv -lib syn/fakeram_stubs.sv; read_verilog $(GATE_NETLIST); \
	  hierarchy -check -top agd_adapter_small; flatten; opt_clean -purge; write_verilog -noattr $@" > /dev/null

# LINK TEST UNDER VERILATOR
$(GATE_PKG_LIB): rtl/agd_pkg.sv dv/link/agd_link_pkg_vectors.sv
	$(VERILATOR) $(GATE_VERILATOR_FLAGS) --cc --build --top-module agd_link_pkg_vectors \
	  -Mdir $(GATE_BUILD)/link/pkg rtl/agd_pkg.sv dv/link/agd_link_pkg_vectors.sv

$(GATE_LINK_BIN): $(GATE_BUILD)/agd_adapter_small_flat.v dv/gate/agd_gate_adapter.sv dv/gate/agd_gate_macros.sv \
  dv/link/agd_link_tb.sv $(LINK_CPP) $(LINK_HEADERS) $(GATE_PKG_LIB)
	$(VERILATOR) $(GATE_VERILATOR_FLAGS) --cc --exe --build --top-module agd_link_tb -Mdir $(GATE_BUILD)/link \
	  $(LINK_SMALL_FLAGS) -CFLAGS -Ipkg -CFLAGS -I$(CURDIR)/sw -LDFLAGS pkg/Vagd_link_pkg_vectors__ALL.a \
	  -LDFLAGS -lz rtl/agd_pkg.sv dv/gate/agd_gate_macros.sv $(GATE_BUILD)/agd_adapter_small_flat.v \
	  dv/gate/agd_gate_adapter.sv dv/link/agd_link_tb.sv $(LINK_CPP)

# Both ends must deliver messages, so a bench that moves nothing fails.
gate-link: $(GATE_LINK_BIN)
	@log=$(GATE_BUILD)/link_$(GATE_TEST)_$(GATE_SEED).log; \
	echo "gate link test $(GATE_TEST), seed $(GATE_SEED), log in $$log"; \
	timeout $(GATE_TIMEOUT) $(GATE_LINK_BIN) +test=$(GATE_TEST) +seed=$(GATE_SEED) +verilator+seed+$(GATE_SEED) \
	  +verilator+rand+reset+2 > $$log 2>&1 || true; \
	grep -E '^(PASS|FAIL) |messages delivered' $$log || true; \
	delivered=$$(awk '/messages delivered/ { for (i = 2; i <= NF; i++) if ($$i == "messages") print $$(i - 1) }' $$log); \
	if grep -q '^TEST PASSED' $$log && [[ $$(wc -w <<< "$$delivered") -eq 2 ]] && \
	  ! grep -qw 0 <<< "$$delivered"; then \
	  echo "gate link test passed"; \
	else \
	  echo "gate link test failed"; exit 1; \
	fi

# RESET FROM UNKNOWN STATE UNDER ICARUS
# The wrapper is flattened to plain Verilog because Icarus does not read the package.
$(GATE_BUILD)/x/agd_gate_xwrap.v: dv/gate/agd_gate_xwrap.sv syn/agd_adapter_small.sv syn/fakeram_stubs.sv $(RTL_FILES)
	@mkdir -p $(GATE_BUILD)/x
	@$(YOSYS) -q -l $(GATE_BUILD)/x/xwrap.log -p "read_slang -f $(RTL_LIST) syn/fakeram_stubs.sv \
	  syn/agd_adapter_small.sv dv/gate/agd_gate_xwrap.sv --top agd_gate_xwrap \
	  --blackboxed-module agd_adapter_small --ignore-assertions --ignore-timing; \
	  hierarchy -top agd_gate_xwrap; proc; opt_clean; \
	  setparam -unset Cfg -unset PhysLanes agd_gate_xwrap/t:agd_adapter_small; \
	  write_verilog -noattr $@" > /dev/null

$(GATE_X_SIM): $(GATE_NETLIST) $(GATE_BUILD)/x/agd_gate_xwrap.v dv/gate/agd_gate_xtb.sv dv/gate/agd_gate_macros.sv
	@test -d "$(GATE_STDCELL)" || { echo "no PDK cell models in $(GATE_STDCELL)"; exit 1; }
	@echo "compile the netlist with the PDK cell models in Icarus"
	@iverilog -g2012 -o $@ -s agd_gate_xtb dv/gate/agd_gate_xtb.sv $(GATE_BUILD)/x/agd_gate_xwrap.v \
	  dv/gate/agd_gate_macros.sv $(GATE_NETLIST) $(wildcard $(GATE_STDCELL)/*RVT*.v) $(GATE_STDCELL)/empty.v \
	  > $(GATE_BUILD)/x/compile.log 2>&1 || { tail -n 20 $(GATE_BUILD)/x/compile.log; rm -f $@; exit 1; }

gate-x: $(GATE_X_SIM)
	@log=$(GATE_BUILD)/x/reset_from_x.log; \
	echo "gate reset from X, log in $$log"; \
	timeout $(GATE_TIMEOUT) vvp -n $(GATE_X_SIM) > $$log 2>&1 || true; \
	grep -E '^(ERROR|TEST)' $$log | head -n 12 || true; \
	grep -q '^TEST PASSED' $$log || { echo "gate reset from X failed"; exit 1; }
