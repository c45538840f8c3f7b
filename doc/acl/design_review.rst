==========================================
Aksu-ACL Design Review
==========================================

1 Findings
==========

The architecture was reviewed against the requirements alone, before any
RTL was written, by working concrete cases through it: requests that meet on
one entry, full FIFOs, commands queued behind one another, and the latency
and credit budgets. Every fault found was fixed in the architecture. The
table below lists each fault with its failing case, severity, fix and the
tests or runs that cover it. Row A6 was found later, in the AXI4-Lite slave
that the block shares with the other Aksu blocks.

===  ==============================================  ========  ============================================  ========================================
No.  Failing case                                    Severity  Fix                                           Covered by
===  ==============================================  ========  ============================================  ========================================
A1   The status FIFO holds 15 statuses and four      High      Every command completes when its slot leaves  Directed test status_fifo_full, and the
     READ_COUNTERS with clear issue in consecutive             C3, rejected ones included, so statuses are   assertions status_overflow_a and
     cycles, each having checked only that the                 pushed one per cycle in sequence order. A     status_order_a of aks_acl
     FIFO was not full. Three statuses and their               command issues only while the free places of
     counts are lost. Also, a WRITE_RANGE that                 the status FIFO exceed the commands in
     completed at K, or a rejected command that                flight.
     completed at once, could push in the same
     cycle as an older bubble leaving C3, and
     statuses came back out of order.
A2   Two interleaved flows hit one entry two or      High      C2 forwards the youngest matching value from  Directed tests counter_spacing and
     three slots apart. The second hit's read at               the C3 register and from the last two writes  read_clear_offsets, and the counter unit
     C0 misses the first hit's write, which lands              made, each kept with its index.               testbench unit_count
     after the read and has left C3 by the time the
     second hit adds at C2. The first hit is lost,
     and a read-and-clear in its place returns a
     short count.
A3   The default action is a plain register. The     Medium    The default action is set by SET_DEFAULT,     Directed test default_behind_write
     host pushes WRITE_ENTRY X with a permit action            whose bubble writes it at R, the only stage
     and then writes the default as deny. A key of             that reads it. CTRL holds nothing that
     X's flow accepted before X's bubble misses and            changes a result.
     reads deny, which no rule set in host order
     gives.
A4   With UPDATE_WAIT allowed up to 255 a command    Medium    The wait is counted from the oldest waiting   Performance test command_latency at
     waits far past the command latency target of              command, and once it has passed, every        UPDATE_WAIT 1, 16 and 32, and
     64 cycles. A burst of four commands also                  waiting command issues in consecutive         update_wait_race, which rewrites
     waited one UPDATE_WAIT each, and the fourth               cycles. UPDATE_WAIT is limited to 1 to 32,    UPDATE_WAIT at every value while
     status arrived about 73 cycles after its                  and the target is stated for each command of  commands wait
     COMMAND write.                                            a burst of four at every legal UPDATE_WAIT.
A5   At ENTRY_COUNT 1,024 the tree has ten levels,   Low       tree_stages, the result FIFO depth and the    Performance test throughput at
     which do not fit three stages of three. A                 credit count are derived from ENTRY_COUNT     ENTRY_COUNT 64, 512 and 1,024
     fourth stage lengthens the credit loop past a             in the package, and the credits cover the
     result FIFO sized for 512 entries, and the key            whole loop, the registered credit return
     rate falls to about 0.9.                                  included.
A6   A reset of the block falls between the AW and   High      The slave raises AWREADY and WREADY as one    Directed test axil_reset_split, and the
     W handshakes of a CMD_ACTION write. The host              register, only in the cycle after both        assertions aw_with_w_a and
     is not reset and holds WVALID, so the slave               valids were seen, so AW and W are always      b_after_write_a of aks_axil_slave
     takes that W after the reset and pairs it with            taken in one cycle and no write is ever half
     the next write's AW. Every later write is                 taken.
     performed with the data of the write before
     it, and its B comes before its own W
     handshake.
===  ==============================================  ========  ============================================  ========================================

A covering test that fails is listed in the known-issues list with its
reason.

2 Cases That Hold
=================

The cases below were worked through the same architecture and found sound.

* A key just ahead of, and one just behind, a bubble that replaces the entry
  they hit each see one rule version in every stage.
* Adjacent hits on one entry with a read-and-clear between them are counted
  once each, before or after the clear by their order.
* The credit loop at 512 entries is covered exactly, with no spare credit,
  once the registered credit return is counted in the loop.
* Timing by estimate at the slow corner: the compare at a fan-out of 128
  takes about 1 ns, three tree levels about 2.3 ns, a 64-bit add behind a
  four-way forwarding select about 1.7 ns, and the index decode for 512 clock
  gates about 1 ns, all within the 3.125 ns period.
* The macros: two fakeram7_256x32 for the action RAM and eight
  fakeregfile_128x64 for the counter RAM at 512 entries.
