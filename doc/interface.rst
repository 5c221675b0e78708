##################################
Chamois-TM interface specification
##################################

1. Overview
===========

1.1 Function
------------

Chamois-TM is the egress traffic manager of a time-sensitive Ethernet
bridge. It is placed between the forwarding pipeline and the MACs and holds
descriptors, never frame data. A frame stays in the packet buffer until
transmission selection picks it. The block then issues a read request, and
the frame passes through the port's egress editor on its way to the MAC.

Every accepted descriptor takes one of two routes. A frame of a shaped
latency class is filtered, given an eligibility time by its regulator,
damper and shaper queue, and placed in that shaper queue. The eligibility calendar moves the head of each shaper queue into its
transmission queue once its eligibility time has been reached. A frame of an
unshaped class is filtered and placed straight in its transmission queue.
Transmission selection serves the eight transmission queues of each port.

Both builds are generated from one configuration. The sizes are listed in the
following table.

============================================  ===========  ===========
Parameter                                     Large build  Small build
============================================  ===========  ===========
Ports                                         16           8
Line rate per port                            10 Gb/s      2.5 Gb/s
Streams and token-bucket regulators           4,096        1,024
Profile meters                                1,024        256
Descriptors                                   16,384       4,096
Shaper queues (egress x ingress x 4 classes)  1,024        256
Transmission queues (egress x 8 classes)      128          64
Core clock                                    480 MHz      480 MHz
============================================  ===========  ===========

1.2 Release contents
--------------------

Every unit of the block is present in this release: time base, register
file with the two-phase shadow swap, stream filter, profile meter engine,
token-bucket regulators with jitter dampers, queue manager with buffer
admission, eligibility calendar, transmission selection with strict
priority, credit-based shapers, deficit round robin and time-aware gates,
the egress editor and the statistics tables. Frame preemption, with an
express and a preemptable channel per port, an egress editor on each
channel and a hold request to each MAC's merge sublayer, is described in
section 13.

1.3 Ports
---------

The ports of ``cht_tm`` are listed in the following table. All core-side
ports are synchronous to ``clk``. The descriptor, read-request and discard
structs are defined in ``cht_pkg`` and passed to the top as type parameters.
``P`` is the number of ports of the build.

========================  =======  ==============  ====================================
Port                      Dir      Width           Function
========================  =======  ==============  ====================================
clk                       in       1               Core clock
rst_n                     in       1               Core reset, active low (section 1.9)
desc_valid, desc_ready    in, out  1, 1            Descriptor handshake
desc                      in       cht_desc_t      Descriptor (table 1.4)
rdreq_valid, rdreq_ready  out, in  1, 1            Read-request handshake
rdreq                     out      cht_rdreq_t     Egress port, channel, frame handle,
                                                   length
discard_valid, .._ready   out, in  1, 1            Discard handshake
discard                   out      cht_discard_t   Frame handle, stream, reason
s_axis_t*                 in       P x AXI4-S      Express frame data from the packet
                                                   buffer
m_axis_t*                 out      P x AXI4-S      Express frame data to the MACs
s_axis_pre_t*             in       P x AXI4-S      Preemptable frame data from the
                                                   packet buffer (section 13)
m_axis_pre_t*             out      P x AXI4-S      Preemptable frame data to the MACs
                                                   (section 13)
local_time                out      32              Local time in ticks
sync_time                 in       64              Synchronized time in nanoseconds
sync_time_valid           in       1               Synchronized time is valid
pclk                      in       1               APB clock, at most 100 MHz
presetn                   in       1               APB reset, active low (section 1.9)
psel .. pslverr           APB4     16-bit address  Configuration (section 3)
irq                       out      1               Level interrupt (section 3)
hold_request              out      P               MAC merge hold request (section 13)
========================  =======  ==============  ====================================

Each AXI4-Stream port carries ``tvalid``, ``tready``, 64-bit ``tdata``, 8-bit
``tkeep``, ``tlast`` and ``tuser``. Byte 0 of a frame is carried in
``tdata[7:0]``. ``tkeep`` is contiguous from bit 0 and only the last beat of
a frame may be partial. On the input, ``tuser`` reports a read error of the
packet buffer. On the output, ``tuser`` aborts the frame.

1.4 Descriptor
--------------

A descriptor carries the fields listed in the following table.

==============  =====  ==========================================================
Field           Bits   Meaning
==============  =====  ==========================================================
stream_valid    1      The stream handle is valid
stream          12     Stream handle
ingress_port    4      Ingress port
egress_port     4      Egress port
pcp             3      Received priority
length          14     Frame length in bytes including the FCS
rx_time         32     Receive timestamp t3, local time in ticks
proc_time       32     Processing timestamp t5, local time in ticks (arrival)
handle          16     Frame handle in the packet buffer
tag_present     1      The frame carries a delay tag (parsed upstream)
tag_delay       32     Delay field of that tag in ticks
==============  =====  ==========================================================

``proc_time`` must lie within 2^28 ticks of ``local_time`` when the
descriptor is accepted (section 6.10). It need not increase from one
descriptor to the next. Every shaped frame takes the group eligibility time
of its shaper queue (section 6.4), so the eligibility times along a shaper
queue never decrease whatever the timestamps. An unshaped frame has no
eligibility time. It enters its
transmission queue when it is accepted, and its t1 is the local time of that
append.

1.5 Handshakes
--------------

Every valid/ready port follows the AXI rule. A transfer takes place in a
cycle in which valid and ready are both high. Once valid is asserted, it and
the data stay unchanged until the transfer. Ready may depend on valid, and
valid never depends on ready.

1.6 Frame life
--------------

Every accepted descriptor ends in exactly one read request or exactly one
discard. A discard reports the first reason found, in the order of table
1.6. The packet buffer frees the frame after a discard, and after it has
streamed the frame for a read request. The order between discards and read
requests of different frames is free. Read requests of one shaper queue
leave in the order in which their descriptors were accepted while
PORT_LC_TC_MAP is changed only as section 3.3.5 allows, and so do read
requests of one unshaped transmission queue.

The drop reasons and their codes are listed in the following table.

====  ===============  ===========================================================
Code  Name             Cause
====  ===============  ===========================================================
1     malformed        Port out of range or length out of range (section 4)
2     stream           Stream handle out of range or stream disabled
3     priority         Received priority differs from the stream's
4     oversize         Length above the stream's maximum SDU
5     class map        Traffic class of the wrong kind for the frame's route
6     meter            Meter verdict drop (section 5)
7     nonconforming    Damped frame later than its damper time (section 6)
8     residence        Eligibility beyond the maximum residence time
9     share            Stream holds its whole share of descriptors
10    buffer           No guaranteed or shared buffer space
11    head expiry      Held head past its residence deadline (section 9)
====  ===============  ===========================================================

Every drop before admission happens in the stream filter, the meter
engine, the regulator stage or at buffer admission. Head expiry is the only
discard after admission.

1.7 Time
--------

Local time counts ticks of the time base (section 2) and wraps at 2^32. Two
times a and b are compared by the sign of the 32-bit difference a - b, so any
two times in flight must be within 2^31 ticks of each other. Every programmed
duration is limited to less than 2^30 ticks.

1.8 Throughput
--------------

The block is built around a slot of two core cycles. In every slot it can
accept one descriptor, release one shaper-queue head into its transmission
queue, dequeue one frame for transmission and free one descriptor. With all
ports of the large build at 64-byte line rate the load is 238.1 M frames per
second against 240 M slots per second.

The meter engine does one operation per slot in each of its two lanes
(section 5.9). At 64-byte line rate with random meters the enqueue checks
take about half of the issue cycles of each lane, which leaves about 240 M
head checks per second for held heads. The engine keeps
``check_req_ready`` low for at most 24 cycles at a time.

Pops and head checks share the selector of the calendar, which picks at
most one head per cycle (section 9.4). Each check of a held head takes one
pick, and a held head whose key is ahead of local time is checked at most
once per granule of its meter. Held heads are picked only in even cycles
and only while the check FIFO has room, so the odd cycles give the other
queues one pick per slot, the rate at which the queue manager accepts pops,
whatever the number of held heads and however long ``check_req_ready`` stays
low.

1.9 Resets and initialization
-----------------------------

The core (``clk``, ``rst_n``) and the APB interface (``pclk``, ``presetn``)
are separate reset domains. Each reset may be asserted asynchronously and
must be released synchronously to its clock (``rst_n`` to ``clk``,
``presetn`` to ``pclk``), because it reaches the flip-flops without a
synchronizer and the timing constraints treat it as an input of that clock.
A core reset alone clears every queue, every
counter and every configuration register and table. While ``rst_n`` is low,
and until initialization ends, no core-side port accepts a transfer
(``desc_ready``, ``rdreq_valid``, ``discard_valid``, every ``s_axis_tready``
and ``s_axis_pre_tready``, and every ``m_axis_tvalid`` and
``m_axis_pre_tvalid`` are low). After ``rst_n`` rises the block clears
its state memories and builds its free list, which takes one cycle per
descriptor plus a few cycles (about 16,400 cycles in the large build and
4,100 in the small build). ``rst_n`` is also the ARESETn of every frame
stream and of the read-request and discard ports. A frame in progress on
either side at a core reset is abandoned, so the packet buffer drops any
partial frame it was sending and reclaims every frame it had handed over,
and the MAC aborts any open frame.

An APB reset alone aborts the APB transfer in progress and leaves the core
and its configuration running. The register section (section 3) states the
outcome of every access that meets a reset, and the first access after each
reset.

2. Time base
============

The time base (cht_time_base) keeps the 32-bit local time ``now`` in ticks.
A prescaler schedules one tick every PRESCALE core cycles. A scheduled tick
first enters a look-ahead copy of local time and reaches ``now`` exactly
L = 64 cycles later (CFG.lookahead_cycles), so the look-ahead copy always
shows the value that ``now`` will have L cycles later. Local time drives the
``local_time`` port and every time comparison of the block. Software can
load local time and can take a snapshot of local and synchronized time in
one cycle.

2.1 Signals
-----------

The time base connects to the register file and to the other units through
the signals listed in the following table. All of them are synchronous to
``clk``.

====================  ====  =====  ===============================================
Signal                Dir   Width  Function
====================  ====  =====  ===============================================
prescale              in    16     Core cycles per tick (csr.prescale)
ctl.time_load         in    1      Load local time, one-cycle command
ctl.time_value        in    32     Value loaded by ctl.time_load
ctl.capture           in    1      Take a snapshot, one-cycle command
sync_time             in    64     Synchronized time in nanoseconds
sync_time_valid       in    1      Synchronized time is valid
now                   out   32     Local time in ticks, also ``local_time``
lookahead             out   32xG   Local time as it will be L cycles later, G copies
tick                  out   1      ``now`` advanced by one in this cycle
time_loaded           out   1      ``now`` was loaded in this cycle
capture_local         out   32     ``now`` at the last capture
capture_sync          out   64     ``sync_time`` at the last capture
capture_sync_valid    out   1      ``sync_time_valid`` at the last capture
====================  ====  =====  ===============================================

2.2 Prescaler
-------------

The prescaler period P is the value of ``prescale``, and a value of 0 is
treated as 1. The register file refuses to write 0, so the zero case is only
reached through a direct connection. The prescaler holds a cycle count g,
which is 0 after reset. In every cycle a tick is scheduled when g + 1 is
greater than or equal to P, and g is then set to 0. Otherwise g is
incremented. With a constant P, a tick is scheduled in every P-th cycle, and
with P = 1 in every cycle, starting with the first cycle after reset.

A change of ``prescale`` takes effect in the first cycle in which the new
value is present. It changes only when later ticks are scheduled. When P is
lowered below g + 1, a tick is scheduled in that cycle. Ticks that are
already scheduled are not affected, so a change of P reaches ``now`` L cycles
after it reaches ``lookahead``.

2.3 Local time and look-ahead
-----------------------------

A tick scheduled in cycle c is added to ``lookahead`` from cycle c + 2 and to
``now`` from cycle c + 2 + L. The ``tick`` output is asserted in the cycle in
which ``now`` shows the new value, cycle c + 2 + L. Both counters wrap from
0xFFFF_FFFF to 0.

``lookahead`` holds G equal copies of the look-ahead time, one for each slot
group of the calendar (G = calendar_groups(CFG), 32 in the large build and 8
in the small build). Every copy is a register of its own, so that each group
of 32 slots is loaded by its own copy (section 9.3), and every rule stated
for ``lookahead`` holds for each copy.

The look-ahead time of cycle c equals ``now`` of cycle c + L whenever no time
load is issued in cycles c to c + L - 1. This holds for every prescale value
and across prescale changes, because both counters count the same scheduled
ticks. Users can therefore compare a time with ``lookahead`` to learn L
cycles in advance that ``now`` will have reached it.

Reset sets ``now``, ``lookahead``, g and the capture outputs to 0, clears
``tick`` and ``time_loaded`` and discards every scheduled tick. Because the
first tick needs L + 2 cycles to reach ``now``, ``now`` is 0 for at least
L + 2 cycles after reset.

2.4 Time load
-------------

A time load issued in cycle c (``ctl.time_load`` high) sets ``now`` to
``ctl.time_value`` in cycle c + 1 and asserts ``time_loaded`` for one cycle,
in cycle c + 1. The prescaler count and the scheduled ticks are kept. A tick
that would have reached ``now`` in cycle c + 1 is lost, and ``tick`` is not
asserted in that cycle. ``lookahead`` of cycle c + 1 is ``ctl.time_value``
plus the number of ticks scheduled in cycles c - L to c - 1, which are the
ticks that will still reach ``now``. The rule of 2.3 therefore holds again
from cycle c + 1.

Users with stored times react to ``time_loaded``, for example with the expiry
sweeps of section 6. The register file accepts a time load only while the
block is idle (section 3.3.3).

2.5 Snapshot
------------

A capture issued in cycle c (``ctl.capture`` high) loads ``capture_local``
with ``now`` of cycle c, and ``capture_sync`` and ``capture_sync_valid`` with
``sync_time`` and ``sync_time_valid`` of cycle c. The three outputs change
together in cycle c + 1 and hold their values until the next capture. A
capture in the same cycle as a time load records the local time from before
the load. The synchronized time input is synchronous to ``clk`` and is
sampled without a synchronizer.

3. Register file
================

The register file (cht_regs) is an APB4 slave in the pclk domain in front
of a register bank in the core clock domain. Every APB transfer is carried to
the core by a four-phase request and acknowledge handshake. The request and
acknowledge bits pass two-stage synchronizers, and the address, write data
and read data are held stable while they are sampled on the other side. The
register bank drives the configuration (csr), the single-cycle commands
(ctl) and the table bus, keeps the event counters and raises the interrupt.
The C header sw/cht_regs.h contains every address, field and reset value of
this section.

3.1 APB transfers
-----------------

Addresses are 16-bit byte addresses of 32-bit registers. A transfer always
has at least one wait state, and PREADY is asserted for exactly one cycle at
its end. The access is applied in the core exactly once, when the core side
executes it, and its response is returned with PREADY. PSLVERR is asserted
with PREADY for the cases listed below, and a transfer with PSLVERR changes
no register and issues no command. A read with PSLVERR returns 0.

The following conditions complete a transfer with PSLVERR.

=====================================  ==========================================
Condition                              Applies to
=====================================  ==========================================
Core in reset or init_done low         every transfer
paddr[1:0] not zero                    every transfer
Address not in the map                 every transfer (see 3.2)
pstrb not 4'hF                         writes (partial writes are not supported)
Register is read-only                  writes
Field value not allowed                writes to PRESCALE, PORT_EDIT_MODE,
                                       TBL_SELECT (see 3.3)
Block not idle                         writes of COMMAND with TIME_LOAD set
Swap pending                           writes of COMMAND with SWAP set, reads
                                       and writes of the buffer thresholds,
                                       writes of TBL_COMMAND while TBL_SELECT
                                       holds a banked table (see 3.5)
=====================================  ==========================================

pprot is ignored. Reserved bits are written as don't care and read as 0.
Reads of a write-only register return 0 without error.

Without table waits, a transfer ends at most 6 pclk cycles plus 12 clk cycles
after its access phase starts. An access refused because a swap is pending
ends within the same bound and never waits for the swap. A transfer that touches the table window, and
a write of COMMAND with SWAP set, wait with PREADY low while a table operation
is in progress, until that operation is done (3.6). Transfers are served one at a time in order, so a register
written by one transfer is seen by the next read.

pclk may run at any frequency up to 100 MHz, the rate for which the timing
constraints are written. It may stop between transfers, after the cycle in
which PREADY is asserted and before the next setup phase. The core side
waits for pclk only while a transfer is open, so the core, its counters and
irq keep running on clk while pclk is stopped. pclk must run while rst_n is
low, because a core reset must last 4 pclk cycles (3.8).

3.2 Register map
----------------

The registers are listed in the following table. The port index p runs from
0 to CFG.ports - 1, the traffic class c from 0 to 7, and the drop reason r from
0 to 11. Addresses of ports at or above CFG.ports are not mapped. Types are RW
(read and write), RO (read only, writes give PSLVERR), WO (write only, reads
return 0) and W1C (write 1 to clear).

================  ==========================  ====  ==========================
Address           Name                        Type  Reset
================  ==========================  ====  ==========================
0x0000            ID                          RO    0x4354_4D01
0x0004            BUILD_PORTS                 RO    build value
0x0008            BUILD_LINE_RATE             RO    build value
0x000C            BUILD_STREAMS               RO    build value
0x0010            BUILD_METERS                RO    build value
0x0014            BUILD_DESCRIPTORS           RO    build value
0x0018            SCRATCH                     RW    0x0000_0000
0x0020            CONTROL                     RW    0x0000_0001
0x0024            PRESCALE                    RW    0x0000_0001
0x0028            TAG_ETHERTYPE               RW    0x0000_88B5
0x002C            MAX_FRAME                   RW    0x0000_05F2 (1522)
0x0030            COMMAND                     WO    0
0x0034            TIME_LOAD_VALUE             RW    0x0000_0000
0x0040            STATUS                      RO    live
0x0044            NOW                         RO    live
0x0048            CAPTURE_LOCAL               RO    live
0x004C            CAPTURE_SYNC_LOW            RO    live
0x0050            CAPTURE_SYNC_HIGH           RO    live
0x0054            CAPTURE_SYNC_VALID          RO    live
0x0058            FREE_COUNT                  RO    live
0x005C            HOLD_STATUS                 RO    live
0x0060            IRQ_STATUS                  W1C   0x0000_0000
0x0064            IRQ_ENABLE                  RW    0x0000_0000
0x0068            IRQ_DROP_SELECT             RW    0x0000_0FFE
0x0080            TBL_SELECT                  RW    0x0000_0000
0x0084            TBL_INDEX                   RW    0x0000_0000
0x0088 + 4k       TBL_DATA[k], k = 0 to 3     RW    0x0000_0000
0x0098            TBL_COMMAND                 WO    0
0x009C            TBL_STATUS                  RO    0x0000_0000
0x0100 + 4r       DROP_COUNT[r]               RW    0x0000_0000
0x0200 + 16p      FCS_ERROR_COUNT[p]          RW    0x0000_0000
0x0204 + 16p      READ_ERROR_COUNT[p]         RW    0x0000_0000
0x0208 + 16p      LENGTH_ERROR_COUNT[p]       RW    0x0000_0000
0x1000 + 32p      PORT_EDIT_MODE[p]           RW    0x0000_0000
0x1004 + 32p      PORT_PCP_TC_MAP[p]          RW    0x006D_2240
0x1008 + 32p      PORT_LC_TC_MAP[p]           RW    0x0000_0977
0x100C + 32p      PORT_TC_SHAPED[p]           RW    0x0000_00F0
0x1010 + 32p      PORT_BYTE_LIMIT[p]          RW    0x0000_00C0 (192)
0x1014 + 32p      PORT_TICKS_PER_BYTE[p]      RW    see 3.3.5
0x1018 + 32p      PORT_HOLDOVER[p]            RW    see 13.2
0x2000 + 4c       CLASS_MIN[c]                RW    0x0000_0008
0x2040 + 4p       PORT_MIN[p]                 RW    0x0000_0020
0x2080            ALPHA                       RW    0x0000_0000
0x2084            MARKED_ALPHA                RW    0xFFFF_FFFF
================  ==========================  ====  ==========================

Every other address, including DROP_COUNT[12] to DROP_COUNT[15] and the gaps
between the listed registers, is not mapped.

3.3 Register descriptions
-------------------------

3.3.1 Identification
~~~~~~~~~~~~~~~~~~~~

ID reads 0x4354_4D01. The build registers hold the sizes of the build, given
in the following table.

==================  ========  ======================  ===========  ===========
Register            Bits      Field                   Large build  Small build
==================  ========  ======================  ===========  ===========
BUILD_PORTS         [7:0]     ports                   16           8
BUILD_PORTS         [15:8]    latency classes         4            4
BUILD_PORTS         [23:16]   traffic classes         8            8
BUILD_LINE_RATE     [31:0]    line rate in Mb/s       10000        2500
BUILD_STREAMS       [31:0]    streams                 4096         1024
BUILD_METERS        [31:0]    meters                  1024         256
BUILD_DESCRIPTORS   [31:0]    descriptors             16384        4096
==================  ========  ======================  ===========  ===========

SCRATCH is a plain 32-bit register with no effect on the block.

3.3.2 Global configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~

The global configuration fields drive csr as listed below.

================  =======  ===================  ===============================
Register          Bits     csr field            Meaning
================  =======  ===================  ===============================
CONTROL           [0]      intake_enable        Descriptor intake enabled
PRESCALE          [15:0]   prescale             Core cycles per tick. Writing 0
                                                gives PSLVERR.
TAG_ETHERTYPE     [15:0]   tag_ethertype        EtherType of the delay tag
MAX_FRAME         [13:0]   max_frame            Largest frame in bytes,
                                                including FCS
================  =======  ===================  ===============================

While intake_enable is 0, desc_ready is held low and no descriptor is
accepted. Descriptors accepted earlier pass through the block normally. The
stream filter registers the bit once, so desc_ready follows a write one clk
cycle after the core applies it. The core applies a write before it
acknowledges it, so the change reaches desc_ready at most one clk cycle after
the APB write completes.

The reset EtherType 0x88B5 is the IEEE 802 local experimental EtherType 1,
which a network must replace with its own assigned value.

3.3.3 Commands
~~~~~~~~~~~~~~

A write of COMMAND issues each command whose bit is set, all in the same core
cycle, as a one-cycle pulse on ctl. The bits are given in the following table.

=====  ===========  ==========================================================
Bit    Name         Action
=====  ===========  ==========================================================
0      TIME_LOAD    ctl.time_load, with ctl.time_value = TIME_LOAD_VALUE
1      CAPTURE      ctl.capture, snapshot of local and synchronized time
2      SWAP         ctl.swap, active_bank is inverted (3.5)
=====  ===========  ==========================================================

A write with TIME_LOAD set is accepted only while the block is idle, which
means that CONTROL.intake_enable is 0 and no descriptor is inside the block.
A descriptor is inside from the cycle in which it is accepted until its read
request or its discard is transferred (section 1.6). A discard held while
``discard_ready`` is low therefore keeps the block busy, just as it is not
yet counted in DROP_COUNT (3.4). FREE_COUNT reads BUILD_DESCRIPTORS while the
block is idle. A write with SWAP set is accepted only while no swap is
pending (STATUS.swap_pending is 0). Otherwise the whole write gives PSLVERR
and no command is issued. ctl.time_value always carries TIME_LOAD_VALUE.

3.3.4 Status
~~~~~~~~~~~~

The status registers read live core values at the time the transfer is
executed, as listed below.

===================  =======  ===============================================
Register             Bits     Value
===================  =======  ===============================================
STATUS               [0]      init_done (reads 1, see 3.8)
STATUS               [1]      swap_pending (3.5)
STATUS               [2]      active_bank
STATUS               [3]      idle, as defined in 3.3.3
NOW                  [31:0]   local time in ticks
CAPTURE_LOCAL        [31:0]   local time at the last capture
CAPTURE_SYNC_LOW     [31:0]   synchronized time at the last capture, low word
CAPTURE_SYNC_HIGH    [31:0]   synchronized time at the last capture, high word
CAPTURE_SYNC_VALID   [0]      synchronized time was valid at the capture
FREE_COUNT           [14:0]   free descriptors
HOLD_STATUS          [P-1:0]  bit p is hold_request[p] (13.5)
===================  =======  ===============================================

The capture values are held by the time base between captures, so the two
words of the synchronized time always belong to one snapshot.

3.3.5 Port configuration
~~~~~~~~~~~~~~~~~~~~~~~~

Each port p has the registers given in the following table, which drive
csr.port[p].

======================  =======  ================  ==========================
Register                Bits     csr field         Meaning
======================  =======  ================  ==========================
PORT_EDIT_MODE          [1:0]    edit_mode         0 transparent, 1 insert,
                                                   2 strip. Writing 3 gives
                                                   PSLVERR. Read for each
                                                   frame at its selection
                                                   (10.2)
PORT_PCP_TC_MAP         [23:0]   pcp_tc_map        Class of PCP n at
                                                   bits 3n+2 to 3n
PORT_LC_TC_MAP          [11:0]   lc_tc_map         Class of latency class l
                                                   at bits 3l+2 to 3l
PORT_TC_SHAPED          [7:0]    tc_shaped         Bit c set: class c takes
                                                   released frames
PORT_BYTE_LIMIT         [15:0]   byte_limit        Dequeued bytes of a
                                                   channel not yet accepted
                                                   by the MAC (10.4, 13.4)
PORT_TICKS_PER_BYTE     [23:0]   ticks_per_byte    Unsigned Q8.16
PORT_HOLDOVER           [15:0]   holdover          Nanoseconds (13.4)
======================  =======  ================  ==========================

The reset maps send PCP 0 and 1 to class 0, PCP 2 and 3 to class 1, PCP 4
and 5 to class 2 and PCP 6 and 7 to class 3, and latency class l to traffic
class 7 - l. Classes 4 to 7 are shaped at reset. The reset ticks_per_byte is
the line rate at one tick per 480 MHz cycle, rounded to the nearest Q8.16
value. It is 0x00_624E (0.384) in the large build and 0x01_8937 (1.536) in
the small build. No unit of this release reads ticks_per_byte. The register
keeps its written value, or its reset value, for software.

A shaped frame keeps the traffic class that lc_tc_map gave it in the stream
filter (4.2). PORT_LC_TC_MAP must therefore change the class of a latency
class only while no frame of that latency class waits at the port.
Otherwise one shaper queue releases into two transmission queues, and the
order of its read requests is not kept. The block does not check this
rule.

3.3.6 Buffer thresholds
~~~~~~~~~~~~~~~~~~~~~~~

The buffer thresholds are double banked. APB writes and reads the shadow bank,
csr.buffer[!active_bank], as listed below. While a swap is pending every read
and write of these registers gives PSLVERR (3.5).

==============  =========================  ======================  ==========
Register        Bits                       csr field               Reset
==============  =========================  ======================  ==========
CLASS_MIN[c]    [14:0]                     class_min[c]            8
PORT_MIN[p]     [14:0]                     port_min[p]             32
ALPHA           [4c+3:4c] for class c      alpha[c]                0
MARKED_ALPHA    [4c+3:4c] for class c      marked_alpha[c]         4'hF
==============  =========================  ======================  ==========

Both banks take the reset values. The alphas are signed base-2 logarithms,
so the reset gives each class a factor of 1 and marked frames a factor of
1/2. The minimums are in descriptors. The sums of all minimums are 1,536 of
16,384 descriptors in the large build and 768 of 4,096 in the small build,
which leaves the rest of the buffer to the dynamic thresholds. How the queue
manager applies these values is specified in its own section.

3.4 Counters and interrupts
---------------------------

Every counter is a 32-bit register that wraps from 0xFFFF_FFFF to 0. The
counters count the core events listed below. A port has an editor on each of
its two channels (section 13), and the error counters of the port count the
events of both, so they can step by 2 in one core cycle. DROP_COUNT counts at
most one event per core cycle.

======================  ======================================================
Counter                 Events
======================  ======================================================
DROP_COUNT[r]           Discard with reason r on the block's discard port
FCS_ERROR_COUNT[p]      status.fcs_error[ch][p] of channels 0 and 1
READ_ERROR_COUNT[p]     status.read_error[ch][p] of channels 0 and 1
LENGTH_ERROR_COUNT[p]   status.length_error[ch][p] of channels 0 and 1
======================  ======================================================

A write loads the counter with the written value. The events of the same
core cycle as the write are added to the written value, so no event is lost. An
event becomes visible to reads at most 2 core cycles after it occurs, and a
drop reason from 12 to 15 is not counted. A discard occurs, for DROP_COUNT
and for the DROP flag below, in the cycle of its handshake on the discard
port, so a discard held while ``discard_ready`` is low is not yet counted.

IRQ_STATUS holds sticky event flags, which are listed in the following table.
A flag is set by its event and cleared by writing 1 to its bit. When an event
and a clear meet in one core cycle, the flag stays set. irq is a level,
synchronous to clk, equal to the OR of IRQ_STATUS AND IRQ_ENABLE, and it
follows a change of either register within 2 core cycles.

=====  ============  =========================================================
Bit    Name          Set by
=====  ============  =========================================================
0      DROP          a discard whose reason r has bit r of IRQ_DROP_SELECT set
1      FCS_ERROR     status.fcs_error of any port and channel
2      READ_ERROR    status.read_error of any port and channel
3      LENGTH_ERROR  status.length_error of any port and channel
4      SWAP_DONE     the end of a pending swap (3.5)
5      TABLE_DONE    the end of a table operation (3.6)
=====  ============  =========================================================

IRQ_ENABLE bit b enables IRQ_STATUS bit b, for b from 0 to 5. Bits 31 to 6
of both registers are reserved and read as 0. IRQ_DROP_SELECT has one bit
per drop reason, bits 11 to 0. Its reset value selects every reason except
DROP_NONE.

3.5 Shadow banks
----------------

Every banked table and the buffer thresholds hold two banks. The core uses
the active bank (csr.active_bank) and APB reads and writes the other, shadow
bank. The banked configuration is listed in the following table.

=============================  ====================  =========================
Configuration                  Owner                 APB access
=============================  ====================  =========================
Stream table                   stream filter         table 0
Regulator configuration        regulator             table 1
Meter and admit tables         meter engine          table 2
Gate control lists             transmission select   table 4
Damper deltas and link delays  regulator (damper)    table 6
Shaper parameters              transmission select   table 7
Buffer thresholds              queue manager         CLASS_MIN, PORT_MIN,
                                                     ALPHA, MARKED_ALPHA
=============================  ====================  =========================

A descriptor takes the value of active_bank in the cycle in which it is
accepted, and every table it reads between the stream filter and buffer
admission comes from that bank. Head checks use the bank that is active when
they run, and a port's gate control list changes bank only at the start of a
gate cycle.

3.5.1 Two-phase swap
~~~~~~~~~~~~~~~~~~~~

A write of COMMAND with SWAP set inverts active_bank in the core cycle in
which ctl.swap is asserted, and every table flips in that cycle. A descriptor
accepted in that cycle or later takes the new bank. In the same cycle
STATUS.swap_pending is set, because descriptors accepted earlier and gate
cycles started earlier still read the old bank, which is now the shadow bank.

While swap_pending is 1 the shadow bank cannot be reached from APB. The
following accesses complete with PSLVERR and change nothing:

* a write of TBL_COMMAND (read or write command) while TBL_SELECT holds a
  banked table (0, 1, 2, 4, 6 or 7),
* a read or write of CLASS_MIN, PORT_MIN, ALPHA or MARKED_ALPHA,
* a write of COMMAND with SWAP set (the other bits of that write are not
  applied either).

Writes of TBL_SELECT, TBL_INDEX and TBL_DATA and table operations on tables
without banks are served as usual. Software polls STATUS or waits for
IRQ_STATUS.SWAP_DONE, then writes its changes into the shadow bank, which
still holds the contents that were active before the swap.

swap_pending is cleared once both of the following conditions have been met
since the swap:

* Every descriptor accepted before the swap has been discarded by the
  stream filter, the meter engine or the regulator, or has been decided by
  buffer admission (admitted or refused).
* Every port has reported a gate cycle on the new list (``gate_bank[p]``
  equal to active_bank for every port p).

The block tracks the first condition at the boundaries of its pipeline
stages (stream filter, meter engine, regulator, buffer admission). It counts
the records held by each stage and watches the bank of every record that
leaves a stage. The pulses it counts are listed in the following table.

========================================  ====================================
Pulse                                     Meaning
========================================  ====================================
Descriptor handshake                      A record enters the filter
Enqueue output handshake of a stage       A record leaves the stage and enters
                                          the next one, with its bank
Discard of filter, meter or regulator     A record leaves the stage, bank not
                                          known
Admission event (``admit_valid``)         A record is decided, with its bank
========================================  ====================================

A stage is clear of the old bank when a record of the new bank has left it
or a later stage, because every stage keeps the order of its records, or
when the stage holds no record while every earlier stage is clear. A
discarded record never reads a table after its discard decision, so a
discard that waits for its handshake does not hold the swap once a record
of the new bank has passed the stage. The clearing can therefore come
somewhat later than the last old descriptor, and the following bounds hold
for the first condition. swap_pending
never clears while a descriptor accepted before the swap can still read a
banked table. Once the gate condition holds, swap_pending clears at most 6
core cycles after either of these events:

* the block holds no descriptor between intake and buffer admission,
* a descriptor accepted after the swap is decided by buffer admission.

While every descriptor is discarded before buffer admission and new
descriptors keep arriving without a gap, swap_pending can stay set until the
first gap in the traffic.

IRQ_STATUS.SWAP_DONE is set in the cycle in which swap_pending clears, not
at the flip of active_bank. A swap therefore always sets SWAP_DONE once, and
at least 2 core cycles after the flip.

A table operation issued before the swap keeps the bank it was issued with
(3.7). Frames that are already queued keep the eligibility time they were
given, and they are not checked again against a new maximum residence time.

The bucket empty time of each regulator and the group eligibility time of
each shaper queue are not banked, so they carry over a swap. The first frame
of the new bank on a regulator computes SET and BFT (section 6.3) from the
bucket empty time left by the old bank, so the credit built up under the old
rate is valued at the new rate and capped at the new burst. A frame of the
new bank takes an eligibility time no earlier than that of the old-bank
frames ahead of it in its shaper queue. After a swap that lowers a delta,
such a frame can therefore wait up to the old delta less the new delta
beyond its own delta.

``gate_bank`` comes from transmission selection (section 10.7). A port
that runs no list follows the active bank one cycle later, so only ports with
a running list can hold the swap.

3.6 Table window
----------------

Tables are read and written through a window of one entry. TBL_SELECT
bits [3:0] hold the table number, TBL_INDEX bits [15:0] the entry index and
TBL_DATA[0] to TBL_DATA[3] the 128-bit entry, with TBL_DATA[k] holding bits
32k+31 to 32k. A write of TBL_COMMAND starts the operation, as a write of the
entry when bit 0 is 1 and as a read when bit 0 is 0.

The operation is placed on the table bus with table_id = TBL_SELECT, index =
TBL_INDEX, wdata = TBL_DATA and bank = the shadow bank at the time of the
command (tables without banks ignore it). The request is held until
tbl_rsp.done. A read then loads tbl_rsp.rdata into TBL_DATA. TBL_STATUS bit 0
(busy) is 1 from the command until done, and TABLE_DONE is set at done.

The TBL_COMMAND write itself completes at once. Any later transfer to
TBL_SELECT, TBL_INDEX, TBL_DATA or TBL_COMMAND, and any write of COMMAND with
SWAP set, waits with PREADY low until the operation is done and is then
executed, so a read of TBL_DATA after a read command returns the entry, and
a table write always lands in the bank that was the shadow bank at its
command. TBL_STATUS and every other register stay
accessible during the operation. The owner of each table answers within 512
core cycles, which bounds the extra wait of one window transfer to 512 core
cycles.

Only the tables present in the build can be selected. Writing another table
number to TBL_SELECT gives PSLVERR and leaves TBL_SELECT unchanged. The table
numbers and their owners are listed below. A build contains a table when its
owner is present (1.2).

=====  ==============  ========================  =============================
Table  Name            Owner                     Access
=====  ==============  ========================  =============================
0      TBL_STREAM      stream filter             read and write, banked
1      TBL_REGULATOR   regulator stage (6.8)     read and write, banked
2      TBL_METER_CFG   meter engine              read and write, banked, four
                                                 indexes per meter (5.7)
3      TBL_METER_RING  meter engine              read only, 32 indexes per
                                                 meter (5.8)
4      TBL_GATE        transmission select       read and write, banked
5      TBL_OCCUPANCY   queue manager             read only (a write is
                                                 answered and changes nothing)
6      TBL_DAMPER      regulator stage (6.8)     read and write, banked
7      TBL_SHAPER      transmission select       read and write, banked
8      TBL_STAT_ADMIT  statistics                read and write (section 12)
9      TBL_STAT_SQ     statistics                read and write (section 12)
10     TBL_STAT_TQ     statistics                read and write (section 12)
11     TBL_REG_STATE   regulator stage (6.8)     read only (a write is
                                                 answered and changes nothing)
=====  ==============  ========================  =============================

The entries of the tables other than the stream table are specified in the
sections of their owners.

The stream table entry (cht_stream_entry_t) is placed as follows. Bits 127 to 62 are reserved.
Software writes them as 0, and the stream table returns them as 0.

=================  ===========  ===================  =======================
Field              Entry bits   Window word, bits    Width
=================  ===========  ===================  =======================
share              [14:0]       TBL_DATA[0] [14:0]   15
damp               [15]         TBL_DATA[0] [15]     1
latency_class      [17:16]      TBL_DATA[0] [17:16]  2
shaped             [18]         TBL_DATA[0] [18]     1
regulator          [30:19]      TBL_DATA[0] [30:19]  12
regulator_valid    [31]         TBL_DATA[0] [31]     1
meter              [41:32]      TBL_DATA[1] [9:0]    10
meter_valid        [42]         TBL_DATA[1] [10]     1
max_sdu            [56:43]      TBL_DATA[1] [24:11]  14
pcp                [59:57]      TBL_DATA[1] [27:25]  3
pcp_check          [60]         TBL_DATA[1] [28]     1
enable             [61]         TBL_DATA[1] [29]     1
=================  ===========  ===================  =======================

3.7 Request order in the core
-----------------------------

Only one APB transfer is executed at a time, so two transfers never meet on
one register. A transfer and a core event can meet on a register in one core
cycle, with the outcomes given below.

=========================================  ==================================
Meeting                                    Outcome
=========================================  ==================================
Counter write and counter events           written value + number of
                                           events (1 or 2)
IRQ_STATUS clear and event of that flag    flag stays set
Swap during a table operation              the COMMAND write waits until
                                           the operation is done (3.6)
Banked table command while swap pending    PSLVERR, no table request
Swap pending clears and a waiting access   swap_pending is sampled in the
                                           cycle in which the access is
                                           executed
Table done and a waiting window transfer   the transfer is executed after
                                           TBL_DATA has been loaded
=========================================  ==================================

The idle condition of a time load is sampled in the core cycle in which the
write is executed.

3.8 Resets and initialization
-----------------------------

The two resets are independent. presetn resets only the APB side and rst_n
resets only the core side, including the whole configuration. presetn must
stay low for at least 4 clk cycles and rst_n for at least 4 pclk cycles.

A core reset (rst_n low) returns every register to its reset value, clears
the counters, IRQ_STATUS, the table window and its busy bit, sets active_bank
to 0, clears swap_pending and drops any table request and irq. A transfer in progress when rst_n
falls completes with PSLVERR, or with its normal response if the core had
already executed it. A transfer that was waiting when the reset started is
never executed after it. Every transfer that ends while rst_n is low or
before init_done rises completes with PSLVERR and changes nothing, including
one whose access phase starts in the first pclk cycle after rst_n rises. A
transfer whose access phase starts after init_done has been high for 4 pclk
cycles is executed normally, and a transfer in between can have either
outcome.

An APB reset (presetn low) aborts the transfer in progress and deasserts
PREADY and PSLVERR. The core and its configuration keep running. An aborted
write is either applied in full or not at all, and an aborted table command
either runs to completion or is not issued. A transfer whose access phase
starts in the first pclk cycle after presetn rises is executed normally. It
may wait up to one pending table operation longer than usual.

Because init_done must be high before any transfer is executed, STATUS bit 0
always reads 1.

4. Stream filter
================

The stream filter (cht_stream_filter) is the first stage of the descriptor
pipeline. It takes each descriptor through a two-entry intake buffer, looks
up its stream in the stream table, checks it and resolves its traffic class.
A descriptor that passes every check leaves as an enqueue record for the
queue manager. A descriptor that fails a check leaves on the discard port
with the reason of the first failed check. Every accepted descriptor leaves
exactly once, on one of the two outputs.

4.1 Stream table
----------------

The stream table has CFG.streams entries in each of two banks (4,096 in the
large build and 1,024 in the small build). Each bank is a single-port RAM.
The entry (cht_stream_entry_t, 62 bits) contains the fields listed in the
following table. Their placement in the table window is given in section 3.6.

================  =====  ======================================================
Field             Bits   Meaning
================  =====  ======================================================
enable            1      The stream is enabled
pcp_check         1      The received priority must equal pcp
pcp               3      Expected priority
max_sdu           14     Largest frame length in bytes, including the FCS
meter_valid       1      The stream has a profile meter
meter             10     Meter number
regulator_valid   1      The stream has a token-bucket regulator
regulator         12     Regulator number
shaped            1      The stream takes the shaped route
latency_class     2      Latency class of a shaped stream
damp              1      The stream is damped
share             15     Largest number of descriptors the stream may hold
================  =====  ======================================================

The bank is the value of ``csr.active_bank`` in the cycle in which the
descriptor is accepted (``desc_valid`` and ``desc_ready`` high). It is carried
in the enqueue record, so every later table lookup of the descriptor uses the
same bank. A swap therefore never splits one descriptor across two banks.

4.2 Checks
----------

The checks are applied in the order of the following table, and the first
one that fails gives the discard reason. The port registers named in the
table are those of the descriptor's egress port, csr.port[egress_port].
``entry`` is the stream table entry of the descriptor's stream in its bank.

=====  ================  ======================================================
Order  Reason            The descriptor fails when
=====  ================  ======================================================
1      malformed (1)     ingress_port or egress_port is CFG.ports or more,
                         or length is below 64, or length is above
                         MAX_FRAME, or edit_mode is insert, tag_present is 0
                         and length + 8 is above MAX_FRAME
2      stream (2)        stream_valid is 1 and either stream is CFG.streams
                         or more or entry.enable is 0
3      priority (3)      stream_valid is 1, entry.pcp_check is 1 and pcp
                         differs from entry.pcp
4      oversize (4)      stream_valid is 1 and length is above entry.max_sdu
5      class map (5)     bit TC of tc_shaped differs from the route bit S
=====  ================  ======================================================

The route bit S is 1 when stream_valid and entry.shaped are both 1, which
selects the shaped route. The traffic class TC of a shaped frame is field
entry.latency_class of lc_tc_map. The traffic class of an unshaped frame is
field pcp of pcp_tc_map. A class marked in tc_shaped takes released frames
only and every other class takes unshaped frames only, so a frame whose class
has the other kind is dropped with reason class map.

A descriptor with stream_valid = 0 is unshaped best-effort traffic. It has no
stream entry, no meter, no regulator and a share of 0, which means that no
share check is made for it. It can fail checks 1 and 5 only.

4.3 Enqueue record
------------------

A descriptor that passes every check leaves on the enqueue port. The fields
of the enqueue record (cht_enq_t) are set as listed in the following table.
Fields that come from the stream entry are 0 when stream_valid is 0.

================  ===========================================================
Field             Value
================  ===========================================================
desc              The descriptor, unchanged
bank              The bank of 4.1
shaped            S of 4.2
latency_class     entry.latency_class when S is 1, otherwise 0
traffic_class     TC of 4.2
meter_valid       entry.meter_valid
meter             entry.meter when entry.meter_valid is 1, otherwise 0
hold              0
regulator_valid   entry.regulator_valid
regulator         entry.regulator when entry.regulator_valid is 1,
                  otherwise 0
damp              entry.damp
share             entry.share
marked            0
eligibility       desc.proc_time (t5)
deadline          desc.proc_time (t5)
================  ===========================================================

The meter engine (section 5) sets marked, hold and deadline of metered
records, and the regulator stage of section 6 replaces the eligibility time
of every shaped frame. The
discard record (cht_discard_t) carries desc.handle, desc.stream_valid and
desc.stream unchanged, and the reason of 4.2.

4.4 Timing and order
--------------------

The filter accepts one descriptor in every two cycles without limit while
both outputs are ready in every cycle. A descriptor accepted in cycle h
presents its result in cycle h + 4 or h + 5 when no descriptor is ahead of it
and both outputs are ready, and never before cycle h + 4.

Each output presents its results in the order in which the descriptors were
accepted. The order between the two outputs is free. Each output is placed
behind a queue of four results. A descriptor enters the lookup only when both
queues have room for it and for every descriptor ahead of it, so a stalled
output holds back the other one once four results are waiting. The intake
buffer then fills, and ``desc_ready`` falls.

MAX_FRAME and the port registers are sampled once for each descriptor, in
one cycle after its acceptance and before its result is presented. A change
of these registers while a descriptor of the affected port is in the filter
may or may not apply to it.

4.5 Table access
----------------

The APB table window reaches the stream table through the table bus. The
filter answers requests with table_id = TBL_STREAM and leaves ``tbl_rsp`` at 0
for every other table. The request selects the bank with ``bank``, the entry
with ``index`` and carries the packed entry in ``wdata[61:0]``.

The cycles of the filter alternate between lookup cycles and table cycles,
starting with a lookup cycle in cycle 0 of 4.6. Descriptor lookups read a bank in
lookup cycles only, and the table bus reads or writes a bank in table cycles
only, so the two never meet on a RAM. The filter takes a valid table request
in the first table cycle in which no earlier request is in progress and
initialization has ended. It asserts ``tbl_rsp.done`` for one cycle, 3 cycles
after it took the request, which is 3 or 4 cycles after ``tbl_req.valid``
rose. A read returns the entry in ``rdata[61:0]`` with the upper bits 0, and a
write returns ``rdata`` = 0. ``rdata`` is 0 in every cycle without done. A
request that is still valid in the cycle after done is taken as a new
request.

A write to an index of CFG.streams or more is ignored and a read of such an
index returns 0, and both are answered as usual.

A write takes effect in the table cycle in which it is taken, and a lookup
sees every write taken in an earlier cycle. A write answered before a
descriptor is accepted is seen by that descriptor. A write whose request
rises after the descriptor's result has been presented is not. For a write
in between, the outcome is free. Software avoids the case by writing only the
shadow bank.

4.6 Reset and initialization
----------------------------

While ``rst_n`` is low, ``desc_ready``, ``enq_valid``, ``discard_valid`` and
``tbl_rsp.done`` are low. After ``rst_n`` rises the filter writes 0 to every
entry of both banks, one index of both banks per cycle. Counting the first
cycle with ``rst_n`` high as cycle 0, index k is written in cycle k and
``init_done`` rises in cycle CFG.streams. Every stream is therefore disabled until software writes its entry.
``desc_ready`` is high in a cycle only when ``init_done`` is high in that
cycle and the ``enable`` input (the block's init_done) was high in the cycle
before, because the filter registers ``enable``. Table requests wait until
``init_done``.

5. Profile meter engine
=======================

The profile meter engine (cht_meter) sits between the stream filter and the
queue manager. It checks every enqueue record whose stream has a meter
against that meter's recent traffic and passes, marks or discards it. It
also answers the head checks of the calendar for meters in hold mode.

Each meter keeps a history ring of 32 cumulative sums and a state word. The
rings and state words are split into two lanes by the low bit of the meter
number, and each lane keeps its meters in its own RAMs, one row per meter.
A lane performs one operation per 2-cycle slot, which reads the meter's row,
brings the whole ring current and writes it back. The two lanes
share one pipeline and take turns in issuing. An operation is an enqueue
check, a head check, a sweeper visit, a table read of a ring or a load of a
running sum.

5.1 Ports
---------

The ports are listed in the following table. All ports are synchronous to
``clk``. The trace type is defined in ``cht_meter_pkg``.

=================  ====  ====================  ==========================================
Port               Dir   Type                  Function
=================  ====  ====================  ==========================================
clk                in    1                     Core clock
rst_n              in    1                     Core reset, active low, asynchronous
csr                in    cht_csr_t             Registers, only ``active_bank`` is used
now                in    time_t                Local time
time_loaded        in    1                     Local time was loaded (2.4)
init_done          out   1                     State RAMs cleared after reset
in_valid           in    1                     Enqueue record from the filter, valid/ready
in_ready           out   1                     Enqueue record accepted
in                 in    enq_t                 Enqueue record
out_valid          out   1                     Enqueue record to the next stage, valid/ready
out_ready          in    1                     Enqueue record accepted
out                out   enq_t                 Enqueue record with marked, hold and deadline
discard_valid      out   1                     Meter drop, valid/ready
discard_ready      in    1                     Meter drop accepted
discard            out   discard_t             Handle, stream and reason DROP_METER
check_req_valid    in    1                     Head check from the calendar, valid/ready
check_req_ready    out   1                     Head check accepted
check_req          in    cht_head_check_req_t  Slot, meter, length and key
check_rsp_valid    out   1                     Head check answer, one cycle, no ready
check_rsp          out   cht_head_check_rsp_t  Slot, pass, mark and next key
tbl_req            in    cht_tbl_req_t         Table request (3.6)
tbl_rsp            out   cht_tbl_rsp_t         Table response, 0 for other tables
trace_valid        out   1                     One cycle per check or sweeper visit
trace              out   cht_meter_trace_t     Check record for verification (5.14)
=================  ====  ====================  ==========================================

5.2 History ring and state
--------------------------

Each meter has a ring of 32 entries E[0] to E[31] and a state word with the
running sum S, the last granule G, the granule exponent kS with which G was
written and the time-load count TS at that write. Sums are 44 bits wide (SUM_W) and wrap at 2^44. They count bytes
(the frame length including the FCS) or frames, as the meter's mode selects.
The contribution c of a frame is its length in byte mode and 1 in frame mode.

A granule lasts 2^k ticks, with k programmed per meter from 0 to 25. The
granule number of a time t is g = t >> k, so granule numbers have 32 - k bits
and wrap with local time. Entry E[n mod 32] holds the value of S at the end of
granule n.

5.3 Check arithmetic
--------------------

The check time t of an enqueue check is the processing timestamp of the
descriptor (``desc.proc_time``, t5). The check time of a head check is
``check_req.key``, which the calendar sets as section 5.5 describes. Neither
depends on when the check runs in the meter pipeline, so a reference model
predicts every result from the order of the checks and their check times.

A check first finds its evaluation granule e and the number L of granules
that have passed since G. Let g = t >> k and let d be (g - G) modulo
2^(32 - k), read as a two's complement number of 32 - k bits. The cases are
listed in the following table, and the first one that applies is taken.

=====================  =====  ======  ===================================
Case                   e      L       Meaning
=====================  =====  ======  ===================================
kS != k or TS != T     g      32      The meter restarts, every entry is S
d <= 0                 G      0       A check dated at or before G is
                                      evaluated at G
0 < d < 32             g      d       Granules G to g - 1 have passed
d >= 32                g      32      The whole ring has passed
=====================  =====  ======  ===================================

The ring is then brought current. Entry j reads as S when
(e - 1 - j) mod 32 is less than L, because nothing was admitted in granules G
to e - 1, and as the stored E[j] otherwise. The value at offset i of the
ring, R(i), is S for i = 0 and the current entry j = (e - i) mod 32 for i from
1 to 32, which is the sum at the end of granule e - i.

Each meter has four windows. Window w has a near offset a and a far offset b
from 0 to 32 (a 6-bit value above 32 reads as 32). A jumping window instead
takes a = 0 and b = (e mod 2^j) + 1, where the period is 2^j granules and j is
0 to 5 (a larger value reads as 5), so its count covers the granules since the
start of the current period. The count of the window is

   count(w) = (R(a) - R(b)) mod 2^44

which is the traffic admitted in granules e - b + 1 to e - a when a < b. Bit
w of a 4-bit index is 1 when window w is enabled and count(w) + c is greater
than its 44-bit threshold, with the sum formed without wrap. A disabled
window gives 0. The index selects one of the 16 entries of the meter's admit
table, and the entry gives the verdict (0 pass, 1 mark, 2 or 3 drop).

T counts the time loads (``time_loaded`` pulses) modulo 4. An operation
issued in the cycle in which ``time_loaded`` is high, or later, takes the new
count. A time load therefore restarts every meter, because its G was formed
from the old local time.

Every check, whatever its verdict, writes the current entries back and sets
G to e, kS to k and TS to T. A pass or mark then adds c to S modulo 2^44. A drop adds
nothing. Because e is never less than G, a check never lowers G, and a check
dated before G is counted in granule G. Writing back changes no count of any
later check dated at or after e.

The three classic schemes are programs of the admit table. A leaky bucket of
depth d over 2^m granules (m at most 5) uses one window with a = 0,
b = 2^m and threshold d, and drops on index 1. A jumping window uses one
jumping window. The multi-window shift-register scheme uses up to four
windows of different lengths and drops when any of them is exceeded.

5.4 Range of the sums
---------------------

A window spans at most 32 granules, and k must satisfy
2^(k + 5) x PRESCALE <= 2^30, so a window spans at most 2^30 core cycles. At
most one descriptor enters per 2-cycle slot and its length is below 2^14
bytes, so fewer than 2^13 bytes are charged per core cycle and fewer than
2^43 per window. The 44-bit difference R(a) - R(b) therefore never wraps
inside a window, even when replicated descriptors of several streams are
charged to one meter at the full descriptor rate.

5.5 Hold mode and head checks
-----------------------------

A meter in hold mode is not checked at enqueue and its state is not
touched. Its records leave with ``hold`` = 1, which the queue manager places
in the check flag of the head record, and with ``deadline`` = t5 + the
meter's hold limit (modulo 2^32). The hold limit must be less than 2^30
ticks. The hold flag and the hold limit are read with the rest of the
meter's configuration, from the bank carried in the record (section 5.7).

When the calendar selects such a head, it sends a head check (section 9.6).
The check time t is the later of the head's key and local time in the cycle
in which the calendar routes the check, compared modulo 2^32. A key that
lags local time is therefore checked in the current granule, and a key that
the look-ahead has made due ahead of local time is checked at the key. The
engine evaluates the check as in 5.3 with the configuration of the bank
active when the check is issued, and answers it exactly once with
``check_rsp_valid`` high for one cycle. The answers are listed in the
following table.

=======  ====  ====  ==============================================================
Verdict  pass  mark  Effect
=======  ====  ====  ==============================================================
pass     1     0     The head passes, c is added to S
mark     1     1     The head passes and is marked, c is added to S
drop     0     0     The head is held, next_key = ((e + 1) << k) mod 2^32, the start
                     of the granule after e
=======  ====  ====  ==============================================================

A held head is never popped with drop = 0 before a check passes, so no later
frame of its shaper queue can pass it. The calendar checks it at its key and
then at each next_key, every time at the later of that key and local time,
until a check passes. Because e is never before the granule of t and the
next check is dated at or after next_key, every check of a head falls in a
later granule than the check before it.

Let D be the deadline of the head. A head whose key or local time has
reached D can only be released at or after D, so the calendar discards it
instead, as follows. At the pop port local time is seen one cycle late.

* A routing in which local time or the key has reached D pops the head with
  drop = 1 and sends no check. A key is due at most 64 cycles ahead of local
  time, so no head is discarded before A(D) (section 5.5.1).
* A head that passed is popped with drop = 0 only if local time has not
  reached D in the cycle before the one in which the queue manager accepts
  the pop (section 9.4). Otherwise it is popped with drop = 1. The pass
  has already added c to S, and c stays in S because the engine is not
  told of the discard. S thus follows from the checks and their verdicts
  alone and never from the cycle of an expiry.
* A hold answer with a next_key beyond the look-ahead leaves the head
  waiting until the calendar flags that key due. A head whose last check
  before D is answered with a hold is therefore discarded up to one granule
  after D, within the bound of section 5.5.1.

Every check of a held head is dated before D, and every released held head
has a key before D and a pop accepted no later than the first cycle in
which local time reached D. Seen from the pop port, drop follows the
deadline rule of section 9.4. A time load makes local time jump, and this
rule then holds only for heads that become the head of their queue after
the load.

A reference model predicts the checks of a held head as follows. Let K1 be
its key when it becomes the head and K(i+1) the next_key of the i-th hold
answer. The i-th check time is ti = later(Ki, ni), where ni is local time in
a cycle from c + 2 to p - 1. Here c is the cycle in which the update or the
hold answer that set Ki was presented to the calendar, and p is the cycle in
which the i-th check request is first presented. ti is seen on the check
request as ``check_req.key``. When Ki is not before ``now`` in cycle p - 1,
ti equals Ki. Otherwise ti is Ki or any value of ``now`` in that window
that is later than Ki, and the model must accept every one of them. Given
the check times seen, the meter's verdicts, next_key values and sums follow
exactly from 5.3. The outcome of a head then depends on cycle timing only
through the ti of a lagging key and through the acceptance cycle of a pop,
which decides between release and discard by the rule above.

Granules of every size that the registers accept can be used with hold
mode. With a granule shorter than the check round trip (about 20 cycles
when the lane has no enqueue checks, at most 64) successive checks of a head
skip granules, because each one is dated at local time. Every check time
lies between ``now`` and ``lookahead`` of its routing cycle, so head checks
meet the first rule of 5.13 whatever the keys.

Hold mode must only be used for a stream that is alone in its shaper queue
(egress port, ingress port and latency class). The block does not check
this rule. To police a stream that shares its queue, the meter is used
without hold mode.

A head check is evaluated whether or not its meter is still in hold mode.

5.5.1 Delay of queue-mates
~~~~~~~~~~~~~~~~~~~~~~~~~~

When the rule is broken, held heads delay the frames behind them. Let X1 to
Xm be frames of one shaper queue in queue order, X1 the head and Xm = F a
frame with check = 0, and let each Xj between them be a held head or a frame
with check = 0. The quantities of the bound are listed in the following
table.

======  ====================================================================
Symbol  Meaning
======  ====================================================================
A(t)    First cycle in which ``lookahead`` has reached time t
N(t)    First cycle in which ``now`` has reached time t, equal to A(t) + 64
Yj      Cycle in which the calendar update that makes Xj the head is
        presented
nj      Number of head checks of Xj, 0 for a frame with check = 0
Kj      Slot key of Xj in its last routing: its eligibility when its
        check flag is 0, the key whose check passed, or the key with which
        it was discarded
D(j)    Deadline of Xj when Xj is a held head
======  ====================================================================

The keys of a held head are its eligibility and the next_key of each hold
answer. A reference model takes the check times from the check requests
(5.5) and replays the meter, which gives nj and Kj. Every check of Xj is
dated before D(j) and in a later granule than the one before, so nj is at
most (g(D(j) - 1) - g(t1)) mod 2^(32 - k) + 1, where t1 is the time of its
first check and g(t) = t >> k. The first check is dated no earlier than
local time when Xj becomes the head, so a head that reaches the front with
a key far behind local time is checked at most once per granule that
remains before its deadline. When
no other slot of the calendar presents a pop or check request or holds a
staged entry, the queue manager accepts every pop within 2 cycles, its
discard port is ready, the staging set has room and ``release_ready`` is
high, the following holds for j from 1 to m - 1.

.. code-block:: text

   Y(j+1) <= max(Yj + 2, A(Kj) + 8) + 64 x nj + 9

F is then accepted on the release port of the calendar no later than the
largest of Ym + 10 and N(Kj) + 1 + rj, taken over every Xj that is
released and not discarded, F included, where rj is the number of released
frames among X(j+1) to Xm. The 64 cycles per check allow 1 cycle for the
turn of held heads (section 9.4), 5 cycles from candidate to check request,
56 from acceptance to answer and 2 until the slot is ready again. The 9
cycles per head allow 1 cycle for the turn, 5 to the pop, 2 for its
acceptance and 1 for the answering update.

A discarded held head leaves earlier than the first bound gives. A check
routed before N(D(j)) is answered and its slot is ready again by
N(D(j)) + 64, and the next routing discards the head. When its meter checks
no other queue, the last next_key is less than one granule after D(j), and

.. code-block:: text

   Y(j+1) <= max(Yj + 2, N(D(j)) + 64, A(Kj) + 8) + 9

for every discarded Xj.

5.6 Sweeper
-----------

A background sweeper visits every meter in turn and keeps its lag from
aliasing modulo 2^(32 - k). Each lane visits one meter in every window of 32
of its issue cycles (64 core cycles), in row order, so every meter is visited
once in every 32,768 core cycles in the large build and 8,192 in the small
build. A visit can fall anywhere in its window, so two visits of one meter
are at most 32,830 cycles apart in the large build and 8,254 in the small
build.

A visit reads the state word with the configuration of the active bank and
the local time ``now`` in its issue cycle. Let gs = ((now - 2^28) mod 2^32) >> k
and let ds be (gs - G) modulo 2^(32 - k), read as a two's complement number of
32 - k bits. When kS differs from k, TS differs from T or ds is greater than
32, the visit sets G to (gs - 32) mod 2^(32 - k), kS to k and TS to T.
Otherwise it changes nothing. The
visit never touches S or the ring. It acts only on a lag of 33 granules or
more, counted from the granule of now - 2^28, and never on a negative lag.

Every check is dated within 2^28 ticks of local time (5.13). A check that
follows a visit is therefore at least 32 granules after the new G, reads
every entry as S and is evaluated at its own granule, exactly as it would be
without the visit. Visits change no verdict and no count.

The lag d of every check stays within -2^(29 - k) and
32 + 2^(29 - k) + 2^(16 - k) + 2, which is less than 2^(31 - k) for every k
from 0 to 25 (51 against 64 granules at k = 25), so it is never read with
the wrong sign.

5.7 Configuration table
-----------------------

The configuration of a meter is double-banked and written through the table
window as TBL_METER_CFG (table 2). The request bank selects the bank, and
meter m uses indexes 4m to 4m + 3. An enqueue check reads the bank carried in
its record. Head checks, sweeper visits and ring reads use the bank active
when they are issued. The fields of index 4m are listed in the following
table.

==============  ==========  ===================  ================================
Field           Entry bits  Window word, bits    Meaning
==============  ==========  ===================  ================================
mode            [0]         TBL_DATA[0] [0]      0 bytes, 1 frames
hold            [1]         TBL_DATA[0] [1]      Hold mode (5.5)
k               [6:2]       TBL_DATA[0] [6:2]    Granule exponent, above 25 reads
                                                 as 25
hold_limit      [36:7]      TBL_DATA[0]          Hold limit in ticks
                            [31:7], TBL_DATA[1]
                            [4:0]
admit           [95:64]     TBL_DATA[2]          Verdict of index x in bits
                                                 [2x + 1 : 2x]
==============  ==========  ===================  ================================

Index 4m + 1 holds window 0 in bits [63:0] and window 1 in bits [127:64].
Index 4m + 2 holds windows 2 and 3 in the same way. The fields of one window,
relative to its 64-bit half, are listed in the following table.

==========  =========  ====================================================
Field       Bits       Meaning
==========  =========  ====================================================
threshold   [43:0]     Threshold of count + c
near        [49:44]    Near offset a
far         [55:50]    Far offset b
enable      [56]       The window sets its index bit
jumping     [57]       Jumping window, near and far are ignored
period      [60:58]    Period exponent j of a jumping window
==========  =========  ====================================================

Bits not listed and the whole of index 4m + 3 are reserved. Writes to them
are ignored and reads return 0. A write to an index of 4 x CFG.meters or
more is ignored and a read of it returns 0.

5.8 Ring table
--------------

The rings and state words can be read at run time as TBL_METER_RING
(table 3), and the running sum can be loaded. Meter m uses indexes 32m to
32m + 16. Each read
is one operation of the meter's lane, issued like a check with check time
``now`` and the configuration of the active bank, and it returns the ring as
a check issued in the same cycle would read it. It changes nothing. The
returned fields are listed in the following table, where slot j is current
entry j of 5.3 and e is the evaluation granule of the read.

+----------------------+-----------+------------------------------------------------+
| Index                | Bits      | Field                                          |
+======================+===========+================================================+
| 32m + p, p = 0 to 15 | [43:0]    | Slot 2p                                        |
|                      +-----------+------------------------------------------------+
|                      | [87:44]   | Slot 2p + 1                                    |
|                      +-----------+------------------------------------------------+
|                      | [119:88]  | e                                              |
+----------------------+-----------+------------------------------------------------+
| 32m + 16             | [43:0]    | S                                              |
|                      +-----------+------------------------------------------------+
|                      | [75:44]   | G before the read                              |
|                      +-----------+------------------------------------------------+
|                      | [107:76]  | e                                              |
|                      +-----------+------------------------------------------------+
|                      | [112:108] | kS (31 until the meter's first check or visit) |
|                      +-----------+------------------------------------------------+
|                      | [114:113] | TS                                             |
+----------------------+-----------+------------------------------------------------+

A testbench recounts window w from the slots as
(R(a) - R(b)) mod 2^44 with R(0) = S and R(i) = slot (e - i) mod 32. The
reads of one ring are separate operations, so traffic between them can
change the ring. Indexes 32m + 17 to 32m + 31 and meters of CFG.meters or
more return 0.

A write of index 32m + 16 loads the running sum. It is one operation of the
meter's lane, issued like a ring read, and it sets S to wdata[43:0], G to 0
and kS to 31 and leaves TS unchanged. The meter therefore restarts at its
next check or visit, with every entry equal to the loaded S, so every window
counts 0 at that check and sums from then on wrap from the loaded value. A
load is meant for tests of the sum wrap and for software that restarts a
meter. Every other write is answered and changes nothing, and the write
returns rdata = 0.

5.9 Lanes and slots
-------------------

Meter m belongs to lane m mod 2 and to row (m mod CFG.meters) >> 1 of that
lane. Only the low log2(CFG.meters) bits of a meter number are used. Counting
the first cycle with ``rst_n`` high as cycle 0, lane l issues in the cycles c
with c mod 2 = l. In each of its issue cycles a lane issues at most one
operation, chosen by the first rule of the following table that applies.

=====  ===============================================================
Order  Operation issued
=====  ===============================================================
1      Sweeper visit, when its window ends in this issue cycle and the
       lane has made no visit in the window
2      Head check or ring read, when the lane's loss count is 4
3      Enqueue check of the intake record, when its meter is in this lane
4      Head check or ring read
5      Sweeper visit, when the lane has made no visit in the window
=====  ===============================================================

A load of a running sum (5.8) is a ring read in these rules and in the
bounds that follow. Head checks wait in a queue of two entries per lane, in
order of acceptance. ``check_req_ready`` is high while both queues have room, so it
does not depend on ``check_req``. When a head check and a ring read both wait, the one that was
not issued last time goes first. The loss count of a lane counts its issue
cycles taken by an enqueue check while a head check or ring read waited, and
is cleared when one of them issues or none waits. A record of a meter in hold
mode takes its lane's issue cycle like an enqueue check, because its hold
limit is read from the configuration. A record without a meter takes no lane
and is issued in any cycle.

The waits that follow from these rules are listed in the following table.

=========================================  =====================================
Quantity                                   Bound
=========================================  =====================================
Head check, acceptance to answer           56 cycles
``check_req_ready`` low, lane queue full   24 consecutive cycles
Ring read, request to ``tbl_rsp.done``     40 cycles
Configuration access, request to done      4 cycles
Enqueue issue cycles taken from a lane     1 in 5 by head checks and ring
                                           reads, 1 in 32 by the sweeper
=========================================  =====================================

Rules 1 and 2 take an issue cycle from an enqueue check only when the lane
has no idle issue cycle, which random traffic over many meters almost never
causes. When every record goes to one lane and head checks of that lane wait
all the time, the enqueue rate falls to 4 of 5 slots, less one slot in 32.

5.10 Timing
-----------

The intake holds one record. ``in_ready`` is high when the intake is empty or
its record is issued in the same cycle, and a record accepted in cycle a is
issued in cycle a + 1 or a + 2 when no issue cycle is taken from it. The
results leave through one queue of eight records in acceptance order, and a
record is issued only when the queue has room for it. A metered record issued
in cycle s is presented on ``out`` or ``discard`` from cycle s + 10, and a
record without a meter from cycle s + 1, in both cases not before the record
ahead of it has left. A stalled output holds back the other one.

A head check accepted in cycle a enters the queue of its lane and can issue
from cycle a + 1. A head check issued in cycle s is answered in cycle s + 9,
and ``trace_valid`` of every operation issued in cycle s is high in cycle
s + 9.

5.11 Operations that meet
-------------------------

All operations of one meter are applied in issue order, and each one sees
the full result of every operation issued before it, including those issued
in the slot before. No slot is lost when checks of one meter follow each
other. The cases are listed in the following table.

============================================  ================================
Meeting                                       Outcome
============================================  ================================
Two checks of one meter in consecutive slots  The second sees S, G and the
                                              ring written by the first
Enqueue check and head check of one meter     Applied in issue order (5.9)
Check and sweeper visit of one meter          Applied in issue order, and the
                                              visit changes no count
Ring read and a check of its meter            The read sees every check issued
                                              before it
Sum load and an operation of its meter        Applied in issue order, so a
                                              check or read issued after the
                                              load sees the loaded S
Configuration write and a check               The check reads the
                                              configuration at its issue
                                              cycle, a write takes effect in
                                              the cycle it is performed
Bank swap and a waiting head check            The check uses the bank active
                                              at its issue cycle
Time load and an operation in flight          An operation issued before the
                                              load keeps the old count T
============================================  ================================

5.12 Reset and initialization
-----------------------------

While ``rst_n`` is low, ``in_ready``, ``out_valid``, ``discard_valid``,
``check_req_ready``, ``check_rsp_valid``, ``trace_valid`` and
``tbl_rsp.done`` are low. After ``rst_n`` rises the unit writes row r of
every RAM in cycle r. It clears both configuration banks, sets every ring
entry and S to 0, G and TS to 0 and kS to 31, a value that no meter uses, so the
first check or visit of each meter finds kS different from k and starts
from an empty ring at its own granule. ``init_done`` rises in cycle
CFG.meters (1,024 in the large build, 256 in the small). ``in_ready``,
``check_req_ready`` and table requests wait for ``init_done``. A core reset
abandons every record, head check and table request in the unit.

5.13 Rules for the user
-----------------------

The following rules must hold.

* The check time of every check is within 2^28 ticks of local time when the
  check is issued. For an enqueue check this bounds the age of t5 when the
  record reaches the meter.
* k is at most 25 and 2^(k + 5) x PRESCALE is at most 2^30 (5.4).
* The windows of a meter use a < b. Other values give the count of 5.3.
* The hold limit is less than 2^30 ticks, and hold mode is used only for a
  stream alone in its shaper queue (5.5).
* Two time loads are at least one sweep period apart (5.6), so that every
  meter has been visited before T returns to the same value.
* A change of k through a swap restarts the meter (5.3). A change of mode
  leaves counts in the old unit until they age out of the windows.
* ``check_req`` is held until ready, and ``check_req.sq`` comes from the
  calendar. The engine answers every accepted head check exactly once.

5.14 Trace port
---------------

The trace port reports every check and sweeper visit for the unit
testbench. It is left unconnected at the top. ``trace_valid`` is high for
one cycle per operation, and the fields of ``trace`` are listed in the
following table.

============  =====  ============================================================
Field         Bits   Value
============  =====  ============================================================
kind          2      0 enqueue check, 1 head check, 2 sweeper visit
meter         10     Meter number as used (low log2(CFG.meters) bits)
check_time    32     t of 5.3, or ``now`` at the visit
granule       32     e of a check, or G after a visit
sum           44     S before the operation
count         4x44   count(w) of 5.3 for each window, enabled or not, 0 in a
                     visit
index         4      Index of the admit table, 0 in a visit
verdict       2      Verdict (pass for a visit)
============  =====  ============================================================

Records of meters in hold mode, records without a meter, ring reads and
loads of a running sum give no trace.


6. Regulators and dampers
=========================

The regulator stage (cht_regulator) sits in the descriptor pipeline between
the stream filter and the queue manager. It gives every shaped frame its
eligibility time and discards the frames that its regulator or damper
refuses. It contains the damper (cht_damper), the token-bucket regulators
after the asynchronous traffic shaping algorithm of IEEE 802.1Qcr, and one
group eligibility time per shaper queue. The stage takes one record per slot
and passes each one on, or discards it, in the order of acceptance.

The state and configuration of the stage are kept in the memories listed in
the following table. ``SQ`` is shaper_queues(CFG), 1,024 in the large build
and 256 in the small build.

=======================  ===========  ====  ================================================
Memory                   Entries      Type  Contents
=======================  ===========  ====  ================================================
Bucket empty time        CFG.streams  1RW   BET of each regulator, 32 bits
Group eligibility time   SQ           1RW   GE of each shaper queue, 32 bits
Regulator, two banks     CFG.streams  1RW   Rate, burst, maximum residence time and EFD
Damper delta, two banks  64           1RW   delta per egress port and latency class
Link delay, two banks    16           1RW   Link delay per ingress port
=======================  ===========  ====  ================================================

6.1 Ports
---------

The ports of cht_regulator are listed in the following table. Every port is
synchronous to ``clk``, and every valid/ready port follows the rule of
section 1.5.

==================  ====  ===============  ==================================================
Port                Dir   Type             Function
==================  ====  ===============  ==================================================
clk, rst_n          in                     Core clock, active-low asynchronous reset
now                 in    time_t           Local time
time_loaded         in    logic            Local time was loaded in this cycle (section 2.4)
init_done           out   logic            Initialization has ended
in_*                in    cht_enq_t        Enqueue record from the previous stage
out_*               out   cht_enq_t        Enqueue record toward the queue manager
discard_*           out   cht_discard_t    Discarded frame, reason residence or nonconforming
late_valid          out   logic            A damped frame was found late, one-cycle pulse
late_sq             out   sq_t             Shaper queue of that frame
tbl_req, tbl_rsp    in,   table bus        Tables TBL_REGULATOR, TBL_DAMPER and TBL_REG_STATE
                    out
==================  ====  ===============  ==================================================

In the record, ``e.desc.proc_time`` is the arrival t5, ``e.desc.rx_time`` is
t3, and ``e.bank`` selects the bank of every configuration read made for the
frame. The shaper queue of a shaped frame is sq = (egress_port x CFG.ports +
ingress_port) x 4 + latency_class, as in section 7.6.

6.2 Damper
----------

The damper holds a frame to t7 = t1 + delta, where t1 is the time at which
the frame entered its transmission queue at the previous hop, seen in local
time, and delta is programmed per egress port and latency class. The frame's
upstream age is the saturating 32-bit unsigned sum

.. code-block:: text

   A = tag + link_delay[ingress_port] + ((t5 - t3) mod 2^32)

where tag is ``desc.tag_delay`` when ``desc.tag_present`` is 1 and 0
otherwise. Each addition saturates at 0xFFFF_FFFF. With D =
delta[egress_port][latency_class] the damper time is given by the following
table.

=========  ============  ====================================================
Case       Condition     Damper time t7
=========  ============  ====================================================
Late       A >= D        t5, and a late event is reported
In time    A < D         t5 + (D - A), so t7 - t5 lies between 1 and D
=========  ============  ====================================================

No time is formed from the tag modulo 2^32. A tag of 2^31 + 1 or of all ones
therefore gives a late frame, never a time far in the future. The damper
acts only on shaped frames whose record has ``damp`` = 1.

A late event is reported for every damped shaped frame found late, whether
the stage then passes or discards it. ``late_valid`` is asserted for one
cycle with ``late_sq`` = sq, in cycle a + 10 of the frame's acceptance cycle
a (section 6.5).

6.3 Regulator
-------------

A regulator is programmed with a rate R in ticks per byte (unsigned Q8.16,
so R / 2^16 ticks per byte), a committed burst B in bytes and a maximum
residence time M in ticks. A frame uses regulator ``e.regulator`` when
``e.regulator_valid`` is 1 and the number is below CFG.streams. A frame of
length L (bytes, including the FCS) gives the durations

.. code-block:: text

   LRD = ceil(L x R / 2^16)      length recovery duration, below 2^22
   EFD = ceil(B x R / 2^16)      empty-to-full duration, below 2^28
   SET = BET + LRD               scheduler eligibility time
   BFT = BET + EFD               bucket full time

with all times taken modulo 2^32 and compared as in section 1.7. EFD
depends on the entry only, so it is formed when the entry is written and
stored with it (section 6.8).

6.4 Eligibility and checks
--------------------------

The eligibility time E of a shaped frame is the latest of its arrival t5, its
SET when it has a regulator and is not damped, its damper time t7 when it is
damped, and the group eligibility time GE of its shaper queue. Every
comparison is made on differences from t5, as given below. Under the rules of
section 6.10 each difference d(x) equals the true distance of x from t5, so
the outcome is the same as that of a plain comparison of times.

.. code-block:: text

   d(x) = (x - t5) mod 2^32, read as a signed 32-bit number
   u    = t7 - t5 when the frame is damped, otherwise 0
   e    = max(u, d(SET), d(GE))     undamped, d(SET) left out without a regulator
   e    = max(u, d(GE))             damped
   E    = t5 + e

The checks of the following table are made in order, and the first one that
holds discards the frame. A discarded frame changes neither BET nor GE.

=====  ===================  ====================================================
Order  Reason               The frame is discarded when
=====  ===================  ====================================================
1      nonconforming (7)    it is damped, has a regulator, and d(SET) > u + 2
2      residence (8)        it has a regulator and e > M
=====  ===================  ====================================================

The first check discards a damped frame whose SET is later than both t5 and
t7 + 2, with t7 = t5 for a late frame. The 2-tick allowance covers the
rounding of the durations. SET of a damped frame is used only in this check
and in the BET update, and never in e, because the damper time alone decides
when a conforming damped frame leaves. A stream that exceeds its contract
therefore cannot raise the group eligibility time, and with it the
eligibility, of a conforming stream that shares its shaper queue.

A frame that passes both checks leaves on the output port with
``eligibility`` = E and every other field unchanged. GE of its queue becomes
E. When the frame has a regulator, BET is updated as follows, with d(BFT)
formed like d(x) from (BET + EFD - t5) mod 2^32.

.. code-block:: text

   BET = SET              when e < d(BFT)
   BET = E - EFD + LRD    otherwise (modulo 2^32)

Every shaped frame, with or without a regulator or a damper, takes and
updates the group eligibility time of its queue. The eligibility times of
the frames that leave the stage for one shaper queue therefore never
decrease, whatever the timestamps of their descriptors.

An unshaped frame (``shaped`` = 0) has no shaper queue. It passes the stage
unchanged, is never discarded here, reads and writes no state, and reports
no late event, whatever its ``regulator_valid`` and ``damp`` fields hold.

6.5 Timing and order
--------------------

The stage works in slots of two cycles. A phase bit is 0 in the first cycle
after ``rst_n`` rises and toggles in every cycle, and ``in_ready`` can be
asserted only in phase 0. Once a record is accepted it is never stalled. It
reaches the output queue or the discard queue 10 cycles later and is offered
from cycle a + 11, a being the acceptance cycle, when the queue is empty.
Each of the two queues holds eight records. A record is accepted only when
both queues have room for it and for every record still inside the stage, so
a stalled output holds back the other one.

While both outputs are ready, ``in_ready`` is asserted in every phase 0
cycle after ``init_done``, except in the cycles listed in section 6.6 (a
forced idle slot) and section 6.7 (a time load). The stage therefore keeps
one record per slot.

Frames of one regulator or one shaper queue in consecutive slots see each
other's updates. Each frame's state is read in cycle a + 6 and written in
cycle a + 11, and a frame accepted up to two slots later takes the value in
flight. The outcome of any sequence of frames is therefore the one given by
sections 6.2 to 6.4 applied to the frames one at a time, in acceptance order.

Outputs leave in acceptance order, and so do discards. The order between
the two outputs is free.

6.6 Expiry of stored times
--------------------------

A stored BET or GE that is not touched for 2^31 ticks would read as a time
in the future. To avoid this, the stage visits every stored time and
rewrites any time x that has expired as now - 2^30, where x has expired when
the 32-bit difference x - now, read as a signed number, is below -2^30. Under
the rules of section 6.10 the rewrite changes no outcome.

A slot whose record is not a shaped frame (an empty slot or an unshaped
frame) is an idle slot for the state memories. Each idle slot is given to a
pending TBL_REG_STATE read or to one sweep visit. A sweep visit checks BET of
one regulator and GE of one shaper queue, stepping through BET indexes 0 to
CFG.streams - 1 and GE indexes 0 to SQ - 1 in turn. When 16,384 slots have
gone by without a sweep visit, the next idle slot is a sweep visit, and the
stage holds ``in_ready`` low in one phase 0 cycle, at most once in every
four slots, until the visit is made. The same is done when a table read has
waited 64 slots. Under continuous shaped load the sweep therefore costs at
most one slot in 16,384.

Every stored time is visited at least once in every CFG.streams x 16,390
slots, which is 134,266,880 cycles in the large build and 33,566,720 cycles
in the small build, less than 2^28 cycles in both. Because a tick is at least
one cycle, no stored time is ever older than now - 2^30 - 2^28.

6.7 Time load
-------------

A time load (``time_loaded``) expires every stored time. From the cycle
after ``time_loaded``, ``in_ready`` is low. The stage waits until no record
or sweep visit started before that cycle is still in progress, at most 12
cycles, and then fills every BET and GE entry with one value V = now - 2^30,
using ``now`` of the first fill cycle. One index of each memory is written
per cycle. The fill takes CFG.streams cycles, and ``in_ready`` rises again
after it. A TBL_REG_STATE read that has not been made when ``time_loaded``
is asserted is answered with V once the fill has started. The configuration
tables remain accessible.

A record that is inside the stage when ``time_loaded`` is asserted is
finished with the state it read. Its outcome is free, and the fill
overwrites any state it writes.

6.8 Table access
----------------

The stage answers table requests whose table_id is TBL_REGULATOR (1),
TBL_DAMPER (6) or TBL_REG_STATE (11), and leaves ``tbl_rsp`` at 0 for every
other table. It takes one request at a time, once ``init_done`` is high, in a
phase 0 cycle in which no earlier request is in progress. A read of
TBL_REGULATOR and every request for TBL_DAMPER are answered with
``tbl_rsp.done`` for one cycle, 2 cycles after it was taken. A write of
TBL_REGULATOR is answered 23 cycles after it was taken, because EFD is formed
one bit of B per cycle from the held request before the entry is written.
A write returns ``rdata`` = 0, and a read returns the entry with the upper
bits 0. ``rdata`` is 0 in every cycle without done. A write to an index that
is not listed is ignored, and a read of such an index returns 0.
Configuration lookups and table accesses use different cycles of the slot,
so they never meet on a RAM. A write answered before a record is accepted is
seen by that record, and a write whose request rises after the record's
result has been offered is not. For a write in between, the outcome is free.

The regulator entry of index r (r below CFG.streams) is placed as follows.
Every other bit is reserved, written as 0 and read as 0.

=====================  ===================  =====
Field                  Window word, bits    Width
=====================  ===================  =====
rate R (Q8.16)         TBL_DATA[0] [23:0]   24
committed burst B      TBL_DATA[1] [19:0]   20
maximum residence M    TBL_DATA[2] [29:0]   30
=====================  ===================  =====

The damper table holds two kinds of entry in one index space, as follows.
The value is held in TBL_DATA[0] [29:0], and every other bit is reserved.

==================  ==========================================  =====
Index               Entry                                       Width
==================  ==========================================  =====
4 x p + l           delta of egress port p, latency class l     30
64 + p              link delay of ingress port p, in ticks      30
==================  ==========================================  =====

Here p runs from 0 to CFG.ports - 1 and l from 0 to 3. Both tables are
banked, and ``tbl_req.bank`` selects the bank.

TBL_REG_STATE is read only and has no banks. A read of index k returns BET of
regulator k in TBL_DATA[0] when k is below CFG.streams, and GE of shaper
queue k in TBL_DATA[1] when k is below SQ. Each word is 0 otherwise, and so
are the upper words. A write is answered with done 2 cycles after it was
taken and changes nothing. A read is made in an idle slot of section 6.6,
through the same forwarding as a frame, and ``done`` follows the request
within 200 cycles. It includes the updates of every frame whose result was
offered before ``tbl_req.valid`` rose, and none of any frame accepted after
``tbl_rsp.done``. For a frame in between, the outcome is free. Note that a
sweep visit in between can also replace an expired value.

6.9 Reset and initialization
----------------------------

While ``rst_n`` is low, ``in_ready``, ``out_valid``, ``discard_valid``,
``late_valid`` and ``tbl_rsp.done`` are low. After ``rst_n`` rises the stage
fills every BET and GE entry with now - 2^30, using ``now`` of cycle 0, and
writes 0 into every entry of both banks of the configuration tables, one
index of each memory per cycle. Counting the first cycle with ``rst_n`` high
as cycle 0, index k is written in cycle k, and ``init_done`` rises in cycle
CFG.streams. Every bucket is therefore full, and every regulator has R = 0,
B = 0 and M = 0 until software writes it. ``in_ready`` stays low until
``init_done`` is high, and table requests wait until then. A time load
before ``init_done`` restarts the fill from index 0 with a new value V and
delays ``init_done`` by as much.

6.10 Rules for the user
-----------------------

The following rules keep every time comparison of the stage within the
range of section 1.7.

* ``proc_time`` of a record differs from ``now`` by less than 2^28 ticks in
  the cycle in which the stage accepts it, in either direction.
* Every programmed duration (M, delta and link delay) is below 2^30 ticks,
  which the field widths ensure.
* Local time is loaded only while no record is inside the stage, which the
  idle condition of section 3.3.3 ensures.

With these rules every stored time lies between now - 2^30 - 2^28 and
now + 2^30 + 2^28, and E - t5 is below 2^30 for every frame that passes.

A regulated stream without a damper that exceeds its contract raises the
group eligibility time of its shaper queue, and its queue-mates wait for it.
Because every frame that passes has E - t5 below its own M, a queue-mate's
eligibility is at most the latest t7 or t5 + M of the frames that passed
ahead of it and of its own. A damped queue-mate delayed in this way charges
its own bucket from the raised eligibility, so its next frames can be
discarded as nonconforming. A regulated stream without a damper must
therefore be policed by a meter in drop mode (section 5) or be alone in its
shaper queue. The block does not check this rule.

A damped frame becomes eligible at t1 + delta only while the frames of its
shaper queue arrive in the order of their upstream t1. Queue allocation
rules 1 and 2 of the traffic damping paper (section III-C) give that order, because every
frame of the queue then comes from one ingress port and one upstream
transmission queue. Otherwise a frame whose t1 is earlier than that of a
frame ahead of it takes the group eligibility time of its queue (6.4), which
is no earlier than t7 of the frame ahead, and becomes eligible later than
its own t1 + delta. The block does not check this rule.

6.11 Verification
-----------------

The unit testbench (dv/unit/regulator) drives ``now`` directly and plays the
previous stage, the queue manager and the table bus. Its expected values are
worked out by hand from sections 6.2 to 6.4. Each test runs on both builds,
and its cases are listed in the following table.

===================  ==========================================================
Test                 Case
===================  ==========================================================
regulator_idle       Idle gap of more than 2^31 ticks on a regulated stream
regulator_tags       Tags of 0, delta - 1, delta, 2^31 + 1 and all ones
regulator_discard    Residence and nonconforming discards, state read back
regulator_b2b        Back-to-back frames of one stream and one queue, one per
                     slot
regulator_load       Time load between two bursts of one stream
regulator_busy       20,000 shaped frames back to back, one slot taken by the
                     sweep
regulator_allowance  Damped regulated frames with d(SET) = u + 1, u + 2 and
                     u + 3, each followed by a queue-mate in the same tick,
                     and one with M between u and d(SET)
===================  ==========================================================

7. Queue manager
================

The queue manager (cht_qm) owns the descriptor pool. It admits or refuses
each enqueue record from the stream filter, keeps the shaper queues, moves
released heads and unshaped frames into the transmission queues (section 8),
and turns every dequeue from transmission selection into a job for the port's
editor and a read request for the packet buffer. Frame data never passes it.

The pool has CFG.descriptors entries (16,384 in the large build and 4,096 in
the small build). An admitted frame holds one descriptor number from its
admission until its job and read request are issued, or until it is
discarded as an expired head. The state of the unit is kept in the memories
listed in the following table.

=================  ================  ========  ===========================================
Memory             Entries           Type      Contents
=================  ================  ========  ===========================================
Free list          CFG.descriptors   1RW       Free descriptor numbers, first in first out
Descriptor         CFG.descriptors   1RW       Handle, stream, egress port, classes, pool
Shaper link        CFG.descriptors   1RW       Head record (cht_head_t) of the successor
Shaper tail        shaper queues     1R1W      Tail descriptor of each shaper queue
Stream occupancy   CFG.streams       1R1W      Descriptors held by each stream
=================  ================  ========  ===========================================

The non-empty flag of every shaper queue and the occupancy counters of
ports and classes are flip-flops. The transmission queues and their link
RAMs belong to cht_qm_txq and are specified in section 8.

7.1 Ports
---------

The ports are listed in the following table. Every port is synchronous to
``clk``. A valid/ready port follows the rule of section 1.
``cal_update_valid`` has no ready and is asserted for one cycle per update.

==================  ====  ===================  ==================================================
Port                Dir   Type                 Function
==================  ====  ===================  ==================================================
clk, rst_n          in                         Core clock, active-low asynchronous reset
csr                 in    cht_csr_t            Buffer thresholds (csr.buffer)
now                 in    time_t               Local time, t1 of unshaped frames
init_done           out   logic                Free list built, the unit takes transfers
free_count          out   count_t              Descriptors in the free list
enq_*               in    cht_enq_t            Enqueue record from the filter, valid/ready
discard_*           out   cht_discard_t        Refused or expired frame, valid/ready
cal_update_*        out   cht_cal_update_t     New head or empty queue, valid only
cal_pop_*           in    cht_cal_pop_t        Head taken by the calendar, valid/ready
release_*           in    cht_release_t        Staged head to append, valid/ready
tq_nonempty         out   NUM_TQ bits          From section 8
tq_head             out   NUM_TQ records       From section 8
dequeue_*           in    cht_dequeue_t        Frame chosen by transmission selection, valid/ready
frame_sent          in    CFG.ports x 2 bits   Per port and channel, the MAC accepted the last
                                               beat of a frame
port_allow          out   CFG.ports x 2 bits   Per port and channel, a frame can be dequeued (7.9)
job_*               out   cht_job_t            Job for the editor of ``job.port`` and
                                               ``job.channel``, valid/ready
rdreq_*             out   cht_rdreq_t          Read request to the packet buffer, valid/ready
admit_valid         out   logic                Admission decision, one-cycle pulse, no ready
admit               out   cht_admit_event_t    Fields of that decision (7.5)
tbl_req, tbl_rsp    in,   table bus            Stream occupancy reads
                    out
==================  ====  ===================  ==================================================

7.2 Slot timing
---------------

The unit works in slots of two cycles. A phase bit is 0 in the first cycle
after ``rst_n`` rises and toggles in every cycle. A cycle with phase 0 is the
first cycle of a slot. The following table gives the cycle in which each
operation uses each port of a memory, so that every single-port RAM is
accessed at most twice per slot.

=================  =============================  =============================
Memory             Phase 0                        Phase 1
=================  =============================  =============================
Free list          Prefetch read (allocation)     Free write
Descriptor         Enqueue write                  Dequeue or expiry read
Shaper link        Enqueue write                  Pop read
Shaper tail        Enqueue read                   Pop read, enqueue write
Stream occupancy   Enqueue read, second update    Free read, slot update
=================  =============================  =============================

``enq_ready`` can be asserted only in phase 0 and ``cal_pop_ready`` only in
phase 1, so at most one enqueue and one pop are accepted per slot. Releases
and dequeues are passed to section 8 in any cycle, and section 8 limits
dequeues to one in two cycles.

The latencies of an enqueue accepted in cycle t, a pop accepted in cycle u
and a descriptor read in cycle r (phase 1) are listed in the following table.
They are exact when no output is stalled.

==============  ===============================================================
Cycle           Event
==============  ===============================================================
t               Enqueue accepted, stream occupancy read
t + 1           Admission counters sampled
t + 2           Decision, allocation, descriptor write, counters updated,
                unshaped append queued with t1 = ``now`` of cycle t + 2
t + 3           ``cal_update`` (set = 1) when the shaper queue was empty,
                unshaped append offered to section 8, ``admit_valid``
t + 4           Refusal on the discard port
u + 1           ``cal_update`` answering the pop
r + 1           Job and read request queued, expiry discard queued
r + 2           Job and read request offered, free list written
r + 3           Free applied to the occupancy and admission counters
                (expiry discard offered on the discard port)
==============  ===============================================================

7.3 Initialization and reset
----------------------------

A low ``rst_n`` clears every shaper queue, every counter, every output queue
and the free list. After ``rst_n`` rises the unit writes descriptor numbers 0
to CFG.descriptors - 1 into the free list and zero into every stream
occupancy entry, one of each per cycle, and then fills a prefetch buffer of
four entries. ``init_done`` rises when this is done, at most
CFG.descriptors + 16 cycles after ``rst_n`` rises, and stays high until the
next reset. ``free_count`` then equals CFG.descriptors. Until ``init_done`` is high,
``enq_ready``, ``cal_pop_ready``, ``release_ready`` and ``dequeue_ready`` are
low and no output is valid. The descriptor and link RAMs are not cleared,
because every entry is written before it is read.

7.4 Free list
-------------

The free list is a FIFO of descriptor numbers. Its head is held in a
prefetch buffer of four flip-flop entries, refilled from the RAM in phase 0.
A free in phase 1 is written to the RAM, or straight into the prefetch
buffer when the RAM part is empty and the buffer has room. An allocation
takes the oldest entry of the prefetch buffer. ``free_count`` counts every
entry of the RAM, the prefetch buffer and the refill read in flight. It
falls by one in the cycle after an allocation and rises by one in the cycle
after a free, so ``free_count`` plus the number of held descriptors equals
CFG.descriptors in every cycle after ``init_done``.

7.5 Buffer admission
--------------------

Each admitted frame is charged to one of three pools: the reserve of its
egress port and traffic class, the reserve of its egress port, or the shared
pool. The pool is stored with the descriptor, so the free returns the
descriptor to the pool it came from whatever the thresholds are by then.
The counters of the following table hold the charges. They are 15-bit
flip-flop counters, except the stream occupancy, which is a RAM.

======================  ==============  ===================================================
Counter                 Index           Counts
======================  ==============  ===================================================
occupancy[s]            stream          Held descriptors of stream s (stream_valid = 1)
class_reserved[p][c]    port, class     Held descriptors charged to the reserve of (p, c)
port_reserved[p]        port            Held descriptors charged to the reserve of p
class_shared[p][c]      port, class     Held descriptors of (p, c) charged to the shared pool
shared_used                             Held descriptors charged to the shared pool
======================  ==============  ===================================================

For an enqueue record e, let p = e.desc.egress_port, c = e.traffic_class,
s = e.desc.stream and B = csr.buffer[e.bank]. The size of the shared pool
and the part of it that is free are

.. code-block:: text

   shared_limit = CFG.descriptors - (sum of B.port_min[q] for q < CFG.ports)
                                  - CFG.ports * (sum of B.class_min[k] for k < 8)
   shared_free  = max(0, shared_limit - shared_used)

with signed arithmetic. Every guaranteed minimum that is not yet used is
therefore kept out of the shared pool, so each minimum can still be reached
when the pool is exhausted. The threshold of a 4-bit signed base-2 logarithm
a (-8 to 7) is

.. code-block:: text

   T(a) = shared_free << a      when a >= 0
   T(a) = shared_free >> (-a)   when a < 0   (rounded down)

and it is compared as an unsigned number of 22 bits. The decision is taken
by the first rule of the following table that applies.

=====  =======================================================  =================
Rule   Condition                                                Result
=====  =======================================================  =================
1      e.desc.stream_valid = 1, e.share != 0 and                Refused, share
       occupancy[s] >= e.share
2      e.marked = 0 and class_reserved[p][c] < B.class_min[c]   Class reserve
3      e.marked = 0 and port_reserved[p] < B.port_min[p]        Port reserve
4      e.marked = 0 and class_shared[p][c] < T(B.alpha[c])      Shared pool
5      e.marked = 1 and class_shared[p][c] <                    Shared pool
       T(B.marked_alpha[c])
6      Otherwise                                                Refused, buffer
=====  =======================================================  =================

A frame admitted by rules 2 to 5 is refused with reason buffer instead when
``free_count`` is 0 in the decision cycle. This can only happen after the
minimums of the active bank were raised above the free pool. A share of 0
means that the stream has no share check. The occupancy of a frame with
stream_valid = 0 is not counted.

An admission adds one to occupancy[s] (when stream_valid = 1) and to the
counter of its pool, and to shared_used for the shared pool. A free
subtracts one from the same counters. A refused frame leaves every counter
unchanged and is reported on the discard port with reason share (9) or
buffer (10) and its handle, stream_valid and stream.

The counters used by the decision of an enqueue accepted in cycle t are
those at the start of cycle t + 1, and the minimums and alphas are those of
csr.buffer in cycle t + 1. The counters include the admission of the
enqueue one slot earlier and every free applied up to the end of cycle t. In
each slot the admission is therefore decided before that slot's free. A free
is applied in cycle r + 3 of 7.2, which is the cycle after the frame's job is
first offered when the job port is idle. When the admission and the free of
one slot are on the same stream, they are applied to its occupancy as one
update (old value + 1 - 1 for an admitted frame, old value - 1 otherwise), so
no update is lost. The occupancy RAM is written in the cycle after an update
is applied, and a free of another stream one cycle later. Back-to-back frames
of one stream see each other's updates through forwarding of every write
still in flight.

Every enqueue record is reported on the admission event port, admitted or
refused, whatever the state of the discard port. For an enqueue accepted in
cycle t, ``admit_valid`` is asserted for one cycle in cycle t + 3, the cycle
after the decision, and ``admit`` holds the fields of the following table in
that cycle. Events leave in the order in which the enqueues were accepted,
and at most one is asserted per slot. The port has no ready, so the receiver
must take every event.

=============  ===============================================================
Field          Value
=============  ===============================================================
admitted       1 when the frame was admitted, 0 when it was refused
bank           e.bank
stream_valid   e.desc.stream_valid
stream         e.desc.stream
shaped         e.shaped
sq             Shaper queue of 7.6 when e.shaped = 1, otherwise 0
tq             e.desc.egress_port * 8 + e.traffic_class
length         e.desc.length
marked         e.marked
=============  ===============================================================

The unit recomputes shared_limit for both banks continuously, adding one
minimum per cycle. A change of a minimum therefore reaches shared_limit
within 2 * (CFG.ports + 8) + 2 cycles (50 in the large build and 34 in the
small build). The minimums are not latched for a pass, so when several
minimums of one bank change within that time, shared_limit can for up to
that time hold a sum of new and old values that matches no register state.
From then on it holds the new sum. Software should therefore write the
minimums of the shadow bank and swap no sooner than that time after the
last write.

7.6 Shaper queues
-----------------

There is one shaper queue per (egress port, ingress port, latency class),
sq = (egress_port * CFG.ports + ingress_port) * 4 + latency_class. A queue is
a singly linked list of descriptors. The link entry of descriptor X holds the
head record (cht_head_t) of the frame that follows X, and the ``id`` field of
that record is the next pointer. The tail of each queue is held in the tail
RAM and its non-empty flag in a flip-flop. The head itself lives in the
calendar (section 9), which has exactly one entry for every non-empty queue.

The head record of an admitted shaped frame is formed as listed in the
following table.

===============  =========================
Field            Value
===============  =========================
id               Allocated descriptor
key              e.eligibility
length           e.desc.length
traffic_class    e.traffic_class
marked           e.marked
tag_present      e.desc.tag_present
check            e.hold
meter            e.meter
deadline         e.deadline
===============  =========================

An enqueue to an empty queue sets its flag and its tail and sends
``cal_update`` with set = 1 and the new record. An enqueue to a non-empty
queue writes the new record into the link entry of the old tail and moves
the tail. No update is sent.

A pop names the queue and its head record. The unit reads the head's link
entry and the queue's tail. When the tail is the head, the queue becomes
empty and ``cal_update`` is sent with set = 0 and a zero record. Otherwise it
is sent with set = 1 and the successor record from the link entry. Every
accepted pop is answered by exactly one ``cal_update`` for its queue in the
cycle after it is accepted, so updates answer pops in pop order.
``cal_update_valid`` has no ready. Updates for enqueues are sent in phase 1
and answers to pops in phase 0, so at most one update is sent per cycle.

An enqueue and a pop of the same one-element queue can meet in any order.
The outcome depends only on which one is applied first, as follows.

* The pop is applied first when it is accepted in cycle t + 1 or earlier,
  with t the cycle in which the enqueue was accepted. The pop empties the
  queue and is answered with set = 0. The enqueue then finds the queue
  empty and sends set = 1 with its own record in cycle t + 3.
* The enqueue is applied first when the pop is accepted in cycle t + 3 or
  later. The enqueue links its record to the head, and the pop is answered
  with set = 1 and the enqueued record.

In the first case the calendar sees an empty queue followed by a new head.
In the second case the enqueued frame becomes the successor. In neither
case is a descriptor lost or named twice.

7.7 Held-head expiry
--------------------

A pop with drop = 1 unlinks its head exactly like any other pop and is
answered in the same way. The head's descriptor is then read in a phase 1
cycle in which dequeue does not read, freed, and reported on the discard port
with reason head expiry (11) and the handle, stream_valid and stream of the
descriptor. Expiry reads take the descriptor RAM before waiting dequeue
reads. ``cal_pop_ready`` is low while two expired heads are still waiting
for their descriptor read or for the discard port.

Refusals leave the discard port in enqueue order and expiry discards in pop
order. The two kinds share the port round robin, and the order between them
is free.

7.8 Release and unshaped append
-------------------------------

A release entry from the calendar is passed to the shaped append port of
section 8 in the same cycle, with tq = egress_port * 8 +
head.traffic_class and record {head.id, head.key, head.length,
head.marked, head.tag_present}. The egress port is sq shifted right by
log2(CFG.ports) + 2. ``release_ready`` is ``shaped_ready`` of section 8 once
``init_done`` is high.

An admitted unshaped frame is appended to tq = egress_port * 8 +
traffic_class with t1 = ``now`` of its decision cycle. The appends wait in a
queue of two entries in front of the unshaped append port of section 8, and
the admission results wait in a queue of two entries in front of the
discard port. ``enq_ready`` is low when either queue has no room for the
enqueue and every enqueue still being decided.

7.9 Dequeue
-----------

A dequeue is passed to section 8 with tq = port * 8 + traffic_class. Section
8 answers it with the popped record, which is held in a queue of four
entries until its descriptor is read in phase 1. The cycle after the read,
the job and the read request are placed in their own output queues of four
entries, and the descriptor is freed (7.4, 7.5). The job and read request
fields are listed in the following table.

=================  =========================================================
Field              Value
=================  =========================================================
job.port           Egress port of the descriptor
job.handle         Descriptor handle
job.length         Popped record length
job.t1             Popped record t1
job.tag_present    Popped record tag_present
job.edit_mode      ``dequeue.edit_mode`` of the frame's dequeue
job.marked         Popped record marked
job.shaped         Descriptor shaped
job.latency_class  Descriptor latency class (0 for an unshaped frame)
job.traffic_class  Descriptor traffic class
job.stream_valid   Descriptor stream_valid
job.stream         Descriptor stream
job.channel        ``dequeue.channel`` of the frame's dequeue
rdreq.port         job.port
rdreq.channel      job.channel
rdreq.handle       job.handle
rdreq.length       job.length
=================  =========================================================

``dequeue_ready`` is low while four dequeues have a job or a read request that
has not yet left its output queue, so neither output queue can overflow. The
job and read request of one frame leave independently. Jobs leave in dequeue
order, and so do read requests, so the jobs and read requests of each
channel of a port also leave in the order of that channel's dequeues.

The jobs of all ports and channels share one output queue, and the job at
its head waits for the ready of the editor of its port and channel
(``job.port`` and ``job.channel``), which holds 8 jobs (section 11.3). To
keep one stalled MAC channel from holding back the other jobs, the unit
counts the frames in flight per port and channel, which are the frames
dequeued and not yet reported on ``frame_sent`` of that channel. The count
of port p and channel ch rises in the cycle after a dequeue with port p and
channel ch is accepted and falls in the cycle after a pulse of
``frame_sent[p][ch]``. ``port_allow[p][ch]`` is asserted while
``init_done`` is high and that count is below 8. Transmission selection
dequeues for channel ch of port p only while ``port_allow[p][ch]`` is
asserted (sections 10.2 and 13.4), so no channel has more than 8 frames in
flight, and the editor of the head job always has room for it. This holds
for every byte limit. A stalled channel therefore stops only itself, and the
other channel of its port keeps running.

7.10 Table access
-----------------

The unit answers table requests with table_id = TBL_OCCUPANCY and leaves
``tbl_rsp`` at 0 for every other table. A read returns occupancy[index] in
``rdata[14:0]`` and 0 in every other bit. The RAM is read in a cycle in which
neither the enqueue nor the free uses its read port, and ``tbl_rsp.done`` is
asserted for one cycle three cycles later. The value includes every update
applied up to two cycles before ``done``. When no such cycle has come for 64
cycles, ``enq_ready`` is held low in the next phase 0 cycle and the read
takes it, so ``done`` follows the request within 72 cycles. A write, or an
index of CFG.streams or more, is answered with
``done`` and rdata = 0 and changes nothing. The requester must drop ``valid``
in the cycle after ``done`` or present its next request.

7.11 Order and bounds
---------------------

The following facts bound the outcome of admissions that meet frees, for a
model that follows the ports only.

* An enqueue is decided exactly two cycles after it is accepted. While the
  discard port is ready and section 8 accepts unshaped appends,
  ``enq_ready`` is asserted in every phase 0 cycle after ``init_done``,
  except in a phase 0 cycle held for a table read (7.10).
* Frees are applied in the order of the descriptor reads, which is dequeue
  order with expired heads placed in between. The free of a dequeued frame
  is applied in cycle r + 3 and its read request is offered from cycle
  r + 2, so a frame whose read request is accepted in cycle x has been freed
  by the end of cycle x + 1. At most four frames are freed before their read
  request is accepted.
* The read request of a frame accepted in cycle t is offered in cycle t + 9
  or later.
* The refusal of a frame accepted in cycle t is offered on the unit's
  discard port in cycle t + 4 or later. The discard merge at the top adds a
  register stage, so it reaches the block's discard port in cycle t + 5 or
  later, and the descriptor itself reached the unit no earlier than four
  cycles after its handshake (section 4.4).
* The key of a shaped frame is its e.eligibility, unchanged. The unit does
  not raise a key to the key of its predecessor. In the block the regulator
  stage gives every shaped frame the group eligibility time of its queue
  (section 6.4), so the keys along a shaper queue never decrease.
* An unshaped frame is appended at once with t1 = ``now`` of its decision
  cycle, whatever its e.eligibility.

7.12 Rules for the user
-----------------------

The following rules must hold. The unit checks the first six with
assertions, the fifth only in that no port reports more frames than it
dequeued. The calendar checks the last. The rule on the packet buffer is not
checked inside the block.

* The calendar pops only a queue for which it holds a head, and pops it
  again only after the update answering the previous pop.
* The popped head record is the one last sent for that queue.
* A dequeue names a queue whose ``tq_nonempty`` bit is asserted.
* CFG.ports is a power of two.
* ``frame_sent[p][ch]`` is asserted exactly once for every frame dequeued
  for port p and channel ch, in the cycle in which the MAC accepts its last
  beat. At the top it is formed from ``tvalid``, ``tready`` and ``tlast`` of
  ``m_axis_t*`` for channel 0 and of ``m_axis_pre_t*`` for channel 1.
* A dequeue for port p and channel ch is accepted only while
  ``port_allow[p][ch]`` is asserted.
* The packet buffer accepts the read requests of every port and channel
  while the frame stream of another port or channel is stalled. Because a
  channel has at most 8 frames in flight, a buffer that holds 8 pending
  requests per port and channel never has to refuse one.
* Along each shaper queue the eligibility times of admitted frames do not
  decrease.

7.13 Invariants
---------------

The unit carries assertions for the properties listed in the following
table. Each is one clocked expression over the unit's signals and a few
simulation-only shadow registers, so a formal proof can use it unchanged.

=======================  =====================================================
Assertion                Property
=======================  =====================================================
a_alloc_free_only        A descriptor is allocated only while it is free
a_free_held_only         A descriptor is freed only while it is held
a_pool_conserved         free_count plus held descriptors = CFG.descriptors
a_pop_answered           Every pop is answered in the next cycle, same queue
a_pop_tail_rule          The answer is set = 0 exactly when the queue held one
a_pop_successor          The answered successor is the next enqueued frame
a_enqueue_head           An update for an enqueue names the new descriptor
a_flag_matches_queue     The non-empty flags match the shadow queue lengths
a_share_held             No admission raises occupancy above a non-zero share
=======================  =====================================================

7.14 Verification
-----------------

The unit testbench (dv/unit/qm) plays the filter, the calendar and
transmission selection around cht_qm and its transmission queues. Its
calendar keeps one slot per shaper queue, pops heads at random and presents
each popped head for release after 1 to 7 cycles in pop order. Its
transmission selection dequeues random non-empty queues of ports whose
``port_allow`` bit is asserted, on a channel drawn at random in most tests,
and its editors report each frame on ``frame_sent`` 1 to 20 cycles after
its job, in job order per port and channel. The testbench checks
``port_allow`` against its own count of frames in flight per port and
channel in every cycle, checks the channel of every job and read request
against its dequeue, and checks every admission event against the accepted
enqueue records in order and against the later refusal or job. The testbench keeps
a list of accepted frames per shaper queue and per transmission queue and
checks every update, release, job, read request and discard against it,
including the meeting rule of 7.6 in every answer. In the directed admission
tests it decides every frame with its own model of 7.5 and checks the reason
of every refusal and the departure of every admitted frame. In the random
tests no frame is predicted, because admissions and frees there meet at
cycle offsets the model does not follow, and only the invariants are
checked: order, nothing lost or named twice, every stream at or below its
share in every cycle, and an empty pool with zero occupancy after the drain.
Each test runs on both builds, and its cases are listed in the following
table.

================  ===============================================================
Test              Case
================  ===============================================================
qm_basic          Random mixed traffic with backpressure on job, read request and
                  discard, occupancy reads after the drain, no answer to
                  another table
qm_rate           Shaped traffic without backpressure, one enqueue, pop, release
                  and dequeue per slot over 4,000 cycles, occupancy read with both
                  read cycles busy
qm_meet           Enqueue to a one-element queue and pop of its head at relative
                  offsets of -5 to 7 cycles, both meeting orders required
qm_stream         Back-to-back frames of one stream and one queue against the
                  share, then admissions and frees of that stream in one slot
qm_exhaust        Shared pool exhausted by one class and marked frames, then the
                  minimums of every other port and class
qm_threshold      Alphas from -8 to 4 in both banks, marked frames, exact model
qm_reset          Every descriptor allocated once, reset in mid-traffic with a
                  descriptor offered from the first cycle after it
qm_drop           Pops with drop = 1 on a third of the shaped heads
qm_stall          Port 0 reports no sent frame while frames keep arriving for every
                  port, all on the express channel. The other ports must finish
                  all their frames, port 0 must take exactly 8 jobs, and
                  everything drains once port 0 resumes
qm_channels       Random channels (all preemptable, then mixed) with backpressure
                  on job, read request and discard and expired heads, channel of
                  every job and read request
qm_channel_stall  One channel of port 0 reports no sent frame, first the express
                  channel, then the preemptable one. The stalled channel must take
                  exactly 8 jobs, and every frame must still leave through the
                  other channel and the other ports
qm_free_empty     Class minimums above the pool, so the free list runs out while
                  every class is below its minimum and the next frames are
                  refused with reason buffer
================  ===============================================================

8. Transmission queues
======================

The transmission queues are part of the queue manager (cht_qm_txq inside
cht_qm). Each egress port has eight queues, one per traffic class, and queue
tq = egress_port * 8 + traffic_class. The large build has 128 queues and the
small build 64 (tx_queues(CFG)). A queue is a singly linked list in the
descriptor space. Its head record, tail descriptor number and state are held
in flip-flops, so transmission selection sees every head at once.

The links are kept in two link RAMs of CFG.descriptors entries each, one for
released (shaped) frames and one for unshaped frames. The entry of descriptor
X holds the record (cht_tx_rec_t) of the frame that follows X in its queue.
The ``id`` field of that record is the next pointer, so an entry is 62 bits
wide. A queue's chain lives in the RAM of the kind of frames that feed it.
Every link write first passes a short append FIFO of its RAM.

8.1 Ports
---------

The ports are listed in the following table. Records are of type
cht_tx_rec_t and queue numbers of type tq_t. All ports are synchronous to
``clk``.

==================  ====  ==============================================================
Port                Dir   Function
==================  ====  ==============================================================
shaped_valid        in    Released frame to append, valid/ready
shaped_ready        out   Released append accepted
shaped_tq           in    Queue of the released frame
shaped_rec          in    Record of the released frame (t1 is its key)
unshaped_valid      in    Unshaped frame to append, valid/ready
unshaped_ready      out   Unshaped append accepted
unshaped_tq         in    Queue of the unshaped frame
unshaped_rec        in    Record of the unshaped frame (t1 is local time)
tq_nonempty         out   One bit per queue, its head record is valid
tq_head             out   Head record of every queue
dequeue_valid       in    Dequeue request, valid/ready
dequeue_ready       out   Dequeue accepted
dequeue_tq          in    Queue to dequeue
popped_valid        out   One-cycle pulse, a frame left its queue (no backpressure)
popped_tq           out   Queue of the popped frame
popped_rec          out   Record of the popped frame
==================  ====  ==============================================================

8.2 Queue state
---------------

A queue is in one of three states. It is empty, it has a valid head, or it
is loading, which means its head has just been dequeued and the successor
record is on its way into the head flip-flops. ``tq_nonempty`` is asserted
only in the head state, and ``tq_head`` is meaningful only while
``tq_nonempty`` is asserted. A queue is occupied in the head and loading
states. A queue in the head state holds exactly one frame when the head's
``id`` equals the tail.

8.3 Append
----------

An append is accepted in the cycle in which its valid and ready are both
asserted. Its effect depends on the state of the queue in that cycle.

* An append to an empty queue writes the record into the head flip-flops and
  sets the tail to ``rec.id``. ``tq_nonempty`` is asserted from the next
  cycle. No link write is made.
* An append to an occupied queue sets the tail to ``rec.id`` and pushes a
  link write (address = old tail, data = ``rec``) into the append FIFO of its
  kind.

``shaped_ready`` and ``unshaped_ready`` are deasserted exactly when the
append FIFO of that kind holds 8 entries, whether or not the waiting append
needs a link write. Both kinds can be accepted in the same cycle.

8.4 Dequeue
-----------

A dequeue of queue q accepted in cycle T has the results given in the
following table.

===========  ====================================================================
Cycle        Result
===========  ====================================================================
T            ``dequeue_ready`` was asserted and ``tq_nonempty[q]`` must be asserted
T + 1        ``popped_valid`` pulse with q and the head record of cycle T
T + 1        ``tq_nonempty[q]`` is deasserted and ``dequeue_ready`` is deasserted
T + 4        If the queue had a successor, it is the head and ``tq_nonempty[q]``
             is asserted again. Otherwise the queue stays empty
===========  ====================================================================

``dequeue_ready`` is deasserted only in the cycle after an accepted dequeue,
so at most one dequeue is accepted in any two consecutive cycles. The
successor record is taken from the append FIFO of the queue's kind when its
link write is still waiting there, and read from the link RAM otherwise. The
forwarded FIFO entry is removed without a RAM write. The latency is four
cycles in both cases.

8.5 Operations that meet
------------------------

Operations in one cycle are resolved as follows.

* An append and a dequeue of a queue that holds one frame: the dequeued
  frame leaves as in 8.4, and the appended frame becomes its successor
  without a link write. It is the head in cycle T + 4, and the tail is
  ``rec.id``.
* An append to a loading queue is an append to an occupied queue. When the
  tail is the successor being loaded, the new link entry is written for it
  as usual.
* An append and a dequeue of a queue that holds more than one frame are
  independent. The append writes the link of the old tail.
* Operations on different queues are independent.

Appends of both kinds to one queue in one cycle are not allowed.

8.6 Link RAM schedule
---------------------

Each link RAM is single-port and performs one access per cycle. A dequeue
read has priority, and in every other cycle the oldest waiting link write is
written. A forwarded FIFO entry leaves the FIFO without using the RAM.
Because dequeue reads come at most every second cycle, each RAM writes at
least one link per two cycles, which sustains one append of each kind per
two cycles. A burst of appends of one kind at one per cycle fills that
kind's FIFO by one entry every two cycles, so the 8 entries absorb a burst
of about 16 appends while dequeues run at full rate.

8.7 Reset
---------

Reset empties every queue and both append FIFOs. The link RAMs are not
cleared, because an entry is read only after the link write that its
queue made for it.

8.8 Rules for the user
----------------------

The following rules must hold. Assertions in the unit check each of them.

* A dequeue names a queue whose ``tq_nonempty`` bit is asserted.
* A descriptor is in at most one queue, once. An appended ``rec.id`` is
  not in any queue.
* A queue is fed by one kind only while it is occupied. The traffic-class
  kind (csr.port[p].tc_shaped) must therefore change only while the class's
  queues are empty and no frame of the class waits in a shaper queue.
* Appends follow the valid/ready rule: valid is held until ready, and the
  queue and record stay stable meanwhile.

9. Eligibility calendar
=======================

The eligibility calendar (cht_calendar) holds the head of every non-empty
shaper queue and hands each head to the queue manager once local time has
reached the head's eligibility time, its key. It keeps one slot per shaper
queue, 1,024 in the large build and 256 in the small build
(shaper_queues(CFG)), and slot s belongs to shaper queue sq = s. Each slot
holds its key in flip-flops and the head record in a register file.

A scanner compares CFG.scan_lanes keys per cycle with the look-ahead time
(``lookahead``, local time as it will be L = 64 cycles later, section 2), so
every slot is visited once in 8 cycles. A key that is not later than the
look-ahead time is flagged due, and every scanned slot is given a rank of
urgency from its key. A selector picks one due slot per cycle, the most
urgent first, and the queue manager pops the head of the picked slot from
its shaper queue. The head then waits in a staging set of 32 entries
(CFG.staging_entries) until its key is reached and leaves through the
release port, at most one per cycle, with t1 equal to its key. The
look-ahead leaves time to pop about 24 heads before a key is reached, at
the queue manager's rate of one pop per slot. The queue manager answers every pop
with an update that gives the slot its next head or empties it.

All times are 32-bit tick counts compared modulo 2^32. Key k is reached at
time t when t - k, read as a 32-bit two's complement number, is not
negative (time_reached in cht_pkg). Key a is later than b when b - a is
negative. The block keeps every key in flight within 2^31 ticks of local
time (section 6.3).

9.1 Ports
---------

The ports are listed in the following table. The structs are defined in
cht_pkg. All ports are synchronous to ``clk``.

=================  ====  ====================  ==============================================
Port               Dir   Type                  Function
=================  ====  ====================  ==============================================
clk                in    1                     Core clock
rst_n              in    1                     Core reset, active low, asynchronous
now                in    time_t                Local time
lookahead          in    time_t [G]            Local time as it will be 64 cycles later,
                                               one copy per group of 32 slots
update_valid       in    1                     Update presented, always accepted
update             in    cht_cal_update_t      Slot ``sq``: new head (set = 1) or empty
pop_valid          out   1                     Pop presented, valid/ready
pop_ready          in    1                     Pop accepted
pop                out   cht_cal_pop_t         Slot, drop flag and head record
release_valid      out   1                     Release presented, valid/ready
release_ready      in    1                     Release accepted
release_entry      out   cht_release_t         Slot and head record, t1 = head.key
check_req_valid    out   1                     Head check presented, valid/ready
check_req_ready    in    1                     Head check accepted
check_req          out   cht_head_check_req_t  Slot, meter, length and key of a held head
check_rsp_valid    in    1                     Head check answer, one cycle, no ready
check_rsp          in    cht_head_check_rsp_t  Slot, pass flag and next key
=================  ====  ====================  ==============================================

Every head record that leaves the calendar (``pop.head``,
``release_entry.head``) carries the current key of its slot in
``head.key``. The remaining fields are the ones written by the last update
of the slot, except that a mark answer of a head check (section 5.5) also
sets ``marked``. The frame then leaves marked (``job.marked``, tag flags
bit 7), but the marked-frames counter of section 12.1 counts only the marks
given at admission.

9.2 Slot state
--------------

Each slot holds the state listed in the following table.

=======  =====  ===============================================================
Field    Width  Meaning
=======  =====  ===============================================================
valid    1      The slot holds the head of its shaper queue
due      1      The key was found not later than ``lookahead``
busy     1      The head was picked and waits for a pop answer or a check answer
passed   1      The head passed its head check and is popped without another
check    1      The record has check = 1, copied from the last update
rank     3      Urgency of the key, set by the last scan, update or hold answer
key      32     Eligibility time of the head
record   76     Head record (cht_head_t) without its key, in a register file
=======  =====  ===============================================================

A slot is a candidate when it is valid, due and not busy. A slot that holds
a held head, with check = 1 in its record and passed = 0, is a candidate
only in the cycles listed in section 9.4. Reset clears the flags of every
slot, empties the staging set and the pipeline, and
restarts the scan at phase 0. The key and the record are not reset, because
they are read only while the slot is valid.

9.3 Updates and the scan
------------------------

An update presented in cycle c takes effect at the end of cycle c + 1. At
most one update is presented per cycle, and every update is accepted.

* An update with set = 1 writes ``update.head.key`` and the record, sets
  valid, clears busy and passed, sets due when the key is not later than
  ``lookahead`` in cycle c + 1, and sets the rank from ``lookahead`` of cycle
  c + 1. This bypass lets a head whose key is already close start at once.
* An update with set = 0 clears valid, due, busy and passed.

The scan phase counts 0 to 7, starting at 0 in the first cycle after reset
and advancing by one per cycle. In each cycle the scanner compares the key of
every valid slot s with s mod 8 equal to the phase against ``lookahead`` and
sets due at the end of the cycle when the key is not later. A due flag stays
set until an update or a hold answer of its slot. A key is therefore flagged
due no more than 8 cycles after ``lookahead`` has reached it. The scan also
sets the rank of every slot it visits, unless an update of the slot takes
effect in the same cycle.

Group g of slots 32g to 32g + 31 (section 9.4) compares its keys with copy
g of ``lookahead``, for its scanner lanes and for the update and hold
bypasses alike. The copies are equal (section 2.3), so the group that a slot
belongs to has no effect on its due flag or rank.

The rank is formed from t = key - ``lookahead`` + 64, with the difference
taken modulo 2^32 as a signed number. Rank 0 means t <= 0, so the key has
been reached at prescale 1. Rank j, for j from 1 to 6, means
8(j - 1) < t <= 8j, and rank 7 takes every larger t. A lower rank is more
urgent, and the rank of a slot can only fall between two of its updates or
hold answers.

9.4 Selection and pop
---------------------

Slots are grouped by 32, so group g holds slots 32g to 32g + 31. The
selector is a three-stage pipeline. The first stage registers, for each
group and rank, whether the group holds a candidate of that rank, leaving
out the slot picked in the same cycle. The second finds the lowest rank
registered and picks one group holding a candidate of that rank, round
robin. It passes over the group that the third stage picks from in the same
cycle while any other group holds a candidate. The third stage picks one
candidate of the chosen group whose rank is not above the rank found by the
second stage, round robin within the group, and sets its busy flag at the
end of the cycle. The third stage looks at the flags and ranks of its own
cycle, so a slot is never picked twice, and a group whose candidates were
taken meanwhile gives no pick in that cycle. Among candidates of one rank
the order is free, and a verifier must not depend on it.

The register file is read in the cycle after the pick, and the head is
routed in the cycle after that, as follows.

* A head whose record has check = 1 is popped with drop = 1 when ``now``
  or the slot key has reached ``head.deadline`` in the routing cycle,
  whether or not it has passed.
* Otherwise a head with check = 1 and passed = 0 goes to a head check
  (section 9.6), dated at the later of the slot key and ``now`` in the
  routing cycle.
* Every other head is popped with drop = 0.

Check requests wait in a 4-entry FIFO and are presented in pick order.
Pops wait in a 6-entry buffer. A waiting pop counts as reached from the
cycle after ``now`` has reached its key. The buffer presents the oldest
reached pop, and when no pop is reached, the pop with the earliest key (the
oldest of equal keys). Once presented, a pop stays presented and unchanged
until ``pop_ready`` is asserted, even when another pop would now be chosen.
Ranks are 8 ticks wide, and this buffer brings the heads of one rank that
are picked close together to the staging set in key order. Heads whose
keys have already passed keep pick order, so a long burst of one key keeps
its mix of slots. A pop with drop = 0 is presented only while
the staging set has a free entry. A pop with drop = 1 never enters the
staging set and is presented regardless.

A pop of a head with check = 1 that is presented in cycle c has drop = 1
exactly when the slot key has reached ``head.deadline``, or ``now`` has
reached it in a cycle from the routing cycle of the pop to cycle c - 1.
Without a time load this is ``now`` of cycle c - 1. A waiting pop of such a head therefore turns
from drop = 0 to drop = 1 in the cycle after the first cycle in which
``now`` reaches the deadline, even when it was already presented, and a pop
accepted in that first cycle still has drop = 0. The drop is taken from a
register, so that ``now`` has no path to ``pop_valid`` or ``pop``. The
turn to drop = 1 is the only change that a presented pop can undergo, and
``pop_valid`` stays asserted through it. Selection pauses while the buffer
could not take every head already in the pipeline. The slot stays busy after
its pop until the answering update takes effect.

A held head is a candidate only in even cycles, counting the first cycle
with ``rst_n`` high as cycle 0, and only while the entries of the check FIFO
and the heads in the three stages from pick to routing number at most 4,
so that the FIFO has room for it. Held heads therefore take at most every
other pick, the odd cycles are left to the other heads, and a full check
path stops only the picks of held heads.

A slot of rank 0 (key reached) that stays a candidate is picked after at
most shaper_queues(CFG) + 2 cycles in which selection is enabled, counted
from the first cycle in which it is a candidate of rank 0 up to the cycle
before its pick. No lower rank exists, so only the two round robins decide.
Within its group every other slot is taken at most once ahead of it. With G
groups, the first pick from its group comes after at most G + 1 enabled
cycles and each later one after at most G more, which gives G + 1 + 31G. The
stated figure adds one cycle to that sum because the proof for 64 slots
closes only at 66. The bound does not cover held heads, which also wait for
even cycles and for room in the check FIFO.

9.5 Staging and release
-----------------------

A pop with drop = 0 accepted in cycle p places its slot and head in the
staging set at the end of cycle p. Entries are kept in the order of their
pops. Each entry has a reached flag, which is set at the end of every cycle
in which ``now`` has reached the entry's key, from cycle p on, and then stays
set. An entry is eligible in cycle c when it was staged before cycle c, its
reached flag is set in cycle c, and no older entry of the same slot is
staged in cycle c.

In each cycle the calendar presents the oldest eligible entry on the release
port. Once presented, an entry stays presented and unchanged until
``release_ready`` is asserted, even when an older entry becomes eligible
meanwhile. A release accepted in cycle c removes its entry at the end of
cycle c, so at most one release leaves per cycle.

Along a shaper queue keys never decrease, and a successor is staged after its
head, so in normal operation the same-slot condition changes nothing. A hold
(section 9.6) can give a head a key later than its successor's, and the
condition then keeps the successor behind its head, with its own key as t1.
With the latencies of section 9.7 a successor reaches the staging set no
earlier than the cycle in which its head becomes eligible, so the condition
is a safeguard that does not depend on those latencies.

9.6 Held heads
--------------

A head with check = 1 is not popped when it is picked. Its check request
carries the slot, the record's meter and length, and the check time in
``check_req.key``, which is the later of the slot key and ``now`` in the
routing cycle (section 5.5). The slot key itself is not changed. The slot
stays busy until the answer. The meter answers every accepted request
exactly once, in a later cycle, with ``check_rsp_valid`` asserted for one
cycle and at most one answer per cycle. Answers for
different slots may come in any order. An answer presented in cycle c takes
effect at the end of cycle c + 1.

* Pass clears busy and sets passed. The slot is still due, so it is picked
  again and popped, with drop = 0 unless the deadline has been reached
  (section 9.4). A pass that comes after local time has reached the
  deadline therefore leads to a pop with drop = 1.
* Hold writes ``check_rsp.next_key`` as the key and clears busy. Like an
  update, it sets due when the new key is not later than ``lookahead`` in
  cycle c + 1 and sets the rank from that ``lookahead``. Otherwise it clears
  due, and the scanner flags the slot again once ``lookahead`` reaches the
  new key. The head is then checked again.

Because a held head is never popped, its successor stays in the shaper queue
and cannot overtake it. A head popped with drop = 1 is discarded by the queue
manager with reason head expiry, and its slot is answered by an update as
for any pop.

9.7 Latency
-----------

The latencies of the calendar are listed in the following table for a slot
that meets no other slot, with cycle numbers relative to the first event.

+---------------------------------------------+-----------------------------------+
| Event                                       | Result                            |
+=============================================+===================================+
| Update or check answer presented in cycle c | Slot state changed at the end of  |
|                                             | cycle c + 1                       |
+---------------------------------------------+-----------------------------------+
| ``lookahead`` reaches a key in cycle c      | Due set by the end of cycle c + 7 |
+---------------------------------------------+-----------------------------------+
| Slot becomes a candidate in cycle d         | Pop or check request presented in |
|                                             | cycle d + 3, d + 4 or d + 5       |
+---------------------------------------------+-----------------------------------+
| Pop accepted in cycle p, ``now`` first      | Release presented in cycle        |
| reaches the key in cycle k                  | max(p, k) + 1                     |
+---------------------------------------------+-----------------------------------+
| ``now`` first reaches the deadline of a     | Pop presented with drop = 1       |
| waiting pop with check = 1 in cycle c       | from cycle c + 1 (9.4)            |
+---------------------------------------------+-----------------------------------+

No release is presented before its key. In every cycle in which
``release_valid`` is asserted, ``now`` has reached ``release_entry.head.key``.

A head whose update is presented at least 64 cycles before ``now`` first
reaches its key is presented on the release port in the cycle after that,
provided no pop or check request of another slot is presented between its
update and its release, the staging set has a free entry throughout, the
queue manager accepts its pop within 2 cycles of presentation, no older
staged entry is eligible and ``release_ready`` is asserted. This leaves the
queue manager 5 cycles to enter the head into an empty transmission queue
within the 6 cycles of the requirements.

Under load the release of a head h is bounded by two rules. Let K be the
first cycle in which ``now`` reaches the key of h, let its update be
presented in cycle K - 64 or earlier, and let its pop be accepted in cycle p.

* From cycle K - 48 to cycle p - 1, a pop is presented in every cycle in
  which the staging set has a free entry, as long as no head with check = 1
  is in the calendar. With held heads in the calendar, and whatever
  ``check_req_ready`` does, a pop is presented in at least one of every two
  consecutive cycles in that interval while the staging set has a free
  entry.
* From cycle max(p, K) + 1 until h is accepted on the release port, a
  release is presented in every cycle.

With the queue manager accepting one pop per slot, h is therefore staged
before K unless 24 other heads are popped in cycles K - 48 to K - 1. Those
heads are of its own rank or a lower one at their pick. A head staged
before K is accepted on the release port no later than cycle K + 1 + n + r,
where n is the number of other heads accepted on the release port from cycle
K + 1 on before it (the heads due ahead of it) and r is the number of cycles
in that interval with ``release_ready`` low. A group of m heads with one
key, updated at least 64 cycles ahead and alone in the calendar, thus
leaves in cycles K + 1 to K + m when m is at most 24. The rate of one
release per cycle, not the look-ahead, then sets the delay of the later
heads of the group. A head staged after K leaves no earlier than cycle
p + 1.

9.8 Operations that meet
------------------------

Operations in one cycle are resolved as follows.

* An update and the scan of the same slot: the update decides due.
* A hold answer and the scan of the same slot: the answer decides due.
* An update and a check answer of different slots both take effect. They
  never concern the same slot (section 9.9).
* A pick never meets an update or a check answer of its slot, because a
  picked slot is valid and not busy.
* A pop and a release accepted in one cycle both take effect. The new entry
  is not presented before the next cycle.
* A full staging set holds back pops with drop = 0 until a release frees an
  entry.

9.9 Rules for the user
----------------------

The following rules must hold. Assertions in the unit check each of them.

* ``update.sq`` and ``check_rsp.sq`` are less than shaper_queues(CFG).
* An update for a valid slot is made only to answer a pop of that slot, in a
  cycle after the pop was accepted, and every pop is answered by exactly one
  update. An update for an empty slot inserts a new head.
* A check answer is made only for a slot whose check request was accepted and
  not yet answered.
* Along each shaper queue the keys given by updates never decrease, except
  that a successor may have a key earlier than the new key of a held head.
  In the block this holds by construction, because every shaped frame takes
  the group eligibility time of its shaper queue (section 6.4).
* ``pop_valid``, ``release_valid`` and ``check_req_valid`` are held until
  ready, with their data stable.

The unit also asserts its own guarantees: a slot is picked only when it is a
candidate, a pop names a valid slot that waits for its pop, no release is
presented before its key, the staging set never holds more than 32
entries, no pop with check = 1 and drop = 0 is presented against the
deadline rule of 9.4, and every check request is dated before its
deadline and not before ``now`` in its routing cycle.

9.10 Verification
-----------------

The unit testbench (dv/unit/calendar) plays the queue manager and the meter.
It keeps a FIFO of head records per shaper queue with non-decreasing keys,
answers every pop with an update after 1 to 6 cycles, and answers head checks
with random pass and hold verdicts. It predicts the release port in every
cycle from the rule of section 9.5 and checks every pop and check request
against its own copy of the slot. Every check time must lie in the window
of section 5.5, fall before the deadline and after the previous check of the
head, and every presented pop of a head with check = 1 must carry drop = 1
exactly as the deadline rule of 9.4 gives. In the tests with
a granule the testbench's meter answers a hold with the start of the granule
after the later of the check's granule and the last granule of its meter,
and the testbench checks that a head is checked at most once per granule
left before its deadline (5.5.1). In the tests without held heads it checks
both rules of 9.7 for every head whose update came at least 64 cycles before
its key.

In calendar_check_block the testbench checks, for every head without a
check, that a pop is presented in one of every two cycles as 9.7 states for
a calendar with held heads. The test fails unless at least 100 such heads
were timed and 100 pops were taken while ``check_req_ready`` had been low
for 64 cycles or more. In calendar_mates it checks every pop against the
bound of section 5.5.1, a pop cycle of at most max(Yj + 2, A(Kj) + 8) +
64 x nj + 8, and for a discarded head also max(Yj + 2, N(D(j)) + 64,
A(Kj) + 8) + 8. It fails unless at least 100 checked and 20 discarded heads
were seen. The tests with a granule fail unless at least 200 checks were
dated after their key. calendar_granule_min, calendar_granule_trip and
calendar_lag also need 20 heads discarded with a key before the deadline,
calendar_late_pass needs 20 discarded heads that had passed and 5 presented
pops that turned to drops, and calendar_hold_wrap needs 20 checks whose key,
check time or deadline lie on different sides of the wrap. Its meter answers come within 8 cycles, so the test does not
reach the 56 cycles of 5.9.

Each test runs on both builds, and its cases are listed in the
following table.

===========================  ==================================================
Test                         Case
===========================  ==================================================
calendar_random              Random keys and arrivals over all slots
calendar_wrap                Local time preloaded 3,000 ticks before 2^32
calendar_coincident          Keys rounded to multiples of 48 ticks
calendar_full                Every slot valid at once
calendar_bypass              Every key inside the look-ahead at its update
calendar_backpressure        Random pop, release and check stalls
calendar_stall               Release stalled for 400 cycles, staging set full
calendar_hold                Held heads with pass, hold and deadline drop
calendar_order               Held head followed by successors with its old key
calendar_latency             Sparse traffic, release latency against 9.7
calendar_prescale            One tick every 3 cycles
calendar_check_block         Half the heads held, ``check_req_ready`` low in
                             every other block of 300 cycles
calendar_mates               One shaper queue, half its heads held
calendar_granule_min         Granule of 1 tick, keys up to 300 ticks behind
                             local time, 16 meters shared by 64 queues
calendar_granule_trip        Granule of 32 ticks, near the check round trip,
                             answers after up to 56 cycles
calendar_late_pass           Passes answered up to 120 cycles late, deadlines
                             20 to 120 ticks after arrival, pops stalled
calendar_lag                 Keys 100,000 to 400,000 ticks behind local time
calendar_hold_wrap           Held heads with lagging keys while local time
                             wraps
===========================  ==================================================

Release latency is counted from the first cycle in which ``now`` reaches the
key to the cycle in which the release is accepted, for heads whose update
came at least 64 cycles before that. The results of ``make test`` are given
in the following table for the large build.

===================  =====  ==================  ===============  =======  ===========
Test                 Heads  Staged before key   Within 6 cycles  Maximum  Uncontested
===================  =====  ==================  ===============  =======  ===========
calendar_latency     120    120                 120              1        58, all at 1
calendar_random      3,168  3,168               3,168            5        0
calendar_full        1,549  1,549               1,548            9        0
calendar_coincident  4,287  4,287               2,299            25       0
===================  =====  ==================  ===============  =======  ===========

In calendar_coincident every head was staged before its key, and the delays
beyond 6 cycles are those of heads that wait behind others of the same key,
which leave at one per cycle, and behind cycles with ``release_ready`` low.
The test checks the release rule of 9.7 for every one of them.

The entry of a released frame into an empty transmission queue was measured
at the top level by the tests of the following table (make test). Latency is
counted from the first cycle in which local time reaches the key to the
cycle before ``tq_nonempty`` is seen asserted. In top_throughput_entry_large
every port runs at 64-byte line rate on random traffic, and shaped frames
are keyed 256 ticks after their arrival.

===========================  =======  =======  ============
Test                         Samples  Worst    Above 6
===========================  =======  =======  ============
top_release_flood_large      2,139    1        0
top_release_latency_large    600      4        0
top_throughput_entry_large   7,876    1        0
===========================  =======  =======  ============


10. Transmission selection
==========================

Transmission selection (cht_tx_select) chooses the next frame to dequeue.
Each port has eight traffic classes, and class 7 has the highest priority.
Every class runs one of three algorithms, chosen per port and class in
TBL_SHAPER: strict priority, credit-based shaper (CBS) or deficit round robin
(DRR). A time-aware gate per class, driven by the port's gate control list in
TBL_GATE, decides when the class may send. Each port offers one class, and
one of the offering ports wins per two-cycle slot in round-robin order. The
winner is sent to the queue manager as a dequeue request.

Selection stays close to wire time because a port is offered only while the
bytes it has dequeued but the MAC has not yet accepted are below its byte
limit. The unit keeps, per port, a projection of the time at which the wire
will be free in synchronized nanoseconds, and it forms the wire length of
every frame. The wire length drives the gates'
guard band, the credits and the deficits. Each port has an express and a
preemptable channel (section 13). This section describes the unit with
every class express, which is its state after reset, and section 13.4 gives
the rules that change when a class is preemptable.

After reset every class is a strict-priority class and every gate list is
disabled with all gates open, so the unit selects by strict priority alone.

The unit registers ``enable``, ``csr.active_bank``, ``sync_time`` and
``sync_time_valid`` before use. In this section the active bank of cycle k is
``csr.active_bank`` of cycle k - 1, and s and the valid bit of cycle k are
the low word of ``sync_time`` and ``sync_time_valid`` of cycle k - 1. The
timing of ``enable`` is given in 10.2.

10.1 Ports
----------

The ports are listed in the following table. All are synchronous to ``clk``.

=================  ====  =========================================================
Port               Dir   Function
=================  ====  =========================================================
enable             in    Selection allowed (initialization done)
csr                in    active_bank and the port registers (edit_mode,
                         byte_limit, holdover)
now                in    Local time in ticks
sync_time          in    Synchronized time in nanoseconds, 64 bits
sync_time_valid    in    Synchronized time is valid
tq_nonempty        in    Queue shows a head, from the queue manager
tq_head            in    Head records, from the queue manager
dequeue_valid      out   Dequeue request, valid/ready
dequeue_ready      in    Dequeue accepted
dequeue            out   Port, traffic class, edit mode and channel of the request
mac_bytes          in    Per port and channel, bytes reported by the editor of
                         the channel (0 to 8, 11.7)
frame_sent         in    Per port and channel, the last beat of a frame was
                         accepted on the channel's output stream (13.4)
tbl_req            in    Table request (section 3.6)
tbl_rsp            out   Table response, 0 except for TBL_SHAPER and TBL_GATE
gate_bank          out   Per port, the bank of the gate list the port runs
hold_request       out   Per port, MAC merge hold request (13.5)
port_allow         in    Per port and channel, the queue manager can take a
                         frame (13.3)
=================  ====  =========================================================

``mac_bytes``, ``frame_sent`` and ``port_allow`` are indexed [p][ch], with
channel 0 express and channel 1 preemptable. With every class express,
channel 1 carries no frame and only the express inputs of a port matter.

10.2 Selection
--------------

A selection is made in cycle c when ``enable`` was asserted in cycle c - 1,
no request is pending in c, and at least one port is offered in c. When
``enable`` is first asserted in cycle e after initialization, the first
selection can therefore be made in cycle e + 1 and shown from e + 2. The
request is shown on ``dequeue_valid`` and ``dequeue`` from cycle c + 1 and is
held until it is accepted. The first cycle in which a new selection can be made is the cycle
after the acceptance, so at most one dequeue is accepted per two cycles, and
the queue manager has already cleared the dequeued queue's ``tq_nonempty``
bit when the next selection looks at it. When ``enable`` was deasserted in
cycle c - 1, no selection is made in c and a pending request is withdrawn
from ``dequeue_valid`` in c.

The request carries ``dequeue.edit_mode``, which is ``csr.port[p].edit_mode``
of the winning port p as held in the selection cycle c. The value is held
with the request until it is accepted and does not follow a write that
reaches ``csr`` after cycle c. A withdrawn request is forgotten, and the next
selection reads the register again. The frame is charged (10.3) and edited
(section 11) in this mode, so the edit mode is fixed for each frame at its
selection.

Class t of port p (queue q = p * 8 + t) is eligible in cycle c when all of
the following hold.

* ``tq_nonempty[q]`` is asserted in c.
* Its gate admits it in c (10.7).
* If its algorithm is CBS, its credit held in c is 0 or more (10.5).

Port p is offered in cycle c when all of the following hold.

* At least one class of p is eligible in c.
* The outstanding count O(p) held during cycle c - 1 is below
  ``csr.port[p].byte_limit`` as read in c - 1. A limit of 0 keeps the port
  from ever being offered.
* No dequeue of p was accepted in cycles c - 3, c - 2 or c - 1. When the
  gate view of p in c is in the run state (10.7), no dequeue of p was
  accepted in cycles c - 8 to c - 1 either. These cover the latency of the
  outstanding count, the credits and the nanosecond projection.
* The port is not held by a rebase (10.4). It is held in resync when the
  valid bit of c is high, and when it is low while the gate view of p in c
  is in the run state.
* ``port_allow[p][0]`` is asserted in c. The queue manager deasserts it
  while the channel has 8 frames in flight (section 13.3).

The offered port p is given with one class, chosen in the following order
of precedence.

1. The gates, the credits and ``tq_nonempty`` decide which classes are
   eligible. An ineligible class is never offered.
2. The highest eligible class whose algorithm is strict priority or CBS.
   The two algorithms share one priority order by class number.
3. When no such class is eligible, the DRR class chosen by 10.6 among the
   eligible DRR classes. DRR classes are served only when no strict or CBS
   class is eligible.

Among the offered ports, the winner is the first in the order w + 1, w + 2,
... (modulo the number of ports), where w is the winner of the previous
selection. After reset the order starts at port 0.

10.3 Frame lengths
------------------

Two lengths are formed from the head record of a frame. Its length L includes
the FCS. The edited length E is the frame length after the port's tag change,
and the wire length W adds the 20 bytes of preamble, start delimiter and
inter-frame gap. The following table gives E.

===============  ==============  ====================
Edit mode        Tag present     Edited length E
===============  ==============  ====================
Transparent      either          L
Insert           no              L + 8
Insert           yes             L (tag updated)
Strip            no              L
Strip            yes             max(L - 8, 64)
===============  ==============  ====================

An edit mode value of 3 is treated as transparent. W = E + 20. For a
dequeued frame, E and W are formed with ``dequeue.edit_mode`` of the accepted
request (10.2), and this W is the one charged to credits and deficits and
added to the projection (10.4). The gate check of a waiting head (10.7)
forms W with ``csr.port[p].edit_mode`` of the cycle in which it checks.

10.4 Outstanding bytes and projected wire-free times
----------------------------------------------------

Each port keeps an outstanding count O(p) of 17 bits, which is 0 after reset.
For a dequeue of port p accepted in cycle H, E is added in cycle H + 2, and
the bytes shown on ``mac_bytes[p][0]`` are subtracted in the cycle in which
they are shown. With preemptable classes the count is kept per channel
(13.4). The bytes of a beat that the MAC accepts in cycle a are shown in
cycle a + 1 (section 11.7), so O(p) of cycle a + 2 is the first value without
them. Written as an update, O(p) in cycle k + 1 equals O(p) in cycle k minus
``mac_bytes[p][0]`` in cycle k, plus E when a dequeue of p was accepted in
cycle k - 2. The MAC must never report bytes of a frame that was not dequeued, so
O(p) never goes below 0. The limit must cover the loop from selection through
the read request and the packet buffer to the MAC, and the cycle of the byte
report. Because a port is offered while O(p) is below the limit, a port with
frames of at least the limit keeps the line busy when the loop takes no longer
than the limit's transmission time (74 cycles for 192 bytes at 10 Gb/s). With
64-byte frames three frames are in flight, which covers 97 cycles. The reset
value of 192 bytes kept a 10 Gb/s port at full rate with 64-byte frames and a
packet-buffer latency of 64 cycles (``top_line_rate_latency``, ``make test``).

Each port keeps a projected wire-free time X(p) in nanoseconds of
synchronized time, with 32 integer bits compared modulo 2^32 with the low
word of ``sync_time`` (s, see above) and 16 fraction bits. Its value is 0
after reset. The gates use G(p) = ceil(X(p)), the whole nanosecond at or after
it. A frame's nanosecond duration is N = W * ns_per_byte / 2^16, an exact
product with 16 fraction bits, with ns_per_byte the port's Q8.16 value in the
gate configuration of the bank the port runs (10.8), read in cycle H + 2.
For a dequeue accepted in cycle H outside resync (see below), X(p) equals
B + N from cycle H + 6. With A the start time that the gate check formed
for the port in the selection that led to the dequeue (10.7), the base B is
X(p) as held in cycle H + 4 when A is at most G(p) of that cycle, compared
modulo 2^32, and A otherwise.
On a busy line A equals G(p), which is X(p) rounded up, so the base is then
X(p) itself to avoid adding the rounding once per frame. Because N is not
rounded either, X(p) gains nothing on a busy line from one frame to the next,
and G(p) lies less than 1 ns after X(p). G(p) is stale in cycle k when
G(p) minus s of cycle k, modulo 2^32, is 2^30 or more, and in every cycle
without an update or a rebase a stale X(p) is set to s of that cycle with a
zero fraction.

A step of synchronized time (10.11) leaves X(p) in a time base that no
longer holds, so every projection is rebased after it. The unit enters
resync at reset and in the cycle after every cycle whose valid bit is low.
In resync no dequeue update is made to X(p). The rebase starts after the
first cycle r in resync whose valid bit is high, in which no request is
shown and no dequeue was accepted in cycles r - 5 to r - 1. From cycle
r + 6 + p, port p (from 0 to CFG.ports - 1) holds the exact value with 16
fraction bits X(p) = s + lead + (O(p) + 20 * floor(O(p) / 64) + 20) *
ns_per_byte / 2^16, with O(p), s, lead and ns_per_byte of bank b as held in
cycle r + 1 + p. Resync ends in cycle
r + CFG.ports + 8, and a cycle with the valid bit low starts it again.
Every frame counted in O(p) except one partly sent holds at least 64 bytes,
and lead covers a frame that has not yet reached the MAC, so the rebased
X(p) is not earlier than the end of the wire time still owed.

10.5 Credit-based shapers
-------------------------

A CBS class has a credit C in bytes, a signed number with 18 integer and 16
fraction bits, which is 0 after reset. Its parameters come from its TBL_SHAPER
entry in the active bank: the idle slope I in bytes per
tick (unsigned Q8.16), hi_credit H and lo_credit L in whole bytes (unsigned,
16 bits each). The credit accrues whenever local time advances, whether or
not the port transmits, and a dequeued frame is charged its whole wire length
W at once. This is the 802.1Q credit rule (IEEE 802.1Q, clause 8.6.8.2)
integrated over each frame. The send slope is not a separate parameter. Over
the wire time of a frame the credit falls by W minus the idle accrual of that
time, which equals the send slope (idle slope minus port rate) integrated
over that time.

A class is backlogged in cycle k when ``tq_nonempty[q]`` was asserted in
k - 1 or a dequeue of q was accepted in k - 2, k - 3 or k - 4. Local time
advances in cycle k when ``now`` of cycle k - 1 differs from ``now`` of cycle
k - 2. Let a = I when local time advances in k and a = 0 otherwise. The
credit C held in cycle k gives the credit held in cycle k + 1 by the first
rule that applies.

1. Charge. If a dequeue of q was accepted in cycle k - 2, the result is
   max(C + a - W, -L). The hi_credit limit is not applied in this cycle.
2. Backlogged. The result is min(C + a, H).
3. Not backlogged and C below 0. The result is min(C + a, 0).
4. Otherwise the result is 0.

A class whose algorithm in the active bank is not CBS holds C = 0. The
credit is compared with 0 for eligibility in the cycle in which it is held,
and the charge of a dequeue is seen by every selection from H + 3.

The long-run rate of a CBS class follows its idle slope. Take an interval in
which the class stays backlogged, its credit never reaches H, L is at least
the largest W, and the class is not held by its gate, by higher classes or by
the byte limit for more than the time its credit needs to reach 0. Then the
wire bytes S dequeued from the class and the number of ticks T in the
interval satisfy abs(S - I * T) <= H + W_max, with W_max the largest wire length
in the interval. For example a class of 64-byte frames on an insert-mode port
(W = 92) with I = 0.5 bytes per tick and a fast MAC is dequeued exactly once
every 184 ticks (``tx_select_cbs_insert``, ``make test``).

10.6 Deficit round robin
------------------------

The DRR classes of a port share one level below the strict and CBS classes.
Each DRR class has a deficit D in bytes, a signed 18-bit integer that
saturates at -2^17 and 2^17 - 1, and each port has a pointer r to the class
it serves, both 0 after reset. The quantum Q (unsigned, 16 bits) comes from
the class's TBL_SHAPER entry in the active bank.

When port p offers a DRR class in cycle c, the class is chosen as follows.
If class r is an eligible DRR class and D(r) is 0 or more, class r is offered
and the offer is not a visit. Otherwise the offered class n is the first
eligible DRR class in the order r + 1, r + 2, ..., r + 8 (modulo 8, so r
itself comes last), and the offer is a visit.

A dequeue of a DRR class n accepted in cycle H updates the port as follows.

* If the offer was a visit, r becomes n in cycle H + 1 and D(n) becomes
  D(n) + Q(n).
* In cycle H + 2 the frame's wire length is subtracted, so D(n) becomes
  D(n) - W from cycle H + 3.

In every cycle in which a DRR class is not backlogged (10.5), its deficit is
set to 0. A class whose algorithm is not DRR holds D = 0.

When every quantum is at least the largest wire length, a visited class
always starts with a deficit of 0 or more and sends at least one frame per
visit. Over R complete rounds in which a set of DRR classes stays
backlogged and eligible, the wire bytes of class n are R * Q(n) within one
largest wire length plus Q(n). For example two classes with quanta of 1,000
and 3,000 bytes share the port's DRR bandwidth 1 to 3 (``tx_select_drr``,
``make test``). A quantum smaller than the largest wire length still gives
one frame per visit, so shares then follow frame counts rather than quanta.

10.7 Time-aware gates
---------------------

Every port runs a gate control list on synchronized time. A list has 1 to 16
entries (last_entry + 1 = n). Entry i holds a gate-state mask, whose bit t
opens the gate of class t, and an interval in nanoseconds. A cycle of the
list starts at time T0 and lasts the cycle time. Entry i (for i < n - 1) ends
at its start plus its interval, and the next entry starts there. The last
entry ends at the end of the cycle (T0 + cycle time), whatever its interval,
and the next cycle starts at that time. Times below are 64-bit nanoseconds
for the start of a list, and 32-bit values compared modulo 2^32 with the low
word s of ``sync_time`` once a list runs.

Each port's gate engine is in one of three states, with the bank b that it
uses.

=====  ==========================================================================
State  Behaviour
=====  ==========================================================================
idle   No list runs. b follows the active bank with one cycle of delay.
       When b equals the active bank, the list of bank b is enabled, the
       valid bit is set and no fetch of the port is in flight, the engine
       enters wait with start time T0 = base_time of b.
wait   Entry 0 of bank b is fetched. When the registered ``sync_time``
       (64 bits) is T0 or later and entry 0 is known, the engine enters run
       with entry 0 as the current entry. An active bank other than b returns
       it to idle. A fetch of entry 0 not yet made is then dropped, and one
       in flight is discarded.
run    The current entry and its end time E set the gates. When s reaches E
       (modulo 2^32) and the following entry is known, that entry becomes
       current.
=====  ==========================================================================

In every state, a clear valid bit returns the engine to idle. In the
idle and wait states the gates take the port's hold_mask of bank b and no
guard band applies. ``gate_bank[p]`` is b.

Entering an entry fetches the entry that follows it from the list RAM. After
entry i < n - 1 the next entry is i + 1 of the same bank. After the last
entry the next entry is entry 0 of a new cycle, and its bank b' is the
active bank of the cycle in which the port entered the last entry.
The new cycle starts at the end of the old one and lasts the cycle time of b'.
When the list of b' is disabled, the engine returns to idle at the end of the
old cycle instead. A swap before the port enters the last entry of its cycle
therefore takes effect at the next cycle start, and a swap during the last
entry at the cycle start after it. A port's base_time is used only when the
port leaves idle. The
engine leaves idle again at once if the active bank's list is enabled.

The list RAM is shared by all ports and is read once per entry change.
Fetches take every second cycle of the RAM, one port at a time in round-robin
order, so the following entry is known at most 2 * CFG.ports + 6 cycles
after the entry change (38 cycles in the large build, about 80 ns). An entry
that ends before the entry after it is known stays current until then, while
the guard band keeps every class of it from starting a frame that ends after
its end time. The time base of the next entries is not shifted by such a
delay.

A start time in the past is allowed up to 2^30 ns. The engine then enters run
at once and steps through the entries already past, one per fetch, and every
gate check against a past end time fails until it has caught up.

10.7.1 Gate check and guard band
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A class is admitted by its gate in cycle c when the gate view of its port in
c, which is the engine state of cycle c - 4, allows it:

* In the idle and wait states, when bit t of hold_mask is set.
* In the run state, when bit t of the current entry's mask is set,
  ``tq_nonempty[q]`` was also asserted in c - 1, and the head W formed in
  cycle c - 1 is at most the budget of the class formed in c - 1.

The budget of a class is formed from the engine state X of cycle c - 4 and
s of cycle c - 4, as follows.

1. The start time A = max(G(p) of cycle c - 3, s + lead), modulo 2^32, with
   lead the port's value of bank b. With preemptable classes each channel
   has its own start time (13.4).
2. The close time is the end of the entry after the current one when that
   entry is known, has bit t set, and is not a return to idle. Otherwise it
   is the end E of the current entry. A window that continues past the
   entry after the current one is therefore seen as closing at the end of
   that entry.
3. The remaining time R = close - A modulo 2^32, taken as 0 when bit 31 is
   set and as 65,535 when above 65,535.
4. The budget is min(floor(R * bytes_per_ns / 2^12), 65,535) bytes, with
   bytes_per_ns the port's unsigned Q4.12 value of bank b.

The selection records A of the offered port, and a dequeue uses it in G(p)
(10.4). When bytes_per_ns * ns_per_byte / 2^28 is at most 1, every frame that
passes the check has a projected end A + N at or before the close time. The
guard band is therefore exact for the projection. Frames on the wire also end
in their window when the projection is not early, which requires lead to
cover the loop from the selection to the MAC's first byte plus 9 cycles of
selection latency, and the MAC to send at the port's line rate. The rebase
of 10.4 keeps the projection from being early across a step of synchronized
time, so this holds for every frame selected after a step. Frames sent
through the hold mask in the idle and wait states also advance G(p). A MAC
that reports bytes faster than the line rate in those states can therefore
leave G(p) past the close times of the first entries, and those entries admit
no frame until s reaches G(p). The reset
values are 0.8 ns per byte (ns_per_byte 0x00_CCCC) with 1.25 bytes per ns
(0x1400) in the large build, and 3.2 ns per byte (0x03_3333) with 0.3125
bytes per ns (0x0500) in the small build.

10.8 Tables
-----------

Both tables are banked. Writes and reads use the bank in ``tbl_req.bank``.
Selection, credits and deficits use the active bank, and a gate engine uses
its own bank b. The unit answers a request with table_id
TBL_SHAPER or TBL_GATE and leaves ``tbl_rsp`` at 0 for every other table.

A request is taken in the first cycle in which ``tbl_req.valid`` is asserted
for one of the two tables and no earlier request is in progress.
``tbl_rsp.done`` is asserted for one cycle, 3 cycles after the request was
taken. A read returns the entry with every unused bit 0, and a write returns
``rdata`` = 0. A write to an index outside the table is ignored and a read of
such an index returns 0. Both are answered as usual.

The TBL_SHAPER index is p * 8 + t for port p and class t, up to
CFG.ports * 8 - 1. The entry is placed as follows. Every field is 0 after
reset, so every class starts as strict priority.

================  ===========  ======================  ========================
Field             Entry bits   Window word, bits       Meaning
================  ===========  ======================  ========================
algorithm         [1:0]        TBL_DATA[0] [1:0]       0 strict, 1 CBS, 2 DRR,
                                                       3 strict
preemptable       [2]          TBL_DATA[0] [2]         Preemptable channel (13)
idle_slope        [55:32]      TBL_DATA[1] [23:0]      Bytes per tick, Q8.16
hi_credit         [79:64]      TBL_DATA[2] [15:0]      Bytes
lo_credit         [95:80]      TBL_DATA[2] [31:16]     Bytes, credit floor -L
quantum           [111:96]     TBL_DATA[3] [15:0]      Bytes
================  ===========  ======================  ========================

The TBL_GATE index is p * 32 + k. Indexes k = 0 to 15 hold the list entries,
index k = 16 the schedule and index k = 17 the port timing. Every other k is
outside the table. The list entries are placed as follows. They are not
cleared at reset, and each must be written before a list that uses it is
enabled.

================  ===========  ======================  ========================
Field             Entry bits   Window word, bits       Meaning
================  ===========  ======================  ========================
mask              [7:0]        TBL_DATA[0] [7:0]       Bit t opens class t
hold              [8]          TBL_DATA[0] [8]         Hold level (13.5)
interval          [63:32]      TBL_DATA[1] [31:0]      Nanoseconds
================  ===========  ======================  ========================

The schedule entry (k = 16) is placed as follows.

================  ===========  ======================  ========================
Field             Entry bits   Window word, bits       Reset
================  ===========  ======================  ========================
base_time         [63:0]       TBL_DATA[1:0]           0, nanoseconds
cycle_time        [95:64]      TBL_DATA[2] [31:0]      0, nanoseconds
last_entry        [99:96]      TBL_DATA[3] [3:0]       0, list of 1 entry
list_enable       [100]        TBL_DATA[3] [4]         0, list disabled
================  ===========  ======================  ========================

The port timing entry (k = 17) is placed as follows.

================  ===========  ======================  ========================
Field             Entry bits   Window word, bits       Reset
================  ===========  ======================  ========================
hold_mask         [7:0]        TBL_DATA[0] [7:0]       0xFF, all gates open
lead              [47:32]      TBL_DATA[1] [15:0]      0, nanoseconds
ns_per_byte       [87:64]      TBL_DATA[2] [23:0]      build value (10.7.1)
bytes_per_ns      [111:96]     TBL_DATA[3] [15:0]      build value (10.7.1)
================  ===========  ======================  ========================

10.9 Operations that meet
-------------------------

Operations in one cycle are resolved as follows.

* A table write to TBL_SHAPER or to the schedule or port timing of TBL_GATE
  takes effect in the cycle after it is taken. A selection, credit or
  deficit update or gate engine step in the cycle in which it is taken uses
  the old value, and every later one uses the new value.
* A table write of a list entry and a fetch never meet on the RAM, because
  table accesses take the cycles that fetches leave free. A fetch issued
  after the write's ``done`` returns the new entry. A fetch issued between
  the request and ``done`` may return either.
* A swap (``csr.active_bank`` inverted) during a table operation leaves the
  operation on the bank it was issued with. Selection, credits and deficits
  use the new bank from the cycle after ``csr.active_bank`` changes. Credits and
  deficits are kept across the swap, and the new H, L and Q apply from that
  cycle.
* An acceptance and a charge of one DRR class in one cycle (a visit of a
  class still being charged for its previous frame) cannot occur, because a
  port is not offered within 3 cycles of its last acceptance.

10.10 Reset
-----------

While ``rst_n`` is low, ``dequeue_valid`` and ``tbl_rsp.done`` are low.
Reset sets every credit, deficit, pointer, outstanding count and projection
to 0, clears every frame in flight, sets ``hold_request`` low, every gate
engine to idle with b = 0, and every table field to its reset value. The unit leaves reset in resync, so the first cycles with the valid
bit high rebase every projection and hold every port (10.4). The list RAM is not cleared. The first table request can be taken in
the first cycle after ``rst_n`` rises.

10.11 Rules for the user
------------------------

The following rules must hold.

* The queue manager deasserts ``tq_nonempty`` of a queue in the cycle after
  it accepts a dequeue of that queue and keeps it deasserted until the
  queue's next head is loaded. ``tq_head`` is read while ``tq_nonempty`` is
  asserted. Assertions in the unit check that no queue is dequeued twice
  without its ``tq_nonempty`` bit having been seen deasserted in between, and
  that O(p) never goes below 0.
* A request is accepted within 2 cycles of being shown, as the queue manager
  does. A longer wait lets time pass after the gate check.
* Software writes only the shadow bank. A write to the bank in use applies at
  once, mid-cycle for a running gate list.
* ``sync_time`` advances by less than 2^20 ns per cycle and never steps back
  while ``sync_time_valid`` is asserted. A step is made with
  ``sync_time_valid`` low for at least one cycle, which restarts every list
  at its base time and rebases every projection (10.4).
* cycle_time is below 2^30 ns. Every interval, and the last entry's share of
  the cycle, is at least 128 ns, so the following entry is known before the
  current one ends. The intervals of entries 0 to n - 2 add up to less than
  the cycle time.
* bytes_per_ns * ns_per_byte / 2^28 is at most 1.
* A CBS class needs lo_credit of at least the largest wire length, or a
  large frame's charge is cut at -L and the class sends above its slope.
  idle_slope must be below the port's rate in bytes per tick.
* A DRR quantum of at least the largest wire length (1,550 bytes for a
  1,522-byte frame in insert mode) makes the shares follow the quanta.

11. Egress editor
=================

Every egress port has an editor (``cht_editor``) for each of its two
channels between the packet buffer and the MAC, on ``s_axis_t*`` and
``m_axis_t*`` for the express channel and on ``s_axis_pre_t*`` and
``m_axis_pre_t*`` for the preemptable channel (section 13). The two editors
are identical and independent, and this section describes one of them. The
queue manager hands the editor one job per frame dequeued for its port and
channel, and the editor pairs each job with the next frame that the packet
buffer streams on its channel. Depending on the edit mode that the job
carries, the frame passes unchanged, receives the delay tag, has its
existing tag updated, or loses its tag. In the two editing modes the editor checks the received FCS
and writes a new one, which is inverted when the frame arrived in error.

11.1 Ports
----------

The ports of one editor are listed in the following table. All of them are
synchronous to ``clk``.

================  ====  =====  ==================================================
Port              Dir   Width  Function
================  ====  =====  ==================================================
clk               in    1      Core clock
rst_n             in    1      Asynchronous reset, active low, ARESETn of both streams
tag_ethertype     in    16     EtherType of the delay tag (csr.tag_ethertype)
now               in    32     Local time in ticks
job_valid         in    1      Job offered by the queue manager
job_ready         out   1      Job accepted
job               in    job_t  Job record (cht_job_t)
s_axis_tvalid     in    1      Frame data from the packet buffer
s_axis_tready     out   1
s_axis_tdata      in    64
s_axis_tkeep      in    8
s_axis_tlast      in    1
s_axis_tuser      in    1      Read error
m_axis_tvalid     out   1      Frame data to the MAC
m_axis_tready     in    1
m_axis_tdata      out   64
m_axis_tkeep      out   8
m_axis_tlast      out   1
m_axis_tuser      out   1      Abort
mac_bytes         out   4      Bytes of the frame's charge, one cycle late (11.7)
fcs_error         out   1      Event pulse, received FCS wrong
read_error        out   1      Event pulse, packet buffer read error
length_error      out   1      Event pulse, received byte count differs from the job
================  ====  =====  ==================================================

11.2 Frame streams
------------------

Both frame streams are AXI4-Stream with 64-bit ``tdata``. Byte 0 of a frame
is carried in ``tdata[7:0]`` of its first beat, byte 1 in ``tdata[15:8]``,
and so on. ``tkeep`` is contiguous from bit 0 and has at least one bit set.
Every beat except the last of a frame is full. Frames on both streams include
the FCS, which is the Ethernet CRC-32 of all bytes before it, sent least
significant byte first. The received byte count R of a frame is the number
of ``tkeep`` bits set over all its beats.

On the input stream ``tuser`` marks a read error in the packet buffer. It is
sampled on every beat, and one marked beat marks the whole frame. On the
output stream ``tuser`` is the abort flag for the MAC. It is only ever
asserted on the last beat of a frame.

The editor accepts one input beat and sends one output beat per cycle
without limit, and both sides can stall at any time.

11.3 Jobs
---------

The editor holds up to 8 jobs in a FIFO, and ``job_ready`` is high while the
FIFO has room. Jobs are paired with frames in order, the oldest waiting job
with the next frame on ``s_axis``. A frame whose job has not yet arrived
waits, and no output beat of it is sent before its job is present. The editor
reads the job fields listed in the following table and ignores the others.

=================  =====  ========================================================
Field              Width  Use
=================  =====  ========================================================
length             14     Frame length in bytes including FCS, as stored
t1                 32     Start of the delay measurement in ticks
tag_present        1      The stored frame carries a delay tag at byte offset 12
edit_mode          2      Edit mode of the frame, read at its selection (10.2)
marked             1      Flags bit 7
shaped             1      Flags bit 6
latency_class      2      Flags bits 1:0
=================  =====  ========================================================

The editor trusts ``tag_present`` and does not inspect the EtherType found
at byte offset 12. The frame is edited in the mode of ``job.edit_mode``, and
the value 3 acts as transparent. A change of ``csr.port[p].edit_mode``
therefore reaches the editor only through the jobs of frames selected after
it. ``tag_ethertype`` is sampled in the cycle in which the first beat of a
frame is accepted on ``s_axis`` and applies to that whole frame.

11.4 Delay tag
--------------

The delay tag is 8 bytes long and is placed at byte offset 12, where it
shifts the original EtherType and everything after it by 8 bytes. Its fields
are given in the following table. Multi-byte fields are big-endian.

=======  ==================================================================
Bytes    Content
=======  ==================================================================
12-13    EtherType, the value of ``tag_ethertype``
14       Flags: bit 7 marked, bit 6 shaped, bits 1:0 latency class, others 0
15       Reserved, 0
16-19    Delay in ticks
=======  ==================================================================

The delay is formed from two times. t2 is the value of ``now`` in the cycle
in which the MAC accepts the first output beat of the frame, and t1 comes
from the job. The editor writes d = (t2 - t1) modulo 2^32 when bit 31 of d
is clear, and 0xFFFF_FFFF when it is set. A frame that waited 2^31 ticks or
more, or whose t1 lies after t2, therefore carries the saturated value. The
delay field lies in the third output beat, which is formed only after the
first beat has been accepted.

The idle condition of a time load (3.3.3) does not wait for the editors, so a
frame whose read request left before a time load carries a delay measured
across the load. Software that needs every tag in one time base waits until
the egress ports have drained before it loads the time.

11.5 Edit modes
---------------

The action taken on a frame depends on ``job.edit_mode`` and
``job.tag_present``. The following table lists the actions and the length of
the frame that leaves, in which L is the larger of ``job.length`` and 64.

=============  ===========  ================================================  ====================
Mode           tag_present  Action                                            Output length
=============  ===========  ================================================  ====================
Transparent    either       Frame passed byte for byte, FCS untouched         R
Insert         0            Tag inserted at offset 12, new FCS                L + 8
Insert         1            Flags, reserved and delay fields rewritten,       L
                            EtherType kept, new FCS
Strip          1            8 bytes at offset 12 removed, padded, new FCS     max(L - 8, 64)
Strip          0            Frame passed with a new FCS                       L
=============  ===========  ================================================  ====================

In the two editing modes the frame is edited as a sequence of data bytes.
The received data are the first R - 4 bytes of the frame, or none when R is
less than 4, and the last four received bytes are the old FCS. The output
data are built from the received data by the edit of the table, and are then
cut or extended to the output length minus 4 bytes. Bytes beyond the end of
the received data read as 0, so a short frame is padded with zero bytes
before its new FCS, and data beyond the output length are dropped. The output
length is therefore set by the job and the mode alone. For every job length
of at least 64 bytes it is the edited length that transmission selection
uses for the wire length. The new FCS is the CRC-32 of the output data, and
it is inverted (each bit complemented) when the frame has a FCS, read or
length error as defined in 11.6.

With these rules a frame too short to hold the tag offset is still edited
in full. In insert mode the tag is written at offset 12 behind zero bytes,
and a tag that is stripped or rewritten reads as zeros where the received
frame ended early. Such a frame always carries a length error unless its
job length is below 64 bytes, which the stream filter never passes.

The stream filter checks an untagged frame against MAX_FRAME with the
insert mode of its egress port at filtering (4.2), whereas the editor uses
the mode read at the frame's selection. A frame that is filtered in another
mode and selected in insert mode can therefore leave up to 8 bytes longer
than MAX_FRAME. Software that needs the limit to hold on the wire changes a
port to insert mode only while none of its frames is queued.

11.6 Frame errors
-----------------

The editor checks every frame in every mode and reports three kinds of
error, which are defined in the following table.

==============  =======================================================================
Event           Condition
==============  =======================================================================
fcs_error       R is less than 4, or the last four received bytes, least significant
                byte first, are not the CRC-32 of the R - 4 bytes before them
read_error      ``s_axis_tuser`` was high on at least one beat of the frame
length_error    R differs from ``job.length``
==============  =======================================================================

Each event output is high for exactly one cycle per frame with that error,
in the cycle after the MAC accepts the last beat of the frame. Several
outputs can be high in the same cycle.

In insert and strip modes an erroneous frame leaves with its new FCS
inverted, and ``m_axis_tuser`` stays low. In transparent mode the FCS is not
touched, so a frame with a bad FCS leaves with it. A transparent frame with
a read or length error is aborted instead: ``m_axis_tuser`` is high on its
last beat. No other frame asserts ``m_axis_tuser``.

11.7 Byte reporting
-------------------

Transmission selection adds the edited length E of every dequeued frame
(section 10.3) to the outstanding count of its port and subtracts what the
editor reports on ``mac_bytes``. The editor therefore reports, for every
frame, a total of exactly its charge C, which is E formed from
``job.length``, ``job.tag_present`` and ``job.edit_mode``. ``mac_bytes`` is
driven from a flip-flop, and the count of each cycle k, given in the
following table, appears on it in cycle k + 1.

===============================================  ===================================
Cycle k                                          Count
===============================================  ===================================
MAC accepts a beat of the frame                  The smaller of the beat's ``tkeep``
                                                 count and the part of C not yet
                                                 counted
Shortfall cycle after the last beat (see below)  8, or the remainder of S in the
                                                 final shortfall cycle
Any other cycle                                  0
===============================================  ===================================

When the last beat is accepted with S bytes of C still uncounted, the
shortfall S is counted in the S / 8 cycles (rounded up) that directly follow.
``m_axis_tvalid`` is low in these cycles, and the next frame's first beat is
presented after them. The last count of a frame can therefore be shown in the
cycle in which the next frame's first beat is accepted. A frame shorter than C
leaves only in transparent mode, when R is less than ``job.length``. A frame
longer than C leaves in transparent mode when R is greater than
``job.length``, and in insert mode and untagged strip mode when the job length
is below 64 bytes, because the frame is padded. The bytes beyond C are sent
but not reported.

Transmission selection charges the frame in the mode that the job carries,
so the reported total equals the charge added to the outstanding count for
every frame, whatever is written to ``PORT_EDIT_MODE`` while frames are in
flight.

11.8 Throughput and latency
---------------------------

The editor needs no idle cycle between frames. When the job is present and
neither stream stalls, a frame occupies the editor for the larger of its
input and output beat counts in every mode. Back-to-back 64-byte frames
therefore pass at one beat per cycle (8 cycles per frame), tagged or not,
except in insert mode without a tag. A 64-byte frame in insert mode without
a tag takes 9 cycles, as does a 72-byte tagged frame in strip mode, which is
far below the 32 cycles that a 64-byte frame occupies on a 10 Gb/s line. A
frame with a shortfall of S bytes (section 11.7) occupies the output for
S / 8 further cycles, rounded up.

A frame's first output beat is presented 4 cycles after its first input beat
is accepted, and 5 cycles in strip mode, when the editor was idle, the job
is present, the second input beat (if any) follows in the next cycle and the
MAC is ready. The extra cycle in strip mode lets the editor see the beat
after the one it edits, which a strip needs in order to close the tag gap.
Between back-to-back frames in strip mode this cycle is not repeated. A
frame in strip mode that directly follows a frame in another mode, with no
idle input cycle between them, can start one cycle later than the figures
above.

The following table lists the figures measured by ``make test``.

=============================================  =======  ====================================
Figure                                         Cycles   Test
=============================================  =======  ====================================
64-byte frame in strip mode, back to back      8        ``editor_strip_rate_large``,
                                                        ``editor_strip_rate_small``
First-beat latency, transparent and insert     4        ``editor_b2b_large``,
                                                        ``editor_b2b_small``
First-beat latency, strip                      5        ``editor_b2b_large``,
                                                        ``editor_b2b_small``
=============================================  =======  ====================================

The strip rate tests send 48 frames of 64 stored bytes, tagged and untagged
mixed, and check that every frame takes 8 cycles. The ``editor_b2b``
tests also check the cycles per frame of every mode with and without a tag
at lengths 64 to 80 and 1,514 to 1,522 bytes.

11.9 Reset
----------

``rst_n`` is the ARESETn of both frame streams. While it is low,
``s_axis_tready``, ``job_ready`` and ``m_axis_tvalid`` are low, the event
outputs are low and ``mac_bytes`` is 0. Reset discards every job, every
partial frame held in the editor and any charge not yet reported, including a
count of the cycle before the reset. ``mac_bytes`` is also 0 in the first
cycle after ``rst_n`` rises. The first input beat after reset starts a new
frame, which is paired with the first job accepted after reset, and the first
output beat after reset starts a new frame. ``s_axis_tready`` and
``job_ready`` also stay low in the first cycle after ``rst_n`` rises.


12. Statistics
==============

The statistics unit (cht_stats) counts events that it observes at the
boundaries of the other units and keeps the counts in RAMs. Each writing
path has RAMs of its own, so no counter RAM is asked for two updates in one
cycle. Software reads and writes the counters through the table window
(3.6) as tables 8, 9 and 10. Every counter is an unsigned number that wraps
to 0 at 2^width, so software takes the difference of two reads modulo
2^width.

12.1 Counters
-------------

The counters and the events that increment them are listed in the following
table. A handshake is a cycle in which valid and ready are both high.

==================  ============  ===========================================
Counter             Increment     Event
==================  ============  ===========================================
Admitted frames     1             Admission event (``admit_valid``) with
                                  admitted = 1 and stream_valid = 1, entry
                                  ``admit.stream``
Admitted bytes      admit.length  The same event
Marked frames       1             The same event with marked = 1
Dropped frames      1             Handshake on the block's discard port with
                                  stream_valid = 1, entry ``discard.stream``,
                                  whatever the reason
Enqueued            1             Admission event with admitted = 1 and
                                  shaped = 1, entry ``admit.sq``
Released            1             Release handshake between calendar and
                                  queue manager, entry ``release_entry.sq``
Late tags           1             Late event of the regulator (``late_valid``),
                                  entry ``late_sq``
Hold re-checks      1             Head check answer with pass = 0
                                  (``check_rsp_valid``), entry
                                  ``check_rsp.sq``
Dequeued frames     1             Job handshake between queue manager and
                                  editors, entry job.port * 8 +
                                  job.traffic_class
Dequeued bytes      job.length    The same handshake
==================  ============  ===========================================

An event whose stream is CFG.streams or more is not counted. A refused
admission (admitted = 0) counts only as a dropped frame, when its discard
leaves the block. A discard of any reason, including head expiry, counts
once, in the cycle of its handshake on the discard port. Frame lengths are
the descriptor lengths in bytes, including the FCS and without the delay tag.
Late events and hold re-checks come from the regulator and the meter engine,
so these counters stay at 0 in a build without those units.

12.2 Table entries
------------------

Each object has one entry of 128 bits, so one table read returns all its
counters together. The entry layouts are given in the following table.
Reserved bits read as 0 and are ignored by writes.

==============  =======  =============  ===========  ======================
Table           Index    Entry bits     Width        Counter
==============  =======  =============  ===========  ======================
TBL_STAT_ADMIT  stream   [31:0]         32           Admitted frames
TBL_STAT_ADMIT  stream   [71:32]        40           Admitted bytes
TBL_STAT_ADMIT  stream   [99:72]        28           Marked frames
TBL_STAT_ADMIT  stream   [127:100]      28           Dropped frames
TBL_STAT_SQ     sq       [31:0]         32           Enqueued
TBL_STAT_SQ     sq       [63:32]        32           Released
TBL_STAT_SQ     sq       [95:64]        32           Late tags
TBL_STAT_SQ     sq       [127:96]       32           Hold re-checks
TBL_STAT_TQ     tq       [31:0]         32           Dequeued frames
TBL_STAT_TQ     tq       [79:32]        48           Dequeued bytes
TBL_STAT_TQ     tq       [127:80]       reserved
==============  =======  =============  ===========  ======================

The tables have CFG.streams, shaper_queues(CFG) and tx_queues(CFG) entries
(4,096, 1,024 and 128 in the large build, 1,024, 256 and 64 in the small
build). Shaper queue sq and transmission queue tq are numbered as in sections
7 and 8.

The widths are chosen so that no counter wraps in less than about one second
at the highest sustained rate of its event, which is one event per two-cycle
slot for every counter of frames (240 M per second), and 20 GB per second of
admitted or dequeued bytes in the large build. The shortest wrap times are
then 1.1 s for marked and dropped frames, 8.9 s for hold re-checks at one per
cycle, 17.9 s for the other frame counters and 55 s for admitted bytes.
Software must read every entry it follows at least once in each such
interval.

12.3 Ports
----------

The ports of cht_stats are listed in the following table. All are
synchronous to ``clk``. Every event input is a one-cycle pulse that the top
forms from the handshake or event named in 12.1, so the unit never holds a
ready low and never stalls the datapath.

=================  ====  ===================  ===================================
Port               Dir   Type                 Function
=================  ====  ===================  ===================================
clk, rst_n         in                         Core clock and reset
init_done          out   1                    Counters cleared, tables served
admit_valid        in    1                    Admission event
admit              in    cht_admit_event_t    Admission decision
drop_valid         in    1                    Handshake on the discard port
drop               in    cht_discard_t        Discard record of that handshake
release_valid      in    1                    Release handshake
release_sq         in    sq_t                 Shaper queue of the release
late_valid         in    1                    Late event of the regulator
late_sq            in    sq_t                 Shaper queue of the late frame
recheck_valid      in    1                    Head check answer with pass = 0
recheck_sq         in    sq_t                 Shaper queue of the held head
job_valid          in    1                    Job handshake
job                in    cht_job_t            Job of that handshake
tbl_req, tbl_rsp   in,   table bus            Tables 8, 9 and 10
                   out
=================  ====  ===================  ===================================

12.4 Update rate
----------------

Every path takes the events of its source without loss, which are up to one
per cycle from the discard port, releases, late events, head check answers
and jobs, and one per slot from admission. Events of different paths never
meet on a RAM, so all events of one cycle are counted, including several
events on one entry. Each counter is kept in two or three one-port RAMs
(lanes), whose values are added when the entry is read. The paths whose
events can come in every cycle have three lanes, and the admission and
enqueue paths, whose events come at most once per slot, have two.

12.5 Table access
-----------------

The unit answers requests with table_id 8, 9 or 10 and leaves ``tbl_rsp`` at
0 for every other table. It takes a request in the first cycle in which it
is valid, initialization has ended and no earlier request is in progress,
and it asserts ``tbl_rsp.done`` for one cycle at most 8 cycles after
``tbl_req.valid`` rose. Table requests never wait for traffic and never delay
an event, so a run-time APB read of a counter waits at most 8 core cycles
longer than a read of a table that is not busy.

A read returns the entry in ``rdata`` with reserved bits 0. It counts every
event that occurred before the cycle in which ``tbl_req.valid`` rose and no
event that occurred after ``done``. An event in between may or may not be
counted, and the counters of one entry may be taken in different cycles of
that window. Because TBL_DATA is loaded with the whole entry at ``done``,
the four APB reads of TBL_DATA return one snapshot, and a wide counter is
never torn between two reads. Reads do not clear the counters.

A write loads every counter of the entry with its field of ``wdata``. An
event of that entry that occurs between the rise of ``tbl_req.valid`` and
``done`` is either added to the written value or lost. Events before the
rise are overwritten, and events after ``done`` are added. A write answers
with ``rdata`` = 0. A read or write of an index of the table size or more is
answered as usual, and the read returns 0 while the write changes nothing.

12.6 Reset and initialization
-----------------------------

While ``rst_n`` is low, ``tbl_rsp`` is 0 and ``init_done`` is low. After
``rst_n`` rises the unit writes 0 into one index of every counter RAM per
cycle. Counting the first cycle with ``rst_n`` high as cycle 0, index k is
cleared in cycle k + 1, and ``init_done`` rises in cycle CFG.streams + 1
(4,097 in the large build and 1,025 in the small build). The block's init_done
includes it. Events are not counted before ``init_done``, which the block
guarantees by closing its ports until its own init_done. Table requests wait
until ``init_done``. An APB reset alone leaves the counters unchanged.

13. Frame preemption
====================

A MAC with frame preemption (IEEE 802.1Q clause 6.7.2 and IEEE 802.3
clause 99) has two clients per port, the express MAC and the preemptable
MAC, and its merge sublayer interleaves them on one wire. It can pause a
preemptable frame between fragments while express frames pass, so an
express frame never waits for a whole preemptable frame. The block serves
both clients of every port. Each port has two channels, express (channel 0)
and preemptable (channel 1), and each channel has its own frame stream from
the packet buffer, its own egress editor and its own frame stream to the
MAC. The streams of section 1.3 are the express channel. A paused
preemptable frame stalls only its own channel, so express frames pass it
inside the block as well as on the wire.

Each traffic class of a port is express or preemptable, set by its
TBL_SHAPER entry in the active bank. After reset every class is express, the
preemptable streams are idle and ``hold_request`` is low, and the block
behaves as described in sections 1 to 12. It behaves exactly so whenever
every class is express and no gate list entry in use has its hold bit set.

13.1 Ports
----------

The ports that the feature adds to ``cht_tm`` are listed in the following
table. Each AXI4-Stream port follows the rules of section 1.3.

========================  =======  ==============  ====================================
Port                      Dir      Width           Function
========================  =======  ==============  ====================================
s_axis_pre_t*             in       P x AXI4-S      Preemptable frame data from the
                                                   packet buffer
m_axis_pre_t*             out      P x AXI4-S      Preemptable frame data to the MACs
hold_request              out      P               MAC merge hold request, high holds
                                                   the preemptable MAC
========================  =======  ==============  ====================================

The read request carries the frame's channel in ``rdreq.channel`` (0
express, 1 preemptable). The packet buffer streams the frame on
``s_axis_t*`` of the port for channel 0 and on ``s_axis_pre_t*`` for
channel 1, and it streams the frames of each channel of a port in the order
of that channel's read requests. The order between the two channels is
free.

13.2 Registers and table fields
-------------------------------

The feature adds the registers and table fields listed in the following
table.

====================  ==========================  ===========  ===============================
Item                  Place                       Reset        Meaning
====================  ==========================  ===========  ===============================
preemptable           TBL_SHAPER entry bit [2],   0, express   Class t of port p uses the
                      TBL_DATA[0] [2], banked                  preemptable channel
hold                  TBL_GATE list entry bit     not cleared  Hold level in force during the
                      [8], TBL_DATA[0] [8],                    entry (13.5)
                      banked
PORT_HOLDOVER[p]      0x1018 + 32p, [15:0], RW    build value  Holdover of the port in
                                                               nanoseconds (13.4)
HOLD_STATUS           0x005C, [P-1:0], RO         live         Bit p is ``hold_request[p]``
====================  ==========================  ===========  ===============================

PORT_HOLDOVER drives ``csr.port[p].holdover``. Its reset value is the wire
time of a 1,522-byte frame at the build's line rate, rounded up: 1,234 ns
(0x04D2) in the large build and 4,935 ns (0x1347) in the small build. It is
not banked.

The error counters count the events of both editors of a port (3.4).

13.3 Dequeue, jobs and frames in flight
---------------------------------------

The dequeue request carries the channel of the selected class in
``dequeue.channel``. The queue manager copies it into ``job.channel`` and
``rdreq.channel``, and the job waits at the head of the shared job queue
(7.9) for the ready of the editor of its port and channel. Jobs leave in
dequeue order, and so do read requests, as in 7.9.

The queue manager counts the frames in flight and asserts ``port_allow``
per port and channel (7.9), so each editor has room for the head job of its
channel.

Each channel of a port has its own editor. An editor works on its own
channel exactly as section 11 describes, with its own job FIFO, tag, FCS,
error handling and byte reporting. t2 is the cycle in which the first beat
of the frame is accepted on its channel's output stream, so a pause after
that beat is not part of the tag's delay. A core reset aborts the open
frames of both channels as section 11.9 describes.

13.4 Selection with two channels
--------------------------------

Transmission selection keeps per port and channel the outstanding count
O(p, ch) against ``csr.port[p].byte_limit``, with the bytes reported by that
channel's editor, and a DRR pointer r(p, ch). Credits and deficits stay per
class. Class t of port p belongs to channel P(t), its preemptable bit in the
active bank.

A frame is in flight from the cycle after its dequeue is accepted up to and
including the cycle of the ``frame_sent`` pulse that ends it, as the queue
manager counts it (13.3). Frames of one channel of a port end in dequeue
order, so each pulse of ``frame_sent[p][ch]`` ends the oldest frame in flight
on that channel. The unit keeps the class of every frame in flight, up to 8
per channel, which ``port_allow`` ensures. A pulse on a channel with no frame
in flight is an error that an assertion in the unit reports.

Because a class is dequeued on one channel at a time, all its frames in
flight are on one channel. Class t is eligible in cycle c, as defined in
10.2, only when it has no frame in flight on the channel other than P(t). A
class moved by a swap therefore waits for its own frames on the old channel
and for no other frame, and frames of one class never pass each other on the
wire. When the last of them ends with a pulse in cycle a, the rule no longer
holds the class back from cycle a + 1, so a selection of the class can be
made in a + 1 and shown from a + 2.

Channel ch of port p is offered in cycle c when at least one class of
channel ch is eligible, O(p, ch) held during cycle c - 1 is below the byte
limit and ``port_allow[p][ch]`` is asserted. Port p is offered when either
of its channels is offered and the other conditions of 10.2 hold, which
still count the dequeues of both channels. The offered port gives its
express channel when that is offered and its preemptable channel otherwise.
Within the channel the class is chosen by the rules of 10.2 and 10.6 among
the classes of that channel, with the channel's own pointer. The winner
among the offered ports is chosen in round-robin order as in 10.2, and one
dequeue is accepted per two cycles in total.

Each port keeps two nanosecond projections. Xe(p) counts the frames of the
express channel and Xa(p) counts every frame of the port, because express
frames lengthen the preemptable frame that they interrupt. Each is kept by
the rules of 10.4 for X(p), and Ge(p) and Ga(p) are their whole nanoseconds
at or after them. A dequeue of channel ch with start time A updates Xa(p),
and also Xe(p) when ch is 0, each from its own base. The rebase after a step
of synchronized time gives Xe(p) from O(p, 0) and Xa(p) from O(p, 0) +
O(p, 1) with the formula of 10.4. While ``hold_request[p]`` of cycle k - 1
is high and Xa(p) has no dequeue update and no rebase in cycle k, Xa(p)
advances by s of cycle k minus s of cycle k - 1, whether or not it is stale,
and the stale rule of 10.4 does not apply in that cycle. The bytes held at the MAC therefore stay counted at the release.
Because Xa(p) also advances over the express frames sent during a hold, it
can lie after the true end of the wire time owed, which delays preemptable
frames but never lets one start early.

The gate check of 10.7.1 forms the start time of a channel as follows, with
h = ``csr.port[p].holdover`` and s and lead as in 10.7.1.

=========  ===========================================================
Channel    Start time A
=========  ===========================================================
Express    max(Ge(p), s + lead, min(Ga(p), s + lead + h))
Preempt    max(Ga(p), s + lead)
=========  ===========================================================

The projections are those of cycle c - 3 and s and lead those of cycle
c - 4, as in 10.7.1, and h is that of cycle c - 5. The budget of class t
that the check of cycle c uses is formed in cycle c - 1 with the start time
of P(t) in the active bank of cycle c - 1, and the selection records the
start time of the channel that it offers. The express start time allows
for a preemptable frame already on the wire, which the MAC finishes or
pauses within h. With every class express and no hold bit set, Xe(p) equals
Xa(p) and A is that of 10.7.1.

While the port holds the preemptable MAC, no preemptable frame is on the
wire once the MAC has had h to finish or pause it, so the express start
time then leaves Ga(p) out. The request rises in cycle k when it is high in
k and was low in k - 1, and R(p) is s of the cycle of its last rise at or
before cycle c - 4. The express start time of the check of cycle c is
max(Ge(p), s + lead) when ``hold_request[p]`` has been high from that rise
through cycle c - 4 and s - R(p), modulo 2^32, is at least h, with s of
cycle c - 4 and h of cycle c - 5. Otherwise it is the value of the table
above. A rise in cycle c - 4 itself gives s - R(p) = 0, and a hold longer
than 2^32 ns takes the value of the table again for h in every 2^32 ns.
Without this rule an express class would be held back by up to h in every
protected window, because Xa(p) advances with time during the hold.

13.5 Hold and release
---------------------

Each gate control list entry carries the hold level in force during it.
Software converts the operations of IEEE 802.1Q clause 8.6.9 (set gate
states, set and hold MAC, set and release MAC) into a level per entry when it
writes the list. ``hold_request[p]`` is driven from a flip-flop and shows in
cycle c the hold bit of the current entry of the gate view of port p in
cycle c - 1 (10.7.1) when that view is in the run state, and 0 in the idle
and wait states. The request therefore follows the current entry on
synchronized time like the gates, and a new list, a list start and a list
start in the past all take their level from their own entries. It is low
during reset, while the port's list does not run and after a return to idle.

When ``sync_time`` first reaches the start of an entry in cycle j and that
entry is already known (10.7), the gates of port p take its mask in the
gate check of cycle j + 6, and ``hold_request[p]`` shows its hold bit from
cycle j + 7. The start of a list (the wait state reaching T0) follows the
same timing. A list started in the past steps through the entries already
past, one per fetch (10.7), and the request shows the hold bit of each while
it is current, so it can change several times before the list has caught up.
Software that needs a defined level from the start gives those entries the
level of the entry that will be current.

While the request is high the MAC holds the preemptable channel, which fills
to its byte limit and then waits. Nothing else of the port is affected.

13.6 Rules for the user
-----------------------

The following rules must hold in addition to those of sections 10.11 and
11.

* The entries before each protected express window have the hold bit set for
  at least the MAC's hold advance, which covers the longest non-preemptable
  fragment, or a whole frame when the link partner does not support
  preemption.
* PORT_HOLDOVER is at least the time the MAC needs to finish or pause a
  preemptable frame on the wire: the longest non-preemptable fragment when
  the link partner preempts, and the longest frame otherwise. The reset value
  covers a whole frame.
* The MAC finishes a preemptable frame on the wire before a frame dequeued
  after the acceptance of its last beat reaches the MAC, which the loop
  through the packet buffer ensures.
