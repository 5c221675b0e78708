# Queue manager proofs

## 1. Design

The shaper queues of the queue manager (`cht_qm_shaper`) are linked lists.
The tail of each queue is kept in a 1R1W register file and the successor of
each descriptor in a one-port link RAM. The head of each queue is not held
here but in the calendar, which receives it with every update. An enqueue is
looked up and committed in phase 0 of a slot, and a pop from the calendar
arrives in phase 1. The pop compares its head against the tail, forwarding an
enqueue that committed one cycle earlier to the same queue, so an enqueue and
a release that meet on a one-element queue resolve in one stage.

The shaper and the transmission queues (section 4) are proved separately.
The whole queue manager was not attempted, because the shaper alone closes
under abc pdr only with two descriptors. The harness stands in for the rest
of the block.

* The slot phase toggles from reset as in `cht_qm`.
* The calendar keeps the head of every queue from the last update and may pop
  it in any later phase-1 cycle, with or without the drop flag.
* A descriptor is enqueued only while it is in no queue. It may come back one
  cycle after its pop, the cycle in which the shaper hands an expired head to
  the free list.
* Reset is low in the first cycle and free afterwards.

## 2. Properties

One descriptor, chosen by the solver and fixed from the first cycle, is
followed from its enqueue to its pop together with the number of descriptors
ahead of it in its queue. The harness also counts the descriptors in every
queue. The following table lists the assertions.

| Property | Meaning |
|----------|---------|
| Popped only while queued | A pop of the followed descriptor happens only while it is queued, from its own queue. A second pop is a duplicate. |
| Payload kept | The popped record carries the payload bit it was enqueued with. |
| Order | A pop from the followed descriptor's queue takes it exactly when every descriptor enqueued ahead of it has been popped. A descriptor that is skipped or lost fails here or in the next row. |
| Pop answered | Every pop is answered by an update of its queue in the next cycle, which reports the queue empty only when its count is zero. |
| Enqueue to empty | An enqueue to an empty queue hands its record to the calendar in the next cycle. |
| No other update | Updates come only from these two cases. |

Two cover statements show that the proof is not vacuous. The first pops the
followed descriptor after one descriptor ahead of it has gone. The second
pops the followed descriptor as the only element of its queue in the cycle
after another enqueue to that queue committed, which is the collision of
design review case DR-1.

## 3. Sizes and tasks

The proofs use one port and two latency classes (two shaper queues). Records carry their identifier and the `marked` bit. The other
fields are tied to zero to keep the state small. They are stored in the same
RAM word and pass the same forwarding multiplexers as the identifier.

The full proof (pdr) holds for every reachable state at two descriptors. With
three descriptors abc pdr did not finish within 7 minutes, and with four not
within 10 minutes. A second, bounded task therefore checks the same
assertions with four descriptors to a depth of 13 cycles from reset, which
reaches a queue three deep (a third cover statement,
compiled only into the reach_deep task, pops a descriptor that had two ahead
of it at step 10). At depth 14, abc bmc3 needed more than a minute. Deeper
queues and longer histories are covered only by the simulation assertions
below.

The tasks are listed in the following table, with those of the transmission
queues described in section 4.

| Task                     | Engine       | Descriptors | Depth      | Run time |
|--------------------------|--------------|-------------|------------|----------|
| cht_qm_shaper pdr        | abc pdr      | 2           | unbounded  | about 20 s |
| cht_qm_shaper reach      | smtbmc yices | 2           | cover, 24  | about 2 s |
| cht_qm_shaper bmc        | abc bmc3     | 4           | 13 cycles  | about 14 s |
| cht_qm_shaper reach_deep | smtbmc yices | 4           | cover, 13  | about 9 s |
| cht_qm_txq bmc           | abc bmc3     | 2           | 12 cycles  | about 12 s |
| cht_qm_txq reach         | smtbmc yices | 2           | cover, 24  | about 3 s |

## 4. Transmission queues

The transmission queues (`cht_qm_txq`) hold each queue's head in flip-flops
and its successors in two link stores, one for shaped and one for unshaped
appends, each with an 8-entry append FIFO in front of a one-port RAM. A
dequeue looks its head's successor up in the append FIFO or reads it from the
RAM, and the successor is loaded as the new head three cycles after the
dequeue. An append that meets the dequeue of a one-frame queue becomes the
successor directly.

The harness holds every request until it is taken, appends a descriptor only
while it is in no queue, keeps one kind of append per queue while the queue
holds frames, never lets the two kinds meet on one queue in one cycle, and
dequeues only a queue with a visible head. One descriptor chosen by the solver
is followed as in the shaper proof. The following table lists the assertions.

| Property | Meaning |
|----------|---------|
| Popped only while queued | The followed descriptor is popped only while it is queued, from its own queue, with its payload bit. |
| Order | A pop from its queue takes the followed descriptor exactly when every frame appended ahead of it has been popped. |
| No phantom head | A queue shows a head only while it holds a frame. |
| Reload bound | A queue that holds a frame shows a head at the latest 4 cycles after its last dequeue. |

The proof uses one port, two traffic classes (two transmission queues) and
two descriptors, with the same reduced records as the shaper proof. abc pdr
did not finish within 10 minutes, so the task is bounded model checking with
abc bmc3 to a depth of 12 cycles, which takes about 11 s. At depth 14, bmc3
needed more than a minute per step. A fault that the proof cannot reach within
12 cycles from reset is not excluded. Two cover statements show an unshaped
and a shaped append meeting the dequeue of a one-frame queue.

## 5. Simulation assertions

`cht_qm_shaper_sva.sv` and `cht_qm_txq_sva.sv` state the same properties as
concurrent SVA. They are bound to every `cht_qm_shaper` and `cht_qm_txq`
instance in the queue manager unit testbench (`dv/unit/qm/qm_tb.f`), and the
transmission queue assertions also in the transmission queue unit testbench
(`dv/unit/txq/txq.f`). In simulation the followed descriptor is the next one
enqueued after the previous one was popped, and the payload check compares
the whole record.

As a check that the shaper assertions can fire in simulation, the queue
manager testbench was built by hand (small build) from a copy in which the
tail forwarding was removed and the RTL's own assertion section was taken
out. Tests meet and basic with seed 2 stopped on `a_pop_answered`. The same
was tried for the transmission queue assertions with the direct successor
removed, but the testbench's own scoreboard stopped the run 4 cycles before
the reload bound would fire, so those assertions have not been seen to fire
in simulation.

## 6. Running

The proofs are run from the repository root with `dv/formal/qm/prove.sh`, or
with every other unit's proofs by `make formal`. The optional argument is the
output folder (default build/formal/qm). The script prints one `PASS` or
`FAIL` line per task and exits non-zero when any task fails, times out or is
undecided.

## 7. Results

All six tasks printed PASS with `make formal` (Yosys 0.69 with sby). As
controls, faults were applied to copies of `cht_qm_shaper.sv` and
`cht_qm_txq.sv` and the pdr or bmc task was run against each. These are
deliberate test faults, not part of the design.

| Fault in the copy | Result |
|-------------------|--------|
| Tail forwarding from the enqueue one cycle earlier removed | Fails at step 5, a pop reports the queue empty while a descriptor is left |
| Link forwarding from the enqueue one cycle earlier removed | Fails at step 6, the followed descriptor is popped a second time from a stale link entry |
| Transmission queue: an append that meets the dequeue of a one-frame queue no longer becomes the successor | Fails the reload bound at step 7 |
