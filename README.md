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

No figure has been measured yet.

## Known issues

None listed yet.
