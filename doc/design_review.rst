Design review
=============

1. Method
---------

The plan was reviewed before design by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported only faults they could show with a failing case. A second review of
the plan added the cases numbered R-14 to R-19. Every finding changed the
plan. The table of section 2 gives the case, its severity, the fix and the
test or run that covers it. A test marked planned does not exist yet and is
listed among the known issues of the README.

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
       top_same_stream, queue-manager assertions
   * - R-2
     - A stream idle for 5 s at one tick per cycle. Its stored bucket and
       group times now compare as 1.9 x 10^9 ticks in the future, and every
       frame fails the residence check.
     - high
     - Expiry sweep of stored times older than now - 2^30, initialization to
       now - 2^30, and a full sweep after a time load (section 6.3).
     - planned: regulator idle-gap test; top_time_wrap covers the time load
       without regulators
   * - R-3
     - Two frames of one stream in adjacent slots both read occupancy 1, and
       the free and the admission write 0 and 2 in turn.
     - high
     - Same-index forwarding on every read-modify-write table, and one
       combined update when an admission and a free meet on one stream.
     - qm_stream, qm_rate, top_same_stream
   * - R-4
     - A frame dequeued behind a 270-byte interferer starts up to 104 cycles
       after dequeue, and release lateness shifts t1, so the last hop inherits
       both.
     - high
     - t1 is the calendar key, and t2 is the cycle in which the MAC accepts
       the first beat.
     - editor_b2b (t2 at the first beat), top_directed (t1 read back from
       the tag equals the key); planned: three-hop chain
   * - R-5
     - Three heads with one key enter one per slot, so the third is 8 cycles
       late, and a held head waits for its check after its key.
     - high
     - Heads are staged up to 16 cycles ahead and enter up to one per cycle.
       Appends to an empty transmission queue write only flip-flops.
     - calendar_latency, top_latency
   * - R-6
     - An enqueue to an empty queue and a release with a successor in one
       slot need three heap operations, so held heads push releases behind
       arrivals.
     - high
     - Superseded by R-17. The calendar has no heap and one slot per shaper
       queue.
     - calendar_full, calendar_random
   * - R-7
     - At line rate every slot has an enqueue into one queue and a release
       from another, and both count into one statistics RAM.
     - high
     - One statistics RAM per writing path.
     - planned: statistics totals against the model
   * - R-8
     - Two outstanding frames per port cannot fill a 10 Gb/s line with
       64-byte frames, because the loop from selection to the MAC takes about
       38 cycles plus packet-buffer latency.
     - high
     - A port is offered while its dequeued bytes not yet accepted by the MAC
       are below a per-port limit.
     - tx_select_byte_limit, top_line_rate_port
   * - R-9
     - A tag delay of 0x8001_0000 makes t7 read as 2.1 x 10^9 ticks ahead,
       and the whole shaper queue stalls.
     - high
     - Saturating upstream age, never a time formed from a tag (section 6.2).
     - planned: damper tag values 0, delta - 1, delta, 2^31 + 1, all ones
   * - R-10
     - A descriptor latched bank 0 and stalls, software swaps and rewrites
       bank 0, and the descriptor reads a half-written entry.
     - high
     - Two-phase swap with a pending status. Not present in this release.
     - planned: swap under stalled descriptors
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
     - filter_reasons, top_largest_frame (largest frame with the tag);
       planned: gate and CBS tests
   * - R-13
     - An unshaped enqueue and a release both append to non-empty
       transmission queues in one slot.
     - high
     - Appends to empty queues write flip-flops, the rest pass an append
       FIFO. Extended by R-18.
     - txq_mixed, top_release_flood
   * - R-14
     - Streams X and Y share a shaper queue. X has no meter and sends ten
       times its contract, its bucket time sets the group time to 800 us, and
       Y's conforming frame waits 870 us instead of its delta of 500 us.
     - high
     - A damped frame whose bucket time is later than both its arrival and
       t7 + 2 is discarded as nonconforming without any state update
       (section 6.1).
     - planned: isolation test with an unmetered misbehaving stream
   * - R-15
     - A held head A is staged and its successor B is inserted in the
       calendar. A is held and re-inserted with a later key, and B leaves
       first.
     - high
     - The calendar never pops a head marked for a check before a pass
       verdict, so its queue's links and tail are untouched while it is held.
     - calendar_hold
   * - R-16
     - A held 1,500-byte frame faces a threshold of 1,000 bytes after a swap.
       It is held at every granule boundary forever and blocks its queue.
     - high
     - Each head record carries a residence deadline. A checked head past it
       is discarded with reason head expiry.
     - calendar_hold (deadline drop), qm_drop
   * - R-17
     - A binary heap cannot accept one operation per cycle. A pop's refill
       of level i + 1 and the next pop's compare at level i fall in one
       cycle, and register-file levels add a read stage.
     - high
     - One calendar slot per shaper queue with its key in flip-flops, a
       scanner that compares 128 keys per cycle with the look-ahead time, and
       a pipelined selector that picks one due head per cycle.
     - calendar_random, calendar_full, calendar_latency; top_release_flood
       shows entries up to 12 cycles late under a line-rate release load,
       listed as a known issue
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
     - Sums and thresholds of 36 bits and a limit of 2^30 core cycles on a
       window (section 5.4).
     - planned: meter window at the largest granule against a recount
