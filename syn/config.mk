SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# DESIGN SELECTION
# Each top reads only the files its modules are found in, so a unit can be measured before
# the whole file list elaborates. The small top is the wrapper in syn/, and a small unit gets
# its Cfg parameter on the frontend command line.
AGD_TOP ?= agd_adapter
AGD_CFG ?= default
ifeq ($(filter default small,$(AGD_CFG)),)
  $(error AGD_CFG must be default or small)
endif
unit_files = $(if $(1),$(addprefix $(REPO_DIR)/,$(shell cd $(REPO_DIR) && syn/unit_files.sh $(1))))

# UNIT INSTANCES
# A unit whose size depends on more than Cfg is laid out at chosen instances of the small top.
# AGD_INSTANCE names one, and the run is kept apart under that name.
AGD_INSTANCE ?=
instance_params.agd_packer_queue.vc0 = Cfg agd_pkg::AgdSmallCfg Vc 0
instance_params.agd_packer_queue.vc1 = Cfg agd_pkg::AgdSmallCfg Vc 1
instance_params.agd_packer_queue.vc2 = Cfg agd_pkg::AgdSmallCfg Vc 2
instance_params.agd_packer_queue.vc3 = Cfg agd_pkg::AgdSmallCfg Vc 3
instance_params.agd_packer_queue.vc6 = Cfg agd_pkg::AgdSmallCfg Vc 6
instance_params.agd_unpacker_asm.vc0 = Cfg agd_pkg::AgdSmallCfg Vc 0
instance_params.agd_unpacker_asm.vc1 = Cfg agd_pkg::AgdSmallCfg Vc 1
instance_params.agd_unpacker_asm.vc2 = Cfg agd_pkg::AgdSmallCfg Vc 2
# The receive buffer takes no Cfg. A one-slot entry is 128 bits, a five-slot one 640, and the
# small configuration has 64 entries per VC.
instance_params.agd_unpacker_rxbuf.vc0 = Width 128 Depth 64
instance_params.agd_unpacker_rxbuf.vc1 = Width 640 Depth 64
ifneq ($(AGD_INSTANCE),)
  ifeq ($(AGD_CFG),default)
    $(error AGD_INSTANCE is only laid out in the small configuration)
  endif
  ifeq ($(strip $(instance_params.$(AGD_TOP).$(AGD_INSTANCE))),)
    $(error no instance $(AGD_INSTANCE) of $(AGD_TOP))
  endif
endif

export PLATFORM = asap7
export DESIGN_NICKNAME = $(AGD_TOP)
export FLOW_VARIANT = $(AGD_CFG)$(if $(AGD_INSTANCE),_$(AGD_INSTANCE))

ifeq ($(AGD_TOP)-$(AGD_CFG),agd_adapter-small)
  export DESIGN_NAME = agd_adapter_small
  export VERILOG_FILES := $(call unit_files,agd_adapter) $(SYN_DIR)/agd_adapter_small.sv
else
  export DESIGN_NAME = $(AGD_TOP)
  export VERILOG_FILES := $(call unit_files,$(AGD_TOP))
  ifneq ($(AGD_INSTANCE),)
    export VERILOG_TOP_PARAMS = $(instance_params.$(AGD_TOP).$(AGD_INSTANCE))
  else ifeq ($(AGD_CFG),small)
    export VERILOG_TOP_PARAMS = Cfg agd_pkg::AgdSmallCfg
  endif
endif
ifeq ($(strip $(VERILOG_FILES)),)
  $(error no source file for $(AGD_TOP))
endif

# Commit of the RTL, written into the layout report
export AGD_COMMIT ?=

export SDC_FILE = $(SYN_DIR)/constraint.sdc
# Minimum delay of the inputs in ps, read by the constraints and by the scripts that refer the
# inputs to the clock tree after CTS
export AGD_INPUT_DELAY_MIN = 50

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MEMORY MACROS
# Every macro that agd_ram_1p and agd_ram_1r1w can select. The fake macros have one Liberty
# view, which serves both corners.
RAM_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram_256x64 fakeram7_256x256 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
# Settings of one unit are looked up by its name, with the instance appended where it has one.
unit_key = $(AGD_TOP)$(if $(AGD_INSTANCE),.$(AGD_INSTANCE))

# The stream and coherence ports are mostly wide registered ports, so their pins and not their
# cells set the size of their die. The die is square with a quarter more edge than the pins take
# on the 48 nm tracks of M4 and M5, which leaves room for the corners and the power straps. The
# stream port keeps two tracks per pin, because pins on every track left it congested next to
# its edges. The coherence port puts its pins on every track, because on the die of two tracks
# per pin its clock tree was so deep that hold repair at WC reached its limit.
port_pins.agd_str_port = 2513
port_pins.agd_coh_port = 7207
pin_tracks.agd_str_port = 2
pin_tracks.agd_coh_port = 1
ifneq ($(port_pins.$(AGD_TOP)),)
  die_side := $(shell awk 'BEGIN { printf "%.3f", $(port_pins.$(AGD_TOP)) * $(pin_tracks.$(AGD_TOP)) * 0.048 * 1.25 / 4 }')
  core_side := $(shell awk 'BEGIN { printf "%.3f", $(die_side) - 2 }')
  export DIE_AREA = 0 0 $(die_side) $(die_side)
  export CORE_AREA = 2 2 $(core_side) $(core_side)
  export PLACE_PINS_ARGS = -min_distance $(pin_tracks.$(AGD_TOP)) -min_distance_in_tracks
  ifeq ($(pin_tracks.$(AGD_TOP)),1)
    clock_pin_alone.$(AGD_TOP) = 1
  endif
else
  # The five-slot receive buffer is mostly RAM macros, and at 40% detailed placement found no
  # legal site for 19 of the hold buffers packed between them.
  core_utilization.agd_unpacker_rxbuf.vc1 = 30
  # Detailed routing of the deskew lanes at 40% stalled twice in its first pass, with memory
  # growing past 9 GB, although global routing left no overflow.
  core_utilization.agd_deskew = 30
  # Detailed placement in CTS found no legal site for the hold buffers of the AXI subordinate
  # (21,694 of them) at 40%.
  core_utilization.agd_axi_sub = 30
  export CORE_UTILIZATION = $(or $(core_utilization.$(unit_key)),40)
  export CORE_ASPECT_RATIO = 1
  export CORE_MARGIN = 2
  # Pins go on every track, because the crossbar and the wide ports of other units bring more
  # pins than a die at this utilization has room for at the default spacing of two tracks.
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
  clock_pin_alone.agd_axi_sub = 1
endif
# With pins on every track the clock wire met the message pins beside it at the die edge (two M5
# spacing violations in the coherence port, and again in the AXI subordinate), so there the clock
# pin is placed first, in the middle of the bottom edge, and the other pins keep 1 um away from it.
ifneq ($(clock_pin_alone.$(AGD_TOP)),)
  export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/clock_pin.tcl
endif
export PLACE_DENSITY = 0.60
# Macros keep 2 um around them, and tapcell cuts the rows 2 um from each macro, so neighbouring
# macros end up 4 um apart with no row between them. The AXI subordinate packs 25 register-file
# macros that way, and detailed placement in CTS found no legal site within reach for the hold
# buffers of the pins inside the array. With 5 um, 6 um of rows lie between neighbours.
macro_halo.agd_axi_sub = 5 5
export MACRO_PLACE_HALO = $(or $(macro_halo.$(unit_key)),2 2)

# TIMING REPAIR
# Hold buffers allowed, in percent of the cells. The coherence port reached 60% with 108.8 ps
# of hold still missing at WC, most of it on the message registers behind its input ports, and
# gets the most that repair_timing accepts.
hold_buffer_percent.agd_coh_port = 100
export AGD_HOLD_BUFFER_PERCENT = $(or $(hold_buffer_percent.$(unit_key)),60)
# Hold is repaired for 10 ps more than it needs, because detailed routing still took up to
# 4.8 ps from paths repaired to exactly zero after global routing (agd_replay at WC, the five-slot
# receive buffer at BC).
export HOLD_SLACK_MARGIN = 10
export PRE_CTS_TCL = $(SYN_DIR)/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr_hold.tcl
