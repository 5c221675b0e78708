# Calendar selector proofs

## 1. Design

`cht_calendar_selector` picks one candidate slot per cycle for the
eligibility calendar. Stage 1 registers, for each group of 32 slots and each
rank, whether the group holds a candidate, leaving out the slot picked in the
same cycle. Stage 2 takes the lowest rank present and grants one group of
that rank round robin, passing over the group that stage 3 picks from when
another group holds a candidate. Stage 3 picks a member of the granted group
at or below that rank, round robin within the group, on the flags of its own
cycle. `enable` is low while the pop buffer could not take every head in the
pipeline, and a low `enable` gives no pick in the next cycle.

The proof is run on the selector alone with 64 slots (two groups, the
smallest size with a group round robin) and the eight ranks of the calendar.
The register file, the scan and the staging set are not part of it. The
harness stands in for the calendar.

* Every slot may become a candidate, leave and change its rank in any cycle,
  except that a slot picked in one cycle is no candidate in the next, because
  the calendar sets its busy flag at the end of the pick cycle.
* `enable` is free.
* One slot, chosen by the solver and constant, is watched. Once it is a
  candidate of rank 0 (its key reached) it stays one until it is picked.
* Reset is low in the first cycle and free afterwards.

The figure of the specification for the two builds (8 and 32 groups)
follows from the same two round robins and was not proved. Held heads are
not covered. They are candidates only in even cycles and only
while the check FIFO has room, so their pick also waits on the meter.

## 2. Properties

`waited` counts the cycles with `enable` high during the wait of the watched
slot, before the current cycle. The following table lists the assertions.

| Property | Meaning |
|----------|---------|
| Pick bound | The watched slot is picked no later than the cycle in which `waited` reaches 66 (shaper_queues + 2 for 64 slots). |
| Member lemma | At most 31 picks of other slots of the watched group come during its wait. The number of such picks plus the members between the last one picked and the watched slot stays below 32. |
| Group lemma | A pick from the watched group comes within 3 enabled cycles of the start of the wait and then within 2 enabled cycles of the previous one. |
| Link lemma | `waited` is at most the enabled cycles since the last pick from the group plus 3 + 2 (k - 1), where k is the number of such picks. |
| Rest | The harness counters are zero outside a wait. |

abc pdr did not decide the pick bound within 10 minutes with 64 slots, nor
with 32, nor with the lemmas added as further assertions, nor the link lemma
on its own. The proof is therefore split. The member and group lemmas are
proved by abc pdr on the selector. The link lemma is proved by k-induction
with the member and group lemmas as assumptions, and the pick bound by
k-induction with all three lemmas as assumptions. Each assumption is a
lemma that an earlier task proves for every reachable state, so the chain
holds for every reachable state.

The lemmas give a pick at `waited` = 65 at the latest (3 cycles to the first
pick from the group, 2 to each of the next 31), but the induction of the
bound closes only at 66. At 65 it needs the fact that the 32nd pick from
the group is the watched slot, and abc pdr did not prove the member lemma
with that fact added within 10 minutes. The proved bound is therefore 66,
one cycle above the sum of the lemmas, and it was not shown to be reached.
The covers show a pick from the group at the largest gaps of the group
lemma and a pick of the watched slot after 31 other picks of its group
(step 34).

## 3. Tasks

The tasks are listed in the following table. The run times were measured
with `make formal`, except those of member and reach_member, which are the
processor time of their sby runs.

| Task         | Property      | Engine                   | Depth      | Run time |
|--------------|---------------|--------------------------|------------|----------|
| member       | Member lemma  | abc dc2, scorr, pdr      | full       | 148 to 225 s |
| group        | Group lemma   | abc pdr                  | full       | 5 s |
| link         | Link lemma    | smtbmc yices, k-induction | full, k = 4 | 3 s |
| bound        | Pick bound    | smtbmc yices, k-induction | full, k = 4 | 3 s |
| reach_group  | Group covers  | smtbmc yices             | cover, 12  | 4 s |
| reach_member | Member cover  | smtbmc yices, no unroll  | cover, 36  | 208 to 237 s |

member simplifies the model with the ABC commands dc2 and scorr (signal
correspondence proved by induction) before pdr, so the proof stays
unbounded. On the same loaded machine it took 148 s, 155 s and 225 s of
processor time in three runs, and 203 s and 273 s in two runs with pdr
alone, against a limit of 600 s of wall-clock time.

reach_member runs yosys-smtbmc without unrolling (`--nounroll`). The cover
is reached at step 34 in both forms, and the solver's last step takes most
of the time. On the same loaded machine the task took 208 s, 225 s and
237 s of processor time in three runs without unrolling, and 333 s and
342 s in two runs with it, against a limit of 600 s of wall-clock time.

## 4. Simulation assertions

The pick bound is not bound into the calendar unit testbench. It needs a
counter per slot and holds only for heads without a check, and this was not
done.

The deadline rule of held heads is formed in the routing stage and the pop
buffer, outside the selector, and is not proved. It is checked in
simulation by the assertions `a_check_dated` (a check is dated at or after
its key and `now` and before its deadline) and `a_pop_before_deadline` (no
pop with check = 1 and drop = 0 is presented once `now` has reached its
deadline) in every calendar unit test.

## 5. Running

The proofs are run from the repository root with
`dv/formal/calendar/prove.sh`, or with every other unit's proofs by
`make formal`. The script prints one `PASS` or `FAIL` line per task and
exits non-zero when any task fails, times out or is undecided.
