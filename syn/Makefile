# =============================================================================
# Makefile : synthesis, pre-layout timing and layout of Chamois-TM
# =============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -o pipefail -c
export TMPDIR := /tmp

FLOW_HOME  ?= /opt/orfs/flow
REPO_DIR   := $(abspath $(CURDIR)/..)
BUILD_DIR  := $(REPO_DIR)/build/syn
CONFIG     := $(CURDIR)/config.mk

# The machine is shared, so the flow takes at most MAX_CORES of nproc
MAX_CORES  ?= 2
NUM_CORES  := $(shell cores=$$(nproc); echo $$(( cores < $(MAX_CORES) ? cores : $(MAX_CORES) )))

UNITS      := cht_time_base cht_regs cht_stream_filter cht_meter cht_regulator cht_qm cht_calendar cht_stats \
              cht_tx_select cht_editor

FLOW        = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CONFIG) WORK_HOME=$(BUILD_DIR) NUM_CORES=$(NUM_CORES)
STA_EXE    := $(shell command -v sta)

# Build, hierarchy and size of a unit run
BUILD      ?= large
HIER       ?= 0
SIZE       ?= $(BUILD)

.PHONY: synth synth-small synth-large synth-violators synth-unit synth-units macros pnr pnr-units pnr-reduced \
        pnr-small pnr-timing pnr-report clean

# -----------------------------------------------------------------------------
# Synthesis and pre-layout timing
# -----------------------------------------------------------------------------
# $(1) design top, $(2) build, $(3) 1 to keep the hierarchy of a unit. OpenSTA
# runs inside the flow's environment so that it reads the same corner
# libraries, netlist and SDC as the layout. A run given CHT_SIZE (reduced)
# is kept under that name by the flow.

define synth_and_time
	@test -x "$(STA_EXE)" || { echo "OpenSTA (sta) is not on PATH"; exit 1; }
	$(FLOW) DESIGN_NAME=$(1) CHT_BUILD=$(2) CHT_HIER=$(3) synth
	$(FLOW) DESIGN_NAME=$(1) CHT_BUILD=$(2) CHT_HIER=$(3) OPENROAD_EXE=$(STA_EXE) \
	  RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=1_3_sta run
	@cat $(BUILD_DIR)/reports/asap7/$(1)_$(or $(CHT_SIZE),$(2))/base/synth_summary.txt
endef

# The whole design, so every path between units is timed as it is built
synth: synth-small synth-large

synth-small:
	$(call synth_and_time,cht_tm,small)

synth-large:
	$(call synth_and_time,cht_tm,large)

# Setup violators of the whole block's netlist from synth-small or synth-large,
# and the worst path apart from the pins of VIOLATORS_THROUGH, for example
# BUILD=large VIOLATORS_THROUGH="u_calendar/g_group*/check_open"
synth-violators:
	@case "$(BUILD)" in small|large) ;; *) echo "BUILD must be small or large"; exit 1;; esac
	$(FLOW) DESIGN_NAME=cht_tm CHT_BUILD=$(BUILD) OPENROAD_EXE=$(STA_EXE) \
	  VIOLATORS_THROUGH='$(VIOLATORS_THROUGH)' RUN_SCRIPT=$(CURDIR)/violators.tcl \
	  RUN_LOG_NAME_STEM=1_4_violators run
	@cat $(BUILD_DIR)/reports/asap7/cht_tm_$(BUILD)/base/synth_violators.txt

# A submodule also takes UNIT_DIR and TOP_PARAMS (config.mk), for example
# UNIT=cht_calendar_staging UNIT_DIR=calendar TOP_PARAMS="ENTRIES 32"
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<top module>"; exit 1; }
	@case "$(BUILD)" in small|large) ;; *) echo "BUILD must be small or large"; exit 1;; esac
	$(call synth_and_time,$(UNIT),$(BUILD),$(HIER))

synth-units:
	@for unit in $(UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || exit 1; \
	done

# RAM macros of every unit and of the whole block in both builds, counted
# from the wrappers' tiling in a Yosys elaboration without synthesis
macros:
	@cd $(REPO_DIR) && for build in small large; do \
	  for unit in $(UNITS) cht_tm; do \
	    CHT_UNIT=$$unit CHT_BUILD=$$build yosys -q -c syn/macros.tcl || exit 1; \
	  done; \
	done

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Every design is routed from the same config and SDC, smallest first, and
# then timed at both corners on its extracted wires (route_sta.tcl). Each
# run is capped at PNR_MEMORY_GB of address space, so that a run too large
# for the machine fails on its own. A failed run is recorded and the next
# one is started, and the target fails at the end.

PNR_MEMORY_GB ?= 12

# Threads of detailed routing, the flow's NUM_CORES when empty
export DRT_THREADS ?=

# Units at the large build's sizes, all under 40,000 cells
PNR_UNITS     := cht_time_base cht_editor cht_stream_filter cht_regs

# Units past 40,000 cells at the large build's sizes, and the statistics
# unit, whose RAM macros are past the router's memory, are laid out with the
# reduced configurations of cht_reduced_pkg.sv, whose names follow the units
PNR_REDUCED   := cht_stats cht_calendar cht_qm cht_regulator cht_tx_select cht_meter

reduced_cfg    = CFG cht_reduced_pkg::$(shell echo $(patsubst cht_%,%,$(1)) | tr a-z A-Z)

PNR_LOG        = $(BUILD_DIR)/logs/asap7/$(1)/base
PNR_RESULTS    = $(BUILD_DIR)/results/asap7/$(1)/base
PNR_ABSTRACT   = $(call PNR_RESULTS,$(1)_$(2))/$(1).lef -nt $(call PNR_RESULTS,$(1)_$(2))/5_route.odb

# $(1) design top, $(2) build, $(3) run name, $(4) top parameters, $(5) other
# flow variables, $(6) 1 for a hard macro, whose abstract is then written by
# the flow unless one newer than the routed design is there
PNR_LIMIT      = prlimit --as=$$(( $(PNR_MEMORY_GB) * 1024 * 1024 * 1024 ))
PNR_FLOW       = $(PNR_LIMIT) $(FLOW) DESIGN_NAME=$(1) CHT_BUILD=$(2) CHT_SIZE=$(3) TOP_PARAMS="$(4)" $(5)

define pnr_run
	@mkdir -p $(call PNR_LOG,$(1)_$(3))
	@echo "pnr $(1)_$(3) start $$(date -u +%H:%M:%S)"
	-@/usr/bin/time -v -o $(call PNR_LOG,$(1)_$(3))/pnr_time.txt \
	  $(PNR_FLOW) route \
	  > $(call PNR_LOG,$(1)_$(3))/pnr.log 2>&1 && \
	  $(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/route_sta.tcl RUN_LOG_NAME_STEM=5_4_route_sta run \
	  >> $(call PNR_LOG,$(1)_$(3))/pnr.log 2>&1 $(if $(6),&& { test $(call PNR_ABSTRACT,$(1),$(3)) \
	  || $(PNR_FLOW) generate_abstract >> $(call PNR_LOG,$(1)_$(3))/pnr.log 2>&1; }); \
	  echo $$? > $(call PNR_LOG,$(1)_$(3))/pnr_rc.txt
	@echo "pnr $(1)_$(3) end $$(date -u +%H:%M:%S) rc $$(cat $(call PNR_LOG,$(1)_$(3))/pnr_rc.txt)"

endef

# Transmission selection is laid out as two designs, its port module alone
# and then the rest with the port module's abstract as a hard macro
# (config.mk). The block's port delays are measured on the two synthesized
# netlists first (budget.tcl), and the parent's run reads the abstract that
# the block's run has just written.
SPLIT_UNIT     := cht_tx_select
SPLIT_BLOCK    := cht_tx_select_port
SPLIT_DIR      := tx_select
SPLIT_PARENT   = DESIGN_NAME=$(SPLIT_UNIT) CHT_BUILD=large CHT_SIZE=reduced \
                 TOP_PARAMS="$(call reduced_cfg,$(SPLIT_UNIT))"

define pnr_budgets
	@mkdir -p $(call PNR_LOG,$(SPLIT_BLOCK)_reduced)
	-@$(PNR_LIMIT) $(FLOW) DESIGN_NAME=$(SPLIT_BLOCK) CHT_BUILD=large CHT_SIZE=reduced UNIT_DIR=$(SPLIT_DIR) \
	  $(call PNR_RESULTS,$(SPLIT_BLOCK)_reduced)/1_2_yosys.v > $(call PNR_LOG,$(SPLIT_BLOCK)_reduced)/budget.log 2>&1 && \
	  $(PNR_LIMIT) $(FLOW) $(SPLIT_PARENT) $(call PNR_RESULTS,$(SPLIT_UNIT)_reduced)/1_2_yosys.v \
	  >> $(call PNR_LOG,$(SPLIT_BLOCK)_reduced)/budget.log 2>&1 && \
	  $(PNR_LIMIT) $(FLOW) $(SPLIT_PARENT) OPENROAD_EXE=$(STA_EXE) RUN_SCRIPT=$(CURDIR)/budget.tcl \
	  RUN_LOG_NAME_STEM=1_4_budget run >> $(call PNR_LOG,$(SPLIT_BLOCK)_reduced)/budget.log 2>&1

endef

# $(1) unit of PNR_REDUCED
pnr_reduced    = $(if $(filter $(SPLIT_UNIT),$(1)),$(pnr_budgets) \
                   $(call pnr_run,$(SPLIT_BLOCK),large,reduced,,UNIT_DIR=$(SPLIT_DIR),1)) \
                 $(call pnr_run,$(1),large,reduced,$(call reduced_cfg,$(1)))

PNR_DESIGNS    = $(addsuffix _large,$(PNR_UNITS)) \
                 $(foreach unit,$(PNR_REDUCED),$(if $(filter $(SPLIT_UNIT),$(unit)),$(SPLIT_BLOCK)_reduced) $(unit)_reduced)
PNR_ABSTRACTS  = $(if $(filter $(SPLIT_UNIT),$(PNR_REDUCED)),--abstract $(SPLIT_BLOCK)_reduced)

pnr:
	$(foreach unit,$(PNR_UNITS),$(call pnr_run,$(unit),large,large,))
	$(foreach unit,$(PNR_REDUCED),$(call pnr_reduced,$(unit)))
	python3 $(CURDIR)/pnr_report.py $(BUILD_DIR) $(PNR_DESIGNS) $(PNR_ABSTRACTS)

pnr-units:
	$(foreach unit,$(PNR_UNITS),$(call pnr_run,$(unit),large,large,))

pnr-reduced:
	$(foreach unit,$(PNR_REDUCED),$(call pnr_reduced,$(unit)))

# The small build whole (742,562 cells) is past the memory of the machine,
# so it is run apart from pnr to record the stage it reaches under the cap
pnr-small:
	$(call pnr_run,cht_tm,small,small,)
	-python3 $(CURDIR)/pnr_report.py $(BUILD_DIR) cht_tm_small

# Timing of one routed design alone, as the last step of pnr_run
pnr-timing:
	@test -n "$(UNIT)" || { echo "pnr-timing needs UNIT=<top module>"; exit 1; }
	$(FLOW) DESIGN_NAME=$(UNIT) CHT_BUILD=$(BUILD) CHT_SIZE=$(SIZE) \
	  TOP_PARAMS="$(if $(filter reduced,$(SIZE)),$(if $(filter-out $(SPLIT_BLOCK),$(UNIT)),$(call reduced_cfg,$(UNIT))))" \
	  RUN_SCRIPT=$(CURDIR)/route_sta.tcl RUN_LOG_NAME_STEM=5_4_route_sta run

pnr-report:
	python3 $(CURDIR)/pnr_report.py $(BUILD_DIR) $(PNR_DESIGNS) $(PNR_ABSTRACTS)

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# Restructure equivalence
# -----------------------------------------------------------------------------
# Each target proves a restructured unit equal, cycle for cycle, to the
# revision before the change. Both revisions are taken from git into
# build/equiv, or the later one is the working tree where no commit is
# given, and Yosys pairs their registers one to one (restructure_equiv.tcl,
# which takes the arguments below as CHT_ variables). EQUIV_GATE_DIR
# replaces the later revision by another source tree, for example a copy
# with a deliberate fault.

EQUIV_DIR          := $(REPO_DIR)/build/equiv
EQUIV_MEMORY_GB    ?= 4
CALENDAR_BEFORE    := 219d3f5d412e6e0bcb89df6e6a7831c1549df46e
CALENDAR_GROUPS    := e5523f6e28e4921ad4a569815aeea93ec31363f8
TX_SELECT_BEFORE   := 219d3f5d412e6e0bcb89df6e6a7831c1549df46e
TX_SELECT_PORTS    := 4c028334a341a655f3329a46511a79c69202cd25
CALENDAR_PHASE     := e63212e9e35e14c41c28649de0f681aa777412e1
CALENDAR_OPEN      := 8fea15472dab203ee1500d2ff17b589d37be3565
DEFICIT_BEFORE     := 79d2393c5e3df957e525b7cc4811adad811ef998
DEFICIT_AFTER      := f4586d830f8c8714e73a9cd9d1365e0976a9e80d
AHEAD_BEFORE       := 9d39be3fd2cc7f0874dfa4843937b2296be1ef85
AHEAD_AFTER        := a9a6620842a61fff5ace4a400e65349212d3d037

.PHONY: equiv-calendar equiv-tx-select equiv-calendar-phase equiv-calendar-open \
        equiv-tx-select-deficit equiv-tx-select-ahead

# $(1) commit
define equiv_tree
	@mkdir -p $(EQUIV_DIR)/$(1)
	@test -f $(EQUIV_DIR)/$(1)/rtl/cht_tm.f || \
	  git -C $(REPO_DIR) archive $(1) rtl syn | tar -x -C $(EQUIV_DIR)/$(1)
endef

# Arguments of restructure_equiv.tcl, cleared from the environment first
EQUIV_VARS         := CHT_TOP CHT_LISTS CHT_FILES CHT_PARAMS CHT_BLACK_BOXES CHT_MEMORY_MAP \
                      CHT_CONST_FLOPS CHT_COPIES CHT_COPY_SCOPE CHT_SLICES CHT_SLICES_DOWN \
                      CHT_REPEATS CHT_RENAMES CHT_DIFFERENCES CHT_SUMS CHT_BLACKLIST CHT_DEPTH CHT_LAST

# $(1) run name, $(2) earlier commit, $(3) later commit or empty for the
# working tree, and the target's EQUIV_ARGS
define equiv_run
	$(call equiv_tree,$(2))
	$(if $(3),$(call equiv_tree,$(3)))
	cd $(EQUIV_DIR) && env $(addprefix -u ,$(EQUIV_VARS)) CHT_NAME=$(1) CHT_GOLD=$(EQUIV_DIR)/$(2) \
	  CHT_GATE=$(or $(EQUIV_GATE_DIR),$(if $(3),$(EQUIV_DIR)/$(3),$(REPO_DIR))) \
	  $(EQUIV_ARGS) \
	  prlimit --as=$$(( $(EQUIV_MEMORY_GB) * 1024 * 1024 * 1024 )) \
	  yosys -q -l $(EQUIV_DIR)/$(1).log -c $(CURDIR)/restructure_equiv.tcl
	@grep -q "Equivalence successfully proven" $(EQUIV_DIR)/$(1).log
endef

# Calendar at the reduced configuration, 64 slots in 2 groups. The record
# RAM macros stay black boxes.
EQUIV_CALENDAR     := CHT_TOP=cht_calendar CHT_LISTS="rtl/calendar/calendar.f rtl/common/syn.f" \
                      CHT_FILES=syn/cht_reduced_pkg.sv CHT_PARAMS=CFG=cht_reduced_pkg::CALENDAR \
                      CHT_BLACK_BOXES=$(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib \
                      CHT_COPIES=2

# Slot registers and their widths in one group of 32 slots
SLOT_REGISTERS     := valid_q 32 due_q 32 busy_q 32 passed_q 32 head_mark_q 32 check_q 32 \
                      key_q 1024 rank_q 96

# Per-port registers of transmission selection and their widths at one port.
# free_fraction and free_time drive no output and are gone from the earlier
# revision after the clean-up, so they are not paired.
PORT_REGISTERS     := free_fraction 16 free_time 32 hold_count 4 outstanding 17 port_open 1 \
                      projected_ns 32 projected_slack 16 \
                      u_gate.budget_current 16 u_gate.budget_start 32 u_gate.budget_upcoming 16 \
                      u_gate.budget_view 25 u_gate.current 79 u_gate.fetch 7 u_gate.fetch_pending 1 \
                      u_gate.final_view 25 u_gate.fits 8 u_gate.in_flight 1 u_gate.remain_current 16 \
                      u_gate.remain_rate 16 u_gate.remain_start 32 u_gate.remain_upcoming 16 \
                      u_gate.remain_view 25 u_gate.snap_current_end 32 u_gate.snap_lead_time 32 \
                      u_gate.snap_rate 16 u_gate.snap_upcoming_end 32 u_gate.snap_view 25 \
                      u_gate.start_time 64 u_gate.state 2 u_gate.upcoming 79 u_gate.upcoming_valid 1 \
                      u_shaper.credit 272 u_shaper.deficit 144 u_shaper.pointer 3

# List fetch registers, moved from the gate engine to the top
MOVED_REGISTERS    := fetched fetched_port fetched_valid read_port_q read_valid_q sync_q sync_valid_q \
                      u_fetch_arb.priority_mask

# The slot registers of the flat revision are named as the slices of the groups
equiv-calendar: EQUIV_ARGS = $(EQUIV_CALENDAR) CHT_COPY_SCOPE="g_group[%d].u_group." \
                             CHT_SLICES="$(SLOT_REGISTERS)"
equiv-calendar:
	$(call equiv_run,calendar_groups,$(CALENDAR_BEFORE),$(CALENDAR_GROUPS))

# At 2 ports, because the revision before the change does not elaborate at 1.
# Registers without reset and with constant data become constants, which
# clears the unused port bits of the dequeue request that only the later
# revision compares. The later revision's top wires of the blacklisted names
# repeat the outputs of its port modules. A charge reaches the same port in
# both revisions three cycles after the dequeue register, so the proof looks
# four cycles back, and the budgets, products of paired registers, are
# proved last.
equiv-tx-select: EQUIV_ARGS = CHT_TOP=cht_tx_select \
                              CHT_LISTS="rtl/tx_select/tx_select.f rtl/common/syn.f" \
                              CHT_FILES=syn/cht_reduced_pkg.sv CHT_PARAMS=CFG=cht_reduced_pkg::TX_SELECT \
                              CHT_CONST_FLOPS=1 CHT_COPIES=2 CHT_COPY_SCOPE="g_port[%d].u_port." \
                              CHT_SLICES="$(PORT_REGISTERS)" CHT_SLICES_DOWN=u_gate.start_time \
                              CHT_RENAMES="$(foreach register,$(MOVED_REGISTERS),$(register) u_gate.$(register))" \
                              CHT_BLACKLIST="free_fraction free_time outstanding port_open projected_ns projected_slack" \
                              CHT_DEPTH=4 \
                              CHT_LAST="$(foreach port,0 1,$(foreach register,budget_current budget_upcoming,g_port[$(port)].u_port.u_gate.$(register)))"
equiv-tx-select:
	$(call equiv_run,tx_select_ports,$(TX_SELECT_BEFORE),$(TX_SELECT_PORTS))

# The single scan phase register of the earlier revision, 3 bits, is formed
# again as one copy per group
equiv-calendar-phase: EQUIV_ARGS = $(EQUIV_CALENDAR) CHT_REPEATS="phase_q 3"
equiv-calendar-phase:
	$(call equiv_run,calendar_phase,$(CALENDAR_PHASE),)

# The check gate copies have no register to pair with, but each group's
# check_open pin is paired, and equiv_simple follows a copy back through its
# flip-flop to the paired signals of the cycle before. Every copy resets
# open, as the earlier gate is with the turn set and the check FIFO and the
# pipeline empty, so the state after reset is one in which the pairs agree.
equiv-calendar-open: EQUIV_ARGS = $(EQUIV_CALENDAR)
equiv-calendar-open:
	$(call equiv_run,calendar_open,$(CALENDAR_OPEN),)

# The shaper alone, without memory mapping. The visited class pick is left
# unpaired, because the later revision forms it also in cycles without a
# visit, where the earlier one holds it at zero. The later revision is the
# change itself, because the shaper has since gained a pointer per channel.
equiv-tx-select-deficit: EQUIV_ARGS = CHT_TOP=cht_tx_select_shaper \
                                      CHT_LISTS="rtl/tx_select/tx_select.f rtl/common/syn.f" \
                                      CHT_MEMORY_MAP=0 CHT_BLACKLIST="visit_level visit_pick visited"
equiv-tx-select-deficit:
	$(call equiv_run,tx_select_deficit,$(DEFICIT_BEFORE),$(DEFICIT_AFTER))

# The whole unit at 1 port. The advance register has moved into the port
# module. The later revision keeps all_ahead, Xa less sync_q of the cycle
# before, where the earlier one keeps sync_previous, so all_ahead is paired
# with the earlier projected_all less sync_previous. Both are zero after
# reset, and every pair then follows from the pairs of the cycle before.
# settle_time, R + h of a hold, is paired with the sum of the earlier
# hold_rise_time and holdover_q. All three lack a reset and are read only
# while a hold has lasted a cycle.
equiv-tx-select-ahead: EQUIV_ARGS = CHT_TOP=cht_tx_select \
                                    CHT_LISTS="rtl/tx_select/tx_select.f rtl/common/syn.f" \
                                    CHT_FILES=syn/cht_reduced_pkg.sv CHT_PARAMS=CFG=cht_reduced_pkg::TX_SELECT \
                                    CHT_RENAMES="g_port[0].u_port.advance advance" \
                                    CHT_DIFFERENCES="g_port[0].u_port.all_ahead 32 g_port[0].u_port.projected_all sync_previous" \
                                    CHT_SUMS="g_port[0].u_port.u_gate.settle_time 32 g_port[0].u_port.u_gate.hold_rise_time g_port[0].u_port.u_gate.holdover_q"
equiv-tx-select-ahead:
	$(call equiv_run,tx_select_ahead,$(AHEAD_BEFORE),$(AHEAD_AFTER))

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
# The small build's netlist replays a stimulus recorded from the RTL test
# gate_smoke, and the testbench then checks its outputs in place of the RTL.
# gate runs the netlist in Icarus from unknown state, gate-verilator in
# Verilator from random state, and gate-netlist is the Icarus step alone, which
# checks that no output is unknown after reset. gate-rtl runs the same flow
# with the RTL standing in for the netlist, then checks that traces with a
# flipped output bit fail. GATE_NETLIST points at another netlist, GATE_CYCLES
# cuts the netlist run short to measure its speed, GATE_FLOPS=behavioral takes
# generated flip-flop models instead of the PDK's in Icarus, and
# GATE_MEMORY_GB caps each Yosys, Verilator and compiler process.
#
# In Verilator the logic cells become assignments of their Liberty functions
# and the flip-flops processes, because Verilator inlines the PDK's cell models
# (GATE_CELLS=stdcell) instance by instance, in over twice the memory on a
# unit netlist, and the whole netlist did not build that way. GATE_CELLS=liberty
# has Yosys flatten the netlist with the same functions instead. GATE_CXX and
# GATE_OPT are the compiler of the Verilator model and its optimization. On a
# unit netlist clang at -O0 compiled in a third of the CPU time of gcc at -O0
# and in half its memory, but clang 14 rejects the -fcoroutines flag that the
# testbench's timing support passes, so gcc is the default. -O0 keeps the
# compile short, and -O1 was not timed to its end.

GATE_RESULTS    := $(BUILD_DIR)/results/asap7/cht_tm_small/base
GATE_NETLIST    ?= $(firstword $(wildcard $(GATE_RESULTS)/1_synth.v $(GATE_RESULTS)/1_2_yosys.v) \
                   $(GATE_RESULTS)/1_2_yosys.v)
GATE_DIR        ?= build/gate
GATE_SEED       ?= 7
GATE_CYCLES     ?= 0
GATE_FLOPS      ?= pdk
GATE_CELLS      ?= functions
GATE_OPT        ?= -O0
GATE_CXX        ?= g++
GATE_MEMORY_GB  ?= 8
GATE_RUN        =  cd $(REPO_DIR) && GATE_DIR=$(GATE_DIR) GATE_SEED=$(GATE_SEED) \
                   GATE_CYCLES=$(GATE_CYCLES) GATE_FLOPS=$(GATE_FLOPS) \
                   GATE_CELLS=$(GATE_CELLS) GATE_OPT=$(GATE_OPT) GATE_CXX=$(GATE_CXX) \
                   GATE_MEMORY_GB=$(GATE_MEMORY_GB) \
                   GATE_NETLIST=$(abspath $(GATE_NETLIST)) \
                   FLOW_HOME=$(FLOW_HOME) JOBS=$(NUM_CORES) bash dv/gate/run_gate.sh

.PHONY: gate gate-rtl gate-netlist gate-verilator gate-check-netlist

gate-check-netlist:
	@test -s "$(GATE_NETLIST)" || { echo "no netlist at $(GATE_NETLIST): run make -C syn synth-small or set GATE_NETLIST"; exit 1; }

gate: gate-check-netlist
	$(GATE_RUN) record
	$(GATE_RUN) bench-netlist
	$(GATE_RUN) replay-netlist

# The Icarus stage alone, from the last recorded stimulus
gate-netlist: gate-check-netlist
	$(GATE_RUN) bench-netlist

gate-verilator: gate-check-netlist
	$(GATE_RUN) record
	$(GATE_RUN) bench-verilator
	$(GATE_RUN) replay-verilator

gate-rtl:
	$(GATE_RUN) record
	$(GATE_RUN) bench-rtl
	$(GATE_RUN) replay-rtl
	$(GATE_RUN) replay-corrupt
