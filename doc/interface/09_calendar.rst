9. Eligibility calendar
=======================

The eligibility calendar (cht_calendar) holds the head of every non-empty
shaper queue and hands each head to the queue manager once local time has
reached the head's eligibility time, its key. It keeps one slot per shaper
queue, 1,024 in the large build and 256 in the small build
(shaper_queues(CFG)), and slot s belongs to shaper queue sq = s. Each slot
holds its key in flip-flops and the head record in a register file.

A scanner compares CFG.scan_lanes keys per cycle with the look-ahead time
(``lookahead``, local time as it will be 16 cycles later, section 2), so
every slot is visited once in 8 cycles. A key that is not later than the
look-ahead time is flagged due. A selector picks one due slot per cycle, and
the queue manager pops the head of the picked slot from its shaper queue.
The head then waits in a staging set of 16 entries (CFG.staging_entries)
until its key is reached and leaves through the release port, at most one
per cycle, with t1 equal to its key. The queue manager answers every pop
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
lookahead          in    time_t                Local time as it will be 16 cycles later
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
of the slot.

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
key      32     Eligibility time of the head
record   76     Head record (cht_head_t) without its key, in a register file
=======  =====  ===============================================================

A slot is a candidate when it is valid, due and not busy. Reset clears the
four flags of every slot, empties the staging set and the pipeline, and
restarts the scan at phase 0. The key and the record are not reset, because
they are read only while the slot is valid.

9.3 Updates and the scan
------------------------

An update presented in cycle c takes effect at the end of cycle c + 1. At
most one update is presented per cycle, and every update is accepted.

* An update with set = 1 writes ``update.head.key`` and the record, sets
  valid, clears busy and passed, and sets due when the key is not later than
  ``lookahead`` in cycle c + 1. This bypass lets a head whose key is already
  close start at once.
* An update with set = 0 clears valid, due, busy and passed.

The scan phase counts 0 to 7, starting at 0 in the first cycle after reset
and advancing by one per cycle. In each cycle the scanner compares the key of
every valid slot s with s mod 8 equal to the phase against ``lookahead`` and
sets due at the end of the cycle when the key is not later. A due flag stays
set until an update or a hold answer of its slot. A key is therefore flagged
due no more than 8 cycles after ``lookahead`` has reached it.

9.4 Selection and pop
---------------------

Slots are grouped by 32, so group g holds slots 32g to 32g + 31. The
selector is a three-stage pipeline. The first stage registers which groups
hold a candidate. The second picks one of those groups round robin. The
third picks one candidate of that group, round robin within the group, and
sets its busy flag at the end of the cycle. The third stage looks at the
flags of its own cycle, so a slot is never picked twice, and a group whose
candidates were taken meanwhile gives no pick in that cycle. The order in
which candidates are picked is otherwise free, and a verifier must not
depend on it.

The register file is read in the cycle after the pick, and the head is
routed in the cycle after that, as follows.

* A head whose record has check = 1 while passed = 0 goes to a head check
  (section 9.6), unless local time has reached ``head.deadline`` in the
  routing cycle. In that case it is popped with drop = 1.
* Every other head is popped with drop = 0.

Check requests wait in a 4-entry FIFO and are presented in pick order.
Pops wait in a 4-entry buffer. A waiting pop counts as reached from the
cycle after ``now`` has reached its key. The buffer presents the oldest
reached pop, and when no pop is reached, the pop with the earliest key (the
oldest of equal keys). Once presented, a pop stays presented and unchanged
until ``pop_ready`` is asserted, even when another pop would now be chosen.
The selector picks in round-robin order, and this buffer brings a burst of
heads that become due together to the staging set in key order. Heads whose
keys have already passed keep pick order, so a long burst of one key keeps
its mix of slots. A pop with drop = 0 is presented only while
the staging set has a free entry. A pop with drop = 1 never enters the
staging set and is presented regardless. Selection pauses while either the
buffer or the FIFO could not take every head already in the pipeline. The
slot stays busy after its pop until the answering update takes effect.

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
carries the slot, the record's meter and length, and the slot key as the
check time. The slot stays busy until the answer. The meter answers every
accepted request exactly once, in a later cycle, with ``check_rsp_valid``
asserted for one cycle and at most one answer per cycle. Answers for
different slots may come in any order. An answer presented in cycle c takes
effect at the end of cycle c + 1.

* Pass clears busy and sets passed. The slot is still due, so it is picked
  again and popped with drop = 0, without another deadline test.
* Hold writes ``check_rsp.next_key`` as the key and clears due and busy. The
  scanner flags the slot again once ``lookahead`` reaches the new key, and
  the head is then checked again.

Because a held head is never popped, its successor stays in the shaper queue
and cannot overtake it. A head popped with drop = 1 is discarded by the queue
manager with reason head expiry, and its slot is answered by an update as
for any pop.

9.7 Latency
-----------

The latencies of the calendar are listed in the following table for a slot
that meets no other slot, with cycle numbers relative to the first event.

=============================================  ================================
Event                                          Result
=============================================  ================================
Update or check answer presented in cycle c    Slot state changed at the end of
                                               cycle c + 1
``lookahead`` reaches a key in cycle c         Due set by the end of cycle c + 7
Slot becomes a candidate in cycle d            Pop or check request presented in
                                               cycle d + 3, d + 4 or d + 5
Pop accepted in cycle p, ``now`` first         Release presented in cycle
reaches the key in cycle k                     max(p, k) + 1
=============================================  ================================

No release is presented before its key. In every cycle in which
``release_valid`` is asserted, ``now`` has reached ``release_entry.head.key``.

A head whose update is presented at least 16 cycles before ``now`` first
reaches its key is presented on the release port in the cycle after that,
provided no pop or check request of another slot is presented between its
update and its release, the staging set has a free entry throughout, the
queue manager accepts its pop within 2 cycles of presentation, no older
staged entry is eligible and ``release_ready`` is asserted. This leaves the queue manager 5 cycles to enter the head into an
empty transmission queue within the 6 cycles of the requirements.

Heads with one key are staged in pick order and leave one per cycle in that
order. A head staged after its key has been reached leaves no earlier than the
cycle after its pop. Because the queue manager accepts at most one pop per
2-cycle slot, a burst of heads that become due together can leave later than
one cycle after the key. The unit test calendar_coincident reports the
distribution of these delays (make test).

9.8 Operations that meet
------------------------

Operations in one cycle are resolved as follows.

* An update and the scan of the same slot: the update decides due.
* A hold answer and the scan of the same slot: due is cleared.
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
* ``pop_valid``, ``release_valid`` and ``check_req_valid`` are held until
  ready, with their data stable.

The unit also asserts its own guarantees: a slot is picked only when it is a
candidate, a pop names a valid slot that waits for its pop, no release is
presented before its key, and the staging set never holds more than 16
entries.

9.10 Verification
-----------------

The unit testbench (dv/unit/calendar) plays the queue manager and the meter.
It keeps a FIFO of head records per shaper queue with non-decreasing keys,
answers every pop with an update after 1 to 6 cycles, and answers head checks
with random pass and hold verdicts. It predicts the release port in every
cycle from the rule of section 9.5 and checks every pop and check request
against its own copy of the slot. Each test runs on both builds, and its
cases are listed in the following table.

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
===========================  ==================================================

Release latency is counted from the first cycle in which ``now`` reaches the
key to the cycle in which the release is accepted, for heads whose update
came at least 16 cycles before that. The results of ``make test`` are given
in the following table for the large build.

===================  =========  ================  =========  ==================
Test                 Heads      Within 6 cycles   Maximum    Uncontested heads
===================  =========  ================  =========  ==================
calendar_latency     242        242               1          153, all at 1
calendar_random      3,615      3,614             7          3, all at 1
calendar_coincident  5,015      2,362             38         1, at 1
===================  =========  ================  =========  ==================

