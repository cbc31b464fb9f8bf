# GATE-LEVEL TESTS OF THE SMALL NETLIST
# make gate runs both tests under Icarus on the synthesis netlist of make synth SYN_CFG=small.
# The wrappers of dv/gate are flattened to plain Verilog by Yosys, because Icarus does not
# read the package.
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST ?= $(SYN_BUILD)/results/asap7/agd_adapter/small/1_2_yosys.v
GATE_LIBERTY = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_,AO_RVT_TT_nldm_211120.lib.gz \
  INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib \
  SIMPLE_RVT_TT_nldm_211120.lib.gz)
GATE_SEED ?= 1
GATE_TIMEOUT ?= 14400
GATE_LINK_SIM := $(GATE_BUILD)/link/agd_gate_link_tb.vvp
GATE_X_SIM := $(GATE_BUILD)/x/agd_gate_xtb.vvp

# Wrapper around the netlist: $(1) module, $(2) output file
define gate_wrapper
@mkdir -p $(dir $(2))
@$(YOSYS) -q -l $(2:.v=.log) -p "read_slang -f $(RTL_LIST) syn/fakeram_stubs.sv \
  syn/agd_adapter_small.sv dv/gate/$(1).sv --top $(1) \
  --blackboxed-module agd_adapter_small --ignore-assertions --ignore-timing; \
  hierarchy -top $(1); proc; opt_clean; setparam -unset Cfg -unset PhysLanes $(1)/t:agd_adapter_small; \
  write_verilog -noattr $(2)" > /dev/null
endef

.PHONY: gate gate-link gate-x

gate:
	@status=0; \
	$(MAKE) --no-print-directory gate-x || status=1; \
	$(MAKE) --no-print-directory gate-link || status=1; \
	exit $$status

$(GATE_NETLIST):
	@echo "no netlist $@, run make synth SYN_CFG=small first"
	@exit 1

# CELL MODELS
# Cell models are built from the Liberty functions of the RVT libraries, and a cell without a
# function is left out, so a netlist that uses one does not compile. The reset test takes them
# with every flop unknown. The link test gives every flop of one cell type the same random start
# value, so no data path starts unknown, as in the RTL benches. The netlist is not flattened
# into the models, because Icarus took more than 20 minutes to emit the single flat scope and
# did not finish.
# Each Liberty flop comes in with a second register for its inverted state, which no pin reads.
# It is purged, because the random start value would otherwise go on that register and leave
# the output register unknown.
$(GATE_BUILD)/agd_cells.v:
	@mkdir -p $(GATE_BUILD)
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1; }
	@$(YOSYS) -q -l $(GATE_BUILD)/cells.log -p "read_liberty -ignore_miss_func $(GATE_LIBERTY); \
	  opt_clean -purge; write_verilog -noattr $@; setundef -init -random $(GATE_SEED); \
	  write_verilog -noattr $(GATE_BUILD)/agd_cells_init.v" > /dev/null

$(GATE_BUILD)/agd_cells_init.v: $(GATE_BUILD)/agd_cells.v
	@test -s $@ || { echo "missing $@"; exit 1; }

# LINK TEST
$(GATE_BUILD)/link/agd_gate_end.v: dv/gate/agd_gate_end.sv syn/agd_adapter_small.sv syn/fakeram_stubs.sv $(RTL_FILES)
	$(call gate_wrapper,agd_gate_end,$@)

$(GATE_LINK_SIM): $(GATE_NETLIST) $(GATE_BUILD)/agd_cells_init.v $(GATE_BUILD)/link/agd_gate_end.v \
  dv/gate/agd_gate_link_tb.sv dv/gate/agd_gate_macros.sv
	@echo "compile the link testbench in Icarus"
	@iverilog -g2012 -o $@ -s agd_gate_link_tb dv/gate/agd_gate_link_tb.sv $(GATE_BUILD)/link/agd_gate_end.v \
	  dv/gate/agd_gate_macros.sv $(GATE_BUILD)/agd_cells_init.v $(GATE_NETLIST) \
	  > $(GATE_BUILD)/link/compile.log 2>&1 || { tail -n 20 $(GATE_BUILD)/link/compile.log; rm -f $@; exit 1; }

gate-link: $(GATE_LINK_SIM)
	@log=$(GATE_BUILD)/link/link.log; \
	echo "gate link test, log in $$log"; \
	timeout $(GATE_TIMEOUT) vvp -n $(GATE_LINK_SIM) > $$log 2>&1 || true; \
	grep -E '^(ERROR|TEST|link up|end )' $$log | head -n 30 || true; \
	grep -q '^TEST PASSED' $$log || { echo "gate link test failed"; exit 1; }

# RESET FROM UNKNOWN STATE
$(GATE_BUILD)/x/agd_gate_xwrap.v: dv/gate/agd_gate_xwrap.sv syn/agd_adapter_small.sv syn/fakeram_stubs.sv $(RTL_FILES)
	$(call gate_wrapper,agd_gate_xwrap,$@)

$(GATE_X_SIM): $(GATE_NETLIST) $(GATE_BUILD)/agd_cells.v $(GATE_BUILD)/x/agd_gate_xwrap.v dv/gate/agd_gate_xtb.sv \
  dv/gate/agd_gate_macros.sv
	@echo "compile the reset testbench in Icarus"
	@iverilog -g2012 -o $@ -s agd_gate_xtb dv/gate/agd_gate_xtb.sv $(GATE_BUILD)/x/agd_gate_xwrap.v \
	  dv/gate/agd_gate_macros.sv $(GATE_BUILD)/agd_cells.v $(GATE_NETLIST) \
	  > $(GATE_BUILD)/x/compile.log 2>&1 || { tail -n 20 $(GATE_BUILD)/x/compile.log; rm -f $@; exit 1; }

gate-x: $(GATE_X_SIM)
	@log=$(GATE_BUILD)/x/reset_from_x.log; \
	echo "gate reset from X, log in $$log"; \
	timeout $(GATE_TIMEOUT) vvp -n $(GATE_X_SIM) > $$log 2>&1 || true; \
	grep -E '^(ERROR|TEST)' $$log | head -n 12 || true; \
	grep -q '^TEST PASSED' $$log || { echo "gate reset from X failed"; exit 1; }
