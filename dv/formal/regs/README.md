# Bank swap proofs

## 1. Design

Tables and buffer registers have two banks. Descriptors latch the active bank
at intake and read their tables in it through four pipeline stages (filter,
meter, regulator, buffer admission), and every port runs its gate control list
from one bank. APB writes go to the bank that is not active. After a swap the
old bank stays in use until the last descriptor that latched it has been
decided and every gate list has moved to the new bank. `cht_regs_swap`
raises `swap_pending` from the swap until then, and the register file refuses
writes to banked tables and a second swap while it is raised.

The proof is run on `cht_regs_swap`. The refusal in `cht_regs_core` is a
combinational condition on `swap_pending` and is not part of the proof. The
harness stands in for the rest of the block.

* The active bank flips and `swap` pulses in the same edge, and a swap is
  refused while `swap_pending` is raised.
* Every stage keeps its records in order with the bank each latched at intake.
  A pass takes the oldest record on to the next stage and a discard removes
  any record. A record leaves a stage no earlier than the cycle after it
  entered.
* A port moves its gate list to the active bank at any time and never back.
* Reset is low in the first cycle and free afterwards.

## 2. Properties

The following table lists the assertions.

| Property | Meaning |
|----------|---------|
| Old record | While any stage holds a record of the bank that is not active, `swap_pending` is raised. |
| Old gate | While any port runs the bank that is not active, `swap_pending` is raised. |

Two cover statements show that the proof is not vacuous. The first holds a
swap pending with an old record in the last stage. The second completes a swap
while the first and last stages still hold records.

The ownership proof alone does not show that a swap completes. The
completion proof (`cht_regs_swap_bound_props.sv`, section 3) runs
`cht_regs_swap` in the same harness and follows the time since the flip.
The drain event is a cycle after the flip in which the pipeline holds no
record, or in which a record of the new bank is decided at the last stage.
The following table lists its assertions.

| Property | Meaning |
|----------|---------|
| Clear after drain | Once the drain event has happened and every port runs the active bank, `swap_pending` is low 6 cycles later at the latest. |
| Pending at the flip | `swap_pending` is high in the cycle of `swap`. |
| Completion bound | With every port starting a gate cycle on the new list within M cycles of the flip and the drain event within N cycles, `swap_pending` is low from cycle max(N + 5, M + 1) after the flip. |

The first two hold for every environment of the harness. The bound is proved
with N = M = 8, which gives 13 cycles. With a limit of 12 the proof fails
with a trace that drains at cycle 8, so the bound is exact. Runs by hand with
other values confirmed the formula (N = 3 and M = 9 hold at 10 and fail at
9, N = 10 and M = 2 hold at 15 and fail at 14). The design clears 5 cycles
after the drain event at the latest. A limit of 5 also holds and 4 fails,
so the 6 cycles of the specification leave one cycle of margin.

A bound on the old records alone does not bound the swap. With every port
moving within 8 cycles and no old record left after 8 cycles, the stuck
cover reaches cycle 63 after the flip with `swap_pending` still high. In such
a trace the pipeline never runs empty and every new record is discarded
before the last stage.
The specification allows this (the swap may stay pending until the first gap
in the traffic).

The bank proof (`cht_regs_bank_props.sv`) runs `cht_regs_core`, the register
file behind the APB synchronizer, with free APB requests, a free table owner
and free status inputs. `swap_pending` is raised with `ctl.swap` and falls
at any later cycle, which covers every behaviour of `cht_regs_swap`. The
following table lists its assertions.

| Property | Meaning |
|----------|---------|
| No banked request | No request to a banked table is placed on `tbl_req` while `swap_pending` is high. |
| Thresholds kept | The buffer thresholds of the old bank keep their value while `swap_pending` stays high. |
| Shadow bank named | A request to a banked table on `tbl_req` names the shadow bank and is never held while `swap_pending` is high. |

A write of COMMAND with SWAP set waits while a table operation is in
progress, so the bank of a table operation never changes under it. Before
that wait was added, a table write placed before a swap kept its bank until
the owner answered, and when that swap drained and a second one followed
before the answer, the write named the old bank of the second swap while it
was pending (step 10 of the trace). The third task found this. With the
wait in the RTL it is a full proof, and a copy without the wait still fails
it.

The counter proof (`cht_regs_counters_props.sv`) runs `cht_regs_counters`
with free status events and no register load. The harness keeps the number
of error events of each port and kind since reset, counting both channels,
so a cycle with an event on each channel adds 2. The following table lists
its assertions.

| Property | Meaning |
|----------|---------|
| Event bound | FCS_ERROR_COUNT, READ_ERROR_COUNT and LENGTH_ERROR_COUNT of every port hold at least the events up to two cycles before and at most those up to the current cycle, compared modulo 2^32. |
| Two-cycle count | Each of those counters equals the events up to two cycles before. |

The event bound is what the specification requires (Register file,
section 3.4, with the read of a counter taken in the cycle of the counter
value). It is not inductive alone, because a counter that lags by one event
meets it for as long as events keep coming, and abc pdr did not finish it
within 10 minutes with two ports. The two-cycle count is the design's own
latency, which the bound allows, and with it k-induction proves both at
depth 4. A design with another latency within the bound needs a new helper.
The covers show a step of 2 on three counters of different ports.

Loads are left out, because the counter that a load picks is coded inside
the register file. A write in the cycle of an event is covered by the
register file unit testbench. DROP_COUNT is not part of the proof.

## 3. Sizes and tasks

The proof uses four stages (as at the top level), two ports and a 2-bit
occupancy counter, so a stage holds at most three records. The tasks are
listed in the following table, with the run times of one `make formal`.

| Proof                         | Task         | Engine       | Depth     | Run time |
|-------------------------------|--------------|--------------|-----------|----------|
| Ownership                     | pdr          | abc pdr      | full      | 8 s |
| Ownership                     | reach        | smtbmc yices | cover, 24 | 2 s |
| Clear after drain             | pdr          | abc pdr      | full      | 2 s |
| Clear after drain             | reach        | smtbmc yices | cover, 24 | 2 s |
| Completion bound              | drain_pdr    | abc pdr      | full      | 6 s |
| Completion bound              | drain_reach  | smtbmc yices | cover, 24 | 2 s |
| Old records only              | stuck_reach  | smtbmc yices | cover, 70 | 12 s |
| No banked request, thresholds | pdr          | abc pdr      | full      | 24 s |
| No banked request, thresholds | reach        | smtbmc yices | cover, 24 | 3 s |
| Shadow bank named             | across_swaps | abc pdr      | full      | 24 s |
| Event bound, two-cycle count  | prove        | smtbmc yices | k = 4     | 3 s |
| Event bound, two-cycle count  | reach        | smtbmc yices | cover, 8  | 1 s |

The completion tasks are in `cht_regs_swap_bound.sby`, the bank tasks in
`cht_regs_bank.sby` and the counter tasks in `cht_regs_counters.sby`. The
bank and counter proofs use the small build configuration. The counter
proof also passed by hand with the large build configuration (16 ports).
The reach tasks show that no proof is vacuous. The clear cover holds a swap
pending 4 cycles after the drain event and completes a swap while the first
and last stages hold records. The bound cover holds a swap pending 12 cycles
after the flip. The bank covers show a swap executed right after a banked write that was
held for three cycles, and a threshold write landing in the shadow bank.

## 4. Simulation assertions

`cht_regs_swap_sva.sv` states both ownership properties and the clear after
drain as concurrent SVA and is bound to `cht_regs_swap` in the register file
unit testbench (`dv/unit/regs/tb_cht_regs.f`). Whether the `regs_swap` tests
reach the armed state of `a_clear_after_drain` was not measured. A discard does not tell its bank, so in
simulation a stage is known to hold an old record only when it holds more
records than the new bank can account for. That check is weaker than the
proof. The testbench moves `gate_bank` to the shadow bank a few cycles before
it writes the swap command, which no gate list does, so the gate assertion
covers only ports that have kept their bank since the last swap. Built by hand
(small build) from a copy of `cht_regs_swap.sv` with the drained-stage fault
of section 6, the swap test with seed 20 stopped on `a_old_record_pending`.

## 5. Running

The proofs are run from the repository root with `dv/formal/regs/prove.sh`,
or with every other unit's proofs by `make formal`. The script prints one
`PASS` or `FAIL` line per task and exits non-zero when any task fails, times
out or is undecided. A task listed as known would print `KNOWN` when it
ends in a counterexample and `FAIL` otherwise. None is listed now.

## 6. Results

Every task printed PASS with `dv/formal/regs/prove.sh` (Yosys 0.69 with sby),
with the status fields of two channels and PORT_HOLDOVER in the register
file. As a control of the counter proof, a copy of its harness that counts
one event for a cycle with an event on both channels fails the two-cycle
count at step 3, and with that assertion removed it fails the event bound
at step 3. Every `regs_*`
test passed with the assertions bound (`make test TESTS='regs_*'`, 21 tests).
As a control, a copy of `cht_regs_swap.sv` in which an empty stage counts as
drained without waiting for the stages ahead of it fails the pdr task at step
8 with an old record in a drained stage. This is a deliberate test fault, not
part of the design.
