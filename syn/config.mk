# =============================================================================
# config.mk : OpenROAD flow settings for Chamois-TM blocks
# =============================================================================

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# -----------------------------------------------------------------------------
# Design and sources
# -----------------------------------------------------------------------------
# DESIGN_NAME is cht_tm or one unit top (cht_qm, cht_calendar, ...). A unit is
# read from rtl/<unit>/<unit>.f and built with the sizes of CHT_BUILD. A
# submodule can be run alone by naming its unit directory in UNIT_DIR and its
# parameters as name-value pairs in TOP_PARAMS.

export PLATFORM           = asap7
export DESIGN_NAME       ?= cht_tm
export CHT_BUILD         ?= large
# A run with its own sizes in TOP_PARAMS names them in CHT_SIZE (reduced)
CHT_SIZE                 ?= $(CHT_BUILD)
export DESIGN_NICKNAME    = $(DESIGN_NAME)_$(CHT_SIZE)

ifeq ($(DESIGN_NAME),cht_tm)
  FILE_LISTS = rtl/cht_tm.f rtl/common/syn.f
else
  UNIT_DIR  ?= $(patsubst cht_%,%,$(DESIGN_NAME))
  FILE_LISTS = rtl/$(UNIT_DIR)/$(UNIT_DIR).f rtl/common/syn.f
  # A unit top defaults to the large sizes, so a small run sets its CFG
  ifeq ($(CHT_BUILD),small)
    SIZE_PARAMS = CFG cht_pkg::CHT_SMALL
  endif
endif

# One level of nested -f lists, as used by the unit lists
RTL_FILES := $(shell cd $(REPO_DIR) && awk \
  '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' \
  $(FILE_LISTS) | awk 'NF > 0 && $$1 !~ /^\/\//')

export VERILOG_FILES      = $(addprefix $(REPO_DIR)/,$(RTL_FILES))
ifneq ($(findstring cht_reduced_pkg::,$(TOP_PARAMS)),)
  VERILOG_FILES          += $(SYN_DIR)/cht_reduced_pkg.sv
endif
export VERILOG_DEFINES    = -D CHT_BUILD_$(shell echo $(CHT_BUILD) | tr a-z A-Z)
export VERILOG_TOP_PARAMS = $(strip $(SIZE_PARAMS) $(TOP_PARAMS))
export SDC_FILE           = $(SYN_DIR)/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The generic abc pass is skipped (-noabc) and the adder map is left empty, so
# adders stay on the flow's Kogge-Stone carry map instead of full-adder cells.

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# slang gives every instance a module of its own unless told otherwise, so
# the 32 calendar groups, the ports of transmission selection and the editors
# would each be mapped by an abc call of their own. With instance caching
# identical instances share one module and are mapped once. The option is
# marked experimental in slang.
export SYNTH_SLANG_ARGS   = --disable-instance-caching=false

# The whole block keeps its hierarchy through mapping. Flattened, it is one
# netlist of several hundred thousand cells that a single abc call did not
# finish in over an hour, while kept modules are mapped one at a time and a
# module used by several instances (one editor per port) is mapped once.
# A unit run keeps its hierarchy only when asked (CHT_HIER=1).
CHT_HIER ?= 0
ifeq ($(DESIGN_NAME),cht_tm)
  export SYNTH_HIERARCHICAL = 1
else ifeq ($(CHT_HIER),1)
  export SYNTH_HIERARCHICAL = 1
endif

# -----------------------------------------------------------------------------
# Corners and memory macros
# -----------------------------------------------------------------------------

RAM_MACROS = fakeram7_2048x39   \
             fakeram7_256x256   \
             fakeram_256x128    \
             fakeram_256x64     \
             fakeram7_128x64    \
             fakeram7_64x256    \
             fakeregfile_128x64

export ADDITIONAL_LEFS    = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
RAM_LIBS                  = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LIBS    = $(RAM_LIBS)

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(RAM_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(RAM_LIBS)

# -----------------------------------------------------------------------------
# Split layout of transmission selection
# -----------------------------------------------------------------------------
# At reduced sizes the port module is laid out alone and then placed in
# cht_tx_select as a hard macro, with the abstract LEF, GDS and corner
# models of its run. The block keeps its power grid and wires to M5, so that
# the parent's M6 straps reach its M5 pins and the parent's wires can cross
# it on M6 and M7. Its port delays are those that the parent adds to each
# path through them (budget.tcl), and every such path is then timed whole in
# the parent through the block's models.

SPLIT_BLOCK               = cht_tx_select_port
SPLIT_RESULTS             = $(WORK_HOME)/results/$(PLATFORM)/$(SPLIT_BLOCK)_reduced/$(FLOW_VARIANT)
SPLIT_BUDGETS             = $(SPLIT_RESULTS)/port_budgets.tcl

ifeq ($(DESIGN_NAME)_$(CHT_SIZE),$(SPLIT_BLOCK)_reduced)
  export PDN_TCL          = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
  export MAX_ROUTING_LAYER = M5
  export CHT_PORT_BUDGETS = $(SPLIT_BUDGETS)
else ifeq ($(DESIGN_NAME)_$(CHT_SIZE),cht_tx_select_reduced)
  export SYNTH_BLACKBOXES = $(SPLIT_BLOCK)
  export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/blackbox.tcl
  export SPLIT_NETLIST    = $(SPLIT_RESULTS)/1_2_yosys.v
  export SPLIT_BUDGETS
  export ADDITIONAL_LEFS += $(SPLIT_RESULTS)/$(SPLIT_BLOCK).lef
  export ADDITIONAL_GDS  += $(SPLIT_RESULTS)/6_final.gds
  export WC_LIB_FILES    += $(SPLIT_RESULTS)/$(SPLIT_BLOCK)_WC.lib
  export BC_LIB_FILES    += $(SPLIT_RESULTS)/$(SPLIT_BLOCK)_BC.lib
  export PDN_TCL          = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
endif

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION   = 30

# The statistics unit, the stream filter and the meter are mostly RAM
# macros. At 30 % of cells and macros together their dies were mostly empty
# rows (57,405 fixed instances against 28,490 movable ones in the global
# placement of the statistics unit), and the detailed router's memory grows
# with the instances, so they are given denser cores.
# The queue manager's core was three times its cells' area at 30 %. The
# calendar has two macros, so 40 % shrinks its die without crowding them.
ifeq ($(DESIGN_NAME),cht_stats)
  # Laid out at reduced sizes. At 42 % its router passed 17 GB, and at 60 %
  # the macro placer found no legal tiling.
  CORE_UTILIZATION        = 52
else ifeq ($(DESIGN_NAME),cht_stream_filter)
  # Eight 166.6 um tall RAMs placed in one row need a die wider than tall
  CORE_UTILIZATION        = 45
  export CORE_ASPECT_RATIO = 0.8
else ifeq ($(DESIGN_NAME),cht_meter)
  # The halos of its 54 macros left no room for the cells at 50 %
  CORE_UTILIZATION        = 35
else ifeq ($(DESIGN_NAME),cht_qm)
  CORE_UTILIZATION        = 50
  # Hold repair to 0 ps left four flip-flop-to-output paths 1.8 ps short at
  # BC on extracted wires, so the repair aims 20 ps above 0
  export HOLD_SLACK_MARGIN = 20
else ifeq ($(DESIGN_NAME),cht_calendar)
  CORE_UTILIZATION        = 40
  # Its routed run missed hold at BC by 0.6 ps into a record RAM, as the
  # queue manager's did, so the repair aims 20 ps above 0 here too
  export HOLD_SLACK_MARGIN = 20
else ifeq ($(DESIGN_NAME)_$(CHT_SIZE),cht_tx_select_reduced)
  # The port module's die, 9,227 um^2, is over two thirds of the area that
  # 30 % counts, so 55 % leaves its cells about 30 % of the rest. The power
  # rings of the macro grid need 1.7 um between core and die, past the
  # default margin of 1 um (PDN-0351).
  CORE_UTILIZATION        = 55
  export CORE_MARGIN      = 2
endif
export PLACE_DENSITY      = 0.55
# A halo of 2 um left channels between the statistics RAMs too narrow for the
# power grid's M2 rails (PDN-0179), so every macro keeps 5 um clear
export MACRO_PLACE_HALO   = 5 5
export GDS_ALLOW_EMPTY    = fake.*

export TMPDIR             = /tmp

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

export PRE_DETAIL_ROUTE_TCL = $(SYN_DIR)/drt_threads.tcl
