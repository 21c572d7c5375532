Dravite-VRF design notes
========================

The block is split into a central scoreboard and LANES identical lane
slices. Every request moves one element group, one 64-bit word in every lane,
and the bank map is the same in every lane. The lanes therefore see the same
control inputs and take the same decisions in the same cycle. Each lane still
has its own copy of the read arbiter and write buffer, so that grants and bank
enables stay inside the lane. The top level takes lane 0's grants as the
port readies, and a bound checker asserts that all lanes agree.

.. code-block:: text

                 issue  commit  kill        read / write / load / cross-lane ports
                   |      |      |                   |
              +----v------v------v----+              |
              |       dvr_chain       |<-------------+  tag, operand, group
              |  slots, hazards, age  |
              +----+-------------^----+
     eligible, bank, row, age,   |  grants, accepts, transfer buffer state
     byte enables                |  (lane 0)
         +-----------------------+---------------------+
         |                       |                     |
    +----v-----------+     +-----v----------+     +----v-----------+
    | dvr_lane 0     |     | dvr_lane 1     | ... | dvr_lane L-1   |
    |  dvr_rdarb     |     |                |     |                |
    |  dvr_wrbuf     |     |                |     |                |
    |  dvr_undo      |     |                |     |                |
    |  dvr_bank x B  |     |                |     |                |
    +----------------+     +----------------+     +----------------+
          64 bits              64 bits                 64 bits  -> DLEN

Units
-----

==========  ========================  =============================================
unit        instances                 job
==========  ========================  =============================================
dvr_top     1                         ports, parameter checks, fan-out to lanes,
                                      response collection
dvr_chain   1                         slot flags, age, read and load checks,
                                      oldest open tag, commit, retire, errors
dvr_slots   1 in dvr_chain            issue checks, destination and operand
                                      registers of the eight slots
dvr_body    5 in dvr_slots            one operand's EMUL, checks, body range and
                                      fields
dvr_wrport  NW in dvr_chain           write port stage: four entries, their
                                      checks, the offer to the bank queues,
                                      refusals, acceptance pulses
dvr_map     in dvr_chain, dvr_slots,  (register, group) to (word, bank, row)
            dvr_wrport, dvr_tbflag
dvr_hazard  4 in each dvr_wrport,     one word against every older slot: open
            17 in dvr_tbflag          destination groups and readers ahead
dvr_ready   1 in dvr_chain            next-cycle RAW readiness of every read
                                      operand
dvr_tbflag  1 in dvr_chain            WAW and WAR flags of the transfer buffer
                                      entries, from flops
dvr_byteen  1 in each dvr_wrport,     byte enables of one destination group
            1 in dvr_chain
dvr_spec    1 in dvr_chain            kill and fault checks, commit and kill
                                      commands to the lanes, reservations, save
                                      flags
dvr_lane    LANES                     structural slice
dvr_rdarb   1 per lane                read arbitration, bank read, bypass merge,
                                      port alignment
dvr_wrbuf   1 per lane                bank write queues, load transfer buffer,
                                      bank write, bypass overlay
dvr_undo    1 per lane                undo log: saves, reservations, rollback
                                      marking, restore drain
dvr_xlane   1                         cross-lane port: request stage, window
                                      decode, held upper group, byte funnel
dvr_bank    BANKS per lane            1R1W bank with byte enables
dvr_ram     1 per bank                RAM wrapper, flops or a register-file macro
==========  ========================  =============================================

Every ``dvr_`` module except ``dvr_ram`` takes the same parameter list
(VLEN, LANES, BANKS, ELEN, NR, NW, UNDO_DEPTH, NREGS) and includes
``dvr_defs.vh`` after it, which derives every width from them. Multi-port
buses are flattened, port p taking bits p x W to p x W + W - 1.

Age
---

The scoreboard keeps ``head``, the oldest tag in flight. The age rank of an
in-flight tag t is (t - head) mod 8, so rank 0 is the oldest. Every request
that reaches a lane carries its rank (3 bits), and lower rank wins.

Read path
---------

``dvr_chain`` looks up each read request's slot and operand in the same
cycle. Each operand keeps its next group's word address, bank and row in
flops, and the group after it, so no address arithmetic sits in the
arbitration path. The operand's RAW state is a flop, and so is a flag for an
operand read to the end of its body. The request to the arbiter is then an
operand select of flops, the bank, the RAW flag and the per-bank priority.

Only ERR_NOTAG and ERR_OPERAND, which are flag lookups, refuse a read at once
(``rd_drop``), and such a read is granted in its first cycle. The group,
range and order compares run beside the arbitration. Each port compares its
group with the body and pointer of every operand, and the lookup selects the
two answers, so the operand select of a port steers few bits. A read that names
another group than its operand's next one, or an operand read to its end,
is arbitrated as a read of the next group (``rd_late``). It waits for that
group's RAW flag, or for nothing at the end of the body, and for its bank,
and is refused once granted. Its pointer does not move. The top carries the
refusal and its code down a pipeline of RD_LATENCY flops beside the lanes
and, three cycles after the grant, sets ``m_rd_err`` with the code and zero
data in place of the lanes' response. Such a read counts as a grant
conflict or a hazard stall like any other, but ``m_perf_rd_grant`` leaves
it out.

A read of a tag that the kill of the same cycle frees is granted as usual
and dropped without an error report. The top registers each port's tag
beside the refusal and checks it against the registered kill set
(``kill_set``) a cycle after the grant. A late refusal of a killed tag then
leaves the pipeline, and the lanes' refusal of a read dropped at once is
masked at the response by a pipeline of its own. The kill thus stays off
the read request paths, which are among the worst of the block.

``dvr_ready`` computes that flop a cycle ahead for every operand, twice: for
the current group, used when the operand is not granted, and for the group
after it, used on a grant. An issued operand is checked against every slot in
flight. The check runs on the closed bitmaps and also takes the closing
writes accepted in the same cycle, from the write ports and the transfer
buffer, so a dependent read is eligible in the cycle after its producer's
closing write is accepted.

The accepts are the late inputs, because they come from the bank picks of
``dvr_wrbuf``. We therefore work out from flops, for every older slot, whether
it still has the word in an open group, and compare the word of each closing
writer with the reader's word in parallel. The accept enters only the last
AND-OR, after which a 2:1 select by the read grant feeds the flop. A word
compare is enough because a closing write of slot s matches the reader's word
exactly when it closes the group of s that holds that word.

``dvr_rdarb`` runs three stages:

1. Arbitration (cycle t). Each bank grants one of the eligible requests that
   map to it: first an urgent request (one that has waited NR cycles), the
   longest wait first, then the lowest age rank, then the lower port number.
   The ports that ``rd_share`` marks as reading the winning port's word are
   granted with it. A refused request (``rd_drop``) is granted at once and
   takes no bank.

   The lookup hands every lane the pair flags of the ports: which ports
   request the bank of each port (``rd_rival``), the age order of every two
   ports with ties to the lower port (``rd_first``), and each port's bank
   request as a one-hot vector (``rd_bank_req``). The lanes repeat the
   arbitration without a bank or age compare of their own, so the operand
   select does not fan out into a compare per requester pair in every lane.
2. Bank read (t + 1). The granted row is read from the bank, whose output is
   registered, and ``dvr_wrbuf`` returns the byte overlay of every queued
   write to that row, merged in queue order. The overlay is registered.
3. Port alignment (t + 2). The bank word is merged with the overlay and
   steered to every requester granted on that bank, into the response flops.
   Each requester carries its granted bank through the stages for this. The
   response is valid in t + 3.

Shared reads
~~~~~~~~~~~~

Two ports often want one word in one cycle. In the chained stream the store
and the next FMA both read the accumulator group that the last FMA has just
closed, so both turn eligible on one acceptance pulse. Before, one of them
lost the bank to the other. Now the lookup marks every pair of ports whose
requests select the same bank and row for different operands
(``rd_share``), and the arbiter grants a marked port whenever the port it
is paired with wins the bank. The winner is picked exactly as before, so the
priority, the 2 x NR bound and the chaining rule are those of the winner,
and a sharer's wait only ends earlier.

- A request whose operand a lower port also requests is marked with no
  port. Two reads of one operand thus never share, and the higher one is
  refused with ERR_ORDER once the pointer has moved, as before.
- Only read ports share. A cross-lane request or a save that wins a bank
  takes it alone.
- Sharers read the word that the winner reads, with the same overlay of the
  queued writes. Two eligible reads of one word in one cycle expect the same
  value, because a writer between them in program order would still be
  held by WAR on the older read and would keep the younger one ineligible.

The pair flags compare the selected bank and row of two ports, which come
from the same operand flops as the request, and the operand fields of the
two requests, beside the arbitration. Each bank's leading port is found as
before, and a port is granted when the lead is the port itself or one of
its partners, which adds an AND-OR after the arbitration. A save beats the
leading port of its bank exactly when it beats every port there, so the
lead is found without the saves. Each port is ranked against the save of
its own bank beside the arbitration, and a lead that the save outranks
grants no port.

Write path
----------

Each write port has a stage of four entries (``dvr_wrport``): three in a
pool and one kept for the oldest instruction with an open destination group.
``s_wr_ready`` is high when a pool entry is free, or when the kept entry is
free and the offered tag equals ``m_wr_oldest_tag``, so the ready is a flop
and one tag compare. A write of the oldest open tag goes to the kept entry
when that is free, and any other write to the lowest free pool entry. An
entry freed in a cycle shows in the ready of the next. A write holds its
entry for the cycle of its check and the cycle of its offer, so three pool
entries carry one write per cycle.

At the handshake the stage maps the write to its word, bank and row, forms
its byte enables from the element enables and the body range at the
destination EEW, and keeps the errors that cannot change while it waits: a
tag not in flight, no destination and a group outside the body. This is
input-to-flop logic. From the next cycle every entry is checked from its
flops: the slot still in flight, the group not closed, and WAW and WAR
against older slots in a ``dvr_hazard`` of its own. No entry is checked while
a rollback holds the writes, nor one whose tag the restore drain holds.

The stage offers one write per cycle, and the offer is a set of flops
(``offer_*_reg``) picked in the cycle before. The pick takes the entries
that are clear in this cycle's checks and are neither killed nor refused,
the oldest instruction's first and then the earliest arrival. Hazards
against older slots only clear, so an entry clear in one cycle is still
clear in the next. Writes of one tag and group pass the same checks, so this
order alone keeps them in arrival order. Two picks are made, one that keeps
the current offer among the candidates and one without it, and this cycle's
accept selects between them at the offer flops. When the current offer
closes its group and is accepted, the later writes of that group are left
out, because they are refused in the next cycle.

An entry is a candidate only when its bank queue had at most two writes in
this cycle, by lane 0's ``wq_count``, which comes from the queue's count
flops. One write per bank can enter in the same cycle, so the queue then
still has a free entry when the offer is made. A write whose queue is full
waits without holding the offer, and the port's writes to other banks pass
it. The rule gives up the last entry of a queue to the transfer buffer, so
a buffer that keeps a queue at three writes holds back the ports' writes
to that bank, older ones too, until the queue drains. No test has shown a
stall of this kind. ``dvr_wrbuf`` accepts, per bank, the lowest-rank offer among the write
ports and the transfer buffer's nominee for that bank, and it keeps its own
room check. The accept frees the entry, closes the group, sets the touched
bit and feeds the RAW readiness of the next cycle, and ``m_wr_accept``
follows with the tag and group from flops in the next cycle.

Because the check and the offer take a cycle each, a write is accepted two
cycles after its handshake at the earliest. ``wr_age`` is loaded with the
offer, as the offered tag less the oldest slot that does not retire in this
cycle. An issue only adds a younger slot, and a kill frees the offered tag
or younger slots only, so for a tag that stays in flight this is its rank
in the cycle of the offer, and the age stays off the issue and kill
inputs. ``wr_req`` is the offer flop withdrawn in a cycle
where a rollback holds the writes or the restore drain holds the offered
tag, a few gates after flops (see Paths that do not start at a flop). The
offered entry is never refused while it is offered, so that it cannot leave
twice. It could only be found in error there when another source closed its
group, which the protocol forbids.

One refused entry leaves per cycle, the earliest to arrive, and its code and
tag reach error source 4 + p in the next cycle, two cycles after the
handshake at the earliest. A kill drops the entries of killed tags, and a
write of a killed tag taken in the kill cycle, without a report. A write of a
killed tag that its queue takes in the kill cycle is dropped there by the
registered kill, and its acceptance pulse is left out. The scoreboard ORs the
tags held in the stages into lane 0's ``tag_busy``, so no slot retires or is
issued again while a write of it waits in a stage.

``m_wr_oldest_tag`` is a flop loaded with the oldest slot that is open in the
next cycle: a slot in flight and not killed with a body group open in
``closed_reg``, or the slot being issued when its destination body is not
empty. The groups closed by the accepts of the same cycle are left out, so
that no accept reaches the flop, and the flop moves past an instruction one
cycle after its last acceptance pulse. In that cycle it names a slot with no
open group, and a write of that tag that enters the kept entry is refused.
No slot older than the one it names is ever open. The oldest open
instruction is never held by WAW, and by WAR only behind older readers,
which always progress, so the kept entry always drains and younger writes
held in the pool cannot lock out the write they wait on.

The load port writes the transfer buffer (eight entries). A return takes the
lowest free entry and stays there until its bank queue accepts it. Returns
leave in any order their banks and hazards allow, so a return held by WAW or
WAR does not hold back the others.

Entries are kept only for loads. The issuer marks an instruction whose
destination comes through the load port with ``s_iss_ld``, and the
scoreboard keeps the flag per slot (``load_reg``). A tag may take an entry
while more entries are free than are kept for the open loads older than it:
three for the oldest of them and one for every other. A return's entry shows
free in ``tb_free`` three cycles after its handshake at the earliest, so the
three kept entries let the oldest open load return one group per cycle while
younger returns fill the rest of the buffer. A load return of a tag issued
without the flag is refused with ERR_OPERAND, since nothing is kept for it.
``m_ld_accept`` is a flop, set in the cycle after an entry of a tag that is
not killed in that cycle leaves.

The keep rule cannot deadlock (design review finding R1). Instructions that
are not loads never wait on the buffer: their writes go through the port
stages, and WAW and WAR hold them only behind older instructions. The
oldest open load L keeps three entries against every younger tag, and its
returns are held only by older instructions, which are not loads or have
closed their destinations. Those older instructions progress, so the
returns of L leave, L closes, and the next open load becomes the oldest.
Younger loads can fill only the entries that L does not keep, and they wait
on L at worst.

- ``dvr_chain`` sends one hazard flag per entry (``tb_clear``) from a flop. It
  is computed from the previous cycle's state, which is safe because hazards
  against older instructions only clear. A return being pushed is checked on
  its way in. The load port's group is checked as if it came with each of the
  eight tags, and the port's tag then picks one of the eight results, so the
  tag's decode stays off the word adders and compares. The flag is also low while
  a rollback holds the writes and while the tag is held by the restore drain.
  The drain hold of a tag is only set when the tag has no entry in the
  buffer, so reading it a cycle early never lets an entry leave too soon.
- An entry is eligible when its flag is set, it is not dropped by the kill of
  that cycle, and no earlier return of its (tag, group) is held without its
  flag. Returns of one (tag, group) share a bank and always carry the same
  flag, so the order below keeps them in arrival order (design review
  finding R5).
- Each bank picks its nominee for the next cycle from the eligible entries
  that map to it, the oldest tag present first and then the earliest arrival.
  When this cycle's nominee leaves, the pick leaves it out. Picking the
  oldest tag first is what keeps the entries reserved for older open loads
  useful (R1).
- The nominee competes for its bank with the write ports and loses every age
  tie. Up to one return per bank leaves in a cycle. No nominee is taken in the
  two cycles in which a kill reaches the lane's registers, and the flags are
  low from then until rollback done, so no entry leaves while the writes are
  held.

A return thus leaves two cycles after its push at the earliest. Two 8 x 8 bit
matrices hold the order. ``tb_before`` records arrival order over all entries
and ``tb_ahead`` records it only between entries of one tag and group. Both
are written at the push. Entry i goes before entry j when the rank of its tag
is lower, or when both have one tag and i arrived first. The ranks are taken
from the previous cycle's ``head_tag``, which the buffer keeps in a flop. The
head never moves past a tag that still has an entry in the buffer, so the
order of the tags held is the same under either head. The nominee of each
bank is a one-hot flop with its tag beside it, so the current ``head_tag``
only forms the nominee's rank (its tag less the head), which is compared with
the write-port ranks.

Each bank queue holds four entries. Its head writes the bank every cycle it is
not empty, unless it waits for its save or a restore takes the bank.

Storage
-------

Every bank and every undo sub-log is a ``dvr_ram``, which picks its storage
by shape (``dvr_ram`` below). The shipped builds map as follows:

=====  ==================  ========  ==================================
build  arrays              shape     storage
=====  ==================  ========  ==================================
large  64 banks            32 x 64   a pair of fakeregfile_32x46 each,
                                     128 macros in all
large  64 undo sub-logs    16 x 64   flops
small  8 banks             16 x 64   flops
small  8 undo sub-logs     8 x 64    flops
=====  ==================  ========  ==================================

In a pair, bytes 0 to 3 of the word go to the low 32 bits of one macro and
bytes 4 to 7 to the other. The top 14 bits of both macros are masked off on
every write and never read. In the large build the pairs take the place of
131,072 storage flops and 4,096 read-register flops.

The small build keeps its banks in flops. A 16-deep bank would fill only half
of a 32-deep pair, and the design review did not count a half-empty macro as a
fit. The sub-logs (16 deep in the large build, 8 in the small) would fill half
or a quarter of a pair and stay in flops too. Of the test points, the one-lane
points (``edge_lane1``, ``edge_narrow``) hold 32 x 64 banks in pairs as well,
and the 16-lane point (``edge_wide``) holds 64 x 64 banks, one
fakeregfile_64x64 each.

A macro read is registered inside the macro like a flop read, and the bank
word then passes the overlay merge into the port alignment flop of
``dvr_rdarb``. That path has +2,006.6 ps of slack in the flat synthesis of the
large build, and the writes into the macros +675.0 ps.

Paths that do not start at a flop
---------------------------------

Every signal between the scoreboard, the port stages, the lanes' write
buffers, arbiters and undo logs and the cross-lane port leaves a flop,
except the ones below. Each of them answers, accepts or counts a request in
the cycle it arrives, and a flop would add a cycle that the specification
does not allow. Each row gives the flops or inputs that launch the path, what
captures it, and the share of the 2,604 ps period that the path may use.
Inputs arrive 651 ps after the edge and outputs are due 911 ps before the
next one. The slack is that of the flat synthesis of the large build
(``make synth SYNTH_KEEP=``) on the tree of these notes, and a row is met
when no endpoint of its launch and capture has negative slack.

.. list-table::
   :header-rows: 1
   :widths: 18 28 28 10 16

   * - signal
     - launch
     - capture
     - share
     - flat synthesis
   * - read lookup and ``rd_grant`` (scoreboard to every lane and back)
     - ``s_rd_tag``, ``s_rd_opnd`` and ``s_rd_group`` through the operand
       select of ``dvr_chain``, then lane 0's arbitration with the shared
       grant
     - ``s_rd_ready``
     - 38%
     - -83.9 ps, 8 endpoints, not met
   * - ``rd_grant`` into the scoreboard
     - as above
     - operand pointers, next-group maps and segment state of
       ``dvr_slots``
     - 72%
     - +79.9 ps, met
   * - ``wr_req`` (port stage to the lanes)
     - ``offer_valid_reg``, the rollback window flops of ``dvr_spec`` and
       ``drain_hold_reg``
     - the bank pick of every lane, then what ``wr_accept`` reaches
     - 100%
     - met, no failing endpoint starts there
   * - ``wr_accept``, ``tb_leave`` (lane 0 to the port stages and the
       scoreboard)
     - the offer flops of every port stage, lane 0's queue counts and
       transfer-buffer nominees
     - the stages' entry flops, ``closed_reg``, ``touched_reg``, the load
       acceptance flop and the RAW readiness flops (``op_ready_reg``)
     - 100%
     - met, no endpoint it captures fails
   * - ``ld_push`` and its fields (load port into the transfer buffer)
     - the ``s_ld_*`` inputs
     - buffer entries, the free count and the buffer flags
     - 75%
     - +195.9 ps, met
   * - ``save_req``, ``bank_wr_*``, ``byp_data``, ``byp_be`` and
       ``tag_busy`` (inside a lane)
     - queue and buffer entries, the lane's kill and commit flops, the save
       grant flop, the read arbiter's granted row
     - the undo log's read stage, bank storage, the overlay flop of the read
       stage and the slot flags
     - 100%
     - +773.3 ps into the banks and the macros, met
   * - cross-lane lookup to ready
     - ``s_xl_tag``, ``s_xl_opnd``, ``s_xl_index`` and ``s_kill_*`` through
       the ``lk_*`` lookup of ``dvr_chain``
     - ``s_xl_ready``
     - 38%
     - +130.3 ps, met
   * - cross-lane lookup to the request stage
     - as above
     - the stream and stage flops of ``dvr_xlane``
     - 72%
     - +23.0 ps, met
   * - cross-lane RAW query
     - ``up_word_reg``, ``down_word_reg`` and ``ctx_tag_reg`` of
       ``dvr_xlane`` and ``closed_reg``, through ``raw_ok``
     - ``s_xl_ready``
     - 63%
     - +470.2 ps, met
   * - read-port waits into the cross-lane port
     - ``s_rd_*`` through ``rd_req`` of ``dvr_chain`` and lane 0's
       ``rd_grant``
     - ``wait_reg`` and ``urgent_in_reg`` of ``dvr_xlane``
     - 72%
     - +339.3 ps, met

A read port's ready is its grant, so the request crosses the scoreboard and
lane 0's arbiter to ``s_rd_ready``. The operand select and the fan-out of
``rd_req`` to the lanes take about half of that path, and the arbitration
with the shared grant the rest. ``wr_req`` withdraws the offer flop in a
rollback window or while the restore drain holds the offered tag, and both
holds change with a kill or the drain's end, which the stage does not see a
cycle ahead. ``wr_accept`` is the bank pick itself, so it cannot come from a
flop without moving the acceptance and every chained read a cycle later. The
accept enters the readiness check only at its last AND-OR and the offer
flops at a 2:1 select.

The other failing endpoints of that run start at the issue inputs and end
in flops of ``dvr_slots`` and ``dvr_spec``: the RAW readiness flops
(-74.1 ps), the closed bitmap (-61.6 ps) and the reservation count
(-0.8 ps). They are listed in the README.

Speculation
-----------

The scoreboard decides every speculative event once and sends it to all
lanes from flops. Each lane registers the commit and kill commands again
before they fan out into its queues, buffer and log, so the wires that cross
the block run from flop to flop, and the lanes act on a kill or commit two
cycles after its handshake. Each lane keeps its own undo log (``dvr_undo``),
and all logs hold the same entries. The top takes lane 0's status outputs,
and a bound checker asserts that every lane agrees.

Saves
~~~~~

``dvr_chain`` keeps a touched bitmap per slot over the destination's groups.
A write needs a save when its tag is speculative and uncommitted, the group's
touched bit is clear and a byte is enabled in some lane. The flag
(``wr_save``) and the destination group (``wr_group``) travel with the write
into its bank queue, and the touched bit is set when a write with a byte
enabled in some lane is accepted, so a first write with every element
disabled does not use up the save.
A load return gets its flag (``ld_save``) when it is pushed into the transfer
buffer, which is safe because returns of one (tag, group) leave in arrival
order. The flags are computed from the request fields in parallel with the
acceptance, so they add nothing to the accept path.

A queue head with its save flag set writes in the cycle after its save wins
the bank's read slot, and the read and the write share that bank cycle. The
save is asked for one cycle ahead by the entry that will be the head in the
next cycle: the head itself while it waits, or the entry behind a head that
writes or leaves now. A run of first writes to one bank therefore writes one
per cycle.

1. Cycle s - 1. ``dvr_wrbuf`` raises ``save_req`` for that entry, from flops.
   ``dvr_undo`` picks one save per sub-log, also from flops, leaving out a row
   with a restore pending and a tag rolled back in that cycle. The pick
   competes in ``dvr_rdarb`` for its bank's read slot as one more requester
   with the age rank of its tag. It is never urgent and it loses every tie,
   so an urgent port request always beats it and the 2 x NR bound of the
   read ports holds. A pick that wins (``save_win``) has the bank's write of
   cycle s reserved.
2. Cycle s. The bank reads the head's row and the head writes it. The read
   returns the old word, because a read of the row being written returns the
   old data.
3. Cycle s + 1. The old word leaves the bank's output flop and lands in the
   undo log.

No read request reaches the log's logic ahead of its read stage, since the
pick is made before the arbitration and only the valid bit of the read stage
waits for ``save_win``. The restore drain picks its entry a cycle before the
restore is written, and it skips a cycle in which a save of that entry's bank
is picked (design review finding V5). The pick rather than the win is used so
that the read arbiter stays off the drain's timing. A granted save thus always has its write,
and a (tag, group) never saves twice. Commit clears the save flags of its
tag's queue and buffer entries, and the undo log drops a save whose tag has
committed.

Reservations
~~~~~~~~~~~~

``s_iss_ready`` must not wait for the full reservation count, which counts
the destination's body groups per sub-log. Every aligned run of NSUB words
holds one word of each sub-log, so each sub-log's count is a population
count of one flag per run. The ready is also low in a
cycle with ``s_kill_valid`` high, so no issue is taken in a kill cycle. It compares the smallest room
of lane 0's sub-logs (``reserve_room``, from flops) against a constant table
``RES_BOUND[EMUL]``: the largest count one sub-log can need for a whole
destination register group of that EMUL at any base register, capped at
SUB_DEPTH. The exact counts per sub-log are computed from the bank map in
the issue cycle into flops, and reach the logs as ``reserve_take``,
``reserve_tag`` and ``reserve_need`` one cycle after the handshake, for an
issue without error only. In that cycle the ready compares the room less the
registered need against the bound, so the reservation on its way is counted.
The ERR_UNDO check also ends in a flop. ERR_UNDO is raised when
one exact count exceeds SUB_DEPTH. The cap keeps such an instruction from
waiting forever, since it is taken once every sub-log is empty enough.

Kill and fault
~~~~~~~~~~~~~~

A kill handshake in cycle k is recorded in flops. In cycle k the scoreboard
frees the slots of T and every younger tag in flight, sets the expected tag to
T and latches T, the fault flag and vstart for ``m_rb_*``. In cycle k + 1 it
drives to every lane:

- ``kill_valid``, ``kill_tag``, ``kill_fault`` and ``kill_set`` (T and every
  younger tag that was in flight).
- For a fault, ``kill_group``, the destination group that holds byte
  o = i x EEW / 8 (i / 8 for EEW 1), and ``kill_be``, the lane's slice of the
  bytes of that group from o up.

Each lane registers these, and acts on them in k + 2. It then drops every
queue and buffer entry of a tag in ``kill_set`` and blocks the bank write of
such a head, and a write of such a tag pushed in k + 2 takes its queue slot
and leaves unwritten, except for the faulting tag of a fault, which is in
``kill_set`` but keeps its entries below the fault. The lanes drop its
entries of groups above ``kill_group``, clear the ``kill_be`` bytes of its
entries of ``kill_group`` and clear the save flags of all its entries. An
entry of ``kill_group`` is never dropped, even when the trim leaves it no
byte in this lane, because the lanes must keep the same entries. A head of
the faulting tag that writes in k + 2 writes the trimmed bytes. The undo log
marks its entries restore-pending in the same cycle.

Cycle k + 1 is the registered window (design review finding V1). The lanes
do not know of the kill yet, so a write of a killed tag accepted in k can
enter a queue, a queue head of a killed tag can write its bank untrimmed,
and a save of a killed tag can win its bank. Each such case is undone:

- A write that reaches a bank in k + 1 has its group's old word in the log
  or on its way there. A save that read the bank up to k + 1 lands up to
  k + 2 and turns restore-pending with the live entries, with only the
  ``kill_be`` bytes for the faulting tag's ``kill_group``.
- A save that wins in k + 1 reads the bank in k + 2, while its head is
  dropped or trimmed, so it has nothing to restore. The log drops it.
- A queue entry of a killed tag is dropped in k + 2, before it can write.
- The killed tags' reservations are released in k + 2, the cycle in which
  their last saves land.

Every pending entry is therefore in the log in k + 3. Rollback done
(``rb_done``) follows the log's kill by one cycle, in k + 3, three cycles
after the handshake as before. The scoreboard counts the same window itself
from its kill flop, RB_LATENCY cycles after ``kill_valid``, so the write
hold comes from its own flops and not from the lanes.

While the kill is recorded and until rollback done, no write port is
accepted and no buffer entry leaves (design review finding T1).
``s_iss_ready`` is low over the same span and rises in the cycle after
``rb_done``. ``s_kill_ready`` stays low until ``drain_busy`` falls as well.
Writes of older instructions go on during the drain, behind the restores of
their bank. The issuer continues with T only when ``tag_held[T]`` and
``tag_busy[T]`` are low. ``tag_held`` counts live entries and saves on their
way, not pending ones. A pending entry's rank is fixed at the kill and is not
changed by a new instance of its tag, which saves nothing before the drain
ends.

Older instructions never touch a row with a restore pending: WAW and WAR let
a killed tag write a group only after every older writer has closed it and
every older reader has read it. Instructions issued during the drain are kept
off those rows as a whole rather than row by row:

- ``dvr_spec`` sets ``drain_hold[t]`` in the cycle after an issue of t while
  lane 0's ``drain_busy`` is high, and clears every bit the cycle after
  ``drain_busy`` falls. No kill is taken in between, so the set only grows.
- In ``dvr_chain`` a held tag's read requests are not eligible and show as
  ``rd_hazard``, its cross-lane requests see ``raw_ok`` low, its write-port
  requests are not raised and its buffer entries are not flagged.
- A held tag thus gets no bank read, no bypass overlay, no queue entry and
  no save while a restore is pending. Its undo reservation is taken at issue
  as usual, and the pending entries already count as used.

The hold is a flop, selected by the request tag beside the existing RAW
flop and hazard terms, so it adds one AND to the port paths. The logs'
per-bank pending-row lookup is still used only by their own save path.

A faulting tag's kept entries stay in the transfer buffer after its slot is
freed. Their flag (``tb_clear``) therefore does not test that the slot is in
flight, or such an entry would never leave and ``tag_busy[T]`` would hold
issue for good.

Commit takes the same route. A commit in cycle c reaches the lanes as
``cmt_valid`` and ``cmt_tag`` in c + 1, in order with any kill, and the lanes
act on it in c + 2. A commit that names the tag killed in the same cycle is
ERR_COMMIT and is not sent. The undo log counts a commit's release in the
room of that cycle and no longer holds the committed tag in ``tag_held``, so
the release still shows in ``s_iss_ready`` in c + 3 and a retired tag can be
issued again in the cycle after its slot frees.

Segment operands
~~~~~~~~~~~~~~~~

A segment load or store has nf fields, each a register group of
max(1, EMUL) registers. We number group g of field f as J = f x GPF + g, with
GPF = max(1, EMUL) x WPR. The fields are contiguous, so J is still the group
index of the whole span from the base register, and the bank map, the
hazard offsets, the closed bitmaps and the cross-lane written flag need no
change. Only three things learn of the fields: the body of a destination,
the read order of vs3 and the fault trim.

- ``dvr_body`` takes nf - 1 for the destination and vs3 and returns the
  field step (GPF), the field mask (GPF - 1, or all ones for nf = 1) and the
  end of the last field's body. It widens the EMUL check to nf x max(1, EMUL)
  and the v31 check to the whole span.
- ``dvr_slots`` forms the body bitmap of the destination from the field
  size and the ordinary range, so the gaps between the fields start closed.
  The field and group of every J are constants for each of the four field
  sizes, so each bit is a compare of lo and hi against constants and a
  select by the size. The bitmap leads to ERR_UNDO and from there to the
  slot state written at an issue, which is why no field arithmetic is put
  on it. The
  exact reservation in ``dvr_spec`` counts that bitmap rather than a range.
  The destination's upper bound (``vd_hi_reg``) is the end of the span, so a
  write into a gap passes the range check and is refused as ERR_CLOSED.
- The destination's field mask is kept per slot (``vd_mask_reg``). The byte
  enables of writes and load returns take the group under the mask, and a
  fault sends the mask of T to the lanes as ``kill_mask``. The lanes compare
  every group under ``kill_mask`` with ``kill_group``, so each field keeps its
  elements below i. For nf = 1 the mask is all ones and nothing changes.

vs3 keeps its field, its group inside the field and the field step in flops
beside its pointer. A grant moves the pointer to the same group of the next
field, or, from the last field, to the next group of field 0. The state after
a grant is formed from these flops every cycle, so the grant only selects it,
as it does the pointer plus one of other operands. A read is taken only at
its operand's next group, so ``dvr_slots`` maps the group two reads ahead of
every operand from these flops (``op_after_word`` and its bank and row), and
a grant selects the map. The read ports add no group arithmetic. The end flag follows the pointer as before, because
the last read of a segment operand is the only one at the end of its span.
``op_end_reg`` now also holds while the pointer stays, since the pointer
itself returns to field 0 after the last read.

WAR against a segment vs3 is coarser than group by group. The hazard units
compare a write with the interval [``op_war_ptr``, ``op_hi``), and the
groups still to be read are not one interval in J. We hold every group from
g of the next read up to the end of the span, which covers them, and set the
lower end to the span's end once the operand is read to its end. The lower
end is a flop of its own, so the write acceptance path sees the same compare
as before. Younger writes to fields 1 and up below that g wait until the
operand is read to its end, which costs only when a younger instruction
overwrites a segment store's data while it is being read.

The issue ready keeps its table of bounds and adds seven entries for spans
of 2 to 8 whole registers at any base, plus two copies of the largest, so
the table has sixteen entries and the three-bit EMUL select reads only
defined flags. The span flags are wired into a second table by field count
and field size, which the request selects beside the EMUL flag, and nf
picks one of the two. A span past eight, EMUL 8 or a bad code takes the
largest entry. The field count thus adds one two-way select to the ready
path, and for nf = 1 the ready is the EMUL flag as before.

Lane signals
~~~~~~~~~~~~

These ports are added to ``dvr_lane``. The scoreboard outputs of the same
names go to every lane, except ``kill_be``, which is DBYTES wide at the
scoreboard and 8 bits at a lane.

==============  ====  ======================  ====================================
port            dir   width                   meaning
==============  ====  ======================  ====================================
wr_save         in    NW                      the write needs a save
wr_group        in    NW x GRP_W              destination group J of the write
ld_save         in    1                       the pushed return needs a save
cmt_valid       in    1                       commit, one cycle after the
                                              handshake, registered in the lane
cmt_tag         in    3
kill_valid      in    1                       rollback, one cycle after the
                                              handshake, registered in the lane
kill_tag        in    3                       T
kill_fault      in    1                       the rollback is a fault
kill_set        in    8                       T and every younger tag in flight
kill_group      in    GRP_W                   fault group of T's destination
kill_be         in    8                       lane's restored bytes of it
kill_mask       in    GRP_W                   group J to its field's group g
reserve_ask     in    1                       speculative issue with a
                                              destination offered
reserve_take    in    1                       its handshake
reserve_tag     in    3
reserve_need    in    NSUB x UNDO_CNT_W       exact body groups per sub-log
reserve_room    out   NSUB x UNDO_CNT_W       free entries per sub-log, from flops
rb_busy         out   1                       rollback running
rb_done         out   1                       rollback done, one-cycle pulse
drain_busy      out   1                       restores pending
tag_held        out   8                       the tag has a live undo entry or a
                                              save on its way
perf_drain      out   1                       a restore is written
==============  ====  ======================  ====================================

``tag_busy`` also covers a save of the tag between its grant and its landing,
so a tag is never issued again while a save of its old instance can still
land.

Performance
-----------

Chained stream
~~~~~~~~~~~~~~

The chained stream (vle32, vfmacc.vv, vse32 at LMUL 8 and SEW 32, FMA
latency 4, load returns 20 to 60 cycles after issue in random order) is
measured by ``tb/chain_stream/large/1`` over 20,000 cycles after 3,000 of
warm-up. The FMA takes read ports 0 to 2, one per operand, and each port
reads its operand's groups in order. Ports 1 (loaded operand) and 2
(accumulator) always have a read queued, so each requests in about 96% of
the cycles, and the figure follows the stream's throughput of 64 groups per
iteration. A stall that is not on the load path moves to another cycle of
the same port and does not change the figure.

The throughput is bound by the load port, which takes one return per cycle
and 64 per iteration. It carried 16,256 returns in the 20,000 cycles (81%)
at the second build below, which adds the write port stages, two transfer
buffer entries kept for the oldest open instruction and saves in their
write's bank cycle. The third build keeps entries only for loads, three for
the oldest, and picks each bank's buffer nominee a cycle ahead. The figure
is the share of FMA requesting cycles granted, and the other columns count
the ungranted ones by cause and the load offers refused.

=====================================  =======  ==========  ===============  ========  =======
build                                  granted  RAW loaded  RAW accumulator  conflict  refused
=====================================  =======  ==========  ===============  ========  =======
cross-lane request stage               85.6%    3,296       1,971            3,033     585
write port stages, saves in the write  84.8%    3,582       2,275            2,865     760
entries kept only for loads            86.7%    2,925       1,740            3,079     454
shared bank reads                      86.2%    3,397       3,468            991       733
=====================================  =======  ==========  ===============  ========  =======

The third build grants 50,404 of 58,148 requesting cycles. We traced every
ungranted requesting cycle of the second build, and the third as far as the
shared reads changed it.

- RAW on the loaded operand (3,582 cycles). In 3,251 of them the return
  that the FMA waits for is due at the load unit and its tag may enter the
  transfer buffer, which has seven free entries in most of them, but the
  unit offers another return. The unit picks at random among the ready
  tags, so the next load's returns take about half of the port while the
  FMA reads the oldest load's groups in order. In 156 the return is offered
  in that cycle and in 90 it was taken in that or the previous cycle, which
  is the path to the acceptance pulse. 22 are the load latency and 63 were
  not classified. The cause is the stream's return order.
- RAW on the accumulator (2,275 cycles). In 796 the previous FMA has not yet
  read that group's operands, 669 of them waiting for its loaded operand. In
  336 its result is still in the FMA's four cycles, and in 515 it entered
  the write port stage in that cycle, which is the specified acceptance one
  cycle after the handshake. In 628 the result waits in the FMA unit for
  write port 0, which the third build traces below.
- Bank conflicts (2,865 cycles). 1,336 are lost to the store's port, whose
  tag is older. The store and the next FMA's accumulator read v16 behind the
  same FMA writes, so both turn eligible on one acceptance pulse. 1,529 are
  lost between FMA ports, because port 0, whose operand is never written,
  runs up to two FMAs ahead, or to the lower port number at equal age. None
  is lost to a save. These follow from the age order and the bank map, and
  they are not on the load path.
- Load port refusals (760 offers, and part of 1,322 cycles in which a return
  waits and none is offered). Every refusal in a 5,000-cycle trace was of a
  tag with four or five free entries, all kept for older open instructions,
  most of them FMAs that never use the load port. In one case (cycle
  4,043) load tag 4 was refused with four free entries, two kept for the
  oldest open FMA, one for an older load and one for an older FMA.

With shared bank reads (third row) the store and the next FMA take the
accumulator group together, and 48,818 grants of 57,540 requesting cycles
became 49,139 of 56,995. The figure moves little, because the stream is
still bound by the load port (254 iterations completed in the window
before, 255 after). The FMA now reaches the accumulator group sooner and
waits there on RAW instead.

- Bank conflicts (991 cycles). None is lost to a read of the same word, a
  save or the cross-lane port. The winner is the store's read of an older
  tag (565), a read of an older FMA (781) or a lower port of the same FMA
  (210). A cycle counts twice when the winner shares its word with another
  port, so the three add up to more than 991.
- RAW on the accumulator (3,468 cycles). In 1,407 of them the write that
  closes the group is ready in the FMA unit and not yet taken by write
  port 0, and in 1,341 of those it is the closing half of a split result.
  The testbench's FMA unit sends 10% of its results as two writes, the
  second one to three cycles after the first, and queues the second behind
  the results that followed. Write port 0 takes one write per cycle and was
  ready in all but 4 of the 1,407 cycles. In 602 the write is taken in that
  cycle, which is the specified path to the acceptance pulse, and in the
  others the unit offers a later group's result (728) or the first half of
  another split result (77). This is the cause of the 628 cycles of the
  second build as well. It lies in the stream's FMA unit, not in the block,
  and the stream stays as it is.

We tried a keep rule in which an open instruction other than the oldest
keeps an entry only once it has taken a return into the buffer (design
review finding T3). It raised the figure to 86.0% at seed 1 and from 84.7%
to 86.3% at seed 2, and cut the refusals by a sixth to a quarter. The
younger load then holds more entries behind WAW and WAR, and the load that
the FMA waits for gets one entry in a two-cycle loop. Two variants that
kept more for older loads did no better (85.6% and 85.2% at seed 1), and
the rule was not taken.

The load flag at issue (``s_iss_ld``) replaced it. No FMA keeps an entry, so
the refusals fell from 760 to 454 and RAW on the loaded operand from 3,582
to 2,925 cycles, and the figure rose to 86.7% even though the oldest load
now keeps three entries and a return leaves a cycle later. Of the cycles in
which a return waited at the load unit, its tag was not taken in 366 for the
oldest open load, 594 for the second and 198 for a younger one, against 876,
617 and 533 in the second build. The target is still missed, and the
remaining loss is the stream's order of returns through a single load
port.

Unit ports
----------

dvr_map
~~~~~~~

Combinational.

============  ====  ========  ===========================================
port          dir   width     meaning
============  ====  ========  ===========================================
base_reg      in    REG_W     base register R of the operand
group         in    GRP_W     group J of the operand
word          out   WORD_W    a = R x WPR + J, modulo NWORD
bank          out   BANK_W    (a + skew(R + J / WPR)) mod BANKS
row           out   ROW_W     a / BANKS
============  ====  ========  ===========================================

dvr_body
~~~~~~~~

Combinational.

============  ====  ========  ===========================================
port          dir   width     meaning
============  ====  ========  ===========================================
vsew          in    3         vtype.vsew, assumed legal
vlmul         in    3         vtype.vlmul, assumed legal
vl            in    VL_W      vl
vstart        in    VL_W      vstart
eew           in    3         operand EEW code
elem0         in    1         element-0 operand
is_dest       in    1         destination rule for element 0
base_reg      in    REG_W     base register
fields        in    3         nf - 1, 0 for an operand without fields
err_sew       out   1         EEW reserved or above ELEN
err_emul      out   1         EMUL outside 1/8 to 8, or nf x max(1, EMUL)
                              above 8
err_align     out   1         base not a multiple of EMUL, or the last
                              field past NREGS
body_lo       out   GRP_W+1   first body group of a field
body_hi       out   GRP_W+1   one past the last body group of a field;
                              empty when body_lo >= body_hi
field_step    out   GRP_W+1   GPF, the groups of one field
field_mask    out   GRP_W     GPF - 1, or all ones for nf = 1
span_hi       out   GRP_W+1   one past the last field's body, body_hi
                              when the body is empty
============  ====  ========  ===========================================

dvr_ram
~~~~~~~

Parameters DEPTH and WIDTH (a multiple of 8). Register-file macros are used
where WIDTH is 64 and DEPTH is one of these:

- 32: two fakeregfile_32x46 side by side, 32 bits of the word in each,
- 64: one fakeregfile_64x64,
- a multiple of 128: fakeregfile_128x64 macros stacked in depth.

Flops are used otherwise. Byte enables become the macros' bit mask.

============  ====  ============  =======================================
port          dir   width         meaning
============  ====  ============  =======================================
clk           in    1
rd_en         in    1             read in this cycle
rd_addr       in    log2 DEPTH
rd_data       out   WIDTH         word read in the previous cycle
wr_en         in    1             write at the end of this cycle
wr_addr       in    log2 DEPTH
wr_data       in    WIDTH
wr_be         in    WIDTH / 8     byte enables
============  ====  ============  =======================================

A read of the row written in the same cycle returns the old word.
``rd_data`` holds its value until the next read.

dvr_bank
~~~~~~~~

A ROWS x 64 ``dvr_ram`` with the same ports, named ``rd_en``, ``rd_row``,
``rd_data``, ``wr_en``, ``wr_row``, ``wr_data`` and ``wr_be``, plus
``clk``.

dvr_chain
~~~~~~~~~

``clk``, ``rst_n``, and every issue, commit and kill port of the top with the
top's names. Also:

====================  ====  =================  ==================================
port                  dir   width              meaning
====================  ====  =================  ==================================
rd_valid              in    NR                 top's s_rd_valid
rd_tag                in    NR x 3
rd_opnd               in    NR x 2
rd_group              in    NR x GRP_W
rd_req                out   NR                 valid, tag and operand known,
                                               next group clear of RAW or body
                                               read to its end
rd_drop               out   NR                 ERR_NOTAG or ERR_OPERAND
rd_late               out   NR                 ERR_RANGE or ERR_ORDER, refused
                                               once granted
rd_err_code           out   NR x 4             code for rd_drop or rd_late
rd_hazard             out   NR                 valid, no error, RAW not clear
rd_bank               out   NR x BANK_W        bank of the operand's next group
rd_row                out   NR x ROW_W         row of the operand's next group
rd_age                out   NR x 3             age rank of the tag
rd_share              out   NR x NR            bit q of row p: port q reads
                                               port p's word for another
                                               operand
rd_rival              out   NR x NR            bit q of row p: port q requests
                                               port p's bank
rd_first              out   NR x NR            bit q of row p: port q's age
                                               ranks ahead of port p's
rd_bank_req           out   NR x BANKS         bit c of row p: port p requests
                                               bank c
rd_grant              in    NR                 lane 0's grants (rd_req or
                                               rd_drop)
xl_tag                in    3                  top's s_xl_tag
xl_opnd               in    2                  top's s_xl_opnd
xl_index              in    VL_W               top's s_xl_index
lk_inflight           out   1                  lookup for dvr_xlane, same cycle
lk_xlane              out   1
lk_in_range           out   1                  xl_index inside the register
                                               group
lk_released           out   1
lk_drop               out   1                  tag in this cycle's kill set
lk_written            out   1                  register group clear of RAW in
                                               the last cycle and tag not held
                                               for the drain
lk_base               out   REG_W
lk_eew                out   3
lk_emul               out   2
lk_frac               out   2
raw_tag               in    3                  from dvr_xlane
raw_word              in    2 x WORD_W
raw_ok                out   2                  word clear of RAW and tag not held
                                               for the drain, from flops and raw_*
rel_valid             in    1                  release from dvr_xlane
rel_tag               in    3
rel_opnd              in    2
s_wr_*                in    NW                 top's write ports, s_wr_ready out
wr_req                out   NW                 a stage entry offered to the
                                               bank queues
wr_tag                out   NW x 3             its tag
wr_group              out   NW x GRP_W         its group
wr_bank               out   NW x BANK_W
wr_row                out   NW x ROW_W
wr_age                out   NW x 3
wr_be                 out   NW x DBYTES        byte enables of the whole group
wr_data               out   NW x DLEN
wr_save               out   NW                 the write needs a save
wr_accept             in    NW                 lane 0's accepts of wr_req
wq_count              in    BANKS x 3          lane 0's bank queue fill, from
                                               flops
m_wr_oldest_valid     out   1                  top's port, from a flop
m_wr_oldest_tag       out   3                  top's port, from a flop
m_wr_accept           out   NW                 top's port, from a flop
m_wr_accept_tag       out   NW x 3
m_wr_accept_group     out   NW x GRP_W
ld_valid              in    1                  top's s_ld_valid
ld_tag                in    3
ld_group              in    GRP_W
ld_elem_en            in    DBYTES
ld_last               in    1
ld_push               out   1                  return taken into the buffer
ld_drop               out   1                  return refused with an error
ld_bank               out   BANK_W
ld_row                out   ROW_W
ld_be                 out   DBYTES
ld_save               out   1                  the pushed return needs a save
ld_tag_ready          out   8                  top's m_ld_tag_ready
tb_free               in    4                  lane 0's free buffer entries,
                                               0 to 8
tb_valid              in    8                  lane 0's buffer entries
tb_alloc              in    8
tb_tag                in    8 x 3
tb_group              in    8 x GRP_W
tb_last               in    8
tb_clear              out   8                  entry with WAW and WAR clear and
                                               tag not held, from a flop
tb_leave              in    8                  lane 0's entries leaving
m_ld_accept           out   1                  top's port, from a flop
tag_busy              in    8                  lane 0 holds a write of the tag
head_tag              out   3                  oldest tag in flight
cmt_valid             out   1                  applied commit, from a flop
cmt_tag               out   3
kill_valid            out   1                  accepted kill or fault, from a
                                               flop
kill_tag              out   3
kill_fault            out   1
kill_set              out   8
kill_group            out   GRP_W
kill_be               out   DBYTES             lane l takes bits 8l to 8l + 7
kill_mask             out   GRP_W              field mask of T, from a flop
reserve_ask           out   1                  speculative issue with a
                                               destination offered
reserve_take          out   1                  last cycle's issue without error,
                                               from a flop
reserve_tag           out   3                  from a flop
reserve_need          out   NSUB x UNDO_CNT_W  from a flop
reserve_room          in    NSUB x UNDO_CNT_W  lane 0's free entries per sub-log
rb_busy               in    1                  lane 0's rollback running
rb_done               in    1                  lane 0's rollback done
drain_busy            in    1                  lane 0's drain running
tag_held              in    8                  lane 0's undo entries by tag
err_valid             out   NSRC               top's m_err_valid
err_code              out   NSRC x 4
err_tag               out   NSRC x 3
perf_iss_undo_stall   out   1                  issue held only by the
                                               reservation bound
====================  ====  =================  ==================================

``s_iss_ready``, ``s_wr_ready``, ``rd_*``, ``wr_req`` and ``ld_push`` are low
while ``rst_n`` is low. ``ld_push`` is ``ld_valid & ld_tag_ready[ld_tag]`` for
a return with no error. The top drives ``s_ld_ready = ld_push | ld_drop``,
``m_rb_valid`` from ``rb_done`` and the rollback and drain events from lane
0's ``rb_busy`` and ``perf_drain``.

``tb_clear[e]`` is set in the cycle after entry e held a return clear of WAW
and WAR whose tag the drain did not hold, and was not leaving, or was written
by a push whose tag was in flight, clear of WAW and WAR and not held by the
drain. It is low in the cycle after any cycle in which the rollback holds
the writes.
Every entry that leaves with ``tb_last`` set closes its group, and several
can leave in one cycle. The slot flags, closed bitmaps, operand pointers and
RAW flops are reset, while register numbers, maps and body bounds are not.

The issue checks and the slot contents sit in ``dvr_slots``. It holds the
``dvr_body`` instances, VLMAX, the error code priority and the maps of the
first two groups of every operand, and it keeps the destination and operand
registers (``vd_*_reg``, ``closed_reg``, ``ld_last_reg`` and ``op_*_reg``)
with their updates at issue, read grant, closing write or return and
cross-lane release. ``dvr_chain`` keeps the slot flags, age and head, and
reads the slot contents under the same register names for its lookups and
checks.

The expected slot's payload registers (register numbers, EEW, bounds, maps,
the closed bitmap and the RAW flops) are loaded whenever an issue request is
present and the slot is free, not held by the lanes and not busy in a port
stage (``iss_fill``). Their enable thus comes from flops and ``s_iss_valid``
alone, and not from the issue checks. Every reader of them is gated by the
slot being in flight, and an issue that fires always loads them again. Only
the slot flags, the operand enables, holds and pointers, the segment field
count and ``ld_last_reg`` wait for the issue to fire. The head's next value
is scanned over the slots that stay without the issue, because the issued
slot is the youngest and the expected tag already names it when no older
slot stays.

The speculation logic sits in ``dvr_spec``. ``wr_req`` is forced low, and
``tb_clear`` a cycle later, while a kill is recorded and while ``rb_busy`` or
``rb_done`` is high, so the hold covers the cycle of rollback done. Both hold signals are
flops, which keeps the kill off the write-accept path. A kill of T frees T
and every younger slot in the handshake cycle, and a load return of such a
tag that is refused in that cycle is not reported. A write or return of such
a tag that is accepted in that cycle enters its queue and is dropped by the
lanes in the next cycle, when ``kill_set`` arrives.

A cross-lane operand is kept in the operand table like a read-port operand,
with ``op_en`` low, so the read ports refuse it with ERR_OPERAND. Two more
flags (``op_xlane_reg`` and ``op_hold_reg``) and its EEW, EMUL and fraction
codes serve the lookup. At issue its pointer is set to 0 and its upper bound
to the size of the register group (WPR << EMUL), and the hold flag is set.
The WAR checks of the write ports and of the transfer buffer then take
``op_en | op_hold``, so the operand holds every younger writer of any group
of its register group until ``rel_valid`` clears the hold flag. A kill frees
the slot, which ends the hold as well. A held operand keeps its slot from
retiring.

``raw_ok`` runs on ``dvr_ready`` as two more checks, with the older-slot row
of ``raw_tag``. Unlike the read-port checks they are answered in the same
cycle and do not take this cycle's closing accepts, so a closing write
accepted in cycle c clears ``raw_ok`` in c + 1, from ``closed_reg``.

``op_written_prev_reg`` holds a flag per operand, set when no older slot in
flight had an open group inside the operand's register group in the
previous cycle. For every pair of operand and older slot, each register of
the slot's destination is compared with the operand's registers, and the
groups of a matching register below the operand's count per register are
ANDed with the open groups of ``closed_reg``. The flag is formed from the
slot flops alone and is low for a slot that is not yet valid, so a closing
write accepted in cycle c sets it in c + 2 and an operand issued in cycle c
has it from c + 2 at the earliest. Release 1.0 computed it from the next
slot contents, a cycle earlier. That put the transfer buffer's pick and the
issue request in front of an AND-OR over NSLOT x NGRP groups, and the flat
build missed the clock by 378.5 ps on it (``make synth SYNTH_KEEP=``). The
far window that waits for the flag is taken a cycle later (Cross-lane reads
in the specification).

The reservation bound is a sixteen-entry table, one per EMUL of 1, 2, 4
and 8 and of 1/2, 1/4 and 1/8, built at elaboration by a constant function
over every aligned base register, then the segment spans of the section on
segment operands. A fractional group counts the first WPR / 2 ** k groups
of its register, and at least one. Each entry is compared with every
sub-log's room, less a reservation still on its way, so the request only
selects one of sixteen flags. A mask or element-0 destination uses the EMUL 1
entry and a reserved code the EMUL 8 entry. The exact counts come from one bank map per destination group and a
count per sub-log.

dvr_wrport
~~~~~~~~~~

``clk``, ``rst_n``, one write port of the top with the top's names without
the port index, and:

====================  ====  =================  ==================================
port                  dir   width              meaning
====================  ====  =================  ==================================
valid                 in    8                  slots in flight
older                 in    8 x 8              row t: slots older than tag t
rank                  in    8 x 3              age rank of every tag
head_next             in    3                  oldest slot that does not retire
                                               in this cycle
vd_*                  in    8 x field          destination fields of the slots
closed                in    8 x NGRP           closed groups of the slots
op_war                in    32                 operands that hold younger writers
op_base, op_ptr,      in    32 x field         their registers, pointers and
op_hi                                          bounds
oldest_valid          in    1                  the scoreboard's oldest open tag,
oldest_tag            in    3                  from flops
kill_free             in    8                  slots freed by this cycle's kill
write_hold            in    1                  rollback holds the writes
drain_hold            in    8                  tags held by the restore drain
wq_count              in    BANKS x 3          lane 0's bank queue fill, from
                                               flops
wr_req                out   1                  a write is offered, from a flop
                                               and the holds
wr_tag, wr_group,     out   field              the offered write, from flops
wr_last, wr_word,
wr_bank, wr_row,
wr_be, wr_data
wr_age                out   3                  age rank of its tag, from a flop
wr_accept             in    1                  lane 0 took the offer
wr_drop               out   1                  an entry is refused, of a tag not
                                               killed in this cycle
wr_drop_code          out   4
wr_drop_tag           out   3
busy                  out   8                  tags with a write in the stage
accept_valid          out   1                  last cycle's accept, from flops
accept_tag            out   3
accept_group          out   GRP_W
====================  ====  =================  ==================================

``s_wr_ready`` depends on the request only through ``s_wr_tag``. Reset clears
the entries and the acceptance pulse, and the entries' fields are not reset.

dvr_rdarb
~~~~~~~~~

``clk``, ``rst_n`` and:

====================  ====  ===============  ====================================
port                  dir   width            meaning
====================  ====  ===============  ====================================
rd_req                in    NR               from dvr_chain
rd_drop               in    NR
rd_err_code           in    NR x 4
rd_bank               in    NR x BANK_W
rd_row                in    NR x ROW_W
rd_age                in    NR x 3
rd_share              in    NR x NR          same-word port pairs
rd_rival              in    NR x NR          same-bank requests
rd_first              in    NR x NR          age order of port pairs
rd_bank_req           in    NR x BANKS       one-hot bank requests
rd_grant              out   NR               grants, stage 1
xl_req                in    2                from dvr_xlane, requesters NR and
                                             NR + 1
xl_bank               in    2 x BANK_W
xl_row                in    2 x ROW_W
xl_grant              out   2                always xl_req, stage 1
xl_rd_data            out   2 x 64           merged word, t + 3, no valid
save_req              in    BANKS            save picked by dvr_undo for the
                                             bank's next queue head
save_row              in    BANKS x ROW_W
save_age              in    BANKS x 3        age rank of the save's tag
save_win              out   BANKS            the save won its bank, stage 1
bank_rd_en            out   BANKS            stage 2 bank reads, ports and saves
bank_rd_row           out   BANKS x ROW_W
bank_rd_data          in    BANKS x 64       registered bank output, stage 3
byp_row               out   BANKS x ROW_W    row read in stage 2
byp_data              in    BANKS x 64       overlay from dvr_wrbuf, stage 2
byp_be                in    BANKS x 8
resp_valid            out   NR               response, t + 3
resp_data             out   NR x 64
resp_err              out   NR
resp_err_code         out   NR x 4
====================  ====  ===============  ====================================

The two cross-lane requesters are numbered NR and NR + 1. They win their
banks outright, because they come from the cross-lane request stage, which
cannot wait, and they never name one bank in one cycle. They go through the
same bank read and overlay as the ports, their merged words come from the
response register in t + 3, and ``dvr_xlane`` tracks which of them is
valid.

The save of bank b is one more requester of bank b. It ranks as a port
request that has never waited and comes after every port, so it loses every
tie and never beats an urgent request. A bank won by a save is read in stage 2 at ``save_row`` and steers
no port, and the old word is on ``bank_rd_data`` in stage 3, where the undo
log takes it. ``save_win`` depends on the read requests of the same cycle,
like ``rd_grant``, and it goes only into flops: the log's read stage, the
write buffer's grant flop and stage 1.

The wait bounds are as follows.

- Ports alone: a port request waits at most 2 x NR - 2 cycles.
- With saves: a save can take the bank only while a request is not yet
  urgent, which adds one cycle, so 2 x NR - 1.
- With cross-lane requests: the stage stops while a port request would be
  urgent by the stage's last grant (see ``dvr_xlane``), so its grants, like
  the saves, fall in the first NR cycles of a wait, and every port request
  is still granted by a wait of 2 x NR - 1.

The bound checker asserts this last figure for every requester
(``a_wait_bound``), together with the priority order, and checks that every
cross-lane request is granted (``a_xl_granted``) and that A and B name
different banks (``a_xl_distinct_banks``).

dvr_wrbuf
~~~~~~~~~

``clk``, ``rst_n`` and:

====================  ====  ===============  ====================================
port                  dir   width            meaning
====================  ====  ===============  ====================================
wr_req                in    NW               from dvr_chain
wr_tag                in    NW x 3
wr_bank               in    NW x BANK_W
wr_row                in    NW x ROW_W
wr_age                in    NW x 3
wr_be                 in    NW x 8           this lane's byte enables
wr_data               in    NW x 64          this lane's data
wr_accept             out   NW
wq_count              out   BANKS x 3        writes in each bank queue, from
                                             flops
ld_push               in    1                from dvr_chain
ld_tag                in    3
ld_group              in    GRP_W
ld_last               in    1
ld_bank               in    BANK_W
ld_row                in    ROW_W
ld_be                 in    8
ld_data               in    64
tb_free               out   4                free entries, from flops
tb_valid              out   8                entry holds a return
tb_alloc              out   8                entry written by this cycle's push
tb_tag                out   8 x 3            tag of each entry
tb_group              out   8 x GRP_W        destination group of each entry
tb_last               out   8                entry closes its group
head_tag              in    3                oldest tag in flight, from dvr_chain
tb_clear              in    8                hazard flags, flops in dvr_chain
tb_leave              out   8                entries accepted into a bank queue
tag_busy              out   8                a queue or buffer entry of the tag
bank_wr_en            out   BANKS
bank_wr_row           out   BANKS x ROW_W
bank_wr_data          out   BANKS x 64
bank_wr_be            out   BANKS x 8
byp_row               in    BANKS x ROW_W    from dvr_rdarb
byp_data              out   BANKS x 64       queued bytes of that row
byp_be                out   BANKS x 8
wr_save               in    NW               the write needs a save
wr_group              in    NW x GRP_W       destination group J of the write
ld_save               in    1                the pushed return needs a save
cmt_valid             in    1                commit, from the scoreboard
cmt_tag               in    3
kill_arriving         in    1                rollback, one cycle before
                                             kill_valid
kill_valid            in    1                rollback, from the scoreboard
kill_tag              in    3
kill_fault            in    1
kill_set              in    8
kill_group            in    GRP_W
kill_be               in    8                this lane's restored bytes
kill_mask             in    GRP_W            compares groups within their field
save_req              out   BANKS            the next cycle's head asks for a
                                             save
save_tag              out   BANKS x 3
save_row              out   BANKS x ROW_W
save_group            out   BANKS x GRP_W
save_age              out   BANKS x 3        age rank of its tag
save_grant            in    BANKS            the save won its bank, the head
                                             writes in the next cycle
restore_valid         in    BANKS            restore offered by dvr_undo
restore_row           in    BANKS x ROW_W
restore_data          in    BANKS x 64
restore_be            in    BANKS x 8
restore_ready         out   BANKS            the restore is written now
====================  ====  ===============  ====================================

Every queue and buffer entry carries its save flag and destination group. A
head without its flag writes the bank in the cycle it reaches the head. A head
with its flag waits, and the queue behind it waits, until its save is
granted, and then writes and leaves in the next cycle, which is the cycle the
save reads the old word. ``save_req`` names the entry that will be the head
in the next cycle: the head when it stays, or the entry behind it when the
head writes or leaves now. The save of a head that stays for its save is
thus asked for again, and the save of the next entry is asked for while the
head writes, so saved writes follow each other at one per cycle. An entry
that enters an empty queue asks in the cycle after and writes one cycle
later. A restore offered by ``dvr_undo`` is written ahead of the head. The
log never offers one in a granted head's write cycle, so ``restore_ready``
is high whenever a restore is offered, and the low ``restore_ready`` after a
grant only guards that rule.

Commit clears the save flags of its tag. A kill drops every entry of a tag in
``kill_set`` and blocks the bank write of such a head in that cycle. For the
faulting tag of a fault, entries of groups above ``kill_group`` are dropped,
entries of ``kill_group`` lose their ``kill_be`` bytes (in the head's write of
that cycle as well), and every save flag is cleared. The same rules apply to a
write or return pushed in that cycle. A dropped load push takes no buffer
entry, so ``tb_alloc`` stays low for it. A dropped write push takes its queue
slot as an empty entry, because its kill is looked up beside the bank pick
and reaches only the entry's valid bit. A dropped queue entry keeps its place
until it reaches the head and leaves in one cycle without a write. These
inputs come from the lane's own registers, and ``kill_arriving`` is the
scoreboard's ``kill_valid`` before the lane registers it.

``save_req`` is not raised for an entry dropped in that cycle or whose flag
that cycle's commit or fault clears. ``tag_busy`` also covers a granted save
until the cycle it lands, two cycles after the grant, under the tag of the
head that was written with it.

``tag_busy``, ``tb_valid``, ``tb_tag``, ``tb_group``, ``tb_last`` and
``restore_ready`` depend only on flops. Each bank's buffer nominee is a flop
picked in the previous cycle, and only the write ports, ``kill_arriving``
and ``kill_valid`` gate it in its own cycle. ``tb_alloc`` depends on ``ld_push``,
the kill inputs and flops, and ``save_req`` on the kill, commit and restore
inputs and flops. ``tb_leave`` depends on the write-port requests of the same cycle. An
accepted write enters its bank queue at the end of the cycle and a pushed
return enters the buffer at the end of the cycle. Several entries can leave in
one cycle, one per bank.

dvr_lane
~~~~~~~~

Structural. It takes the broadcast control inputs of ``dvr_rdarb``,
``dvr_wrbuf`` and ``dvr_undo`` with the lane's own 8-bit slice of every
byte-enable bus and its own 64-bit slice of every data bus, and returns the
outputs of the three units. The ports of table "Lane signals" go to
``dvr_wrbuf`` and ``dvr_undo`` under the same names. Banks are instances
``g_bank[b].u_bank`` and units are ``u_rdarb``, ``u_wrbuf`` and ``u_undo``.
The top names lanes ``g_lane[l].u_lane``.

The lane registers ``cmt_valid``, ``cmt_tag`` and the kill inputs once
(``cmt_valid_reg``, ``kill_valid_reg`` and so on, reset for the valid bits),
and ``dvr_wrbuf`` and ``dvr_undo`` take only the registered copies. The save
request of the next head of each queue goes to ``dvr_undo``, whose pick
(``save_pick``) goes to ``dvr_rdarb`` as its ``save_req``. The arbiter's
``save_win`` goes back to the log's read stage and to ``dvr_wrbuf`` as
``save_grant``. A pick that loses its bank is asked for again in the next
cycle. The bank outputs feed both the read stage 3 and the undo log's
``save_data``, and the restores of the log go to the bank write path of
``dvr_wrbuf``. ``reserve_fit``, ``reserve_over`` and ``perf_stall`` of
``dvr_undo`` are not used in the lane, because the scoreboard forms issue
readiness and ERR_UNDO from ``reserve_room``.

dvr_undo
~~~~~~~~

One undo log per lane keeps the old words that speculative writes overwrite
and writes them back after a kill or a fault. It has NSUB sub-logs of
SUB_DEPTH entries, and bank b saves into sub-log b mod NSUB. The old word of
an entry is kept in the sub-log's ``dvr_ram`` (SUB_DEPTH x 64, one read and
one write port, two rows when SUB_DEPTH is 1). The tag, bank, row, destination
group J and state of every entry are flops, so each lookup below is a compare
of all entries in parallel. An entry is free, live or restore-pending, and a
free one is taken from the bitmap, lowest index first. All lanes take the same
control inputs and keep the same entries. Only the saved words and the restore
byte enables differ.

With every speculative issue that has a destination, the scoreboard sends the
number of body groups whose bank falls in each sub-log (``reserve_need``).
``reserve_over`` is high when one count exceeds SUB_DEPTH, which is ERR_UNDO,
and ``reserve_fit`` when every count fits the room of its sub-log. At the
handshake (``reserve_take``) the counts are kept per tag and sub-log, and the
tag is open until its commit or rollback. A save that lands live turns one
reserved entry into a live one, and commit, kill and fault release the rest.
The room of a sub-log is SUB_DEPTH less its live and pending entries and its
reservations. It is registered, so an entry freed in one cycle shows in the
room two cycles later, while a reservation made in one cycle is already
counted in the next. The room is therefore a lower bound, and a save never
waits for space. A commit is the exception: its live entries and its
reservations are left out of the count in the commit's own cycle, because
the commit reaches the log two cycles after its handshake and the release
must show in the third.

The queue entry that will write its bank in the next cycle raises
``save_req`` with its tag, row and group when its write needs a save. We pick
one save per sub-log and cycle (``save_pick``), from flops only, and banks
that share a sub-log take turns, the turn moving on at every pick. No save is
picked for a row with a restore pending or for a tag in ``kill_set`` of that
cycle. The read arbiter then decides whether the pick wins its bank's read
slot, and ``save_win`` sets the valid bit of the read stage, whose other
fields take the pick in any case. A save that wins in cycle s - 1 reads its
row in cycle s while the head writes it, so the read returns the old word,
and the word arrives on ``save_data`` in s + 1. The save then lands live in
the lowest free entry. It is dropped if its tag has committed or is not
open.

``kill_valid`` is a rollback that the scoreboard has accepted, registered in
the lane, two cycles after the handshake. ``kill_set`` holds T and every
younger tag in flight. In that cycle every live entry of those tags turns
restore-pending, and so does the save that lands in that cycle, whose head
wrote the bank before the lanes knew of the kill. The save that reads its
bank in that cycle is dropped, because its head is dropped or trimmed in the
same cycle and has written nothing it would restore. For a fault of T at
element i the scoreboard also sends the group that holds byte i x EEW / 8 of
T's destination (byte i / 8 for EEW 1) as ``kill_group``, and as ``kill_be``
this lane's slice of that group's bytes from that byte up. It forms both like
the write byte enables, so the lanes need no lane number. T's entries of
lower groups are freed, since those bytes are now permanent, and T's entry of
``kill_group`` restores only the ``kill_be`` bytes.

Rollback done (``rb_done``) comes one cycle after ``kill_valid``, when every
entry of the rollback is pending, and ``rb_busy`` covers both cycles. From
then on each sub-log reads one pending entry per cycle from its RAM, youngest
tag first (the highest rank tag - T mod 8), and offers it to its bank in the
next cycle. Every entry keeps its rank in a flop, written at the landing and
recounted at each kill, so the pick does not wait for the subtraction or the
fan-out of the kill tag. No entry is offered after a cycle in which a save of its bank is
picked, since a pick that wins has the bank's next write. The skip gates only
the output stage, and the RAM read goes ahead, so it stays off the RAM's read
enable. A restore is held until
``restore_ready``, and its entry is freed when it is taken. Its byte enables
leave out the bytes that an older pending restore of the same word will
write, so every byte ends with its oldest saved value. With ``restore_ready``
high and no save picked in a bank of the sub-log, the drain takes as many
cycles as the most crowded sub-log has restores. Reads never meet a row with
a restore pending, as section "Speculation" shows, so the log offers them no
lookup. Its own save pick still checks the row of every save against the
pending entries.

The neighbouring units must keep these rules:

- The write queues drop the queued writes of rolled-back tags at the kill.
  At a fault they trim T's writes to the bytes below i and clear their save
  requests, and at a commit they clear the save requests of its tag.
- A head that needs a save writes only in the cycle after its save wins,
  and then it does write unless it is dropped. No other head writes while
  its bank is offered a restore.
- ``save_win`` implies ``save_pick`` of the same bank.
- A kill is sent only while ``rb_busy`` and ``drain_busy`` are low, and a
  faulted tag is issued again only once its ``tag_held`` bit is low.
- A tag issued again while entries of its old instance are pending asks for
  no save until the drain ends.

Reset clears every control flop and leaves the RAMs as they are, so a rollback
or a drain cut by reset is abandoned. ``save_pick`` depends on ``save_req``,
``save_tag``, ``save_row`` and the kill inputs of the same cycle,
``reserve_fit``, ``reserve_over`` and ``perf_stall`` on the reservation
inputs, ``perf_drain`` on ``restore_ready``, ``rb_busy`` on ``kill_valid``
and ``tag_held`` on the commit inputs.
Every other output comes from flops. Counts are UNDO_CNT_W = max(GRP_W,
log2 SUB_DEPTH) + 1 bits wide.

====================  ====  =====================  ===================================
port                  dir   width                  meaning
====================  ====  =====================  ===================================
clk                   in    1
rst_n                 in    1
reserve_ask           in    1                      speculative issue with a
                                                   destination offered
reserve_take          in    1                      its issue handshake
reserve_tag           in    3                      its tag
reserve_need          in    NSUB x UNDO_CNT_W      body groups per sub-log
reserve_room          out   NSUB x UNDO_CNT_W      free entries per sub-log, lower
                                                   bound
reserve_fit           out   1                      every need fits its room
reserve_over          out   1                      a need exceeds SUB_DEPTH
cmt_valid             in    1                      commit
cmt_tag               in    3
kill_valid            in    1                      accepted kill or fault
kill_tag              in    3                      T
kill_fault            in    1                      the rollback is a fault
kill_set              in    8                      T and every younger tag in flight
kill_group            in    GRP_W                  fault group of T's destination
kill_be               in    8                      this lane's restored bytes of it
kill_mask             in    GRP_W                  compares groups within their field
rb_busy               out   1                      rollback running, the rollback
                                                   performance event
rb_done               out   1                      rollback done, one-cycle pulse
drain_busy            out   1                      an entry is pending
save_req              in    BANKS                  next cycle's queue head needs a
                                                   save
save_tag              in    BANKS x 3
save_row              in    BANKS x ROW_W
save_group            in    BANKS x GRP_W          destination group J of the write
save_pick             out   BANKS                  save picked, to the read arbiter
save_win              in    BANKS                  the pick won its bank, the head
                                                   writes in the next cycle
save_data             in    BANKS x 64             bank read data, two cycles
                                                   after the win
restore_valid         out   BANKS                  restore offered
restore_row           out   BANKS x ROW_W
restore_data          out   BANKS x 64
restore_be            out   BANKS x 8
restore_ready         in    BANKS                  the bank write path takes it
tag_held              out   8                      the tag has a live entry or a save
                                                   on its way
perf_stall            out   1                      reserve_ask held by a full sub-log
perf_drain            out   1                      a restore is written
====================  ====  =====================  ===================================

dvr_xlane
~~~~~~~~~

The cross-lane port reads a DLEN-bit window that starts at byte
o = i x EEW / 8 of an operand's register group (i / 8 for EEW 1). The window
covers group G = o / DBYTES and, when o is not a multiple of DBYTES and
G + 1 is inside the register group, group G + 1 as well. The register group
holds EMUL x VLEN / 8 bytes, with EMUL taken as 1 for EEW 1, and spans
NG = WPR x EMUL groups. A fractional EMUL can leave less than one group
(EMUL 1/8 is 4 bytes at small). NG is then 1 and the register group ends
inside group 0, so such an operand never has an upper group. Every lane
reads its word of each new group through its own read arbiter, and
``dvr_xlane`` gathers the words of all lanes and shifts the window into
place in a stage of its own. One unit serves the block, next to the
scoreboard.

Request stage
^^^^^^^^^^^^^

A request is taken into a one-entry stage at the handshake. In that cycle
the unit decodes it from the index and the operand lookup: the byte offset,
G, whether G + 1 is needed, and the word, bank and row of each new group.
The stage asks for those banks in the next cycle, and the lanes grant them
ahead of every read port and save, so the stage never waits and the
response keeps a fixed latency. ``xl_req``, ``xl_bank`` and ``xl_row`` are
stage flops. The bank and row flops load in every cycle but the first of a
same-bank pair, since they count only under a request, so the ready does
not reach their enable.

The bank of group g of register r is (offset(r) + g) mod BANKS, where
offset(r) is the bank of the register's group 0. The offsets are constants
of the map, one per register, so the decode adds a few bits to a table
entry instead of forming the skew.

Near windows
^^^^^^^^^^^^

The unit keeps one stream: the tag and operand of the last window it took,
the operand's base register, EEW and group count, and the upper group H of
that window (its only group when it had one). The words of H stay in a
register at the shift stage. The word addresses of H - 1 and H + 1 are kept
in flops, and their banks and rows are formed from those flops when a near
window is taken. A request of the same tag and operand whose group G is
H - 1, H or H + 1 (a near window) then needs at most one new group, always
H - 1 or H + 1:

=======  ===========  ==========  =========  ======
G        upper group  new group   requester  next H
=======  ===========  ==========  =========  ======
H        not needed   none                   H
H        needed       H + 1       A          H + 1
H - 1    not needed   H - 1       B          H - 1
H - 1    needed (H)   H - 1       B          H
H + 1    not needed   H + 1       A          H + 1
=======  ===========  ==========  =========  ======

The stream's EEW is fixed, so the near compare is an equality of the index
bits that form G with H - 1, H and H + 1 shifted into index position. The
shifts run on the stream flops and are done long before the index arrives.
When a near window is taken, the candidate words for the next H come from
the words of H - 2, H and H + 2, formed from flops. Every other request (the
first of a stream, a gather element, a jump or another operand) is a far
window. Taking it moves the stream to its tag and operand, with its upper
group as H and the words on either side of H as the candidates. Whether the
window needs G + 1 is known last in the decode, so the words of G - 1 to
G + 2 are all formed and that flag only selects among them.

Ready
^^^^^

``s_xl_ready`` is high when the stage is free, the request's groups are
clear of RAW and no read-port request of the lane is about to turn urgent:

- A near window needs its new group's readiness, ``raw_ok`` of the
  candidate, which the scoreboard answers from flops for the candidate words
  (also flops). A window of held groups needs nothing.
- A far window needs ``lk_written``, a flag per cross-lane operand that the
  scoreboard registers from its slot flops: every group of the register
  group was clear of RAW in the previous cycle.
- A refused request needs nothing.

No older writer can reopen a group, so a group clear at the handshake is
still clear when its bank is read, and the stage's requests go to the
lanes without a RAW check. The ready thus depends on the request only
through the lookup, the error compares and the near compare. The range
check (``lk_in_range``) is the last of them to settle, so the ready is
formed for an index inside the register group and the range check only
selects between that answer and the one for a refused request.

The stage is busy in the cycle after a far window whose two groups lie in
one bank (design review finding R2). Such a window asks for G in the first
cycle and for G + 1 in the second, so its last grant comes two cycles after
the handshake. The map gives same-bank neighbours only at some shapes. At
one lane and two banks (lane1) they are the boundaries after v0, v2, v3, v4,
v6, v8, v10, v11, v12, v14, v15, v16, v18, v19, v20, v22, v24, v26, v27,
v28 and v30, so every even-to-odd one and five odd-to-even ones. At wide it
is the boundary after v15. Large, small and elen32 have none. A register
group never spans v15 and v16, since both are aligned to every EMUL, so a
window never needs that pair. Two groups inside one register always lie in
different banks, so the unit marks the boundaries with a constant flag per
register (``pair_after``) and finds a pair without comparing banks.

Read-port bound
^^^^^^^^^^^^^^^

A stage request beats every read port, so the stage must stop early enough
that no port is beaten once it is urgent. A port request can lose every
cycle of its first NR, and once urgent only to the other urgent ports, at
most NR - 1 of them, so it is granted within 2 x NR - 1 cycles as long as
no stage grant falls on or after its urgent cycle. The stage therefore
stops while a read-port request would be urgent by the request's last
grant: a request that reads no bank stops while one has waited NR cycles,
a near window with a new group at NR - 1, and a far window at NR - 2,
because it may be a same-bank pair. The unit keeps its own copy of the
lane's wait counts from ``rd_req`` and lane 0's ``rd_grant``, so the stop
comes from flops (``urgent_in_reg``).

Stopping every request only at NR, as the specification (Cross-lane reads)
states, is not enough. The read arbiter's unit test with a full-rate stage
that stopped there saw a port wait 2 x NR cycles at small. The unit test of
``dvr_xlane`` and ``dvr_xlane_chk`` check the rule above.

Response
^^^^^^^^

A window taken in cycle t asks for its banks in t + 1 (G + 1 of a same-bank
pair in t + 2). The lanes merge the bypass overlay and return the words
three cycles after the grant. Words granted in t + 1 wait a cycle in a
register, so the shift stage in t + 5 has every group, and the response is
valid in t + 6 (XL_LATENCY) from flops, the latency of a same-bank pair.
Bytes past the end of the register group are zero. When the group ends at a
group boundary, no upper group is read there and the shifter fills with
zeros. When a fractional group ends inside group 0, the lower group is
ANDed with a byte mask at the shift stage. The held register takes the
upper group (or the masked lower group) of every window that is not
refused.

A refused request is answered at the same latency with zero data,
``m_xl_err`` and the first code that applies, in this order: ERR_NOTAG,
ERR_OPERAND (not declared, or declared without the cross-lane flag),
ERR_RANGE (byte o at or past the end of the register group) and ERR_ORDER
(the operand was released). It leaves the stream alone. A request must be
held unchanged until it is taken, unless its tag is killed.

The request with ``s_xl_last`` ends the stream. The release (``rel_valid``
with the tag and operand) comes with its last grant, in t + 1, or t + 2 for
a pair, and the scoreboard clears the hold flag at the end of that cycle.
Like the bank requests, the release is set a cycle ahead into a flop.
A younger write is thus accepted no earlier than the bank read of the last
grant and never reaches it through the bypass. The stage itself refuses a
request of the same operand in t + 1 with ERR_ORDER, because the release of
a pair has not reached the lookup then. ``kill_valid`` ends the stream.
Windows already taken still read their banks and are answered.

Scoreboard hooks
^^^^^^^^^^^^^^^^

The scoreboard provides the following.

- Operand lookup for ``s_xl_tag`` and ``s_xl_opnd`` in the same cycle, as
  for a read port: ``lk_inflight``, ``lk_xlane`` (declared with the
  cross-lane flag), ``lk_in_range``, ``lk_released``, ``lk_written``,
  ``lk_base``, ``lk_eew``, ``lk_emul`` (log2 of the registers in the group,
  0 for a fraction and for EEW 1) and ``lk_frac`` (log2 of 1 / EMUL for a
  fraction, 0 otherwise). ``lk_released`` is high once the hold flag is
  clear, and also in the cycle of a ``rel_valid`` that names the same tag
  and operand.
- ``lk_in_range``, high when ``s_xl_index`` lies inside the operand's
  register group. The element count of a register group is a power of two,
  2 ** n, so the check needs no byte offset. Each operand forms its n from
  its EEW, EMUL and fraction flops and tests the index against it, and the
  lookup selects one answer. Release 1.0 decoded the range from the
  looked-up fields, and that decode after the tag's select missed the
  output budget of ``s_xl_ready``.
- ``lk_written`` comes from a flop per cross-lane operand, formed from
  ``closed_reg`` and the slot flops: no older slot in flight had an open
  group inside the operand's register group in the previous cycle. The
  lookup ANDs it with the restore-drain hold of the tag.
- ``lk_drop``, high when the request's tag is in the set killed by this
  cycle's kill handshake. The request is neither taken nor answered.
- RAW readiness of two query words. ``raw_ok[k]`` is high when no older
  instruction in flight has ``raw_word[k]`` in an open destination group. It
  depends only on flops, so a closing write accepted in cycle c is seen in
  c + 1, as at the read ports.
- The hold. A cross-lane operand blocks every younger writer of its register
  group from issue until its release or a kill, as a read-port operand that
  has not been read to its end. At a fractional EMUL the hold covers the
  whole register.
- ``kill_valid`` is the rollback the scoreboard sends to the lanes one cycle
  after the kill handshake.

Ports
^^^^^

``clk``, ``rst_n``, the cross-lane port of the top with the top's names, and:

====================  ====  ===============  ====================================
port                  dir   width            meaning
====================  ====  ===============  ====================================
lk_inflight           in    1                lookup of s_xl_tag, same cycle
lk_xlane              in    1                operand declared cross-lane
lk_in_range           in    1                s_xl_index inside the register
                                             group
lk_released           in    1                operand's last request taken
lk_drop               in    1                tag killed in this cycle
lk_written            in    1                register group clear of RAW in
                                             the last cycle
lk_base               in    REG_W            base register
lk_eew                in    3                EEW code
lk_emul               in    2                log2 of the registers in the group
lk_frac               in    2                log2 of 1 / EMUL for a fraction
raw_tag               out   3                reader of the query words, flops
raw_word              out   2 x WORD_W       H + 1 and H - 1, flops
raw_ok                in    2                query word clear of RAW, early
rel_valid             out   1                release, with the last grant,
                                             flop
rel_tag               out   3
rel_opnd              out   2
kill_valid            in    1                rollback, cycle after the handshake
rd_req                in    NR               read requests, for the wait counts
rd_grant              in    NR               lane 0's read grants
xl_req                out   2                requests A and B, flops
xl_bank               out   2 x BANK_W       banks, flops
xl_row                out   2 x ROW_W        rows, flops
xl_rd_data            in    2 x DLEN         words of every lane, grant + 3
====================  ====  ===============  ====================================

``s_xl_ready`` depends on the request through the lookup, the error
compares and the near compare. Every other output comes from flops. Reset
clears the stream, the stage, the wait counts and the response pipeline,
and while ``rst_n`` is low the ready, the requests and the response valid
are low.
