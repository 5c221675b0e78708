# Transmission selection proofs

## 1. Design

Each port of transmission selection (`cht_tx_select_port`) keeps, per
channel, the classes of its frames in flight in dequeue order, in 8 places
addressed by a head and a tail pointer. A `frame_sent` pulse ends the frame
at the head, so it names the class whose count it decrements. Each class
keeps a count of its frames in flight and the channel of its last dequeue.
A class is held back (`blocked`) while it has frames in flight and its
channel in the active bank differs from that channel, so a class moved by a
swap waits for its own frames on the old channel and for no other frame.

The proof is run on one `cht_tx_select_port`. Its sizes are fixed by the
package (8 classes, 8 places per channel), so the proof covers them in full.
Ports keep separate state and see only their own dequeues, so one port
stands for all. The harness stands in for the rest of the unit.

* The gate engine and the shapers are cut out. Their outputs (gates open,
  credits, deficits, DRR pointers, the gate view) are free in every cycle,
  so the result holds for any gate list and any shaper state.
* The preemptable bit of every class is free in every cycle, which includes
  a swap in any cycle.
* The request register is that of `cht_tx_select`. A selection takes the
  offered class and channel of the port when no request is pending, and the
  request is held until it is accepted or withdrawn, both at any time. At
  most one dequeue is therefore accepted per two cycles.
* `port_allow[ch]` is free, except that it is low while channel ch has 8
  frames in flight.
* `frame_sent[ch]` is free, except that it comes only while channel ch has a
  frame in flight.
* No bytes are charged or reported, so each channel is open by the free
  byte limit alone.
* Reset is low in the first cycle and free afterwards.

The port arbitration, the hold after a dequeue and the rebase hold of
`cht_tx_select` are not modelled. They only take selections away.

## 2. Properties

The harness keeps a reference order per channel as a shift register, oldest
frame in slot 0, written from the accepted requests and shifted by
`frame_sent`. One class, chosen by the solver and constant after reset, is
followed, and its frames are counted per channel in the reference and in
the design's order. Because the solver may choose any class, the class
properties hold for every class. The following table lists the assertions.

| Property | Meaning |
|----------|---------|
| Order bounds | The design's order of each channel holds as many entries as the reference, never more than 8. |
| Order kept | Each place of the design's order holds the class of the reference slot it stands for. |
| Oldest sent | A `frame_sent` pulse names the class of the oldest frame of its channel. |
| Count | The count of the followed class equals its entries in the order of its recorded channel, and the number of its frames in flight in the reference. |
| One channel | The followed class has no entry in the order of the other channel, and no frame in flight there in the reference. |
| Offer | An offered class belongs to the offered channel by its preemptable bit, the channel's `port_allow` is high, and the followed class, when offered, has no frame in flight on the other channel. |
| Request | A pending request has room on its channel, and a request of the followed class meets no frame of it on the other channel. |
| Held back | The followed class is held back exactly while it has frames in flight on the channel other than its own. |
| Free after the last frame | When the last frame of the followed class ends with a pulse in cycle a and no frame of it is accepted in a, it is not held back in a + 1. |

Four cover statements show that the proof is not vacuous. The first offers
the followed class on one channel while its last frame went out on the other
and that channel still holds frames of other classes. The second offers the
followed class in the cycle after its last frame ended while it was held back
in the cycle of the pulse, which is the bound of the specification. The third
accepts a frame on a channel with 7 frames in flight in the cycle in which
one of them ends. The fourth holds 8 frames in flight on the express channel
while the followed class is held back.

## 3. Tasks

The tasks are listed in the following table, with the run times of one
`dv/formal/tx_select/prove.sh`.

| Task      | Engine                    | Depth      | Run time |
|-----------|---------------------------|------------|----------|
| induction | smtbmc yices, k-induction | full, k = 1 | 6 s |
| reach     | smtbmc yices              | cover, 24  | 1 s |

The assertions together are inductive at k = 1, so the induction task is a
full proof. abc pdr did not finish within 5 minutes, neither on this harness
nor on one that checked all 8 classes at once. With all 8 classes checked at
once, k-induction needed 282 s, and the followed class brings it to a few
seconds. The reach task reaches its four covers at steps 4, 5, 17 and 18.
The bmc task in the sby file is used only by `faults.sh` (section 6).

## 4. Simulation assertions

`cht_tx_select_flight_sva.sv` states the same properties as concurrent SVA
for every class at once, with the same reference order, and adds that an
accepted dequeue has room on its channel. It is bound to every
`cht_tx_select_port` in the three transmission selection unit testbenches
(`dv/unit/tx_select/tx_select_tb.f`, `tx_select_features_tb.f` and
`tx_select_preempt_tb.f`).

As a check that the assertions can fire in simulation, the first testbench
was built by hand (small build) from a copy of `cht_tx_select_port.sv` whose
class counts are not decremented by `frame_sent`. Test random with seed 2
stopped on `a_count_in_order` at 461 ps. No other fault was tried in
simulation, and whether the channel tests reach a class held back by its own
frames with these assertions bound was not measured.

## 5. Running

The proofs are run from the repository root with
`dv/formal/tx_select/prove.sh`, or with every other unit's proofs by
`make formal`. The optional argument is the output folder (default
build/formal/tx_select). The script prints one `PASS` or `FAIL` line per
task and exits non-zero when any task fails, times out or is undecided.

`dv/formal/tx_select/faults.sh` runs the controls of section 6. It copies
the sources to build/formal/tx_select_faults, applies each fault to the copy
of `cht_tx_select_port.sv`, and runs the bmc task (smtbmc, 24 cycles). It
prints a `CAUGHT` line for each failed assertion and a `FAIL` line for a
fault that ends in no counterexample or whose text is not found. It is not
part of `make formal`.

## 6. Results

Both tasks printed PASS with `dv/formal/tx_select/prove.sh` (Yosys 0.69 with
sby). Every small-build test of the three unit testbenches passed with the
assertions bound (`make test TESTS='tx_select_*_small'`, 34 tests). The
large builds were not run. As controls, faults were applied to copies of `cht_tx_select_port.sv`
by `faults.sh`. These are deliberate test faults, not part of the design.
The held-back assertion fails first for most faults that break the channel
rules, so three runs also leave it out of the copy of the proof, to show
that the weaker assertions catch the fault on their own. The following
table lists the results.

| Fault in the copy | Held-back assertion | Result |
|-------------------|---------------------|--------|
| Class count not decremented by `frame_sent` | kept | Count fails at step 5 |
| Channel of a class not recorded at its dequeue | kept | Held back fails at step 4 |
| The same | left out | Count and one channel fail at step 4 |
| Class never held back | kept | Held back fails at step 4 |
| The same | left out | Offer fails at step 4, the followed class is offered with a frame on the other channel |
| Class held back while the other channel holds any frame (design review finding P-2) | kept | Held back fails at step 4 |
| The same | left out | Free after the last frame fails at step 6 |
| Tail of every channel advanced by each dequeue | kept | Order bounds fail at step 4 |
| Class written one place after the tail | kept | Order kept and oldest sent fail at step 4 |
| `frame_sent` names the newest frame instead of the oldest | kept | Oldest sent fails at step 6 |

The request assertions were not seen to fail in a control. They follow from
the request register and the `port_allow` assumption, and they are there so
that the assertions are inductive together.
