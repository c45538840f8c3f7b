==========================================
Aksu-ECMP Design Review
==========================================

1 Findings
==========

The architecture was reviewed against the requirements alone, before any
RTL was written, by working concrete cases through it: requests and commands
that meet on one bucket or activity row, migrations of two groups that share
a row, migrations under full load, resets and the first cycles after them,
and the latency, credit and throughput budgets. Every fault found was fixed
in the architecture. The table below lists each fault with its failing case,
severity, fix and the tests that cover it. Row E5 was found later, in the
AXI4-Lite slave that the block shares with the other Aksu blocks.

===  ==============================================  ========  ============================================  ========================================
No.  Failing case                                    Severity  Fix                                           Covered by
===  ==============================================  ========  ============================================  ========================================
E1   The seed was the CRC's initial value. The CRC   High      The CRC runs from a fixed initial value, and  Performance test seed_independence, and
     is affine in its initial value, so over a                 a new stage S mixes it with the seed as       the hash unit testbench unit_hash
     fixed 13-byte input two seeds differ by one               ((crc XOR seed) x 0x9E3779B1) mod 2^32,
     constant XOR on every flow. With seeds                    keeping bits 31:16. The carries of the
     0x1234ABCD and 0x9E3779B9 on two tiers, each              multiply make the seed act non-linearly.
     splitting a 1,000-bucket group evenly between             The seed is read and written at S. Seeds of
     two members, all 10,080 of 20,000 flows that              chips in series are drawn independently,
     the first tier sent to member 0 went to one               because seeds that differ in few bits still
     member at the second tier. In power-of-two                give related hashes.
     regions the second bucket is always the first
     XOR a constant.
E2   READ_ACTIVITY cleared a whole row. Groups A     Medium    READ_ACTIVITY clears only the bits of a       Directed tests shared_row_migrations and
     (buckets 0 to 99) and B (100 to 199) share                staged 64-bit mask, in the same slot as its   idle_retry
     row 1. A's migration clears the row for                   read. WRITE_BUCKET_IF_IDLE clears its own
     bucket 70 at 0 us, a flow hits bucket 70 at               bucket's bit in both outcomes, so a retry
     50 us, B's migration clears the row again at              after one more idle time tests a fresh
     60 us, and A's conditional write at 100 us                interval. The host procedure never clears
     finds the bit clear and moves a flow active               a whole row.
     50 us earlier. Also, ACTIVE left the bit set,
     so a retry without a new clear could never
     succeed, and a retry with one met the first
     case.
E3   Idle migration under load never finished. In    Medium    The host procedure prefers donor buckets      Directed tests migration_forced and
     the weight-accuracy set-up (1,000 buckets,                that a recent READ_ACTIVITY shows idle, and   migration_light
     100,000 flows, 320 million requests per                   is bounded. After a set number of attempts
     second) each bucket is hit about every                    it moves a bucket with WRITE_BUCKET and
     3.1 us, so it stays idle for 100 us with a                counts it as forced. The specification
     chance of about e^-32. An added member stayed             gives the bound and how the completion time
     empty and the retry loop never ended.                     depends on load.
E4   The test list had a request in the first        Low       Both cases were added to the test list.       Directed test reset_first_cycle
     cycle after the sweep, but nothing in the
     first cycle after the reset itself ends, which
     falls inside the sweep: an AXI4-Lite access
     then, and a request offered then, which must
     see s_req_tready_o low.
E5   A reset of the block falls between the AW and   High      The slave raises AWREADY and WREADY as one    Directed test axil_reset_split, and the
     W handshakes of a CMD_HASH_SEED write. The                register, only in the cycle after both        assertions aw_with_w_a and
     host is not reset and holds WVALID, so the                valids were seen, so AW and W are always      b_after_write_a of aks_axil_slave
     slave takes that W after the reset and pairs              taken in one cycle and no write is ever half
     it with the next write's AW. Every later write            taken.
     is performed with the data of the write before
     it, so bucket and group commands are built
     from shifted registers.
===  ==============================================  ========  ============================================  ========================================

A covering test that fails is listed in the known-issues list with its
reason.

2 Cases That Hold
=================

The cases below were worked through the same architecture and found sound.

* Back-to-back requests have their results valid 8 cycles after the
  handshake, against a target of 16, and the 16 credits cover the credit
  loop.
* A WRITE_GROUP, SET_HASH or WRITE_BUCKET one slot before or after a request
  is seen whole or not at all, and a region switch followed at once by
  rewrites of the old region affects no request that used the old region.
* Activity forwarding records requests one to four slots apart on one row,
  with an activity read and a conditional write among them.
* The one-port bucket and descriptor RAMs see one access per cycle, and
  every write is a whole word.
* Timing by estimate at 3.125 ns: RAM clock to output about 0.22 ns, stage X
  about 1.9 ns and the CRC about eight XOR levels.
* The command mix of the throughput target leaves 1 - 13 / 2,000 = 0.9935
  requests per cycle, and a burst of four commands at UPDATE_WAIT 32 stays
  well inside the command latency target.
* A region of 1,000 buckets gives each bucket 65 or 66 hash values, well
  inside the weight-accuracy target.
* Regions of 1 and 4,096 buckets, base + size equal to BUCKET_COUNT, full
  command, status and result FIFOs, credits at zero, and a reset in
  mid-traffic with the sweep after it.
