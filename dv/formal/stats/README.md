# Statistics path proofs

## 1. Design

A counter path of the statistics unit (`cht_stats_path`) keeps each counter
in two or three lanes, each a one-port RAM with a read-modify-write pipeline
(`cht_stats_lane`). Lane 0 issues in even cycles and lane 1 in odd cycles. A
path of three lanes sends the events that meet a table read to its spare
lane, and a path of two lanes holds such an event for one cycle. A RAM that
is read and written in one cycle drops the read in the flip-flop model that
the proof takes, so a schedule that lets a read meet a write shows up as a
wrong count.

The path is proved with 2 entries of 4 bits, once with three lanes and once
with two. The harness stands in for the rest of the unit.

* Reset is low in the first cycle only.
* After reset the harness clears one entry per cycle, as `cht_stats` does,
  and gives no event or table read meanwhile.
* Events add 1 to any entry in any cycle. With two lanes, no event follows
  another in the next cycle.
* A table read of any entry starts in any cycle in which the path is idle.
  Table writes are not part of the proof.

## 2. Properties

One entry, chosen by the solver and fixed from the first cycle, is followed
with a count of its events. The following table lists the assertions.

| Property | Meaning |
|----------|---------|
| Read window | A read of the followed entry returns at least the count of the cycle of its start and at most the count that includes the events of its done cycle, both modulo 2^4, which no window of up to 9 events can wrap. An event that is lost, counted twice or written over fails here. |
| Latency | A read is done within 7 cycles of its start. |

A cover task reaches a read of the followed entry whose window holds an
event. The two schedules were checked against two deliberate faults on a
copy of the sources, a spare lane that drops the event of the operation's
cycle and a two-lane path that drops the held event. The bounded proof
failed on both, at steps 18 and 16.

## 3. Bounds

The proofs are bounded at 22 cycles, which cover the clearing and two
table reads with events in every cycle. The bound is set by the solver
time, which grows about threefold per cycle beyond 20. abc pdr, tried at 4
entries of 6 bits, had not finished after 3 minutes for either schedule and
was stopped, so the unbounded proof is not claimed. The read
window is also checked in simulation by the run-time reads of the unit
testbench, and the latency by the assertion a_op_bounded.
