Design review
=============

The plan was reviewed twice before design work by reviewers who had no part
in it. Each finding below came with a concrete failing case. The plan and the
specification now carry the fix, and each row names the run that covers it
(run ids as printed by ``make test``). A row whose unit is not built yet names
the test that is planned and says so. Severity is high for wrong data, a
deadlock or a missed requirement, and medium for a missed target or a build
risk.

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
     - The last free buffer entry is kept for the oldest tag with open
       destination groups, the load port's ready depends on the offered tag,
       a tag vector shows which tags are taken, and the buffer offers its
       oldest tag's returns first.
     - ``tb/r1_transfer_buffer/large/1``
   * - R2
     - One lane, two banks: a slide window needs two groups of one bank in
       one cycle, which can never be granted together.
     - high
     - The cross-lane port keeps the upper group of its last window, and two
       new groups in one bank take consecutive grants.
     - not built yet; the map test lists every same-bank pair
       (``unit/map/lane1``)
   * - R3
     - A save whose tag commits before it reaches the log leaves a live entry
       that is never freed, and a slot can retire with writes still queued.
     - high
     - Commit clears queued save requests and drops late saves. A slot
       retires only when no write of its tag is left in the block.
     - retire on queued writes: ``unit/chain/small``; saves not built yet
   * - R4
     - A faulting load's old returns land in the reissued instruction's
       register.
     - high
     - Faults only after every group below i is closed, nothing of T after
       it, pending writes trimmed, and reissue only after the old writes
       drain.
     - not built yet (kill and fault)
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
     - not built yet (undo log)
   * - R8
     - Head-and-tail sub-logs strand committed entries, and eight writers
       crowded in one bank need eight restores against a target of seven.
     - medium
     - Free-bitmap sub-logs, restore-pending marking in one step, rollback
       done early with reads of pending rows held, drain youngest first.
     - not built yet (undo log)
   * - R9
     - A 16-lane, VLEN 8,192, four-bank point builds 64 x 64 banks from
       262,144 flops.
     - medium
     - The RAM wrapper uses a register-file macro where a stock shape fits
       (64 wide, 64 or 128 deep, or 128 stacked).
     - ``unit/ram/ram64``, ``unit/ram/ram256``, ``tb/random/wide/1``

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
     - specified; not built yet (kill and fault)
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
     - specified; not built yet (undo log)
   * - S4
     - A non-speculative indexed load overwrites its own index register
       before a fault, and the restart reads wrong indices.
     - high
     - A non-speculative instruction saves nothing, so its load unit must not
       write elements at or above an element that may still fault.
     - specified as a requester rule; the testbench's load unit keeps it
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
     - specified; not built yet (undo log)
