# Chamois-TM

Chamois-TM is an egress traffic manager for time-sensitive Ethernet bridges.
It sits between the forwarding pipeline and the MACs, holds descriptors and
decides when each frame may leave. The large build serves 16 ports at
10 Gb/s and the small build 8 ports at 2.5 Gb/s, both at 480 MHz on ASAP7.

```
                  +-------------------------------- cht_tm ---------------------------------+
 descriptors ---->| stream filter --> queue manager ==> shaper queues --> calendar (slots) |
                  |      |               |   ^                  pop/update   |   staging   |
                  |      |               |   +---------- release (t1 = key) <+             |
                  |      |               +--> transmission queues --> transmission select  |
                  |      v               v                                   | dequeue     |
 discards <-------|  discard mux <-------+            read requests <--------+--> jobs     |
 AXI-S in  ======>|                                              egress editor x P ========>|==> AXI-S to MAC
 APB4      ------>| registers, tables, counters        time base --> local time            |
                  +----------------------------------------------------------------------------+
```

## Features

Present in this release:

- Stream filter with port, length, stream, priority, maximum-SDU and
  class-map checks, a double-banked stream table and drop reasons.
- Queue manager with a shared descriptor pool, hardware-built free list,
  buffer admission with per-port and per-class minimums, dynamic thresholds
  and per-stream shares, linked shaper queues and transmission queues.
- Eligibility calendar with one slot per shaper queue, a 16-cycle
  look-ahead, a 16-entry staging set and head-check support for hold mode.
- Strict-priority transmission selection with a per-port limit on bytes in
  flight to the MAC and round robin between ports.
- Egress editor per port: delay tag insert, update or strip, FCS check and
  regeneration, inverted FCS on bad input.
- Time base with prescaler, time load and snapshot capture, and an APB4
  register file with a four-phase clock crossing.

Specified but not present: profile meter engine, token-bucket regulators,
jitter dampers, credit-based shapers, deficit round robin, time-aware gates,
statistics tables and the two-phase shadow swap. See the known issues below.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, registers and behaviour, the specification |
| doc/microarchitecture.rst | Unit organization and departures from the plan |
| doc/design_review.rst | Review findings and the tests that cover them |
| sw/cht_regs.h | C register header |

## Use

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, Python 3
with scapy, and zlib.

| Command | Action |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make test` | All unit and top-level tests, ends with `N passed, N failed` |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make mutants` | Deliberate one-line test bugs of the units whose tests pass |
| `bash .ci/run` | Everything CI runs |

The test command is `make test`. A subset runs with
`make test TESTS='qm_* calendar_*'`.

## Measured results

The figures below were measured by `make test` (the test named in each row)
and by `make -C syn synth-unit` at the large build's parameters. Synthesis
figures are before layout, with ideal clocks and no wire load.

| Figure | Target | Measured | Test or target |
|---|---|---|---|
| Sustained 64-byte line rate, 16 ports | one enqueue and one release per 2 cycles, no drops | 0.496 descriptors per cycle offered and accepted, lag 0, no drops | top_throughput_large |
| Burst of 2,000 descriptors | 2.0 cycles each | 1.999 per enqueue, 1.995 per release | top_throughput_large |
| Entry after eligibility into an empty transmission queue | never early, at most 6 cycles | never early; worst 4 cycles in 600 samples | top_release_latency_large |
| Same, releases and unshaped appends both at line rate | at most 6 cycles | worst 10 cycles, 2 of 2,155 entries above 6 | top_release_flood_large (known issue) |
| Intake during that flood, 16 ports at 64-byte line rate | one descriptor per 2 cycles | 0 lost intake slots, 4,762 releases, none early, no discard | top_release_flood_large |
| One port at 64-byte line rate, packet-buffer latency 64 cycles | full line | 100.00 % | top_line_rate_latency_large |
| Register-to-register setup slack at 2,083 ps, slow corner | no negative slack | +521 ps (queue manager) to +1,352 ps in every unit | make -C syn synth-unit |
| Calendar cells, large build | none | 358,002 cells, 16 macros | make -C syn synth-unit UNIT=cht_calendar |
| Deliberate one-line test bugs of the units present | every one caught or proved equivalent | 19 rows: 17 killed, 2 waived as equivalent with reasons | make mutants |

Layout (`make pnr`), the full-size `make synth` and the gate-level test of the
netlist have not been run.

## Known issues

| Issue | Reason |
|---|---|
| Profile meter engine, regulators, dampers, CBS, DRR, gates, statistics tables and the two-phase shadow swap are not present | Later work; specified in doc/interface.rst sections 5, 6 and 10 |
| Isolation, three-hop chain, meter, regulator, damper and swap tests are planned | They need the units above |
| Drop reasons 6, 7 and 8 cannot occur, and no head is held for a check at the top level | No meter or regulator in this release; the calendar and queue manager paths are covered by unit tests |
| top_release_flood_large: 2 of 2,155 entries later than 6 cycles, worst 10 | Under a line-rate release load a head can be popped after its key, because pops are one per 2-cycle slot and due heads are picked in slot order; not yet analysed further |
| Coincident keys beyond the pop rate leave late (calendar_coincident: worst 38 cycles) | One pop per 2-cycle slot limits how many heads with one key can be staged before it |
| Strip mode takes 9 cycles for a tagged frame of 64 bytes or less | The tag stage spends one cycle closing the tag gap; 8 beats in 9 cycles is still far above a 10 Gb/s line |
| The edit mode of a port must not change while it has frames dequeued and not yet sent | The editor samples the mode at the first beat and transmission selection at dequeue, so the byte count could drift |
| tc_shaped of a class may change only while its queues are empty | One queue fed by both kinds is not supported; an assertion reports it |
| One job queue serves all ports in the queue manager | An editor that stalls holds back jobs for other ports |
| A flag event and a write-1-to-clear of that flag in the same cycle are not checked | The testbench cannot see the executing cycle from outside |
| rst_n must stay low for 4 pclk cycles and presetn for 4 clk cycles | The reset crossing needs both sides to see it |
| Setup misses on unit port-to-port paths (editor -172 ps, tx select and filter -28 ps) and hold misses of -6 to -12 ps on output flops | Unit budgets split one period between input and output; the real budget is seen only in the full build, not yet timed |
| `bash .ci/run` took about 13 minutes on 8 cores, against an aim of 10 | Lint, elaboration, 146 tests and 19 mutant builds run in it |
| Formal proofs, coverage and layout are not run | Not yet in CI; the proofs need the common blocks' assertions in one-expression form |
