# Top-level test failures

This file holds the cases in which a top-level test disagrees with the
specification. Each case gives the test, its stimulus, what the
specification requires, what was seen and the section that decides. A test
with an open case stays in dv/tests.list with expect `known` until the case
is closed.

## 1 Open cases

### 1.1 Late entry into an empty transmission queue under a release flood

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_release_flood_large |
| Stimulus      | Every port at 64-byte line rate for 20 us with shaped frames whose t5 lies 9,600 ticks ahead, then 20 us of unshaped frames at line rate while the held frames fall due at about one per slot |
| Expected      | A released frame enters an empty transmission queue within 6 cycles after its eligibility time (requirements) |
| Seen          | Seed 151: 2 entries later than 6 cycles, worst 10 cycles (5, worst 12, before the calendar's pop buffer released reached heads first). The backlog of reached, unreleased frames never exceeded 3, no frame was released early, intake lost no slot and the model found no mismatch |
| Specification | Eligibility calendar, sections 9.4 and 9.7 |
| Decision      | Open. The RTL follows the specification, which leaves the pick order free and allows a head popped after its key to leave late. With heads falling due at 99 % of the pop rate, the 6-cycle requirement is missed. The small build (one head per 16 cycles) passes. |

The test keeps expect `known` until the calendar meets the requirement.

## 2 Closed cases

### 2.1 s_axis_tready high during initialization

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_core_reset_large, top_core_reset_small |
| Stimulus      | Power-on, rst_n released, no read request issued yet |
| Expected      | Every `s_axis_tready` low until initialization ends |
| Seen          | `s_axis_tready` of every port high from cycle 22 after power-on, long before `init_done` |
| Specification | Overview, section 1.9 (resets and initialization) |
| Decision      | RTL. The editor may raise `s_axis_tready` one cycle after reset (section 11.8), so the top must hold it low until `init_done`. |

The top now gates every `s_axis_tready` and `s_axis_tvalid` with
`init_done`, and both tests pass. Every test checks all five port signals
during reset and initialization.

### 2.2 Statistics table read stops on a register-file assertion

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | Every top-level test, at its end-of-test statistics check (first seen with top_directed_small and the smoke test, seed 3) |
| Stimulus      | After initialization and a few frames, APB writes TBL_SELECT = 8 (TBL_STAT_ADMIT), TBL_INDEX = 0, then TBL_COMMAND = 0 (read) |
| Expected      | One table request, answered with one tbl_rsp.done within 8 core cycles, TBL_DATA loaded with the entry (sections 3.6 and 12.5) |
| Seen          | a_tbl_done_only_when_asked in cht_regs_core fails about 50 ns after the TBL_COMMAND write, and the simulation stops |
| Specification | Register file, section 3.6, and statistics, section 12.5 |
| Decision      | Closed. The statistics unit now answers each table request with exactly one done, and the end-of-test check passes on the small-build tests that were run. |
