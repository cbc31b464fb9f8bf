# SYNTHESIS AND LAYOUT
SYN_BUILD := $(abspath $(or $(BUILD),build)/syn)
SYN_CORES ?= 4
SYN_CFG ?= default
SYN_UNITS ?= agd_crc_gen agd_crc_chk agd_packer agd_replay agd_lane_dist agd_deskew \
  agd_unpacker agd_credit agd_link_mgr agd_sideband agd_regs agd_reconfig agd_remote \
  agd_axi_sub agd_axi_mgr

# The flow's own make is not safe in parallel, so it runs on one job slot and stops at its first
# error, also under the parallel make of the layouts.
SYN_FLOW = $(MAKE) --no-print-directory -j1 --no-keep-going -f $(FLOW_HOME)/Makefile \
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

# LAYOUT
# Layout always uses the small configuration. Its top is far past the 40,000 cells up to which a
# block is laid out whole, so plain make pnr lays out every entry of PNR_UNITS on its own,
# PNR_JOBS at a time and the largest first, and fails if any of them misses. PNR_TOP (with
# PNR_INSTANCE) lays out one entry. PNR_INSTANCE picks an instance of a unit whose size depends
# on more than Cfg (see syn/config.mk), and a PNR_UNITS entry names one as unit:instance.
PNR_TOP ?=
PNR_INSTANCE ?=
# Detailed routing of the largest units peaks at 13 to 15 GB, so two of them at once do not fit
# a 24 GB machine. Raise PNR_JOBS only with more memory.
PNR_JOBS ?= 1
PNR_UNITS ?= agd_reconfig agd_remote agd_sideband agd_link_mgr agd_packer_queue:vc0 \
  agd_unpacker_asm:vc0 agd_packer_xbar agd_unpacker_asm:vc1 agd_unpacker_asm:vc2 agd_crc_gen \
  agd_crc_chk agd_unpacker_rxbuf:vc0 agd_packer_alloc agd_str_port agd_coh_port agd_credit \
  agd_lane_dist agd_unpacker_rxbuf:vc1 agd_regs agd_status agd_unpacker_route agd_packer_queue:vc1 \
  agd_replay agd_axi_mgr agd_axi_sub agd_deskew agd_packer_queue:vc3 agd_packer_queue:vc2 \
  agd_packer_queue:vc6
pnr_entries = $(if $(PNR_TOP),$(PNR_TOP)$(if $(PNR_INSTANCE),:$(PNR_INSTANCE)),$(PNR_UNITS))
pnr_goal = pnr-layout.$(subst :,.,$(1))
reverse = $(if $(1),$(call reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))
# Commit of the RTL and flow settings that are laid out
PNR_COMMIT := $(shell git rev-parse --short HEAD 2>/dev/null)$(if $(shell git status \
  --porcelain -- rtl syn 2>/dev/null),-modified)
pnr_variant = small$(if $(2),_$(2))

# Full flow and check of one unit. $(1) top module, $(2) instance or empty
define pnr_run
mkdir -p $(SYN_BUILD); \
rm -f $(call SYN_REPORTS,$(1),$(call pnr_variant,$(1),$(2)))/agd_pnr_check.rpt; \
log=$(SYN_BUILD)/$(1)_$(call pnr_variant,$(1),$(2)).log; \
echo "pnr $(1) $(call pnr_variant,$(1),$(2)), log in $$log"; \
if $(SYN_FLOW) AGD_TOP=$(1) AGD_CFG=small AGD_INSTANCE=$(2) finish > $$log 2>&1 && \
  $(SYN_FLOW) AGD_TOP=$(1) AGD_CFG=small AGD_INSTANCE=$(2) AGD_COMMIT=$(PNR_COMMIT) run \
    RUN_SCRIPT=$(abspath syn/pnr_check.tcl) RUN_LOG_NAME_STEM=agd_pnr_check >> $$log 2>&1; then \
  syn/timing_summary.sh pnr $(call SYN_REPORTS,$(1),$(call pnr_variant,$(1),$(2)))/agd_pnr_check.rpt; \
else \
  tail -n 20 $$log; \
  echo "$(1): flow failed"; \
  false; \
fi
endef

.PHONY: pnr-table

# Every entry is run even after one fails, and the table then lists each entry with its result.
pnr: syn-flow-check
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) --output-sync=target \
	  $(foreach entry,$(call reverse,$(pnr_entries)),$(call pnr_goal,$(entry))) || status=1; \
	syn/pnr_table.sh $(SYN_BUILD)/reports/asap7 $(pnr_entries) || status=1; \
	exit $$status

pnr-layout.%: syn-flow-check
	@$(call pnr_run,$(firstword $(subst ., ,$*)),$(word 2,$(subst ., ,$*)))

# PNR_TABLE_FORMAT=rst or md prints the rows of the timing note or of README.md.
PNR_TABLE_FORMAT ?= text
pnr-table:
	@syn/pnr_table.sh $(if $(filter-out text,$(PNR_TABLE_FORMAT)),--$(PNR_TABLE_FORMAT)) \
	  $(SYN_BUILD)/reports/asap7 $(PNR_UNITS)
