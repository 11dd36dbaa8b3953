=============================================
Malkoha-HN Microarchitecture: Unit Interfaces
=============================================

1 Overview
==========

The slice is one clock domain. ``mhn_top`` synchronizes the reset through ``mhn_rst_sync`` and wires
seven units by name: ``mhn_req_in``, ``mhn_trk`` (which contains ``mhn_haz`` and ``mhn_binv``),
``mhn_dir`` (which contains ``mhn_vic``), ``mhn_snp``, ``mhn_dat``, ``mhn_axi`` and ``mhn_csr``. The types of every net below are declared in
``mhn_pkg``. This document defines the unit boundaries. The behaviour seen at the slice ports is
defined in the specification (Malkoha-HN Interface Specification).

All unit-to-unit handshakes follow the same rule. A transfer takes place in a cycle in which valid
and ready are both high. Valid never depends on ready. Unless stated otherwise, ready may depend
combinationally on the payload. A signal described as a pulse is valid for one cycle and has no
ready; its receiver must take it.

While reset is asserted, every valid and ready output of every unit is low.

2 Intake to trackers
====================

The table below lists the nets between ``mhn_req_in`` and ``mhn_trk``.

===================== ========= ==================================================================
Net                   Direction Meaning
===================== ========= ==================================================================
``trk_req_free``      trk > req Registered. Bit i is high while tracker i is idle. The bit of a
                                tracker allocated in cycle t is low from cycle t+1.
``req_trk_alloc``     req > trk Pulse in I1: allocates tracker ``trk`` to the request. Only an
                                index whose free bit is high in that cycle may be used, at most one
                                a cycle.
``req_trk_rsp*``      req > trk RetryAck, CreditGrant and error Comp from intake, valid/ready into
                                the RSP out arbiter in ``mhn_trk``.
===================== ========= ==================================================================

``mhn_req_in`` owns the reservation count and the per-requester owed and granted credit counts.
A tracker is free for an uncredited request only while the number of free trackers exceeds the
number of reserved trackers.

3 Trackers to directory
=======================

``trk_dir_req`` is a valid/ready request for one directory operation. The directory takes one
operation per cycle. Ready is combinational in the same cycle and is low during the scrub, while a
purge has its turn, in the cycle in which a cancelled operation is sent again, from the second D2
cycle of a corrected row until it has decided, while uncorrectable entries wait to be reported,
while an earlier operation on the same set is in D0 to D3, and while an operation of the same bank
is in D3. The set and bank compares are made only while ``trk_dir_req_valid`` is high, so ready
never depends on the fields of an idle port, which may be unknown. An operation accepted in cycle t
is in D0 in cycle t+1, D1 in t+2, D2 in t+3, D3 in t+4 and writes its row in D4, t+5.

The row array is ``NUM_DIR_BANKS`` instances of ``mhn_sp_ram`` (8 of 256 rows in the full build, 2
of 128 in the layout build, 2 of 2 in the proof build), bank ``set_bank(set)`` being the low set
bits. The read is presented in D0 and the read data of the bank of the D1 operation is registered
at the end of D1. D2 and D3 each hold a row register, and D4 holds the write row, which is encoded
and written in its first D4 cycle. The bank rule at the port keeps that write away from the D0
read of the same bank. The scrub writes row r of every bank in cycle r after reset.

The RTL holds no testbench access to the rows. ``mhn_dir_row_backdoor`` in ``dv/chk/``, bound into
``mhn_dir``, reads and writes the row of a set through the bound backdoor of its bank's
``mhn_sp_ram``, which names the macro models' arrays by hierarchy.

A row with a check failure stays in D2 for a second pass on the corrected entries. The operation in
D1 in the first pass cycle is cancelled, because its row leaves the macro at the end of that cycle
and D2 cannot take it. The operation in D0 is not affected, because it reaches D2 after the second
pass. ``mhn_dir`` keeps the cancelled operation in a register for one cycle, holds ready low, and
sends it into D0 again in the next cycle. The D3 stage is empty in the cycle in which the cancelled
operation waits, and every operation in flight was accepted while it was in the pipeline, so its
set and bank need no new check. It is answered once, in t+7 instead of t+4, and its client sees no
cancel.

``trk_dir_kill`` in cycle t+1 cancels the operation accepted in cycle t. A cancelled operation writes
nothing and returns no response. Trackers use it when the hazard search in the acceptance cycle finds
the request chained behind another on the same line.

``dir_trk_rsp`` is a pulse in D3, exactly once for every operation that was not cancelled. Its
``result`` is one of:

================ ===================================================================================
Result           Meaning
================ ===================================================================================
DIR_RES_DONE     The flow in ``flow`` was decided and its new state will be written. ``loc`` is
                 where the line now lives, a way or a victim entry (``loc.valid`` is low when the
                 new state is INV). ``prior`` is the state before the update (INV on a miss), and
                 ``vic_hit`` is high when it came from a victim entry.
DIR_RES_PARK     The operation needs a free victim entry and none is free. Nothing is written.
                 With ``binv_owner`` high, a back-invalidation was started for this tracker
                 (slot ``slot``) and the tracker waits for the CLEARED response that names it as
                 owner. With ``binv_owner`` low, none could start, and the tracker requests the
                 lookup again after the next wake event (a tracker with a lock completes, or a
                 CLEARED response frees a slot).
DIR_RES_WAIT     The line hits a draining victim entry or a pinned way. Nothing is written. The
                 tracker requests the lookup again after the CLEARED response of slot ``slot``.
DIR_RES_CLEARED  Answer to a clear operation. The location ``loc`` of slot ``slot`` is free. With
                 ``owner_valid`` high it is kept for tracker ``trk``, which holds it as its lock
                 from the next cycle and replays.
DIR_RES_REPLAY   A lookup or re-install whose victim entry hit or back-invalidation target, chosen
                 in D2, was changed by the commit of the operation just ahead (section 3.1).
                 Nothing is written but a corrected row. The client sends the operation again at
                 once, ahead of new lookups.
================ ===================================================================================

``flow`` is ``mhn_pkg::flow_decode(opcode, prior, src_id)``, the single flow table of the slice.
A tracker does not register the flow fields it uses. It keeps its opcode and one of four variants
(``trk_flow_var_e``, chosen by ``trk_flow_pack`` at the DONE response), and ``trk_flow_unpack``
rebuilds the fields from the two while the tracker is in its flow. The variants are chosen so that
the rebuilt fields equal those that ``trk_flow_keep`` takes from ``flow_decode``.
Replays (after PARK, WAIT, CLEARED or REPLAY) and clear operations go ahead of new lookups at the
port, clears first. Clears and purges are never answered REPLAY.

``trk_dir_lock`` has ``NUM_LOCK`` elements: one per tracker, then one per CompAck entry (section 7.1
of the slice architecture), whose lock is never an operation's own. ``trk_dir_lock[i]`` is
registered in ``mhn_trk``. It holds tracker i's location and set from the
cycle after its DONE or CLEARED response until the cycle after it completes or its next DONE
response moves it. The directory builds its way and victim-entry lock masks in D1 from every entry
whose set matches, leaving out the lock of the operation's own tracker, so a tracker may use the
location kept for it. A lock on a free way or free victim entry keeps it from every other
operation. The directory also counts as its own claims the decisions of earlier operations whose
locks are not yet visible in ``trk_dir_lock``.

3.1 Victim directory and back-invalidation
------------------------------------------

``mhn_vic`` is inside ``mhn_dir``. Its entries are the unpacked array ``entry_q`` of
``vic_entry_t`` (``u_dir.u_vic.entry_q`` in ``mhn_top``), which the testbench reads by hierarchical
name. Every change to it is decided in D3 and takes effect at the end of that cycle.

The work of the victim directory is spread over the pipeline as below. Operations follow each other
in consecutive cycles, so an operation meets two commits between its D1 compare and its decision:
that of the operation two ahead, at the end of its D1 cycle, and that of the operation just ahead,
at the end of its D2 cycle. No stage holds for a victim change.

===== ============================================================================================
Stage Work
===== ============================================================================================
D1    The line is compared with every entry that is not free, and the match is registered as a
      valid bit and an entry index, because no two entries that are not free hold one line. Entry
      locks are built from every element of ``trk_dir_lock`` with ``in_vic`` set, whatever its
      set, except that of a lookup's own tracker.
D2    An entry that the commit of the previous cycle wrote with another line is dropped from the
      match, and the state of the matched entry is read again. The lowest and second-lowest free
      unlocked entries, the lowest and second-lowest valid unlocked entries of the set (refill)
      and the PLRU valid unlocked entry (back-invalidation target) are chosen and registered. The
      target walk also leaves out the entries that hold the lines of the operations in D0 and
      D1, which will still be in the pipeline at the decision.
D3    The choices are checked against the commit of the operation just ahead, registered at the
      end of D2 (``written_valid_q`` and ``dropped_index_q`` in ``mhn_vic``). A free or refill
      entry that it wrote gives way to the second candidate. The lowest idle slot is taken
      from ``binv_dir_busy`` in this cycle, which already shows a slot that the operation ahead
      started. A hit entry that it wrote, or a
      target that it wrote or that is no longer valid, makes the answer REPLAY. The decision
      then writes at most one entry and touches the victim PLRU, at the end of the cycle.
===== ============================================================================================

A DONE or CLEARED response that places its location in a victim entry shows in ``trk_dir_lock``
one cycle later, so ``mhn_dir`` keeps it in a claim register for that cycle and adds it to the entry
locks of the operation in D2. On a second D2 pass (corrected row) the match and entry locks of the
first pass are kept, with the dropped entry and the claim included.

A corrected row makes its choices in its second D2 cycle, after the commit of the operation ahead,
and the D3 stage is empty in that cycle, so its D3 check finds no commit. A purge ahead edits only
entries of its own set, which can only be the target of another operation, and a target that the
purge freed is caught by its state.

``mhn_binv`` is inside ``mhn_trk``. The nets between it and the directory are listed below.

======================== ========= ===============================================================
Net                      Direction Meaning
======================== ========= ===============================================================
``dir_binv_start*``      dir > trk Pulse in D3: start slot ``slot`` on ``line`` at ``loc``, which
                                   holds ``state``. ``in_place`` is high for a way of the set
                                   (victim directory disabled) and low for a victim entry, which
                                   D3 has marked draining. ``owner`` is the parked tracker that
                                   the freed location is kept for.
``binv_dir_busy``        trk > dir Registered. Bit s is high from the cycle after the start of
                                   slot s until the cycle after its CLEARED response.
``binv_dir_pin[s]``      trk > dir Registered. Location and set of slot s while it is busy. A way
                                   pinned in place is not eligible, and a lookup that hits it
                                   gets WAIT with that slot.
======================== ========= ===============================================================

A slot sends its snoop job (SnpUnique to an EX owner, SnpInvalidate to every other holder), reserves
a buffer line first when the state is EX, writes dirty snoop data to memory without a BRESP, and
once every response is in and any write is entered in ``mhn_axi`` it requests a clear operation
(``op`` DIR_OP_CLEAR with ``slot``, ``loc``, ``line``, and ``trk`` and ``owner_valid`` naming the
owner). The slot frees at the CLEARED response. Its line is held in ``mhn_haz`` from the start to
the CLEARED response. A request that arrives for that line while no tracker holds it is chained
behind the slot and woken by the CLEARED response.

A slot passes through the phases below. A start whose state is INV goes straight to the clear.
The ``opcode`` and ``src_id`` of a clear operation are not used.

============= =========================================================================================
Slot phase    Leaves when
============= =========================================================================================
BUFFER        A buffer line is granted (EX only, before the snoop)
JOB           The snoop job is taken by ``mhn_snp``
SNOOP         ``snp_trk_done`` names the slot. An EX slot with dirty data goes to WRITE, any other
              EX slot to FREE, a shared or coarse slot to CLEAR.
WRITE         The write of the line is entered in ``mhn_axi`` (``want_bresp`` low)
FREE          The buffer line is given up on ``trk_dat_free``
CLEAR         The clear operation is accepted at the directory port
CLEARING      The CLEARED response names the slot
============= =========================================================================================

Slots share the paths of the trackers. Both reach the snoop engine, the data buffer and memory
through ``mhn_trk_port``, the block of ``mhn_trk`` that also holds the slots, RSP out, RSP in and
the offer register. Snoop jobs of slots bypass the tracker job queue, so a tracker job that waits at
the queue head for its buffer line holds up no slot, and the two sources take turns at
``trk_snp_job`` while both have a job. Buffer lines go first to the tracker whose job is at the
queue head, then to slots, then to the other trackers. A slot gives its line up ahead of the
trackers, and slots and trackers take turns at ``trk_axi_aw``. The lookup budget of section 4 counts
the slot jobs not yet taken by ``mhn_snp`` beside the tracker jobs. A slot starts in the D3 cycle of
the lookup that parks, so its job takes over the place that the lookup held in the budget. Clear
operations make no snoop job and are not held by the budget.

The table below lists what a tracker does after each result other than DONE.

====================== ========================================================================
Result                 Tracker
====================== ========================================================================
REPLAY                 Replays its lookup, or its re-install, at once.
PARK with binv_owner   Waits for the CLEARED response that names it. It holds ``loc`` of that
                       response as its lock from the next cycle and replays its lookup.
PARK                   Waits for the next wake event, then replays. A wake event is a CLEARED
                       response, a tracker lock that is dropped (completion with a valid
                       location, or a DONE response that moves the lock), a lock of the
                       CompAck table that is dropped or moved by a re-install, or a DONE
                       response that frees a location (``hit`` high and ``loc.valid`` low)
                       or has ``vic_hit`` high.
                       A purge operation is none.
WAIT                   Waits for the CLEARED response of slot ``slot``, then replays.
CLEARED                Only to a tracker named as owner, as above.
====================== ========================================================================

Each tracker notes the wake events that come after its lookup is accepted. D3 decides on locks
that D1 read, so such an event may not have been seen by the decision, and a PARK response after
one sends the tracker straight back to the port. This can cost a replay but never loses a wake-up.
A re-install (section 3.2) runs only within the flow, after the lookup, and uses the same flag.
A WAIT names a slot pinned on the lookup's own set, and the clear of that slot is ordered with the
lookup in the pipeline, so a CLEARED of that slot in the four cycles before the WAIT is the only
one that can have been missed, and it also sends the tracker back at once. Replays and woken chain
successors are served round-robin ahead of new lookups, and a clear operation goes ahead of both.

``mhn_haz`` compares an arrival with the tails of the tracker chains, the slots that have no
successor, and the line of a start in the same cycle. A tracker tail takes the arrival before any
slot. A slot started in the arrival cycle counts as holding its line. A tracker that completes and
a slot whose CLEARED response comes in the arrival cycle count as gone, and the arrival becomes
head. A line therefore never has two chain heads, where a slot counts as head only while it has a
successor.

``dir_csr_vic_hit``, ``dir_csr_binv_ovf`` and ``dir_csr_binv_other`` are pulses in D3 for a lookup
that hits a victim entry, a start on a victim entry, and a start in place.

3.2 Lost entries, re-install and purge
--------------------------------------

Every directory operation except a purge has a client, a tracker or a CompAck entry.
``client_ack`` in ``trk_dir_req`` and ``dir_trk_rsp`` is high for a CompAck entry, whose index is
then in the low bits of ``trk``. ``owner_ack`` in ``dir_binv_start`` does the same for the owner of
a back-invalidation, and the clear of that slot carries it back as ``client_ack``. A lookup or a
re-install leaves the lock of its own client out of its lock masks, element ``trk`` of
``trk_dir_lock`` for a tracker and element ``NUM_TRK`` plus ``trk`` for a CompAck entry.

``dir_trk_lost_valid`` is a pulse with ``dir_trk_lost`` (set and way, ``dir_ecc_log_t``), one for
each way that the directory found uncorrectable and wrote as INV, at most one a cycle, lowest way
first. For an operation accepted in cycle t whose row holds uncorrectable ways, the first pulse
comes in t+6 (t+9 when the operation was cancelled behind another corrected row) and each further
way of the row one cycle later. Further rows wait in a queue of three behind the reports of the
first. ``dir_csr_ecc_valid``
repeats each pulse one cycle later. A client whose lock names that set and way in the pulse cycle
has lost its entry. Before it completes, and so before its chain successor wakes, it makes a
re-install operation (``op`` DIR_OP_REINSTALL with its ``line``, ``trk``, ``client_ack`` and the
``state`` that its lookup wrote). The directory takes ``state`` as the new state, places it as a
miss that allocates would be placed (free way, demotion, victim entry or back-invalidation), and
answers DONE, PARK, WAIT or CLEARED as for a lookup. ``flow`` of the response is zero except
``flow.next``. A DONE response moves the client's lock to the new location.

A client whose lock is sampled in D1 (cycle t+2) must still match the pulse, which comes up to five
cycles later. A client that has finished with a lock on a way therefore hides that lock: the element
of ``trk_dir_lock`` goes invalid from the next cycle, as at a release, while the client keeps its
location, line and chain position and still matches ``dir_trk_lost``. It releases in the cycle
``LOST_WATCH`` (6, ``mhn_pkg``) after the finish, or the first later cycle without a pulse. Its
chain successor wakes then. A pulse that names the hidden location takes the client back to a
re-install, and the lock is shown again from the next cycle. A tracker that holds a location kept
for it by a CLEARED response, before its replay is answered DONE, matches no pulse. The way holds
nothing of its line, so its loss needs no re-install, and the replay is decided as any lookup. A
lock on a victim entry is never reported lost and is released at once. Operations accepted after the
lock is hidden do not see it, and a pulse caused by them finds the line as one that no client held.

A tracker keeps the state that its lookup wrote (``flow.next`` of its DONE response) for as long as
it holds a lock. Its re-install runs beside its flow, through the states in the table below, and
the tracker does not complete or hand over to the CompAck table until it is back in idle. A
tracker's re-install goes to the port with the replays and woken successors, and a CompAck entry's
re-install ahead of them, behind clears. Both are held by the lookup budget of section 4, because
a re-install can start a back-invalidation.

========= ===================================================================================
State     Leaves when
========= ===================================================================================
idle      ``dir_trk_lost`` names the tracker's locked way (to want)
want      The re-install is accepted at the port (to dir)
dir       DONE (to idle, lock moved), PARK with ``binv_owner`` (to owner), PARK (to retry, or
          to want after a recent wake event), WAIT (to slot, or to want after a recent CLEARED
          of that slot), REPLAY (to want)
owner     The CLEARED response that names the tracker (to want, holding its location)
retry     A wake event (to want)
slot      The CLEARED response of the slot (to want)
========= ===================================================================================

The re-install state of one tracker is kept in ``mhn_trk_reinstall`` and its phase in
``mhn_trk_phase``. Both are inside ``mhn_trk_entry`` and follow the same directory answers and wake
events.

A CompAck entry follows the same rules. After PARK without ``binv_owner`` it waits for a wake event,
after WAIT for the CLEARED response of the slot, and in both cases it sends again at once when the
event came after its re-install was accepted. After the CLEARED response that names it as owner it
locks the location kept for it from the next cycle and sends again at once, as it does after a
REPLAY answer. No client sends a parked
or waiting operation again without a wake event or CLEARED response since it was accepted, which the
bound checker of ``mhn_trk`` asserts.


``mhn_trk`` also sees every purge operation in the cycle the directory accepts it
(``dir_trk_purge_valid`` with ``dir_trk_purge_set`` and ``dir_trk_purge_core``). Every tracker in
its flow and every CompAck entry whose line is in that set removes the purged core from the state
that it keeps for a re-install, as the purge removes it from a way (``shr_remove``). A CompAck
entry that takes a hand-over in that cycle removes it from the state handed over.

Purge operations come from ``mhn_csr`` on a port of their own. They pass D0 to D3 like any
operation, with the set in the low bits of ``line``, and are never cancelled by ``trk_dir_kill``.
A purge gets no ``dir_trk_rsp``. ``dir_csr_purge_done`` pulses in its D3 cycle instead, and the
row and victim changes commit at the end of that cycle. All victim entries of the set are edited
in that one commit, which the operations behind see as they see any D3 commit (section 3.1).

The port arbitration is the one of section 3 with the purge added. While ``csr_dir_purge_valid``
is high, a counter counts the tracker grants since the last purge grant. When it reaches
``PURGE_SHARE`` minus 1 (3), ``dir_trk_req_ready`` is held low until the purge is accepted. In
other cycles the purge is accepted when the port is free for its set and bank and no tracker
operation is accepted. At one operation per cycle a waiting purge therefore gets at least one cycle
in four. ``dir_csr_purge_ready`` is combinational and may depend on ``trk_dir_req_valid``.

The nets between ``mhn_csr`` and ``mhn_dir`` for the purge and the retire table are listed in
section 7. Their inputs to ``mhn_dir`` have no default value, so a bench without purges or
retire-table software ties ``csr_dir_purge_valid`` and ``csr_dir_retire_free`` low.

3.3 CompAck table
-----------------

``mhn_trk_ack`` is inside ``mhn_trk``. It holds ``NUM_ACK`` entries (16 in the full build, 8 in the
layout build and 2 in the proof build). Entry e answers to DBID 128 + e (``ack_dbid``), a range that
no tracker index or back-invalidation slot uses. An entry is free, claimed by a tracker, holding a
line after the hand-over, or acknowledged while a re-install is still owed.

The table below lists the nets of the table. Those named ``trk_ack``, ``haz_ack`` and ``ack_haz``
stay inside ``mhn_trk``.

==================================== ========= ========================================================
Net                                  Direction Meaning
==================================== ========= ========================================================
``ack_trk_offer*``                   ack > trk Registered. The lowest free entry, low while none is
                                               free and in the first cycle after reset.
``trk_ack_claim_valid``              trk > ack Pulse: the offered entry is taken for the response
                                               formed in this cycle, which carries its DBID.
``trk_ack_handover*``                trk > ack Pulse at the last flit of that response: line,
                                               location, state written, requesting core and chain
                                               link (``tail``, ``next``) move to the entry, and
                                               ``lost`` when a re-install is owed.
``haz_ack_append*``                  haz > ack Pulse: tracker ``trk`` is chained behind the entry.
``comp_ack_*``                       trk > ack Every CompAck from RSP in. The table keeps those whose
                                               DBID is in its range.
``ack_haz_woken``                    ack > haz Chain successors woken by entries that leave in this
                                               cycle.
``ack_haz_line``, ``ack_haz_tail``   ack > haz Line of every entry, and whether the entry is the
                                               tail of its chain and stays in this cycle.
``ack_dir_lock[e]``                  ack > dir Registered location and set, the elements
                                               ``trk_dir_lock[NUM_TRK + e]``.
``ack_lock_drop``                    ack > trk Registered pulse in the cycle a lock of the table goes
                                               invalid, a wake event for parked trackers.
``dir_ack_uncorr*``                  dir > ack Pulse in D3: the way (set, way) was found uncorrectable.
``ack_dir_reinstall*``               ack > dir Valid/ready: re-install ``line`` with ``state`` for
                                               entry ``entry``, which held ``loc``.
``dir_ack_reinstall_done*``          dir > ack Pulse: the re-install of ``entry`` is written, and the
                                               line now lives at ``loc``.
``dir_ack_reinstall_retry``          dir > ack Pulse with ``dir_ack_reinstall_done_entry``: the
                                               re-install of that entry must be sent again.
``dir_ack_reinstall_kept``           dir > ack Pulse with ``dir_ack_reinstall_done_entry``: the
                                               CLEARED response that names the entry as owner. Its
                                               lock moves to ``dir_ack_reinstall_done_loc``.
``dir_ack_reinstall_park``,          dir > ack Pulse with ``dir_ack_reinstall_done_entry``: the
``dir_ack_reinstall_wait``                     re-install was answered PARK without a slot, or WAIT
                                               on slot ``dir_ack_reinstall_slot``.
``wake_event``, ``cleared_*``        trk > ack The registered wake event and CLEARED slots that the
                                               trackers use (section 3.2).
``ack_csr_unexp*``                   ack > csr Pulse: a CompAck in the range of the table was dropped.
``ack_csr_active``                   ack > csr Registered number of entries that are not free.
==================================== ========= ========================================================

A tracker of ReadShared, ReadUnique, CleanUnique or MakeUnique that has nothing left but the CompAck
claims the offered entry when it forms its response, at most one claim a cycle. A Comp claims when
it is loaded into the RSP out register, CompData from the buffer when its send is accepted, and both
hand over in the same cycle. CompData streamed from memory claims at its first beat toward DAT out
and hands over at its last, and its tracker finds the claimed entry for the second beat with
``trk_ack_stream_trk``. A tracker that finds its way lost between the two beats does not send its
re-install, because it cannot hold back the last beat. The hand-over sets ``lost``, and the entry
owes the re-install as if the loss had come in the hand-over cycle. A loss on the first beat stops
the claim, and the tracker re-installs by itself. When claims meet in one cycle, the Comp goes
first, then the buffer send, then the stream, and a stream that hands over keeps the other two off
the table. The tracker frees in the hand-over cycle. The entry's lock is valid from the next cycle,
when the tracker's lock has gone, so the way is never unlocked in between. An arrival that matches
the tracker's tail in the hand-over cycle is appended to the entry instead. If no entry is offered,
the response carries the tracker index and the tracker waits for the CompAck itself.

The hand-over gives the entry the state that the tracker's lookup wrote (section 3.2).

A CompAck is registered on arrival and matched in the next cycle. It is accepted only by an entry
that holds its line and has not been acknowledged, and only from the core recorded at the
hand-over. Any other CompAck in the range (free entry, entry not yet handed over, repeated CompAck,
another source) is reported on ``ack_csr_unexp`` and dropped. An accepted CompAck frees the entry
in the cycle it is matched, unless a re-install is owed or in flight, or its lock is on a way. An
entry locking a way hides the lock from the next cycle and frees after the watch of section 3.2.
The chain successor is woken in the cycle the entry frees, and the lock is invalid from the next.

When ``dir_ack_uncorr`` names the way locked by an entry, or the way handed over in that cycle, the
entry owes a re-install and keeps its line, lock and chain until the re-install is done, even if
its CompAck has come. A re-install that is answered with an invalid location drops the lock.
``dir_ack_uncorr`` is the lost-entry pulse of section 3.2, and the re-install goes to the directory
port as DIR_OP_REINSTALL with ``client_ack`` high and the entry in ``trk``. A hidden lock still
matches the pulse.

Reset empties the table.

4 Trackers to snoop engine
==========================

Snoop jobs, their results, buffer lines, buffer events and memory writes name an agent
(``agent_t``): a tracker index, or a back-invalidation slot with the top bit set. A snoop carries
``agent_snp_txn`` of its agent as TxnID, the tracker index or 64 plus the slot, and a response or
snoop data finds its agent through ``snp_txn_agent``.

``snp_trk_free_jobs`` is the registered number of free job slots. ``mhn_trk`` issues a lookup only
while the number of its operations in D0 to D3, plus jobs it holds for sending, is below that count,
so a DONE response that needs a snoop job never waits. ``trk_snp_job`` (valid/ready) carries the
prior state, the requester and its TxnID. Jobs with ``TGT_NONE`` are never sent.

``mhn_snp`` expands a job one target per cycle, skips the requester only for ``TGT_ALL_BUT_R``, and
skips every core in ``csr_offline_mask``. Active jobs are served round-robin. A SNP flit carries
``txn_id`` = the agent's snoop TxnID, ``src_id`` = the slice node ID, the line address rebuilt with the slice
index, and for SnpSharedFwd and SnpUniqueFwd ``fwd_nid`` and ``fwd_txn_id`` = requester and its TxnID.

``mhn_snp`` counts responses per agent: SnpResp and SnpRespFwded from RSP in, and
``dat_trk_evt`` events of kind ``DEV_SNOOP_DATA``. Snoop data counts only for a job of SnpOnce,
SnpSharedFwd or SnpUnique. Each slot holds a flag, set at intake from the snoop of its job, that
tells whether the snoop allows data, so the match reads a register and does not decode the opcode.
Once the fan-out of a job is finished and every snoop sent has its response, ``snp_trk_done``
pulses once with the merged result. A job that reaches no target completes with no response.
Completions that fall in one cycle are queued.

A snoop response for an agent with no outstanding snoop is reported on ``snp_csr_unexp`` and
dropped. Snoop data for an agent with no outstanding snoop that allows data is reported on
``snp_csr_unexp_data`` in the same cycle as its event, with the source that ``mhn_dat`` gives on
``dat_snp_evt_src_id``, so that a response and snoop data found together are both counted. This
includes data in answer to SnpInvalidate or SnpUniqueFwd, whose job still waits for the SnpResp
of each target. The trackers take their ``dat_trk_evt`` valid from ``snp_trk_evt_valid``, which is
the buffer's valid less such snoop data, so a stray message reaches no tracker or slot.

5 Trackers to data buffer
=========================

The table below lists the nets between ``mhn_trk`` and ``mhn_dat``.

===================== ========= ==================================================================
Net                   Direction Meaning
===================== ========= ==================================================================
``trk_dat_alloc*``    trk > dat Reserves a buffer line for agent ``trk_dat_alloc_agent``, to take
                                the kinds of DAT in data that ``trk_dat_alloc_kind`` gives
                                (``buf_kind_t``: write data, snoop data, both or neither). Ready
                                is high while a line is free, ``dat_trk_alloc_line`` names it.
``dat_trk_evt``       dat > trk Pulse when a whole message (both beats) is in a reserved line:
                                write data, snoop data, or memory read data. Also read by
                                ``mhn_snp``. At most one a cycle.
``trk_dat_send*``     trk > dat Sends a line on DAT out as CompData with the given header. With
                                ``free_line`` set the tracker gives the line up after the send.
                                Ready is registered, high while the two-entry send queue has
                                room.
``trk_dat_free*``     trk > dat Pulse: the tracker gives its line up without sending it.
``dat_trk_rid``       dat > trk Combinational lookup of the tracker that owns the AXI R beat
                                offered at the port (``m_axi_rid``).
``trk_dat_rhdr``      trk > dat Answer in the same cycle: buffer line, or CompData header for a
                                beat that streams to DAT out. It is taken into the R skid
                                buffer with the beat.
``dat_trk_rlast``     dat > trk The beat named by ``dat_trk_rid`` is the last of its burst.
``trk_dat_rdbid``     trk > dat Answer in the same cycle: the DBID of a streamed CompData beat,
                                taken into the R skid buffer with the beat.
``dat_trk_rbeat*``    dat > trk Pulse (``dat_trk_rbeat_valid``): the beat named by ``dat_trk_rid``
                                was taken from AXI R to stream to DAT out.
===================== ========= ==================================================================

A streamed read hands over to its CompAck entry when its last beat is taken from AXI R into the R
skid buffer, not when the beat leaves on DAT out. The beat keeps its header and DBID in the skid
buffer, so the tracker may be reused while DAT out holds it.

DAT in flits find their line by agent: a line is owned by the agent that reserved it, and DAT in
carries the tracker index as DBID (write data) or the agent's snoop TxnID (snoop data). Each line
keeps, beside its owner, the kinds of data that it was reserved for (``trk_dat_alloc_kind``), and
matches only flits of those kinds. R beats find their line by ARID, the tracker index, and need no
kind. A DAT in flit that matches no line reserved for its kind is dropped before the line store is
written, and reported on ``dat_csr_unexp`` one cycle after it is taken.

The trackers and slots reserve lines with the kinds listed in the table below. ``snp_owner_data``
is set for the snoops that may return data (SnpOnce, SnpSharedFwd and SnpUnique), and
``data_from_req`` for the flows that take data from the requester.

================================== ===================== ======================
Line                               ``write``             ``snoop``
================================== ===================== ======================
Line of a tracker, not atomic      ``data_from_req``     ``snp_owner_data``
Old line of an atomic              0                     ``snp_owner_data``
Operand line of an atomic          1                     0
Line of a back-invalidation slot   0                     1
================================== ===================== ======================

A line that only memory fills, such as that of a ReadUnique after SnpInvalidate, takes nothing from
DAT in, and an agent owns at most one line of each kind. A line given up, or sent with
``free_line`` set as at the hand-over to a CompAck entry, is no longer owned and matches nothing.

A line is free once its tracker has given it up, its events are out and no send or memory write of
it is pending. A send or memory write is pending from the cycle after its push until its last beat
is taken on DAT out or W, and the line can be reserved again from the next cycle. A line is entered
for at most one memory write at a time, because a tracker enters its write once and the line is not
reserved again until the write is out, so the line state keeps one write-pending bit per line.

The 16 beats of the 8 lines are kept in ``mhn_rf_ram``, six ``fakeregfile_32x46`` register-file
macros side by side (Malkoha-HN common cells, section 3). Beat ``data_id`` of line n is in row
2n + ``data_id``, so 16 of the 32 rows are used, and the top 20 of the 276 bits are never written.
The array has one write port, with a mask per bit, and one read port, whose data is at the macro
output in the cycle after the read.

The byte valids of each beat are kept in flip-flops beside the array, 33 bits per beat: a written
bit per byte, set by the byte enables of write data, and a full bit, set by snoop or memory data.
Both are cleared when the line is reserved. Write data lands on its byte enables, and snoop and
memory data fill only the bytes that write data has not written, whichever arrives first. The byte
valids give the mask of every write, so every write is one masked write of one beat and no write
reads the array first. The masks are listed in the table below.

================================ ==================================================================
Write                            Mask
================================ ==================================================================
Write data on DAT in             ``be`` of the flit.
Snoop data on DAT in             Bytes whose written bit is low.
Memory data from AXI R           Bytes whose written bit is low.
Atomic, operand and old line     The addressed bytes of beat PA[5] (section 5.1).
================================ ==================================================================

One write is made per cycle. The write port serves its sources in the fixed order below.

1. A DAT in flit that matches a line is written in the cycle it is taken. DAT in never waits for the
   port.
2. An R beat for a buffer line is written when it reaches the head of the R skid buffer. It waits
   there while a DAT in flit takes the port.
3. The writes of an atomic run wait while either of the other two takes the port.

One read is made per cycle. AXI W, the buffer sends to DAT out and the atomic run each ask for the
read port, and a round-robin arbiter (``mhn_rr_arb``) grants one of them, moving past it after every
grant. W and DAT out ask only when their output stage is empty or is emptied in the same cycle, and
the run asks as section 5.1 gives. The byte valids of a beat for W or DAT out are taken at its
grant, and become WSTRB or ``be``: all ones for a full beat, the written bits otherwise.

AXI W and the buffer sends each have an output stage. A register loaded at the read holds the
header (``data_id``, ``be``, target and IDs, or WSTRB and WLAST), and a 256-bit hold register holds
the data. A beat is driven from the macro output in the cycle after its read. If its channel does
not take it, it is copied into the hold register and driven from there until it is taken, so the
array serves other reads while W or DAT out stalls and a valid already shown never drops. When the
channel takes every beat and no other reader is granted, the two beats of a line leave in
consecutive cycles. A send leaves the send queue and a memory write leaves the W queue once the read
of its last beat is granted, and each keeps its line pending until that beat is taken.

R beats that stream to DAT out do not pass the store. They are driven from the head of the R skid
buffer with ``be`` all ones. DAT out takes its flit either from that head or from the send output
stage. A source shown and not taken stays chosen until it is taken, and the two alternate when both
wait.

A read in the cycle of a write to the same row returns the row as it was before that write. A beat
must therefore be read only once every write that set its valid bits is in the array. The design
keeps to this rule as follows:

* DAT in is written in the cycle it is taken and an R beat in the cycle it leaves the skid buffer.
  The event of a message is registered and comes at least two cycles after its last write, and the
  trackers enter a send, a memory write or a run of a line only after the events of the messages
  that it waits for.
* The send and W queues offer an entry from the cycle after its push, never in the push cycle.
* While a send or memory write of a line is pending, DAT in does not match the line, and the
  trackers route no R beat to it.
* A run writes only its own two lines. Its reads come before its writes, and its done follows its
  last write by one cycle, so the sends and the memory write that follow it read the new data.
* The byte valids of a beat read for W or DAT out are taken at the grant from flip-flops that change
  at the same clock edge as the array, so the ``be`` sent always covers data that was read.

The bound checker ``mhn_dat_chk`` asserts that no beat is read in the cycle of a write to it and
compares every read, on the bytes that the valid bits show, with a shadow copy of the array that
every write updates.

R beats wait in a two-entry skid buffer (``mhn_skid``) whose ``m_axi_rready`` is a flop, high while
the second entry is empty. The head waits while DAT out carries a buffer send or is stalled (a beat
that streams), or while a DAT in flit takes the write port (a beat for a buffer line). One more beat
taken behind a waiting head fills the second entry, and RREADY is low from the next cycle. A beat
passes every cycle while DAT out takes them, ``dat_out_ready`` has no path to ``m_axi_rready``, and
the two beats of a burst are told apart by RLAST. This gives the rule of the specification
(Malkoha-HN Interface Specification, section 2.3): after the first cycle after reset, RREADY may be
low in a cycle only if, in one of the two cycles before it, ``dat_out_valid`` was high or a DAT in
flit was taken.

5.1 Atomics in the data buffer
------------------------------

An atomic holds two buffer lines: an operand line, reserved for write data alone, and an old line,
reserved for snoop data when its snoop is SnpUnique and for nothing from DAT in otherwise (section
5). The operand and the old line therefore cannot overwrite each other. The old line takes the
owner's snoop data or the memory read, with ``trk_dat_rhdr`` naming it. The nets of the atomic run
are listed in the table below.

========================== ========= ==============================================================
Net                        Direction Meaning
========================== ========= ==============================================================
``trk_dat_amo_valid``      trk > dat Request for a run of ``trk_dat_amo`` (tracker, old line,
                                     operand line, opcode, size, operation, PA[5:0]), taken in a
                                     cycle in which ``dat_trk_amo_ready`` is high. The trackers
                                     keep it high until a run is taken. While ready is low the run
                                     offered may change, because the trackers' round-robin pointer
                                     moves only on a take.
``dat_trk_amo_ready``      dat > trk Registered. High while no run is in progress, low from the
                                     cycle after a take until the cycle of its done.
``dat_trk_amo_done*``      dat > trk Pulse in the cycle after the last write of a run, naming the
                                     tracker of that run (``dat_trk_amo_done_trk``). Its distance
                                     from the take varies with the load on both ports.
========================== ========= ==============================================================

One run is in progress at a time. The tracker index is taken with the run and held with it until
its done, which names it, so a run granted while another is in progress waits in the trackers and
is never lost. A run reads beat PA[5] of both lines through the read port, keeps only the 16-byte
window PA[4] of the old beat, and passes the window and the operand beat to ``mhn_amo``
(section 8). The steps of a run taken in cycle t at zero load are listed in the table below.

======= ================================= ==========================================================
Cycle   Port                              Work
======= ================================= ==========================================================
t       read old line, beat PA[5]         Take. The read is asked for from ``trk_dat_amo`` itself,
                                          and the run is held in a register.
t+1     read operand line, beat PA[5]     ``dat_trk_amo_ready`` low. Window PA[4] of the old beat,
                                          at the macro output, is loaded into the 128-bit old
                                          window register.
t+2     write operand line                ALU: ``in_valid`` with the old window register and the
                                          operand beat from the macro output, whose ``be`` are the
                                          operand line's written bits. ``merge_data`` is held in the
                                          new window register. The old bytes are written into the
                                          operand line on the addressed bytes.
t+3     write old line                    ``arith_data`` (ADD, SMAX, SMIN, UMAX and UMIN), or the
                                          held ``merge_data`` (CLR, SET, EOR, AtomicSwap and
                                          AtomicCompare), on the addressed bytes.
t+4                                       ``dat_trk_amo_done_valid`` and ``dat_trk_amo_ready``
                                          high. A next run can be taken in this cycle.
======= ================================= ==========================================================

Every run makes exactly these two writes. The arithmetic operations leave out the bytewise write of
the old line, which would only write the old bytes back, and the bytewise operations have no
arithmetic write. AtomicStore writes the old bytes into its operand line too, although that line is
given up without a send. An AtomicCompare that does not match writes the old bytes back.

Under load each step waits as the ports require. A read that is not granted is asked for again in
the next cycle, and the ALU always runs in the cycle after the operand read, because the macro
output holds the operand beat only until the next read. A write that meets DAT in or a waiting R
beat waits a cycle, the operand line is always written first, and an arithmetic result that waits is
held in the new window register. The buffer lines serve as the result registers of the ALU, and only
the old window and the new window are kept beside them.

After the operand line is written, its byte valids are set on exactly the addressed bytes and
cleared elsewhere, and its full bits are cleared. A send of the operand line is then the CompData of
the atomic, with ``be`` on the addressed bytes of beat PA[5] and all zero in the other flit. Every
other send is of a full line and carries ``be`` all ones. The old line is then written to memory by
``trk_axi_aw`` with strobes all ones. The windowed results of ``mhn_amo`` are left unconnected in
the data buffer, and synthesis removes the registers behind them. The copy of the old bytes equals
``out_old_data`` only for a legal, naturally aligned operation. The bound checker ``mhn_dat_chk``
asserts that rule, one run at a time with ready low while it is in progress, exactly two writes
before each done, a done that names the tracker of its run, and a run that is done within 256 cycles
of its take.

The tracker must hold both lines, with both messages in them and no send or memory write of either
pending, while it requests a run, and it may send, write or free the lines from the cycle of
``dat_trk_amo_done_valid``. To avoid a deadlock of atomics that each hold one line, the trackers let
at most one atomic hold one of its two lines at a time.

An atomic tracker takes its steps in the order below. Its flow comes from its lookup like any other
(``flow_decode``). The operand size, operation and PA[5:0] are kept from allocation in the register
that holds the state written for other requests (section 3.2), because an atomic writes INV, holds
no lock and never re-installs. The progress that only an atomic makes (operand line needed, held
and filled, its index, run started and run done) is kept in the spare bits of the same register
(``trk_amo_state_t``).

1. The old line is reserved, before the snoop job is sent when the owner may return data, and then
   the operand line. DBIDResp is sent once both are held.
2. When the owner returns no data, or there is nothing to snoop, memory is read into the old line
   after the last snoop response.
3. Once every snoop response is in and both messages are in their lines, the run is requested. It
   counts as started when the data buffer takes it.
4. After the run the old line is written to memory with ``want_bresp`` set and then given up. A
   failed memory read skips the write and counts as its BRESP.
5. AtomicStore gives the operand line up once the run is done and sends Comp after the BRESP. The
   other atomics send the operand line as CompData after the BRESP. Both carry the read or write
   error. The tracker then completes.

5.2 Zero-load distances
-----------------------

Every path that reads the store is one cycle longer than with the store in flip-flops, and an
atomic is two to three cycles longer at the ports. The distances are listed in the table below, in
cycles. The unit figures are measured by make test (``dat_distances``) on the data buffer
testbench, and the slice figures by make test (``top_store_distances``) with a mesh latency of 1, a
memory latency of 20 and a BRESP latency of 2. The before column is the slice with the store in
flip-flops, whose data buffer showed a queue entry in the cycle after its push and pulsed done
three cycles after the run.

=========================================================== ====== ====
Path                                                        Before Now
=========================================================== ====== ====
``trk_dat_send`` push to the first ``dat_out_valid``        1      2
``axi_dat_wq`` push to the first ``m_axi_wvalid``           1      2
AXI R beat taken to the same beat streamed on DAT out       1      1
Run taken to ``dat_trk_amo_done_valid``                     3      4
ReadShared miss, REQ to ARVALID                             6      6
WriteBackFull, last CopyBackWrData to the first WVALID      4      5
ReadUnique on SH2, last SnpResp to the first CompData       4      5
ReadOnce of an owned line, last SnpRespData to CompData     6      7
AtomicLoad ADD of 8 bytes, REQ to the first WVALID          39     41
AtomicLoad ADD of 8 bytes, REQ to the first CompData        46     49
=========================================================== ====== ====

``dat_distances`` checks the unit figures as listed. ``top_store_distances`` requires the three
store reads to grow by exactly one cycle and the two atomic paths by two to three.

6 Trackers to memory master
===========================

``trk_axi_ar`` (valid/ready) asks for a read of one line with ARID = tracker index. Ready is low while
the line has an outstanding write, until its BRESP.

``trk_axi_aw`` (valid/ready) enters a write of a buffer line in the outstanding-write table. Ready
means the write is entered: this is the point at which a flow that writes memory may release its
line. In the same cycle ``mhn_axi`` pushes the buffer line on ``axi_dat_wq``, and AW is issued in
the order of entry, so W data leaves ``mhn_dat`` in AW order. With ``want_bresp`` set the BRESP
returns on ``axi_trk_b`` to the agent that entered the write. Otherwise a write error is reported on ``axi_csr_werr``.

7 Registers
===========

``csr_req_open`` rises when ``dir_csr_scrub_done`` is first seen after reset; REQ stays closed until
then. ``csr_offline_mask`` goes to intake, the trackers and the snoop engine, and ``csr_stash_en``
(CTRL.STASH_EN, registered) goes to the trackers and the snoop engine. The event ports
(``*_csr_unexp``, ``req_csr_err``, ``axi_csr_werr``, ``dir_csr_ecc``, ``dir_csr_retire_ovf``) are
pulses that the registers log and turn into interrupt status bits. The stash pulses
``snp_csr_stash_offer``, ``snp_csr_stash_accept`` and ``snp_csr_stash_decline`` are counted in
CNT_STASH_OFFER, CNT_STASH_ACCEPT and CNT_STASH_DECLINE and set no status bit.

The offsets, reset values and fields come from ``mhn_csr_regs_pkg``, which ``scripts/gen_regs.py``
writes from the same table as the C header.

The table below lists the nets between ``mhn_csr`` and ``mhn_dir`` for the purge and the retire
table.

======================== ========= ===============================================================
Net                      Direction Meaning
======================== ========= ===============================================================
``csr_dir_purge_valid``  csr > dir Valid/ready with ``csr_dir_purge_set`` and
                                   ``csr_dir_purge_core``: one purge operation. Registered.
``dir_csr_purge_ready``  dir > csr Combinational, as section 3.2 gives.
``dir_csr_purge_done``   dir > csr Pulse in the D3 cycle of each purge operation.
``dir_csr_retire_valid`` dir > csr Registered. Bit i is high while retire entry i is in use.
``dir_csr_retire``       dir > csr Registered. Set and way of each retire entry.
``dir_csr_retire_ovf``   dir > csr Pulse with ``dir_csr_ecc_valid`` when the table is full and
                                   does not hold that way.
``csr_dir_retire_free``  csr > dir Registered pulse, one bit per entry, the cycle after the
                                   RETIRE_FREE write. The entry is free from the next cycle.
======================== ========= ===============================================================

The purge walker in ``mhn_csr`` is idle, issuing or draining. An accepted start latches
PURGE_TARGET and starts at set 0. It offers the next set as soon as the previous one is accepted
and counts the operations that have no ``dir_csr_purge_done`` yet. After the last set is accepted
it drains, and it returns to idle with PURGE_DONE set in the cycle after the last done pulse.

8 mhn_amo
=========

``mhn_amo`` is the atomic ALU. It takes one atomic operation per cycle and returns the new value
and the old value two cycles later. It works on the aligned 16 bytes of the old line that hold every
addressed byte, the window at byte 16 x PA[4] of beat PA[5], and on the whole operand beat PA[5],
because the 16-byte swap value of AtomicCompare lies in the other window. Bytes are little-endian,
and the new value of each operation is the one given in the specification (Malkoha-HN Interface
Specification, section 3.1). The unit is instantiated in ``mhn_dat`` (section 5.1), which places the
window back into the line by byte enables.

8.1 Ports
---------

The ports are listed in the table below. Types are declared in ``mhn_pkg``. The addressed bytes are
the 2^\ ``in_size`` bytes that start at byte ``in_offset`` of the beat, which is byte PA[3:0] of
the window. ``AMO_WINDOW_W`` is 128 and ``AMO_WINDOW_BYTES`` is 16.

=================== === ============ ===========================================================
Port                Dir Type         Meaning
=================== === ============ ===========================================================
``clk``             in  logic        Clock.
``rst_n``           in  logic        Asynchronous reset, active low. Clears the valid pipeline.
``in_valid``        in  logic        Pulse: an operation enters in this cycle.
``in_opcode``       in  req_op_e     REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP or
                                     REQ_ATOMIC_COMPARE.
``in_size``         in  amo_size_t   REQ ``size``: log2 of the operand bytes. For AtomicCompare
                                     it is the size of the compare value and of the swap value
                                     each.
``in_amo_op``       in  amo_op_e     REQ ``amo_op`` of AtomicStore and AtomicLoad. Ignored for
                                     AtomicSwap and AtomicCompare.
``in_offset``       in  beat_ofs_t   PA[4:0], the byte offset of the addressed bytes.
``in_old_data``     in  [127:0]      Window PA[4] of beat PA[5] of the old line.
``in_operand_data`` in  [255:0]      Beat PA[5] of the operand (NonCopyBackWrData) as received.
``in_operand_be``   in  [31:0]       ``be`` of that beat. Operand bytes with ``be`` low are read
                                     as zero.
``out_valid``       out logic        Pulse, registered: the results of the operation that entered
                                     two cycles earlier.
``out_new_data``    out [127:0]      New value in the addressed bytes of the window,
                                     ``in_old_data`` elsewhere. Equal to ``in_old_data`` when an
                                     AtomicCompare does not match.
``out_old_data``    out [127:0]      Old value in the addressed bytes of the window, zero
                                     elsewhere.
``out_old_be``      out [15:0]       High on exactly the addressed bytes of the window
                                     (2^\ ``in_size`` bytes, also for AtomicCompare).
``out_match``       out logic        High when an AtomicCompare matched. Low for every other
                                     opcode.
``merge_data``      out [127:0]      Combinational, in the cycle of ``in_valid``: the window
                                     with the bytewise result in the addressed bytes. Equal to
                                     ``in_old_data`` for the arithmetic operations.
``merge_be``        out [15:0]       Combinational, in the cycle of ``in_valid``: the addressed
                                     bytes.
``arith_valid``     out logic        Combinational, one cycle after ``in_valid``: the operation
                                     is ADD, SMAX, SMIN, UMAX or UMIN.
``arith_data``      out [127:0]      With ``arith_valid``: the arithmetic result copied into every
                                     aligned slot of the window.
``arith_be``        out [15:0]       With ``arith_valid``: the addressed bytes.
=================== === ============ ===========================================================

The windowed result ports are defined in the cycle in which ``out_valid`` is high. The partial
results (``merge_*`` and ``arith_*``) are the values that enter the two stage registers, so a user
that writes them over the old window in cycles t and t+1 gets ``out_new_data`` one cycle early.

8.2 Operation
-------------

The operation passes the two stages in the table below.

======= ======= =====================================================================================
Cycle   Stage   Work
======= ======= =====================================================================================
t       align   ``in_valid``. Decode and byte mask. CLR, SET, EOR, AtomicSwap and AtomicCompare are
                done bytewise in place. The addressed value of ADD, SMAX, SMIN, UMAX and UMIN is
                moved to byte 0 and sign- or zero-extended to 64 bits. Registered at the end of t,
                with the byte offset in the window in place of the byte mask.
t+1     compute Byte mask decoded again from size and offset. 64-bit add and 65-bit signed
                compare. The result and the old value are copied into every aligned slot of the
                window and kept in the addressed bytes. Registered at the end of t+1.
t+2             ``out_valid`` and the results.
======= ======= =====================================================================================

For AtomicCompare the compare value is the operand in the addressed bytes, and the swap value is the
operand at byte offset ``in_offset`` XOR 2^\ ``in_size``. The old value is compared with the compare
value over the addressed bytes, and only on a match is the swap value written into them.

The pipeline accepts an operation in every cycle and has no stall or ready. An operation in flight
when reset is asserted is lost.

8.3 Use
-------

The user of ``mhn_amo`` must keep to the rules below.

* ``in_valid`` is raised only for an atomic that passed the field checks of intake. ``in_size`` is 0
  to 3 for AtomicStore, AtomicLoad and AtomicSwap and 1 to 4 for AtomicCompare, and ``in_offset`` is
  a multiple of 2^\ ``in_size``.
* Both results are taken in the cycle in which ``out_valid`` is high. ``out_new_data`` replaces
  window PA[4] of beat PA[5] of the line, and the rest of the line is written to memory unchanged.
  The line is written also when ``out_match`` is low. A user that keeps the old window unchanged
  until cycle t+1 may write the partial results over it instead, as the data buffer does.
* ``out_old_data`` and ``out_old_be``, placed in window PA[4], form the CompData flit whose
  ``data_id`` is PA[5]. The other flit carries ``be`` all zero.

The bound checker ``mhn_amo_chk`` asserts the first rule, the valid pipeline (``out_valid`` equals
``in_valid`` two cycles earlier), and these properties of each result: ``out_old_be`` covers the
addressed bytes, ``out_old_data`` is the old window under ``out_old_be`` and zero elsewhere,
``out_new_data`` equals ``in_old_data`` outside ``out_old_be``, ``out_match`` is high only for
AtomicCompare, and a compare that fails leaves the window unchanged. Neither the checker nor the unit
testbench looks at the partial results, which are checked only through the atomics of the data
buffer tests and the top-level tests.

Alone, the unit holds 606 flip-flops by the Yosys count of ``syn/flop_stat.tcl`` with ``mhn_amo``
as the top, more than its budget of 400 in the slice architecture. Most of them are the merged
window of the first stage and the new and old windows of the second. In the data buffer only the
first stage's control and its two 64-bit arithmetic operands remain (section 5.1).

9 Home-side stashing
====================

Stashing adds no unit. The trackers run the stash flows of section 14 of the specification, the
snoop engine sends the offers and routes their answers, and the registers hold the enable bit and
the three counters. The directory sees only lookups, so it needs no new operation kind.

9.1 Trackers
------------

Intake allocates a stash request like any request, and the stash target travels in the ``size`` and
``amo_op`` fields of ``req_trk_alloc`` (``req_stash_tgt`` in ``mhn_pkg``). A tracker keeps the
target in the register that holds the operand of an atomic. A write stash that goes ahead loses
those fields when its lookup writes the state register, and reads t from then on from the pointer
of the EX(t) that the lookup wrote. A purge of t clears only the format of that kept state, not the
pointer, so the tracker still knows t, re-installs nothing and sends no offer. Once a stash is
accepted, t is its requester ID. The stash logic of one tracker is in ``mhn_trk_stash`` and adds a
3-bit stage register to each tracker. The offers of all trackers are picked round-robin into one
output register in ``mhn_trk_offer``.

A write stash decides at its lookup whether it goes ahead. In the cycle in which its lookup is
accepted at the directory port, ``mhn_trk_lookup`` reads ``csr_stash_en`` and bit t of
``csr_offline_mask``. When both allow it, the lookup carries the stash opcode with ``src_id`` t, so
that ``flow_decode`` writes EX(t) and snoops every holder, t included. Otherwise the lookup carries
WriteUniqueFull or WriteUniquePtl with the requester's ID, and the tracker rewrites its opcode, so
that the request is the plain write from then on. A replayed lookup reads both again, and a write
stash that has once been sent as a plain write stays one. A lookup of a new request that is
cancelled because the request was chained does not rewrite the opcode.

A write stash that goes ahead sends DBIDResp as the plain write. It sends Comp with OK once every
snoop response is in and the write data is in its buffer line, and WriteUniquePtlStash also waits
until its memory write is entered. The memory writes of a write stash never ask for a BRESP.
WriteUniqueFullStash holds its write until the answer. The offer is requested in the cycle after
the Comp entered the RSP out register. On an accept the tracker takes t as its requester and the
TxnID u of the accept, and keeps the flow variant ``FV_FWD``, which no write lookup yields, as the
mark of the accept. ``trk_flow_unpack`` then gives the read that serves t, as the table below lists.

=========================== ======== ============== ==========================================
Request accepted            Grant    Memory read    CompData to t
=========================== ======== ============== ==========================================
WriteUniqueFullStash        UD       none           from the buffer line of the write data
WriteUniquePtlStash         UC       direct         streamed from memory
=========================== ======== ============== ==========================================

Both wait for CompAck and hand over to a CompAck entry as a read does. The entry stays EX(t).

A write stash that is declined, or that a purge of t stopped before its offer, makes its second
directory operation as a lookup with opcode Evict and ``src_id`` t, and WriteUniqueFullStash writes
its line to memory in parallel. The Evict waits until a re-install that is already under way has
finished, and a loss reported after the decline starts no re-install. The tracker still holds its
lock, which the lookup leaves out of its lock masks as for any lookup of its own client, and the
lock does not move at the answer. ``flow_decode`` turns EX(t) into INV, a freed way is refilled as
section 10.4 of the specification gives, and a line that a purge has already turned INV is a miss
that writes nothing. The Evict never needs room, so the tracker sends it again after any answer
other than DONE. The tracker completes once that DONE has come and its memory write is entered.

A StashOnce takes no lookup at allocation and never takes the fast lookup path. When it heads its
chain it enters the phase ``PH_STASH``, in which it holds no lock, sends Comp I with OK to its
requester and then asks for its offer. It does not wait for a back-invalidation of the line. A
decline completes it in the cycle of the answer. An accept rewrites its opcode to ReadUnique or
ReadShared, its requester to t and its TxnID to u, and moves it to ``PH_LOOKUP_WOKEN``, so that it
looks up with the priority of a woken tracker. From then on it is that read, and forwarding snoops
carry ``fwd_nid`` t and ``fwd_txn_id`` u.

The RSP in decoder of the trackers leaves StashAccept and StashDecline to ``mhn_snp``. Offers take
no snoop job slot, so the lookup budget against ``snp_trk_free_jobs`` is unchanged, and an Evict
lookup counts against it like any lookup.

9.2 Offers and answers
----------------------

The snoop engine sends the offers of the trackers on SNP out and routes their answers back. The
offer register, the open bits and the answer stage are in ``mhn_snp_offer``, which ``mhn_snp``
instantiates. The table below lists the nets of the offers.

========================= ========= ===============================================================
Net                       Direction Meaning
========================= ========= ===============================================================
``trk_snp_offer_valid``   trk > snp Valid/ready with ``trk_snp_offer`` (tracker, target, line): one
``trk_snp_offer``                   offer. A tracker asks for it only after its Comp has entered
``snp_trk_offer_ready``   snp > trk the RSP out register, and has at most one offer open. Ready is
                                    registered and low in reset.
``snp_trk_answer_valid``  snp > trk Pulse with ``snp_trk_answer`` (tracker, accept, TxnID u): the
``snp_trk_answer``                  answer to the offer of that tracker, at most one a cycle. A
                                    decline carries TxnID 0.
``csr_stash_en``          csr > trk CTRL.STASH_EN, registered.
                          csr > snp
``csr_offline_mask``      csr > trk The offline mask, which the trackers read for a write stash and
                          csr > snp ``mhn_snp`` reads for snoops and offers.
``snp_csr_stash_offer``   snp > csr Pulse in the cycle after a SnpStash has left SNP out.
``snp_csr_stash_accept``  snp > csr Pulse with an accept passed to its tracker.
``snp_csr_stash_decline`` snp > csr Pulse with a decline, or an answer counted as one, passed to
                                    its tracker.
========================= ========= ===============================================================

An offer is taken into a one-entry register, and ready is high while that register is empty, so
the port takes at most one offer every second cycle. The held offer and the snoop jobs share the
SNP out register. When both wait, the offer goes first after a job has moved and a job goes first
after the offer has loaded, so neither is held back by the other for more than one flit. A job
target found offline is passed over without using SNP out, also in a cycle in which the offer
loads.

``mhn_snp`` reads ``csr_stash_en`` and bit t of ``csr_offline_mask`` in the cycle in which it would
load the held offer, which is a cycle in which the offer has the turn and the SNP out register is
empty or being read. When both allow it, the SnpStash is loaded with the fields below and SNP out
keeps its registered timing.

================ ==================================================================================
Field            Value
================ ==================================================================================
``tgt_id``       The target t
``src_id``       The slice node ID
``txn_id``       The tracker index n
``opcode``       SnpStash (0x6)
``addr``         The line address rebuilt with the slice index, as for other snoops
``fwd_nid``      0
``fwd_txn_id``   0
================ ==================================================================================

The offer is open from the cycle after the SnpStash has left SNP out (valid and ready), and
``snp_csr_stash_offer`` pulses in that cycle. ``mhn_snp_offer`` keeps one open bit per tracker. A
flit on RSP in whose ``txn_id`` is below ``NUM_TRK`` is checked against the open bit of that
tracker as the table below gives. A TxnID of a back-invalidation slot, or one that names nothing,
finds no open offer. A SnpResp or SnpRespFwded to a tracker without an open offer is counted
against its snoop job as before.

================================== ===== ======================== ========== =====================
Flit on RSP in                     Open  Answer to the tracker    Pulse      ``snp_csr_unexp``
================================== ===== ======================== ========== =====================
StashAccept with ``err`` OK        yes   accept, TxnID ``dbid``   accept     no
StashDecline with ``err`` OK       yes   decline                  decline    no
StashAccept or StashDecline with   yes   decline                  decline    yes
another ``err``
SnpResp or SnpRespFwded            yes   decline                  decline    yes
StashAccept or StashDecline        no    none                     none       yes
SnpResp or SnpRespFwded            no    none                     none       as section 4 gives
================================== ===== ======================== ========== =====================

Every answer that closes an offer is registered, so it reaches the tracker and the counters in the
cycle after its flit, and the open bit is clear from that cycle. Snoop data never answers an offer.
Snoop data for a tracker with an open offer and no snoop outstanding is dropped and reported as
section 4 gives, and the offer stays open. A snoop response to a tracker with an open offer is
never counted against a snoop job. No such job can exist, because the offer follows the tracker's
Comp and its lookup after an accept follows the answer, and the bound checker asserts this.

When either bit forbids the offer, it is dropped without a flit and no counter pulses. Its
decline is given in the cycle after the drop, unless an answer from RSP in takes that cycle. The
dropped offer then stays in the offer register, so the port takes no new offer, and its decline
is given in the first cycle with no answer from RSP in. Each answer that delays it closes an open
offer and at most one offer can open meanwhile, so it waits at most ``NUM_TRK`` + 1 cycles.

Reset clears the offer register, every open bit and the answer stage. A StashAccept or
StashDecline that arrives after reset for an offer sent before it finds no open offer and is
reported as unexpected.

9.3 Data buffer
---------------

The CompData of an accepted WriteUniqueFullStash is sent from the buffer line that holds the write
data, with ``resp`` UD. ``mhn_dat`` sets ``pass_dirty`` on CompData with ``resp`` UD and on no
other CompData, because no other flow grants UD.
