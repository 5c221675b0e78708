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
Port delays against the ideal clock would charge the insertion delay to
every output path and turn every input path into a hold repair. A fixed
source latency on a virtual clock does not scale to the fast corner, where
the tree is about a third faster, and would ask for about 100 ps of hold
delay on every output at BC.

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
within its own clock, and asynchronous clock groups would leave every
crossing path untimed without a report. The pre-layout timing script
therefore reports every setup path from one clock to the other, one per
endpoint, and fails the run when one of them is not under a bound. With the
response word bound removed from a copy of the SDC, a run of the register
file failed on the 33 response paths.

The crossing paths are timed in every run that holds the register file.
From pclk the 55 endpoints are the 53 bits of cmd_addr, cmd_wdata,
cmd_write and cmd_strb, the table select flip-flop and the first flip-flop
of u_req_sync. From clk the 35 endpoints are prdata, pslverr and the two
first flip-flops of u_ack_sync. pclk is timed at 100 MHz only. The slacks
of the whole block in both builds are given in sections 4.2 and 4.3.

3. Unit results
===============

The cell count, area including RAM macros and worst slacks of each unit at
the large build's sizes are given in the following table. Slacks are in
picoseconds, and negative values are misses. Each row was measured by
``make -C syn synth-unit UNIT=<unit>`` with the unit flattened before
mapping, except the calendar's and the meter's, which keep the unit's
submodules (``HIER=1``, and for the calendar also
``SYNTH_SLANG_ARGS=--disable-instance-caching=false``).

=============  =======  ======  ===========  ========  ===================  =======
Unit           Cells    Macros  Area (um^2)  Setup WC  Reg-to-reg setup WC  Hold BC
=============  =======  ======  ===========  ========  ===================  =======
cht_time_base  3,206    0       597.6        354       1,154                -12
cht_editor     10,171   0       1,446.4      301       1,060                -12
cht_calendar   499,036  16      66,525.8     -3        245                  7
cht_meter      69,170   204     95,485.8     592       951                  5
cht_stats      28,981   32      106,136.5    564       762                  -12
=============  =======  ======  ===========  ========  ===================  =======

The editor's and the statistics unit's runs predate the channel field of
their job input, which neither unit reads. The calendar's miss of 3 ps runs
from its lookahead port under the unit's input budget (section 3.1). The
stream filter, the register file, the queue manager, the regulator stage
and transmission selection have no run at these sizes on their RTL
(section 6). The regulator stage is given at reduced sizes in section 3.7
and transmission selection at 1 port in section 3.14, and the whole-block
runs of section 4 time every unit as it is built.

3.1 Calendar and meter
----------------------

The calendar and the meter have port paths that a unit run times against
only the unit's share of the period (section 2). Their worst port paths in
the runs of section 3 are given in the following table. Slacks are worst
setup at WC in picoseconds.

============  ================================  =====  ====================================
Unit          Path                              Slack  Other end in the whole block
============  ================================  =====  ====================================
cht_calendar  lookahead to the rank flip-flops  -3     A look-ahead copy, a flip-flop of
              of a slot group                          cht_time_base (section 3.10)
cht_calendar  Staging set to release_entry      +322   The append decode of cht_qm, without
                                                       a register
cht_meter     Lane phase to in_ready            +592   Not traced
============  ================================  =====  ====================================

In the whole block each lookahead pin is driven by a flip-flop, so the path
is register to register there and has about 960 ps more than in the unit
run (the input delay of 1,042 ps less a clock-to-output delay of about
80 ps). cht_qm decodes ``release_entry`` into the append logic of the
transmission queues without a register, so the calendar must keep this path
within its half of the period. The staging set therefore presents its
oldest eligible entry by an AND-OR of the one-hot select, with no encoder
or index multiplexer on the path. Neither unit has a path from an input
port to an output port.

3.2 Port paths removed and kept
-------------------------------

No unit run can meet a path from an input port straight to an output port,
because the input and output delays alone take 2,084 ps of the 2,083 ps
period. Every unit was therefore searched for such paths. Each unit was
read by Yosys with read_slang at the sizes of both builds, flattened and
mapped to single-bit gates with techmap, and the netlist was walked bit by
bit from every input through combinational cells alone. RAM macros and
every flip-flop end a path. At the small build's sizes Yosys itself gives
the same paths with splitnets and ``select -list i:* %coe* o:* %i``.
Without splitnets, select follows whole multi-bit wires and also reports
false paths. The search is structural, so a path that no input sequence can
sensitize would also be listed. The paths that it found are broken by the
registers listed in the following table.

=================  ==============  ==========================  ====================================
Unit               Input           Output                      Register
=================  ==============  ==========================  ====================================
cht_editor         m_axis_tready   mac_bytes                   mac_bytes
cht_stream_filter  enable          desc_ready                  enable
cht_tx_select      enable          dequeue_valid               enable
cht_calendar       now             pop_valid, pop              The drop flag of each pop buffer
                                                               entry
=================  ==============  ==========================  ====================================

cht_time_base, cht_regs, cht_meter, cht_regulator, cht_qm and cht_stats
have no such path. The search was not repeated on the logic that frame
preemption adds to transmission selection, the queue manager, the register
file and the top. The runs of transmission selection at 1 port (section
3.14) and of the whole block (section 4) report the paths from an input
port to an output port that they time.

The rst_n term is left out of in_ready and of the other handshake outputs
of cht_meter (check_req_ready, out_valid, discard_valid, check_rsp_valid,
trace_valid and tbl_rsp.done). Each of these outputs is also gated by a
flip-flop that the asynchronous reset clears (init_done, table_done,
queue_decided or the valid bits of the datapath), so it stays low
throughout reset, as the meter's reset rules require, and the reset port
reaches no output.

The calendar takes ``pop.drop`` from the drop flag of its pop buffer entry.
The deadline compare of each waiting pop only sets that flag at the end of
the cycle, so a deadline is seen at the pop port one cycle after ``now``
reaches it, and section 9.4 of the interface specification states the rule
in that form. A pop of a held head accepted in the first cycle in which
``now`` reaches its deadline therefore has drop = 0. Registering ``now``
itself would move every deadline, key and check-time compare of the unit by
one cycle, and comparing against ``now`` plus one tick would discard heads
before their deadline.

The stream filter takes its enable input through a flip-flop, so desc_ready
follows the block's init_done one cycle later (section 4.6 of the interface
specification). Transmission selection does the same, so its first selection
after initialization comes one cycle later (section 10.2 of the interface
specification). The editor drives mac_bytes from a flip-flop, so the count
of a beat is shown one cycle after the MAC accepts it and the outstanding
count of transmission selection falls one cycle later (sections 10.4 and
11.7 of the interface specification).

The later fall of the outstanding count can move a frame's selection past a
write of its port's edit mode. A tagged frame whose stored tag has flags 0,
reserved 0 and delay 0 then leaves byte for byte unchanged in transparent
mode, and these are also the bytes that insert mode would send for a t1
equal to t2. The reference model therefore passes over an insert reading
whose tag cannot be right, because insert mode would have written a larger
delay, and takes the next mode of the frame's window.

The urgency rank of cht_calendar is formed from the lead (``lookahead``
minus the key) alone. Because the look-ahead of 64 cycles is a power of two,
the distance into the window is the complement of lead bits 5 to 3, so no
second 32-bit subtraction follows the lead in the scanner lanes or in the
update and hold bypasses. An elaboration check requires the look-ahead to
stay a power of two. The ranks are those of section 9.3 of the interface
specification, which a Yosys SAT proof of this rank function against the
one with the second subtraction showed for every key and look-ahead time.

3.3 Transmission selection arithmetic
-------------------------------------

The credit and deficit arithmetic of cht_tx_select is shared between the
classes of a port. The charged class and the visited class are picked out
of the per-class state by an AND-OR tree, so one adder serves the charge of
every credit, one the visit and one the charge of every deficit. The
hi_credit and lo_credit compares use the integer part of the credit, the
gate budget subtracts the chosen start time once, and the wire length of a
waiting head is formed with one adder.

The shaper table is held as an active and a shadow copy that are exchanged
at a swap (section 2.10 of the microarchitecture notes), so the credits and
deficits read flip-flops with no bank multiplexer in front.

3.4 Transmission selection per port
-----------------------------------

The state and logic that cht_tx_select keeps for each port sit in one
module, cht_tx_select_port, which is instantiated once per port with the
same parameters (section 2.13 of the microarchitecture notes). It contains
the credits and deficits (cht_tx_select_shaper), the gate engine and guard
band (cht_tx_select_gate), the class pick, the hold after a dequeue, the
outstanding counts and the projected wire-free times of one port. The top
keeps the tables, the list fetch arbiter, the port arbiter, the dequeue
pipeline and one set of projection multipliers.

By default the slang front end names the module of every instance after its
path (``cht_tx_select_port$cht_tx_select.g_port[0].u_port`` and so on), so
hierarchical synthesis maps each port on its own. Given
``--disable-instance-caching=false`` through SYNTH_SLANG_ARGS, read_slang
lets identical instances share one module, and hierarchical synthesis then
maps the gate, port and shaper modules once for all ports.

The per-port module is proved equivalent at 2 ports to the revision before
it, cycle for cycle at the unit's ports, by ``make -C syn
equiv-tx-select``, in the way of the calendar's proof (section 3.8). A
proof at 1 port cannot be made, because the revision before the module does
not elaborate at 1 port (slang reports an unsynthesizable construct there,
after a warning of a reversed part select that indexes the DRR pointers by
port). The per-port registers of the earlier revision (credits, deficits and
DRR pointers, the gate engine's state, the hold and outstanding counts and
the projections) are named again as the slices that each port module holds.
The list fetch registers, which are in the top of the later revision and in
the gate engine of the earlier one, take their earlier names. A register
without reset whose data input is a constant is replaced by that constant,
as synthesis does. This clears the unused port bits of the dequeue request,
which the later revision compares with the port number and the earlier one
drops from the queue index, so that the two differ only in states that
reset never reaches. The free-time registers (``free_time`` and
``free_fraction``) drive no output and are removed by the clean-up before
the pairing, so they are not paired.

``equiv_simple`` shows each of the 13,596 paired signals, the outputs
among them, to follow from the paired registers of up to four cycles
before. A charge goes to the port of its queue index in the earlier
revision and to its port field in the later one, and the two agree once the
request has passed from the dequeue register through the issued and sized
stages, which a depth of two does not cover. The budget registers of the
gate engines are products of paired registers, and SAT does not settle two
copies of the same multiplier in 5 minutes, so they are proved last. Once
every other pair is proved, the later revision reads the earlier one's
signals in their place and ``opt_merge`` makes the two multipliers one. The
same target with a copy of the port module that has a deliberate fault
(``port_open`` set while the outstanding count equals the byte limit, given
by ``EQUIV_GATE_DIR``) fails with the ``port_open`` flags of both ports
unproven. The run's figures are given in section 3.13.

The shadow copy of the shaper table stays in flip-flops, for the reasons
given in section 2.10 of the microarchitecture notes. Four of its six
fields, the preemptable bit among them, are read for every class in every
cycle and must switch banks at a swap, and the other two, at 32 bits per
class, would fill banks of 2,048 bits in the small build and 4,096 bits in
the large build, which the RAM wrapper builds from flip-flops. The cost of
the copy is found by synthesizing cht_tx_select_tables alone at the small
build's sizes (``make -C syn synth-unit UNIT=cht_tx_select_tables
UNIT_DIR=tx_select BUILD=small``), once from the RTL and once from a copy
of it, kept outside the project, in which the shadow copy is removed and
every TBL_SHAPER write lands in the active copy. That variant does not keep
two banks and is not a design. The comparison has not been made on the RTL
with the preemptable bit (section 6).

3.5 Worst paths
---------------

The worst setup path at WC of each unit run of section 3 and its worst
register-to-register path are listed in the following table, with the logic
depth in cells between launch and capture where the run's report gave it.
The statistics unit's paths were not recorded.

=============  ==========  =====  =====  ========================  ==================================
Unit           Kind        Slack  Depth  Start                     End
=============  ==========  =====  =====  ========================  ==================================
cht_time_base  Any         354    --     ctl (port)                A look-ahead copy
cht_time_base  Reg-to-reg  1,154  --     scheduled                 A look-ahead copy
cht_editor     Any         301    16     now[10] (port)            u_tx.delay_diff[31]
cht_editor     Reg-to-reg  1,060  20     u_tag.out_beat[63]        u_tx.m_axis_tdata[16]
cht_calendar   Any         -3     --     lookahead (port)          Rank flip-flops of a slot group
cht_calendar   Reg-to-reg  245    36     Selector group_valid      D pins of the check gate copies
cht_meter      Any         592    5      Lane phase                in_ready (port)
cht_meter      Reg-to-reg  951    --     Row select of a window    Threshold less the contribution
                                         RAM wrapper
=============  ==========  =====  =====  ========================  ==================================

The editor's next two paths also start at ``now[10]`` and end on
u_tx.delay_diff[30] (+343 ps, 15 cells) and u_tx.delay_diff[28] (+348 ps,
15 cells).

3.6 RAM macros
--------------

The RAM macros of each unit are counted by ``make -C syn macros``, which
elaborates every unit and the whole block in both builds with Yosys
(``syn/macros.tcl``), keeps the macros chosen by the RAM wrappers as black
boxes and counts their instances without synthesis. The counts are given in
the following table.

=================  =================================
Unit               Small build, large build
=================  =================================
cht_time_base      0, 0
cht_regs           0, 0
cht_stream_filter  8, 8
cht_meter          54, 204
cht_regulator      10, 15
cht_qm             28, 120
cht_calendar       4, 16
cht_stats          25, 32
cht_tx_select      1, 2
cht_editor         0, 0
cht_tm             130, 397
=================  =================================

The statistics counters are held in one-port RAMs (section 2.11 of the
microarchitecture notes), 29 fakeram7_2048x39 and 3 fakeram_256x128 in the
large build, and 3 fakeram7_2048x39, 8 fakeram_256x128, 11 fakeram_256x64
and 3 fakeram7_64x256 in the small build. Two-port register files would take
188 fakeregfile_128x64 in the large build, more than the 32 macros between
which the power grid fits. The deep macros take more area per bit than the
register files, and a lane of 1,024 entries fills half of a
fakeram7_2048x39, so the unit takes 106,136.5 um^2, where its counters in
register files took 56,340.1 um^2.

The meter's rings are held in register files with a bit write mask
(section 3.9), 44 fakeregfile_128x64 of its 54 macros in the small build
and 176 of its 204 in the large build, where the other 28 are
fakeram_256x128 of the configuration and state RAMs. The rings fill their
macros exactly, so no other arrangement of fakeregfile_128x64 takes fewer
(section 3.9).

3.7 Regulator EFD per entry
---------------------------

cht_regulator forms EFD when a regulator entry is written and stores it with
the entry (section 2.12 of the microarchitecture notes), so the frame path
has no multiplier for it. The unit was measured at two reduced sizes by
``make -C syn synth-unit UNIT=cht_regulator CHT_SIZE=reduced
TOP_PARAMS="CFG cht_reduced_pkg::REGULATOR"`` with the sizes named. The
results are given in the following table.

==========================  ======  ========================
Sizes (ports, streams)      Cells   Reg-to-reg setup WC (ps)
==========================  ======  ========================
2, 64                       44,356  881
2, 256                      35,656  897
==========================  ======  ========================

The worst setup path of each run is a port path from ``now`` into the
expiry age of the state block, with at least +305 ps. The worst hold slack
at BC is -11 ps, from a flip-flop straight to an output port (section 6).
At 64 streams the unit stays above 40,000 cells, because its bucket empty
times (64 x 32 bits) fall below the 4,096 bits at which the RAM wrapper
takes a macro and are built of flip-flops. From 256 streams they are held in
a macro, as in both builds, so the reduced configuration takes 256 streams
(section 5.1).

3.8 Calendar slot groups
------------------------

The flags, keys and ranks of the calendar's slots and the scanner lanes that
visit them sit in cht_calendar_group, one instance per group of 32 slots
(section 3 of the microarchitecture notes). The slang front end elaborates
every instance into a module of its own, named after the instance (for
example ``cht_calendar_group$cht_calendar.g_group[5].u_group``), so without
instance caching each of the 32 groups of the large build is mapped by an
abc call of its own. The group modules are identical apart from their
names, and with ``--disable-instance-caching=false`` (SYNTH_SLANG_ARGS) the
group is mapped once. The calendar at the large build's sizes, so mapped,
is divided by module in the following table (the run of section 3.11).

=====================================  =========  ===========
Module                                 Instances  Cells
=====================================  =========  ===========
cht_calendar own logic                 1          31,919
cht_calendar_group                     32         12,492 each
cht_calendar_selector                  1          30,298
Group round robin of the selector      1          442
cht_calendar_staging                   1          35,162
cht_ram_1r1w_tiles                     1          1,471
=====================================  =========  ===========

Modules under 1,000 NAND2 equivalents (the check FIFO and every
cht_calendar_rank) are flattened into their parents. Logic is not optimized
across the kept group boundaries, so the run has more cells than a
flattened one would.

The slot groups are proved equivalent to the flat revision before them by
``make -C syn equiv-calendar``. The target takes both revisions from git
and reads each with the reduced calendar configuration of section 5.1 (64
slots in 2 groups, 8 scanner lanes, 8 staging entries). Each is flattened,
and its asynchronous resets are modelled as synchronous ones. The slot
registers of the earlier revision are named again as the slices that each
group holds (``valid_q[63:32]`` as ``g_group[1].u_group.valid_q``, and
likewise the due, busy, passed, mark and check flags, the keys and the
ranks), so that Yosys ``equiv_make`` pairs every register of the two
revisions one to one. ``equiv_simple`` then shows that each of the 10,759
paired signals, the outputs among them, follows from the paired registers
of the cycle before. This proves the two revisions equal from every state
in which the paired registers agree, which includes the state after reset.
The record RAM macros are black boxes, and because their inputs are paired
signals, each pair of macros is taken as one. The same target with a copy
of the group that has a deliberate fault (the due bypass of an update
removed, given by ``EQUIV_GATE_DIR``) leaves the 64 due flags unproven.
The run's figures are given in section 3.13.

3.9 Meter engine size
---------------------

The ring of each meter lane sits in a two-port register file with a bit
write mask, tiled from fakeregfile_128x64 macros. Every entry that a check
brings current takes one value, the sum before the check, so the check
writes that sum to those entries only and the pipeline never carries a
whole ring. The eight window entries are picked from the row at the macro
outputs. The operation of the lane issued one slot earlier writes its ring
after this read, so the entries it writes are taken from its sum. The
configuration and state RAMs of the lanes are read in the cycle before
their words are taken and keep no hold register (the HOLD option of the RAM
wrapper). Section 2.3 of the microarchitecture notes describes the
structure, and its timing rests on the following points.

* The result queue writes the intake record into the free slot at its
  allocation pointer in every cycle. The select of that slot and its
  complement are flip-flops, so each of the 2,112 record flip-flops takes
  one AND-OR gate, and the queue presents its head by an AND-OR of a
  one-hot head pointer.
* The two window parts of a meter's configuration are read four cycles
  after issue, in a cycle of the lane's own parity, just before the offsets
  are needed. The thresholds less the contribution are formed there and
  carried three stages, and the offsets are not carried.
* The sum before an operation is settled as soon as the operation that
  last wrote it reaches the last stage, in the third, fifth or seventh
  stage, so the forwarding chain ends two stages after the pipeline. The
  field mask and sign bit of the granule are formed in the stage that uses
  them, and the deadline of a held enqueue travels in the key field, which
  such an enqueue does not use. The write mask of the ring is formed as a
  thermometer of ages rotated by the slot.
* Each lane's ring is split into blocks of 128 rows, one register-file
  macro deep. Every block takes its read and write ports from flip-flops of
  its own, loaded one cycle before the access from the requests of the
  datapath and gated by the block's own request, so that synthesis does not
  merge the copies. A mask or data bit then drives the 44 or 32 pins of one
  macro row. The rings are not cleared after reset, so init_done does not
  reach the ring macros. The state word of every meter is cleared to
  kS = 31, which no programmed k equals, and the first check of a meter
  therefore rewrites all 32 entries before any is read.

Two behaviours at the ports follow from these points. The window parts are
read four cycles after issue, so a table write to the bank of an operation
in flight could reach that operation, which the shadow banks rule out in
the block. out and discard show the intake record while their valid is low
and the queue is empty.

The unit's figures at the sizes of both builds are given in the following
table. Both were made by ``make -C syn synth-unit UNIT=cht_meter
BUILD=<build> HIER=1``, and the macros were counted by ``syn/macros.tcl``,
the script of ``make -C syn macros``, for cht_meter alone. Slacks are worst
setup at WC in picoseconds.

==========================  ============  ============
Figure                      Small build   Large build
==========================  ============  ============
Cells                       39,402        69,170
RAM macros                  54            204
Area (um^2)                 27,681.0      95,485.8
cht_meter_datapath cells    26,103        26,353
Register-to-register setup  +878          +951
Worst setup, any path       +631          +592
==========================  ============  ============

The small build is 598 cells under 40,000. Its worst register-to-register
path runs from the read data of a window RAM through the threshold less the
contribution (21 cells), and its worst path of all from the lane phase to
in_ready (5 cells). In the large build the worst register-to-register path
runs from the row select of a window RAM wrapper to the threshold less the
contribution, and the worst path of all from the lane phase to in_ready.
The worst hold slack at BC is +5 ps in both builds, on flip-flops that
drive output ports. The large build has two kept lane modules of 14,965
cells each, mostly the multiplexer that picks a 1,408-bit row from the four
blocks of a ring.

The large build's 204 macros are 176 fakeregfile_128x64 in the rings and
28 fakeram_256x128 in the configuration and state RAMs. A ring row of a
lane is 1,408 bits and a lane holds 512 rows, which fill 88 macros of 128 by
64 bits exactly, and fakeregfile_128x64 is the deepest and widest register
file with a bit write mask in the PDK. No other arrangement of that macro
holds the rings in fewer. A one-port macro without a mask would need the
whole row written back, which is the whole ring carried through the
pipeline. The three configuration RAMs of a lane cannot share a wider macro
either, because the general part and the window parts are read in
different cycles at different addresses and a table write replaces one part
only, which a macro without a write mask cannot do alone.

3.10 Look-ahead copies
----------------------

The time base registers one copy of the look-ahead time for each slot group
of the calendar (32 in the large build), and each group forms the due flags
and ranks of the update and hold bypasses from its own copy, which also
feeds its scanner lanes. No look-ahead net drives the slots of more than
one group. The copies are loaded from one next value, so Yosys would merge
them (opt_merge), and they carry the keep attribute. The netlist of ``make
-C syn synth-unit UNIT=cht_time_base`` holds all 1,024 copy flip-flops
(lookahead[0] to lookahead[1023]), and its figures are those of section 3.

The calendar keeps one copy of the scan phase register phase_q per slot
group for the same reason. Every copy counts from reset by itself and
carries the keep attribute, and each group takes its phase pins from its
own copy, so the net of each copy stays within its group. The large build
must keep all 96 copy flip-flops (3 bits in each of 32 groups), which
section 4.3 checks in the whole block.

The phase copies are proved equivalent to the single phase register before
them by ``make -C syn equiv-calendar-phase``. The target takes that
revision from git and compares it with the working tree, both read at the
reduced calendar configuration of section 5.1 (64 slots in 2 groups, 8
phases) and prepared as in section 3.8. The single phase register of the
earlier revision is renamed, and phase_q is formed again from two copies of
it, so that Yosys ``equiv_make`` pairs each copy with the register that it
replaces. ``equiv_simple`` then shows that each of the 15,879 paired
signals, the outputs and the phase pins of both groups among them, follows
from the paired registers of the cycle before. The same target with a copy
whose second group wraps its phase one step early (the compare with
``PHASES - 1`` changed to ``PHASES - 1 - (group == 1)``, given by
``EQUIV_GATE_DIR``) fails with 6 signals unproven, the three bits of that
copy and the phase pins of group 1. The run's figures are given in section
3.13.

3.11 Check gate copies
----------------------

The check gate (check_open) lets the held heads of the slot groups into the
pick. It is the AND of the check turn and the room in the check FIFO for
every head in flight, and it is a flip-flop with one copy per slot group.
Every copy is loaded with the same expression formed from the next values
of the registers it reads, which are the inverted turn, the FIFO count
after the push and pop of the cycle, the selector's next group_valid (the
selector output group_valid_next), the pick valid and slot_valid_q. Each
group takes its pins from its own copy. The assertion
a_check_open_copies compares every copy with the gate's expression of the
current values in every cycle of simulation. It failed in
calendar_check_block_small on a copy of the design that adds the current
group_valid in place of its next value.

The copies carry the keep attribute, and each has a block of its own. Given
to one block that loads all copies, the attribute does not survive the
synthesis of the calendar, which splits that flip-flop by bit and merges the
bits into one. The netlist of the run below holds all 32 copy flip-flops,
each of which drives the pins of its own group through one inverter.

The unit was synthesized by ``make -C syn synth-unit UNIT=cht_calendar
BUILD=large HIER=1 SYNTH_SLANG_ARGS=--disable-instance-caching=false``,
capped at 6 GiB of address space. Its figures are given in the following
table. Slacks are in picoseconds, worst setup at WC and worst hold at BC.

=========================================  ===================
Figure                                     Value
=========================================  ===================
Cells                                      499,036
Area (um^2, with 16 fakeregfile_128x64)    66,525.8
Register to register                       +245, selector
                                           group_valid to a
                                           check gate copy
Register-to-register endpoints missing     0
Worst setup into a busy flag               +828
Worst setup from a check gate copy         +678
Worst setup from ``lookahead``             -3, to a rank
Register to release_entry                  +322
Input to output                            None
Hold                                       +7
Yosys CPU time (s)                         262
Wall time of the run (min)                 16
=========================================  ===================

The worst register-to-register path, +245 ps, runs from the selector's
group_valid flip-flop through the second stage of the selector and the
group round robin's grant valid into group_valid_next, and from there
through the in-flight sum to the D pins of the 32 copies (36 cells). Its
last gate (AO211x2) drives those 32 pins with a slew of 127 ps. The path
from a copy through a group's candidates and the selector's pick valid back
to the copies has +678 ps. The busy flags of the groups have +828 ps,
group_rank_q +838 ps, last_member_q +851 ps and slot_q +897 ps, all from the
selector's group_index_q. The path from ``lookahead`` runs under the unit's
input budget (section 3.1). Modules with the same RTL differ by up to 5 % in
cells between single runs of this unit, and the same path by up to a few
hundred picoseconds. Yosys took 10 of the 16 minutes of the run and at most
477 MB. The figures come from ``synth_summary.txt``, ``synth_stat.txt`` and
OpenSTA reports from the copies and into the endpoints named, on the same
netlist.

The copies are proved equivalent to the single gate before them by ``make
-C syn equiv-calendar-open``. The target takes that revision from git and
compares it with the working tree, both read at the reduced calendar
configuration of section 5.1 and prepared as in section 3.8. The copies
have no register to pair with, but each group's check_open pin is paired,
and ``equiv_simple`` follows a copy back through its flip-flop to the
paired signals of the cycle before. All 15,879 paired signals, the outputs
and the check_open pins of both groups among them, are proven. This proves
the two revisions equal from every state in which the paired signals agree.
The state after reset is one of them, because every copy resets open, as
the single gate is with the turn set and the check FIFO and pipeline empty.
The same target with the faulty copy of the first paragraph (given by
``EQUIV_GATE_DIR``) fails with 194 signals unproven, the check_open pins of
both groups and the 64 candidate bits under each of their three names. The
run's figures are given in section 3.13.

3.12 Deficit update after a dequeue
-----------------------------------

A DRR visit is valid only in the cycle of the acceptance, and dequeue_ready
has an input delay of half the period (section 2). The shaper therefore
picks the visited class by visit_class alone, which comes from the dequeue
register, and forms the visited sum in every cycle. The charged, cleared
and held values are formed from registered state, and the visit valid only
selects the visited sum among them in the last multiplexer ahead of each
counter. No other input of the shaper follows dequeue_ready. The charge
comes from the sized stage two cycles after the acceptance, and the pointer
takes the visit valid as its enable only. The remaining input paths through
arithmetic start at mac_bytes (the outstanding count) and tq_head (the
guard band fit of the gate engine).

The shaper is proved equivalent to the revision before this arrangement by
``make -C syn equiv-tx-select-deficit``. Both revisions keep the same
registers under the same names, and every register, output and shared
internal signal is paired by ``equiv_make``, except the visited class pick
and its sum, which differ in cycles without a visit. All 1,847 paired
signals are proven by ``equiv_simple``. The same target fails on two copies
with a one-line fault (given by EQUIV_GATE_DIR), one selecting the visited
sum by the class decode without the valid (144 signals unproven) and one
inverting the class decode (152). The run's figures are given in section
3.13.

3.13 Restructure proofs
-----------------------

The five restructure proofs of sections 3.4, 3.8, 3.10, 3.11 and 3.12 run
one Yosys script, ``syn/restructure_equiv.tcl``. Each make target passes it
the top, the file lists, the top parameters and the paired black boxes of
the unit, the two revisions, and the steps in which the proofs differ: the
register map, the registers that moved, the registers paired with a
difference of earlier signals, the unpaired signals, the memory
and constant flip-flop clean-up, the depth and the signals proved last.
``equiv-calendar-phase`` and ``equiv-calendar-open`` take the working tree
as their later revision. The other three take both revisions from git, and
the later revision of ``equiv-tx-select-deficit`` is the commit that made
the change, because the shaper has since gained the visited channel and a
DRR pointer per channel.

All five were run by ``make -C syn <target> EQUIV_MEMORY_GB=2``, which caps
the address space of Yosys at 2 GB, and all passed. Their figures are given
in the following table. The memory is the peak reported by Yosys, and wall
times depend on the other load of the shared machine.

===========================  ==============  =========  ===========
Target                       Paired signals  Wall time  Peak memory
===========================  ==============  =========  ===========
``equiv-calendar``           10,759          68 s       337 MB
``equiv-tx-select``          13,596          128 s      616 MB
``equiv-calendar-phase``     15,879          66 s       282 MB
``equiv-calendar-open``      15,879          64 s       288 MB
``equiv-tx-select-deficit``  1,847           6 s        98 MB
===========================  ==============  =========  ===========

Under the same cap the faulty copy of section 3.10 fails
``equiv-calendar-phase`` with the same 6 signals unproven. The faulty copies
of sections 3.8 and 3.4 fail their targets in another way.
``equiv_simple`` leaves exactly the 64 due flags and the two ``port_open``
flags unproven, and ``equiv_induct`` then runs into the 2 GB cap (1.4 GB
resident) and stops with an exception before ``equiv_status``. Under this
cap such a fault is therefore named by the log of ``equiv_simple``, not by
the status report.

3.14 Transmission selection with two channels
---------------------------------------------

The two channels of frame preemption (section 13 of the interface
specification, section 2.14 of the microarchitecture notes) are synthesized
at the reduced size of section 5.1, which is 1 port. Three points keep the
unit small without a change at its ports, apart from the timing of the
holdover.

* No projection of the wire-free time in ticks is formed, because it would
  drive no output. No unit therefore reads PORT_TICKS_PER_BYTE.
* The class pick and the add of a charge to the outstanding counts serve one
  channel per cycle, so each is built once (section 2.14 of the
  microarchitecture notes). The pick follows the choice of channel.
* The holdover is registered before it is added to s + lead (section 13.4 of
  the interface specification), so its csr input goes straight to a
  flip-flop.

Apart from the class pick and the charge add, each block of section 2.14 of
the microarchitecture notes is used by both channels in the same cycle. The
gate check of every cycle uses the budget of each class's own channel
(section 13.4 of the interface specification), a dequeue of the express
channel updates Xe(p) and Xa(p) in the same cycle, and the rebase gives both
from cycle r + 6 + p (section 10.4). The time compares are modulo 2^32 by
the specification.

The unit whole at 1 port is above the 40,000 cells of a unit layout, so it
is laid out as two designs (section 5.1): the port module
cht_tx_select_port with its shaper and gate, 21,792 cells, and the rest
(the top's own logic, the tables and the gate list RAM in flip-flops),
27,385 cells, which holds the port module as a hard macro. Both counts are
from the flow's synthesis steps of ``make -C syn pnr-reduced
PNR_REDUCED=cht_tx_select``, in which the synthesis of cht_tx_select
black-boxes the port module. The whole unit at 1 port is synthesized by the
same target with any other run name, for example ``CHT_SIZE=whole``.

Three paths of the whole block at the large build's 16 ports are built so
that a value shared by every port meets one carry chain at most before the
port's own flip-flops. Each port keeps Xa(p) less s of the cycle before, so
the advance of Xa(p) while held is one add of s. Each port registers the
change of local time itself, so no single flip-flop drives the credit
accrual of every port. The settle compare of a hold subtracts a registered
R + h from s and tests the low 16 bits with one add of h.

4. Whole-block results
======================

The whole block keeps its hierarchy through technology mapping (section 1).
The slang front end elaborates every instance into a module of its own
unless its instance caching is enabled, so each of the calendar's slot
groups, each port of transmission selection and each editor would be mapped
by an abc call of its own (section 3.8). ``syn/config.mk`` therefore passes
``--disable-instance-caching=false`` to read_slang (SYNTH_SLANG_ARGS), and
identical instances share one module. The option is marked experimental in
slang. The count of modules mapped one at a time, each by an abc call of its
own, is read from the synthesis log of each run and given in the following
table.

================================  ====================================================================
Figure                            Small build, large build
================================  ====================================================================
Modules mapped one at a time      50, 52
================================  ====================================================================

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

The netlist of the small build with the option (section 4.2) runs the
gate_smoke replay in Verilator (``make -C syn gate-verilator``, section 8
of the test plan), and passes.
This checks the shared modules in use but proves nothing about states the
test does not reach.

4.2 Small build
---------------

``make -C syn synth-small`` synthesizes the small build with the bounds of
the clock crossing (section 2.1). Its Yosys step took 27 minutes and
1.2 GB on three cores shared with layouts and test runs. Its figures are given in the following
table. Slacks are in picoseconds, before layout.

==========================================  =================================================
Figure                                      Value
==========================================  =================================================
Cells                                       875,084
Area including RAM macros                   264,269.8 um^2
RAM macros by kind                          130: 24 fakeram7_2048x39, 22 fakeram_256x128, 21 fakeram_256x64, 56 fakeregfile_128x64, 4 fakeram7_128x64, 3 fakeram7_64x256
Worst register-to-register setup slack, WC  +186, a port's gate_bank to the partial products of the sized stage, 38 cells
Worst input-to-register setup slack, WC     +171, m_axis_tready and m_axis_pre_tready to the edit-mode FIFO counts, 21 cells
Worst register-to-output setup slack, WC    +398, local_time
Input-to-output paths                       None
Crossing paths, pclk to clk                 55, +1,838 against the bound
Crossing paths, clk to pclk                 35, +9,806 against the bound
Worst hold slack, BC                        -12, flip-flops that drive pslverr and irq
Scan phase flip-flops of the calendar       24
==========================================  =================================================

The netlist must hold 24 scan phase flip-flops in the calendar, the copies
of its 8 groups. The paths between units that section 4.3 gives for the
large build are timed in the same run, with ``report_checks -through``
their pins and ``-from`` the phase_q flip-flops. Their worst setup slacks
at WC, their depth in cells, their hold slacks at BC and the start and end
of the worst setup path are given in the following table.

=================  ==============================================================
Path               Setup WC, cells, hold BC, worst setup start and end
=================  ==============================================================
release_entry      +455, 34, +83, the staging set's valid_q to a link entry of the transmission queues
lookahead          +1,031, 20, +101, a look-ahead copy to the rank flip-flops of a group
Scan phase         +968, 20, +51, phase_q to the rank flip-flops of a group
tx_select inputs   +614, 10, +38, m_axis_pre_tready to a port's class_flights
tx_select outputs  +747, 4, +59, hold_request of a port to its output
Within tx_select   +186, 38, the register-to-register path above
=================  ==============================================================

The netlist of this run is the one that the gate-level replay runs (section
4.1).

4.3 Large build
---------------

``make -C syn synth-large`` synthesizes the large build from the same RTL
as section 4.2. Its Yosys step took 44 minutes and 1.7 GB on three cores
shared with layouts and test runs. Its figures are given in the following
table. Slacks are in picoseconds, before layout.

==========================================  =================================================
Figure                                      Value
==========================================  =================================================
Cells                                       1,767,759
Area including RAM macros                   781,791.7 um^2
RAM macros by kind                          397: 132 fakeram7_2048x39, 31 fakeram_256x128, 2 fakeram_256x64, 232 fakeregfile_128x64
Worst register-to-register setup slack, WC  +60, now of the time base to the calendar's pop_full_q, 19 cells
Worst input-to-register setup slack, WC     +168, m_axis_tready and m_axis_pre_tready to the edit-mode FIFO counts, 21 cells
Worst register-to-output setup slack, WC    +50, local_time
Input-to-output paths                       None
Crossing paths, pclk to clk                 55, +1,838 against the bound
Crossing paths, clk to pclk                 35, +9,806 against the bound
Worst hold slack, BC                        -12, flip-flops that drive pslverr and irq
Scan phase flip-flops of the calendar       96
==========================================  =================================================

The netlist must hold all 96 scan phase flip-flops of the calendar (3 for
each of the 32 groups), or the copies have been merged. The calendar's port
paths, its scan phase copies and the ports of transmission selection are
timed in the same run, with ``report_checks -through`` their pins and
``-from`` the phase_q flip-flops. The results are given in the following
table.

=================  ==========================================  ==============================================================
Path               Start and end                               Setup WC, cells, hold BC
=================  ==========================================  ==============================================================
release_entry      The staging set to a transmission-queue     +506, 35, +99
                   link entry of cht_qm
lookahead          A look-ahead copy of cht_time_base to the   +907, 21, +103
                   rank flip-flops of a slot group
Scan phase         A phase_q copy to the rank flip-flops of    +1,036, 21, +51
                   its slot group
tx_select inputs   The worst path into transmission selection  +333, 40, +38 (tq_nonempty to request_start)
tx_select outputs  The worst path out of transmission          +750, 4, +59
                   selection
Within tx_select   The worst register-to-register path of      +74, 32 (sync_q to a port's hold_settled)
                   transmission selection
=================  ==========================================  ==============================================================

4.4 Mapping times
-----------------

A flattened run of ``make -C syn synth-small`` does not finish technology
mapping within an hour, because a flattened block is mapped by one abc call
on one core, and the flow's speed script repeats its restructuring and
mapping five times over the whole netlist. The hierarchical run maps every
module above 1,000 NAND2 equivalents by an abc call of its own (section 1),
and with instance caching each distinct module once, so that the largest
calls are those of the modules that are mapped once for all ports or
groups.

4.5 Whole block with frame preemption
-------------------------------------

Frame preemption gives every port a second editor and transmission
selection a second channel per port (section 2.14 of the microarchitecture
notes), so the small build holds 16 editors and the large build 32. At the
large build's 16 ports, a register of transmission selection that feeds
every port and is then added, compared and multiplexed into per-port state
in one cycle limits the clock, so the three such paths of section 3.14 are
built with one carry chain after the shared register. The paths that frame
preemption adds are timed in the runs of sections 4.2 and 4.3, and their
worst setup slacks at WC are given in the following table. A bound is
given where the path is not the worst of transmission selection in that
build, whose worst path then bounds it.

===========================================  ================  ================
Path                                         Small build       Large build
===========================================  ================  ================
sync_q to the settle flag of a port's hold   At least +186     +74, 32 cells
A port's gate bank to the sized stage's      +186, 38 cells    At least +74
partial products (rate select)
m_axis_pre_tready to the edit-mode FIFO      +171, 21 cells    +168, 21 cells
count of a preemptable editor
===========================================  ================  ================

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

Denser cores fail in macro placement. At 55 % the stream filter's macros
took 85 % of its core with their halos and at 60 % the statistics unit's
took 91 %, and the macro placer found no legal tiling (MPL-0003). At 50 %
the meter's macros with their halos left its cells no room (MPL-0065). The
hold repair of the queue manager and of the calendar is aimed 20 ps above 0
(HOLD_SLACK_MARGIN in ``syn/config.mk``), because a repair aimed at 0 left
misses of up to 1.8 ps at BC on the extracted wires of paths from
flip-flops straight to output ports. After detailed routing,
``syn/route_sta.tcl`` extracts the routed wires with the PDK's OpenRCX rules
and times the block with propagated clocks at both corners. Recovery and
removal checks on the resets are included there, because the reset nets are
buffered by then. A run is signed off when every net is routed, the router
reports no DRC violation and no setup or hold slack is negative at WC or
BC.

The units under 40,000 cells at the large build's sizes are laid out at
those sizes. The larger units are laid out with a reduced configuration,
which is passed as the CFG top parameter (``TOP_PARAMS``) and kept in
``syn/cht_reduced_pkg.sv``. The designs are run one at a time, smallest
first. Every run is capped in memory, so that a run too large for the
machine fails on its own, and the next run is started after a failure. The
Makefile caps each run's address space at ``PNR_MEMORY_GB`` (12 GiB unless
set). The flow's steps up to global routing are run ahead in a memory group
of 2 GiB, with the flow's ``grt`` target and the arguments of the make
target, while another design is in detailed routing. Detailed routing and
timing then run by the make target named in the results, one design at a
time, in a memory group capped at 20 GiB of resident memory, with nothing
else above 2 GB beside it, on two router threads (``DRT_THREADS=2``),
because the router's memory grows with its thread count. ``PNR_MEMORY_GB``
is then set above the group's cap. The small build whole (section 4.2) is
far past what the machine can hold (about 60,000 cells take 18 GB), so it is
run apart by ``make -C syn pnr-small`` to record the stage it reaches.
``syn/pnr_report.py`` reads the flow's logs and reports into the results
table, and it fails when a finished run lacks any of its figures.

5.1 Reduced sizes
-----------------

The reduced configurations are listed in the following table. Each keeps
the small build's value in every field that is not named. The cells and
macros were counted by the flow's synthesis step with the arguments of
``make -C syn pnr-reduced``. The cht_regulator row was counted by ``make
-C syn synth-unit CHT_SIZE=reduced`` with the unit's CFG in TOP_PARAMS,
which runs the same step with the same arguments. Transmission selection is
laid out as two designs, its port module and the rest with the port module
as a hard macro (section 3.14), and the count of the rest takes the macro
as one cell.

==================  ===============================================  =======  ======
Unit                Fields changed from the small build              Cells    Macros
==================  ===============================================  =======  ======
cht_calendar        ports 4 (64 slots), staging_entries 6,           40,234   2
                    scan_lanes 8
cht_qm              ports 2, streams 8, descriptors 512              39,212   10
cht_regulator       ports 2, streams 256                             35,656   3
cht_tx_select_port  No CFG parameter                                 21,792   0
cht_tx_select       ports 1, cht_tx_select_port as a hard macro      27,385   1
cht_meter           None                                             39,402   54
cht_stats           None                                             28,898   25
==================  ===============================================  =======  ======

The statistics unit has 28,981 cells at the large build's sizes, but its
29 fakeram7_2048x39 macros need a core of 255,006 um^2 at 42 %, and the
detailed router held 18.5 GB at 10 % of its first iteration there on two
threads. At the small build's sizes it keeps every RAM kind, with 3
fakeram7_2048x39, 8 fakeram_256x128, 11 fakeram_256x64 and 3
fakeram7_64x256, on a core of 73,851 um^2 at 52 %. Its row was counted by
the flow's synthesis step with the arguments of ``make -C syn pnr-reduced``.

The calendar cannot go below 64 slots, because its selector is built from
groups of 32. A group holds the slot state of section 9.2 of the interface
specification, the mark of a passed head check, four scanner lanes and the
read of one member, and none of it can be left out without a change at the
ports. The due compare of each lane shares its subtraction with the lane's
rank in the mapped netlist. The slot count is the least legal one, and the
8 scan lanes follow from the 8-cycle scan, so the staging set is cut to 6
entries. The calendar row was counted by the synthesis step of ``make -C
syn pnr-reduced PNR_REDUCED=cht_calendar`` (section 5.3). It is 234 cells
above the 40,000 cells of a unit layout, and the calendar is laid out at
this size (section 6).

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
and the flattened synthesis step of ``make -C syn pnr-reduced`` gives it
39,021 cells (section 5.3).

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
extracted wires. Transmission selection, the register file and the queue
manager have no row on this RTL (section 6).

=====================  ======  ======  ===========  ===========  ========  ========  =======  =======  ========  ===  ==========  ============
Design                 Cells   Macros  Core (um^2)  Utilization  Setup WC  TNS WC    Hold BC  TNS BC   Unrouted  DRC  Wall (min)  Memory (GiB)
=====================  ======  ======  ===========  ===========  ========  ========  =======  =======  ========  ===  ==========  ============
cht_time_base          3,206   0       1,987        40 %         +264      0         +4       0        0         0    44          2.3
cht_editor             10,171  0       4,796        31 %         +158      0         +6       0        0         0    103         4.2
cht_regulator reduced  35,003  3       29,441       31 %         +103      0         +16      0        0         0    61          14.5
cht_stream_filter      11,383  8       63,562       46 %         +146      0         +9       0        0         0    64          13.2
cht_stats reduced      28,898  25      73,851       54 %         +134      0         +7       0        0         0    104         19.1
=====================  ======  ======  ===========  ===========  ========  ========  =======  =======  ========  ===  ==========  ============

Every design in the table whose figures are given meets the sign-off rule
with the port delays of section 2. cht_time_base was run by ``make -C syn
pnr-units PNR_UNITS=cht_time_base`` and cht_editor by ``make -C syn
pnr-units PNR_UNITS=cht_editor``, each on two cores with two router threads
beside other runs.

The reduced cht_regulator was run by ``make -C syn pnr-reduced
PNR_REDUCED=cht_regulator`` under the resident cap of section 5. It has
+38 ps of hold slack at WC and +596 ps of setup slack at BC. Its detailed
routing took 42 minutes in four iterations (6,792 violations after the
first, none after the fourth) and held 14.3 GB at its end, 14.9 GB at its
peak.

The stream filter, on the core of section 5, was run to global routing in
13 minutes and then through detailed routing and timing by ``make -C syn
pnr-units PNR_UNITS=cht_stream_filter`` in 64 minutes, the table's wall
time, on four cores with two router threads. Clock tree synthesis inserted
222 hold buffers. The router left 1,565 violations after its first
iteration and 178, 70, 3 and 0 after the next four, and its resident memory
peaked at 13.2 GiB (12.7 GB in its first iteration, 3.2 GB at 10 % of it).
It has +57 ps of hold slack at WC and +588 ps of setup slack at BC. The run
predates only the holdover field of the port configuration input, which the
unit does not read.

The statistics unit is laid out at the small build's sizes (section 5.1) on
a core of 73,851 um^2 at 52 %. Its flow ran to global routing in 19 minutes
in the 2 GiB group, and then through detailed routing and timing by ``make
-C syn pnr-reduced PNR_REDUCED=cht_stats`` in 85 minutes on four cores with
two router threads. Clock tree synthesis inserted 2,298 hold buffers. The
router left 5,452 violations after its first iteration and 895, 456, 24, 4,
1, 1 and 0 after the next ones, at a peak of 19.1 GiB, close to the cap.
The unit has +37 ps of hold slack at WC and +596 ps of setup slack at BC.
The run predates only the channel field of the job input, which the unit
does not read.

5.3 Runs that did not meet sign-off
-----------------------------------

The layouts that do not meet sign-off are listed in the following table,
with the stage they reach. They are made like the runs of section 5.2, with
the steps up to global routing run ahead in a memory group of 2 GiB and
detailed routing and timing by the make target in the 20 GiB group, on four
cores with two router threads.

=====================  ======  ======  ===========  ========  =======  =====================================
Design                 Cells   Macros  Core (um^2)  Setup WC  Hold BC  End
=====================  ======  ======  ===========  ========  =======  =====================================
cht_calendar reduced   40,234  2       14,261       +3        -0.6     Routed, 0 DRC, 0 unrouted nets,
                                                                       hold missed at BC (TNS -0.7 ps)
cht_meter reduced      39,021  54      80,280       --        --       Detailed routing, out of memory at
                                                                       the 20 GiB cap in its first iteration
=====================  ======  ======  ===========  ========  =======  =====================================

The reduced calendar was routed by ``make -C syn pnr-reduced
PNR_REDUCED=cht_calendar`` in 79 minutes after 31 minutes to global
routing, at a peak of 12.2 GiB. The router left 10,715 violations after its
first iteration and 2,164, 1,526, 29, 4, 4 and 0 after the next ones. Clock
tree synthesis found no hold violation, and setup is met by 3 ps at WC with
+24.7 ps of hold slack at WC and +545 ps of setup slack at BC. Two paths
miss hold at BC, from the update_q flip-flops to the data pins of a record
RAM tile, by 0.59 ps and 0.10 ps on extracted wires. ``syn/config.mk`` aims
the calendar's hold repair 20 ps above 0 (section 5), and no layout of the
calendar has been made with that margin.

The reduced meter reaches detailed routing on a core of 80,280 um^2 at
35 %, with 1,269 hold buffers from clock tree synthesis. Its global routing
needs more than the 2 GiB allowed beside a routing run, so it is run in the
20 GiB group, where it takes 9 minutes. The router held 11.3 GB at 10 % of
its first iteration after 3.5 minutes, with no violation so far, and the
kernel stopped it at the 20 GiB cap (20.9 GB resident) after 18 minutes.
Its die is set by the halos of its 54 macros, which leave the cells no room
at 50 %. A smaller halo for the meter's register files, or a split of the
unit, has not been tried.

The whole small build (``make -C syn pnr-small``) was not started.
6. Known issues
===============

The open timing, synthesis and layout issues are listed in the following
table.

=================  ===============================================================  =========================================
Design             Issue                                                            Measured by
=================  ===============================================================  =========================================
All units          Not laid out to sign-off, except cht_time_base, cht_editor,       ``make -C syn pnr``
                   cht_stream_filter and the reduced cht_regulator and cht_stats.
                   cht_regs and the reduced cht_qm were not laid out on this RTL.
                   The reduced cht_calendar misses hold at BC by 0.6 ps, and the
                   reduced cht_meter runs out of memory in detailed routing
                   (sections 5.2 and 5.3)
cht_calendar       40,234 cells at the reduced size, 234 above the 40,000 cells of  ``make -C syn pnr-reduced``
                   a unit layout, with the least slot count and scan lanes that     ``PNR_REDUCED=cht_calendar``
                   the unit allows (section 5.1)
cht_meter          204 RAM macros in the large build, 176 of them register files    ``make -C syn macros``
                   of the rings, which fill them exactly (sections 3.6 and 3.9)
cht_calendar       Setup miss of 3 ps at the large build's sizes from the           ``make -C syn synth-unit UNIT=cht_calendar``
                   lookahead port to the rank flip-flops of a group under the       ``BUILD=large HIER=1``
                   unit's input budget. Register to register the unit meets setup   ``SYNTH_SLANG_ARGS=``
                   by 245 ps (section 3.11)                                         ``--disable-instance-caching=false``
cht_tm             Identical instances share one module only through slang's        ``make -C syn synth-small``
                   instance caching, which is marked experimental upstream. Its
                   check, an equivalence proof on cht_editor alone, was undecided
                   (section 4.1)
Five units         cht_stream_filter, cht_regs, cht_qm, cht_regulator and           ``make -C syn synth-unit UNIT=<unit>``
                   cht_tx_select have no unit run at the large build's sizes on
                   their RTL (section 3). A run of cht_tx_select at those sizes
                   with its hierarchy kept was stopped after 59 minutes, still
                   mapping the top
cht_tx_select      Not signed off. The port module is routed with 0 DRC and 0      ``make -C syn pnr-reduced``
                   unrouted nets but misses setup by 103 ps at WC against the port  ``PNR_REDUCED=cht_tx_select``
                   budgets taken from the rest, on paths that cross the boundary,
                   and the rest has not been routed (section 5.1)
cht_tx_select      The shadow shaper bank stays in flip-flops, because four of its  ``make -C syn synth-unit``
                   six fields are read for every class in every cycle (section      ``UNIT=cht_tx_select_tables``
                   3.4). Its cost has not been measured on this RTL                 ``UNIT_DIR=tx_select BUILD=small``, with
                                                                                    and without the shadow copy
cht_stats          106,137 um^2 in the large build with one-port counter RAMs,      ``make -C syn synth-unit UNIT=cht_stats``
                   twice the 56,340 um^2 of two-port register files, which would
                   need 188 macros (section 3.6)
cht_qm             480 max-slew violations before buffering, 66 of them on the      ``make -C syn synth-unit UNIT=cht_qm``
                   occupancy RAM write nets
All units, cht_tm  Hold misses of up to 12 ps at BC before layout from a            Each unit's ``synth-unit`` run,
                   flip-flop straight to an output port, repaired by the flow       ``make -C syn synth-small`` and
                                                                                    ``make -C syn synth-large``
=================  ===============================================================  =========================================
