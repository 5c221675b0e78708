6. Regulators and dampers
=========================

The token-bucket regulators and the jitter dampers are not present in this
release. This section fixes their arithmetic. In this release the eligibility
time of every frame is its processing timestamp t5.

6.1 Token-bucket regulator
--------------------------

Each regulator follows the asynchronous traffic shaping algorithm of IEEE
802.1Qcr. It is programmed with a rate as ticks per byte (unsigned Q8.16),
a committed burst in bytes and a maximum residence time in ticks (less than
2^30). Its state is the bucket empty time BET. For a frame of length L that
arrives at t (its processing timestamp), the durations are rounded up to
whole ticks:

* length recovery duration LRD = L x ticks per byte,
* empty-to-full duration EFD = burst x ticks per byte,
* scheduler eligibility time SET = BET + LRD,
* bucket full time BFT = BET + EFD.

The frame's eligibility time is the latest of t, SET, the damper time t7 of
section 6.2 (when the stream is damped) and the group eligibility time GE of
its shaper queue. When the eligibility time is later than t plus the
maximum residence time, the frame is discarded with reason residence and BET
and GE are unchanged. Otherwise GE becomes the eligibility time, and BET
becomes BET + LRD when the eligibility time is before BFT, or the
eligibility time minus EFD plus LRD when it is not.

A damped frame whose SET is later than both t and t7 + 2 is discarded with
reason nonconforming before any update, and BET and GE are unchanged. The
2-tick allowance covers rounding of the durations. Without this rule a
stream that exceeds its contract would raise the group eligibility time of
its shaper queue, and a conforming stream that shares the queue would wait
past its delta.

6.2 Damper
----------

The damper holds a frame to t7 = t1 + delta, where t1 is the previous hop's
transmission-queue entry seen in local time and delta is programmed per
egress port and latency class. The upstream age of a frame is the saturating
32-bit sum A = tag delay + link delay of the ingress port + (t5 - t3). A
missing tag counts as a delay of zero. When A is at least delta, the frame is
late, it is eligible at t5, and the late-tag counter of its shaper queue
increments. Otherwise t7 = t5 + (delta - A). No time is ever formed from a
tag delay modulo 2^32, so a tag of 2^31 + 1 or of all ones gives a late frame
and never a time far in the future.

6.3 Expiry of stored times
--------------------------

Bucket empty times and group eligibility times are stored, and after an idle
period of 2^31 ticks they would compare as future times. An expiry sweep in
idle slots therefore rewrites any stored time older than now - 2^30 as
now - 2^30, which changes no outcome. Initialization writes now - 2^30, so
every bucket starts full. A load of local time expires every stored time in
one sweep and holds descriptor intake until the sweep ends.
