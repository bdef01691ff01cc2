export PLATFORM = asap7

BRG_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
BRG_ROOT := $(abspath $(BRG_SYN_DIR)/..)

# design or unit
# UNIT names the top module. A unit takes the design file list, every package, and the
# files of its own folder, so a unit can be run before it joins rtl/brg.f.
UNIT ?= brg_top
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# file lists, with their -f includes expanded and other options dropped
BRG_EXPAND = $(foreach word,$(1),$(if $(filter %.f,$(word)),$(call BRG_LIST_FILES,$(word)),$(word)))
BRG_LIST_FILES = $(call BRG_EXPAND,$(filter-out -% +%,$(shell sed -e 's|//.*||' $(BRG_ROOT)/$(1) 2>/dev/null)))
BRG_DESIGN_FILES := $(call BRG_LIST_FILES,rtl/brg.f)
BRG_PACKAGES := $(patsubst $(BRG_ROOT)/%,%,$(wildcard $(BRG_ROOT)/rtl/*/*_pkg.sv))
BRG_UNIT_FILE := $(firstword $(wildcard $(BRG_ROOT)/rtl/*/$(UNIT).sv $(BRG_SYN_DIR)/test/$(UNIT).sv))
BRG_UNIT_DIR := $(patsubst %/,%,$(dir $(BRG_UNIT_FILE)))
BRG_UNIT_LIST := $(wildcard $(BRG_UNIT_DIR)/*.f)
BRG_UNIT_FILES := $(if $(BRG_UNIT_LIST),$(foreach list,$(BRG_UNIT_LIST),$(call BRG_LIST_FILES,$(patsubst $(BRG_ROOT)/%,%,$(list)))),$(patsubst $(BRG_ROOT)/%,%,$(BRG_UNIT_FILE)))

ifeq ($(BRG_UNIT_FILE),)
  $(error unit $(UNIT) not found in rtl/*/ or syn/test/)
endif

# the synthesis RAM wrappers take the place of the behavioral ones
BRG_SYN_FILES := \
  $(BRG_SYN_DIR)/ram/brg_ram_syn_pkg.sv \
  $(BRG_SYN_DIR)/ram/brg_ram_macro_1p.sv \
  $(BRG_SYN_DIR)/ram/brg_ram_macro_2p.sv \
  $(BRG_SYN_DIR)/ram/brg_ram_1p.sv \
  $(BRG_SYN_DIR)/ram/brg_ram_2p.sv
BRG_BEHAVIORAL_RAMS := rtl/lib/brg_ram_1p.sv rtl/lib/brg_ram_2p.sv

export VERILOG_FILES = $(BRG_SYN_FILES) \
  $(addprefix $(BRG_ROOT)/,$(sort $(filter-out $(BRG_BEHAVIORAL_RAMS),$(BRG_PACKAGES) $(BRG_DESIGN_FILES) $(BRG_UNIT_FILES))))
export SDC_FILE = $(BRG_SYN_DIR)/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# The full design is mapped one module at a time and keeps its hierarchy, because
# technology mapping of the flattened design takes hours. Timing is still taken on
# the whole netlist.
ifeq ($(UNIT),brg_top)
  export SYNTH_HIERARCHICAL = 1
endif

# instances whose parts are timed one by one
export BRG_SYN_PARTS = u_match

# macros the RAM wrappers can choose
BRG_MACROS := \
  fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(BRG_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BRG_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
# The macro libraries have one corner, which is used at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The halo stays at 2 um, which leaves a 4 um channel without rows between macros.
# With 3 um across the macros, clock tree synthesis put one of its cells in a channel,
# where legalization found no site (DPL-0036), with or without MACRO_BLOCKAGE_HALO of
# 2 um. Detailed routing takes memory in proportion to the die area, and a wider halo
# needs a larger die for the same macros.
export MACRO_PLACE_HALO = 2 2

# brg_ord_tbl places its 44 macros in columns with syn/ord_tbl_macros.tcl, on a die
# with little room besides, because detailed routing on the die of 30% utilization ran
# out of memory. The flow takes either a utilization or the areas, so the utilization
# is cleared.
ifeq ($(UNIT),brg_ord_tbl)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 172.854 155.52
  export CORE_AREA = 1.08 1.08 171.774 154.44
  export MACRO_PLACEMENT_TCL = $(BRG_SYN_DIR)/ord_tbl_macros.tcl
endif

# brg_mctl_purge has 3,260 ports, which need a die perimeter of about 313 um for the pins. At 40%
# its 6,000 cells give 181 um.
ifeq ($(UNIT),brg_mctl_purge)
  export CORE_UTILIZATION = 12
endif

# brg_host_tx_engine has 1,207 ports for 1,296 cells. At 40% its die has a perimeter of
# 85 um, and the pins did not fit at 20% either.
ifeq ($(UNIT),brg_host_tx_engine)
  export CORE_UTILIZATION = 15
endif

# The flit buffer size of brg_ram_2p has 16 macros with 212 pins each along one long
# side. Placed by the flow, the read mux gathered in one gap that most macros reached
# only across other macros, and global routing overflowed on M4 and M6.
# syn/macro_place_2p.tcl places the two macros of each column face to face across a
# channel of cell rows, in two tiers of four pairs.
ifeq ($(UNIT) $(strip $(VERILOG_TOP_PARAMS)),brg_ram_2p DEPTH 256 WIDTH 512)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 133 91.8
  export CORE_AREA = 1.08 1.08 131.92 90.72
  export MACRO_PLACEMENT_TCL = $(BRG_SYN_DIR)/macro_place_2p.tcl
  export BRG_MACRO_CHANNEL = 10
  export BRG_MACRO_TIER_GAP = 10
endif

# Hold is repaired with a margin, because the estimate used during repair differs from
# the extraction after routing by a few picoseconds.
export HOLD_SLACK_MARGIN ?= 30

# The flow's hold repair stops once it has inserted buffers for a fifth of the
# instances, which is too few where wide inputs load flops directly (brg_ingress_parse
# stopped there with 533 endpoints). syn/repair_hold.tcl raises the limit for the
# repairs after clock tree synthesis and after global routing.
export BRG_HOLD_BUFFER_PERCENT ?= 50
export PRE_CTS_TCL = $(BRG_SYN_DIR)/repair_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BRG_SYN_DIR)/repair_hold.tcl

# flops
# A flop whose synchronous set or reset acts whatever its enable gets a library gate at
# its D pin, so that technology mapping cannot merge the reset into the data cone (the
# reason is at the top of the map file).
export DFF_MAP_FILE = $(BRG_SYN_DIR)/brg_dff_map.v
