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
dvr_chain   1                         issue checks, eight slots, hazards, age,
                                      write byte enables, commit, retire, errors
dvr_body    5 in dvr_chain            one operand's EMUL, checks and body range
dvr_map     in dvr_chain              (register, group) to (word, bank, row)
dvr_hazard  NR + NW + 1 in dvr_chain  one word against every older slot: open
                                      destination groups and readers ahead
dvr_byteen  NW + 1 in dvr_chain       byte enables of one destination group
dvr_lane    LANES                     structural slice
dvr_rdarb   1 per lane                read arbitration, bank read, bypass merge,
                                      port alignment
dvr_wrbuf   1 per lane                bank write queues, load transfer buffer,
                                      bank write, bypass overlay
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
arbitration path. RAW is evaluated on the current closed bitmaps, which
already hold every write accepted in an earlier cycle, so a read becomes
eligible in the cycle after its producer's closing write is accepted.

``dvr_rdarb`` runs three stages:

1. Arbitration (cycle t). Each bank grants one of the eligible requests that
   map to it: first an urgent request (one that has waited NR cycles), the
   longest wait first, then the lowest age rank, then the lower port number.
   A refused request (``rd_drop``) is granted at once and takes no bank.
2. Bank read (t + 1). The granted row is read from the bank, whose output is
   registered, and ``dvr_wrbuf`` returns the byte overlay of every queued
   write to that row, merged in queue order. The overlay is registered.
3. Port alignment (t + 2). The bank word is merged with the overlay and
   steered to the granted port, into the response flop. The response is valid
   in t + 3.

A bank read of the row being written in the same cycle returns the old word,
and the overlay includes the queue head that is being written in that cycle,
so the read sees it.

Write path
----------

``dvr_chain`` checks each write port's request against the slots: protocol
errors, WAW and WAR against older slots. It computes the byte enables from
the element enables and the body range at the destination EEW, and the word's
bank and row. ``dvr_wrbuf`` accepts, per bank, the lowest-rank request among
the write ports that are clear of hazards and the transfer buffer's candidate,
when the bank queue has room. Lane 0's accepts are the write-port readies.

The load port writes the transfer buffer (eight entries). Each cycle the
buffer offers one candidate, the earliest-arrived entry of the oldest tag it
holds, to ``dvr_chain`` for the hazard check and to its bank's pick. The
candidate is accepted like a write-port write. Picking the oldest tag first is
what keeps the reserved last entry useful (design review finding R1), and
picking in arrival order within a tag keeps partial returns of one group in
order (R5).

Each bank queue holds four entries. Its head writes the bank every cycle it is
not empty.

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
err_sew       out   1         EEW reserved or above ELEN
err_emul      out   1         EMUL outside 1/8 to 8
err_align     out   1         base not a multiple of EMUL, or past NREGS
body_lo       out   GRP_W+1   first body group
body_hi       out   GRP_W+1   one past the last body group; empty when
                              body_lo >= body_hi
============  ====  ========  ===========================================

dvr_ram
~~~~~~~

Parameters DEPTH and WIDTH (a multiple of 8). A register-file macro is used
when WIDTH is 64 and DEPTH is 64 (one fakeregfile 64x64) or a multiple of 128
(fakeregfile 128x64 macros stacked in depth). Flops are used otherwise, which
keeps every flop array at 32 x 64 bits or less.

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

====================  ====  ===============  ====================================
port                  dir   width            meaning
====================  ====  ===============  ====================================
rd_valid              in    NR               top's s_rd_valid
rd_tag                in    NR x 3
rd_opnd               in    NR x 2
rd_group              in    NR x GRP_W
rd_req                out   NR               valid, no error, RAW clear
rd_drop               out   NR               valid with a protocol error
rd_err_code           out   NR x 4           code for rd_drop
rd_hazard             out   NR               valid, no error, RAW not clear
rd_bank               out   NR x BANK_W      bank of the requested group
rd_row                out   NR x ROW_W       row of the requested group
rd_age                out   NR x 3           age rank of the tag
rd_grant              in    NR               lane 0's grants (rd_req or rd_drop)
wr_valid              in    NW               top's s_wr_valid
wr_tag                in    NW x 3
wr_group              in    NW x GRP_W
wr_elem_en            in    NW x DBYTES
wr_last               in    NW
wr_req                out   NW               valid, no error, WAW and WAR clear
wr_drop               out   NW               valid with a protocol error
wr_bank               out   NW x BANK_W
wr_row                out   NW x ROW_W
wr_age                out   NW x 3
wr_be                 out   NW x DBYTES      byte enables of the whole group
wr_accept             in    NW               lane 0's accepts of wr_req
ld_valid              in    1                top's s_ld_valid
ld_tag                in    3
ld_group              in    GRP_W
ld_elem_en            in    DBYTES
ld_last               in    1
ld_push               out   1                return taken into the buffer
ld_drop               out   1                return refused with an error
ld_bank               out   BANK_W
ld_row                out   ROW_W
ld_be                 out   DBYTES
ld_tag_ready          out   8                top's m_ld_tag_ready
tb_free               in    4                lane 0's free buffer entries, 0 to 8
tb_cand_valid         in    1                lane 0's buffer candidate
tb_cand_tag           in    3
tb_cand_group         in    GRP_W
tb_cand_last          in    1
tb_cand_ok            out   1                candidate in flight, hazards clear
tb_cand_age           out   3
tb_accept             in    1                lane 0 accepted the candidate
tag_busy              in    8                lane 0 holds a write of the tag
head_tag              out   3                oldest tag in flight
err_valid             out   NSRC             top's m_err_valid
err_code              out   NSRC x 4
err_tag               out   NSRC x 3
perf_iss_undo_stall   out   1
perf_rollback         out   1
perf_drain            out   1
====================  ====  ===============  ====================================

``s_iss_ready``, ``rd_*``, ``wr_*`` and ``ld_push`` are low while ``rst_n`` is
low. ``ld_push`` is ``ld_valid & ld_tag_ready[ld_tag]`` for a return with no
error. The top drives ``s_wr_ready = wr_accept | wr_drop`` and
``s_ld_ready = ld_push | ld_drop``.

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
rd_grant              out   NR               grants, stage 1
bank_rd_en            out   BANKS            stage 2 bank reads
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
ld_push               in    1                from dvr_chain
ld_tag                in    3
ld_group              in    GRP_W
ld_last               in    1
ld_bank               in    BANK_W
ld_row                in    ROW_W
ld_be                 in    8
ld_data               in    64
tb_free               out   4                free entries, from flops
tb_cand_valid         out   1                candidate, from flops
tb_cand_tag           out   3
tb_cand_group         out   GRP_W
tb_cand_last          out   1
head_tag              in    3                oldest tag in flight, from dvr_chain
tb_cand_ok            in    1                from dvr_chain
tb_cand_age           in    3
tb_accept             out   1
tag_busy              out   8                a queue or buffer entry of the tag
bank_wr_en            out   BANKS
bank_wr_row           out   BANKS x ROW_W
bank_wr_data          out   BANKS x 64
bank_wr_be            out   BANKS x 8
byp_row               in    BANKS x ROW_W    from dvr_rdarb
byp_data              out   BANKS x 64       queued bytes of that row
byp_be                out   BANKS x 8
====================  ====  ===============  ====================================

``tag_busy`` and ``tb_cand_*`` depend only on flops. An accepted write enters
its bank queue at the end of the cycle and a pushed return enters the buffer
at the end of the cycle.

dvr_lane
~~~~~~~~

Structural. It takes the broadcast control inputs of ``dvr_rdarb`` and
``dvr_wrbuf`` with the lane's own 8-bit slice of every byte-enable bus and its
own 64-bit slice of every data bus, and returns the outputs of both units.
Banks are instances ``g_bank[b].u_bank`` and units are ``u_rdarb`` and
``u_wrbuf``. The top names lanes ``g_lane[l].u_lane``.
