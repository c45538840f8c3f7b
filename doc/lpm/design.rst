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
                                         routing, RRESP capture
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
lk_rsp[p]   Scheduler, completion buffer  One lane per port, valid and ready,
                                          through a register slice per lane
up_rsp[p]   Scheduler, range-write        One lane per port, valid and ready
release     Completion buffer, intake     One pulse per released slot, returns credit
cmd         Control, range-write          Valid and ready at the command FIFO head
st          Range-write, control          Reserve while room, then push (never refused)
rsv, push   Range-write, epoch tracker    Reserve by valid and ready, push never refused
free        Epoch tracker and range-      Valid and ready into the allocator
            write, allocator
==========  ============================  ==========================================

A response lane that is not accepted stalls only its own port's R channel.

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
granted, an ID is available and the AR register slice has room. An
assertion checks that a waiting queue is passed over at most twice.

The ID pool (aks_rs_id_pool) keeps a 256-bit free vector and one prefetched
ID in a register, refilled by a find-first tree. The ID table (kind, slot or
update tag, lane) is written at issue and held in flops.

The R channel passes three registered stages:

1. The R register slice, whose registered ready is RREADY.
2. The ID table read. The beat captures its kind, label and lane from the
   table, and its ID returns to the pool in the same cycle. The ID is never
   freed at the R handshake itself, because a waiting AR could then take it
   and rewrite the table entry before the beat was labelled.
3. Lane select and the response register, which drives the lookup lane or
   the update lane of the port and holds until it is accepted.

The lookup lane then passes a full-throughput register slice in aks_lpm
before it reaches the completion buffer. The slice accepts a beat whenever
it has room, so the deadlock rule of section 3 still holds, and it keeps the
lane select out of the completion buffer's done-bit decode.

Any RRESP other than OKAY sets the error flag. An assertion checks that
RLAST is high with every beat.

2.3 Completion buffer
---------------------

aks_cpl_buf banks its result storage four ways on slot bits [1:0]. Each bank
has a round-robin arbiter over the four response lanes, and a lane that
loses keeps its beat and stalls only its own port. The winning response is
decoded in the same cycle:

* A first-level entry with valid and extended set goes to the bank's
  re-issue FIFO as (slot index, group).
* A group entry with valid and extended set, or any error, is a memory
  error.
* Anything else is final. The outcome (error, valid, depth, data) is
  written into the bank's 256 x 32 RAM and the slot's done bit is set.

The re-issue path (aks_cb_reissue) has one RAM FIFO (aks_cb_ram_fifo,
256 x 24) per bank, so every slot of a bank fits and it never overflows. A
round-robin arbiter pops one bank per cycle, the slot's dest[7:0] is read
from a 1,024 x 8 RAM, and the group request is registered with its port
before it is offered on the grp link.

Each stream has a head pointer and a registered head-ready bit. When a
release is granted, the bit is reloaded from the done bit of the slot after
the head, so a stream can release in consecutive cycles. A round-robin
arbiter grants one release per cycle among streams whose head is ready and
whose output FIFO has room. The grant reads the slot's tag and VRF
(1,024 x 20 RAM) and the outcome. In the next cycle an invalid entry is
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
5 + L       Lane select, response register
6 + L       Lookup response slice between the units
7 + L       Bank arbitration, bank write, done bit
8 + L       Head-ready bit
9 + L       Release grant, RAM read
10 + L      Default route, output FIFO push
11 + L      Output FIFO into the output slice
12 + L      Result TVALID
==========  ==================================================

The total of L + 12 cycles meets the target of L + 16 with four cycles of
margin. The slice at 6 + L keeps the read port's lane select out of the
done-bit decode, whose fan-out covers every slot of a bank. The latency test
checks it on every unblocked direct-entry lookup.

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
  group read lands in the re-issue FIFO, which has room for every slot of
  its bank.
* An update read of a first-level or group beat owns a place in the write
  queue of its beat's port, taken when it issues, and the modify stage
  accepts one update response every cycle without waiting. A read of e never
  writes, so it owns no place.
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

Two round-robin arbiters among the contexts take beat operations, one for
update reads and one for blind writes (fill, pointer and collapse). A
context offers one operation at a time, so at most one of them grants it,
and a cycle can grant one read and one blind write. Each arbiter feeds a
stage of its own, a register that holds the granted operation and its
context number. The context counts the operation as issued from the cycle
of its grant, so a granted operation always completes, even after its
context has seen an error.

From the read stage a read passes a register slice into the read
scheduler's update queue, and its beat, port, kind and lanes are written
into a read table indexed by the read tag. The read arbiter grants nothing
while the read stage is held by a full slice.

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

The modify stage (aks_rw_modify) takes one update response per cycle,
round-robin over the four response lanes, and registers it. It applies the
context's rule to the lanes of the command's range only, so a neighbouring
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
CMD_PUSH write. The figures assume that the add starts in an idle context
as soon as it reaches the FIFO head, with no default-route command waiting
at the issue stage, and that the memory holds ARREADY, AWREADY and WREADY
high. The conditions of the Interface Specification, section 10, don't
exclude these holds.

=============================================================  ======
Step                                                           Cycles
=============================================================  ======
Host write performed, command pushed into the command FIFO     1
FIFO head loaded into the issue register                       1
Range overlap registered, command started in a context         2
Read arbitration, read of e                                    1
Read stage and update read slice into the port's update queue  2
Queue arbitration, ID and AR register slice, AR handshake      2
ID table read, lane select and response register               2
Modify stage lane arbitration and outcome register             2
Report of e to the context                                     1
Allocation from the prefetch register                          1
Eight fill quads granted, one per cycle                        8
Write stage, blind queue and AW register of the last fill      3
B register, count returned to the context                      1
Write count seen at zero                                       1
Write arbitration, pointer write                               1
Write stage, blind queue and AW register of the pointer write  3
Lookup reads ahead of the read of e at AR and in the R path    5
Total                                                          37
=============================================================  ======

Without contention the add takes 32 cycles beyond its memory latencies.
The last row is an allowance for lookups at the specified load, not a
bound. The contention that other contexts can add is bounded as follows.

* Fill and pointer writes. They share their arbiter, their stage and the
  blind queues only with the blind writes of other contexts. Update reads
  have their own arbiter and stage, a modify-stage write never enters a
  blind queue, and the write unit loads a blind write ahead of a
  modify-stage write. With AWREADY and WREADY high a blind queue is emptied
  one entry per cycle, so it holds at most one entry besides the write in
  the write stage, and its room check never fails. The write arbiter is
  round robin over four contexts, so each quad and the pointer write waits
  for at most three other blind writes. The eight quads are therefore
  granted within 8 + 3 x 8 = 32 cycles and the pointer write within 4, and
  within 8 and 1 when no other context has a blind write. Update reads and
  modify-stage writes of other contexts never delay them.
* Read of e to its AR handshake. It never waits for write-queue room. Ahead
  of it can be at most ten update reads of other contexts: three granted
  before it by the read arbiter, one in the read stage, two in the update
  read slice and four in its port's update queue. Each takes one AR turn of
  its port before the read of e moves on. The read scheduler's arbiter
  serves the update queue in the next AR when no lookup read waits, and in
  the third AR at worst. The read stage and the slice are shared by the
  four ports, so lookups on any port that the other contexts read can slow
  it, not only lookups on the port of e.
* Response of e to the modify stage. Beats further back in the memory
  delay its first RVALID and count as memory latency. After its first
  RVALID at most four beats are ahead of it in its port's R path (the R
  slice, the ID table stage and the response register). Each waits at most
  four cycles for the modify stage's lane arbiter, or a lookup beat for its
  bank in the completion buffer, and the response of e waits at most three
  more, 19 cycles in all.

These sources can act on one add together. The table below sums those that
can.

=====================================================  =======  ======
Case                                                   Cycles   Target
=====================================================  =======  ======
One add, lookups at the specified load                 37       64
Three other adds fill at once, all reads of e          62       64
answered in one cycle (32 + 3 + 24 + 3)
Other contexts run range updates, one AR turn per      61       64
read ahead (32 + 10 + 19)
Three other adds fill at once, and the response of e   75       64
waits behind four lookup beats that lose their bank,
so its fill is the last to start (32 + 40 + 3)
Lookups keep both lookup queues of a port busy that    79       64
the update reads of other contexts use, ten reads
ahead of the read of e (32 + 28 + 19)
=====================================================  =======  ======

In the fourth case the other adds' reads of e are answered just as the
response of e leaves a congested R path, so their reports come first and
the add's eight quads follow the other 24. With two other adds instead of
three the same case gives about 66 cycles. Round robin cannot meet the
target there, because with four fills at once 24 of the 32 spare cycles go
to the other fills' port bandwidth. The fourth and fifth cases are above the
target, and dv/lpm/known_issues.txt lists them.

The measured figures are the worst of make test. The update_latency_40 and
update_latency_250 tests measure 33 to 34 cycles in both builds, and the
adds of update_throughput 33 to 36. The update_fill_aligned test answers the
reads of e of four adds in the same cycle and measures 57 cycles in both
builds. The update_fill_overlap test pushes two and four adds back to back
at a fixed memory latency of 100 cycles, and their fills don't meet, so it
measures 34 to 35 cycles. The
update_fill_contention test runs three range adds of /25 to /28 in existing
groups beside each group-creating add, with every group read changing its
beat. Their first eight group reads each are answered one cycle after the
read of e, which then meets their modify-stage writes, or one cycle before
it, so that the response of e waits behind theirs. It measures at most 33
cycles in the first kind of round and 48 in the second, where the response
of e waits at the modify stage. Before the read and write arbiters were
split, the same test measured 76 and 77 cycles in the two builds. No test
runs the fourth or fifth case.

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
that every block uses. It captures AW and W separately and performs the write
once both are held and no B response waits, so the next address and data can
be taken while a response waits. A read is decoded once its address is held
and no R data waits. Single registers are decoded on the full address, and
register arrays by block.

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
Result banks                   4 x 256 x 32    aks_ram_1r1w  Write from a lane, read at release
Re-issue FIFOs                 4 x 256 x 24    aks_ram_1r1w  One write, one read each
Free bitmap                    256 x 256       aks_ram_1rw   One read or write per cycle
=============================  ==============  ============  ================================

The platform's SRAM macros are single-port with no write mask, and its
register-file macros (128x64, 64x64, 32x46) have one read and one write
port. aks_ram_1r1w tiles register-file macros and aks_ram_1rw tiles SRAM
macros, each choosing the kind of least area. Arrays of 4,096 bits or less
are flops: the ID tables (4 x 256 x 15), the ID free vectors, the done bits
(1,024), the request queues and the quarantine FIFO.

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
queues.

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
bank_conflict_c            Two or more response lanes want one completion-       static_direct (single)
                           buffer bank in one cycle
group_reissue_single_c     A group read is re-issued                             slverr_first (single)
group_reissue_vrf_c        A group read is re-issued                             backpressure (vrf)
result_backpressure_c      A result waits with TREADY low                        backpressure (vrf)
result_hit_c               A result with status hit is taken                     static_direct (single)
result_miss_c              A result with status miss is taken                    static_direct (single)
result_memory_error_c      A result with status memory error is taken            slverr_first (single)
rresp_error_c              A read returns an RRESP other than OKAY               slverr_first (single)
bresp_error_c              A write returns a BRESP other than OKAY               update_publish_error (single)
id_pool_exhausted_c        A read waits because every AXI ID of its port is in   update_id_exhaustion (single)
                           flight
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
