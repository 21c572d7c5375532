Dravite-VRF load-store unit specification
=========================================

The load-store unit (``dvr_lsu``) executes the RVV 1.0 vector loads and
stores of the vector unit that the register file serves: unit-stride,
strided and indexed accesses, their segment forms, whole-register and mask
accesses, and fault-only-first loads. It takes the same speculative issue
stream as the register file, with the same tags, commits and kills. Its load
returns drive the register file's load port, and it reads index, store data
and mask through three of the register file's read ports, with no glue in
between. Toward memory it has a read channel and a write channel of one beat
(DLEN bits) each, whose responses come back in any order.

The unit is usable alone, and the register file does not depend on it. This
document is what its ports do, complete enough to write the reference model
and the tests from. Where it and the RTL disagree, the RTL is fixed. Terms of
the register file (tag, group, body, element enables, kill, fault) are those
of the Dravite-VRF interface specification.

Inside, a descriptor queue decodes each instruction and dispatches loads to
a load pipe and stores to a store pipe, each in program order and each on
one instruction at a time, so a copy loop keeps both memory channels busy.
The load pipe turns elements into beat reads, checks each against older
stores, and assembles the responses in order into register groups. The store
pipe probes the translation of its pages ahead of the data, builds one
store-queue entry per beat, and hands committed entries in order to a
write-combining buffer, which merges them and writes memory.

.. code-block:: text

      issue, commit, kill, fence          register file read ports (3)
                 |                                    ^
      +----------v-----------+           +------------+------------+
      | dvr_lsu_iq           |---------->| dvr_lsu_opnd            |
      | decode, descriptors  |           | index, store data, mask |
      +-----+-----------+----+           +-----+-------------+-----+
            | loads     | stores               | elements    | elements
      +-----v-------+ +-v------------+         |             |
      | dvr_lsu_agu |<-------------------------+             |
      | dvr_lsu_ldq | | dvr_lsu_agu  |<----------------------+
      +-----+-------+ | dvr_lsu_sq   |
            |         +--+---------+-+
            | reads      | probes  | committed entries
            v            v         v
      memory read channel      +-------------+
            |                  | dvr_lsu_wcb |----> memory write channel
            | responses        +-------------+
      +-----v--------+
      | dvr_lsu_lasm |----> load returns to the register file
      +--------------+

Parameters and builds
---------------------

The register file's VLEN, LANES and ELEN set the geometry, so DLEN, DBYTES,
WPR, NGRP, GRP_W, VL_W and REG_W are as in the interface specification. The
LSU adds its own:

==========  =================================  =====  =====  ========
parameter   legal values                       large  small  one lane
==========  =================================  =====  =====  ========
VLEN        as the register file               4,096  256    128
LANES       as the register file               8      2      1
ELEN        32 or 64                           64     64     64
NRD         read IDs, 8 to 256, power of two   64     16     8
SQ_DEPTH    store-queue beats, 8 to 256,       64     16     8
            power of two
WCB_DEPTH   write-combining beats, 2 to 16     8      4      2
NWR         write IDs, 4 to 256, power of two  64     16     4
NPROBE      page entries, 2 to 16, power of    8      4      2
            two
PAGE_BYTES  translation page, a power of two   4,096  4,096  4,096
            of at least 4,096
==========  =================================  =====  =====  ========

The one-lane point is the edge where every queue fills. Addresses are 64
bits. A beat is DBYTES bytes at an address that is a multiple of DBYTES, so
a beat never spans a page. The derived widths are RD_ID_W = log2(NRD),
WR_ID_W = log2(NWR), PROBE_ID_W = max(1, log2(NPROBE)) and MEM_ID_W = 1 +
max(RD_ID_W, PROBE_ID_W). A build outside these ranges fails at elaboration.
The shared widths and codes are in ``rtl/dvr_lsu_defs.vh``, which includes
the register file's ``rtl/dvr_defs.vh``.

Ports
-----

There is one clock (``clk``) and one synchronous, active-low reset
(``rst_n``). Every output comes from a flop and ``rst_n``, except these,
which also depend on inputs of the same cycle:

- ``s_iss_ready``, ``m_load_valid`` and ``m_store_valid``, which are low
  while ``s_kill_valid`` is high.
- ``s_load_done_ready``, which is low while the queue makes its own report,
  unless the kill of the same cycle drops that report's tag.
- ``s_store_done_ready``, which is also low while the load pipe offers a
  report (``s_load_done_valid``).

The port budgets are the register file's:
inputs valid within 25% of the period after the edge, outputs valid 35% of
the period before the next edge. ``s_`` ports receive requests and ``m_``
ports drive them, so the ready of an ``m_`` channel is an input.

=========================================  =================================
event                                      timing
=========================================  =================================
done report of an error or an empty body   second cycle after the issue
                                           handshake
done report of a load                      cycle after its last return is
                                           taken, or after its faulting
                                           access is reached
done report of a store                     cycle after its last entry is
                                           queued or its last probe
                                           answers, whichever is later
``m_store_pending``                        high from the cycle after an
                                           early commit to the cycle after
                                           the store's done report
commit                                     a committed entry can move from
                                           the cycle after the commit
kill                                       no request of a killed tag is
                                           offered from the cycle after the
                                           handshake
register file read data                    three cycles after the grant
memory response, acknowledgement           one cycle or more after the
                                           request's handshake
``m_wr_error``                             cycle after an acknowledgement
                                           with an error
``s_fence_ready``                          cycle after the last committed
                                           write is acknowledged, or at once
=========================================  =================================

Issue
~~~~~

=================  ===  =========  =========================================
port               dir  width      meaning
=================  ===  =========  =========================================
s_iss_valid        in   1          issue request
s_iss_ready        out  1          issue taken
s_iss_tag          in   3          tag, as issued to the register file
s_iss_spec         in   1          speculative flag
s_iss_store        in   1          0 load, 1 store
s_iss_mop          in   2          mop field
s_iss_vs2          in   5          bits 24 to 20: lumop or sumop for mop 0,
                                   the index register for indexed accesses
s_iss_nf           in   3          nf field, fields minus one
s_iss_mew          in   1          mew bit
s_iss_width        in   3          width field
s_iss_vsew         in   3          vtype.vsew
s_iss_vlmul        in   3          vtype.vlmul
s_iss_vill         in   1          vtype.vill
s_iss_vl           in   VL_W       vl
s_iss_vstart       in   VL_W       vstart
s_iss_vm           in   1          0 masked by v0
s_iss_vd           in   5          vd for a load, vs3 for a store
s_iss_base         in   64         rs1 value
s_iss_stride       in   64         rs2 value, for strided accesses
=================  ===  =========  =========================================

``s_iss_ready`` is high when a descriptor entry is free, the unit is out of
reset and ``s_kill_valid`` is low. The queue holds eight descriptors. The
issuer sends the register file, for the same tag, the destination or store
data operand with the EEW, EMUL, nf and evl that the decode below gives, and
vs2 and v0 as sources where they are read. The speculative flag is kept for
the interface but changes nothing in the LSU, because returns already leave
in element order (see Faults).

Commit and kill
~~~~~~~~~~~~~~~

=================  ===  =========  =========================================
port               dir  width      meaning
=================  ===  =========  =========================================
s_cmt_valid        in   1          commit, one per cycle, no ready
s_cmt_tag          in   3          the oldest uncommitted tag
s_kill_valid       in   1          kill or fault
s_kill_ready       out  1          kill taken
s_kill_tag         in   3          tag T
s_kill_fault       in   1          0 kill, 1 fault
s_kill_index       in   VL_W       element (segment) i of a fault
=================  ===  =========  =========================================

The commit and kill ports carry the register file's stream, every tag
included, so the LSU knows the oldest uncommitted tag (0 after reset, and
one past each commit). Age is the tag's distance from it, modulo 8.
``s_kill_ready`` is high whenever the unit is out of reset.

Done and status
~~~~~~~~~~~~~~~

=====================  ===  =========  =====================================
port                   dir  width      meaning
=====================  ===  =========  =====================================
m_done_valid           out  1          done report, one-cycle pulse
m_done_tag             out  3          its tag
m_done_status          out  2          0 complete, 1 fault, 2 trim, 3 error
m_done_index           out  VL_W       fault or trim element (segment) i
m_done_cause           out  5          exception code or error code
m_store_pending        out  1          a committed store is not yet done
m_busy                 out  1          any instruction, entry, probe, read
                                       or write in the unit
m_wr_error             out  1          a write was acknowledged with an
                                       error, held until reset
s_fence_valid          in   1          fence request
s_fence_ready          out  1          fence done
=====================  ===  =========  =====================================

Every instruction gets exactly one done report. At most one report goes out
per cycle: an error first, then the load side, then the store side, and a
report that loses waits. The cause of a fault or trim is the RISC-V exception
code (4 or 6 for a misaligned element, 5, 7, 13 or 15 from the memory), and
that of an error is an issue error code (see Decode). A fence is taken, with
``s_fence_ready`` high, once no committed store is pending and the store
queue, the write-combining buffer and the table of writes in flight hold no
committed data. While ``s_fence_valid`` is high the buffer writes every
entry.

Load returns
~~~~~~~~~~~~

These connect one to one to the register file's load port (``m_ld_valid`` to
``s_ld_valid``, ``m_ld_tag_ready`` from its ``m_ld_tag_ready``, and so on).

=================  ===  ===========  =======================================
port               dir  width        meaning
=================  ===  ===========  =======================================
m_ld_valid         out  1            load return
m_ld_ready         in   1            return taken
m_ld_tag           out  3            tag
m_ld_group         out  GRP_W        destination group J
m_ld_data          out  DLEN         group data
m_ld_elem_en       out  DBYTES       element enables
m_ld_last          out  1            closes the group, always 1
m_ld_tag_ready     in   8            tags the register file takes now
=================  ===  ===========  =======================================

The LSU sends each body group of every field once, with ``m_ld_last`` set, in
group order within an instruction (J = f x GPF + g, g outer and f inner, as
the register file numbers segment groups), and instructions in program
order. It offers a return only for a tag whose ``m_ld_tag_ready`` bit was set
in the previous cycle. A return that is not taken stays offered, or is
withdrawn when the tag's bit drops. Masked-off, tail and prestart elements
have their enables clear, and a body group without an active element still
gets its return. Because returns leave in instruction order, the oldest load
always progresses.

Register file reads
~~~~~~~~~~~~~~~~~~~

Three requesters, each on a read port of its own: requester 0 reads the
index (operand code 1, vs2), requester 1 the store data (code 2, vs3) and
requester 2 the mask (code 3, v0). Fields are flattened, requester k taking
bits k x W upward.

==================  ===  ============  =====================================
port                dir  width         meaning
==================  ===  ============  =====================================
m_rd_valid          out  3             read request
m_rd_ready          in   3             grant
m_rd_tag            out  3 x 3         tag
m_rd_opnd           out  3 x 2         operand code
m_rd_group          out  3 x GRP_W     group J
m_rd_rvalid         in   3             response, 3 cycles after the grant
m_rd_rdata          in   3 x DLEN      group data
m_rd_rerr           in   3             the read was refused
m_rd_rerr_code      in   3 x 4         error code
==================  ===  ============  =====================================

A request is held unchanged until granted, as the register file requires. A
refused read (``m_rd_rerr``) is a defect of the LSU and stops nothing, and
the testbench fails on it.

Memory read channel
~~~~~~~~~~~~~~~~~~~

=================  ===  =========  =========================================
port               dir  width      meaning
=================  ===  =========  =========================================
m_mrd_valid        out  1          read or probe request
m_mrd_ready        in   1          request taken
m_mrd_id           out  MEM_ID_W   ID: top bit 0 read ID, 1 probe ID
m_mrd_addr         out  64         beat address, low BEAT_OFF_W bits zero
m_mrd_probe        out  1          probe: check the page, return no data
m_mrd_rvalid       in   1          response, always taken
m_mrd_rid          in   MEM_ID_W   ID of the request
m_mrd_rdata        in   DLEN       beat data, zero for a probe or fault
m_mrd_rfault       in   1          the access faults
m_mrd_rcause       in   5          exception code of the fault
=================  ===  =========  =========================================

Every request gets one response, at least one cycle after its handshake and
in any order. A probe checks that the page of its address is mapped for a
store and returns no data. A page answers every read and probe alike while
the unit holds an instruction that uses it. A probe wins the channel over a
load read in the same cycle.

Memory write channel
~~~~~~~~~~~~~~~~~~~~

=================  ===  =========  =========================================
port               dir  width      meaning
=================  ===  =========  =========================================
m_mwr_valid        out  1          write request
m_mwr_ready        in   1          request taken
m_mwr_id           out  WR_ID_W    write ID
m_mwr_addr         out  64         beat address
m_mwr_strb         out  DBYTES     byte enables
m_mwr_data         out  DLEN       beat data
m_mwr_bvalid       in   1          acknowledgement, always taken
m_mwr_bid          in   WR_ID_W    ID of the write
m_mwr_berr         in   1          the write failed
=================  ===  =========  =========================================

The memory keeps no order between the two channels, and none between
beats. A read of a beat with a write in flight can return the old data, and
two writes of one beat in flight can land in either order, so the LSU keeps
the order itself (see Memory ordering). A write never faults on
translation, because its page was probed. A write acknowledged with an error
sets ``m_wr_error`` and is otherwise ignored, since its store has already
retired.

Performance events
~~~~~~~~~~~~~~~~~~

Each is a one-cycle pulse.

=====================  =====================================================
port                   event
=====================  =====================================================
m_perf_rd_sent         a load read was taken by the read channel
m_perf_probe_sent      a probe was taken by the read channel
m_perf_wr_sent         a write was taken by the write channel
m_perf_ld_return       a load return was taken by the register file
m_perf_ld_store_wait   a load access waited on a store entry, a buffered
                       beat or a write in flight
m_perf_ld_range_wait   a load waited for an older store to queue its range
m_perf_rd_id_wait      a load access waited for a read ID
m_perf_sq_full         the store walk waited for a store-queue entry
m_perf_wcb_merge       a committed entry merged into a buffered beat
m_perf_wr_table_full   a buffered write waited for a write ID
=====================  =====================================================

Decode
------

The queue decodes each issue from its encoding fields. The access class
follows mop and, for mop 0, lumop or sumop:

=====  =================  ==================  ================================
mop    vs2 field          class               instructions
=====  =================  ==================  ================================
00     00000              unit-stride         vle, vse, vlseg, vsseg
00     10000 (load)       unit-stride,        vleff, vlsegff
                          fault-only-first
00     01000              whole-register      vl<n>re, vs<n>r
00     01011              mask                vlm, vsm
01     index register     indexed,            vluxei, vsuxei, vluxseg,
                          unordered           vsuxseg
10     ignored (rs2)      strided             vlse, vsse, vlsseg, vssseg
11     index register     indexed, ordered    vloxei, vsoxei, vloxseg,
                                              vsoxseg
=====  =================  ==================  ================================

The width field gives the EEW: 000 EEW 8, 101 EEW 16, 110 EEW 32, 111 EEW 64.
For indexed accesses it is the index EEW, and the data EEW is SEW.
NFIELDS = nf + 1 is the field count of a segment access. A whole-register
access has one field, and its nf counts registers, and a mask access has
one field.

================  ====  ==========  ========================  ==============
class             data  EMUL        evl                       uses vtype
                  EEW
================  ====  ==========  ========================  ==============
unit-stride,      EEW   EEW / SEW   vl                        yes
strided                 x LMUL
indexed           SEW   LMUL        vl                        yes
whole-register    EEW   NFIELDS     NFIELDS x VLEN / EEW      no
mask              8     1           ceil(vl / 8)              yes
================  ====  ==========  ========================  ==============

An indexed access reads its index at the index EEW with index EMUL = EEW /
SEW x LMUL. Fractional EMUL counts as one register below, and "fields" is
the field count.

An issue that breaks a rule is taken and refused: it gets a done report with
status error and the cause of the first row below that applies, and nothing
else happens.

=====  ============  ===========================================================
cause  name          rule broken
=====  ============  ===========================================================
16     RESERVED      mew is 1, the width is not one of the four above, lumop
                     or sumop is not in the class table, a whole-register
                     access has NFIELDS other than 1, 2, 4 or 8 or vm 0, a
                     whole-register store has width other than 000, or a
                     mask access has width other than 000, nf other than 0
                     or vm 0
1      VILL          a class that uses vtype sees vill set, or a reserved
                     vsew or vlmul
2      SEW           a class that uses vtype sees SEW above ELEN, or the
                     data or index EEW is above ELEN
3      EMUL          the data or index EMUL is outside 1/8 to 8, or fields x
                     max(1, data EMUL) is above 8
4      ALIGN         vd (vs3) is not a multiple of max(1, data EMUL), vd +
                     fields x max(1, data EMUL) is above 32, or an index
                     register is not a multiple of max(1, index EMUL) or
                     its group runs past v31
17     OVERLAP       a masked load's destination includes v0, an indexed
                     segment load's destination overlaps its index group, or
                     an indexed load's destination overlaps its index group
                     in a way RVV 1.0 reserves (different EEW, outside the
                     lowest part of the index group when the data EEW is
                     smaller, or outside the highest part of the
                     destination group when it is larger)
5      VL            a class that uses vtype sees vl above VLMAX = LMUL x
                     VLEN / SEW
=====  ============  ===========================================================

Codes 1 to 5 are the register file's codes of the same name, so one decode
table serves both. An instruction with vstart at or above evl has an empty
body: it makes no access and no return, and its done report is complete.

Descriptor queue
----------------

The queue (``dvr_lsu_iq``) holds one entry per tag, so eight in all. An
entry is taken at the issue handshake and freed in the cycle its done report
goes out, or by the kill that drops it. ``s_iss_ready`` is high while any
entry is free. The issuer reuses no tag before its done report, so the entry
of the tag it sends is always free then. The decode stage registers each
issue, and in the next cycle the queue either makes the done report of an
error or an empty body itself or writes the descriptor into its entry.

Program order among the entries is kept in an age matrix written at issue.
Tags alone do not give it, because a committed store stays in the queue
until its done report while the oldest uncommitted tag moves past it. A
committed entry is older than every uncommitted one.

Pipe side
~~~~~~~~~

These ports connect the queue to the two pipes inside the unit.

===================  ===  =========  ======================================
port                 dir  width      meaning
===================  ===  =========  ======================================
m_load_valid         out  1          load descriptor offered
m_load_ready         in   1          taken by the load pipe
m_load_desc          out  DESC_W     descriptor, fields below
m_store_valid        out  1          store descriptor offered
m_store_ready        in   1          taken by the store pipe
m_store_desc         out  DESC_W     descriptor
m_store_lo           out  64         first byte of the store's range
m_store_hi           out  64         last byte of the store's range
m_store_known        out  1          the range is known
s_walk_valid         in   1          the store has queued every access it
                                     will make, one pulse per store
s_walk_tag           in   3          its tag
s_load_done_valid    in   1          done report of the load pipe
s_load_done_ready    out  1          report taken
s_load_done_tag      in   3          tag, status, index and cause as on
s_load_done_status   in   2          the done port
s_load_done_index    in   VL_W
s_load_done_cause    in   5
s_store_done_*       in   as above   done report of the store pipe
s_store_done_ready   out  1          report taken
===================  ===  =========  ======================================

Both descriptors have the fields below, from bit 0 up, so DESC_W is 2 x
VL_W + 163 (189 at the large build).

==========  ==========================  ====================================
field       bits                        meaning
==========  ==========================  ====================================
tag         0 to 2                      tag
store       3                           0 load, 1 store
class       4 to 6                      0 unit-stride, 1 strided, 2 indexed,
                                        3 whole-register, 4 mask
fof         7                           fault-only-first
ordered     8                           indexed, ordered (mop 11)
vm          9                           0 masked by v0
nf          10 to 12                    NFIELDS - 1, 0 for whole-register
                                        and mask accesses
eew         13 to 15                    data EEW, 0 to 3 for EEW 8 to 64
emul        16 to 18                    log2 of the data EMUL, two's
                                        complement, -3 to 3
index eew   19 to 21                    index EEW of an indexed access, 0
                                        for the other classes
index emul  22 to 24                    log2 of its index EMUL as for emul,
                                        0 for the other classes
vd          25 to 29                    vd for a load, vs3 for a store
vs2         30 to 34                    vs2 field, the index register of an
                                        indexed access
evl         35 to VL_W + 34             evl
vstart      VL_W + 35 to 2 x VL_W + 34  vstart
base        2 x VL_W + 35 to            rs1 value
            2 x VL_W + 98
stride      2 x VL_W + 99 to            rs2 value
            2 x VL_W + 162
==========  ==========================  ====================================

The queue also drives ``m_done_*``, ``m_store_pending`` and its share of
``m_busy`` (an entry is held), and takes the issue, commit and kill ports.
It does not take ``s_iss_spec``, which changes nothing in the LSU, or
``s_kill_index``, which only the pipes use.

Ranges
~~~~~~

Every legal descriptor with a body goes through a range pipeline of five
stages after the decode stage. S is the stride of a strided access, and E is
the bytes of one element with all its fields. For a whole-register or mask
access S and E are both EEW / 8. For the other classes E is NFIELDS x EEW /
8, which is also S where the access is not strided. The range is

- base + vstart x S to base + (evl - 1) x S + E - 1 when S is at least 0,
- base + (evl - 1) x S to base + vstart x S + E - 1 when S is negative.

The first stage registers the operands. The second forms both products as
partial products of VL_W x 16 bits, because a full 64-bit multiply does not
fit a cycle at the slow corner, and the next two stages sum them. The last
adds the base, in two halves with a carry select. An indexed instruction, or
a range that leaves the address space at either end, is unknown, and the
wrap is checked in the cycle after the add. The range of an instruction
issued in cycle N is known from cycle N + 7. In the cycle before, it is
compared with every other entry's known range, so the overlap of two entries
is a stored bit.

Dispatch
~~~~~~~~

Each pipe is offered the oldest descriptor of its kind that it has not been
offered, from a register of its own, so a load and a store can both be
dispatched in one cycle. An offer holds until it is taken.

- A store is offered once its range has been computed, known or not, and
  carries it to the store pipe.
- A load is offered once every older store that has not reported its walk
  has a known range that does not overlap the load's known range. An older
  store with an unknown range, including one still in the range pipeline,
  holds the load. This is the range check of Memory ordering.
- A walk reported in cycle W releases the load from cycle W + 1, and the
  load can then be taken from cycle W + 2. A store's done report also ends
  its hold.
- Nothing is offered or taken in a cycle with ``s_kill_valid`` high. An
  offer of a killed tag is withdrawn.

A load of an instruction issued in cycle N can be taken from cycle N + 3,
and a store from cycle N + 8.

Commit, kill and the pending status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The queue counts the oldest uncommitted tag from 0 after reset and marks a
held entry committed when its tag commits. ``m_store_pending`` is high from
the cycle after the commit handshake of a store that has not had its done
report, through the cycle its done report goes out, and low from the next
cycle.

A kill of T frees T's entry and the entries of every younger uncommitted
tag, by age. A fault of T frees only the younger ones: the issuer sends the
fault after T's done report, so the queue holds no entry of T by then.
Killed descriptors also leave the range pipeline and the dispatch
registers.

Done reports
~~~~~~~~~~~~

The queue registers one report per cycle and sends it in the next cycle. Its
own report of an error or an empty body goes out in the second cycle after
the issue handshake and always wins. ``s_load_done_ready`` is low in a cycle
with such a report, and ``s_store_done_ready`` is also low while the load
pipe offers a report. An own report of a tag that the kill of the same cycle
drops is not made and lowers neither ready. A pipe holds a report that is
not taken. A report of a tag that the kill of the same cycle drops is taken
and not sent. An own report has index 0, status error with its cause, or
status complete with cause 0 for an empty body.

The queue relies on the issuer's rules, which the bound checker
(``dv/checkers/dvr_lsu_iq_chk.sv``) asserts in the unit test:

- the tag of an issue has no entry held,
- a commit names the oldest uncommitted tag, a load commits only after its
  done report, and nothing commits while a committed store is held,
- a kill names an uncommitted tag, and a fault names a tag with no entry
  held,
- an issue, a pipe's offer and a pipe's report hold until taken, except in a
  kill cycle.

Elements and accesses
---------------------

Element order and addresses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Elements (segments) are taken in increasing index i from vstart to evl - 1,
fields f of a segment in increasing order. Element i is active when vm is 1
or bit i of v0 is set. Whole-register and mask accesses are never masked.
Inactive elements make no access and never fault. Element i, field f, is at
byte address (modulo 2^64):

==============  ============================================================
class           address
==============  ============================================================
unit-stride     base + (i x NFIELDS + f) x EEW / 8
strided         base + i x stride + f x EEW / 8, stride signed, 0 allowed
indexed         base + index[i] + f x EEW / 8, the index zero-extended
whole-register  base + i x EEW / 8
mask            base + i
==============  ============================================================

An element whose address is not a multiple of EEW / 8 is misaligned. It
faults at once with cause 4 (load) or 6 (store) and is not sent. An aligned
element never spans a beat or a page, but a segment can span two beats, and
then its fields go in two accesses.

Beat accesses
~~~~~~~~~~~~~

Each pipe walks its instruction in element order and emits at most one
access per cycle. An access is one beat and carries consecutive active
elements (segments) whose bytes lie in that beat, at most DBYTES bytes of
element data in all, so a stride of 0 still puts at most DLEN / EEW elements
in one access. The walk closes an access when the next active element lies
in another beat, or the byte count is reached. A unit-stride,
whole-register or mask access is a whole beat, and the load assembler keeps
the previous beat, so a misaligned base still returns one group per cycle.

A load access takes the next read ID, in order, and frees it when the
assembler has used the response. A store access becomes one store-queue
entry: its byte enables and data, its beat address, its tag, and its page
entry. Elements of one store that write the same byte of one beat are
merged in element order, so the last one wins, for ordered and unordered
indexed stores alike.

Pages and probes
~~~~~~~~~~~~~~~~

The store pipe checks translation with probes before any data of a page can
leave. When the store is dispatched to the store pipe, the queue has its
byte range (see Memory ordering). A unit-stride, whole-register or mask store, and a strided store
with a stride of at most PAGE_BYTES in magnitude, probes the pages of its
range in walk order, up to NPROBE pages ahead of the walk. Any other store
probes each new page as its walk reaches it. A page entry holds the page
number and its answer (pending, clean, or fault with cause) and frees when
no store-queue entry points at it and the walk has left the page. The walk
waits when it needs a page entry and none is free.

Every store-queue entry records its page entry. The walk assigns a fault to
the first element (segment) that touches a page whose answer is a fault, and
stops there. It also stops at once when a page of an entry already queued
answers with a fault, because the walk could otherwise wait for a queue
entry that only the faulting store's commit could free (see Ordering
model). The loads need no probe: each read response carries its own fault.

Memory ordering
---------------

A load reads memory directly, never from a store entry, so every ordering
rule keeps a load from reading a beat before the older stores to it have
been written and acknowledged.

- Range check. When a descriptor enters the queue, the queue computes the
  byte range of every unit-stride, strided, whole-register and mask
  instruction from vstart to evl - 1, ignoring the mask. The strided range
  uses a multiply pipelined over stages of its own. An indexed
  instruction's range is unknown, and so is a range still being computed or
  one that wraps past the top of the address space. A
  load starts its first access only when every older store that has not yet
  queued all its accesses has a known range that does not overlap the
  load's. An older indexed store, or any older store for an indexed load,
  holds the load until its accesses are queued.
- Beat check. Before it is sent, a load access compares its beat address
  with every store-queue entry of an older store, every write-combining
  entry and every write in flight, in a stage of its own. It waits while any
  of them matches. Store-queue entries of younger stores never hold it
  (design review L4): an entry of a committed store is older than every
  load, and an uncommitted one is compared by the age of its tag. A load
  that waited on a younger store could never be committed, since that store
  commits only after the load is done.
- Stores write memory only after they commit. The issuer commits a load only
  after its done report, so a younger store never overtakes an older load.
- Committed entries move from the store queue to the write-combining buffer
  in program order, each only when its store has committed, its page
  answered clean and every older entry has moved (design review L2). A store
  committed early can therefore never write a beat of a page that later
  faults.

Write-combining buffer
~~~~~~~~~~~~~~~~~~~~~~

The buffer holds WCB_DEPTH beats, each with its beat address, byte enables
and data, in flops. It takes the head of the store queue when the head can
move (committed, page clean, every older entry gone):

- A head whose beat the buffer holds merges into that entry, its enabled
  bytes over the older ones.
- Otherwise it takes a free entry. When none is free, the entry filled
  longest ago is written to make room.

An entry is written when the buffer needs room, when a load access waits on
it, while ``s_fence_valid`` is high, and after WCB_IDLE = 16 cycles without
a merge. Entries of different beats are written in any order, which RVWMO
allows. An entry frees when its write is taken by the channel. The write's
ID (the lowest free one) and beat address then stay in the table of NWR
writes in flight until the acknowledgement, so the buffer's size does not
bound the write rate. A second write of a beat waits until the first one is
acknowledged, because the memory keeps no order between them (design review
L1), and a buffered write also waits while every write ID is taken.

Commit, kill, faults and done
-----------------------------

Commit and early commit
~~~~~~~~~~~~~~~~~~~~~~~

The issuer commits a load only after its done report. It may commit a store
before the done report, as soon as the store is the oldest uncommitted
instruction. A store longer than the free store queue needs this, because
its entries cannot leave before commit.

A store committed before its done report can still fault, and
``m_store_pending`` shows such a store. While it is high the issuer treats
the store as uncommitted: it
commits nothing younger and issues nothing without the speculative flag
(design review L5). An instruction resent without the flag after ERR_UNDO
could otherwise write the register file behind a store that then faults, and
its writes could not be undone. The issuer applies the rule from its own
early commit, and ``m_store_pending`` shows it from the next cycle. The
interface specification states the rule for the register file's side. The
issuer also does not reuse a tag before the LSU's done report of its
previous use.

Kill
~~~~

A kill of T drops T and every younger instruction in the LSU (by age):
descriptors, the work of either pipe, store-queue entries of uncommitted
stores, load reads not yet taken by the channel, and register file reads not
yet granted. Reads and probes in flight keep their IDs and page entries
until their responses arrive, which are then dropped. A register file read
of a killed tag granted up to and including the kill cycle still returns
data three cycles after its grant, and it is dropped. No request of a
killed tag is offered from the cycle after the kill handshake. A done report
of a killed tag may still go out in the kill cycle and is ignored by the
issuer. A kill and a commit of the same tag in one cycle is an issuer error,
and the kill wins.

Faults
~~~~~~

A fault is element-precise. Its index i is the first element (segment) of
the lowest faulting access in element order: a misaligned element, a read
response with ``m_mrd_rfault``, or for stores the first element on a page
whose probe faulted.

- Load fault. The assembler reaches the faulting access in order, sends the
  group holding elements below i with only those enables and last set (none
  when i is the first element of a group), stops the instruction's remaining
  accesses, whose IDs still drain, and reports the fault with i. That is the
  register file's condition for raising the fault. A fault-only-first load
  with i above 0 reports trim instead. The issuer then sends a fault of T at
  i on the kill port to both blocks, after a trim as after a fault, and
  continues with vl = i after a trim.
- Store fault. The store stops at i and reports the fault once every page it
  probed has answered. When the issuer then sends the fault of T at i, T's
  entries of elements below i commit and the rest are dropped. A store
  committed before its fault was found keeps its elements below i, drops
  the rest when it reports the fault, and the issuer kills every younger
  instruction without sending the fault.

Returns leave in element order, so no group at or above a possible fault is
sent early, and a load issued without the speculative flag needs no extra
hold.

Register file read order
------------------------

Each requester reads its operand in the register file's required order, each
group once: the index in group order, the store data segment-first (g outer,
f inner), the mask in group order. The index and mask requesters serve both
pipes, and they serve instructions in program order: a younger instruction's
first read of the operand is presented only after every older LSU
instruction that reads that operand has read it to its end, been killed or
had its fault taken (design review L3). A register file read must be held
until granted, so a younger read waiting on RAW behind a writer that itself
waits on WAR behind an older reader would otherwise hold the port for good.
The store data requester serves the store pipe alone, which is already in
order.

Reads of an instruction stop at the kill that drops it or at the fault
handshake of its tag. The register file frees the tag's slot at the fault,
so a later read would be refused with ERR_NOTAG, or taken as a read of the
next instruction with that tag. Until then a requester reads its operands to
their end after the instruction trims or stops, and drops the data.

Requests that meet
------------------

- A load access and an older store's entry of one beat: the load waits
  until the write is acknowledged. With a younger store's entry: the load
  goes first, and the store's write cannot leave before the load is done.
- Two stores to one beat: the younger store's bytes win, in the buffer by
  the merge and in memory because the second write waits for the first one's
  acknowledgement.
- A buffered beat written in the cycle the store-queue head would merge into
  it: the write goes, and the head takes a new entry in a later cycle.
- An acknowledgement in the cycle a load access is checked: the check sees
  the write in flight, and the load waits one more cycle.
- A probe and a load read in one cycle: the probe is sent first.
- A store committed in the cycle a fence is requested: the fence waits for
  its writes.
- A commit of an older tag and a kill of a younger one in one cycle: both
  take effect.
- An issue and a kill in one cycle: the issue waits, since ``s_iss_ready`` is
  low while ``s_kill_valid`` is high.
- A read response or acknowledgement for an ID whose instruction was killed:
  taken and dropped.
- Accesses of different beats, reads and writes alike: the order is free.

Reset
-----

``rst_n`` low clears all control state: the descriptor queue, both pipes, the
store queue, the write-combining buffer, the page entries, the read and
write IDs and ``m_wr_error``. While it is low every ready and valid output
is low, ``m_store_pending`` and ``m_busy`` are low, and responses and
acknowledgements are ignored. The LSU, the register file and the memory
channels share the one reset: the memory must send no response or
acknowledgement for a request made before the reset. Committed store data
not yet written is lost, so software fences before a reset when that data
matters.

The first cycle with ``rst_n`` high takes an issue (unless ``s_kill_valid``
is high), a commit, a kill and a fence, which is ready at once. The oldest
uncommitted tag is then 0.

Rates and targets
-----------------

- Unit-stride, whole-register and mask accesses move one beat per cycle in
  each pipe. Strided and indexed accesses move one access per cycle, and
  consecutive elements in one beat share an access. Segment accesses move one
  segment per cycle when the segment lies in one beat. The load return path
  sends one group per cycle.
- A store that needs a new page entry at every access runs at NPROBE
  accesses per probe round trip, which we accept because no target covers
  it.
- Targets, large build, memory latency 20 to 60 cycles, register file ready:
  a unit-stride load stream (vle32, LMUL 8, aligned and misaligned) sends a
  read in at least 90% of cycles over 20,000 cycles; a unit-stride store
  stream sends a write in at least 90%; a copy loop of the two keeps both
  channels at 90% each; strided and indexed streams with one element per
  beat send a read in at least 90%; a unit-stride store stream writes each
  beat exactly once.

None of these has been measured yet, since the RTL of the pipes is not
written.

Ordering model
--------------

The ordering rules above were model-checked in Murphi before the RTL of the
queues (``dv/murphi/lsu_order.m``, run by ``make model``). The model takes
one unit step at a time: four instructions, two loads and two stores in
every program order, each touching beat 0 or beats 0 and 1, each beat on a
page of its own, a store queue of two entries, a write-combining buffer of
one, and two writes in flight. Pages answer at random, consistently, with at
most one unmapped page in a run, and the issuer commits, commits stores
early, sends faults, kills once per run from any uncommitted tag,
and may issue one instruction without the speculative flag. It checks that
every load returns the data of the youngest older store that keeps a write
of the beat, that memory ends with the youngest committed data of every
beat, that only committed stores reach the buffer and memory and none at or
above its fault, that the store queue stays in program order, that no
committed or unflagged instruction is killed, and that the program always
finishes (deadlock).

``make model`` runs three parts, each under five minutes: the default, one
store-queue entry (so a two-beat store finishes only through early commit),
and an indexed part (both stores and the first load indexed, with one shared
index requester, the second load writing the index register, and probes at
the walk). In ``make model`` they explore 2,071,590, 1,324,919 and
2,168,170 states, each in under 130 s on this machine's shared cores. A trim goes to the kill port as
a fault does, so the load faults stand for trims. With ``--counterexamples`` it turns each rule back and
expects its check to fail:

===================  =======================================  ============
rule turned back     what the model finds                     review
===================  =======================================  ============
RANGE_CHECK          a load misses an older store's data      L4 (range)
AGE_CHECK            deadlock: a load waits on a younger      L4
                     store's entry
TABLE_CHECK          a load reads a beat whose write is in    L1
                     flight and misses it
SECOND_WRITE_WAITS   two writes of a beat land out of order   L1
PAGE_GATE            an entry at the fault of an early-       L2
                     committed store leaves the queue
PENDING_RULE         a store faults after a younger           L5
                     instruction committed
INDEX_ORDER          deadlock on the index requester          L3
STOP_AT_ANY_FAULT    deadlock of a store whose queued beat    model
                     faulted (one-entry store queue)
===================  =======================================  ============

Each counterexample is written out as a directed case in
``dv/tests/cases/lsu/``.

What the model made us decide:

- The walk stops when any page of an entry already queued answers with a
  fault, not only when it reaches a faulting page. Otherwise a store whose
  first beat faults after it was queued goes on walking, waits for a queue
  entry that only its own commit can free, and never reports done.
- A trim is sent on the kill port like a fault. The register file needs
  every body group closed, and only a fault at i releases the groups at and
  above i.
- The program-order rule of the index and mask requesters must not wait on
  an instruction that will read no more. A requester reads an operand to its
  end after its instruction stops, and the rule passes over an instruction
  once it is killed or its fault is taken.
- Store-queue entries carry a committed flag beside their tag, and a
  committed entry is older than every load. Tags are reused, and a committed
  store's entries can outlive its tag's next issue.
- The buffer writes a beat when a load waits on it. Without that, or the
  idle count, a load behind a buffered beat could wait forever.

What the model leaves out: byte enables inside a beat (an access covers a
whole beat, so a merge keeps the younger store's data), a beat alone on the
second page, read IDs and their limit, the load port's tag ready, tag reuse
after a kill, the restart of a faulting instruction from vstart, the end of
a faulted instruction's reads at its fault (the model reads its index to the
end), the idle count, the mask and store data requesters, and the pipeline
stages of the checks, which the model takes in one step over the queue, the
buffer and the table. The checks look at state that only grows or only
drains while a load waits, so a registered check sees the same entries a
cycle later, and the stage costs a cycle but not an order.

Build status
------------

Of the RTL, the descriptor queue is written: ``rtl/dvr_lsu_iq.v`` around its
decode stage ``rtl/dvr_lsu_decode.v``, with the lists ``rtl/lsu_large.f``,
``rtl/lsu_small.f`` and ``rtl/lsu_lane1.f``, whose top is now the queue.
``make lint`` and ``make elab`` run the three lists and pass.

The decode stage's unit test (``make test ONLY='unit/lsu_decode/*'``)
checks 60,200 descriptors at each of the large, small, one-lane and ELEN 32
points against a decode written from this document, with random
backpressure and a reset in mid-traffic, and passes in both simulators.

The queue's unit test (``make test ONLY='unit/lsu_iq/*'``) runs 40,000
cycles at the large, small and one-lane points. A reference issuer sends
random issues, about a quarter of them refused, between tags of other
instructions, commits loads after their reports and stores early at random,
kills at random, sends faults after fault and trim reports, and kills behind
a committed store that faults. Models of the two pipes take descriptors with
random backpressure, walk, and report complete, fault or trim after random
delays. A reset comes in mid-traffic with an issue in the first cycle after
it. Every done report, ready, busy and pending output is checked cycle by
cycle against the rules above, each dispatch against the decode and range
written from this document and against the range check, and the bound
checker asserts every handshake. It passes in both simulators. Turning back
any of six rules in the RTL by hand (the range check, the overlap bit, the
report priority, the pending flag at commit, the committed store's exemption
from a kill, the wrap check) made it fail.

A direct synthesis of the queue at the large build (the synthesis script of
``make synth`` with top ``dvr_lsu_iq``, list ``rtl/lsu_large.f``, the
register file's constraints and no kept units) gives 19,439 cells, 4,557
registers and an area of 2,899 square micrometres, with a worst slack of
-57 ps and a total negative slack of -224 ps, by ideal clocks and fan-out
wires before any repair. The failing paths are the VL_W x 16 partial
products of the range multiply. The script's port report then stops,
because it names the register file's ports. ``make synth`` itself takes
only the register file's top.

The other units, the top, the testbench and the directed test of
``dv/tests/cases/lsu/`` are not built.
