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
  hold mode re-checks a shaper-queue head at each granule boundary, never
  later than local time, and discards it at its deadline.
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
| `make -C syn synth-small`, `synth-large` | Whole-block synthesis and pre-layout timing |
| `make -C syn pnr` | Layout of every unit, smallest first, with the results table (doc/synthesis.rst, section 5) |
| `make -C syn macros` | RAM macros of every unit and the whole block in both builds, from a Yosys elaboration |
| `make -C syn gate-netlist` | Reset check of the synthesized small build in Icarus, from X (`gate-rtl` runs the replay on the RTL) |
| `make -C syn gate-verilator` | The gate_smoke replay on the synthesized small build in Verilator, from random initial state |
| `make -C syn equiv-calendar` | Equivalence of the calendar's slot groups with the revision before them |
| `make -C syn equiv-tx-select` | Equivalence of transmission selection's per-port module with the revision before it |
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
| Descriptors taken during the COMMAND write of a swap, intake running | each judged by the old or the new bank, switching once in intake order, and every later fate (route, meter verdict, eligibility, admission, tag) from that bank | 238 descriptors inside the write, 232 of them showing their bank by their own verdict, none matching neither bank, no reversal; 26 and 30 shaped reads under the old and new bank, whose rates, bursts, classes, deltas, link delays and meter thresholds differ, 0 mismatches | top_swap_intake_large |
| Held heads of hold-mode meters with granules of 1 and 32 ticks beside line-rate traffic | no held frame released at or after its deadline, every expiry discarded with reason head expiry | 1,207 head checks (966 dated at local time), 464 releases and 89 expiries, none released late; 2,187 checks, 677 releases and 419 expiries in the small build | top_meter_hold_expiry_large, top_meter_hold_expiry_small |
| Edit mode rewritten with frames in flight | every frame edited in a mode in force at its selection, in write order per port | 640 frames, 99 with more than one mode in their window, 0 mismatches | top_edit_mode_change_large |
| Occupancy read while its stream is admitted and freed | every update up to two cycles before done included | 606 reads, 79 with an update in that window, 0 outside | top_occupancy_meet_large |
| Tags written by the editor, parsed by scapy and every FCS checked with zlib | every tag as the model expects | 271 tags in 640 frames (edit-mode change), 40 of 40 (damper tags), 720 of 720 (three hops), 0 mismatches | top_edit_mode_change_large, top_damper_tags_large, top_three_hop_small |
| Strip mode, 64-byte tagged frames back to back | one beat per cycle | 8 cycles per frame | editor_strip_rate_large |
| One port at 64-byte line rate, packet-buffer latency 64 cycles | full line | 100.00 % | top_line_rate_latency_large |
| Other ports while port 0's MAC stalls | no loss | 99.74 % of line rate | top_port_stall_large |
| Head check, acceptance to answer | 56 cycles (section 5.9) | at most 48 cycles | meter_unit_random_large |
| Whole small build, 480 MHz, slow corner | no negative setup slack | +250 ps register to register (a port's gate bank to the partial sums of transmission selection, 37 cells), +168 ps input to register, +538 ps register to output, no input-to-output path; 741,617 cells, 245,941 um^2 with 130 RAM macros, identical instances mapped once; Yosys 31 minutes, 1.1 GB | make -C syn synth-small |
| Whole large build, 480 MHz, slow corner | no negative setup slack | -1,057 ps register to register (meter init_done to its ring write masks, a path removed by the meter's second change, which this netlist predates), -588 ps from the lookahead register to the calendar's rank flip-flops (see the known issues), +168 ps input to register, +234 ps register to output, no input-to-output path; release_entry +473 ps, transmission selection ports +126 ps and +687 ps; 1,463,225 cells, 741,541 um^2 with 397 RAM macros; Yosys 52 minutes, 1.6 GB, timing 7.7 GB | make -C syn synth-large |
| Layout of the time base at large-build sizes | routed, no DRC, no negative setup or hold slack at WC and BC | 1,236 cells, setup +302 ps at WC, hold +5 ps at BC, 0 DRC, 0 unrouted nets, 11 minutes, 1.6 GiB | make -C syn pnr (pnr-units) |
| Layout of the egress editor at large-build sizes, mac_bytes registered | as above | 10,171 cells, setup +173 ps at WC, hold +4 ps at BC, no hold buffer, 0 DRC, 0 unrouted nets, 66 minutes on two cores, 4.1 GiB (the run before the register missed setup by 135 ps on m_axis_tready to mac_bytes) | make -C syn pnr (pnr-units) |
| Gate-level replay flow with the RTL standing in for the netlist | the scoreboard and model pass on the replayed outputs | 38,434 clk and 8,027 pclk edges matched the recording, 256 frames accepted, 248 delivered, 8 meter drops, 13,234 checks | make -C syn gate-rtl |
| gate_smoke on the synthesized small build (741,617 cells, identical instances shared) in Verilator, from random initial state | the scoreboard and model pass on the netlist's outputs | run to its end: 38,434 clk and 8,027 pclk edges, 256 frames accepted, 248 delivered, 8 meter drops, 13,234 checks, no unknown digit; 18 min 36 s on six cores, 3.1 GB peak | make -C syn gate-verilator |
| Synthesized small build from X in Icarus, outputs after reset | every control output known | no unknown or floating value at 2,424 checked points up to cycle 1,024 | make -C syn gate-netlist (stopped after 1,083 cycles) |
| Same, netlist of make -C syn synth-small with identical instances shared (741,617 cells, 130 macros) | every control output known | no unknown value at 674 event points from reset release (cycle 20) to cycle 300; compile 2 min 25 s in 7.9 GB, run 4 min 20 s | make -C syn gate-netlist GATE_CYCLES=300 |
| RAM macros of the statistics unit, large build | at most 32, so the power grid fits between them | 32 (188 before its counters moved to one-port RAMs) | make -C syn macros |
| Reduced layout sizes under 40,000 cells | every unit past 40,000 cells at its build's sizes | queue manager 39,153 (8 streams), regulator 35,656 (256 streams), transmission selection 36,641 (1 port), calendar 39,382 (64 slots, 6 staging entries), meter 39,402 (small build, its submodules kept) | make -C syn synth-unit CHT_SIZE=reduced, and HIER=1 for the meter |
| Register-to-register setup slack at 2,083 ps, slow corner, units at large-build sizes | no negative slack | +127 ps (transmission selection) to +1,335 ps | make -C syn synth-unit |
| RTL coverage after the exclusions of dv/coverage/exclusions.txt, both builds merged | 90 % of lines and branches, every cover point of the test plan | 99.7 % of lines (867 of 870), 99.4 % of branches (1,009 of 1,015) | make coverage |
| Functional cover points (test plan, section 4), both builds merged | every point hit or waived with a reason | 165 points, 165 hit, 0 waived | make coverage |
| SymbiYosys proofs at small sizes | every proof passes | 35 of 35 tasks in 748 s beside the tests (depths in doc/test_plan.rst, section 7), the 4 of the statistics path bounded at 22 cycles | make formal |
| Deliberate one-line test bugs, 30 drawn rows across every unit and one written by hand | every one caught or proved equivalent | 29 killed, 2 waived as equivalent with reasons | make mutants |
| Calendar slot groups against the revision before them, 64 slots | equivalent cycle for cycle | proved: 10,759 paired signals, every register paired one to one, 8 minutes; a copy with a deliberate fault in the group fails | make -C syn equiv-calendar |
| Transmission selection's per-port module against the revision before it, 2 ports | equivalent cycle for cycle | proved: 13,596 paired signals, 9 minutes; a copy with a deliberate fault in the port module fails | make -C syn equiv-tx-select |
| CI run time on two cores, fresh clone, empty HOME, no stdin | 60 minutes | not met: the full run took 3,634 s on four cores (taskset -c 0-3, 390 passed, 0 failed); a two-core run of an earlier revision had 41 of 354 tests done after 4,745 s | taskset -c 0-3 bash .ci/run, taskset -c 0,1 bash .ci/run |

Layout (`make -C syn pnr`) lays out each unit of the large build from one
config and SDC, smallest first, every run capped in memory: units under
40,000 cells at the large build's sizes and the larger ones at the reduced
sizes of syn/cht_reduced_pkg.sv (doc/synthesis.rst, section 5). The small
build whole is past 40,000 cells, so it is laid out unit by unit too, at the
small build's sizes where a unit is under 40,000 cells there. Of those runs
only the meter's is in the flow, whose reduced size is the small build's.
Only the time base and the egress editor meet sign-off. The other units
have not been laid out to the end with the present RTL and constraints (see the known issues).

## Known issues

| Issue | Reason |
|---|---|
| CI on two cores: `taskset -c 0,1 bash .ci/run` must finish within 60 minutes and does not. The last full run took 3,634 s on four cores with the tests at 3,458 s; a two-core run of an earlier revision had finished 41 of its 354 tests after 4,745 s, and the figures of that run add up to about 12,000 core-seconds, or about 100 minutes on two cores | Top-level simulations take about 5,500 core-seconds and the 33 test builds about 4,500. A perf profile put 20 to 22 % of the top-level time in the calendar's slot groups, 16 to 18 % in copies of the queue manager's shadow arrays read by its assertions, 6 to 7 % in the first stage of the calendar selector and 4 to 6 % in the statistics lanes' field masks. All four were rewritten (the calendar's two proved equivalent, the statistics masks proved equivalent at the lanes' widths, the assertions now read one-bit results): on one core top_random_large went from 170.4 s to 147.8 s and top_swap_rates_large from 299.8 s to 248.8 s after the calendar change, and the assertion change alone was not timed against the same build. The three-hop build (about 890 core-seconds for two tests) and the unit builds are the next cuts |
| In the large build's netlist the path from the time base's lookahead register to the rank flip-flops of the calendar's 1,024 slots misses setup by 588 ps before layout | One register drives the lead subtraction of every slot, and before layout that net is timed with its full pin load on one driver; the small build (256 slots) meets it by +748 ps. The fix is a copy of lookahead in each slot group loaded from the next lookahead value, not made. The calendar is laid out at 64 slots, so buffering was not tried (doc/synthesis.rst, section 4.3) |
| Layout: only cht_time_base and cht_editor meet sign-off. The reduced cht_regulator and cht_stream_filter ran out of memory at the 11 GiB cap in their first detailed routing iteration, and cht_stats (32 macros, 2,776 hold buffers on its RAM data inputs) was stopped there by the machine's memory at 8.8 GB; all three had passed clock tree synthesis and global routing. cht_regs (third attempt with the new port constraints, started last) and the reduced cht_qm, cht_calendar, cht_tx_select and cht_meter were not laid out to the end | Detailed routing needs about 9 GB and more for these units, whose dies the 30 % core utilization sizes with their macros; runs go one at a time on a machine shared with synthesis and CI (doc/synthesis.rst, section 5.3) |
| The meter has 204 RAM macros in the large build | Each lane's ring fills its fakeregfile_128x64 macros exactly, the largest register file with a bit write mask in the PDK (doc/synthesis.rst, section 3.9) |
| The shadow shaper bank of transmission selection stays in flip-flops, 33,276 cells in the small build | Three of its five fields are read for every class in every cycle, and a swap must give selection the whole new bank in one cycle (section 10.9); the other two would fall below the RAM wrapper's macro size (doc/synthesis.rst, section 3.4) |
| The statistics unit's area doubled (56,340 um^2 to 106,137 um^2 in the large build) when its counters moved to one-port RAMs, and a table read takes 8 cycles, the specification's limit | Deep macros cost more per bit and a lane of 1,024 entries fills half a fakeram7_2048x39; packing four counters per word is not done. The statistics path proof is bounded at 22 cycles |
| Whole-block synthesis figures predate the last unit changes | make -C syn synth-small ran on the RTL before the calendar's equivalent statement rewrite, and make -C syn synth-large before the meter's second change as well; instance caching, which shares a module among identical instances, is marked experimental upstream and its netlist check on cht_editor was undecided after 6 cycles |
| The whole small build is not laid out (`make -C syn pnr-small` not attempted) | 741,617 cells, against about 60,000 cells in 18 GB on this machine |
| Hold misses of 6 to 12 ps before layout on flip-flops that drive output ports | Repaired by the layout flow in the routed units (hold +17 ps and +24 ps at BC) |
| The gate-level replay needs the netlist to match the RTL cycle for cycle, and reads unknown bits of unused data as zero | A legal one-cycle difference would show as a failure; the Icarus bench checks data only while its valid is high |
| The held-head deadline rule (section 5.5) is checked by assertions and tests only, not proved | The calendar proofs cover the selector |
| The model accepts, for the first head check of a head, any check time from local time at the descriptor's acceptance, looser than section 5.5 | The update that makes a frame the head is not probed |
| Strict priority between unshaped classes is not checked by the scoreboard | Only released frames serve as witnesses, because the release probe gives their append cycle |
| The scapy tag check masks the marked flag, and the tag delay of an unshaped frame is checked against a range (up to 5,909 ticks wide in top_edit_mode_change_small) | Only the model predicts the meter's verdict and checks the bit in its match of the whole frame; an unshaped frame's t1 lies between acceptance and its read request |
| top_smoke_random_init_large/small draw a new reset seed on every run, so their outcome can differ between runs | Deliberate; the seed is printed in the log to reproduce a failure |
| A few functional cover points are hit by only one test (c_damper_tag_saturated and c_damper_age_saturated by regulator_tags, c_calendar_release_key_wrap by calendar_wrap, c_regulator_eligible_by_group by regulator_b2b) | A change of those tests' stimulus can drop them, and make coverage then fails |
| The whole queue manager is not proved, the transmission queue only to 12 cycles, the shaper queue in full only at 2 descriptors (13 cycles at 4), and the calendar selector bound only at 64 slots without held heads | abc pdr did not finish within 10 minutes at larger sizes (dv/formal/qm/README.md, dv/formal/calendar/README.md); the selector figure of both builds follows by reasoning |
| Hold mode in a shared shaper queue delays queue-mates up to the hold limit | A rule for the user (section 5.5), not checked by the block; the bound of section 5.5.1 is tested by top_meter_hold_shared |
| A regulated stream without a damper that exceeds its contract delays its queue-mates up to its maximum residence time, and damped queue-mates can then be discarded as nonconforming (54 of 80 in top_regulator_shared_large) | A rule for the user (section 6.10): such a stream must be policed by a meter in drop mode or have its own shaper queue; top_regulator_shared_metered shows the remedy |
| A gated port is offered at most once in 9 cycles, and a gate window longer than two entries is treated as closing at the end of the next entry | Conservative gate look-ahead in transmission selection |
| A port switched to insert mode while its untagged frames are queued can send a frame up to 8 bytes longer than MAX_FRAME | The stream filter checks the length with the mode at filtering; section 11.5 makes it a rule for the user |
| tc_shaped of a class may change only while its queues are empty | One queue fed by both kinds is not supported; an assertion reports it |
| rst_n must stay low for 4 pclk cycles and presetn for 4 clk cycles | The reset crossing needs both sides to see it; top_core_reset_minimum and top_apb_reset_minimum test exactly these lengths |
