==========================================
Aksu-LPM Interface Specification
==========================================

1 Overview
==========

Aksu-LPM is an IPv4 longest-prefix-match engine. It takes one destination
address per clock on a key stream, looks it up in a DIR-24-8 table held in
external memory behind four AXI4 ports, and returns the next hop of the
longest matching route on a result stream in key order. Host software keeps
the route set and changes the table with add and delete commands through an
AXI4-Lite control port while lookups run. Every lookup returns the match
under the route set as it stood before or after each update that overlapped
it.

The block runs on one clock at 320 MHz. The clock crossing to the memory
controller is outside the block.

1.1 Builds
----------

Two tops are shipped over one core. The table below lists them.

================  ===========  ==========  =================  ===============
Top               Key streams  VRF tables  Slots per stream   BUILD register
================  ===========  ==========  =================  ===============
aks_lpm_single    1            1           1,024              0x0103_0101
aks_lpm_vrf       2            16          512                0x0103_1002
================  ===========  ==========  =================  ===============

This specification describes release 1.3, whose BUILD register reads
version 0x0103. What was run for the release, and what was not, is listed
in the Aksu-LPM Microarchitecture, section 12.5.

A slot holds one lookup from the time it leaves the stream's two-entry
input register (section 4.3) until its result is released.

Each top has one parameter, given in the table below.

=============  =======  ===========  ==================================================
Parameter      Default  Range        Use
=============  =======  ===========  ==================================================
GROUP_COUNT    65,536   1 to 65,536  Number of second-level groups that can be allocated
=============  =======  ===========  ==================================================

Both shipped tops use 65,536. Lower values serve tests of group exhaustion.

The fixed figures of both builds are listed below.

================================  ===========
Item                              Value
================================  ===========
Clock                             320 MHz
Memory ports                      4
Memory data width                 256 bits
Memory address width              34 bits
AXI ID width                      8 bits
Read IDs per port                 256 (252 pooled, 4 for reads of e)
Command FIFO                      16 commands
Status FIFO                       16 statuses
Commands executing at once        4
Quarantine entries                64
================================  ===========

2 Ports
=======

Every output is driven from a register, and every input is captured into a
register before any logic of depth, so the block has no combinational path
from an input to an output. Valid and ready follow the AXI4 and AXI4-Stream
rules, so a valid output stays high with stable payload until it is
accepted.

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

The stream ports are listed below. In aks_lpm_single they are scalar. In
aks_lpm_vrf each is a packed array ``[1:0]`` indexed by stream, and TDATA is
``[1:0][63:0]``.

================  ===  =====  =======================================
Port              Dir  Width  Description
================  ===  =====  =======================================
s_key_tdata_i     in   64     Key (section 4.1)
s_key_tvalid_i    in   1      Key valid
s_key_tready_o    out  1      Key ready
m_res_tdata_o     out  64     Result (section 4.2)
m_res_tvalid_o    out  1      Result valid
m_res_tready_i    in   1      Result ready
================  ===  =====  =======================================

The streams carry no TLAST, TKEEP, TID or TUSER.

2.3 AXI4 memory ports
---------------------

The four memory ports are AXI4 masters. Each signal is a packed array
``[3:0]`` indexed by port, with the per-port width shown in the table below.
For example m_axi_araddr_o is ``[3:0][33:0]``, and port p uses
``m_axi_araddr_o[p]``.

==================  ===  =====  ===============================================
Port                Dir  Width  Value or use
==================  ===  =====  ===============================================
m_axi_awid_o        out  8      Context number, 0 to 3
m_axi_awaddr_o      out  34     Beat address, 32-byte aligned
m_axi_awlen_o       out  8      0
m_axi_awsize_o      out  3      5 (32 bytes)
m_axi_awburst_o     out  2      1 (INCR)
m_axi_awlock_o      out  1      0
m_axi_awcache_o     out  4      0011
m_axi_awprot_o      out  3      0
m_axi_awqos_o       out  4      0
m_axi_awvalid_o     out  1
m_axi_awready_i     in   1
m_axi_wdata_o       out  256    Beat data, entry n in bits 32n+31 to 32n
m_axi_wstrb_o       out  32     Changed entries only (section 5.4)
m_axi_wlast_o       out  1      1
m_axi_wvalid_o      out  1
m_axi_wready_i      in   1
m_axi_bid_i         in   8      AWID of the write
m_axi_bresp_i       in   2      OKAY, or an error (section 8.2)
m_axi_bvalid_i      in   1
m_axi_bready_o      out  1
m_axi_arid_o        out  8      Any value 0 to 255
m_axi_araddr_o      out  34     Beat address, 32-byte aligned
m_axi_arlen_o       out  8      0
m_axi_arsize_o      out  3      5 (32 bytes)
m_axi_arburst_o     out  2      1 (INCR)
m_axi_arlock_o      out  1      0
m_axi_arcache_o     out  4      0011
m_axi_arprot_o      out  3      0
m_axi_arqos_o       out  4      0
m_axi_arvalid_o     out  1
m_axi_arready_i     in   1
m_axi_rid_i         in   8      ARID of the read
m_axi_rdata_i       in   256    Beat data
m_axi_rresp_i       in   2      OKAY, or an error (sections 8.1 and 8.2)
m_axi_rlast_i       in   1      Must be high
m_axi_rvalid_i      in   1
m_axi_rready_o      out  1
==================  ===  =====  ===============================================

2.4 AXI4-Lite control port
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
s_axil_wstrb_i      in   4      Must be 1111 (section 8.5)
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

The address and data of a write are taken together, in one cycle, once both
are valid. s_axil_awready_o and s_axil_wready_o are one signal. It is high
in the cycle after a cycle in which s_axil_awvalid_i and s_axil_wvalid_i are
both high and every write taken before was performed in that cycle or
earlier. The AW and W handshakes of a write therefore take place in the same
cycle, at the earliest in the cycle after both valids are high. The host
must raise both valids without waiting for either ready, as AXI4 requires.

The slave performs one write and one read at a time. The address and data
of the next write can be accepted while the B response of the previous write
waits, and that write is performed only after the B handshake. Likewise the
next read address can be accepted while the previous read data waits. A read
and a write can be in progress together. Writes take effect in the order of
their B responses, and each write is checked against the state left by every
earlier write.

3 Clock and Reset
=================

The block has one clock domain. rst_ni asserts the internal reset
asynchronously and is released through a two-stage synchronizer, so the
internal reset ends on the second rising edge of clk_i after rst_ni rises.

A reset does the following:

* Every register returns to its reset value (section 6), including CTRL,
  TABLE_BASE, GROUP_BASE, the default routes, the command sequence number
  and every counter.
* Lookups in flight are discarded and their results are never sent. A
  result presented on a stream but not yet accepted is lost.
* Queued and executing commands are discarded, and no status is returned
  for them. Queued statuses are lost.
* A control access in progress is abandoned, and its response is never
  sent.
* Outstanding AXI transactions are abandoned. The block forgets them and
  will not accept their responses.
* Every group is marked free. The allocator then sweeps its bitmap, which
  takes about 260 cycles, and STATUS.ALLOC_READY rises when the sweep ends.
* Memory is not changed.

While the internal reset is asserted, every valid and ready output is low
(key TREADY, result TVALID, AWVALID, WVALID, BREADY, ARVALID, RREADY,
AWREADY, WREADY, BVALID, ARREADY, RVALID) and irq_o is low, so no port
accepts a transfer while the logic behind it is in reset. The host need not
be reset with the block. A control access held valid across the reset is
taken normally once its ready rises. ARREADY rises on the first rising edge
of clk_i after the internal reset ends. AWREADY and WREADY rise on the
rising edge that ends the first cycle after the internal reset in which
AWVALID and WVALID are both high (section 2.4). A control access held from
the first cycle after rst_ni rises, for a write both its address and its
data, is therefore taken no later than the fourth rising edge of clk_i after
rst_ni rises. Keys are not accepted after reset until software sets
CTRL.ENABLE.

Commands can be pushed as soon as the control port is out of reset. A
command that needs a new group waits for the sweep. Every other command
runs at once.

Because outstanding transactions are abandoned, the memory subsystem must be
reset together with the block, so that no response of an earlier
transaction reaches the block after reset. A response whose ID has no
outstanding transaction is a protocol error of the memory, and the outcome
is undefined.

The block's table region (section 5.2) must read as zero before the first
key or command after a reset. The memory subsystem's initialization must
provide this. The group region needs no initialization.

4 Lookups
=========

4.1 Key format
--------------

A key is one 64-bit TDATA word, laid out as in the table below.

=======  ===========  ================================================
Bits     Field        Description
=======  ===========  ================================================
31:0     dest         Destination address
47:32    tag          Copied to the result
51:48    vrf          Table of the lookup, ignored in aks_lpm_single
63:52    reserved     Should be zero, ignored
=======  ===========  ================================================

Every value of vrf selects a table in aks_lpm_vrf. aks_lpm_single always
uses table 0.

4.2 Result format
-----------------

A result is one 64-bit TDATA word, laid out as in the table below.

=======  ===========  ==========================================================
Bits     Field        Description
=======  ===========  ==========================================================
23:0     next_hop     Next hop of the matched route, 0 for a miss or an error
29:24    length       Length of the matched route, 0 for the default route, a
                      miss or an error
31:30    status       0 miss, 1 hit, 2 memory error, 3 never sent
47:32    tag          Tag of the key
63:48    zero         Always 0
=======  ===========  ==========================================================

The status and payload follow from the entries read, as the table below
shows. A lookup reads its first-level entry and, if that entry is a group
pointer, one entry of the group (section 5.1).

===================================  ======  ======  ============================
Entry found                          status  length  next_hop
===================================  ======  ======  ============================
Direct entry                         hit     depth   next hop of the entry
Invalid entry, VRF has a default     hit     0       next hop of the default
Invalid entry, VRF has no default    miss    0       0
A read returned an error             error   0       0
Group pointer inside a group         error   0       0
===================================  ======  ======  ============================

The default route is applied when the result is released (section 7.4).

4.3 Ordering and flow control
-----------------------------

Results leave each stream in the order of its keys. In aks_lpm_vrf the two
streams are independent. Each is ordered on its own, the order between the
streams is free, and backpressure on one result stream never stops the
other. The block takes at most one key per cycle over both streams,
round-robin between streams that have a key.

Each stream enters through a two-entry input register. A key that has been
accepted waits there until its stream has a free slot and the request queue
of the memory port that it needs has room, so TREADY falls once two keys wait.
TREADY is also low while CTRL.ENABLE is clear.

4.4 Enable
----------

Keys are accepted while CTRL.ENABLE is set. TREADY is low from the cycle
after the one in which BVALID of a write that clears ENABLE rises, whether or
not BREADY is high, until ENABLE is set again. Every key that was accepted
is looked up and its result is sent, whatever ENABLE does afterwards.
Commands run whether or not ENABLE is set, so the table can be filled before
lookups start.

5 Table in Memory
=================

5.1 Entry format
----------------

Every table entry is 32 bits, as in the table below.

=======  =========  =========================================================
Bits     Field      Description
=======  =========  =========================================================
31       valid      1 in a direct entry and a group pointer
30       extended   1 in a group pointer
29:24    depth      Length (1 to 32) of the route that wrote a direct entry,
                    0 in a group pointer
23:0     data       Next hop in a direct entry. In a group pointer bits 15:0
                    are the group and bits 23:16 are 0.
=======  =========  =========================================================

The block writes only three kinds of entry: a direct entry, a group pointer
and the invalid entry, which is all zeros and means that no route of length
1 or more covers the address. On a lookup an entry with valid 0 is taken as
invalid whatever its other bits hold. A group pointer is valid only in the
first-level table.

The default route (length 0) is never written to memory. It is held on chip
in one register per VRF (section 7.4).

5.2 Address map
---------------

The first-level table of VRF v has 2^24 entries and is indexed by dest[31:8].
Group g has 256 entries and is indexed by dest[7:0]. The byte address of each
entry is formed by concatenation, as the table below gives.

======================  =========================================================
Entry                   Byte address (34 bits)
======================  =========================================================
First-level, VRF v      {TABLE_BASE[3:0], v[3:0], dest[31:8], 2'b00}
Group g                 {GROUP_BASE[7:0], g[15:0], dest[7:0], 2'b00}
======================  =========================================================

The table region starts at TABLE_BASE x 1 GiB and holds 64 MiB per VRF
(64 MiB in aks_lpm_single and 1 GiB in aks_lpm_vrf). The group region starts
at GROUP_BASE x 64 MiB and holds 1 KiB per group. Software must place the
two regions so that they don't overlap.

5.3 Beats, lanes and ports
--------------------------

Every access is one aligned 32-byte beat holding eight entries. The beat is
address bits [33:5], and the lane of an entry within it is address bits
[4:2]. Entry n of a beat is in data bits [32n+31:32n] and strobes
[4n+3:4n]. For a first-level entry the lane is dest[10:8], and for a group
entry it is dest[2:0].

The port of a beat is the XOR of the 2-bit fields of its address bits
[33:5], with bit 33 alone in the top field:

.. code-block:: text

   port = addr[6:5] ^ addr[8:7] ^ ... ^ addr[32:31] ^ {1'b0, addr[33]}

Every read and write of a beat uses that port. A memory model may check
this.

5.4 Memory accesses
-------------------

Every access is a single beat with LEN 0, SIZE 5 and BURST INCR, aligned to
32 bytes, with the fixed attributes of section 2.3. The kinds of access are
listed in the table below.

=========================  =====  =============  =====================================
Access                     Kind   ID             WSTRB
=========================  =====  =============  =====================================
Lookup, first-level entry  read   0 to 251
Lookup, group entry        read   0 to 251
Update read of a beat      read   0 to 251
Read of e                  read   252 + context
Update write of a beat     write  context        4 bytes of each changed entry
Group fill                 write  context        All 32 bytes
Pointer or collapse write  write  context        4 bytes of the pointer entry
Re-read after write error  read   252 + context
=========================  =====  =============  =====================================

A beat whose update changes no entry is not written. AWVALID and WVALID of a
write are raised together, and the memory may accept them in either order.

Lookup reads and update reads of beats take their IDs from a pool of 252
per port, IDs 0 to 251. The read of e of a long command, and its re-read
after a write error, use ID 252 plus the number (0 to 3) of the context
that issues it. An ID is used by at most one outstanding read of a port, and
it is reused only after the R beat of its earlier read has been accepted.
The memory may return reads in any order across IDs. Up to 256 reads can be
outstanding on one port, and ARREADY is the only way to limit them.

AWID is the number (0 to 3) of the context that issued the write, so several
writes with one AWID can be outstanding. Their B responses must return in
AW order, as AXI4 requires for one ID.

The block accepts R and B without waiting for any handshake on AR, AW or W
of any port. RREADY and BREADY are low while the internal reset is asserted
and in the first cycle after it ends. After that, BREADY is held high, and
RREADY is low for at most three cycles in a row.

5.5 Requirements on the memory
------------------------------

The memory subsystem must meet the following, beyond AXI4:

* A read accepted after the B response of a write to the same beat returns
  the written data.
* Each 32-bit entry is written atomically. A read that meets a write of its
  beat returns, for each entry, either the value before or the value after
  the write.
* WSTRB is honoured, and entries whose strobes are low are never changed.
* It is reset together with the block, and the table region reads zero
  after reset (section 3).

The block never has two writes outstanding whose strobes overlap on one
beat.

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
read of an undefined address gets SLVERR and data 0. The registers of a
stream or VRF beyond the build's count are defined, read as 0, and reject
writes like every RO register. Software sees the registers through the C
header sw/aks_lpm_regs.h.

6.2 Register map
----------------

The full map is given in the table below. Counters are 32 bits, wrap, and
are cleared only by reset.

======  =====================  ======  ===========  ==================================================
Offset  Name                   Access  Reset        Fields
======  =====================  ======  ===========  ==================================================
0x000   ID                     RO      0x414B_4C50  [31:0] identifier
0x004   BUILD                  RO      see 1.1      [31:16] version 0x0103, [15:8] VRF count,
                                                    [7:0] stream count
0x008   GROUP_COUNT            RO      GROUP_COUNT  [16:0] GROUP_COUNT
0x010   CTRL                   RW      0x0          [0] ENABLE
0x014   STATUS                 RO      0x1          [0] IDLE, [1] ALLOC_READY
0x018   TABLE_BASE             RW      0x0          [3:0] address bits 33:30 of the table region
0x01C   GROUP_BASE             RW      0x0          [7:0] address bits 33:26 of the group region
0x020   CMD_CTRL               RW      0x0          [0] opcode, [11:8] VRF, [21:16] length,
                                                    [29:24] cover length
0x024   CMD_PREFIX             RW      0x0          [31:0] prefix
0x028   CMD_NEXT_HOP           RW      0x0          [23:0] next hop
0x02C   CMD_COVER_NEXT_HOP     RW      0x0          [23:0] cover next hop
0x030   CMD_PUSH               WO      0x0          Any write pushes a command
0x034   CMD_LEVEL              RO      0x0          [4:0] command FIFO level, [12:8] status FIFO
                                                    level, [31:16] next sequence number
0x038   STATUS_POP             RP      0x0          [31] VALID, [26:24] code, [15:0] sequence number
0x040   INT_STATUS             RO/W1C  0x0          [0] CMD_STATUS, [1] CMD_FAILED, [2] LOOKUP_ERROR
0x044   INT_ENABLE             RW      0x0          [2:0] enables of the INT_STATUS bits
0x080   DEFAULT_ROUTE[v]       RO      0x0          [31] valid, [23:0] next hop, v = 0 to 15
        (0x080 + 4v)
0x100   KEYS_IN[s]             RO      0x0          Keys taken on stream s, s = 0 to 1
        (0x100 + 4s)
0x108   RESULTS_OUT[s]         RO      0x0          Results released on stream s, s = 0 to 1
        (0x108 + 4s)
0x110   HITS                   RO      0x0          Results released with status hit
0x114   MISSES                 RO      0x0          Results released with status miss
0x118   LOOKUP_ERRORS          RO      0x0          Results released with status memory error
0x120   CMD_DONE[c]            RO      0x0          Commands ended with status code c, c = 0 to 4
        (0x120 + 4c)
0x140   GROUPS_FREE            RO      see 6.3      [16:0] groups free, live count. A read captures
                                                    the snapshot of the next two registers
0x144   GROUPS_ALLOCATED       RO      0x0          [16:0] groups allocated, as captured by the
                                                    latest GROUPS_FREE read
0x148   GROUPS_QUARANTINED     RO      0x0          [16:0] groups in quarantine, as captured by
                                                    the latest GROUPS_FREE read
0x14C   GROUPS_LOST            RO      0x0          Groups whose state a memory error left undecided
======  =====================  ======  ===========  ==================================================

ID reads "AKLP" in ASCII.

6.3 Status and configuration
----------------------------

The bits of STATUS are given below.

=====  ============  ================================================================
Bit    Name          Set while
=====  ============  ================================================================
0      IDLE          No lookup in flight, the command FIFO is empty, and no command
                     is executing or waiting for its default-route marker
1      ALLOC_READY   The allocator sweep after reset has ended
=====  ============  ================================================================

A lookup is in flight from the handshake of its key until its result is
released to the stream's output queue. A few results can therefore still be
waiting on a stream while IDLE is set.

TABLE_BASE and GROUP_BASE can be written only while CTRL.ENABLE is clear and
STATUS.IDLE is set. A write at any other time gets SLVERR and changes
nothing. A CMD_PUSH write makes IDLE low before the next write is checked, so
a base write that follows a push is refused until the pushed command has
ended.

GROUPS_FREE is a live count, not a counter. A read of GROUPS_FREE returns the
free count and, in the same clock cycle, captures the allocated and
quarantined counts into GROUPS_ALLOCATED and GROUPS_QUARANTINED. These two
registers return the captured values and do not follow the live counts. They
keep their values until the next read of GROUPS_FREE, however many groups
change state in between, and read 0x0 until the first read of GROUPS_FREE
after reset. A read of GROUPS_ALLOCATED or GROUPS_QUARANTINED captures
nothing. Software reads one set of group counts in this order:

1. GROUPS_FREE, which returns the free count and takes the snapshot.
2. GROUPS_ALLOCATED and GROUPS_QUARANTINED, in either order.

Once ALLOC_READY is set, the free count returned by every GROUPS_FREE read
and the two values it captured sum to GROUP_COUNT under any update load.
Before that the values of GROUPS_FREE and of a snapshot are undefined.
GROUPS_LOST is a live counter and is not part of the snapshot.

KEYS_IN counts keys taken into the block, a few cycles after their stream
handshake. RESULTS_OUT, HITS, MISSES and LOOKUP_ERRORS count results as they
are released to a stream's output queue, which can run a few results ahead of
the TDATA handshakes. Both are exact once the streams are drained. A hit on
the default route counts as a hit.

6.4 Command registers
---------------------

The command staging registers are CMD_CTRL, CMD_PREFIX, CMD_NEXT_HOP and
CMD_COVER_NEXT_HOP. A write to CMD_PUSH copies them, with the next sequence
number, into the command FIFO. The staging registers keep their values, so
a command that differs from the last one in one field needs one staging
write. The fields of CMD_CTRL are given below.

=======  ============  ==========================================
Bits     Field         Values
=======  ============  ==========================================
0        opcode        0 add, 1 delete
11:8     vrf           VRF of the route
21:16    length        Prefix length, 0 to 32
29:24    cover_length  Length of the covering route of a delete
=======  ============  ==========================================

The sequence number is a 16-bit count that starts at 0 after reset, is
given to each accepted push, and wraps. A push into a full command FIFO
gets SLVERR, is dropped and uses no sequence number. CMD_LEVEL[31:16] shows
the number that the next accepted push will get.

CMD_LEVEL[4:0] is the number of commands in the command FIFO (0 to 16). It
does not include commands that have left the FIFO. One more command can wait
outside the FIFO at the issue stage (section 7.6), so up to 21 accepted
commands can be waiting or executing. CMD_LEVEL[12:8] is the number of
statuses ready to pop (0 to 16).

A read of STATUS_POP pops the oldest status and returns it with VALID set.
When no status is ready it returns VALID 0 and pops nothing. The status codes
are given in section 7.3.

6.5 Interrupts
--------------

The bits of INT_STATUS are given below.

=====  ============  ======  =====================================================
Bit    Name          Access  Set
=====  ============  ======  =====================================================
0      CMD_STATUS    RO      While the status FIFO holds a status
1      CMD_FAILED    W1C     When a status other than OK is pushed, sticky
2      LOOKUP_ERROR  W1C     When a result with status memory error is released,
                             sticky
=====  ============  ======  =====================================================

An event in the same cycle as a write that clears its bit leaves the bit
set. A write of 1 to bit 0 has no effect. irq_o is the OR of INT_STATUS AND
INT_ENABLE, driven from a register, and follows INT_STATUS by one cycle.

7 Commands
==========

7.1 Routes and commands
-----------------------

A route is a VRF, a prefix, a length from 0 to 32 and a next hop. The route
of length 0 is the VRF's default route. Software keeps the route set of each
VRF and sends one command per change:

* An add installs a route, or changes the next hop of a route already
  present.
* A delete removes a route. It carries the covering route, which is the
  longest route in the same VRF's set that contains the deleted prefix and
  is shorter than it. The cover is given by its length and next hop, and its
  prefix is the deleted prefix cut to that length. A cover length of 0 means
  that no such route of length 1 or more exists, and the deleted entries
  become invalid so that the default route, if any, supplies their result.
  The default route is never given as a cover.

The block doesn't check that the cover is right. A wrong cover is written as
given.

7.2 Validation
--------------

A command that breaks any of the rules below ends with BAD_COMMAND and
changes nothing.

* length is at most 32.
* The prefix has no bit set beyond the length (for a length of 0, the prefix
  is 0).
* vrf is below the build's VRF count (only 0 in aks_lpm_single).
* A delete of length 1 or more has a cover length below its length.

The next hop of a delete, the cover fields of an add and the cover fields of
a delete of length 0 are ignored.

7.3 Status codes
----------------

Every accepted command ends with exactly one status, pushed into the status
FIFO with its sequence number. The codes are given below.

====  ============  ==================================================================
Code  Name          Meaning
====  ============  ==================================================================
0     OK            The command took effect
1     BAD_COMMAND   The command failed validation (section 7.2). Nothing changed.
2     NOT_FOUND     A delete changed no entry and collapsed no group, or a delete of
                    the default route found none set. Nothing changed.
3     NO_GROUP      An add needed a group and none was free. Nothing changed.
4     MEMORY_ERROR  A read or write of the command returned an error (section 8.2)
====  ============  ==================================================================

7.4 Default route
-----------------

Each VRF has a default-route register, read back at DEFAULT_ROUTE[v]. A
lookup that finds an invalid entry returns the default route of its VRF, or
a miss when none is set, and the register is read when the result is
released.

A command of length 0 changes the register. An add sets it valid with the
given next hop. A delete clears it, or ends with NOT_FOUND when it is not
set. Neither touches memory.

A delete of the default route when none is set ends with NOT_FOUND as soon
as it reaches the issue stage (section 7.6). Any other default-route command
waits until every earlier command has ended. It then places a marker behind
every lookup already taken, and writes the register once all those lookups
have been released. Commands behind it wait
meanwhile. This keeps a lookup that read an invalid entry before an earlier
command changed it from returning a default route newer than that command.
Note that a result stream held with TREADY low delays every default-route
command, and every command behind it, until its results are released.

7.5 Operations
--------------

The range of a command is its VRF and an interval of first-level indices.
For a length L from 1 to 24 it is [p >> 8, (p >> 8) + 2^(24-L) - 1], where p
is the prefix. For L from 25 to 32 it is the single index p >> 8, whose
first-level entry is called e below. Commands of length 0 have no range in
memory.

Two rules decide which entries change. Neither ever changes a group
pointer.

* The add rule replaces an entry that is invalid, or direct with a depth
  not greater than L, by a direct entry holding the route (depth L and its
  next hop).
* The delete rule replaces a direct entry whose depth equals L by a direct
  entry holding the cover, or by all zeros for a cover length of 0.

The table below gives what each kind of command does in memory. "Update" a
beat means read it, apply the rule to the entries of the range it holds, and
write it with strobes on the changed entries.

==================  ===================================================================
Command             Memory accesses
==================  ===================================================================
Add, L 1 to 24      Update every first-level beat of the range. For every group pointer
                    found in the range, update all 32 beats of its group.
Delete, L 1 to 24   As for an add, with the delete rule. No group can collapse, because
                    entries deeper than 24 are never touched.
Add, L 25 to 32     Read e. If e is a group pointer, update the group beats that hold
                    the range. Otherwise take a free group (NO_GROUP if none), write
                    all 32 beats with the expansion of e (every entry equal to e) and
                    the range applied, wait for all 32 B responses, and then write e as
                    a pointer to the group.
Delete, L 25 to 32  Read e. If e is not a group pointer, end with NOT_FOUND. Otherwise
                    update the group beats that hold the range, or all 32 beats when
                    the cover length is 24 or less. In that case count the entries
                    deeper than 24 that remain, and if none remain, collapse the group
                    (below), even when no entry changed.
==================  ===================================================================

A collapse waits for the B responses of the group's writes, writes e as a
direct entry holding the cover (all zeros for a cover length of 0), and after
that write's B response puts the group in quarantine. A quarantined group is
free again once every lookup that could have read its old pointer has been
released.

An add of length 1 to 24 ends with OK. A delete of length 1 to 24 ends with
NOT_FOUND if it changed no entry, and with OK otherwise. A delete of length
25 to 32 ends with OK if it changed an entry or collapsed the group, and
with NOT_FOUND otherwise. Which
free group an add takes is free, and tests must not depend on it.

A command ends only when every one of its reads and writes has had its
response.

7.6 Ordering
------------

Commands are issued in sequence order through an issue stage that holds one
command. The head of the command FIFO moves to the issue stage when the
stage is empty and fewer than 16 statuses are queued or reserved, and it
reserves a status FIFO entry as it moves. Up to four commands execute at
once, each in its own context, and they complete out of order. Each status
carries its command's sequence number.

The command at the issue stage waits, and every command behind it waits
too, while any of the following holds:

* Its range overlaps the range of an executing command in the same VRF.
* All four contexts are busy.
* It is a default-route command that changes the register, and an earlier
  command is still executing or the register has not yet been written
  (section 7.4).

A command that fails validation, and a delete of the default route when
none is set, need no context. They end as soon as they reach the issue
stage, so their statuses can come before those of earlier commands.

Overlapping commands therefore take effect in sequence order, and commands
that execute at once change disjoint entries. Once every command has ended
with OK, lookups see the same table as if the commands had been applied one
at a time in sequence order. Only the choice of groups can differ.

Software must pop statuses. While 16 statuses are queued or reserved,
command issue stops and the command FIFO fills.

7.7 Lookup consistency
----------------------

A command overlaps a lookup if its CMD_PUSH write is accepted before the
lookup's result is accepted on the stream, and its status is popped after
the lookup's key was accepted. Every result equals the longest-prefix match
in the key's VRF under the route set as it stood before or after each command
that overlapped the lookup, and is never a third value. Commands that
change a common entry take effect in sequence order. The default route
counts as a route of length 0.

A group is never reused while a lookup that may hold its old pointer is in
flight.

For the ranges of commands that ended with MEMORY_ERROR, see section 8.2.

8 Errors
========

8.1 Lookup errors
-----------------

Any RRESP other than OKAY on a first-level or group read of a lookup makes
its result a memory error (section 4.2). A group pointer read from a group
is treated the same way. A lookup read is never retried. The error result
is released in key order like any other, counted in LOOKUP_ERRORS, and sets
INT_STATUS.LOOKUP_ERROR.

8.2 Update errors
-----------------

Any RRESP or BRESP other than OKAY on an access of a command ends the
command with MEMORY_ERROR. The context issues no further access except the
single re-read described below, waits for the responses of its outstanding
accesses, and returns its quarantine reservation, if it holds one. Reads
already issued are not followed by their writes.

The outcome of each kind of failed access is given in the table below.
"Mixed" means that each entry the command would change holds either its old
or its new value. A write that returns an error may or may not have been
applied.

==================================  ==================================  ==================================
Failed access                       Memory then holds                   Groups
==================================  ==================================  ==================================
Update read or write of a           Mixed over the range, including     Unchanged
beat, L 1 to 24                     the groups found in it
Read of e, L 25 to 32               Unchanged                           Unchanged
Update read or write of a group     Mixed over the range. e is not      The group stays allocated
beat, L 25 to 32                    changed, and no collapse follows.
Group fill write                    e unchanged. The group's content    The group returns to the free
                                    is undefined and unreachable.       pool once the fill's responses
                                                                        are in
Pointer write, re-read finds e      e points to the group, so the add   The group stays allocated
extended with that group index      took effect
Pointer write, re-read finds        e unchanged                         The group returns to the free
anything else                                                           pool at once
Collapse write, re-read finds e     e holds the cover, so the collapse  The group enters quarantine
no longer pointing to the group     took effect
Collapse write, re-read finds e     e still points to the group         The group stays allocated
pointing to the group
Pointer or collapse write, and the  e holds either value                The group stays allocated, and
re-read fails too                                                       GROUPS_LOST is incremented
==================================  ==================================  ==================================

After a pointer or collapse write error, the context reads e once more after
the failed write's B response, and decides by what it finds.

A lookup of an address in the range of a command that ended with
MEMORY_ERROR can return the match with or without that command until
software has recovered the range (section 8.4). Lookups outside its range
are not affected.

8.3 Group accounting
--------------------

Allocated, free and quarantined groups always sum to GROUP_COUNT. A group
that GROUPS_LOST counts stays in the allocated count. It may still be
reachable through e, in which case a later delete that empties it collapses
it normally.

NO_GROUP is returned when no group is free at the moment the add needs one,
even when quarantined groups will soon be free. The add changes nothing, and
software can send it again. A full quarantine FIFO (64 entries) makes a
collapse wait and never loses a group.

8.4 Host recovery
-----------------

Adds and deletes are idempotent, but a command must not be resent blindly.
After a command ends with MEMORY_ERROR, software recovers as follows:

1. Wait until every command pushed after it whose range overlaps its range
   has ended.
2. For a failed delete, if the route is still absent from the route set,
   send the delete again with a cover recomputed from the current route set.
3. For a failed add, send the add again only if the route still stands in
   the route set.

Resending the original delete can install a stale cover over a newer
overlapping route. For example, a delete of 10.1.0.0/16 with cover
10.0.0.0/8 fails halfway, so part of the range still holds the /16. An add of
10.0.0.0/12 queued behind it then replaces the /8 entries and leaves the /16
entries. Resending the delete with cover /8 would now write /8 where /12
belongs. The recomputed cover is 10.0.0.0/12.

A resent delete ends with NOT_FOUND when the first attempt had in fact
taken full effect, for example when its failed write or collapse write was
applied by the memory. Software counts that NOT_FOUND as done. A failed delete of
length 25 to 32 that left no entry deeper than 24 is collapsed by the resent
delete, which then ends with OK.

8.5 Control port errors
-----------------------

The responses of the control port to improper accesses are given below.

====================================================  ====================================
Access                                                Outcome
====================================================  ====================================
Write to an undefined or RO address                   SLVERR, nothing changes
Write with WSTRB other than 1111                      SLVERR, nothing changes
Read of an undefined address                          SLVERR, data 0
CMD_PUSH with 16 commands in the command FIFO         SLVERR, dropped, no sequence number
TABLE_BASE or GROUP_BASE write while ENABLE is set    SLVERR, nothing changes
or IDLE is clear
STATUS_POP read with no status ready                  OKAY, VALID 0, nothing popped
====================================================  ====================================

9 Concurrent Requests
=====================

The table below gives the outcome wherever requests can meet on one address
or resource, or states that the order is free.

================================================  ===================================================
Requests                                          Outcome
================================================  ===================================================
Two commands changing different entries of one    Both take effect. Each write strobes only its own
beat                                              entries, and the order of the writes is free.
Two commands with overlapping ranges              The later one waits at the issue stage until the
                                                  earlier one ends.
A lookup and an update on one entry               The lookup returns the entry before or after the
                                                  write.
A lookup and a group-creating add on e            The lookup reads the old e, or the pointer to a
                                                  group whose 32 beats have all been written.
A lookup holding the old pointer and a collapse   The lookup completes through the old group, whose
                                                  entries then all match the cover. The group stays in
                                                  quarantine until the lookup is released.
A default-route change and lookups in flight      Lookups taken before the command's marker return
                                                  the old default. Later lookups return the old or
                                                  the new one.
A push into a full command FIFO                   SLVERR. A push is accepted exactly when the
                                                  command FIFO holds fewer than 16 commands. Whether
                                                  a command leaving in the same cycle makes room is
                                                  free, so software that reads CMD_LEVEL below 16
                                                  and is the only pusher is never refused.
A status pop while a status is pushed             No status is lost or returned twice. A pop of an
                                                  empty FIFO in the same cycle as a push returns
                                                  either VALID 0 or the new status.
A base register write while enabled or busy       SLVERR, nothing changes.
A control read and write of one register          The read returns the value before or after the
accepted in the same cycle                        write.
Clearing a sticky INT_STATUS bit as it is set     The bit stays set.
Clearing ENABLE while keys arrive                 Keys accepted up to the cycle in which BVALID of
                                                  the clearing write rises are looked up. None is
                                                  accepted after that cycle.
Keys on both streams in one cycle                 One is taken per cycle, round-robin. The order
                                                  between streams is free.
Reuse of a read ID                                Only after the R beat of its earlier read has been
                                                  accepted.
Several writes with one AWID                      B responses return in AW order. Writes of
                                                  different contexts may complete in any order.
Responses on several ports in one cycle           All are taken. No order between ports is needed.
An add needing a group with none free             NO_GROUP, nothing written, even while groups wait
                                                  in quarantine.
A collapse with the quarantine FIFO full          The collapse waits for a quarantine entry.
Reset during traffic                              As in section 3.
================================================  ===================================================

10 Performance
==============

Memory latency is counted per access, from the AR or AW handshake to the
first RVALID or BVALID for it, so cycles lost to the block's own R or B
stalls count against the block. The targets are given in the table below.

==============  ============================================  ================================================
Figure          Target                                        Conditions and counting
==============  ============================================  ================================================
Throughput      At least 0.98 keys accepted per cycle over    Memory latency uniform from 40 to 250 cycles,
                100,000 keys                                  30% of keys resolve in a group, a /25 to /32 add
                                                              or delete every 400 cycles, result sinks always
                                                              ready. In aks_lpm_vrf it holds for both streams
                                                              together and for one stream alone.
Lookup latency  L + 16 cycles                                 An unblocked direct-entry lookup, from its key
                                                              handshake to the first cycle its result is
                                                              valid. L is the latency of its first-level read.
                                                              Unblocked means that every older result of its
                                                              stream has been accepted by the cycle in which
                                                              its first-level read is answered, that the
                                                              result sink is ready and that no request is
                                                              queued ahead of its read. Responses of update
                                                              reads and of other lookups that reach the block
                                                              ahead of its own don't block it.
Update latency  Le + Lf + Lp + 64 cycles                      A group-creating add, from the handshake of its
                                                              CMD_PUSH write to the B handshake of its pointer
                                                              write. Le is the latency of the read of e, Lf
                                                              the largest latency among the 32 fill writes,
                                                              and Lp the latency of the pointer write. The
                                                              add is pushed after STATUS.ALLOC_READY is set,
                                                              with no B response of an earlier control-port
                                                              write waiting. It moves to the issue stage
                                                              (section 7.6) in the cycle after its push, so no
                                                              command waits ahead of it, and there a context
                                                              is idle and no hazard holds it. The memory holds
                                                              ARREADY, AWREADY and WREADY high.
==============  ============================================  ================================================

The design budgets L + 12 cycles for a lookup, and 30 cycles beyond the
memory latencies for a group-creating add without contention and 63 at
worst. At one key per cycle with the memory latency above, about 520 slots
are busy in aks_lpm_single and about 260 per stream in aks_lpm_vrf with both
streams loaded. One stream alone in aks_lpm_vrf fills its 512 slots and
still takes about one key per cycle.
Each port carries about 0.33 reads per cycle with about 50 outstanding.
