##############################################
Chamois-TM synthesis and pre-layout timing
##############################################

1. Flow
=======

The design is synthesized by Yosys with the slang front end through the
stock OpenROAD flow for ASAP7 with RVT cells, and the netlist is timed by
OpenSTA. The flow settings are kept in ``syn/config.mk`` and the constraints
in ``syn/constraint.sdc``. RAMs larger than 4,096 bits are tiled onto the
PDK's fakeram macros by the RAM wrappers when ``SYNTHESIS`` is defined.

The whole block is synthesized in both builds, so every path between units
is timed as it is built. A unit can also be synthesized alone, at the
large build's sizes unless ``BUILD=small`` is given, in which case its CFG
parameter is set to the small configuration.

A unit run is flattened before mapping unless ``HIER=1`` is given. The whole block instead keeps its
hierarchy through technology mapping (``SYNTH_HIERARCHICAL`` in the flow),
because the flattened block goes to abc as one netlist, and that single call
did not finish in over an hour on the small build. With the hierarchy kept,
every module above 1,000 NAND2 equivalents is mapped by its own abc call
and smaller modules are flattened into their parents. The netlist is still
timed whole by OpenSTA, so every path that crosses a unit boundary is
timed. Logic is not optimized across a kept boundary, so a constant that
enters a unit through a port (such as the top bits of an identifier in the
small build) is not propagated into it, and the whole-block cell count is
somewhat higher than that of a flattened run. The make targets are listed
in the following table. Each run leaves ``synth_summary.txt``, full path
reports and JSON path lists in
``build/syn/reports/asap7/<design>_<build>/base/``.

==================================  ===========================================
Target                              Design
==================================  ===========================================
``make -C syn synth``               cht_tm, small build and then large build
``make -C syn synth-small``         cht_tm, small build
``make -C syn synth-large``         cht_tm, large build
``make -C syn synth-unit UNIT=u``   One unit top at the large build's sizes,
                                    flattened
``BUILD=small``, ``HIER=1``         Options of ``synth-unit``: the small
                                    build's sizes, and the unit's own
                                    submodules kept through mapping
``UNIT_DIR=d TOP_PARAMS="P v"``     Options of ``synth-unit``: a submodule
                                    u of rtl/d with top parameter P set to v
``make -C syn pnr``                 Every unit to detailed routing and
                                    timing, smallest first (section 5)
``make -C syn pnr-units``           The units under 40,000 cells at the
                                    large build's sizes
``make -C syn pnr-reduced``         The larger units at reduced sizes
``make -C syn pnr-small``           cht_tm small build whole, under the
                                    memory cap
``make -C syn pnr-timing UNIT=u``   Timing of a routed unit alone
                                    (``SIZE=reduced`` for a reduced run)
``make -C syn pnr-report``          The layout results table
==================================  ===========================================

The summary of a run gives the cell count, the number of RAM macros of each
kind, the area, the worst setup and hold slack at each corner, the three
worst setup paths at the slow corner (port paths included), and the three
worst setup paths of each kind: register to register, input to register,
register to output and input to output. An input or output path ending on
a RAM macro pin counts as one to or from a register.

2. Corners and constraints
==========================

The two timing corners are listed in the following table.

======  ========  ======  ===========  ==================
Corner  Cells     Supply  Temperature  Check that decides
======  ========  ======  ===========  ==================
WC      SS, NLDM  0.63 V  100 C        Setup
BC      FF, NLDM  0.77 V  25 C         Hold
======  ========  ======  ===========  ==================

The constraints are listed in the following table. Every port other than a
clock has a minimum and a maximum delay. The APB clock rate is not fixed by
the requirements, so pclk is constrained at 100 MHz.

============================  ==================================
Item                          Value
============================  ==================================
clk period                    2,083 ps (480 MHz)
pclk period                   10,000 ps, asynchronous to clk
Core input delay, max / min   1,042 ps / 50 ps
Core output delay, max / min  1,042 ps / -50 ps
APB input delay, max / min    5,000 ps / 50 ps
APB output delay, max / min   5,000 ps / -50 ps
============================  ==================================

Timing before layout has ideal clocks, no wire load and no buffering, so a
net of high fanout is timed with its full pin load on one driver. Recovery
and removal checks on the asynchronous resets are left to layout, because
the reset nets are unbuffered until then. In a unit run the port delays of
both sides of a path add up to one period, so a path that runs
combinationally from an input port to an output port cannot meet setup
there. These paths are listed apart, and their real budget is seen only in a
run of the whole block, where they end on registers. Every flip-flop that
drives an output port directly misses hold at BC by up to 12 ps against the
-50 ps minimum output delay. Hold buffers are inserted by the layout flow,
and no hold miss is left in the routed units (section 5.2).

3. Unit results
===============

The cell count, area including RAM macros and worst slacks of each unit run
are given in the following table. Slacks are in picoseconds, and negative
values are misses. Each row was measured by
``make -C syn synth-unit UNIT=<unit>``. Apart from cht_calendar and
cht_meter, the rows were measured on earlier revisions of the units, as
noted under the table. No other row was re-measured after the
frames-in-flight count was added to cht_qm.

=================  =======  ======  ===========  ========  ===================  =======
Unit               Cells    Macros  Area (um^2)  Setup WC  Reg-to-reg setup WC  Hold BC
=================  =======  ======  ===========  ========  ===================  =======
cht_time_base      1,120    0       156.8        501       1,296                -12
cht_editor         9,326    0       1,328.5      -172      1,070                -12
cht_tx_select      390,906  2       51,503       -526      127                  -6
cht_stream_filter  11,324   8       28,335.4     -28       1,352                -12
cht_regs           36,593   0       4,682.2      451       1,335                -12
cht_qm             159,578  120     299,958      112       521                  -12
cht_calendar       438,678  16      59,972.9     -419      320                  14
cht_meter          105,499  52      119,244.7    426       976                  -0.06
cht_regulator      54,256   11      45,027.8     200       721                  -11
cht_stats          34,805   188     56,340.1     685       774                  -12
=================  =======  ======  ===========  ========  ===================  =======

The cht_regulator, cht_stats, cht_regs and cht_tx_select rows were
measured on the revisions of those units in this release, before the last
change to the regulator's eligibility of damped frames. The cht_tx_select
miss of 526 ps runs from the enable port into the deficit counters under
the unit's port budget. The cht_qm row was measured after buffer admission
was re-pipelined so that the occupancy write port is driven from
flip-flops. The cht_calendar and cht_meter rows were measured on the
revisions of section 3.1, and the other rows on the first landing of the
units.

3.1 Calendar and meter
----------------------

The calendar was measured with the urgency rank formed from the lead alone,
and the meter with rst_n removed from its handshake outputs. Both runs used
the large build's sizes and are summarized in the following table. The port
column gives the worst path that starts or ends at a port, which has only
the unit's share of the period (section 2).

============  =====  =======  ===========  ==========  ==========  ==============================================
Unit          Build  Cells    Area (um^2)  Reg-to-reg  Port paths  Make target
============  =====  =======  ===========  ==========  ==========  ==============================================
cht_calendar  large  438,678  59,972.9     +320        -419        ``make -C syn synth-unit UNIT=cht_calendar``
cht_meter     large  105,499  119,244.7    +976        +426        ``make -C syn synth-unit UNIT=cht_meter``
============  =====  =======  ===========  ==========  ==========  ==============================================

The port paths of the two runs are split by kind in the following table.
Slacks are worst setup at WC in picoseconds. Neither unit has a path from an
input port to an output port.

============  ===================  ==================  ====================================
Unit          Input to register    Register to output  Other end in the whole block
============  ===================  ==================  ====================================
cht_calendar  -419, lookahead to   -84, staging        lookahead is a flip-flop of
              rank_q               valid_q to          cht_time_base. release_entry feeds
                                   release_entry       the append decode of cht_qm
                                                       without a register.
cht_meter     +687, tbl_req to     +426, phase to      Not traced
              the table request    in_ready
              registers
============  ===================  ==================  ====================================

The calendar run took 67 minutes of wall time, 60 of them in Yosys, and
the meter run 7 minutes. The two ran side by side on a machine shared with
other simulations and one other synthesis. The meter's hold slack of
-0.06 ps is the flip-flop to output port case of section 2, and the
calendar's worst hold slack is +14 ps. Before buffering, the meter run
reports 107 maximum slew and capacitance violations.

The miss of 419 ps from ``lookahead`` ends on rank_q through the update and
hold bypasses of the rank, which are formed once and then driven to the
rank register of each of the 1,024 slots. Forming the rank from the lead
alone gained 31 ps. In the whole block ``lookahead`` is driven directly by a
flip-flop of cht_time_base, so this path is register to register there and
has about 960 ps more than in the unit run (the input delay of 1,042 ps
less a clock-to-output delay of about 80 ps). That would leave it with
roughly +540 ps, an estimate, because ``make -C syn synth-large`` has not
been run.

The miss of 84 ps to ``release_entry`` ran through the oldest-eligible
search of the staging set, the encoder of its index and a 32-way
multiplexer of that index. cht_qm decodes ``release_entry`` into the
append logic of the transmission queues without a register, so in the whole
block the calendar must still keep this path within its half of the
period. The staging set now
picks the presented entry by an AND-OR of the one-hot select, which removes
the encoder and the index fan-out from the path without changing any
cycle. The whole calendar has not been synthesized again since. The
staging set was run alone with its calendar size, before and after the
change, and its results are given in the following table.

==========  ======  ===========  ==================  ==========
Revision    Cells   Area (um^2)  Register to output  Reg-to-reg
==========  ======  ===========  ==================  ==========
Index mux   39,687  5,087.9      +160                +1,154
AND-OR mux  36,030  4,787.0      +310                +1,125
==========  ======  ===========  ==================  ==========

Both rows were measured by ``make -C syn synth-unit
UNIT=cht_calendar_staging UNIT_DIR=calendar TOP_PARAMS="ENTRIES 32"``, in
about 10 minutes each. Alone, the staging set has 244 ps more on this path
than inside the calendar run, where it is mapped in one netlist with the
rest of the calendar. The gain of 150 ps is therefore expected to carry over
to the calendar, but the calendar's own slack after the change has not been
measured.

3.2 Port paths removed and kept
-------------------------------

The rst_n term was removed from in_ready and from the other handshake
outputs of cht_meter (check_req_ready, out_valid, discard_valid,
check_rsp_valid, trace_valid and tbl_rsp.done). Each of these outputs is
also gated by a flip-flop that the asynchronous reset clears (init_done,
table_done, queue_decided or the valid bits of the datapath), so it stays
low throughout reset, as the meter's reset rules require, and the reset port
no longer reaches an output. The run of section 3.1 confirms that the unit
has no path from an input port to an output port left.

The path from m_axis_tready to mac_bytes in cht_editor was kept. The count
on mac_bytes belongs to the beat that the MAC accepts in the same cycle, and
transmission selection subtracts it from the outstanding count in that
cycle, as sections 10.4 and 11.7 of the interface specification state. A
register on mac_bytes would report every beat one cycle late, which changes
that behaviour. In a run of the whole block the path ends on the outstanding
counts of transmission selection, where the small-build run of section 4
gave it a slack of +170 ps.

The urgency rank of cht_calendar is formed from the lead (``lookahead``
minus the key) alone. Because the look-ahead of 64 cycles is a power of two,
the distance into the window is the complement of lead bits 5 to 3, so the
second 32-bit subtraction that followed the lead in each of the 128 scanner
lanes and in the update and hold bypasses was removed. The change was made
because that cone set the worst port path of the unit (-450 ps), and it
gained 31 ps (section 3.1). An elaboration check requires the look-ahead to
stay a power of two. The ranks of section
9.3 of the interface specification are unchanged, which a Yosys SAT proof of
the old and new rank functions showed for every key and look-ahead time.

3.3 Transmission selection rework
---------------------------------

The credit and deficit arithmetic of cht_tx_select was reworked. The charged
class and the visited class are picked out of the per-class state by an
AND-OR tree, so one adder serves the charge of every credit, one the visit
and one the charge of every deficit. The hi_credit and lo_credit compares
use the integer part of the credit, the gate budget subtracts the chosen
start time once, and the wire length of a waiting head is formed with one
adder. The behaviour is unchanged. A Yosys equivalence proof
(``equiv_make``, ``equiv_simple``, ``equiv_induct``) of cht_tx_select_shaper
against the previous revision passed at the sizes of both builds, and one of
cht_tx_select_gate passed at the large build's sizes.

The shaper table is also held as an active and a shadow copy that are
exchanged at a swap (section 2.10 of the microarchitecture notes), so the
credits and deficits read flip-flops with no bank multiplexer in front. Both
changes were measured together against the transmission selection RTL
before them, at the small build's sizes with the unit's submodules kept.
The figures are given in the following table. Each column was measured by
``make -C syn synth-unit UNIT=cht_tx_select BUILD=small HIER=1``, one run
after the other on a machine shared with another synthesis run and several
simulations.

===================================  ==========  ============  ======
Figure                               Before      After         Change
===================================  ==========  ============  ======
Cells                                228,541     206,545       -10 %
Area (um^2, with 1 fakeram_256x64)   28,962.0    27,628.9      -5 %
cht_tx_select_tables cells           80,967      76,034        -6 %
cht_tx_select_shaper cells           71,570      58,400        -18 %
cht_tx_select_gate cells             62,594      58,991        -6 %
cht_tx_select own cells              13,409      13,119        -2 %
Setup WNS, WC (ps)                   -558        -455
Reg-to-reg setup WNS, WC (ps)        -13         135
active_bank to deficit (ps, depth)   -13, 48     No path
Hold WNS, BC (ps)                    -6          -5
Wall time of the run (min)           59          63
===================================  ==========  ============  ======

The setup WNS of both runs is the port path from ``enable`` into the deficit
counters, which the unit's port budget cannot meet (section 2). The worst
register-to-register path before the change was the active_bank path below.
The worst path from active_bank was reported by OpenSTA on each run's
netlist (``report_checks -from`` the active_bank flip-flop ``-to`` the
deficit flip-flops). Before the change it ran through the bank multiplexer
of the shaper table, whose select net drives every bit of both banks without
buffering before placement (about 330 ps), then through the algorithm field
into the visit decode and the deficit adder. After the change no path leads
from active_bank to the deficit counters. The worst register path into them
has +242 ps and 40 cells, from the registered dequeue request through the
visit decode and the deficit adder. The worst register-to-register path of
the unit is now +135 ps and 40 cells, from charge_valid into the credits.
The cell counts by module show where each change acts. The shaper and gate
modules carry the shared arithmetic (-18 % and -6 % cells), and the tables
module carries the shaper copies (-6 % cells, +5 % area, because its
flip-flops now have an exchange input).

The large build was not synthesized again. Its row in the unit table above
predates both changes.

3.4 Worst paths
---------------

The three worst setup paths at WC of each unit run are listed in the
following table, with the logic depth in cells between launch and capture.

=================  =====  =====  =======================  ===================================
Unit               Slack  Depth  Start                    End
=================  =====  =====  =======================  ===================================
cht_time_base      501    9      ctl[10] (port)           lookahead[31]
cht_time_base      516    9      ctl[10] (port)           lookahead[30]
cht_time_base      525    9      ctl[10] (port)           lookahead[29]
cht_editor         -172   4      m_axis_tready (port)     mac_bytes[2] (port)
cht_editor         -172   4      m_axis_tready (port)     mac_bytes[1] (port)
cht_editor         -172   4      m_axis_tready (port)     mac_bytes[0] (port)
cht_tx_select      -28    1      enable (port)            dequeue_valid (port)
cht_tx_select      238    16     enable (port)            dequeue[1]
cht_tx_select      239    17     enable (port)            dequeue[0]
cht_stream_filter  -28    1      enable (port)            desc_ready (port)
cht_stream_filter  559    7      tbl_req[150] (port)      table bank 1 macro addr_in[0]
cht_stream_filter  559    7      tbl_req[150] (port)      table bank 1 macro addr_in[0]
cht_regs           393    11     status[62] (port)        u_counters.length_count[223]
cht_regs           393    13     status[54] (port)        u_counters.read_count[136]
cht_regs           394    12     status[62] (port)        u_counters.drop_count[319]
cht_qm             112    --     u_shaper.enqueue1_sq[0]  cal_update[102] (port)
cht_calendar       -419   28     lookahead[0] (port)      rank_q[1469]
cht_calendar       -419   28     lookahead[0] (port)      rank_q[1466]
cht_calendar       -411   29     lookahead[0] (port)      rank_q[1592]
cht_meter          426    12     phase                    in_ready (port)
cht_meter          565    10     queue_head[1]            out[147] (port)
cht_meter          565    10     queue_head[1]            out[146] (port)
=================  =====  =====  =======================  ===================================

The worst register-to-register setup path of each unit run is listed in the
following table.

=================  =====  =====  ======================  ==================================
Unit               Slack  Depth  Start                   End
=================  =====  =====  ======================  ==================================
cht_time_base      1,296  10     now[0]                  now[31]
cht_editor         1,070  20     u_tag.out_beat[68]      u_tx.m_axis_tdata[17]
cht_tx_select      1,139  17     sized[33]               outstanding[219]
cht_stream_filter  1,352  10     lookup_valid            table bank 0 macro addr_in[0]
cht_regs           1,312  13     u_core.kind[4]          u_counters.fcs_count[49]
cht_qm             521    --     u_shaper.enqueue2_link  shaper link RAM macro address pin
cht_calendar       320    33     phase_q[1]              due_q[839]
cht_meter          976    18     u_datapath.next[5245]   u_datapath.next[6503]
=================  =====  =====  ======================  ==================================

4. Whole-block results
======================

One run of ``make -C syn synth-small`` completed, on a revision that already
had the reworked calendar and the frames-in-flight bound of the queue
manager but not yet the meter engine, the regulator stage, the shapers and
gates of transmission selection or the statistics unit. It took 34 minutes.
Its figures are given in the following table.

==========================================  =================================================
Figure                                      Value
==========================================  =================================================
Cells                                       321,231
Area                                        118,615 um^2
RAM macros                                  20 fakeram7_2048x39, 8 fakeram_256x64,
                                            12 fakeregfile_128x64
Worst setup slack, WC                       +170 ps, m_axis_tready port to the outstanding
                                            byte count of transmission selection
Worst register-to-register setup slack, WC  +658 ps, calendar staging set to the
                                            transmission-queue append queue
Worst hold slack, BC                        -12 ps, flip-flops that drive output ports
==========================================  =================================================

A flattened run of ``make -C syn synth-small`` on the complete design of
this release was still in technology mapping after more than an hour. A
flattened block is mapped by one abc call, which runs on one core, and the
flow's speed script repeats its restructuring and mapping five times over the
whole netlist. The size itself does not come from a missed RAM macro. No
inferred memory above 4,096 bits is left in the design, and the largest
that stays in flip-flops is the 3,584-bit tail table of the queue manager's
shaper. The largest netlists are the calendar's own logic and the shaper
and gate logic of transmission selection, as the following table shows.

The hierarchical run of ``make -C syn synth-small`` was started on the same
design. The time of its largest abc calls, from the start of one call to
the start of the next, is given in the following table.

=====================================  ==============  =========
Module                                 Netlist (MB)    Minutes
=====================================  ==============  =========
cht_tx_select_shaper                   14.2            5.9
cht_calendar (own logic)               10.1            6.6
cht_tx_select_gate                     9.9             4.9
cht_meter_datapath                     4.7             1.9
cht_qm_admit                           4.4             1.6
cht_calendar_staging                   3.6             1.8
cht_qm_txq                             2.7             1.9
=====================================  ==============  =========

The hierarchical run of ``make -C syn synth-small`` on the revision after
the transmission selection rework and before the held-head deadline change
of the calendar finished including timing in 76 minutes, capped at 14 GiB of address space and pinned to one core of
a machine shared with a layout run and several simulations. Its peak
resident memory was 3.97 GB. Its figures are given in the following table.

==========================================  =================================================
Figure                                      Value
==========================================  =================================================
Cells                                       765,421 (100,280 of them in the calendar's own
                                            logic)
Area                                        254,546.2 um^2 including RAM macros
RAM macros                                  135 (21 fakeram7_2048x39, 24 fakeram7_64x256,
                                            14 fakeram_256x128, 10 fakeram_256x64,
                                            4 fakeram7_128x64, 62 fakeregfile_128x64)
Worst setup slack, WC                       +103 ps, register to register
Worst register-to-register setup slack, WC  +103 ps, init_done of the damper to the deficit
                                            counters of transmission selection, 41 cells
Worst input-to-register setup slack, WC     +161 ps, m_axis_tready to the edit-mode FIFO
                                            count of its editor, 20 cells
Worst register-to-output setup slack, WC    +534 ps, init_done of the damper to desc_ready,
                                            8 cells
Input-to-output paths                       None
Worst hold slack, BC                        -12 ps, flip-flops that drive output ports
                                            (pslverr, irq, prdata)
==========================================  =================================================

The run was repeated on the design of this release, with the held-head
deadline change, in 82 minutes with a peak of 3.97 GB. It gave 765,887
cells and 254,541.6 um^2 with the same 135 RAM macros. Its worst setup
slack at WC is +114 ps register to register (init_done of the meter to the
deficit counters of transmission selection, 39 cells), +161 ps input to
register (m_axis_tready to the edit-mode FIFO count, 20 cells) and +520 ps
register to output (init_done of the damper to desc_ready, 8 cells), with no
input-to-output path. Its worst hold slack at BC before layout is -12 ps on
the flip-flops that drive pslverr, irq and prdata.

The two calendar port paths that the unit runs could not judge (section
3.1) were timed on this netlist with OpenSTA ``report_checks -through``
the calendar's ``release_entry`` and ``lookahead`` pins on the earlier
netlist. Both meet with
margin, as the following table shows. The release path leaves the calendar
at 714 ps, within its half of the period.

=============  ===========================  ==================================  ========  =====  =======
Port           Start                        End                                 Setup WC  Cells  Hold BC
=============  ===========================  ==================================  ========  =====  =======
release_entry  staging valid_q[0]           entry_live[7] of the first          +529      31     +96
                                            transmission-queue link of cht_qm
lookahead      lookahead[4] of              rank_q[245] of the calendar         +748      25     +120
               cht_time_base
=============  ===========================  ==================================  ========  =====  =======

These are small-build figures. The large build's calendar has 1,024 slots
and 128 scanner lanes against 256 and 32, so they do not carry over to it.

``make -C syn synth-large`` was started after the small build, capped at
14 GiB and pinned to one core. After 44 minutes it reached technology
mapping, and its first abc call, on the calendar's own logic, had not
ended when the run was stopped by hand at about 45
minutes. Of the 176 modules that the small build maps one at a time, none
had been mapped, and the resident memory was 3.2 GB. The run has no
figures. Its calendar has four
times the slots and its meter four times the rows of the small build, and
the unit runs of cht_calendar and cht_tx_select at its sizes are 438,678
and 390,906 cells.

5. Layout
=========

Each unit is placed and routed by the stock OpenROAD flow from the same
``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis, at 30 % core
utilization and a placement density of 0.55, with RAM macros kept 2 um
apart. After detailed routing, ``syn/route_sta.tcl`` extracts the routed
wires with the PDK's OpenRCX rules and times the block with propagated
clocks at both corners. Recovery and removal checks on the resets are
included there, because the reset nets are buffered by then. A run is
signed off when every net is routed, the router reports no DRC violation
and no setup or hold slack is negative at WC or BC.

The units under 40,000 cells at the large build's sizes are laid out at
those sizes. The larger units are laid out with a reduced configuration,
which is passed as the CFG top parameter (``TOP_PARAMS``) and kept in
``syn/cht_reduced_pkg.sv``. The designs are run one at a time, smallest
first. Every run is capped at 12 GiB of address space (``PNR_MEMORY_GB``),
so that a run too large for the machine fails on its own, and the next run
is started after a failure. The small build whole has 778,272 cells, well
past what the machine can hold (about 60,000 cells take 18 GB), so it is
run apart by ``make -C syn pnr-small`` to record the stage it reaches.
``syn/pnr_report.py`` reads the flow's logs and reports into the results
table, and it fails when a finished run lacks any of its figures.

5.1 Reduced sizes
-----------------

The reduced configurations are listed in the following table. Each keeps
the small build's value in every field that is not named. The cells and
macros were counted by the flow's synthesis step with the arguments of
``make -C syn pnr-reduced``.

=============  ===============================================  =======  ======
Unit           Fields changed from the small build              Cells    Macros
=============  ===============================================  =======  ======
cht_calendar   ports 4 (64 slots), staging_entries 8,           40,454   2
               scan_lanes 8
cht_qm         ports 2, streams 64, descriptors 512             43,687   10
cht_regulator  ports 2, streams 64                              46,027   2
cht_tx_select  ports 2                                          62,271   0
cht_meter      None                                             104,000  36
=============  ===============================================  =======  ======

The calendar cannot go below 64 slots, because its selector is built from
groups of 32. The reduction brings none of these units under 40,000 cells.
The queue manager, for example, still has 43,687 cells at 2 ports and 512
descriptors, against 159,578 at the large build's sizes. The meter had 118,678 cells at
64 meters, more than the 105,499 of the large build, so it keeps the small
build's sizes. Its row is the sum of its modules in the whole small build of
section 4, which keeps the unit hierarchy, and is rounded for that reason. A layout of these
units below 40,000 cells needs their submodules laid out one at a time,
which has not been set up.

5.2 Results
-----------

The results of the runs that reached routing are given in the following
table, as ``make -C syn pnr-report`` prints them. Slacks and TNS are in
picoseconds at the corner named, after the flow's repair and on extracted
wires. The time_base and editor runs were made by the route target of the
flow with the arguments of ``make -C syn pnr-units``, one after the other
on two cores of a shared machine, and timed by ``make -C syn pnr-timing``.
Wall time and peak memory are those of the route target alone.

=================  =======  ======  ===========  ===========  ========  ========  =======  =======  ========  ===  ==========  ============
Design             Cells    Macros  Core (um^2)  Utilization  Setup WC  TNS WC    Hold BC  TNS BC   Unrouted  DRC  Wall (min)  Memory (GiB)
=================  =======  ======  ===========  ===========  ========  ========  =======  =======  ========  ===  ==========  ============
cht_time_base      1,236    0       594          40 %         +424      0         +17      0        0         0    9           1.4
cht_editor         10,290   0       4,826        32 %         -135      -511      +24      0        0         0    93          4.2
=================  =======  ======  ===========  ===========  ========  ========  =======  =======  ========  ===  ==========  ============

cht_time_base meets the sign-off rule. Its worst setup path runs from the
prescale port to the cycle counter and its worst hold path from the
sync_time port to the capture register. At WC its worst hold slack is
+3 ps, and at BC its worst setup slack is +773 ps.

cht_editor is routed with no DRC violation and no open net, and misses
setup only on the four bits of mac_bytes, from m_axis_tready, by 125 ps to
135 ps at WC and 64 ps at BC. The path runs straight from an input port to
an output port, so its input and output delays alone take 2,084 ps of the
2,083 ps period, and no logic can meet it in a unit run (section 3.2). Every
other path of the unit meets, the worst at WC with +243 ps from
m_axis_tready to the input skid buffer. The worst hold slack at WC is
+21.5 ps.

6. Known issues
===============

The open timing and synthesis issues are listed in the following table.

=================  ===============================================================  =========================================
Design             Issue                                                            Measured by
=================  ===============================================================  =========================================
cht_qm             480 max-slew violations before buffering, 66 of them on the      ``make -C syn synth-unit UNIT=cht_qm``
                   occupancy RAM write nets. The occupancy RAM output feeds the
                   share compare without a register.
cht_editor         Port-to-port setup miss of 172 ps from m_axis_tready to          ``make -C syn synth-unit UNIT=cht_editor``
                   mac_bytes at the unit's port budget, kept because the count
                   must be reported in the cycle of acceptance (section 3.2).
                   The path has no budget in a unit run, and the layout flow
                   reported -142 ps on it after global routing.
cht_meter          107 max-slew and max-capacitance violations before buffering     ``make -C syn synth-unit UNIT=cht_meter``
cht_tx_select      Port-to-port setup miss of 28 ps from enable to dequeue_valid    ``make -C syn synth-unit UNIT=cht_tx_select``
                   at the unit's port budget
cht_tx_select      Cell count, area and slack after the rework of the credit and    Not measured
                   deficit arithmetic and the shaper copies are known only at the
                   small build's sizes (section 3.3)
cht_stream_filter  Port-to-port setup miss of 28 ps from enable to desc_ready at    ``make -C syn synth-unit UNIT=cht_stream_filter``
                   the unit's port budget
All but calendar   Hold misses of 0.06 ps to 12 ps at BC from a flip-flop straight  Each unit's ``synth-unit`` run
                   to an output port
cht_calendar       Setup miss of 419 ps from the lookahead port to rank_q at the    ``make -C syn synth-unit UNIT=cht_calendar``
                   unit's port budget. In the whole small build the path is
                   register to register and has +748 ps (section 4). The large
                   build's figure is not known.
cht_calendar       Setup miss of 84 ps from the staging set to release_entry at     ``make -C syn synth-unit UNIT=cht_calendar``
                   the unit's port budget, measured before the one-hot release
                   multiplexer. In the whole small build the path has +529 ps
                   (section 4). The large build's figure is not known.
cht_qm,            Past 40,000 cells even at the reduced sizes (section 5.1), so    The flow's synthesis step of
cht_regulator,     they need their submodules laid out one at a time, which has     ``make -C syn pnr-reduced``
cht_tx_select,     not been set up
cht_meter
Every unit         Port delays are set against the ideal clock, while the layout    ``make -C syn pnr-reduced``
                   times the unit's flip-flops with the propagated clock tree.      ``PNR_REDUCED=cht_calendar``, CTS step
                   The tree's insertion delay is charged to every
                   register-to-output path and turns every input path into a
                   hold miss of about the same size. The reduced calendar after
                   CTS missed setup by 106 ps from pop_reached_q to pop, with
                   368 ps of insertion delay and 779 ps of logic, and took
                   2,964 hold buffers on its inputs.
Every run          The flow reads the clock period for abc from a plain number      ``clock_period.txt`` of each run
                   after -period or from ``set clk_period``, and the SDC gives
                   it as ``$core_period``, so abc maps with no delay target
=================  ===============================================================  =========================================

The layout plan was carried out in part. cht_time_base and cht_editor were
routed and timed (section 5.2). cht_stream_filter stopped in clock tree
synthesis after 20 minutes, when hold repair reached the flow's buffer limit
(RSZ-0060) with 3,983 buffers inserted and -386 ps of hold slack left on
its input paths. Those misses come from the port delays set against the
ideal clock (section 6). cht_stats stopped after 25 minutes in power grid
generation (PDN-0179, unable to repair all channels), where its 188 RAM
macros at a 2 um halo leave channels too narrow for the grid straps.
cht_regs was stopped by hand in synthesis to free the machine. The reduced
cht_calendar reached global routing, with a worst setup slack of -106 ps
after clock tree synthesis on its register-to-output paths to pop (section
6) and no hold miss left after 2,964 hold buffers, and was ended there. The
other reduced units were not laid out (section 5.1), and
``make -C syn pnr-small`` was not attempted, because the units had not
finished. ``make -C syn synth-large`` was ended in its first abc call, on
the calendar, after about 45 minutes. The gate-level test of the
synthesized netlist is described in the test plan (section 8). It was run
on the netlist in Icarus only up to cycle 1,083, and the Verilator build
of the netlist (``make -C syn gate-verilator``) did not fit in the memory
of the machine.
