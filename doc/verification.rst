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
     - depths 16 and 32 (flops), 64 and 256 (macros)
   * - dvr_rdarb
     - grants, priority, the 2 x NR bound, bypass merge, latency, drops, reset
       in mid-traffic
     - all five
   * - dvr_wrbuf
     - bank picks, queue order, bypass overlay, transfer buffer arrival order
       within a (tag, group), oldest-tag nominee per bank, a blocked return
       never holding a clear one, several leaves in one cycle, tag_busy,
       reset
     - all five
   * - dvr_chain
     - every issue error, body ranges, byte enables, RAW, WAR and WAW
       ordering, RAW readiness flops, transfer-buffer flags and load tag
       readiness, protocol errors, commit, retire and reset, against an SV
       model of the specification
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
                      allows, and an older load's returns still drain
r1_transfer_buffer    design review R1: younger load returns fill the
                      transfer buffer while the oldest load's group is out
r5_partial_return     design review R5: a group returned in two parts
r6_element0           design review R6 and S5: element-0 operands, vl = 0
stride_conflict       register strides 1, 2, 4 and 8 read on every port
waw_shared_port       design review S2: a younger write waits on WAW behind
                      an older write through the same port
errors                every issue error and protocol error built so far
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
====================  ======================================================

Every test that takes a rollback prints a ``PERF rollback`` line with the
longest rollback done and drain of the run against live entries / BANKS + 6,
and fails when rollback done passes the bound. The live entries are the
model's count in the kill cycle, taken before the model applies the kill.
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

Cross-lane tests
~~~~~~~~~~~~~~~~

The cross-lane agent offers one request at a time and holds it until its
ready. The model is asked at the ready, and the response must come exactly
four cycles later. A window is compared byte for byte with the model, bytes
past the register group included, which must read as zero. A refused request
must be taken in its first cycle and answered with its code and zero data.
A response in any other cycle fails the test.

The register group of an operand at fractional EMUL ends EMUL x VLEN / 8
bytes into its register, as the specification states. Its windows therefore
read zeros past that byte, and an index past it is refused with ERR_RANGE.

The timed tests check the ready of every window against the decode rule,
counted from the first cycle of the offer. They run with no other traffic,
and each stream starts only after the queued writes of the previous round
have drained, because a save of an older tag can take a bank from a window.

==========================================  ============================
window                                      ready in cycle
==========================================  ============================
near: same tag and operand, its group is    1
the held group or the one below, or the
one above when it needs that group alone
any other window (far)                      2
far, both groups in one bank                3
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

Checkers
--------

=================  =========================================================
checker            assertions
=================  =========================================================
dvr_top_chk        requests held until ready (environment), quiet during
                   reset, read data exactly three cycles after grant, all
                   lanes take the same decisions
dvr_chain_chk      tags in order, head and window, retire only when
                   committed, closed bits never clear, grant and accept only
                   for eligible requests, oldest open load progresses, load
                   tag readiness rule, buffer flags one cycle behind and a
                   return leaves only with its flag set
dvr_rdarb_chk      one grant per bank, priority order, 2 x NR bound,
                   response latency
dvr_wrbuf_chk      queue bounds, one accept per bank, arrival order within a
                   (tag, group), the oldest-tag nominee of each bank, a flag
                   only on an entry held or pushed the cycle before, a clear
                   return never held while its bank queue has room, the
                   oldest tag's bounded wait, tag_busy
dvr_chaining_chk   RAW eligibility recomputed from the slot state, so a read
                   is eligible in the cycle after its producer's closing
                   write is accepted, and an eligible read that is not
                   granted lost its bank to an older, urgent or lower-port
                   request
dvr_lane_chk       bank rows in range, grants and accepts only on request
dvr_ram_chk        no unknown address or enable, addresses in range
dvr_undo_chk       free bitmap and counts agree, one entry per (tag, group),
                   no save lost, drain youngest first in each sub-log,
                   rollback done within its bound (bound in the unit test)
=================  =========================================================

Other checks
------------

- ``make mutants`` runs the committed table of one-line RTL faults, drawn
  across the units with ``shuf``, each against its test. The first draw gave
  30 rows. One left when its line was removed from the transfer buffer, and
  a later draw added five on the new units and the changed buffer. One more
  left with the cross-lane tie-off it mutated, and a third draw added four,
  one each on the top and the cross-lane port. Of the 37 rows, two are
  waived as equivalent, with the reason in the table. The mutants run in the
  team's simulator.
- ``make model`` runs the Murphi models of the speculation and rollback rules
  and of the transfer buffer (``dv/murphi/``). Each model says at its top
  what it leaves out. The pipeline model runs in two parts, three tags with
  one undo entry per sub-log and two tags with two, and a third run shows
  that its read checks reach a row that a drain has restored.
  ``MURPHI_THREADS`` sets the checker's threads.
- ``make formal`` runs the SymbiYosys proof that each speculatively
  overwritten group holds exactly one saved entry, and is part of ``make
  ci``. ``make formal-order`` runs the ordering tasks and ``make
  formal-top`` the older tasks on the whole top, both outside CI (see Formal
  proofs below).
- ``make coverage`` measures line and branch coverage in Verilator (see
  Coverage below). It is not part of ``make ci``.

Coverage
--------

The team's simulator counts no line or branch coverage, so ``make coverage``
builds every top-level and unit testbench in Verilator with
``--coverage-line`` and ``--coverage-user``, at the parameter sets its runs
use. It runs every run of ``dv/tb/tests.txt`` and every unit run with a data
file of its own, merges the files with ``verilator_coverage`` and reports
each RTL file against the target. The script, ``dv/coverage/run.py``, takes
its run list, parameter sets and Verilator command from ``dv/run_tests.py``.

- A line point is a statement block of an always block or function, or one
  case item. A branch point is one arm of an ``if`` or of a ``?:`` in
  procedural code.
- A point is covered when any instance in any run reaches it. Points with the
  same file, line, column and kind are one point over every instance and
  build.
- Only ``rtl/`` is counted. ``dvr_top.v``, ``dvr_lane.v`` and ``dvr_bank.v``
  hold only instances and continuous assignments, and carry no point.
- The cover properties of ``dv/checkers/dvr_formal_props.sv``
  (``c_read_after_writer``, ``c_write_banked``, ``c_load_left`` and
  ``c_read_waited``) must each be hit at least once. The test plan names no
  other cover point.

The target fails when lines or branches are under 90% in total, when a cover
point is never hit, when a build or a run fails, or when a run writes no data
file. A run listed in ``dv/known_issues.txt`` may fail, and its data is merged
when it was written. Points are left out only through
``dv/coverage/exclusions.txt``, one range per line as file, line range and
reason.

The run copies ``rtl/`` and ``dv/`` into ``$BUILD/coverage/tree`` when it
starts and builds only from the copy, because a full run outlasts commits to
the shared tree. The report goes to ``$BUILD/coverage/report.txt`` and the
annotated sources to ``$BUILD/coverage/annotated/``. Run ids given as
arguments take a subset, whose figures are then partial, and
``--report-only`` merges the data files of an earlier run again. At most two
builds or runs go at once (``--jobs``). A top-level or chain build needs about
4.5 GB for the C++ compiler, so a build whose compiler was killed is tried once
more after the others.

Results
~~~~~~~

The first full run had not finished when these figures were taken. They
cover the 29 runs that had written data: every top-level run at the large and
wide builds, and the chain unit test at the wide build. The other four
top-level builds and 48 unit runs were still to come. The ``chain_stream``
large run is a known failure and writes no data, because a failing run aborts
before Verilator writes the file.

===============  =====================  =====================
file             lines                  branches
===============  =====================  =====================
dvr_xlane.v      34 of 36 (94.4%)       45 of 48 (93.8%)
dvr_spec.v       18 of 18 (100%)        25 of 26 (96.2%)
dvr_undo.v       55 of 55 (100%)        50 of 52 (96.2%)
dvr_rdarb.v      35 of 36 (97.2%)       28 of 28 (100%)
dvr_chain.v      60 of 61 (98.4%)       44 of 44 (100%)
dvr_body.v       12 of 12 (100%)        6 of 6 (100%)
dvr_byteen.v     12 of 12 (100%)        none
dvr_hazard.v     2 of 2 (100%)          none
dvr_map.v        3 of 3 (100%)          none
dvr_ram.v        3 of 3 (100%)          4 of 4 (100%)
dvr_ready.v      6 of 6 (100%)          none
dvr_tbflag.v     1 of 1 (100%)          4 of 4 (100%)
dvr_wrbuf.v      55 of 55 (100%)        52 of 52 (100%)
total            296 of 300 (98.7%)     258 of 264 (97.7%)
===============  =====================  =====================

All four cover points were hit, ``c_read_after_writer`` and
``c_write_banked`` once each. The one exclusion covers ``map_bank`` and
``res_bound`` in ``dvr_spec.v``, which only set the RES_EMUL localparams and
so never run in simulation. Without it, ``dvr_spec.v`` has 18 of 24 lines and
25 of 36 branches. A top-level build took 9 to 11 minutes and a chain build
6 minutes at two jobs, and a top-level run 1 to 2 minutes.

We do not count:

- toggle, expression and state coverage,
- code in a generate branch that no build elaborates, which yields no point
  and so is neither counted nor reported,
- the testbenches, checkers and model, the ISA programs, the Murphi models
  and the formal tasks.

Formal proofs
-------------

Two of the block's invariants are checked with SymbiYosys at one lane, two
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
top-level simulation. A property is checked for one watched group, word and
operand, which the harness leaves free and holds constant, and which the
simulations draw at each reset.

``make formal`` runs the tasks of ``dv/formal/dvr_formal.sby`` through
``dv/formal/run.sh``, at most four at a time (``JOBS``), with the logs in
``$BUILD/formal``. It is part of ``make ci``. The ordering tasks do not close
within the time CI allows, so ``make formal-order`` runs them
(``dv/formal/dvr_formal_order.sby``) outside CI, and so does ``make
formal-top``, which keeps the six older tasks on the whole top. A task passes
only when SymbiYosys reports PASS. A time-out, an undecided proof or a
missing tool fails the target.

=============  ============  ==========  ===================================
task           target        unit        checks
=============  ============  ==========  ===================================
save           formal        dvr_undo    saved copies, by k-induction
save_cover     formal        dvr_undo    the cover points of the saved
                                         copies are reached
order_raw      formal-order  dvr_chain   ordering, no read before the
                                         producer's write, by PDR
order_war      formal-order  dvr_chain   ordering, no read after a younger
                                         writer's write, by PDR
order_bmc      formal-order  dvr_chain   both, bounded from reset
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
kill while it reads its bank.

The free inputs keep to these rules, which the scoreboard and the write
buffer carry in the design:

- a speculative issue reserves entries only when they fit, into a tag that
  the log holds nothing of and outside the rollback, and never in a kill
  cycle,
- a kill names its tag and younger tags that have not committed, and comes
  only while ``rb_done`` and ``drain_busy`` are low (the log's ``rb_busy``
  includes the kill itself),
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

The harness ``dvr_formal_chain`` drives the scoreboard alone. The read
arbiter's grants and the write buffer's accepts are free but only for
requests, and a model of the transfer buffer stands in for the write
buffer's: a return takes the lowest free entry, an entry leaves only when
the scoreboard flags it clear and no earlier return of its (tag, group) is
held, and a kill drops what the write buffer drops. The tag-busy flags,
reservation room, rollback status and held tags are free. The properties
are those of ``dvr_order_props``: ``a_read_raw`` and ``a_read_war`` for the
watched operand's read of the watched word, with the shadow of the slots
checked against the scoreboard's (``a_aux_slots``). The tasks run with the
load port in use and with cross-lane operands issued and released at any
time. Besides retirement, which the shadow takes from the scoreboard, the
properties read no internal signal of the scoreboard, and only
``a_aux_slots`` reads its slot registers.

Results
~~~~~~~

All runs were made on the shared 8-core machine, at a load average of 20 to
36 for the older runs and of 6 to 18 for those on the current RTL, so the
wall times below are several times the solver time. The RTL column says
which changes the branch held: the scoreboard split alone, the split and the
cross-lane request stage, or both with the undo log's save pick ahead of the
read arbiter and the kill and commit registered at the lane (the current
RTL).

============================  ===========  =========================  =========
run                           RTL          result                     wall time
============================  ===========  =========================  =========
save, k-induction, depth 8    split        proved                     7:48
save, k-induction, depth 5    request      proved                     7:52
                              stage
save_cover, depth 12          request      both covers reached, in    1:08 and
                              stage        steps 4 and 8              9:52
save, k-induction, depth 5    current      proved                     7:11
save_cover, depth 12          current      three covers reached, in   0:36
                                           steps 4, 4 and 8
order_raw, PDR, no loads, no  before the   undecided at frame 7       10:00
cross-lane, no a_aux_slots    split                                   limit
order_raw, PDR                split        undecided at frame 11      25:00
                                                                      limit
order_bmc, BMC                split        no failure in the first    25:00
                                           7 cycles, the eighth       limit
                                           unfinished
order_bmc, BMC                current      no failure in the first    3:40
                                           7 cycles
============================  ===========  =========================  =========

- On the current RTL ``make formal`` took 7 minutes 12 seconds with both
  tasks at once, the base case taking 1:46 of the proof. An earlier run of
  the proof on older RTL, with the ordering task running beside it, stopped
  at the 15-minute limit it then had, so the limit is now 25 minutes.
- With the kill rule of the harness still written on ``rb_busy``, which
  now includes ``kill_valid``, no kill could occur, and ``save_cover``
  reached only ``c_save_committed``. The rule now reads ``rb_done``.
- With the reference state entering restoring at every kill, as it did
  before saves were dropped in their read stage, a bounded check to depth 6
  fails ``a_save_restored`` in step 5, so the proof checks that rule.
- The ordering invariant is not proved. It holds for the first seven
  cycles from reset on the scoreboard with loads and cross-lane operands.
  PDR needs invariants that tie the shadow's
  open writers and the watched operand's pointer to the scoreboard's closed
  bits and read pointers, and those were not written.
- On the cross-lane request stage RTL, ``order_bmc`` spent 24 of its 25
  minutes reading and flattening the design while other jobs loaded the
  machine, and ended undecided. On the current RTL ``order_bmc`` passed in
  3:40 beside the saved-copy proof, of which the front end took 2:31 and
  the bounded check 1:09. ``order_raw`` and ``order_war`` were not run on it.
- ``order_war`` was not run on its own. It shares the harness and the
  front end of ``order_raw``, which took most of each run's time.
- The front end of a scoreboard task (reading, flattening and mapping)
  took 4 to 24 minutes of the runs above, against under a minute for the
  undo log.
- ``make formal-top`` was not run on the current RTL. Its six tasks ran
  into their time limits on the connected design before the split.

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
two parts. The figures below come from ``run.sh --counterexamples`` with two
threads, while the machine ran at a load average of 10 to 14 on 8 cores.
The whole script, every model and counterexample included, took 7 minutes.

=======================================  ===========  ======
run                                      states       time
=======================================  ===========  ======
pipeline (three tags, one entry)         595,596      59 s
pipeline_two (two tags, two entries)     460,544      45 s
=======================================  ===========  ======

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
  that keeps one entry per older open instruction. With no reservation at
  all it deadlocks. The earlier rule, one entry kept for the oldest open tag
  only, is deadlock-free but lets a younger load starve a middle one until
  the oldest has closed every group.
- Decisions the models had to make, now in the design: an instruction is open
  until its closing return leaves the buffer, every open instruction counts
  for ``m_ld_tag_ready`` because the block cannot tell which will use the
  load port, and free entries are counted at the start of the cycle.
- The transfer-buffer model leaves out kills, the write ports (a bank taken
  by a write port appears only as a lost cycle) and the write queues.

