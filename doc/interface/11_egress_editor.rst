11. Egress editor
=================

Every egress port has its own editor (``cht_editor``) between the packet
buffer and the MAC. The queue manager hands the editor one job per dequeued
frame, and the editor pairs each job with the next frame that the packet
buffer streams on the port. Depending on the port's edit mode, the frame
passes unchanged, receives the delay tag, has its existing tag updated, or
loses its tag. In the two editing modes the editor checks the received FCS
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
edit_mode         in    2      Edit mode of the port (csr.port[p].edit_mode)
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
mac_bytes         out   4      Bytes of the frame's charge reported in this cycle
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
marked             1      Flags bit 7
shaped             1      Flags bit 6
latency_class      2      Flags bits 1:0
=================  =====  ========================================================

The editor trusts ``tag_present`` and does not inspect the EtherType found
at byte offset 12. ``edit_mode`` and ``tag_ethertype`` are sampled in the
cycle in which the first beat of a frame is accepted on ``s_axis`` and apply
to that whole frame, so a change takes effect from the next frame. The
``edit_mode`` value 3 acts as transparent.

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

11.5 Edit modes
---------------

The action taken on a frame depends on the edit mode and on the job's
``tag_present``. The following table lists the actions and the length of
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
``job.length``, ``job.tag_present`` and the edit mode that the editor
applies to the frame. The bytes are reported by the following rules.

===============================================  ===================================
Cycle                                            ``mac_bytes``
===============================================  ===================================
MAC accepts a beat of the frame                  The smaller of the beat's ``tkeep``
                                                 count and the part of C not yet
                                                 reported
Shortfall cycle after the last beat (see below)  8, or the remainder of S in the
                                                 final shortfall cycle
Any other cycle                                  0
===============================================  ===================================

When the last beat is accepted with S bytes of C still unreported, the
shortfall S is reported in the S / 8 cycles (rounded up) that directly
follow. ``m_axis_tvalid`` is low in these cycles, and the next frame's first
beat is presented after them. A frame shorter than C leaves only in
transparent mode, when R is less than ``job.length``. A frame longer than C
leaves in transparent mode when R is greater than ``job.length``, and in
insert mode and untagged strip mode when the job length is below 64 bytes,
because the frame is padded. The bytes beyond C are sent but not reported.

The editor samples the edit mode at the first input beat of the frame,
whereas transmission selection reads it after the dequeue. The totals agree
only when ``csr.port[p].edit_mode`` does not change between the two, so the
mode must be changed only while the port has no frame dequeued and not yet
sent. Otherwise the outstanding count is left off by up to 8 bytes, in
either direction, for each frame in flight at the change.

11.8 Throughput and latency
---------------------------

The editor needs no idle cycle between frames. When the job is present and
neither stream stalls, a frame occupies the editor for the larger of its
input and output beat counts, so back-to-back 64-byte frames pass at one
beat per cycle in transparent and insert modes and for untagged frames in
strip mode. A 64-byte frame in insert mode without a tag takes 9 cycles, as
does a 72-byte tagged frame in strip mode. The one exception is a tagged
frame of 64 bytes or fewer in strip mode. It takes 9 cycles, because the
editor spends one cycle taking the second beat into the tag gap and one
cycle forming the padding. This is far below the 32 cycles that a 64-byte
frame occupies on a 10 Gb/s line. A frame with a shortfall of S bytes
(section 11.7) occupies the output for S / 8 further cycles, rounded up.

With the job present, a frame's first output beat is presented 4 cycles
after its first input beat is accepted, provided the second input beat (if
any) follows in the next cycle and the MAC is ready. Both figures are
measured by the tests ``editor_b2b_large`` and ``editor_b2b_small``
(make test), which cover every mode with and without a tag at lengths 64 to
80 and 1,514 to 1,522 bytes.

11.9 Reset
----------

``rst_n`` is the ARESETn of both frame streams. While it is low,
``s_axis_tready``, ``job_ready`` and ``m_axis_tvalid`` are low, the event
outputs are low and ``mac_bytes`` is 0. Reset discards every job, every
partial frame held in the editor and any charge not yet reported. The first
input beat after reset starts a new frame, which is paired with the first
job accepted after reset, and the first output beat after reset starts a new
frame. ``s_axis_tready`` and ``job_ready`` also stay low in the first cycle
after ``rst_n`` rises.
