8. Transmission queues
======================

The transmission queues are part of the queue manager (cht_qm_txq inside
cht_qm). Each egress port has eight queues, one per traffic class, and queue
tq = egress_port * 8 + traffic_class. The large build has 128 queues and the
small build 64 (tx_queues(CFG)). A queue is a singly linked list in the
descriptor space. Its head record, tail descriptor number and state are held
in flip-flops, so transmission selection sees every head at once.

The links are kept in two link RAMs of CFG.descriptors entries each, one for
released (shaped) frames and one for unshaped frames. The entry of descriptor
X holds the record (cht_tx_rec_t) of the frame that follows X in its queue.
The ``id`` field of that record is the next pointer, so an entry is 62 bits
wide. A queue's chain lives in the RAM of the kind of frames that feed it.
Every link write first passes a short append FIFO of its RAM.

8.1 Ports
---------

The ports are listed in the following table. Records are of type
cht_tx_rec_t and queue numbers of type tq_t. All ports are synchronous to
``clk``.

==================  ====  ==============================================================
Port                Dir   Function
==================  ====  ==============================================================
shaped_valid        in    Released frame to append, valid/ready
shaped_ready        out   Released append accepted
shaped_tq           in    Queue of the released frame
shaped_rec          in    Record of the released frame (t1 is its key)
unshaped_valid      in    Unshaped frame to append, valid/ready
unshaped_ready      out   Unshaped append accepted
unshaped_tq         in    Queue of the unshaped frame
unshaped_rec        in    Record of the unshaped frame (t1 is local time)
tq_nonempty         out   One bit per queue, its head record is valid
tq_head             out   Head record of every queue
dequeue_valid       in    Dequeue request, valid/ready
dequeue_ready       out   Dequeue accepted
dequeue_tq          in    Queue to dequeue
popped_valid        out   One-cycle pulse, a frame left its queue (no backpressure)
popped_tq           out   Queue of the popped frame
popped_rec          out   Record of the popped frame
==================  ====  ==============================================================

8.2 Queue state
---------------

A queue is in one of three states. It is empty, it has a valid head, or it
is loading, which means its head has just been dequeued and the successor
record is on its way into the head flip-flops. ``tq_nonempty`` is asserted
only in the head state, and ``tq_head`` is meaningful only while
``tq_nonempty`` is asserted. A queue is occupied in the head and loading
states. A queue in the head state holds exactly one frame when the head's
``id`` equals the tail.

8.3 Append
----------

An append is accepted in the cycle in which its valid and ready are both
asserted. Its effect depends on the state of the queue in that cycle.

* An append to an empty queue writes the record into the head flip-flops and
  sets the tail to ``rec.id``. ``tq_nonempty`` is asserted from the next
  cycle. No link write is made.
* An append to an occupied queue sets the tail to ``rec.id`` and pushes a
  link write (address = old tail, data = ``rec``) into the append FIFO of its
  kind.

``shaped_ready`` and ``unshaped_ready`` are deasserted exactly when the
append FIFO of that kind holds 8 entries, whether or not the waiting append
needs a link write. Both kinds can be accepted in the same cycle.

8.4 Dequeue
-----------

A dequeue of queue q accepted in cycle T has the results given in the
following table.

===========  ====================================================================
Cycle        Result
===========  ====================================================================
T            ``dequeue_ready`` was asserted and ``tq_nonempty[q]`` must be asserted
T + 1        ``popped_valid`` pulse with q and the head record of cycle T
T + 1        ``tq_nonempty[q]`` is deasserted and ``dequeue_ready`` is deasserted
T + 4        If the queue had a successor, it is the head and ``tq_nonempty[q]``
             is asserted again. Otherwise the queue stays empty
===========  ====================================================================

``dequeue_ready`` is deasserted only in the cycle after an accepted dequeue,
so at most one dequeue is accepted in any two consecutive cycles. The
successor record is taken from the append FIFO of the queue's kind when its
link write is still waiting there, and read from the link RAM otherwise. The
forwarded FIFO entry is removed without a RAM write. The latency is four
cycles in both cases.

8.5 Operations that meet
------------------------

Operations in one cycle are resolved as follows.

* An append and a dequeue of a queue that holds one frame: the dequeued
  frame leaves as in 8.4, and the appended frame becomes its successor
  without a link write. It is the head in cycle T + 4, and the tail is
  ``rec.id``.
* An append to a loading queue is an append to an occupied queue. When the
  tail is the successor being loaded, the new link entry is written for it
  as usual.
* An append and a dequeue of a queue that holds more than one frame are
  independent. The append writes the link of the old tail.
* Operations on different queues are independent.

Appends of both kinds to one queue in one cycle are not allowed.

8.6 Link RAM schedule
---------------------

Each link RAM is single-port and performs one access per cycle. A dequeue
read has priority, and in every other cycle the oldest waiting link write is
written. A forwarded FIFO entry leaves the FIFO without using the RAM.
Because dequeue reads come at most every second cycle, each RAM writes at
least one link per two cycles, which sustains one append of each kind per
two cycles. A burst of appends of one kind at one per cycle fills that
kind's FIFO by one entry every two cycles, so the 8 entries absorb a burst
of about 16 appends while dequeues run at full rate.

8.7 Reset
---------

Reset empties every queue and both append FIFOs. The link RAMs are not
cleared, because an entry is read only after the link write that its
queue made for it.

8.8 Rules for the user
----------------------

The following rules must hold. Assertions in the unit check each of them.

* A dequeue names a queue whose ``tq_nonempty`` bit is asserted.
* A descriptor is in at most one queue, once. An appended ``rec.id`` is
  not in any queue.
* A queue is fed by one kind only while it is occupied. The traffic-class
  kind (csr.port[p].tc_shaped) must therefore change only while the class's
  queues are empty and no frame of the class waits in a shaper queue.
* Appends follow the valid/ready rule: valid is held until ready, and the
  queue and record stay stable meanwhile.
