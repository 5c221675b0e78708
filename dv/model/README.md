# Chamois-TM reference model

## 1 Design

The reference model is a transaction-level C model of the block, written
from doc/interface.rst alone. The top-level scoreboard (dv/tb/cht_scoreboard.sv)
hands it every transaction that the testbench sees at the ports of cht_tm,
and the model checks each one as it arrives. Expected values come only from
the model, never from the design.

The model keeps the register map and the two banks of the stream table as a
history of versions, one per APB write, so that a descriptor can be judged
against the configuration that was in force when it passed the filter. For
every descriptor it derives the filter verdict, the route (shaper queue or
transmission queue and traffic class), the buffer admission, the eligibility
time and the frame that the editor must send.

The files are listed in the following table.

| File | Contents |
|---|---|
| cht_model.h | Interface of the model and its pure functions |
| cht_model_int.h | Register, table and filter types shared by the sources |
| cht_model_config.c | Register map, stream table, stream filter |
| cht_model.c | Descriptor fates, admission, queue order, release and frame checks |
| cht_model_edit.c | Egress editor and CRC-32 (zlib) |
| cht_model_regulator.c | Token-bucket regulators, group eligibility times, dampers, expiry of stored times, regulator and damper tables |
| cht_model_dpi.c | DPI-C entry points |
| cht_model_select.c | Shaper, round-robin and gate algorithms, shaper and gate tables by bank, gate engine timeline, hold levels, channels by bank, gate windows of preemptable frames, start time and projection, DPI-C entry points of this part |
| cht_model_stats.c | Expected statistics table entries |
| cht_model_time_base.c | Prescaler check of local time sampled in every cycle |
| cht_model_select.h, cht_model_select_int.h | Interface and state of the two files above |
| model.f | Verilator file list of the C sources and the zlib link flag |
| test/ | Self-test against hand-worked examples |

## 2 Checks

The scoreboard makes the checks listed in the following table on every
test. A mismatch prints `TEST FAILED scoreboard` and stops the simulation,
unless the plusarg `+sb_keep_going` is given, in which case every mismatch is
printed and the test fails at `final_check`.

| Event | Check |
|---|---|
| Descriptor | No other descriptor with the same handle is still waiting for its fate |
| Discard | Handle waits for a fate, stream fields match the descriptor, reason is one the model allows (filter order of section 4.2, admission rules of section 7.5) |
| Read request | Handle waits for a fate, port and length match, the port's byte limit was not 0 throughout the cycles in which the frame can have been selected (section 10.2), the model allows admission, no later frame of the same shaper queue or unshaped transmission queue was read first, local time has reached the eligibility time of a shaped frame, a shaped frame was released first (when the release probe is used) |
| Admission | A stream with a non-zero share never holds more than its share |
| Strict priority | No frame of a port is read while a released frame of a higher class of that port has shown a head since before the earliest cycle in which the read frame can have been selected (section 10.2). The selection follows the acceptance of the previous dequeue, which follows the read request four places earlier in read-request order. Only released frames serve as witnesses, because the release probe gives their append cycle. |
| Release probe | Local time has reached the key, and the key is the eligibility time of the oldest waiting frame of that shaper queue, or for a held frame the slot key of its passing head check, which lies before its deadline |
| Head check probe | The head is the oldest waiting held frame of the queue, with its meter and length. The check is dated before the deadline, at the slot key or at a local time later than the key between 2 cycles after the answer that set the key (the descriptor, for the first check) and the cycle before the request was first presented. The answer equals the model's meter at that time (section 5.5). |
| Head expiry | No head check of the frame is unanswered. When its key lies before its deadline or it has passed, local time has reached the deadline, otherwise local time is no more than one look-ahead before it |
| MAC frame | Frames of a port leave in read-request order, and every byte, the length and the abort flag equal the model's edit (section 11) of the bytes the packet buffer sent. The tag of a shaped frame gives t1 = t2 - delay equal to its eligibility time. The tag of an unshaped frame gives a t1 between its descriptor and its read request. |
| APB read (optional) | Identification, configuration, shadow-bank and table-window registers equal the model, and the drop and frame-error counters lie between the events certainly and possibly counted by then |
| End of test | Every descriptor ended in exactly one read request or one discard, and every read frame reached the MAC |
| Gate (every MAC frame) | The frame lies, from its first to its last beat in synchronized time, inside an open window of its class in the gate timeline of its port (section 4) |
| Swap that takes a port's gate engine out of idle | The base_time of the list that starts lies less than 2^30 ns before the earliest time at which the swap can have been executed (section 10.11 of the specification). A report names the port, the base and that time, and is an error of the testbench, not of the design. |
| Local time (when a test samples it) | Every step of local time is a tick that the prescaler rule of sections 2.2 and 2.3 schedules, with each PRESCALE write taking effect in one cycle of its APB transfer (see 6 Time base below) |
| Statistics (end of test) | Every entry of TBL_STAT_ADMIT, TBL_STAT_SQ and TBL_STAT_TQ that the traffic touched, and index 0 and the last index of each, reads through the table window exactly what the model counted |

## 3 Outcomes left free by the specification

Where the specification leaves timing free, the model accepts every outcome
that the specification allows and no other. Three cases matter.

An admission depends on which earlier frames have been freed. Frees follow
the read requests, and the model bounds the decision cycle of each enqueue
from the descriptor handshake (at least 4 cycles earlier), its own refusal
or read request, those of later descriptors, and local time. Near a share or
buffer threshold both outcomes can then be allowed. The summary line that
`final_check` prints counts such descriptors as `two-outcome`, the
descriptors judged against more than one configuration version as
`config-window`, and the reads made while a released frame of a higher class
of the same port was waiting as `priority-contested` (each of them passed the
strict-priority check only because the waiting frame may not yet have been
visible).

An APB write is reported when it completes, a few cycles after the core has
applied it. A write that completed within 64 cycles (`+sb_apb_window=N`)
after a descriptor's result may or may not apply to that descriptor.

The edit mode of a frame is fixed at its selection (sections 10.2 and 11.3),
which the testbench cannot observe. The model keeps the PORT_EDIT_MODE writes
of each port in write order and allows a frame every write that can have been
in force between its descriptor handshake and two cycles before its read
request. A write counts as certainly in force 2 cycles after its reported
completion and as possibly in force from the APB window before it. Among the
allowed writes the lowest one at or above that of the port's previous frame
that reproduces the frame is taken, so the modes of a port never go back in
write order. A tagged frame whose stored tag already holds the flags and the
delay that an insert would write leaves with the same bytes in transparent
mode. An insert whose tag gives a t1 the frame cannot have (its release key
when shaped, a time between its descriptor and its read request otherwise)
therefore gives way to a later allowed write that reproduces the frame, and
the tag is reported only when no such write exists. The test prints, per
write, the frames whose window held more than one mode. The EtherType is
still taken from the versions between the read request and the APB window
after the last beat.

The following table lists deliberate test bugs that were applied to a copy
of the model, never to this one, to see whether the edit mode tests catch a
frame edited in a mode that was not in force. The tests are
top_edit_mode_change_small (seed 812) and top_edit_mode_change_short_small
(seed 814, frames of 64 to 128 bytes).

| Deliberate model bug                                   | top_edit_mode_change_small | top_edit_mode_change_short_small |
|--------------------------------------------------------|----------------------------|----------------------------------|
| Every write recorded as the next mode in the rotation  | Fails                      | Not run                          |
| Writes placed 3,000 cycles after their completion      | Fails                      | Not run                          |
| Writes placed 3,000 cycles before their completion     | Fails                      | Not run                          |
| Writes placed 300 cycles after their completion        | Fails                      | Not run                          |
| Writes placed 80 cycles after their completion         | Fails                      | Not run                          |
| Writes placed 80 cycles before their completion        | Fails                      | Not run                          |
| Floor moved to the newest allowed write after a frame  | Passes                     | Fails                            |

The last row shows that the write order per port needs short frames to be
exercised. With long frames a frame rarely sees two writes in its window, so
a model that is too strict about the order goes unnoticed there.

The testbench tells the model when a COMMAND write with SWAP set starts its
setup phase and when it completes. A descriptor taken in between can have
either bank, and the model predicts its route, meter verdict, eligibility
time, admission and tag from the bank that its own filter verdict shows. A
filter reason shows the bank that gives it, and a read or a later discard
shows the bank that passes it. The verdicts switch once in intake order, so a
descriptor after one that showed the new bank has the new bank, and one
before a descriptor that showed the old bank has the old bank. A descriptor
whose bank is still open when a later event needs its fate, and which only
one bank passes, is taken as passing in that bank once it is 24 cycles old,
and a filter discard of it that comes afterwards is reported. One that both
banks pass with different fates, and whose bank no verdict shows, is
reported as a mismatch, because its fate cannot be predicted. A descriptor
taken before the setup phase has the old bank. A swap write that the model
is not told of is placed at its completion, so a descriptor taken while it
is in flight is given the old bank, and a test that swaps in this way under
traffic holds descriptor intake during the write, as top_swap_traffic and
top_swap_rates do. When such a descriptor is read although the old bank
discards it, it takes the first unshaped route that passes within the APB
window, which its statistics then follow, and its order in the transmission
queue is not checked. The summary line counts the descriptors taken during a
swap write as `swap-write`, with how many of them showed their bank by their
own verdict, took it from intake order, were taken as passing, or had the
same fate in both banks.

The following table lists a deliberate test bug that was applied to a copy
of the model, never to this one, to see whether top_swap_intake catches a
fate predicted from the wrong bank.

| Deliberate model bug | top_swap_intake_small (seed 742) |
|---|---|
| Regulator and damper tables of a descriptor taken during a swap write read from the other bank | Fails, a release key matches no waiting frame |

The shared pool size follows a change of a minimum within 50 cycles (34 in
the small build), so an admission in that time is judged against both the
old and the new size.

The order and timing facts behind these rules are stated in sections 4.4,
7.5 and 7.11 of the specification.

Shaped frames pass the regulator stage in acceptance order, and the model
works out the eligibility time of each one from the frames ahead of it. A
frame that its meter drops never reaches the regulator, but a meter discard
can be seen after a later frame of the stream has already been read. When
the model needs an eligibility time while the meter verdict of an earlier
frame is still open, it takes that frame as passed, and a meter discard of
it that arrives afterwards is reported as a mismatch. The regulator and
damper tables are read at the configuration in force when the descriptor
was taken, so a table write under traffic is not judged. Stored times that
have expired, or that were written before the last time load or core reset,
read as now - 2^30 at the frame's acceptance, which gives the same outcome
as the sweep of the specification. Every frame taken before a time load is
passed through the regulators when the load is seen, because a load is
accepted only while the block is idle, so such a frame always reads the
stored times of the old time base.

## 4 Selection, statistics and the swap

The model keeps TBL_SHAPER and TBL_GATE of both banks from the table writes
it sees, and freezes the contents of a bank when a swap makes it active. The
testbench reports synchronized time every cycle, so an APB write reported in
cycle c is placed in synchronized time. Because the write was executed up to
the APB window before c, every swap is known only within that window.

The gate engine of each port is rebuilt from the swap history for each
check. An idle or waiting engine takes the new bank at the swap. A running
list changes bank at the end of the first cycle whose last entry began after
the swap (section 10.7). A list whose base_time has already passed when the
engine leaves idle runs from that time on, in cycles that start at
base_time + k x cycle_time. The engine steps through the entries already
past and admits no frame against a past end time, which only removes
windows, so the model checks such a list against the windows of that phase
alone. The timeline is built once with every swap at its
earliest time and once at its latest, and a frame passes when either allows
it. Every frame at the MAC is checked from the synchronized time of its first
beat to that of its last beat against the window of its class. A frame that
ends within `lead + (192 + 3,100) * ns_per_byte` after a change from the hold
mask to a running list is counted as exempt, because the hold mask has no
guard band and such a frame may have been selected before the list started.

The strict-priority check of the top-level testbench (test plan, section
2.1) reads from this part the shaper and port timing entries of the bank
that each swap made active, and the gate verdict of one class in one
selection. The verdict takes the synchronized time of the gate view within a
slack, a bound of G(p) and the range of the head's wire length. It is 1 when
the hold mask admits the class, 2 when a running list admits it with a
budget that covers the head for every start time up to the bound, 0 when the
entry's mask shuts the class or even the largest budget is short of the
head, and -1 when the two timelines differ, the window meets a change of
segment or entry, a list with a past start time may still be catching up,
or the budget lies between its bounds.

The expected shares follow section 10.5 and 10.6. A CBS class that stays
backlogged sends I * T wire bytes within hi_credit plus one wire length, and
the DRR classes share what the strict and CBS classes leave in proportion to
their quanta. The self-test checks these rules on a frame-by-frame run of one
port, written from the same sections.

Statistics are predicted from the fates that the ports show, as section 12.1
counts them. A read frame was admitted, dequeued and, when shaped, enqueued
and released. A discard of a stream below CFG.streams counts as a dropped
frame whatever its reason, and a head expiry also counts as an admission. A
frame counts as marked when its meter marked it at enqueue, because the
admission event carries the enqueue record's flag and a mark from a later head
check does not reach it. A late tag is counted when the damper of section 6.2
reports one for a frame that reaches the regulator stage. Hold re-checks are
the head checks answered with hold, counted from the probe. The expected entries are exact only after the traffic has
drained. A table write loads the counters, which is exact only when no event
of that entry is in flight.

The following rules are not modelled: the time a list whose start time lies
in the past takes to catch up, so a swap made before it has caught up is
placed as if every past entry had been entered at its own time, entries
shorter than the fetch time (section 10.7), and a second swap before the
first has cleared (the register file refuses it).

A list must leave idle less than 2^30 ns after its base_time, because the
design compares list times on their low 32 bits once the list runs and the
model keeps them in 64 bits. A test that breaks this rule sees only frames
judged outside their windows, so the model checks it on its own. Every swap
is checked when it is reported, against the time at which the timeline with
every swap at its earliest time leaves idle. That time is the swap's own, or
the end of the last cycle of a list that an earlier swap disabled and that
was still running at the swap. A report is therefore certain, and a base
that lies within the APB window of the limit (137 ns at 480 MHz) passes. A
swap that changes the bank of a running list does not use base_time and is
not checked. A list that starts again after a cycle with `sync_time_valid`
low also leaves idle, at the first synchronized time after the step, and
that start is not checked. The swap history holds 64 swaps after each reset.
The 65th swap after a reset cannot be placed in the timeline, so it is
reported as a model error, which fails the test. The summary line gives the
most swaps made after one reset as `swaps-per-reset`. A swap is
dated from synchronized time extrapolated over up to 1,000 cycles, so one
made within 1,000 cycles after a step of synchronized time is dated from
the time before the step.

The following table lists deliberate test bugs that were applied to a copy
of the model or the testbench, never to this one, to see whether the start
rule check, the swap limit and their self-test examples catch them.

| Deliberate test bug | Copy of | Result |
|---|---|---|
| A base exactly 2^30 ns before the swap passes | Model | model_selftest_small fails, the example at the limit is not reported |
| The swap is dated at its latest execution | Model | model_selftest_small fails, the base 2^30 ns before the later time is reported |
| The list base of the reset tests is taken before synchronized time runs | Testbench | top_preempt_core_reset_small fails at the bring-up swap, 17,592,186,019,222 ns after a base of 60,000 ns |
| The swap past the history is not reported | Model | model_selftest_small fails, the 65th swap after a reset is not reported |
| The history holds 63 swaps after a reset | Model | model_selftest_small fails, the 64th swap after a reset is reported and the history holds 64 entries in place of 65 |
| The core reset does not clear the history | Model | model_selftest_small fails, the history is not cleared and the 64 swaps after the core reset are reported |

## 5 Frame preemption

Every port has an express channel (0) and a preemptable channel (1), each
with its own read requests, frame streams and editor (section 13 of the
specification). The model keeps the preemptable bit of every TBL_SHAPER
entry and the hold bit of every TBL_GATE list entry in the bank contents
that each swap freezes, and PORT_HOLDOVER in the register versions. Reads
of PORT_HOLDOVER are checked against the register versions, with the reset
values 1,234 ns in the large build and 4,935 ns in the small build. A read
of HOLD_STATUS is checked against the `hold_request` levels that the test
reported in the APB window before its completion, and is not checked when
the test reports none. The error counters take the events of both editors
of a port, so two events in one cycle add 2.

### 5.1 Checks

The checks added for the two channels are listed in the following table.
With every class express and no hold bit set they all pass trivially and
the checks of section 2 behave as before.

| Event | Check |
|---|---|
| Read request | The channel is allowed by the preemptable bit of the frame's class in a bank that can have been active in the cycles in which the frame can have been selected (section 10.2, from `select_first` to 4 cycles before the read request) |
| MAC frame | Frames of one channel of a port leave in that channel's read-request order, with bytes, length, abort flag, tag and FCS as in section 2. A frame of a class starts after the last beat of every frame of that class read earlier on the other channel, and no frame of a class reaches the MAC while an earlier frame of that class has not. |
| Gate, express frame | As in section 4, from the first to the last beat |
| Gate, preemptable frame | The rule of 5.3 |
| hold_request (every cycle the test reports) | The level in cycle c equals the hold bit of the gate list entry that the timeline gives at the synchronized time of cycle c - 7 (section 13.5), except where 5.2 leaves it free |
| HOLD_STATUS read | Every bit equals a level that its port showed in the APB window before the completion |
| Strict priority | Only higher classes of the read frame's own channel, in every bank that can have been active, serve as witnesses, because each channel chooses among its own classes and the express channel goes first |
| Edit mode | The write order of PORT_EDIT_MODE is kept per channel, because frames of the two channels reach the MAC in another order than their selections |

### 5.2 Outcomes left free

The outcomes that section 13 leaves free, or that the testbench cannot
place exactly, are listed in the following table. Each is accepted in full
and nothing outside it.

| Outcome | Accepted |
|---|---|
| Channel of a read whose selection window meets a swap window (the APB window before the swap write's reported completion, plus one cycle) | Either channel, counted as reads open to either channel |
| `hold_request` of cycle c when `sync_time_valid` differs between cycles c - 7 and c - 6 | The level of either cycle, because the specification gives the latency of `sync_time` but not that of its valid bit |
| `hold_request` near a swap | Either level where the timeline with every swap at its earliest time and the one with every swap at its latest time differ |
| `hold_request` at the start of a list | Either level until one fetch of the list RAM (2P + 6 cycles, with a quarter added and 16 ns) after the engine took its bank, and, for a start time in the past, until one fetch per entry already past and one more |
| `hold_request` after a cycle with `sync_time_valid` low | 0 while both views of the cycle have the valid bit low, then either level while the engine can still be stepping through the entries since the base time ((entries + 2) x (2P + 6) + 16 cycles) |
| Level of a cycle that the model has not yet judged | `cht_dpi_hold_expect` returns -2 until the views of the cycle are in the history of the last 4,096 cycles; a level is judged 8 cycles plus the APB window after its cycle, when every swap that can have been executed by then has been reported |

A level is judged against the swaps reported by then, each placed at the
cycle given with its write. A swap reported late, or with an earlier cycle
than the one in which it completed, is therefore not taken into account for
the levels already judged, and a list whose start time has passed at the
real swap is judged as if it had started on time, which leaves no level
free while it catches up. The scoreboard gives each APB write a cycle
estimated from the last event that it noted, and before the first
descriptor of a test that estimate is cycle 0, so the bring-up swap of
top_preempt_smoke_hold_large is placed at cycle 0 although it completes
after the start time of its list. The 4 cycles of hold that the list shows
while it catches up are then reported, and the test is listed as a known
issue.

### 5.3 Gate windows of preemptable frames

A preemptable frame is checked by its class's windows, as an express frame
is, but the MAC pauses it while express frames pass and while the port is
held. Section 13.4 gives it a start time A at or after Ga(p), which counts
every frame dequeued on the port before it, and the gate check admits it
only when A + N lies at or before the close of its window. After the
selection the frame is delayed only by express frames dequeued after it and
by holds, so its last byte lies at or before the close plus the time its
channel was paused after the selection. The model therefore requires the
following, with times in synchronized nanoseconds.

* An open window [o, close) of the frame's class must exist with o at or
  before the frame's first beat, such that the last beat less the time
  paused from the later of o and the earliest selection to the last beat
  lies at or before close.
* The earliest selection is the synchronized time of the frame's
  `select_first` cycle less 1,000 ns.
* Paused time is the union of three kinds of interval: every express frame
  of the port from 20 bytes before its first beat to 44 bytes after its last
  beat, every hold level 1 or either of both gate timelines until 10 cycles
  and 8 byte times after its end, and every cycle in which the test reported
  `hold_request` high.

A window of the class that is still open after the last beat passes the
frame whatever its pauses, so a list that keeps the class open in every
entry passes every frame of it. The check walks at most 65,536 entries of
the timeline from the earliest selection, and a frame that it cannot judge
within them is reported as a failure of the check, never passed.

Counting a pause before the selection, or a hold during which the MAC was
still finishing a fragment, can only make the check looser, never fail a
frame that the specification allows. The check cannot tell a frame that the
MAC sent during a hold from one it paused, so it trusts the testbench's MAC
to hold. A frame within the exempt time after a change from the hold mask
to a running list is exempt, as an express frame is (section 4).

The start time of section 13.4 and the budget of section 10.7.1 are also
available as pure functions, so that a test can compute the latest end
time that the guard band allows for an express frame checked while a
preemptable frame is on the wire (P-3). The projection step gives one
cycle of Xa(p) or Xe(p), with the advance by s while held (P-5). The checks
of the gate windows test both rules on the wire, because an express frame
that starts before the preemptable frame can finish, or a preemptable
frame selected while the held bytes are still owed, ends after its close.

### 5.4 Calls

The testbench reports both channels of every port through the calls in the
following table. The calls without a channel are kept and act on channel 0,
so a testbench that never sets a preemptable bit needs no change.

| DPI-C import | Use |
|---|---|
| `void cht_dpi_read_request_channel(chandle model, int unsigned port, int unsigned channel, int unsigned handle, int unsigned length, longint unsigned cycle, int unsigned now)` | Read request with `rdreq.channel` |
| `void cht_dpi_mac_frame_channel(chandle model, int unsigned port, int unsigned channel, input byte unsigned bytes[], int unsigned length, bit aborted, int unsigned t2, longint unsigned first_cycle, longint unsigned cycle)` | Frame at the MAC on one channel, with the cycles of its first and last beat |
| `int cht_dpi_gate_frame_channel(chandle model, int unsigned port, int unsigned channel, longint unsigned first, longint unsigned last)` | Gate check of the same frame, first and last beat in synchronized time, after the call above (0 passed, 1 failed with `cht_dpi_gate_text()`, -1 exempt) |
| `void cht_dpi_sync(chandle model, longint unsigned cycle, longint unsigned sync_time, bit valid)` | `sync_time` and `sync_time_valid` of every cycle, in place of `cht_dpi_select_clock` |
| `void cht_dpi_hold_seen(chandle model, longint unsigned cycle, int unsigned levels)` | `hold_request` of a cycle, bit p for port p, after `cht_dpi_sync` of that cycle |
| `int cht_dpi_hold_expect(chandle model, int unsigned port, longint unsigned cycle)` | Level the gate list gives: 0, 1, -1 either, -2 not known (too recent or too old) |
| `longint unsigned cht_dpi_hold_count(chandle model, int unsigned which)` | Cycles judged, left free, seen high, and mismatches (0 to 3) |
| `longint unsigned cht_dpi_channel_count(chandle model, int unsigned which)` | Reads on channel 0, reads on channel 1, reads whose class could have had either channel, preemptable frames that passed the gate check (0 to 3) |
| `int unsigned cht_dpi_class_channels(chandle model, int unsigned port, int unsigned traffic_class, longint unsigned first, longint unsigned last)` | Channels a selection of the class from cycle first to last can take, bit 0 express and bit 1 preemptable |
| `int unsigned cht_dpi_start_time(int unsigned channel, int unsigned s, int unsigned lead, int unsigned holdover, int unsigned g_express, int unsigned g_all)` | Start time A of section 13.4 |
| `int unsigned cht_dpi_gate_budget(int unsigned start, int unsigned close, int unsigned bytes_per_ns)` | Budget of section 10.7.1 in bytes |
| `longint unsigned cht_dpi_projected_end(int unsigned start, int unsigned wire_bytes, int unsigned ns_per_byte)` | A + N with 16 fraction bits |
| `longint unsigned cht_dpi_projection_step(longint unsigned x, int unsigned s_before, int unsigned s, bit held, bit update, int unsigned start, longint unsigned duration)` | One cycle of a projection with 16 fraction bits (sections 10.4 and 13.4) |

## 6 Self-test

The self-test (test/tb_model_selftest.sv) drives the model through DPI with
examples worked out by hand from the figures of the specification: the
CRC-32 check value, the filter order and reset maps, every editor mode
including padding, saturation and error FCS, the share and buffer admission
limits (for example 8 + 32 + 57 admissions of one class with an alpha of -8
in the large build), the free timing of section 7.5, the delay of the
shared pool size, queue order, release keys, strict priority and register
read-back. The regulator examples round durations up to whole ticks, pass
two 500-byte frames through a full 1,000-byte bucket and hold the third for
its length, discard a fourth beyond its residence time without touching the
bucket, give damper times for tags of 0, delta - 1, delta, 2^31 + 1 and all
ones, test the nonconforming rule at t7 + 2 and t7 + 3, and find a full
bucket after a time load, CBS credits and shares, DRR rounds, gate windows, the bank change
of a running list after a swap, the phase of a list whose start time has
passed at the swap, and statistics entries. Five examples of the start rule
of a list swap a list in at 2,000,002,500 ns (at the earliest 164 ns
before): a base 2^30 - 1 ns and one 2^30 ns before the later time pass, a
base 2^30 ns before the earlier time and a base of 0 with the swap at 2^44
ns are reported (the first with its exact text), and a swap to a bank with a
base of 0 under a running list passes. A run of 64 swaps before and 64
after a core reset passes, and a 65th swap after a reset is reported with
its exact text. The preemption examples send a frame on each channel, with the express frame passing the preemptable one, read a
preemptable class on the express
channel and send a preemptable frame on the express stream (both
reported), allow either channel only within a swap window, move a class to
the preemptable channel and start its frame one cycle before the last
frame on the old channel ends (reported), read PORT_HOLDOVER after reset
and a write, follow `hold_request` through two hold entries and a cycle
with the valid bit low (a level two cycles late, a level one cycle early
and a wrong HOLD_STATUS are reported), follow it through the list of the
smoke test with holds (7,000 ns open, 3,000 ns held) in the large build
with no cycle left free (a level one cycle early and a list whose first
hold is missed are reported), pass a preemptable frame paused by an
express frame and a hold and report it without the express frame, pass
preemptable frames under the hold mask and inside a list that opens their
class in every entry (small build) and report one that runs 500 ns past
the close of its window, and work the P-3 case of the
design review (10 Gb/s, partner without preemption, holdover 1,234 ns, a
1,518-byte preemptable frame from 18,760 ns, a 1,020-wire-byte express
frame checked at 18,900 ns against a close at 20,000 ns is refused) and
the P-5 case (a 1,518-byte preemptable frame dequeued during a hold is
still counted at the release). Each example that carries a planted fault
must be reported by the model. It is registered as `model_selftest_large` and
`model_selftest_small` in dv/tests.list and runs with
`python3 scripts/run_tests.py 'model_selftest*'`.

## 7 Profile meter

The meter of section 5 of the specification is kept in cht_model_meter.c.
Each meter has a ring of 32 sums, the running sum, the last granule and the
exponent it was written with, and every check brings the ring current and
moves the last granule as the specification states. Granule numbers are
kept unwrapped, from local time unwrapped over the descriptors seen, so the
model gives the counts that a meter without any aliasing would give. The
sweeper changes no count and is not modelled. A time load restarts every
meter.

Enqueue checks are evaluated in acceptance order with t5 as the check time,
using the meter configuration (TBL_METER_CFG writes) and the stream entry
in force when the descriptor was accepted. A drop must be discarded with
reason meter, and a mark sets the marked flag, which the model checks in
the delay tag and in buffer admission (rule 5 of section 7.5).

A record of a hold-mode meter is checked through the head checks that the
testbench probes between the calendar and the meter engine. The check time
seen on the probe is taken as it is, once the model has found it allowed by
section 5.5: the slot key, or a local time later than the key within the
cycles that the section gives, and before the deadline. The model replays
the meter at that time with the active bank's configuration and compares
the answer. The first key of a head is its eligibility time, and each hold
answer gives the next one. The release key must be the slot key of the
passing check. The update that makes a frame the head is not probed, so the
first check of a head is bounded below by local time at its descriptor, not
by the update. Head checks of different queues on one meter are applied in
probe order, which is their issue order only within the look-ahead. A
discard with reason head expiry is judged by the rule of section 5.5: after
a pass, or with a key before the deadline, local time must have reached the
deadline, and otherwise the key must have, which allows a discard up to one
look-ahead before it. The frames that such a head held are not returned to
the admission counters, so admissions near a threshold after an expiry are
judged more loosely.

The self-test test/tb_model_meter_selftest.sv works four programs through
by hand (a sliding window of frames, a jumping window with a sliding cap,
the running sum across 2^44, and a restart with a reversed, a disabled and
a verdict-3 window), then checks 8 random programs of 4,000 frames against
a brute-force recount. It is registered as `model_meter_selftest_large` and
`model_meter_selftest_small`.

## 8 Time base

A test that samples local time in every cycle hands each sample to the
model, and the model checks the samples against the prescaler of section 2.2
of the specification. A step of local time in cycle c is a tick scheduled in
cycle c - 66 (2 + L with L = 64), and no step means that no tick was
scheduled then. The phase of the prescaler is unknown when the check starts,
so the model keeps every state that the samples so far allow, each a count g
and the number of PRESCALE writes already in force. A write that the test
reports with the first and last cycle of its APB transfer takes effect in
one cycle of that window, and a state that has not taken it by the last
cycle is dropped. A sample that no state allows, a step of local time other
than 0 or 1, or samples that end before the last window is judged are
reported. The check judges each cycle 256 cycles after its sample, so a
write reported at the end of its transfer is known in time. At the end the
model gives, for each write, the cycles in which the remaining states took
it, which shows how tightly local time placed the change. A time load is
not allowed while the check runs. The window is the whole transfer because
the cycle in which the core executes the write cannot be seen at the ports,
so a look-ahead L that is off by a few cycles cannot be told apart from a
later execution. The time base unit tests check those cycles exactly.

The self-test works one example by hand: PRESCALE 1 from reset, 4 taking
effect in cycle 210 and 2 in cycle 404, where the count has reached 2 and a
tick is scheduled at once. Both writes are placed in exactly those cycles,
and a window that starts one cycle late, a tick one cycle early, samples
that end too soon and a step of 2 are each reported. Four examples of the
byte-limit check read a frame of a port whose limit was 0, with a raise
written before, after or around the frame's selection window.
