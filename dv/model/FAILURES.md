# Reference model against the design: disagreements

This file lists every case in which the scoreboard and the design disagreed
on a top-level test, with the side that the specification (doc/interface.rst)
shows to be wrong. Each case gives the stimulus, the expected and the seen
outcome and the section that decides it.

## 1 Open cases

No disagreement is open. The runs that were made are listed in section 2.

## 2 Runs

The top-level tests of dv/tb were run with the scoreboard and the plusarg
`+sb_keep_going`, so that every mismatch is printed instead of only the first.
The runs are listed in the following table. A run counts as clean when the
scoreboard reported no mismatch, whatever the testbench's own checks gave.

| Build | Tests | Seeds | Runs | Scoreboard mismatches |
|---|---|---|---|---|
| both | every `top_*` line of dv/tests.list | as listed there | 34 | 0 |
| large | directed, random, backpressure, drops, frame_errors, time_wrap, throughput, exhaustion, line_rate_latency, apb_reset, release_latency | 10 to 17 | 88 | 0 |
| small | the same eleven tests | 1 to 6 | 66 | 0 |

The 34 listed runs used the final model. The seed runs used the build before
it, which bounded an enqueue by its read request 7 cycles later instead of
the 9 cycles of section 7.11, so its admission checks were slightly looser.

Two runs failed the testbench's own checks, which are not disagreements
with the model: top_release_flood_large (197 release slots lost while
reached frames waited, against a target of 0) and release_latency on the
small build with seed 5 (one release 8 cycles after its key, against a
target of 6). The scoreboard reported no mismatch during either run, but its
end-of-test check did not run, because the testbench stopped first.

## 3 Limits of these runs

The scoreboard cannot see a fault that the stimulus never provokes. In these
runs the configuration was written before traffic, apart from the time loads
of time_wrap and the writes of apb_reset, so the configuration-window rules
of the model README (section 3) were exercised on fewer than 20 descriptors per run.
No run changed an edit mode, a stream entry or a threshold bank under
traffic. The strict-priority check only uses released frames as witnesses
(README.md, section 2), so priority between unshaped classes is not checked.
