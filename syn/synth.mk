# SYNTHESIS AND LAYOUT
SYN_BUILD := $(abspath $(or $(BUILD),build)/syn)
SYN_CORES ?= 4
SYN_CFG ?= default
PNR_TOP ?= agd_adapter
SYN_UNITS ?= agd_crc_gen agd_crc_chk agd_packer agd_replay agd_lane_dist agd_deskew \
  agd_unpacker agd_credit agd_link_mgr agd_sideband agd_regs agd_reconfig agd_remote \
  agd_axi_sub agd_axi_mgr

SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES) \
  TMPDIR=/tmp
SYN_REPORTS = $(SYN_BUILD)/reports/asap7/$(1)/$(2)

# Synthesis and floorplan-stage timing of one top, with its summary line.
# $(1) top module, $(2) configuration
define syn_measure
mkdir -p $(SYN_BUILD); \
rm -f $(call SYN_REPORTS,$(1),$(2))/agd_synth_timing.rpt; \
echo "synth $(1) $(2), log in $(SYN_BUILD)/$(1)_$(2).log"; \
if $(SYN_FLOW) AGD_TOP=$(1) AGD_CFG=$(2) clean_synth clean_floorplan 2_1_floorplan \
    > $(SYN_BUILD)/$(1)_$(2).log 2>&1 && \
  $(SYN_FLOW) AGD_TOP=$(1) AGD_CFG=$(2) run RUN_SCRIPT=$(abspath syn/synth_timing.tcl) \
    RUN_LOG_NAME_STEM=agd_synth_timing >> $(SYN_BUILD)/$(1)_$(2).log 2>&1; then \
  syn/timing_summary.sh synth $(call SYN_REPORTS,$(1),$(2))/agd_synth_timing.rpt; \
else \
  grep -m 5 -iE '^(error|.*\berror:)' $(SYN_BUILD)/$(1)_$(2).log || tail -n 5 $(SYN_BUILD)/$(1)_$(2).log; \
  echo "$(1): flow failed"; \
  false; \
fi
endef

.PHONY: synth synth-unit synth-units pnr syn-flow-check

syn-flow-check:
	@test -n "$${FLOW_HOME:-}" -a -f "$${FLOW_HOME:-}/Makefile" || { echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1; }

synth: syn-flow-check
	@$(call syn_measure,agd_adapter,$(SYN_CFG))

synth-unit: syn-flow-check
	@test -n "$(UNIT)" || { echo "set UNIT to a module name"; exit 1; }
	@$(call syn_measure,$(UNIT),$(SYN_CFG))

# A unit that fails is listed and the others still run.
synth-units: syn-flow-check
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  ( $(call syn_measure,$${unit},$(SYN_CFG)) ) || failed="$$failed $$unit"; \
	done; \
	if [[ -n $$failed ]]; then echo "not measured:$$failed"; exit 1; fi

# Layout always uses the small configuration.
pnr: syn-flow-check
	@mkdir -p $(SYN_BUILD)
	@rm -f $(call SYN_REPORTS,$(PNR_TOP),small)/agd_pnr_check.rpt
	@echo "pnr $(PNR_TOP) small, log in $(SYN_BUILD)/$(PNR_TOP)_small.log"
	@$(SYN_FLOW) AGD_TOP=$(PNR_TOP) AGD_CFG=small finish > $(SYN_BUILD)/$(PNR_TOP)_small.log 2>&1 || \
	  { tail -n 20 $(SYN_BUILD)/$(PNR_TOP)_small.log; echo "$(PNR_TOP): flow failed"; exit 1; }
	@$(SYN_FLOW) AGD_TOP=$(PNR_TOP) AGD_CFG=small run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) \
	  RUN_LOG_NAME_STEM=agd_pnr_check >> $(SYN_BUILD)/$(PNR_TOP)_small.log 2>&1
	@syn/timing_summary.sh pnr $(call SYN_REPORTS,$(PNR_TOP),small)/agd_pnr_check.rpt
