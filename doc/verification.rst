Verification plan
=================

The block is checked against one transaction-level reference model, written
in C from the specification by engineers who did not read the RTL. The
top-level testbench calls it over DPI, so every read response is compared
with the value that program order gives, byte for byte, and every refused
request with the error the model expects. The hardest units also have a
testbench of their own, and bound checkers carry the handshake, arbitration
and queue invariants into every simulation.

Every run starts the design from a random two-state value drawn from the
run's seed, with assertions on, on fixed seeds. The testbench itself starts
from X in the team's simulator, which runs ``make test``, and from random
values in Verilator (``make test SIM=verilator``). A test ends with a
``PASS`` line, and a failure, an assertion or the testbench's cycle watchdog
fails it.

Reference model
---------------

``dv/model/`` holds the architectural registers with a known mask per byte,
the in-flight instructions in program order with their write overlays, the
issue checks, the body ranges and byte-enable rules, and the kill and fault
rules. It flags a read of a group that an older writer has not closed, and a
write-port write that overtakes an older reader or writer. Its self-test
(``model/selftest``) checks these rules on hand-computed cases.

The model's merge, vstart and fault-only-first rules are compared with QEMU's
user-mode emulator with the V extension (``dv/isa/run.sh``), on the RVV
programs in ``dv/tests/cases/isa/`` at VLEN 256 and 128. Spike is not served
by the package registries here.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - unit
     - what is checked
     - configurations
   * - dvr_map
     - every (register, group): one-to-one, ranges, v0, v8, v16 and v24 in
       four banks, strides 1, 2, 4 and 8 never all in one bank, same-bank
       (G, G+1) pairs listed
     - all five, two map shapes, NREGS 4
   * - dvr_body
     - EMUL, alignment and body ranges of every vtype, EEW and element-0 case
       against an independent model
     - all five
   * - dvr_ram
     - random byte-enable traffic, a read of the row being written returns
       the old word
     - depth 16 (flops), 32, 64 and 256 (macros)
   * - dvr_rdarb
     - grants, priority, the 2 x NR bound, bypass merge, latency, drops, reset
       in mid-traffic, ports granted together on one word for different
       operands and kept apart for one operand
     - all five
   * - dvr_wrbuf
     - bank picks, queue order, bypass overlay, transfer buffer arrival order
       within a (tag, group), oldest-tag nominee per bank picked a cycle
       ahead and held while a kill comes in, a blocked return never holding
       a clear one, several leaves in one cycle, killed pushes, tag_busy,
       reset
     - all five
   * - dvr_chain
     - every issue error, body ranges, byte enables, RAW, WAR and WAW
       ordering, RAW readiness flops, same-word port pairs, transfer-buffer
       flags and load tag readiness, protocol errors, commit, retire and
       reset, against an SV model of the specification
     - all five
   * - dvr_undo
     - saves, reservations, commit release, kill and fault rollback with the
       fault byte mask, youngest-first drain with the oldest value left in
       the bank, one entry per (tag, group), rollback done and drain cycles,
       reset in mid-rollback and mid-drain, against behavioural banks and
       scoreboard, with the save granted a cycle before its bank read
     - large, small, lane1, elen32, and BANKS 16 with UNDO_DEPTH 8
   * - dvr_xlane
     - near windows at one per cycle, far windows, same-bank pairs, bytes
       past the register group, EEW 1 windows, errors, last and release,
       kills in mid-stream, the 2 x NR wait bound, against behavioural
       scoreboard hooks and lanes written with the unit
     - large, small, lane1, elen32
   * - dvr_top
     - bring-up: writes, chained reads, partial load returns, reset with a
       read in flight, first cycle after reset
     - all five

Top-level tests
---------------

The testbench (``dv/tb/``) drives behavioural ALU, FMA, mask, widening,
narrowing, reduction, load and store units with random latency and
backpressure, and a scalar-core model that issues speculatively and commits
in order. The load unit returns groups out of order 20 to 60 cycles after the
request, sometimes in two parts. Every register is written before it is
checked, and every register is read back and compared with the model at the
end of each test.

====================  ======================================================
test                  purpose
====================  ======================================================
random                chained random mix of every unit at all five
                      configurations, with conflict rate and chaining figures
chain_stream          vle32, vfmacc.vv, vse32 at LMUL 8 and SEW 32, with the
                      FMA read-port grant rate over 20,000 cycles after
                      warm-up, the reasons for every cycle not granted and
                      the load-port refusals; fails below 90% at the large
                      build
buffer_drain          a younger load's returns wait on WAR and fill the
                      transfer buffer as far as the tag readiness rule
                      allows, and the oldest open load's returns drain at
                      one per cycle
r1_transfer_buffer    design review R1: younger load returns fill the
                      transfer buffer while the oldest load's group is out
r5_partial_return     design review R5: a group returned in two parts
r6_element0           design review R6 and S5: element-0 operands, vl = 0
stride_conflict       register strides 1, 2, 4 and 8 read on every port
shared_read           two ports read one group in one cycle, for two
                      instructions or two operands of one, alone or behind
                      an older writer, and are granted together with one
                      word, on the writer's acceptance pulse when there is
                      one
waw_shared_port       design review S2: a younger write waits on WAW behind
                      an older write through the same port
errors                every issue error and protocol error built so far,
                      a load return of a destination issued without the
                      load flag among them
reset_traffic         reset with reads, writes and load returns in flight,
                      then an issue, a read, a write and a load return in
                      the first cycle after reset
undo_stall            issue held while the undo log lacks entries
s4_indexed_fault      design review S4: an indexed load overwriting its own
                      index register faults and restarts from vstart
fault_lmul8           a fault in an LMUL 8 load while two younger chained
                      instructions, one writing the other's v0 mask, have
                      partly written their destinations
same_group_twice      one speculative instruction writes a group twice and
                      is killed; the oldest saved value is restored
kill_at_commit        a kill in the cycle the oldest tag commits, of a
                      younger tag and of that tag
widening_vstart       a widening destination overlapping its source,
                      restarted from a nonzero vstart after a fault
log_full              speculative writers fill the undo log, and a
                      destination that can never fit gets ERR_UNDO
crowded_rollback      design review R8: eight single-group writers in one
                      bank, then a kill, with rollback and drain figures
rollback_bound        five single-group writers of one bank, and as many as
                      its sub-log holds, then a kill; fails when the last
                      restore write passes live entries / BANKS + 6
rollback_spread       whole registers spread over the banks, then a kill,
                      with the same check
tag_reuse             design review R3 and R4: tag reuse right after a kill
                      and right after a retire
rollback_reset        reset in mid-rollback and mid-drain, with an access in
                      the first cycle after
random_spec           random speculative traffic with kills and faults
kill_errors           kills and faults of non-speculative, committed and
                      unknown tags, and faults out of range
xlane_slide           cross-lane slides up and down by random offsets
xlane_gather          cross-lane gathers with random indices
xlane_reduction       cross-lane reads of aligned windows
r2_xlane_bank         design review R2: far windows whose two groups share
                      a bank, and the last window of v15 with v16 open
xlane_hazards         cross-lane reads chained behind a producer and held
                      against a younger writer
xlane_kill            a kill in mid-stream
xlane_errors          every cross-lane protocol error, and windows of an EEW
                      1 operand and of an operand at EMUL 1/8
xlane_small_group     windows of a register group smaller than one element
                      (SEW 64 at LMUL 1/8, vl 0), held until the last
                      request, and ERR_RANGE past the group
kill_read_refusal     reads with a wrong group or an undeclared operand in
                      their tag's kill cycle come back without an error
seg_fault_buffer      a fault of a two-field segment load whose returns wait
                      in the transfer buffer behind an older load
wrport_kept_entry     design review S2 and V3: a younger writer's WAW-held
                      writes fill a port's pool, and the older writer's
                      write replaces a refused offer and takes the kept
                      entry, or comes in on another port
wrport_partial_order  two partial writes of one group on one port, the
                      first held by WAR, keep their order
wrport_closing_order  design review V4: an older closing write waits in its
                      stage while a younger writer of the group waits on
                      another port
wrport_kill_sweep     design review V1: a kill and a fault 0 to 8 cycles
                      after the handshake of a first speculative write
wrport_stream         one write per cycle on every write port over a stream
                      without hazards
wrport_errors         every write error on every write port, one behind a
                      held write, and reads refused with ERR_ORDER and
                      ERR_RANGE
wrport_queue_room     writes to other banks accepted while a write to a
                      full bank queue waits in the same port stage
wrport_older_stream   a younger writer's write, clear of hazards, waits in
                      a port stage behind an older writer's stream of more
                      than 64 writes and is then accepted
====================  ======================================================

Every test that takes a rollback prints a ``PERF rollback`` line with the
longest rollback done and drain of the run, and for the rollback with the
least margin its last restore write (the last ``m_perf_drain`` cycle),
``s_kill_ready`` and the margin against live entries / BANKS + 6. Every test
fails when rollback done passes the bound. ``rollback_bound`` (restores
crowded into one bank) and ``rollback_spread`` (whole registers spread over
the banks) also fail when the last restore write passes it. The live entries
are the model's count in the kill cycle, taken before the model applies the
kill.
The undo and cross-lane runs that still fail are listed in
``dv/known_issues.txt`` with their reasons. The undo tests also check that no write is accepted between a kill and rollback
done. The narrow build (one lane, 16 banks, eight undo words) runs
``log_full``, ``crowded_rollback`` and ``random_spec`` with UNDO_DEPTH below
BANKS.

The undo tests hold the issue ready to the reservation rule. A speculative
issue with a destination, offered with the expected tag while its slot is
known to be free, must be taken, with ``m_perf_iss_undo_stall`` low, once
each sub-log has shown at least RES_BOUND of its EMUL as free entries for
two cycles in a row. We take the free entries from the model and leave out those
freed by commits the block need not show yet, because the specification
lets a release show as late as the third cycle after its commit handshake.
A rollback has no stated release latency, so the check pauses from the kill
until three cycles after the rollback and its drain have ended. The plusarg
``+room_lag=N`` moves both allowances to N cycles for diagnosis.

A read granted before a kill still returns its data, and the specification
gives no time at which the slot of the killed tag is free again. We therefore
treat that slot as busy until the cycle after the last such response, which
is one cycle more than a retired slot needs. ``random_spec`` prints the
number of cycles in which the check applied and fails when there were none.

Of the top-level builds, only wide has a fractional EMUL whose RES_BOUND
differs from RES_BOUND(1). There a register of eight groups puts two in each
of the four sub-logs, so RES_BOUND(1) is 2 while every fractional EMUL has a
bound of 1. A fractional destination at that build is the only case that
shows which bound the ready uses.

``fault_lmul8`` needs the FMA to issue behind the load and the compare while
commits are held. The three share the longest vl, in whole groups, that
leaves every sub-log RES_BOUND(8) free entries for the FMA. That is 56 of
64 groups at the large build and 12 of 16 at the small build. No vl fits at
the lane1 build, where RES_BOUND(8) is the whole sub-log. The fault comes
after half of the load's groups, or after group 7 where that is later,
because the compare closes group 0 of v0 only once groups 0 to 7 of v8 are
closed.

Write port stages
~~~~~~~~~~~~~~~~~

The write agents keep their own copy of each port stage: a write enters it at
its handshake and leaves when ``m_wr_accept`` names its tag and group, when an
error report names its tag, or when a kill of its tag is taken. An acceptance
pulse names the first write of its (tag, group) in the copy. The write goes
to the model at the falling edge of the pulse cycle, ahead of the reads,
cross-lane requests, kill and commit sampled at the end of that cycle, with
WAW and WAR checked against every pulse of the cycle before any of them
closes a group. A group counts as closed from the cycle before the
pulse, so a dependent read is eligible in the pulse cycle. A pulse that names
no write in the copy, or a write the model refuses, fails the test, as does a
pulse for a write that entered its queue between a kill and rollback done.
``m_ld_accept`` is held to the same window.

A write error must name the first write of its tag that the model would
refuse at that point, with the model's code, on the port's own error source.
The stage can first see the error in the cycle after the handshake, or in
the cycle of the acceptance pulse of an earlier write of the same (tag,
group). We require the report from the cycle after that up to four cycles
after it, not counting rollback and drain cycles, and never earlier than two
cycles after the handshake. A write of a killed tag leaves the copy in the
kill cycle and must be neither accepted nor reported.

``s_wr_ready`` is checked against the entries the copy holds, counting a
refused write as held in the cycle of its report. With fewer than three held,
or fewer than four and the offer's tag on ``m_wr_oldest_tag``, it must be
high. With four held it must be low, and with three held it must be low for
another tag when no held write has the oldest tag, no held write can be
refused and the oldest tag has not changed for two cycles. ``m_wr_oldest_tag``
must never name an instruction younger than one whose destination has been
open for the last four cycles, and must name one that was open within the
last five. A load may hold its group open in the transfer buffer after its
closing return, so a load always counts as possibly open. The check pauses
for six cycles after a kill or a reset.

A shared write port offers a result of the tag that ``m_wr_oldest_tag``
names whenever it holds one, and otherwise the oldest instruction's first
result. In ``wrport_kept_entry`` one port reverses that order: it offers
its youngest result and replaces an offer only after it was refused. A write
left in a port stage at a reset makes the bytes it enables unknown in the
model.

The tests of the stages run manual instructions whose writes the test
places on chosen ports. ``wrport_kill_sweep`` cannot see the stage a write
is in, so it moves the kill from the cycle of the write's handshake to eight
cycles after it, and fails unless both a kill that meets the write in its
port stage and one that comes after its acceptance pulse occur, for the kill
and for the fault. ``wrport_stream`` writes group J of v0, v8, v16 and v24 at
LMUL 8 from ports 0 to 3 in step. These groups lie in distinct banks at every
build it runs, which the test checks first, and the writers are not
speculative, so no save takes a bank. Each port must take a write and pulse
``m_wr_accept`` in every cycle from its first to its last, and the first
pulse must come three cycles after the first handshake or later.

``wrport_queue_room`` fills one bank queue by the read priority of the
specification. An older reader's cross-lane windows alternate between two
groups of v8 in bank b, so the port reads bank b in every cycle, and a
cross-lane read wins its bank ahead of the undo log's save. A speculative
writer W, held uncommitted, then makes five writes of v16 to bank b on port
p (at small a partial write comes first, because v16 has only four groups
there). W's first write to bank b needs a save that is never granted, so at
most four of the five fit in the queue and one must wait in the stage. Twelve writes of W to other banks
follow on the same port, and each must be accepted before the windows end,
while a bank-b write is still in the stage. The test fails when no bank-b
write waited, since the queue then never filled. It runs a round per port
and bank at small, large and lane1.

``wrport_older_stream`` holds a younger write in a port stage behind an
older writer's stream. O writes v0 and Y writes v16, both at SEW 8 and
LMUL 8 and not speculative, with a load L of v8 issued after O and a load of
v24 after Y. The four are issued every second cycle and each commits in the
cycle after its issue. Port p takes Y's closing write of one group and then
96 writes of O, one per cycle, and the other writes of O and Y go on random
ports. The builds with 16 groups per register group write each of O's
groups several times on port p, since the specification allows a group to
be written more than once. As Y's write enters the stage, L returns eight
partial writes to its bank. L is older than Y, so it wins that bank until
O's first write on port p is ready, and from then on the stage offers O's
writes first. The test fails unless Y's write waits through more than 64 of
O's acceptances on port p, and it checks that every write is accepted once
with its tag and group and that the stream ends within the test's wait
limit. The loads then close their groups and every register is read back
against the model. It runs a round per write port at small, large, lane1,
wide and elen32.

A refused read of ERR_NOTAG or ERR_OPERAND must be granted in its first
cycle. One of ERR_RANGE or ERR_ORDER waits as a read of its operand's next
group would, so the read agents time it on that group's RAW readiness and
fail a grant while that group is still held. In every ``buffer_drain`` round
the older load is the oldest open load, since the reader keeps no entry, so
its tag must be high in every cycle from its first return to its last, and
where all its returns are offered at once they must be taken in consecutive
cycles.

Cross-lane tests
~~~~~~~~~~~~~~~~

The cross-lane agent offers one request at a time and holds it until its
ready. The model is asked at the handshake, and the response must come
exactly six cycles later. A window is compared byte for byte with the model,
bytes past the register group included, which must read as zero. A refused
request must be taken at once, while no read port has been refused for NR
cycles, and answered with its code and zero data. A response in any other
cycle fails the test.

The register group of an operand at fractional EMUL ends EMUL x VLEN / 8
bytes into its register, as the specification states. Its windows therefore
read zeros past that byte, and an index past it is refused with ERR_RANGE.

The timed tests check the ready of every window, counted from the first
cycle of the offer. They run with no other traffic, and each stream starts
only after the queued writes of the previous round have drained. A window
offered while a read port has been refused for NR - 2 cycles or more is not
timed, because the specification lets a read port close to its bound hold
it.

==========================================  ============================
window                                      ready in cycle
==========================================  ============================
any window of a written operand             1
a window right after a far window whose     2
two groups lie in one bank
refused request                             1
==========================================  ============================

- The held group is the upper group of the last window, or its only group.
  A window needs its upper group only when it starts inside a group and that
  group is not the last of the register group.
- Requests offered across a kill are not timed, because restores can hold
  the banks.
- RAW is checked on both groups of every window. The hazard test writes the
  producer's groups in ascending and descending order and fails a window
  taken in or before the cycle its later closing write is accepted. The
  model also flags any window taken before an older writer closed its groups.
- A younger write to the operand must not be accepted before the cycle of
  the ready of the request with last. A write accepted in that cycle passes,
  and the window then has to show the value before it.
- Responses of windows taken before a kill of their tag must come, but their
  data is not compared. A request taken in the kill cycle may be answered or
  not.
- The kill test fails when the stream ended before the kill, when a window of
  the killed tag is taken after it, or when the next writer of the register
  is not accepted.

Every cross-lane test fails when no window was taken, when no byte was
compared or when a taken request got no response. The slide test also fails
when it timed no near or no far window, the gather test when it timed no far
window and the reduction test when it timed no near window.

Every cross-lane run of ``dv/tb/tests.txt`` passes (``make test``): slide,
gather and reduction at the small and large builds, ``r2_xlane_bank`` at the
small and one-lane builds, and the hazard, kill and error tests at the small
build.

Rate tests
~~~~~~~~~~

The rate tests measure, at the ports, the rates that the requirements and
the architecture give.

- ``xlane_gather_rate`` writes an operand and then gathers from it at random
  indices with no other traffic. In every cycle with a request,
  ``s_xl_ready`` must be high, except in the cycle after a far window whose
  two groups lie in one bank, where it must be low. The test prints the
  windows taken and the cycles from the first request to the last take.
- ``xlane_bound`` runs at the ELEN 32 build in rounds of one gather and
  seven readers. Every window of the gather names one bank, and the readers
  read only groups of that bank, through all three read ports. The reads of
  a round go out in one cycle while the gather runs at full rate, so all
  ports begin to wait together. A read must be granted in one of its first
  2 x NR eligible cycles, and ``s_xl_ready`` must be low exactly while a
  read has waited as long as the specification's wait limit for the
  offered window. The test prints the longest wait and fails when no read
  waited NR cycles.
- ``save_rate`` issues as many speculative writers as the undo sub-log of
  one bank takes and closes their groups in other banks. It then offers a
  first write of every group in that bank, followed by the closing writes
  of the same groups. The acceptance pulses of the bank must come in
  consecutive cycles from the first to the last. The closing writes arrive
  while first writes are still queued, so a queue that writes first writes
  at half rate fills and shows a gap.
- ``v5_restore_save`` covers design review V5. The older half of such
  writers streams first writes into the bank while the younger half, whose
  words in the bank are saved, is killed. The kill comes one cycle later in
  each round, so the restore drain meets the stream at every offset. After
  the drain, speculative writers are issued up to the free entries that the
  model counts in the bank's sub-log, and all of them must issue within 200
  cycles, which a second entry for one (tag, group) would prevent. The
  register file is compared with the model after the older writers are
  committed or killed.

The undo log checker, which asserts one entry per (tag, group), is bound in
every top-level run as well as in the unit testbench of ``dvr_undo``.

Segment operands
~~~~~~~~~~~~~~~~

The model takes the field count of an issue as ``s_iss_nf`` carries it. A
segment destination or vs3 keeps the ordinary body range per field, numbers
its groups J = f x GPF + g, and closes the groups between the fields'
bodies at issue, so a write there is ERR_CLOSED and one outside the span
ERR_RANGE. A segment vs3 is read g outer and f inner. The model flags a
write-port write that is accepted while an older segment vs3 still holds
its group by the whole-operand WAR rule, and a read of any field group that
an older writer has not closed. Reservations count the body groups of every
field, and a fault keeps the elements below i in every field. The
self-test covers the numbering, the closed gaps, the read order and its
refusals, RAW and WAR on every field, the fault rule, the reservation counts
and every issue refusal, each on a hand-computed case of the small build.

In the testbench an instruction carries its field count, which is driven
on ``s_iss_nf``. The read sequencers issue a segment vs3 segment-first, the
load unit returns the groups of every field out of order and sometimes in
two parts, and a fault is raised at the first element of the lowest group
still open in any field. A speculative segment destination is held to
RES_SPAN(nf x max(1, EMUL)) by the issue-ready check of the undo tests.
The ordering properties of ``dv/checkers/dvr_formal_props.sv``, which run in
every simulation, follow the fields as well. A watched word counts as
written when it lies in the body of any field, and a watched segment vs3 is
held to the segment-first order and the whole-operand WAR interval.

=================  ==========================================================
test               purpose
=================  ==========================================================
seg_fields         segment loads of nf 2, 3 and 8 at EMUL 1 over whole,
                   partial and empty bodies, each followed by a segment
                   store of the same registers and an ordinary reader of
                   every field, all chained on the load
seg_emul4          the same at nf 2 and EMUL 4, then at nf 3 and 4 and EMUL 2
seg_fraction       the same at EMUL 1/2, 1/4 and 1/8 with nf 2 to 8, where
                   most groups of every field lie outside the body
seg_fault          a segment load at EEW 32 faults inside or at the start of
                   a group while a younger reader of field 1 chains on it,
                   after field 1 has also returned the group above the
                   fault, and restarts from vstart = i
seg_kill           a kill in mid-segment, with field 1 empty and fields 0
                   and 2 returned, of the load and of a segment store that
                   has read part of a segment
seg_war            a younger write to a group of field 1 that a segment store
                   has read waits until the store has read to its end, and
                   one below the store's next group goes
seg_errors         every issue refusal of a segment operand, and the
                   ERR_CLOSED, ERR_RANGE and ERR_ORDER cases of writes, load
                   returns and segment-first reads
random_seg         the random mix with a quarter of its loads and stores
                   drawn as segment operands
random_spec_seg    the same with random kills and faults
=================  ==========================================================

A tenth of the loads and stores of the random mix are drawn as segment
operands (``seg_pct``, or ``+seg_pct=N``), with nf from 2 up to what fits in
eight registers and a base that keeps the last field below v32. The ISA
comparison runs segment loads
and stores at nf 2, 3, 4 and 8, at EMUL 1/4 to 4, masked and from a nonzero
vstart, and fault-only-first segment loads that run into an unmapped page.
A segment store is checked by the memory it leaves, which the replay builds
from vs3 as the model returns it in segment order.

With the segment RTL merged, every segment run of ``dv/tb/tests.txt`` passes
in ``make test`` at seed 1, and so do the random, random_spec and
reset_traffic runs with segments in the mix. ``random_seg`` issued 304, 107,
326 and 191 segment loads and stores without error at the small, large,
lane1 and ELEN 32 builds. ``make isa`` passes its 30 segment runs (15 cases
at VLEN 256 and 128) and catches a changed byte of a store's memory. With the
watched operand of the ordering properties forced to vs3 in a scratch copy,
the segment tests passed, and a field pointer that never advanced fired
``a_read_order``. In Verilator, ``python3 dv/coverage/run.py`` over the eight
segment runs of the small build hit all 25 segment bins, on the RTL before
the issue ready's last change. The whole ``make coverage`` was not rerun.

Checkers
--------

=================  =========================================================
checker            assertions
=================  =========================================================
dvr_top_chk        requests held until ready (environment), quiet during
                   reset, read data exactly three cycles after grant, all
                   lanes take the same decisions, a segment issue that
                   declares vd and vs3 or a cross-lane vs3 refused
dvr_chain_chk      tags in order, head and window, retire only when
                   committed, closed bits never clear, grant and accept only
                   for eligible requests, oldest open load progresses, load
                   tag readiness rule, buffer flags one cycle behind and a
                   return leaves only with its flag set
dvr_rdarb_chk      one winner per bank, priority order, 2 x NR bound,
                   response latency, every port marked as reading the
                   winner's word granted with it and given the same data,
                   port pair and bank request flags that agree with the
                   ports' banks and ages
dvr_wrbuf_chk      queue bounds, one accept per bank, arrival order within a
                   (tag, group), the oldest-tag nominee of each bank among
                   the entries eligible the cycle before, a flag only on an
                   entry held or pushed the cycle before, no leave while a
                   kill comes in, a return eligible the cycle before never
                   held while its bank queue has room, the oldest tag's
                   bounded wait, a write port refused with room in its
                   queue lost the bank to an older write, a lower port or an
                   older return, tag_busy
dvr_wrport_chk     every write taken leaves once, accepted, refused or
                   killed, as the earliest held of its tag and group, the
                   kept entry only for the oldest open tag, no offer under a
                   hold or to a queue without a spare entry, the acceptance
                   pulse, and no more than 64 cycles in which an entry is
                   the write the stage must offer next but is not on offer
dvr_chaining_chk   RAW eligibility recomputed from the slot state, so a read
                   is eligible in the cycle after its producer's closing
                   write is accepted, and an eligible read that is not
                   granted lost its bank to an older, urgent or lower-port
                   request, and a read of a word that a granted read of
                   another operand takes is granted too
dvr_lane_chk       bank rows in range, grants and accepts only on request,
                   one row per bank among the granted reads
dvr_ram_chk        no unknown address or enable, addresses in range
dvr_undo_chk       free bitmap and counts agree, one entry per (tag, group),
                   no save lost, drain youngest first in each sub-log,
                   the rank of each pending entry against the last kill,
                   rollback done within its bound (bound in the unit test)
=================  =========================================================

Other checks
------------

- ``make mutants`` runs the mutant table (see Mutants below) and prints
  how many rows were killed, proved equivalent and waived.
- ``make model`` runs the Murphi models of the speculation and rollback rules,
  of the transfer buffer and of the load-store unit's ordering
  (``dv/murphi/``). Each model says at its top
  what it leaves out. The pipeline model runs in two parts, three tags with
  one undo entry per sub-log and two tags with two, and a third run shows
  that its read checks reach a row that a drain has restored.
  ``MURPHI_THREADS`` sets the checker's threads.
- ``make formal`` runs the SymbiYosys proof that each speculatively
  overwritten group holds exactly one saved entry, and is part of ``make
  ci``. ``make formal-order`` runs the ordering proof outside CI (see Formal
  proofs below).
- ``make coverage`` measures line, branch and functional coverage in
  Verilator (see Coverage below). ``make ci`` runs it after the mutants.

Coverage
--------

The team's simulator counts no line or branch coverage, so ``make coverage``
builds the top-level testbench in Verilator with ``--coverage-line`` and
``--coverage-user``, once for each of the six parameter sets, and runs the
listed tests of each build with a data file of its own. It merges the files
with ``verilator_coverage``, reports each RTL file against the target and
lists every bin of the test plan's cover points. The script,
``dv/coverage/run.py``, takes its tests, parameter sets and Verilator command
from ``dv/run_tests.py`` and its run list from ``dv/coverage/runs.txt``.

Runs that count
~~~~~~~~~~~~~~~

The runs that count are listed in ``dv/coverage/runs.txt``: every run of
``dv/tb/tests.txt`` that can write data, less the long runs at large and
wide, 72 runs in all. Each of large, small, lane1, wide, elen32 and narrow
contributes through its own top-level runs (15, 29, 12, 3, 10 and 3). Four
runs are left out because each stops before its end, and a run that stops
writes no data:

- ``chain_stream`` at large fails on its grant-rate figure, and the small
  build runs the same stream,
- ``log_full`` at small and elen32 stops before its ERR_UNDO case, which the
  narrow build reaches,
- ``fault_lmul8`` at lane1 stops before its fault, which the small and large
  builds take.

A run at large or wide takes several times as long as the same run at
small, and these two builds are also the slowest to compile. At large and
wide we therefore leave out ``random``, ``random_spec``, ``buffer_drain``,
``reset_traffic`` and ``r5_partial_return`` (and ``chain_stream`` at large),
and at every build the second and third seeds of ``random``. In the first
full run, which took the whole test list, these 14 runs hit no line, branch,
cover property or bin that the others missed, and they made up about two
thirds of the run time.

No unit run counts. Every unit now runs inside the top level at all six
builds, the top-level runs alone reach 99% of the lines and of the branches,
and the unit tests would need 49 builds of their own. They
stay in ``make test``. A run that the list takes must pass and write its
data, a run listed in ``dv/known_issues.txt`` included.

Builds
~~~~~~

The six builds take most of the time. A top-level build compiles 47 MB
(small) to 154 MB (wide) of C++, and the coroutine of the testbench's main
initial block is one file of 15 to 23 MB of it, which GCC compiles on one
thread. The C++ is compiled at -O0 (``OPT_FAST=-O0``), as for ``make test``.
Two small builds started together on the loaded machine took 713 s at -O0,
while the one at -O1 had not finished its main file after 1,157 s and was
stopped. A run of the list takes seconds to a few minutes, so a faster
simulation would not pay for the slower builds. The script runs two builds
at once with four C++ jobs each, in which one compiler took up to 3.2 GB, and
up to four runs beside them. The wide and large builds start first, then
small and narrow, whose runs are the longest of the rest.

The run copies ``rtl/`` and ``dv/`` into ``$BUILD/coverage/tree`` when it
starts and builds only from the copy, because a full run outlasts commits to
the shared tree. The report goes to ``$BUILD/coverage/report.txt`` and the
annotated sources to ``$BUILD/coverage/annotated/``. Run ids given as
arguments take a subset of the list, whose figures are then partial, and
``--report-only`` merges the data files of an earlier run again.

Points
~~~~~~

- A line point is a statement block of an always block or function, or one
  case item. A branch point is one arm of an ``if`` or of a ``?:`` in
  procedural code.
- A point is covered when any instance in any run reaches it. Points with the
  same file, line, column and kind are one point over every instance and
  build.
- Only ``rtl/`` is counted. Verilator counts no point for a continuous
  assignment, so ``dvr_top.v``, ``dvr_lane.v`` and ``dvr_bank.v``, which hold
  only instances and continuous assignments, have no figure.
- The cover properties of ``dv/checkers/dvr_formal_props.sv``
  (``c_read_after_writer``, ``c_write_banked``, ``c_load_left`` and
  ``c_read_waited``) must each be hit.
- Every bin of the cover points below must be hit.

The target fails when lines or branches are under 90% of the RTL in total,
when a cover property or a bin is never hit, when a build or a listed run
fails, or when a listed run writes no data file. Points and bins are left
out only through ``dv/coverage/exclusions.txt``, a line range of a file or a
bin per line, each with its reason, and the report lists every one.

Cover points
~~~~~~~~~~~~

The cover points are covergroups of ``dv/tb/dvr_cov.sv``, which the
testbench file list binds into ``dvr_top``. They sample the ports and the
signals that the bound checkers read, in lane 0, since the top checker holds
the lanes equal. Verilator's ``get_coverage()`` returns 0, so the script
reads the hits of each bin from the merged data file. A bin is named
covergroup, coverpoint and bin, as in ``cg_read.cp_bypass.several``.

=================  ==========================================================
covergroup         bins
=================  ==========================================================
cg_vtype           every SEW and LMUL pair with SEW <= LMUL x 64 issued
                   without error (22 bins), a source at EEW 1 or the mask, an
                   element-0 source, a destination at EEW 1, an element-0
                   destination, a widening destination (EEW 2 x SEW) and a
                   narrowing one (EEW SEW from a 2 x SEW source)
cg_issue_error     every issue error code, ERR_VILL to ERR_UNDO
cg_read            an eligible read that loses its bank to another port, to
                   the cross-lane port and to a save, a grant after NR cycles
                   of waiting, a bank read that merges one and several
                   queued writes of its row, a read held while its row has a
                   restore pending
cg_write           a full transfer buffer, a load return refused by the
                   buffer's keep rule with free entries left, a return
                   without ``s_ld_last``, a write offered to a full bank
                   queue
cg_kill            a kill and a fault, a kill in a cycle with a commit, a
                   kill of the oldest uncommitted tag and of the youngest,
                   faults at element 0, inside a group, at a group boundary
                   and at the last body element, and a kill and a fault taken
                   with a save requested, granted, reading its bank and
                   landing
cg_rollback        rollbacks with 0, 1 and several restores in one sub-log
                   between the kill and the end of the drain
cg_undo_stall      an issue held by a full undo log
cg_xlane           a near and a far window, a far window with both groups in
                   one bank, a window with bytes past the register group, an
                   EEW 1 window, a window at fractional EMUL, a kill while a
                   stream is open
cg_reset           a reset with a request offered at the issue, read, write,
                   load, cross-lane and kill ports
cg_wrport          a port stage entry held by WAW and by WAR, an offer
                   refused with both pool entries full, the kept entry filled
cg_segment         segment issues without error at nf 2, 3, 4 to 7 and 8,
                   each as a load and as a store, at fractional EMUL and at
                   EMUL 1, 2 and 4
cg_segment_error   segment issues refused with ERR_EMUL, ERR_ALIGN and
                   ERR_OPERAND
cg_segment_flow    a read of a segment vs3 and a load return of a segment
                   destination, each in a field above 0
cg_segment_kill    a kill and a fault of a segment tag
=================  ==========================================================

- ERR_UNDO is reached only at the narrow build, by ``log_full``.
- ``cg_wrport`` is bound into the write port stage, ``dvr_wrport``. Its bins
  are counted only where the stage is part of the build. It puts a hold
  down to WAW when an older instruction has the entry's word of its
  destination open and to WAR when an older operand has the word still to
  read, comparing words from each base register.
- A full bank queue is seen at the queues, so the bin counts any write
  offered to one.
- ``cov_xlane_reset`` resets the block while a cross-lane request waits on
  RAW, which no other test does. ``cov_xlane_ports`` runs a cross-lane stream
  beside port reads of the same banks and is the only test in which a read
  loses its bank to the cross-lane port. It stops on ``a_rd_lost_bank`` of
  the chaining checker, which does not count a bank taken by a cross-lane
  grant, so it is not in the test list and that bin is waived until the
  checker is corrected.

Results
~~~~~~~

These figures come from one ``make coverage`` of the released RTL, on a
machine shared with layout and synthesis runs. It took 26 minutes for the
101 top-level runs of ``dv/coverage/runs.txt`` at the six builds.

===============  =====================  =====================
file             lines                  branches
===============  =====================  =====================
dvr_bank.v       no point               no point
dvr_body.v       12 of 12 (100.0%)      5 of 6 (83.3%)
dvr_byteen.v     12 of 12 (100.0%)      no point
dvr_chain.v      44 of 44 (100.0%)      40 of 40 (100.0%)
dvr_hazard.v     2 of 2 (100.0%)        no point
dvr_lane.v       1 of 1 (100.0%)        2 of 2 (100.0%)
dvr_map.v        3 of 3 (100.0%)        no point
dvr_ram.v        3 of 3 (100.0%)        4 of 4 (100.0%)
dvr_rdarb.v      36 of 37 (97.3%)       28 of 28 (100.0%)
dvr_ready.v      6 of 6 (100.0%)        no point
dvr_slots.v      27 of 27 (100.0%)      25 of 26 (96.2%)
dvr_spec.v       17 of 19 (89.5%)       29 of 30 (96.7%)
dvr_tbflag.v     1 of 1 (100.0%)        4 of 4 (100.0%)
dvr_top.v        1 of 1 (100.0%)        4 of 4 (100.0%)
dvr_undo.v       52 of 52 (100.0%)      54 of 54 (100.0%)
dvr_wrbuf.v      55 of 55 (100.0%)      56 of 56 (100.0%)
dvr_wrport.v     27 of 27 (100.0%)      11 of 12 (91.7%)
dvr_xlane.v      45 of 45 (100.0%)      55 of 56 (98.2%)
total            344 of 347 (99.1%)     317 of 322 (98.4%)
===============  =====================  =====================

``dvr_bank.v`` has no point and ``dvr_top.v`` and ``dvr_lane.v`` few,
because they hold mostly instances and continuous assignments, for which
Verilator counts none. The one line exclusion covers ``map_bank`` and
``res_bound`` in ``dvr_spec.v``, which only set the RES_EMUL localparams and
so never run in simulation. Most points missed are saturating arms for
values that no legal request reaches, such as the arbiter's wait counter at
its ceiling and EMUL past 8 or below 1/8 in ``dvr_spec.v``.

In ``make coverage`` on the tree of these notes the six cover properties and
113 of the 114 bins were hit. The bin of a write offer refused at a full
queue is excluded, because the room rule of the port stages removed that
case. The bin of a read held by a restore-pending row is hit by
``rollback_spread``, whose reader is issued right behind rollback done. A
read that merges two or more queued writes to its row was hit before saves
moved into their write's bank cycle. A queue now holds two writes to one row
only behind a save that lost its bank, and no random run reaches that.

The directed test ``cov_merge`` reaches the bin another way. It kills a
crowd of speculative writers of one bank, so that the restores of that bank
go ahead of its queued writes, and offers the parts of an older,
non-speculative writer of a word in the same bank in the kill cycle. They
enter the queue after rollback done, behind the restores, and a reader of
the word issued before the kill is granted while they wait. Its read
responses and the register state are checked against the model. In
Verilator, ``python3 dv/coverage/run.py tb/cov_merge/small/1`` counted the
bin in 4 cycles, one in each of the test's rounds, so the exclusion was
dropped and the run is named in ``dv/coverage/runs.txt``. The whole
``make coverage`` was not rerun.

An earlier run of the whole test list, before the long runs at large and
wide were left out, took 33.4 minutes with the machine loaded, and its
builds took 6 to 11 minutes each, two at a time with four C++ jobs each.

After that run was stopped, the small build was built again and its runs
were taken by hand from the binary, ``cov_xlane_reset`` included, which
passed. With the first run's data of the other five builds, 84 of the 85
bins were hit, all but the waived one, at the same line and branch figures.

We also built the small build of a tree with the write port stage merged in
and took its runs by hand. All four ``cg_wrport`` bins were hit (WAW hold,
WAR hold, refusal with the pool full, kept entry filled), and the bins that
only other builds reach were missed, as at the small build alone.
``random_spec`` failed in that tree on the oldest-tag check of the stage.

We do not count:

- toggle, expression and state coverage,
- code in a generate branch that no build elaborates, which yields no point
  and so is neither counted nor reported,
- the testbenches, checkers and model, the ISA programs, the Murphi models
  and the formal tasks.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds one-line RTL faults, each
as its file, line, old text, new text and the test that should catch it.
``make mutants`` applies every row to a copy of ``rtl/`` and runs its test in
the team's simulator. A row is killed when its test fails on the copy and
passes on the unchanged RTL. A row that survives and whose status begins
with ``proved:`` then runs the eqy proof ``dv/mutants/proofs/<id>.eqy`` of the
copy against the unchanged RTL, at every build that the proof's first line
names, and counts only when eqy proves every partition at every build. A
row whose status begins with ``waived:`` may survive, with at most two such
rows in the table. Any other survivor, a proof that fails or does not
finish, and a row whose line cannot be found fail the run. The runner takes
a row's recorded line, or else the only other line of its file with the
same text, and refuses a row whose text it finds twice away from the
recorded line.

The rows came from five draws, and the new text of every drawn row is the
fault that ``dv/mutants/draw.py`` gives its line from
``dv/mutants/operators.txt``: thirty across the units (m01 to m30), five on the new and changed units
(m31 to m35), four on the top, the cross-lane port and by class (m36 to
m39), four on the write port stage, the lane and by class (m40 to m43), and
sixteen on the lines new since the release (m44 to m59). The table now has
50 rows.

- Left with their lines: m30 (a transfer buffer line), m29 (the cross-lane
  tie-off), m20, m21, m22 and m24 (read arbiter compares removed by the
  port-pair flags) and m52, m53 and m54 (drawn again on those compares,
  removed with them).
- Came back: the sixteen-row draw had been taken out whole after one run,
  since two of its rows were equivalent and the two waivers were taken.
  That is no ground for a row to leave, so its thirteen rows whose lines
  remain (m44 to m51 and m55 to m59) are back with their drawn text. Six
  rows had left while the line they last held was still in the design
  (m19, m23, m35, m36, m38 and m42), and are back with that text.
- Rewritten by hand when their drawn line left the design: m12, m13 and m14
  moved from tie-offs in ``dvr_chain`` to the issue ready, rollback done
  and undo stall of ``dvr_spec``, m19 and m23 moved from the read arbiter's
  age key and bank compare to its urgency and shared-read terms, and m35
  moved from the nominee tag to the nominee save flag. These are other
  faults than the drawn ones, and m13, m19 and m23 are not faults of the
  operator list. m36, m38 and m42 were moved onto the line that took over
  their drawn line's job (the conflict event flop, the nominee pick and the
  port stage's last flag), with the same fault. No row was redrawn. One RTL
  change renamed a parameter and reordered an if chain in ``dvr_rdarb`` and
  ``dvr_xlane`` so that the text of two rows existed again.

Rows that no test kills:

=====  ===================================  ===================================
Row    Fault                                Outcome
=====  ===================================  ===================================
m03    ``>`` to ``>=`` in the body's group  proved equivalent by eqy at small,
       limit (``dvr_body``)                 large, lane1, wide, elen32, narrow
m55    ``>`` to ``>=`` in a maximum of the  proved equivalent by eqy at the same
       constant function ``span_bound``     six builds (the elaborated
       (``dvr_spec``)                       ``dvr_spec`` is unchanged)
m48    mask operand's cross-lane written    waived, not proved by a tool: the
       flag tied high (``dvr_chain``)       mask operand's cross-lane bit is
                                            tied low at issue, so the port
                                            refuses a request for it before
                                            the flag is used
m10    ``committed_reg`` reset to ones      waived, not proved by a tool: a
       (``dvr_chain``)                      committed bit is read only with its
                                            slot valid, and issue clears it
=====  ===================================  ===================================

The reset value of the read grant event (m56) survived its first test and
is now killed by ``tb/reset_traffic/small/1``, since the top-level testbench
checks every performance event in every cycle, all of them low in the
first cycle after a reset. ``tb/random/small/1`` also kills it through the
grant total. Directed tests aimed at m03, m10 and m48 (``body_exact_group``,
``reset_commit`` and ``xlane_mask_operand``) pass on the design at six builds, and none of the three mutants is killed
by them at any of those builds (seed 1) or at seeds 2 and 3 of the small
build.

Formal proofs
-------------

Two of the block's invariants are proved with SymbiYosys at one lane, two
banks and four registers (VLEN 128, three read ports, one write port,
UNDO_DEPTH 8, so two sub-logs of four entries):

- ordering: no read sees a group before its producer's write is accepted,
  or after a younger writer's write is accepted,
- saved copies: each group overwritten speculatively holds exactly one
  saved entry until its instruction commits or the entry is restored.

The whole top did not close at this size, so each invariant is checked on
the unit that carries it, with the units around it replaced by free inputs that
keep to the protocol of the Dravite-VRF interface specification. The
harnesses are in ``dv/formal/`` and read the RTL through ``rtl/dvr.f``. Proofs
take immediate assertions or a clocked ``assert property`` of one
expression, so the properties are written that way in
``dv/checkers/dvr_formal_props.sv``, which binds the same modules into every
top-level simulation. The ordering properties and their auxiliary invariants
are immediate assertions in the proof, so that each step checks the state it
reaches, and concurrent assertions in simulation. A property is checked for
one watched group, word and operand, which the harness leaves free and holds
constant, and which the simulations draw at each reset.

``dv/formal/run.sh`` runs every task of the SymbiYosys files it is given, at
most four at a time (``JOBS``), with the logs in ``$BUILD/formal``. A task
passes only when SymbiYosys reports PASS. A time-out, an undecided proof or a
missing tool fails the target.

``make formal`` runs the tasks of ``dv/formal/dvr_formal.sby`` and is part of
``make ci``. The ordering proof did not close within the time CI allows, so
``make formal-order`` runs it (``dv/formal/dvr_formal_order.sby``) outside
CI, together with a bounded check of the two ordering properties from reset.
The whole-top tasks of ``make formal-top`` were removed (see Results).

=============  ============  ==========  ===================================
task           target        unit        checks
=============  ============  ==========  ===================================
save           formal        dvr_undo    saved copies, by k-induction
save_cover     formal        dvr_undo    the cover points of the saved
                                         copies are reached
order          formal-order  dvr_chain   ordering, both properties, by
                                         k-induction
order_bmc      formal-order  dvr_chain   ordering, both properties,
                                         bounded from reset
=============  ============  ==========  ===================================

Saved copies
~~~~~~~~~~~~

The harness ``dvr_formal_undo`` drives the undo log alone. The watched
(tag, group) is counted wherever a copy of its old word is held: a live or
pending entry, a save reading its bank, or a save landing. A reference
state follows the specification from the ports: saved from the save win
(``save_win``) to the commit or kill of the tag, then restoring until the
count falls to zero. A save that still reads its bank when its tag is killed
is dropped by the log, because its queue head is dropped or trimmed in that
cycle, so the reference state does not enter restoring then. A save on its
way counts as live, since the kill turns it pending only as it lands,
together with the live entries. The properties are:

- ``a_save_single``: never more than one copy,
- ``a_save_kept``: exactly one copy while saved,
- ``a_save_restored``: while restoring, the copy leaves only in the cycle
  after a restore of its bank and row is taken,
- ``a_save_placed``, ``a_save_live``, ``a_save_pending`` and
  ``a_save_reading``: every copy sits at the bank and row of its win, none
  is pending while saved, none is live while restoring, and a copy reads its
  bank exactly in the cycle after the win.

The cover points ``c_save_committed``, ``c_save_restored`` and
``c_save_dropped`` show that a save can reach its commit, a restore, and a
kill while it reads its bank. The first two also count in ``make coverage``.
The third is the proof's alone, because in simulation the watched group is
drawn at random and rarely meets a kill in the one cycle its save is read.

The free inputs keep to these rules, which the scoreboard and the write
buffer carry in the design:

- a speculative issue reserves entries only when they fit, into a tag that
  the log holds nothing of and outside the rollback, and never in a kill
  cycle,
- a kill names its tag and younger tags that have not committed, and comes
  only while ``rb_done`` and ``drain_busy`` are low (the log's ``rb_busy``
  includes the kill itself); a fault's group and its field mask are free, so
  the faults of segment destinations are in the proof,
- a save request names an open tag within its reservation in each sub-log,
  a group lives in one bank, the watched group is saved once per instance of
  its tag, and a tag issued during a drain saves nothing before the drain
  ends,
- a save wins only in a bank whose save the log picked in the same cycle,
  and otherwise the read arbiter's choice is free.

Induction also needs the log's bookkeeping tied to these rules. The harness
asserts that its open tags are the log's, that each open tag's reserved
count is what its reservation less its won saves leaves, counting a save on
its way as reserved, that entries and reservations never pass a
sub-log, that the room offered is a lower bound wherever a reservation may
be taken, that live entries belong to open tags and are never pending, that
a pending entry's tag is not open unless it was issued during the drain,
and that the watched group is saved exactly when this instance of its open
tag has won its save. Three of the input rules are also assertions of
the undo log checker in simulation (``a_save_open``, ``a_kill_idle`` and
``a_land_reserved``).

Ordering
~~~~~~~~

The harness ``dvr_formal_chain`` drives the scoreboard alone, with its write
port stages. The lanes are left out, and what the properties do not read is
abstracted:

- write data is tied off, and byte enables are free,
- the read arbiter's grants and the bank queues' accepts are free, but only
  for requests,
- the cross-lane RAW words and releases are free,
- the undo log's reservation room, rollback status and held tags are free,
- a model of the transfer buffer stands in for the write buffer's: a return
  takes the lowest free entry, an entry leaves only when the scoreboard
  flags it clear and no earlier return of its (tag, group) is held, and a
  kill drops what the write buffer drops,
- the tag-busy flags are free, but cover every tag that the buffer model
  holds, as the write buffer's do, so a tag is never issued again while a
  kept return of it waits.

Free inputs only add behaviour, so a proof under them holds for the lanes.
The task runs with the load port in use and with cross-lane operands issued
and released at any time.

The properties are those of ``dvr_order_props``: ``a_read_raw`` and
``a_read_war`` for the watched operand's reads of the watched word. Of the
scoreboard's internal signals they read only retirement and the closing
flag of the offered write. The step of the induction needs the shadow state tied to the scoreboard's slot
registers, so the proof also checks these auxiliary invariants, each a
property of its own:

=================  ==========================================================
property           holds
=================  ==========================================================
a_aux_slots        the shadow's slots, expected tag and commits are the
                   scoreboard's. In the cycle a kill reaches the lanes, the
                   scoreboard has already freed exactly the killed tag and
                   the younger slots, and expects the killed tag.
a_aux_age          head is in flight, every slot in flight lies between head
                   and the expected tag, and no committed slot is younger than
                   an uncommitted one
a_aux_body         every group outside a destination's body is closed, and a
                   body lies inside the register file
a_aux_dest         for the watched word, each slot's base register, whether
                   its body holds the word and whether the word is closed are
                   what the shadow holds
a_aux_operand      the watched operand's enable, base, pointer and end of
                   body are the shadow's, the pointer stays inside the body,
                   the end flag is set exactly past it, and the cached maps of
                   the next two groups are those of the pointer
a_aux_ready        for every operand, a ready flag on its next group means no
                   older slot has that word open
a_aux_war          while the watched operand still has to read the watched
                   word, no younger slot has had a write of it accepted
a_aux_buffer       a held return lies in its destination's body, and holds no
                   clear flag while it is a younger write of the watched word
                   that the watched operand still has to read
a_aux_arrival      in each write port stage, the arrival order of the held
                   entries is a strict total order
a_aux_entry        a port stage entry that passed its handshake checks, of a
                   tag in flight, holds a body group of that tag's
                   destination and that group's word
=================  ==========================================================

The last two are in ``dvr_order_entry_props``, which is bound into
``dvr_wrport``. Every one of them holds for any watched choice, and all are
concurrent assertions in every top-level simulation. Three came from the
counterexamples of the induction step, which started from states that no
run can reach:

- the head clause of ``a_aux_age``: head out of flight while every tag was
  issued, so the next issue made a slot older than head,
- the commit clause of ``a_aux_age``: a committed slot younger than an
  uncommitted one, which a kill of the older then freed,
- ``a_aux_arrival``: two entries of one tag, each ordered after the other,
  were offered together and their groups merged on the queue port.

``a_aux_ready`` first held only for the watched operand, in terms of the
shadow. Its step then needed the scoreboard's ready check for a symbolic
operand, and it is now stated for every operand as the check itself a
cycle later.

The proof reads these signals inside ``dvr_chain``, which must be checked
after any change to it: ``retire``, ``valid_reg``, ``committed_reg``,
``expected_reg``, ``wr_last``, ``tb_flag``, ``vd_en_reg``, ``vd_base_reg``,
``vd_lo_reg``, ``vd_hi_reg``, ``closed_reg``, ``op_en_reg``, ``op_base_reg``,
``op_hi_reg``, ``op_ptr_reg``, ``op_word_reg``, ``op_after_word_reg``,
``op_ready_reg`` and ``op_end_reg``, and in ``dvr_wrport`` the entry
registers ``ent_valid_reg``, ``ent_before_reg``, ``ent_tag_reg``,
``ent_group_reg``, ``ent_code_reg`` and ``ent_word_reg`` with the inputs
``valid``, ``vd_en``, ``vd_base``, ``vd_lo`` and ``vd_hi``.

Results
~~~~~~~

All runs were made on the shared 8-core machine, at a load average of 20 to
36 for the older runs, of 6 to 18 for those on the save-pick RTL and of 25
to 80 for those on the current RTL, so the wall times below are several
times the solver time. The RTL column says which changes the branch held:
the scoreboard split alone, the split and the cross-lane request stage, both
with the undo log's save pick ahead of the read arbiter and the kill and
commit registered at the lane (save pick), or all of these with the write
port stages (the current RTL).

============================  ===========  =========================  =========
run                           RTL          result                     wall time
============================  ===========  =========================  =========
save, k-induction, depth 8    split        proved                     7:48
save, k-induction, depth 5    request      proved                     7:52
                              stage
save_cover, depth 12          request      both covers reached, in    1:08 and
                              stage        steps 4 and 8              9:52
save, k-induction, depth 5    save pick    proved                     7:11
save_cover, depth 12          save pick    three covers reached, in   0:36
                                           steps 4, 4 and 8
order_raw, PDR, no loads, no  before the   undecided at frame 7       10:00
cross-lane, no a_aux_slots    split                                   limit
order_raw, PDR                split        undecided at frame 11      25:00
                                                                      limit
order_bmc, BMC                split        no failure in the first    25:00
                                           7 cycles, the eighth       limit
                                           unfinished
order_bmc, BMC                save pick    no failure in the first    3:40
                                           7 cycles
save, k-induction, depth 5    current      proved                     6:41
save_cover, depth 12          current      three covers reached, in   0:49
                                           steps 4, 4 and 8
order, k-induction, depth     current      base case passed, step     12:00
2, sampled assertions, first               undecided after 9
invariant set                              minutes, stopped
order, k-induction, depth     current      base case passed, step     20:00
1, first invariant set                     undecided                  limit
order, k-induction, depth     current      base case passed, step     37:00
1, ready flags of every                    undecided, stopped
operand
order_bmc, BMC, depth 10,     current      no failure in the first    20:00
a_read_raw and a_read_war                  5 cycles, the sixth        limit
                                           unfinished
============================  ===========  =========================  =========

- The ordering invariant is not proved. The step of the induction, one
  cycle over the whole scoreboard with every auxiliary invariant assumed
  before it and checked after it, was left undecided by yices in both
  attempts: at the 20-minute limit of ``make formal-order`` for the first
  invariant set, and after 37 minutes (9.5 minutes of solver time) for the
  second, in which the ready flags are stated for every operand. Bitwuzla,
  run beside it on the same model, had not finished either after 26
  minutes. Both base cases passed.
- Each property checked alone, with every other one assumed in the same
  step, closed by induction for ``a_read_raw`` (100 s), ``a_read_war``
  (192 s), ``a_aux_slots`` (178 s), ``a_aux_age`` (374 s) and
  ``a_aux_body`` (830 s). ``a_aux_ready``, then stated for the watched
  operand only, was still undecided after 5 minutes and was stopped. These
  runs are no proof, since each assumes the others in the step it checks,
  but they place the cost in the ready flags and in the issue checks that
  keep a body inside the register file.
- With every assertion in its sampled form, as in simulation, a step of
  depth 1 assumes nothing, so the proof checks them as immediate
  assertions. The counterexamples that led to the head, commit and arrival
  clauses came at depth 2 with sampled assertions, within a minute each.
- ``order_bmc`` now checks ``a_read_raw`` and ``a_read_war`` alone, since
  the auxiliary invariants slowed a bounded check to one step in several
  minutes. With the invariants as first written, a bounded check to depth 6
  held every assertion for the first five cycles from reset.
- The front end of the scoreboard task (reading and flattening, without
  mapping to gates, which smtbmc does not need) takes 1 to 5 minutes.
- On the current RTL ``make formal`` passed in 6 minutes 41 seconds with
  both tasks at once, at a load average of about 40. An earlier run beside
  the ordering runs, at a load average of 45 to 65, stopped ``save`` at its
  25-minute limit after its base case had passed, so the proof's time
  depends on what else the machine runs. On the save-pick RTL it took
  7 minutes 12 seconds.
- ``make formal-top`` was removed. None of its six tasks closed on the
  connected design, four of them were bounded checks only, and its hazard
  and read-order tasks are now the ordering proof on the scoreboard. Its
  queue, buffer, progress and ownership properties stay as concurrent
  assertions in every top-level simulation (``dvr_formal_props``). A rerun
  on the current RTL would have taken several hours of the shared machine.
- With the kill rule of the harness still written on ``rb_busy``, which
  now includes ``kill_valid``, no kill could occur, and ``save_cover``
  reached only ``c_save_committed``. The rule now reads ``rb_done``.
- With the reference state entering restoring at every kill, as it did
  before saves were dropped in their read stage, a bounded check to depth 6
  fails ``a_save_restored`` in step 5, so the proof checks that rule.

Model findings
--------------

The pipeline model now follows the connected undo log. A save asks for its
bank's read slot a cycle before the head writes, loses to an older port
read, and lands a cycle after the write. Commit and kill reach the queues
and logs a cycle after their handshakes, no write is accepted from the kill
to rollback done, and issue and the next kill wait for the drain. Reads are
no longer held by a pending restore. Every read asserts instead that its
row has no restore pending and no rolled-back save on its way.

The model with every request at three tags had not finished after 312 s
(2.8 million states, no error, 470,000 still queued), so it was cut into
two parts. The figures below come from one ``make model``
(``run.sh --counterexamples``) on the current rules, with the checker's C
compiled at ``-O2 -mcx16`` and run on two threads (``MURPHI_THREADS=2``),
while the machine ran at a load average of 20 to 50 on 8 cores. The whole
script took 14 minutes 22 seconds. ``transfer.m`` was run as it stands on
this branch.

==================================  =========  ======  =====================
run                                 states     time    result
==================================  =========  ======  =====================
message                             461,451    23 s    no error
pipeline (three tags, one entry)    854,079    108 s   no error
pipeline_two (two tags, two         654,192    100 s   no error
entries)
pipeline_restored_read              42,447     7 s     witness reached
transfer                            29,440     23 s    no error
transfer_one_bank                   29,440     8 s     no error
transfer_four                       17,462     22 s    no error
transfer_old                        29,120     35 s    no error
transfer_old_four                   22,661     32 s    no error
==================================  =========  ======  =====================

Each of the nine runs with a design rule turned off found its
counterexample within 47,330 states and 4 s: ``READ_MERGES_QUEUE``,
``SKIP_NEEDS_COVER`` and ``DRAIN_WAITS_SAVES`` in the message model,
``FREE_KEPT_AT_FAULT`` and ``ISSUE_WAITS_ROLLBACK`` in the pipeline model,
and ``RESERVE_OLDER``, ``GROUP_ORDER``, ``WAW_FLAG`` and ``WAR_FLAG`` in the
transfer-buffer model. The two pipeline parts explore more states than the
595,596 and 460,544 of the run before the current rules.

- No counterexample was found against the agreed contract. Both parts
  pass, and so does every read check.
- The witness run reaches a read of a restored row right after issue
  resumes. A writer and a reader of v0 are issued, the writer's group 0
  write is granted its save in cycle 2 and the writer is killed in cycle 3.
  The restore is written in cycle 7, the first cycle after rollback done,
  and the reader, issued again in cycle 8, reads the row in cycle 9.
- With the reader allowed to issue during the rollback
  (``ISSUE_WAITS_ROLLBACK`` off) the pending-row check fails. The writer of
  v0 is issued in cycle 0, its group 0 write is granted its save in cycle 1
  and it is killed in cycle 2. In cycle 3 the save lands restore-pending
  and a reader of v0 is issued, and in cycle 4 it reads the row, whose
  restore comes only in cycle 6.
- At these sizes the drain ends in its first cycle, or in its second when
  two restores share a sub-log and no older instruction is left. A reader
  that waits for rollback done but not for the drain therefore never meets
  a pending row (two tags and two entries, 462,592 states). One run of the
  three-tag part with two entries per sub-log passes as well (1,589,376
  states, 199 s), also without the drain wait (1,598,598 states), because
  the reservations leave no room for two restores in one sub-log beside an
  older writer. Only the argument in the design notes, section "Kill and
  fault", covers the drain wait for deeper sub-logs.
- Accepting writes of older instructions between the kill and rollback done
  breaks nothing in the model (two tags and two entries, 486,464 states).
  That rule guards the transfer buffer's flopped hazard flags (design review
  finding T1), which the model leaves out, so it has no switch here.
- A tag that retires while its save is on its way breaks nothing either
  (two tags and one entry, 273,728 states). The lanes drop a committed tag's
  save in the cycle they take the commit, before the tag can retire. The
  rule is kept in the model.
- The race of a read with a queued write during a restore drain, found by an
  earlier model without the read bypass, is gone once reads merge every
  accepted write that has not reached the bank. Neither part can show it
  without the merge, since a reader waits for the older writer's save to
  win the read slot. At four tags and two entries per sub-log without the
  merge, the race returns in ten steps, so the merge is required.
- The drain's wait for rolled-back saves finds nothing in the pipeline
  model, because the last such save lands before rollback done and the
  drain starts after it. The message model still shows the race.
- A save now loses to an older port read and to an urgent one, which keeps
  the 2 x NR bound that an earlier model decision put at risk. The model
  has no urgent reads and does not check the bound.
- The runs above with a rule turned off were made once, by hand. Only
  ``ISSUE_WAITS_ROLLBACK`` and ``FREE_KEPT_AT_FAULT`` are replayed by
  ``run.sh --counterexamples``.
- The transfer-buffer model (two or three loads and a reader, three or four
  entries, one or two banks) finds no deadlock, keeps arrival order within a
  (tag, group) and WAW order, and loses or repeats no return under the rule
  that keeps entries only for open loads, three for the oldest (two in the
  three-entry variant, so that the buffer can still fill) and one for every
  other, with each bank's nominee picked from the previous cycle's flags.
  The reader is an open instruction that keeps nothing. With no reservation
  at all it deadlocks. The earlier rule, one entry kept for the oldest open
  tag only, is deadlock-free but lets a younger load starve a middle one
  until the oldest has closed every group.
- The transfer-buffer runs were made with the commands of ``run.sh`` on two
  threads: the default model in 65 s (12,221 states), one bank in 18 s
  (12,221 states), the four-instruction variant in 40 s (9,843 states) and
  the earlier rule in 165 s and 53 s, all without error, and each of
  ``RESERVE_OLDER``, ``GROUP_ORDER``, ``WAW_FLAG`` and ``WAR_FLAG`` turned off
  gave its counterexample. The message and pipeline models were not rerun
  with this change.
- Decisions the models had to make, now in the design: an instruction is open
  until its closing return leaves the buffer, only instructions issued with
  the load flag count for ``m_ld_tag_ready``, and free entries are counted at
  the start of the cycle.
- The transfer-buffer model leaves out kills, the write ports (a bank taken
  by a write port appears only as a lost cycle) and the write queues.

