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
tests that CI runs are listed in ``dv/tests.list``, which ``make test``
runs, and the rest of the full regression in ``dv/regress.list``
(section 1.1). Each testbench is built once per build size, at the C++ optimisation level that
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

The tests qm_admit_netlist_small and qm_admit_netlist_large run in
four-state simulation instead. Verilator holds no unknown value, so an index
out of range reads back as a plausible value and a test of the RTL can pass
over it. For the file lists that ``scripts/run_tests.py`` names as netlist
tests, Yosys (read_slang) turns the SystemVerilog files of the list into a
generic netlist of a named module, and Icarus Verilog simulates that netlist
with the list's Verilog bench. Every register and RAM word starts unknown.
The bench ``cht_qm_admit_netlist_tb`` drives buffer admission through a shell
with plain ports (``cht_qm_admit_shell``), in which a flip-flop model
replaces the occupancy RAM's macro tiles. It programs distinct minimums
(class_min[c] = c + 10, port_min[p] = 40 + 3p, and 500 + p for ports the
build lacks) and checks every decision against its own model of the
admission rules of the interface specification, section 7.5. Marked frames
fill half the shared pool at alpha 0 and then its remainder at alpha 7, and
unmarked frames take their class and port reserves and then are refused.
An unknown decision fails the test.

1.1 CI set and full regression
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CI (``.ci/run``) runs lint, elaboration, the proofs and the frame library
check beside the tests of ``dv/tests.list``, which it runs with
``make test COVERAGE=1``, and then ``make coverage`` and ``make mutants``.
The full regression, ``make regress``, runs the tests of ``dv/tests.list``
and ``dv/regress.list`` together with the same coverage flags, so every test
runs in each build it is listed for, and ``make coverage`` can follow it.
Both lists have the same format, and every test of either must pass. A new
test is added at the end of ``dv/tests.list`` and moves its line to
``dv/regress.list`` if the rule below leaves it out of CI.

Each top-level test runs in CI in one build, chosen as listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Top-level tests
     - Build in CI
   * - Tests of a target of section 3 and the other line-rate tests:
       top_throughput, top_throughput_shaped, top_throughput_regulated,
       top_throughput_entry, top_meter_throughput, top_random,
       top_release_latency, top_release_flood, top_line_rate_latency,
       top_hold_release_rate, top_preempt_express_latency,
       top_preempt_line_rate
     - Large
   * - Tests that alone hit a cover point of the large build in CI:
       top_regulator_discards, top_meter_leaky, top_meter_hold_deadline
     - Large
   * - Tests that alone hit a cover point in each build: top_drops (discard
       reason share in the small build and four reasons in the large one)
       and top_exhaustion (reason buffer)
     - Both
   * - Tests listed in one build only
     - That build
   * - Every other test
     - Small, or large where the large run is shorter

The large run is the shorter one for top_shares_transparent,
top_largest_frame, top_edit_mode_change and top_egress_cbs_swap.
top_preempt_holdover runs in the large build because review finding P-3 is
stated at 10 Gb/s.

Unit and model tests run in the small build, except the calendar's, which
run in both, and regs_fast_pclk_large, the only test of either list that
reaches the branch of ``cht_regs_core`` in which a transfer is abandoned in
its decode cycle. The calendar differs in structure between the builds: 1,024
slots in 32 groups with 128 keys compared per cycle in the large build,
against 256 slots in 8 groups and 32 keys in the small one, so the selector
and the scan passes are not the same logic. The other units repeat the same
logic per port, stream or meter and differ only in table depths and
identifier ranges. Most unit tests run for seconds, far less than a build
of their testbench, so the second build of each of those units was left
out. The killing test of every row of the mutant table
(section 6) is in ``dv/tests.list``, and ``make mutants`` fails a row whose
test is not.

The cost of CI was measured with ``make test COVERAGE=1 JOBS=3`` under
``taskset -c 2-4`` and then the other targets of CI on the same three
cores. Those cores also ran other work, and the test target took 3,336 s of
elapsed time while its processes used 3,021 s of processor time, so the
figures below are processor times (user and system time from
``/usr/bin/time``). The time of each simulation was sampled from its own
process (for three of the large tests in a second run, which the sampling
missed in the first), and the builds are given as the rest of the test
target's time, which includes the Python scripts and the tag checks. The
figures are listed in the following table.

==================================  ==========  ===================================
Step                                Processor   Measured by
                                    time
==================================  ==========  ===================================
Builds of 19 testbenches            1,362 s     ``make test COVERAGE=1 JOBS=3``
19 top-level tests, large build     759 s       ``make test COVERAGE=1 JOBS=3``
53 top-level tests, small build     690 s       ``make test COVERAGE=1 JOBS=3``
140 unit and model tests            210 s       ``make test COVERAGE=1 JOBS=3``
Proofs, 35 tasks passed             312 s       ``make formal``
Mutants, 29 killed and 2 waived     291 s       ``make mutants COVERAGE=1 JOBS=3``
Lint and elaboration                20 s, 43 s  ``make lint``, ``make elab``
Coverage merge and check            1.4 s       ``make coverage``
==================================  ==========  ===================================

The test target ran 212 tests. top_exhaustion_small and
regs_fast_pclk_large were added to the CI set after that run, from its
coverage data. They took 4.5 s and 0.2 s of processor time, and the build
of the register file testbench for the second took 67 s of elapsed time on
the shared cores, which bounds its processor time. The sum of the steps is
about 3,760 s, or 31 minutes on two cores that run nothing else, to which
the time that a core waits at the start and the end of the run adds. That
time was not measured. On cores shared as in the measurement the elapsed
time is about three times longer.

The whole of CI was then run on a fresh clone with an empty HOME, CI=true
and no standard input, by ``taskset -c 0,1 bash .ci/run``, while a layout
held three other cores of the machine. It took 1,748 s and ended with
256 passed, 0 failed: 220 tests of the CI set, 31 rows of the mutant table,
and lint, elaboration, the proofs (35 tasks in 311 s), the frame check and
the coverage check as one result each. The tests ended after 1,601 s.

The full regression was run by ``make regress JOBS=2`` under ``taskset -c
0,1`` on a clone of the same revision. All 384 runs of both lists passed in
2,807 s, and ``make coverage`` on its data gave the same line, branch and
cover point figures as the CI set. The deficit update of transmission
selection (synthesis notes, section 3.12) came after both runs. It was run
against the transmission selection unit tests of both lists and three
top-level tests, and CI was run again on it in the same way. That run took
1,834 s and ended with 256 passed, 0 failed, with 868 of 871 lines, 1,018
of 1,025 branches and 165 of 165 cover points.

2. Invariants
-------------

The scoreboard checks the following invariants on every top-level test:

* no descriptor is lost, duplicated or reordered within a shaper queue or an
  unshaped transmission queue (no test changes PORT_LC_TC_MAP while frames
  of the latency class wait, which section 3.3.5 of the interface
  specification forbids),
* no frame enters its transmission queue before its eligibility time (t1 read
  back from the tag equals the eligibility time of a shaped frame),
* no stream holds more descriptors than its share at any admission,
* every accepted descriptor ends in exactly one read request or one discard,
* every FCS the editor writes is checked with zlib's CRC-32.

The tests that write tags (``top_edit_mode_change_*``, ``top_damper_tags_*``
and ``top_three_hop_*``) are listed with ``+tag_capture``. Their MAC models
write every frame to ``<test>.tags`` in the test's build folder, with the
tag that the scoreboard expects: the EtherType of the register, the flags
from the model's route and the delay from the model's eligibility time (a
range for unshaped frames, see section 9). After the simulation
``dv/tb/check_tags.py`` parses each written tag with a scapy layer of the tag
format and checks every FCS with zlib's CRC-32. A missing file, a file without
a written tag, a line that does not parse or a single disagreement fails the
test.

The window-count invariant of the meter is checked by the meter unit
testbench on every check, against its own recount of the admitted frames,
and at the top level by reading rings through the table window during
traffic.

2.1 Strict priority at every dequeue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every top-level test judges each dequeue of the block against the selection
rule of the interface specification, section 10.2. A dequeue of class t of
port p fails the test when a class of p that takes precedence over t was
eligible in the cycle of its selection, which is the cycle before the
request first shows on ``dequeue_valid``. Strict and CBS classes share one
order by class number, and every strict or CBS class takes precedence over
every DRR class, because the DRR level lies below them. The byte limit,
``port_allow`` and the spacing of a port's dequeues decide only whether the
port is offered, so they do not enter the choice of its class.

The testbench (``dv/tb/cht_tb_priority.sv``) derives the eligible set
without reading transmission selection or ``tq_nonempty``. The source of
each condition is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Condition
     - Source in the testbench
   * - The queue shows a head
     - An image of every transmission queue, built from the append
       handshakes at the ports of ``cht_qm_txq`` (interface specification,
       section 8.1, through a probe bound to them) and the dequeue
       handshakes at the top, with ``tq_nonempty`` derived by the rules of
       sections 8.3 to 8.5
   * - The gate admits the head
     - The reference model's timeline of the programmed gate lists against
       synchronized time, built once with every swap at its earliest and
       once at its latest time. In the run state the guard band is judged
       from bounds of the budget. The start time A lies between s + lead
       and a bound formed by the rule of the channel of the class (section
       13.4), from bounds of Ge(p) and Ga(p) that follow the projection rule
       of section 10.4 with the largest lead and ns_per_byte of any bank.
       The bound of Ga(p) also advances with s in every cycle in which
       ``hold_request`` of the port is high, and h is the largest holdover
       written since the last core reset. After every rebase (section 10.4)
       both bounds start again from s + lead and the rebase's wire time of
       an upper bound of O(p, 0), and of O(p, 0) + O(p, 1) for Ga(p). That
       bound keeps, per channel and in dequeue order, the largest charge E
       of every frame dequeued, less the bytes of the beats that the MAC
       accepted 3 or more cycles before and 8 bytes for every later cycle
       after a frame's last beat (section 11.7). The rebase cycle r is
       found from ``sync_time_valid``, ``dequeue_valid`` and the dequeue
       handshakes by the rule of section 10.4, and O(p) is taken from
       cycles r - 1 + p to r + 3 + p. The close time lies between the ends
       of the current and the following entry
   * - The credit is 0 or more
     - A lower and an upper bound of every CBS credit, run through the four
       rules of section 10.5 in every cycle, with the advance of
       ``local_time``, the wire length W from the probed record's length and
       tag in every edit mode that can be in force, and the backlog from the
       queue image
   * - Algorithm and parameters
     - The bank contents that the reference model keeps for every swap. A
       swap may be active from the start of its APB transfer to 4 cycles
       after its end, and so may an edit mode written to PORT_EDIT_MODE

Each condition is answered yes, no or undecided, and the bounds are chosen
so that an answer of yes or no holds for every value that the testbench
cannot tell apart. A dequeue is judged when every class that takes
precedence is certainly eligible, which fails the test, or certainly not
eligible. It is skipped as ambiguous when one of them is undecided. A
condition is undecided in the following cases.

* A frame was appended within 3 cycles after the dequeue of its queue's
  last frame. Section 8.4 leaves open whether such a queue is empty or
  loading, so the head is undecided until 2 cycles after the later of the
  4-cycle load and the append.
* The gate view, the engine state of cycle c - 4, lies within 32 ns of a
  change of gate segment or list entry, the two timelines differ, a list
  whose start time had passed may still be catching up, or the budget lies
  between its bounds.
* The gate view lies within 4P + 20 cycles after a cycle whose valid bit was
  low, where P is the number of ports. In that time the engine may still be
  in idle or wait, or fetching entry 0 again (section 10.7), which the model
  does not time.
* A backward step of synchronized time has been made, and the gate view
  lies before the start of the newest bank in the model's late timeline.
  The model dates every swap by synchronized time, so after such a step it
  can place the gate view before a swap that the design has already made.
* The bounds of a credit enclose 0.
* The cycle lies within the window of a swap, or of an edit mode write,
  whose values differ for the classes concerned.

Every test prints one line with the dequeues, the judged ones (and among
them those whose frame waited while a higher class was dequeued, and those
with a higher class holding frames), the skipped ones by cause and those
without a class above them. A test that judges no dequeue fails. The
exceptions are the tests in which every frame leaves from class 7 or none is
dequeued (top_regulator_idle, top_regulator_discards,
top_isolation_allowance, top_regulator_shared and its metered variant,
top_ingress_irq and the two three-hop tests), which say so in their log. The
check is off in the gate-level test, whose replayed netlist has no
transmission queue to probe (section 8). While the check was written, the
queue image was compared with ``tq_nonempty`` of the RTL in a debug build in
every cycle of top_random_alternate_small and of a version of
top_egress_strict_small with port 2 alone, and the two never disagreed in a
decided cycle (52 million queue-cycles, 3 of them undecided). The check
itself never reads ``tq_nonempty``. The check adds 5 to 8 % to the run time of a
small-build top-level test (top_random_alternate_small 35.4 s against
38.3 s, top_shares_insert_small 34.2 s against 36.4 s and top_gates_small
27.1 s against 28.9 s, ``make test JOBS=1`` before and after it).

The counts of ``make test`` in the small build are listed in the following
table for the tests that exercise selection. A dequeue judged after waiting
is one whose frame waited while a class above it was dequeued, and one
judged beside frames had a class above it that held frames but was not
eligible. Every small-build top-level test of both lists passes with the
check, and the large-build runs were not made in this revision.

==============================  =========  =======  ========  ========  ==========  ========
Test                            Dequeues   Judged   Judged    Judged    Skipped     Without
                                                    after     beside                a higher
                                                    waiting   frames                class
==============================  =========  =======  ========  ========  ==========  ========
top_egress_strict_small         960        862      684       119       0           98
top_egress_priority_small       45         41       40        0         0           4
top_random_small                4,000      3,639    747       0         0           361
top_random_alternate_small      4,000      3,680    744       0         0           320
top_smoke_random_init_small     32         30       0         0         0           2
top_shares_insert_small         1,945      1,945    1,333     1,082     0           0
top_shares_transparent_small    2,065      2,065    1,403     1,159     0           0
top_gates_small                 958        887      492       374       71 (gate)   0
top_egress_cbs_gate_small       26         26       0         0         0           0
top_egress_cbs_swap_small       40         38       0         0         2 (bank)    0
top_egress_gate_past_small      110        110      0         0         0           0
top_swap_traffic_small          3,000      2,747    1,026     0         1 (bank)    252
top_swap_intake_small           600        341      84        0         132 (bank)  127
top_sync_step_forward_small     103        10       10        0         53 (gate)   40
top_sync_step_backward_small    129        50       18        39        74 (gate)   5
top_sync_step_random_small      165        27       24        16        67 (gate)   71
==============================  =========  =======  ========  ========  ==========  ========

Of the skipped selections of the step tests, 19 of top_sync_step_backward_small
and 1 of top_sync_step_random_small were left open by a step (the last two
cases of the list above). The others lie within the bounds of the guard band.
The large-build step tests, run with ``python3 scripts/run_tests.py --regress
--jobs 2`` and the test's name, judged 23 of 134 dequeues (forward), 111 of
213 (backward) and 67 of 224 (random), and skipped 56, 93 and 73, of which
one each in the backward and random tests was left open by a step.

The check was run against the deliberate test bugs of the following table,
each a one-line change of line 160 of ``rtl/tx_select/cht_tx_select_port.sv``
in a copy of the repository and never in the product. The first was run
with ``make test TESTS='top_egress_strict_small top_random_alternate_small
top_smoke_random_init_small top_shares_insert_small top_gates_small
top_egress_priority_small' JOBS=2``, and with the same tests except the new
one on the testbench of the revision before the check. The second was run
with ``make test TESTS=top_egress_strict_small``, and on the testbench before
the check with ``make test TESTS='top_*_small tx_select_*' JOBS=2`` and
``python3 scripts/run_tests.py --list dv/regress.list`` with the same
patterns. It fails top_egress_strict_small at cycle 9,874, where strict
class 3 of port 3 was taken while CBS class 4 held a frame with a credit of
61.72 bytes, and no earlier test catches it.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Deliberate test bug
     - With the check
     - Testbench before the check
   * - The lowest eligible strict or CBS class wins (``&& !strict_found``
       added to the condition of the search)
     - Fails top_egress_strict_small, top_random_alternate_small,
       top_shares_insert_small, top_gates_small and
       top_egress_priority_small. top_smoke_random_init_small passes
     - Fails top_random_alternate_small (the model's check with released
       frames as witnesses) and top_egress_priority_small (its order check).
       The other three pass
   * - A CBS class does not override a lower strict class (``&&
       (!strict_found || shaper[class_index].algorithm != ALG_CBS)`` added)
     - Fails top_egress_strict_small
     - Passes every small-build top-level test of both lists and the 42
       transmission selection unit tests of both builds (114 runs)

Every large-build top-level test also ran with the check in ``make
regress``, and all passed. top_egress_strict_large judged 854 of its 960
dequeues, 709 of them after waiting while a higher class was dequeued, and
skipped none.

Once the check formed the start time of each channel (section 13.4), the
first deliberate test bug of the table was made again in a copy, on line 273
of the same file after its rewrite, and run with ``make test
TESTS='top_preempt_core_reset_small top_egress_strict_small
top_preempt_smoke_small top_preempt_hold_release_small' JOBS=2``. The
priority check failed all four. In top_preempt_hold_release_small it took
class 0 of the preemptable channel of the held port 1 while class 1 of the
same channel was eligible in a running list. With the check of this revision
and the unchanged design, top_egress_strict_small and top_gates_small judge
and skip the same dequeues as in the table above.

Once the check followed the rebase, the same deliberate test bug was made
again in a copy and run with ``python3 scripts/run_tests.py --jobs 2
top_sync_step_backward_small top_sync_step_forward_small
top_sync_step_random_small top_egress_strict_small
top_preempt_core_reset_small top_gates_small``. All six failed. In
top_sync_step_backward_small the priority check failed at cycle 47,169, about
31,800 cycles after the step, where class 0 of port 1 was taken while class
3 was eligible in the running list. top_sync_step_forward_small failed only
because the check judged no dequeue, and the other four failed on the
priority check, top_sync_step_random_small before its first step.

3. Targets
----------

The targets of the requirements are measured by the tests listed in the
following table. Each test prints its figure with the make target that
produced it.

+-----------------------------------------------+-------------------------------+
| Target                                        | Test                          |
+===============================================+===============================+
| One enqueue and one release every two cycles  | top_throughput_large          |
| at 64-byte line rate on 16 ports, no drops    |                               |
+-----------------------------------------------+-------------------------------+
| No entry before eligibility, at most 6 cycles | top_release_latency_*,        |
| after it into an empty transmission queue     | calendar_latency_*            |
+-----------------------------------------------+-------------------------------+
| One port fills its line at 64 bytes           | top_line_rate_latency_*       |
+-----------------------------------------------+-------------------------------+
| Releases and unshaped appends both at line    | top_release_flood_*           |
| rate into backlogged transmission queues      |                               |
+-----------------------------------------------+-------------------------------+
| Isolation of a stream at ten times its        | top_isolation_small,          |
| contract beside a best-effort flood           | top_isolation_metered_small   |
+-----------------------------------------------+-------------------------------+
| Three chained instances, delay spread within  | top_three_hop_small,          |
| 2 ticks at the last hop                       | top_three_hop_alternate_small |
+-----------------------------------------------+-------------------------------+
| Express delay beside preemptable line-rate    | top_preempt_express_latency_* |
| traffic within the delay alone plus the MAC's |                               |
| preemption latency                            |                               |
+-----------------------------------------------+-------------------------------+
| The first target and entry within 6 cycles    | top_preempt_line_rate_large   |
| with half the classes preemptable and aligned |                               |
| express windows                               |                               |
+-----------------------------------------------+-------------------------------+

4. Features and corner cases
----------------------------

The features and corner cases are covered as listed in the following table.

+------------------------------------------------+------------------------------------+
| Item                                           | Tests                              |
+================================================+====================================+
| Every drop reason of this release and its      | filter_reasons_*, top_drops_*      |
| order                                          |                                    |
+------------------------------------------------+------------------------------------+
| Largest frame counting an inserted tag         | filter_reasons_*,                  |
|                                                | top_largest_frame_*                |
+------------------------------------------------+------------------------------------+
| Buffer exhaustion with minimums held           | qm_exhaust_*, top_exhaustion_*     |
+------------------------------------------------+------------------------------------+
| Dynamic thresholds and marked frames           | qm_threshold_*                     |
+------------------------------------------------+------------------------------------+
| Shared pool size from distinct minimums, in    | qm_admit_netlist_*                 |
| four-state simulation                          |                                    |
+------------------------------------------------+------------------------------------+
| Stream share, back-to-back frames of one       | qm_stream_*, top_same_stream_*     |
| stream and one queue                           |                                    |
+------------------------------------------------+------------------------------------+
| Enqueue meeting a release on a one-element     | qm_meet_*, top_collision_*,        |
| queue at every offset                          | top_same_stream_*                  |
+------------------------------------------------+------------------------------------+
| Local time wrapping while frames wait          | top_time_wrap_*, calendar_wrap_*   |
+------------------------------------------------+------------------------------------+
| Held heads, hold answers and deadline expiry   | calendar_hold_*, qm_drop_*         |
+------------------------------------------------+------------------------------------+
| Every edit mode, with and without a tag        | editor_*, top_directed_*           |
+------------------------------------------------+------------------------------------+
| Bad FCS, read error and length mismatch        | editor_random_*,                   |
|                                                | top_frame_errors_*                 |
+------------------------------------------------+------------------------------------+
| Backpressure from the MAC and packet buffer    | top_backpressure_*, editor_*       |
+------------------------------------------------+------------------------------------+
| Core reset alone in mid-traffic, access in the | top_core_reset_*,                  |
| first cycle after it                           | regs_core_reset_*                  |
+------------------------------------------------+------------------------------------+
| APB reset alone in mid-traffic, access in the  | top_apb_reset_*,                   |
| first cycle after it                           | regs_apb_reset_*                   |
+------------------------------------------------+------------------------------------+
| Register map, reset values and errors          | regs_*, top_registers_*            |
+------------------------------------------------+------------------------------------+
| Shadow swap while affected frames wait         | top_swap_traffic_*,                |
|                                                | top_swap_rates_*,                  |
|                                                | top_meter_hold_swap_*              |
+------------------------------------------------+------------------------------------+
| Swap while descriptors are stalled             | top_swap_stall_*, regs_swap_*      |
+------------------------------------------------+------------------------------------+
| A meter untouched for longer than its ring,    | meter_unit_lag_*,                  |
| and longer than its granule number             | meter_unit_sweeper_wrap_*,         |
|                                                | meter_unit_time_jump_*             |
+------------------------------------------------+------------------------------------+
| Window counts against a recount across the     | meter_unit_* (every check),        |
| sum wrap                                       | meter_unit_sum_wrap_*,             |
|                                                | top_meter_* (ring reads)           |
+------------------------------------------------+------------------------------------+
| Leaky bucket, jumping window and multi-window  | meter_unit_leaky_*, _jumping_*,    |
| programs                                       | _srts_*, top_meter_leaky_*,        |
|                                                | top_meter_jumping_*,               |
|                                                | top_meter_srts_*                   |
+------------------------------------------------+------------------------------------+
| Held heads re-checked, passed and expired      | top_meter_hold_*, calendar_hold_*, |
|                                                | top_meter_hold_deadline_*          |
+------------------------------------------------+------------------------------------+
| Held heads with keys behind local time,        | calendar_granule_min_*,            |
| granules of 1 tick and near the check round    | calendar_granule_trip_*,           |
| trip, passes after the deadline, wrap          | calendar_lag_*,                    |
|                                                | calendar_late_pass_*,              |
|                                                | calendar_hold_wrap_*               |
+------------------------------------------------+------------------------------------+
| Head checks dated before the last granule      | top_meter_dated_before_*,          |
|                                                | meter_unit_dated_before_*          |
+------------------------------------------------+------------------------------------+
| Queue-mates behind held heads                  | top_meter_hold_shared_*,           |
|                                                | calendar_mates_*                   |
+------------------------------------------------+------------------------------------+
| Releases beside many held heads at line rate   | top_hold_release_rate_*,           |
|                                                | calendar_check_block_*             |
+------------------------------------------------+------------------------------------+
| Queue-mates of an undamped regulated stream    | top_regulator_shared_*,            |
|                                                | top_regulator_shared_metered_*     |
+------------------------------------------------+------------------------------------+
| Regulator conformance, residence and           | regulator_*, top_regulator_*       |
| nonconforming discards, idle gap past 2^31     |                                    |
+------------------------------------------------+------------------------------------+
| Damper tags 0, delta - 1, delta, 2^31 + 1,     | regulator_tags_*,                  |
| all ones                                       | top_damper_tags_*                  |
+------------------------------------------------+------------------------------------+
| Credit-based shapers, round robin and gates    | tx_select_*, top_shares_*,         |
|                                                | top_gates_*                        |
+------------------------------------------------+------------------------------------+
| Credit and deficit limits, gate lists across a | tx_select_cbs_floor_*,             |
| swap and a list disabled while it runs         | tx_select_cbs_ceiling_*,           |
|                                                | tx_select_drr_limits_*,            |
|                                                | tx_select_gate_wait_swap_*,        |
|                                                | tx_select_gate_list_disable_*      |
+------------------------------------------------+------------------------------------+
| Received frames longer than their job          | editor_long_*                      |
+------------------------------------------------+------------------------------------+
| Statistics totals against the model            | every top-level test, stats_*      |
+------------------------------------------------+------------------------------------+
| A stalled MAC beside line-rate ports           | top_port_stall_*, qm_stall_*       |
+------------------------------------------------+------------------------------------+
| Gate list entry fetched across a swap, a swap  | tx_select_gate_fetch_swap_*,       |
| then a disable, a cycle end during a fetch and | tx_select_gate_swap_stop_*,        |
| a window over three entries                    | tx_select_gate_cycle_fetch_*,      |
|                                                | tx_select_gate_long_window_*       |
+------------------------------------------------+------------------------------------+
| Steps of synchronized time forward and back    | tx_select_sync_step_forward_*,     |
| under traffic, frames in their windows and the | tx_select_sync_step_backward_*     |
| port served within two list cycles             |                                    |
+------------------------------------------------+------------------------------------+
| Edit mode rewritten with frames in flight      | top_edit_mode_change_*,            |
|                                                | editor_mode_change_*,              |
|                                                | tx_select_mode_change_*            |
+------------------------------------------------+------------------------------------+
| Strip mode at one beat per cycle               | editor_strip_rate_*                |
+------------------------------------------------+------------------------------------+
| Held keys 50 to 63 ticks past the deadline     | top_meter_hold_deadline_late_*     |
| expire without a check                         |                                    |
+------------------------------------------------+------------------------------------+
| Descriptors taken during the swap's COMMAND    | top_swap_intake_*                  |
| write, with eligibility time, shaper queue,    |                                    |
| meter verdict and tag from the bank that each  |                                    |
| descriptor's verdict shows                     |                                    |
+------------------------------------------------+------------------------------------+
| Held-head expiry with granules of 1 and 32     | top_meter_hold_expiry_*            |
| ticks beside line-rate traffic, every release  |                                    |
| and expiry against its deadline                |                                    |
+------------------------------------------------+------------------------------------+
| Occupancy read meeting admissions and frees    | top_occupancy_meet_*               |
+------------------------------------------------+------------------------------------+
| Each reset at its minimum length               | top_core_reset_minimum_*,          |
|                                                | top_apb_reset_minimum_*            |
+------------------------------------------------+------------------------------------+
| A flag event meeting its clear in IRQ_STATUS   | regs_irq_meet_*                    |
+------------------------------------------------+------------------------------------+
| Selection with port_allow low on some ports    | tx_select_port_allow_*             |
+------------------------------------------------+------------------------------------+
| Free list empty with class minimums unused     | qm_free_empty_*                    |
+------------------------------------------------+------------------------------------+
| Strict priority over unshaped classes, and the | top_egress_priority_*              |
| DRR visit order with a quantum below the frame |                                    |
+------------------------------------------------+------------------------------------+
| Strict and CBS classes in one order by class   | every top-level test (section      |
| number and DRR below them, judged at every     | 2.1), top_egress_strict_*          |
| dequeue, with unshaped strict classes and a    |                                    |
| CBS class contending on two ports              |                                    |
+------------------------------------------------+------------------------------------+
| CBS credit held at hi_credit behind a running  | top_egress_cbs_gate_*              |
| gate list, window after window                 |                                    |
+------------------------------------------------+------------------------------------+
| CBS credit kept across a swap that lowers its  | top_egress_cbs_swap_*              |
| hi_credit and opens its hold mask              |                                    |
+------------------------------------------------+------------------------------------+
| Statistics entries written near their wrap     | top_egress_counter_wrap_*          |
| during traffic, reserved bits, indexes beyond  |                                    |
| each table, counters carried across the wrap   |                                    |
+------------------------------------------------+------------------------------------+
| A group of 24 heads with one key released in   | top_egress_release_group_*         |
| cycles K + 1 to K + 24                         |                                    |
+------------------------------------------------+------------------------------------+
| Gate list whose start time has passed at the   | top_egress_gate_past_*             |
| swap, windows at base_time + k x cycle_time    |                                    |
+------------------------------------------------+------------------------------------+
| Steps of synchronized time forward and back    | top_sync_step_forward_*,           |
| under a running list, with every frame judged  | top_sync_step_backward_*,          |
| against its window and the port's silence      | top_sync_step_random_*             |
| bounded                                        |                                    |
+------------------------------------------------+------------------------------------+
| Held heads expiring while the discard port is  | top_egress_expiry_stalled_*        |
| stalled, each discarded once it takes them     |                                    |
+------------------------------------------------+------------------------------------+
| Random initial state of every flip-flop and    | top_smoke_random_init_*            |
| RAM word, with a reset seed drawn per run      |                                    |
+------------------------------------------------+------------------------------------+
| Unshaped frames of a stream entry that names   | top_ingress_unshaped_regulated_*   |
| a regulator and a damper, and a regulator      |                                    |
| number beyond the build                        |                                    |
+------------------------------------------------+------------------------------------+
| Time load and capture in one COMMAND write,    | top_ingress_command_pair_*         |
| refused whole while intake is off and a        |                                    |
| descriptor is held                             |                                    |
+------------------------------------------------+------------------------------------+
| Descriptors offered while intake is disabled,  | top_intake_disable_*               |
| alone and under traffic, a time load and a     |                                    |
| class kind change while idle, CONTROL written  |                                    |
| in the first cycle after each reset            |                                    |
+------------------------------------------------+------------------------------------+
| STATUS.idle read back to back after a          | top_intake_idle_*                  |
| descriptor taken just before intake closes,    |                                    |
| with a time load at the first idle read        |                                    |
+------------------------------------------------+------------------------------------+
| Each filter reason alone in IRQ_DROP_SELECT,   | top_ingress_irq_*                  |
| a flag cleared, raised again, masked and       |                                    |
| unmasked, TABLE_DONE and a drop counter wrap   |                                    |
+------------------------------------------------+------------------------------------+
| Registers and both banks of every table after  | top_ingress_tables_reset_*         |
| a core reset alone, absent table numbers,      |                                    |
| every stream field bit, reserved meter bits    |                                    |
+------------------------------------------------+------------------------------------+
| A frame of exactly the stream's maximum SDU    | top_edge_max_sdu_*                 |
| and one byte more, on shaped and unshaped      |                                    |
| streams, at limits of 63 and 64 bytes and on   |                                    |
| an insert-mode port                            |                                    |
+------------------------------------------------+------------------------------------+
| One frame failing several filter checks at     | top_edge_filter_order_*            |
| once, dropped with the first in table order,   |                                    |
| only that counter raised                       |                                    |
+------------------------------------------------+------------------------------------+
| A byte limit of 0 from the start and written   | top_edge_byte_limit_zero_*         |
| again while the port sends                     |                                    |
+------------------------------------------------+------------------------------------+
| PRESCALE raised and lowered under light        | top_edge_prescale_*                |
| traffic, local time checked against the        |                                    |
| prescaler rule in every cycle, refused writes  |                                    |
| of a zero field                                |                                    |
+------------------------------------------------+------------------------------------+
| Hold level at every entry start across a swap  | top_preempt_hold_timing_*          |
| to a list without hold, a list start from wait |                                    |
| and in the past, a return to idle and a step   |                                    |
| of synchronized time (review P-1)              |                                    |
+------------------------------------------------+------------------------------------+
| Frames dequeued into a held channel, kept in   | top_preempt_hold_release_*         |
| order and counted in the next window after the |                                    |
| release (review P-5)                           |                                    |
+------------------------------------------------+------------------------------------+
| A class moved between channels by swaps beside | top_preempt_channel_move_*         |
| a 64-byte flood, order and bound (review P-2)  |                                    |
+------------------------------------------------+------------------------------------+
| Express frames checked while a preemptable     | top_preempt_holdover_*             |
| frame is on the wire, partner with and without |                                    |
| preemption (review P-3)                        |                                    |
+------------------------------------------------+------------------------------------+
| Each reset alone with a preemptable frame      | top_preempt_core_reset_*,          |
| paused, access in the first cycle after it     | top_preempt_apb_reset_*            |
+------------------------------------------------+------------------------------------+

In top_swap_intake the scoreboard is told of each COMMAND write that swaps
the banks, and it predicts every descriptor taken during the write from the
bank that the descriptor's own filter verdict shows. The shaped streams of
the test differ between the banks in regulator rate and burst, latency class,
damper delta, link delay and meter thresholds. The results of ``make test``
are given in the following table. No run had a scoreboard mismatch.

===========  ======  ========================  ===============  ===============
Build        Swaps   Taken during the write    Bank shown by    Shaped frames
                                               own verdict      read, old / new
===========  ======  ========================  ===============  ===============
Large        16      238                       232              26 / 30
Small        24      361                       355              46 / 54
===========  ======  ========================  ===============  ===============

The held-head tests were run on the calendar before and after the change of
review finding D-20. Before it, top_meter_hold_expiry failed in both builds
on a head of the one-tick meter that was released 239 ticks (large build)
and 165 ticks (small build) after its deadline, and both deadline tests
failed on a head check dated at or after the deadline. After it, every test
of the following table passes (``make test``).

===============================  =====  ======  ==============  ========  ========
Test                             Build  Checks  Dated at local  Held      Expiries
                                                time            releases
===============================  =====  ======  ==============  ========  ========
top_meter_hold_expiry_large      large  1,207   966             464       89
top_meter_hold_expiry_small      small  2,187   1,860           677       419
===============================  =====  ======  ==============  ========  ========

No held release had a key at or after its deadline or was accepted on the
release port later than the release rule of section 9.5 of the interface
specification allows, and both rings read back as the model predicts. In top_meter_hold_deadline and its
late variant every head whose key reached its deadline expired without a
check at that key, 9 and 28 heads in each build.

The egress tests of the following table work out their expected results in
the test from the rules of the specification, and the scoreboard checks
every frame and every counter as in any other test. In top_egress_priority
one port holds frames of every class while its MAC stalls, so the order of
all its dequeues is fixed by strict priority and by the deficit rules, which
the test replays for the known wire lengths. In top_egress_cbs_gate a CBS
class stays backlogged behind a gate that is shut for most of each cycle, so
every window opens with the credit at hi_credit H and takes from
floor(H / W) + 1 to floor((H + I x T) / W) + 1 frames, with T the open time
in ticks. In top_egress_cbs_swap a CBS class waits behind a shut hold mask
until its credit has reached a hi_credit of 1,000, and one swap lowers
hi_credit to 200 and opens the mask, so in the first D ticks after its first
dequeue the class takes from floor(200 / W) + 1 to
floor((200 + I x D) / W) + 1 frames. In top_egress_counter_wrap one entry of
each statistics table is written a few events short of its wrap while other
ports carry traffic, then read back before and after the events that carry
it across. In top_egress_release_group groups of m heads with one key K,
alone in the calendar, must leave the release port in cycles K + 1 to K + m.
In top_egress_gate_past the bring-up swap makes active a gate list whose
base_time lies 3.3 list cycles before it was written, and its class stays
backlogged. The test requires the swap to fall far enough into a cycle of
base_time that windows counted from the swap would not overlap those of
base_time. Every dequeue of the class must fall in a window at
base_time + k x cycle_time, each of the six windows after the swap must take
a frame, and the scoreboard judges every frame on the wire against the
model's windows of that phase. In top_egress_expiry_stalled three hold
streams each send three frames while the discard port is stalled. The meters
pass the first frame of each and hold the others until all six deadlines
have passed. The first head expiry offered during the stall must stay on the
port unchanged and be the first discard taken, and each held head must leave
with reason head expiry within 1,000 cycles of the port taking discards
again. The model must have judged three held releases and six expiries
against their deadlines, with DROP_COUNT and the statistics as counted.
The results of ``make test COVERAGE=1`` are given in the following table,
with the simulation time on one core of a shared machine.

==============================  =====  ================================  ============
Test                            Build  Result                            Time
==============================  =====  ================================  ============
top_egress_priority             large  45 dequeues in the order worked   40 s
                                       out, DRR classes in 20 dequeues
top_egress_priority             small  The same                          18 s
top_egress_cbs_gate             large  8 frames in each of 3 windows,    49 s
                                       5 to 9 allowed
top_egress_cbs_gate             small  7 frames in each of 3 windows,    25 s
                                       5 to 8 allowed
top_egress_cbs_swap             large  8 frames in 500 ticks, 3 to 8     19 s
                                       allowed
top_egress_cbs_swap             small  8 frames in 2,000 ticks, 3 to 8   21 s
                                       allowed
top_egress_counter_wrap         large  Every loaded counter read back    44 s
                                       and carried across its wrap
top_egress_counter_wrap         small  The same                          13 s
top_egress_release_group        large  Groups of 24, 8, 24 and 1 heads   45 s
                                       released in cycles K + 1 to
                                       K + m
top_egress_release_group        small  The same                          11 s
==============================  =====  ================================  ============

Every test passed, so none of them is a known issue. The times were taken
with a load average of about 20 on the machine's 8 cores.

The two tests of the following table were run with ``make test`` without
coverage, with a load average of about 10 to 14, and all four runs pass.

==============================  =====  ================================  ============
Test                            Build  Result                            Time
==============================  =====  ================================  ============
top_egress_gate_past            large  128 dequeues, all in windows of   17 s
                                       base_time, 16 or more in each of
                                       windows 4 to 9
top_egress_gate_past            small  110 dequeues, all in windows of   5 s
                                       base_time, 13 or more in each of
                                       windows 4 to 9
top_egress_expiry_stalled       large  6 of 9 frames expired after the   10 s
                                       port resumed, the first offer
                                       held 520 cycles and taken first
top_egress_expiry_stalled       small  6 of 9 frames expired after the   1 s
                                       port resumed, the first offer
                                       held 426 cycles and taken first
==============================  =====  ================================  ============

Each of the two tests was seen to fail on a copy of the repository that
carried the deliberate test bugs of the following table, the two model bugs
in one copy and the two test bugs in another. The bugs were applied to the
copies only.

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Deliberate test bug
     - Test (small build)
     - Failure seen
   * - Model counts the cycles of a list whose start time has passed from the swap
     - top_egress_gate_past, model_selftest_small
     - Scoreboard gate error, a frame sent while the gate was closed, and 3 self-test failures on the past-start list
   * - Test expects the windows half a cycle after base_time
     - top_egress_gate_past
     - Class 3 dequeued 8,015 ns into a cycle whose window is 4,000 ns
   * - Model places each held deadline 20,000 ticks later
     - top_egress_expiry_stalled
     - Scoreboard error, head expiry before its deadline
   * - Test expects all nine frames to expire
     - top_egress_expiry_stalled
     - 6 head expiries, expected 9

In top_egress_strict ports 2 and 3 take bursts of unshaped frames of random
classes, lengths and tag states at about three times their line rate, with
quiet spells that let every queue drain. Every class of port 2 is strict,
and class 4 of port 3 is a CBS class at 40 % of the line rate that takes
about 40 % of that port's frames, so strict classes contend below and above
it. The test requires all 960 frames to be dequeued and the priority check
(section 2.1) to have judged a quarter of them after they waited while a
higher class was dequeued. In the small build (``make test``) it judged 862
of the 960 dequeues, 684 of them after waiting and 119 beside frames of the
CBS class, skipped none and took 19 s. The large-build run, which is listed
in ``dv/regress.list``, was not made in this revision.

The top_ingress tests check rules of the descriptor intake, the register
file and the regulator stage that the other top-level tests leave unchecked.
Each expected outcome is worked out in the test from the rules of the
specification, and the reference model judges every frame as in any other
test. The outcomes are listed in the following table, and all eight runs
pass (``make test``).

================================  ==============================================
Test                              Expected outcome
================================  ==============================================
top_ingress_unshaped_regulated_*  24 unshaped frames whose stream names a
                                  regulator and a damper are all read, the
                                  bucket and group times read back unchanged
                                  and no late tag is counted. A shaped stream
                                  that names regulator CFG.streams + 9 takes no
                                  regulator in the small build. In the large
                                  build it names the last regulator, whose
                                  residence time discards 5 of its 6 frames.
top_ingress_command_pair_*        TIME_LOAD and CAPTURE written together give
                                  PSLVERR while intake is off and one descriptor
                                  is held, and neither local time nor the
                                  capture changes. Once the block is idle the
                                  same write loads local time and captures the
                                  local time from before the load.
top_ingress_irq_*                 With one reason selected, the DROP flag and
                                  irq rise at the drop of that reason and not
                                  before. A write of 0 keeps the flag, a 1
                                  clears it, IRQ_ENABLE masks irq within 2
                                  cycles, and DROP_COUNT wraps from all ones
                                  to 0.
top_ingress_tables_reset_*        After a core reset alone every register
                                  listed reads its reset value, and the stream,
                                  regulator, damper and meter tables and the
                                  buffer thresholds read 0 or their reset value
                                  in both banks, so enabled streams drop with
                                  reason stream. TBL_SELECT refuses tables 12
                                  to 15, and a write of TBL_REG_STATE or of the
                                  reserved meter bits changes nothing.
================================  ==============================================

In top_intake_disable a descriptor waits at the port with ``desc_valid``
high while CONTROL.intake_enable is 0, and ``desc_ready`` must be low in
every core cycle from the first clk edge after the write of 0 has ended
until the write of 1 starts, the bound of the interface specification,
section 3.3.2. The test first requires a time load to be
refused while intake is enabled on an empty block, and then offers 20
frames of one unshaped stream. It then disables intake under random traffic of every
route while four shaped frames wait 20,000 ticks in their shaper queues,
and requires STATUS.idle to stay clear while they hold descriptors and to
be set once every accepted frame has been read or discarded. While idle it
loads local time and moves classes 3 and 7 of port 3 to the other kind
(interface specification, section 8.8), and after intake is enabled every
waiting descriptor must be taken and delivered. A write of 0 in the first
pclk cycle after an APB reset must disable intake, and the same write after
a core reset must give PSLVERR and leave intake enabled.

In top_intake_idle a descriptor is taken in the last cycles before the
write of CONTROL 0 ends, and STATUS is then read back to back. The descriptor
belongs to a metered and regulated stream, a metered, regulated and damped
stream, or an unwritten stream that the filter drops while ``discard_ready``
is held low. Whenever STATUS.idle reads 1, every descriptor taken before
must have had its read request or discard at the ports, FREE_COUNT must
read BUILD_DESCRIPTORS and a time load issued at once must be accepted.
While the discard is held, a time load must give PSLVERR. Half of the 50
trials start right after the load of the trial before, so their descriptor
waits ahead of the regulator stage during its refill (interface
specification, section 6.7). The model then judges every frame across the
load, and a descriptor still inside the block at a load shows as a frame
released at a key the model does not give. The plusarg ``+idle_keep_going``
reports every violation and fails the test at its end.

The top_edge tests check the stream filter at its boundaries, a byte limit
of 0 and changes of the tick prescaler. The reference model gives every
expected outcome. It judges each frame's filter verdict, and the test also
checks that the verdict is the one the frame was built for, so that a frame
which misses its case fails rather than passes unseen. The model bounds
every drop counter by the discards seen, reports a read of a port whose byte
limit was 0 in every cycle in which the frame can have been selected, and
checks every step of local time against the prescaler rule of sections 2.2
and 2.3 of the interface specification. A PRESCALE write is placed in one
cycle of its APB transfer, because the cycle in which the core executes it
cannot be seen at the ports. The outcomes of ``python3 scripts/run_tests.py
'top_edge_*'`` are listed in the following table, with the simulation time
of each run at a load average of about 14 on the machine's 8 cores.

===========================  =============================================  =====  =====
Test                         Outcome                                        Small  Large
===========================  =============================================  =====  =====
top_edge_max_sdu_*           Limits of 63, 64, 300, 777 and 1,518 bytes,    2 s    8 s
                             on a transparent and an insert-mode port. 8
                             frames of exactly the limit read, 10 of one
                             byte more discarded as oversize, and
                             DROP_COUNT[4] rose by 10 and no other counter
                             moved.
top_edge_filter_order_*      16 frames in the small build (13 in the        1 s    8 s
                             large) failing up to four checks at once,
                             each discarded with the first failed check of
                             table 4.2 and counted under that reason only.
                             Malformed wins over every other check, stream
                             over priority, priority over oversize and
                             oversize over class map.
top_edge_byte_limit_zero_*   With the limit at 0, none of 12 frames of the  8 s    20 s
                             port read while another port sent its 12
                             frames and for 20,000 cycles after. Raised,
                             then written to 0 again after 3 reads, the
                             port sent no further frame in 20,000 cycles,
                             and all 12 left once the limit was raised.
top_edge_prescale_*          PRESCALE written 5, 2, 7, 0xFFFF_0003 and 1    6 s    19 s
                             under light traffic, with writes of 0 and
                             0x0001_0000 refused. Local time placed each
                             accepted write within 1 to 4 cycles of its
                             APB transfer of 33 to 38 cycles, and no
                             refused write changed the tick rate.
===========================  =============================================  =====  =====

The filter order is given by table 4.2 of the interface specification and
by the drop reason table of its section 1.6, so the test needed no order of
its own. Each test was also run once on a scratch copy of the tree with a
deliberate test bug in the reference model, never in this one, to see that
it can fail. The scratch copy also reported the model's disagreement with a
frame's intended reason instead of failing on it, so that the design's
verdict met the faulty prediction. The results are listed in the following
table.

==================================================  ================================
Deliberate model bug (scratch copy only)            Outcome
==================================================  ================================
Oversize when the length equals max_sdu             top_edge_max_sdu_small fails
Oversize checked before priority                    top_edge_filter_order_small fails
Byte limit counted as open only above 1,000 bytes   top_edge_byte_limit_zero_small
                                                    fails
A new period taken only after the next tick         top_edge_prescale_small fails
==================================================  ================================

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

The large top-level testbench and the three-hop testbench are built with
cover points only (``--coverage-user``), without line and branch counters,
because the counters cost their tests run time and add no hit. The CI set
reaches 868 of 871 lines and 1,012 of 1,019 branches of the RTL without
them (``make coverage``). Built with the counters, the 19 large top-level
tests of the CI set took 796 s of processor time against 759 s without
them and left both figures unchanged. For the three-hop tests the same
rests on an earlier run of every test with counters in every build, in which
their data and that of the large top-level tests added no hit. Of the tests
of ``dv/regress.list``, the large-build unit tests of the queue manager,
transmission selection, statistics and register file and every small-build
top-level test were also run with the counters, and only
regs_fast_pclk_large added a hit, one branch, so it was moved into the CI
set. The other units reach every point in the CI set. The three lines and
seven branches that the CI set misses are listed by ``make coverage`` in
``build/coverage/missed.txt``.

4.1 Descriptor pipeline cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The functional coverage of the stream filter, meter engine, regulator stage,
damper, calendar and buffer admission is kept in
``dv/coverage/cht_cover_units.sv``. Its cover modules are bound into the
units and sample their ports and the discard port of the top level. A point
samples a signal inside its unit only where no port shows the case, and the
cover file says so at each such bind. Each point is an immediate cover inside a
clocked block that is entered only on the event the point describes (a job,
a dequeue, a discard, an error response), so a cycle without such an event
costs no evaluation. The points on the resets stay concurrent covers,
because the resets change between clock edges. The lag past the ring, the held heads
at their deadline, the wrap of local time with keys waiting and exhaustion
with minimums held are points of the previous table.

``make coverage`` counts every cover point and covergroup bin in the merged
data of the test list. A point or bin that was never hit fails the target
unless a line of a waiver file (``dv/coverage/functional_waivers*.txt``)
names it and gives the reason. A waiver fails when it names a point that is
missing from the data or that was hit, and a cover point of the bound cover
files that is missing from the data fails as well. The output gives the
number of points and bins, how many were hit and how many were waived. The
discard reasons at the top level are named by build, because the data of
both builds are merged by name and each reason must be seen in each build.

The points are listed in the following table, each with one test that hits
it.

===================================  ==============================================  =============================
Cover point                          Event                                           Test
===================================  ==============================================  =============================
c_filter_drop_malformed              The filter discards with reason malformed       filter_reasons_small
c_filter_drop_stream                 The filter discards with reason stream          filter_reasons_small
c_filter_drop_priority               The filter discards with reason priority        filter_reasons_small
c_filter_drop_oversize               The filter discards with reason oversize        filter_reasons_small
c_filter_drop_class_map              The filter discards with reason class map       filter_reasons_small
c_meter_drop_meter                   The meter engine discards with reason meter     meter_unit_leaky_small
c_meter_enqueue_pass_bytes           An enqueue check of a byte meter passes         meter_unit_leaky_small
c_meter_enqueue_mark_bytes           An enqueue check of a byte meter marks          meter_unit_random_small
c_meter_enqueue_drop_bytes           An enqueue check of a byte meter drops          meter_unit_leaky_small
c_meter_enqueue_pass_frames          An enqueue check of a frame meter passes        meter_unit_leaky_small
c_meter_enqueue_mark_frames          An enqueue check of a frame meter marks         meter_unit_random_small
c_meter_enqueue_drop_frames          An enqueue check of a frame meter drops         meter_unit_leaky_small
c_meter_head_pass_bytes              A head check of a byte meter passes             meter_unit_leaky_small
c_meter_head_mark_bytes              A head check of a byte meter marks              meter_unit_random_small
c_meter_head_hold_bytes              A head check of a byte meter holds the head     meter_unit_leaky_small
c_meter_head_pass_frames             A head check of a frame meter passes            meter_unit_back_to_back_small
c_meter_head_mark_frames             A head check of a frame meter marks             meter_unit_random_small
c_meter_head_hold_frames             A head check of a frame meter holds the head    meter_unit_back_to_back_small
c_meter_head_answer_hold             A hold answer leaves on the check response      meter_unit_jumping_small
                                     port
c_meter_head_answer_mark             A mark answer leaves on the check response      meter_unit_random_small
                                     port
c_meter_leaky_bucket_over            The single window of a leaky bucket is over     meter_unit_leaky_small
                                     its threshold
c_meter_jumping_window_over          The single jumping window is over its           meter_unit_jumping_small
                                     threshold
c_meter_multi_window_over            One window of a multi-window meter is over its  meter_unit_srts_small
                                     threshold
c_meter_multi_window_both_over       Two or more windows of one meter are over       meter_unit_srts_small
                                     their thresholds
c_meter_lag_zero                     A check is dated in granule G                   meter_unit_lag_small
c_meter_lag_within_ring              A check finds 1 to 31 granules passed since G   meter_unit_lag_small
c_meter_lag_negative                 A check is dated before granule G               meter_unit_dated_before_small
c_meter_lag_granule_wrap             The granule number wraps between G and a check  meter_unit_sweeper_wrap_small
c_meter_restart_first_use            The first check of a meter after reset          meter_unit_leaky_small
                                     restarts it
c_meter_restart_granule_change       A check finds kS differing from k, as after a   meter_unit_random_small
                                     swap to a bank with another k
c_meter_restart_time_load            A check finds TS differing from T after a time  meter_unit_time_jump_small
                                     load
c_meter_sweep_moves_lag              A sweeper visit moves G of a meter 33 or more   meter_unit_sweeper_wrap_small
                                     granules behind
c_meter_sweep_moves_restart          A sweeper visit restarts a meter whose k or T   meter_unit_time_jump_small
                                     changed
c_meter_sweep_steals_slot            A sweeper visit takes the issue cycle of a      meter_unit_back_to_back_small
                                     waiting enqueue check
c_meter_sum_wrap                     A passed check carries the running sum past     meter_unit_sum_wrap_small
                                     2^44
c_regulator_drop_nonconforming       The regulator stage discards with reason        regulator_discard_small
                                     nonconforming
c_regulator_drop_residence           The regulator stage discards with reason        regulator_discard_small
                                     residence
c_regulator_eligible_at_arrival      A shaped frame leaves with E = t5               regulator_busy_small
c_regulator_eligible_later           A shaped frame leaves with E after t5           regulator_idle_small
c_regulator_eligible_by_bucket       SET of the bucket sets E                        regulator_idle_small
c_regulator_eligible_by_group        GE of the shaper queue sets E, above the        regulator_b2b_small
                                     damper time
c_regulator_eligible_by_damper       The damper time t7 sets E                       regulator_tags_small
c_regulator_damped_regulated_passes  A damped frame with a regulator conforms and    regulator_allowance_small
                                     passes
c_regulator_bucket_full              A passing frame finds its bucket full (E at or  regulator_idle_small
                                     after BFT)
c_regulator_sweep_rewrites_bucket    The expiry sweep rewrites an expired BET        regulator_busy_small
c_regulator_sweep_rewrites_group     The expiry sweep rewrites an expired GE         regulator_busy_small
c_damper_late                        The damper finds a frame late (A >= D)          regulator_tags_small
c_damper_in_time                     The damper finds a frame in time (A < D)        regulator_tags_small
c_damper_tag_saturated               Tag plus link delay saturates at all ones       regulator_tags_small
c_damper_age_saturated               The upstream age A saturates at all ones        regulator_tags_small
c_calendar_update_due_at_once        An update brings a key already reached by the   calendar_bypass_small
                                     look-ahead time
c_calendar_update_key_reached        An update brings a key already reached by       calendar_latency_small
                                     local time
c_calendar_many_due                  Sixteen or more slots are candidates at once    calendar_check_block_small
c_calendar_coincident_release        Two slots release one after the other with the  calendar_coincident_small
                                     same key
c_calendar_staging_full              The staging set is full while a pop waits       calendar_stall_small
c_calendar_check_dated_now           A head check is dated at local time because     calendar_lag_small
                                     the slot key lags it
c_calendar_expired_key_before        A held head is discarded because local time     calendar_granule_trip_small
                                     reached its deadline, its key still before it
c_calendar_pop_expired               A held head is popped with drop = 1             calendar_hold_small
c_calendar_release_key_wrap          A release key follows one from before the wrap  calendar_wrap_small
                                     of local time
c_qm_drop_share                      The queue manager discards with reason share    qm_stream_small
c_qm_drop_buffer                     The queue manager discards with reason buffer   qm_exhaust_small
c_qm_drop_head_expiry                The queue manager discards with reason head     qm_drop_small
                                     expiry
c_admit_class_reserve                A frame is admitted to its class reserve (rule  qm_basic_small
                                     2)
c_admit_port_reserve                 A frame is admitted to its port reserve (rule   qm_exhaust_small
                                     3)
c_admit_shared                       An unmarked frame is admitted to the shared     qm_exhaust_small
                                     pool (rule 4)
c_admit_marked_shared                A marked frame is admitted to the shared pool   qm_threshold_small
                                     (rule 5)
c_refuse_share                       A frame is refused by its stream share (rule    qm_stream_small
                                     1)
c_refuse_buffer                      An unmarked frame is refused with reason        qm_exhaust_small
                                     buffer (rule 6)
c_refuse_marked                      A marked frame is refused with reason buffer    qm_threshold_small
c_refuse_free_list_empty             A frame admitted by a rule is refused because   qm_free_empty_small
                                     the free list is empty
c_top_drop_malformed_large           The block discards with reason malformed,       top_drops_large
                                     large build
c_top_drop_stream_large              The block discards with reason stream, large    top_drops_large
                                     build
c_top_drop_priority_large            The block discards with reason priority, large  top_drops_large
                                     build
c_top_drop_oversize_large            The block discards with reason oversize, large  top_drops_large
                                     build
c_top_drop_class_map_large           The block discards with reason class map,       top_drops_large
                                     large build
c_top_drop_meter_large               The block discards with reason meter, large     top_meter_leaky_large
                                     build
c_top_drop_nonconforming_large       The block discards with reason nonconforming,   top_regulator_discards_large
                                     large build
c_top_drop_residence_large           The block discards with reason residence,       top_regulator_discards_large
                                     large build
c_top_drop_share_large               The block discards with reason share, large     top_drops_large
                                     build
c_top_drop_buffer_large              The block discards with reason buffer, large    top_exhaustion_large
                                     build
c_top_drop_head_expiry_large         The block discards with reason head expiry,     top_meter_hold_deadline_large
                                     large build
c_top_drop_malformed_small           The block discards with reason malformed,       top_drops_small
                                     small build
c_top_drop_stream_small              The block discards with reason stream, small    top_drops_small
                                     build
c_top_drop_priority_small            The block discards with reason priority, small  top_drops_small
                                     build
c_top_drop_oversize_small            The block discards with reason oversize, small  top_drops_small
                                     build
c_top_drop_class_map_small           The block discards with reason class map,       top_drops_small
                                     small build
c_top_drop_meter_small               The block discards with reason meter, small     top_isolation_metered_small
                                     build
c_top_drop_nonconforming_small       The block discards with reason nonconforming,   top_regulator_shared_small
                                     small build
c_top_drop_residence_small           The block discards with reason residence,       top_regulator_shared_small
                                     small build
c_top_drop_share_small               The block discards with reason share, small     top_drops_small
                                     build
c_top_drop_buffer_small              The block discards with reason buffer, small    top_exhaustion_small
                                     build
c_top_drop_head_expiry_small         The block discards with reason head expiry,     top_meter_hold_expiry_small
                                     small build
===================================  ==============================================  =============================

4.2 Selection, editor, register and statistics cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cover points of transmission selection, the editor, the register file
and statistics are bound into ``cht_tx_select``, ``cht_editor``,
``cht_regs``, ``cht_stats`` and ``cht_tm``. Each samples the unit's ports
or the signals between the units at the top. Where an event cannot be seen
at a port (the algorithm of a class, the CBS credit limits, the DRR pointer,
the gate view and the byte limit), the point samples the signal inside
``cht_tx_select`` and its shaper and gate submodules. The points are listed
in the following table, with a test that hits each of them. A point that no
test can hit is listed with its reason in
``dv/coverage/functional_waivers_ports.txt``.

==========================================  ==============================================  ================================
Cover point                                 Event                                           Test
==========================================  ==============================================  ================================
c_tx_select_strict_dequeue                  A dequeue of a strict-priority class            tx_select_priority_*
c_tx_select_cbs_dequeue                     A dequeue of a CBS class                        tx_select_cbs_insert_*
c_tx_select_drr_dequeue                     A dequeue of a DRR class                        tx_select_drr_*
c_tx_select_cbs_hi_credit                   A backlogged CBS credit held at hi_credit       tx_select_cbs_ceiling_*
c_tx_select_cbs_lo_credit                   A CBS charge cut at -lo_credit                  tx_select_cbs_floor_*
c_tx_select_drr_pointer_wrap                A DRR visit that wraps the class pointer        tx_select_drr_*
c_tx_select_drr_pointer_wrap_preemptable    A DRR visit that wraps the pointer of the       tx_select_preempt_channels_*
                                            preemptable channel
c_tx_select_gate_open                       A running gate admits a class whose frame fits  tx_select_gate_guard_*
                                            the guard band
c_tx_select_gate_closed                     The mask of a running gate holds a waiting      tx_select_gate_guard_*
                                            class
c_tx_select_guard_band                      An open gate holds a class whose frame does     tx_select_gate_guard_*
                                            not fit before the close time
c_tx_select_hold_closed                     The hold mask of an idle or waiting list holds  tx_select_gate_list_disable_*
                                            a waiting class
c_tx_select_byte_limit                      A port with an eligible class held by its byte  tx_select_byte_limit_*
                                            limit
c_tx_select_port_stalled                    port_allow of the express channel low while     tx_select_port_allow_*
                                            the port has frames waiting
c_tx_select_preemptable_stalled             port_allow of the preemptable channel low       tx_select_preempt_channels_*
                                            while a preemptable class of the port has a
                                            frame waiting
c_tx_select_request_waits                   A dequeue request not accepted in its first     tx_select_random_*
                                            cycle
c_tx_select_table_meets_swap                A shaper or gate table request in progress      tx_select_gate_swap_stop_*
                                            when the active bank flips
c_editor_transparent                        A transparent job                               editor_transparent_*
c_editor_mode_three                         A job with edit mode 3, which acts as           editor_random_*
                                            transparent
c_editor_insert_untagged                    An insert job for an untagged frame             editor_insert_*
c_editor_update_tagged                      An insert job for a tagged frame, which         editor_insert_*
                                            updates the tag
c_editor_strip_tagged                       A strip job for a tagged frame                  editor_strip_*
c_editor_strip_untagged                     A strip job for an untagged frame               editor_strip_*
c_editor_fcs_error                          fcs_error pulse                                 editor_random_*
c_editor_read_error                         read_error pulse                                editor_random_*
c_editor_length_error                       length_error pulse                              editor_random_*
c_editor_abort                              A frame aborted with m_axis_tuser               editor_random_*
c_editor_back_to_back_input                 An input frame starts in the cycle after the    editor_b2b_*
                                            last beat of the one before
c_editor_back_to_back_output                An output frame starts in the cycle after the   editor_b2b_*
                                            last beat of the one before
c_regs_error_core_down                      PSLVERR for a transfer that met a core reset    regs_core_reset_*
                                            or init_done low
c_regs_error_misaligned                     PSLVERR for paddr[1:0] not zero                 regs_errors_*
c_regs_error_unmapped                       PSLVERR for an address outside the map          regs_errors_*
c_regs_error_partial_write                  PSLVERR for a write with pstrb not 4'hF         regs_errors_*
c_regs_error_read_only                      PSLVERR for a write of a read-only register     regs_errors_*
c_regs_error_bad_value                      PSLVERR for a field value that is not allowed   regs_errors_*
c_regs_error_not_idle                       PSLVERR for a time load while the block is not  regs_errors_*
                                            idle
c_regs_error_swap_command                   PSLVERR for a swap while a swap is pending      regs_swap_*
c_regs_error_swap_threshold                 PSLVERR for a buffer threshold access while a   regs_swap_*
                                            swap is pending
c_regs_error_swap_table                     PSLVERR for a banked table command while a      regs_swap_*
                                            swap is pending
c_regs_access_after_core_reset              An access phase starts in the first pclk        regs_core_reset_*
                                            cycles after rst_n rises
c_regs_access_after_apb_reset               An access phase starts in the first pclk        regs_apb_reset_*
                                            cycles after presetn rises
c_regs_core_reset_in_transfer               rst_n falls during a transfer while presetn     regs_core_reset_*
                                            stays high
c_regs_apb_reset_in_transfer                presetn falls during a transfer while rst_n     regs_apb_reset_*
                                            stays high
c_regs_swap_flip                            ctl.swap is issued                              regs_swap_*
c_regs_swap_done                            swap_pending clears                             regs_swap_*
c_regs_swap_waits_table                     A swap write waits for a table operation        regs_table_*
c_regs_table_in_swap                        A table operation on a table without banks      regs_swap_*
                                            while a swap is pending
c_stats_admitted                            Admitted frame and byte counters updated        stats_line_rate_*
c_stats_marked                              Marked frame counter updated                    stats_line_rate_*
c_stats_dropped                             Dropped frame counter updated                   stats_line_rate_*
c_stats_enqueued                            Enqueued counter updated                        stats_line_rate_*
c_stats_released                            Released counter updated                        stats_line_rate_*
c_stats_late                                Late tag counter updated                        stats_line_rate_*
c_stats_recheck                             Hold re-check counter updated                   stats_line_rate_*
c_stats_dequeued                            Dequeued frame and byte counters updated        stats_line_rate_*
c_stats_read_meets_admit                    A TBL_STAT_ADMIT read meets an event of its     stats_meet_*
                                            entry
c_stats_read_meets_sq                       A TBL_STAT_SQ read meets an event of its entry  stats_meet_*
c_stats_read_meets_tq                       A TBL_STAT_TQ read meets an event of its entry  stats_meet_*
c_top_swap_flip_queued                      A swap while frames wait for transmission       top_swap_traffic_small
c_top_swap_pending_intake                   A descriptor taken while the swap is pending    top_swap_stall_descriptors_small
c_top_swap_done_queued                      The swap ends while frames wait for             top_swap_traffic_small
                                            transmission
c_top_core_reset_alone                      Core reset alone with frames queued             top_core_reset_small
c_top_apb_reset_alone                       APB reset alone with frames queued              top_apb_reset_small
==========================================  ==============================================  ================================

4.3 Frame preemption
~~~~~~~~~~~~~~~~~~~~

The preemption tests run at the top level with the MAC model's merge
sublayer (interface specification, section 13) and the checks of every
top-level test, which judge each frame on its own channel, its gate window
as the reference model gives it and the order of each channel's frames. Each
test also checks its own case, worked out from the lists and rules that it
programs. The tests and those checks are listed in the following table.

==============================  ===========================================================
Test                            Case and check
==============================  ===========================================================
top_preempt_express_latency_*   Express 64-byte frames of class 7, each alone, measured from
                                the eligibility time that the model gives to t2, first
                                alone, then beside 1,518-byte frames of preemptable class 0
                                offered at 103 % of the line rate, then after a swap that
                                makes class 0 express. The worst delay beside the flood
                                must stay within the worst alone plus the MAC model's
                                preemption latency (88 wire bytes, 34 cycles at 10 Gb/s)
                                and the dequeue spacing of section 10.2 (5 cycles), and the
                                run with every class express must exceed that bound.
top_preempt_hold_timing_*       Seven lists in turn on one port (review P-1): a start from
                                wait with entry 0 held, a swap to a list without hold while
                                the last entry holds, a swap from it, a return to idle
                                while held, a start 2.4 cycles in the past, a step of
                                synchronized time with the valid bit low for 200 cycles,
                                and idle again. hold_request must show in every cycle the
                                level of the list at sync_time 7 cycles earlier (section
                                13.5). A list catching up on a past start is not judged.
                                HOLD_STATUS is read where the level is steady.
top_preempt_hold_release_*      Entry 0 holds the preemptable MAC with classes 0, 1 and 7
                                open, entry 1 releases it for classes 0 and 1, and entry 2
                                is the window of class 7 (review P-5). Every frame of a
                                class must arrive once and in order, every preemptable
                                frame must lie inside entry 1, and no express frame may
                                wait for a preemptable one.
top_preempt_channel_move_*      Six swaps move class 5 between the channels while class 0
                                floods 64-byte frames on the preemptable channel (review
                                P-2). Class 5 must keep its order on the wire. A move to
                                express must be selected no later than section 10.2 allows
                                from the cycle after the last beat of its last preemptable
                                frame, and a move to preemptable within that point plus the
                                wire time of the byte limit and one largest frame.
top_preempt_holdover_*          Class 6 express frames of 1,000 bytes beside 1,518-byte
                                preemptable frames, with a protected window of class 7 after
                                a held entry (review P-3). Every class 6 frame must end
                                before that window, and no preemptable byte may fall in it,
                                with a partner that preempts (holdover 71 ns in the large
                                build) and one that does not (reset holdover).
top_preempt_line_rate_large     top_throughput with +entry at 600 rounds, classes 0 to 3 of
                                every port preemptable, port 0 with preemptable frames
                                alone, and ports 1 to 15 on one list of an express window
                                with the hold bit and a preemptable window, 1,000 ns each,
                                the preemptable window ending in a held entry with every
                                gate closed, and a holdover of 71 ns (review P-4). The
                                targets of top_throughput apply, port 0 may hold at most 12
                                frames accepted and not sent, and every held window with an
                                express backlog must carry at least the 7 express frames
                                that section 13.4 allows.
top_preempt_core_reset_small    A core reset while a preemptable frame is paused, an APB
                                write in the first pclk cycle after it (PSLVERR), then
                                HOLD_STATUS 0, the reset holdover, every class express and
                                both preemptable outputs idle for 2,000 cycles, and traffic
                                again.
top_preempt_apb_reset_small     An APB reset alone while a preemptable frame is paused,
                                PORT_HOLDOVER read in the first pclk cycle after it, and
                                preemptable frames still sent.
==============================  ===========================================================

The results of ``make test`` in this revision are given in the following
table. The tests of ``dv/regress.list`` (the other build of each) were not
run.

==============================  =====  =========================================================
Test                            Build  Result
==============================  =====  =========================================================
top_preempt_express_latency     large  Worst delay 29 cycles alone, 60 beside the flood (bound
                                       68), 641 with every class express. Longest wait at the
                                       MAC 0, 32 and 6 cycles, 50 preemptions
top_preempt_hold_timing         small  89,189 cycles judged, 60 edges, 31 of them timed at 7
                                       cycles, HOLD_STATUS read 8 times
top_preempt_hold_release        small  20 frames dequeued during a hold, 11 release windows sent
                                       a frame after a held one, 22 express frames sent during
                                       holds
top_preempt_channel_move        small  36 frames of class 5 in order, 3 moves to express judged
                                       (slowest selection 1 cycle after the last beat), 3 moves
                                       to preemptable judged (slowest 130 cycles, limit 6,988)
top_preempt_holdover            large  32 class 6 frames in each half, 17 preemptions with the
                                       preempting partner, 10 frames that waited for a whole
                                       preemptable frame without it
top_preempt_line_rate           large  9,599 descriptors in 19,352 cycles (0.496 per cycle
                                       offered 0.496), largest lag 0 cycles, 0 discards, port 0
                                       backlog at most 5 frames, entry worst 1 cycle in 700
                                       samples, burst 1.999 cycles per enqueue and 1.973 per
                                       release. Express frames per held window of 1,000 ns with
                                       a backlog: 557 windows, fewest 7, mean 7.99 (least by the
                                       specification 7). Longest loop from request to the MAC's
                                       first beat 93 cycles on both channels
top_preempt_core_reset          small  Passes, 390 dequeues, 298 judged, none skipped
top_preempt_apb_reset           small  Passes
==============================  =====  =========================================================

The unit case hold_close of ``tb_tx_select_preempt``
(``tx_select_preempt_hold_close_*``) advances synchronized time by 2 or 3 ns
at random in every cycle and, after each release of a held entry, loads two
preemptable heads whose first gate check starts at Ga, one at its budget and
one a byte above it, so that Xa one nanosecond early or late changes the
selection. It prints the checks started at Ga and the selections that one
nanosecond would change, and it requires at least one such selection per list
cycle (100 in 50 list cycles in each build).

The cover points of the feature are kept in
``dv/coverage/cht_cover_preempt.sv``, bound into ``cht_tm``, and sample its
ports and the dequeue request between transmission selection and the queue
manager. They are listed in the following table, each with a test of the CI
set that hits it in ``make test COVERAGE=1``. c_top_preempt_held_dequeue,
c_top_preempt_class_to_preemptable and c_top_preempt_apb_reset_open are hit
by the listed test alone, so a change of its stimulus can drop them, and
``make coverage`` then fails.

===================================  ==============================================  =================================
Cover point                          Event                                           Test
===================================  ==============================================  =================================
c_top_preempt_dequeue_express        A dequeue on the express channel                top_preempt_express_latency_large
c_top_preempt_dequeue_preemptable    A dequeue on the preemptable channel            top_preempt_express_latency_large
c_top_preempt_held_dequeue           A preemptable dequeue while its port's          top_preempt_hold_release_small
                                     hold_request is high
c_top_preempt_class_to_express       A class dequeued on the express channel after   top_preempt_channel_move_small
                                     its last dequeue on the preemptable one
c_top_preempt_class_to_preemptable   A class dequeued on the preemptable channel     top_preempt_channel_move_small
                                     after its last dequeue on the express one
c_top_preempt_frame_preemptable      The last beat of a frame on m_axis_pre          top_preempt_express_latency_large
c_top_preempt_hold_rise              hold_request rises on a port                    top_preempt_hold_timing_small
c_top_preempt_hold_fall              hold_request falls on a port                    top_preempt_hold_timing_small
c_top_preempt_pause_express          A preemptable frame waits mid-frame while an    top_preempt_express_latency_large
                                     express beat of its port is accepted
c_top_preempt_pause_hold             A preemptable frame waits mid-frame while its   top_preempt_holdover_large
                                     port's hold_request is high
c_top_preempt_core_reset_open        Core reset alone with a preemptable frame open  top_preempt_core_reset_small
c_top_preempt_apb_reset_open         APB reset alone with a preemptable frame open   top_preempt_apb_reset_small
===================================  ==============================================  =================================

The reset point of the core is waived in
``dv/coverage/functional_waivers_preempt.txt`` while its test is a known
issue, and the waiver fails ``make coverage`` once the point is hit.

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

Forty-three faults are kept in ``dv/mutants/mutants.tsv``, thirty-eight
drawn by ``scripts/mutants.py`` across the units and five written by hand.
Two of the hand-written rows need a new register, so each names a patch kept
under ``dv/mutants/``, which the script applies to the copy with
``git apply``. The others change one line. They are deliberate test bugs, each applied to a copy of the
repository and run against the test named in its row. The rows of a unit run
in CI (``make mutants``) once the unit's own tests pass, and every unit's rows
run in CI. The damper shares rtl/regulator/ with the regulator, so the script
tells the two apart by file name. ``mutants.py relocate`` follows a row whose
line has moved without a change of its text, and a row whose text is gone
leaves the table. In the first run of the full table, rows 26 (the
regulator's table read slot) and 28 (the damper's link-delay RAM enable)
survived. The cases regulator_table_slot and the bank check of the damper
tables in every regulator unit test were added, and both rows are now killed.
Rows 13 and 15 are waived as equivalent, with the reasons given in the table.

A row that its test does not kill can also pass by proof. ``mutants.py run``
then runs ``dv/mutants/proofs/row<id>.eqy`` with eqy, which reads the product
as gold and the mutated copy as gate. The row passes only if eqy ends with
PASS. A missing eqy, a failed proof or a proof longer than 30 minutes leaves
the row survived.

Row 7 (the check FIFO compare of the calendar's pick condition) left the
table when that condition was rewritten, and row 32 was drawn in its place.
Row 20 (the tag stage's output step condition) left the table when strip
mode was made to take one beat per cycle, and row 34 was drawn in the same
unit in its place (seed editor-tag-rework). Row 33 was written by hand. It
lets a clear of IRQ_STATUS win over an event of the same flag in the same
cycle, which regs_irq_meet catches through a one-cycle drop of ``irq``.
Row 11 (the wire length of an untagged frame in strip mode) was caught by
tx_select_priority_small through the tick projection of its testbench. When
transmission selection lost that projection, which drove no output, the row
survived its test in CI and now names tx_select_preempt_express_random_small,
which stops on a selection that differs from its reference at cycle 1,543.

6.1 Frame preemption rows
~~~~~~~~~~~~~~~~~~~~~~~~~

Rows 35 to 42 were drawn on the lines that frame preemption changed, with
seed frame-preemption and the option ``--since main``, which keeps the draw
to lines that differ from branch main. Five rows fall in transmission
selection, one in the queue manager and two in the register counters, and
four of the eight are control lines. The queue manager has four changed lines
that the script can mutate, all of them data lines. The draw was therefore
changed to fill a short control share from the data lines. The top level
changed as well but is not a unit of the table, so no row was drawn there.
The test of each row was chosen among the preemption cases after the draw,
as the one that exercises its line.

The five tests passed on the product before the rows were run. The results
of ``mutants.py run --jobs 2 35 36 37 38 39 40 41 42`` with ``COVERAGE=1``
are given in the following table.

===  =========  ======================================  ====================================  ==========================================
Row  Unit       Line                                    Test                                  Result
===  =========  ======================================  ====================================  ==========================================
35   tx_select  Drain condition of a rebase sweep       tx_select_preempt_sync_step_small     Killed, ``dequeue_valid`` against the
                                                                                              reference
36   tx_select  Enable of the all-frames projection     tx_select_preempt_sync_step_small     Killed, ``dequeue_valid`` against the
                                                                                              reference
37   tx_select  Port match of a projection update       tx_select_preempt_mixed_random_small  Killed, ``dequeue_valid`` against the
                                                                                              reference
38   tx_select  Class frame leaving its channel         tx_select_preempt_swap_small          Killed, ``dequeue_valid`` against the
                                                                                              reference
39   tx_select  Tail of the in-flight class FIFO        tx_select_preempt_swap_small          Killed by assertion ``a_sent_in_flight``
40   regs       Enable of a port's FCS counter          regs_channels_small                   Survived, proved equivalent
41   regs       FCS events of both channels             regs_channels_small                   Killed, counter read 0xFFFFFFFF, expected 1
42   qm         Frames in flight per channel            qm_channel_stall_small                Killed, ``port_allow`` low with 4 frames
                                                                                              in flight
===  =========  ======================================  ====================================  ==========================================

Row 40 turns the counter's enable ``fcs_events != '0`` into
``fcs_events != '1``. The events of two channels add up to at most 2 and
never to all ones, so the counter is enabled in every cycle and adds zero in
a cycle without an event, which leaves its value unchanged. ``row40.eqy``
proves this with the eqy ``sat`` strategy (temporal induction of at most 5
steps on every partition) on ``cht_regs_counters`` with its default
parameters, those of the large build. The small build has the same per-port
logic for fewer ports and is not proved on its own. The row survived its
test in the first run and passed by this proof when it was run again alone,
in 89 s with its test. The same proof ended in FAIL when it was run by hand
on the copy of row 41, so it can fail.

6.2 Rows of the held advance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows 43 to 46 were written by hand on the advance of Xa while a port holds
its preemptable MAC (interface specification, section 13.4). Each moves that
advance by one cycle, either in the hold level that enables it or in the
step of synchronized time that it adds. Rows 44 to 46 are the patches
``dv/mutants/early_step.patch``, ``dv/mutants/late_window.patch`` and
``dv/mutants/late_step.patch``. The two step patches also keep the difference
of Xa and s that the port holds beside Xa, so that its assertion stays quiet
and only the reference can catch them. The top-level tests advance
synchronized time by 2 ns in every cycle, so a step taken one cycle early or
late adds the same value there, and only the unit case hold_close, with its
steps of 2 and 3 ns, tells them apart.

The four rows are listed in the following table with the results of
``mutants.py run --jobs 3 43 44 45 46``.

===  =========  ===============================================  ==================================  ==============================
Row  Unit       Fault                                            Test                                Result
===  =========  ===============================================  ==================================  ==============================
43   tx_select  Advance enabled by the hold of cycle k           tx_select_preempt_hold_close_small  Killed, class 2 requested
                                                                                                     where the reference expects
                                                                                                     class 1
44   tx_select  Step s(k + 1) - s(k) added in cycle k            tx_select_preempt_hold_close_small  Killed, ``dequeue_valid``
                                                                                                     against the reference
45   tx_select  Advance enabled by the hold of cycle k - 2       tx_select_preempt_hold_close_small  Killed, ``dequeue_valid``
                                                                                                     against the reference
46   tx_select  Step s(k - 1) - s(k - 2) added in cycle k        tx_select_preempt_hold_close_small  Killed, ``dequeue_valid``
                                                                                                     against the reference
===  =========  ===============================================  ==================================  ==============================

7. Proofs
---------

``make formal`` runs the SymbiYosys proofs under ``dv/formal``, at small
sizes. Each property is also written as concurrent SVA, which is bound into
the unit testbench of its module. A proof that ends in anything but a pass,
including a time-out, fails the target. The proofs are listed in the
following table.

+------------------------------------+-----------------------+-----------+-----------+
| Property                           | Module and size       | Engine    | Depth     |
+====================================+=======================+===========+===========+
| Shaper queue order, nothing lost   | cht_qm_shaper, 2      | abc pdr   | full      |
| or duplicated, every pop answered  | queues, 2 descriptors |           |           |
| with the right empty flag, and the |                       |           |           |
| enqueue that meets a release on a  |                       |           |           |
| one-element queue                  |                       |           |           |
+------------------------------------+-----------------------+-----------+-----------+
| The same                           | 4 descriptors         | abc bmc3  | 13 cycles |
+------------------------------------+-----------------------+-----------+-----------+
| Transmission queue order, nothing  | cht_qm_txq, 2 queues, | abc bmc3  | 12 cycles |
| lost or duplicated, no phantom     | 2 descriptors         |           |           |
| head, head shown within 4 cycles   |                       |           |           |
+------------------------------------+-----------------------+-----------+-----------+
| No record of the old bank in any   | cht_regs_swap, 4      | abc pdr   | full      |
| stage and no gate list on it while | stages, 2 ports       |           |           |
| swap_pending is low                |                       |           |           |
+------------------------------------+-----------------------+-----------+-----------+
| FIFO count, order, stable stalled  | cht_fifo, depth 3     | abc pdr   | full      |
| output                             |                       |           |           |
+------------------------------------+-----------------------+-----------+-----------+
| Skid buffer order and stability    | cht_skid              | abc pdr   | full      |
+------------------------------------+-----------------------+-----------+-----------+
| A held request granted within 5    | cht_rr_arb, 5         | abc pdr   | full      |
| cycles, one-hot grant              | requesters            |           |           |
+------------------------------------+-----------------------+-----------+-----------+
| Editor tag stage                   | cht_editor_tag        | abc pdr,  | full      |
|                                    |                       | induction |           |
+------------------------------------+-----------------------+-----------+-----------+
| swap_pending clears within 6       | cht_regs_swap, 4      | abc pdr   | full      |
| cycles of the drain event, and     | stages, 2 ports       |           |           |
| within max(N + 5, M + 1) of the    |                       |           |           |
| swap when records drain within N   |                       |           |           |
| and gate lists move within M       |                       |           |           |
+------------------------------------+-----------------------+-----------+-----------+
| No banked table request while a    | cht_regs_core, small  | abc pdr   | full      |
| swap is pending, old thresholds    | build                 |           |           |
| kept, every banked request names   |                       |           |           |
| the shadow bank                    |                       |           |           |
+------------------------------------+-----------------------+-----------+-----------+
| A waiting rank-0 candidate picked  | cht_calendar_selector | abc pdr,  | full      |
| within shaper_queues + 2 enabled   | at 64 slots and 8     | induction |           |
| cycles (split into three lemmas)   | ranks                 | at k = 4  |           |
+------------------------------------+-----------------------+-----------+-----------+
| A counter read returns a value     | cht_stats_path, 2     | abc bmc3  | 22 cycles |
| between the counts at its start    | entries of 4 bits,    |           |           |
| and at done, and is done within 7  | two and three lanes   |           |           |
| cycles                             |                       |           |           |
+------------------------------------+-----------------------+-----------+-----------+
| Frames in flight of a port: counts | cht_tx_select_port, 1 | induction | full,     |
| match the order, one channel per   | port, 8 classes, 8    |           | k = 1     |
| class, held back exactly while own | places per channel    |           |           |
| frames are on the other channel    |                       |           |           |
| (7.1)                              |                       |           |           |
+------------------------------------+-----------------------+-----------+-----------+

Each proof has cover tasks, so none passes vacuously. The whole queue
manager and the transmission queue beyond 12 cycles are not proved, because
abc pdr did not finish within 10 minutes at larger sizes. The selector
bound is proved at 64 slots only, and the figure for the two builds
follows from the same round robins by reasoning. Held heads are not part of
the selector proof. The statistics path is proved only to 22 cycles, because
abc pdr did not finish, and its read window is checked in simulation by the
run-time reads of the statistics testbench rather than by SVA.

7.1 Frames in flight of transmission selection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proof runs one port of transmission selection against a reference order
per channel that the harness keeps from the accepted dequeues and the
``frame_sent`` pulses. Its sizes are those of the design, because the class
count and the 8 places per channel are fixed. The gate engine and the
shapers are cut out with free outputs, the preemptable bits are free in
every cycle, and the request register of the unit is modelled in the
harness. The environment follows the interface specification, sections 7.9,
10.2 and 13.4: ``port_allow`` is low while a channel has 8 frames in flight,
``frame_sent`` comes only for a frame in flight, and at most one dequeue is
accepted per two cycles. The harness accepts or withdraws a request in any
cycle, which includes the timing of section 10.11.

The following are proved for every reachable state. The order of each
channel holds the classes of the reference in the same order, never more
than 8, and each pulse ends the oldest frame. The count of every class
equals its entries in the order of its recorded channel, and its frames are
all on that channel. A class is offered only on its own channel, and it is
held back exactly while it has frames in flight on the other channel, so a
class moved by a swap is free in the cycle after the pulse that ends its
last frame (section 13.4). The port arbitration and the holds of the unit
are not modelled, because they only take selections away.

The same properties are bound as SVA to every port in the three
transmission selection unit testbenches. Controls with deliberate faults in
a copy of the port, among them the channel-wide wait of design review
finding P-2, are listed with the assertion that caught each in Transmission
selection proofs, section 6.

8. Gate-level simulation
------------------------

The synthesized netlist of the small build is simulated in Icarus Verilog
with the PDK's cell models, at zero delay and from unknown state, with no
initial value anywhere. It can also be simulated in Verilator, which has
two states and starts every flip-flop and RAM word at a random value.
Icarus has neither DPI nor classes, so the testbench cannot run in it. The top-level test ``gate_smoke`` is instead
recorded on the RTL and replayed on the netlist in three steps:

1. The test runs on the RTL in Verilator, and a recorder bound into
   ``cht_tm`` writes every input, both clocks and both resets included,
   with its time, once per time step in which any input changes.
2. The replay bench ``dv/gate/cht_gate_bench.v`` applies that stimulus to
   the netlist in Icarus or Verilator and writes every output of ``cht_tm`` and every
   net that the testbench probes, at each change. Clock edges are applied
   at their recorded time and every other input 100 ps later, or halfway to
   the next recorded event where that is nearer, so that no input changes
   at a clock edge.
3. The testbench runs the test again with ``cht_gate_replay`` in place of
   ``cht_tm``. It drives the recorded outputs at their recorded times
   through nonblocking assignments, so the monitors sample them exactly as
   they sample the RTL, and it fails the test if the inputs that the
   testbench drives before any rising edge of clk or pclk differ from the
   recording. The monitors, scoreboard and reference model then check the
   netlist as in any RTL test, counters and statistics included.

The test brings the block up over APB with four shaped and two unshaped
streams, a regulator and damper on one shaped stream and a meter on another,
all written to the shadow bank and made active by one swap. Classes 0 and 4
of ports 0 to 3 are made preemptable by the same swap. The test then sends
256 frames, shaped, unshaped and best-effort in turn, from two ingress ports
to all eight egress ports, which run the three edit modes. Unshaped and
best-effort frames of class 0 to ports 0 to 3 are 1,000 to 1,514 bytes long
and every other frame is at most 256 bytes, so short express frames can
interrupt the long preemptable ones. The test fails unless each of ports 0
to 3 delivers frames on both channels and at least one preemptable frame is
paused. No gate list runs, so ``hold_request`` stays low. The two ingress
ports and the few streams keep the bring-up and the statistics read at the
end short, because every cycle costs time in Icarus.

The bench checks the following values for unknown or floating bits before
every recorded event once both resets have been released, which covers
every point at which the testbench samples.

+------------------------------------------------+----------------------------------+
| Value                                          | Checked                          |
+================================================+==================================+
| desc_ready, rdreq_valid, discard_valid,        | Always                           |
| s_axis_tready, m_axis_tvalid,                  |                                  |
| s_axis_pre_tready, m_axis_pre_tvalid,          |                                  |
| hold_request, pready, pslverr, irq, local_time |                                  |
+------------------------------------------------+----------------------------------+
| Valid and ready of every probed net,           | Always                           |
| init_done, tq_nonempty                         |                                  |
+------------------------------------------------+----------------------------------+
| rdreq, discard, release entry, dequeue, head   | While the valid is high, at a    |
| check request and response                     | clk edge                         |
+------------------------------------------------+----------------------------------+
| m_axis_tdata, tkeep, tlast and tuser of a      | While the port's tvalid on that  |
| port, and the same of m_axis_pre               | channel is high, at a clk edge   |
+------------------------------------------------+----------------------------------+
| prdata, pslverr                                | In an access phase with pready   |
|                                                | high, at a pclk edge             |
+------------------------------------------------+----------------------------------+

These checks cannot fail in Verilator, which holds no unknown value, and
there the bench says so in its closing line. A Verilator run is checked by
the replay alone. Its random start (``+verilator+rand+reset+2``) stands in
for the unknown state, so a netlist that relies on a value that no reset
sets is likely to diverge from the recording.

The cells are the PDK's ``asap7sc7p5t_*`` models. The platform's RAM
models do not fit the design: their writes OR the new word into the old
one, two of the macros have only empty black boxes, and the register file
model has one port where the design uses a read and a write port.
``dv/gate/cht_gate_models.py`` therefore writes a model of every RAM macro
that the netlist instantiates. A read returns the addressed word one cycle
later and the output is unknown after any cycle without a read, and an
unknown enable, write or address corrupts the output and, for a write, the
whole array. A read of the register file word being written in the same
cycle returns the old word, as the RTL model does. With
``GATE_FLOPS=behavioral`` the script also writes behavioral models of the
flip-flop cells, which take D at the clock edge through a nonblocking
assignment, set winning over reset as in the PDK's model. They simulated a
unit netlist 2.5 times faster than the PDK's UDP models, but Icarus compiles
them in a time that grows with the square of the flip-flops on one clock.
Yosys splits the probed vector nets into one wire per bit, and
``dv/gate/cht_gate_probes.py`` joins them again for the bench.

Verilator runs no UDP and inlines every cell instance into its parent with
a variable and an assignment for each port, which does not fit the memory
of the machine for the whole netlist. By default
``dv/gate/cht_gate_cells.py`` therefore writes each combinational cell as
one assignment per output, built from the output's function in the PDK's
Liberty files, and each flip-flop as a variable and a process with the
function of the behavioral models above. Module and net names are kept.
``dv/gate/cht_gate_blocks.py`` then writes every module to a file of its
own and marks every module below ``cht_tm`` with at least 2,000 cells of
its own as a hierarchical block, which Verilator builds as a model of its
own (``--hierarchical``), once for all instances of a shared module.
Verilator finds the modules by library search (``-y``), so the process
that builds a block reads only the modules below it. With
``GATE_CELLS=stdcell`` the cells stay instances of the PDK's models, and
with ``GATE_CELLS=liberty`` Yosys reads the cell functions from the Liberty
files (``read_liberty -ignore_miss_func``), flattens the netlist and writes
it. Verilation and compilation run as separate steps, so that the
whole-netlist Verilator process has exited before the compiler starts.

The cell forms were compared on the register unit's netlist of 36,785
cells (``make -C syn synth-unit UNIT=cht_regs``), verilated and compiled
by hand with the flags of ``run_gate.sh``, as listed in the following
table. Peaks are resident memory, summed over the processes of a step
where they run at once. CPU times are user time, and the wall times are
not comparable because the machine was shared.

==========================================  =========  ======  ===================
Cells                                       Verilator  C++     Compile
==========================================  =========  ======  ===================
PDK models, flat                            743 MB     95 MB   gcc -O1 stopped
                                                               unfinished
Liberty assignments, flip-flop instances    348 MB     16 MB   gcc -O0 541 MB,
                                                               89 s
Liberty assignments, flip-flop processes    300 MB     14 MB   clang -O0 297 MB,
                                                               33 s
Same, one hierarchical block used twice     627 MB     14 MB   clang -O0, 2 jobs,
                                                               330 MB, 56 s
==========================================  =========  ======  ===================

In the last row the whole-netlist process (280 MB) stays alive while the
block is verilated (297 MB), and the block is built once for both
instances. A Yosys equivalence check of the assignment form against the
netlist read with ``read_liberty`` proved 7,837 of its 36,785 points and
disproved none before it was stopped at 20 minutes.

The targets are run from ``syn/Makefile`` and are not part of CI. They are
listed in the following table.

================================  ==============================================
Target                            Action
================================  ==============================================
``make -C syn gate``              Record, replay on the netlist in Icarus,
                                  replay into the testbench
``make -C syn gate-netlist``      The Icarus step alone, from the last
                                  recording
``make -C syn gate-verilator``    Record, replay on the netlist in Verilator,
                                  replay into the testbench
``make -C syn gate-rtl``          The same flow with the RTL in place of the
                                  netlist (built by Verilator), then replays
                                  of three traces, each with one output bit
                                  flipped, which must all fail
``GATE_NETLIST=file``             Netlist to simulate, by default
                                  ``build/syn/results/asap7/cht_tm_small/base/1_2_yosys.v``
                                  (``1_synth.v`` where the flow writes one)
``GATE_CYCLES=n``                 Stops the netlist run after n clk cycles
                                  to measure its speed, which never passes
``GATE_SEED=n``                   Seed of the test, 7 by default
``GATE_FLOPS=behavioral``         Generated flip-flop models in place of the
                                  PDK's, in Icarus
``GATE_CELLS=stdcell``            The PDK's cell models in Verilator, in
                                  place of assignments of the Liberty functions
``GATE_CELLS=liberty``            Cell functions of the Liberty files and a
                                  netlist flattened by Yosys in Verilator, in
                                  place of the kept hierarchy and its blocks
``GATE_OPT=flag``                 Compiler optimization of the Verilator
                                  model, ``-O0`` by default
``GATE_MEMORY_GB=n``              Address-space cap of each Yosys, Verilator
                                  and compiler process, 8 GB by default
================================  ==============================================

The netlist must match the RTL cycle for cycle. A netlist that behaves
differently but still legally, for example a response one cycle later,
fails the replay as a divergence of the inputs, and so does any difference
in the timing of a reset or clock-domain crossing. Zero-delay simulation
finds no timing fault, and the probed nets are found by their RTL names,
which the netlist keeps because its hierarchy is kept.

The runs on the RTL that lands are listed in the following table. The
netlist is that of ``make -C syn synth-small`` on the same RTL, with
875,084 cells and identical instances mapped once. Icarus runs that netlist
at about 1.6 clk cycles per second, so its from-X check stops at cycle 300
(``GATE_CYCLES=300``), and the replay of the whole recording runs in
Verilator only.

+-----------------------------------------------+---------------------------------+
| Run                                           | Result                          |
+===============================================+=================================+
| ``make -C syn gate-rtl`` (RTL in place of the | Passed. 66,805 clk and 13,952   |
| netlist)                                      | pclk edges matched the          |
|                                               | recording, 256 frames accepted, |
|                                               | 242 delivered, 14 dropped by    |
|                                               | the meter, 538,857 scoreboard   |
|                                               | checks and no error. The traces |
|                                               | with a flipped bit of           |
|                                               | m_axis_tdata, m_axis_pre_tdata  |
|                                               | and rdreq each failed on a      |
|                                               | scoreboard mismatch. 8 minutes  |
|                                               | on the shared machine.          |
+-----------------------------------------------+---------------------------------+
| ``make -C syn gate-verilator``                | Passed. 66,805 clk and 13,952   |
|                                               | pclk edges replayed on the      |
|                                               | netlist, 242 frames delivered,  |
|                                               | 538,857 scoreboard checks, no   |
|                                               | error and no unknown digit. 36  |
|                                               | min, 3.3 GB peak.               |
+-----------------------------------------------+---------------------------------+
| ``make -C syn gate-netlist GATE_CYCLES=300``  | No unknown value at the 674     |
|                                               | event points from reset release |
|                                               | to cycle 300. Run 4 min, 3.6 GB.|
+-----------------------------------------------+---------------------------------+

The three step tests run one port with every class unshaped and
backlogged, PCP n to class n, in transparent mode, with the hold mask shut
and a lead of 150 ns. The harness steps synchronized time with
``sync_time_valid`` low for one cycle. The test works out the window of every
frame from the list, in the synchronized time of the frame's selection, and
takes its end from the MAC model's last beat. A frame must start in a window
of its class and end before that window closes, the model must find no
frame outside a window, and no two read requests of the port may lie more
than two list cycles apart. The stimulus of each test is given in the
following table. The small build runs every interval three times longer.

==============================  ==========================================  ==========
Test                            Stimulus (large build)                      Limit
==============================  ==========================================  ==========
top_sync_step_forward           Entries 0x0F and 0xF0 of 3,000 ns from a    6,000
                                base_time 20 us ahead, frames of 800 to
                                1,500 bytes. Four steps of +18,000 ns in
                                the middle of entry 0, the first in the
                                fourth list cycle, four cycles apart
top_sync_step_backward          Entries 0xFF of 2,000 ns and 0x0F of        2,000
                                1,000 ns from a base_time five cycles
                                past, frames of 64 to 400 bytes. One step
                                of -9,000 ns after 6,000 cycles
top_sync_step_random            The list of top_sync_step_forward from a    2,000 to
                                base_time 10 us ahead, frames of 64 to      6,000
                                1,500 bytes. Eight steps forward or back
                                by up to two list cycles, two to three
                                cycles apart, drawn from the seed
==============================  ==========================================  ==========

The limit column gives PORT_BYTE_LIMIT in bytes. The results of
``make test`` (small build) and of ``make regress`` with the test's name
(large build) are given in the following table. Every frame is judged
against its window, so a late frame fails the test.

============================  =====  ======  ========  ============  ===========  =====
Test                          Build  Judged  Ended     Worst margin  Longest      Time
                                             late      at the close  silence
============================  =====  ======  ========  ============  ===========  =====
top_sync_step_forward         large  134     0         102 ns early  1,430 cyc.   14 s
top_sync_step_forward         small  103     0         207 ns early  4,312 cyc.   17 s
top_sync_step_backward        large  213     0         139 ns early  704 cyc.     7 s
top_sync_step_backward        small  129     0         364 ns early  2,872 cyc.   5 s
top_sync_step_random          large  224     0         104 ns early  1,622 cyc.   16 s
top_sync_step_random          small  165     0         155 ns early  5,952 cyc.   18 s
============================  =====  ======  ========  ============  ===========  =====

No frame started outside every window of its class. The silence limit is
5,761 cycles in the large build and 17,283 cycles in the small build for the
forward and random tests, and 2,880 and 8,641 cycles for the backward test.

9. Known issues
---------------

The limits of the checks that remain open are listed in the following
table, with the test or make target in which each is seen.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Issue
     - Reason
     - Seen in
   * - The priority check skips the selections that it cannot decide, 71 of
       958 dequeues of top_gates_small, 132 of 600 of top_swap_intake_small
       and 53 of 103 of top_sync_step_forward_small, and it is off in the
       gate-level test.
     - The guard band, a credit near 0, the bank around a swap, a head
       appended just after its queue emptied and the gate after a step are
       known to the testbench only within bounds (section 2.1). The replayed
       netlist has no transmission queue to probe.
     - top_gates_*, top_swap_intake_*, top_sync_step_*, gate_smoke
   * - The scapy tag check masks the marked flag.
     - Only the model predicts the meter's verdict, and it checks the bit in
       its match of the whole frame.
     - top_edit_mode_change_*, top_damper_tags_*, top_three_hop_*
   * - The tag delay of an unshaped frame is checked against a range, not one
       value (up to 5,909 ticks wide in top_edit_mode_change_small).
     - Its start t1 is the admission decision, which lies between the
       descriptor's acceptance and its read request.
     - top_edit_mode_change_small
   * - The model accepts, for the first head check of a head, any check time
       from local time at the descriptor's acceptance, which is looser than
       section 5.5 of the interface specification.
     - The update that makes a frame the head is not probed.
     - top_meter_hold_*
   * - top_gates does not judge the 14 frames that end just after a list start.
     - In the idle and wait states the gates take the hold mask without a guard
       band (section 10.7 of the interface specification).
     - top_gates_large
   * - The projection's fix against gaining rounding with every frame has no
       test of its own in the idle and wait states.
     - The gain is checked on a busy line only.
     - tx_select_gate_swap_stop_*
   * - top_smoke_random_init_large and top_smoke_random_init_small draw a new
       reset seed on every run, so their outcome can differ between runs.
     - This is deliberate. The seed is printed in the log and the summary line
       to reproduce a failure (section 1).
     - top_smoke_random_init_*
   * - c_damper_tag_saturated and c_damper_age_saturated are hit by
       regulator_tags only, c_calendar_release_key_wrap by calendar_wrap only
       and c_regulator_eligible_by_group by regulator_b2b only.
     - A change of those tests' stimulus can drop them, and make coverage then
       fails.
     - ``make coverage``
   * - The held-head deadline rule (section 5.5 of the interface specification)
       is checked by assertions and tests only, not proved.
     - The calendar proofs cover the selector.
     - top_meter_hold_expiry_*, top_meter_hold_deadline_*, calendar unit tests
   * - The whole queue manager is not proved, the transmission queue only to 12
       cycles, the shaper queue in full only at 2 descriptors (13 cycles at 4)
       and the calendar selector bound only at 64 slots without held heads.
     - abc pdr did not finish within 10 minutes at larger sizes (section 7).
       The selector figure of both builds follows by reasoning.
     - ``make formal``
   * - The statistics path is proved only to 22 cycles, and its read window is
       not written as concurrent SVA.
     - abc pdr did not finish. The run-time reads of the statistics testbench
       check the read window in simulation.
     - ``make formal``, stats_*
   * - The model does not time the catch-up of a gate list whose start time
       lies in the past, so a swap made before such a list has caught up is
       not judged exactly.
     - The catch-up takes one entry per fetch, and the fetch schedule is not
       modelled (section 10.7 of the interface specification).
     - Reference model, top_egress_gate_past_*
   * - top_edge_prescale places each PRESCALE write only within its APB
       transfer, so a look-ahead a few cycles off, or a write executed a few
       cycles late within the transfer, passes.
     - The cycle in which the core executes a write cannot be seen at the
       ports of the block. The time base unit tests check those cycles.
     - top_edge_prescale_*
   * - The model checks a byte limit of 0 only. A limit above 0 is not
       compared with the outstanding count at the top level.
     - The outstanding count follows the editor's byte reports, which the
       testbench does not probe.
     - Reference model, top_edge_byte_limit_zero_*
   * - The netlist replay runs in zero-delay Verilator only, and the Icarus
       from-X check covers the first 300 cycles.
     - Icarus runs the netlist at about 1.6 clk cycles per second, so its full
       run would take about 7 hours (section 8).
     - ``make -C syn gate-netlist``, ``make -C syn gate-verilator``
   * - The model checks the 2^30 ns limit of a list's base_time (section
       10.11 of the interface specification) only when a swap takes the list
       out of idle, not when a list restarts after sync_time_valid was low.
       It keeps 64 swaps after each reset, and the 65th swap after a reset
       is reported as a model error, which fails the test.
     - A restart after a step is dated from synchronized time that the
       model does not hold at that moment. The swap limit is a fixed array
       size of the model. The summary line of the scoreboard gives the most
       swaps made after one reset as ``swaps-per-reset``.
     - Reference model, model_selftest_*
   * - After a step of synchronized time the priority check takes the gate
       list of the newest bank in the phase of the model's timeline. The
       design restarts it at its base_time, so the two differ when a swap
       has made the newest list take over from a running list whose cycles
       have another phase.
     - The model does not restart its timeline at a step. No listed test
       swaps to a list of another phase before a step.
     - Reference model, top_sync_step_*
   * - The move of a class to the preemptable channel is held only to a
       loose limit, the byte limit's wire time and one largest frame after
       the bound of section 10.2.
     - The outstanding count of the preemptable channel is not probed, so
       the cycle in which the channel is offered again is not known.
     - top_preempt_channel_move_*
   * - The model keeps the last 64 express frames of each port for the pause
       rule of preemptable frames.
     - Losing an older express frame can only make the check stricter, so it
       could give a false failure but never pass a frame that breaks the
       rule.
     - Reference model
   * - The replay needs the netlist to match the RTL cycle for cycle, and the
       Icarus bench checks data only while its valid is high.
     - A legal one-cycle difference would show as a divergence of the inputs
       (section 8).
     - ``make -C syn gate-verilator``, ``make -C syn gate-netlist``
