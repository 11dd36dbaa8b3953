===========================
Malkoha-HN Design Review
===========================

=====================================================================================================
1 Review of the architecture
=====================================================================================================

The architecture was reviewed from the requirements and the plan alone, by working concrete cases
through it: ordinary operation, then limits, errors and mode changes, then the budgets and targets.
Every finding below has a case that fails under the plan as first written. The fixes are part of the
architecture and of the Malkoha-HN Interface Specification. A test marked "(planned)" is not written
yet and is listed among the known issues of the README.

The findings of the first review are listed in the table below.

==== ============================================ ======== =========================================== ===================================
ID   Failing case                                 Severity Fix                                         Covered by
==== ============================================ ======== =========================================== ===================================
R1   ReadShared forwarded from a dirty EX owner.  high     A tracker completes only when CompAck,      ``top_r1_late_fwd_data``, and
     The requester's CompAck arrives first, the            every snoop response and any snoop data     random runs with independent mesh
     tracker frees, a queued read gets stale               are in and the data's memory write is       delays per flit
     memory, and the late snoop response lands in          entered (specification 6.9)
     the reused tracker.
R2   Two demotions in different sets, one cycle   high     Every victim change is decided in D3 in     ``top_vic_last_entry_race``,
     apart, both claim the last free victim                pipeline order, entries matched by          ``top_victim_claims``,
     entry, and a line is lost. Also a                     operations in flight count as locked, and   ``top_vic_purge_draining`` and
     back-invalidation picks an entry matched              the purge edits only valid, non-draining    ``top_vic_purge_draining_race``
     in D1, and a purge rewrites a draining                entries                                     (layout build, 8 of 16 victim
     entry.                                                                                            entries draining while the purge
                                                                                                       passes the set), SVA on victim
                                                                                                       entry ownership
R3   Victim directory disabled, 8 ways pinned by  high     Lookups that hit a pinned way wait and      ``top_ovf_disabled``,
     back-invalidation and 8 locked. The next              replay, parked trackers wake on slot        ``top_hot_set_pinned`` with
     miss parks with nothing to wake it. A hit on          completion or lock release, replays go      the cycle watchdog
     a pinned way is erased by the later clear.            first, and a freed way or entry is
                                                           reserved for its parked tracker
R4   60% occupancy with uniform lines. Demoted    high     Refill of a freed way from the victim       ``top_ovf_ratio``, which
     lines only return on a hit, so about 80% of           directory in the same row write, and        reports both counts and the ratio.
     demotions become back-invalidations                   back-invalidation on demand so all 64       An estimate still gives about 0.45
     against a target of 20%.                              entries are used. The size stays 64.        against 0.2, so the target may miss.
R5   A read miss holds a tracker 105 to 120       medium   Release points as early as correctness      ``top_throughput``, which
     cycles, so the mean occupancy is 41 to 47             allows. The throughput test states its      reports the accepted rate, RetryAck
     trackers and the tail reaches 64, giving              mesh latency and outstanding limit.         count and TRK_HWM (target missed on
     RetryAcks at 0.45 requests per cycle.                                                             two paced seeds of four and with
                                                                                                       random arrivals, known issue)
R6   Three rows in the pipeline, 137 bits per     high     Two rows in the pipeline, old sharers       make synth with a flip-flop count per
     tracker, and operand and slot storage come            passed to the snoop engine, and a budget    unit
     to about 27,100 of 28,000 flip-flops.                 counted from the fields
R7   D3 holds hit detect, hit-way select, new     medium   Way select, free way, masked PLRU and free  make synth timing at 384 MHz,
     entry, SECDED encode and row placement:               victim entry move to D2, and the encode     ``top_latency``
     about 28 gate levels, 2.75 ns against 2.6.            moves to D4. ARVALID stays at cycle 6.
R8   ReadUnique on a COARSE entry with all 16     medium   Such a read reserves a buffer line before   ``top_r8_coarse_ru``
     groups sends 63 snoops. Memory data returns           its AR and its data waits there. Snoop
     first, RREADY drops, and every other read             jobs are served round-robin.
     stalls.
R9   Core 5 in a marked COARSE group holds SC     high     The requester is skipped only in the flows  ``top_amo_from_sharer`` (pointer
     and sends AtomicStore. The fan-out skips              marked "all but r". Atomics snoop it.       and COARSE formats, then a read by
     the requester, which keeps a stale,                                                               the same core),
     untracked copy.                                                                                   ``top_amo_random_cores``
R10  Core 12 is owed a credit and goes offline.   high     Offline cancels owed credits and returns    ``top_r10_offline_credit`` with the
     Its reserved tracker is never used, and               reservations, and a credited request that   cycle watchdog
     once all 64 are reserved every request is             fails a field check returns its
     retried.                                              reservation
R11  AtomicLoad add of 8 bytes. Operand and old   high     Operand and old line are held apart, both   ``top_amo_all_ops`` against the
     line share one buffer line at the same                reserved before DBIDResp                    reference model, with the line from
     offset, and one overwrites the other.                                                             memory and from a dirty owner (I/O
                                                                                                       requesters only)
R12  AtomicLoad sends CompData and frees its      high     Every flow that writes memory releases its  ``top_write_then_read_wid_full``
     line while its write waits for a write ID.            line only after the write is entered in
     A chained ReadShared reads the old value.             the memory master
R13  With a full victim directory each demotion   medium   A slot completes once responses are in and  ``top_ovf_ratio``, which
     parks through a whole back-invalidation,              its write is entered, and every parked      reports the slot high-water mark
     BRESP included, and only two run at once.             demotion starts its own, up to 8
R14  A purge is started by APB in the first       medium   A purge start before the scrub is done is   ``csr_unit`` (refusal),
     cycle after reset and reads rows that still           refused and logged, and the scrub owns      ``top_reg_first_cycle_idle`` (start
     hold power-up contents, retiring ways and             the directory port alone                    in the first cycle after the
     raising false interrupts.                                                                         power-up reset, rows random),
                                                                                                       ``top_reg_first_cycle`` (the same
                                                                                                       after a reset in mid-traffic) and
                                                                                                       ``top_purge_regs`` (start during
                                                                                                       the scrub). The first-cycle tests
                                                                                                       also check that ECC_LOG, the
                                                                                                       retire table and ECC_UNCORR stay
                                                                                                       clear after the scrub.
==== ============================================ ======== =========================================== ===================================

=====================================================================================================
2 Second review of the plan
=====================================================================================================

A second review of the plan produced the cases below. Each fix is a rule of the specification.

==== ============================================ ======== =========================================== ===================================
ID   Failing case                                 Severity Fix                                         Covered by
==== ============================================ ======== =========================================== ===================================
C1   Core 5 sends CleanUnique from SC, and an     high     A COARSE entry counts as not listing the    ``top_cu_lost``,
     earlier ReadUnique invalidates its copy.              requester. The flow invalidates all but r,  protocol model
     Later reads make the entry COARSE with core           reads memory and returns CompData UC
     5's group marked by core 4. A group match             (specification 6.4)
     would give Comp without data and leave core
     5 in UC with no data.
C2   SnpOnce reaches a core with a dirty pending  high     SnpOnce leaves a pending writeback dirty.   ``top_readonce_wb_race``,
     WriteBackFull. If the snoop marked it clean,          Only a snoop that passes the dirty data on  protocol model
     the home would drop the writeback data and            or discards it for a full-line write may
     memory would lose the last write.                     change the marking (specification 7.2)
C3   WriteUniqueFull sends Comp before the        high     WriteUniqueFull and WriteUniquePtl send     ``top_io_write_snoop_wait``,
     SnpInvalidate responses are in. A sharer              Comp, and release the line and tracker,     protocol model
     still reads its old copy after the write              only after every snoop response and the
     completed, and a late response could reach            write's BRESP (specification 6.6, 6.9)
     a reused tracker.
C4   A request waits behind a back-               high     Later requests to a line held by a tracker  ``top_binv_vs_request``,
     invalidation slot. A later request to                 join the tail of that tracker's chain. A    ``top_chain_behind_binv``,
     the line that matched the slot, not the               slot has successors only when no tracker    protocol model
     chain tail, could start its lookup with               holds the line (specification 8.7)
     or ahead of the earlier one when the slot
     completes.
C5   A core sends ReadShared for a line while     high     A requester rule: no other request for a    requester checker in the testbench,
     its WriteBackFull of that line is being               line until its Evict or WriteBackFull has   ``top_evict_retry_order``, protocol model
     retried. The read is served first from                completed, retries included
     stale memory, and the resent writeback then           (specification 5.2)
     removes the core from the entry while it
     holds the line.
==== ============================================ ======== =========================================== ===================================

=====================================================================================================
3 Corner cases of the requirements
=====================================================================================================

The requirements name corner cases that the tests must reach. The table below gives the tests for
those of the victim directory, back-invalidation, directory errors and the purge.

============================================ ==========================================================
Case                                         Covered by
============================================ ==========================================================
A writeback crossing a back-invalidation     ``top_wb_binv_race``, which fails unless at least one
snoop of its line                            owner answers the snoop from its pending writeback
A promotion into a set whose PLRU way is     ``top_promote_locked``: 15 of 16 ways locked, so the
locked                                       promotion takes the one eligible way, then all 16 locked,
                                             so the victim entry is updated in place
A full victim directory with every entry     ``top_vic_full_draining`` in the layout build (16 victim
pinned by back-invalidation                  entries, 8 slots): all 8 slots drain while further
                                             demotions and a hit on a draining entry wait. At most 8
                                             entries can drain at once, so the other 8 stay valid.
                                             ``top_vic_all_pinned_pnr`` (seeds 1 to 3) and
                                             ``top_vic_all_pinned`` (64 entries) reach the form that
                                             every build can: 8 entries draining and every other
                                             entry locked by a read placed there while the ways of
                                             its set were locked. Misses to full sets park
                                             (``c_vic_full_pinned_or_locked``), and every request
                                             completes after the locks and snoop answers are
                                             released in random order.
                                             ``top_vic_all_pinned_idle_slots`` drains 3 entries and
                                             locks 61 in the full build, so the misses park with 5
                                             slots idle.
An uncorrectable entry in a set with a       ``top_ecc_inflight``: two bits of the way of a line held
transaction in flight                        by a tracker (its snoop response held back 1,500 cycles)
                                             are flipped, and a request to another line of the set
                                             reads the row. A later ReadUnique must snoop both
                                             holders. ``top_ecc_traffic`` and ``top_ecc_traffic_s2``:
                                             double errors in ways of lines that no tracker holds,
                                             in sets with random requests in flight, each logged,
                                             retired until freed and cleared, with the directory
                                             check on.
A purge crossing a promotion                 ``top_purge_promotion``: 17 lines listing core 9 fill set
                                             0 and demote one, the core goes offline, and a
                                             WriteUniqueFull frees a way while the purge starts at
                                             set 0. No way or victim entry may list the core after.
                                             The test does not show at the ports that the two met in
                                             the pipeline.
============================================ ==========================================================

=====================================================================================================
4 Review of the CompAck table
=====================================================================================================

The CompAck table (Malkoha-HN Slice Architecture, section 7.1) was reviewed from the requirements
and the changed plan. Its findings are listed in the table below.

==== ============================================ ======== =========================================== ===================================
ID   Failing case                                 Severity Fix                                         Covered by
==== ============================================ ======== =========================================== ===================================
A1   Victim insertion off, 16 reads lock every    high     Every lock drop, by a tracker or by a       ``top_a1_prompt``,
     way of a set and a 17th miss parks. The               CompAck entry, is a wake event for parked   ``top_a1_delayed`` (CompAcks held
     reads hand their locks to CompAck entries             trackers                                    back 300 cycles), cycle watchdog
     and free, the CompAcks arrive, and no
     tracker ever drops a lock, so the parked
     miss never replays.
A2   SH2(3,9), ReadShared from 17 writes          medium   The entry keeps the state that the lookup   ``top_a2_ecc_held_ack``: an
     SH3(3,9,17) and hands over. A later lookup            wrote and re-installs it before its         uncorrectable error on the way of
     finds the way uncorrectable and retires it.           successor wakes                             a line whose CompAck is held back,
     Nothing re-installs the line, and a later                                                         then a same-line ReadUnique (known
     ReadUnique gets E while 3, 9 and 17 still                                                         issue until re-install is merged)
     hold the old data.
A3   The table saves about 4 trackers of the      medium   The throughput test reports the tracker     ``top_throughput``,
     measured 43, not down to 38, and the                  and table high-water marks and the cycles   ``top_throughput_s2``,
     target failed on the tail, which a 9% cut             per phase; make synth is rerun              ``top_throughput_poisson``, make
     of the mean is not shown to fix.                                                                  synth
==== ============================================ ======== =========================================== ===================================

=====================================================================================================
5 Review of the banked row array
=====================================================================================================

The banked row array (Malkoha-HN Slice Architecture, section 5.1) was reviewed from the requirements
and the changed plan. The bank rule against the first-cycle D4 write, the parallel scrub, the bank
spread of consecutive sets, the zero-load latency, the row widths and the flip-flop count held up
under the cases worked. Its findings are listed in the table below.

==== ============================================ ======== =========================================== ===================================
ID   Failing case                                 Severity Fix                                         Covered by
==== ============================================ ======== =========================================== ===================================
B1   Victim entry 9 is the only free entry.       high     Victim and back-invalidation changes        ``dir_bank_b1_entry``,
     Misses A (full set 0x020) and B (full set             commit at the end of D3. The operation      ``dir_bank_b1_slot``,
     0x021) are read in consecutive cycles. A              behind checks its D2 choices against that   ``dir_bank_b1_target``,
     demotes line X into entry 9 in D3, and B,             commit in its own D3, takes the second      ``dir_bank_b1_corrected``,
     choosing again before A's claim shows,                candidate chosen in D2 or is answered       ``dir_vic_claim_pair`` (each also
     overwrites X while its core holds it in M.            REPLAY, and no stage holds for a victim     ``_pnr``), ``top_bank_b1`` and
     The same with the last back-invalidation              change (specification 10.6)                 ``top_bank_b1_pnr``, pipeline model
     slot leaves an entry draining for ever.                                                           variant ``no_second_choice_check``
B2   A holds one more cycle for a corrected row.  high     A corrected row takes a second D2 pass.     ``dir_bank_b2_corrected``,
     B behind it keeps its row, so C in D1                 The operation in D1, whose row has no       ``dir_bank_b2_uncorrectable`` (each
     cannot register its own, and D's read                 register to go to, is cancelled, and the    also ``_pnr``), ``top_ecc_rate``
     replaces the macro output. C decides on D's           directory sends it again from D0 ahead of   and ``top_ecc_rate_pnr`` (single-bit
     row and writes it into C's set. If D's bank           new operations, so its client sees only a   errors under full-rate traffic)
     is A's, D's read meets A's write.                     later answer (specification 10.6)
B3   At 0.45 requests per cycle, 8 cycles saved   low      The occupancy gain is stated as about 4     ``top_throughput_455`` with seeds
     per lookup is 3.6 trackers, not 7.                    trackers. The tail claim does not depend    1 to 4 and
                                                           on it.                                      ``top_throughput_poisson_455`` with
                                                                                                       seeds 1 and 2, which report mean
                                                                                                       busy trackers, TRK_HWM and the
                                                                                                       mean wait for the port
==== ============================================ ======== =========================================== ===================================

=====================================================================================================
6 Review of the line store in register files
=====================================================================================================

The move of the data buffer's line store into register-file macros (Malkoha-HN Slice Architecture,
section 16.1) was reviewed from the requirements, the changed plan and the specification of the
slice with the flip-flop store. The merge rule with a mask per bit, the priority of DAT in at the write port, the
read-after-write rule and the store's load at 0.45 requests per cycle held up under the cases
worked. Its findings are listed in the table below.

==== ============================================ ======== =========================================== ===================================
ID   Failing case                                 Severity Fix                                         Covered by
==== ============================================ ======== =========================================== ===================================
L1   4,096 data flip-flops go, but the output     high     Blocked R beats wait in the existing R      make synth before and after, per
     registers of AXI W and DAT out, an operand            skid buffer, and the atomic registers       unit (``doc/implementation.rst``,
     and an old-line register, an R holding                only its 16-byte old window and takes the   section 3.2)
     register and the arbiters add about 1,170,            operand beat from the macro output. The
     so at most about 2,930 are freed, under the           plan counts about 900 added flip-flops and
     3,000 stated.                                         asks for at least 2,500 freed by Yosys
                                                           stat
L2   Atomics A and B have their messages in. The  high     The run request gets a ready, low from a    ``dat_amo_pairs``,
     trackers grant A in cycle t and B in t+1,             run's first read until its last write is    ``top_store_amo_pairs`` and
     which the run request without a ready                 in the array, and the tracker index         ``top_store_amo_pairs_pnr``, with
     allows. A still reads in t+1, B's request is          travels with the run to its done pulse      DAT in traffic on the write port
     dropped, no done ever comes for B, and B's                                                        during the runs
     tracker holds its line for ever.
L3   Beat 0 of a WriteBackFull arrives on DAT in  low      The specification allows RREADY low after   ``dat_r_meets_in``,
     in the cycle of an R beat for a reserved              a DAT in flit is accepted (section 2.3),    ``top_store_r_meets_in``, and the
     line. The R beat cannot be written, and               and the port checkers follow it             RREADY rule asserted in every
     RREADY drops while DAT out is idle, which                                                         top-level test
     the specification did not allow.
L4   At zero load an atomic whose messages are    low      The specification gives one cycle more on   ``dat_distances``,
     in at cycle t runs at t+2, is done at t+4             AXI W and CompData from the buffer and two  ``top_store_distances``
     or later and presents WVALID two cycles               to three on an atomic
     later than with the flip-flop store, and
     its CompData takes one more read.
==== ============================================ ======== =========================================== ===================================

=====================================================================================================
7 Review of home-side stashing
=====================================================================================================

Home-side stashing (Malkoha-HN Slice Architecture, section 16.2) was reviewed from the requirements,
the changed plan and the specification of release 1.0, before its specification and RTL were
written. The cases worked were a stash meeting a request of its target on one line, the enable bit
and the offline mask changing around the offer, a core taken offline with offers on the mesh, and a
write stash that allocates in a full set. Its findings are listed in the table below.

==== ============================================ ======== =========================================== ===================================
ID   Failing case                                 Severity Fix                                         Covered by
==== ============================================ ======== =========================================== ===================================
S1   Core 5 holds X in SC with SH2(5,9). A        high     A declined or unsent write stash clears     ``top_stash_decline_cleanunique``
     WriteUniqueFullStash for core 5 heads the             its entry with a second directory           with the scoreboard checking what
     chain, and a CleanUnique from core 5 waits            operation under its lock before it          core 5 writes back, and the
     behind it. The stash writes EX(5) and                 releases the line (specification 14.3)      message model with a write stash
     invalidates cores 5 and 9, core 5 declines,                                                       and a CleanUnique of the target
     and the data goes to memory. The CleanUnique                                                      (``msg_stash_write``)
     finds EX(5) and is granted UC without data,
     so core 5 writes over invalid bytes.
S2   A write stash to core 5 sends its Comp, then high     A requester rule: a core to be taken        ``top_stash_offline_fence``, with
     the offer. Software flushes core 5, which             offline declines every offer, completes     the requester model keeping the
     accepts the late offer and gets the line in           its accepted stashes and only then flushes  rule and the scoreboard and
     UD. Core 5 is marked offline and purged, and          (specification 14.5, rule 15)               invariant checkers on
     the I/O data is left only in an offline core
     that no directory lists.
S3   StashOnceShared for core 5 sends its offer.  high     CTRL.STASH_EN and the offline mask are      ``top_stash_accept_after_disable``,
     Software clears the enable bit or marks core          read at the write stash's lookup and at     both with the enable bit cleared
     5 offline, core 5 accepts, and the tracker,           the offer, and an accept is always served   and with the target marked offline
     seeing stashing off, sends nothing. Core 5            (specification 14.6)                        between offer and answer
     waits for CompData for ever.
S4   A write stash misses in a full set with a    low      None beyond S1, which frees the entry at    ``top_stash_random`` and
     full victim directory. Its EX(t) allocation           once. A write stash allocates like the      ``top_stash_random_pnr``, which
     back-invalidates a line Y, and t declines,            read that it stands for                     report offers, accepts, declines
     so Y was removed for a core that holds                                                            and back-invalidations
     nothing.
==== ============================================ ======== =========================================== ===================================
