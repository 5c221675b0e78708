# Chamois-TM

Chamois-TM is an egress traffic manager for time-sensitive Ethernet bridges.
It sits between the forwarding pipeline and the MACs, holds descriptors and
decides when each frame may leave. The large build serves 16 ports at
10 Gb/s and the small build 8 ports at 2.5 Gb/s, both at 480 MHz on ASAP7.

```
                  +------------------------------------ cht_tm ---------------------------------------+
 descriptors ---->| stream filter --> meter engine --> regulators and --> queue manager ==> shaper queues |
                  |      |            (rings, admit)   dampers           |   ^     |          |         |
                  |      |                 ^  head checks                |   |  release (t1 = key)      |
                  |      |                 +---------------------- calendar (slots, staging) <+         |
                  |      |                                               v                              |
                  |      |                        transmission queues --> transmission selection        |
                  |      v                                               (SP, CBS, DRR, gates)          |
 discards <-------|  discard mux <-- every stage    read requests <-------+--> jobs                     |
 AXI-S in  ======>|                                              egress editor x P ====================>|==> AXI-S to MAC
 APB4      ------>| registers, shadow banks, swap, statistics     time base --> local time              |
                  +-----------------------------------------------------------------------------------------+
```

## Features

- Stream filter with port, length, stream, priority, maximum-SDU and
  class-map checks, a double-banked stream table and drop reasons.
- Profile meter engine: 1,024 meters (256 in the small build), each with a
  history ring of 32 cumulative 44-bit sums of bytes or frames, granules of
  2^k ticks, four sliding or jumping windows and a 16-entry admit table
  giving pass, mark or drop. Leaky bucket, jumping window and the
  multi-window shift-register scheme run as programs. Rings are brought
  current lazily on access, a background sweeper bounds every lag, and a
  hold mode re-checks a shaper-queue head at each granule boundary.
- Token-bucket regulator per stream after IEEE 802.1Qcr, a group eligibility
  time per shaper queue, maximum residence time, and a per-hop damper that
  holds a frame to t1 + delta from the delay tag, with nonconforming and
  late-tag handling and an expiry sweep of stored times.
- Queue manager with a shared descriptor pool, hardware-built free list,
  buffer admission with per-port and per-class minimums, dynamic thresholds
  and per-stream shares, linked shaper and transmission queues, and at most
  eight frames in flight per port so a stalled MAC holds only its own port.
- Eligibility calendar with one slot per shaper queue, a 64-cycle
  look-ahead, a 32-entry staging set and urgency-ranked selection.
- Transmission selection per port and class by strict priority,
  credit-based shaper or deficit round robin, time-aware gates on
  synchronized time with double-banked lists and a guard band, a limit on
  bytes in flight to the MAC and round robin between ports.
- Egress editor per port: delay tag insert, update or strip in the edit
  mode read at each frame's selection, FCS check and regeneration, inverted
  FCS on bad input.
- Statistics per stream, shaper queue and transmission queue, one RAM per
  writing path, read through the table window.
- Time base with prescaler, time load and snapshot capture, and an APB4
  register file with a four-phase clock crossing and a two-phase swap of
  every shadow bank.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, registers and behaviour, the specification |
| doc/microarchitecture.rst | Unit organization and departures from the plan |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/test_plan.rst | Test approach, invariants, targets and the choice of delta |
| doc/synthesis.rst | Synthesis flow, constraints and timing results |
| sw/cht_regs.h | C register header |

## Use

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, Python 3
with scapy, and zlib.

| Command | Action |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make test` | All unit and top-level tests, ends with `N passed, N failed` |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test COVERAGE=1` | The same tests built with line, branch and cover-point coverage |
| `make coverage` | Merges the coverage data of the last `make test COVERAGE=1` and checks 90 % of lines and branches and every cover point of the test plan |
| `make formal` | SymbiYosys proofs under dv/formal, ends with `N passed, N failed` |
| `make mutants` | Deliberate one-line test bugs of the units whose tests pass |
| `bash .ci/run` | Everything CI runs |

The test command is `make test COVERAGE=1`, which CI runs so that the same
run gives the coverage data. Plain `make test` runs the same tests without
coverage. A subset runs with `make test TESTS='qm_* calendar_*'`.

## Measured results

The figures below were measured by `make test` (the test named in each row)
and by `make -C syn synth-unit` or `make -C syn synth-small`. Synthesis
figures are before layout, with ideal clocks and no wire load, and
doc/synthesis.rst gives them in full.

| Figure | Target | Measured | Test or target |
|---|---|---|---|
| Sustained 64-byte line rate, 16 ports | one enqueue and one release per 2 cycles, no drops | 0.496 descriptors per cycle offered and accepted, lag 0, no drops; burst of 2,000 at 1.999 cycles per enqueue and 1.973 per release | top_throughput_large |
| Same, meter on every shaped stream | no drops of conforming frames | 15,999 descriptors in 32,254 cycles, lag 0, 0 discards | top_meter_throughput_large |
| Same, regulators and dampers on the shaped streams | no drops of conforming frames | 0.496 per cycle, lag 0, 0 discards; burst 2.000 cycles per enqueue, 1.974 per release | top_throughput_regulated_large |
| Same, shapers and gates programmed open | one enqueue and one release per 2 cycles | 0.496 per cycle, lag 0, 0 discards (the log names the figure top_throughput) | top_throughput_shaped_large |
| Entry after eligibility into an empty transmission queue | never early, at most 6 cycles | never early; worst 4 cycles in 600 samples | top_release_latency_large |
| Same, releases and unshaped appends both at line rate | at most 6 cycles | worst 1 cycle in 2,139 entries, 0 early of 4,762 releases | top_release_flood_large |
| Same, random 64-byte line-rate traffic | at most 6 cycles | worst 1 cycle in 7,876 entries | top_throughput_entry_large |
| Isolation: one stream at ten times its contract beside a best-effort flood, no meter on it | conforming streams: no drops, delay within delta | no drops; worst delay 5,152 ticks against a delta of 5,152, and 8,645 against 8,645 | top_isolation_small |
| Same, misbehaving stream policed by its meter in drop mode | as above | 362 of its 400 frames dropped by the meter; conforming streams no drops, worst delay 5,152 against 5,152 and 8,645 against 8,645 | top_isolation_metered_small |
| Conforming queue-mate behind a stream within the 2-tick rounding allowance | delay within delta | 1,000 ticks against a delta of 1,000 | top_isolation_allowance_small |
| Three chained instances, last hop isolated, 250-byte frames | end-to-end spread within 2 ticks | 621 to 623 ticks, spread 2 ticks, delta 207 ticks per hop | top_three_hop_small |
| Credit-based shaper share, class at 20 % idle slope, insert mode | within the bound of section 10 | 62,468 wire bytes against 62,499 (bound 692) | top_shares_insert_large |
| Deficit round robin, quanta 3,000 and 1,000 | share 0.750 | 0.750 | top_shares_transparent_large |
| Time-aware gates, frames outside their window | none | 0 of 2,794 frames; 14 frames ending just after a list start are not judged, because the hold mask before a list has no guard band | top_gates_large |
| Line rate beside 192 hold-mode meters holding (179 held heads at most) | one enqueue and one release per 2 cycles, no drops, entry within 6 cycles | 0.496 enqueues and 0.360 conforming releases per cycle, both equal to offered; burst 2.000 cycles per enqueue and 1.973 per release; worst entry 1 cycle in 11,425; 0 drops | top_hold_release_rate_large |
| Queue-mates behind held heads in a shared shaper queue | within the bound of section 5.5.1 | all 96 within the bound; worst delay 1,712 ticks beside a hold limit of 1,500 ticks | top_meter_hold_shared_large |
| Swap of rates, bursts, deltas, link delays and meter and buffer thresholds under traffic | every frame as the model predicts from its bank | 4 swaps, 2,186 frames that waited across a swap kept their old-bank eligibility, 0 mismatches | top_swap_rates_large |
| Descriptors taken during the COMMAND write of a swap, intake running | each judged by the old or the new bank, switching once in intake order | 24 swaps, 363 descriptors inside the write, none matching neither bank, no reversal | top_swap_intake_large |
| Edit mode rewritten with frames in flight | every frame edited in a mode in force at its selection, in write order per port | 640 frames, 81 inside a write's window, 0 mismatches | top_edit_mode_change_large |
| Occupancy read while its stream is admitted and freed | every update up to two cycles before done included | 606 reads, 79 with an update in that window, 0 outside | top_occupancy_meet_large |
| Strip mode, 64-byte tagged frames back to back | one beat per cycle | 8 cycles per frame | editor_strip_rate_large |
| One port at 64-byte line rate, packet-buffer latency 64 cycles | full line | 100.00 % | top_line_rate_latency_large |
| Other ports while port 0's MAC stalls | no loss | 99.74 % of line rate | top_port_stall_large |
| Head check, acceptance to answer | 56 cycles (section 5.9) | at most 48 cycles | meter_unit_random_large |
| Whole small build, 480 MHz, slow corner | no negative setup slack | +28 ps worst setup and register to register (transmission selection bank select to a deficit counter), 778,272 cells, 254,604 um^2 with 135 RAM macros, mapped with the unit hierarchy kept | make -C syn synth-small |
| Register-to-register setup slack at 2,083 ps, slow corner, units at large-build sizes | no negative slack | +127 ps (transmission selection) to +1,335 ps | make -C syn synth-unit |
| RTL coverage after the exclusions of dv/coverage/exclusions.txt, both builds merged | 90 % of lines and branches, every cover point of the test plan | 100.0 % of lines (833 of 833), 99.6 % of branches (985 of 989), 13 of 13 cover points hit; 94.3 % and 92.0 % as verilator_coverage counts every instance without exclusions | make coverage |
| SymbiYosys proofs at small sizes | every proof passes | 31 of 31 tasks (depths in doc/test_plan.rst, section 7) | make formal |
| Deliberate one-line test bugs, 30 drawn rows across every unit and one written by hand | every one caught or proved equivalent | 29 killed, 2 waived as equivalent with reasons | make mutants |

Layout (`make pnr`), the full-size `make -C syn synth-large` and the
gate-level test of the netlist have not been run.

## Known issues

| Issue | Reason |
|---|---|
| `bash .ci/run` took 1,824 s on 8 cores (tests with coverage 1,731 s, from an empty compiler cache), against an aim of half an hour | 336 tests built with coverage, the top-level ones taking about 5,000 core-seconds of simulation; builds are ordered costliest first and mutants run one row per core |
| `make -C syn synth-large` not run, so `make synth` has no complete result | The small build takes 57 minutes on this machine, and the large build has four times the calendar slots and meter rows |
| The whole small build was last synthesized before the transmission selection rework, at +28 ps worst setup (bank select into a deficit counter, 45 cells) | The shaper table is now held as active and shadow copies, so that path is gone in the unit run (make -C syn synth-unit UNIT=cht_tx_select BUILD=small HIER=1, worst register path +135 ps); the whole build was not run again |
| `make pnr` not run | No layout, routing or post-layout slack |
| Transmission selection was 390,906 cells at large-build sizes before its rework, which saves 10 % of cells at small sizes (206,545 against 228,541) | The large build was not synthesized again; the shadow bank in flip-flops and a credit adder per class remain, and doc/synthesis.rst (section 3.3) estimates a RAM-held shadow bank |
| Unit port path setup misses at the unit budget: calendar -419 ps (lookahead input to the urgency ranks), transmission selection -526 ps (enable to deficit), editor -172 ps | Unit runs split one period between input and output delays; the calendar's lookahead input is driven from a flip-flop of the time base, so the real budget is seen only in the whole-block run, which has not been run at large sizes |
| Hold misses of 6 to 12 ps on flip-flops that drive output ports | Hold buffers are inserted by the layout flow, which has not been run |
| Hold mode in a shared shaper queue delays queue-mates up to the hold limit | A rule for the user (section 5.5), not checked by the block; the bound of section 5.5.1 is tested by top_meter_hold_shared |
| A held head whose keys lag local time is checked at one granule start after another until its key reaches its deadline, so with granules near the check time of up to 64 cycles it can stay past its deadline in real time | Expiry needs both local time and key past the deadline (section 5.5); the specification advises granules well above 64 cycles and does not enforce it |
| A regulated stream without a damper that exceeds its contract delays its queue-mates up to its maximum residence time, and damped queue-mates can then be discarded as nonconforming (54 of 80 in top_regulator_shared_large) | A rule for the user (section 6.10): such a stream must be policed by a meter in drop mode or have its own shaper queue; top_regulator_shared_metered shows the remedy |
| The whole queue manager is not proved, the transmission queue only to 12 cycles, the shaper queue in full only at 2 descriptors (13 cycles at 4), and the calendar selector bound only at 64 slots without held heads | abc pdr did not finish within 10 minutes at larger sizes (dv/formal/qm/README.md, dv/formal/calendar/README.md); the selector figure of both builds follows by reasoning |
| A swap during its COMMAND write with intake running is tested for filter verdicts only; eligibility, tags and shaper queues of descriptors taken inside that write are not checked | The model predicts those for the old bank only inside the write, so the tests that vary them hold intake during it (top_swap_intake varies the filter verdicts) |
| In tx_select_gate_swap_stop_large, the list cycle of trial 2, which starts after 13,730 ns of busy line, sends 37 frames against 39 in later trials | Within the test's bound; not traced (dv/tb/FAILURES.md, case 1.1). The per-frame rounding first suspected is removed (review row D-16) and the count is unchanged |
| The calendar has not been synthesized again since its release entry is picked with a one-hot select (its last run gave -84 ps from the staging set to release_entry, which the queue manager does not register) | The unit run takes 67 minutes; the staging set alone gained 150 ps (+310 ps) with make -C syn synth-unit UNIT=cht_calendar_staging UNIT_DIR=calendar |
| A gated port is offered at most once in 9 cycles, and a gate window longer than two entries is treated as closing at the end of the next entry | Conservative gate look-ahead in transmission selection |
| A port switched to insert mode while its untagged frames are queued can send a frame up to 8 bytes longer than MAX_FRAME | The stream filter checks the length with the mode at filtering; section 11.5 makes it a rule for the user |
| tc_shaped of a class may change only while its queues are empty | One queue fed by both kinds is not supported; an assertion reports it |
| rst_n must stay low for 4 pclk cycles and presetn for 4 clk cycles | The reset crossing needs both sides to see it; top_core_reset_minimum and top_apb_reset_minimum test exactly these lengths |
