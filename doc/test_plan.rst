Test plan
=========

1. Approach
-----------

The block is verified at two levels. The hardest units (queue manager,
transmission queues, calendar, editor, register file) have testbenches of
their own, and the remaining units have small directed testbenches. Each unit
testbench predicts its outputs with its own model, written from the unit's
section of the specification. The top level is verified by one testbench
around ``cht_tm`` with a packet-buffer model, a MAC model per port, an APB
driver in its own clock domain and a synchronized-time model. Its scoreboard
hands every transaction to the C reference model over DPI, which predicts
each verdict, drop reason, route, eligibility time and output frame. The
model and the top-level tests were written from the specification without
reading the RTL.

Every test runs on a fixed seed, starts from random initial state
(``+verilator+rand+reset+2``), runs with assertions enabled and ends with a
cycle watchdog. A test passes only when its checks ran and none failed. The
list of tests is ``dv/tests.list``, and ``make test`` runs it. Each
testbench is built once per build size, at the C++ optimisation level that
``scripts/run_tests.py`` gives its file list, and builds and tests start
costliest first, from the times of the last run or ``scripts/test_times.tsv``.

The initial values follow from the reset seed, which is zero unless a run
gives one, so a test repeats exactly. The two top_smoke_random_init tests
draw a new reset seed (``+verilator+seed+N``) on every run and print it in
their log and in the summary line, so that a failure can be repeated with
that plusarg. Verilator gives every element of an array the same initial
value, so the RAM models fill each word from the reset seed and the
instance path instead, and a read of a word never written returns data
that differs from word to word and from run to run.

2. Invariants
-------------

The scoreboard checks the following invariants on every top-level test:

* no descriptor is lost, duplicated or reordered within a shaper queue or an
  unshaped transmission queue,
* no frame enters its transmission queue before its eligibility time (t1 read
  back from the tag equals the eligibility time of a shaped frame),
* no stream holds more descriptors than its share at any admission,
* every accepted descriptor ends in exactly one read request or one discard,
* every FCS the editor writes is checked with zlib's CRC-32.

The window-count invariant of the meter is checked by the meter unit
testbench on every check, against its own recount of the admitted frames,
and at the top level by reading rings through the table window during
traffic.

3. Targets
----------

The targets of the requirements are measured by the tests listed in the
following table. Each test prints its figure with the make target that
produced it.

==============================================  ================================
Target                                          Test
==============================================  ================================
One enqueue and one release every two cycles    top_throughput_large
at 64-byte line rate on 16 ports, no drops
No entry before eligibility, at most 6 cycles   top_release_latency_*,
after it into an empty transmission queue       calendar_latency_*
One port fills its line at 64 bytes             top_line_rate_latency_*
Releases and unshaped appends both at line      top_release_flood_*
rate into backlogged transmission queues
Isolation of a stream at ten times its          top_isolation_small,
contract beside a best-effort flood             top_isolation_metered_small
Three chained instances, delay spread within    top_three_hop_small,
2 ticks at the last hop                         top_three_hop_alternate_small
==============================================  ================================

4. Features and corner cases
----------------------------

The features and corner cases are covered as listed in the following table.

==============================================  ================================
Item                                            Tests
==============================================  ================================
Every drop reason of this release and its       filter_reasons_*, top_drops_*
order
Largest frame counting an inserted tag          filter_reasons_*,
                                                top_largest_frame_*
Buffer exhaustion with minimums held            qm_exhaust_*, top_exhaustion_*
Dynamic thresholds and marked frames            qm_threshold_*
Stream share, back-to-back frames of one        qm_stream_*, top_same_stream_*
stream and one queue
Enqueue meeting a release on a one-element      qm_meet_*, top_collision_*,
queue at every offset                           top_same_stream_*
Local time wrapping while frames wait           top_time_wrap_*, calendar_wrap_*
Held heads, hold answers and deadline expiry    calendar_hold_*, qm_drop_*
Every edit mode, with and without a tag         editor_*, top_directed_*
Bad FCS, read error and length mismatch         editor_random_*,
                                                top_frame_errors_*
Backpressure from the MAC and packet buffer     top_backpressure_*, editor_*
Core reset alone in mid-traffic, access in the  top_core_reset_*,
first cycle after it                            regs_core_reset_*
APB reset alone in mid-traffic, access in the   top_apb_reset_*,
first cycle after it                            regs_apb_reset_*
Register map, reset values and errors           regs_*, top_registers_*
Shadow swap while affected frames wait          top_swap_traffic_*,
                                                top_swap_rates_*,
                                                top_meter_hold_swap_*
Swap while descriptors are stalled              top_swap_stall_*, regs_swap_*
A meter untouched for longer than its ring,     meter_unit_lag_*,
and longer than its granule number              meter_unit_sweeper_wrap_*,
                                                meter_unit_time_jump_*
Window counts against a recount across the      meter_unit_* (every check),
sum wrap                                        meter_unit_sum_wrap_*,
                                                top_meter_* (ring reads)
Leaky bucket, jumping window and multi-window   meter_unit_leaky_*, _jumping_*,
programs                                        _srts_*, top_meter_leaky_*,
                                                top_meter_jumping_*,
                                                top_meter_srts_*
Held heads re-checked, passed and expired       top_meter_hold_*, calendar_hold_*,
                                                top_meter_hold_deadline_*
Head checks dated before the last granule       top_meter_dated_before_*,
                                                meter_unit_dated_before_*
Queue-mates behind held heads                   top_meter_hold_shared_*,
                                                calendar_mates_*
Releases beside many held heads at line rate    top_hold_release_rate_*,
                                                calendar_check_block_*
Queue-mates of an undamped regulated stream     top_regulator_shared_*,
                                                top_regulator_shared_metered_*
Regulator conformance, residence and            regulator_*, top_regulator_*
nonconforming discards, idle gap past 2^31
Damper tags 0, delta - 1, delta, 2^31 + 1,      regulator_tags_*,
all ones                                        top_damper_tags_*
Credit-based shapers, round robin and gates     tx_select_*, top_shares_*,
                                                top_gates_*
Credit and deficit limits, gate lists across a  tx_select_cbs_floor_*,
swap and a list disabled while it runs          tx_select_cbs_ceiling_*,
                                                tx_select_drr_limits_*,
                                                tx_select_gate_wait_swap_*,
                                                tx_select_gate_list_disable_*
Received frames longer than their job           editor_long_*
Statistics totals against the model             every top-level test, stats_*
A stalled MAC beside line-rate ports            top_port_stall_*, qm_stall_*
Gate list entry fetched across a swap, a swap   tx_select_gate_fetch_swap_*,
then a disable, a cycle end during a fetch and  tx_select_gate_swap_stop_*,
a window over three entries                     tx_select_gate_cycle_fetch_*,
                                                tx_select_gate_long_window_*
Edit mode rewritten with frames in flight       top_edit_mode_change_*,
                                                editor_mode_change_*,
                                                tx_select_mode_change_*
Strip mode at one beat per cycle                editor_strip_rate_*
Held keys 50 to 63 ticks past the deadline      top_meter_hold_deadline_late_*
Descriptors taken during the swap's COMMAND     top_swap_intake_*
write
Occupancy read meeting admissions and frees     top_occupancy_meet_*
Each reset at its minimum length                top_core_reset_minimum_*,
                                                top_apb_reset_minimum_*
A flag event meeting its clear in IRQ_STATUS    regs_irq_meet_*
Random initial state of every flip-flop and     top_smoke_random_init_*
RAM word, with a reset seed drawn per run
==============================================  ================================

The corner cases are also checked as cover points, which are bound into the
RTL modules named in the following table and must each be hit at least once
by the test list (``make coverage``).

===========================  ==================  ==========================================
Cover point                  Module              Event
===========================  ==================  ==========================================
c_time_wrap_waiting          cht_calendar        Local time wraps while a head waits
c_held_head_rechecked        cht_calendar        A held head is checked again
c_held_head_expired          cht_calendar        A held head passes its deadline
c_meter_lag_past_ring        cht_meter_datapath  A check finds its ring 32 or more granules
                                                 behind
c_meet_one_element           cht_qm_shaper       A release of a one-element queue meets an
                                                 enqueue to it
c_meet_link_forward          cht_qm_shaper       A release reads the link entry an enqueue
                                                 is writing
c_exhaustion_minimum_admit   cht_qm_admit        A frame is admitted on a minimum while the
                                                 shared pool is exhausted
c_exhaustion_drop            cht_qm_admit        A frame is dropped because the shared pool
                                                 is exhausted
c_late_tag                   cht_regulator       The damper finds a frame late
c_late_tag_counted           cht_tm              A late frame reaches the statistics
c_swap_frames_waiting        cht_tm              A bank swap while shaped frames wait
c_core_reset_traffic         cht_tm              Core reset asserted with frames queued
c_apb_reset_traffic          cht_tm              APB reset asserted with frames queued
===========================  ==================  ==========================================

The merged line and branch coverage of the RTL and the exclusions, each
with its reason in ``dv/coverage/exclusions.txt``, are checked by
``make coverage`` after ``make test COVERAGE=1``. A point counts as hit when
any instance of its line in either build hit it.

5. Choice of delta
------------------

The per-hop delta of each latency class is the bound of Equation 7 of the
traffic damping paper plus the transmission time of one port byte limit
(PORT_BYTE_LIMIT, 192 bytes at reset), because a frame can wait behind the
bytes already handed to the MAC as well as behind one lower-priority frame.
Bursts and frame lengths are counted in wire bytes, which add 20 bytes of
preamble, start delimiter and gap to each frame, so the shortest frame is 84
wire bytes and the largest lower-priority frame is MAX_FRAME + 20. The sum is
rounded up to whole ticks. The damper's upstream age also contains the link
delay and the processing time, which the bound leaves out. Where a test
varies them, both are added to delta at their largest.

The values used by the tests are listed in the following table. The line
rate r is in bytes per tick, the bursts and frames in wire bytes, and the
times in ticks.

=====================  ========  ======  =====  ===========  ============  ======  =====  =====  =====
Test                   PRESCALE  r       Class  Equal        Higher        Lower   Eq. 7  Limit  delta
                                                bursts       bursts, rate  frame
=====================  ========  ======  =====  ===========  ============  ======  =====  =====  =====
top_isolation_small    1         0.651   0      3 x 540      none          1,542   4,857  295    5,152
top_isolation_small    1         0.651   1      540          1,620, 0.211  1,542   8,350  295    8,645
top_three_hop_small    16        10.42   0      7 x 270      none          none    181.4  18.4   207
=====================  ========  ======  =====  ===========  ============  ======  =====  =====  =====

In the isolation test every stream has a contract of one 250-byte frame per
3,840 ticks and a burst of two frames. Class 0 of the egress port holds three
streams and class 1 one stream below them, and a best-effort flood supplies
the largest lower-priority frame.

The three-hop test follows the second topology of the paper's evaluation
(section IV), in which the interfering streams share the links between the
bridges with the observed stream and leave the last bridge by other ports.
It takes the paper's 250-byte frames, inter-arrival times drawn uniformly
from 240 to 260 us with every fifth frame skipped, and processing times drawn
uniformly from 1 to 5 us. The paper's microseconds are used as ticks, and
PRESCALE is set to 16, so a tick lasts 16 core cycles (33.3 ns) and the test
runs 30 times faster than the paper's time. On a 2.5 Gb/s port of the small
build a 270-byte wire frame then takes 26 ticks, and the seven streams of
the busiest link load it to 73 %, against 85 % on the paper's last link.
There is no lower-priority traffic, as in the paper's scenario. The bound
for the busiest link is 181.4 ticks, the byte limit adds 18.4 ticks and the
sum rounds up to 200 ticks. The link delay of 2 ticks and the largest
processing time of 5 ticks give delta = 207 ticks, which every bridge uses
on every port.

6. Mutants
----------

Thirty-one one-line faults are kept in ``dv/mutants/mutants.tsv``, thirty
drawn by ``scripts/mutants.py`` across the units and one written by hand. They are deliberate test bugs, each
applied to a copy of the repository and run against the test named in its
row. The rows of a unit run in CI (``make mutants``) once the unit's own
tests pass, and every unit's rows run in CI. The
damper shares rtl/regulator/ with the regulator, so the script tells the two
apart by file name. ``mutants.py relocate`` follows a row whose line has
moved without a change of its text, and a row whose text is gone leaves the
table. In the first run of the full table, rows 26 (the regulator's table
read slot) and 28 (the damper's link-delay RAM enable) survived. The cases
regulator_table_slot and the bank check of the damper tables in every
regulator unit test were added, and both rows are now killed. Rows 13 and 15
are waived as equivalent, with the reasons given in the table.

Row 7 (the check FIFO compare of the calendar's pick condition) left the
table when that condition was rewritten, and row 32 was drawn in its place.
Row 20 (the tag stage's output step condition) left the table when strip
mode was made to take one beat per cycle, and row 34 was drawn in the same
unit in its place (seed editor-tag-rework). Row 33 was written by hand. It lets a clear of IRQ_STATUS win over an event
of the same flag in the same cycle, which regs_irq_meet catches through a
one-cycle drop of ``irq``.

7. Proofs
---------

``make formal`` runs the SymbiYosys proofs under ``dv/formal``, at small
sizes. Each property is also written as concurrent SVA, which is bound into
the unit testbench of its module. A proof that ends in anything but a pass,
including a time-out, fails the target. The proofs are listed in the
following table.

==================================  =====================  ==========  ==========
Property                            Module and size        Engine      Depth
==================================  =====================  ==========  ==========
Shaper queue order, nothing lost    cht_qm_shaper, 2       abc pdr     full
or duplicated, every pop answered   queues, 2 descriptors
with the right empty flag, and the
enqueue that meets a release on a
one-element queue
The same                            4 descriptors          abc bmc3    13 cycles
Transmission queue order, nothing   cht_qm_txq, 2 queues,  abc bmc3    12 cycles
lost or duplicated, no phantom      2 descriptors
head, head shown within 4 cycles
No record of the old bank in any    cht_regs_swap, 4       abc pdr     full
stage and no gate list on it while  stages, 2 ports
swap_pending is low
FIFO count, order, stable stalled   cht_fifo, depth 3      abc pdr     full
output
Skid buffer order and stability     cht_skid               abc pdr     full
A held request granted within 5     cht_rr_arb, 5          abc pdr     full
cycles, one-hot grant               requesters
Editor tag stage                    cht_editor_tag         abc pdr,    full
                                                           induction
swap_pending clears within 6        cht_regs_swap, 4       abc pdr     full
cycles of the drain event, and      stages, 2 ports
within max(N + 5, M + 1) of the
swap when records drain within N
and gate lists move within M
No banked table request while a     cht_regs_core, small   abc pdr     full
swap is pending, old thresholds     build
kept, every banked request names
the shadow bank
A waiting rank-0 candidate picked   cht_calendar_selector  abc pdr,    full
within shaper_queues + 2 enabled    at 64 slots and 8      induction
cycles (split into three lemmas)    ranks                  at k = 4
==================================  =====================  ==========  ==========

Each proof has cover tasks, so none passes vacuously. The whole queue
manager and the transmission queue beyond 12 cycles are not proved, because
abc pdr did not finish within 10 minutes at larger sizes. The selector
bound is proved at 64 slots only, and the figure for the two builds
follows from the same round robins by reasoning. Held heads are not part of
the selector proof.
