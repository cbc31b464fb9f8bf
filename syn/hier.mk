# HIERARCHICAL SYNTHESIS OF THE DEFAULT TOP
# A flat run of the default top did not finish beside layouts on a 24 GB machine. Each unit is
# synthesized as its own top, the adapter is synthesized with the units emptied to black boxes,
# and the netlists are linked and timed together. HIER_SYNTH names the units to synthesize again,
# and the others are taken from the netlists of an earlier run.
HIER_SYNTH ?= $(SYN_UNITS)
HIER_VARIANT := hier
HIER_RESULTS = $(SYN_BUILD)/results/asap7/$(1)/$(2)
HIER_NETLISTS = $(foreach unit,$(SYN_UNITS),$(call HIER_RESULTS,$(unit),default)/agd_hier_unit.v)
HIER_LOG = $(SYN_BUILD)/agd_adapter_$(HIER_VARIANT).log
HIER_TOP_RESULTS = $(call HIER_RESULTS,agd_adapter,$(HIER_VARIANT))
HIER_FLOW = $(SYN_FLOW) AGD_TOP=agd_adapter AGD_CFG=default FLOW_VARIANT=$(HIER_VARIANT)

.PHONY: synth-hier

# Units are synthesized one at a time, and the floorplan, timing report and netlist of each
# unit run in the background while the next unit is synthesized.
synth-hier: syn-flow-check
	@mkdir -p $(SYN_BUILD); \
	failed=""; \
	for unit in $(HIER_SYNTH); do \
	  log=$(SYN_BUILD)/$${unit}_default.log; \
	  summary=$(SYN_BUILD)/$${unit}_default.hier; \
	  rm -f $$summary $(call SYN_REPORTS,$${unit},default)/agd_synth_timing.rpt; \
	  echo "synth $$unit default, log in $$log"; \
	  if ! $(SYN_FLOW) AGD_TOP=$$unit AGD_CFG=default clean_synth clean_floorplan synth > $$log 2>&1; then \
	    echo "$$unit: synthesis failed"; failed="$$failed $$unit"; continue; \
	  fi; \
	  ( $(SYN_FLOW) AGD_TOP=$$unit AGD_CFG=default 2_1_floorplan >> $$log 2>&1 && \
	    $(SYN_FLOW) AGD_TOP=$$unit AGD_CFG=default run RUN_SCRIPT=$(abspath syn/synth_timing.tcl) \
	      RUN_LOG_NAME_STEM=agd_synth_timing >> $$log 2>&1 && \
	    $(SYN_FLOW) AGD_TOP=$$unit AGD_CFG=default run RUN_SCRIPT=$(abspath syn/hier_unit.tcl) \
	      RUN_LOG_NAME_STEM=agd_hier_unit >> $$log 2>&1 && \
	    syn/timing_summary.sh synth $(call SYN_REPORTS,$${unit},default)/agd_synth_timing.rpt || \
	    echo "$$unit: flow failed" ) > $$summary 2>&1 & \
	done; \
	wait; \
	for unit in $(HIER_SYNTH); do \
	  summary=$(SYN_BUILD)/$${unit}_default.hier; \
	  if [[ -f $$summary ]]; then cat $$summary; fi; \
	  if [[ -f $$summary ]] && grep -q 'flow failed' $$summary; then failed="$$failed $$unit"; fi; \
	done; \
	if [[ -n $$failed ]]; then echo "not synthesized:$$failed"; exit 1; fi
	@$(MAKE) --no-print-directory -s $(HIER_NETLISTS)
	@echo "synth agd_adapter with the units as black boxes, log in $(HIER_LOG)"
	@rm -f $(call SYN_REPORTS,agd_adapter,$(HIER_VARIANT))/agd_synth_timing.rpt
	@$(HIER_FLOW) clean_synth $(HIER_TOP_RESULTS)/1_1_yosys_canonicalize.rtlil > $(HIER_LOG) 2>&1 && \
	  $(HIER_FLOW) AGD_UNITS="$(SYN_UNITS)" run-yosys \
	    RUN_YOSYS_ARGS="-c $(abspath syn/hier_top.tcl)" >> $(HIER_LOG) 2>&1 && \
	  $(HIER_FLOW) $(HIER_TOP_RESULTS)/1_2_yosys.v >> $(HIER_LOG) 2>&1 || \
	  { grep -m 5 -iE '^(error|.*\berror:)' $(HIER_LOG) || tail -n 5 $(HIER_LOG); \
	    echo "agd_adapter: top synthesis failed"; exit 1; }
	@echo "link and time the netlists of the top and $(words $(SYN_UNITS)) units"
	@$(HIER_FLOW) AGD_UNIT_NETLISTS="$(HIER_NETLISTS)" run RUN_SCRIPT=$(abspath syn/hier_timing.tcl) \
	  RUN_LOG_NAME_STEM=agd_synth_timing >> $(HIER_LOG) 2>&1 || \
	  { grep -m 5 -iE '^(error|.*\berror:)' $(HIER_LOG) || tail -n 5 $(HIER_LOG); \
	    echo "agd_adapter: linked timing failed"; exit 1; }
	@syn/timing_summary.sh synth $(call SYN_REPORTS,agd_adapter,$(HIER_VARIANT))/agd_synth_timing.rpt

# Unit netlist after the gate sizing of the floorplan stage
$(SYN_BUILD)/results/asap7/%/default/agd_hier_unit.v: $(SYN_BUILD)/results/asap7/%/default/2_1_floorplan.odb
	@echo "write the netlist of $*"
	@$(SYN_FLOW) AGD_TOP=$* AGD_CFG=default run RUN_SCRIPT=$(abspath syn/hier_unit.tcl) \
	  RUN_LOG_NAME_STEM=agd_hier_unit >> $(SYN_BUILD)/$*_default.log 2>&1 || \
	  { tail -n 5 $(SYN_BUILD)/$*_default.log; echo "$*: no netlist written"; rm -f $@; exit 1; }
