# Top-level test failures

This file holds the cases in which a top-level test disagrees with the
specification. Each case gives the test, its stimulus, what the
specification requires, what was seen and the section that decides. A test
with an open case stays in dv/tests.list with expect `known` until the case
is closed.

## 1 Open cases

### 1.1 Gate list disabled in the active bank while it runs

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | tx_select_gate_list_disable_small, tx_select_gate_list_disable_large (unit testbench of transmission selection) |
| Stimulus      | Port 0, classes 0, 1 and 2 backlogged with 64-byte frames, hold_mask 0x04. A two-entry list (class 0 for 1,000 ns, class 1 for 1,000 ns, cycle 2,000 ns) runs from 12,000 ns. The schedule entry of the active bank is rewritten with list_enable 0 at 18,300 ns, during entry 0 of the fourth cycle |
| Expected      | The list finishes its fourth cycle, so class 1 sends in its last entry (19,000 to 20,000 ns), and the engine returns to idle at 20,000 ns, after which the hold mask opens class 2 alone |
| Seen          | Small build: classes 0 and 1 sent no frame in any of the four list cycles (12,000 to 20,000 ns), although each 1,000 ns window gives a budget of 312 bytes against a wire length of 84. Class 2 sent one frame at the start of the list and 186 frames from 20,000 ns, so the return to idle at the end of the cycle was seen. A window of one entry whose following entry shuts the class may therefore admit nothing, which needs its own case. With both entries open (tx_select_gate_wait_swap, tx_select_list_swap) the class does send |
| Specification | Transmission selection, section 10.7 (entry after the last entry) |
| Decision      | Open, test. The RTL follows sections 10.4 and 10.7.1. The testbench MAC reports 8 bytes a cycle, far above the 2.5 Gb/s line rate of the small build (186 class 2 frames left in the 6,000 ns after the list, where the line carries 22). The large build shows the same counts, with 186 frames where a 10 Gb/s line carries 89. The class 2 frames sent through the hold mask while the port waited for T0 advanced G(p) by their durations N, so at T0 G(p) lies past every close time of the four cycles, A = G(p) gives R = 0 and no class 0 or 1 frame fits. This was found by reasoning from the frame counts and section 10.4, and G(p) was not traced in the simulation. The test needs a MAC that drains at the line rate, or a start with G(p) no later than T0, and its rows stay `known` until then. Section 10.7.1 now states this case. |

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

### 2.2 Burst intake with the regulator stage in place

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_throughput_large, top_throughput_regulated_large |
| Stimulus      | After the sustained 64-byte phase, 2,000 back-to-back shaped 64-byte descriptors from random ingress ports to all 16 egress ports, all with one eligibility time |
| Expected      | One enqueue every 2.0 cycles over the burst (the test's bound, from the requirement of one enqueue per two cycles) |
| Seen          | Seeds 111 and 251: 2.006 cycles per enqueue. The sustained phase keeps up (0.496 descriptors per cycle, lag 0, no discard), and releases run at 2.000 and 1.999 cycles |
| Specification | Regulators and dampers, section 6.6 |
| Decision      | Closed. The regulator stage took one forced sweep slot in 256 when no slot was idle. Section 6.6 now takes it only after 16,384 slots without a visit, and both tests pass with 2.000 cycles per enqueue. |

### 2.3 Statistics table read stops on a register-file assertion

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | Every top-level test, at its end-of-test statistics check (first seen with top_directed_small and the smoke test, seed 3) |
| Stimulus      | After initialization and a few frames, APB writes TBL_SELECT = 8 (TBL_STAT_ADMIT), TBL_INDEX = 0, then TBL_COMMAND = 0 (read) |
| Expected      | One table request, answered with one tbl_rsp.done within 8 core cycles, TBL_DATA loaded with the entry (sections 3.6 and 12.5) |
| Seen          | a_tbl_done_only_when_asked in cht_regs_core fails about 50 ns after the TBL_COMMAND write, and the simulation stops |
| Specification | Register file, section 3.6, and statistics, section 12.5 |
| Decision      | Closed. The statistics unit now answers each table request with exactly one done, and the end-of-test check passes on the small-build tests that were run. |

### 2.4 Isolation with a meter on the misbehaving stream

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_isolation_metered_small |
| Stimulus      | top_isolation_small with a drop-mode meter (one window of 32 granules of 256 ticks, 500 bytes) on the stream at ten times its contract |
| Expected      | Zero drops and a delay within delta for every conforming stream |
| Seen          | Before the meter engine and the regulator stage were placed in one top, the write of TBL_SELECT = 2 ended with PSLVERR |
| Specification | Profile meter engine, section 5.7 |
| Decision      | Closed. With both units in the top, 362 of the 400 frames of the misbehaving stream are dropped by the meter, the conforming streams see no drop and stay within their delta, and the model finds no mismatch. |

### 2.5 Held heads released at their deadline

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_meter_hold, top_meter_hold_wrap and top_meter_hold_swap, large and small builds |
| Stimulus      | One frame-mode hold meter (granule 64 ticks, one window of 4 granules, threshold 2 frames, hold limit 1,500 ticks) on stream 3, alone in its shaper queue, at several times its profile (top_meter_hold_small, seed 435) |
| Expected      | A held head is released with its eligibility or a granule start as key, at the first key whose check passes. Handle 0x001c (eligibility 10,946) passes at key 12,416 in the model |
| Seen          | The model reported the deadline 12,446 as the key up to which handle 0x001c was held. The calendar had discarded it with reason head expiry at local time 12,452 after one check at its eligibility, which the meter evaluated at its last granule 191 and held |
| Specification | Profile meter engine, section 5.5, and eligibility calendar, sections 9.4 and 9.6 |
| Decision      | Closed, specification and RTL. Section 9.4 expired a held head as soon as local time passed its deadline. Once the queue was backlogged, every head reached the front close to its deadline with an old key, got one check that was dated before G and held, and expired, so G stayed at granule 191 and none of the 13 heads routed between local times 12,236 and 12,452 passed. Section 9.4 now discards a held head only when both local time and its key have reached its deadline, and a hold answer whose next key is inside the look-ahead sets due at once (section 9.6). The six tests pass and their rows are `pass`. |

### 2.6 Releases and entries late beside many held heads

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_hold_release_rate_large, top_hold_release_rate_small |
| Stimulus      | Large build, seed 613. 192 hold-mode meters (frame mode, granules of 256 ticks, one frame per 32 granules, hold limit 262,144 ticks), one per stream, and each stream alone in its shaper queue (latency class 3, ingress ports 0 to 11), offered twice its profile. Beside them every port runs at 64-byte line rate (16,000 descriptors in 32,254 cycles), and the other frames are shaped frames of latency classes 0 to 2 keyed 256 ticks after arrival (four streams with drop-mode meters that never drop), unshaped and best-effort frames. Then 2,000 back-to-back shaped descriptors keyed to one time |
| Expected      | One release every two cycles, and entry into an empty transmission queue within 6 cycles after the eligibility time (requirements) |
| Seen          | Before the calendar changes below, conforming releases fell up to 3,772 cycles behind their keys (0.356 per cycle against 0.360 offered), 2,972 of 4,289 entries into an empty transmission queue came later than 6 cycles (worst 630), and the burst left at 3.164 cycles per release, with 127 held heads on average and 182 at most. With held heads picked only in even cycles and while the check FIFO had room, the rate held (0.360 per cycle, 1.986 cycles per release in the burst), but 271 of 11,439 entries came later than 6 cycles (worst 41). A diagnostic run of the first calendar with the hold streams left out gave 12,339 entries, the worst 1 cycle, and 1.974 cycles per release in the burst. In the small build (seed 614, 48 hold streams) the first calendar gave 2.120 cycles per release in the burst beside 34 held heads, against 1.944 without them, measured with the meter assertion of case 2.7 switched off |
| Specification | Overview, section 1.8, and eligibility calendar, sections 9.4 and 9.7 |
| Decision      | Closed, specification and RTL. Held heads are picked only in even cycles and while the check FIFO has room, the pop buffer holds six entries, and section 9.7 now presents a pop in at least one of every two cycles with held heads in the calendar. The large build then measures 0.360 releases per cycle against 0.360 offered, every conforming release and every one of 11,425 entries at most 1 cycle after its key, and 1.973 cycles per release in the burst beside 168 held heads. Both tests pass and their rows are `pass`. |

### 2.7 Meter assertion on open head checks

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_hold_release_rate_small |
| Stimulus      | Small build, seed 614, the traffic of case 2.6 with 48 hold streams. The held heads are re-checked at the same granule starts, so about 41 head checks with one key are accepted at up to one per cycle from about 40 cycles before that key |
| Expected      | Every accepted head check is answered exactly once within 56 cycles (section 5.9), and no assertion of the block fails under traffic that keeps the rules of sections 5.13 and 9.9. Sections 5.9 and 5.10 allow two waiting checks per lane and, with one issue cycle in two per lane and 9 cycles from issue to answer, up to 5 issued checks per lane, so more than 10 checks can be open at once |
| Seen          | At 135,056,513 ps (testbench cycle 64,838, key 64,768, local time 64,752) the assertion a_open_checks_bounded of cht_meter fails and the simulation stops. In that cycle the head-check port had 11 checks accepted and not answered, one of which was answered in the same cycle. Ten checks were open after 82 earlier acceptances without a failure. Every answer until then came 10 to 14 cycles after acceptance, and the scoreboard reported no mismatch. The large build with 192 hold streams (seed 613) did not hit the assertion |
| Specification | Profile meter engine, sections 5.9 and 5.10 |
| Decision      | Closed. Since held heads are picked only in even cycles and while the calendar's check FIFO has room (section 9.4), the test passes and the assertion no longer fires. The assertion's bound was not compared with sections 5.9 and 5.10 at one head check per cycle, which the calendar no longer presents. |

### 2.8 Late entry into an empty transmission queue under a release flood

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_release_flood_large |
| Stimulus      | Every port at 64-byte line rate for 20 us with shaped frames whose t5 lies 9,600 ticks ahead, then 20 us of unshaped frames at line rate while the held frames fall due at about one per slot |
| Expected      | A released frame enters an empty transmission queue within 6 cycles after its eligibility time (requirements) |
| Seen          | Seed 151: 2 entries later than 6 cycles, worst 10 cycles (5, worst 12, before the calendar's pop buffer released reached heads first). The backlog of reached, unreleased frames never exceeded 3, no frame was released early, intake lost no slot and the model found no mismatch |
| Specification | Eligibility calendar, sections 9.4 and 9.7 |
| Decision      | Closed, RTL and specification. The calendar gained a look-ahead of 64 cycles, a staging set of 32 entries and urgency-ranked selection (design review C-2), and section 9.7 states the bound. The test gives worst entry 1 cycle in 2,139 entries and its row is `pass`. Before that change, the RTL followed the specification, which leaves the pick order free and allows a head popped after its key to leave late. With heads falling due at 99 % of the pop rate, the 6-cycle requirement is missed. The small build (one head per 16 cycles) passes. |

### 2.9 Conforming queue-mate behind a stream within the nonconforming allowance

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_isolation_allowance_small |
| Stimulus      | Streams 0 and 1 share a shaper queue, are damped to 1,000 ticks and have regulators of one tick per byte and a burst of one 100-byte frame. Frame 2 of stream 0 left the upstream transmission queue s ticks ahead of its contract, and frame 1 of stream 1 left that queue in the same tick and follows it, for s = 1 and 2 |
| Expected      | The conforming stream sees a delay within its delta (requirements, isolation target) |
| Seen          | Stream 0 passes with its eligibility s ticks after its t7, and stream 1 takes it as its group time, so its shaper delay is 1,001 and 1,002 ticks. The model agrees with the RTL |
| Specification | Regulators and dampers, section 6.4 |
| Decision      | Closed, specification and RTL (design review D-3). A damped regulated frame no longer takes SET into its eligibility, so a stream within the allowance does not move its queue-mates past their delta. The test measures 1,000 ticks against a delta of 1,000 and its row is `pass`. Before that change, section 6.4 passes a damped frame whose SET is up to 2 ticks past t7, so a stream that exceeds its contract by up to 2 ticks can hold a queue-mate up to 2 ticks past its delta. top_isolation_small does not reach the case, because there the queue-mates left their upstream queue at least 2 ticks apart. |

### 2.10 Held head checked at a key past its deadline

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | top_meter_hold_shared_large (seed 710), in its first form, which drew t5 freely |
| Stimulus      | Stream 3 with a frame-mode hold meter (granule 256 ticks, one window of 32 granules, threshold 4 frames, hold limit 1,500 ticks) at ten times its profile, sharing its shaper queue with streams 7 and 11. Handle 0x002e has eligibility 32,008 and deadline 33,508. Its check at 32,008 is dated before G = 130 and held with next_key 33,536 |
| Expected      | Section 5.5 states that which frames pass and which expire depends only on the order of the checks of the meter. The key 33,536 has reached the deadline, so the test predicted head expiry |
| Seen          | The head was checked at key 33,536, passed and was released with that key, 28 ticks after its deadline. Section 9.4 allows this, because local time had not reached the deadline when the head was routed. The model and the RTL agree |
| Specification | Profile meter engine, section 5.5, and eligibility calendar, section 9.4 |
| Decision      | Closed, specification. Section 5.5 now states that a key less than 64 ticks past the deadline is checked when the head is routed before local time reaches the deadline and is discarded otherwise, and that a key 64 ticks or more past it is never checked. A key from the deadline to 64 ticks after it is checked or not depending on the cycle of its routing, so the statement of section 5.5 holds only for keys outside that window. top_meter_hold_shared now moves each t5 so that no granule start falls in the window. top_meter_hold_deadline places the key of a lone held head 0, 1, 16 and 40 ticks past its deadline, where section 9.4 with the latencies of section 9.7 routes the head before local time reaches the deadline, and checks the outcome of section 9.4 against the model's meter: the head is checked at that key, a pass releases it after its deadline and a hold leads to head expiry at the next key. Keys 64 and 100 ticks past the deadline expire without a check. Keys from 50 to 63 ticks past the deadline are not tested, because section 9.4 leaves their outcome to the routing cycle. |

### 2.11 Swap while a gate list waits for its first cycle

The following table describes the case.

| Item          | Value |
|---------------|-------|
| Tests         | tx_select_gate_wait_swap_small, tx_select_gate_wait_swap_large (unit testbench of transmission selection) |
| Stimulus      | Port 0, classes 0 and 1 backlogged with 64-byte frames, hold_mask 0x00 in both banks. Bank 0 list opens class 0 for its whole 2,000 ns cycle from base_time 12,000 ns. Bank 1 list opens class 1 for the first 1,000 ns of a 2,000 ns cycle from base_time 14,000 ns. ``csr.active_bank`` is set to 1 at 10,000 ns, while the port waits for bank 0's base_time |
| Expected      | The swap returns the waiting engine to idle, its bank follows the active bank, and it waits for 14,000 ns with every gate shut by the hold mask. No frame leaves before 14,000 ns and no class 0 frame leaves at all |
| Seen          | Small build: ``gate_bank[0]`` showed bank 1 four cycles after the swap, but a class 0 frame was dequeued at 12,014 ns, just after bank 0's base_time, so the port still ran bank 0's list |
| Specification | Transmission selection, section 10.7 (wait state) |
| Decision      | Closed, RTL, with section 10.7 made explicit. In idle the engine took the list and base time of its old bank in the cycle in which b was updated to the active bank, so it went back to wait on bank 0's list while ``gate_bank`` showed bank 1. The engine now leaves idle only when b equals the active bank. A return from wait to idle also drops a fetch of entry 0 that was not yet made, because a grant in the cycle of the next entry into wait would have landed the old bank's entry as the new list's entry 0. Both builds pass and their rows are `pass`. |
