==========================================
Aksu-ECMP Interface Specification
==========================================

1 Overview
==========

Aksu-ECMP is a weighted equal-cost multipath resolver. Each request names an
ECMP group and carries a packet's header. The block hashes the packet's flow
fields, maps the hash onto the group's region of the bucket table and returns
the next hop held by that bucket. It takes one request per clock and returns
one result per request, in request order.

A member's weight is its share of the group's buckets. Host software computes
the shares and writes the buckets through an AXI4-Lite control port while
requests flow. Because a group's region keeps its size while members change,
a change rewrites only the buckets that change hands, and every other flow
keeps its next hop. Every command is applied between two requests, so each
result is the resolution under the table state before or after each command
that overlapped it, and successive requests never see an older state. A group
can move to a new region with one descriptor write. An activity bit per bucket
and a conditional bucket write let the host move a bucket only after no
request has read it for a time of its choosing.

The block runs on one clock at 320 MHz and has no external memory.

1.1 Parameters
--------------

The top, aks_ecmp, has the parameters given in the table below.

============  =======  ==============================  ============================
Parameter     Shipped  Range                           Use
============  =======  ==============================  ============================
GROUP_COUNT   1,024    64 to 4,096, power of two       Group descriptors
BUCKET_COUNT  8,192    1,024 to 16,384, power of two   Buckets shared by all groups
============  =======  ==============================  ============================

Neither parameter changes the latency, the credit count or any format. The
activity bits are kept in BUCKET_COUNT / 64 rows of 64 bits, and the sweep
after reset takes sweep_length = max(GROUP_COUNT, BUCKET_COUNT) cycles
(section 8). The SIZE register reports both parameters.

This specification describes release 1.1, whose BUILD register reads
version 0x0101.

1.2 Fixed figures
-----------------

The fixed figures of every build are listed below.

=====================================  ===========================
Item                                   Value
=====================================  ===========================
Clock                                  320 MHz
Request data, request user data        128 bits, 32 bits
Result                                 64 bits
Hash                                   16 bits
Hash seed                              32 bits
Region size                            1 to 4,096 buckets
Next hop                               24 bits
Activity row                           64 buckets
Result credits and result FIFO         16
Command FIFO                           4 commands
Status FIFO                            16 statuses
Status payload                         64 bits
UPDATE_WAIT                            1 to 32 cycles
=====================================  ===========================

2 Ports
=======

Valid and ready follow the AXI4-Stream and AXI4-Lite rules, so a valid
output stays high with stable payload until it is accepted. s_req_tready_o
does not depend on s_req_tvalid_i, and m_res_tvalid_o does not depend on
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

2.2 Request and result streams
------------------------------

The stream ports are listed below.

================  ===  =====  =======================================
Port              Dir  Width  Description
================  ===  =====  =======================================
s_req_tdata_i     in   128    Packet header (section 3.1)
s_req_tuser_i     in   32     Tag and group (section 3.1)
s_req_tvalid_i    in   1      Request valid
s_req_tready_o    out  1      Request ready
m_res_tdata_o     out  64     Result (section 3.4)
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

The port takes a write's address and data while the B response of the
previous write waits, and takes a read address while the previous read data
waits. Reads and writes proceed independently of each other.

The address and data of a write are taken together, in one cycle, once both
are valid. s_axil_awready_o and s_axil_wready_o are one signal. It is high
in the cycle after a cycle in which s_axil_awvalid_i and s_axil_wvalid_i are
both high and every write taken before was performed in that cycle or
earlier. The AW and W handshakes of a write therefore take place in the same
cycle, at the earliest in the cycle after both valids are high. The host
must raise both valids without waiting for either ready, as AXI4 requires.

A write is performed in the first cycle that follows both its AW and W
handshakes and in which no earlier B response is waiting, and its B response
is valid from the next cycle. Writes therefore take effect in the order of
their B responses. A read is performed in the first cycle that follows its
AR handshake and in which no earlier read data is waiting. It returns the
state of that cycle, so it sees every write whose B handshake came before
its AR handshake.

3 Resolution
============

3.1 Request format
------------------

A request is one TDATA word and one TUSER word, laid out as in the two tables
below. TDATA holds the header fields in the same places as the key of
Aksu-ACL, so one header word can feed both blocks.

=======  ===============  =========================================================
TDATA    Field            Use
=======  ===============  =========================================================
31:0     src_addr         Source IPv4 address, hashed
63:32    dst_addr         Destination IPv4 address, hashed
79:64    src_port         Source transport port, hashed
95:80    dst_port         Destination transport port, hashed
103:96   protocol         IP protocol, hashed
117:104  dscp, tcp_flags  Ignored
118      fragment         The packet is a fragment (section 3.2)
119      later_fragment   Ignored
127:120  list             Ignored
=======  ===============  =========================================================

=======  ===============  =========================================================
TUSER    Field            Use
=======  ===============  =========================================================
15:0     tag              Copied to the result
31:16    group            Group index. A value of GROUP_COUNT or above gives
                          NO_GROUP.
=======  ===============  =========================================================

All values of all fields are legal.

3.2 Flow hash
-------------

The hash is computed in two steps. The first is a CRC over the flow fields,
which does not depend on the seed. The second mixes the CRC with the 32-bit
seed through a multiply, whose carries make the seed act non-linearly. The
seed and the field enables are set by SET_HASH (section 4.2). After reset the
seed is 0 and every field is enabled.

**CRC step.** The CRC is the standard CRC-32C (Castagnoli): polynomial
0x1EDC6F41, input and output reflected, initial value 0xFFFFFFFF and final
XOR 0xFFFFFFFF. Its check value over the nine ASCII bytes "123456789" is
0xE3069283. In the reflected form used here, each byte enters least
significant bit first and the register shifts right, as below.

.. code-block:: text

   crc = 0xFFFFFFFF
   for each input byte, byte 0 first:
       crc = crc XOR byte
       repeat 8 times:
           if bit 0 of crc is 1:  crc = (crc >> 1) XOR 0x82F63B78
           else:                  crc = crc >> 1
   crc = crc XOR 0xFFFFFFFF

**Input bytes.** The input is always 13 bytes, taken from TDATA in network
byte order (most significant byte of each field first), as in the table
below. A field whose enable bit is clear enters as zero bytes, so the byte
count stays 13.

=========  =============  ===========  ============
Bytes      TDATA bits     Field        Enable bit
=========  =============  ===========  ============
0 to 3     31:24, 23:16,  src_addr     0
           15:8, 7:0
4 to 7     63:56, 55:48,  dst_addr     1
           47:40, 39:32
8, 9       79:72, 71:64   src_port     2
10, 11     95:88, 87:80   dst_port     3
12         103:96         protocol     4
=========  =============  ===========  ============

**Fragments.** A request with TDATA bit 118 set hashes with bytes 8 to 11
as zero, whatever the enables, so every fragment of a datagram takes the
same path. The other bytes follow the enables as usual.

**Seeded mix.** The hash is bits 31:16 of

   mix = ((crc XOR seed) x 0x9E3779B1) mod 2^32

and the other bits of mix are not used.

**Worked example.** The request below has src_addr 10.0.0.1, dst_addr
192.168.1.2, src_port 12345, dst_port 80 and protocol 6:

   TDATA = 0x0000_0006_0050_3039_C0A8_0102_0A00_0001

Its CRC input is the bytes 0A 00 00 01 C0 A8 01 02 30 39 00 50 06. The table
below gives the hash under four settings, and the bucket it selects in a
group with base 100 and size 1,000 (section 3.3). The fragment case sets
TDATA bit 118, which makes TDATA 0x0040_0006_0050_3039_C0A8_0102_0A00_0001.

===============================  ==========  ==========  ======  ======
Setting                          crc         mix         hash    Bucket
===============================  ==========  ==========  ======  ======
Seed 0, enables 0x1F             0x4D723419  0x25F4D649  0x25F4  248
Seed 0x1234ABCD, enables 0x1F    0x4D723419  0x6FEBB594  0x6FEB  537
Seed 0, enables 0x1F, fragment   0x0C6ABBF0  0x893060F0  0x8930  635
Seed 0, enables 0x03             0x2ACB5C18  0x4E4A0498  0x4E4A  405
===============================  ==========  ==========  ======  ======

**Seed choice.** A chip that forwards to a chip running the same hash should
use a different seed, or the second chip sends every flow that reached it
through one first-tier member to one member of its own. The mix breaks this
only for seeds that differ in many bits. Because (crc XOR a) - (crc XOR b)
depends only on the crc bits where seeds a and b differ, two seeds that
differ in a few bits, or that are complements of each other (0 and
0xFFFFFFFF, for example), still give strongly related hashes. Seeds should
therefore be drawn at random and independently for each chip. The
seed-independence target of section 10 is stated for the seeds 0x1234ABCD
and 0x9E3779B9.

3.3 Group descriptors and buckets
---------------------------------

Each group g (0 to GROUP_COUNT - 1) has a descriptor, made of the fields in
the table below. A valid group owns the buckets base to base + size - 1, its
region.

======  =====  ===============================================================
Field   Bits   Use
======  =====  ===============================================================
valid   1      The group can be resolved
base    14     First bucket of the region
size    13     Buckets in the region, 1 to 4,096
======  =====  ===============================================================

WRITE_GROUP accepts a valid descriptor only with base + size at most
BUCKET_COUNT (section 4.3), so a region never runs past the last bucket.
Regions of different groups may overlap as far as the block is concerned,
and the host procedures of section 9 keep them apart.

Each bucket b (0 to BUCKET_COUNT - 1) holds the fields given below.

=========  =====  ============================================================
Field      Bits   Use
=========  =====  ============================================================
valid      1      The bucket holds a next hop
next_hop   24     Returned in the result
=========  =====  ============================================================

The bucket of a request with hash h in a valid group is

   bucket = base + ((h x size) >> 16)

The offset (h x size) >> 16 lies between 0 and size - 1, because h is at
most 65,535, so the bucket is always inside the region. Offset k is selected
by the hash values from ceil(k x 65,536 / size) to ceil((k + 1) x 65,536 /
size) - 1, so every bucket of a region gets either floor(65,536 / size) or
ceil(65,536 / size) of the 65,536 hash values, and no two buckets' shares
differ by more than one value. A region of 1,000 buckets gives each bucket
65 or 66 values.

3.4 Result format
-----------------

A result is one 64-bit TDATA word, laid out as in the table below.

=======  ========  ================================================================
Bits     Field     Description
=======  ========  ================================================================
23:0     next_hop  Next hop of the bucket for OK, 0 otherwise
37:24    bucket    Bucket index for OK and NO_BUCKET, 0 for NO_GROUP
45:38    zero      Always 0
47:46    status    0 OK, 1 NO_GROUP, 2 NO_BUCKET
63:48    tag       Tag of the request
=======  ========  ================================================================

The status is decided as in the table below, first row first.

======  ==========  =================================================================
Code    Status      Condition
======  ==========  =================================================================
1       NO_GROUP    The group index is GROUP_COUNT or above, or the group's descriptor
                    is not valid
2       NO_BUCKET   The request's bucket is not valid
0       OK          Otherwise
======  ==========  =================================================================

The value 3 is never returned. The request stream has no other error case.

3.5 Activity bits
-----------------

Every bucket has an activity bit. A request whose status is OK or NO_BUCKET
sets the bit of its bucket. A NO_GROUP request sets no bit. Bits are cleared
by the sweep after reset, by READ_ACTIVITY with CLEAR for the bits of its
mask, and by WRITE_BUCKET_IF_IDLE for the bit of its own bucket, whatever its
outcome. A bit is therefore set when, and only when, a request has read the
bucket since the bit was last cleared. Requests on one bucket are recorded
whatever their spacing, including in consecutive cycles. The bits are seen only
through READ_ACTIVITY payloads and WRITE_BUCKET_IF_IDLE outcomes. Section 5.2
places these operations among the requests.

Row r holds the bits of buckets 64r to 64r + 63, bucket 64r + k in bit k.

3.6 Flow control
----------------

A request is accepted at a rising edge of clk_i with s_req_tvalid_i and
s_req_tready_o both high. Every accepted request gets exactly one result, and
results leave in request order.

s_req_tready_o is high when all of the following hold:

* CTRL.ENABLE is set.
* The sweep after reset has ended (section 8).
* The block holds a result credit.
* No forced bubble is being taken (section 4.4).

The block holds 16 result credits, one per place in its result FIFO. A
request handshake spends one, and a result handshake returns it, so at no
time do accepted requests outnumber accepted results by more than 16. A
request accepted in cycle 0 has its result on the stream, with
m_res_tvalid_o high, in cycle 8 when the result stream is ready and no older
result waits, so the latency is 8 cycles. A credit spent in cycle 0 can be spent again in cycle 10. The 16
credits cover that loop, so with the result stream always ready they never
run out, and s_req_tready_o stays high except in the cycles of forced
bubbles. When the result stream stalls, credits run out and s_req_tready_o
falls. Commands still run.

3.7 Enable
----------

Requests are accepted only while CTRL.ENABLE is set. No request handshake
takes place in a cycle after the B handshake of a write that clears ENABLE.
Every accepted request is resolved and its result is sent, whatever ENABLE
does afterwards. ENABLE changes no result, and commands run whether it is set
or not, so the tables can be filled before requests start.

4 Commands
==========

4.1 Issuing a command
---------------------

The host writes the staging registers that the command needs (section 6.4)
and then writes COMMAND with the opcode, the index and the CLEAR flag. The
write pushes the command, with a copy of every staging register and the next
sequence number, into the 4-entry command FIFO. The staging registers keep
their values, so a command that differs from the previous one in one field
needs one staging write. A later staging write never changes a command
already pushed.

The sequence number is a 16-bit count that starts at 0 after reset, is given
to each accepted push and wraps. A COMMAND write while the command FIFO holds
four commands gets SLVERR, is dropped, uses no sequence number, increments
CMD_REFUSED and sets INT_STATUS.CMD_REFUSED.

Commands take effect in sequence order, one bubble each (section 4.4). Every
pushed command, including one that fails the checks of section 4.3, ends
with exactly one status pushed into the status FIFO.

4.2 Operations
--------------

The opcodes are given in the table below, with the fields that each command
uses, its effect and the payload of its status.

====  ======================  ======================  ====================================  ====================
Code  Command                 Fields used             Effect                                Payload
====  ======================  ======================  ====================================  ====================
1     WRITE_GROUP             index (group),          Writes the group's descriptor         Zero
                              CMD_GROUP_BASE,
                              CMD_GROUP_SIZE
2     WRITE_BUCKET            index (bucket),         Writes the bucket's valid bit and     Zero
                              CMD_BUCKET              next hop
3     WRITE_BUCKET_IF_IDLE    index (bucket),         If the bucket's activity bit is       Zero
                              CMD_BUCKET              clear, writes the bucket as
                                                      WRITE_BUCKET does. Otherwise writes
                                                      nothing and ends with ACTIVE. In
                                                      both cases clears the bucket's
                                                      activity bit.
4     READ_ACTIVITY           index (row), CLEAR,     Returns the row's activity bits.      The row before the
                              CMD_CLEAR_MASK0, 1      With CLEAR set, clears the bits that  clear, bucket
                                                      are 1 in the mask.                    64 x index + k in
                                                                                            bit k
5     SET_HASH                CMD_HASH_SEED,          Writes the seed and the field         Zero
                              CMD_HASH_FIELDS         enables
====  ======================  ======================  ====================================  ====================

A WRITE_GROUP with CMD_GROUP_BASE.VALID set writes a valid descriptor with
the staged base and size. With VALID clear it writes an invalid descriptor
with base and size 0, and the staged base and size are not checked. A
WRITE_BUCKET or WRITE_BUCKET_IF_IDLE with CMD_BUCKET.VALID clear writes an
invalid bucket, which its requests see as NO_BUCKET.

READ_ACTIVITY without CLEAR changes nothing, and with CLEAR and a zero mask
it also changes nothing. WRITE_BUCKET leaves the activity bit alone. Fields
not listed for a command are ignored, and SET_HASH ignores the index. Every
rejected command, and every command other than READ_ACTIVITY, returns a zero
payload.

4.3 Validation and status codes
-------------------------------

A command is checked when it reaches the head of the command FIFO, in the
order of the table below. The first rule broken gives its code. The index is
checked as the full 16-bit field, and the staged base and size as 16-bit
values, with base + size computed without overflow.

====  ============  ==================================================================
Code  Name          Condition
====  ============  ==================================================================
4     BAD_OPCODE    The opcode is not 1 to 5
2     BAD_INDEX     The index is GROUP_COUNT or above for WRITE_GROUP, BUCKET_COUNT
                    or above for WRITE_BUCKET and WRITE_BUCKET_IF_IDLE, or
                    BUCKET_COUNT / 64 or above for READ_ACTIVITY
3     BAD_RANGE     WRITE_GROUP with VALID set, and a size of 0, a size above 4,096,
                    or base + size above BUCKET_COUNT
1     ACTIVE        WRITE_BUCKET_IF_IDLE found the bucket's activity bit set
0     OK            Otherwise
====  ============  ==================================================================

A command rejected with BAD_OPCODE, BAD_INDEX or BAD_RANGE changes nothing,
not even an activity bit, and returns a zero payload, but otherwise runs like
any other. It takes a bubble, waits for a status credit and ends in sequence
order. ACTIVE is an outcome, not an error. It is decided when the bubble
passes the bucket stage, and it does not raise INT_STATUS.CMD_ERROR.

4.4 Bubbles and UPDATE_WAIT
---------------------------

A command reaches the tables only in a bubble, one cycle in which the request
stream takes no request and the command enters the pipeline in a request's
place. The command at the head of the command FIFO issues when all of the
following hold:

* The sweep after reset has ended.
* A status credit is free. Status credits are the free places of the
  status FIFO less the commands issued whose statuses are not yet pushed.
* No request handshake takes place in the cycle.

With a gap in the request stream, a command therefore issues in the first
cycle in which it is at the head and no request is accepted. A command can
issue no earlier than the cycle after its push. To keep a busy
request stream from holding commands back, once the oldest waiting command
has waited UPDATE_WAIT cycles since its push, s_req_tready_o is held low and
the waiting commands issue in consecutive cycles, one bubble each, until the
command FIFO is empty or no status credit is left. A command that reaches
the FIFO before it empties is part of the run. Nothing is forced while no
status credit is free, so requests flow while the status FIFO is full.

A command is pushed in the cycle in which its COMMAND write is performed
(section 2.3). The age of a command is 0 in the cycle after its push. A
command that is at the head of the command FIFO and waits under a busy
request stream is forced exactly UPDATE_WAIT + 1 cycles after the cycle of
its push, and every command issues no later than that, given a free status
credit. With an empty command FIFO and no B response waiting, the forced
bubble is therefore taken at the (UPDATE_WAIT + 2)th rising edge after the
later of the AW and W handshakes of its COMMAND write.

UPDATE_WAIT is 16 after reset and can be set from 1 to 32. Each command takes
one cycle from the request stream, so with the result stream ready the
request stream keeps one request per cycle less the command rate.

4.5 Status FIFO
---------------

A command ends when its bubble leaves the last stage of the pipeline, and
its status is pushed into the status FIFO in that cycle. It can be popped,
and is counted in CMD_LEVEL, from the next cycle. A bubble taken in cycle t
pushes its status in cycle t + 7. The status holds the fields given below.

==================  =====  ======================================================
Field               Bits   Description
==================  =====  ======================================================
Sequence number     16     Of the command
Opcode              4      As written to COMMAND, also for BAD_OPCODE
Code                3      Section 4.3
Index               16     As written to COMMAND, also for SET_HASH
Payload             64     Section 4.2
==================  =====  ======================================================

Statuses are pushed at most one per cycle, in sequence order, whatever their
codes. Because a command issues only with a status credit, the status FIFO
never overflows and no status or payload is lost. While 16 statuses wait to
be popped, commands wait in the command FIFO, and once it holds four, COMMAND
writes get SLVERR. Requests keep flowing meanwhile.

A read of STATUS_POP pops the oldest status. It returns the sequence number,
opcode and code with VALID set, and in the same access loads the index into
STATUS_INDEX and the payload into STATUS_PAYLOAD0 and 1. Those three registers
keep their values until the next pop that returns VALID. A read of
STATUS_POP with the FIFO empty returns 0 and changes nothing.

5 Ordering
==========

5.1 Table state seen by a request
---------------------------------

Requests and bubbles enter the pipeline one per cycle, so they are totally
ordered by the cycle in which they enter. The table state is the group
descriptors, the buckets, the activity bits, the seed and the field enables.
Every result equals the resolution of its request under the state left by
the commands whose bubbles entered before the request's handshake,
applied in sequence order. No part of a resolution sees a command that
another part does not. The hash, the descriptor and the bucket are all taken
from one state.

The bubble cycle is not seen at the ports. As the host sees it, the commands
applied to a request are a prefix of the accepted commands in sequence
order, and the prefix obeys the rules below.

* It includes every command whose status was popped by a STATUS_POP read
  whose R handshake came before the request's handshake.
* It includes every command whose status was counted in CMD_LEVEL[15:8],
  or popped before, by a read whose R handshake came before the request's
  handshake.
* It excludes every command whose COMMAND write had not had both its AW and
  W handshakes before the request's handshake.
* It is never shorter than the prefix applied to an earlier request.

Each result therefore equals the resolution under the state before or after
each command that overlapped the request, never under a third state, and
never under an older one than an earlier request saw.

5.2 Activity
------------

Activity bits follow the same total order. In that order, a request with
status OK or NO_BUCKET sets its bucket's bit. A READ_ACTIVITY returns its
row as it stands at its place and then, with CLEAR, clears the mask's bits.
A WRITE_BUCKET_IF_IDLE tests its bucket's bit at its place, writes the bucket
if the bit is clear, and then clears the bit. Hence:

* A READ_ACTIVITY payload has bit k set when, and only when, a request with
  status OK or NO_BUCKET for bucket 64 x index + k entered after the last
  clear of that bit and before the READ_ACTIVITY's bubble.
* A WRITE_BUCKET_IF_IDLE ends with ACTIVE when, and only when, such a
  request for its bucket entered after the last clear of that bit and before
  its bubble. Requests for other buckets of the row have no effect on it.
* A request that enters after the bubble of a clear sets the bit again, and
  reads the new bucket if the clear was a WRITE_BUCKET_IF_IDLE that wrote.

5.3 Concurrent requests
-----------------------

The table below gives the outcome wherever requests meet on one piece of
state or resource, or states that the order is free.

==================================================  ====================================================
Requests                                            Outcome
==================================================  ====================================================
A request and a WRITE_GROUP of its group            A request accepted before the bubble uses the old
                                                    descriptor and a request behind it the new one.
                                                    Base, size and valid are never mixed.
A request and a WRITE_BUCKET of its bucket          A request accepted before the bubble reads the old
                                                    bucket, and a request behind it the new one.
A request and a WRITE_BUCKET_IF_IDLE of its bucket  A request before the bubble reads the old bucket
                                                    and, if it came after the last clear of the bit,
                                                    makes the command end with ACTIVE. A request behind
                                                    it reads the new bucket if one was written, and sets
                                                    the bit again.
A request and a READ_ACTIVITY of its row            A request before the bubble is in the payload. A
                                                    request behind it is not, and sets its bit after the
                                                    clear.
A request and a SET_HASH                            A request before the bubble hashes with the old seed
                                                    and enables, and a request behind it with the new
                                                    ones. A request never uses one old and one new.
A region switch and rewrites of the old region      A command pushed after the switching WRITE_GROUP can
                                                    rewrite buckets of the old region at once, without
                                                    waiting for the switch's status. Every request that
                                                    used the old descriptor reads its bucket before that
                                                    command's bubble.
Group creation (buckets, then WRITE_GROUP)          The commands can be pushed back to back. No request
                                                    sees the valid group with a bucket that they have
                                                    not yet written.
Two commands on one bucket                          Applied in sequence order, one bubble each. Of two
                                                    WRITE_BUCKET_IF_IDLE in a row, the second writes
                                                    unless a request came between the two bubbles.
Two commands on one activity row                    Applied in sequence order. A READ_ACTIVITY behind
                                                    another returns the bits set between the two bubbles
                                                    and the bits the first did not clear. A
                                                    READ_ACTIVITY behind a WRITE_BUCKET_IF_IDLE of the
                                                    row shows that bucket's bit clear unless a request
                                                    came between.
A command pushed with 16 statuses unpopped          It waits in the command FIFO. Requests are not held
                                                    back for it.
A push into a full command FIFO                     SLVERR. Whether a command leaving the FIFO in the
                                                    same cycle makes room is free, so software that
                                                    reads the command level below 4 and is the only
                                                    pusher is never refused.
A status pop while a status is pushed               No status is lost or returned twice. A pop of an
                                                    empty FIFO in the same cycle as a push returns
                                                    either VALID 0 or the new status.
A staging write behind a COMMAND write              The pushed command keeps its copy.
An UPDATE_WAIT write while commands wait            The waiting commands are forced after either the old
                                                    or the new wait.
A read and a write of one register in one cycle     The read returns the value before or after the
                                                    write.
Clearing an INT_STATUS bit as it is set             The bit stays set.
Clearing ENABLE while requests arrive               Requests accepted up to the B handshake are
                                                    resolved. None is accepted after it.
Requests and commands during the sweep              s_req_tready_o is low. Commands are accepted into
                                                    the command FIFO and wait there.
Reset during traffic                                As in section 8.
==================================================  ====================================================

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

Undefined bits read as 0 and are ignored on a write. An address that is not
in the map, or not word-aligned, is undefined. A write to an undefined
address, or with WSTRB other than 1111, gets SLVERR and changes nothing. A
read of an undefined address gets SLVERR and data 0. Software sees the
registers through the C header sw/aks_ecmp_regs.h.

6.2 Register map
----------------

The full map is given in the table below.

=========  ==================  ======  ===========  ==================================================
Offset     Name                Access  Reset        Fields
=========  ==================  ======  ===========  ==================================================
0x000      ID                  RO      0x414B_4543  [31:0] identifier, "AKEC" in ASCII
0x004      BUILD               RO      0x0101_0000  [31:16] version 0x0101
0x008      SIZE                RO      see 6.3      [15:0] GROUP_COUNT, [31:16] BUCKET_COUNT
0x010      CTRL                RW      0x0          [0] ENABLE
0x014      STATUS              RO      0x1          [0] IDLE, [1] READY
0x018      UPDATE_WAIT         RW      0x10         [5:0] wait in cycles, 1 to 32
0x020      CMD_GROUP_BASE      RW      0x0          [15:0] base, [31] VALID
0x024      CMD_GROUP_SIZE      RW      0x0          [15:0] size
0x028      CMD_BUCKET          RW      0x0          [23:0] next hop, [31] VALID
0x030      CMD_CLEAR_MASK0     RW      0x0          [31:0] mask bits 31:0
0x034      CMD_CLEAR_MASK1     RW      0x0          [31:0] mask bits 63:32
0x038      CMD_HASH_SEED       RW      0x0          [31:0] seed
0x03C      CMD_HASH_FIELDS     RW      0x1F         [4:0] field enables
0x070      COMMAND             WO      0x0          [3:0] opcode, [8] CLEAR, [31:16] index
0x074      CMD_LEVEL           RO      0x0          [7:0] command FIFO level, [15:8] status FIFO
                                                    level, [31:16] next sequence number
0x078      STATUS_POP          RP      0x0          [31] VALID, [26:24] code, [19:16] opcode,
                                                    [15:0] sequence number
0x07C      STATUS_INDEX        RO      0x0          [15:0] index of the last popped status
0x080      STATUS_PAYLOAD0     RO      0x0          Payload bits 31:0 of the last popped status
0x084      STATUS_PAYLOAD1     RO      0x0          Payload bits 63:32 of the last popped status
0x090      INT_STATUS          W1C     0x0          [0] CMD_STATUS, [1] CMD_ERROR, [2] CMD_REFUSED
0x094      INT_ENABLE          RW      0x0          [2:0] enables of the INT_STATUS bits
0x100      REQUESTS            RO      0x0          Requests accepted
0x104      RESULTS             RO      0x0          Results accepted
0x108      NO_GROUP            RO      0x0          Results accepted with status NO_GROUP
0x10C      NO_BUCKET           RO      0x0          Results accepted with status NO_BUCKET
0x110      BUBBLES             RO      0x0          Command bubbles issued, rejected commands
                                                    included, sweep steps excluded
0x114      CMD_REFUSED         RO      0x0          COMMAND writes refused for a full FIFO
0x120+4c   STATUS_CODE[c]      RO      0x0          Statuses pushed with code c, c = 0 to 4
=========  ==================  ======  ===========  ==================================================

The counters from REQUESTS on are 32 bits, wrap, and are cleared only by
reset. Each counts its event up to two cycles after it happens, so all are
exact once the streams have drained and STATUS.IDLE is set.

6.3 Identification and status
-----------------------------

SIZE reads GROUP_COUNT in bits 15:0 and BUCKET_COUNT in bits 31:16. The
shipped build reads 0x2000_0400.

The bits of STATUS are given below. Both follow the state they report by up
to two cycles.

=====  ======  ==================================================================
Bit    Name    Set while
=====  ======  ==================================================================
0      IDLE    No request or command bubble is in flight, the result FIFO is
               empty and the command FIFO is empty
1      READY   The sweep after reset has ended
=====  ======  ==================================================================

A request is in flight from its handshake until its result is accepted, and
a command bubble from its issue until its status is pushed. The steps of the
sweep are not command bubbles and do not clear IDLE. IDLE set therefore means
that every accepted request has had its result accepted and every accepted
command has pushed its status.

UPDATE_WAIT takes values 1 to 32 in bits 5:0. A write of any 32-bit value
outside 1 to 32 gets SLVERR and changes nothing, so this register does not
ignore its undefined bits.

6.4 Command registers
---------------------

The staging registers are CMD_GROUP_BASE, CMD_GROUP_SIZE, CMD_BUCKET,
CMD_CLEAR_MASK0 and 1, CMD_HASH_SEED and CMD_HASH_FIELDS. CMD_GROUP_BASE and
CMD_GROUP_SIZE hold 16 bits each, so a base or size too large for the
descriptor reaches the range check of section 4.3 rather than being cut.
CMD_CLEAR_MASK0 bit k clears bucket 64 x index + k, and CMD_CLEAR_MASK1 bit k
clears bucket 64 x index + 32 + k. The bits of CMD_HASH_FIELDS enable the
fields as in section 3.2: 0 src_addr, 1 dst_addr, 2 src_port, 3 dst_port and
4 protocol. The fields of COMMAND are given below.

=======  ============  ==========================================================
Bits     Field         Values
=======  ============  ==========================================================
3:0      opcode        Section 4.2. Other values are rejected with BAD_OPCODE.
8        CLEAR         READ_ACTIVITY clears the bits of CMD_CLEAR_MASK0 and 1
31:16    index         Group of WRITE_GROUP, bucket of WRITE_BUCKET and
                       WRITE_BUCKET_IF_IDLE, row of READ_ACTIVITY
=======  ============  ==========================================================

Every COMMAND write that is not refused pushes a command, whatever its
opcode. CMD_LEVEL[7:0] is the number of commands in the command FIFO (0 to
4), not counting commands that have issued. CMD_LEVEL[15:8] is the number of
statuses ready to pop (0 to 16). CMD_LEVEL[31:16] is the sequence number
that the next accepted push will get.

6.5 Interrupts
--------------

The bits of INT_STATUS are given below.

=====  ============  =====================================================
Bit    Name          Set
=====  ============  =====================================================
0      CMD_STATUS    When a status is pushed into the status FIFO
1      CMD_ERROR     When a status with code BAD_INDEX, BAD_RANGE or
                     BAD_OPCODE is pushed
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

A command with an unknown opcode, an index out of range or a bad region ends
with BAD_OPCODE, BAD_INDEX or BAD_RANGE (section 4.3), changes nothing and
counts in STATUS_CODE[4], [2] or [3]. Its status sets INT_STATUS.CMD_ERROR.
The commands before and after it run normally. A WRITE_BUCKET_IF_IDLE that
ends with ACTIVE counts in STATUS_CODE[1] and sets only CMD_STATUS.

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
* The seed becomes 0 and the field enables 0x1F.
* Every group descriptor and every bucket becomes invalid, and every activity
  bit is cleared, by the sweep that follows the reset.
* Requests in flight are discarded and their results are never sent. A
  result presented on the stream but not yet accepted is lost.
* Queued and issued commands are discarded, and no status is returned for
  them. Queued statuses are lost.
* A control access in progress is abandoned, and its response is never
  sent.

While the internal reset is asserted, s_req_tready_o, m_res_tvalid_o,
s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o, s_axil_arready_o,
s_axil_rvalid_o and irq_o are low, so no port accepts or presents a transfer
while the logic behind it is in reset. The request source, the result sink
and the host need not be reset with the block. A request or control access
held valid across the reset is taken normally once its port is ready again.

Call the first cycle after the internal reset ends cycle 0. From cycle 0 the
block sweeps the tables, one step per cycle for sweep_length cycles (8,192 at
the shipped size). Step i writes group descriptor i invalid with base and
size 0 (when i < GROUP_COUNT), writes bucket i invalid with next hop 0 and
clears activity row i / 64 (when i < BUCKET_COUNT). The sweep has ended from
cycle sweep_length on. During the sweep:

* s_req_tready_o is low, including in cycle 0, so a request offered in the
  first cycle after reset is not taken until the sweep has ended. With
  CTRL.ENABLE set and no command waiting, s_req_tready_o is high in cycle
  sweep_length. A command that has waited UPDATE_WAIT cycles or more by
  then is forced in that cycle (section 4.4), so the first request is taken
  after it.
* The control port does not wait for the sweep. s_axil_arready_o is high
  from cycle 1, so STATUS can be polled. s_axil_awready_o and
  s_axil_wready_o are high in the cycle after the first cycle, from cycle 0
  on, in which s_axil_awvalid_i and s_axil_wvalid_i are both high (section
  2.3), so a write held in cycle 0 is taken in cycle 1 and CTRL can be
  written. An access presented earlier, for example in cycle 0, is held by
  the host until its ready rises and is then performed normally. An access
  held from the first cycle after rst_ni rises, for a write both its
  address and its data, is therefore taken no later than the fourth rising
  edge of clk_i after rst_ni rises.
* COMMAND writes are accepted into the command FIFO, and the commands wait
  there until the sweep has ended. They issue from cycle sweep_length on.
* STATUS.READY is clear. It is set within two cycles after the sweep ends.

Requests are accepted after reset only once the sweep has ended and software
has set CTRL.ENABLE. Groups, buckets and hash settings are lost on reset,
and software writes them again.

9 Host Procedures
=================

The procedures below keep member changes hitless. The block does not check
them, but the consistency guarantees of this section hold only for a host
that follows them. The rules below apply to all of them.

* Regions of valid groups, and regions being filled for a switch or a new
  group, never overlap.
* At most one procedure runs on a group at a time. Procedures on different
  groups can interleave their commands.
* Every status is popped and checked. A code other than OK or ACTIVE stops
  the procedure.
* Activity bits are cleared only with a mask that holds the buckets of the
  procedure's own group, never a whole row, because another group's
  migration may be timing other buckets of the same row.

9.1 Shares
----------

A group of S buckets whose members have weights w_i (sum W) gives member i
the target count t_i. It is floor(S x w_i / W), and the S - sum(t_i)
buckets left over go one each to the members with the largest remainders
(S x w_i) mod W, ties to the lower member index. The targets sum to S, and
each lies within one bucket of the exact share S x w_i / W.

When the weights change, the new targets are computed the same way. The
donors are the members that hold more buckets than their target, and each
gives up its surplus. The receivers are the members below their target, and
each bucket given up goes to the receiver with the largest shortfall at that
point, ties to the lower member index. For example, a group of 1,000 buckets
at weights 1, 2, 3 and 4 holds 100, 200, 300 and 400 buckets. Adding a member
of weight 5 gives targets of 67, 133, 200, 267 and 333, so the new member
takes 33, 67, 100 and 133 buckets from the four others, 333 moves in all.
Because of the rounding, a member whose share falls can still be one bucket
below its new target and receive one bucket.

9.2 Group creation
------------------

1. Choose a free region of S buckets (1 to 4,096).
2. Compute the targets of section 9.1 and write every bucket of the region
   with WRITE_BUCKET, valid, member i in t_i of them.
3. Write the descriptor with WRITE_GROUP, VALID set, the region's base and
   size S.

Any placement of the members within the region gives the same shares.
Spreading each member over the whole region, rather than in one run, spreads
its later moves over many activity rows. The commands can be pushed back to
back (section 5.3). Requests to the group end with NO_GROUP until the
WRITE_GROUP's bubble, and resolve to the new members from then on. A group
is removed with a WRITE_GROUP with VALID clear, and its region is free for
any command pushed after it.

9.3 Member removal
------------------

A removed member's flows must move, so its buckets are rewritten at once
with WRITE_BUCKET, without an idle test. The removed member takes weight 0,
so it is the only donor and gives up every bucket, and each bucket goes to
a receiver by the rule of section 9.1. No other bucket changes, so every
flow of the other members keeps its next hop.

9.4 Member addition and weight change by idle migration
-------------------------------------------------------

A member addition adds the new member with no buckets, so it starts below
its target. A member addition, a weight increase and a weight decrease each
move the buckets that section 9.1 names, from the donors to the receivers. A moved bucket changes the next hop of the flows
that hash to it, so the host moves a bucket only after it has been idle for
the idle time T, and forces the move after A attempts. T and A are the
parameters of the procedure. T should exceed the longest packet gap of a
flow that must not move.

1. Survey. Issue READ_ACTIVITY without CLEAR for every row that holds
   buckets of the group. A donor bucket whose bit is clear has had no
   request since the bit was last cleared, and is shown idle.
2. Choose. From each donor, choose its surplus of buckets, those shown idle
   first and then the others, in an order of the host's choosing. Pair each
   chosen bucket with its receiver by the rule of section 9.1. Call the
   chosen buckets the batch.
3. Clear. For every row that holds buckets of the batch, issue READ_ACTIVITY
   with CLEAR and a mask of exactly those buckets.
4. Attempt. Wait T after the last status of the previous step, then issue
   WRITE_BUCKET_IF_IDLE for every bucket of the batch with its receiver's
   next hop. A bucket whose status is OK has moved and leaves the batch. A
   bucket whose status is ACTIVE stays, and its bit has been cleared by the
   command itself.
5. Retry. While the batch is not empty and fewer than A attempts have been
   made, repeat step 4.
6. Force. Move every bucket still in the batch with WRITE_BUCKET, and count
   it as forced.

A bucket moved in step 4 had no request for at least T before its move, so
no flow whose packets are less than T apart changes next hop there. A forced
bucket may move active flows. Flows of buckets outside the batch never
change next hop.

9.5 Bound and load
------------------

Let c be the longest time the host takes to run one step of the procedure's
commands, from the first COMMAND write of the step to the last status
popped. The procedure waits T at most A times and runs at most A + 3 steps
of commands, so it completes within

   t_max = A x (T + c) + 3 x c

whatever the load. With every bucket idle, it completes after the first
attempt, in about T + 3 x c.

Within that bound, the load sets how many attempts are needed. A bucket that
receives requests at rate r, as independent arrivals, stays idle through an
interval of T with probability p = exp(-r x T). The interval that an attempt
tests is slightly longer than T, so p is an upper bound. Each attempt tests a
fresh interval, because the clear before it (step 3, or the previous
attempt) starts one. Therefore:

* A bucket is forced with probability f = (1 - p)^A.
* It takes (1 - (1 - p)^A) / p attempts on average.
* The procedure needs its last attempt as soon as one bucket of the batch
  fails A - 1 times. For a batch of n buckets this happens with probability
  1 - (1 - (1 - p)^(A - 1))^n, which is near 1 once n x (1 - p)^(A - 1) is 1
  or more. A loaded batch therefore takes the full bound t_max.

The fraction forced depends only on r x T and A. The weight-accuracy set-up
of section 10 (1,000 buckets, 100,000 random flows, 320 million requests per
second) sends each bucket a request about every 3.125 us, so r = 0.32 per
us. The table below applies the formulas to the member addition of section
9.1 (n = 333) with A = 4.

=======  ===============  ===============  ===============  ===================
T        p                Fraction forced  Expected forced  Attempts per bucket
=======  ===============  ===============  ===============  ===================
1 us     0.726            0.0056           1.9 of 333       1.37
3 us     0.383            0.145            48 of 333        2.23
10 us    0.041            0.847            282 of 333       3.76
100 us   1.3 x 10^-14     1.0              333 of 333       4.00
=======  ===============  ===============  ===============  ===================

In every row the batch takes the full bound, which is 4 x T + 7 x c. At
T = 100 us the procedure ends within 400 us and seven steps of commands,
with every bucket forced, where an unbounded retry loop would never end. At one hundredth of that load
(r = 0.0032 per us), T = 100 us gives the figures of the first row.

9.6 Region switch
-----------------

A switch replaces a group's whole layout at one point, for example to change
its size or to move many buckets at once.

1. Choose a free region and write all its buckets with WRITE_BUCKET.
2. Issue WRITE_GROUP with VALID set and the new base and size.

The old region is free for any command pushed after the WRITE_GROUP
(section 5.3). A flow keeps its next hop across the switch only where the new
region holds the same next hop at the flow's offset. With an equal size and a
copied layout, only the flows of the changed buckets move. A SET_HASH moves
most flows of every group, so it is issued only while their next hops may
change.

10 Performance
==============

The targets are given in the table below. Each is measured at the top level
at the shipped size, with the request source offering a request in every
cycle, unless a condition says otherwise.

========================  ========================================  ==================================================
Figure                    Target                                    Conditions and counting
========================  ========================================  ==================================================
Throughput                1.0 requests accepted per cycle over      Result stream always ready, no command. Counted
                          100,000 requests                          from the first request handshake to the last.
Throughput with commands  At least 0.99 requests accepted per       Result stream always ready, a WRITE_BUCKET and a
                          cycle over 100,000 requests               WRITE_BUCKET_IF_IDLE every 400 cycles each, a
                                                                    READ_ACTIVITY every 1,000 cycles and a WRITE_GROUP
                                                                    every 2,000 cycles. Counted as above.
Request latency           At most 16 cycles                         From the request handshake to the first cycle in
                                                                    which its result is valid, with the result stream
                                                                    ready, no older result waiting and no bubble
Command latency           At most 64 cycles                         From the later of the AW and W handshakes of a
                                                                    COMMAND write to the first cycle in which its
                                                                    status can be popped. Request stream at full rate
                                                                    with the result stream ready, for each command of
                                                                    a burst of four back-to-back COMMAND writes, at
                                                                    every UPDATE_WAIT from 1 to 32, with room in the
                                                                    status FIFO
Seed independence         Within 5 percentage points of an even     Two groups, of 2 and of 4 equal members, each in a
                          split                                     region of 1,000 buckets and again of 1,024. 20,000
                                                                    random flows hashed under seeds 0x1234ABCD and
                                                                    0x9E3779B9. Of the flows that one seed sends to
                                                                    each member, the share that the other seed sends
                                                                    to each member.
Weight accuracy           Within 1 percentage point of each         A 1,000-bucket group with weights 1, 2, 3 and 4
                          member's weight share                     (100, 200, 300 and 400 buckets), 100,000 random
                                                                    flows, each member's share of the results
Clock                     320 MHz                                   ASAP7, slow and fast corners, after routing
========================  ========================================  ==================================================
