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

The proof does not show that a swap completes. A stage that holds records of
the new bank and passes none keeps `swap_pending` raised, which is safe but has
no bound.

## 3. Sizes and tasks

The proof uses four stages (as at the top level), two ports and a 2-bit
occupancy counter, so a stage holds at most three records. The tasks are
listed in the following table.

| Task  | Engine       | Depth     | Run time |
|-------|--------------|-----------|----------|
| pdr   | abc pdr      | unbounded | about 10 s |
| reach | smtbmc yices | cover, 24 | about 1 s |

## 4. Simulation assertions

`cht_regs_swap_sva.sv` states both properties as concurrent SVA and is bound
to `cht_regs_swap` in the register file unit testbench
(`dv/unit/regs/tb_cht_regs.f`). A discard does not tell its bank, so in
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
out or is undecided.

## 6. Results

Both tasks printed PASS with `make formal` (Yosys 0.69 with sby), and every
`regs_*` test passed with the assertions bound (`make test TESTS='regs_*'`).
As a control, a copy of `cht_regs_swap.sv` in which an empty stage counts as
drained without waiting for the stages ahead of it fails the pdr task at step
8 with an old record in a drained stage. This is a deliberate test fault, not
part of the design.
