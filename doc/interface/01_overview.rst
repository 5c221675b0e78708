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
latency class is filtered, given an eligibility time and placed in a shaper
queue. The eligibility calendar moves the head of each shaper queue into its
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

The following units are present in this release: time base, register file,
stream filter, queue manager with buffer admission, eligibility calendar,
strict-priority transmission selection and the egress editor. The profile
meter engine, token-bucket regulators, jitter dampers, credit-based shapers,
deficit round robin, time-aware gates, statistics tables and the two-phase
shadow swap are specified in sections 5 and 6 and in the relevant unit
sections but are not present. In this release the eligibility time of every
frame equals its processing timestamp (t5), no frame is marked, and no head
is held for a meter check.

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
rst_n                     in       1               Core reset, active low, asynchronous
desc_valid, desc_ready    in, out  1, 1            Descriptor handshake
desc                      in       cht_desc_t      Descriptor (table 1.4)
rdreq_valid, rdreq_ready  out, in  1, 1            Read-request handshake
rdreq                     out      cht_rdreq_t     Egress port, frame handle, length
discard_valid, .._ready   out, in  1, 1            Discard handshake
discard                   out      cht_discard_t   Frame handle, stream, reason
s_axis_t*                 in       P x AXI4-S      Frame data from the packet buffer
m_axis_t*                 out      P x AXI4-S      Frame data to the MACs
local_time                out      32              Local time in ticks
sync_time                 in       64              Synchronized time in nanoseconds
sync_time_valid           in       1               Synchronized time is valid
pclk, presetn             in       1, 1            APB clock and reset, active low
psel .. pslverr           APB4     16-bit address  Configuration (section 3)
irq                       out      1               Level interrupt (section 3)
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

The forwarding pipeline stamps descriptors in order, so ``proc_time`` must
not decrease from one descriptor of an ingress port to the next. The
calendar relies on this, because eligibility times never decrease along a
shaper queue. An unshaped frame has no eligibility time. It enters its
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
leave in the order in which their descriptors were accepted, and so do read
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

Codes 6, 7 and 8 are not produced in this release. Every drop before
admission happens in the stream filter or at buffer admission. Head expiry is
the only discard after admission.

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

1.9 Resets and initialization
-----------------------------

The core (``clk``, ``rst_n``) and the APB interface (``pclk``, ``presetn``)
are separate reset domains. A core reset alone clears every queue, every
counter and every configuration register and table. While ``rst_n`` is low,
and until initialization ends, no core-side port accepts a transfer
(``desc_ready``, ``rdreq_valid``, ``discard_valid``, every ``s_axis_tready``
and every ``m_axis_tvalid`` are low). After ``rst_n`` rises the block clears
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
