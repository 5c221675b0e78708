# FIFO, skid buffer and arbiter proofs

## 1. Design

`cht_fifo` is the flip-flop FIFO behind most valid/ready handshakes in the
block, `cht_skid` is the two-entry skid buffer with registered ready, and
`cht_rr_arb` is the round-robin arbiter of the stream
multiplexers, the calendar selector and transmission selection. Both are
proved at small sizes with free inputs on every port. Reset is low in the
first cycle and free afterwards.

## 2. Properties

The FIFO is proved with a depth of 3, so the pointers wrap short of a power
of two, and 4-bit entries. One entry, picked by the solver at its push, is
followed with the number of entries ahead of it. The following table lists
the FIFO assertions.

| Property | Meaning |
|----------|---------|
| Count | `count` equals pushes minus pops. |
| Ready | `in_ready` is low only when the FIFO holds DEPTH entries. |
| Valid | `out_valid` is high whenever the FIFO holds an entry. |
| Held | An output that is valid and not taken stays valid with the same data in the next cycle. |
| Order | The followed entry is at the output, intact, once every entry ahead of it has been popped. |

The skid buffer is proved with 4-bit entries against the same table, without
the count row and with a capacity of two entries.

The arbiter is proved with 5 requesters, a count that is not a power of two.
A requester chosen by the solver is watched, and each cycle that grants
another requester while it requests and `advance` is high counts as one
pass-over. The following table lists the arbiter assertions.

| Property | Meaning |
|----------|---------|
| Grant bound | A request that stays raised is passed over at most REQUESTERS - 1 times, so it is granted within REQUESTERS advancing cycles. |
| One-hot | At most one grant, and a grant whenever any request is raised. |
| Requested | Only a raised request is granted. |
| Index | `grant_index` names the granted requester. |

A cover statement for each unit shows that the proof is not vacuous. The FIFO
and the skid buffer pop the followed entry while full, and the arbiter grants the watched
requester after REQUESTERS - 1 pass-overs, so the bound is tight.

## 3. Tasks

The tasks are listed in the following table.

| Task             | Engine       | Depth     | Run time |
|------------------|--------------|-----------|----------|
| cht_fifo pdr     | abc pdr      | unbounded | about 4 s |
| cht_fifo reach   | smtbmc yices | cover, 20 | about 2 s |
| cht_skid pdr     | abc pdr      | unbounded | about 2 s |
| cht_skid reach   | smtbmc yices | cover, 20 | about 1 s |
| cht_rr_arb pdr   | abc pdr      | unbounded | about 2 s |
| cht_rr_arb reach | smtbmc yices | cover, 20 | about 1 s |

## 4. Simulation assertions

`cht_fifo_sva.sv`, `cht_skid_sva.sv` and `cht_rr_arb_sva.sv` state the same
properties as concurrent SVA, with every requester watched at once. They are
bound to every instance in the queue manager unit testbench
(`dv/unit/qm/qm_tb.f`), which holds seven FIFOs and the multiplexer (a skid
buffer and a two-source arbiter) that merges refusals and head expiries into
the discard port.

## 5. Running

The proofs are run from the repository root with `dv/formal/common/prove.sh`,
or with every other unit's proofs by `make formal`. The script prints one
`PASS` or `FAIL` line per task and exits non-zero when any task fails, times
out or is undecided.

## 6. Results

All six tasks printed PASS with `make formal` (Yosys 0.69 with sby). As
controls, two faults were applied to copies of the units and the pdr tasks
were run against them. These are deliberate test faults, not part of the
design.

| Fault in the copy | Result |
|-------------------|--------|
| FIFO read pointer never advances | abc pdr reports FAIL. sby then ends with ERROR because yosys-witness cannot convert the trace of the FIFO memory, so no trace is kept. |
| Skid buffer spare entry loaded from an input that was not accepted | Fails the order assertion at step 5 |
| Arbiter priority mask never rotates | Fails the grant bound at step 6 |
