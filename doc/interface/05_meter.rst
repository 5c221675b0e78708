5. Profile meter engine
=======================

The profile meter engine is not present in this release. This section fixes
its arithmetic so that the stream table, the calendar and the reference model
can be built against it.

5.1 History ring
----------------

Each meter keeps a ring of 32 cumulative sums and a state word with the
running sum S and the last granule G in which the meter was touched. Sums
count bytes (the frame length including the FCS) or frames, as the meter's
mode selects, and wrap at 2^36. A granule lasts 2^k ticks, with k programmed
per meter from 0 to 25, so the granule number of a time t is t >> k and no
division is needed.

Ring entry E[n mod 32] holds the value of S at the end of granule n. The
value at offset i of the ring, R(i), is S for i = 0 and E[(g - i) mod 32]
for i from 1 to 32, where g is the current granule number. A window is a
pair of offsets (a, b) with a < b, and its count is (R(a) - R(b)) mod 2^36,
the traffic admitted in granules g - b + 1 to g.

A jumping window has a period of 2^j granules (j from 0 to 5). Its near
offset is 0 and its far offset is (g mod 2^j) + 1, so its count covers the
granules since the start of the current period.

5.2 Verdict
-----------

Each of the four windows compares its count plus the frame's contribution
(its length, or 1 for a frame meter) with its 36-bit threshold. Window w sets
bit w of a 4-bit index when the sum is greater than the threshold. The index
selects one of 16 entries of the meter's admit table, each of which is pass,
mark or drop. A passed or marked frame adds its contribution to S. A dropped
frame changes nothing and is discarded with reason meter.

The three classic schemes are programs of this table. A leaky bucket of rate
r and depth d uses one window of 2^m granules with threshold d and drops
when it is exceeded. A jumping window uses one jumping window. The
multi-window shift-register scheme uses up to four windows of different
lengths and drops when any of them is exceeded.

5.3 Lazy update and sweeper
---------------------------

A ring is brought current when it is checked. When g is later than G, the
entries for granules G to g - 1 read as S, because nothing was admitted in
them. When g - G is 32 or more, every entry reads as S. The entries are
written back in the same check when the frame is admitted, and G becomes g.

A background sweeper visits every meter at least once every 2^(31 - k) - 64
granules of that meter. When it finds g - G of 32 or more it sets G to
g - 32, which leaves every count unchanged and keeps the lag from aliasing
modulo the width of the granule number. The sweeper touches only the state
word.

5.4 Range of the sums
---------------------

A window spans at most 32 granules. The programmed k must satisfy
2^(k + 5) x PRESCALE <= 2^30, so a window spans at most 2^30 core cycles.
At 160 Gb/s a core cycle carries at most 41.7 bytes, so no window can
collect 4.5 x 10^10 bytes or more, and the 36-bit modular difference never
wraps inside a window. A 24-bit sum would wrap after 16.8 MB, which a 10 Gb/s
stream collects in 13.4 ms.

5.5 Hold mode
-------------

A meter in hold mode is not checked at enqueue. Its frames enter their shaper
queue with the check flag of their head record set and a residence deadline
equal to the processing timestamp plus the meter's hold limit (less than
2^30 ticks). When the calendar selects such a head, it sends a head check
with the head's key as the check time (section 9). A pass or mark verdict
releases the head. A drop verdict means hold, and the answer carries the
start of the meter's next granule as the head's new key. A held head is
never popped from its shaper queue, so no later frame of that queue can pass
it. When local time has reached the deadline of a head selected for a check,
the head is discarded with reason head expiry instead.

Head checks of one meter dated within the look-ahead of each other may be
evaluated in either order, and a check is never dated before the meter's
last granule.
