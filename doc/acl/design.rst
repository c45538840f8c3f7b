==========================================
Aksu-ACL Microarchitecture
==========================================

1 Structure
===========

aks_acl is one pipeline that never stalls. A key, or a bubble that carries a
command, enters at stage I and passes every stage in a fixed number of
cycles. The rules are held in flip-flops behind one clock gate per entry,
because the ASAP7 platform has no TCAM macro and a bit-sliced SRAM table of
this width costs more area than flops. Every entry is compared with the key
in parallel, and a pipelined binary tree picks the winner. The action table
and the hit counters are RAM macros behind the RAM wrappers. The block has
one clock and one reset synchronizer.

.. code-block:: text

              +--------+    +-------------+    +------------+    +------------+
     keys --->| intake |--->| match array |--->| priority   |--->| result     |---> results
              | I, K   |    | M           |    | resolver   | |  | A, R       |
              +--------+    +-------------+    | T1 to Tn   | |  +------------+
                ^    ^                         +------------+ |        |
                |    |             credit return              |        |
                |    +----------------------------------------|--------+
                | issue                                        v
        +----------------+        done         +--------------+
        | command engine |<--------------------| hit counters |
        +----------------+                     | C0 to C3     |
           ^         | status                  +--------------+
           | command v
        +--------------------+
        | control and status |<---> AXI4-Lite
        +--------------------+

1.1 Units
---------

The table below gives each unit's module and job.

===================  ================================  =============================================
Unit                 Module                            Job
===================  ================================  =============================================
Key intake           aks_acl_intake                    Key handshake, result credits, bubble
                                                       insertion, range checkers, match key and its
                                                       per-bank copies
Match array          aks_acl_match, aks_acl_bank       Index decode, entry storage behind clock
                                                       gates, ternary compare, hit vector
Priority resolver    aks_acl_resolve,                  Entry priorities behind clock gates,
                     aks_acl_tree_stage                pipelined best-priority tree, winner
Result stage         aks_acl_result                    Action RAM, default action, result FIFO,
                                                       credit return
Hit counters         aks_acl_count                     Counter RAM, read-add-write pipeline with
                                                       forwarding, clear sweep, command payloads
Command engine       aks_acl_update                    Command FIFO, ages, validation, bubble issue
                                                       and forcing, commands in flight, status
Control and status   aks_acl_ctrl, aks_acl_regs        AXI4-Lite slave, staging registers, status
                                                       FIFO, event counters, interrupt
===================  ================================  =============================================

The shared primitives come from rtl/common: aks_fifo, aks_ram_1rw,
aks_ram_1r1w, aks_reset_sync, aks_clock_gate and the assertion macros. Five
more hold whole parts of the units above, and other blocks use them too:

* aks_bubble_intake holds the intake's key handshake, result credits and
  choice of key or bubble.
* aks_cmd_queue holds the command engine's FIFO with ages, forcing, status
  credit and in-flight queue, while validation stays in aks_acl_update.
* aks_status_fifo holds the status FIFO and its free count.
* aks_axil_slave holds the five AXI4-Lite channels of the control port and
  gives aks_acl_ctrl one write strobe and aks_acl_regs one read strobe per
  access.
* aks_code_count holds the STATUS_CODE counters of aks_acl_regs.

Types, widths, the register map and the derived pipeline sizes come from
aks_acl_pkg.

1.2 Links between units
-----------------------

The links between units are given below. The pipeline links have no
ready, because the pipeline never stalls.

=================  ============================  ==============================================
Link               From, to                      Content
=================  ============================  ==============================================
k_slot, k_key,     Intake, match array           Slot register of stage K, and one copy of the
k_mask                                           match key (or a bubble's rule value) and of a
                                                 bubble's mask per bank
m_slot, m_hit      Match array, resolver         Slot register of stage M and the hit vector
t_slot, t_winner   Resolver, result and          Slot register of the last tree stage and the
                   counters                      winner (hit, index)
credit_return      Result stage, intake          One registered pulse per result handshake
issue              Command engine, intake        Valid, force and the validated bubble. The
                                                 intake takes it in any cycle without a key
                                                 handshake.
done               Counters, command engine      One pulse per bubble leaving C3, with its
                                                 payload
status             Command engine, control       Status push, at most one per cycle, and the
                                                 free places of the status FIFO
cmd_push           Control, command engine       Command with its staging copy, pushed only
                                                 while the command FIFO has room
ready              Counters, all                 The counter clear after reset has ended
=================  ============================  ==============================================

2 Lookup Pipeline
=================

2.1 Stages
----------

The stages are given below, counted from the key handshake in cycle 0. n is
tree_stages(ENTRY_COUNT). The last column gives the cycle in which the
stage's registered output is valid.

=========  ==========  ===========================================================  ========
Stage      Unit        Work                                                         Output
=========  ==========  ===========================================================  ========
I          Intake      Key handshake, or a bubble taken in a cycle without one.     1
                       Slot, key data (or rule value), mask and range registered.
K          Intake      Range checkers on the I register's ports, match key built,   2
                       one key copy and one mask copy per bank registered
M          Match       Ternary compare of every entry with its bank's key copy,     3
                       hit vector registered
T1 to Tn   Resolver    T1 reads the entry priorities, and every stage resolves up   3 + n
                       to three tree levels
A, C0      Result,     Action RAM read at the winner. Counter RAM read for a key    4 + n
           counters    that hit, or for a bubble with a counter operation.
R          Result      Action RAM data, or the default action on a miss. Result     5 + n
                       pushed into the result FIFO.
C1         Counters    Counter RAM data                                             5 + n
C2         Counters    Forwarding and add                                           6 + n
C3         Counters    Counter RAM write. A bubble raises done.                     7 + n
=========  ==========  ===========================================================  ========

A bubble passes the same stages as a key, and writes its state in the stage
where keys read it (section 3.2). It pushes nothing into the result FIFO.
Results never wait for the counters, which run beside stages A and R.

2.2 Latency budget
------------------

A key's result is at the head of the result FIFO, and valid on the stream,
in cycle 5 + n. The table below gives the latency at the sizes of the
performance targets.

===========  ===  =======  ======
ENTRY_COUNT  n    Latency  Target
===========  ===  =======  ======
64           2    7        16
512          3    8        16
1,024        4    9        16
===========  ===  =======  ======

Bubbles take a slot of their own and never delay a key already accepted,
so the latency holds with commands running too.

2.3 Credit loop
---------------

The intake holds credit_count(ENTRY_COUNT) = n + 7 credits, and the result
FIFO has the same depth, so every key in flight has a place to land. The
loop of one credit, with the result stream ready, is given below.

=========  ======================================================================
Cycle      Step
=========  ======================================================================
0          Key handshake. The credit count and its non-zero flag, both
           registers, are loaded without the credit.
5 + n      Result valid at the FIFO head and taken by the stream
6 + n      credit_return pulse, registered from the result handshake
7 + n      Credit count and flag hold the credit again, so a key handshake in
           this cycle can use it
=========  ======================================================================

A credit is away for n + 7 cycles, so n + 7 credits keep one key per cycle
with the result stream always ready. One credit fewer would lose one cycle
in every n + 7. The return pulse and the credit flag are both registers,
which keeps the result handshake and the credit adder out of the ready path
at the cost of two cycles of the loop. The table below gives the sizes.

===========  ===  ==================================
ENTRY_COUNT  n    Credits and result FIFO places
===========  ===  ==================================
64           2    9
128 to 512   3    10
1,024        4    11
===========  ===  ==================================

2.4 Tree stages
---------------

A tree over ENTRY_COUNT leaves has log2(ENTRY_COUNT) binary levels. By
estimate at the slow corner, three levels of a 16-bit compare and select take
about 2.3 ns of the 3.125 ns period, so a stage holds at most three, and

   n = tree_stages(ENTRY_COUNT) = ceil(log2(ENTRY_COUNT) / 3)

which is 2 at 64 entries, 3 at 128 to 512 and 4 at 1,024. The resolver
spreads the levels evenly over the n stages, with the lighter stages first.
At 1,024 entries the stages hold 2, 2, 3 and 3 levels.

Every node compares two children in index order. The right child is taken
only when it hit and either the left did not or the right priority is
strictly lower, so a tie goes to the lower index. A leaf is the hit bit and
the entry's priority ANDed with it, so an entry never written gives a known
zero priority and never reaches a compare as a winner. Banks are contiguous
index ranges of ENTRY_COUNT / BANK_COUNT entries, so the lower levels resolve
each bank and the upper levels resolve the banks.

2.5 Banks
---------

Each bank compares its entries with its own copy of the match key, registered
at K, so the fan-out of a key bit is ENTRY_COUNT / BANK_COUNT (128 in the
shipped build) rather than ENTRY_COUNT. The copies are kept apart in
synthesis. The hit vector of every bank is registered at the end of M.

3 Bubbles
=========

3.1 Issue and forcing
---------------------

The command engine validates the command at the head of its FIFO
combinationally and offers it as a bubble while the counter clear has ended
and a status credit is free. The intake takes it in any cycle without a key
handshake. A rejected command is offered as a bubble with operation OP_NONE
and index 0, so it changes nothing on its way and still completes in order.

Each command FIFO place has a saturating age, which reads 0 in the cycle
after the push and shifts down with the FIFO on a pop. When the head is
issuable and its age has reached UPDATE_WAIT, issue_force is raised and the intake holds
s_key_tready_o low, so the bubble is taken in that cycle. A register holds
the force on from cycle to cycle while a command stays issuable, so the
waiting commands follow back to back. The force ends when the FIFO is empty
or the status credit runs out.

3.2 Where state is read and written
-----------------------------------

Each piece of lookup state is read by keys in exactly one stage and written
by bubbles only in that same stage. A key ahead of a bubble therefore reads
the old state in every stage, and a key behind it reads the new state in
every stage. The table below places each piece.

=======================  ===================  =============  ================  ===========================
State                    Storage              Read by keys   Written by        Bubble operations
                                                             bubbles
=======================  ===================  =============  ================  ===========================
Range checkers           Flops in the intake  K              K                 WRITE_RANGE
Entry valid, value and   Flops in the banks,  M              M                 WRITE_ENTRY, CLEAR_ENTRY
mask                     one clock gate per
                         entry
Entry priority           Flops in the         T1             T1                WRITE_ENTRY
                         resolver, one clock
                         gate per entry
Action                   Action RAM           A              A                 WRITE_ENTRY
Default action           Register in the      R              R                 SET_DEFAULT
                         result stage
Counters                 Counter RAM          C0 read, C3    C0 read, C3       WRITE_ENTRY, CLEAR_ENTRY,
                                              write          write             READ_COUNTERS
=======================  ===================  =============  ================  ===========================

A bubble carries its rule value in the key copies and its mask in the mask
copies, so the bank write needs no path of its own. The M clock gates are
enabled by the index decode of the K slot register, and the T1 gates by the
decode of the M slot register. A CLEAR_ENTRY also loads value and mask,
which nothing reads while the entry is invalid, so the data pins need no
hold multiplexer. A WRITE_ENTRY slot makes no action read, so the one-port
action RAM is free for its write at A.

3.3 Completion and status credit
--------------------------------

When a bubble is taken, the command engine pushes its sequence number,
opcode, index and code into an in-flight queue of 16 entries. When the
counters raise done for a bubble leaving C3, the head of that queue is
popped, joined with the payload and pushed into the status FIFO in the same
cycle. Bubbles complete in the order they issued, so statuses are pushed in
sequence order, at most one per cycle.

A command issues only while the free places of the status FIFO exceed the
commands in flight. The free count is taken from the FIFO's registered
level, and a completion lowers the in-flight count in the same cycle as its
push raises the level, so the credit never counts a place twice.

3.4 Command latency budget
--------------------------

The worst case of the command latency target is the first command of a
burst of four at UPDATE_WAIT 32 under a full-rate key stream. Its budget is
given below, from the later of the AW and W handshakes of its COMMAND write.

==================================================  ==============
Step                                                Cycles
==================================================  ==============
Write performed, command pushed                     1
At the FIFO head with age 0                         1
Age reaches UPDATE_WAIT, forced bubble taken at I   UPDATE_WAIT
I to done at C3                                     n + 7
Status in the FIFO, ready to pop                    1
Total                                               UPDATE_WAIT +
                                                    n + 10
==================================================  ==============

The total is 45 cycles at 512 entries and 46 at 1,024, against a target of
64. The other three commands of the burst are pushed a few cycles later and
issue in the cycles right after the first, so they take no longer. Each
command waits for its own age only when the FIFO has emptied before it
arrives, and then takes the same budget from its own write.

4 Hit Counters
==============

4.1 Read-add-write pipeline
---------------------------

The counter RAM has one row of 128 bits per entry, packets in bits 63:0 and
bytes in bits 127:64, in a one-read, one-write wrapper. A key that hit reads
the winner's row at C0, gets the data at C1, adds one packet and its length
at C2, and writes the sum at C3. A key that missed makes no access.

A bubble with a counter operation goes through the same stages. It reads the
row at C0, takes the forwarded value at C2 as its payload, and writes zero
at C3 for WRITE_ENTRY, CLEAR_ENTRY and READ_COUNTERS with CLEAR. A
READ_COUNTERS without CLEAR writes nothing. Every other bubble makes no
access and returns a zero payload. Because the bubble is ordered with the
hits around it in every stage, its payload holds exactly the hits of the
keys ahead of it.

4.2 Forwarding
--------------

A read at C0 in cycle c sees every write made before cycle c. The writes
of the three slots ahead of it can be missing from the data it gets, as the
table below shows. The RAM's behaviour on a read of a row written in the
same cycle is not relied on.

==============  ==============  ==========================================
Slot            Writes at C3    Seen by the read
==============  ==============  ==========================================
One ahead       Cycle c + 2     No, it writes while this slot is at C2
Two ahead       Cycle c + 1     No
Three ahead     Cycle c         No, same-cycle read and write
Four ahead      Cycle c - 1     Yes
==============  ==============  ==========================================

C2 therefore takes, in place of the RAM data, the youngest match among the
C3 register and the last two writes made, each kept with its index and a
valid bit. The index compares are made one cycle earlier at C1, against the
registers that will hold those three writes when the slot reaches C2, and
are registered, so C2 only selects before its 64-bit adds. Two interleaved
flows that hit one entry one, two or three slots apart are all counted. A
bubble's write of zero is forwarded like a key's sum, so a key right behind
a reset counts from zero.

4.3 Clear after reset
---------------------

When the reset ends, the counter unit writes zero to every row, one per
cycle, through the write port. Its ready output rises after the last row.
Until then the intake holds s_key_tready_o low and the command engine offers
no bubble, so the sweep has the RAM to itself.

5 Storage
=========

The table below lists the state of the shipped build, with 512 entries.

=========================  ===================  =============================  ========
State                      Size                 Storage                        Reset
=========================  ===================  =============================  ========
Entry valid                512 x 1              Flops behind the entry gate    Yes
Entry value and mask       512 x 288            Flops behind the entry gate    No
Entry priority             512 x 16             Flops behind a second gate     No
Action                     512 x 32             aks_ram_1rw, two               No
                                                fakeram7_256x32
Counters                   512 x 128            aks_ram_1r1w, eight            Swept
                                                fakeregfile_128x64
Range checkers             16 x 34              Flops                          Yes
Default action             32                   Flops                          Yes
Command FIFO               4 commands           Flops (aks_cmd_queue)          Pointers
Status FIFO                16 statuses          Flops (aks_status_fifo)        Pointers
In-flight queue            16 entries           Flops (aks_cmd_queue)          Pointers
Result FIFO                10 x 64              Flops (aks_fifo)               Pointers
=========================  ===================  =============================  ========

Value, mask, priority and action are data. No key can use them before a
write sets the entry's valid bit, and the tree masks the priority with the
hit bit, so none of them is reset.

Each entry gate is an aks_clock_gate, which holds the platform's
ICGx1_ASAP7_75t_R cell in the macro build and a latch model otherwise. The
block has no scan, so every gate's test enable is tied low. A scan insertion
must bring a scan enable to these pins, or the 156,000 gated flops cannot
shift.

By estimate, the 512 entries of 305 stored bits are about 156,000 flops,
which with the compare logic and the tree come to about 65,000 um2 of
standard cells, beside the two action RAM macros and the eight counter RAM
macros.

6 Timing
========

The clock period is 3.125 ns. The estimates below, at the slow corner, set
the pipeline split. They are estimates, and synthesis results replace them.

========================================================  ========
Path                                                      Estimate
========================================================  ========
Ternary compare at M, key fan-out of 128 in the bank      1.0 ns
Three tree levels in one T stage                          2.3 ns
64-bit add behind the four-way forwarding select at C2    1.7 ns
Index decode for the 512 entry gates at M                 1.0 ns
========================================================  ========

s_key_tready_o is an AND of ENABLE, the counter ready, the registered credit
flag and the inverted force. The force compares the oldest command's age with
UPDATE_WAIT and the free status places with the commands in flight, so it is
the longest of these terms (more than 1.3 ns of slack in synthesis). s_key_tready_o does not
depend on s_key_tvalid_i.

7 Reset
=======

The reset synchronizer asserts the internal reset asynchronously and
releases it on the second clock edge after rst_ni rises. Control state,
valid bits, range checkers and the default action are reset, and RAM and
entry data are not. s_key_tready_o is low during reset because ENABLE and
the counter ready are reset, and the AXI4-Lite readies and valids and the
result valid come from reset registers and FIFO levels. The counter sweep
starts when reset ends.

8 What Was Run
==============

Release 1.0 is the RTL whose BUILD register reads 0x0100. The checks run on
it for the release are listed in the table below, with their results. The
figures are repeated with their targets in the README.

=================  ====================================================  ==============================================
Check              Scope                                                 Result
=================  ====================================================  ==============================================
make lint          Verilator -Wall and slang on aks_acl at 512 entries   Clean, with the common reset waiver only
make test          Unit testbenches of the hit counters and the          119 runs passed, 0 failed
                   resolver, and the top-level tests in both
                   simulators (dv/acl/dv.mk), then all_match and
                   random_rules on the RTL of the macro build with the   Both passed
                   macro models and the clock-gate cell model
make elab          Latches, loops, undriven and multiply driven nets     Passed in the macro build, with the
                   of aks_acl                                            clock-gate cell and the RAM macros as black
                                                                         boxes
make coverage      Verilator line and branch coverage of four runs,      97.4% of lines, 95.0% of branches, and 22 of
                   and the 22 cover points of dv/acl/cover               22 cover points hit
make formal        Proofs of dv/acl/formal (counters, resolver, clock    6 proofs passed, every cover reached, and 7
                   gate, bubble order, flow, status order) and their     assertion runs passed
                   assertion runs in the simulator
make mutants       The 30 rows of dv/acl/mutants/mutants.csv             30 killed, none waived
make synth         aks_acl at 512 entries, slow corner, 3.125 ns         +196 ps by the layout estimate, -44.6 ps on
                                                                         tree stage T1 in the netlist timed without
                                                                         buffer trees
make pnr           Layout of aks_acl at 512 entries, both corners,       Setup +821.6 / +1816.0 ps and hold +54.8 /
                   3.125 ns                                              +19.5 ps at WC / BC, 0 unrouted nets, 0 DRC
                                                                         violations
make pnr           Equivalence of the routed netlist with the RTL, the   Equivalent
                   clock gates modelled on both sides
make pnr           all_match on the synthesized netlist, and a reset     Both passed
                   from X with every valid, ready and irq_o known
=================  ====================================================  ==============================================

Not run for the release: the order and status proofs at 64 entries or more
(they run at 8, with narrowed data), the AXI4-Lite path from a COMMAND write
to the command engine in a proof, top-level tests in Verilator at sizes other
than 64, 512 and 1,024, the packet-counter carries in a top-level test, and
any check of the RAM macro models against the platform's macros, which have
no model. Each is listed with its reason in the block's known-issues list.
The block has no scan (section 5).

Release 1.1 is the RTL whose BUILD register reads 0x0101. It differs from
release 1.0 only in the AXI4-Lite slave shared with the other Aksu blocks,
which takes the AW and W of a write in one cycle, so a reset between them
can no longer shift later writes (design review row A6, test
axil_reset_split). Mutant A06 left the table because its line is gone, and
A31 was drawn in its place. A31 survives random_rules and is waived,
because it only makes the intake load its mask copies on every slot, and an
entry write reads them only after its own bubble has loaded them.
dv/acl/mutants/a31_equiv.ys proves the block with and without it equal at 8
entries in 2 banks. The following were run on this
RTL, each to a pass: make ci through the continuous-integration entry on a
clean clone (every ACL run, coverage 97.4% of lines and 95.0% of branches
with 22 of 22 cover points, the proofs, 29 mutants killed and A31 waived),
make synth (+50.2 ps by the layout estimate, -51.0 ps on tree stage T1
without buffer trees), the layout of aks_acl at 512 entries (setup +845.0 /
+1755.8 ps and hold +44.9 / +21.7 ps at WC / BC, 0 unrouted nets, 0 DRC
violations), the equivalence of the routed and the synthesized netlists with
the RTL, and all_match and a reset from X on the synthesized netlist. What
was not run for release 1.0 was not run for it either.

After the release the test axil_overlap was added. It holds two COMMAND
writes, a staging write and a COMMAND write in either order, and reads of the
registers being written open on the control port at once. It runs first with
the host model's fixed timing and every B and R held 2 to 6 cycles, then under
random timing beside the side writer and reader of axil_protocol, and checks
every result, status and counter against the reference model. Where the
Aksu-ACL Interface Specification, section 5.3, gives no outcome for such an
overlap, the test follows the order of section 2.3. Writes take effect in the
order of their B responses, so a COMMAND write carries every staging write
taken before it, answered or not. A read of a register returns its value at
the AR handshake or its value after one of the writes to it that were not yet
answered then and were taken before the R handshake. The test passed at 512
entries in both simulators and at 64 entries in the simulator.
