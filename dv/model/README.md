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
| cht_model_dpi.c | DPI-C entry points |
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
| Read request | Handle waits for a fate, port and length match, the model allows admission, no later frame of the same shaper queue or unshaped transmission queue was read first, local time has reached the eligibility time of a shaped frame, a shaped frame was released first (when the release probe is used) |
| Admission | A stream with a non-zero share never holds more than its share |
| Strict priority | No frame of a port is read while a released frame of a higher class of that port has shown a head since before the earliest cycle in which the read frame can have been selected (section 10.2). The selection follows the acceptance of the previous dequeue, which follows the read request four places earlier in read-request order. Only released frames serve as witnesses, because the release probe gives their append cycle. |
| Release probe | Local time has reached the key, and the key is the eligibility time of the oldest waiting frame of that shaper queue |
| MAC frame | Frames of a port leave in read-request order, and every byte, the length and the abort flag equal the model's edit (section 11) of the bytes the packet buffer sent. The tag of a shaped frame gives t1 = t2 - delay equal to its eligibility time. The tag of an unshaped frame gives a t1 between its descriptor and its read request. |
| APB read (optional) | Identification, configuration, shadow-bank and table-window registers equal the model, and the drop and frame-error counters lie between the events certainly and possibly counted by then |
| End of test | Every descriptor ended in exactly one read request or one discard, and every read frame reached the MAC |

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
after a descriptor's result may or may not apply to that descriptor, and the
same holds for the edit mode of a frame on its way through the editor.

The shared pool size follows a change of a minimum within 50 cycles (34 in
the small build), so an admission in that time is judged against both the
old and the new size.

The questions behind these rules are kept in SPEC_QUESTIONS.md.

## 4 Self-test

The self-test (test/tb_model_selftest.sv) drives the model through DPI with
examples worked out by hand from the figures of the specification: the
CRC-32 check value, the filter order and reset maps, every editor mode
including padding, saturation and error FCS, the share and buffer admission
limits (for example 8 + 32 + 57 admissions of one class with an alpha of -8
in the large build), the free timing of section 7.5, the delay of the
shared pool size, queue order, release keys, strict priority and register
read-back. Each example that carries a planted fault must
be reported by the model. It is registered as `model_selftest_large` and
`model_selftest_small` in dv/tests.list and runs with
`python3 scripts/run_tests.py 'model_selftest*'`.

## 5 Profile meter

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

A record of a hold-mode meter is checked when its release is seen on the
release probe, with the release key as the check time and the active
bank's configuration. The verdict there must not be drop, and the key must
be the frame's eligibility time or the start of a granule. The checks that
held the head are not seen at the ports, and they cannot change a later
count for a stream alone in its shaper queue. Head checks of different
queues on one meter are applied in release order, which the specification
allows only within the look-ahead. A discard with reason head expiry is
allowed wherever admission is, and its timing is checked by the test. The
frames that such a head held are not returned to the admission counters,
so admissions near a threshold after an expiry are judged more loosely.

The self-test test/tb_model_meter_selftest.sv works four programs through
by hand (a sliding window of frames, a jumping window with a sliding cap,
the running sum across 2^44, and a restart with a reversed, a disabled and
a verdict-3 window), then checks 8 random programs of 4,000 frames against
a brute-force recount. It is registered as `model_meter_selftest_large` and
`model_meter_selftest_small`.

