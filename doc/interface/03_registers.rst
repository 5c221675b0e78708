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
=====================================  ==========================================

pprot is ignored. Reserved bits are written as don't care and read as 0.
Reads of a write-only register return 0 without error.

Without table waits, a transfer ends at most 6 pclk cycles plus 12 clk cycles
after its access phase starts. A transfer that touches the table window while
a table operation is in progress waits, with PREADY low, until that operation
is done (3.6). Transfers are served one at a time in order, so a register
written by one transfer is seen by the next read.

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
means that CONTROL.intake_enable is 0 and the free descriptor count equals
BUILD_DESCRIPTORS. Otherwise the whole write gives PSLVERR and no command
is issued. ctl.time_value always carries TIME_LOAD_VALUE.

3.3.4 Status
~~~~~~~~~~~~

The status registers read live core values at the time the transfer is
executed, as listed below.

===================  =======  ===============================================
Register             Bits     Value
===================  =======  ===============================================
STATUS               [0]      init_done (reads 1, see 3.8)
STATUS               [1]      swap_pending (always 0 in this build, see 3.5)
STATUS               [2]      active_bank
STATUS               [3]      idle, as defined in 3.3.3
NOW                  [31:0]   local time in ticks
CAPTURE_LOCAL        [31:0]   local time at the last capture
CAPTURE_SYNC_LOW     [31:0]   synchronized time at the last capture, low word
CAPTURE_SYNC_HIGH    [31:0]   synchronized time at the last capture, high word
CAPTURE_SYNC_VALID   [0]      synchronized time was valid at the capture
FREE_COUNT           [14:0]   free descriptors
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
                                                   PSLVERR.
PORT_PCP_TC_MAP         [23:0]   pcp_tc_map        Class of PCP n at
                                                   bits 3n+2 to 3n
PORT_LC_TC_MAP          [11:0]   lc_tc_map         Class of latency class l
                                                   at bits 3l+2 to 3l
PORT_TC_SHAPED          [7:0]    tc_shaped         Bit c set: class c takes
                                                   released frames
PORT_BYTE_LIMIT         [15:0]   byte_limit        Dequeued bytes not yet
                                                   accepted by the MAC
PORT_TICKS_PER_BYTE     [23:0]   ticks_per_byte    Unsigned Q8.16
======================  =======  ================  ==========================

The reset maps send PCP 0 and 1 to class 0, PCP 2 and 3 to class 1, PCP 4
and 5 to class 2 and PCP 6 and 7 to class 3, and latency class l to traffic
class 7 - l. Classes 4 to 7 are shaped at reset. The reset ticks_per_byte is
the line rate at one tick per 480 MHz cycle, rounded to the nearest Q8.16
value. It is 0x00_624E (0.384) in the large build and 0x01_8937 (1.536) in
the small build.

3.3.6 Buffer thresholds
~~~~~~~~~~~~~~~~~~~~~~~

The buffer thresholds are double banked. APB writes and reads the shadow bank,
csr.buffer[!active_bank], as listed below.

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
counters count the core events listed below, at most one per counter per core
cycle.

======================  ==================================================
Counter                 Event
======================  ==================================================
DROP_COUNT[r]           status.drop_event with status.drop_reason = r
FCS_ERROR_COUNT[p]      status.fcs_error[p]
READ_ERROR_COUNT[p]     status.read_error[p]
LENGTH_ERROR_COUNT[p]   status.length_error[p]
======================  ==================================================

A write loads the counter with the written value. An event in the same core
cycle as the write is added to the written value, so no event is lost. An
event becomes visible to reads at most 2 core cycles after it occurs, and a
drop reason from 12 to 15 is not counted.

IRQ_STATUS holds sticky event flags, which are listed in the following table.
A flag is set by its event and cleared by writing 1 to its bit. When an event
and a clear meet in one core cycle, the flag stays set. irq is a level,
synchronous to clk, equal to the OR of IRQ_STATUS AND IRQ_ENABLE, and it
follows a change of either register within 2 core cycles.

=====  ============  =========================================================
Bit    Name          Set by
=====  ============  =========================================================
0      DROP          a discard whose reason r has bit r of IRQ_DROP_SELECT set
1      FCS_ERROR     status.fcs_error of any port
2      READ_ERROR    status.read_error of any port
3      LENGTH_ERROR  status.length_error of any port
4      SWAP_DONE     a bank swap taking effect
5      TABLE_DONE    the end of a table operation (3.6)
=====  ============  =========================================================

IRQ_DROP_SELECT has one bit per drop reason, bits 11 to 0. Its reset value
selects every reason except DROP_NONE.

3.5 Shadow banks
----------------

The core uses csr.buffer[active_bank] and the active bank of every banked
table. APB writes and reads the other, shadow bank. A write of COMMAND with
SWAP set inverts active_bank in the core cycle in which ctl.swap is asserted,
and sets IRQ_STATUS.SWAP_DONE. After a swap the new shadow bank still holds
the contents of the bank that was active before.

The two-phase swap is not built. In this build STATUS.swap_pending always
reads 0, and APB access to the new shadow bank is allowed at once after the
swap, even while descriptors issued before the swap still use it.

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
TBL_SELECT, TBL_INDEX, TBL_DATA or TBL_COMMAND waits with PREADY low until
the operation is done and is then executed, so a read of TBL_DATA after a read
command returns the entry. TBL_STATUS and every other register stay
accessible during the operation. The owner of each table answers within 512
core cycles, which bounds the extra wait of one window transfer to 512 core
cycles.

Only the tables present in the build can be selected. Writing another table
number to TBL_SELECT gives PSLVERR and leaves TBL_SELECT unchanged. The tables
of this build are listed below.

=====  ==============  ========================  =============================
Table  Name            Owner                     Access
=====  ==============  ========================  =============================
0      TBL_STREAM      stream filter             read and write, banked
5      TBL_OCCUPANCY   queue manager             read only (a write is
                                                 answered and changes nothing)
=====  ==============  ========================  =============================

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
Counter write and counter event            written value + 1
IRQ_STATUS clear and event of that flag    flag stays set
Swap during a table operation              the operation keeps the bank it
                                           was issued with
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
to 0 and drops any table request and irq. A transfer in progress when rst_n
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
