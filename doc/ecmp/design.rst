==========================================
Aksu-ECMP Microarchitecture
==========================================

1 Structure
===========

aks_ecmp is one pipeline of eight stages that never stalls. A request, or a
bubble that carries a command or a step of the sweep after reset, enters at
stage I and leaves at stage R eight cycles later. The flow hash runs in
stages H and S, the group descriptor is read at H and turned into a bucket
index by X and Y, the activity bits are read, merged and written from Y to
R, and the bucket is read at B. Every table is a RAM macro behind the
repository's RAM wrappers. The block has one clock and one reset
synchronizer.

.. code-block:: text

     request stream (128-bit TDATA, 32-bit TUSER)                             result stream (64 bit)
           |                                                                             ^
           v                                                                             |
    +-------------+    +-------------+    +----------------+    +-----------+    +-------+------+
    |   intake    |    |  flow hash  |    |  group stage   |    |  bucket   |    | result stage |
    | I: credits, |--->| H: CRC-32C  |--->| H: descriptor  |--->| B: bucket |--->| R: result,   |
    |    bubbles, |    | S: seed mix |    |    RAM         |    |    RAM    |    |    FIFO      |
    |    sweep    |-+  +-------------+    | X: offset      |    +-----^-----+    +--^-----+--+--+
    +---^-----^---+ |                     | Y: bucket      |          | idle        |     |  |
        |     |     +-------------------->|                |    +-----+-----+       |     |  |
        |     |                           +-------+--------+    | activity  |  row  |     |  |
        |     |                                   +------------>| Y to R:   |-------+     |  |
        |     |                                                 | merge and |             |  |
        |     |                                                 | forward   |             |  |
        |     |                  credit return                  +-----------+             |  |
        |     +---------------------------------------------------------------------------+  |
        | bubbles                                                                            |
    +---+------------+                     done, ACTIVE and payload                          |
    | command engine |<----------------------------------------------------------------------+
    | FIFO, ages,    |
    | issue, status  |
    +---+------------+
        | statuses
    +---+--------------+
    | control/status   |<== AXI4-Lite
    +------------------+==> irq_o

1.1 Units
---------

The table below gives each unit's module and job.

===================  =================  ==================================================
Unit                 Module             Job
===================  =================  ==================================================
Request intake       aks_ecmp_intake    Request handshake, result credits, bubble
                                        insertion and forcing, the sweep after reset
Flow hash            aks_ecmp_hash      Field enables, fragment rule, CRC-32C at H, seeded
                                        mix at S
Group stage          aks_ecmp_group     Descriptor RAM, offset by multiply and shift at X,
                                        bucket index and group check at Y
Activity             aks_ecmp_activity  Activity RAM, read-modify-write with forwarding,
                                        READ_ACTIVITY payload and clear, the idle bit of
                                        WRITE_BUCKET_IF_IDLE
Bucket stage         aks_ecmp_bucket    Bucket RAM, reads for requests, plain and
                                        conditional writes for commands
Result stage         aks_ecmp_result    Result build, result FIFO, credit return, command
                                        completion
Command engine       aks_ecmp_update    Command FIFO, validation, bubble issue and forcing,
                                        status credit, statuses in order
Control and status   aks_ecmp_ctrl      Register map, staging registers, status FIFO,
                                        event counters, interrupt
===================  =================  ==================================================

Types, widths, the register map and the derived pipeline sizes come from
aks_ecmp_pkg. The top, aks_ecmp, also holds the reset synchronizer and the
gate that holds every handshake output low while the synchronized reset is
asserted.

1.2 Shared primitives
---------------------

The logic that Aksu-ECMP has in common with Aksu-ACL, and in part with
Aksu-LPM, sits in rtl/common as parameterized primitives, listed in the table
below.

==================  ===================  =================================================
Primitive           Used by              Job
==================  ===================  =================================================
aks_axil_slave      Control and status   AXI4-Lite channels, one write strobe and one read
                                         strobe per access toward the register map
aks_bubble_intake   Request intake       Credit count and flag, request ready, bubble
                                         taken in a cycle without a request handshake
aks_cmd_queue       Command engine       Command FIFO with ages, forcing after
                                         UPDATE_WAIT, status credit, status fields of the
                                         commands in flight
aks_status_fifo     Control and status   Status FIFO with its level and free count
aks_fifo            Result stage         Result FIFO
aks_ram_1rw         Group and bucket     Descriptor and bucket RAMs
                    stages
aks_ram_1r1w        Activity             Activity RAM
aks_reset_sync      Top                  Reset synchronizer
aks_assert.svh      Every module         Assertion macros
==================  ===================  =================================================

1.3 Links between units
-----------------------

The links between units are given below. The pipeline links have no ready,
because the pipeline never stalls.

==============  ==========================  ====================================================
Link            From, to                    Content
==============  ==========================  ====================================================
Stage I slot    Intake, hash and group      i_slot (valid, bubble, op, tag), i_flow (13 flow
                                            bytes), i_fragment, i_group (the request's group
                                            index), i_index and i_data (a bubble's index and
                                            64-bit data)
x_hash          Hash, group                 Hash of the slot in stage X, registered
Stage Y slot    Group, activity and bucket  y_slot, y_group_ok, y_bucket (base + offset for a
                                            request, the bubble's index for a bubble) and y_data
                                            (the bubble's data)
b_idle          Activity, bucket            Merged activity bit clear, for the
                                            WRITE_BUCKET_IF_IDLE in stage B
Stage R slot    Bucket, result              r_slot, r_group_ok, r_bucket_index, r_bucket (the
                                            RAM read) and r_active (a WRITE_BUCKET_IF_IDLE that
                                            wrote nothing)
r_row           Activity, result            The merged row of a READ_ACTIVITY, before its clear
credit_return   Result, intake              One registered pulse per result handshake
issue           Command engine, intake      Valid, force and the validated bubble
done            Result, command engine      One pulse per command bubble leaving R, with ACTIVE
                                            and the payload
status          Command engine, control     Status push, at most one per cycle, and the free
                                            places of the status FIFO
cmd_push        Control, command engine     Command with its staging copy, pushed only while the
                                            command FIFO has room
ready           Intake, all                 The sweep after reset has ended
==============  ==========================  ====================================================

2 Pipeline
==========

2.1 Stages
----------

The stages are given below, with the cycle in which a slot whose handshake
is in cycle 0 holds each stage.

=====  =====  ===========  ===============================================================
Stage  Cycle  Unit         Work
=====  =====  ===========  ===============================================================
I      0      Intake       Request handshake, or a bubble taken in a cycle without one,
                           or a sweep step. Slot, flow bytes, fragment bit, group, index
                           and data registered.
H      1      Hash         Field enables and fragment rule, CRC-32C over 13 bytes,
                           registered. SET_HASH writes the field enables.
H      1      Group        Descriptor RAM read at the group index, or written by
                           WRITE_GROUP or a sweep step. Group index range check.
S      2      Hash         (crc XOR seed) x 0x9E3779B1, bits 31:16 registered as the
                           hash. SET_HASH writes the seed.
S      2      Group        Descriptor RAM data, registered with the range check
X      3      Group        Offset (hash x size) >> 16, a 16 x 13 multiply, registered
Y      4      Group        Bucket index base + offset and group check, to the units
                           downstream
Y      4      Activity     Row read at bucket >> 6 (A0)
A1     5      Activity     Row data. Slot and bucket index registered in both units.
B      6      Activity     Merge with forwarding, the slot's change to the row, idle bit
B      6      Bucket       Bucket RAM read for a request, written by WRITE_BUCKET, by
                           WRITE_BUCKET_IF_IDLE when idle, or by a sweep step
R      7      Bucket       Bucket RAM data
R      7      Activity     Row written
R      7      Result       Result built and pushed into the result FIFO. A command
                           bubble raises done with ACTIVE and its payload.
-      8      Result       Result at the FIFO head, m_res_tvalid_o high
=====  =====  ===========  ===============================================================

A bubble passes the same stages as a request and writes each piece of state
in the stage where requests read it (section 3.1). It pushes nothing into the
result FIFO. A rejected command travels as op OP_NONE with index 0 and
touches nothing.

2.2 Latency budget
------------------

A request's result is at the head of the result FIFO, and valid on the
stream, in cycle 8 when the result stream is ready and no older result
waits. The target is 16 cycles. Bubbles take a slot of their own and never
delay a request already accepted, so the latency holds with commands running
too.

2.3 Credit loop
---------------

The intake holds 16 credits, and the result FIFO has 16 places, so every
request in flight has a place to land. The loop of one credit, with the
result stream ready, is given below.

=====  =========================================================================
Cycle  Step
=====  =========================================================================
0      Request handshake. The credit count and its non-zero flag, both
       registers, are loaded without the credit.
8      Result valid at the FIFO head and taken by the stream
9      credit_return pulse, registered from the result handshake
10     Credit count and flag hold the credit again, so a handshake in this
       cycle can use it
=====  =========================================================================

A credit is away for 10 cycles (CREDIT_LOOP in aks_ecmp_pkg), so 10 credits
would keep one request per cycle with the result stream always ready. The 16
credits and places leave 6 spare, so the request stream also keeps full rate
through a result stall of up to 6 cycles. The registered return and credit
flag keep the result handshake and the credit adder out of the ready path.

2.4 Hash
--------

The CRC of the 13 flow bytes is a fixed XOR network. Each of the 32 CRC bits
is the XOR of the initial value's contribution (a constant) and of a subset
of the 104 input bits, so stage H is about eight levels of two-input XOR
after the field-enable and fragment AND gates. The constant folds the initial
value and the final XOR into the network. Only the low 32 bits of the product
of stage S are needed, and of those only bits 31:16 are kept, so the
multiplier drops every partial product above bit 31.

The CRC network is checked against a bit-serial model in the hash unit's
own testbench (section 8.2), with the published CRC-32C check value as the
first case.

2.5 Bucket index
----------------

Stage X forms (hash x size) >> 16 from the registered hash and the
descriptor's 13-bit size. The product is below 2^28, because the size is at
most 4,096, and the offset is its bits 27:16 (4,095 at most). Stage Y adds
the 14-bit base. No divide is needed, and the offset is below the size by
construction (Aksu-ECMP Interface Specification, section 3.3). y_group_ok is
set for a request whose group index is below GROUP_COUNT and whose
descriptor is valid.

3 Bubbles
=========

3.1 Where state is read and written
-----------------------------------

Each piece of table state is read by requests in one stage and written by
bubbles only in that same stage. A request ahead of a bubble therefore reads
the old state in every stage, and a request behind it reads the new state in
every stage. The table below places each piece.

=================  ==================  ============  =============  ================================
State              Storage             Read by       Written by     Bubble operations
                                       requests      bubbles
=================  ==================  ============  =============  ================================
Field enables      Flops in the hash   H             H              SET_HASH
Seed               Flops in the hash   S             S              SET_HASH
Descriptors        Descriptor RAM,     H             H              WRITE_GROUP, sweep
                   one port
Activity rows      Activity RAM, one   Y read, B     Y read, B      READ_ACTIVITY,
                   read and one write  merge, R      merge, R       WRITE_BUCKET_IF_IDLE, sweep
                   port                write         write
Buckets            Bucket RAM, one     B             B              WRITE_BUCKET,
                   port                                             WRITE_BUCKET_IF_IDLE when the
                                                                    merged bit is clear, sweep
=================  ==================  ============  =============  ================================

SET_HASH writes the enables at H and the seed at S from the same bubble, so
a request one slot behind it uses both new values and a request one slot
ahead both old values. A bubble makes no descriptor read, so the one-port
descriptor RAM is free for its write at H, and a bubble makes no bucket read,
so the bucket RAM is free at B. Every RAM write is a whole word.

A region switch is safe for the same reason. A request that used the old
descriptor at H is ahead of the switching WRITE_GROUP, and so ahead of every
later bubble, and it reads its bucket at B before any later WRITE_BUCKET
reaches B.

3.2 Sweep
---------

When the reset ends, the intake issues sweep_length(GROUP_COUNT,
BUCKET_COUNT) bubbles of op OP_SWEEP in consecutive cycles, with indexes 0,
1, 2 and so on. Sweep step i writes descriptor i to zero at H when i is below
GROUP_COUNT, and bucket i to zero at B and activity row i >> 6 to zero at R
when i is below BUCKET_COUNT. A row is written 64 times, which costs nothing,
because the sweep runs at one step per cycle in any case. ready rises in the
cycle after the last step is issued, which is cycle sweep_length counted from
the first cycle after reset. Until then the intake holds s_req_tready_o low
and the command engine holds its commands, so no request or command meets a
RAM that has not been cleared, and the sweep needs no write port or
multiplexer of its own. Sweep steps raise no done, take no status credit and
are not counted as bubbles. At the shipped size the sweep takes 8,192 cycles.

3.3 Issue and forcing
---------------------

The command engine validates the command at the head of its FIFO
combinationally and offers it as a bubble while ready is set and a status
credit is free. The bubble carries the op, the index (the group, the bucket,
or the row's first bucket, row << 6) and 64 bits of data (the descriptor, the
bucket, the clear mask, or the field enables above the seed). A rejected
command is offered with op OP_NONE and index 0. The intake takes the bubble
in any cycle without a request handshake.

Each command FIFO place has a saturating age, which reads 0 in the cycle
after the push and shifts down with the FIFO on a pop. When the head is
issuable and its age has reached UPDATE_WAIT, issue_force is raised and the
intake holds s_req_tready_o low, so the bubble is taken in that cycle. The
force stays on while a command remains issuable, so the waiting commands
follow back to back. It ends when the FIFO is empty or the status credit runs
out.

3.4 Completion and status credit
--------------------------------

When a bubble is taken, the command queue keeps its sequence number, opcode,
index and code as the status fields of a command in flight. When the result
stage raises done for a command bubble leaving R, the oldest of those is
joined with the payload and pushed into the status FIFO in the same cycle.
The code is ACTIVE when the kept code is OK and done reports ACTIVE, and the
kept code otherwise. Bubbles complete in the order they issued, so statuses
are pushed in sequence order, at most one per cycle.

A command issues only while the free places of the status FIFO exceed the
commands in flight. The free count comes from the FIFO's level, and a
completion lowers the in-flight count in the same cycle as its push raises
the level, so the credit never counts a place twice.

3.5 Command latency budget
--------------------------

The worst case of the command latency target is the first command of a burst
of four at UPDATE_WAIT 32 under a full-rate request stream. Its budget is
given below, from the later of the AW and W handshakes of its COMMAND write.

==================================================  ==============
Step                                                Cycles
==================================================  ==============
Write performed, command pushed                     1
At the FIFO head with age 0                         1
Age reaches UPDATE_WAIT, forced bubble taken at I   UPDATE_WAIT
I to done at R                                      7
Status in the FIFO, ready to pop                    1
Total                                               UPDATE_WAIT +
                                                    10
==================================================  ==============

The total is 42 cycles at UPDATE_WAIT 32, 26 at 16 and 11 at 1, against a
target of 64. The writes of the other three commands are performed at best
two cycles apart, because each waits for the B response of the one before.
At UPDATE_WAIT 32 they are in the FIFO when the first is forced, so they
issue in the three cycles right after it and their own latencies are
shorter. At a small UPDATE_WAIT a later command can find the FIFO empty, and
it then waits for its own age and takes the same budget from its own write.

3.6 Throughput with commands
----------------------------

A bubble taken in an idle cycle costs the request stream nothing. Under a
source that offers a request in every cycle, every bubble is forced and
costs one cycle. The command mix of the throughput target issues two bubbles
every 400 cycles, one every 1,000 and one every 2,000, which is 13 bubbles
in 2,000 cycles, so the request stream keeps 1 - 13 / 2,000 = 0.9935
requests per cycle against a target of 0.99.

4 Activity Bits
===============

4.1 Read-modify-write
---------------------

The activity RAM has BUCKET_COUNT / 64 rows of 64 bits in the one-read,
one-write wrapper. Every slot in order makes one of the changes below to the
row of its bucket, after the merge at B.

==========================  ====================================  ============================
Slot                        Change to the merged row              Output
==========================  ====================================  ============================
Request with y_group_ok     Sets bit y_bucket[5:0]                None
Request without y_group_ok  None, no write                        None
READ_ACTIVITY               Clears the bits of its mask, which    The merged row, on r_row at
                            is zero without CLEAR                 R
WRITE_BUCKET_IF_IDLE        Clears its own bit                    b_idle at B, high when the
                                                                  merged bit is clear
OP_SWEEP                    Writes the row zero                   None
Any other slot              None, no write                        None
==========================  ====================================  ============================

A request reads its row at Y (A0), gets the data at A1, merges and sets its
bit at B (A2) and writes the row at R (A3). A READ_ACTIVITY and a
WRITE_BUCKET_IF_IDLE go through the same stages, so they are ordered with
the requests around them. The bit that a WRITE_BUCKET_IF_IDLE tests is the
merged bit at B, so it counts every request ahead of the bubble and none
behind it, and b_idle reaches the bucket RAM's write enable in the same
cycle.

4.2 Forwarding
--------------

A read at Y in cycle c sees every write made before cycle c. The writes of
the three slots ahead of it can be missing from the data it gets, as the
table below shows. The RAM's behaviour on a read of a row written in the same
cycle is not relied on.

==============  ==============  ==========================================
Slot            Writes at R     Seen by the read
==============  ==============  ==========================================
One ahead       Cycle c + 2     No, it writes while this slot is at B
Two ahead       Cycle c + 1     No
Three ahead     Cycle c         No, same-cycle read and write
Four ahead      Cycle c - 1     Yes
==============  ==============  ==========================================

B therefore takes, in place of the RAM data, the youngest match among the R
register (the slot one ahead) and the last two writes made (the slots two
and three ahead), each kept with its row index and a valid bit. A match is on
the row index alone, so a request on one bucket of the row sees every bit
that the slots ahead set or cleared on the others. Requests one, two and
three slots apart on one row or one bit are all recorded, and a clear by a
READ_ACTIVITY or WRITE_BUCKET_IF_IDLE is forwarded like a request's set, so
a request right behind a clear sets its bit afresh. Sweep writes are
forwarded too, although no request follows the sweep closely enough to need
it.

5 Storage
=========

The table below lists the state with its size as a function of the
parameters and at the shipped size.

=======================  =========================  =======================  =============================  ========
State                    Size                       Shipped                  Storage                        Reset
=======================  =========================  =======================  =============================  ========
Group descriptors        GROUP_COUNT x 28           1,024 x 28               aks_ram_1rw, four              Swept
                                                                             fakeram7_256x32
Buckets                  BUCKET_COUNT x 25          8,192 x 25               aks_ram_1rw, four              Swept
                                                                             fakeram7_2048x39
Activity rows            BUCKET_COUNT / 64 x 64     128 x 64                 aks_ram_1r1w, one              Swept
                                                                             fakeregfile_128x64
Field enables, seed      5 + 32                     5 + 32                   Flops                          Yes
Activity write history   2 x (row index + 64)       2 x (7 + 64)             Flops                          Valid
                                                                                                            bits
Result FIFO              16 x 64                    16 x 64                  Flops (aks_fifo)               Pointers
Command FIFO             4 x 196                    4 x 196                  Flops (aks_cmd_queue)          Pointers
Status FIFO              16 x 103                   16 x 103                 Flops (aks_status_fifo)        Pointers
Staging registers        159                        159                      Flops                          Yes
=======================  =========================  =======================  =============================  ========

A descriptor is valid (1), base (14) and size (13), and a bucket is valid (1)
and next hop (24), so the macros carry 28 of 32 and 25 of 39 bits. A command
is its sequence number, opcode, CLEAR, index and the copy of every staging
register, and a status is its sequence number (16), opcode (4), code (3),
index (16) and payload (64). RAM contents are not reset, because the sweep
clears every word before a request or command can reach it.

The RAM wrappers pick the macro of least area among those at least
MACRO_DEPTH_MIN rows deep. Without a least depth that rule would tile the
bucket RAM from 128 fakeram7_64x25 and the descriptor RAM from 16
fakeram7_64x28, so the group and bucket stages set it to 256 and 2,048 rows
(GROUP_MACRO_DEPTH and BUCKET_MACRO_DEPTH in aks_ecmp_pkg), which gives the
macros of the table and keeps the block at nine macros for layout.

6 Timing
========

The clock period is 3.125 ns. The estimates below, at the slow corner, set
the pipeline split. They are estimates, and make synth replaces them.

========================================================  =================
Path                                                      Estimate
========================================================  =================
RAM clock to output (descriptor, bucket, activity)        About 0.22 ns
Stage X, 16 x 13 multiply and register                    About 1.9 ns
Stage H, CRC network                                      About eight XOR
                                                          levels
========================================================  =================

Stage S holds a 32-bit multiply truncated to its low 32 bits, which is not
estimated here. make synth shows whether it fits one stage. s_req_tready_o is
an AND of ENABLE, ready, the registered credit flag and the inverted force.
The force compares the oldest command's age with UPDATE_WAIT and the free
status places with the commands in flight, so it is the longest of these
terms. s_req_tready_o does not depend on s_req_tvalid_i.

7 Reset
=======

The reset synchronizer asserts the internal reset asynchronously and
releases it on the second clock edge after rst_ni rises. Control state,
the hash settings and the FIFO pointers are reset, and RAM contents are not.
The top ANDs s_req_tready_o, m_res_tvalid_o, the AXI4-Lite readies and
valids and irq_o with the synchronized reset, so they are low in every cycle
of the internal reset whatever drives them. The sweep starts in the first cycle after the reset ends.

8 Verification
==============

The testbench in dv/ecmp is module-based and uses the shared request source,
result sink with backpressure and AXI4-Lite host of dv/common. Its reference
model is transaction-level and is written from the interface specification
alone. It holds descriptors, buckets, the hash settings and the activity
bits, computes the CRC bit by bit and the mix from its formula, and knows
nothing of stages, RAMs or forwarding. The scoreboard accepts a result only
under a table version that overlapped its request and checks that successive
requests never see an older version. Each WRITE_BUCKET_IF_IDLE outcome and
each READ_ACTIVITY payload is checked against the model. Across member
changes, a flow's next hop may change only if its own bucket was written or
its group switched regions. The host model runs the procedures of section 9
of the interface specification, with the attempts A and the idle time T of
the migration as its parameters.

8.1 Top-level tests
-------------------

make test runs the tests below with assertions on and fixed seeds. Each is
self-checking.

=======================  ===========  ==================================================================
Test                     Kind         Checks
=======================  ===========  ==================================================================
region_sizes             Directed     Regions of 1 and 4,096 buckets, and of all BUCKET_COUNT buckets in a
                                      build with 4,096, reached through the whole hash range
group_bounds             Directed     Group index at and above GROUP_COUNT (NO_GROUP), base + size equal
                                      to BUCKET_COUNT accepted and one above refused with BAD_RANGE, sizes
                                      0 and 4,097
invalid_entries          Directed     An invalid group (NO_GROUP, no activity) and an invalid bucket
                                      (NO_BUCKET, activity set), and a group made invalid
idle_spacing             Directed     WRITE_BUCKET_IF_IDLE on a bucket read one, two, three and four
                                      slots ahead of the bubble, and on another bucket of the same row
activity_clear_offsets   Directed     READ_ACTIVITY with a clear mask at every offset within a run of
                                      requests on one row
shared_row_migrations    Directed     Two migrations timing buckets of one row, with requests on one of
                                      them between the clears. No active bucket is moved.
idle_retry               Directed     A bucket that returns ACTIVE, goes idle and is written on the retry
migration_forced         Directed     A member addition at full load reaches its bound and completes
                                      with forced moves. Flows of other buckets keep their next hops.
migration_light          Directed     The same at light load completes with idle moves only
region_switch            Directed     A region switch followed at once by rewrites of the old region,
                                      under a back-to-back flow
set_hash_traffic         Directed     SET_HASH under traffic, with requests one slot on either side
fragments                Directed     Fragments hash without ports, whatever the enables
seed_extremes            Directed     Seeds 0 and 0xFFFFFFFF
field_enables            Directed     Every field enable alone
update_wait_limits       Directed     UPDATE_WAIT 1 and 32 with the forcing cycle, and writes outside 1
                                      to 32 refused
cmd_fifo_full            Directed     A push into a full command FIFO: SLVERR, CMD_REFUSED and its
                                      interrupt bit
status_fifo_full         Directed     A full status FIFO with four commands queued. Requests keep
                                      flowing, and the commands issue as places are popped.
bad_commands             Directed     BAD_OPCODE, BAD_INDEX and BAD_RANGE in check order. Nothing
                                      changes, and the codes are counted and raise CMD_ERROR.
register_access          Directed     Reset values, access types, undefined addresses, partial WSTRB and
                                      writes to read-only registers
reset_first_cycle        Directed     In the first cycle after reset ends, a request offered (which must
                                      see s_req_tready_o low), an AXI4-Lite read and a COMMAND write. A
                                      request in the first cycle after the sweep.
reset_traffic            Directed     A reset in mid-traffic, and the sweep after it
reset_commands           Directed     A reset with commands queued and in flight
axil_reset_split         Directed     A reset of 2 to 6 cycles between the AW and W handshakes of a
                                      write, in either order, with the host not reset. Later writes
                                      are read back, and a hash setting and a group written through
                                      the staging registers are checked against the model.
random_init              Directed     Random initial state of every flop and RAM, then a real reset edge
random_traffic           Random       Groups of 1 to 4,096 buckets with random weights, every command
                                      kind and host procedure under traffic, random result backpressure
throughput               Performance  Requests per cycle without commands
throughput_commands      Performance  Requests per cycle with the command mix of the target
latency                  Performance  Request handshake to result valid
command_latency          Performance  COMMAND write to its status, bursts of four at UPDATE_WAIT 1, 16
                                      and 32
weight_accuracy          Performance  Each member's share of results in a 1,000-bucket group at weights
                                      1 to 4
seed_independence        Performance  The split under one seed of the flows that the other seed sends to
                                      each member
=======================  ===========  ==================================================================

Each performance test prints its figure and fails outside its target.

8.2 Unit testbenches
--------------------

Only the two hardest units get a testbench of their own, both run by make
test. unit_hash drives aks_ecmp_hash with the published CRC-32C check value,
random flows against a bit-serial CRC and the mix formula, every field
enable, fragments and SET_HASH bubbles between requests. unit_activity drives
aks_ecmp_activity with requests at every gap on one row and one bit, with
READ_ACTIVITY and WRITE_BUCKET_IF_IDLE among them and sweep steps, against a
plain bit array.

8.3 Coverage
------------

make coverage reruns 15 of the tests of section 8.1 in Verilator at the
shipped size and merges their line, branch and cover-point counts. The runs
are listed in dv/ecmp/coverage.mk. The target fails unless line and branch
coverage of the RTL each reach 90% and every cover point below is hit at
least once, and it fails on any run that does not pass or leaves no
coverage. The RTL is rtl/ecmp and the primitives of rtl/common that the
block uses, with the RAM wrappers in the flop form that the tests build.
Code left out of the figures is listed with its reason in
dv/ecmp/coverage_waivers: assertion-only code, constant functions evaluated
at elaboration, the empty default of the bubble build and the FIFO read arm
past the last entry. The cover points are written in dv/ecmp/cover and bound
into the RTL modules, so the RTL itself carries none.

The cover points are given in the table below, each with a test of the set
that hits it.

========================  ===================================================  ======================
Cover point               Condition                                            Test
========================  ===================================================  ======================
bubble_forced_c           A forced bubble is taken while a request waits       update_wait_limits
bubble_idle_c             A bubble is taken with no request offered            bad_commands
fragment_c                A fragment is hashed with a port field enabled       fragments
field_src_addr_c          A request is hashed with src_addr enabled alone      field_enables
field_dst_addr_c          A request is hashed with dst_addr enabled alone      field_enables
field_src_port_c          A request is hashed with src_port enabled alone      field_enables
field_dst_port_c          A request is hashed with dst_port enabled alone      field_enables
field_protocol_c          A request is hashed with protocol enabled alone      field_enables
region_switch_rewrite_c   The next command after a region switch writes a      region_switch
                          bucket of the old region, within 8 cycles of it
forward_one_c             A request at B takes its row from the slot one       idle_spacing
                          ahead (the R register)
forward_two_c             A request at B takes its row from the slot two       idle_spacing
                          ahead (the last write)
forward_three_c           A request at B takes its row from the slot three     idle_spacing
                          ahead (the previous write)
clear_meets_request_c     A READ_ACTIVITY mask clears a bit that a request     activity_clear_offsets
                          one to three slots ahead set
if_idle_write_c           WRITE_BUCKET_IF_IDLE finds its bit clear and         idle_spacing
                          writes
if_idle_active_c          WRITE_BUCKET_IF_IDLE finds its bit set               idle_spacing
result_no_group_c         A result with status NO_GROUP is built               invalid_entries
result_no_bucket_c        A result with status NO_BUCKET is built              invalid_entries
result_full_no_credit_c   The result FIFO holds 16 results under               reset_traffic
                          backpressure and the intake has no credit
status_ok_c               A status with code OK is pushed                      bad_commands
status_active_c           A status with code ACTIVE is pushed                  idle_spacing
status_bad_index_c        A status with code BAD_INDEX is pushed               bad_commands
status_bad_range_c        A status with code BAD_RANGE is pushed               bad_commands
status_bad_opcode_c       A status with code BAD_OPCODE is pushed              bad_commands
status_full_waiting_c     A command waits after the sweep with no status       status_fifo_full
                          FIFO place free
cmd_fifo_full_c           The command FIFO holds 4 commands                    cmd_fifo_full
cmd_refused_c             A COMMAND write is refused                           cmd_fifo_full
========================  ===================================================  ======================

8.4 Proofs and mutants
----------------------

make formal proves at small sizes that the activity unit equals a plain bit
array, the bubble order rule of section 3.1, requests in equal results out
in order with none lost or duplicated, statuses in command order within the
status credit, and the offset below the region size. make mutants runs the
block's table of 30 mutants.

9 What Was Run
==============

Release 1.0 is the RTL whose BUILD register reads 0x0100. The runs below were
made on it, and the figures they measured are in the README.

* make lint, make test, make elab, make coverage, make formal and make
  mutants, as make ci runs them, with every ECMP run passing.
* make synth-ecmp, layout-ecmp, equiv-routed-ecmp, equiv-synth-ecmp,
  gate-test-ecmp and gate-reset-ecmp, the ECMP's part of make synth, make pnr
  and make equiv-synth. The layout routes with no DRC violation and positive
  setup and hold slack at both corners, and both netlists are proved equal
  to the RTL.
* The macro build's RTL with the behavioural macro models (smoke and
  region_switch), in make test.

Not run: a gate-level simulation of the routed netlist with delays, a
top-level test or unit testbench run at 16,384 buckets in make ci (the
offset proof runs at that size), and the proofs at the shipped size.
What the proofs and tests leave open is listed in dv/ecmp/known_issues.txt.

Release 1.1 is the RTL whose BUILD register reads 0x0101. It differs from
release 1.0 only in the AXI4-Lite slave shared with the other Aksu blocks,
which takes the AW and W of a write in one cycle, so a reset between them
can no longer shift later writes (design review row E5, test
axil_reset_split). The runs listed above for release 1.0 were repeated on
it, each to a pass, and the figures they measured are in the README.
