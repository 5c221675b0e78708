# Top-level test failures

This file holds the cases in which a top-level test disagrees with the
specification. Each case gives the test, its stimulus, what the
specification requires, what was seen and the section that decides. A test
with an open case stays in dv/tests.list with expect `known` until the case
is closed.

## 1 Open cases

No case is open.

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
