Microarchitecture
=================

1. Organization
---------------

The block is divided into units, one directory of ``rtl/`` each, that meet
only through the structs of ``cht_pkg``. The top ``cht_tm`` connects them as
shown below.

::

   desc --> stream filter --> queue manager --(empty queue)--> calendar
                 |             |    ^   shaper queues            |  ^
                 |             |    |                   pop     |  | update
                 |             |    +-------------------<-------+  |
                 |             |    +--------------------->--------+
                 |             |                                  |
                 |             |          release (t1 = key)      |
                 |             | <--------------------------------+
                 |             |
                 |             +--> transmission queues --> transmission selection
                 |             |                                  |  dequeue
                 v             v                                  v
              discard mux --> discard          read request, job --> editor x 2P --> MAC

Every large memory is single-port and takes exactly two accesses in each
two-cycle slot. The owner of each access is fixed per memory, as listed in
the following table (sizes of the large build).

=========================  =======  ====  ===========================================
Memory                     Entries  Type  Accesses per slot
=========================  =======  ====  ===========================================
Descriptor                 16,384   1RW   Enqueue write, dequeue read
Free list                  16,384   1RW   Allocate read, free write
Shaper link                16,384   1RW   Enqueue write, pop read
Released link              16,384   1RW   Release append write, dequeue read
Unshaped link              16,384   1RW   Unshaped append write, dequeue read
Shaper tail                1,024    1R1W  Enqueue and pop read, one write
Stream occupancy           4,096    1R1W  Admission and free, one combined update
Stream table, two banks    4,096    1RW   Pipeline read, table access
Calendar head records      1,024    1R1W  Pop read, update write
Bucket empty time          4,096    1RW   Frame or sweep read, write-back
Group eligibility time     1,024    1RW   Frame or sweep read, write-back
Regulator, two banks       4,096    1RW   Pipeline read, table access
Meter configuration x 6    1,024    1RW   Operation read, table access
Meter state x 2            512      1RW   Operation read, write-back
Meter ring x 2             512      1R1W  Operation read, masked write-back
=========================  =======  ====  ===========================================

2. Departures from the plan
---------------------------

2.1 Calendar without a heap
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The plan placed the shaper-queue heads in a pipelined binary min-heap with
one operation per cycle. A pop moves the smaller child of the root up and
must refill that child's place from the level below. The next pop compares
the root's children in the following cycle, so it needs the refill result in
the same cycle in which it is computed. Flip-flop levels can therefore take
one operation every two cycles, and register-file levels, which add a read
stage, one every three cycles (160 M operations per second). Line rate needs
up to 238 M releases per second.

The calendar instead keeps one slot per shaper queue, because a queue has at
most one head. Keys are held in flip-flops and compared with the look-ahead
time by a scanner, 128 keys per cycle in the large build, so every key is
visited every eight cycles. A pipelined selector picks one due head per
cycle, and heads wait in the staging set until their key is reached. The
release guarantees of the plan are kept. The cost is 32,768 key flip-flops
and 128 comparators in the large build.

The plan's look-ahead of 16 cycles left almost nothing after the scan, the
pick and the pop, so a head that met a few others entered its empty
transmission queue up to 10 cycles late in the release flood and 38 cycles
late with coincident keys. The look-ahead is now 64 cycles and the staging
set holds 32 heads, which leaves time to pop about 24 heads at one per slot
before their key. The scanner also gives each due head a rank of urgency in
steps of 8 ticks, and the selector takes the lowest rank first, so heads are
popped close to key order rather than slot order. Heads with one key still
leave at one per cycle, and that rate alone sets the delay of the later
heads of a large group.

2.2 Two transmission link memories
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The plan gave the transmission link memory one write per slot, shared by
releases and unshaped enqueues through an append FIFO. Damping moves
releases in time, so a period of arrivals can be followed by a period in
which held frames become due while unshaped frames keep arriving into
backlogged queues. Both sources then need a link write in nearly every slot,
and one write per slot would stall intake below line rate. The block keeps
one link memory for released frames and one for unshaped frames, each with
its own write in every slot. A traffic class takes one kind of frame only,
set per port and class by register, and the filter discards a frame whose
class has the wrong kind.

2.3 Meter sums of 44 bits
^^^^^^^^^^^^^^^^^^^^^^^^^

The plan gave the meter sums 24 bits, which a 10 Gb/s stream fills in
13.4 ms. A window of that length is well within the limit on programmed
durations, and its modular count would return to zero. A meter is charged
once per descriptor, and replicated descriptors can reach it at one largest
frame per slot, about 2^13 bytes per cycle. The sums and thresholds are
therefore 44 bits wide, with the granule limited so that a window spans at
most 2^30 core cycles and collects fewer than 2^43 bytes.

Each meter keeps its whole ring of 32 sums in one RAM row, so one read and
one write per check bring it current however many granules have passed. The
rows are split into two lanes by the meter number's low bit, and each lane
performs one operation per slot. The ring is a two-port register file with a
bit write mask, because every entry that a check brings current takes the
same value, the sum before the check. A check therefore writes that one sum
to the entries it brings current and leaves the others, and the pipeline
never carries a whole ring. The eight window entries are picked from the row
at the macro outputs. The lane's previous operation writes its ring one cycle
after this read, so the entries it writes are taken from its sum instead. A
drop verdict still writes the ring back and moves G, so the ring seen by the
next check of the same meter does not wait for the verdict.

The ring of a lane is split into blocks of 128 rows, one register-file macro
deep, and every block takes its read and write ports from flip-flops of its
own, loaded one cycle before the access. A mask or data bit therefore drives
the pins of one macro row only. The rings are not cleared after reset. The
state word of every meter is cleared to kS = 31, which no programmed k
equals, so the first check of a meter finds every entry brought current and
writes all 32 before any is read.

The general part of a meter's configuration (k, mode, hold, hold limit and
admit table) is read at issue. The two window parts are read four cycles
later, just before the window offsets are needed. That cycle has the lane's
parity, so it takes no cycle from the table window, and the window RAMs are
read there by no other operation. The thresholds therefore travel three
stages instead of seven. Both reads use the bank carried by the operation.
In the block a table write lands in the shadow bank, which no operation in
flight reads (section 3.5 of the interface specification), so an operation
sees one configuration. A unit testbench that writes the bank of an
operation in flight may see the new window parts where the earlier design
gave the old ones.

The result queue writes the intake record into the free slot at its
allocation pointer in every cycle, and moves the pointer when the record is
issued. The select of that slot and its complement are flip-flops, so every
record bit takes one AND-OR gate in front of its flip-flop.

2.4 Held heads stay in their queue
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The plan popped a head into staging before its meter check. A held head was
then re-inserted after its successor had already been inserted, so the
successor could leave first. The calendar now checks a marked head before it
pops it, so the queue's links and tail are untouched until the head passes.
A held head past its residence deadline is discarded, which is the only
discard after admission.

2.5 Nonconforming damped frames
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The plan let a stream that exceeds its contract raise the group eligibility
time of its shaper queue. A conforming stream in the same queue then waits
past its delta, which defeats isolation when the misbehaving stream has no
meter of its own. A damped frame whose bucket time is later than both its
arrival and its damper time plus 2 ticks is discarded before any state
update. A damped frame that passes leaves at the later of its damper time
and the group eligibility time, never at its bucket time, to avoid a stream
inside the 2-tick allowance delaying its queue-mates by up to 2 ticks.

2.6 Group eligibility for every shaped frame
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The plan took the group eligibility time only where a regulator was
present, and left the order of keys along a shaper queue to the timestamps
of the forwarding pipeline. Every shaped frame now reads and updates the
group eligibility time of its queue, with or without a regulator or damper,
so keys along a queue never decrease whatever the descriptors carry. The
damper runs inside the regulator stage, so one stage owns every input of the
eligibility time and the pipeline keeps one discard port per stage.

2.7 One-slot state loop
^^^^^^^^^^^^^^^^^^^^^^^

Back-to-back frames of one regulator or queue must see each other's state in
the next slot, so the read-modify-write of BET and GE closes in two cycles.
Everything that does not depend on the stored times is formed before the
state read: the durations, the damper offset, and the differences of the
frame's constants from its arrival t5. The first loop cycle makes one add per
candidate (SET, BFT and GE as offsets from t5, and each candidate minus the
burst gap). The second cycle makes one signed comparison per pair of
candidates, two bits wider than a time, and selects the results. The result
is forwarded to the next two slots, whose RAM reads were made before the
write-back. Synthesis of the unit at 480 MHz closes the loop with positive
slack (``make -C syn synth-unit UNIT=cht_regulator``).

2.8 Sweep slots
^^^^^^^^^^^^^^^

The single-port state memories have no spare access in a slot that carries a
regulated frame, so the expiry sweep uses slots without a shaped frame. At
line rate such slots are frequent, because unshaped frames and the 0.8 %
margin of the two-cycle slot leave them. Only after 16,384 slots without a
visit does the stage take a slot at intake. A limit of 256 slots gave 2.006
cycles per enqueue in a burst of 2,000 shaped frames (``make test``,
top_throughput_regulated_large), against a target of 2.0.

2.9 Frames in flight per port and channel
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The queue manager has one job queue for all editors, and its head waits for
the ready of the editor of its own port and channel, which holds 8 jobs. The
byte limit of a port can allow more frames in flight than that, and a port
whose MAC stalls then held back the jobs of every other port. Rather than one
job queue per editor, the queue manager counts per port and channel the
frames between dequeue and the last beat accepted by the MAC, and
transmission selection dequeues for a channel only while its count is below
8. The head job then always finds room in its editor, whatever the byte
limit. Eight frames of 64 bytes cover 258 cycles at 10 Gb/s, well beyond the
loop through the packet buffer.

The channel travels with the dequeue through the popped-record queue and
the descriptor read into the job and the read request, so the shared job
queue and read-request queue need no second copy. A MAC that holds its
preemptable channel stops only the jobs of that channel once its count
reaches 8, and the express jobs of the port keep flowing. Each channel has
an editor of its own at the top, two per port, and ``job_ready`` is the
ready of the editor named by ``job.port`` and ``job.channel``.

2.10 Active and shadow shaper copies
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Transmission selection holds its shaper table in flip-flops as an active copy
and a shadow copy instead of bank 0 and bank 1. Selection, credits and
deficits read the active copy directly, so no bank multiplexer sits between
the registered active bank and the credit and deficit arithmetic. The copies
are exchanged at the clock edge at which the registered active bank takes a
new ``csr.active_bank``, and a TBL_SHAPER write lands after the exchange in
the copy that holds its bank from the next cycle on. A read takes the copy
that holds ``tbl_req.bank`` in the cycle of the read. The timing of section
10.9 of the interface specification is unchanged: a write and a swap both
take effect in the cycle after they are seen.

The shadow copy stays in flip-flops rather than in a RAM behind
``cht_ram_1rw``. Four fields of every class are read in every cycle: the
algorithm by the class pick and the credit and deficit rules, the
preemptable bit by the choice of channel and the gate budgets, idle_slope
by the accrual of every backlogged CBS class, and hi_credit by the ceiling
compare. Section 10.9 of the interface specification has these reads take
the new bank from the cycle after ``csr.active_bank`` changes, so both banks
of these 43 bits per class must be held where every entry can be read at
once, which a RAM cannot do. A single-port RAM could hand a shadow copy over
only one entry per cycle (64 cycles in the small build and 128 in the large
one), and a TBL_SHAPER read that met the copy would answer later than the 3
cycles of section 10.8 of the interface specification.

lo_credit and quantum are read for one class at a time, at a charge and at
a visit, and the class is known from the selection or the dequeue pipeline
at least a cycle ahead. These two fields could be kept in two banks of their
own, read a cycle ahead from the bank that ``csr.active_bank`` gives for the
next cycle, with a bypass for a write to the entry being read. Each bank
would hold 32 bits per class, 2,048 bits in the small build and 4,096 bits in
the large one. The RAM wrapper maps only arrays above 4,096 bits to macros,
so both banks would still be flip-flops, and the exchange multiplexers would
be traded for write decoders and read multiplexers without removing a
flip-flop. That structure was therefore not built.

2.11 Statistics counters in one-port RAMs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The statistics unit first kept every counter array in a two-port register
file, which the RAM wrapper tiles from 128x64 macros. The large build then
had 188 macros in that unit, and its layout could not place the power grid
straps in the channels between them. Every counter array is now a one-port
RAM built from a few deep macros. A command reads the RAM one cycle after
it issues and writes it four cycles after it issues. Lane 0 issues only in
cycles of phase 0 and lane 1 only in cycles of phase 1, so the reads of a
lane fall in one phase and its writes in the other, and an event goes to the
lane of its cycle. The forwarding of the read-modify-write pipeline is
unchanged.

A table operation must read its entry in every lane, and an event of its
cycle must still be counted. A path whose events can come in every cycle
(dropped frames, releases, late tags, hold re-checks and dequeues) has a
third, spare lane. In each of its first two cycles the operation reads the
lane of that cycle's phase, while the event of the cycle goes to the spare
lane, and in its third cycle it reads the spare lane. The spare lane thus issues in three
consecutive cycles, whose reads and writes never meet. The admission and
enqueue paths, whose events come at most once per slot, have two lanes. The
operation waits one cycle when an event takes its first lane. On its last
lane it displaces the event of that cycle, which is held for one cycle and
then issues on the other lane, already read by the operation. An operation
thus issues within three cycles, and ``tbl_rsp.done`` comes 8 cycles after
the request instead of 7, within the bound of the interface specification.
Events that are displaced or held fall in the window between the request and
``done``, where the specification lets a read count them or not.

The lanes and macros of the large build are listed in the following table.

===============================  ============  ======  ===================  ======
Path                             Entries x     Lanes   Macros per lane      Macros
                                 bits
===============================  ============  ======  ===================  ======
Admitted frames, bytes, marked   4,096 x 100   2       6 fakeram7_2048x39   12
Dropped frames                   4,096 x 28    3       2 fakeram7_2048x39   6
Enqueued                         1,024 x 32    2       1 fakeram7_2048x39   2
Released, late tags, re-checks   1,024 x 32    3 each  1 fakeram7_2048x39   9
Dequeued frames and bytes        128 x 80      3       1 fakeram_256x128    3
===============================  ============  ======  ===================  ======

The counter RAMs charge 32,768 bits per macro in the wrapper's choice of
macro, against 8,192 for other RAMs, so that a dequeue lane takes one
fakeram_256x128 rather than two fakeram7_128x64.

2.12 EFD formed at the table write
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

EFD = ceil(B x R / 2^16) depends only on the regulator entry, yet the plan
formed it for every frame beside LRD, with two 20 x 12 multipliers. The
regulator stage now forms it when the entry is written, with a shift-and-add
multiplier that takes one bit of B per cycle from the held request, and
stores it with the entry as a fourth field. A frame reads EFD with the rest
of its entry, so only the LRD multipliers remain on the frame path. A
regulator write is therefore answered 23 cycles after it is taken (section
6.8 of the interface specification), well within the bound of the table
window. Reads keep their 2 cycles.

2.13 Transmission selection per port
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Everything that transmission selection keeps for a port sits in one module,
``cht_tx_select_port``, which is instantiated once per port with the same
parameters. It holds the credits and deficits of the port's eight classes
and the DRR pointers of its two channels (``cht_tx_select_shaper``), the
gate engine, guard band budget and hold request (``cht_tx_select_gate``),
the classes of the frames in flight on each channel, the class pick, the
hold after a dequeue, the outstanding count of each channel and the two
projected wire-free times. Hierarchical
synthesis keeps each instance as a module of its own, so no netlist that the
mapper takes holds more than one port. The top ``cht_tx_select`` keeps what
the ports share, as listed in the following table.

=============================  ================================================
Shared logic                   Function
=============================  ================================================
``cht_tx_select_tables``       Shaper copies, gate schedules and timings, list
                               RAM
List fetch arbiter             One fetch per free RAM cycle, round robin over
                               the ports, and the registered fetched entry
Port arbiter                   Round robin over the offering ports, request
                               register
Dequeue pipeline               Frame lengths, backlog, charge and visit strobes
Projection pipeline            Wire durations in nanoseconds, one multiplier
                               for all ports, and the rebase of Xa during a
                               sweep
=============================  ================================================

A port's state is updated from strobes that the top decodes from the
dequeue pipeline (accepted, visit, charge, projection update), so the port
module carries no port number. The cycle timing at the unit's ports is that
of the single module it replaced, except that ``enable`` now passes through
a flip-flop before the port arbiter and the request register. No input port
then reaches ``dequeue_valid`` or any other output without a register, and
the first selection after initialization comes one cycle later (section
10.2 of the interface specification).

2.14 Two channels in transmission selection
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The two channels of a port share everything that section 13 of the
interface specification lets them share. Credits and deficits stay per
class, and the gate engine, its list fetches and its view stages serve both
channels. The logic that the channels add to a port is listed in the
following table.

====================================  =============================================
Added logic                           Size per port
====================================  =============================================
Outstanding count and open flag       One more 17-bit count, subtraction and
                                      compare. The charge adder is shared
DRR pointer                           One more 3-bit pointer
Class pick                            A multiplexer of the channel's classes and
                                      pointer ahead of the single pick
Frames in flight                      Per channel 8 class entries of 3 bits in
                                      dequeue order, per class a 4-bit count and
                                      the channel of its frames
Projection Xa                         32 + 16 bits, with an add of the step of s
                                      while the hold request was high
Start times                           Express start from five compares made side
                                      by side, a start per channel in the view
                                      stages, and the holdover register
Hold settle                           32-bit time of the last hold rise, one
                                      subtraction and compare with h, and a flag
Guard band budgets                    Four remaining times and four 16 by 16-bit
                                      products, one per channel and close time
Hold request                          One bit in the view stages, the output
                                      flip-flop and its copy of one cycle later
====================================  =============================================

A class's budget is picked by its channel and by whether its window
continues into the next entry, so four budgets cover every class. Forming a
budget per class with its own start time would take eight products. The
express start time max(Ge, s + lead, min(Ga, s + lead + h)) is taken as a
choice among Ge, Ga, s + lead and s + lead + h. The compares of Ga with s +
lead and with s + lead + h and of Ge with the other three are made in
parallel, so the start time takes one compare and a four-way multiplexer
before the subtraction of the remaining times, where the single start time
took one compare and a two-way multiplexer.

The class pick serves one channel per cycle, because a port offers its
express channel when that is offered and its preemptable channel otherwise.
The channel is therefore chosen first, from an OR over each channel's
eligible classes, its open flag and ``port_allow``, and one strict-priority
pick and one DRR pick then run over the classes of that channel with its
pointer. A charge also names one channel, so one adder forms the charged
count and each channel keeps only its own subtraction of ``mac_bytes``.

The holdover is registered before it is added to s + lead, so the add starts
from flip-flops instead of taking ``csr.holdover`` straight from the register
file. The start time then uses h of one cycle before s and lead (section
13.4 of the interface specification).

The express start time leaves Ga out once the hold request has been high
for h (section 13.4 of the interface specification). The gate module stores
s in the cycle in which the request rises, which it finds from the request
and its copy of one cycle later. That copy also lets Xa advance with s. In
the cycle of the snapshot of s and lead, s minus the stored time is compared
with the registered h, and the result is registered as the settle flag. The
flag is therefore ready when the start time is formed, and it only forces
the first arm of the express start multiplexer, which adds one OR gate to
that select. A rise in the snapshot cycle itself finds the stored time not
yet written, so the flag is then set only when h is 0, which is what the
compare would give.

The rebase after a step of synchronized time must give both projections of
port p in the same cycle, so that the sweep keeps one port per cycle and the
timing of section 10.4 of the interface specification. Xe(p) is rebased
through the rebase pipeline from O(p, 0). Xa(p) is rebased through the
nanosecond multiply of the dequeue pipeline, whose byte operand is widened
from 15 to 18 bits. That multiply is free during a sweep, because no port is
offered in resync and the sweep starts only when the pipeline holds no
dequeue. The rebase enters the pipeline in the cycle in which the rebase
pipeline takes its pick, with s + lead as its start and no projection as its
base, so the dequeue pipeline's rounding gives the value of the rebase
formula and Xa(p) lands in the same cycle as Xe(p). A flag in the pipeline
keeps the rebase from updating Xe(p) and from choosing a projection as its
base. The credits and the outstanding counts are charged from the sized
stage, which a rebase never enters.

Each port keeps Xa(p) less s of the cycle before in a register beside
Xa(p). While the port is held, Xa(p) moves with s, so the difference stays
fixed, and the advance of section 13.4 of the interface specification is one
add of s to it rather than a subtract of two values of s followed by an add.
A dequeue update gives the difference from the same sum as the update less
s, formed in one carry chain in the top, a stale projection gives 0, and in
every other cycle it is Xa(p) less s, the subtract that the stale rule
already uses.

At the reduced size of 1 port the unit is above the 40,000 cells of a unit
layout, so it is laid out as the port module and the rest, with the port
module as a hard macro (section 3.14 of Chamois-TM synthesis and pre-layout
timing).

3. Calendar modules
-------------------

The calendar keeps its slots in groups of 32, the groups of the selector,
and each group is one instance of cht_calendar_group. A group holds the
flags, key and rank of its 32 slots, the scanner lanes that visit them and
the read multiplexer of its keys and flags. Every instance has the same
parameters and none is told its own index, so every instance elaborates to
the same netlist. The modules are listed in the
following table, with their instances in the large build.

=====================  =========  ===============================================
Module                 Instances  Contents
=====================  =========  ===============================================
cht_calendar           1          Registered update and answer, slot decode, scan
                                  phase, due flag and rank of the update and hold
                                  bypasses for each group, read of the picked
                                  slot, routing, pop buffer, check FIFO
cht_calendar_group     32         Flags, keys and ranks of 32 slots, four scanner
                                  lanes, candidate flags, read of one member
cht_calendar_rank      192        Urgency rank of one key, for each scanner lane
                                  and for each bypass of each group
cht_calendar_selector  1          Three-stage pick of one candidate slot
cht_calendar_staging   1          Staging set and release port
=====================  =========  ===============================================

The calendar decodes the slot of an update and of a head check answer into
one-hot selects over all slots and hands each group its 32 bits. The key of
the update and of the hold answer goes to every group, and the scan phase
counter is shared. Lane l of a group visits members 8l to 8l + 7, so slot s
is still scanned in phase s mod 8. The selector's pick reaches each group as
its slice of the pick select, which sets the busy flag there. To read the
picked slot, every group selects its member by the low five bits of the slot
number, and the calendar takes the group given by the upper bits into the
same register as before. The cycle timing at the ports is therefore
unchanged.

Each group has its own copy of the look-ahead time, which feeds its scanner
lanes and from which the calendar forms the due flag and rank of the two
bypasses for that group. The time base registers one copy per group from the
same next value, so no look-ahead net is loaded by more than one group of 32
slots. With a single copy, the look-ahead register drove the lead
subtraction of all 1,024 slots of the large build, and that net missed setup
by 588 ps before layout (``make -C syn synth-large``). The copies are marked
keep, because synthesis would otherwise merge flip-flops that share one next
state back into one.

Each entry of the pop buffer holds its drop flag in a flip-flop. The flag
is set at routing, or at the end of a cycle in which ``now`` has reached the
deadline of a held head, and the pop port reads the flag alone. The
deadline compares therefore end on flip-flops, and ``now`` has no
combinational path to ``pop_valid`` or ``pop``. A deadline is seen at the
pop port one cycle after ``now`` reaches it (section 9.4 of the interface
specification).
