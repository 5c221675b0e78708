Design review
=============

1. Method
---------

The plan was reviewed before design by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported only faults they could show with a failing case. A second review of
the plan added the cases numbered R-14 to R-19. A review of the
specification's meter, regulator and calendar sections added M-1 to M-5, a
code review of the first end-to-end top level added C-1 and C-2, and the
rows from D-1 on were found while the later units were built and verified.
A review of the plan for frame preemption (section 13) added P-1 to P-5.
Every finding changed the plan. The table of section 2 gives the case, its
severity, the fix and the test or run that covers it. Its section numbers
are those of the interface specification unless another document is named.

2. Findings
-----------

The findings and their coverage are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R-1
     - Queue holds A then B. A is released, then B. B's stale link pointer from
       an earlier use is taken as a successor, so a freed descriptor is sent
       twice and the next enqueue is lost.
     - high
     - Shaper tails in a two-port register file read by enqueue and release.
       A release compares head with tail, and a release and an enqueue that
       meet on a one-element queue are resolved in one stage.
     - qm_meet (every relative cycle offset), top_collision,
       top_same_stream, queue-manager assertions, make formal (shaper queue
       order and ownership, full proof at 2 descriptors and 13 cycles at 4)
   * - R-2
     - A stream idle for 5 s at one tick per cycle. Its stored bucket and
       group times now compare as 1.9 x 10^9 ticks in the future, and every
       frame fails the residence check.
     - high
     - Expiry sweep of stored times older than now - 2^30, initialization to
       now - 2^30, and a full sweep after a time load (section 6.3).
     - regulator_idle (gap of 2^31 + 2^22 ticks), regulator_load,
       regulator_busy, top_regulator_idle (time load near 2^32 between two
       bursts), top_regulator_wrap
   * - R-3
     - Two frames of one stream in adjacent slots both read occupancy 1, and
       the free and the admission write 0 and 2 in turn.
     - high
     - Same-index forwarding on every read-modify-write table, and one
       combined update when an admission and a free meet on one stream.
     - qm_stream, qm_rate, top_same_stream, meter_directed,
       meter_unit_back_to_back, regulator_b2b
   * - R-4
     - A frame dequeued behind a 270-byte interferer starts up to 104 cycles
       after dequeue, and release lateness shifts t1, so the last hop inherits
       both.
     - high
     - t1 is the calendar key, and t2 is the cycle in which the MAC accepts
       the first beat.
     - editor_b2b (t2 at the first beat), top_directed (t1 read back from
       the tag equals the key), top_three_hop (spread at the last hop)
   * - R-5
     - Three heads with one key enter one per slot, so the third is 8 cycles
       late, and a held head waits for its check after its key.
     - high
     - Heads are staged up to 64 cycles ahead and enter up to one per cycle.
       Appends to an empty transmission queue write only flip-flops.
     - calendar_latency, top_release_latency, top_release_flood,
       top_throughput_entry
   * - R-6
     - An enqueue to an empty queue and a release with a successor in one
       slot need three heap operations, so held heads push releases behind
       arrivals.
     - high
     - Superseded by R-17. The calendar has no heap and one slot per shaper
       queue.
     - calendar_full, calendar_random, top_hold_release_rate_large (line
       rate beside 192 holding meters)
   * - R-7
     - At line rate every slot has an enqueue into one queue and a release
       from another, and both count into one statistics RAM.
     - high
     - One statistics RAM per writing path. Paths that can see an event in
       every cycle keep two lanes that are added on a read.
     - stats_line_rate, stats_meet, and the statistics check at the end of
       every top-level test (1,169 entries after top_throughput_large)
   * - R-8
     - Two outstanding frames per port cannot fill a 10 Gb/s line with
       64-byte frames, because the loop from selection to the MAC takes about
       38 cycles plus packet-buffer latency.
     - high
     - A port is offered while its dequeued bytes not yet accepted by the MAC
       are below a per-port limit.
     - tx_select_byte_limit, top_line_rate_latency (one port fills its
       line at 64 bytes behind a packet-buffer latency of 64 cycles)
   * - R-9
     - A tag delay of 0x8001_0000 makes t7 read as 2.1 x 10^9 ticks ahead,
       and the whole shaper queue stalls.
     - high
     - Saturating upstream age, never a time formed from a tag (section 6).
     - regulator_tags, top_damper_tags (0, delta - 1, delta, 2^31 + 1 and
       all ones)
   * - R-10
     - A descriptor latched bank 0 and stalls, software swaps and rewrites
       bank 0, and the descriptor reads a half-written entry.
     - high
     - Two-phase swap with a pending status that refuses access to the old
       bank until no descriptor accepted before the swap can read it and
       every port runs a gate cycle on the new list (section 3.5).
     - regs_swap, top_swap_stall, top_swap_stall_descriptors,
       top_swap_traffic, top_swap_rates (rates, deltas, link delays and
       meter and buffer thresholds swapped under traffic), make formal
       (old-bank ownership, full proof)
   * - R-11
     - After a core reset alone the MAC holds an open frame and the packet
       buffer a valid beat, so every later read is paired with the previous
       frame's data.
     - high
     - rst_n is the ARESETn of every frame stream, and the models abort on
       it.
     - top_core_reset, editor_reset
   * - R-12
     - A 1,500-byte frame passes a gate check started from now while another
       frame is on the wire, and insert-mode shaper classes run 10 % fast.
     - medium
     - Projected wire-free time per port, wire length with the tag change and
       overhead, and a largest-frame check that counts the tag.
     - filter_reasons, top_largest_frame (largest frame with the tag),
       top_shares_insert (credit-based shaper rate in insert mode),
       top_gates (no frame outside its window), tx_select unit tests
   * - R-13
     - An unshaped enqueue and a release both append to non-empty
       transmission queues in one slot.
     - high
     - Appends to empty queues write flip-flops, the rest pass an append
       FIFO. Extended by R-18.
     - txq_mixed, top_release_flood, make formal (transmission queue
       order, bounded at 12 cycles)
   * - R-14
     - Streams X and Y share a shaper queue. X has no meter and sends ten
       times its contract, its bucket time sets the group time to 800 us, and
       Y's conforming frame waits 870 us instead of its delta of 500 us.
     - high
     - A damped frame whose bucket time is later than both its arrival and
       t7 + 2 is discarded as nonconforming without any state update
       (section 6.1).
     - regulator_discard, top_isolation (no meter on the misbehaving
       stream), top_isolation_metered
   * - R-15
     - A held head A is staged and its successor B is inserted in the
       calendar. A is held and re-inserted with a later key, and B leaves
       first.
     - high
     - The calendar never pops a head marked for a check before a pass
       verdict, so its queue's links and tail are untouched while it is held.
     - calendar_hold, top_meter_hold
   * - R-16
     - A held 1,500-byte frame faces a threshold of 1,000 bytes after a swap.
       It is held at every granule boundary forever and blocks its queue.
     - high
     - Each head record carries a residence deadline. A checked head past it
       is discarded with reason head expiry.
     - calendar_hold (deadline drop), qm_drop, top_meter_hold_swap (a swap
       lowers the threshold of a held head)
   * - R-17
     - A binary heap cannot accept one operation per cycle. A pop's refill
       of level i + 1 and the next pop's compare at level i fall in one
       cycle, and register-file levels add a read stage.
     - high
     - One calendar slot per shaper queue with its key in flip-flops, a
       scanner that compares 128 keys per cycle with the look-ahead time, and
       a pipelined selector that picks one due head per cycle.
     - calendar_random, calendar_full, calendar_latency, top_release_flood
   * - R-18
     - Damped frames held for 20 us become due while unshaped frames fill
       backlogged queues, so releases and unshaped appends each need a link
       write in nearly every slot.
     - high
     - Two transmission link RAMs, one for released and one for unshaped
       frames. Each traffic class takes one kind only.
     - txq_mixed, top_release_flood, filter_reasons (class map)
   * - R-19
     - A byte meter with 2^20-tick granules and a 16-granule window collects
       2^24 bytes in 13.4 ms at 10 Gb/s. The 24-bit difference returns to
       zero and excess traffic passes unmarked.
     - high
     - Sums and thresholds of 44 bits and a limit of 2^30 core cycles on a
       window (section 5.4).
     - meter_unit_large_granule (largest granule against the recount),
       meter_unit_sum_wrap
   * - M-1
     - Frames F1 to F7 of one queue are keyed in granule 62 on a frame meter
       of 3 frames per 32 granules. F4 is held until granule 94 and passes,
       so G = 94. F5 is checked with its key in granule 62, the unsigned lag
       reads as huge, and F5 to F7 pass, four frames in one window.
     - high
     - The lag g - G is signed. A check dated at or before G is evaluated at
       G and never lowers G (section 5.3).
     - meter_directed, meter_unit_dated_before, top_meter_dated_before
       (this case at the top level, with a recount of every window)
   * - M-2
     - A pass dated at the start of granule 63 sets G = 63 while local time
       is still in granule 62. A sweeper visit reads the lag as 2^28 - 1 and
       moves G back, so the next check counts 0. The old sweep bound is 0 at
       k = 25.
     - high
     - The sweeper acts only on lags of more than 32 granules counted from
       now - 2^28, never on a negative lag, and the lag bound is below
       2^(31 - k) for every legal k (section 5.6).
     - meter_directed, meter_unit_lookahead_visit, meter_unit_sweeper_wrap
   * - M-3
     - 192 held heads on 256-cycle granules take most picks of the calendar
       selector, and a slow meter answer fills the check FIFO and stops every
       pick.
     - high
     - Each meter lane queues two head checks and gives one the slot after
       it has lost four. Ready is low for at most 24 cycles and an answer
       comes within 56 (section 5.9). The calendar picks held heads only in
       every other cycle and while its check FIFO has room, and its pop
       buffer holds six entries, so a pop is presented in at least one of
       every two cycles (section 9.7). Head checks are in the budget of
       section 1.8.
     - meter_directed (lane pressure), calendar_check_block (pops beside a
       stopped check path), top_hold_release_rate (0.360 conforming
       releases per cycle against 0.360 offered beside up to 179 held
       heads)
   * - M-4
     - A hold-mode stream at ten times its profile holds each of its heads
       up to its hold limit, and a conforming stream in the same shaper
       queue waits as long.
     - high
     - The specification states the delay and makes hold mode a rule for the
       user on streams alone in their shaper queue (section 5.5). The block
       does not check the rule. The isolation target polices in drop mode.
       Section 5.5.1 gives the latest release of a queue-mate.
     - top_meter_hold_shared (every queue-mate against the bound of
       section 5.5.1), calendar_mates (every pop against the bound)
   * - M-5
     - Replicated descriptors of two 1,518-byte streams on one meter collect
       8.3 x 10^10 bytes in a 2^30-cycle window, and a 36-bit difference
       wraps.
     - high
     - Sums and thresholds of 44 bits. A window collects fewer than 2^43
       bytes at one largest descriptor per slot (section 5.4).
     - meter_unit_large_granule, meter_unit_sum_wrap (sums loaded near
       2^44 and carried across the wrap against the recount)
   * - C-1
     - Port 0's MAC stalls with a large byte limit. Its editor holds 8 jobs,
       the shared job queue's head waits for it, and every other port stops.
     - high
     - The queue manager counts the frames of each port between dequeue and
       the MAC's last beat, and transmission selection offers a port only
       while its count is below 8 (section 7.9).
     - top_port_stall, qm_stall
   * - C-2
     - Under a line-rate release load a head is popped after its key, and
       entries reach empty transmission queues up to 10 cycles late (38 for
       coincident keys).
     - high
     - A 64-cycle look-ahead, a 32-entry staging set and due heads picked by
       urgency rank. Section 9.7 states the bound for heads with one key.
     - top_release_flood (worst 1 cycle), top_throughput_entry,
       calendar_coincident (bound rules)
   * - D-1
     - A burst of 2,000 shaped 64-byte frames at one per slot loses one slot
       in 256 to a forced regulator sweep, 2.006 cycles per enqueue.
     - medium
     - The sweep takes a slot only after 16,384 slots without a visit
       (section 6.6).
     - top_throughput_regulated, regulator_busy
   * - D-2
     - A discard at an early stage overtakes an older record still waiting
       at a later stage, so a plain count of descriptors accepted before a
       swap ends the pending state while the old bank is still read.
     - high
     - The swap tracking follows the records held by each stage and the bank
       of every record leaving it (section 3.5).
     - regs_swap
   * - D-3
     - A damped stream that exceeds its contract by 1 or 2 ticks passes the
       nonconforming check, raises the group eligibility time of its queue
       to t7 + 2, and a conforming queue-mate leaves 2 ticks past its delta.
     - medium
     - For a damped frame with a regulator, the bucket time enters only the
       nonconforming check and the bucket update, not the eligibility time
       (section 6.4).
     - regulator_allowance, top_isolation_allowance
   * - D-4
     - A regulated stream that is not damped and exceeds its contract raises
       the group eligibility time of its queue, and its queue-mates wait up
       to its maximum residence time. A damped queue-mate delayed this way
       charges its bucket from the raised eligibility, and 54 of its 80
       conforming frames were discarded as nonconforming.
     - high
     - None in the block. Section 6.10 states the queue-mates' bound and
       makes a meter in drop mode, or a queue of its own, a rule for the
       user on such a stream.
     - top_regulator_shared (the case, against the bound),
       top_regulator_shared_metered (no drop and delay within delta once
       the stream is metered)
   * - D-5
     - A time load of 2^31 ticks or more makes the lag of every meter read
       with the wrong sign.
     - high
     - Each meter state word carries a count of time loads, and a change
       restarts the meter (section 5.3).
     - meter_unit_time_jump
   * - D-6
     - No port can bring a meter's running sum near 2^44, so the window
       count across the sum wrap cannot be checked against the design.
     - medium
     - A write of a meter's ring state index loads S and restarts the meter
       (section 5.8).
     - meter_unit_sum_wrap, meter_directed
   * - D-7
     - A backlogged hold-mode queue brings each head to the front close to
       its deadline with an old key. Its one check is dated before G and
       held, the head expires as local time passes its deadline, G never
       advances, and the stream passes nothing again.
     - high
     - A held head is discarded only when both local time and its key have
       reached its deadline, and a hold answer inside the look-ahead is due
       at once (sections 5.5, 9.4 and 9.6).
     - top_meter_hold, top_meter_hold_wrap, top_meter_hold_swap,
       calendar_hold
   * - D-8
     - A held head whose next key lies less than 64 ticks past its deadline
       is checked when it is routed before local time reaches the deadline
       and expires otherwise, which section 5.5 did not allow.
     - medium
     - Section 5.5 states both outcomes. The calendar is unchanged.
     - top_meter_hold_deadline (keys 0 to 40 ticks past the deadline are
       checked, 64 and 100 expire) and top_meter_hold_deadline_late (keys
       50 to 63 ticks past it, each either checked with the model's verdict
       or expired, never both).
   * - D-9
     - A swap while a port waits for the first cycle of its gate list. In
       the next idle cycle the port read the old bank's list again and
       started it at the old base time, while gate_bank already showed the
       new bank.
     - high
     - The port leaves idle only when its bank equals the active bank, and
       a fetch still pending when the wait state returns to idle is dropped
       (section 10.7).
     - tx_select_gate_wait_swap
   * - D-10
     - A class whose gate window is one entry sent no frame in any cycle of
       its list in a unit test.
     - low
     - None in the block. The test's MAC accepted frames far above the
       line rate, so the projected wire-free time ran ahead of the list and
       every window read as closed, as sections 10.4 and 10.7.1 require.
       The MAC of the gate cases now sends each frame at the line rate, and
       the test runs at the reset byte limit of 192 bytes.
     - tx_select_gate_list_disable (both builds)
   * - D-11
     - Strip mode took 9 cycles for a tagged frame of 64 bytes, because the
       tag stage spent one cycle closing the tag gap.
     - low
     - The tag stage holds one beat in a register, so each strip-mode beat
       is edited with the next one beside it (section 11.8).
     - editor_strip_rate, editor_b2b
   * - D-12
     - The editor read the port's edit mode at a frame's first beat and
       transmission selection after acceptance, so a mode change with
       frames in flight let the byte count of the port drift by up to 8
       bytes per frame.
     - medium
     - The mode is read at selection, carried in the dequeue request and
       the job, and used by the charge and the editor alike (sections 10.2
       and 11.1).
     - tx_select_mode_change, editor_mode_change, qm unit tests
   * - D-13
     - The stream filter checks an untagged frame against MAX_FRAME with
       the insert mode in force at filtering, so a later switch of its port
       to insert mode sends a frame up to 8 bytes longer than MAX_FRAME.
     - low
     - A rule for the user in section 11.5, with no change to the block.
     - None
   * - D-14
     - A descriptor taken during the COMMAND write that swaps the banks had
       no test, and the model left the transmission-queue statistics of a
       read out when its own bank discarded the descriptor.
     - medium
     - The model is told of the write and predicts such a descriptor from
       the bank that its filter verdict shows. No change to the block.
     - top_swap_intake (filter verdicts, and the eligibility time, shaper
       queue, meter verdict and tag of shaped streams whose banks differ)
   * - D-15
     - A table write placed before a swap kept its bank, so when the table
       owner took longer than a whole swap, a second swap left the write
       landing in the old bank while swap_pending was high. Found by a
       proof, not by simulation.
     - medium
     - A write of COMMAND with SWAP set waits, like a table window
       transfer, until the table operation is done (sections 3.6 and 3.7).
     - cht_regs_bank.sby across_swaps (full proof), regs_table
   * - D-16
     - Each frame moved the gates' projected wire-free time G(p) by its wire
       time rounded up to a nanosecond, so on a line kept busy through the
       hold mask G(p) gained 0.8 ns per 64-byte frame at 10 Gb/s without
       bound, and a list enabled after a second of such traffic would admit
       nothing for about 12 ms. Found by reasoning from a unit test's frame
       counts.
     - medium
     - The projection X(p) keeps 16 fraction bits and adds the exact wire
       time, and the gates use its ceiling (section 10.4).
     - tx_select_gate_swap_stop (allowance for the projection 1 ns). The
       idle-state gain was not run as a test of its own.
   * - D-17
     - The bank multiplexer in front of the shaper table set the worst
       register path of the whole small build, from the active bank into a
       deficit counter (+28 ps, 45 cells).
     - low
     - The shaper table is held as an active and a shadow copy, exchanged
       at a swap, so selection, credits and deficits read flip-flops
       directly. The unit run at small sizes finds no path from the active
       bank to the deficits.
     - tx_select_tables, tx_select_list_swap, top_swap_*, assertion
       a_shaper_write_applies
   * - D-18
     - The calendar's release entry reached the queue manager, which decodes
       it without a register, through an encoder and a 32-way multiplexer
       (-84 ps at the unit's port budget).
     - medium
     - A one-hot AND-OR select in the staging set (+310 ps in the staging
       set's own run). With its slot groups kept, the calendar at the large
       build's sizes has +329 ps from the staging set to release_entry, and
       the whole large build has +473 ps on release_entry (sections 3.8 and
       4.3 of the synthesis and pre-layout timing notes).
     - calendar_*, top_release*, top_hold*
   * - D-19
     - The fix of D-16 did not hold on a busy line. There the selection's
       start A equals G(p), the ceiling of X(p), and the projection took
       max(X(p), A) as its base, so X(p) still gained the rounding with every
       frame (0.8 ns per 64-byte frame at 10 Gb/s). In
       tx_select_gate_swap_stop_large the gap between G(p) and s grew from
       201 ns to 339 ns over the 13,730 ns of busy line before the list of
       trial 2, which sent 37 frames against 39 in trials 3 to 20. Found by
       tracing the projection per frame.
     - medium
     - The base is X(p) with its fraction whenever A is at most G(p)
       (section 10.4). The gap then stays between 190 ns and 201 ns, and
       every list cycle that runs on port 0 of the large build sends 40
       frames.
     - tx_select_gate_swap_stop (lowest count from the wire time still owed
       at the list start), which fails the earlier projection in the large
       build
   * - D-20
     - A held head was checked at its key and then at the start of each
       following granule, and it expired only once both local time and its
       key had reached the deadline. With granules near the check round trip
       (about 20 to 64 cycles) every re-check moved the key by one granule
       while local time moved further, so a head reaching the front with a
       lagging key could pass and be released well after its deadline. A
       pass answered after the deadline was also popped with drop = 0.
     - high
     - A head check is dated at the later of the slot key and local time in
       its routing cycle, a checked head is popped with drop = 1 once its key
       or local time has reached the deadline, and a pop of a passed head
       turns into a drop while it waits, from the cycle after local time
       reaches the deadline. A pass keeps c in the meter's sum. The rule that granules
       be well above 64 cycles is withdrawn (sections 5.5 and 9.4).
     - calendar_granule_min, calendar_granule_trip, calendar_late_pass,
       calendar_lag, calendar_hold_wrap (both builds), assertions
       a_pop_before_deadline and a_check_dated, and at the top level
       top_meter_hold_expiry (granules of 1 and 32 ticks beside line-rate
       traffic, every check time, release and expiry judged by the model),
       top_meter_hold_deadline and top_meter_hold_deadline_late (both
       builds)
   * - D-21
     - A layout of the egress editor alone missed setup by 135 ps at WC on
       the path from m_axis_tready to mac_bytes. The unit's port budget
       gives the input and the output delay 1,042 ps each, so a path from
       an input port straight to an output port cannot meet the 2,083 ps
       period in any unit run. A Yosys search of every unit found the same
       kind of path from enable to desc_ready in the stream filter, from
       enable to dequeue_valid in transmission selection and from now to
       pop in the calendar.
     - medium
     - The stream filter and transmission selection take enable through a
       flip-flop (sections 4.6 and 10.2). mac_bytes is driven from a
       flip-flop and shows the count of the previous cycle, so the
       outstanding count of transmission selection falls one cycle later
       (sections 10.4 and 11.7). The calendar takes pop.drop from the drop
       flag of its pop buffer entry, so a deadline is seen at the pop port
       one cycle after now reaches it (section 9.4). No unit has a path from
       an input port to an output port left.
     - filter tests (both builds), top_core_reset_small,
       top_smoke_random_init_small, top_directed_small, editor tests (both
       builds, mac_bytes checked in every cycle against the count of the
       cycle before), assertions a_report_one_cycle_late and
       a_no_report_after_reset, tx_select_byte_limit, and the Yosys search
       of each unit for paths from an input port to an output port.
       top_edit_mode_change (both builds, after the reference model was
       corrected for a frame that two edit modes explain), tx_select_*
       (both builds), calendar_* (both builds), top_meter_hold_expiry and
       the other held-head tests of the small build
   * - D-22
     - cht_stats had 188 RAM macros in the large build (50 in the small
       build), because every counter array was a two-port register file
       tiled from fakeregfile_128x64. Its layout stopped in power grid
       generation (PDN-0179), as the channels between the macros at a 2 um
       halo were too narrow for the straps.
     - high
     - Counters in one-port RAMs of deep macros, read and written in
       opposite phases. Paths whose events can come in every cycle have three
       lanes and the admission and enqueue paths two, so a table read never
       loses an event or holds one for more than a cycle. 32 macros in the large build and 25 in the
       small build (``make -C syn macros``), and ``tbl_rsp.done`` 8 cycles
       after the request instead of 7.
     - stats_* (both builds), top_random_small, top_swap_traffic_small,
       top_directed_small, top_throughput_large, assertions a_one_port,
       a_event_taken and a_op_bounded, and the bounded proof of the counter
       path with two and three lanes (dv/formal/stats)
   * - D-23
     - The regulator stage formed EFD = ceil(B x R / 2^16) for every frame
       with two 20 x 12 multipliers, although B and R change only with a
       table write. The unit had 46,027 cells at the reduced sizes of the
       layout runs (ports 2, streams 64).
     - low
     - EFD is formed by a shift-and-add multiplier when the entry is
       written and is stored with it, and a regulator write is answered 23
       cycles after it is taken (section 6.8). The unit has 44,356 cells at
       the same sizes, and 35,656 against 38,509 at 256 streams, the
       reduced size now set for layout (``make -C syn synth-unit
       UNIT=cht_regulator CHT_SIZE=reduced``, section 3.7 of the synthesis
       and pre-layout timing notes).
     - regulator_* and top_damper_tags (both builds),
       top_regulator_*_small, top_isolation*_small, top_swap_rates_small,
       top_regulator_random_large, top_throughput_regulated_large,
       assertion a_request_held_for_store
   * - D-24
     - The hierarchical run of ``make -C syn synth-large`` was stopped in
       its first abc call, on the calendar's own logic, after about 45
       minutes. That logic held the flags, keys, ranks and scanner lanes of all 1,024
       slots (438,678 cells in the flattened unit run, 4,015 s).
     - medium
     - The slots of each group of 32, with their keys, ranks and scanner
       lanes, are held in cht_calendar_group, one instance per group. The
       calendar's own logic in the small build fell from 100,792 cells to
       9,836 (``make -C syn synth-unit UNIT=cht_calendar BUILD=small
       HIER=1``). With the front end's instance caching all groups share
       one module, mapped once (12,326 cells), and the large build's unit
       run maps the calendar in 6 abc calls. The reduced layout size has
       6 staging entries and 39,382 cells, against 40,454 with 8 before the
       registered drop flag (sections 3.8 and 5.1 of the synthesis and
       pre-layout timing notes).
     - calendar_* (both builds), top_release_latency_small,
       top_release_flood_large, top_meter_hold_expiry_small, mutants 5, 6,
       8 and 32, and ``make -C syn equiv-calendar``, which proves the
       revision equivalent to the one before it at 64 slots. The member
       task of the calendar proofs timed out on a loaded machine there
       and passed in the last CI run of ``make formal`` (35 of 35
       tasks).
   * - D-25
     - ``make -C syn synth-large`` did not finish. Transmission selection
       kept the state and class pick of all its ports in modules shared by
       the ports, so one mapper call took the gates of every port (206,545
       cells at the small build's sizes, 62,271 at 2 ports). Found from the
       synthesis runs.
     - low
     - The state and pick of one port moved into cht_tx_select_port,
       instantiated once per port. With the front end's instance caching
       the port, shaper and gate modules are each mapped once for all
       ports, and the small build has 227,290 cells (206,545 before, each
       port carrying its own class pick and projections). The reduced
       layout size is 1 port (36,641 cells). The shadow shaper copy stays
       in flip-flops, because three of its fields are read for every class
       in every cycle. It costs 33,276 cells in the small build, measured
       by synthesizing the table module with and without it (section 3.4
       of the synthesis notes).
     - tx_select_* (both builds). ``make -C syn equiv-tx-select`` proves
       the revision equivalent to the one before it at 2 ports.
   * - D-26
     - The meter engine synthesized to 104,310 cells at the small build's
       sizes and 109,708 at the large build's, past the 40,000 cells of a
       unit layout, at any number of meters. Every check carried its
       meter's whole ring of 1,408 bits through four stages, forwarded it
       whole, and each ring RAM wrapper held it once more.
     - medium
     - The ring is a register file with a bit write mask, and a check
       writes its sum to the entries it brings current. Only the eight
       window entries are carried, with forwarding of the entries that the
       lane's previous check writes. The lane RAMs keep no hold register and
       the result queue takes its head by a one-hot select. That gave 42,249
       cells at the small build's sizes and 69,835 at the large build's,
       with a setup miss of 1,079 ps on the unbuffered write mask of the
       large build's ring macros. Then the window thresholds were read four
       cycles after issue instead of carried, the result queue loads a free
       slot from flip-flop selects, and each block of 128 ring rows takes
       its ports from its own flip-flops. 39,402 cells small, 69,170 large,
       +878 ps and +951 ps register to register (section 3.9 of the
       synthesis and pre-layout timing notes).
     - meter_* and top_meter_* (small build), meter_unit_random_large,
       top_meter_throughput_large, top_meter_hold_expiry_large and
       top_hold_release_rate_large, ``make -C syn synth-unit
       UNIT=cht_meter HIER=1`` at both builds' sizes
   * - D-27
     - With the port delays referred to a virtual clock whose source
       latency was the slow corner's insertion delay, every output of a
       unit asked for about 100 ps of hold delay at BC, where the real tree
       is faster. cht_regs took 1,938 hold buffers in clock tree synthesis
       and 1,600 more after global routing and then failed detailed
       placement (DPL-0036), and cht_time_base stopped at the flow's hold
       buffer limit.
     - high
     - The port delays refer to the clock pin of one of the design's own
       flip-flops (``-reference_pin``), so the neighbours' clock arrival
       follows the tree at each corner (section 2 of the synthesis and
       pre-layout timing notes). cht_time_base then met sign-off (+302 ps
       setup at WC, +5 ps hold at BC),
       the stream filter took 208 hold buffers in clock tree synthesis
       against 1,627, and the register file's placed netlist has +2 ps of
       hold slack at BC before any repair.
     - ``make -C syn pnr`` (section 5 of the synthesis and pre-layout
       timing notes)
   * - D-28
     - The stream filter, the statistics unit, the queue manager and the
       register file ran out of memory in detailed routing, at caps of 11
       to 15 GiB on a machine shared with synthesis runs. Their cores were
       sized at 30 % of cells and macros together, so the stream filter's
       95,274 um^2 core held 11,602 cells and had 5.9 GB in the router at
       10 % of its first iteration.
     - high
     - Cores sized for the macros at their halos and the cells (section 5
       of the synthesis and pre-layout timing notes), and detailed routing
       one design at a time in a 20 GiB memory group on two threads. The
       stream filter's core is 63,562 um^2. It had 3.2 GB at 10 % of the
       first iteration, peaked at 13.2 GiB and meets sign-off (+146 ps
       setup at WC, +9 ps hold at BC, no DRC). The first sizes tried,
       55 % for the stream filter, 60 % for the statistics unit and 50 %
       for the meter, left the macro placer no legal tiling or no room for
       the cells, and were lowered to 45 %, 42 % and 35 %. The register
       file's global routing has no overflow at the flow's settings, so its
       runs failed on size and not on congestion, and its RTL was not
       changed. It meets sign-off on a 15,654 um^2 core at a peak of
       13.4 GiB (+81 ps setup at WC, +7 ps hold at BC). The statistics
       unit's 255,006 um^2 core at 42 % still held 18.5 GB at 10 % of the
       first iteration, so the unit is laid out at the small build's sizes,
       where it meets sign-off on a 73,851 um^2 core at a peak of 19.1 GiB.
       The reduced meter's core of 80,280 um^2, set by its macro halos,
       ran out of memory at the 20 GiB cap in its first iteration and is
       not laid out.
     - ``make -C syn pnr-units PNR_UNITS=cht_stream_filter`` and the runs
       of section 5.3 of the synthesis and pre-layout timing notes
   * - D-29
     - Synchronized time steps forward by three list cycles with
       ``sync_time_valid`` low for one cycle. The projection of the wire-free
       time is found stale and set to s, which drops the wire time of the
       bytes still outstanding, and frames selected up to 6,424 cycles later
       end up to 2,797 ns after their window closes. After a step back of
       9,000 ns the projection stays ahead of s, every gate budget is 0, and
       the port sends nothing for 3,560 cycles.
     - high
     - While the registered valid is low, updates of the projection are
       dropped and the unit waits. When it returns, every port in turn is
       rebased to s + lead plus an upper bound on the wire time of its
       outstanding bytes, and is held until its gate view has seen the
       rebase. Reset starts in the same state (sections 10.4 and 10.11).
     - tx_select_sync_step_forward, tx_select_sync_step_backward,
       top_sync_step_forward, top_sync_step_backward, top_sync_step_random
       (both builds)
   * - D-30
     - CONTROL is written 0 and reads back 0, then 20 descriptors are
       offered. All 20 are accepted and sent, because intake_enable reached
       only the idle term of the register file.
     - high
     - The stream filter's enable is init_done and intake_enable, and
       desc_ready follows a write of CONTROL at most one clk cycle after
       the APB write completes (section 3.3.2).
     - top_intake_disable (both builds)
   * - D-31
     - A descriptor of a metered and regulated stream is accepted 13 to 26
       cycles before CONTROL is written 0. STATUS.idle reads 1 while the
       descriptor is still ahead of admission, and a time load is accepted
       with a record inside the regulator stage.
     - high
     - The top counts every descriptor from acceptance until its read
       request or discard is transferred, and idle also needs that count at
       0 (section 3.3.3).
     - top_intake_idle (both builds), register file unit test commands
   * - D-32
     - The class term of the shared pool limit indexed class_min with a size
       cast of a signed difference, so classes 4 to 7 read class_min[-4] to
       class_min[-1]. In a four-state simulation of the netlist the limit
       is X and, at the first admission from the shared pool, every control
       output of the block becomes X. A flow that reads the out-of-range
       index as 0 leaves four class minimums out of the limit.
     - high
     - The index is formed from unsigned operands. Every other index
       expression of the RTL was checked for a signed operand, and none
       needed a change.
     - qm_admit_netlist (Yosys generic netlist in Icarus, both builds)
   * - D-33
     - The clocks clk and pclk were declared asynchronous, which also left
       the request and response words of the register file's crossing with
       no timing bound, although each must settle before its synchronized
       flag is seen.
     - medium
     - Each held word and each synchronizer input is bounded by one
       destination period, and hold is not checked between the clocks
       (section 2.1 of the synthesis and pre-layout timing notes).
     - ``make -C syn synth-unit UNIT=cht_regs`` (55 paths from pclk, worst
       +1,787 ps, and 35 paths from clk, worst +9,806 ps)
   * - D-34
     - Ten frames of one shaped stream wait at a port with a byte limit of
       0. PORT_LC_TC_MAP then moves their latency class to a higher traffic
       class, and ten more frames follow. The later frames are read before
       the earlier ones, because each head keeps the class resolved at
       filtering.
     - low
     - A rule for the user. PORT_LC_TC_MAP changes the class of a latency
       class only while no frame of that latency class waits at the port
       (sections 1.6 and 3.3.5).
     - Not tested
   * - D-35
     - The reduced queue manager missed hold at BC by 1.8 ps on four
       flip-flop-to-output paths after layout, with the flow's hold repair
       aimed at 0 ps.
     - medium
     - The queue manager's hold repair aims 20 ps above 0
       (HOLD_SLACK_MARGIN in syn/config.mk). The reduced queue manager then
       meets sign-off with +14 ps of hold slack at BC. The reduced calendar
       missed hold at BC by 0.6 ps in the same way, into a record RAM, and
       its repair now aims 20 ps above 0 too. Its run with the margin has
       not been made.
     - ``make -C syn pnr-reduced PNR_REDUCED=cht_qm``,
       ``make -C syn pnr-reduced PNR_REDUCED=cht_calendar``
   * - P-1
     - The last entry of the old list holds the preemptable MAC ahead of a
       protected window in entry 0. A swap to a list without hold takes
       effect at the next cycle start without passing idle, so a request
       kept from the old list stays high while the new list runs and the
       preemptable channel never resumes. A list started from wait whose
       entry 0 is protected gets no hold in its first cycle.
     - high
     - Each list entry carries the hold level in force during it, which
       software forms from the operations of IEEE 802.1Q. ``hold_request``
       is registered from the hold bit of the current entry of the port's
       gate view in the run state and is 0 in idle and wait, so a new list,
       a list start and a list start in the past take their level from
       their own entries (sections 13.2 and 13.5).
     - top_preempt_hold_timing (both builds)
   * - P-2
     - Port 3 floods 64-byte frames of preemptable class 0, and a swap
       moves class 5 to express. A rule that holds the moved class until its
       old channel has nothing in flight is never met, because the flood
       refills the channel at each byte report. Class 5 is never selected
       and its conforming stream is dropped.
     - high
     - Frames in flight are counted per class from the dequeue to the
       ``frame_sent`` pulse that ends them. A class is eligible only while
       it has no frame in flight on the other channel, so it waits for its
       own frames alone and is selectable again within a bound that the
       specification states (section 13.4).
     - top_preempt_channel_move (both builds)
   * - P-3
     - 10 Gb/s, link partner without preemption. A 1,518-byte preemptable
       frame is on the wire from 18,760 ns to 19,990 ns. At 18,900 ns a
       class 6 express frame of 1,020 wire bytes is checked against a close
       at 20,000 ns with a start of 19,100 ns from the express projection.
       It waits at the MAC and ends at 20,806 ns, 806 ns into the protected
       window of class 7. A single projection of the port would have
       refused it.
     - high
     - The express start time is max(Ge, s + lead, min(Ga, s + lead + h)),
       with the projection Ga of every frame of the port and the holdover h
       of PORT_HOLDOVER. The holdover is the longest non-preemptable
       fragment, or a whole frame when the partner does not preempt, and
       resets to a whole frame (sections 13.2 and 13.4).
     - top_preempt_holdover (both builds, partner with and without
       preemption), model_selftest (this case worked by hand)
   * - P-4
     - Port 0 carries only preemptable 64-byte frames at line rate while
       ports 1 to 15 open aligned express windows with backlogs. If express
       requests won across ports, 45 express selections (about 90 cycles)
       would take every slot at each window start, port 0's wire would idle
       about 60 cycles per window and its backlog would grow with every gate
       cycle until conforming frames are dropped.
     - medium
     - The round robin over ports is kept, and the express channel goes
       first only within the winning port (section 13.4).
     - top_preempt_line_rate_large
   * - P-5
     - During a hold a 1,518-byte preemptable frame is dequeued and waits at
       the MAC. The preemptable projection falls behind synchronized time,
       goes stale and is set to s, so at the release a second 1,518-byte
       frame passes its check with a start 1,230 ns too early and runs 460
       ns into the window of the next class.
     - medium
     - While ``hold_request`` is high, the projection Xa advances with s
       instead of going stale, so the bytes held at the MAC stay counted at
       the release (section 13.4).
     - top_preempt_hold_release (both builds), model_selftest (a frame
       dequeued during a hold, worked by hand)
