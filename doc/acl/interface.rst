==========================================
Aksu-ACL Interface Specification
==========================================

1 Overview
==========

Aksu-ACL is a multi-field access-control-list classifier. It takes one
packet header key per clock on a key stream, compares it with every rule of
a ternary rule table at once, and returns the action of the matching rule of
best priority on a result stream in key order. Host software adds, replaces
and removes rules, range checkers and the default action through an
AXI4-Lite control port while keys flow. Each change is applied between two
keys, so every result is the classification of its key under one rule set,
and successive keys never see an older rule set. Every rule counts the
packets and bytes of the keys it wins.

The block runs on one clock at 320 MHz and has no external memory.

1.1 Parameters
--------------

The top, aks_acl, has the parameters given in the table below.

===========  =======  ==========================  ======================================
Parameter    Shipped  Range                       Use
===========  =======  ==========================  ======================================
ENTRY_COUNT  512      64 to 1,024, power of two   Number of rules (entries)
BANK_COUNT   4        1 to 8, power of two        Banks of the rule table
===========  =======  ==========================  ======================================

BANK_COUNT changes no behaviour seen at the ports. ENTRY_COUNT changes the
key-to-result latency and the number of keys in flight (section 3.6). The
SIZE register reports both.

This specification describes the RTL whose BUILD register reads version
0x0101 (release 1.1).

1.2 Fixed figures
-----------------

The fixed figures of every build are listed below.

=================================  =================
Item                               Value
=================================  =================
Clock                              320 MHz
Key data, key user data            128 bits, 32 bits
Match key                          144 bits
Rule priority                      16 bits
Rule action                        32 bits
Range checkers (RANGE_COUNT)       16
Hit counters per entry             2 x 64 bits
Command FIFO                       4 commands
Status FIFO                        16 statuses
=================================  =================

2 Ports
=======

Valid and ready follow the AXI4-Stream and AXI4-Lite rules, so a valid
output stays high with stable payload until it is accepted. s_key_tready_o
does not depend on s_key_tvalid_i, and m_res_tvalid_o does not depend on
m_res_tready_i.

2.1 Clock, reset and interrupt
------------------------------

The table below lists the system ports.

==========  ===  =====  ==========================================================
Port        Dir  Width  Description
==========  ===  =====  ==========================================================
clk_i       in   1      Clock, 320 MHz, rising edge
rst_ni      in   1      Asynchronous reset, active low, synchronized inside
irq_o       out  1      Interrupt, high while INT_STATUS AND INT_ENABLE is non-zero
==========  ===  =====  ==========================================================

2.2 Key and result streams
--------------------------

The stream ports are listed below.

================  ===  =====  =======================================
Port              Dir  Width  Description
================  ===  =====  =======================================
s_key_tdata_i     in   128    Key data (section 3.1)
s_key_tuser_i     in   32     Tag and packet length (section 3.1)
s_key_tvalid_i    in   1      Key valid
s_key_tready_o    out  1      Key ready
m_res_tdata_o     out  64     Result (section 3.5)
m_res_tvalid_o    out  1      Result valid
m_res_tready_i    in   1      Result ready
================  ===  =====  =======================================

The streams carry no TLAST, TKEEP, TSTRB or TID, and the result stream has
no TUSER.

2.3 AXI4-Lite control port
--------------------------

The control port is an AXI4-Lite slave with a 12-bit byte address and 32-bit
data. Its signals are listed below.

==================  ===  =====  ===========================================
Port                Dir  Width  Description
==================  ===  =====  ===========================================
s_axil_awaddr_i     in   12     Write address
s_axil_awprot_i     in   3      Ignored
s_axil_awvalid_i    in   1
s_axil_awready_o    out  1
s_axil_wdata_i      in   32     Write data
s_axil_wstrb_i      in   4      Must be 1111 (section 7.2)
s_axil_wvalid_i     in   1
s_axil_wready_o     out  1
s_axil_bresp_o      out  2      OKAY or SLVERR
s_axil_bvalid_o     out  1
s_axil_bready_i     in   1
s_axil_araddr_i     in   12     Read address
s_axil_arprot_i     in   3      Ignored
s_axil_arvalid_i    in   1
s_axil_arready_o    out  1
s_axil_rdata_o      out  32     Read data
s_axil_rresp_o      out  2      OKAY or SLVERR
s_axil_rvalid_o     out  1
s_axil_rready_i     in   1
==================  ===  =====  ===========================================

The port takes the address and data of a write together, in one cycle, once
both are valid. s_axil_awready_o and s_axil_wready_o are one signal. It is
high in the cycle after a cycle in which s_axil_awvalid_i and
s_axil_wvalid_i are both high and every write taken before was performed in
that cycle or earlier. The AW and W handshakes of a write therefore take
place in the same cycle, at the earliest in the cycle after both valids are
high. The host must raise both valids without waiting for either ready, as
AXI4 requires.

A write takes effect before its B response is sent, and writes take effect
in the order of their B responses. A read returns state sampled after its AR
handshake, so it sees every write whose B handshake came before that AR
handshake. How many reads and writes are taken at once is free.

3 Lookups
=========

3.1 Key format
--------------

A key is one TDATA word and one TUSER word, laid out as in the two tables
below. The block gives no field a meaning of its own, except that the range
checkers read the two ports. Fields are named for the software that builds
rules.

=======  ===============  =========================================================
TDATA    Field            Description
=======  ===============  =========================================================
31:0     src_addr         Source IPv4 address
63:32    dst_addr         Destination IPv4 address
79:64    src_port         Source transport port
95:80    dst_port         Destination transport port
103:96   protocol         IP protocol
109:104  dscp             DSCP
117:110  tcp_flags        TCP flags, CWR in bit 117 down to FIN in bit 110
118      fragment         The packet is a fragment
119      later_fragment   The packet is a fragment other than the first
127:120  list             ACL number, chosen upstream
=======  ===============  =========================================================

=======  ===============  =========================================================
TUSER    Field            Description
=======  ===============  =========================================================
15:0     tag              Copied to the result
31:16    length           Packet length in bytes, added to the byte counter of
                          the winning entry
=======  ===============  =========================================================

Every value of every field is legal.

3.2 Match key
-------------

The match key is 144 bits. Bits 127:0 are the key's TDATA, and bit 128 + r
is the result bit of range checker r (r = 0 to 15). Rule values and masks
use the same bit places.

3.3 Rules, match and priority
-----------------------------

Each entry e (0 to ENTRY_COUNT - 1) holds one rule, made of the fields in the
table below.

========  =====  ================================================================
Field     Bits   Use
========  =====  ================================================================
valid     1      The entry takes part in classification
value     144    Match key bits to compare
mask      144    1 where the key bit is compared, 0 where it is ignored
priority  16     Lower values win
action    32     Returned in the result when the entry wins
========  =====  ================================================================

A key matches entry e when e is valid and ((key ^ value) & mask) is zero over
all 144 bits. Value bits where the mask is 0 have no effect. An entry with an
all-zero mask matches every key.

The winner is the matching entry with the lowest priority value. Among
matching entries of equal priority, the lowest entry index wins. The bank
layout has no effect on the winner. A key that matches no entry is a miss.

Rule insertion at any priority is one WRITE_ENTRY into any free entry, so
rules are never moved. A whole list can be replaced by writing the new rules
under a new list number and then changing the list number upstream.

3.4 Range checkers
------------------

Each of the 16 range checkers holds the fields given below.

======  =====  =====================================================
Field   Bits   Use
======  =====  =====================================================
enable  1      The checker can set its bit
field   1      0 compares src_port, 1 compares dst_port
low     16     Lower bound, inclusive
high    16     Upper bound, inclusive
======  =====  =====================================================

The result bit of checker r is set when enable is set and low <= port <=
high, unsigned. A checker with low > high never sets its bit, and a disabled
checker always gives 0. The bits are computed for every key and feed match
key bits 143:128, so one checker can serve many rules through their masks. A
rule that needs a port inside a range sets the checker's mask and value bits
to 1. Note that a rule that needs a port outside a range sets the value bit to
0, and also matches while the checker is disabled.

3.5 Result format
-----------------

A result is one 64-bit TDATA word, laid out as in the table below.

=======  ========  ================================================================
Bits     Field     Description
=======  ========  ================================================================
31:0     action    Action of the winning entry, or the default action on a miss
41:32    entry     Index of the winning entry, 0 on a miss
46:42    zero      Always 0
47       hit       1 when an entry won, 0 on a miss
63:48    tag       Tag of the key
=======  ========  ================================================================

The default action is set by the SET_DEFAULT command (section 4.2) and is 0
after reset.

3.6 Flow control
----------------

A key is accepted at a rising edge of clk_i with s_key_tvalid_i and
s_key_tready_o both high. Every accepted key gets exactly one result, and
results leave in key order. The key stream has no error cases.

s_key_tready_o is high when all of the following hold:

* CTRL.ENABLE is set.
* The counter clear after reset has ended (STATUS.READY, section 8).
* The block holds a result credit.
* No forced bubble is being taken (section 4.4).

The block holds credit_count result credits, one per place in its result
FIFO. A key handshake spends one, and a result handshake returns it. At no
time do accepted keys outnumber accepted results by more than credit_count.
The table below gives credit_count with tree_stages, the number of priority
tree stages, and the key-to-result latency of the pipeline, from the
key handshake to the first cycle in which its result is valid with the
result stream ready and no older result waiting.

===========  ===========  ============  =======
ENTRY_COUNT  tree_stages  credit_count  Latency
===========  ===========  ============  =======
64           2            9             7
128 to 512   3            10            8
1,024        4            11            9
===========  ===========  ============  =======

Here tree_stages is ceil(log2(ENTRY_COUNT) / 3), credit_count is
tree_stages + 7 and the latency is exactly tree_stages + 5 cycles. The credits
cover the whole loop from a key handshake to the return of its credit, so
with the result stream always ready they never run out, and s_key_tready_o
stays high except in the cycles of forced bubbles. When the result stream stalls,
credits run out and s_key_tready_o falls. Commands still run.

3.7 Enable
----------

Keys are accepted only while CTRL.ENABLE is set. No key handshake takes
place in a cycle after the B handshake of a write that clears ENABLE. Every
accepted key is classified and its result is sent, whatever ENABLE does
afterwards. ENABLE changes no result, and commands run whether it is set or
not, so the table can be filled before keys start.

3.8 Hit counters
----------------

Each entry has a 64-bit packet counter and a 64-bit byte counter. A key that
entry e wins adds 1 to its packet counter and the key's length to its byte
counter. A miss changes no counter. Both counters count modulo 2^64.

The counters of an entry are read, and reset to zero, only by commands
(section 4.2). They are zero after the counter clear that follows reset. An
invalid entry wins no key, and every command that makes an entry invalid
also resets its counters, so the counters of an invalid entry are always
zero.

4 Commands
==========

4.1 Issuing a command
---------------------

The host writes the staging registers that the command needs (section 6.4)
and then writes COMMAND with the opcode, the index and the flags. The write
pushes the command, with a copy of every staging register and the next
sequence number, into the 4-entry command FIFO. The staging registers keep
their values, so a command that differs from the previous one in one field
needs one staging write. A later staging write never changes a command
already pushed.

The sequence number is a 16-bit count that starts at 0 after reset, is given
to each accepted push and wraps. A COMMAND write while the command FIFO holds
four commands gets SLVERR, is dropped, uses no sequence number, increments
CMD_REFUSED and sets INT_STATUS.CMD_REFUSED.

Commands take effect in sequence order, one bubble each (section 4.4).
Every pushed command, including one that fails the checks of section 4.3,
ends with exactly one status pushed into the status FIFO.

4.2 Operations
--------------

The opcodes are given in the table below, with the fields that each command
uses, its effect and the payload of its status. Counts are those of the
entry named by the index, as defined in section 5.2.

====  ==============  ===========================  =====================================  ==============================
Code  Command         Fields used                  Effect                                 Payload
====  ==============  ===========================  =====================================  ==============================
1     WRITE_ENTRY     index, CMD_VALUE0 to 4,      Sets the entry valid with the given    The counts just before the
                      CMD_MASK0 to 4,              value, mask, priority and action,      reset
                      CMD_PRIORITY, CMD_ACTION     replacing the rule it held, and
                                                   resets its counters
2     CLEAR_ENTRY     index                        Clears the entry's valid bit and       The counts just before the
                                                   resets its counters                    reset
3     READ_COUNTERS   index, CLEAR                 Resets the counters when CLEAR is      The counts, before any reset
                                                   set, and otherwise changes nothing
4     WRITE_RANGE     index, RANGE_ENABLE,         Writes range checker index             Zero
                      RANGE_FIELD, CMD_RANGE
5     SET_DEFAULT     CMD_ACTION                   Writes the default action              Zero
====  ==============  ===========================  =====================================  ==============================

A WRITE_ENTRY into a valid entry replaces its rule and returns the counts of
the old rule. A WRITE_ENTRY or CLEAR_ENTRY of an invalid entry, and a
READ_COUNTERS of one, return zero. Fields not listed for a command are
ignored, and SET_DEFAULT ignores the index.

4.3 Validation and status codes
-------------------------------

A command is checked when it reaches the head of the command FIFO, in the
order of the table below. The first rule broken gives its code.

====  ============  ============================================================
Code  Name          Condition
====  ============  ============================================================
2     BAD_OPCODE    The opcode is not 1 to 5
1     BAD_INDEX     The index is ENTRY_COUNT or above for WRITE_ENTRY,
                    CLEAR_ENTRY or READ_COUNTERS, or 16 or above for
                    WRITE_RANGE
0     OK            Otherwise
====  ============  ============================================================

The index is checked as the full 16-bit field. A rejected command changes
nothing and returns a zero payload, but otherwise runs like any other. It
takes a bubble, waits for a status credit and ends in sequence order.

4.4 Bubbles and UPDATE_WAIT
---------------------------

A command reaches the lookup state only in a bubble, one cycle in which the
key stream takes no key and the command enters the pipeline in the key's
place. The command at the head of the command FIFO issues when all of the
following hold:

* The counter clear after reset has ended.
* A status credit is free. Status credits are the free places of the
  status FIFO less the commands issued whose statuses are not yet pushed.
* No key handshake takes place in the cycle.

With a gap in the key stream, a command therefore issues in the first cycle
in which it is at the head and no key is accepted. A command is pushed in the
cycle in which its COMMAND write is performed, and it can issue no earlier
than the cycle after its push. To keep a busy key stream from holding
commands back, once the oldest waiting command has waited UPDATE_WAIT cycles
since it was pushed, s_key_tready_o is held low and the waiting commands
issue in consecutive cycles, one bubble each, until the command FIFO is
empty or no status credit is left. A command that reaches the FIFO before it
empties is part of the run. Nothing is forced while no status credit is
free, so keys flow while the status FIFO is full.

A COMMAND write is performed in the cycle after the later of its AW and W
handshakes, once the B response of the previous write has been accepted. A
command that is at the head of the command FIFO and waits under a busy key
stream is forced exactly UPDATE_WAIT + 1 cycles after the cycle in which its
write is performed, so with an empty command FIFO and no B response waiting,
the first rising edge without a key handshake is the (UPDATE_WAIT + 2)th
after the later of the AW and W handshakes.

UPDATE_WAIT is 16 after reset and can be set from 1 to 32. Each command takes
exactly one cycle from the key stream, so with the result stream ready the
key stream keeps at least one key per cycle less the command rate.

4.5 Status FIFO
---------------

Every command ends when its bubble has passed the counter stages, and its
status is then pushed into the status FIFO. The status holds the fields
given below.

==================  =====  ======================================================
Field               Bits   Description
==================  =====  ======================================================
Sequence number     16     Of the command
Opcode              4      As written to COMMAND, also for BAD_OPCODE
Code                2      Section 4.3
Index               16     As written to COMMAND, also for SET_DEFAULT
Payload             128    Packets in bits 63:0, bytes in bits 127:64
==================  =====  ======================================================

Statuses are pushed at most one per cycle, in sequence order, whatever their
codes. Because a command issues only with a status credit, the status FIFO
never overflows and no status or payload is lost. While 16 statuses wait to
be popped, commands wait in the command FIFO, and once it holds four, COMMAND
writes get SLVERR. Keys keep flowing meanwhile.

A read of STATUS_POP pops the oldest status. It returns the sequence number,
opcode and code with VALID set, and in the same access loads the index into
STATUS_INDEX and the payload into STATUS_PAYLOAD0 to 3. Those five registers
keep their values until the next pop that returns VALID. A read of
STATUS_POP with the FIFO empty returns 0 and changes nothing.

5 Ordering
==========

5.1 Rule set seen by a key
--------------------------

Keys and bubbles enter the pipeline one per cycle, so they are totally
ordered by the cycle in which they enter. The lookup state is the entries,
the range checkers and the default action. Every result equals the
classification of its key under the state left by exactly the commands whose
bubbles entered before the key's handshake, applied in sequence order. No
part of a key's classification sees a command that its other parts don't.

The bubble cycle is not seen at the ports. As the host sees it, the commands
applied to a key are a prefix of the accepted commands in sequence order,
and the prefix obeys the rules below.

* It includes every command whose status was popped by a STATUS_POP read
  whose R handshake came before the key's handshake.
* It includes every command whose status was counted in CMD_LEVEL[12:8],
  or popped before, by a read whose R handshake came before the key's
  handshake, because a status is pushed only after its bubble has passed
  the last stage of the pipeline.
* It excludes every command whose COMMAND write had not had both its AW and
  W handshakes before the key's handshake.
* It is never shorter than the prefix applied to an earlier key.

Each result therefore equals the classification under the state before or
after each command that overlapped the key, and never under a third state or
an older one than an earlier key saw.

5.2 Counters
------------

A hit is counted on the rule version that produced it. The counts returned
by a command are those of every key that the entry won, whose handshake came
before the command's bubble and after the bubble of the entry's previous
counter reset (or after reset). WRITE_ENTRY, CLEAR_ENTRY and READ_COUNTERS
with CLEAR reset the counters in the same bubble, so a key behind the bubble
is counted afresh. Hits on one entry are counted whatever their spacing in
the key stream, including in consecutive cycles.

For each entry, the results with hit set and that entry index equal the sum
of the packet counts returned for it by WRITE_ENTRY, CLEAR_ENTRY and
READ_COUNTERS with CLEAR, plus the packet count of a final READ_COUNTERS
pushed after the last key's handshake. The byte counts obey the same sum over
the keys' lengths.

5.3 Concurrent requests
-----------------------

The table below gives the outcome wherever requests meet on one piece of
state or resource, or states that the order is free.

================================================  ===================================================
Requests                                          Outcome
================================================  ===================================================
A key and a command on the entry it would win     A key accepted before the bubble is classified and
or match                                          counted under the old rule, and a key behind it
                                                  under the new rule, in every field. A key never sees
                                                  part of each.
A key and a WRITE_RANGE                           The key uses the old or the new checker as a whole,
                                                  by the same rule.
Two commands on one entry                         Applied in sequence order, one bubble each. The
                                                  second returns the counts of the keys between the
                                                  two bubbles, which is zero when the first reset the
                                                  counters and they issued in consecutive cycles.
A READ_COUNTERS among hits on its entry           Returns exactly the hits of keys accepted before its
                                                  bubble. With CLEAR, keys behind it count from zero.
A SET_DEFAULT behind a WRITE_ENTRY                Applied in sequence order. A key between the two
                                                  bubbles sees the new rule and the old default, and
                                                  no key sees the new default with the old rule.
A command pushed with 16 statuses unpopped        It waits in the command FIFO. Keys are not held back
                                                  for it.
A push into a full command FIFO                   SLVERR. Whether a command leaving the FIFO in the
                                                  same cycle makes room is free, so software that
                                                  reads the command level below 4 and is the only
                                                  pusher is never refused.
A status pop while a status is pushed             No status is lost or returned twice. A pop of an
                                                  empty FIFO in the same cycle as a push returns
                                                  either VALID 0 or the new status.
A staging write behind a COMMAND write            The pushed command keeps its copy.
An UPDATE_WAIT write while commands wait          The waiting commands are forced after either the
                                                  old or the new wait.
A control read and write of one register in       The read returns the value before or after the
the same cycle                                    write.
Clearing a sticky INT_STATUS bit as it is set     The bit stays set.
Clearing ENABLE while keys arrive                 Keys accepted up to the B handshake are classified.
                                                  None is accepted after it.
Keys and commands during the counter clear        s_key_tready_o is low. Commands are accepted into
                                                  the command FIFO and wait there.
Reset during traffic                              As in section 8.
================================================  ===================================================

6 Registers
===========

6.1 Access rules
----------------

Registers are 32 bits at word-aligned offsets. The access types used in the
map are defined below.

======  ===============================================================
Access  Meaning
======  ===============================================================
RO      Read only. A write gets SLVERR and changes nothing.
RW      Read and write. A read returns the defined fields last written.
WO      Write only. A read returns 0 with OKAY.
RP      Read only, and a read pops a FIFO. A write gets SLVERR.
W1C     Writing 1 clears the bit. Writing 0 has no effect.
======  ===============================================================

Undefined bits read as 0 and are ignored on a write. An address that is
not in the map, or not word-aligned, is undefined. A write to an undefined
address, or with WSTRB other than 1111, gets SLVERR and changes nothing. A
read of an undefined address gets SLVERR and data 0. Software sees the
registers through the C header sw/aks_acl_regs.h.

6.2 Register map
----------------

The full map is given in the table below.

=========  ==================  ======  ===========  ==================================================
Offset     Name                Access  Reset        Fields
=========  ==================  ======  ===========  ==================================================
0x000      ID                  RO      0x414B_4143  [31:0] identifier, "AKAC" in ASCII
0x004      BUILD               RO      0x0101_0000  [31:16] version 0x0101
0x008      SIZE                RO      see 6.3      [10:0] ENTRY_COUNT, [19:16] BANK_COUNT,
                                                    [28:24] RANGE_COUNT
0x010      CTRL                RW      0x0          [0] ENABLE
0x014      STATUS              RO      0x1          [0] IDLE, [1] READY
0x018      UPDATE_WAIT         RW      0x10         [5:0] wait in cycles, 1 to 32
0x020      CMD_VALUE[w]        RW      0x0          Match key bits 32w + 31 to 32w, w = 0 to 4.
(+ 4w)                                              Word 4 holds bits 143:128 in [15:0]
0x040      CMD_MASK[w]         RW      0x0          As CMD_VALUE
(+ 4w)
0x060      CMD_PRIORITY        RW      0x0          [15:0] priority
0x064      CMD_ACTION          RW      0x0          [31:0] action
0x068      CMD_RANGE           RW      0x0          [15:0] low, [31:16] high
0x070      COMMAND             WO      0x0          [3:0] opcode, [8] CLEAR, [12] RANGE_ENABLE,
                                                    [13] RANGE_FIELD, [31:16] index
0x074      CMD_LEVEL           RO      0x0          [2:0] command FIFO level, [12:8] status FIFO
                                                    level, [31:16] next sequence number
0x078      STATUS_POP          RP      0x0          [31] VALID, [25:24] code, [19:16] opcode,
                                                    [15:0] sequence number
0x07C      STATUS_INDEX        RO      0x0          [15:0] index of the last popped status
0x080      STATUS_PAYLOAD[w]   RO      0x0          Payload bits 32w + 31 to 32w of the last popped
(+ 4w)                                              status, w = 0 to 3
0x090      INT_STATUS          W1C     0x0          [0] CMD_STATUS, [1] CMD_ERROR, [2] CMD_REFUSED
0x094      INT_ENABLE          RW      0x0          [2:0] enables of the INT_STATUS bits
0x100      KEYS_IN             RO      0x0          Keys accepted
0x104      RESULTS_OUT         RO      0x0          Results accepted
0x108      HITS                RO      0x0          Results accepted with hit set
0x10C      MISSES              RO      0x0          Results accepted with hit clear
0x110      BUBBLES             RO      0x0          Bubbles issued, rejected commands included
0x114      CMD_REFUSED         RO      0x0          COMMAND writes refused for a full FIFO
0x120      STATUS_CODE[c]      RO      0x0          Statuses pushed with code c, c = 0 to 2
(+ 4c)
=========  ==================  ======  ===========  ==================================================

The counters from KEYS_IN on are 32 bits, wrap, and are cleared only by
reset. Each counts its event up to two cycles after it happens, so all are
exact once the streams have drained and STATUS.IDLE is set.

6.3 Identification and status
-----------------------------

SIZE reads ENTRY_COUNT, BANK_COUNT and 16. The shipped build reads
0x1004_0200.

The bits of STATUS are given below. Both follow the state they report by up
to two cycles.

=====  ======  ==================================================================
Bit    Name    Set while
=====  ======  ==================================================================
0      IDLE    No key or bubble is in flight, the result FIFO is empty and the
               command FIFO is empty
1      READY   The counter clear after reset has ended
=====  ======  ==================================================================

A key is in flight from its handshake until its result is accepted, and a
bubble from its issue until its status is pushed. IDLE set therefore means
that every accepted key has had its result accepted and every accepted
command has pushed its status.

UPDATE_WAIT takes values 1 to 32 in bits 5:0. A write of any 32-bit value
outside 1 to 32 gets SLVERR and changes nothing, so this register does not
ignore its undefined bits.

6.4 Command registers
---------------------

The staging registers are CMD_VALUE0 to 4, CMD_MASK0 to 4, CMD_PRIORITY,
CMD_ACTION and CMD_RANGE. Word w of CMD_VALUE and CMD_MASK holds match key
bits 32w + 31 to 32w, and bits 31:16 of word 4 are undefined. The fields of
COMMAND are given below.

=======  ============  ==========================================================
Bits     Field         Values
=======  ============  ==========================================================
3:0      opcode        Section 4.2. Other values are rejected with BAD_OPCODE.
8        CLEAR         READ_COUNTERS resets the counters it returns
12       RANGE_ENABLE  WRITE_RANGE sets the checker's enable
13       RANGE_FIELD   WRITE_RANGE selects src_port (0) or dst_port (1)
31:16    index         Entry of WRITE_ENTRY, CLEAR_ENTRY and READ_COUNTERS,
                       checker of WRITE_RANGE
=======  ============  ==========================================================

Every COMMAND write that is not refused pushes a command, whatever its
opcode. CMD_LEVEL[2:0] is the number of commands in the command FIFO (0 to
4), not counting commands that have issued. CMD_LEVEL[12:8] is the number of
statuses ready to pop (0 to 16). CMD_LEVEL[31:16] is the sequence number
that the next accepted push will get.

STATUS_PAYLOAD0 and 1 hold the packet count, low word first, and
STATUS_PAYLOAD2 and 3 hold the byte count.

6.5 Interrupts
--------------

The bits of INT_STATUS are given below.

=====  ============  =====================================================
Bit    Name          Set
=====  ============  =====================================================
0      CMD_STATUS    When a status is pushed into the status FIFO
1      CMD_ERROR     When a status with a code other than OK is pushed
2      CMD_REFUSED   When a COMMAND write is refused
=====  ============  =====================================================

Every bit is sticky and is cleared by writing 1 to it. An event in the same
cycle as a write that clears its bit leaves the bit set. Note that
CMD_STATUS does not follow the status FIFO level, so software that pops
several statuses per interrupt clears the bit before it reads CMD_LEVEL.
irq_o is the OR of INT_STATUS AND INT_ENABLE, driven from a register.

7 Errors
========

7.1 Command errors
------------------

A command with an unknown opcode or an index out of range ends with
BAD_OPCODE or BAD_INDEX (section 4.3), changes nothing and counts in
STATUS_CODE[1] or STATUS_CODE[2]. Its status sets INT_STATUS.CMD_ERROR. The
commands before and after it run normally.

7.2 Control port errors
-----------------------

The responses of the control port to improper accesses are given below.

====================================================  ====================================
Access                                                Outcome
====================================================  ====================================
Write to an undefined, RO or RP address               SLVERR, nothing changes
Write with WSTRB other than 1111                      SLVERR, nothing changes
Read of an undefined address                          SLVERR, data 0
COMMAND write with four commands in the command FIFO  SLVERR, dropped, no sequence number,
                                                      counted in CMD_REFUSED
UPDATE_WAIT write of a value outside 1 to 32          SLVERR, nothing changes
STATUS_POP read with the status FIFO empty            OKAY, data 0, nothing popped
====================================================  ====================================

8 Reset
=======

The block has one clock domain and one reset, so a reset of that domain is a
reset of the whole block. rst_ni asserts the internal reset asynchronously,
and is released through a two-stage synchronizer, so the internal reset ends
on the second rising edge of clk_i after rst_ni rises.

A reset does the following:

* Every register returns to its reset value (section 6.2), including CTRL,
  UPDATE_WAIT, the staging registers, the sequence number and every counter.
* Every entry becomes invalid, every range checker is disabled and the
  default action becomes 0.
* Keys in flight are discarded and their results are never sent. A result
  presented on the stream but not yet accepted is lost.
* Queued and issued commands are discarded, and no status is returned for
  them. Queued statuses are lost.
* A control access in progress is abandoned, and its response is never
  sent.

While the internal reset is asserted, s_key_tready_o, m_res_tvalid_o,
s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o, s_axil_arready_o,
s_axil_rvalid_o and irq_o are low, so no port accepts or presents a transfer
while the logic behind it is in reset. The key source, the result sink and
the host need not be reset with the block. A key or control access held
valid across the reset is taken normally once its port is ready again.

When the internal reset ends, the block clears the hit counters of every
entry, one entry per cycle. The clear ends, and STATUS.READY is set, no later
than ENTRY_COUNT + 8 cycles after the internal reset ends. During the clear:

* s_key_tready_o is low.
* The control port does not wait for the clear. s_axil_arready_o rises on
  the first rising edge of clk_i after the internal reset ends, so STATUS
  can be polled. s_axil_awready_o and s_axil_wready_o rise on the rising
  edge that ends the first cycle after the internal reset in which
  s_axil_awvalid_i and s_axil_wvalid_i are both high (section 2.3). An
  access presented earlier, for example in the first cycle after rst_ni
  rises, is held by the host until its ready rises and is then performed
  normally. An access held from the first cycle after rst_ni rises, for a
  write both its address and its data, is therefore taken no later than the
  fourth rising edge of clk_i after rst_ni rises.
* COMMAND writes are accepted into the command FIFO, and the commands wait
  there until the clear has ended.

Keys are accepted after reset only once the clear has ended and software has
set CTRL.ENABLE. Rules, range checkers and the default action are lost on
reset, and software writes them again.

9 Performance
=============

The targets are given in the table below. Each is measured at the top level
with the key source offering a key in every cycle, unless a condition says
otherwise.

===================  ============================================  ================================================
Figure               Target                                        Conditions and counting
===================  ============================================  ================================================
Throughput with      At least 0.99 keys accepted per cycle over    ENTRY_COUNT 512, result stream always ready, a
commands             100,000 keys                                  WRITE_ENTRY every 400 cycles and a
                                                                   READ_COUNTERS every 1,000 cycles. Counted from
                                                                   the first key handshake to the last.
Throughput without   1.0 keys accepted per cycle over 100,000      ENTRY_COUNT 64, 512 and 1,024, result stream
commands             keys                                          always ready, no command
Key latency          At most 16 cycles                             From the key handshake to the first cycle in
                                                                   which its result is valid, with the result
                                                                   stream ready, no older result waiting and no
                                                                   bubble
Command latency      At most 64 cycles                             From the later of the AW and W handshakes of a
                                                                   COMMAND write to the first cycle in which its
                                                                   status can be popped. Key stream at full rate
                                                                   with the result stream ready, for each command
                                                                   of a burst of four back-to-back COMMAND writes,
                                                                   at every UPDATE_WAIT from 1 to 32, with room in
                                                                   the status FIFO
Clock                320 MHz                                       ASAP7, slow and fast corners, after routing
===================  ============================================  ================================================
