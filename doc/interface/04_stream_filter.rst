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

In this release no meter, regulator or damper follows the filter, so the
eligibility time is the arrival time and no frame is marked or held. The
discard record (cht_discard_t) carries desc.handle, desc.stream_valid and
desc.stream unchanged, and the reason of 4.2.

4.4 Timing and order
--------------------

The filter accepts one descriptor in every two cycles without limit while
both outputs are ready in every cycle. A descriptor accepted in cycle h
presents its result in cycle h + 4 or h + 5 when no descriptor is ahead of it
and both outputs are ready.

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
``desc_ready`` stays low until ``init_done`` is high and the ``enable`` input
(the block's init_done) is high. Table requests wait until ``init_done``.
