# One unit of the cluster on ASAP7, chosen by UNIT

UNIT ?= ring_stop

PNR_HOME := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_HOME := $(abspath $(PNR_HOME)/../rtl)

# Unit table: top module and file list
ring_stop_TOP    = lnc_ring_stop
ring_stop_LIST   = ring
ring_master_TOP  = lnc_ring_master
ring_master_LIST = ring
node_TOP         = lnc_node
node_LIST        = node
home_TOP         = lnc_home
home_LIST        = home
io_bridge_TOP    = lnc_io_bridge
io_bridge_LIST   = io
power_TOP        = lnc_power
power_LIST       = power
regs_TOP         = lnc_regs
regs_LIST        = regs

# The whole cluster at the proof configuration, synthesized only, for the
# gate-level test
cluster_TOP      = lnc_cluster
cluster_LIST     = cluster
cluster_CFG      = FormalCfg

ifeq ($($(UNIT)_TOP),)
  $(error unknown UNIT $(UNIT))
endif

# Each file list includes common.f first and then names the unit's own files
UNIT_SOURCES := $(shell sed -e '/^-F/d' -e '/^\s*$$/d' -e '/^#/d' $(RTL_HOME)/common.f $(RTL_HOME)/$($(UNIT)_LIST).f)

export PLATFORM         = asap7
export DESIGN_NAME      = $($(UNIT)_TOP)
export DESIGN_NICKNAME  = lnc_$(UNIT)
export VERILOG_FILES    = $(addprefix $(RTL_HOME)/,$(UNIT_SOURCES))
export VERILOG_DEFINES  = -D LNC_ASAP7_MACROS
export VERILOG_TOP_PARAMS = Cfg lnc_pkg::$(or $($(UNIT)_CFG),LayoutCfg)
export SDC_FILE         = $(PNR_HOME)/unit.sdc

# Arrays over 4,096 bits sit on the fakeram and fakeregfile macros
MACRO_NAMES = $(basename $(notdir $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef $(PLATFORM_DIR)/lef/fakeregfile_*.lef)))
export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# The home's state cache macros are placed by hand, with their pins facing
# open rows (see home_macros.tcl)
home_MACRO_PLACEMENT = $(PNR_HOME)/home_macros.tcl
export MACRO_PLACEMENT_TCL = $($(UNIT)_MACRO_PLACEMENT)

# Slow corner for synthesis and setup, fast corner for hold
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The reset port is timed from clock tree synthesis on, and hold is
# repaired once more after the clock tree
export PRE_CTS_TCL      = $(PNR_HOME)/reset_delay.tcl
export POST_CTS_TCL     = $(PNR_HOME)/hold_repair.tcl

# A ring stop is mostly ports, so its die is sized for the pins, and its
# pins take every track. Elsewhere they keep the flow's spacing of two
# tracks, because pins on every track left spacing violations on M4 at the
# home's edge.
ring_stop_UTILIZATION = 25
ring_stop_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION = $(or $($(UNIT)_UTILIZATION),45)
export PLACE_PINS_ARGS  = $($(UNIT)_PINS_ARGS)
export PLACE_DENSITY    ?= 0.60
export HOLD_SLACK_MARGIN ?= 20

# The node's and the home's repair aims for 50 ps of setup slack, because its core inputs
# carry long chains of hold buffers whose wires the global route estimate
# underrates (an input into the L2's write data lost 29 ps to detailed routing).
node_SETUP_MARGIN = 50
home_SETUP_MARGIN = 50
export SETUP_SLACK_MARGIN ?= $(or $($(UNIT)_SETUP_MARGIN),20)
