==========================================
Aksu-LPM Microarchitecture
==========================================

1 Structure
===========

Both builds are thin tops over one core, aks_lpm, with the parameters
STREAM_COUNT, VRF_COUNT and GROUP_COUNT. aks_lpm_single sets one stream and
one VRF, and aks_lpm_vrf sets two streams and 16 VRFs. The core holds seven
units on one clock, behind one reset synchronizer.

.. code-block:: text

               +------------+   fl    +----------------+   AR, R x4
     keys ---->| key intake |-------->| read scheduler |<----------> memory
               +------------+         +----------------+
               alloc |  ^ release      lk_rsp |  ^ grp     up_rsp |  ^ upd
                     v  |                    v  |                v  |
               +-------------------+                    +-------------------+
  results <----| completion buffer |                    | range-write       |<--> memory
               +-------------------+                    +-------------------+   AW, W, B x4
                     | retire_seq                          | quarantine  | take, free
                     v                                     v             v
               +---------------+        free        +-----------------+
               | epoch tracker |------------------->| group allocator |
               +---------------+                    +-----------------+

     AXI4-Lite <--> control and status (registers, command and status FIFOs,
                    default routes, counters)

1.1 Units
---------

The table below gives each unit's job.

===================  ==================  ===============================================
Unit                 Module              Job
===================  ==================  ===============================================
Key intake           aks_key_intake      Key slices, stream arbitration, slot allocation
                                         against a per-stream credit, first-level address
Read scheduler       aks_read_sched      Port select, per-port request queues and
                                         arbitration, AXI ID pools and ID tables, response
                                         routing, RRESP capture, reads of e
Completion buffer    aks_cpl_buf         Slot storage, response absorption, group read
                                         re-issue, default-route resolution, in-order
                                         release per stream
Range-write engine   aks_range_write     Command issue and hazard check, four contexts,
                                         read-modify-write, group fill, pointer publish,
                                         collapse, AW, W and B of all four ports
Group allocator      aks_group_alloc     Free bitmap, hierarchical find-first, prefetched
                                         free group, group counts
Epoch tracker        aks_epoch_tracker   Quarantine FIFO, default-route markers, return
                                         of groups once no lookup can hold them
Control and status   aks_ctrl_status     AXI4-Lite slave, registers, command and status
                                         FIFOs, default routes, counters, interrupt
===================  ==================  ===============================================

The shared primitives are listed below. Types, widths and formats come from
aks_lpm_pkg, and the assertion macros from aks_assert.svh.

=================  ===========================================================
Module             Function
=================  ===========================================================
aks_fifo           Flop FIFO with level output
aks_reg_slice      Two-entry register slice with registered ready
aks_rr_arb         Round-robin arbiter with one-hot grant
aks_find_first     Lowest set bit by a binary tree
aks_ram_1r1w       One-read one-write RAM wrapper, flops or register-file macros
aks_ram_1rw        Single-port RAM wrapper, flops or SRAM macros
aks_reset_sync     Two-stage reset synchronizer
aks_axil_slave     AXI4-Lite slave channels with one write and one read strobe
aks_code_count     Wrapping event counters, one per status code
=================  ===========================================================

The RAM wrappers hold a behavioural flop array. With AKS_ASAP7_MACROS
defined they tile arrays of more than 4,096 bits from the platform macros,
choosing the macro kind of least area.

1.2 Links between units
-----------------------

The links between units are given below. The readies of the fl, grp and upd
links depend on registered state only, so no combinational path runs from a
request back to its requester.

==========  ============================  ==========================================
Link        From, to                      Handshake
==========  ============================  ==========================================
fl          Intake, read scheduler        Push. The intake raises fl_valid only when
                                          fl_ready[port] is high, and the push always
                                          lands.
alloc       Intake, completion buffer     Written in the same cycle as the fl push
grp         Completion buffer, scheduler  Valid and ready per port, request held
upd         Range-write, scheduler        Valid and ready per port, request held
ent         Range-write, scheduler        Push. A read of e always finds room in the
                                          queue of its port.
lk_rsp[p]   Scheduler, completion buffer  One lane per port, valid and ready,
                                          through a register slice per lane.
                                          Ready is high in every cycle out of
                                          reset.
up_rsp[p]   Scheduler, range-write        One lane per port, valid and ready, with
                                          an urgent flag while a response of e waits
e_shown[p]  Scheduler, range-write        One pulse per response of e, one cycle after
                                          its first RVALID
release     Completion buffer, intake     One pulse per released slot, returns credit
cmd         Control, range-write          Valid and ready at the command FIFO head
st          Range-write, control          Reserve while room, then push (never refused)
rsv, push   Range-write, epoch tracker    Reserve by valid and ready, push never refused
free        Epoch tracker and range-      Valid and ready into the allocator
            write, allocator
==========  ============================  ==========================================

An update response lane that is not accepted holds only its own port's FIFO
of update beats (section 2.2).

2 Lookup Path
=============

2.1 Key intake
--------------

Each key stream enters through a register slice (aks_reg_slice, two
entries with a registered ready). The slice's accept input is CTRL.ENABLE,
so its ready falls one cycle after ENABLE is cleared, and keys it already
holds are still looked up. A stream is eligible when its slice holds a key,
the stream has a credit, and the first-level queue of the key's port has
room. A round-robin arbiter takes at most one eligible key per cycle, and
the fl push and the slot write into the completion buffer happen in that
cycle. The credit count and its non-zero flag are registers, so eligibility
depends on registered state only.

The slot is the stream's base (s x SLOTS_PER_STREAM) plus its ring pointer.
The first-level beat is {TABLE_BASE, VRF, dest[31:11]}, its lane is
dest[10:8], and its port is computed from the beat in the same cycle. The
intake counts each stream's allocation sequence number (12 bits) and reports
idle once every credit has returned and no key waits in a slice.

2.2 Read scheduler
------------------

aks_read_sched holds one aks_rs_port per memory port. Each port has three
flop FIFOs: first-level requests (8 entries), group requests (4) and update
reads (4). Their ready outputs come from the registered FIFO levels. A
round-robin arbiter picks a queue, and a read issues when a queue is
granted, an ID is available and the AR register slice has room.

Reads of e, including the re-read after a failed pointer or collapse write,
have a fourth FIFO of four entries, one per context, so their push needs no
ready. A waiting read of e takes the next AR ahead of the three queues.
Each command of a context issues at most one, so their share of a port's
AR cycles is small. A waiting queue is therefore passed over by at most two
round-robin grants, plus one for every read of e issued while it waits.
While ARREADY is held low, all four contexts can have a read of e waiting,
and a first-level queue can then be passed over six times. An assertion
counts both kinds of pass and checks this bound.

The ID pool (aks_rs_id_pool) keeps a 256-bit free vector and one prefetched
ID in a register, refilled by a find-first tree. IDs 252 to 255 are never
free in the pool. The read of e of context c uses ID 252 + c, which is
always free when the context issues it, because each context has at most
one read of e outstanding. The ID table (kind, slot or update tag, lane) is
written at issue and held in flops.

The R channel passes three registered stages:

1. The R register slice, whose registered ready is RREADY.
2. The ID table read. The beat captures its kind, label and lane from the
   table, and its ID returns to the pool in the same cycle. The ID is never
   freed at the R handshake itself, because a waiting AR could then take it
   and rewrite the table entry before the beat was labelled.
3. Lane select by kind. A lookup beat enters the lookup response register,
   which drives the lookup lane and holds until it is accepted. An update
   beat enters the port's FIFO of update beats, whose head drives the update
   lane.

The lookup lane then passes a full-throughput register slice in aks_lpm
before it reaches the completion buffer. The slice accepts a beat whenever
it has room, so the deadlock rule of section 3 still holds, and it keeps the
lane select out of the completion buffer's done-bit decode.

The FIFO of update beats has eight entries (WRITE_QUEUE_DEPTH), as many as
the port's write queue. Every first-level or group update read holds a
place in that queue from when it leaves the read stage of the range-write
engine until the modify stage has finished it (section 4.3), so the FIFO
never overflows and an update beat always leaves the ID table stage in the
cycle after it arrives there. Update beats therefore never hold the R path,
and a lookup beat passes any update beats that wait for the modify stage.
An assertion checks that every push finds room.

A beat whose RID is 252 or higher is the response of a read of e. It skips
these stages and enters a FIFO of its own (four entries, one per context),
so it never waits behind update beats that wait for their lane.
RREADY is the R slice's registered ready alone, so a response of e waits on
the bus only while the R slice is full. The FIFO head is offered on the
update lane ahead of the head of the FIFO of update beats, unless an update
beat is already shown there and not yet taken. The lane is flagged urgent
while the FIFO of responses of e holds a beat. One cycle after the first
RVALID of a beat of e, the port reports its context on e_shown.

The completion buffer takes every lookup lane in every cycle out of reset,
so the lane slice and the lookup response register never hold a beat for
more than one cycle, and the ID table stage moves on in every cycle. The R
slice therefore never fills, and RREADY is low only in the first cycle after
the internal reset ends. An assertion in aks_lpm checks this.

Any RRESP other than OKAY sets the error flag. An assertion checks that
RLAST is high with every beat.

2.3 Completion buffer
---------------------

aks_cpl_buf takes a beat from every lookup response lane in every cycle, so
its lane ready is high in every cycle out of reset and no lookup beat waits
for it. The beat of each lane is decoded in the cycle of its arrival:

* Any error is a memory error, whatever the entry holds.
* A first-level entry with valid and extended set is pushed into the
  group-pending FIFO as (slot, group).
* A group entry with valid and extended set is a memory error.
* Anything else is final. The outcome (error, valid, depth, data) is
  written at the slot's address into the lane's own 1,024 x 32 RAM, the
  lane number is written into the slot's lane record, and the slot's done
  bit is set.

A slot has at most one read in flight, so at most one lane finishes a slot
in a cycle. The lane record is written from the lanes' one-hot hits without
priority, and up to four done bits are set in a cycle.

The group-pending FIFO (aks_cb_pending) has a place for every slot, 1,024
entries of 26 bits, so it never overflows. Place p is held in RAM p mod 4 of
four 256 x 26 RAMs. The pushes of one cycle take consecutive places in lane
order, so each RAM takes at most one write per cycle, and each RAM counts
its own write row. The head is prefetched into the read register of its
RAM, and only entries written at an earlier edge are read. The re-issue path
(aks_cb_reissue) pops one entry per cycle in the order of arrival, reads the
slot's dest[7:0] from a 1,024 x 8 RAM, and registers the group request with
its port before it is offered on the grp link.

Each stream has a head pointer, a registered head-ready bit and a
registered head lane. When a release is granted, both are reloaded from the
done bit and the lane record of the slot after the head, so a stream can
release in consecutive cycles. The lane records have no reset, so the head
lane loads only from a slot whose done bit is set, and no X reaches the lane
RAMs' read enables. A round-robin arbiter grants one release per
cycle among streams whose head is ready and whose output FIFO has room. The
grant reads the slot's tag and VRF (1,024 x 20 RAM) and the outcome from the
lane RAM that the head lane names. In the next cycle an invalid entry is
resolved against the default route of its VRF, and the result enters the
stream's output FIFO (4 entries) and then its output register slice. The
retirement sequence number counts in that cycle, after the default route
has been sampled, so a default route written once a marker has retired never
reaches an older lookup. The release pulse to the intake follows one cycle
later.

2.4 Latency budget
------------------

The built pipeline of an unblocked direct-entry lookup is given below,
counted from the key handshake. L is the latency of its first-level read.

==========  ==================================================
Cycle       Step
==========  ==================================================
0           Key handshake into the input slice
1           Arbitration, slot, fl push into the port queue
2           Queue arbitration, ID, AR register slice
3           AR handshake
3 + L       First RVALID, into the R slice
4 + L       ID table read, ID freed
5 + L       Lane select, lookup response register
6 + L       Lookup response slice between the units
7 + L       Lane RAM write, lane record, done bit
8 + L       Head-ready bit
9 + L       Release grant, RAM read
10 + L      Default route, output FIFO push
11 + L      Output FIFO into the output slice
12 + L      Result TVALID
==========  ==================================================

The total of L + 12 cycles meets the target of L + 16 with four cycles of
margin. The slice at 6 + L keeps the read port's lane select out of the
done-bit decode, whose fan-out covers every slot. The latency test checks
it on every unblocked direct-entry lookup.

Beats ahead of a lookup on its port add nothing to this total, whatever
their number. An update beat leaves the ID table stage for the FIFO of
update beats in the cycle after it arrives there, and the completion buffer
takes the lookup beats of all four lane slices in the cycle in which the
slices present them. In aks_lpm_vrf the key and the result can each wait
one cycle for the other stream at the intake and release arbiters. Results
leave each stream in key order at one per cycle, so a lookup whose older
results of its stream are still to come when its read is answered is
blocked, and its result follows theirs. The tests lookup_latency_urgent (one
update beat ahead while three update lanes are urgent) and
lookup_behind_updates (one to eight update beats ahead) measure L + 12 in
both builds.

2.5 Slot occupancy
------------------

Release capacity equals the intake rate, so a slot is held about as long as
the slowest recent key takes, two reads of up to 250 cycles plus about 20.
At one key per cycle about 520 slots are busy in aks_lpm_single and about
260 per stream in aks_lpm_vrf with both streams loaded. A single loaded
stream in aks_lpm_vrf fills its 512 slots and still takes about one key per
cycle. Each port carries about 0.33 reads per cycle and holds about 50
outstanding reads, 80 at most, well under its 256 IDs.

3 Deadlock Rule
===============

Every read has a reserved place for its response before it is issued, so R
is always accepted within a bounded number of cycles whatever AR, AW or W do
on any port.

* A lookup read owns its slot. A first-level response that turns into a
  group read lands in the group-pending FIFO, which has room for every
  slot.
* An update read of a first-level or group beat owns a place in the write
  queue of its beat's port, taken when it issues, and the modify stage
  accepts one update response every cycle without waiting. A read of e never
  writes, so it owns no place there. Its response has a place in the FIFO of
  responses of e of its port, which holds one per context.
* A read of a first-level beat by an update also owns one entry of its
  context's list of groups to visit, which holds the up to eight groups of
  one beat. A context issues the reads of groups on its list ahead of
  further first-level reads.

B responses need no place, because BREADY is held high and a context only
counts them.

4 Update Path
=============

4.1 Command issue
-----------------

The control unit holds a 16-entry command FIFO and a 16-entry status FIFO.
The issue stage of the range-write engine (aks_rw_issue) loads the FIFO head
into a register, validates it, computes its range, and reserves a status
entry. The range is the VRF and an interval of first-level indices. The
overlap of the held range with the range of each busy context is computed
and registered, and the command starts in the lowest idle context in the
following cycle if no busy context overlaps it. Because the compare is made
after the head is loaded, a command started in the previous cycle is always
seen. A command starts two cycles after it is loaded at the earliest, so the
issue stage starts at most one command every three cycles. The head waits, with
everything behind it, while it overlaps a busy context, while no context is
idle, or while no status entry can be reserved.

A command that fails validation, and a delete of the default route when none
is set, end at the issue stage without a context. Their statuses can
therefore come before those of earlier commands. Any other default-route
command waits until all four contexts are idle, reserves a quarantine entry,
and pushes a marker into the epoch tracker. When the marker leaves, every
lookup taken before it has retired, and the issue stage writes the VRF's
default-route register and pushes the status. Commands behind it wait
meanwhile, so memory doesn't change. A lookup that read an invalid entry
before an earlier command changed it therefore never sees a default route
newer than that command.

4.2 Contexts
------------

Each of the four contexts (aks_rw_context) runs one command as a state
machine and offers one beat operation at a time. A context has eight read
slots, so up to eight of its update reads are outstanding, and the read tag
is the context and slot number. It counts its writes in flight and waits for
that count to reach zero wherever a step must wait for B responses.
Neither the add rule nor the delete rule ever changes a group pointer. The
steps follow the operation table of the Aksu-LPM Interface Specification,
section 7.5:

* A length of 1 to 24 reads every first-level beat of the range and every
  group found in it, and writes the changed beats. Each first-level read
  reserves one place on the context's visit list, which holds four
  first-level beats of up to eight groups each. The 32 beats of a listed
  group are read ahead of further first-level beats.
* A length of 25 to 32 reads e. A group-creating add then takes the
  prefetched group, ends with NO_GROUP if the allocator reports none free,
  writes the 32 fill beats blind as eight quad operations, waits for their
  B responses, and only then writes the pointer with a strobe on e's lane
  alone.
* A delete of length 25 to 32 with a cover of 24 or less reads all 32
  beats of the group and counts the entries deeper than 24 after the change.
  If none remain it reserves a quarantine entry, waits for the group's B
  responses, writes the cover into e, and after that B response passes the
  group to the epoch tracker.

A quad operation covers group beats 4k to 4k + 3. The port fold takes beat
bits [1:0] as its lowest chunk, so the four beats of a quad always sit on
four different ports. A quad carries the group and beat 4k with the port of
that beat, and no beat data. In place of the data it holds the base entry
(e itself, or zero when e is invalid), the route entry, and the first and
last entry of the route's range inside the group. The context counts four
writes in flight when it is granted.

A context ends only when all its reads and writes have had responses. A
finish arbiter takes one ending command per cycle, from a context or from
the issue stage, and registers its status push, its quarantine push or
reservation return, and any lost-group event.

4.3 Datapath
------------

Three arbiters among the contexts take beat operations: one for update
reads of first-level and group beats, one for reads of e, and one for blind
writes (fill, pointer and collapse). A context offers one operation at a
time, so at most one of them grants it, and a cycle can grant one of each.
Each arbiter feeds a stage of its own, a register that holds the granted
operation and its context number. The context counts the operation as
issued from the cycle of its grant, so a granted operation always
completes, even after its context has seen an error.

From the read stage a read passes a register slice into the read
scheduler's update queue, and its beat, port, kind and lanes are written
into a read table indexed by the read tag. The read arbiter grants nothing
while the read stage is held by a full slice. The arbiter of reads of e is
round robin, and its stage pushes the read straight into its port's queue
of reads of e and writes the read table through a second write port. A
read of e therefore never waits behind an update read.

The blind-write arbiter grants in the order in which the contexts' reads of
e first showed RVALID, as reported on e_shown. An order register (older_q,
4 x 4 bits) is updated on each report: the reported context goes behind
every other, and contexts reported in one cycle are ordered by number.
Among the contexts that can write, the one that no other is ahead of is
granted. Every command that writes blind reads e first, and a new read of e
puts its context behind every context already reported. A waiting blind
write is thus passed by the blind writes of at most one command of each
other context (eight quads and a pointer write, or one collapse write), 27
grants in all, counted over the cycles in which it has room in every blind
queue it needs. A write without room is not ordered against the others, so
under AW backpressure on its port the contexts behind it can pass it with
several commands each. Assertions check that the order stays total, that
no context ahead is passed over, and the bound of 27 over those cycles. An
add whose response of e was held in the R path is thus not also the last to
fill.

The write stage moves in the next cycle into the blind queues, one of four
entries for each port. A quad is pushed into all four in the same cycle.
Each port's beat is the quad's beat with bits [1:0] set to the port XOR the
port of beat 4k. A blind queue entry holds the beat, its lanes and the
fill fields (base entry, route entry, first and last entry of the range),
and its data is formed as it is loaded into the AW and W register, by
comparing each entry index with the range. A pointer or collapse write
carries its entry as both base and route. The write unit loads a blind
write ahead of a modify-stage write, so a fill or pointer write never waits
behind an update read, a modify-stage write or a reservation.

A read of a first-level or group beat needs room in the write queue of its
beat's port (eight entries). The room check counts the read held in the
read stage, and the read reserves its place when it leaves the read stage,
so the modify stage never waits for the queue. A read of e never writes,
so it needs no room and reserves nothing. A blind write needs room in the
blind queue of its beat's port, and a quad in all four, counting the write
held in the write stage.

The modify stage (aks_rw_modify) takes one update response per cycle and
registers it. Beats are taken in the order in which their lanes showed
them, and among beats shown in the same cycle the lanes flagged urgent go
first. An order register (ahead_q, 4 x 4 bits) puts each newly shown beat
behind every beat still waiting. A beat is thus passed over by at most one
beat of each other lane, three in all, and assertions check this bound and
that the order stays total. The update latency budget of section 4.5
counts on this bound. A port's FIFO of update beats can show one beat after
another on its lane, so serving urgent lanes first and the others by lane
number, without the order, would let such a lane pass a waiting beat of a
higher-numbered lane any number of times.
The stage applies the context's rule to the lanes of the command's range only, so a neighbouring
group pointer in the same beat is neither changed nor listed for a visit.
The outcome is registered in the next cycle: the report to the context (read
error, changed, count of entries deeper than 24, the groups found, and the
entry read for a read of e) and, when an entry changed and the context has
seen no error, the write with strobes on the changed entries. Every
response of a first-level or group read returns its place. A write that the
modify stage pushes takes the place in the queue, and a beat without a
change, or a write dropped after its context's error, frees it.

Each port's write unit (aks_rw_write_port) raises AW and W together from one
register stage, with AWID set to the context number. BREADY is held high,
and each B is registered and counted back to its context. Two contexts can
change different entries of one first-level beat, because their ranges
don't overlap. Each writes with strobes on its own entries only, so neither
overwrites the other.

4.4 Errors
----------

A read or write error ends the command with MEMORY_ERROR. The context issues
nothing further, the modify stage drops the writes of its reads still in
flight, and the context waits for its outstanding responses and returns any
quarantine reservation. A group whose fill failed was never published and
goes straight back to the allocator. After an error on a pointer or collapse
write the context reads e once more and frees, keeps or quarantines the
group by what it finds. If that read fails too, the group stays allocated
and the lost-group event is counted. The outcomes as seen from outside are
tabled in the Aksu-LPM Interface Specification, section 8.2.

4.5 Update latency budget
-------------------------

A group-creating add is timed from the CMD_PUSH write to the B handshake of
its pointer write. Its target is the latency of the read of e, plus the
largest latency among the 32 fill writes, plus the latency of the pointer
write, plus 64 cycles. The steps of a single add beyond those latencies are
given below, counted from the later of the AW and W handshakes of the
CMD_PUSH write. The figures assume the conditions of the Aksu-LPM Interface
Specification, section 10, under which the add is loaded into the issue
register in the cycle after its push and starts in an idle context, with no
command ahead of it, and the memory holds ARREADY, AWREADY and WREADY high.

=============================================================  ======
Step                                                           Cycles
=============================================================  ======
Host write performed, command pushed into the command FIFO     1
FIFO head loaded into the issue register                       1
Range overlap registered, command started in a context         2
Arbitration of reads of e                                      1
Stage into the port's queue of reads of e                      1
AR register slice, AR handshake                                2
Response of e into its FIFO and onto the update lane           1
Modify stage lane arbitration and outcome register             2
Report of e to the context                                     1
Allocation from the prefetch register                          1
Eight fill quads granted, one per cycle                        8
Write stage, blind queue and AW register of the last fill      3
B register, count returned to the context                      1
Write count seen at zero                                       1
Write arbitration, pointer write                               1
Write stage, blind queue and AW register of the pointer write  3
Total                                                          30
=============================================================  ======

The contention that lookups and other contexts can add is bounded as
follows.

* Read of e to its AR handshake. Lookups and update reads never delay it,
  because the port issues a waiting read of e at the next AR with an ID of
  its own. Only reads of e of other contexts can be ahead of it, at most
  three, one cycle each. A context offers its read of e in the cycle after
  it starts, and the issue stage starts at most one command every three
  cycles, so two reads of e meet only when another context re-reads e after
  a failed pointer or collapse write.
* Response of e on the bus. RREADY is high in every cycle out of reset but
  the first (section 2.2), so it is taken in the cycle of its RVALID.
* Response of e at the modify stage. It waits for an update beat already
  shown on its own lane, and each of the two waits for at most one beat of
  each other lane shown before it, so the wait is at most seven cycles.
* Fill and pointer writes. They share their arbiter, their stage and the
  blind queues only with the blind writes of other contexts. With AWREADY
  and WREADY high a blind queue is emptied one entry per cycle, so its room
  check never fails. Only contexts whose reads of e showed RVALID no later
  than this add's are ahead of it, each with at most nine blind writes. A
  context whose response of e showed RVALID first but reached the modify
  stage late still fills first, and the others' fills use the cycles of
  its wait.

Where other adds are ahead in the blind-write order, their fills run while
the add waits for its own response of e, so the two waits overlap. The add
is then last only when every add ahead reaches the modify stage together
with it. The table below sums the sources that can act on one add together.

==========================================================  =======  ======
Case                                                        Cycles   Target
==========================================================  =======  ======
One add, no other traffic                                   30       64
Other contexts run range updates whose reads share          41       64
the port of e with lookups in both lookup queues.
The response of e waits for an update beat on its
lane, and their collapse writes are ahead (30 + 8 + 3)
Three other adds fill at once, the four responses of        63       64
e showed RVALID in one cycle on four ports, and this
add is last in the order (30 + 6 + 24 + 3)
Two other adds fill ahead of it and the fourth              59       64
context runs range updates, whose update beat holds
the front of the port's path (30 + 8 + 18 + 2 + 1)
==========================================================  =======  ======

In the fourth case the first add to reach the modify stage starts the fills
after at most six cycles, and the 32 quads of the four adds are granted one
per cycle from then on. The pointer writes of the three adds ahead can each
delay this add by one cycle.

The measured figures are in cycles beyond the memory latencies, each the
worst of make test over both builds and both simulators.

======================  =====================================================  ========
Test                    Stimulus                                               Measured
======================  =====================================================  ========
update_latency_40, 250  Adds one or two at a time under lookup traffic         29 to 30
update_throughput       Adds beside 100,000 keys at one key per cycle          29 to 30
update_fill_aligned     Four adds whose reads of e are answered in one cycle   53
update_fill_overlap     Two and four adds back to back at latency 100          29
update_fill_contention  Three range adds beside each add, their group reads    35
                        answered around the read of e
update_bound_fill       Lookup beats of keys whose slots agree in bits [1:0]   53
                        on all four ports ahead of the response of e of one
                        add or of all four, and the other adds' reads of e
                        answered 1 to 24 cycles later
update_bound_reads      Lookups on both lookup queues of the port of e, and    30 to 31
                        three contexts' group reads waiting there
======================  =====================================================  ========

5 Groups and Epochs
===================

5.1 Group allocator
-------------------

The free bitmap (a set bit means free) is held in one 256 x 256 single-port
RAM, with a 256-bit summary register whose bit w is set while word w has a
free bit. After reset a sweep writes one word per cycle for 256 cycles,
setting exactly the bits of groups 0 to GROUP_COUNT - 1 and their summary
bits, and ready_o rises when it ends. Allocation waits for the sweep.

Every bitmap operation is a read-modify-write of one word in three stages:

1. Issue. A round-robin arbiter picks among an allocation, a free from the
   range-write engine and a free from the epoch tracker, and reads the word.
   An allocation uses the word found by the summary find-first, which is
   registered.
2. Modify. For an allocation, find-first on the word picks the bit and
   clears it. A free sets its bit. The word is forwarded from the write one
   stage ahead when both address the same word.
3. Write back. The word is written, its summary bit is updated, and an
   allocated group loads the prefetch register.

No read is issued in a cycle with a write pending, so the RAM never needs a
second port. One free group is kept prefetched, so an allocation answers in
the cycle it is asked, and the next group is found a few cycles later. Free
and allocated counts are registers, and the quarantined count comes from
the epoch tracker.

5.2 Epoch tracker
-----------------

A lookup can hold a group pointer from its first-level read until it
retires. When the B response of a collapse write arrives, every lookup that
could have read the old pointer already holds a slot. The epoch tracker
stores the group with every stream's allocation sequence number in a
64-entry quarantine FIFO of flops, and a default-route marker the same way
without a group. Entries are reserved before they are pushed, and room is
reported while filled and reserved entries number fewer than 64.

Each stream has its own pointer into the FIFO. It loads the stored value of
the entry at its pointer into a register and compares it with its
registered retirement count in the next cycle, so a pointer moves at most
one entry every two cycles. The stream passes the entry once retirement is
at or past the stored value, judged on the 12-bit difference being below
half the sequence space. Only the entry at a stream's own pointer is
compared. Its stored value is never more than 1,024 ahead of retirement,
and retirement is never more than 136 past it (two per FIFO entry plus
eight), so the modular compare stays exact however long one stream is
held. An assertion checks those bounds. A single shared compare would wrap once
another stream retired more than 2,048 keys past it.

The head leaves once every stream has passed it. A group goes into a
one-entry return register toward the allocator, and a marker pulses
marker_done once. The quarantined count changes in the cycle of the push
and of the allocator's handshake, the same edges at which the allocator's
counts change, so allocated, free and quarantined groups sum to GROUP_COUNT
at every clock edge once the sweep is done. An assertion in the core checks
the sum.

6 Control and Status
====================

The control port's channels are the shared AXI4-Lite slave (aks_axil_slave)
that every block uses. It takes AW and W together, with one registered ready
raised in the cycle after both valids are seen with no write held, so a reset
never leaves half of a write taken to be paired with half of the next. It
performs the write once it is held and no B response waits, so the next
address and data can be taken while a response waits. A read is decoded once
its address is held and no R data waits. Single registers are decoded on the
full address, and register arrays by block.

The read multiplexer, the counters and the group-count snapshot are placed
in aks_cs_regs, below aks_ctrl_status. The event inputs
(keys taken, releases, statuses, lost groups and the group counts) are
registered before they reach the counters. In the decode cycle of a
GROUPS_FREE read the registered allocated and quarantined counts are loaded
into two snapshot registers, taken at the same edge as the free count being
returned, and reads of GROUPS_ALLOCATED and GROUPS_QUARANTINED return the
snapshot. Assertions check that a snapshot taken after ALLOC_READY sums to
GROUP_COUNT and that it holds until the next GROUPS_FREE read. STATUS.IDLE is
registered from the idle outputs of the intake and the range-write engine
and an empty command FIFO, and it is held low in the cycle in which a
command leaves the FIFO, so that a base register write right after a push
is refused. The command FIFO and the status FIFO are flop
FIFOs of 16 entries. The status FIFO counts an entry as occupied from its
reservation until its pop, and reports room from that count. A sticky
interrupt bit that is set in the cycle of its clearing write stays set, and
irq_o is registered.

The command sequence number is a 16-bit count of accepted pushes. The
default-route registers of VRFs beyond VRF_COUNT are constant zero.

7 Storage
=========

Arrays over 4,096 bits sit in RAM macros behind the wrappers. The table
below lists the arrays as built.

=============================  ==============  ============  ================================
Array                          Size            Wrapper       Access
=============================  ==============  ============  ================================
Slot tag and VRF               1,024 x 20      aks_ram_1r1w  Write at intake, read at release
Slot dest[7:0]                 1,024 x 8       aks_ram_1r1w  Write at intake, read at re-issue
Lane RAMs                      4 x 1,024 x 32  aks_ram_1r1w  Write from a lane, read at release
Group-pending FIFO             4 x 256 x 26    aks_ram_1r1w  One write, one read each
Free bitmap                    256 x 256       aks_ram_1rw   One read or write per cycle
=============================  ==============  ============  ================================

The platform's SRAM macros are single-port with no write mask, and its
register-file macros (128x64, 64x64, 32x46) have one read and one write
port. aks_ram_1r1w tiles register-file macros and aks_ram_1rw tiles SRAM
macros, each choosing the kind of least area. Arrays of 4,096 bits or less
are flops: the ID tables (4 x 256 x 15), the ID free vectors, the done bits
(1,024), the lane records (1,024 x 2), the request queues, the FIFOs of
responses of e (4 x 4 x 259) and the quarantine FIFO.

8 Timing
========

The clock period is 3.125 ns. At the slow corner a 32-bit add stage takes
1.1 ns, so a stage holds at most two such operations. Every top-level port
is driven from or captured into a register. The VALID and READY outputs and
irq_o pass one AND gate with the synchronized reset on the way out. The done
vector, the ID tables, the summary find-first and the range comparators are
read through registered stages. Lookup responses pass a register slice per
port between the read scheduler and the completion buffer (section 2.4).

Each beat operation that a range-write arbiter grants is registered before
it fans out to the read table or the four blind queues. The beat of each
port's share of a quad is formed from the write stage register with a
2-bit XOR of the registered port, and its data between the blind queue and
the AW and W register, with two 8-bit compares per entry. A context adds
the writes of a granted operation to its write count one cycle after the
grant, from a register, so the grant ends at that register and not in the
count's adder. Every wait for a zero count also checks the register. A
context's visit list stores, with each group, the group's share of the port
interleave, folded when the list is written. The port of a group read
from the list therefore needs no fold of the group between the context and
the arbiter. The port of a group read or fill quad of a longer-than-/24
command is folded from the context's group register. The write arbiter
does not use a quad's port, because a quad needs room in all four blind
queues, and its order register is updated one cycle after the report of a
response of e, from registered e_shown pulses. At each read port a compare
of RID with 252 steers an incoming beat into the R slice or the FIFO of
responses of e. It is the only logic between the RID input and a register.

9 Reset
=======

The reset synchronizer asserts the internal reset asynchronously and
releases it on the second clock edge after rst_ni rises. Control state is
reset, and RAM contents are not. Every VALID and READY output and irq_o is
gated with the synchronized reset net in aks_lpm, so no port presents a
transfer or takes one while the logic behind it is in reset. The gate
takes the net itself rather than a register, so the outputs fall as reset
asserts, even in a simulation whose registers start from random values and
are cleared only by the first clock edge. The completion buffer gates its
lane ready the same way. The allocator sweep starts when reset ends.

10 Protocol Models
==================

The update protocol was model-checked in Murphi before its RTL was written.
The models are in dv/lpm/murphi/, and ``make model`` runs them outside CI. The
table below gives the configurations and results of the last run.

====================  ==========================================  ==========  =========
Model                 Configuration                               States      Result
====================  ==========================================  ==========  =========
aks_update_protocol   Two lookups (one per stream), two groups,   4,462,220   No error
                      quarantine depth 2, command FIFO of 1, any
                      write may return SLVERR
aks_rmw_pipeline      Two contexts, write buffer of 2, blind      724         No error
                      queue of 2, three scripted scenarios of
                      four commands
====================  ==========================================  ==========  =========

10.1 Message-level model
------------------------

aks_update_protocol holds one first-level entry e of one VRF and two
groups. Lookups use address A, covered by a /28, or address B in the same
/24 outside it, and a /16 covers both. The group beats holding A and B are
written separately. Every command overlaps e, so one context is modelled.
The memory holds every request and answers in any order, and a write that
returns SLVERR may or may not have been applied. A response that a state
doesn't expect is an error.

It checks that every released result equals the match under a route set
that stood during the lookup, taking commands in push order, that a group
is never handed out or refilled while a lookup holds it, that a published
group is neither free nor quarantined, that allocated, free and quarantined
groups sum to the total, that quarantine entries and reservations fit the
FIFO, and that no context ends holding a reservation. The host and the key
source may stop at any time, and every end state must be idle, so every
reachable state can drain. This is not a fairness proof.

It leaves out the following:

* Two lookups, one per stream. A run with a second slot on stream 0 was
  stopped after 578 s and 38.2 million states with no error, so ordering
  within one stream's slot ring is left to the completion buffer tests.
* Sequence numbers are modelled by their meaning (the set of lookups taken
  before a quarantine push and not yet retired). The 12-bit modular compare
  is left to the epoch tracker's assertions and to the held-stream test.
* Read errors.
* The host keeps at most one route command and one default-route command
  outstanding.

10.2 Pipeline model
-------------------

aks_rmw_pipeline is a cycle model of the range-write read-modify-write
pipeline, in which one rule is one clock and every stage reads the state of
the previous edge. The table is two first-level beats of two entries each
and one group of two beats, reached from one entry. The memory answers any
read and returns any write response in any cycle and may refuse AW and W.
Every beat is taken to sit on its own port, so B responses keep their order
only within one beat and one AWID. Fill, pointer and collapse writes pass a
blind queue of their own, which AW and W take ahead of the write queue, and
a blind write and a read can be granted in one cycle. It checks that no write is lost, that the
pointer and collapse writes follow the B responses of the writes they
depend on, that overlapping commands never run together, that the
write-buffer entries match the reads and writes that own them, that the
modify stage never finds its write buffer or visit list full, and that
every command can complete.

It leaves out the following:

* The four write queues are one queue, the four blind queues are one
  queue, and two contexts stand for four.
* A read of e takes a write-buffer entry, which the RTL does not need.
* Lookups, memory errors, group exhaustion, the epoch tracker and the
  default route, which the message-level model covers.

10.3 Rules the models show are needed
-------------------------------------

Each rule below was removed in a copy of a model, and the checker found a
failing trace. The table names the rule and the top-level test that covers
the same case.

====  ==============================================  ==================================  ==============================
Id    Rule removed                                    Check that failed                   Top-level test
====  ==============================================  ==================================  ==============================
U1    Marker waits for earlier lookups                Result is a third value             update_default_third_value,
                                                                                          update_model_u1
U2    Quarantine entry waits for lookups              Group reused while a lookup holds   update_collapse,
                                                      it                                  update_held_stream
U3    Default-route command waits for idle contexts   Result is a third value             update_model_u3
U4    Context returns its reservation after a         Deadlock                            update_error_collapses
      collapse error
U6    Group quarantined only after the collapse       Published group quarantined         update_model_u6
      write's B
M1    WSTRB covers only changed entries               First-level entry lost a write      update_model_m1
M3    Pointer write waits for every fill B            Pointer written before the fill     Fill check of the update
                                                                                          monitor, in every update test
M4    Range hazard check                              Overlapping commands run together   update_model_m4
M5    Collapse write waits for the group writes' B    Collapse written before the group   update_model_m5
                                                      writes
M6    First-level read reserves visit-list places     Visit-list overflow                 update_wide_add
M7    Hazard compare sees the previous cycle's start  Overlapping commands run together   update_model_m4
====  ==============================================  ==================================  ==============================

The models also fixed these points, which the RTL follows:

* NO_GROUP is decided from the allocator's state when the group is needed,
  without waiting for quarantined groups.
* The collapse reserves its quarantine entry after every group beat has
  been read, and before it waits for the group's B responses.
* After a pointer write error, e points to the group when it is extended
  with that group index.
* Every first-level or group read needs a write-queue place before it
  issues, and every blind write a place in a blind queue, so the modify
  stage never stalls. A read of e never writes and needs no place.
* Groups to visit are taken only from entries inside the command's range.
* Pointer and collapse writes wait for the B responses themselves, because
  the beats of one context go to different ports and AXI ordering by ID
  does not help.

11 Test Plan
============

Top-level tests are listed in dv/lpm/dv.mk by build and seed. ``make coverage``
reruns a subset of them, listed in dv/lpm/coverage.mk, in Verilator. It fails
unless line and branch coverage of the RTL each reach 90% and every cover
point below is hit at least once. Exclusions and their reasons are kept in
dv/lpm/coverage_waivers. The cover points are written in dv/lpm/cover/ and bound
into the RTL modules, so the RTL itself carries none.

11.1 Lookup path and status codes
---------------------------------

The cover points below check that the tests reach the busy and error cases
of the lookup path and every status code.

=========================  ====================================================  ==============================
Cover point                Condition                                             Test (build)
=========================  ====================================================  ==============================
lanes_all_taken_c          Every lookup response lane delivers a beat to the     static_direct (single)
                           completion buffer in one cycle
group_pushes_together_c    Two or more lookup response lanes push a slot into    slverr_first (single)
                           the group-pending FIFO in one cycle
group_reissue_single_c     A group read is re-issued                             slverr_first (single)
group_reissue_vrf_c        A group read is re-issued                             backpressure (vrf)
result_backpressure_c      A result waits with TREADY low                        backpressure (vrf)
result_hit_c               A result with status hit is taken                     static_direct (single)
result_miss_c              A result with status miss is taken                    static_direct (single)
result_memory_error_c      A result with status memory error is taken            slverr_first (single)
rresp_error_c              A read returns an RRESP other than OKAY               slverr_first (single)
bresp_error_c              A write returns a BRESP other than OKAY               update_publish_error (single)
id_pool_exhausted_c        A read waits because every pooled AXI ID of its port  update_id_exhaustion (single)
                           is in flight
entry_read_ahead_c         A read of e takes the AR while a lookup or update     update_bound_reads (single)
                           read waits
status_ok_c                A command ends with OK                                update_default_route (single)
status_bad_command_c       A command ends with BAD_COMMAND                       update_bad_commands (single)
status_not_found_c         A command ends with NOT_FOUND                         update_bad_commands (single)
status_no_group_c          A command ends with NO_GROUP                          update_exhaustion (16 groups)
status_memory_error_c      A command ends with MEMORY_ERROR                      update_group_read_error
                                                                                 (single)
collapse_c                 A collapsed group enters quarantine                   update_model_m5 (single)
groups_exhausted_c         The allocator is ready and has no free group          update_exhaustion (16 groups)
default_route_set_c        A default-route register is written valid             update_default_route (single)
default_route_removed_c    A default-route register is cleared                   update_default_route (single)
=========================  ====================================================  ==============================

11.2 Update path
----------------

The cover points below check that the tests reach the full queues, waits,
errors and resets of the update path. They read the issue state, the
context states, FIFO levels and error flags.

==========================  ===================================================  ==============================
Cover point                 Condition                                            Test (build)
==========================  ===================================================  ==============================
range_hazard_wait_c         The command held at the head of the command FIFO     update_model_m4 (single)
                            overlaps a busy context for two cycles or more
contexts_all_busy_c         All four contexts are busy                           update_fifo_full (single)
visit_list_full_c           A context holds four first-level beats of groups     update_visit_full (single)
                            to visit
collapse_quarantine_full_c  A collapse waits for a quarantine entry while the    update_quarantine_full (vrf)
                            quarantine FIFO is full
command_push_refused_c      A CMD_PUSH write gets SLVERR because the command     update_fifo_full (single)
                            FIFO holds 16 commands
status_fifo_full_c          The status FIFO holds 16 statuses                    update_fifo_full (single)
marker_retire_wait_c        A default-route marker has waited 16 cycles or more  update_default_route (single)
                            for earlier lookups to retire
reset_in_flight_c           Reset is asserted while a context is busy            update_reset (single)
fill_write_error_c          A fill write of a group-creating add returns an      update_access_errors (single)
                            error
pointer_write_error_c       A pointer write returns an error                     update_publish_error (single)
recheck_read_error_c        The read of e after a failed pointer or collapse     update_publish_error (single)
                            write returns an error
blind_order_c               A blind write goes ahead of a waiting one of a       update_bound_fill (single)
                            lower-numbered context
urgent_lane_c               The modify stage takes a lane whose port holds a     update_bound_reads (single)
                            response of e while another lane holds an update
                            response
==========================  ===================================================  ==============================

The marker bound of 16 cycles is used because a marker passes an empty
epoch tracker in about five cycles, so only a longer wait shows lookups
still in flight.

12 Build Status
===============

Every unit described here is built. Tests that fail, targets not yet met and
features not yet built are listed in dv/lpm/known_issues.txt.

12.1 Release 1.0
----------------

Release 1.0 is the RTL that the BUILD register reports as version 0x0100.
The following were run on that RTL, each to a pass:

* make ci: lint, elaboration, every unit and top-level test of both builds
  in both simulators, coverage with its cover points, the formal proofs and
  the mutants.
* make synth: both tops at full size.
* make pnr: synthesis, placement and routing of both tops whole at full
  size, the check of the layout reports at both corners, the equivalence of
  each routed netlist with its RTL, and static_group and the reset from X on
  each synthesized netlist.
* make equiv-synth: the equivalence of each synthesized netlist with its RTL.
* make exhaustion-full: group exhaustion at 65,536 groups.

make model, which checks the Murphi models of the update protocol rather
than the RTL, passed on the models as released.

The following were not run or not checked:

* Gate-level simulation of the routed netlists, and gate-level simulation
  with back-annotated delays. The gate-level tests run on the synthesized
  netlists with the platform's cell models and no delay file.
* The platform's RAM macros have no behavioural model, so the macro
  wrappers are simulated against the models of dv/common/gls, which are written to
  the assumptions listed in dv/lpm/known_issues.txt (ram_macros).
* The equivalence checks run with the checker's control-signal rule off,
  because the platform's flip-flops with asynchronous reset have only an
  inverted output (tools/README.rst).
* Formal proofs cover the units and sizes listed in dv/lpm/formal/README.rst.
  The rest is checked in simulation.
* A fill held behind range updates of the other three contexts can miss the
  update latency target (section 4.5). The case was worked through the
  design, and no test runs it.

12.2 Since release 1.0
----------------------

After release 1.0 the range-write engine was changed so that update reads
and blind writes have arbiters and stages of their own, each port has a
blind queue that AW and W take first, and the read of e takes no
write-queue place (sections 4.3 and 4.5). The fill held behind range
updates of the other contexts, the last item above, no longer misses the
target, and update_fill_contention runs the case. The following were run on
the changed RTL, each to a pass:

* make ci: lint, elaboration, every unit and top-level test of both builds
  in both simulators, coverage with its cover points, the formal proofs and
  the mutants.
* make synth: both tops at full size.
* make pnr: as for release 1.0.
* make model, with the pipeline model of section 10.2 changed to hold the
  blind queue.

The following were not run on the changed RTL: make equiv-synth and make
exhaustion-full. The cases of section 4.5 whose bound is above the target are listed
in dv/lpm/known_issues.txt.

12.3 Release 1.1
----------------

Release 1.1 is the RTL that the BUILD register reports as version 0x0101.
It adds to the RTL of section 12.2 a queue, four AXI IDs and a response
FIFO of their own for the reads of e at each read port, the order of blind
writes by the first RVALID of each context's read of e, and a modify stage
that takes update beats in the order in which their lanes showed them, with
urgent lanes first among beats shown together (sections 2.2, 2.4, 4.3 and
4.5). The worked update latency bound is 63 cycles in its worst case, within
the target of 64. The review of the change (Aksu-LPM Design Review, section
5) found a lookup behind a waiting update beat at L + 18 under the first
arbitration of the modify stage; the order of showing was then adopted, and
lookup_latency_urgent measured 17 before it and 15 after it. The control
port is built on the shared AXI4-Lite slave of rtl/common (section 6). The
following were run on this RTL, each to a pass:

* make ci as a whole (lint, test, elab, coverage, formal and mutants of
  every block), with update_bound_fill, update_bound_reads and
  lookup_latency_urgent in both builds and both simulators, and all 30 rows
  of the mutant table (28 killed, the 2 waivers as before).
* make model, with the pipeline model of section 10.2 changed to order the
  fills by the answer of each context's read of e, on the RTL before the
  change of the modify stage, which the model does not describe.
* make synth, and the layout, the equivalence check of each routed netlist,
  static_group and reset from X on each synthesized netlist (the targets of
  make pnr), and make equiv-synth, for both tops at full size.

Before the change of the modify stage, update_random on seed 134 in
Verilator ran 2.04 million cycles, past the cycle watchdog of 2 million, and
passed once its watchdog was raised to 3 million, for the reason given in
the test's source.

The following were not run or not checked on this RTL:

* make exhaustion-full.
* Gate-level simulation of the routed netlists, as for release 1.0.
* The path of reads of e in the read port has no formal proof, and is
  checked in simulation only.
* No directed test holds ARREADY low while four commands start, or one
  port's AWREADY low for long, the cases of review rows 25 and 26. Their
  bounds are checked by assertions under the usual ready backpressure.
* A lookup with two or more update beats ahead of it on its port missed
  the lookup latency target on this RTL (section 12.4).

12.4 Release 1.2
----------------

Release 1.2 is the RTL that the BUILD register reports as version 0x0102.
It adds to release 1.1 a FIFO of update beats beside the lookup response
register at each read port (section 2.2), so update beats no longer delay a
lookup, and a control port that takes the AW and W of a write in one cycle
(section 6), so a reset of the block between them no longer shifts later
writes. The changed read path was reviewed as recorded in the Aksu-LPM
Design Review, section 6. The following were run on this RTL, each to a
pass unless stated:

* make ci as a whole, through the continuous-integration entry on a clean
  clone, with the new tests lookup_behind_updates (L + 12 with one to eight
  update beats ahead), axil_reset_split and lookup_behind_lookups in both
  builds. lookup_behind_lookups failed on this RTL.
* make synth, and the layout, the equivalence check of each routed netlist,
  static_group and reset from X on each synthesized netlist (the targets of
  make pnr), and make equiv-synth, for both tops at full size.
* The proofs of the read port (read-ID lifetime at 4 and 8 IDs, with the
  lookup beat free to pass update beats) in make formal.

The following were not run or not checked on this RTL:

* make exhaustion-full and make model. The models do not describe the read
  port.
* Gate-level simulation of the routed netlists, as for release 1.0.
* A lookup whose beat contends with other lookup beats for its
  completion-buffer bank can miss the lookup latency target (design review
  rows 29 to 31), and no design change for it is made.

12.5 Release 1.3
----------------

Release 1.3 is the RTL that the BUILD register reports as version 0x0103.
It replaces the four result banks of the completion buffer, each of which
took one lane per cycle, by a result RAM per lane with a lane record per
slot, and the four re-issue FIFOs by one group-pending FIFO that takes a
push from every lane in a cycle (section 2.3). No lookup beat waits for
another, so an unblocked direct-entry lookup takes L + 12, or L + 13 in
aks_lpm_vrf. Each top has 12 more register-file macros. The change was
reviewed as recorded in the Aksu-LPM Design Review, section 7. The following
were run on this RTL, each to a pass:

* make ci as a whole, through the continuous-integration entry on a clean
  clone, with the new test lookup_bank_burst (L + 12 in both builds, which
  failed on release 1.2 at up to L + 23) and lookup_behind_lookups, which
  holds its unblocked lookups to L + 16 and reports its blocked ones.
* make synth, and the layout, the equivalence check of each routed netlist,
  static_group and reset from X on each synthesized netlist (the targets of
  make pnr), and make equiv-synth, for both tops at full size.
* The completion-order proofs at 8 slots for one and two streams in make
  formal, over the lane RAMs and the group-pending FIFO.

The following were not run on this RTL:

* make exhaustion-full and make model. The models do not describe the
  completion buffer's storage.
* Gate-level simulation of the routed netlists, as for release 1.0.
