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
``make -C syn pnr-reduced``         The larger units at reduced sizes,
                                    transmission selection as two
                                    designs (section 5.1)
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
a RAM macro pin counts as one to or from a register. The summary of the
whole block also gives the worst setup and hold paths through the
calendar's release_entry and lookahead pins and through the input and
output pins of transmission selection, and the worst register-to-register
path within transmission selection. The summary of a design with pclk also
gives the paths between clk and pclk (section 2.1).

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
pclk period                   10,000 ps, no phase relation to clk
Core input delay, max / min   1,042 ps / 50 ps
Core output delay, max / min  1,042 ps / -50 ps
APB input delay, max / min    5,000 ps / 50 ps
APB output delay, max / min   5,000 ps / -50 ps
Clock arrival at neighbours   Insertion delay of the design's tree
============================  ==================================

No clock uncertainty, no load on output ports and no drive or input
transition on input ports are set, so every synthesis and layout figure of
these notes is timed without them.

The port delays are given against the clock pin of one of the design's own
flip-flops (``-reference_pin``, the first register of clk or pclk that the
SDC finds), which stands for a neighbour on the same balanced clock tree.
After clock tree synthesis the reference pin carries the tree's insertion
delay at each corner, so both ends of a port path see the same clock
arrival at WC and at BC. Before the tree is built, every clock pin is at 0.
Against the ideal clock, the insertion delay had been charged to every
output path and had turned every input path into a hold repair (3,983 hold
buffers in the stream filter, with -386 ps left). A fixed source latency on
a virtual clock, set to the WC insertion delay, was tried next. It does not
scale to the fast corner, where the tree is about a third faster, and it
asked for about 100 ps of hold delay on every output at BC. The register
file then took 1,938 hold buffers in clock tree synthesis and 1,600 more
after global routing, and cht_time_base stopped at the flow's hold buffer
limit. The same register file netlist after placement, timed with the
reference pin, has +2.0 ps of hold slack at BC and +58.7 ps at WC before any
hold repair.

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

2.1 Clock crossing
------------------

The register file crosses between pclk and clk by a four-phase handshake.
The request and the acknowledge each pass the two flip-flops of a cht_sync,
and the request and response words are held while the handshake is open.
The far side takes a word two of its own cycles after the first synchronizer
flip-flop has seen the flag, and that flip-flop cannot see the flag before
its first edge after the launch. Each word and each synchronizer input is
therefore bounded by one period of the destination clock with clock latency
ignored (``set_max_delay -ignore_clock_latency``, because OpenSTA has no
``-datapath_only``). The second cycle is left for the skew between the two
clock trees, which the bound does not see. The bounds are listed in the
following table.

==================  ===============================  ===============================  ==========
Path                Launch                           Capture                          Bound (ps)
==================  ===============================  ===============================  ==========
Request word        u_apb req_addr, req_wdata,       Every clk register it reaches    2,083
                    req_write, req_strb              (u_core cmd_addr, cmd_wdata,
                                                     cmd_write, cmd_strb)
Request flag        Every pclk register              First flip-flop of u_req_sync    2,083
Response word       u_core rsp_rdata, rsp_err        Every pclk register it reaches   10,000
                                                     (u_apb prdata, pslverr)
Acknowledge flags   Every clk register               First flip-flops of u_ack_sync   10,000
==================  ===============================  ===============================  ==========

Hold is not checked between the clocks. A word does not change until its
capture has been acknowledged, and the first flip-flop of a synchronizer may
go metastable by design. Any other setup path between the clocks is timed
against the closest pair of edges that OpenSTA finds, 87 ps from pclk to clk
and 8 ps from clk to pclk at these periods, so it fails at WC. OpenSTA then
also warns that the two clocks have no common period.

The launch registers and the synchronizers are found by name with either
hierarchy separator, so the same SDC serves a flattened unit run and the
whole block, and the SDC stops with an error when a name matches no
register. The far end of a word is named by its clock, because synthesis
moves the table select check of the write word ahead of a flip-flop of its
own, which has no RTL name and is fed by req_wdata bits 3 to 0. The flags
are also named by their clock, because the small build merges the req flag
with the state register of the APB side. A design without pclk gets none of
these constraints.

An endpoint check (``check_setup -unconstrained_endpoints``) cannot find an
unbounded crossing here, because every capture register also has paths
within its own clock. It reported no unconstrained endpoint with the earlier
asynchronous clock groups either, which left every crossing path untimed.
The pre-layout timing script therefore reports every setup path from one
clock to the other, one per endpoint, and fails the run when one of them is
not under a bound. With the response word bound removed from a copy of the
SDC, the run failed on the 33 response paths, at -186 ps.

The crossing paths of the register file are given in the following table.
Slacks are the worst setup slack at WC in picoseconds, and the run found no
hold path between the clocks at BC. From pclk the 55 endpoints are the 53
bits of cmd_addr, cmd_wdata, cmd_write and cmd_strb, the table select
flip-flop and the first flip-flop of u_req_sync. From clk the 35 endpoints
are prdata, pslverr and the two first flip-flops of u_ack_sync. pclk is
timed at 100 MHz only.

===========================  ==========  ===========  ==========  ===========
Run                          pclk to     Worst slack  clk to      Worst slack
                             clk paths                pclk paths
===========================  ==========  ===========  ==========  ===========
Large build, flattened       55          +1,787       35          +9,806
Large build, ``HIER=1``      55          +1,780       35          +9,830
Small build, flattened       55          +1,787       35          +9,806
===========================  ==========  ===========  ==========  ===========

The rows were measured by ``make -C syn synth-unit UNIT=cht_regs``, with
``BUILD=large``, with ``BUILD=large HIER=1 CHT_SIZE=hier`` (CHT_SIZE keeps
the run in a build directory of its own) and with ``BUILD=small``. The
worst path from pclk in each run ends on the table select flip-flop. The
crossing paths of the whole block in both builds are given in sections 4.2
and 4.3.

3. Unit results
===============

The cell count, area including RAM macros and worst slacks of each unit run
are given in the following table. Slacks are in picoseconds, and negative
values are misses. Each row was measured by
``make -C syn synth-unit UNIT=<unit>``. Apart from cht_editor, cht_calendar,
cht_meter, cht_regs and cht_stats, the rows were measured on earlier
revisions of the units, as noted under the table. No other row was re-measured after the
frames-in-flight count was added to cht_qm.

=================  =======  ======  ===========  ========  ===================  =======
Unit               Cells    Macros  Area (um^2)  Setup WC  Reg-to-reg setup WC  Hold BC
=================  =======  ======  ===========  ========  ===================  =======
cht_time_base      1,120    0       156.8        501       1,296                -12
cht_editor         10,171   0       1,446.4      301       1,060                -12
cht_tx_select      390,906  2       51,503       -526      127                  -6
cht_stream_filter  11,324   8       28,335.4     -28       1,352                -12
cht_regs           36,690   0       4,707.9      396       1,320                -12
cht_qm             159,578  120     299,958      112       521                  -12
cht_calendar       438,678  16      59,972.9     -419      320                  14
cht_meter          105,499  52      119,244.7    426       976                  -0.06
cht_regulator      54,256   11      45,027.8     200       721                  -11
cht_stats          28,981   32      106,136.5    564       762                  -12
=================  =======  ======  ===========  ========  ===================  =======

The cht_editor row was measured at the large build's sizes with mac_bytes
driven from a flip-flop (section 3.2). The cht_regs row was measured on the
RTL of release 1.0, with the clock crossing bounds of section 2.1. The
cht_regulator and cht_tx_select rows were measured on earlier revisions of
those units in that release, before the last change to the regulator's
eligibility of damped frames. The cht_tx_select row also predates the two
channels of frame preemption, which were measured at the reduced size only
(section 3.14). The cht_stats row was measured
after its counters moved to one-port RAMs (section 3.6). Before that change
the unit had 34,805 cells, 188 macros, 56,340.1 um^2, +685 ps of setup slack
and +774 ps register to register. The cht_tx_select miss of 526 ps runs
from the enable port into the deficit counters under the unit's port
budget. The cht_qm row was measured after buffer admission was re-pipelined
so that the occupancy write port is driven from flip-flops. The cht_calendar
and cht_meter rows were measured on the revisions of section 3.1, and the
other rows on the first landing of the units. The cht_meter row predates
the change of section 3.9, which gives the unit's figures after it.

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

No unit run can meet a path from an input port straight to an output port,
because the input and output delays alone take 2,084 ps of the 2,083 ps
period. Every unit was therefore searched for such paths. Each unit was
read by Yosys with read_slang at the sizes of both builds, flattened and
mapped to single-bit gates with techmap, and the netlist was walked bit by
bit from every input through combinational cells alone. RAM macros and
every flip-flop end a path. At the small build's sizes Yosys itself gave the
same paths with splitnets and ``select -list i:* %coe* o:* %i``. Without
splitnets, select follows whole multi-bit wires and also reports false
paths (one in cht_meter, to in_ready). The paths found are listed in the
following table.

=================  ==============  ==========================  ====================================
Unit               Input           Output                      Outcome
=================  ==============  ==========================  ====================================
cht_editor         m_axis_tready   mac_bytes                   Removed, mac_bytes is registered
cht_stream_filter  enable          desc_ready                  Removed, enable is registered
cht_tx_select      enable          dequeue_valid               Removed, enable is registered
cht_calendar       now             pop_valid, pop              Removed, pop.drop is registered
=================  ==============  ==========================  ====================================

cht_time_base, cht_regs, cht_meter, cht_regulator, cht_qm and cht_stats
have none. The search is structural, so a path that no input sequence can
sensitize would also be listed. No path from an input port to an output
port is left in any unit.

The calendar takes ``pop.drop`` from the drop flag of its pop buffer entry.
The deadline compare of each waiting pop now only sets that flag at the end
of the cycle, so a deadline is seen at the pop port one cycle after ``now``
reaches it, and section 9.4 of the interface specification states the rule
in that form. A pop of a held head accepted in the first cycle in which
``now`` reaches its deadline therefore still has drop = 0, where it had
drop = 1 before. Registering ``now`` itself would have moved every deadline,
key and check-time compare of the unit by one cycle, and comparing against
``now`` plus one tick would discard heads before their deadline. The search
was repeated at the small build's sizes on both revisions of the unit, with
a behavioural model in place of the record RAM. It finds ``now`` to
``pop_valid`` and ``pop`` on the revision before the change and no path on
the revision after it. The unit runs made after the change (sections 3.8
and 5.1) report no path from an input port to an output port either. The
reduced run has -0 ps on ``lookahead`` to the rank flip-flops under the
unit's port budget, +855 ps register to register and +113 ps from the pop
buffer's reached flags to ``pop``.

The stream filter takes its enable input through a flip-flop, so desc_ready
follows the block's init_done one cycle later (section 4.6 of the interface
specification). Transmission selection does the same, so its first selection
after initialization comes one cycle later (section 10.2 of the interface
specification). Its reduced run of section 3.4 reports no path from an input
port to an output port, and the search above was not repeated for it at the
sizes of the two builds. The editor drives mac_bytes from a flip-flop, so
the count of a beat is shown one cycle after the MAC accepts it and the
outstanding count of transmission selection falls one cycle later (sections
10.4 and 11.7 of the interface specification). The same search of the editor
with the register, at the sizes of both builds, finds no path from an input
port to an output port, and its unit run times none (sections 3 and 3.5).
The other unit runs of section 3.5 and the layouts of section 5.2 predate
both registers and have not been repeated.

With the register, top_edit_mode_change_large and
top_edit_mode_change_short_small first failed. Both failures were on the
same 66-byte tagged frame of the frame library, which left byte for byte
unchanged in transparent mode after a write of transparent mode reached its
port while it waited. Its stored tag has flags 0, reserved 0 and delay 0, so
the same bytes are also what insert mode would send for a t1 equal to t2.
The reference model took the insert reading, the first mode of the frame's
window, and then found the delay too small (a t1 of 377 ticks, and 85 ticks
in the large build, after the read request). In insert mode the editor
would have written a delay of at least that many ticks, so the frame was
sent in transparent mode as the specification requires. The model now
passes over an insert reading whose tag cannot be right and takes the next
mode of the window. The later fall of the outstanding count had only moved
the frame's selection past the mode write.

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

3.4 Transmission selection per port
-----------------------------------

The state and logic that cht_tx_select keeps for each port were moved into
one module, cht_tx_select_port, which is instantiated once per port with
the same parameters. It contains the credits and deficits
(cht_tx_select_shaper), the gate engine and guard band
(cht_tx_select_gate), the class pick, the hold after a dequeue, the
outstanding count and the two projected wire-free times of one port. The
top keeps the tables, the list fetch arbiter, the port arbiter, the dequeue
pipeline and one set of projection multipliers (section 2.13 of the
microarchitecture notes). The behaviour at the unit's ports is meant to be
unchanged, and the unit tests of both builds (``make test
TESTS='tx_select_*'``, 42 tests) passed on the new RTL.

By default the slang front end names the module of every instance after its
path (``cht_tx_select_port$cht_tx_select.g_port[0].u_port`` and so on), so
hierarchical synthesis maps each port on its own. Given
``--disable-instance-caching=false``, read_slang lets identical instances
share one module, and the small build of cht_tx_select then has 9 modules
instead of 31. The option is passed through SYNTH_SLANG_ARGS. With it,
hierarchical synthesis maps the gate, port and shaper modules once for all
eight ports. The small build was run by ``make -C syn synth-unit
UNIT=cht_tx_select BUILD=small HIER=1
SYNTH_SLANG_ARGS=--disable-instance-caching=false`` on the RTL with the
registered enable of section 3.2, and its cell counts are given in the
following table against those of section 3.3, before the per-port module.
Counts of the whole unit include every instance.

=========================================  ============  ============
Module                                     Section 3.3   Per port
=========================================  ============  ============
cht_tx_select (own cells)                  13,119        12,885
cht_tx_select_tables                       76,034        76,012
cht_tx_select_shaper (8 ports)             58,400        63,672
cht_tx_select_gate (8 ports)               58,991        63,776
cht_tx_select_port (8 ports, own cells)    None          10,944
Whole unit, cells                          206,545       227,290
Whole unit, area with 1 fakeram (um^2)     27,628.9      30,258.7
=========================================  ============  ============

One instance of each per-port module has 7,959 cells (shaper), 7,972 cells
(gate) and 1,368 cells of its own (port). The unit grew by 10 %, because
each port now carries the class pick, hold, outstanding count and
projections that the top held for all ports before. The Yosys step took
95 minutes of wall time against 8 minutes of processor time, on three cores
shared with other synthesis runs and simulations (load average 20 to 46).
Its timing step had not ended when these figures were recorded, so no slack
is given. The large build was started with the same arguments at the same
time and stopped after 59 minutes, when it had mapped the list RAM wrapper
and was still mapping the top, so it has no figures.

The reduced size of section 5.1 was measured on the same RTL. At 1 port the
unit has 36,641 cells and no macro, counted by the flow's synthesis step of
``make -C syn synth-unit UNIT=cht_tx_select BUILD=large CHT_SIZE=reduced
TOP_PARAMS="CFG cht_reduced_pkg::TX_SELECT"``, which passes the same
arguments as ``make -C syn pnr-reduced``. The run also had the instance
caching option, which is not expected to change a run that is flattened
before mapping. Before the register
on enable it had 35,873 cells. The run reports no path from an input port
to an output port, -22 ps of setup slack at WC on the input path from
dequeue_ready into the deficit counters under the unit's port budget
(section 2), +573 ps register to register and -6 ps of hold at BC from the
dequeue flip-flops to their ports. It took 58 minutes of wall time, 44 of
them in Yosys, on the shared cores.

The behaviour at the ports is unchanged, cycle for cycle, and the two
revisions are proved equivalent at 2 ports by ``make -C syn
equiv-tx-select``, in the way of the calendar's proof (section 3.8). A proof
at 1 port cannot be made, because the revision before the change does not
elaborate at 1 port (slang reports an unsynthesizable construct there, after
a warning of a reversed part select that indexes the DRR pointers by port).
The per-port registers of the earlier revision (credits, deficits and DRR
pointers, the gate engine's state, the hold and outstanding counts and the
projections) are named again as the slices that each port module holds. The
list fetch registers, which moved from the gate engine to the top, take
their earlier names. A register without reset whose data input is a
constant is replaced by that constant, as synthesis does. This clears the
unused port bits of the dequeue request, which the later revision compares
with the port number and the earlier one drops from the queue index, so that
the two differ only in states that reset never reaches. The free-time
registers (``free_time`` and ``free_fraction``) drive no output and are
removed by the clean-up before the pairing, so they are not paired.

``equiv_simple`` shows each of the 13,596 paired signals, the outputs
among them, to follow from the paired registers of up to four cycles
before. A charge goes to the port of its queue index in the earlier
revision and to its port field in the later one, and the two agree once the
request has passed from the dequeue register through the issued and sized
stages, which a depth of two did not cover. The budget registers of the
gate engines are products of paired registers, and SAT did not settle two
copies of the same multiplier in 5 minutes. They are proved last. Once
every other pair is proved, the later revision reads the earlier one's
signals in their place and ``opt_merge`` makes the two multipliers one.
The run took 9 minutes of wall time on a shared machine, 224 s of
processor time and 612 MB. The same target with a copy of the port module
that has a deliberate fault (``port_open`` set while the outstanding count
equals the byte limit, given by ``EQUIV_GATE_DIR``) failed with the
``port_open`` flags of both ports unproven.

Before the register map was written, a sequential miter of the two
revisions (Yosys ``miter -equiv`` written as AIGER for ABC) had found no
difference in 7 cycles by ``dprove``, and its induction had not ended after
50 minutes.

The shadow copy of the shaper table stays in flip-flops, for the reasons
given in section 2.10 of the microarchitecture notes. Three of its five
fields are read for every class in every cycle and must switch banks at a
swap, and the other two, at 32 bits per class, would fill banks of 2,048
bits in the small build and 4,096 bits in the large build, which the RAM
wrapper builds from flip-flops. The cost of the copy was measured by
synthesizing cht_tx_select_tables alone at the small build's sizes from a
copy of the RTL, kept outside the project, in which the shadow copy was
removed and every TBL_SHAPER write lands in the active copy. That variant
has 42,736 cells and 6,456.9 um^2 (``make -C syn synth-unit
UNIT=cht_tx_select_tables UNIT_DIR=tx_select BUILD=small`` on the copy).
The module with its shadow copy has 76,012 cells and 11,063.7 um^2 in the
small run above, where it is mapped as a module of its own. The shadow copy,
its exchange and the read selection between the copies therefore take
33,276 cells and 4,606.8 um^2 in the small build, more than the 14,000 cells
that an earlier estimate from the bit counts gave. The variant does not keep
two banks and is not a design.

3.5 Worst paths
---------------

The three worst setup paths at WC of each unit run are listed in the
following table, with the logic depth in cells between launch and capture.

=================  =====  =====  =======================  ===================================
Unit               Slack  Depth  Start                    End
=================  =====  =====  =======================  ===================================
cht_time_base      501    9      ctl[10] (port)           lookahead[31]
cht_time_base      516    9      ctl[10] (port)           lookahead[30]
cht_time_base      525    9      ctl[10] (port)           lookahead[29]
cht_editor         301    16     now[10] (port)           u_tx.delay_diff[31]
cht_editor         343    15     now[10] (port)           u_tx.delay_diff[30]
cht_editor         348    15     now[10] (port)           u_tx.delay_diff[28]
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
cht_editor         1,060  20     u_tag.out_beat[63]      u_tx.m_axis_tdata[16]
cht_tx_select      1,139  17     sized[33]               outstanding[219]
cht_stream_filter  1,352  10     lookup_valid            table bank 0 macro addr_in[0]
cht_regs           1,312  13     u_core.kind[4]          u_counters.fcs_count[49]
cht_qm             521    --     u_shaper.enqueue2_link  shaper link RAM macro address pin
cht_calendar       320    33     phase_q[1]              due_q[839]
cht_meter          976    18     u_datapath.next[5245]   u_datapath.next[6503]
=================  =====  =====  ======================  ==================================

3.6 RAM macros
--------------

The RAM macros of each unit are counted by ``make -C syn macros``, which
elaborates every unit and the whole block in both builds with Yosys
(``syn/macros.tcl``), keeps the macros chosen by the RAM wrappers as black
boxes and counts their instances without synthesis. The counts are given in
the following table.

=================  ===========  ===========
Unit               Small build  Large build
=================  ===========  ===========
cht_time_base      0            0
cht_regs           0            0
cht_stream_filter  8            8
cht_meter          54           204
cht_regulator      10           15
cht_qm             28           120
cht_calendar       4            16
cht_stats          25           32
cht_tx_select      1            2
cht_editor         0            0
cht_tm             130          397
=================  ===========  ===========

cht_stats had 188 macros in the large build and 50 in the small build, all
fakeregfile_128x64, while each of its counter arrays was a two-port register
file. Its counters are now held in one-port RAMs (section 2.11 of the
microarchitecture notes), which take 29 fakeram7_2048x39 and 3
fakeram_256x128 in the large build, and 3 fakeram7_2048x39, 8
fakeram_256x128, 11 fakeram_256x64 and 3 fakeram7_64x256 in the small build.
The whole block had 135 and 397 macros before the change. The deep macros
take more area per bit than the register files, and a lane of 1,024 entries
fills half of a fakeram7_2048x39, so the unit's area grew from 56,340.1 um^2
to 106,136.5 um^2 (section 3).

The meter's ring rework (section 3.9) moved its rings into register files
with a bit write mask, which raised its macros from 34 to 54 in the small
build and from 52 to 204 in the large build, all of them fakeregfile_128x64
in the rings. The whole large build is therefore back at 397 macros. The
second change of section 3.9 splits each lane's ring into blocks of 128 rows
and keeps the counts of the meter at 54 and 204. These were counted by
``syn/macros.tcl``, the script of ``make -C syn macros``, run for cht_meter
alone in both builds. The rings fill their macros exactly, so no other
arrangement of fakeregfile_128x64 takes fewer (section 3.9).

3.7 Regulator EFD per entry
---------------------------

cht_regulator forms EFD when a regulator entry is written and stores it with
the entry (section 2.12 of the microarchitecture notes), so the two 20 x 12
multipliers of the frame path are gone. The change was measured against the
previous revision of the unit at two reduced sizes. Both columns of a row
were run by ``make -C syn synth-unit UNIT=cht_regulator CHT_SIZE=reduced
TOP_PARAMS="CFG cht_reduced_pkg::REGULATOR"`` with the sizes named, on a
machine shared with other synthesis runs and simulations. The results are
given in the following table.

==========================  ======  ======  ===================  ===================
Sizes (ports, streams)      Cells   Cells   Reg-to-reg setup WC  Reg-to-reg setup WC
                            before  after   before (ps)          after (ps)
==========================  ======  ======  ===================  ===================
2, 64                       46,027  44,356  804                  881
2, 256                      38,509  35,656  919                  897
==========================  ======  ======  ===================  ===================

The worst setup path of every run is a port path from ``now`` into the
expiry age of the state block, with +305 ps to +393 ps. The worst hold
slack at BC is -11 ps in every run, from a flip-flop straight to an output
port (section 6). At 64 streams the unit stays above 40,000 cells, because
its bucket empty times (64 x 32 bits) fall below the 4,096 bits at which the
RAM wrapper takes a macro and are built of flip-flops. They take 10,363 of
the 46,263 cells of the run at those sizes that keeps the hierarchy
(``HIER=1``). From 256 streams they are held in a macro, as in both builds,
so the reduced configuration now takes 256 streams (section 5.1). The small
and large builds' sizes were not run again, and the cht_regulator row of the
unit table predates the change.

3.8 Calendar slot groups
------------------------

The flags, keys and ranks of the calendar's slots and the scanner lanes that
visit them were moved from cht_calendar into cht_calendar_group, one
instance per group of 32 slots (section 3 of the microarchitecture notes).
The behaviour at the ports is unchanged, cycle for cycle, and the two
revisions are proved equivalent by ``make -C syn equiv-calendar``. The
target takes the revision before the change and the one that made it from
git and reads each with the reduced calendar configuration of section 5.1
(64 slots in 2 groups, 8 scanner lanes, 8 staging entries). Each is
flattened, and its asynchronous resets are modelled as synchronous ones.
The slot registers of the earlier revision are named again as the slices
that each group holds (``valid_q[63:32]`` as
``g_group[1].u_group.valid_q``, and likewise the due, busy, passed, mark and
check flags, the keys and the ranks), so that Yosys ``equiv_make`` pairs
every register of the two revisions one to one. ``equiv_simple`` then shows
that each of the 10,759 paired signals, the outputs among them, follows
from the paired registers of the cycle before. This proves the two
revisions equal from every state in which the paired registers agree,
which includes the state after reset. The record RAM macros are black
boxes, and because their inputs are paired signals, each pair of macros is
taken as one. The run took 8 minutes of wall time on a shared machine,
151 s of processor time and 339 MB. The same target with a copy of the group that has a deliberate
fault (the due bypass of an update removed, given by ``EQUIV_GATE_DIR``)
failed with the 64 due flags unproven.

Before the register map was written, Yosys ``equiv_induct`` with the moved
registers matched under their old names had not finished in 48 minutes,
eqy had left the partition of the busy flags undecided at a depth of 5,
and a bounded check with sby had reached 8 cycles after reset, too few for
a fault in the groups to reach the ports. The change was also checked by
the calendar unit tests of both builds, the top-level tests
top_release_latency_small, top_release_flood_large and
top_meter_hold_expiry_small, and calendar mutants 5, 6, 8 and 32. Of the calendar proofs, group, link, bound and
reach_group passed, and reach_member passed when run again on its own.
member reached its 10-minute limit in both runs, with a quarter of a core
or less on a loaded machine, and is not counted as passed. The sources of
these proofs, the selector and its harness, are unchanged by the
restructuring.

The small build was measured before and after the change by ``make -C syn
synth-unit UNIT=cht_calendar BUILD=small HIER=1``, one run after the other
on a machine shared with other syntheses and simulations. Its figures are
given in the following table. Modules under 1,000 NAND2 equivalents (the
check FIFO, the group round robin and every cht_calendar_rank) are
flattened into their parents. Slacks are worst setup at WC and worst hold
at BC in picoseconds.

=========================================  ========  ========
Figure                                     Before    After
=========================================  ========  ========
Cells                                      144,416   152,697
Area (um^2, with 4 fakeregfile_128x64)     19,628.8  20,522.2
cht_calendar own cells                     100,792   9,836
cht_calendar_group cells, each of 8        None      12,326
cht_calendar_selector cells                7,449     7,614
cht_calendar_staging cells                 35,670    35,747
cht_ram_1r1w_tiles cells                   505       505
Register to register                       +574      +526
lookahead to rank_q                        -162      +118
Register to release_entry                  +247      +283
Hold                                       +1        +1
Yosys CPU time (s)                         667       476
Wall time of the run (min)                 37        72
=========================================  ========  ========

The calendar's own logic falls from 100,792 to 9,836 cells. Each group is
mapped by an abc call of its own, and seven of the eight came to 12,326
cells and one to 12,713. The whole unit grows by 8,281 cells (5.7 %),
because logic is not optimized across the kept group boundaries. The
lookahead path still runs through the bypass rank, formed once in the
calendar, into the rank flip-flops of a group, and now has +118 ps. The
worst
setup path of both runs, from ``now`` to ``pop_valid``, runs from an input
port to an output port and has no budget in a unit run (section 2). The
second run had less of the machine, so its wall time is longer although
Yosys used less processor time.

The large build has 32 groups. Before the change, the flattened unit run
(``make -C syn synth-unit UNIT=cht_calendar``) gave 438,678 cells in
4,015 s (section 3.1), and ``make -C syn synth-large`` was stopped in its
first abc call, on the calendar's own logic, after about 45 minutes
(section 4). After the
change, ``make -C syn synth-unit UNIT=cht_calendar HIER=1`` reached
technology mapping after 40 minutes, mapped the calendar's own logic in
about 7 minutes and then each group in about 3 minutes. The slang front end
elaborates every instance into a module of its own, named after the
instance (for example ``cht_calendar_group$cht_calendar.g_group[5].u_group``),
so each of the 32 groups is mapped by an abc call of its own and not once
for all. The run was stopped after 70 minutes, with the calendar's own
logic and 6 of the 32 groups mapped, because the other groups needed about
85 minutes more. It has no figures, so the large build's cells and its
port paths release_entry and lookahead were not measured after the
change. The group modules of one run are identical apart from
their names, which a dump of the two groups of a 64-slot calendar after
elaboration showed, so a step that merges identical modules before mapping
would map the group once.

The slang front end shares one module among identical instances when
read_slang is given ``--disable-instance-caching=false``, which the flow
passes on from SYNTH_SLANG_ARGS. The small build was run with it, after the
change of section 3.2, by ``make -C syn synth-unit UNIT=cht_calendar
BUILD=small HIER=1 SYNTH_SLANG_ARGS=--disable-instance-caching=false``. The
run maps the group once, and all 8 group instances are that one module. Its
figures are given in the following table. Slacks are in picoseconds, worst
setup at WC and worst hold at BC.

=========================================  ========
Figure                                     Small
=========================================  ========
Cells                                      151,617
Area (um^2, with 4 fakeregfile_128x64)     20,464.5
cht_calendar own cells                     9,602
cht_calendar_group cells, mapped once      12,326
cht_calendar_selector cells                7,614
cht_calendar_staging cells                 35,288
cht_ram_1r1w_tiles cells                   505
Register to register                       +524
lookahead to rank_q                        +77
Register to release_entry                  +301
Input to output                            None
Hold                                       +1
Yosys CPU time (s)                         266
Wall time of the run (min)                 23
=========================================  ========

The small build has 1,080 cells fewer than in the run after the change to
slot groups. The group that had mapped to 12,713 cells there is now the
shared module (387 cells), and the rest is in the calendar's own logic (234)
and the staging set (459), which the drop flag of section 3.2 reaches. The
small build's worst setup path now runs from ``lookahead`` into the rank
flip-flops of a group, and no path runs from an input port to an output
port. The run shared the machine with other
syntheses and simulations, so its wall time is long against its processor
time.

The large build was run in the same way (``BUILD=large``). Yosys mapped
the calendar in 6 abc calls, one of them for the group module that all 32
group instances share, in 66 minutes of wall time and 511 s of processor
time on the shared machine. The run before the change to slot groups had
mapped 6 of its 32 group modules in 70 minutes. The large build has 474,017
cells, which the following table divides by module. The flattened run of
section 3.1 gave 438,678 cells, because logic is not optimized across the
kept boundaries.

=====================================  =========  ===========
Module                                 Instances  Cells
=====================================  =========  ===========
cht_calendar own logic                 1          13,484
cht_calendar_group                     32         12,326 each
cht_calendar_selector                  1          28,309
Group round robin of the selector      1          416
cht_calendar_staging                   1          35,905
cht_ram_1r1w_tiles                     1          1,471
=====================================  =========  ===========

The whole run took 83 minutes of wall time. Its worst setup path at WC,
-489 ps, runs from ``lookahead`` into the rank flip-flops of a group under
the unit's port budget, and in the whole block it starts at a flip-flop of
cht_time_base (section 3.1). Register to register it has +3 ps, from the
selector's group_valid flip-flop through the pick select to the busy flags
of a group, and +329 ps from the staging set to ``release_entry``. No path
runs from an input port to an output port, and the worst hold slack at BC
is +7 ps. The run has 16 fakeregfile_128x64 and 63,768.9 um^2.

3.9 Meter engine size
---------------------

The meter engine was reduced in size with no change at its ports. Before
the change, every check read its meter's whole ring of 32 sums (1,408 bits),
carried it through four pipeline stages and forwarded it to the next check
of the same meter, and each ring RAM wrapper held the row it read in a
register of its own. These copies of the ring, and not the tables, made up
most of the unit's cells, which is why 64 meters gave more cells than 1,024.

The ring of each lane now sits in a two-port register file with a bit write
mask, tiled from fakeregfile_128x64 macros. Every entry that a check brings
current takes one value, the sum before the check, so the check writes that
sum to those entries only and the pipeline never carries a whole ring. The
eight window entries are picked from the row at the macro outputs. The
operation of the lane issued one slot earlier writes its ring after this
read, so the entries it writes are taken from its sum. The configuration and
state RAMs of the lanes are read in the cycle before their words are taken
and keep no hold register (the HOLD option of the RAM wrapper), and the
result queue presents its head by an AND-OR of a one-hot head pointer.

The figures before and after the change are given in the following table.
Every run kept the unit's submodules through mapping, and was made by
``make -C syn synth-unit UNIT=cht_meter BUILD=<build> HIER=1``. Slacks are
worst setup at WC and worst hold at BC, in picoseconds.

==========================  ============  ============  ============  ============
Figure                      Small before  Small after   Large before  Large after
==========================  ============  ============  ============  ============
Cells                       104,310       42,249        109,708       69,835
RAM macros                  34            54            52            204
Area (um^2)                 60,820.7      28,201.5      119,744.9     95,902.1
cht_meter_datapath cells    62,514        27,217        62,500        26,918
Register-to-register setup  +978          +274          +1,009        -1,079
Worst setup, any path       +451          +274          +542          -1,079
Worst hold                  +5            +5            +5            +5
==========================  ============  ============  ============  ============

The masked ring write alone, measured the same way on the small build
before the other three changes, gave 48,425 cells and +831 ps register to
register, and its flattened run (``make -C syn synth-unit UNIT=cht_meter
BUILD=small``) gave 47,359 cells.

The worst register-to-register path of the small build after that change
ran from init_done to the write address pins of the ring macros (5 cells),
and the large build missed setup by 1,079 ps from init_done to the write
mask pins of the ring macros (4 cells), where each entry's mask bit drove
176 macro pins (44 bits in each of four register-file rows) from one gate.
The 17 meter unit tests and the 11 top-level meter tests of the small build
passed on that revision.

Where the cells of that revision sat was read from a hierarchical run with
identical instances merged (``make -C syn synth-unit UNIT=cht_meter
BUILD=small HIER=1 SYNTH_SLANG_ARGS=--disable-instance-caching=false``),
which gave 41,933 cells. The lanes are flattened into the unit's own logic
by that run. Its largest parts are given in the following table.

===============================  ======  ============  ==================================
Module                           Cells   Flip-flops    Largest flip-flop group
===============================  ======  ============  ==================================
cht_meter with its lanes         14,967  2,995         Result queue records, 2,112
cht_meter_datapath               26,912  5,387         Thresholds less the contribution,
                                                       1,056 in six stages
===============================  ======  ============  ==================================

Each record flip-flop of the result queue took two gates (an AND3 of the
issue, the slot decode and the intake bit, and an AO21 with the held bit),
and the datapath carried the window parts of the configuration from the
read at issue to the stage that uses them.

The unit was then reduced a second time, keeping one operation per cycle and
every behaviour that the specification gives, and the timing miss of the
large build was removed. The changes are given below, and section 2.3 of the
microarchitecture notes describes the resulting structure.

* The result queue writes the intake record into the free slot at its
  allocation pointer in every cycle. The select of that slot and its
  complement are flip-flops, so each of the 2,112 record flip-flops takes
  one AND-OR gate, where it took two gates behind a decode of the issue.
* The two window parts of a meter's configuration are read four cycles
  after issue, in a cycle of the lane's own parity, just before the offsets
  are needed. The thresholds less the contribution are formed there and
  carried three stages instead of six, and the offsets are no longer
  carried at all.
* The sum before an operation is settled as soon as the operation that
  last wrote it reaches the last stage, in the third, fifth or seventh
  stage, so the forwarding chain ends two stages after the pipeline instead
  of six. The field mask and sign bit of the granule are formed in the
  stage that uses them, and the deadline of a held enqueue travels in the
  key field, which such an enqueue does not use. The write mask of the
  ring is formed as a thermometer of ages rotated by the slot.
* Each lane's ring is split into blocks of 128 rows, one register-file
  macro deep. Every block takes its read and write ports from flip-flops of
  its own, loaded one cycle before the access from the requests of the
  datapath and gated by the block's own request, so that synthesis does not
  merge the copies. A mask or data bit then drives the 44 or 32 pins of one
  macro row. The rings are no longer cleared after reset, so init_done no
  longer reaches the ring macros. The state word of every meter is cleared
  to kS = 31, which no programmed k equals, and the first check of a meter
  therefore rewrites all 32 entries before any is read.

The figures before and after this second change are given in the following
table. Both were made by ``make -C syn synth-unit UNIT=cht_meter
BUILD=<build> HIER=1``, and the macros were counted by ``syn/macros.tcl``,
the script of ``make -C syn macros``, for cht_meter alone. Slacks are worst
setup at WC in picoseconds.

==========================  ============  ============  ============  ============
Figure                      Small before  Small after   Large before  Large after
==========================  ============  ============  ============  ============
Cells                       42,249        39,402        69,835        69,170
RAM macros                  54            54            204           204
Area (um^2)                 28,201.5      27,681.0      95,902.1      95,485.8
cht_meter_datapath cells    27,217        26,103        26,918        26,353
Register-to-register setup  +274          +878          -1,079        +951
Worst setup, any path       +274          +631          -1,079        +592
==========================  ============  ============  ============  ============

The small build is now 598 cells under 40,000. Its worst register-to-register
path runs from the read data of a window RAM through the threshold less the
contribution (21 cells), and its worst path of all from the lane phase to
in_ready (5 cells). Its worst hold slack at BC is +5 ps, on flip-flops that
drive output ports. In the large build the miss of 1,079 ps is gone. Its
worst register-to-register path runs from the row select of a window RAM
wrapper to the threshold less the contribution (+951 ps), and its worst path
of all from the lane phase to in_ready (+592 ps). Its worst hold slack at
BC is +5 ps.

The large build keeps its 204 macros, 176 fakeregfile_128x64 in the rings
and 28 fakeram_256x128 in the configuration and state RAMs. A ring row of a
lane is 1,408 bits and a lane holds 512 rows, which fill 88 macros of 128 by
64 bits exactly, and fakeregfile_128x64 is the deepest and widest
register file with a bit write mask in the PDK. No other arrangement of that
macro holds the rings in fewer. A one-port macro without a mask would need
the whole row written back, which is the whole ring carried through the
pipeline that the first change removed. The three configuration RAMs of a
lane cannot share a wider macro either, because the general part and the
window parts are read in different cycles at different addresses and a
table write replaces one part only, which a macro without a write mask cannot
do alone.

The large build has two kept lane modules of 14,965 cells each, mostly the
multiplexer that picks a 1,408-bit row from the four blocks of a ring.

The change was checked by the meter unit tests of the small build, run one
at a time from the test binary that ``make test JOBS=2 TESTS='meter_*'``
built on this revision, with the plusargs of the test list. All 16
meter_unit_*_small tests passed. meter_directed_small, the large build's
meter unit tests and the top-level meter tests (top_meter_*) were not run to
the end on this revision, because their builds had not finished on the
shared machine, and their results are not known. ``make lint`` and
``make elab`` passed on this revision.
No equivalence proof was run. The function at the
ports is not unchanged in every cycle. The window parts are read four cycles
after issue, so a table write to the bank of an operation in flight can
reach that operation, which the shadow banks rule out in the block, and out
and discard show the intake record while their valid is low and the queue
is empty. A proof would need both excluded from the comparison.

3.10 Look-ahead copies
----------------------

The time base now registers one copy of the look-ahead time for each slot
group of the calendar (32 in the large build), and each group forms the due
flags and ranks of the update and hold bypasses from its own copy, which
also feeds its scanner lanes. Before the change the two bypasses were formed
once in the calendar and drove the rank flip-flops of all 1,024 slots, the
path that missed by 588 ps in the earlier whole-block run of section 4.3. No look-ahead net now drives the
slots of more than one group. The copies are loaded from one next value, so
Yosys would merge them (opt_merge), and they carry the keep attribute. A
Yosys synthesis of the time base alone kept 1,146 flip-flops with the
attribute and 154 without it, and the netlist of ``make -C syn synth-unit
UNIT=cht_time_base`` holds all 1,024 copy flip-flops (lookahead[0] to
lookahead[1023]).

The time base was synthesized at the large build's sizes by ``make -C syn
synth-unit UNIT=cht_time_base``, before the change (on a copy of the
revision before it) and after it. Its figures are given in the following
table. Slacks are worst setup at WC and worst hold at BC in picoseconds.

=========================  ===========================  ===========================
Figure                     Before                       After
=========================  ===========================  ===========================
Cells                      1,236                        3,206
Area (um^2)                179.9                        597.6
Worst setup, any path      +455, prescale to pending    +354, ctl to a look-ahead
                                                        copy
Register to register       +1,247, now to now           +1,154, scheduled to a
                                                        look-ahead copy
Hold                       -12                          -12
=========================  ===========================  ===========================

The calendar was synthesized at the large build's sizes by ``make -C syn
synth-unit UNIT=cht_calendar BUILD=large HIER=1
SYNTH_SLANG_ARGS=--disable-instance-caching=false``, after the change and
on a copy of the revision before it. Both ran capped at 6 GiB of address
space on shared cores. Their figures are given in the following table.

=========================================  ===================  ===================
Figure                                     Before               After
=========================================  ===================  ===================
Cells                                      476,283              503,490
Area (um^2, with 16 fakeregfile_128x64)    63,932.6             66,418.7
cht_calendar own cells                     13,858               32,465
cht_calendar_group cells, mapped once      12,388               12,595
cht_calendar_selector cells                28,799               30,168
Group round robin of the selector          437                  442
cht_calendar_staging cells                 35,302               35,904
cht_ram_1r1w_tiles cells                   1,471                1,471
Worst setup from ``lookahead``             -238, to a due flag  +64, to a rank
Register to register                       -166, selector       -542, phase_q to
                                           group_valid to       a due flag
                                           last_member_q
Register to release_entry                  +283                 +312
Input to output                            None                 None
Hold                                       +8                   +7
Yosys CPU time (s)                         516                  667
Wall time of the run (min)                 43                   71
=========================================  ===================  ===================

The calendar's own logic grows by 18,607 cells, the due compares and ranks
of the two bypasses in each of the 32 groups. The other modules have the
same RTL in both runs and still differ by up to 5 %. The run of section
3.8, on an earlier revision, gave -489 ps from ``lookahead`` and +3 ps
register to register, so single runs of this unit can differ by a few
hundred picoseconds on the same path.

The look-ahead ports of a unit run have the unit's input budget (section
2), and the worst of them, lookahead[719] to the rank flip-flops of group
22, now has +64 ps. In the whole block each copy is a flip-flop of
cht_time_base, which leaves about 960 ps more on this path (section 3.1).
In the whole large build the path has +967 ps (section 4.3).

The worst register-to-register path after the change, -542 ps, runs from
the scan phase register phase_q of the calendar through one INVx1 that
drives the phase pins of all 32 groups, a net of 192 pins and 183 fF with a
slew of 2.6 ns, into the due flags. The group's RTL is unchanged, but its
mapping loads each phase pin with 6 cells instead of 4. In the run before
the change the same inverter drove 128 pins (117 fF), and the path had
+30 ps. The scan phase is therefore the same kind of net as the look-ahead
was, one driver for every group, and it was copied afterwards as described
below. The whole large build times the path from the copies at +1,062 ps
(section 4.3). The 400 worst register-to-register endpoints of the run after
the change are all due and rank flags reached from phase_q, so its worst
path elsewhere was not measured. The figures of both runs come from
``synth_summary.txt`` and from
OpenSTA reports from phase_q, from ``lookahead`` and between registers on
the same netlists.

The time base and calendar were shown equal to the revision before the
change at their ports by a Yosys equivalence check. Both revisions were
connected as in cht_tm at 64 slots (two groups, the reduced size of section
5.1), with a flip-flop model in place of the record RAM, and compared by
equiv_make, equiv_simple -seq 5 and equiv_induct -seq 5. All 21,021
equivalence points were proven, among them every output bit and both
look-ahead copies against the single register before the change. The
points are the signals of equal name in both revisions, so the proof holds
from any state in which those agree, such as the state after reset. The
layout of cht_time_base in section 5.2 predates the copies and was not
repeated. The unit
tests of the calendar and the time base at both sizes (46 tests),
top_random_small, top_random_large and top_smoke_random_init_small passed
(``make test JOBS=2``), as did calendar_bypass_small and
time_base_lookahead_small with coverage (``COVERAGE=1``), ``make lint`` and
``make elab``. Mutants 6 and 8 of the calendar, whose lines moved, are still
killed (``scripts/mutants.py run``).

The calendar then received one copy of the scan phase register phase_q per
slot group. Every copy counts from reset by itself and carries the keep
attribute, and each group takes its phase pins from its own copy. The
netlist of the run below holds all 96 copy flip-flops (3 bits in each of 32
groups). The unit was synthesized again by the same command, on three cores
of the shared machine. Its figures are given in the following table beside
those of the run after the look-ahead copies. Slacks are in picoseconds.

=========================================  ===================  ===================
Figure                                     Look-ahead copies    Phase copies
=========================================  ===================  ===================
Cells                                      503,490              499,896
Area (um^2, with 16 fakeregfile_128x64)    66,418.7             66,201.1
cht_calendar own cells                     32,465               32,456
cht_calendar_group cells, mapped once      12,595               12,515
cht_calendar_selector cells                30,168               29,885
Group round robin of the selector          442                  442
cht_calendar_staging cells                 35,904               35,162
cht_ram_1r1w_tiles cells                   1,471                1,471
Worst setup from phase_q                   -542, to a due flag  +970, to a rank flag
Worst setup from ``lookahead``             +64, to a rank       +90, to a rank
Register to register                       -542, phase_q to     -182, selector
                                           a due flag           group_valid to a
                                                                busy flag
Register to release_entry                  +312                 +322
Input to output                            None                 None
Hold                                       +7                   +7
Yosys CPU time (s)                         667                  265
Wall time of the run (min)                 71                   14
=========================================  ===================  ===================

The net of each phase copy now stays within its group (4 pins at the
flip-flop and 5 at the inverter after it), and the worst path from phase_q
meets setup by 970 ps. The worst
register-to-register path, -182 ps, runs from the selector's group_valid
flip-flop to check_open, one AND4x1 that gates the held heads of all 32
groups (160 pins, 81 fF and a slew of 1.1 ns), and from there through the
selector's pick to the busy flags of a group. In this run 837
register-to-register endpoints miss setup, 416 busy flags of the groups,
256 group_rank_q and 160 last_member_q flags of the selector and 5 bits of
slot_q. The run before the look-ahead copies had -166 ps from the same
group_valid flip-flop. check_open is another net with one driver for every
group, and it was not changed. Wall times on the shared machine depend on
its other load, so the two runs' times are not compared.

The phase copies are proved equivalent to the revision before them by
``make -C syn equiv-calendar-phase``. The target takes that revision from
git and compares it with the working tree, both read at the reduced
calendar configuration of section 5.1 (64 slots in 2 groups, 8 phases) and
prepared as in section 3.8. The single phase register of the earlier
revision is renamed, and phase_q is formed again from two copies of it, so
that Yosys ``equiv_make`` pairs each copy with the register that it
replaces. ``equiv_simple`` then shows that each of the 15,881 paired
signals, the outputs and the phase pins of both groups among them, follows
from the paired registers of the cycle before. The later revision has 280
flip-flop cells after flattening and the earlier one 279, the difference
being the second copy. The run took 66 s of wall time and 274 MB. The same
target with a copy whose second group wraps its phase one step early (the
compare with ``PHASES - 1`` changed to ``PHASES - 1 - (group == 1)``, given
by ``EQUIV_GATE_DIR``) failed with 6 signals unproven, the three bits of
that copy and the phase pins of group 1. The six formal tasks of the
calendar, whose sources do not contain the phase, passed on this revision
(member 146 s, group 3 s, link 1 s, bound 2 s, reach_group 3 s and
reach_member 334 s).

3.11 Check gate copies
----------------------

The check gate (check_open) lets the held heads of the slot groups into the
pick. It was the AND of the check turn and the room in the check FIFO for
every head in flight, formed from the selector's group_valid, slot_valid_q,
read_valid_q and the FIFO count, and one gate drove the held-head pins of
all 32 groups. The gate is now a flip-flop with one copy per slot group.
Every copy is loaded with the same expression formed from the next values
of those registers, which are the inverted turn, the FIFO count after the
push and pop of the cycle, the selector's next group_valid (a new selector
output, group_valid_next), the pick valid and slot_valid_q. Each group
takes its pins from its own copy. The selector's enable reads the same
in-flight sum but reaches none of the failing endpoints, and it was left
unchanged. The assertion a_check_open_copies compares every copy with the
earlier expression in every cycle of simulation, and it failed in
calendar_check_block_small on a copy of the design that adds the current
group_valid in place of its next value.

The copies carry the keep attribute. Given to one block that loaded all
copies, the form of the look-ahead copies in the time base, the attribute
did not survive the synthesis of the calendar, which split that flip-flop
by bit and merged the bits into one. That run kept one
copy flip-flop, whose inverter drove all 160 held-head pins (81 fF, slew
1.1 ns), and still met setup register to register by 227 ps, because the
in-flight sum no longer lies between group_valid and the gate. Each copy
now has a block of its own, and the netlist below holds all 32 copy
flip-flops, each of which drives the pins of its own group through one
inverter.

The unit was synthesized again by ``make -C syn synth-unit
UNIT=cht_calendar BUILD=large HIER=1
SYNTH_SLANG_ARGS=--disable-instance-caching=false``, on three cores of the
shared machine and capped at 6 GiB of address space. Its figures are given
in the following table beside those of the run after the phase copies
(section 3.10). Slacks are in picoseconds, worst setup at WC and worst hold
at BC.

=========================================  ===================  ===================
Figure                                     Phase copies         Check gate copies
=========================================  ===================  ===================
Cells                                      499,896              499,036
Area (um^2, with 16 fakeregfile_128x64)    66,201.1             66,525.8
cht_calendar own cells                     32,456               31,919
cht_calendar_group cells, mapped once      12,515               12,492
cht_calendar_selector cells                29,885               30,298
Group round robin of the selector          442                  442
cht_calendar_staging cells                 35,162               35,162
cht_ram_1r1w_tiles cells                   1,471                1,471
Register to register                       -182, selector       +245, selector
                                           group_valid to a     group_valid to a
                                           busy flag            check gate copy
Register-to-register endpoints missing     837                  0
Worst setup into a busy flag               -182                 +828
Worst setup from a check gate copy         None                 +678
Worst setup from ``lookahead``             +90, to a rank       -3, to a rank
Register to release_entry                  +322                 +322
Input to output                            None                 None
Hold                                       +7                   +7
Yosys CPU time (s)                         265                  262
Wall time of the run (min)                 14                   16
=========================================  ===================  ===================

The worst register-to-register path, +245 ps, now runs from the selector's
group_valid flip-flop through the second stage of the selector and the
group round robin's grant valid into group_valid_next, and from there
through the in-flight sum to the D pins of the 32 copies (36 cells). Its
last gate (AO211x2) drives those 32 pins with a slew of 127 ps. The path
from a copy through a group's candidates and the selector's pick valid back
to the copies has +678 ps. The endpoints that missed before now have +828
ps (busy flags), +838 ps (group_rank_q), +851 ps (last_member_q) and +897
ps (slot_q), all from the selector's group_index_q. The path from
``lookahead`` runs under the unit's input budget and is -3 ps in this run
against +90 ps in the last, the spread between single runs that section
3.10 notes. The module sizes other than the calendar's own logic come from
the same RTL in both runs. Yosys took 10 of the 16 minutes of the run and
at most 477 MB. The figures come from ``synth_summary.txt``,
``synth_stat.txt`` and OpenSTA reports from the copies and into the
earlier endpoints on the same netlist.

The copies are proved equivalent to the revision before them by ``make -C
syn equiv-calendar-open``. The target takes that revision from git and
compares it with the working tree, both read at the reduced calendar
configuration of section 5.1 and prepared as in section 3.8. The copies
have no register to pair with, but each group's check_open pin is paired,
and ``equiv_simple`` follows a copy back through its flip-flop to the
paired signals of the cycle before. All 15,879 paired signals, the outputs
and the check_open pins of both groups among them, were proven in 216 s of
wall time, 65 s of processor time and 288 MB. This proves the two revisions
equal from every state in which the paired signals agree. The state after
reset is one of them, because every copy resets open, as the earlier gate
is with the turn set and the check FIFO and pipeline empty. The same target
with the faulty copy of the first paragraph (given by ``EQUIV_GATE_DIR``)
failed with 194 signals unproven, the check_open pins of both groups and
the 64 candidate bits under each of their three names.

The calendar unit tests of both builds (36 tests), top_random_small,
top_release_latency_small and top_meter_hold_expiry_small passed, as did
``make lint`` and ``make elab``. The six formal tasks of the calendar, which read the
selector and so its new output, passed (member 111 s, group 2 s, link 1 s,
bound 1 s, reach_group 1 s and reach_member 204 s), and calendar mutant
32, whose line moved, is still killed (``scripts/mutants.py run``).

3.12 Deficit update after a dequeue
-----------------------------------

The layout of cht_tx_select at the reduced size of section 5.1 (``make -C
syn pnr-reduced PNR_REDUCED=cht_tx_select``) routed with no DRC violation
and missed setup at WC by 8 ps (TNS -240 ps). Every failing path ran from
dequeue_ready, whose input delay is half the period (section 2), into the
deficit counters of the port's shaper. A DRR visit is valid only in the
cycle of the acceptance, and its valid took part in the pick of the visited
class ahead of the deficit adder, so dequeue_ready passed through the pick,
the adder and its saturation before the counter's multiplexer.

The shaper now picks the visited class by visit_class alone, which comes
from the dequeue register, and forms the visited sum in every cycle. The
charged, cleared and held values are formed from registered state as
before, and the visit valid only selects the visited sum among them in the
last multiplexer ahead of each counter. No other input of the shaper
follows dequeue_ready. The charge comes from the sized stage two cycles
after the acceptance, and the pointer takes the visit valid as its enable
only. The remaining input paths through arithmetic start at mac_bytes (the
outstanding count) and tq_head (the guard band fit of the gate engine), and
both meet setup with the figures below.

The unit was synthesized before and after the change by ``make -C syn
synth-unit UNIT=cht_tx_select CHT_SIZE=reduced TOP_PARAMS="CFG
cht_reduced_pkg::TX_SELECT"``, and the slacks from each input were read
from the same netlist with OpenSTA. The figures are given in the following
table, in picoseconds at WC unless stated.

=======================================  ==============  ==============
Figure                                   Before          After
=======================================  ==============  ==============
Cells                                    36,641          36,763
Area (um^2)                              4,975.0         4,986.5
Worst setup from dequeue_ready           -22 (24 cells)  +604 (10 cells)
Worst setup from mac_bytes               +339            +392
Worst setup from tq_nonempty             +397            +257
Worst setup from tq_head                 +149            +167
Worst input to register                  -22             +150, csr to
                                                         the gate fit
Register to register                     +573            +452
Hold at BC                               -6              -6
=======================================  ==============  ==============

The path from dequeue_ready now ends at a deficit counter after the accept
decode and the counter's multiplexer. The register-to-register path from
advance into the credits and the paths from tq_nonempty come from logic
that the change leaves alone. Their lower slack after it was not traced to
a cause, and it is taken to be the spread of abc between runs. The hold figure is the path from the dequeue register to its output
port, which the layout repairs.

The shaper is proved equivalent to the revision before the change by
``make -C syn equiv-tx-select-deficit``. Both revisions keep the same
registers under the same names, and every register, output and shared
internal signal is paired by ``equiv_make``, except the visited class pick
and its sum, which now differ in cycles without a visit. All 1,847 paired
signals were proven by ``equiv_simple`` in 20 s of wall time and under 100 MB. The
same target failed on two copies with a one-line fault (given by
EQUIV_GATE_DIR), one selecting the visited sum by the class decode without
the valid (144 signals unproven) and one inverting the class decode (152).
The unit tests of both builds (42 tests), top_shares_transparent_large,
top_shares_insert_small, top_gates_small and ``make lint`` passed. No row
of the mutant table lies in the shaper, so ``scripts/mutants.py relocate``
moved none. Three one-line faults on the changed lines were run against
the small unit tests on copies, as a mutant row is run, and each was
killed: the two faults above (tx_select_drr_small, and the assertion
a_one_visit in tx_select_slot_small) and a charge that keeps the deficit
unpaid (tx_select_drr_small).

3.13 Restructure proofs
-----------------------

The five restructure proofs of sections 3.4, 3.8, 3.10, 3.11 and 3.12 run
one Yosys script, ``syn/restructure_equiv.tcl``. Each make target passes it
the top, the file lists, the top parameters and the paired black boxes of
the unit, the two revisions, and the steps in which the proofs differ: the
register map, the registers that moved, the unpaired signals, the memory
and constant flip-flop clean-up, the depth and the signals proved last. It
takes the place of one script per target, and on the same revisions it
hands the proof passes the same commands as those did and the same design,
compared in an RTLIL dump taken before the proof passes.

Each of the five proofs had passed before, as the sections above give. All
five were run again with the script on this revision by ``make -C syn
<target> EQUIV_MEMORY_GB=2``, which caps the address space of Yosys at
2 GB, and all passed. Their figures are given in the following table. The
memory is the peak reported by Yosys, and wall times depend on the other
load of the shared machine.

===========================  ==============  =========  ===========
Target                       Paired signals  Wall time  Peak memory
===========================  ==============  =========  ===========
``equiv-calendar``           10,759          68 s       337 MB
``equiv-tx-select``          13,596          128 s      616 MB
``equiv-calendar-phase``     15,879          66 s       282 MB
``equiv-calendar-open``      15,879          64 s       288 MB
``equiv-tx-select-deficit``  1,847           6 s        98 MB
===========================  ==============  =========  ===========

``equiv-calendar-phase`` pairs 15,879 signals where section 3.10 gives
15,881, because its later revision is the working tree, which now also
holds the check gate copies of section 3.11. With the revision that made
the phase copies as the later one (given by ``EQUIV_GATE_DIR``) the target
pairs 15,881 signals, as before.

Under the same cap the faulty copy of section 3.10 failed
``equiv-calendar-phase`` with the same 6 signals unproven. The faulty copies
of sections 3.8 and 3.4 failed their targets in another way.
``equiv_simple`` left exactly the 64 due flags and the two ``port_open``
flags unproven, and ``equiv_induct`` then ran into the 2 GB cap (1.4 GB
resident) and stopped with an exception before ``equiv_status``. Under
this cap such a fault is therefore named by the log of ``equiv_simple``,
not by the status report.

The later revision of ``equiv-tx-select-deficit`` was the working tree,
and the shaper has since gained the visited channel and a DRR pointer per
channel, so the target stopped on the unmatched visit_channel port. Its
later revision is now the commit of the change itself, and on this revision
the target again proved all 1,847 paired signals.

3.14 Transmission selection with two channels
---------------------------------------------

The two channels of frame preemption (section 13 of the interface
specification, section 2.14 of the microarchitecture notes) were
synthesized at the reduced size of section 5.1, which is 1 port. The
flattened run was made by ``make -C syn synth-unit UNIT=cht_tx_select
CHT_SIZE=reduced TOP_PARAMS="CFG cht_reduced_pkg::TX_SELECT"``, which runs
the synthesis step of ``make -C syn pnr-reduced``, and the run that keeps
the hierarchy by the same target with ``HIER=1``. Both runs were made on
the RTL of this revision, whose figures are given in the following table.
Slacks are in picoseconds.

=========================  ==================================  ==================================
Figure                     Flattened                           ``HIER=1``
=========================  ==================================  ==================================
Cells                      46,988                              50,068
Flip-flops                 5,468                               5,468
Area (um^2)                6,346.6                             6,612.7
Worst setup, WC            +126, tq_nonempty to the class of   +153, Xa to the remaining time of
                           the dequeue request, 21 cells       the next entry, 35 cells
Register to register, WC   +311, Xa to the remaining time of   +153, the same path
                           the next entry, 35 cells
Input to register, WC      +126, the path above                +227, edit_mode of port 0 (csr)
                                                               to the gate check, 19 cells
Register to output, WC     +598, gate_bank                     +669, gate_bank
Hold, BC                   -10, the hold_request flip-flop to  -10, the same path
                           its port
Yosys wall time and peak   45 min 55 s, 292 MB                 2 min 0 s, 247 MB
=========================  ==================================  ==================================

Neither run has a path from an input port to an output port. The flattened
run's wall time was spent almost all in the system, while the memory group
that it shared with other builds was held at its limit. Its processor time
in user mode was 132 s.

The first two-channel RTL had 47,756 cells flattened and 53,857 with
``HIER=1``. Three changes were made to it. Apart from the timing of the
holdover, none of them changes what the unit does at its ports.

* The tick projection of each port, with its tick-duration multiply, drove
  no output. The flattened run already removed it, but with the hierarchy
  kept it crossed the boundary of the port module and stayed, and the worst
  path of that run ended there (-181 ps, ticks_per_byte of port 0 to the
  tick-duration products). It is no longer formed, so both runs now have the
  same 5,468 flip-flops.
* The class pick and the add of a charge to the outstanding counts serve one
  channel per cycle, so each is built once (section 2.14 of the
  microarchitecture notes). The pick now follows the choice of channel,
  which puts it on the flattened run's worst path.
* The holdover is registered before it is added to s + lead (section 13.4 of
  the interface specification). Its path from the csr input was the
  flattened run's worst at +10 ps. The input now goes straight to a
  flip-flop, with +1,025 ps, and the register reaches the holdover time
  with +931 ps, both in the run that keeps the hierarchy. In the flattened
  run neither is among the 300 worst input paths, the last of which has
  +243 ps.

The modules of the run that keeps the hierarchy are given in the following
table, with those of the first two-channel RTL.

=================================  =========  ==========
Module                             Cells      Before
=================================  =========  ==========
cht_tx_select (own cells)          10,356     13,067
cht_tx_select_gate                 12,174     12,227
cht_tx_select_tables (own cells)   10,362     10,402
cht_tx_select_shaper               7,707      8,368
cht_ram_1rw, the gate list RAM     6,988      6,755
cht_tx_select_port (own cells)     2,481      3,038
=================================  =========  ==========

The top lost the tick-duration products and their stages, and the port
module lost the projection's registers, the second class pick and one
adder. The RTL of the shaper and of the list RAM did not change, so their
differences of -661 and +233 cells come from the mapping.

At 1 port the unit had 39,996 cells before the channels (section 5.1), so
the channels still add 6,992 cells flattened and keep the unit above the
40,000 cells of a unit layout. Apart from the class pick and the charge
add, each block of section 2.14 of the microarchitecture notes is used by
both channels in the same cycle. The gate check of every cycle uses the
budget of each class's own channel (section 13.4 of the interface
specification), a dequeue of the express channel updates Xe(p) and Xa(p) in
the same cycle, and the rebase gives both from cycle r + 6 + p (section
10.4). The budgets could be cut from 16 to 15 bits, because no wire length
reaches 2^15 bytes, but their saturation still needs the whole product. The
time compares are modulo 2^32 by the specification.

Transmission selection therefore cannot be laid out whole at 1 port. It is
laid out as two designs (section 5.1), the port module cht_tx_select_port
with its shaper and gate (22,362 cells in the run that keeps the hierarchy)
and the rest (the top's own logic, the tables and the list RAM, 27,706
cells), which holds the port module as a hard macro. Since then the
synthesis step of ``make -C syn pnr-reduced`` black-boxes the port module in
cht_tx_select, so the figures of the table above are those of the earlier
command. The whole unit at 1 port is synthesized by the same command with
any other run name, for example ``CHT_SIZE=whole``. Putting the gate list
RAM on a macro at 1 port, as both builds do, is not enough on its own,
because the flattened unit less all 6,988 cells of the RAM module would
still have about 40,000, with no margin below the limit.

4. Whole-block results
======================

The whole block keeps its hierarchy through technology mapping (section 1).
The slang front end elaborates every instance into a module of its own
unless its instance caching is enabled, so each of the calendar's slot
groups, each port of transmission selection and each editor was mapped by
an abc call of its own (section 3.8). ``syn/config.mk`` therefore passes
``--disable-instance-caching=false`` to read_slang (SYNTH_SLANG_ARGS), and
identical instances share one module. The option is marked experimental in
slang. The module counts with the option are given in the following table.
They were read from the canonicalize and generic synthesis steps of each
run.

================================  ===========  ===========  ==============================
Figure                            Small build  Large build  Make target
================================  ===========  ===========  ==============================
Modules after elaboration         117          117          ``make -C syn synth-small``,
                                                            ``make -C syn synth-large``
Modules mapped one at a time      49           52           ``make -C syn synth-small``,
                                                            ``make -C syn synth-large``
================================  ===========  ===========  ==============================

Without the option the small build mapped 176 modules one at a time, among
them 8 calendar groups, 8 transmission selection ports and 8 editors. The
large build has 32 groups and 16 ports, which are now mapped once each.

4.1 Instance caching check
--------------------------

The option was checked on cht_editor, whose receive and transmit sides
each hold a CRC instance. The unit was synthesized at the small build's
sizes with its submodules kept, by the flow's synthesis step with the
arguments of ``make -C syn synth-unit UNIT=cht_editor BUILD=small HIER=1``,
once as configured and once with SYNTH_SLANG_ARGS empty. The results are
given in the following table.

=========================  ==================  =================
Figure                     Without the option  With the option
=========================  ==================  =================
Modules in the netlist     6                   5
CRC modules mapped         2                   1
Cells                      10,103              10,160
Area (um^2)                1,440.8             1,450.1
=========================  ==================  =================

The two netlists are not identical, because the top and the transmit side
were mapped differently, so they were compared by
``syn/netlist_equiv.tcl``.
It reads both netlists with the cell functions of the Liberty files,
flattens them and builds a miter. The asynchronous resets are modelled as
synchronous ones, every flip-flop of both sides starts at zero with rst_n
and every other input left free, and undefined values of the cell models
are taken as zero on both sides. ABC's dprove then checks that the miter
output never rises.

The proof was undecided. dprove found no difference in the first 6 cycles
and then reached its time limit in the induction after 18 minutes, so the
equivalence of the two netlists is not claimed. A copy of the netlist with
one AND gate of the top changed to OR, a deliberate test change, was
reported as not equivalent, with the difference in cycle 8. A difference
that first shows after 6 cycles is therefore not excluded.

The netlists of all three runs of the small build with the option
(section 4.2) ran the gate_smoke test to its end in Verilator and passed
(``make -C syn gate-verilator``, section 8 of the test plan). This checks the shared modules in use but proves nothing about
states the test does not reach.

4.2 Small build
---------------

``make -C syn synth-small`` was run on the RTL of this release, with the
bounds of the clock crossing (section 2.1). It was run in a memory group of
6.5 GiB on two cores of a machine that also ran a layout and the CI run.
Yosys mapped its modules in 14 minutes with a peak resident memory of
1.1 GB, the flow's conversion of the netlist to a database took 2.9 GB, and
OpenSTA took 4 minutes and 4.1 GB. Its figures are given in the following
table. Slacks are in picoseconds, before layout.

==========================================  =================================================
Figure                                      Value
==========================================  =================================================
Cells                                       746,138
Area                                        246,704.6 um^2 including RAM macros
RAM macros                                  130 (24 fakeram7_2048x39, 3 fakeram7_64x256,
                                            22 fakeram_256x128, 21 fakeram_256x64,
                                            4 fakeram7_128x64, 56 fakeregfile_128x64)
Worst register-to-register setup slack, WC  +321 ps, the frame lengths of the sized stage of
                                            transmission selection to the CBS credits of a
                                            port's shaper, 34 cells
Worst input-to-register setup slack, WC     +168 ps, m_axis_tready to the edit-mode FIFO
                                            count of its editor, 21 cells
Worst register-to-output setup slack, WC    +494 ps, now of the time base to local_time
Input-to-output paths                       None
Crossing paths, pclk to clk                 55, worst +1,838 ps against a bound of 2,083 ps
Crossing paths, clk to pclk                 35, worst +9,806 ps against a bound of 10,000 ps
Worst hold slack, BC                        -12 ps, flip-flops that drive output ports
                                            (pslverr, irq, prdata), repaired in layout
==========================================  =================================================

The paths between units that section 4.3 gives for the large build were
timed in the same run. Their worst setup slacks at WC and hold slacks at BC
are given in the following table. The netlist holds 24 scan phase
flip-flops in the calendar, the copies of its 8 groups.

=================  ========  =====  =======  ==============================================
Path               Setup WC  Cells  Hold BC  Worst setup start and end
=================  ========  =====  =======  ==============================================
release_entry      +551      32     +95      staging valid_q to a transmission-queue link
                                             entry of cht_qm
lookahead          +1,023    18     +116     a look-ahead copy to the rank flip-flops of
                                             a slot group
Scan phase         +995      20     +51      a phase_q copy to the rank flip-flops of its
                                             slot group
tx_select inputs   +505      20     +40      now of the time base to the rebase pipeline
                                             of transmission selection
tx_select outputs  +997      26     +59      init_done of cht_qm admission to the dequeue
                                             register
Within tx_select   +321      34     Not      the register-to-register path of the table
                                    timed    above
=================  ========  =====  =======  ==============================================

The netlist of this run passed the gate_smoke replay of ``make -C syn
gate-verilator`` from random initial state. It ran the 38,434 clk and 8,027
pclk edges of its recording with no unknown digit read, and the testbench
passed on its outputs with 13,482 checks, 256 frames accepted, 248
delivered and 8 meter drops. On one job, Verilator's translation of the
netlist took 19 minutes at 3.2 GB, its compilation 9 minutes and the run 3
minutes.

4.3 Large build
---------------

``make -C syn synth-large`` was run on the same RTL as section 4.2. Its two
steps, synthesis and timing, were started as separate invocations of the
flow with the target's arguments, so that the timing step could be held
until a layout run had ended. Yosys mapped its modules in 20 minutes with a
peak resident memory of 1.7 GB, the conversion to a database took 5.6 GB,
and OpenSTA then took 9 minutes and 8.1 GB. Its figures are given in the
following table.

==========================================  =================================================
Figure                                      Value
==========================================  =================================================
Cells                                       1,528,999
Area                                        748,564.8 um^2 including RAM macros
RAM macros                                  397 (132 fakeram7_2048x39, 31 fakeram_256x128,
                                            2 fakeram_256x64, 232 fakeregfile_128x64)
Worst register-to-register setup slack, WC  +67 ps, now of the time base to the check gate
                                            copies of the calendar, 18 cells
Worst input-to-register setup slack, WC     +168 ps, m_axis_tready to the edit-mode FIFO
                                            count of its editor, 21 cells
Worst register-to-output setup slack, WC    +116 ps, now of the time base to local_time
Input-to-output paths                       None
Crossing paths, pclk to clk                 55, worst +1,838 ps against a bound of 2,083 ps
Crossing paths, clk to pclk                 35, worst +9,806 ps against a bound of 10,000 ps
Worst hold slack, BC                        -12 ps, flip-flops that drive output ports
                                            (pslverr, irq, prdata), repaired in layout
==========================================  =================================================

The calendar's port paths, its scan phase copies and the ports of
transmission selection were timed in the same run, with
``report_checks -through`` their pins and ``-from`` the phase_q flip-flops.
The results are given in the following table.

=================  ========================================  ========  =====  =======
Path               Start and end                             Setup WC  Cells  Hold BC
=================  ========================================  ========  =====  =======
release_entry      staging locked_q to a transmission-queue  +441      35     +99
                   link entry of cht_qm
lookahead          a look-ahead copy of cht_time_base to     +932      21     +110
                   the rank flip-flops of a slot group
Scan phase         a phase_q copy to the rank flip-flops     +987      19     +51
                   of its slot group
tx_select inputs   now[10] of cht_time_base to based[96]     +139      21     +40
tx_select outputs  init_done of cht_qm admission to the      +712      33     +59
                   dequeue register
Within tx_select   sync_q to the upcoming gate entry of a    +115      20     Not
                   port                                                       timed
=================  ========================================  ========  =====  =======

The netlist holds all 96 scan phase flip-flops of the calendar (3 for each
of the 32 groups), so none of the copies was merged. The worst hold slack
from phase_q, +51 ps, is a copy's own increment.

4.4 Mapping times
-----------------

A flattened run of ``make -C syn synth-small`` was still in technology
mapping after more than an hour, because a flattened block is mapped by one
abc call on one core, and the flow's speed script repeats its restructuring
and mapping five times over the whole netlist. The size does not come from
a missed RAM macro. No inferred memory above 4,096 bits is left in the
design, and the largest that stays in flip-flops is the 3,584-bit tail
table of the queue manager's shaper. The largest abc calls of a
hierarchical run of ``make -C syn synth-small`` without instance caching
are given in the following table, timed from the start of one call to the
start of the next.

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

The shaper and gate rows predate the per-port module of transmission
selection (section 3.4), which now holds both.

4.5 Whole block with frame preemption
-------------------------------------

Sections 4.2 and 4.3 give the RTL of release 1.0. ``make -C syn
synth-small`` and ``make -C syn synth-large`` were run again on the RTL with
the two channels per port, side by side in a memory group of 14 to 16 GiB
beside the two-core CI run. The small build's figures are given in the
following table.

==========================================  =================================================
Figure                                      Value
==========================================  =================================================
Cells                                       876,967 (746,138 in release 1.0)
Area                                        264,296.9 um^2 including RAM macros
RAM macros                                  130, as in release 1.0
Worst register-to-register setup slack, WC  +186 ps, the sized stage of transmission selection
                                            to a port's shaper credits, 40 cells
Worst input-to-register setup slack, WC     +171 ps, m_axis_tready and m_axis_pre_tready to
                                            the edit-mode FIFO count of their editors
Worst register-to-output setup slack, WC    +399 ps, local time
Worst hold slack, BC                        -12 ps on flip-flops that drive output ports
Crossing paths, pclk to clk                 55, worst +1,838 ps against a bound of 2,083 ps
Crossing paths, clk to pclk                 35, worst +9,806 ps against a bound of 10,000 ps
Run                                         17.6 minutes, peak 4.7 GB
==========================================  =================================================

The second editor of every port and the two channels of transmission
selection add 130,829 cells. Setup is met at WC with the margin above. The
hold misses at BC are those of section 4.2, which layout repairs.

The large build has 1,749,507 cells (1,528,999 in release 1.0), 779,482.3
um^2 and 397 RAM macros, and it misses setup at WC by 343 ps register to
register. The failing paths run through 38 cells from the registered
synchronized time of transmission selection (sync_q) to the all-frames
projection Xa of every port (projected_all), which adds the advance of s
while the port is held (section 13.4 of the interface specification) in the
same cycle as the update and rebase choice, with sync_q fanning out to 16
ports. Input to register it meets setup by 168 ps and register to output by
44 ps, the crossing paths meet their bounds by 1,838 ps and 9,806 ps as in
section 4.3, and hold misses by 12 ps at BC on flip-flops that drive output
ports. The run took 42.5 minutes at a peak of 9.2 GB. The fix, a registered
advance per port, has not been made.

5. Layout
=========

Each unit is placed and routed by the stock OpenROAD flow from the same
``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis, at a placement
density of 0.55, with a halo of 5 um around every RAM macro. The core
utilization is 30 % except for the units whose macros or flip-flops would
leave a mostly empty die, as listed in the following table. The detailed
router's memory grows with the die, because the power grid's rails and vias
count as shapes on every row, so these cores are sized for their macros at
their halos and their cells.

==================  ===========  ============  ==================================
Unit                Utilization  Aspect ratio  Reason
==================  ===========  ============  ==================================
cht_stream_filter   45 %         0.8           Eight fakeram7_2048x39 macros,
                                               166.6 um tall, placed in one row
cht_stats           52 %         1             25 macros of four kinds at the
                                               small build's sizes (5.1)
cht_meter           35 %         1             54 macros, 44 of them register
                                               files of 8.4 by 33.6 um
cht_qm              50 %         1             10 macros, core three times its
                                               cells' area at 30 %
cht_calendar        40 %         1             2 macros, mostly flip-flops,
                                               hold repair aimed 20 ps above 0
cht_tx_select       55 %         1             The port module's die, 9,227 um^2,
                                               counts in the area (5.1)
==================  ===========  ============  ==================================

At 55 % the stream filter's macros took 85 % of its core with their halos,
and at 60 % the statistics unit's took 91 %. The macro placer found no legal
tiling in either (MPL-0003), so both were lowered to the values above. At
50 % the meter's macros with their halos left its cells no room
(MPL-0065), so it was lowered to 35 %. After detailed routing, ``syn/route_sta.tcl`` extracts the routed
wires with the PDK's OpenRCX rules and times the block with propagated
clocks at both corners. Recovery and removal checks on the resets are
included there, because the reset nets are buffered by then. A run is
signed off when every net is routed, the router reports no DRC violation
and no setup or hold slack is negative at WC or BC.

The units under 40,000 cells at the large build's sizes are laid out at
those sizes. The larger units are laid out with a reduced configuration,
which is passed as the CFG top parameter (``TOP_PARAMS``) and kept in
``syn/cht_reduced_pkg.sv``. The designs are run one at a time, smallest
first. Every run is capped in memory, so that a run too large for the
machine fails on its own, and the next run is started after a failure. The
Makefile caps each run's address space at ``PNR_MEMORY_GB`` (12 GiB unless
set). The last runs of this release were capped instead at 15 GiB of
resident memory by a memory control group of the machine, with
``PNR_MEMORY_GB`` set above that, on three or four cores (``MAX_CORES``)
with detailed routing on two threads (``DRT_THREADS=2``), because the
router's memory grows with its thread count. From the stream filter's run
on, the flow's steps up to global routing were run ahead in a memory group
of 2 GiB, with the flow's ``grt`` target and the arguments of the make
target, while another design was in detailed routing. Detailed routing and
timing then ran by the make target named in the results, one design at a
time, in a memory group capped at 20 GiB of resident memory, with nothing
else above 2 GB beside it, on two router threads. The small build whole has 742,562 cells in the
latest ``make -C syn synth-small`` run (section 4.2). An earlier run of the
same target, on older RTL and without instance caching, gave 778,272 cells.
Either is well past what the machine can hold (about 60,000 cells take
18 GB), so the small build is run apart by ``make -C syn pnr-small`` to
record the stage it reaches.
``syn/pnr_report.py`` reads the flow's logs and reports into the results
table, and it fails when a finished run lacks any of its figures.

5.1 Reduced sizes
-----------------

The reduced configurations are listed in the following table. Each keeps
the small build's value in every field that is not named. The cells and
macros were counted by the flow's synthesis step with the arguments of
``make -C syn pnr-reduced``. The cht_calendar and cht_regulator rows were
counted by ``make -C syn synth-unit CHT_SIZE=reduced`` with the unit's CFG
in TOP_PARAMS, which runs the same step with the same arguments. The cht_qm
row is that of the RTL of this release. Transmission selection is laid out
as two designs, its port module and the rest with the port module as a hard
macro, and their rows were counted on the two-channel RTL of frame
preemption by the flow's synthesis steps of ``make -C syn pnr-reduced
PNR_REDUCED=cht_tx_select``. The count of the rest takes the macro as one
cell. Whole, at 1 port, the unit has 46,988 cells (section 3.14). On the
RTL of this release, which the layout of section 5.2 used, the whole unit
had 39,996 cells, up from 36,763 with the rebase of its projections after
a step of synchronized time (section 10.4 of the interface specification).

==================  ===============================================  =======  ======
Unit                Fields changed from the small build              Cells    Macros
==================  ===============================================  =======  ======
cht_calendar        ports 4 (64 slots), staging_entries 6,           39,382   2
                    scan_lanes 8
cht_qm              ports 2, streams 8, descriptors 512              39,323   10
cht_regulator       ports 2, streams 256                             35,656   3
cht_tx_select_port  No CFG parameter                                 21,291   0
cht_tx_select       ports 1, cht_tx_select_port as a hard macro      27,671   1
cht_meter           None                                             39,402   54
cht_stats           None                                             28,898   25
==================  ===============================================  =======  ======

The statistics unit has 28,981 cells at the large build's sizes, but its
29 fakeram7_2048x39 macros need a core of 255,006 um^2 at 42 %, and the
detailed router held 18.5 GB at 10 % of its first iteration there on two
threads (section 5.3). At the small build's sizes it keeps every RAM kind,
with 3 fakeram7_2048x39, 8 fakeram_256x128, 11 fakeram_256x64 and 3
fakeram7_64x256, on a core of 91,478 um^2. Its row was counted by the
flow's synthesis step with the arguments of ``make -C syn pnr-reduced``.

The calendar cannot go below 64 slots, because its selector is built from
groups of 32. With 8 staging entries it had 40,454 cells. The run that keeps
its hierarchy at those sizes (``make -C syn synth-unit UNIT=cht_calendar
CHT_SIZE=reduced HIER=1`` with the TOP_PARAMS above and
``SYNTH_SLANG_ARGS=--disable-instance-caching=false``) gave 42,876 cells,
of which the two slot groups took 12,326 each, the calendar's own logic
8,422, the staging set 7,230, the selector 2,322 and the RAM tiles 250. Both
runs were made on the revision before the change of section 3.2.

A group holds the slot state of section 9.2 of the interface specification,
the mark of a passed head check, four scanner lanes and the read of one
member, and none of it can be left out without a change at the ports. The
due compare of each lane already shares its subtraction with the lane's
rank in the mapped netlist. The slot count is the least legal one, and the
8 scan lanes follow from the 8-cycle scan, so the staging set was cut to 6
entries. The calendar row was measured after that, and after the change of
section 3.2, by ``make -C syn synth-unit UNIT=cht_calendar CHT_SIZE=reduced
TOP_PARAMS="CFG cht_reduced_pkg::CALENDAR"``.

The queue manager and the regulator stage come under 40,000
cells. The queue manager had 43,687 cells at 64 streams, against 159,578 at
the large build's sizes. Its stream occupancy memory, one count per stream,
is built of flip-flops at these sizes, and 8 streams bring the unit under
the limit (39,714 cells at 16 streams). The regulator stage had 46,027 cells at 64 streams (44,356 after
the change of section 3.7) and takes 256 streams, the least at which its
bucket empty times are held in a RAM macro. Transmission selection has no size but its port count. It had 62,271
cells at 2 ports before the per-port module of section 3.4, so it is laid
out at 1 port. The two channels and the later changes of section 3.14 take
it above 40,000 cells at 1 port, so it is laid out as two designs, as
described below. The meter keeps the small build's sizes
and comes under 40,000 cells after the second change of section 3.9
(42,249 before it). Its row was measured by ``make -C syn synth-unit
UNIT=cht_meter BUILD=small HIER=1``, which keeps the unit's submodules,
and not by the flattened synthesis step of ``make -C syn pnr-reduced``,
which has not been run on this revision.

``make -C syn pnr-reduced`` lays out transmission selection in the steps of
the following table, from the same ``syn/config.mk`` and
``syn/constraint.sdc`` as every other design. The block is
cht_tx_select_port, and the parent is cht_tx_select at the reduced CFG with
the block as a hard macro. Each of the two layout runs is capped and
recorded like any other design (section 5).

====  ==================  ==================================================
Step  Design              Work
====  ==================  ==================================================
1     Block               Yosys netlist
2     Parent              Yosys netlist, the block black-boxed
                          (SYNTH_BLACKBOXES)
3     Both                Port budgets of the block (``syn/budget.tcl``)
4     Block               Layout to detailed routing, ``syn/route_sta.tcl``,
                          then the flow's final steps and ``generate_abstract``
5     Parent              Layout with the block's abstract LEF, GDS and WC and
                          BC models, then ``syn/route_sta.tcl``
====  ==================  ==================================================

The block's power grid and wires stay at or below M5, with its power pins on
M5 (the platform's BLOCK_grid_strategy.tcl), so that the parent's M6 straps
connect to them (BLOCKS_grid_strategy.tcl) and the parent can route across
the block on M6 and M7. The abstract's obstructions cover M1 to M5 over the
whole block. The flow's generate_abstract writes cht_tx_select_port.lef and
one timing model per corner, cht_tx_select_port_WC.lib and
cht_tx_select_port_BC.lib, from the routed block with its extracted wires.
The parent reads each model at its own corner, so a path that crosses the
boundary is timed whole at WC and at BC, with the block's part taken from
the model. The model gives each setup and hold check at an input as one
value, whatever the slew that the parent drives into the pin. The macro
placer places the block, and the parent's core of 55 %
leaves its own cells about 30 % of the area outside the block. The block is
laid out at the usual 30 %.

Half the period on each side of the boundary, the rule of a unit run
(section 2), cannot hold the block, because its paths from the queue heads
(tq_nonempty, an input of the parent) to the class pick (best_class, which
the parent takes straight to the dequeue request) run through it from input
to output. Its ports are therefore given budgets. Before the block's
layout, ``syn/budget.tcl`` times the parent's netlist with the block's
netlist in place of the macro, at WC with ideal clocks and no wire delay.
Each input of the block then takes the parent's arrival at its pin as its
maximum input delay, and each output the parent's delay from its pin to the
capturing flip-flop or port as its maximum output delay, both with 50 ps
added for the parent's buffers and wires at the macro. A pin that no timed
path crosses, such as one the parent ties to a constant, takes 0. The
minimum delays stay those of section 2. The budgets are written into the
block's results as port_budgets.tcl, which ``syn/constraint.sdc`` reads
when config.mk names it (CHT_PORT_BUDGETS). The parent's sign-off decides
every path across the boundary. On the two-channel RTL the budgets cover
1,395 inputs and 210 outputs, and the worst whole path through the block
has +1 ps at WC before layout, from tq_nonempty through best_class to the
dequeue request. That path had +126 ps in the flattened unit (section
3.14), because the two netlists are now mapped apart.

The margin was set from a trial without it, with the flow's steps up to
clock tree synthesis run by hand with the arguments of the make target, in
which the block met its budgets. After clock tree synthesis of the parent the
path missed setup by 88 ps at WC, of which 81 ps were taken from the port
to the macro pin and 55 ps from the macro to the flip-flop, where the
netlists give 0 and 32 ps. With the margin the block's own netlist misses
its budget on that path by 85 ps at WC before layout, which its layout
must recover.

Both designs were then taken to global routing in the same way, with the
block's abstract written from its clock tree stage (ABSTRACT_SOURCE=4_cts),
before detailed routing. Their figures are given in the following table.
Slacks are in picoseconds, after the flow's repair at each stage.

=============================  ==================  ==================
Figure                         cht_tx_select_port  cht_tx_select
=============================  ==================  ==================
Core (um^2)                    8,834               23,710
Setup WNS WC, clock tree       -42                 -63
Setup WNS WC, global route     -61                 -127
Setup WNS BC, global route     --                  -27
Hold WNS, global route         +3                  +4
Global routing overflow        0                   0
Peak memory of a step (GB)     0.9                 1.3
=============================  ==================  ==================

Every path of the parent that misses setup crosses the block. The worst
runs from csr (edit_mode of the port) into the block, where the parent's
input buffer and its wires take 180 ps ahead of a pin whose setup check in
the model is 796 ps. The block's worst is the same input against its
budget. The next ones are the path from tq_nonempty through best_class to
the dequeue request, -93 ps in the parent. The macro placer put the block
in a corner of the parent's core, and a trial with its boundary weight at 0
(RTLMP_BOUNDARY_WT) missed by 175 ps after global routing, so the default
was kept.

yosys-slang sets every parameter of a black-boxed module on its instances,
local parameters included, and the netlist reader of OpenROAD rejects them,
so ``syn/blackbox.tcl`` removes them in the parent's synthesis. The parent's
``syn/route_sta.tcl`` also writes the worst setup and hold slack through the
macro's pins at each corner into route_timing.txt (the lines that start
with macro), with the paths in route_macro_setup_wc.rpt and the matching
reports, and fails when a corner has no constrained path through it.
``syn/pnr_report.py`` gives a row to each of the two designs, and the
block's row is signed off only once its abstract, both models and its GDS
are written. The block's abstract is written again only when it is older
than the block's routed design, so a second run of the target keeps the
parent's finished steps.

5.2 Results
-----------

The results of the runs that reached the end of the flow are given in the
following table, as ``make -C syn pnr-report`` prints them. Slacks and TNS
are in picoseconds at the corner named, after the flow's repair and on
extracted wires.

=====================  ======  ======  ===========  ===========  ========  ========  =======  =======  ========  ===  ==========  ============
Design                 Cells   Macros  Core (um^2)  Utilization  Setup WC  TNS WC    Hold BC  TNS BC   Unrouted  DRC  Wall (min)  Memory (GiB)
=====================  ======  ======  ===========  ===========  ========  ========  =======  =======  ========  ===  ==========  ============
cht_time_base          1,236   0       594          37 %         +302      0         +5       0        0         0    11          1.6
cht_editor             10,171  0       4,796        31 %         +173      0         +4       0        0         0    66          4.1
cht_regulator reduced  35,003  3       29,441       31 %         +103      0         +16      0        0         0    61          14.5
cht_tx_select reduced  39,996  0       18,014       31 %         +18       0         +17      0        0         0    68          12.9
cht_stream_filter      11,383  8       63,562       46 %         +146      0         +9       0        0         0    64          13.2
cht_qm reduced         39,323  10      27,420       52 %         +78       0         +14      0        0         0    107         14.8
cht_regs               36,690  0       15,654       34 %         +81       0         +7       0        0         0    110         13.4
cht_stats reduced      28,898  25      73,851       54 %         +134      0         +7       0        0         0    104         19.1
=====================  ======  ======  ===========  ===========  ========  ========  =======  =======  ========  ===  ==========  ============

Every design in the table meets the sign-off
rule with the port delays of section 2. cht_time_base and cht_editor were
run by ``make -C syn pnr-units`` with the unit named in PNR_UNITS,
cht_time_base on three cores and cht_editor on two, of a machine shared
with synthesis runs and simulations. cht_time_base has +52 ps of hold slack
at WC and +710 ps of setup slack at BC. It had stopped at the flow's hold
buffer limit in clock tree synthesis (389 buffers, -38 ps left) with the
fixed source latency of section 2. cht_editor, with mac_bytes registered,
took no hold buffer and has +34 ps of hold slack at WC and +635 ps of setup
slack at BC. Its run before the register had missed setup by 135 ps on the
path from m_axis_tready to mac_bytes.

The reduced cht_regulator and cht_tx_select were run by ``make -C syn
pnr-reduced`` with the unit named in PNR_REDUCED, under the resident cap of
section 5. The regulator's second attempt passed with +38 ps of hold slack
at WC and +596 ps of setup slack at BC. Its detailed routing took 42
minutes in four iterations (6,792 violations after the first, none after
the fourth) and held 14.3 GB at its end, 14.9 GB at its peak.
Transmission selection was laid out again on the RTL of this release, with
the rebase of its projections after a step of synchronized time. Its flow
ran to global routing in 9 minutes at a peak of 1.3 GB in a memory group of
3 GiB, beside the queue manager's detailed routing, and then through
detailed routing and timing by ``make -C syn pnr-reduced
PNR_REDUCED=cht_tx_select`` in 59 minutes on four cores with two router
threads, which the table's wall time adds. The router left 9,421
violations after its first iteration and 836, 519, 2, 1, 1 and 0 after the
next ones, at a peak of 12.9 GiB. The unit has +27 ps of hold slack at WC
and +546 ps of setup slack at BC. Its release run on the RTL before the
rebase (36,763 cells) had met sign-off with +9 ps of setup slack at WC and
+9 ps of hold slack at BC.

The stream filter's third attempt, the first with the core of section 5
and the 20 GiB group, meets sign-off. It was run to global routing in
13 minutes and then through detailed routing and timing by ``make -C syn
pnr-units PNR_UNITS=cht_stream_filter`` in 64 minutes, the table's wall
time, on four cores with two router threads. Clock tree synthesis inserted
222 hold buffers. The router left 1,565 violations after its first
iteration and 178, 70, 3 and 0 after the next four, and its resident
memory peaked at 13.2 GiB (12.7 GB in its first iteration, 3.2 GB at 10 %
of it, where the run on the 95,274 um^2 core had 5.9 GB). It has +57 ps of
hold slack at WC and +588 ps of setup slack at BC.

The reduced queue manager's third attempt, on the RTL of this release and
with its hold repair aimed 20 ps above 0 (HOLD_SLACK_MARGIN), meets
sign-off. Its second attempt, with the repair aimed at 0, had missed hold at
BC by 1.8 ps (TNS -7.9 ps) on four paths from flip-flops straight to output
ports (tbl_rsp and admit_valid). Clock tree synthesis inserted 1,217 hold
buffers, against 279 in the second attempt. The whole flow ran by ``make -C
syn pnr-reduced PNR_REDUCED=cht_qm`` in 107 minutes on four cores with two
router threads, 89 of them in detailed routing, in the 20 GiB group. The
router left 12,630 violations after its first iteration and 1,879, 1,443,
83, 15, 10, 10 and 0 after the next ones, at a peak of 14.8 GiB. The unit
has +62 ps of hold slack at WC and +528 ps of setup slack at BC.

The register file meets sign-off on the RTL of this release, in its first
run in the 20 GiB group. Its flow ran to global routing in 27 minutes in a
memory group of 2 GiB, and then through detailed routing and timing by
``make -C syn pnr-units PNR_UNITS=cht_regs`` in 83 minutes on four cores
with two router threads, which the table's wall time adds. Clock tree
synthesis found no hold violation. The router left 9,127 violations after
its first iteration and 1,322, 759, 29, 2, 2 and 0 after the next ones, at
a peak of 13.4 GiB. The unit has +22 ps of hold slack at WC and +579 ps of
setup slack at BC. Its global routing had found no overflow on any layer,
using 18.7 % of the routing resources, and with the layer adjustment raised
from the platform's 0.25 to 0.65 only two gcells overflowed by one track.
The earlier runs, on cores of 30 % utilization under caps of 11 GiB and
14 GiB beside synthesis runs, had therefore run out of memory on the unit's
size and not on congestion, so its RTL was not changed. A split of the read
multiplexer into four registered groups, which removed those two overflows
for 273 more cells, is not part of this release.

The statistics unit meets sign-off at the small build's sizes (section 5.1)
on a core of 73,851 um^2 at 52 %. Its flow ran to global routing in 19
minutes in the 2 GiB group, and then through detailed routing and timing by
``make -C syn pnr-reduced PNR_REDUCED=cht_stats`` in 85 minutes on four
cores with two router threads. Clock tree synthesis inserted 2,298 hold
buffers. The router left 5,452 violations after its first iteration and
895, 456, 24, 4, 1, 1 and 0 after the next ones, at a peak of 19.1 GiB,
close to the cap. The unit has +37 ps of hold slack at WC and +596 ps of
setup slack at BC. The first run at these sizes, on a core of 91,478 um^2
at 42 %, held 17.0 GB at half of its first iteration and was stopped by
hand before the cap, and at 60 % the macro placer found no legal tiling
(MPL-0003). At the large build's sizes the unit's 255,006 um^2 core took the
router to 18.5 GB at 10 % of its first iteration.

5.3 Runs that did not meet sign-off
-----------------------------------

The runs of this release that did not meet sign-off are listed in the
following table, with the stage they reached. They were made like the runs
of section 5.2, with the steps up to global routing run ahead in a memory
group of 2 GiB and detailed routing and timing by the make target in the
20 GiB group, on four cores with two router threads.

=====================  ======  ======  ===========  ========  =======  =====================================
Design                 Cells   Macros  Core (um^2)  Setup WC  Hold BC  End
=====================  ======  ======  ===========  ========  =======  =====================================
cht_calendar reduced   40,234  2       14,261       +3        -0.6     Routed, 0 DRC, 0 unrouted nets,
                                                                       hold missed at BC (TNS -0.7 ps)
cht_meter reduced      39,021  54      80,280       --        --       Detailed routing, out of memory at
                                                                       the 20 GiB cap in its first iteration
=====================  ======  ======  ===========  ========  =======  =====================================

The reduced calendar, in its second attempt and the first to reach the end,
was routed by ``make -C syn pnr-reduced PNR_REDUCED=cht_calendar`` in 79
minutes after 31 minutes to global routing, at a peak of 12.2 GiB. The
router left 10,715 violations after its first iteration and 2,164, 1,526,
29, 4, 4 and 0 after the next ones. Clock tree synthesis found no hold
violation, and setup is met by 3 ps at WC with +24.7 ps of hold slack at WC
and +545 ps of setup slack at BC. Two paths miss hold at BC, from the
update_q flip-flops to the data pins of a record RAM tile, by 0.59 ps and
0.10 ps on extracted wires. This is the miss that the queue manager showed
with the repair aimed at 0 (section 5.2), and syn/config.mk now aims the
calendar's repair 20 ps above 0 as well. That run has not been made.

The reduced meter, in its second attempt and the first past macro
placement, reached detailed routing on a core of 80,280 um^2 at 35 %, with
1,269 hold buffers from clock tree synthesis. Its global routing needed
more than the 2 GiB allowed beside a routing run (it was stopped at 2.1 GB
after 17 minutes, with its overflow removed), so it was redone in the
20 GiB group in 9 minutes. The router held 11.3 GB at 10 % of its first
iteration after 3.5 minutes, with no violation so far, and the kernel
stopped it at the 20 GiB cap (20.9 GB resident) after 18 minutes. Its die
is set by the halos of its 54 macros, which left the cells no room at
50 %. A smaller halo for the meter's register files, or a split of the
unit, has not been tried.

The whole small build (``make -C syn pnr-small``) was not started.

6. Known issues
===============

The open timing, synthesis and layout issues are listed in the following
table.

=================  ===============================================================  =========================================
Design             Issue                                                            Measured by
=================  ===============================================================  =========================================
All units          Not laid out to sign-off, except cht_time_base, cht_editor,      ``make -C syn pnr``
                   cht_stream_filter, cht_regs and the reduced cht_regulator,
                   cht_tx_select, cht_qm and cht_stats. The reduced
                   cht_calendar misses hold at BC by 0.6 ps, and the reduced
                   cht_meter ran out of memory in detailed routing (sections
                   5.2 and 5.3)
cht_meter          204 RAM macros in the large build, 176 of them register files    ``make -C syn macros``
                   of the rings, which fill them exactly (sections 3.6 and 3.9)
cht_calendar       Setup miss of 3 ps at the large build's sizes from the           ``make -C syn synth-unit UNIT=cht_calendar``
                   lookahead port to the rank flip-flops of a group under the       ``BUILD=large HIER=1``
                   unit's input budget, +90 ps in the run before. Register to       ``SYNTH_SLANG_ARGS=``
                   register the unit meets setup by 245 ps since the check gate     ``--disable-instance-caching=false``
                   copies, where it missed by 182 ps (section 3.11)
cht_tm             The large build with frame preemption misses setup by 343 ps     ``make -C syn synth-large``
                   at WC from sync_q to projected_all of every port, the advance
                   of Xa while held (section 4.5)
cht_tm             Identical instances share one module only through slang's        ``make -C syn synth-small``
                   instance caching, which is marked experimental upstream. Its
                   check, an equivalence proof on cht_editor alone, was
                   undecided (section 4.1)
cht_tx_select      Cell count of the large build after the per-port module not      ``make -C syn synth-unit UNIT=cht_tx_select``
                   known, the run was stopped after 59 minutes. The small build     ``BUILD=large HIER=1 SYNTH_SLANG_ARGS=``
                   grew from 206,545 to 227,290 cells (section 3.4)                 ``--disable-instance-caching=false``
cht_tx_select      46,988 cells at 1 port with the two channels, above the 40,000   ``make -C syn pnr-reduced``
                   cells of a unit layout, so it is laid out as the port module     ``PNR_REDUCED=cht_tx_select``
                   and the rest with it as a hard macro (section 5.1). Neither
                   design has been routed yet, and the reduced layout of section
                   5.2 is of the RTL before the channels. After global routing
                   the rest misses setup by 127 ps at WC and 27 ps at BC on
                   paths through the port module, and the port module misses
                   its budgets by 61 ps at WC
cht_tx_select      The shadow shaper bank stays in flip-flops, 33,276               ``make -C syn synth-unit``
                   cells in the small build, because three of its fields are read   ``UNIT=cht_tx_select_tables``
                   for every class in every cycle (section 3.4)                     ``UNIT_DIR=tx_select BUILD=small``, with
                                                                                    and without the shadow copy
cht_stats          Area doubled by the one-port counter RAMs (56,340 um^2 to        ``make -C syn synth-unit UNIT=cht_stats``
                   106,137 um^2 in the large build)
cht_qm             480 max-slew violations before buffering, 66 of them on the      ``make -C syn synth-unit UNIT=cht_qm``
                   occupancy RAM write nets
All units and      Hold misses of up to 12 ps at BC before layout from a            Each unit's ``synth-unit`` run,
cht_tm             flip-flop straight to an output port, repaired by the flow       ``make -C syn synth-small`` and
                                                                                    ``make -C syn synth-large``
=================  ===============================================================  =========================================

The unit figures of section 3.5, except the editor's, and the editor's
layout of section 5.2 predate the registers on mac_bytes and on the
enable inputs of the stream filter and of transmission selection.
