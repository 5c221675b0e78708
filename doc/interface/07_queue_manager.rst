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
job_*               out   cht_job_t            Job for the editor of ``job.port``, valid/ready
rdreq_*             out   cht_rdreq_t          Read request to the packet buffer, valid/ready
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
                unshaped append offered to section 8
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

The unit recomputes shared_limit for both banks continuously, adding one
minimum per cycle. A change of a minimum therefore reaches shared_limit
within 2 * (CFG.ports + 8) + 2 cycles (50 in the large build and 34 in the
small build).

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
job.marked         Popped record marked
job.shaped         Descriptor shaped
job.latency_class  Descriptor latency class (0 for an unshaped frame)
job.traffic_class  Descriptor traffic class
job.stream_valid   Descriptor stream_valid
job.stream         Descriptor stream
rdreq.port         job.port
rdreq.handle       job.handle
rdreq.length       job.length
=================  =========================================================

``dequeue_ready`` is low while four dequeues have a job or a read request that
has not yet left its output queue, so neither output queue can overflow. The
job and read request of one frame leave independently. Jobs leave in dequeue
order, and so do read requests.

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
* The key of a shaped frame is its e.eligibility, unchanged. The unit does
  not raise a key to the key of its predecessor, so the keys along a shaper
  queue do not decrease only when the eligibility times of its frames do not
  decrease (section 9.9).
* An unshaped frame is appended at once with t1 = ``now`` of its decision
  cycle, whatever its e.eligibility.

7.12 Rules for the user
-----------------------

The following rules must hold. The unit checks the first four with
assertions, and the calendar checks the last.

* The calendar pops only a queue for which it holds a head, and pops it
  again only after the update answering the previous pop.
* The popped head record is the one last sent for that queue.
* A dequeue names a queue whose ``tq_nonempty`` bit is asserted.
* CFG.ports is a power of two.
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
transmission selection dequeues random non-empty queues. The testbench keeps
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

==============  ===============================================================
Test            Case
==============  ===============================================================
qm_basic        Random mixed traffic with backpressure on job, read request and
                discard, occupancy reads after the drain, no answer to
                another table
qm_rate         Shaped traffic without backpressure, one enqueue, pop, release
                and dequeue per slot over 4,000 cycles, occupancy read with both
                read cycles busy
qm_meet         Enqueue to a one-element queue and pop of its head at relative
                offsets of -5 to 7 cycles, both meeting orders required
qm_stream       Back-to-back frames of one stream and one queue against the
                share, then admissions and frees of that stream in one slot
qm_exhaust      Shared pool exhausted by one class and marked frames, then the
                minimums of every other port and class
qm_threshold    Alphas from -8 to 4 in both banks, marked frames, exact model
qm_reset        Every descriptor allocated once, reset in mid-traffic with a
                descriptor offered from the first cycle after it
qm_drop         Pops with drop = 1 on a third of the shaped heads
==============  ===============================================================
