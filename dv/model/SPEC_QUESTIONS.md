# Reference model: open specification questions

Each entry gives the question, the section it concerns and the rule that the
reference model (dv/model) applies until the specification settles it.

## Q1 Keys that decrease along a shaper queue (sections 1.2, 6, 9.9)

In this release the eligibility time of every frame is its own processing
timestamp t5, and no group eligibility time is applied. Section 9.9 requires
the keys along a shaper queue never to decrease, and the calendar asserts it.
Nothing in sections 4 or 7 stops a descriptor stream whose t5 decreases
within one shaper queue.

Assumed: the testbench presents non-decreasing t5 within each shaper queue.
The model takes t1 of a shaped frame as its own t5 and does not fold in a
group eligibility time. Should the queue manager raise each key to the key of
its predecessor (the group eligibility time of section 6.1), or is a
decreasing t5 a rule for the user of the block?

Settled by section 7.11 and 7.12: the key is e.eligibility unchanged, and
non-decreasing eligibility times along a shaper queue are a rule for the
user. The model is unchanged.

## Q2 Eligibility of unshaped frames (sections 1.2, 4.3, 7.8)

Section 4.3 sets enq.eligibility = t5 for every frame, but an unshaped frame
is appended at once with t1 = now of its decision cycle, so an unshaped frame
with t5 in the future enters its transmission queue before t5.

Assumed: eligibility applies to shaped frames only. The model checks an
unshaped frame's t1 (from its tag) to lie between the local time of its
descriptor handshake and the local time of its read request.

Settled by section 7.11: an unshaped frame is appended at once with t1 = now
of its decision cycle, whatever its eligibility. The model is unchanged.

## Q3 Order of frees (sections 7.2, 7.4, 7.9)

The model needs the frees in the order of the read requests to bound which
frames are free at an admission. Section 7.9 states that jobs and read
requests leave in dequeue order and that the free follows the descriptor
read, which is also in dequeue order, but it does not say so directly.

Assumed: frees are applied in read-request order, at the latest one cycle
after the read request is accepted, and at most four frames are freed ahead
of their read request (the four dequeues of section 7.9).

Settled by section 7.11, which states all three facts. It also gives the
earliest read request as t + 9 for an enqueue accepted in cycle t, which
the model now uses instead of its own bound of t + 7.

## Q4 Earliest admission of a descriptor (sections 4.4, 7.2)

Section 4.4 gives h + 4 or h + 5 for a descriptor with nothing ahead of it
and ready outputs. The model needs a lower bound that holds always.

Assumed: an enqueue record never reaches the queue manager before cycle
h + 4, so every free applied by the end of cycle h + 4 counts at the
admission. A read request accepted in cycle h + 3 or earlier therefore
always frees its descriptor before the admission of a descriptor accepted in
cycle h.

## Q5 Latest admission of a descriptor (sections 4.4, 7.2, 7.8)

No section bounds how long an enqueue can wait in front of the queue
manager, because a stalled discard port holds the filter and the queue
manager. The model therefore bounds the decision cycle of an enqueue only by
observed events: its own refusal (4 cycles before the discard), its own read
request (7 cycles before it), a later refusal or read (enqueues are taken in
order, one per slot), and local time (a shaped frame cannot be freed before
local time reaches its key, and local time gains at most one tick per cycle).

Consequence: near a share or buffer threshold, and with frames being read in
the same cycles, both outcomes are accepted. A guaranteed latency from
descriptor handshake to admission while the discard port is ready would let
the model decide these cases exactly.

Partly settled by section 7.11: an enqueue is decided exactly two cycles
after its acceptance, and enq_ready is asserted in every phase 0 cycle while
the discard port is ready and unshaped appends are accepted. The scoreboard
does not see discard_ready, so the model keeps the bounds above. In the runs
listed in FAILURES.md no descriptor was judged with two outcomes allowed.

## Q6 Configuration writes near a descriptor (sections 3.1, 4.4, 4.5, 11.3)

The testbench reports an APB write after its completion, which can come a
few cycles after the core applied it. Sections 4.4 and 4.5 leave the outcome
free for a write that meets a descriptor in the filter.

Assumed: a write that completed before the descriptor handshake applies to
it, and a write that completed within 64 cycles (plusarg +sb_apb_window=N)
after the descriptor's result may or may not apply. The bank of the
descriptor, the port registers and the stream entry are taken from versions
in that range, with the bank version not later than the lookup version. The
edit mode and EtherType of a frame are taken from any version between its
read request and 64 cycles after its last MAC beat.

## Q7 Refusal latency through the top-level discard merge (sections 1.3, 7.2)

Section 7.2 gives the refusal at t + 4 on the queue manager's discard port.
The top merges it with the filter discards, which may add cycles.

Assumed: a refusal accepted on the top-level discard port in cycle x was
decided in cycle x - 4 or earlier.

## Q8 Shared pool size after several minimum writes (section 7.5)

Section 7.5 recomputes shared_limit by adding one minimum per cycle, so a
change reaches it within 50 cycles in the large build and 34 in the small
build. When several minimums of one bank are written within that time, one
pass can add the new value of a minimum written later and the old value of
one written earlier, which matches no state of the registers.

Assumed: the model takes shared_limit from any register state of the last
2 * (CFG.ports + 8) + 2 cycles before the decision, and the minimums and
alphas of rules 2 to 5 from the state of the decision. Mixed passes are not
modelled, so a testbench that writes several minimums of the shadow bank less
than 50 cycles before a swap can see a false mismatch. Should the
specification state that shared_limit is either the old or the new sum, for
example by latching the minimums at the start of each pass?
