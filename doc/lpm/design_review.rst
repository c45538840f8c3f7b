==========================================
Aksu-LPM Design Review
==========================================

1 Findings
==========

The architecture was reviewed against the requirements alone by working
concrete cases through it: operations that meet on the same state, full
queues, errors and resets in mid-operation, and the budgets. Every fault
found was fixed in the architecture. The table below lists each fault with
its failing case, severity, fix and the top-level tests that cover it, by
their names in dv/lpm/dv.mk. Rows 1 to 11 come from the first review, and rows
12 and 13 from a second review of the same architecture.

===  ==============================================  ===============  ============================================  ========================================
No.  Failing case                                    Severity         Fix                                           Covered by
===  ==============================================  ===============  ============================================  ========================================
1    10.1.2.128/25 makes entry 0x0A0102 a group      Data corruption  Neither update rule ever changes a group      update_short_over_groups,
     pointer. An add of 10.0.0.0/8 replaced the                       pointer.                                      update_wide_add
     pointer with a direct /8 entry, so 10.1.2.200
     returned the /8 and the group leaked.
2    Lookup K reads an invalid entry and waits       Data corruption  A default-route command waits for idle        update_default_third_value, in both
     behind a slow key. An add of 10.1.2.0/24                         contexts, places an epoch marker, and writes  builds
     completes and the default is then deleted. K                     its register once every earlier lookup has
     returns a miss, which no route set during its                    been released.
     flight gives.
3    A /8 add over a /16 whose every /24 holds a     Hang             Each first-level update read reserves eight   update_wide_add
     group fills the list of groups to visit. The                     places on its context's list, and group
     modify stage blocks, and with it the port's R                    reads go ahead of further first-level reads.
     channel and its lookups.
4    In aks_lpm_vrf stream 1 is held across a        Hang, groups     One pointer per stream into the quarantine    update_held_stream (aks_lpm_vrf)
     collapse while stream 0 retires over 2,048      lost             FIFO, comparing only the entry it points at.
     keys. The shared 12-bit compare wraps, the
     head never leaves, and the update path stops
     after 64 collapses.
5    A group built from an invalid entry is          Data corruption  A cover length of 0 writes all zeros.         update_cover_zero
     collapsed by deleting its only /25 with cover
     length 0. The collapse wrote a valid depth-0
     entry holding the default's next hop, so
     lookups kept hitting after the default was
     deleted.
6    A delete of length 0 failed the rule that the   Required corner  The cover check applies from length 1. A      update_default_route, default_route
     cover is shorter than the route, so the         case missing     length-0 delete clears the register or ends
     default route could never be deleted.                            with NOT_FOUND.
7    The pointer write of a group-creating add       Groups lost      The context reads e again and frees, keeps    update_publish_error
     returns SLVERR without writing. The group       unseen           or quarantines the group by what it finds.
     stayed allocated and the resent add took a                       GROUPS_LOST counts the cases it can't
     second one.                                                      decide.
8    A collapsing delete reserves a quarantine       Hang             A context that ends with an error returns     update_error_collapses
     entry and a group write returns SLVERR. The                      its reservation.
     reservation was never returned, so after 64
     such errors no collapse could run.
9    With GROUP_COUNT = 16 the sweep freed all       Exhaustion test  The sweep frees exactly groups 0 to           update_exhaustion
     65,536 groups, and the 17th group-creating add  could not pass   GROUP_COUNT - 1.
     succeeded and wrote past the group region.
10   The update target used one latency for every    Target           Latency is counted per access, and the        update_latency_40, update_latency_250
     access, but each of the 32 fill writes draws    unverifiable     target is the read of e, plus the slowest     and update_throughput, which check every
     its own. At a mean of 145 cycles most adds                       fill, plus the pointer write, plus 64         group-creating add
     would miss three round trips plus 64, and at                     cycles.
     250 none would meet it.
11   Slot occupancy was taken as 450 and 230 per     Target at risk   Figures corrected to 520 and 260. The done    throughput and update_throughput in both
     stream, where a queueing model gives 520 and                     check reads one slot ahead.                   builds, throughput_one and
     260. One loaded stream of aks_lpm_vrf fills                                                                    update_throughput_one in aks_lpm_vrf
     all 512 slots, and a done check of two cycles
     per slot halves throughput.
12   All 256 read IDs of a port are outstanding and  Data corruption  An ID is freed only after its beat has read   update_id_exhaustion
     an AR waits. A beat accepted into the R slice   and hang         the ID table and captured slot, kind and
     frees its ID, the waiting read takes it and                      lane.
     overwrites the ID table entry, and the beat is
     labelled with the wrong slot. The wrong route
     is returned and the original slot never
     completes.
13   A delete of 10.1.0.0/16 with cover 10.0.0.0/8   Data corruption  The specification adds a host recovery rule.  update_failed_delete
     fails halfway, and an add of 10.0.0.0/12                         Software waits for every queued overlapping
     queued behind it runs. Resending the delete                      command, resends a delete with a cover
     unchanged writes /8 where /12 belongs.                           recomputed from the current route set, and
                                                                      resends an add only if its route still
                                                                      stands (Aksu-LPM Interface Specification,
                                                                      section 8.4).
===  ==============================================  ===============  ============================================  ========================================

Every covering test named above passed in both builds it runs in, in the
run of ``make test`` on the design as it now stands. A test that fails is
listed in dv/lpm/known_issues.txt.

2 Protocol Models
=================

The update protocol is checked by the Murphi models in dv/lpm/murphi/, run by
``make model`` (Aksu-LPM Microarchitecture, section 10). The models found
one counterexample against the architecture, listed in the table below. The
rules that the models show to be needed are listed in the same section of
the microarchitecture.

===  ==============================================  ===============  ============================================  ========================================
No.  Failing case                                    Severity         Fix                                           Covered by
===  ==============================================  ===============  ============================================  ========================================
14   A delete of 10.1.0.0/16 with cover length 0     Recovery         The specification states that NOT_FOUND from  update_model_ce1 for the first-level
     gets SLVERR on its first-level write, which     misread          a resent delete means the first attempt took  write, update_publish_error for the
     the memory applied, and ends with                                effect, and the host counts it as done        collapse write
     MEMORY_ERROR. The host resends it as recovery,                   (Aksu-LPM Interface Specification, section
     the resent delete finds nothing to change and                    8.4).
     ends with NOT_FOUND, which a host expecting OK
     takes as a failure. A collapse write that
     returns SLVERR after being applied does the
     same.
===  ==============================================  ===============  ============================================  ========================================

3 Quad Fill
===========

Fills of concurrent group-creating adds were found to miss the update
latency target in update_fill_overlap, and the fill was changed to quad
operations (Aksu-LPM Microarchitecture, section 4.3). The change was then
reviewed against the requirements and the changed sections of the
microarchitecture by working concrete cases through it. The review's
fault, and the fault that led to the change, are listed in the table below.
The address fold, a quad beside modify-stage and blind writes, the room
check, the deadlock rule, fill-before-publish, the write and B accounting,
a fill write error and reset in mid-quad were worked and hold.

===  ==============================================  ===============  ============================================  ========================================
No.  Failing case                                    Severity         Fix                                           Covered by
===  ==============================================  ===============  ============================================  ========================================
15   Two or four group-creating adds in different    Target missed    A fill is granted as eight quad operations,   update_fill_aligned, update_fill_overlap
     first-level beats run their fills at once. The                   each pushed into all four write queues in     and unit_range_write
     beat arbiter grants one operation per cycle,                     one cycle, one beat per port.
     so each fill of 32 beats takes up to 128
     cycles, and the adds measured 92 and 95
     cycles beyond their memory latencies.
16   Contexts 1 to 3 run range updates whose every   Target missed    Blind writes have their own arbiter, stage    update_fill_contention, in both builds
     read changes its beat, with eight reads each                     and a four-entry queue per port, loaded into  and both simulators
     outstanding. Their 24 responses reach the                        AW and W ahead of modify-stage writes, so
     modify stage one per cycle and hold context                      update reads and modify-stage writes never
     0's first fill quad in the beat stage for 24                     delay a fill or pointer write (Aksu-LPM
     cycles, and round robin then grants its other                    Microarchitecture, section 4.5).
     quads one cycle in four. The add takes about
     80 cycles beyond its memory latencies.
===  ==============================================  ===============  ============================================  ========================================

4 Split of Update Reads and Blind Writes
========================================

Row 16 was fixed by giving blind writes an arbiter, a stage and a queue per
port of their own (Aksu-LPM Microarchitecture, sections 4.3 and 4.5). The
change was reviewed against the requirements, the Aksu-LPM Interface
Specification and the changed microarchitecture by working concrete cases
through it. The faults found are listed in the table below. The quad bound,
the blind queue room, the fill data, the write order of one context and
between contexts, the deadlock rule, memory errors on every kind of access,
reset in mid-operation and the lookup targets were worked and hold.

===  ==============================================  ===============  ============================================  ========================================
No.  Failing case                                    Severity         Fix                                           Covered by
===  ==============================================  ===============  ============================================  ========================================
17   Three other group-creating adds fill at once,   Target missed    None yet. Section 4.5 now sums the sources    Not covered, listed in
     and the response of e waits behind four lookup                   that can act together. Ordering the blind-    dv/lpm/known_issues.txt (update_bound)
     beats that lose their bank, so the add's fill                    write arbiter by each add's delay so far
     starts last and follows the other 24 quads.                      would address it.
     The bound is 75 cycles, and about 66 with two
     other adds.
18   Lookups keep both lookup queues of a port       Target missed    None yet. A path for reads of e to each       Not covered, listed in
     busy, and ten update reads of other contexts                     port's AR arbiter, ahead of the lookup        dv/lpm/known_issues.txt (update_bound)
     for that port are ahead of the read of e in                      queues and outside the shared update read
     the shared read stage, slice and update queue.                   slice, would address it.
     The read of e issues 28 cycles late and the
     bound is 79 cycles.
19   The conditions of the update latency target     Target           None in the design. Section 4.5 states the    None
     admit an add that waits for a context behind    unverifiable     conditions its figures assume. The Interface
     four long commands, behind a default-route      in those cases   Specification is unchanged.
     command waiting for its marker, or for AWREADY
     held low by the memory.
20   The Interface Specification budgets 37 cycles   Inconsistent     Section 4.5 keeps the allowance of five       update_latency_40, update_latency_250
     for an add, and section 4.5 summed to 32,       text             cycles for lookups, so the budget is 37, and
     while the tests measure 33 to 35.                                states that it is an allowance.
21   Sections 8 and 10.3 described the fold of a     Inconsistent     Text corrected. Section 12.2 records the      None
     fill quad's port and a write-queue place for    text             change.
     every beat operation as before the split.
22   The pipeline model held blind writes in the     Check missing    aks_rmw_pipeline holds a blind queue taken    make model (aks_rmw_pipeline)
     write buffer, so the blind queue and its                         ahead of the write queue and separate read
     blind-first order were not model-checked.                        and blind-write grants. A read of e still
                                                                      takes a write-buffer entry in the model.
23   The text freed a write-queue place only for a   Hang if built    Text corrected. The RTL returns the place at  update_group_read_error,
     beat without a change, so a write dropped       as written       every first-level or group response, with     update_access_errors
     after its context's error would hold its place                   or without a write.
     for good.
===  ==============================================  ===============  ============================================  ========================================

5 Reads of e and Blind-Write Order
==================================

Release 1.1 gave the reads of e an AXI ID, a queue and a response FIFO of
their own at each read port, served urgent lanes first at the modify stage,
and ordered blind writes by the first RVALID of each context's read of e
(Aksu-LPM Microarchitecture, sections 2.2, 4.3 and 4.5). The change was
reviewed against the requirements, the Aksu-LPM Interface Specification and
the microarchitecture by working concrete cases through them. The faults
found are listed in the table below.

===  ==============================================  ===============  ============================================  ========================================
No.  Failing case                                    Severity         Fix                                           Covered by
===  ==============================================  ===============  ============================================  ========================================
24   A range add in context 0 shows update beats U0  Target missed    The modify stage takes beats in the order in  lookup_latency_urgent, both builds and
     to U3 on all four update lanes at cycle r, and                   which their lanes showed them, and urgent     both simulators (17 before the fix, 15
     the modify stage takes U0. Adds in contexts 1                    lanes go first only among beats shown in one  after), with latency, update_bound_fill,
     to 3 have their responses of e accepted on                       cycle (section 4.3 of the                     update_bound_reads and
     ports 1 to 3 at r, behind U1 to U3. Port 0's                     microarchitecture). A beat is passed over at  lane_wait_bound_a.
     response register takes U0', and its ID stage                    most three times, so U0' is taken by r + 4
     holds the beat of lookup K, whose first RVALID                   and K finishes at L + 15. The update FIFO of
     was at r - 1 and whose bank is free. The                         32 places was not built because of its size.
     urgent lanes take U1, U2, U3, e1, e2 and e3 in                   Each further update beat ahead of K on port
     cycles r + 1 to r + 6, so U0' is taken at                        0 can still add four cycles.
     r + 7 and K reaches the response register six
     cycles late. K is unblocked as section 10 of
     the Interface Specification defines it, and
     its result is valid at L + 18. Round robin
     over all four lanes takes U0' at r + 4
     (L + 15). Further update beats on ports 1 to 3
     and a bank conflict for K raise it to L + 24.
25   At one read port the first-level, group and     Inconsistent     State the bound as two round-robin grants     queue_not_starved_a in every top-level
     update queues all wait from cycle t. Round      text             plus one per read of e issued while the       test. update_random and most other
     robin grants the group queue at t and the                        queue waits, and make the assertion count     update tests hold ARREADY low in 10% of
     update queue at t + 1, and a read of e pushed                    both kinds of pass.                           cycles. No test holds it low while four
     at t + 1 takes the AR at t + 2. The                                                                            commands start.
     first-level queue issues at t + 3 after being
     passed over three times. Section 2.2 has an
     assertion that a waiting queue is passed over
     at most twice, and also lets a read of e pass
     a lookup once. With ARREADY low while four
     commands start, four reads of e and two grants
     pass it.
26   AWREADY of port 3 is held low. Add X in         Inconsistent     State the bound, in section 4.3 and in its    blind_wait_bound_a in every top-level
     context 0 reports its response of e first and   text             assertion, only over cycles in which the      test. update_random and most other
     fills, and its first four quads fill the blind                   waiting write has room in every blind queue   update tests hold AWREADY low in 10% of
     queue of port 3, so its fifth quad has no                        it needs.                                     cycles. No test holds one port's AWREADY
     room. Context 1, behind X, runs collapsing                                                                     low for long.
     deletes whose e, changed group beats and
     collapse write all sit on ports 0 to 2. The
     arbiter orders only contexts that can write,
     so each collapse write is granted, and each
     new delete reports its e behind X again.
     Context 1 passes the waiting quad with the
     blind writes of several commands, against the
     stated bound of one command per context (27
     grants) and its assertion.
===  ==============================================  ===============  ============================================  ========================================

The following were worked and hold. The uncontended pipeline of section 4.5
recounts to 29 cycles, because the response of e enters its FIFO in the cycle
of its first RVALID, so the budget of 30 is safe and agrees with the measured
29 to 30. A read of e takes the next AR with an ID that is always free, and
only re-reads of e can be ahead of it. Behind lookup beats that want one bank,
a response of e waits at most five cycles on the bus (three lost bank grants
and two cycles for room in the R slice), within the six that section 4.5
allows. Four adds whose responses of e show RVALID in one cycle on four ports
are taken off the bus one cycle apart, so the first fill starts at most two
cycles late and the last add ends 29 cycles beyond the pipeline, within the 33
of the worked bound. On one port the responses of e are serialized on the bus,
and the last add ends 24 cycles beyond the pipeline. In the mixed cases of
section 4.5 the waits of an add and the fills ahead of it overlap as stated,
and no case worked exceeded 63 cycles. Every command that writes blind reads e
first, a re-read only moves its context to the back, and a context ahead that
cannot write is skipped, so the order cannot hang. The ID ranges of sections
1.1, 2.3, 5.4 and 9 of the Interface Specification agree, and no ID is reused
before its R beat is accepted. The queue and the response FIFO of reads of e
cannot overflow, because each context has at most one read of e outstanding,
and the FIFO place keeps the deadlock rule of the microarchitecture. SLVERR on
a read of e or on a re-read, a fill or pointer write error and a reset in mid-
operation give the outcomes of sections 3 and 8.2 of the Interface
Specification. At the modify stage a non-urgent lane waits at most nine
cycles, and the stage still takes one response per cycle. A lookup is passed
over once per read of e, and at one update every 400 cycles the reads of e
take a negligible share of the AR cycles, so the throughput target is
unaffected.

6 Update Beat FIFO and Control Write Handshake
==============================================

Release 1.2 gave each read port a FIFO of update beats beside its lookup
response register, and changed the AXI4-Lite slave shared by every Aksu block
to take the AW and W of a write in one cycle (Aksu-LPM Microarchitecture,
sections 2.2, 2.4 and 6). Rows 27 and 28 are the faults that the change
mends. The changed read path and the lookup latency budget were then
reviewed against the requirements, the Interface Specification and the
microarchitecture by working concrete cases through them, and rows 29 to 31
list the faults found.

===  ==============================================  ===============  ============================================  ========================================
No.  Failing case                                    Severity         Fix                                           Covered by
===  ==============================================  ===============  ============================================  ========================================
27   Four /16 adds run in the four contexts, and     Target missed    After the ID table read an update beat        lookup_behind_updates (one to eight
     the memory returns their first-level update                      enters a FIFO of update beats of              beats ahead, L + 12) and
     reads on port P back to back at latency 2,                       WRITE_QUEUE_DEPTH (8) entries per port, and   lookup_latency_urgent, both builds, and
     followed by the beat of direct lookup K. Each                    a lookup beat enters a lookup response        update_beat_room_a
     update beat holds the port's response register                   register of its own. Every update read holds
     until the modify stage takes it, which serves                    a place in its port's write queue until the
     the four lanes one beat per cycle, so each                       modify stage finishes it, so the FIFO never
     beat ahead holds K for three to four cycles. K                   fills and update beats never hold the R path
     is unblocked, and its result is valid at L +                     (microarchitecture, section 2.2).
     15 to L + 18 with two beats ahead and at L +
     21 to L + 24 with four.
28   A reset of the block falls between the AW and   Data corruption  The AXI4-Lite slave raises AWREADY and        axil_reset_split, both builds, and
     W handshakes of a CMD_PREFIX write. The host                     WREADY as one register, only in the cycle     aw_with_w_a and b_after_write_a of
     is not reset and holds WVALID, so the control                    after both valids were seen, so AW and W are  aks_axil_slave
     port takes that W after the reset and pairs it                   always taken in one cycle and no write is
     with the next write's AW. Every later write is                   ever half taken.
     performed with the data of the write before
     it, and commands install routes built from
     shifted registers with status OK.
29   Lookup K, the oldest of its stream in flight,   Target missed    Release 1.3 gives each lane its own result    lookup_bank_burst (L + 12 in every case,
     is answered on port 0 at L = 97, just behind K                   RAM of 1,024 x 32 with a lane record per      both builds, which failed before the
     + 4, K + 8 and K + 12 of its completion-buffer                   slot, and replaces the four re-issue FIFOs    fix) and lookup_behind_lookups, and
     bank, while ports 1 to 3 each answer one beat                    by one group-pending FIFO that takes a push   rready_high_a of aks_lpm
     of that bank from later keys in each of the                      from every lane in a cycle, so the
     five cycles ending with K's answer. Each bank                    completion buffer takes every lane in every
     took one lane per cycle by round robin, and a                    cycle and no lookup beat waits for another
     lane that lost held the lookup beats behind                      (microarchitecture, section 2.3). K takes L
     it, so K + 4, K + 8, K + 12 and K each lost up                   + 12.
     to three cycles. K is unblocked, and its
     result was valid at L + 23 (L + 14, 17 and 20
     with none, one and two beats ahead on its
     port).
30   Sixteen earlier direct lookups of K's stream    Specification    Section 10 of the Interface Specification     lookup_behind_lookups (earlier keys on
     are answered on the four ports in the four                       now calls a lookup unblocked only if every    the other ports), both builds, which
     cycles before K's own answer. None of their                      older result of its stream has been accepted  reports these lookups as blocked
     results had been presented yet, so section 10                    by the cycle in which its first-level read
     of the Interface Specification called K                          is answered. K is blocked and the target
     unblocked. K's result is released behind                         does not apply to it.
     sixteen others, one per cycle, at about L +
     27. No design that releases results in key
     order meets L + 16 here.
31   Lookup K's first-level request is pushed into   Inconsistent     None yet. Section 10 of the Interface         Not covered
     port P's queue in the same cycle as an earlier  text             Specification does not say whether a request
     lookup's group re-read, and an update read and                   pushed in the same cycle is queued ahead of
     a read of e follow in the next two cycles.                       the lookup. Counted as ahead, no later
     Round robin grants the group queue, then the                     request can pass the lookup, because a
     update queue, and the read of e takes the next                   first-level request is arbitrated in the
     AR, so K's AR issues three cycles late, at L +                   cycle after its push.
     15 with no other contention.
===  ==============================================  ===============  ============================================  ========================================

The following were worked and hold. The FIFO of update beats cannot
overflow, because each beat in it holds one of its port's eight write-queue
places, and an update beat leaves the ID table stage in the cycle after it
arrives, so update beats add nothing to a lookup. RREADY is low for at most
three cycles in a row, and a response of e now waits at most three cycles
on the bus, within the six that section 4.5 allows. The re-issue FIFO still
has room for every slot of its bank, and group beats contend at the banks
like any other lookup beat. Read errors return their write-queue places,
and every new stage is reset with the block. The modify-stage order and the
path of responses of e are unchanged, so the update latency bound stays at
63 cycles. The uncontended lookup pipeline recounts to L + 12.

7 Lane Result Store
===================

Release 1.3 replaced the four result banks of the completion buffer by a
result RAM per lane and the re-issue FIFOs by one group-pending FIFO
(Aksu-LPM Microarchitecture, section 2.3). The change was reviewed against
the requirements, section 10 of the Interface Specification as corrected and
the microarchitecture by reading the changed RTL and working concrete cases
through it, and the unit testbench and the lookup latency tests were run.
The faults found are listed in the table below.

===  ==============================================  ===============  ============================================  ========================================
No.  Failing case                                    Severity         Fix                                           Covered by
===  ==============================================  ===============  ============================================  ========================================
32   The lane records are flops without reset. Out   Robustness       The head lane register loads only from a      head_lane_known_a in every top-level
     of reset, and whenever the head slot is not                      slot whose done bit is set, so it only ever   test, and the reset from X on each
     done, the head lane register reloads from a                      holds a written record.                       synthesized netlist
     record that was never written, and the lane
     RAMs' read enables decode it. In RTL the
     enables stay low because the release grant is
     low, but in a netlist simulated from X the
     decode can stay unknown at a macro's read
     enable.
33   ARREADY of port P is held low until its group   Performance      None. No target covers group lookups, and     Not covered
     queue of four entries is full. The single                        while the memory holds ARREADY high the
     group request register of the re-issue path                      queue drains at one read per cycle, so
     then holds the next group read, and every                        throughput is unaffected. The register
     later group read of the other three ports and                    existed before release 1.3.
     of both streams waits behind it.
34   An older key waits in the two-entry input       Inconsistent     None yet. Section 10 could also require that  Not covered
     register of the intake, because its port's      text             the key takes its slot in the cycle after
     first-level queue is full or a credit is                         its handshake.
     missing, and the next key, for another port,
     waits behind it. If the older key's read is
     short, the later lookup meets every condition
     of section 10 of the Interface Specification,
     yet its latency includes the wait at the
     intake.
===  ==============================================  ===============  ============================================  ========================================

The following were worked and hold. With the lane ready equal to the reset,
the lane slices and the lookup response registers never hold a beat, the R
slice never fills and RREADY is high from the second cycle after reset, so a
lookup beat takes a fixed path of L + 12, and aks_lpm_vrf adds at most one
cycle at each of the intake and release arbiters. The done bit and the lane
record of a slot are written at the same edge, and the head-ready bit and
the head lane are reloaded together, so they never disagree. A done bit set
in the cycle of a release grant is picked up in the next cycle. A slot
reused in the ring has its record rewritten before its done bit can rise,
and two lanes never finish one slot in a cycle (asserted). In the
group-pending FIFO the ranks of one cycle's pushes map to distinct RAMs, the
row counters wrap correctly at 256 places per RAM, an entry is read only from
the edge after its write, the head is never in the RAM being fetched, and
the occupancy is at most the 1,024 slots. In aks_lpm_vrf one release per
cycle is shared by the two streams, and backpressure on one stream does not
hold the other.
