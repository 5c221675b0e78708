2. Time base
============

The time base (cht_time_base) keeps the 32-bit local time ``now`` in ticks.
A prescaler schedules one tick every PRESCALE core cycles. A scheduled tick
first enters a look-ahead copy of local time and reaches ``now`` exactly
L = 16 cycles later (CFG.lookahead_cycles), so the look-ahead copy always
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
lookahead             out   32     Local time as it will be L cycles later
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
