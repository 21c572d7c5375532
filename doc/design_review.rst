Design review
=============

The plan was reviewed twice before design work, a later change to the
transfer buffer once before its RTL, and the speculation contract while its
RTL was written, each time by reviewers who had no part
in it. Each finding below came with a concrete failing case. The plan and the
specification now carry the fix, and each row names the run that covers it
(run ids as printed by ``make test``). A row whose unit is not built yet names
the test that is planned and says so. Severity is high for wrong data, a
deadlock or a missed requirement, medium for a missed target or a build
risk, and low otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Large build, LMUL 1: a load to v8, a reader of v8, then a second load
       to v8 whose returns come back first. The younger returns fill the
       transfer buffer and wait on the reader, which waits on the first
       load's group 0, which cannot enter. Deadlock.
     - high
     - The load port's ready depends on the offered tag, and a tag vector
       shows which tags are taken. A tag is taken only while the buffer has
       more free entries than there are open instructions older than it, so
       the oldest open instruction can always take the last entry. Returns
       leave as their hazards clear, oldest tag first (changed after the
       third review, below).
     - ``tb/r1_transfer_buffer/large/1``, ``tb/buffer_drain/large/1``,
       the transfer-buffer Murphi model (``make model``)
   * - R2
     - One lane, two banks: a slide window needs two groups of one bank in
       one cycle, which can never be granted together.
     - high
     - The cross-lane port keeps the upper group of its last window, and two
       new groups in one bank take consecutive grants.
     - ``tb/r2_xlane_bank/lane1/1`` and ``tb/r2_xlane_bank/small/1``
       (consecutive grants for a same-bank pair at the top level),
       ``unit/xlane/lane1``; ``unit/map/lane1`` lists every same-bank pair
   * - R3
     - A save whose tag commits before it reaches the log leaves a live entry
       that is never freed, and a slot can retire with writes still queued.
     - high
     - Commit clears queued save requests and drops late saves. A slot
       retires only when no write of its tag is left in the block.
     - retire on queued writes: ``unit/chain/small``; commit clearing save
       flags and dropping late saves: ``unit/wrbuf/small``,
       ``unit/undo/small``, ``tb/kill_at_commit/small/1``
   * - R4
     - A faulting load's old returns land in the reissued instruction's
       register.
     - high
     - Faults only after every group below i is closed, nothing of T after
       it, pending writes trimmed, and reissue only after the old writes
       drain.
     - ``tb/tag_reuse/small/1``, ``tb/tag_reuse/lane1/1``,
       ``tb/s4_indexed_fault/small/1``, ``tb/fault_lmul8/large/1``,
       ``tb/fault_lmul8/small/1``; ``tb/fault_lmul8/lane1/1`` is listed,
       because no vl lets the LMUL 8 FMA issue there while commits are held
   * - R5
     - Two partial returns of one group sit in the buffer and the closing
       part leaves first, so a reader misses the first part.
     - high
     - Returns of one (tag, group) leave in arrival order and all writes of
       a (tag, group) use one port.
     - ``tb/r5_partial_return/small/1``, ``unit/wrbuf/small``
   * - R6
     - vredsum.vs v1, v8, v2 at LMUL 8 is refused as misaligned, and scalar
       operands get an LMUL 8 body.
     - high
     - Element-0 flag per operand: EMUL 1, no alignment check, body group 0,
       only element 0 written.
     - ``tb/r6_element0/small/1``, ``unit/chain/small``
   * - R7
     - BANKS 16 with UNDO_DEPTH 8 gives half an entry per sub-log.
     - high
     - NSUB = min(BANKS, UNDO_DEPTH) sub-logs, banks sharing one take turns.
     - ``unit/undo/undo_narrow`` (BANKS 16, UNDO_DEPTH 8),
       ``tb/log_full/narrow/1``, ``tb/crowded_rollback/narrow/1``,
       ``tb/random_spec/narrow/1``
   * - R8
     - Head-and-tail sub-logs strand committed entries, and eight writers
       crowded in one bank need eight restores against a target of seven.
     - medium
     - Free-bitmap sub-logs, restore-pending marking in one step, rollback
       done early with reads of pending rows held, drain youngest first.
     - ``unit/undo/large`` measures the drain with eight restores in one
       sub-log; at the top level rollback done comes three cycles after the
       kill handshake in every run with a kill, and
       ``tb/crowded_rollback/small/1`` drains eight restores in seven
       cycles and ``tb/crowded_rollback/large/1`` in six. Issue resumes
       four cycles after the kill handshake, during the drain (U7).
   * - R9
     - A 16-lane, VLEN 8,192, four-bank point builds 64 x 64 banks from
       262,144 flops.
     - medium
     - The RAM wrapper uses a register-file macro where a stock shape fits
       (64 wide, 64 or 128 deep, or 128 stacked), and a pair of 32 x 46
       macros side by side for a 32 x 64 array, as in the large build.
     - ``unit/ram/ram32``, ``unit/ram/ram64``, ``unit/ram/ram256``,
       ``tb/random/wide/1``, ``tb/random/large/1``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A fault of a still-speculative tag makes its kept elements permanent,
       and a later kill of an older tag cannot restore them.
     - high
     - A fault is accepted only for the oldest uncommitted tag; any other is
       ERR_KILL.
     - ``tb/kill_errors/small/1``, ``unit/chain/small``
   * - S2
     - Two units share a write port. A younger write to v8 waits on WAW
       behind an older write to v8 that can only come through the same port,
       and the port hangs.
     - high
     - A write or load offer that is not taken may be withdrawn or replaced,
       and a shared port offers its oldest result first.
     - ``tb/waw_shared_port/small/1``
   * - S3
     - After a fault, a kept queued write saves the old word later under the
       tag, which is reused and then killed, and the kept elements are lost.
     - high
     - A fault clears the save requests of T's kept writes and releases its
       reservations, and T is reissued only when none of its entries is live.
     - ``unit/undo/small`` (a fault frees the tag's reservations and lower
       groups); ``tb/tag_reuse/small/1``
   * - S4
     - A non-speculative indexed load overwrites its own index register
       before a fault, and the restart reads wrong indices.
     - high
     - Every instruction that can fault or be killed is issued speculative,
       so its first writes are saved and a fault restores the elements at
       and above i. A kill or fault of a non-speculative tag is ERR_KILL.
       Only an instruction refused with ERR_UNDO is resent without the flag,
       and only then does its load unit hold back writes at or above an
       element that may still fault.
     - ``tb/s4_indexed_fault/small/1``, ``tb/s4_indexed_fault/lane1/1``
   * - S5
     - vmv.x.s with vl = 0 is complete at issue, retires before its read and
       loses WAR protection of v8.
     - high
     - An element-0 source always has group 0 to read and holds its slot and
       WAR until the read is granted.
     - ``tb/r6_element0/small/1``, ``unit/chain/small``
   * - S6
     - Eight killed writers of one row need eight restores in one sub-log
       against a limit of seven cycles.
     - medium
     - Only the oldest saved value of a word is written back, and the drain
       time is measured to the last restore write.
     - ``unit/undo/small`` (one word saved by several killed tags under a
       fault byte mask); ``tb/crowded_rollback/small/1`` and
       ``tb/crowded_rollback/large/1`` print the drain and pass

Third review
------------

The transfer buffer was changed so that a return held by a hazard no longer
holds back the others, and the load port keeps one entry per older open
instruction. The change was reviewed before its RTL by a reviewer who had no
part in it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - A return of tag 5 has its hazard flag set in cycle c - 1. Tag 4 is
       killed in cycle c, and the stale flag lets the return enter its bank
       queue in that cycle, after the rollback has taken its view of the
       queues. The killed load's data reaches v8 and its save is never
       restored. A return taken at the kill handshake is stored with a clear
       flag the same way.
     - high
     - No buffer entry leaves in a cycle that takes a kill or a fault, or
       while a rollback runs, and a return of a killed tag offered in the
       kill cycle is never stored. Every dropped or trimmed entry clears its
       flag.
     - No entry leaves while the kill is recorded or a rollback runs. The
       rollback checker of the testbench asserts that no write is accepted
       in that window: ``tb/same_group_twice/small/1``,
       ``tb/kill_at_commit/small/1``
   * - T2
     - With readiness taken from flops only, the load port would still show
       free entries in the first cycle of a reset and take a return that the
       reset then loses.
     - high
     - ``m_ld_tag_ready`` is gated by ``rst_n``.
     - ``tb/reset_traffic/small/1``
   * - T3
     - Open instructions that never use the load port still keep an entry
       each, so a load behind seven open compute instructions gets one
       return in three cycles.
     - low
     - First not taken, since the issue descriptor carried no flag for a
       load destination. Taken later with the load flag ``s_iss_ld`` at
       issue: only open loads keep entries, three for the oldest.
     - ``tb/chain_stream/large/1`` measures the stream,
       ``tb/buffer_drain/*`` the rule, ``tb/errors/*`` the refusal of a
       return without the flag, the transfer-buffer Murphi model
       (``make model``)
   * - T4
     - In the first cycle after reset every tag would show ready, and a
       return of a tag not in flight could be stored and leave later as a
       write of the next instance.
     - low
     - A tag's bit needs the tag in flight, and a return of a tag not in
       flight is refused with ERR_NOTAG.
     - ``tb/errors/small/1``

Fourth review
-------------

The contract between the scoreboard and the lanes for saves, commits, kills
and reservations was reviewed while its RTL was written, by a reviewer who had
no part in it. The reviewer read the specification, the design notes, the
undo log's RTL and the Murphi models, and ran three variants of the message
model. The fixes went into the contract before the RTL was finished.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - U1
     - The save is arbitrated in s - 1 and the head writes in s, but the
       log sampled the bank word one cycle after its grant, so it saved the
       word of another requester's read. With a second stage, a save in its
       read stage at the kill was dropped instead of marked.
     - high
     - The log has a read stage between grant and landing. A save killed in
       that stage lands restore-pending, and no save is granted to a tag
       being killed. A faulting tag's head that writes in the lanes' kill
       cycle writes the trimmed bytes.
     - ``unit/undo/*``, ``unit/wrbuf/*``, ``tb/same_group_twice/small/1``
   * - U2
     - An issue in the kill cycle took a tag younger than T that the kill
       did not free, and the issuer never committed it.
     - high
     - ``s_iss_ready`` is low while ``s_kill_valid`` is high.
     - ``unit/chain/*``
   * - U3
     - The faulting tag is in ``kill_set``, so the lanes would drop its kept
       writes below the fault.
     - medium
     - The faulting tag keeps its entries below the fault group, and the
       rule says so in the lane and log notes.
     - ``unit/wrbuf/*``, ``tb/s4_indexed_fault/small/1``
   * - U4
     - A trimmed entry left with no byte in some lanes would be dropped in
       those lanes only, and the queues would differ between lanes.
     - high
     - An entry of the fault group is never dropped, only trimmed. Entries
       of groups above it are dropped in every lane alike.
     - ``unit/wrbuf/*``
   * - U5
     - Reservations sent to the lanes from flops arrive after the next
       issue has checked the room, and three EMUL 8 instructions overbook a
       sub-log. Sent combinationally, the count sits on a long input path.
     - high
     - The exact counts reach the lanes a cycle after the handshake, and the
       ready subtracts the count on its way from the room.
     - ``unit/chain/*``, ``tb/undo_stall/small/1``
   * - U6
     - A save that wins a bank from a younger port read broke the chaining
       checker and was not in the grant rules.
     - medium
     - The specification ranks the save with the reads, and the checker
       takes lane 0's save wins.
     - ``tb/random/small/1``
   * - U7
     - Issue and the next kill wait for the whole restore drain, while the
       architecture resumes issue at rollback done. With eight restores in
       one sub-log, issue resumes 12 cycles after the kill.
     - medium
     - Issue resumes in the cycle after rollback done. Reads, cross-lane
       reads, writes and load returns of a tag issued during the drain are
       held until it ends, and pending entries no longer hold their tag.
       Issue now resumes 4 cycles after the kill, against 10 or 11 before.
       The change exposed a stall after a fault, where a kept load return
       waited for a flag that needed the freed slot, and that flag no longer
       tests the slot.
     - ``tb/crowded_rollback/<build>/1`` prints the drain and the issue
       resume, ``unit/chain/*`` models the hold, ``tb/random_spec/small/1``
   * - U8
     - A first write with every element disabled set the touched bit, and
       the next write of the group was not saved.
     - medium
     - The touched bit is set only by a write with a byte enabled in some
       lane.
     - ``unit/chain/*``
   * - U9
     - A fault of T in the cycle the next older tag commits was refused.
     - low
     - The commit counts.
     - ``unit/chain/*``, ``tb/kill_at_commit/small/1``
   * - U10
     - RES_BOUND was undefined for illegal codes, a refused issue could
       reserve, and the stall event used a different compare than the ready.
     - low
     - Illegal codes take the largest bound, only an issue without error
       reserves, and the event uses the ready's compare. The specification
       gives the two-cycle lag of freed entries.
     - ``unit/chain/*``
   * - U11
     - A fault index past the register group wrapped ``kill_group``, and an
       EEW 1 fault inside a byte lost kept bits.
     - low
     - A fault at or above vl, or not a multiple of 8 for an EEW 1
       destination, is ERR_KILL.
     - ``unit/chain/*``, ``tb/kill_errors/small/1``
   * - U12
     - A save is never urgent, so its wait has no bound, and the order of
       the save against the cross-lane port was not written.
     - low
     - The save's wait is bounded only by older and urgent reads, which we
       accept. The order is in the specification.
     - ``unit/rdarb/*`` (2 x NR with saves at full rate)
   * - U13
     - Small mismatches: the write hold and rollback done, the meaning of
       ``perf_drain``, which unit covers saves on their way in
       ``tag_busy``.
     - low
     - The texts were aligned.
     - not a test
   * - U14
     - The Murphi models took a kill in its handshake cycle and landed a save
       one cycle after its read slot.
     - low
     - The pipeline model now follows the connected timing.
     - ``make model``

Review of the timing revision
-----------------------------

The first synthesis of the connected design missed 384 MHz by 0.98 ns, on
the write acceptance path, the read and load ready paths and several paths
from the central units into the lanes. The plan was revised: port budgets
from the contract that requesters launch from flops, a port stage at each
write port, saves in their write's bank cycle, an oldest load that drains at
one return per cycle, gathers at one window per cycle, and registered kill
and commit fan-out. One reviewer who had no part in the revision broke it
from the requirements and the plan before its RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - A first write of tag 5 heads its bank queue with its save granted when
       tag 5 is killed. The registered kill reaches the lanes a cycle late,
       so the write lands and its save reaches the log as a live entry that
       the kill never marked. Killed data stays in the register, and the
       stray entry is later restored under the reissued tag. The same for a
       fault.
     - high
     - The kill takes effect from its own cycle. A write or save of a killed
       tag that reaches a queue, a bank or the log in the registered window
       is dropped or lands restore-pending, the killed tag's reservations
       stay until its saves in flight have landed, and rollback done keeps
       its fixed latency of three cycles.
     - ``tb/wrport_kill_sweep/small/1``, ``tb/wrport_kill_sweep/large/1``
       and ``tb/wrport_kill_sweep/narrow/1`` (kill and fault swept over the
       cycles of a first write's way), ``unit/undo/*`` (a save read in the
       kill cycle is dropped), the pipeline Murphi model (``make model``)
   * - V2
     - A gather at random indices: the far-window decode and the
       arbitration of NR + 2 requesters in one cycle come to about 18 gate
       levels, against the 990 ps that the port budgets leave.
     - high
     - A request stage at the cross-lane port with ready from flops. Its
       request takes its banks in the next cycle ahead of every other
       requester, so the response comes six cycles after the handshake.
       Far windows are taken only while the operand is fully written, near
       windows on the readiness flop, and no window while a read-port
       request is close enough to its bound that the window's grants could
       push it past (NR, NR - 1 or NR - 2 cycles by window kind).
     - ``tb/xlane_gather_rate/small/1``, ``tb/xlane_gather_rate/large/1``,
       ``tb/xlane_gather_rate/lane1/1`` (one window per cycle, asserted),
       ``tb/xlane_bound/elen32/1`` (2 x NR against a full-rate gather),
       ``unit/xlane/*``
   * - V3
     - One write port shared by a slow divider and a fast adder. The
       younger adder's writes fill the pool, held by WAW behind the
       divider's, and the refused divider write can never enter.
     - high
     - A refused write may be withdrawn or replaced, a third entry of the
       port stage is kept for the oldest tag with open destination groups,
       and the block shows that tag from a flop, so a shared port offers
       its write.
     - ``tb/wrport_kept_entry/*`` (the kept entry, on the same and on
       another port), ``tb/wrport_stream/*`` (one write per cycle per
       port), ``tb/waw_shared_port/*``, the stage checker
       ``dvr_wrport_chk``
   * - V4
     - With acceptance counted at the handshake, a younger writer's write on
       another port passes WAW and enters the bank before an older closing
       write still waiting in its stage, so the group ends with the older
       data, and a read granted after the handshake misses the older write.
     - high
     - Acceptance is entry into the bank queue for every port, shown at the
       ports by a pulse a cycle later. A write in a port stage is visible to
       no read and closes nothing, and the chaining rule counts from the
       pulse.
     - ``tb/wrport_closing_order/*``, ``tb/wrport_partial_order/*``, the
       chaining checker ``dvr_chaining_chk`` in every top-level run
   * - V5
     - A save for tag 4's first write to v0 g2 is granted a cycle ahead, and
       in that cycle the restore drain takes the bank's write. The write
       waits, its save lands, and when the write goes it saves again: two
       entries for one (tag, group), the second without a reservation.
     - high
     - A save pick reserves its bank's write for the next cycle, and the
       restore drain skips that bank in that cycle.
     - ``tb/v5_restore_save/small/1``, ``tb/v5_restore_save/large/1``,
       ``unit/undo/*`` (removing the skip fails it), the lane checker's one
       save per (tag, group) in every top-level run, and the saved-copy
       proof (``make formal``)

Review of the keep-rule trial
-----------------------------

The chained stream misses its grant target, and one cause traced to the
block was design review finding T3: open instructions that never use the
load port keep a transfer-buffer entry each, so the next load's tag is
refused while the buffer has free entries. A change was proposed: every open
instruction other than the oldest keeps an entry only once it has taken a
return. A reviewer who had no part in it broke it before its RTL. A prototype
gained 1.2 points at seed 1 and 1.6 at seed 2, and the change was not taken.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - K1
     - The oldest open instruction is an FMA, a load that has returned a
       group comes next and a younger load to the same register follows.
       Under the new rule the younger load takes five entries, all held by
       WAW and WAR, so the older load gets one entry in a two-cycle loop
       and returns at half rate, which caps the gain.
     - medium
     - Not taken. The gain was within about a point and a half and the
       target stays missed. A later trial must compare several seeds.
     - ``tb/chain_stream/large/1`` (figure and breakdown)
   * - K2
     - The interface text said "once it has returned a group", while the
       flag was set by any return, partial returns included, so a model
       written from the text would disagree with the block.
     - medium
     - Not taken with the change. A flag of this kind must be defined once
       in the specification, set by every return taken without error.
     - not a test
   * - K3
     - The flag was cleared only at issue, so after reset it was unknown,
       and an issue and a return of the same slot in one cycle had no
       priority.
     - medium
     - Not taken with the change. Such a flag must be reset, and the clear
       at issue must win.
     - not a test
   * - K4
     - The proposal's breakdown counted some stalls twice, and its estimate
       of two to five points disagreed with the prototype's measurement.
     - low
     - The design notes give the corrected breakdown and the measured
       figures.
     - not a test

The rule that replaced it keeps entries for the loads the issuer marks with
``s_iss_ld``. The flag is defined once in the specification, written at every
issue and reset, which answers K2 and K3. In the case of K1 the load that has
returned a group is the oldest open load and keeps three entries against the
younger one, so it returns at full rate.

Review of the load-store unit plan
----------------------------------

The load-store unit is the first companion block. Its plan was reviewed
before any design work by a reviewer who had no part in it, working from the
requirements, the plan and the interface specification. The fixes are in the
load-store unit specification. The Murphi model ``lsu_order`` (``make
model``) checks each fix and, with ``--counterexamples``, fails with the fix
turned back. No RTL of the pipes exists yet, so every test named below is
planned, with its stimulus in ``dv/tests/cases/lsu/``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - A unit-stride vse32 stream at LMUL 8, large build. The
       write-combining buffer kept a sent entry until its acknowledgement,
       so its eight entries bounded the writes in flight to about 19% of
       cycles against the 90% target (9% at the small build). A younger
       store's new entry for a beat already sent could also be written
       before the first and land first.
     - medium
     - A buffer entry frees when its write is sent, and the write's ID and
       beat stay in a table of NWR writes in flight until acknowledged.
       Loads check that table, and a second write of a beat waits for the
       first one's acknowledgement.
     - Murphi model ``lsu_order`` (checks fail with TABLE_CHECK or
       SECOND_WRITE_WAITS turned back). Planned: the directed cases
       ``write_in_flight`` and ``second_write``, and the store stream rate
       run of the LSU testbench.
   * - L2
     - vse32 at LMUL 8 from page + 4,032 with the next page unmapped,
       committed early as the oldest instruction. Its beat in the second
       page reached memory before the probe fault came back. Gating every
       page on its probe instead stalled 20 to 60 cycles per page.
     - high
     - Probes run ahead of the data, and an entry leaves for the buffer only
       when its store has committed, its page answered clean and every
       older entry has left. The model added a rule: the walk stops when
       any page of an entry already queued answers with a fault.
     - Murphi model ``lsu_order`` (PAGE_GATE and STOP_AT_ANY_FAULT turned
       back). Planned: the directed cases ``early_commit_page_fault`` and
       ``queued_beat_fault``.
   * - L3
     - An indexed load waits behind an older load while a younger indexed
       store takes the shared index requester. The store's read of v4 waits
       on RAW behind a writer of v4, which waits on WAR behind the indexed
       load's unread v4, and the load cannot get the requester. Deadlock.
       The same with the mask requester.
     - high
     - The index and mask requesters serve instructions in program order,
       and a requester reads an operand to its end even after its
       instruction stops.
     - Murphi model ``lsu_order``, indexed part (deadlock with INDEX_ORDER
       turned back). Planned: the directed case ``index_requester_order``.
   * - L4
     - A load waits in the load pipe behind an earlier load while a younger
       store to the same address queues its beats from the idle store pipe.
       The load matched the younger store's uncommitted entries and waited,
       and the store commits only after the load is done. Deadlock.
     - high
     - Store-queue entries carry their tag and a committed flag, and a load
       is checked only against entries of older stores, by age from the
       oldest uncommitted tag.
     - Murphi model ``lsu_order`` (deadlock with AGE_CHECK turned back, and
       a missed store with RANGE_CHECK turned back). Planned: the directed
       cases ``younger_store_entry`` and ``range_check``.
   * - L5
     - One lane, two banks, VLEN 128, undo depth 8: a 64-element strided
       store is committed early as the oldest. A younger vadd.vv at LMUL 8
       gets ERR_UNDO and is resent without the speculative flag. The store's
       probe then faults at element 20, and the vadd's writes cannot be
       undone.
     - high
     - Committed store pending is high from an early commit until the
       store's done report. The issuer treats the store as uncommitted
       meanwhile, committing nothing younger and issuing nothing without
       the flag, and reuses no tag before its done report.
     - Murphi model ``lsu_order`` (PENDING_RULE turned back). Planned: the
       directed case ``store_pending`` and the system test with the
       register file.

Review of the clock-closure revision
------------------------------------

The second timing revision registers the cross-lane written flag, picks
each bank's transfer-buffer nominee and each port stage's offer a cycle
ahead, marks killed queue entries from the registered kill, keeps
transfer-buffer entries for loads only (``s_iss_ld``), grants reads of one
word for different operands from one bank read, and adds segment operands.
One reviewer who had no part in it worked cases through the specification
and the design notes, without the RTL. Twenty-six cases held, among them the
R1 argument under the load-only keep rule, the 2 x NR bound with sharers and
the new cycle counts, rollback done at three cycles, and the segment
numbering, reservations and fault trim. The four findings:

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - Small build: a one-group producer of v8 closes its group, accepted in
       cycle c, and a gather reads v8 through the cross-lane port. The
       written flag now comes from the slot flops, so the far window is taken
       in c + 2 and granted in c + 3, one cycle past the chaining rule, and
       the chaining checker does not watch cross-lane grants.
     - high
     - Kept, because the flag from flops removes the -378.5 ps path. The
       specification states the added cycle for far windows, and the miss of
       the chaining rule for them is a listed known issue. A compare of one
       remaining open word against the acceptance flops, which would win the
       cycle back, is not built.
     - ``tb/xlane_hazards/<build>/1`` asserts the added cycle
   * - C2
     - A bank queue holds three writes. Port 0 offers a clear write of tag 1
       to it and the transfer buffer a clear return of tag 3. The port stage
       offers only while the queue held at most two writes, so tag 3 takes
       the last place although the specification put tag 1 first.
     - medium
     - The specification states the room rule of the port stages, and the
       age order among the writes offered in a cycle. No data changes.
     - ``tb/wrport_queue_room/<build>/1``
   * - C3
     - Each branch measured timing and the chained stream alone, and two
       paths of the transfer-buffer branch were fixed only on other
       branches.
     - medium
     - Every figure in the README comes from runs of the merged tree.
     - ``make synth SYNTH_KEEP=``, ``tb/chain_stream/large/1`` on the merge
   * - C4
     - ``s_xl_ready`` depends on the request through the operand lookup and
       the range and near compares, where the earlier fix asked for a ready
       from flops.
     - medium
     - Kept with a row in the design notes' table of paths that do not start
       at a flop, and its slack taken from the flat synthesis of the merge.
     - ``make synth SYNTH_KEEP=``, port paths of the cross-lane ready
