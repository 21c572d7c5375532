Dravite-VRF interface specification
===================================

Dravite-VRF holds the 32 architectural vector registers of a lane-based
RISC-V Vector 1.0 unit. Execution units read and write whole element groups
through valid/ready ports, a central scoreboard orders those accesses by
program order, and an undo log restores precise state when a speculative
instruction is killed or faults. This document is what the ports do. It is
complete enough to write a reference model and tests from, and where it and
the RTL disagree, the RTL is fixed.

There is one clock (``clk``) and one synchronous, active-low reset
(``rst_n``). Every input is sampled on the rising edge, and every output
is driven from a flop or from a combinational function of the inputs and
flops in the same cycle, as noted per port.

Parameters
----------

============  ==============================================  ======  =====
parameter     legal values                                    large   small
============  ==============================================  ======  =====
VLEN          128 to 8,192, a power of two, at least 64 x     4,096   256
              LANES
LANES         1 to 16, a power of two                         8       2
BANKS         2 to 16, a power of two, at most 32 x WPR       8       4
ELEN          32 or 64                                        64      64
NR            read ports, 3 to 8                              8       5
NW            write ports, 1 to 4 (the load port is extra)    4       2
UNDO_DEPTH    undo log words per lane, 8 to 256, power of 2   128     32
NREGS         32 (4 is used only by the formal harness)       32      32
============  ==============================================  ======  =====

Derived values used below:

- DLEN = 64 x LANES bits is one element group. DBYTES = DLEN / 8.
- WPR = VLEN / DLEN is the number of groups in one register.
- NGRP = 8 x WPR groups make the largest register group (EMUL 8).
  GRP_W = log2(NGRP) is the width of a group index.
- VL_W = log2(VLEN) + 1 is the width of ``vl``, ``vstart`` and element
  indices. REG_W = log2(NREGS) is the width of a register number (5).
- NSUB = min(BANKS, UNDO_DEPTH) sub-logs of UNDO_DEPTH / NSUB entries each.
  Bank b uses sub-log b mod NSUB.

A build outside these ranges fails at elaboration with a module-not-found
error that names the broken rule.

Data layout
-----------

A register group is a byte array, as RVV 1.0 defines it. Group J of an
operand holds bytes J x DBYTES to (J + 1) x DBYTES - 1, and bit n of a port's
data bus is bit n mod 8 of byte n / 8 of the group. Element e at EEW holds
bytes e x EEW / 8 upward, so group J holds elements J x DLEN / EEW to
(J + 1) x DLEN / EEW - 1. For EEW 1 (mask layout), bit e of the register is
element e. The layout does not depend on SEW.

Group J of an operand based at register R is group J mod WPR of register
R + J / WPR. Inside the block, each lane holds bytes 8L to 8L + 7 of every
group, so lane L holds bits 64L to 64L + 63 of every data bus.

Bank map
--------

The bank map is not visible at the ports but sets the conflict and
performance behaviour, so it is part of the specification. For register r
and group g of that register, the word address is a = r x WPR + g, the row
is a / BANKS and the bank is (a + skew(r)) mod BANKS. skew(r) is the sum of
the base-BANKS digits of r >> log2(max(1, BANKS / WPR)), taken mod BANKS.
The skew is constant over a row, so the map is one-to-one. It puts group J
of v0, v8, v16 and v24 in four different banks when BANKS is 4 or more, and
separates register strides of 1, 2, 4 and 8.

Codes
-----

================  =====  =================================================
field             code   meaning
================  =====  =================================================
vsew              0..3   SEW 8, 16, 32, 64; 4 to 7 are reserved
vlmul             000    LMUL 1
vlmul             001    LMUL 2
vlmul             010    LMUL 4
vlmul             011    LMUL 8
vlmul             100    reserved
vlmul             101    LMUL 1/8
vlmul             110    LMUL 1/4
vlmul             111    LMUL 1/2
eew               0..3   EEW 8, 16, 32, 64
eew               4      EEW 1, mask layout, EMUL 1
eew               5..7   reserved
operand           0      vs1
operand           1      vs2
operand           2      vs3 (old destination or store data)
operand           3      mask (v0), declared when vm is 0
================  =====  =================================================

Error codes, reported on the status port or in a read response:

====  ============  ==================================================
code  name          cause
====  ============  ==================================================
1     ERR_VILL      vill set, or a reserved vsew or vlmul
2     ERR_SEW       SEW or a declared operand's EEW above ELEN, or a
                    reserved EEW code
3     ERR_EMUL      an operand's EMUL = LMUL x EEW / SEW outside 1/8 to 8,
                    or nf x max(1, EMUL) above 8 for a segment operand
4     ERR_ALIGN     a register not a multiple of its EMUL, or its group
                    or a field of a segment operand past v31
5     ERR_VL        vl above VLMAX = LMUL x VLEN / SEW
6     ERR_TAG       the issue tag is not the expected one
7     ERR_NONSPEC   a non-speculative issue while an older instruction is
                    uncommitted
8     ERR_UNDO      a speculative destination needs more undo entries in
                    one sub-log than the sub-log holds
9     ERR_NOTAG     a request for a tag that is not in flight
10    ERR_OPERAND   a request for an operand or destination that was not
                    declared, a port that does not match its cross-lane
                    flag, an issue with nf above 1 that declares both the
                    destination and vs3 or declares vs3 cross-lane, or a
                    load return of an instruction issued without the load
                    flag
11    ERR_RANGE     a group or element outside the body range, or a read
                    of an operand already read to its end
12    ERR_ORDER     a read that is not the operand's next group, or a
                    cross-lane request after the one with last
13    ERR_CLOSED    a write to a closed group, or a load return for a
                    group whose closing return was already taken
14    ERR_KILL      a kill of a tag not in flight, already committed or
                    issued without the speculative flag, or a fault of a
                    tag that is not the oldest uncommitted one
15    ERR_COMMIT    a commit of any tag but the oldest uncommitted one, or a
                    commit and a kill of the same tag in one cycle
====  ============  ==================================================

Ports
-----

Multi-port fields are flattened, port p taking bits p x W to p x W + W - 1 of
a field W bits wide. ``s_`` ports receive requests and ``m_`` ports drive
them. Operand index 0, 1 and 2 of the issue source fields are vs1, vs2 and
vs3.

Issue
~~~~~

=====================  ========  =========  ================================
port                   dir       width      meaning
=====================  ========  =========  ================================
s_iss_valid            in        1          issue request
s_iss_ready            out       1          issue accepted
s_iss_tag              in        3          tag, the expected next tag
s_iss_spec             in        1          speculative, may be killed
s_iss_vsew             in        3          vtype.vsew
s_iss_vlmul            in        3          vtype.vlmul
s_iss_vill             in        1          vtype.vill
s_iss_vl               in        VL_W       vl
s_iss_vstart           in        VL_W       vstart
s_iss_vm               in        1          0 declares the mask operand v0
s_iss_src_en           in        3          source declared
s_iss_src_reg          in        3 x REG_W  source base register
s_iss_src_eew          in        3 x 3      source EEW code
s_iss_src_xlane        in        3          source read by the cross-lane
                                            port only
s_iss_src_elem0        in        3          source is element 0 only
s_iss_vd_en            in        1          destination declared
s_iss_vd_reg           in        REG_W      destination base register
s_iss_vd_eew           in        3          destination EEW code
s_iss_vd_elem0         in        1          destination is element 0 only
s_iss_nf               in        3          fields of a segment operand,
                                            nf - 1
s_iss_ld               in        1          destination written through the
                                            load port
=====================  ========  =========  ================================

``s_iss_ready`` is high when the slot of the expected tag is free, no
rollback is running, no kill is offered in the cycle
(``s_kill_valid`` low) and the block is out of reset, and, for
a speculative request with a destination, every undo sub-log has at least
RES_BOUND(EMUL) free entries. RES_BOUND(EMUL) is the largest number of groups
that a whole destination register group of that EMUL maps to one sub-log, over
every base register that is a multiple of the EMUL, capped at the sub-log
depth. The ready depends on the
request only through the speculative flag, the destination, its EMUL and
``s_iss_nf``, and an illegal vtype or EEW code takes the largest bound.
The bound of a segment destination is given under segment operands. The
free entries
are counted from registered state, so an entry freed by a commit can take
until the third cycle after the commit handshake to show in the ready. An issue without error reserves, per sub-log, the exact
count of the destination's body groups there. An issue handshake always consumes the expected tag,
including an issue that is refused with an error. An issue request must be
held, unchanged, until it is taken, unless a kill is taken in its cycle.

Commit, kill and rollback
~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ========  =========  ================================
port                   dir       width      meaning
=====================  ========  =========  ================================
s_cmt_valid            in        1          commit, one per cycle, no ready
s_cmt_tag              in        3          the oldest uncommitted tag
s_kill_valid           in        1          kill or fault request
s_kill_ready           out       1          kill accepted
s_kill_tag             in        3          tag T
s_kill_fault           in        1          0 kill, 1 fault
s_kill_index           in        VL_W       faulting element i
m_rb_valid             out       1          rollback done, one-cycle pulse
m_rb_tag               out       3          tag T of the rollback
m_rb_fault             out       1          the rollback was a fault
m_rb_vstart            out       VL_W       i for a fault, 0 for a kill
=====================  ========  =========  ================================

Read ports (NR of them)
~~~~~~~~~~~~~~~~~~~~~~~

=====================  ========  ===========  ================================
port                   dir       width        meaning
=====================  ========  ===========  ================================
s_rd_valid             in        NR           read request
s_rd_ready             out       NR           grant
s_rd_tag               in        NR x 3       tag of the reading instruction
s_rd_opnd              in        NR x 2       operand code
s_rd_group             in        NR x GRP_W   group index J of the operand
m_rd_valid             out       NR           response, 3 cycles after grant
m_rd_data              out       NR x DLEN    group data
m_rd_err               out       NR           the request was refused
m_rd_err_code          out       NR x 4       error code when refused
=====================  ========  ===========  ================================

A read port's ready is its grant and depends on the request. A request must
be held, unchanged, until it is granted. The response comes exactly three
cycles after the grant and is driven from flops. A refused read returns a
response with ``m_rd_err`` set, its code and zero data. A read refused with
ERR_NOTAG or ERR_OPERAND is granted in its first cycle. The group checks are
not on the grant path, so a read refused with ERR_RANGE or ERR_ORDER is
arbitrated as a read of its operand's next group would be: it waits for that
group's RAW readiness (for nothing when the operand is read to its end) and
for its bank, within the same 2 x NR bound, and is then granted and dropped.

Reads of one bank word for different operands in one cycle share one bank
read. When the request that wins the bank is a read port's, every other
eligible read port request of the same bank and row is granted in the same
cycle, as long as no lower port requests its operand, and each of them gets
the word with the same merge of queued writes three cycles later. The
sharers do not change which request wins, so age priority, the 2 x NR bound
and the chaining rule hold as before.

Write ports (NW of them) and the load port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ========  ===========  ==============================
port                   dir       width        meaning
=====================  ========  ===========  ==============================
s_wr_valid             in        NW           write request
s_wr_ready             out       NW           write taken into the port stage
s_wr_tag               in        NW x 3       tag of the writer
s_wr_group             in        NW x GRP_W   destination group index J
s_wr_data              in        NW x DLEN    group data
s_wr_elem_en           in        NW x DBYTES  element enables
s_wr_last              in        NW           this write closes the group
s_ld_valid             in        1            load return
s_ld_ready             out       1            load return taken
s_ld_tag               in        3            tag of the load
s_ld_group             in        GRP_W        destination group index J
s_ld_data              in        DLEN         group data
s_ld_elem_en           in        DBYTES       element enables
s_ld_last              in        1            this return closes the group
m_ld_tag_ready         out       8            tags the load port takes now
m_wr_oldest_valid      out       1            an instruction has an open
                                              destination group
m_wr_oldest_tag        out       3            the oldest such instruction
m_wr_accept            out       NW           port p's write was accepted
m_wr_accept_tag        out       NW x 3       its tag
m_wr_accept_group      out       NW x GRP_W   its group
m_ld_accept            out       1            a load return was accepted
=====================  ========  ===========  ==============================

Bit k of the element enables enables element k of the group at the
destination EEW. Only the low DLEN / EEW bits are used, and for an EEW 1
destination bit k enables byte k.

Each write port has a port stage of four entries: three in a pool and one
kept for the oldest instruction with an open destination group, which
``m_wr_oldest_tag`` shows when ``m_wr_oldest_valid`` is high. Both outputs
come from flops. ``s_wr_ready[p]`` is high, out of reset, when a pool entry of
port p is free, or when the kept entry is free and ``s_wr_tag[p]`` equals
``m_wr_oldest_tag`` with ``m_wr_oldest_valid`` high. It depends on the request
only through that one tag compare. An entry freed in a cycle shows in the
ready of the next, so three pool entries sustain one write per cycle per
port.

A write in a port stage is checked every cycle for its errors and its
hazards, and it is accepted when it enters its bank's write queue, two
cycles after its handshake at the earliest. At most one write of a port
enters a queue per cycle, the oldest instruction's first, and a write never
passes an earlier write of the same (tag, group) in its stage. A write in a
port stage is visible to no read and closes nothing.

Each bank write queue holds four writes in every lane. A port stage offers
a write only while its bank queue held at most two writes in the previous
cycle, so the last place of a queue can go only to a load return. A write
whose queue has no room for it waits in its stage and holds back none of
the port's writes to other banks, which are accepted while it waits.

``m_wr_accept[p]`` pulses in the cycle after a write of port p entered a bank
queue, with its tag and group, and ``m_ld_accept`` in the cycle after one or
more load returns left the transfer buffer for the queues. That cycle is the
first in which a read that depends on the write can be granted.

Unlike the read ports, a write or load offer that is not taken may be
withdrawn or replaced by another in the next cycle. An execution unit that
shares a write port between several instructions must offer the oldest
result it holds, or replace a refused offer with one of the instruction that
``m_wr_oldest_tag`` names, because a younger write can wait in the pool on an
older write to the same register.

``m_ld_tag_ready`` depends on no input of the same cycle. Entries of the
transfer buffer are kept only for open loads. An open load is an
instruction in flight, issued with ``s_iss_ld`` high, with a destination
group not yet closed. The oldest open load keeps three entries and every
other open load one, and bit t is high when tag t is in flight and the free
entries outnumber those kept for the open loads older than t. The kept counts
do not depend on the entries that those loads already hold. An instruction
issued without ``s_iss_ld`` keeps nothing and its load returns are refused
with ERR_OPERAND. A return's entry shows free in ``m_ld_tag_ready`` three
cycles after its handshake at the earliest, so the oldest open load can
return one group per cycle while younger returns fill the rest of the
buffer.

The rule cannot deadlock. An instruction that is not a load never waits on
the transfer buffer, and WAW and WAR hold it only behind older instructions.
The oldest open load always finds its three entries free of younger
returns, and its returns wait only on older instructions, which are not
loads or have closed their destinations, so they leave and the load closes.
The next open load is then the oldest. A younger load can fill only the
entries that no older open load keeps.
``s_ld_ready`` is ``m_ld_tag_ready[s_ld_tag]``, or 1 for a return that is
refused with an error.

Cross-lane port
~~~~~~~~~~~~~~~

=====================  ========  =========  ================================
port                   dir       width      meaning
=====================  ========  =========  ================================
s_xl_valid             in        1          cross-lane request
s_xl_ready             out       1          request done
s_xl_tag               in        3          tag of the reading instruction
s_xl_opnd              in        2          operand code
s_xl_index             in        VL_W       element index i
s_xl_last              in        1          last request of the operand
m_xl_valid             out       1          response, 6 cycles after the
                                            handshake
m_xl_data              out       DLEN       window
m_xl_err               out       1          the request was refused
m_xl_err_code          out       4          error code when refused
=====================  ========  =========  ================================

Status
~~~~~~

=======================  ====  ==========  ==================================
port                     dir   width       meaning
=======================  ====  ==========  ==================================
m_err_valid              out   NSRC        error report, one-cycle pulse
m_err_code               out   NSRC x 4    error code
m_err_tag                out   NSRC x 3    tag the error belongs to
m_perf_rd_grant          out   NR          read granted
m_perf_rd_conflict       out   NR          eligible read not granted
m_perf_rd_hazard         out   NR          read held by a hazard
m_perf_iss_undo_stall    out   1           issue held by a full undo log
m_perf_rollback          out   1           rollback done, or the cycle
                                           before it
m_perf_drain             out   1           a restore is written in lane 0
=======================  ====  ==========  ==================================

NSRC = 4 + NW. Error source 0 is the issue port, 1 the commit port, 2 the
kill port, 3 the load port and 4 + p write port p. An issue error carries the
expected tag, and other errors carry the tag of the request. The block has no
software-visible registers.

Port timing
~~~~~~~~~~~

Every port is synchronous to ``clk``. The timing budget below is part of the
port contract, and the synthesis constraints use exactly these figures. The
clock period is 2,604 ps (384 MHz) with 50 ps of clock uncertainty.

==========================================  ==============================
signal                                      budget
==========================================  ==============================
request inputs (valid, tag, payload),       valid at most 651 ps (25 %)
commit and kill                             after the clock edge, held at
                                            least 50 ps after it
ready outputs and ``m_ld_tag_ready``        valid at least 911 ps (35 %)
                                            before the next clock edge,
                                            held at least 50 ps after it
responses, rollback done, errors, status    valid at least 911 ps before
and events                                  the next clock edge, held at
                                            least 50 ps after the edge
==========================================  ==============================

Requesters launch valid and payload from flops and take ready into their own
next-state logic, so a request arrives early in the cycle and a ready is
needed only at the requester's flops. A ready that depends on the request of
the same cycle (the read, load and cross-lane ports) thus has about 990 ps
from input to output. The write ports' readies come from flops of the block
and one tag compare. ``rst_n`` is not timed before placement.

Instruction life
----------------

Issue
~~~~~

At an issue handshake the block checks the descriptor. An instruction that
fails a check takes the expected tag, does nothing, is complete at once and
is reported on error source 0 one cycle later. When several checks fail, the
lowest code is reported. The tag of a refused instruction stays in flight
until it is committed or killed, as for any other. Every read, write, load and
cross-lane request of an instruction refused at issue is refused with
ERR_OPERAND.

- Tags are issued in order modulo 8, starting from 0 after reset. The tag
  is also the scoreboard slot.
- An issue waits while the slot of the expected tag still holds an older
  instance of the tag.
- A non-speculative issue is legal only when every older instruction has
  committed. A commit in the cycle of the issue does not count.
- EMUL is LMUL x EEW / SEW for an ordinary operand, and 1 for an EEW 1 or
  element-0 operand. An element-0 operand has no alignment check.
- The mask operand, declared when ``s_iss_vm`` is 0, is v0 at EEW 1.

Body ranges
~~~~~~~~~~~

The body range of an ordinary operand or destination at EEW is groups
floor(vstart x EEW / DLEN) to ceil(vl x EEW / DLEN) - 1, with EEW 1 for the
mask layout. It is empty when vstart is at or above vl.

- An element-0 source has group 0 as its body, whatever vl and vstart are,
  because vmv.x.s and vfmv.f.s read element 0 even when vl is 0.
- An element-0 destination has group 0 as its body when vstart is below vl,
  and is empty otherwise. Element 0 is written even when vstart is not 0,
  because vmv.s.x and the reductions name element 0 and do nothing only when
  vstart is at or above vl.

Segment operands
~~~~~~~~~~~~~~~~

A segment load or store of nf fields (1 to 8) is issued with
``s_iss_nf`` = nf - 1. The field count applies to the destination when
``s_iss_vd_en`` is set and to vs3 when it is declared, and never to vs1,
vs2 or the mask. When neither is declared it is ignored, and with nf = 1
every rule below reduces to the ordinary one. In this section M = max(1,
EMUL) is the number of registers of one field, with EMUL = 1 for an EEW 1 or
element-0 operand, and GPF = M x WPR is the number of groups of one field.

Layout and numbering:

- Field f, for f from 0 to nf - 1, is the register group based at
  R + f x M, where R is the operand's base register.
- Group g of field f has the index J = f x GPF + g on the ports
  (``s_rd_group``, ``s_wr_group``, ``s_ld_group``) and in the acceptance
  reports. Because the fields are contiguous, group J is still group
  J mod WPR of register R + J / WPR, and J stays below NGRP.
- Element e of field f is in group f x GPF + floor(e x EEW / DLEN), and
  the byte rules of the writes section apply to g = J mod GPF: byte k of
  group J holds element (g x DBYTES + k) / (EEW / 8) of its field.

Bodies and closed groups:

- Every field has the operand's ordinary body range [lo, hi) of the body
  ranges section, so the body of the operand is every J = f x GPF + g with
  f below nf and lo <= g < hi. The body is empty when the ordinary range is.
- The span of a non-empty segment body is [lo, (nf - 1) x GPF + hi). The
  groups of the span that lie between the fields' bodies are closed at
  issue, like every group outside the body. A write or load return to such a
  group is ERR_CLOSED, and one outside the span is ERR_RANGE.
- A segment destination is complete when the body groups of every field are
  closed, and it is open while any of them is not.

Reads of a segment vs3 go segment-first, g outer and f inner: (lo, 0),
(lo, 1) up to (lo, nf - 1), then (lo + 1, 0), and so on, each body group
once. The group after J = f x GPF + g is J + GPF when f is below nf - 1, and
g + 1 (field 0) when f = nf - 1. The operand is read to its end after group
(nf - 1) x GPF + hi - 1. A read of any other group is refused with ERR_ORDER
when it lies in the span, and with ERR_RANGE when it lies outside the span or
the operand is read to its end.

Hazards:

- RAW and WAW apply group by group to every register of every field, as for
  any operand. A read of group J waits for every older writer of the bytes of
  J to close that group, and a write of J waits for every older writer of J.
- WAR against a segment vs3 is kept for the operand as a whole rather than per
  field. A write or load return of a younger instruction to group J of the
  operand's registers (J counted from its base R) waits while the operand is
  not read to its end and gn <= J < (nf - 1) x GPF + hi, where gn is g of
  the operand's next group. This covers every group still to be read, and
  also holds groups of fields 1 and up below gn that were already read.
- A segment vs3 declared cross-lane is refused (ERR_OPERAND), so the
  cross-lane rules never meet a segment operand. A cross-lane read of
  registers that an older segment destination writes has RAW on every group
  it reads, as for any destination.

Undo reservations:

- The exact reservation of a speculative issue counts, per sub-log, the body
  groups of every field. ERR_UNDO is raised when that count exceeds a
  sub-log's depth in any sub-log.
- For a speculative destination with nf above 1, ``s_iss_ready`` needs
  RES_SPAN(S) free entries in every sub-log, with S = nf x M. RES_SPAN(S) is
  the largest number of groups that S consecutive whole registers vb to
  v(b + S - 1) map to one sub-log, over every b from 0 to 32 - S, capped at
  the sub-log depth. An illegal vtype or EEW code, an EMUL above 8 or an S
  above 8 takes RES_SPAN(8). An EMUL below 1/8 counts as M = 1.

A fault of T at element i keeps the bytes of elements below i in every field
of T's destination and restores the bytes of elements at or above i in every
field. Let gi be the group of a field that holds element i and the byte
offset of i inside it as in the kill and fault section. T's pending writes
and transfer-buffer returns to a group J with g = J mod GPF are dropped when
g > gi, trimmed to the bytes below the offset when g = gi, and kept when
g < gi. T's undo entries of groups with g < gi are freed at once. The load
unit raises the fault only after every group holding elements below i, in
every field, is closed.

An issue with nf above 1 is refused, with the lowest code that applies, when:

- nf x M of an operand that nf applies to is above 8 (ERR_EMUL);
- that operand's base is not a multiple of its EMUL (ERR_ALIGN, as for any
  ordinary operand);
- its last field runs past v31, that is R + nf x M is above 32, for an
  element-0 or EEW 1 operand too (ERR_ALIGN);
- both the destination and vs3 are declared (ERR_OPERAND);
- vs3 is declared cross-lane (ERR_OPERAND).

ERR_OPERAND ranks after the other issue codes, so ERR_UNDO is reported
before it.

Reads
~~~~~

Each operand is read in increasing group order, each group of its body range
once, through any read port. A segment vs3 follows its own order, given
above. A read of group J by instruction T returns, byte
for byte, the value that program order gives: every byte written by an older
instruction and none written by a younger one. What an instruction reads of a
group that it has written itself is undefined, so an execution unit reads a
source group before it writes an overlapping destination group. The block
waits until the value is there:

- RAW: the read is eligible once every older instruction that writes the
  same register group byte has closed the group. It is eligible in the cycle
  after the closing write is accepted, which is the cycle of its acceptance
  pulse.
- A read of a row with a restore pending waits until the restore is written.

An eligible read is granted within 2 x NR cycles. A dependent read is granted
in the cycle of its producer's acceptance pulse, unless a cross-lane
request, a request of an older instruction, or one that has waited NR cycles,
wins its bank that cycle. A bank read slot also serves the undo log's save of a queued write,
which ranks by its tag's age like a read, is never urgent and loses every
tie, so it can take the bank from a younger read that has not waited NR
cycles. The read of a killed tag that was granted before the kill still
returns data, which the requester drops.

Writes
~~~~~~

A write names its destination group J. Groups may be written in any order,
and one group may be written more than once. All writes of one (tag, group)
come through one port, in order, and the write with ``s_wr_last`` (or
``s_ld_last``) closes the group. Every group of the destination body gets a
closing write, even when all its elements are disabled. Groups outside the
body are closed from issue.

A write is accepted when it enters a bank write queue: from its port stage
for a write port, and when it leaves the transfer buffer for the load port.
A write to a group of register r is accepted only when:

- WAW: every older instruction that writes the same group has closed it.
- WAR: every older instruction reading that group through the read ports
  has read it, and every older instruction reading it through the cross-lane
  port has released the operand.

At most one write per bank is accepted per cycle, oldest instruction first,
then lower port number, with the load transfer buffer after the write ports.
The order holds among the writes offered in that cycle, and a port stage
offers no write to a queue that held three writes in the previous cycle.
A write port's stage offers its oldest instruction's write that is clear of
its hazards, so a younger write held by a hazard never holds back another.

The bytes written are the element enables AND the body range [vstart, vl),
expanded at the destination EEW:

- Byte k of group J is written when its element n = (J x DBYTES + k) /
  (EEW / 8) has vstart <= n < vl and enable bit n mod (DLEN / EEW) is set.
- For an EEW 1 destination, byte k is written when enable bit k is set and
  the byte holds a bit in [vstart, vl). The writer supplies the other bits of
  such a byte.
- For an element-0 destination, exactly the bytes of element 0 are written,
  when enable bit 0 is set and the body is not empty.
- Masked-off and tail elements keep their values. The agnostic policies are
  treated as undisturbed.

The load port fills a transfer buffer of eight groups, so load returns never
take a write port. Returns leave the buffer in any order as their banks and
hazards allow, so a return held by WAW or WAR never holds back another. At
most one return leaves per bank and cycle, oldest tag first, and returns of
one (tag, group) leave in arrival order. A return can leave two cycles after
its handshake at the earliest, and two cycles after its hazards clear,
because its hazard flag is registered and each bank's pick among the flagged
returns is registered as well. ``m_ld_accept`` therefore pulses three cycles
after the handshake at the earliest.
Which tags the buffer takes is given under the load port above.

Commit and retire
~~~~~~~~~~~~~~~~~

Tags commit in order, one per cycle. A committed instruction can no longer be
killed, its undo entries are freed and its later writes are not saved. Commit
may come before the instruction has finished. A commit in the cycle an
instruction is issued cannot name it.

The slot frees when its instruction is committed and complete: every
destination body group closed, every operand read to the end, every
cross-lane operand released, and no write of it left in a port stage, the
transfer buffer or the write queues. An instruction with only empty bodies
and no cross-lane operand is complete at issue. A cross-lane operand is held
until its request with ``s_xl_last`` or a kill even when the body is empty,
because a window is not bounded by the body, so an execution unit sends at
least one request with ``s_xl_last`` for every cross-lane operand that it
declares. A freed slot can be issued the next cycle.

Kill and fault
~~~~~~~~~~~~~~

A kill of T rolls back T and every younger instruction in flight. Their
writes are undone, so each register they wrote returns to the value it had
before T, and their slots are freed. Writes of T and younger tags offered in
the kill cycle are dropped, and from the next cycle the execution units
present none.

A fault of T at element i is accepted only when T is the oldest uncommitted
instruction, counting a commit of the next older tag in the same cycle. The
element i must be below T's vl, and for an EEW 1 destination a multiple of 8,
or the fault is ERR_KILL. It rolls back every younger instruction and T's bytes of
elements at or above i, at T's destination EEW. T's elements below i become
permanent. T's pending writes to groups above the one holding element i are
dropped, and those to that group are trimmed to elements below i. The load
unit raises a fault only after every group holding elements below i is
closed, and sends nothing of T after it. A segment destination applies the
rule to each field, as given under segment operands.

Rollback done (``m_rb_valid``) reports T, the fault flag and vstart (i for a
fault, 0 for a kill). The issuer continues with tag T, and ``s_iss_ready``
can be high from the cycle after the pulse, while restores may still be
draining. From that cycle every read sees the restored state, since a read of
a row with a restore pending waits. ``s_kill_ready`` is high out of reset,
except from the cycle after an accepted kill or fault until its rollback is
done and its restores have drained.

- An instruction issued while restores drain has every read, cross-lane read,
  write and load return held until the drain ends, and a held read counts as
  a hazard. Load returns are still taken into the transfer buffer.

- On a fault, T's kept writes save nothing more and T's undo reservations
  are released. Tag T is issued again only when no undo entry of its old
  instance is live and no write of it is left in the block.
- When several killed instructions saved the same word, the oldest saved
  value is written back. A younger restore of that word is skipped only for
  the bytes that an older restore of the word writes, because a fault restores
  just the bytes of elements at or above i.
- A save that is on its way to the log when the kill is taken is marked
  restore-pending when it lands. Restores drain, and rollback done is raised,
  only after every such save has landed, or the drain could write a younger
  value over an older one.
- A fault frees at once T's undo entries of groups that lie wholly below
  element i, since those bytes are now permanent.
- Only speculative instructions save old values, so only they can be killed
  or take a fault. A kill or a fault of a tag issued without the speculative
  flag is ERR_KILL and changes nothing. The issuer therefore sends every
  instruction that can fault or be killed with the flag, even when every
  older instruction has committed, so that a fault restores the elements at
  and above i.
- An instruction refused with ERR_UNDO (a destination that no sub-log can
  ever hold) is killed and resent without the flag once every older
  instruction has committed. Only for such an instruction does the load unit
  hold back writes at or above an element that may still fault.
- A store that the load-store unit shows as committed store pending was
  committed before it was done and can still fault. While that status is
  high the issuer treats the store as uncommitted: it commits nothing
  younger and issues nothing without the speculative flag, so that the
  store's fault can still roll back every younger instruction.
- A commit and a kill of the same tag in one cycle is ERR_COMMIT, and the
  kill proceeds.
- A kill drops, in its own cycle, every write of a killed tag in the port
  stages and every write of a killed tag offered in that cycle, without an
  error report. A fault of T drops T's writes in the port stages, since the
  load unit and the issuer fault T only after every group of T holding
  elements below i is closed.
- From the cycle after the kill handshake up to and including the cycle of
  rollback done, no write and no load return is accepted, and returns
  already in the transfer buffer and writes in the port stages wait. A
  return held in the transfer buffer leaves three cycles after rollback
  done at the earliest.
- Rollback done comes three cycles after the kill handshake. The rollback
  finishes with its last restore write, and ``s_kill_ready`` is high again in
  the next cycle. A bank takes one restore per cycle from the fourth cycle
  after the handshake, so a rollback with N restores in one bank finishes
  N + 3 cycles after the handshake at the earliest. The requirement of
  (live undo entries of the lane / BANKS) + 6 cycles to the last restore
  write is therefore met while the restores are spread over the banks and
  missed when they crowd one bank.

Cross-lane reads
~~~~~~~~~~~~~~~~

A source declared with the cross-lane flag is read only through the
cross-lane port. A request names element i of the operand. The response is
the DLEN-bit window of the register group that starts at byte
o = i x EEW / 8, with bytes past the end of the register group as zero. For
EEW 1, o is i / 8 rounded down. The register group holds EMUL x VLEN / 8
bytes, so at a fractional EMUL it ends inside its register, as VLMAX does in
RVV 1.0, and an index whose byte o lies past it is ERR_RANGE.

The window needs group G = o / DBYTES, and G + 1 as well when o is not a
multiple of DBYTES and G + 1 lies inside the register group. RAW applies to
every group read. The operand is held against younger writers until the
request with ``s_xl_last`` is done, or a kill.

The port has a request stage. ``s_xl_ready`` depends on the request
through the lookup of its tag and operand, which selects flops of the block,
and the range and near compares of its index. The stage decodes the request
it took, and the request takes its banks in the next cycle ahead of every
other requester of those banks. The response comes six cycles after the
handshake, whatever the window. A refused cross-lane request returns zero
data.

The port holds the upper group of its last window (its only group when it
needed one). A window of the same tag and operand is near when its group G
is the held group or the one below it, or is the one above it and the window
needs G alone. Any window, near or far, is taken at one per cycle, so a
slide stream in either direction and a gather at random indices both run at
one window per cycle. ``s_xl_ready`` is high, out of reset, when the stage can
take a request, no read-port request of the lane has waited long enough that
the window's grants could push it past its bound, and:

- for a near window, its new group (if it needs one) is clear of RAW, as a
  read port's next group would be;
- for any other window, every group of the operand's register group was
  clear of RAW in the cycle before;
- for a request refused with an error, always.

A far window thus sees a closing write one cycle later than a read port
does. It can be taken from the cycle after the acceptance pulse of the last
closing write of its register group, and from the second cycle after the
reader's issue handshake.

The wait limit depends on the banks the window may need. A request that reads
no bank is not taken while a read-port request has waited NR cycles, a near
window with a new group while one has waited NR - 1 cycles, and any other
window while one has waited NR - 2 cycles, because it may turn out to need
two grants in one bank. The read ports' 2 x NR bound thus holds with the
cross-lane port at full rate.

A window whose two new groups lie in one bank takes consecutive grants, so
the stage takes no request in the cycle after it.

Protocol errors
---------------

A refused request is dropped and reported: a read or cross-lane request by
its response, a write by its port stage on its error source in the cycle
after the stage checks it (two cycles after the handshake at the earliest),
and every other request on its error source one cycle after the handshake.
A refused load or commit request is taken at once (its ready is high), and
so is a refused kill unless a rollback or restore drain is running. A refused
issue is taken when ``s_iss_ready`` is high, as any other issue, a refused
write when its port stage has room, like any other, and a refused read as
the read port section gives.

=============================================  ===========  ==============
case                                           code         port
=============================================  ===========  ==============
tag not in flight                              ERR_NOTAG    read, write,
                                                            load,
                                                            cross-lane
operand not declared, or declared cross-lane   ERR_OPERAND  read
operand not declared, or not cross-lane        ERR_OPERAND  cross-lane
no destination declared                        ERR_OPERAND  write, load
issued without the load flag                   ERR_OPERAND  load
group outside the body, or operand at its end  ERR_RANGE    read
group outside the destination body             ERR_RANGE    write, load
element index past the register group          ERR_RANGE    cross-lane
group not the operand's next group             ERR_ORDER    read
request after the one with last                ERR_ORDER    cross-lane
write to a closed group                        ERR_CLOSED   write, load
tag not in flight or committed                 ERR_KILL     kill
tag issued without the speculative flag        ERR_KILL     kill
fault of a tag not the oldest uncommitted      ERR_KILL     kill
fault element out of range                     ERR_KILL     kill
commit of a tag not the oldest uncommitted     ERR_COMMIT   commit
commit and kill of one tag in one cycle        ERR_COMMIT   commit
=============================================  ===========  ==============

When one request breaks several rules, the first row of this table that
applies gives the code.

Requests that meet
------------------

- A read and a write of one group in one cycle: the read returns the value
  before that write when the writer is younger, and waits for it when the
  writer is older, by the hazard rules above.
- Two writes to one group by different instructions: accepted in program
  order by WAW. Two writes of one instruction to one group: in port order,
  which the writer keeps by using one port.
- Two writes to one bank in one cycle: one is accepted, oldest instruction
  first, then lower port number, then the load transfer buffer.
- Two reads of one bank in one cycle: one wins, first the cross-lane
  port's request, then a request that has waited NR cycles (longest wait
  first), then the oldest instruction, then the lower port number, then a
  save of the undo log.
- Two or more read port requests of one bank and row in one cycle, for
  different operands: when one of them wins the bank, the others are
  granted with it and take the same bank read. They may belong to one
  instruction (vs1 and vs2 of one register) or to several (a store and the
  next FMA reading one accumulator group).
- Two read requests of one operand and group in one cycle: they need the
  same word but never share it. The lower port is granted first and the
  other request is refused with ERR_ORDER once the pointer has moved. A requester reads an
  operand through one port at a time.
- A read request waiting on a hazard holds its port. A requester must not
  fill every port it owns with such requests while an older instruction's read
  waits for one of them, or the reads deadlock.
- An issue and a commit in one cycle: independent. A commit cannot name the
  tag being issued.
- An issue and a kill in one cycle: the issue waits, since ``s_iss_ready`` is
  low in a cycle with ``s_kill_valid`` high.
- A retire and an issue of the same tag: the issue waits one cycle.
- A kill and a write or load return of a killed tag in one cycle: the
  request is dropped without an error report.
- A kill and a read of a killed tag in one cycle: the read port may still
  grant the read, which then returns data without an error, and the
  requester drops it. A cross-lane request of a killed tag is not taken.

Reset
-----

``rst_n`` low clears all control state and leaves register contents alone.
While it is low every ready is low, no response is valid and
``m_ld_tag_ready`` is zero. Responses of reads granted before the reset are
not returned. The first cycle with ``rst_n`` high accepts an issue, whose
expected tag is 0. Register contents after reset are whatever they were, or
undefined after power-up, so the testbench writes every register before it
checks one.

Performance events
------------------

Each performance output is high in every cycle that it counts. The three
read events come from flops and show in the cycle after the cycle they count,
so they stay out of the grant path. The others show in the cycle they count.

- ``m_perf_rd_grant[p]``: port p was granted a valid read. A read granted
  with another port's read of its word counts as a grant. A refused read is
  not counted, even when the kill of its cycle drops its report.
- ``m_perf_rd_conflict[p]``: port p held an eligible read that was not
  granted because another request won its bank.
- ``m_perf_rd_hazard[p]``: port p held a read that RAW or a pending restore
  made ineligible.
- ``m_perf_iss_undo_stall``: an issue request was held only for want of undo
  room.
- ``m_perf_rollback``: high in the cycle of rollback done and in the cycle
  before it, so every accepted kill or fault counts two cycles.
- ``m_perf_drain``: a restore was written to a bank of lane 0 in this
  cycle. The last such cycle of a rollback is its finish.
- The bank conflict rate of a run is the sum of conflict pulses over the sum
  of grant and conflict pulses.
