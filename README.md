# Chamois-TM

Chamois-TM is an egress traffic manager for time-sensitive Ethernet bridges.
It sits between the forwarding pipeline and the MACs, holds descriptors and
decides when each frame may leave. Each port has an express and a
preemptable channel for a MAC with frame preemption. The large build serves
16 ports at 10 Gb/s and the small build 8 ports at 2.5 Gb/s, both at
480 MHz on ASAP7, with an APB clock of up to 100 MHz.

Section 4 gives the measured results, each with the test or make target
that measured it, and section 5 lists what is not met and what was not
run.

```
                  +------------------------------------ cht_tm -------------------------------------------+
 descriptors ---->| stream filter --> meter engine --> regulators and --> queue manager ==> shaper queues |
                  |      |            (rings, admit)   dampers           |   ^     |          |           |
                  |      |                 ^  head checks                |   |  release (t1 = key)        |
                  |      |                 +---------------------- calendar (slots, staging) <+           |
                  |      |                                               v                                |
                  |      |                        transmission queues --> transmission selection          |
                  |      v                                               (SP, CBS, DRR, gates, hold) ---->|--> hold_request to MAC
 discards <-------|  discard mux <-- every stage    read requests <-------+--> jobs (port, channel)       |
 AXI-S in  ======>|                                          express egress editor x P ==================>|==> AXI-S express to MAC
 AXI-S pre ======>|                                      preemptable egress editor x P ==================>|==> AXI-S preemptable to MAC
 APB4      ------>| registers, shadow banks, swap, statistics     time base --> local time                |
                  +---------------------------------------------------------------------------------------+
```

## 1. Features

- Stream filter with port, length, stream, priority, maximum-SDU and
  class-map checks, a double-banked stream table and drop reasons.
- Profile meter engine: 1,024 meters (256 in the small build), each with a
  history ring of 32 cumulative 44-bit sums of bytes or frames, granules of
  2^k ticks, four sliding or jumping windows and a 16-entry admit table
  giving pass, mark or drop. Leaky bucket, jumping window and the
  multi-window shift-register scheme run as programs. Rings are brought
  current lazily on access, a background sweeper bounds every lag, and a
  hold mode re-checks a shaper-queue head at each granule boundary, never
  later than local time, and discards it at its deadline.
- Token-bucket regulator per stream after IEEE 802.1Qcr, a group eligibility
  time per shaper queue, maximum residence time, and a per-hop damper that
  holds a frame to t1 + delta from the delay tag, with nonconforming and
  late-tag handling and an expiry sweep of stored times.
- Queue manager with a shared descriptor pool, hardware-built free list,
  buffer admission with per-port and per-class minimums, dynamic thresholds
  and per-stream shares, linked shaper and transmission queues, and at most
  eight frames in flight per port and channel so a stalled MAC holds only
  its own channel.
- Eligibility calendar with one slot per shaper queue, a 64-cycle
  look-ahead, a 32-entry staging set and urgency-ranked selection.
- Transmission selection per port and class by strict priority,
  credit-based shaper or deficit round robin, time-aware gates on
  synchronized time with double-banked lists and a guard band, a limit on
  bytes in flight to the MAC and round robin between ports.
- Egress editor per port and channel: delay tag insert, update or strip in
  the edit mode read at each frame's selection, FCS check and regeneration,
  inverted FCS on bad input.
- Frame preemption after IEEE 802.1Q and IEEE 802.3 clause 99, with an
  express and a preemptable channel per port. Each channel has its own
  frame streams and editor, so a preemptable frame that the MAC pauses
  stalls only its own channel. A bit of each class's entry in the banked
  shaper table puts the class on one channel, and a hold bit in each gate
  list entry drives hold_request to the MAC merge sublayer, readable in
  HOLD_STATUS. The request follows the entry current on synchronized time,
  so a new list, a list start and a start in the past each take the level
  of their own entries. A class moved to the other channel by a swap waits
  only for its own frames still in flight there, so its frames keep their
  order. An express frame is checked against its gate window with room for
  a preemptable frame already on the wire, given by the port's holdover.
  PORT_HOLDOVER resets to the wire time of a whole frame, for a link
  partner without preemption, and can be lowered to the longest
  non-preemptable fragment when the partner preempts. Ports are served in
  round robin and the express channel goes first only within a port, so
  express windows opened together on other ports do not starve a port of
  preemptable traffic. The bytes held at the MAC during a hold stay counted
  at the release, so a preemptable frame sent after it cannot run into the
  next window. The cases behind these rules are findings P-1 to P-5 of the
  design review.
- Statistics per stream, shaper queue and transmission queue, one RAM per
  writing path, read through the table window.
- Time base with prescaler, time load and snapshot capture, and an APB4
  register file with a four-phase clock crossing and a two-phase swap of
  every shadow bank.

## 2. Documents

The documents are listed in the following table.

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, registers and behaviour, the specification |
| doc/microarchitecture.rst | Unit organization and departures from the plan |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/test_plan.rst | Test approach, invariants, targets and the choice of delta |
| doc/synthesis.rst | Synthesis flow, constraints and timing results |
| sw/cht_regs.h | C register header |

## 3. Use

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, Icarus
Verilog 13, Python 3 with scapy, and zlib. The make targets are listed in the following table.

| Command | Action |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make test` | The CI set of unit and top-level tests, ends with `N passed, N failed` |
| `make regress` | The full regression, every test in each build it is listed for, with coverage |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test COVERAGE=1` | The same tests built with line, branch and cover-point coverage |
| `make coverage` | Merges the coverage data of the last `make test COVERAGE=1` and checks 90 % of lines and branches and every cover point of the test plan |
| `make formal` | SymbiYosys proofs under dv/formal, ends with `N passed, N failed` |
| `make mutants` | Deliberate one-line test bugs of every unit and of the changed lines of frame preemption, each run against its test on a copy |
| `make synth` | Whole-block synthesis and pre-layout timing of both builds (`make -C syn synth-small` and `synth-large` run one build) |
| `make pnr` | Layout of every unit, smallest first, with the results table of the synthesis and pre-layout timing notes, section 5 |
| `make -C syn synth-violators` | Count of setup violators of a whole-block run and its worst path outside named pins |
| `make -C syn macros` | RAM macros of every unit and the whole block in both builds, from a Yosys elaboration |
| `make -C syn gate-netlist` | Reset check of the synthesized small build in Icarus, from X (`gate-rtl` runs the replay on the RTL) |
| `make -C syn gate-verilator` | The gate_smoke replay on the synthesized small build in Verilator, from random initial state |
| `make -C syn equiv-calendar` | Equivalence of the calendar's slot groups with the revision before them |
| `make -C syn equiv-tx-select` | Equivalence of transmission selection's per-port module with the revision before it |
| `make -C syn equiv-calendar-phase` | Equivalence of the calendar's per-group scan phase copies with the single phase register before them |
| `make -C syn equiv-calendar-open` | Equivalence of the calendar's per-group check gate copies with the revision before them |
| `make -C syn equiv-tx-select-deficit` | Equivalence of transmission selection's deficit update with the revision before it |
| `make -C syn equiv-tx-select-ahead` | Equivalence of transmission selection's kept lead of the all-frames projection, per-port advance register and settle time with the revision before them |
| `bash .ci/run` | Everything CI runs |

The test command is `make test COVERAGE=1`, which CI runs so that the same
run gives the coverage data. It runs the CI set of dv/tests.list, in which
each top-level test runs in one build (test plan, section 1.1). Plain
`make test` runs the same tests without coverage. `make regress` runs the
full regression with coverage, the tests of dv/tests.list and
dv/regress.list together, and so every test in each build it is listed
for. A subset runs with `make test TESTS='qm_* calendar_*'`, or with
`make regress TESTS='top_swap_*'` from both lists.

## 4. Measured results

Each row names the test or the make target that measured it. A test name
stands for `make regress` with that test, and a test of the CI set also
runs in CI as `make test COVERAGE=1`. Synthesis figures are before layout, with ideal clocks and no
wire load, clock uncertainty, load on output ports, or drive or transition
on input ports. The synthesis and pre-layout timing notes (doc/synthesis.rst,
cited below as the synthesis notes) give them in full. A section number
without a document name refers to the interface specification. The results
are given in the following table.

| Figure | Target | Measured | Test or target |
|---|---|---|---|
| Sustained 64-byte line rate, 16 ports | one enqueue and one release per 2 cycles, no drops | 0.496 descriptors per cycle offered and accepted, lag 0, no drops. A burst of 2,000 took 1.999 cycles per enqueue and 1.973 per release | top_throughput_large |
| Same, meter on every shaped stream | no drops of conforming frames | 15,999 descriptors in 32,254 cycles, lag 0, 0 discards | top_meter_throughput_large |
| Same, regulators and dampers on the shaped streams | no drops of conforming frames | 0.496 per cycle, lag 0, 0 discards. A burst took 2.000 cycles per enqueue and 1.974 per release | top_throughput_regulated_large |
| Same, shapers and gates programmed open | one enqueue and one release per 2 cycles | 0.496 per cycle, lag 0, 0 discards (the log names the figure top_throughput) | top_throughput_shaped_large |
| Entry after eligibility into an empty transmission queue | never early, at most 6 cycles | never early, worst 4 cycles in 600 samples | top_release_latency_large |
| Same, releases and unshaped appends both at line rate | at most 6 cycles | worst 1 cycle in 2,139 entries, 0 early of 4,762 releases | top_release_flood_large |
| Same, random 64-byte line-rate traffic | at most 6 cycles | worst 1 cycle in 7,876 entries | top_throughput_entry_large |
| Sustained 64-byte line rate with half of every port's classes preemptable and aligned express windows with holds on ports 1 to 15 | one enqueue and one release per 2 cycles, no drops, entry within 6 cycles | 0.496 descriptors per cycle offered and accepted, lag 0, 0 discards, entry worst 1 cycle in 700 samples. A burst of 2,000 took 1.999 cycles per enqueue and 1.973 per release. Every held window of 1,000 ns with an express backlog carried 7 to 8 express frames (mean 7.99 in 557), against at least 7 by section 13.4 | top_preempt_line_rate_large |
| Isolation: one stream at ten times its contract beside a best-effort flood, no meter on it | conforming streams see no drops and a delay within delta | no drops, worst delay 5,152 ticks against a delta of 5,152 in class 0 and 8,645 against 8,645 in class 1 | top_isolation_small |
| Same, misbehaving stream policed by its meter in drop mode | as above | 362 of its 400 frames dropped by the meter. Conforming streams had no drops and a worst delay of 5,152 against 5,152 and 8,645 against 8,645 | top_isolation_metered_small |
| Conforming queue-mate behind a stream within the 2-tick rounding allowance | delay within delta | 1,000 ticks against a delta of 1,000 | top_isolation_allowance_small |
| Three chained instances, last hop isolated, 250-byte frames | end-to-end spread within 2 ticks | 621 to 623 ticks, spread 2 ticks, delta 207 ticks per hop | top_three_hop_small |
| Credit-based shaper share, class at 20 % idle slope, insert mode | within the bound of section 10 | 62,468 wire bytes against 62,499 (bound 692) | top_shares_insert_large |
| Deficit round robin, quanta 3,000 and 1,000 | share 0.750 | 0.750 | top_shares_transparent_large |
| Time-aware gates, frames outside their window | none | 0 of 2,794 frames. The 14 frames that end just after a list start are not judged (see the known issues) | top_gates_large |
| Strict priority at every dequeue, strict classes and a CBS class contending on two ports | no class taken while a strict or CBS class above it was eligible | 862 of 960 dequeues judged, 684 of them after waiting behind a higher class, none skipped, no violation | top_egress_strict_small |
| Steps of synchronized time, forward by three list cycles, back by three, and eight at random, under a running gate list | every frame selected after a step ends inside its window, and the port is served again within two list cycles | 0 frames late of 134, 213 and 224 judged, worst margin at the close 102 ns, longest silence 1,622 cycles against 5,761 (704 against 2,880 after the step back) | top_sync_step_forward_large, top_sync_step_backward_large, top_sync_step_random_large |
| CONTROL.intake_enable written 0 with descriptors offered and under traffic | no descriptor taken from one clk cycle after the write ends until it is written 1, nothing lost, duplicated or reordered | desc_ready low in every cycle of the disabled interval, 20 of 20 held descriptors and every frame in flight delivered as the model predicts | top_intake_disable_small, top_intake_disable_large |
| STATUS.idle with a descriptor accepted 13 to 26 cycles before intake is disabled, 50 trials | idle only when no accepted descriptor is inside the block, and a time load then accepted | 0 violations in 50 trials of each build | top_intake_idle_small, top_intake_idle_large |
| Shared pool limit of buffer admission in four-state simulation, distinct class minimums | the limit of section 7.5 with all eight class minimums, no unknown value | shared limit 2,828 in the small build with 2,928 checks, 13,756 checks in the large build, no unknown value | qm_admit_netlist_small, qm_admit_netlist_large |
| Line rate beside 192 hold-mode meters holding (179 held heads at most) | one enqueue and one release per 2 cycles, no drops, entry within 6 cycles | 0.496 enqueues and 0.360 conforming releases per cycle, both equal to offered. A burst took 2.000 cycles per enqueue and 1.973 per release. Worst entry 1 cycle in 11,425, 0 drops | top_hold_release_rate_large |
| Queue-mates behind held heads in a shared shaper queue | within the bound of section 5.5.1 | all 96 within the bound, worst delay 1,712 ticks beside a hold limit of 1,500 ticks | top_meter_hold_shared_large |
| Swap of rates, bursts, deltas, link delays and meter and buffer thresholds under traffic | every frame as the model predicts from its bank | 4 swaps, 2,186 frames that waited across a swap kept their old-bank eligibility, 0 mismatches | top_swap_rates_large |
| Descriptors taken during the COMMAND write of a swap, intake running | each judged by the old or the new bank, switching once in intake order, and every later fate (route, meter verdict, eligibility, admission, tag) from that bank | 238 descriptors inside the write, 232 of them showing their bank by their own verdict, none matching neither bank, no reversal. 26 and 30 shaped reads under the old and new bank, whose rates, bursts, classes, deltas, link delays and meter thresholds differ, with 0 mismatches | top_swap_intake_large |
| Held heads of hold-mode meters with granules of 1 and 32 ticks beside line-rate traffic | no held frame released at or after its deadline, every expiry discarded with reason head expiry | 1,207 head checks (966 dated at local time), 464 releases and 89 expiries in the large build, none released late. 2,187 checks, 677 releases and 419 expiries in the small build | top_meter_hold_expiry_large, top_meter_hold_expiry_small |
| Edit mode rewritten with frames in flight | every frame edited in a mode in force at its selection, in write order per port | 640 frames, 99 with more than one mode in their window, 0 mismatches | top_edit_mode_change_large |
| Occupancy read while its stream is admitted and freed | every update up to two cycles before done included | 606 reads, 79 with an update in that window, 0 outside | top_occupancy_meet_large |
| Tags written by the editor, parsed by scapy and every FCS checked with zlib | every tag as the model expects | 271 tags in 640 frames (edit-mode change), 40 of 40 (damper tags), 720 of 720 (three hops), 0 mismatches | top_edit_mode_change_large, top_damper_tags_large, top_three_hop_small |
| Strip mode, 64-byte tagged frames back to back | one beat per cycle | 8 cycles per frame | editor_strip_rate_large |
| One port at 64-byte line rate, packet-buffer latency 64 cycles | full line | 100.00 % | top_line_rate_latency_large |
| Other ports while port 0's MAC stalls | no loss | 99.74 % of line rate | top_port_stall_large |
| Head check, acceptance to answer | at most 56 cycles (section 5.9) | at most 48 cycles | meter_unit_random_large |
| Express 64-byte frames of class 7, eligibility to the first beat at the MAC, beside 1,518-byte frames of preemptable class 0 offered at 103 % of line rate | worst delay within the worst alone plus the MAC's preemption latency (34 cycles) and the dequeue spacing (5 cycles), and above that bound with every class express | 29 cycles alone, 60 beside the preemptable frames (bound 68), 641 with every class express. Longest wait at the MAC 0, 32 and 6 cycles, 50 preemptions | top_preempt_express_latency_large |
| hold_request across seven gate lists on one port, a swap to a list without hold, a start from wait and in the past, a return to idle and a step of synchronized time | the hold bit of the entry current at sync_time 7 cycles earlier (section 13.5), 0 in idle and wait | 89,189 cycles judged on port 2, 60 edges, the 31 timed from a list's change all at 7 cycles, HOLD_STATUS read 8 times, 0 mismatched hold levels in the scoreboard | top_preempt_hold_timing_small |
| Preemptable frames dequeued while the MAC holds the channel, then released | every frame of a class once and in order, every preemptable frame inside its window, no express frame waiting for a preemptable one | 20 preemptable frames dequeued during a hold, 11 release windows sent a frame after a held one, every preemptable frame inside its window. 22 express frames sent during holds, none waited for a preemptable frame | top_preempt_hold_release_small |
| A class moved between the channels by six swaps beside a 64-byte flood of a preemptable class | order kept on the wire. A move to express selected no later than section 10.2 allows from the cycle after the last beat of the class's last preemptable frame, a move to preemptable within that point plus the wire time of the byte limit and one largest frame | 36 frames of class 5 in order. 3 moves to express judged, the slowest selected 1 cycle after frame_sent. 3 moves to preemptable judged, the slowest 130 cycles against a limit of 6,988 | top_preempt_channel_move_small |
| 1,000-byte express frames of class 6 beside 1,518-byte preemptable frames, ahead of a protected window of class 7 after a held entry | every class 6 frame ends before the window and no preemptable byte falls in it, with a link partner that preempts and one that does not | 32 class 6 frames with each partner, every one ended in its window. With a partner that preempts (holdover 71 ns) 17 preemptions. Without preemption (holdover 1,234 ns, the reset value) 10 frames waited at the MAC for a whole preemptable frame | top_preempt_holdover_large |
| APB reset alone in the access phase of a write, a preemptable frame paused | the write aborted, the core and its configuration running on, PORT_HOLDOVER read back in the first pclk cycle after the reset, preemptable frames still sent | reset with 63 frames in flight, 600 of 600 frames delivered, 287 of them on the preemptable channel with 209 pauses, 0 scoreboard errors | top_preempt_apb_reset_small |
| Whole small build, 480 MHz, slow corner | no negative setup slack | met. +186 ps register to register (a port's gate bank through the rate select of transmission selection's sized stage to the partial products of the nanosecond multiply, 38 cells), +171 ps input to register (m_axis_tready and m_axis_pre_tready to their editors' edit-mode FIFO counts), +398 ps register to output, no input-to-output path. release_entry +455 ps, lookahead +1,031 ps, scan phase copies +968 ps, transmission selection inputs +614 ps and outputs +747 ps. The 55 crossing paths from pclk meet their bound by 1,838 ps and the 35 from clk by 9,806 ps. Hold -12 ps at BC on flip-flops that drive output ports. 875,084 cells and 264,270 um^2 with 130 RAM macros, identical instances mapped once. Yosys took 27 minutes and 1.2 GB on a shared machine | make -C syn synth-small |
| Whole large build, 480 MHz, slow corner | no negative setup slack | met. +60 ps register to register (local time of the time base to the calendar's pop flags, 19 cells), and +74 ps on the settle flag of a port's hold from synchronized time (32 cells), +168 ps input to register (m_axis_tready and m_axis_pre_tready to their editors' edit-mode FIFO counts), +50 ps register to output (local_time), no input-to-output path. release_entry +506 ps, lookahead +907 ps, scan phase copies +1,036 ps, transmission selection inputs +333 ps and outputs +750 ps. The 55 crossing paths from pclk meet their bound by 1,838 ps and the 35 from clk by 9,806 ps. Hold -12 ps at BC on flip-flops that drive output ports. 1,767,759 cells and 781,792 um^2 with 397 RAM macros. Yosys took 44 minutes and 1.7 GB on a shared machine | make -C syn synth-large |
| Layout of the time base at large-build sizes | routed, no DRC, no negative setup or hold slack at WC and BC | 3,206 cells, 1,987 um^2 core, setup +264 ps at WC, hold +4 ps at BC, 0 DRC, 0 unrouted nets, 44 minutes on two cores, 2.3 GiB | make -C syn pnr-units PNR_UNITS=cht_time_base |
| Layout of the egress editor at large-build sizes | as above | 10,171 cells, 4,796 um^2 core, setup +158 ps at WC, hold +6 ps at BC, 0 DRC, 0 unrouted nets, 103 minutes on two cores, 4.2 GiB | make -C syn pnr-units PNR_UNITS=cht_editor |
| Layout of the regulator stage at reduced sizes (2 ports, 256 streams) | routed, no DRC, no negative setup or hold slack at WC and BC | 35,003 cells, 3 RAM macros, 29,441 um^2 core, setup +103 ps at WC, hold +16 ps at BC, 0 DRC, 0 unrouted nets, 61 minutes on three cores, 14.5 GiB | make -C syn pnr-reduced PNR_REDUCED=cht_regulator |
| Layout of transmission selection at reduced sizes (1 port), as two designs, the port module and the rest with the port module placed as a macro from its abstract | as above | not met. The port module (21,792 cells, 9,089 um^2 core) is routed with 0 DRC and 0 unrouted nets and holds at BC (+4 ps), but misses setup by 103 ps at WC (TNS -393 ps) against the port budgets taken from the rest, in 140 minutes and 7.6 GiB. The rest (27,385 cells with the port module as one macro) has not been routed (see the known issues) | make -C syn pnr-reduced PNR_REDUCED=cht_tx_select |
| Layout of the stream filter at large-build sizes | routed, no DRC, no negative setup or hold slack at WC and BC | 11,383 cells, 8 RAM macros, 63,562 um^2 core, setup +146 ps at WC, hold +9 ps at BC, 0 DRC, 0 unrouted nets, 64 minutes of detailed routing and timing after 13 to global routing, 13.2 GiB. The run predates only the holdover field of the port configuration input, which the unit does not read | make -C syn pnr-units PNR_UNITS=cht_stream_filter |
| Layout of the queue manager at reduced sizes (2 ports, 8 streams, 512 descriptors), hold repair aimed 20 ps above 0 | as above | not run on this RTL (see the known issues). Its RTL has 39,212 cells and 10 RAM macros at these sizes | make -C syn pnr-reduced PNR_REDUCED=cht_qm |
| Layout of the register file at large-build sizes | routed, no DRC, no negative setup or hold slack at WC and BC | not run on this RTL (see the known issues) | make -C syn pnr-units PNR_UNITS=cht_regs |
| Layout of the statistics unit at reduced sizes (the small build's, 25 RAM macros) | routed, no DRC, no negative setup or hold slack at WC and BC | 28,898 cells, 73,851 um^2 core, setup +134 ps at WC, hold +7 ps at BC, 0 DRC, 0 unrouted nets, 104 minutes (19 to global routing, 85 for detailed routing and timing), 19.1 GiB. The run predates only the channel field of the job input, which the unit does not read | make -C syn pnr-reduced PNR_REDUCED=cht_stats |
| Layout of the calendar at reduced sizes (64 slots, 6 staging entries) | routed, no DRC, no negative setup or hold slack at WC and BC | missed by 0.6 ps of hold at BC (TNS -0.7 ps). 40,234 cells, 2 RAM macros, 14,261 um^2 core, setup +3 ps at WC, 0 DRC, 0 unrouted nets, 110 minutes (31 to global routing, 79 for detailed routing and timing), 12.2 GiB | make -C syn pnr-reduced PNR_REDUCED=cht_calendar |
| Gate-level replay flow with the RTL standing in for the netlist | the scoreboard and model pass on the replayed outputs | passed: 66,805 clk and 13,952 pclk edges matched the recording, 256 frames accepted, 242 delivered, 14 meter drops, 538,857 scoreboard checks and 0 errors. Traces with a flipped bit of m_axis_tdata, m_axis_pre_tdata and rdreq each fail the replay. 8 minutes | make -C syn gate-rtl |
| gate_smoke on the synthesized small build (identical instances shared) in Verilator, from random initial state | the scoreboard and model pass on the netlist's outputs | passed on the netlist of make -C syn synth-small (875,084 cells): 66,805 clk and 13,952 pclk edges replayed, 256 frames accepted, 242 delivered, 14 meter drops, 538,857 scoreboard checks, 0 errors and no unknown digit. 36 minutes, 3.3 GB peak | make -C syn gate-verilator |
| Synthesized small build (identical instances shared) from X in Icarus, outputs from reset release to cycle 300 | every control output known | no unknown value at the 674 event points from reset release to cycle 300 (the target exits with a failure on a cut run by design, as a speed measurement). Run 4 minutes, 3.6 GB | make -C syn gate-netlist GATE_CYCLES=300 |
| RAM macros of the statistics unit, large build | at most 32, so the power grid fits between them | 32 | make -C syn macros |
| Reduced layout sizes | under 40,000 cells for every unit past 40,000 cells at its build's sizes | missed by the calendar, 40,234 cells (64 slots, 6 staging entries). Queue manager 39,212 (8 streams), regulator 35,656 (256 streams), transmission selection 21,792 for the port module and 27,385 for the rest with the port module as a macro (1 port), meter 39,402 (small build, its submodules kept), statistics 28,898 (small build, 25 RAM macros) | make -C syn synth-unit CHT_SIZE=reduced with the unit's CFG in TOP_PARAMS, make -C syn synth-unit UNIT=cht_meter BUILD=small HIER=1 for the meter, and the synthesis step of make -C syn pnr-reduced with the unit in PNR_REDUCED for the calendar, the queue manager, transmission selection and the statistics unit |
| Register-to-register setup slack at 2,083 ps, slow corner, units at large-build sizes | no negative slack | +245 ps (calendar, from the selector's group_valid through the group round robin to its check gate copies) to +1,154 ps (time base, to a look-ahead copy). Egress editor +1,060 ps, meter +951 ps, statistics unit +762 ps. The stream filter, the register file, the queue manager, the regulator stage and transmission selection have no unit run at these sizes (see the known issues) | make -C syn synth-unit, with HIER=1 for the meter and the calendar and SYNTH_SLANG_ARGS=--disable-instance-caching=false for the calendar |
| RTL coverage after the exclusions of dv/coverage/exclusions.txt, CI set of both builds merged | 90 % of lines and branches, every cover point of the test plan | 99.7 % of lines and 99.3 % of branches, in the CI run of this RTL | make test COVERAGE=1, then make coverage, in taskset -c 0,1 bash .ci/run |
| Functional cover points (test plan, section 4), CI set of both builds merged | every point hit or waived with a reason | 179 points, 179 hit, 0 waived | make coverage, in the same CI run |
| SymbiYosys proofs at small sizes | every proof passes | 37 of 39 tasks passed in the CI run, in 666 s. The 2 tasks of transmission selection's frames in flight failed to elaborate, because their harness still named the port module's old ports. With the harness mended they pass (induction 12 s, reach 4 s, by dv/formal/tx_select/prove.sh), and the whole set has not been run again | make formal |
| Deliberate test bugs, 42 one-line rows across every unit and the changed lines of frame preemption, and three patches of the held advance | every one killed or proved equivalent, at most two waived with a reason | 43 passed, 0 failed in the CI run: every row killed or waived with its reason | make mutants |
| Calendar slot groups against the revision before them, 64 slots | equivalent cycle for cycle | proved: 10,759 paired signals, every register paired one to one, 68 s. A copy with a deliberate fault in the group leaves the 64 due flags unproven | make -C syn equiv-calendar |
| Transmission selection's per-port module against the revision before it, 2 ports | equivalent cycle for cycle | proved: 13,596 paired signals, 128 s. A copy with a deliberate fault in the port module leaves both ports' port_open flags unproven | make -C syn equiv-tx-select |
| Calendar's per-group scan phase copies against the single phase register before them, 64 slots | equivalent cycle for cycle | proved: 15,879 paired signals, 66 s. A copy whose second phase copy wraps one step early fails with 6 signals unproven | make -C syn equiv-calendar-phase |
| Calendar's per-group check gate copies against the revision before them, 64 slots | equivalent cycle for cycle | proved: 15,879 paired signals, the check_open pins of both groups among them, 64 s. A copy with a deliberate fault in the gate fails | make -C syn equiv-calendar-open |
| Transmission selection's deficit update against the revision before it, shaper module | equivalent cycle for cycle | proved: 1,847 paired signals, 6 s. Copies that select the visited sum without the visit valid or invert the class decode fail | make -C syn equiv-tx-select-deficit |
| Transmission selection's kept lead of the all-frames projection over synchronized time, per-port advance register and registered settle time of a hold, against the revision before them, 1 port | equivalent cycle for cycle | proved: 15,479 paired signals, 64 s. The advance register is paired with the earlier one at the top, all_ahead with the earlier projected_all less sync_previous, and settle_time with the earlier hold_rise_time plus holdover_q. Copies with a deliberate fault fail: a held advance that adds one more leaves 96 signals unproven (projected_all under its three names, run before the settle time was registered), and a settle time one higher leaves the 32 bits of settle_time unproven | make -C syn equiv-tx-select-ahead |
| Full regression with coverage, both lists, every test in each build it is listed for | every test passes | 462 runs, 462 passed in 110 minutes with two jobs on a machine that also ran layouts and synthesis. The 16 meter_unit_*_large runs first failed because their build was stopped by hand during the run, and passed when run again (35 s) | make regress |
| CI run time on two cores, fresh clone, empty HOME, CI=true, no standard input | half an hour (the requirements), at most 60 minutes on two cores | 5,907 s (98 min) on cores 0 and 1 of a machine that also ran layouts, synthesis and the regression: 315 passed, 1 failed (the proofs above, since mended), 268 tests of the CI set among them | taskset -c 0,1 bash .ci/run |

`make pnr` lays out the large build unit by unit from one config and SDC,
smallest first, with every run capped in memory. Units under 40,000 cells at
the large build's sizes are laid out at those sizes, and the larger ones at
the reduced sizes of syn/cht_reduced_pkg.sv (synthesis notes, section 5.1).
Transmission selection is laid out at 1 port as two designs, the port
module and the rest, in which the port module is placed as a macro from its
abstract. The statistics unit is also laid out at reduced sizes, the small
build's, because its large-build RAM macros need a die past the router's
memory. The small build whole is also past 40,000 cells, so it is laid out
unit by unit too, at the small build's sizes where a unit is under 40,000
cells there. Of those runs only the meter's and the statistics unit's are in
the flow, because their reduced sizes are the small build's own. The time
base, the egress editor, the stream filter, the regulator stage and the
statistics unit meet sign-off. The reduced
calendar is routed with no DRC and misses hold at BC by 0.6 ps, and the
reduced meter runs out of memory in detailed routing. Transmission
selection is laid out as two designs, whose port module misses setup at WC and whose rest is not routed.
The register file and the queue manager have not been laid out on this RTL
(see the known issues).
Detailed routing runs one design at a time in a 20 GiB memory group on two
threads, and macro-heavy units have cores sized for their macros
(synthesis notes, section 5). Layout timing uses propagated clocks and the
extracted wires, but no clock uncertainty, output load or input drive or
transition.

## 5. Known issues

Every unmet target, skipped or limited check and rule for the user is listed
in the following table, with its reason and the test or make target where it
is measured.

| Issue | Reason | Measured by |
|---|---|---|
| The CI run of this RTL took 5,907 s on two cores, past the 60 minutes allowed, and its formal stage failed on the harness of the frames-in-flight proofs, since mended and passing alone. CI has not been run again on the mended harness | The test stage alone took 5,235 s beside layouts, synthesis and the regression on the other cores, which held up to 16 GB. The testbench builds take most of the run (test plan, section 1.1) | taskset -c 0,1 bash .ci/run |
| CI runs each top-level test in one build and most unit tests in the small build only. The other 194 runs are in the full regression, which CI does not run | The rule that picks the build is given in the test plan, section 1.1. make regress runs all 460 | make regress |
| The calendar at the large build's sizes misses setup by 3 ps from the lookahead port to the rank flip-flops of a group, under the unit's input budget. Register to register it meets setup by 245 ps | Single runs of this unit differ by up to a few hundred picoseconds on the same path. In the whole block lookahead is a flip-flop of cht_time_base, and the paths have not been timed after layout (synthesis notes, section 3.11) | make -C syn synth-unit UNIT=cht_calendar BUILD=large HIER=1 SYNTH_SLANG_ARGS=--disable-instance-caching=false |
| The reduced calendar is routed with 0 DRC and 0 unrouted nets and meets setup (+3 ps at WC), but misses hold at BC by 0.6 ps (TNS -0.7 ps) on two paths from update_q into a record RAM tile. syn/config.mk aims its hold repair 20 ps above 0, as the queue manager's, and no layout of the calendar has been made with that margin | The machine runs one detailed routing at a time, one to two hours each (synthesis notes, section 5.3) | make -C syn pnr-reduced PNR_REDUCED=cht_calendar |
| The reduced meter is not laid out. Its layout runs out of memory at the 20 GiB cap at 10 % of its first detailed routing iteration, on a core of 80,280 um^2 at 35 % | The halos of its 54 macros set the die, and the router's memory grows with the die. A smaller halo for its register files, or a split of the unit, has not been tried (synthesis notes, section 5.3) | make -C syn pnr-reduced PNR_REDUCED=cht_meter |
| Transmission selection is not laid out to sign-off. Its port module is routed with 0 DRC and 0 unrouted nets and meets hold, but misses setup by 103 ps at WC, and the rest, with the port module as a macro, has not been routed. A run of the rest with an abstract of the port module taken after clock tree synthesis stopped in global routing on congestion (GRT-0116) | The unit whole is past 40,000 cells at 1 port, so it is split, and the paths that cross the split (csr and tq_nonempty into the port module, the class pick out of it) get the port budgets of syn/budget.tcl, which leave the port module too little time. Pins facing each other or registers at the boundary have not been tried (synthesis notes, section 6) | make -C syn pnr-reduced PNR_REDUCED=cht_tx_select |
| The register file and the reduced queue manager are not laid out on this RTL, whose register file gained the holdover and hold status registers and the counters of both channels, and whose queue manager counts frames in flight per channel. | Each takes one to two hours of detailed routing in about 14 GiB, and the machine routes one such design at a time. The runs of transmission selection came first. The steps of the queue manager up to global routing have been run on this RTL | make -C syn pnr-units PNR_UNITS=cht_regs, make -C syn pnr-reduced PNR_REDUCED=cht_qm |
| The whole small build is not laid out | Its cell count (section 4) is many times the 60,000 cells or so that take 18 GB on this machine. make -C syn pnr-small was not started | make -C syn synth-small |
| The reduced calendar has 40,234 cells, 234 above the 40,000 cells of a unit layout, and is laid out at that size | Its 64 slots are the least that its selector allows, its 8 scan lanes follow from the 8-cycle scan, and its staging set is cut to 6 entries. The run routes within the 20 GiB memory group (synthesis notes, section 5.1) | make -C syn pnr-reduced PNR_REDUCED=cht_calendar |
| The meter has 204 RAM macros in the large build | Each lane's ring fills its fakeregfile_128x64 macros exactly, and that is the largest register file with a bit write mask in the PDK (synthesis notes, section 3.9) | make -C syn macros |
| The stream filter, the register file, the queue manager, the regulator stage and transmission selection have no unit run at the large build's sizes on their RTL, so their timing at those sizes is known only from the whole-block runs | The unit runs were not repeated after the last change to each unit. A run of transmission selection at those sizes with its hierarchy kept was stopped after 59 minutes, still mapping the top (synthesis notes, section 3) | make -C syn synth-unit UNIT=<unit>, with HIER=1 SYNTH_SLANG_ARGS=--disable-instance-caching=false for transmission selection |
| The shadow shaper bank of transmission selection stays in flip-flops | Four of its six fields, the preemptable bit among them, are read for every class in every cycle, and a swap must give selection the whole new bank in one cycle (section 10.9). The other two would fall below the RAM wrapper's macro size (synthesis notes, section 3.4) | make -C syn synth-unit UNIT=cht_tx_select_tables UNIT_DIR=tx_select BUILD=small, with and without the shadow copy |
| The statistics unit takes 106,137 um^2 in the large build, twice the 56,340 um^2 of the same counters in two-port register files, and a table read takes 8 cycles, the specification's limit | The one-port RAMs are deep macros, which cost more per bit, and a lane of 1,024 entries fills half a fakeram7_2048x39. Packing four counters per word is not done | make -C syn synth-unit UNIT=cht_stats |
| The queue manager has 480 maximum-slew violations before buffering, 66 of them on the occupancy RAM write nets | The nets are unbuffered before layout, and the queue manager is laid out only at its reduced sizes | make -C syn synth-unit UNIT=cht_qm |
| Identical instances share one module only through slang's instance caching, which is marked experimental upstream | Its netlist check on cht_editor was undecided after 6 cycles. The gate_smoke replay runs on the netlist with shared modules (section 4) | make -C syn synth-small, make -C syn gate-verilator |
| Flip-flops that drive output ports miss hold by up to 12 ps at BC before layout | The layout flow repairs them, and no routed unit misses hold on such a path (section 4) | Each unit's make -C syn synth-unit, make -C syn synth-small and make -C syn synth-large, then make -C syn pnr-units |
| The netlist replay runs only in zero-delay Verilator. The from-X check in Icarus covers the first 300 cycles of the netlist | Icarus runs the netlist at about 1.6 clk cycles per second, so its full run would take about 7 hours (test plan, section 8) | make -C syn gate-netlist, make -C syn gate-verilator |
| The gate-level replay needs the netlist to match the RTL cycle for cycle, and reads unknown bits of unused data as zero | A legal one-cycle difference would show as a failure. The Icarus bench checks data only while its valid is high (test plan, section 8) | make -C syn gate-verilator, make -C syn gate-netlist |
| The held-head deadline rule (section 5.5) is checked by assertions and tests only, not proved | The calendar proofs cover the selector (test plan, section 7) | top_meter_hold_expiry, top_meter_hold_deadline, calendar unit tests |
| The model accepts, for the first head check of a head, any check time from local time at the descriptor's acceptance, which is looser than section 5.5 | The update that makes a frame the head is not probed | top_meter_hold tests |
| The priority check skips the selections that it cannot decide (71 of 958 dequeues in top_gates_small, 132 of 600 in top_swap_intake_small) and is off in the gate-level replay | The guard band, a credit near 0, the bank around a swap and a head appended just after its queue emptied are known to the testbench only within bounds (test plan, section 2.1). The replayed netlist has no transmission queue to probe | top_gates_small, top_swap_intake_small, make -C syn gate-verilator |
| The scapy tag check masks the marked flag, and the tag delay of an unshaped frame is checked against a range (up to 5,909 ticks wide in top_edit_mode_change_small) | Only the model predicts the meter's verdict, and it checks the bit in its match of the whole frame. An unshaped frame's t1 lies between acceptance and its read request | top_edit_mode_change, top_damper_tags, top_three_hop |
| top_gates does not judge the 14 frames that end just after a list start | In the idle and wait states the gates take the hold mask without a guard band (section 10.7), so such a frame may end inside the list's first entry | top_gates_large |
| The fix that stops the projected wire-free time from gaining rounding with every frame sent through the hold mask has no test of its own in the idle and wait states | The gain is checked on a busy line only (design review, section 2) | tx_select_gate_swap_stop |
| top_smoke_random_init_large and top_smoke_random_init_small draw a new reset seed on every run, so their outcome can differ between runs | This is deliberate. The seed is printed in the log to reproduce a failure | top_smoke_random_init_large, top_smoke_random_init_small |
| A few functional cover points are hit by only one test (c_damper_tag_saturated and c_damper_age_saturated by regulator_tags, c_calendar_release_key_wrap by calendar_wrap, c_regulator_eligible_by_group by regulator_b2b) | A change of those tests' stimulus can drop them, and make coverage then fails | make coverage |
| The whole queue manager is not proved. The transmission queue is proved only to 12 cycles, the shaper queue in full only at 2 descriptors (13 cycles at 4), and the calendar selector bound only at 64 slots without held heads | abc pdr did not finish within 10 minutes at larger sizes. The selector figure of both builds follows by reasoning (test plan, section 7) | make formal |
| The statistics path is proved only to 22 cycles, and its read window is not written as concurrent SVA | abc pdr did not finish. The run-time reads of the statistics testbench check the read window in simulation (test plan, section 7) | make formal, stats tests |
| Hold mode in a shared shaper queue delays queue-mates up to the hold limit | This is a rule for the user (section 5.5), not checked by the block. The bound of section 5.5.1 is tested | top_meter_hold_shared |
| A regulated stream without a damper that exceeds its contract delays its queue-mates up to its maximum residence time, and damped queue-mates can then be discarded as nonconforming (54 of 80 in top_regulator_shared_large) | This is a rule for the user (section 6.10). Such a stream must be policed by a meter in drop mode or have its own shaper queue, and top_regulator_shared_metered shows the remedy | top_regulator_shared, top_regulator_shared_metered |
| A gated port is offered at most once in 9 cycles, and a gate window longer than two entries is treated as closing at the end of the next entry | The gate look-ahead of transmission selection is conservative (sections 10.2 and 10.7.1) | tx_select_gate_long_window |
| A port switched to insert mode while its untagged frames are queued can send a frame up to 8 bytes longer than MAX_FRAME | The stream filter checks the length with the mode at filtering. Section 11.5 makes it a rule for the user | not tested |
| After a step of synchronized time the projected wire-free time of a port is later than the wire by up to the gate lead plus 20 bytes of wire time per outstanding frame, and it stays late until the line goes idle. This shortens the usable part of the windows that follow | The rebase of section 10.4 takes an upper bound on the wire time still owed, so that no frame can end after its window | top_sync_step_forward, top_sync_step_random |
| A frame whose read request left before a time load carries a delay tag measured across the load | The idle condition of a time load does not wait for the editors. Section 11.4 makes draining the egress ports first a rule for the user | not tested |
| tc_shaped of a class may change only while its queues are empty | One queue fed by both kinds is not supported, and an assertion of the transmission queues reports it (section 8.8) | transmission queue assertions in every test |
| PORT_LC_TC_MAP may change the class of a latency class only while no frame of that latency class waits at the port | A queued frame keeps the class given at filtering, so one shaper queue would release into two transmission queues and its read requests would leave out of order. The block does not check the rule (section 3.3.5) | not tested |
| rst_n must stay low for 4 pclk cycles and presetn for 4 clk cycles | The reset crossing needs both sides to see it | top_core_reset_minimum, top_apb_reset_minimum (exactly these lengths) |
| PORT_TICKS_PER_BYTE is read by no unit. It stays in the register map and keeps its value for software (section 3.3.5) | Transmission selection forms no projection in ticks, which would drive no output (synthesis notes, section 3.14) | register file tests |
| The move of a class to the preemptable channel is checked only against a loose limit, the wire time of the byte limit and one largest frame after the bound of section 10.2 | The outstanding count of the preemptable channel is not probed, so the cycle in which the channel is offered again is not known (test plan, section 9) | top_preempt_channel_move |
| hold_request can change several times while a list started in the past catches up, and top_preempt_hold_timing does not judge those cycles | The list steps through the past entries one per fetch. Software that needs a defined level gives those entries the level of the entry that will be current (section 13.5) | top_preempt_hold_timing |
| The hold bit must be set ahead of each protected express window for at least the MAC's hold advance, and PORT_HOLDOVER must cover the time the MAC needs to finish or pause a preemptable frame on the wire (the longest non-preemptable fragment, or a whole frame when the link partner does not preempt) | These are rules for the user (section 13.6). The block does not check them | top_preempt_holdover with both partners |
| During a hold the projection of every frame of a port also advances over the express frames sent, so after the release it can lie after the true end of the wire time owed and delay preemptable frames | This keeps the bytes held at the MAC counted at the release, so that no preemptable frame starts early (section 13.4) | top_preempt_hold_release |
