# Tag stage proofs

## 1. Design

The tag stage of the egress editor (`cht_editor_tag`) ends a frame in the
cycle in which both its input side (`data_done`) and its output side
(`out_done`) are finished. A frame starts with `out_done` cleared, and in
every cycle inside a frame `in_frame` is loaded with
`!(data_done_next && out_done_next)`, so the cycle that sets the second of
the two done flags also clears `in_frame`. The stage therefore has no branch
for a frame with both flags set. The proofs below show that this state is
never reached from reset.

Reset is assumed low in the first cycle and is free afterwards, and every
other input is free.

## 2. Running

The proofs are run from the repository root with the following command. The
optional argument is the output folder (default build/formal/editor).

    dv/formal/editor/prove.sh

The script prints one `PASS` or `FAIL` line per task and exits non-zero when
any task fails or is undecided.

## 3. Tasks

The tasks are listed in the following table. The .sby file reads the RTL
with `read_slang` and reaches internal signals by hierarchical reference.

| Task      | Engine       | Depth          | Property |
|-----------|--------------|----------------|----------|
| pdr       | abc pdr      | unbounded      | `!(in_frame && out_done && !draining && in_valid)` and `!(in_frame && out_done && data_done)` |
| induction | smtbmc yices | k-induction, 8 | Same two assertions |
| reach     | smtbmc yices | cover, 40      | `in_frame && out_done && in_valid` and `in_frame && data_done && !out_done && in_valid` are reachable |

The reach task guards against a vacuous proof. It shows that each done flag
is set inside a frame while a beat is offered.

## 4. Results

Each task printed PASS with `dv/formal/editor/prove.sh` (Yosys 0.69 with sby).
As a control, the first assertion weakened to
`!(in_frame && out_done && in_valid)` fails under pdr at step 11, in the
draining state. The proofs run in CI as part of `make formal`.
