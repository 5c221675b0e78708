10. Transmission selection
==========================

Transmission selection (cht_tx_select) chooses the next frame to dequeue.
Each port has eight traffic classes, and class 7 has the highest strict
priority. A class is eligible when its transmission queue shows a head
(``tq_nonempty``). Each port offers its highest eligible class, and one of
the offering ports wins per two-cycle slot in round-robin order. The winner
is sent to the queue manager as a dequeue request.

Selection stays close to wire time because a port is offered only while the
bytes it has dequeued but the MAC has not yet accepted are below its byte
limit. The unit also keeps, per port, the time at which the wire is
projected to be free, and it forms the wire length of every dequeued frame.
Both serve the time-aware gates, credit-based shapers and deficit round robin.

10.1 Ports
----------

The ports are listed in the following table. All are synchronous to ``clk``.

=================  ====  =====================================================
Port               Dir   Function
=================  ====  =====================================================
enable             in    Selection allowed (initialization done)
csr                in    Port registers (edit_mode, byte_limit, ticks_per_byte)
now                in    Local time in ticks
tq_nonempty        in    Queue shows a head, from the queue manager
tq_head            in    Head records, from the queue manager
dequeue_valid      out   Dequeue request, valid/ready
dequeue_ready      in    Dequeue accepted
dequeue            out   Port and traffic class of the request (cht_dequeue_t)
mac_bytes          in    Per port, bytes the MAC accepted in this cycle (0 to 8)
=================  ====  =====================================================

10.2 Selection
--------------

A selection is made in cycle c when ``enable`` is asserted, no request is
pending in c, and at least one port is offered in c. The request is shown on
``dequeue_valid`` and ``dequeue`` from cycle c + 1 and is held until it is
accepted. The first cycle in which a new selection can be made is the cycle
after the acceptance, so at most one dequeue is accepted per two cycles, and
the queue manager has already cleared the dequeued queue's ``tq_nonempty``
bit when the next selection looks at it. When ``enable`` is deasserted, no
selection is made and a pending request is withdrawn.

Port p is offered in cycle c when all of the following hold.

* Some class t of p has ``tq_nonempty[p * 8 + t]`` asserted in c.
* The outstanding count O(p) held during cycle c - 1 is below
  ``csr.port[p].byte_limit`` as read in c - 1. A limit of 0 keeps the port
  from ever being offered.
* No dequeue of port p was accepted in cycles c - 3, c - 2 or c - 1. This
  covers the latency of the outstanding count.

The offered port p is given with its highest class t whose queue shows a
head in c. Among the offered ports, the winner is the first in the order
w + 1, w + 2, ... (modulo the number of ports), where w is the winner of the
previous selection. After reset the order starts at port 0.

10.3 Frame lengths
------------------

Two lengths are formed from the head record of every dequeued frame. Its
length L includes the FCS. The edited length E is the frame length after the
port's tag change, and the wire length W adds the 20 bytes of preamble,
start delimiter and inter-frame gap. The edit mode is read from
``csr.port[p].edit_mode`` in the cycle after the acceptance. The following
table gives E.

===============  ==============  ====================
Edit mode        Tag present     Edited length E
===============  ==============  ====================
Transparent      either          L
Insert           no              L + 8
Insert           yes             L (tag updated)
Strip            no              L
Strip            yes             max(L - 8, 64)
===============  ==============  ====================

An edit mode value of 3 is treated as transparent. W = E + 20.

10.4 Outstanding bytes
----------------------

Each port keeps an outstanding count O(p) of 17 bits, which is 0 after
reset. For a dequeue of port p accepted in cycle H, E is added in cycle
H + 2, and the bytes reported on ``mac_bytes[p]`` are subtracted in the cycle
in which they are reported. Written as an update,
O(p) in cycle k + 1 equals O(p) in cycle k minus ``mac_bytes[p]`` in cycle k,
plus E when a dequeue of p was accepted in cycle k - 2. The MAC must never
report bytes of a frame that was not dequeued, so O(p) never goes below 0.
The limit must cover the loop from selection through the read request and
the packet buffer to the MAC. Because a port is offered while O(p) is below
the limit, a port with frames of at least the limit keeps the line busy when
the loop takes no longer than the limit's transmission time (74 cycles for
192 bytes at 10 Gb/s). With 64-byte frames three frames are in flight, which
covers 97 cycles. The reset value of 192 bytes kept a 10 Gb/s port at full
rate with 64-byte frames and a packet-buffer latency of 64 cycles
(``top_line_rate_latency``, ``make test``).

10.5 Projected wire-free time
-----------------------------

Each port keeps a projected wire-free time F(p) in ticks, with 32 integer
bits compared modulo 2^32 and 16 fraction bits. Its value is 0 after reset.
F(p) is called stale in a cycle when its integer part minus ``now``, taken
modulo 2^32, is 2^30 or more. This covers a time behind local time and a
time left far ahead of it by reset or a time load.

The wire duration of a frame is D = W * ``csr.port[p].ticks_per_byte``, an
exact product in ticks with 16 fraction bits, computed with the rate read in
cycle H + 2. For a dequeue of port p accepted in cycle H, the base B is F(p)
as held in cycle H + 4, or ``now`` of cycle H + 4 with a zero fraction when
F(p) is stale in that cycle. F(p) equals B + D from cycle H + 6. In every
other cycle k, a stale F(p) is set to ``now`` of cycle k with a zero
fraction, so F(p) never falls behind local time by more than one cycle.

10.6 Rules for the user
-----------------------

The queue manager must deassert ``tq_nonempty`` of a queue in the cycle
after it accepts a dequeue of that queue, and keep it deasserted until the
queue's next head is loaded. ``tq_head`` is read only while ``tq_nonempty``
is asserted, in the cycle of the acceptance. Assertions in the unit check
that no queue is dequeued twice without its ``tq_nonempty`` bit having been
seen deasserted in between, and that O(p) never goes below 0.
