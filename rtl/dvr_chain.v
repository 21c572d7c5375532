// Scoreboard of the eight instruction slots: age, read and load checks, write port stages, commit and retire.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_chain #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
) (
    clk,
    rst_n,
    s_iss_valid,
    s_iss_ready,
    s_iss_tag,
    s_iss_spec,
    s_iss_vsew,
    s_iss_vlmul,
    s_iss_vill,
    s_iss_vl,
    s_iss_vstart,
    s_iss_vm,
    s_iss_src_en,
    s_iss_src_reg,
    s_iss_src_eew,
    s_iss_src_xlane,
    s_iss_src_elem0,
    s_iss_vd_en,
    s_iss_vd_reg,
    s_iss_vd_eew,
    s_iss_vd_elem0,
    s_iss_nf,
    s_iss_ld,
    s_cmt_valid,
    s_cmt_tag,
    s_kill_valid,
    s_kill_ready,
    s_kill_tag,
    s_kill_fault,
    s_kill_index,
    m_rb_valid,
    m_rb_tag,
    m_rb_fault,
    m_rb_vstart,
    rd_valid,
    rd_tag,
    rd_opnd,
    rd_group,
    rd_req,
    rd_drop,
    rd_late,
    rd_err_code,
    rd_hazard,
    rd_bank,
    rd_row,
    rd_age,
    rd_share,
    rd_rival,
    rd_first,
    rd_bank_req,
    rd_grant,
    xl_tag,
    xl_opnd,
    xl_index,
    lk_inflight,
    lk_xlane,
    lk_in_range,
    lk_released,
    lk_drop,
    lk_written,
    lk_base,
    lk_eew,
    lk_emul,
    lk_frac,
    raw_tag,
    raw_word,
    raw_ok,
    rel_valid,
    rel_tag,
    rel_opnd,
    s_wr_valid,
    s_wr_ready,
    s_wr_tag,
    s_wr_group,
    s_wr_data,
    s_wr_elem_en,
    s_wr_last,
    wr_req,
    wr_tag,
    wr_group,
    wr_bank,
    wr_row,
    wr_age,
    wr_be,
    wr_data,
    wr_accept,
    wq_count,
    m_wr_oldest_valid,
    m_wr_oldest_tag,
    m_wr_accept,
    m_wr_accept_tag,
    m_wr_accept_group,
    ld_valid,
    ld_tag,
    ld_group,
    ld_elem_en,
    ld_last,
    ld_push,
    ld_drop,
    ld_bank,
    ld_row,
    ld_be,
    ld_tag_ready,
    tb_free,
    tb_valid,
    tb_alloc,
    tb_tag,
    tb_group,
    tb_last,
    tb_clear,
    tb_leave,
    m_ld_accept,
    tag_busy,
    head_tag,
    wr_save,
    ld_save,
    cmt_valid,
    cmt_tag,
    kill_valid,
    kill_tag,
    kill_fault,
    kill_set,
    kill_group,
    kill_be,
    kill_mask,
    reserve_ask,
    reserve_take,
    reserve_tag,
    reserve_need,
    reserve_room,
    rb_busy,
    rb_done,
    drain_busy,
    tag_held,
    err_valid,
    err_code,
    err_tag,
    perf_iss_undo_stall
);
  `include "dvr_defs.vh"

  // CONSTANTS
  localparam integer PTR_W = GRP_W + 1;
  localparam integer NOPS = NSLOT * NOPND;
  localparam integer OPS_W = TAG_W + OPND_W;
  localparam integer BYTE_W = VL_W + 3;
  localparam integer NSRC_ISS = 4;  // issue checks run on vs1, vs2, vs3 and the mask
  localparam integer EMUL_W = 2;  // log2 of the registers in a group
  localparam integer FRAC_W = 2;  // log2 of 1 / EMUL for a fraction
  localparam integer QCNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer COUNT_W = $clog2(VL_W + 1);  // log2 of an element count
  localparam integer REG_BYTES_LOG = $clog2(VLEN / 8);

  // CLOCK AND RESET
  input clk;
  input rst_n;

  // ISSUE
  input s_iss_valid;
  output s_iss_ready;
  input [TAG_W-1:0] s_iss_tag;
  input s_iss_spec;
  input [2:0] s_iss_vsew;
  input [2:0] s_iss_vlmul;
  input s_iss_vill;
  input [VL_W-1:0] s_iss_vl;
  input [VL_W-1:0] s_iss_vstart;
  input s_iss_vm;
  input [2:0] s_iss_src_en;
  input [3*REG_W-1:0] s_iss_src_reg;
  input [3*3-1:0] s_iss_src_eew;
  input [2:0] s_iss_src_xlane;
  input [2:0] s_iss_src_elem0;
  input s_iss_vd_en;
  input [REG_W-1:0] s_iss_vd_reg;
  input [2:0] s_iss_vd_eew;
  input s_iss_vd_elem0;
  input [NF_W-1:0] s_iss_nf;
  input s_iss_ld;  // the destination is written through the load port

  // COMMIT, KILL AND ROLLBACK
  input s_cmt_valid;
  input [TAG_W-1:0] s_cmt_tag;
  input s_kill_valid;
  output s_kill_ready;
  input [TAG_W-1:0] s_kill_tag;
  input s_kill_fault;
  input [VL_W-1:0] s_kill_index;
  output m_rb_valid;
  output [TAG_W-1:0] m_rb_tag;
  output m_rb_fault;
  output [VL_W-1:0] m_rb_vstart;

  // READ LOOKUP
  input [NR-1:0] rd_valid;
  input [NR*TAG_W-1:0] rd_tag;
  input [NR*OPND_W-1:0] rd_opnd;
  input [NR*GRP_W-1:0] rd_group;
  output [NR-1:0] rd_req;
  output [NR-1:0] rd_drop;  // refused at once, without a bank
  output [NR-1:0] rd_late;  // arbitrated, then refused
  output [NR*ERR_W-1:0] rd_err_code;
  output [NR-1:0] rd_hazard;
  output [NR*BANK_W-1:0] rd_bank;
  output [NR*ROW_W-1:0] rd_row;
  output [NR*TAG_W-1:0] rd_age;
  output [NR*NR-1:0] rd_share;  // bit q of row p: port q reads p's word for another operand
  output [NR*NR-1:0] rd_rival;  // bit q of row p: port q requests p's bank
  output [NR*NR-1:0] rd_first;  // bit q of row p: q's age ranks ahead of p's
  output [NR*BANKS-1:0] rd_bank_req;  // bit c of row p: port p requests bank c
  input [NR-1:0] rd_grant;

  // CROSS-LANE LOOKUP, RAW AND RELEASE
  input [TAG_W-1:0] xl_tag;
  input [OPND_W-1:0] xl_opnd;
  input [VL_W-1:0] xl_index;
  output lk_inflight;
  output lk_xlane;
  output lk_in_range;  // xl_index inside the register group
  output lk_released;
  output lk_drop;
  output lk_written;
  output [REG_W-1:0] lk_base;
  output [2:0] lk_eew;
  output [EMUL_W-1:0] lk_emul;
  output [FRAC_W-1:0] lk_frac;
  input [TAG_W-1:0] raw_tag;
  input [XL_REQS*WORD_W-1:0] raw_word;
  output [XL_REQS-1:0] raw_ok;
  input rel_valid;
  input [TAG_W-1:0] rel_tag;
  input [OPND_W-1:0] rel_opnd;

  // WRITE PORTS
  input [NW-1:0] s_wr_valid;
  output [NW-1:0] s_wr_ready;
  input [NW*TAG_W-1:0] s_wr_tag;
  input [NW*GRP_W-1:0] s_wr_group;
  input [NW*DLEN-1:0] s_wr_data;
  input [NW*DBYTES-1:0] s_wr_elem_en;
  input [NW-1:0] s_wr_last;

  // WRITES OFFERED TO THE BANK QUEUES
  output [NW-1:0] wr_req;
  output [NW*TAG_W-1:0] wr_tag;
  output [NW*GRP_W-1:0] wr_group;
  output [NW*BANK_W-1:0] wr_bank;
  output [NW*ROW_W-1:0] wr_row;
  output [NW*TAG_W-1:0] wr_age;
  output [NW*DBYTES-1:0] wr_be;
  output [NW*DLEN-1:0] wr_data;
  input [NW-1:0] wr_accept;
  input [BANKS*QCNT_W-1:0] wq_count;  // lane 0's queue fill, from flops

  // WRITE STATUS
  output m_wr_oldest_valid;
  output [TAG_W-1:0] m_wr_oldest_tag;
  output [NW-1:0] m_wr_accept;
  output [NW*TAG_W-1:0] m_wr_accept_tag;
  output [NW*GRP_W-1:0] m_wr_accept_group;

  // LOAD PORT AND TRANSFER BUFFER
  input ld_valid;
  input [TAG_W-1:0] ld_tag;
  input [GRP_W-1:0] ld_group;
  input [DBYTES-1:0] ld_elem_en;
  input ld_last;
  output ld_push;
  output ld_drop;
  output [BANK_W-1:0] ld_bank;
  output [ROW_W-1:0] ld_row;
  output [DBYTES-1:0] ld_be;
  output [NSLOT-1:0] ld_tag_ready;
  input [3:0] tb_free;
  input [TB_DEPTH-1:0] tb_valid;
  input [TB_DEPTH-1:0] tb_alloc;
  input [TB_DEPTH*TAG_W-1:0] tb_tag;
  input [TB_DEPTH*GRP_W-1:0] tb_group;
  input [TB_DEPTH-1:0] tb_last;
  output [TB_DEPTH-1:0] tb_clear;
  input [TB_DEPTH-1:0] tb_leave;
  output m_ld_accept;
  input [NSLOT-1:0] tag_busy;
  output [TAG_W-1:0] head_tag;

  // SPECULATION, TO THE LANES
  output [NW-1:0] wr_save;
  output ld_save;
  output cmt_valid;
  output [TAG_W-1:0] cmt_tag;
  output kill_valid;
  output [TAG_W-1:0] kill_tag;
  output kill_fault;
  output [NSLOT-1:0] kill_set;
  output [GRP_W-1:0] kill_group;
  output [DBYTES-1:0] kill_be;
  output [GRP_W-1:0] kill_mask;
  output reserve_ask;
  output reserve_take;
  output [TAG_W-1:0] reserve_tag;
  output [NSUB*UNDO_CNT_W-1:0] reserve_need;

  // SPECULATION, FROM LANE 0
  input [NSUB*UNDO_CNT_W-1:0] reserve_room;
  input rb_busy;
  input rb_done;
  input drain_busy;
  input [NSLOT-1:0] tag_held;

  // STATUS
  output [NSRC-1:0] err_valid;
  output [NSRC*ERR_W-1:0] err_code;
  output [NSRC*TAG_W-1:0] err_tag;
  output perf_iss_undo_stall;

  // SLOT STATE
  reg [NSLOT-1:0] valid_reg;
  reg [NSLOT-1:0] committed_reg;
  reg [NSLOT-1:0] spec_reg;
  reg [TAG_W-1:0] expected_reg;
  reg [TAG_W-1:0] head_reg;

  // KILL AND ROLLBACK
  wire kill_take;  // accepted kill or fault
  wire kill_err;
  wire [NSLOT-1:0] kill_free;  // T and every younger slot
  wire write_hold;  // rollback in progress, writes wait
  wire [NSLOT-1:0] drain_hold;  // issued during the restore drain
  wire [XL_REQS-1:0] raw_clear;

  // DESTINATIONS
  wire [NSLOT-1:0] vd_en_reg;
  wire [NSLOT*REG_W-1:0] vd_base_reg;
  wire [NSLOT*3-1:0] vd_eew_reg;
  wire [NSLOT*PTR_W-1:0] vd_lo_reg;
  wire [NSLOT*PTR_W-1:0] vd_hi_reg;
  wire [NSLOT*BYTE_W-1:0] vd_byte_lo_reg;  // body bytes [lo, hi) for byte enables
  wire [NSLOT*BYTE_W-1:0] vd_byte_hi_reg;
  wire [NSLOT*GRP_W-1:0] vd_mask_reg;  // J to the group of its field
  wire [NSLOT*NGRP-1:0] closed_reg;
  wire [NSLOT*NGRP-1:0] ld_last_reg;  // closing load return taken

  // READ OPERANDS, INDEX TAG x NOPND + OPERAND
  wire [NOPS-1:0] op_en_reg;  // declared and read through the read ports
  wire [NOPS*REG_W-1:0] op_base_reg;
  wire [NOPS*PTR_W-1:0] op_lo_reg;
  wire [NOPS*PTR_W-1:0] op_hi_reg;
  wire [NOPS*PTR_W-1:0] op_ptr_reg;  // next group to read
  wire [NOPS*WORD_W-1:0] op_word_reg;  // map of the next group
  wire [NOPS*BANK_W-1:0] op_bank_reg;
  wire [NOPS*ROW_W-1:0] op_row_reg;
  wire [NOPS*WORD_W-1:0] op_after_word_reg;  // map of the group after it
  wire [NOPS-1:0] op_ready_reg;  // next group clear of RAW
  wire [NOPS-1:0] op_end_reg;  // read to the end of its body
  wire [NOPS-1:0] op_xlane_reg;  // declared cross-lane
  wire [NOPS-1:0] op_hold_reg;  // cross-lane and not yet released
  wire [NOPS*3-1:0] op_eew_reg;
  wire [NOPS*EMUL_W-1:0] op_emul_reg;
  wire [NOPS*FRAC_W-1:0] op_frac_reg;
  wire [NOPS*PTR_W-1:0] op_war_ptr;  // lowest group held against younger writers

  // Operands that hold younger writers of their groups. A cross-lane
  // operand spans its whole register group with the pointer at 0.
  wire [NOPS-1:0] op_war = op_en_reg | op_hold_reg;

  // ERROR REPORT
  reg [NSRC-1:0] err_valid_reg;
  reg [NSRC*ERR_W-1:0] err_code_reg;
  reg [NSRC*TAG_W-1:0] err_tag_reg;

  genvar gp;

  // AGE
  // The rank of a tag is its distance from head, so rank 0 is the oldest.
  reg [NSLOT*TAG_W-1:0] rank;
  reg [NSLOT*NSLOT-1:0] older;  // row t: valid slots older than tag t

  always @* begin : p_age
    integer t;
    integer s;
    for (t = 0; t < NSLOT; t = t + 1) begin
      rank[t*TAG_W+:TAG_W] = t[TAG_W-1:0] - head_reg;
    end
    for (t = 0; t < NSLOT; t = t + 1) begin
      for (s = 0; s < NSLOT; s = s + 1) begin
        older[t*NSLOT+s] = valid_reg[s] & (rank[s*TAG_W+:TAG_W] < rank[t*TAG_W+:TAG_W]);
      end
    end
  end

  // SLOT PROGRESS
  // A tag stays busy while a write of it waits in a port stage.
  wire [NW*NSLOT-1:0] wr_busy;
  reg [NSLOT-1:0] busy;
  reg [NSLOT-1:0] dest_done;
  reg [NSLOT-1:0] reads_done;
  reg [NSLOT-1:0] open;
  reg [NSLOT-1:0] retire;
  reg [NSLOT-1:0] uncommitted;

  always @* begin : p_progress
    integer s;
    integer i;
    integer p;
    busy = tag_busy;
    for (p = 0; p < NW; p = p + 1) begin
      busy = busy | wr_busy[p*NSLOT+:NSLOT];
    end
    for (s = 0; s < NSLOT; s = s + 1) begin
      dest_done[s]  = &closed_reg[s*NGRP+:NGRP];
      reads_done[s] = 1'b1;
    end
    for (i = 0; i < NOPS; i = i + 1) begin
      if ((op_en_reg[i] && !op_end_reg[i]) || op_hold_reg[i]) begin
        reads_done[i/NOPND] = 1'b0;
      end
    end
    open = valid_reg & ~dest_done;
    uncommitted = valid_reg & ~committed_reg;
    retire = valid_reg & committed_reg & dest_done & reads_done & ~busy;
  end

  // ISSUE
  wire iss_fire = s_iss_valid & s_iss_ready;
  wire iss_fill = s_iss_valid & ~valid_reg[expected_reg] & ~tag_held[expected_reg] &
      ~tag_busy[expected_reg];
  wire [ERR_W-1:0] iss_code;
  wire iss_ok;
  wire iss_err_undo;
  wire [PTR_W-1:0] iss_vd_lo;
  wire [PTR_W-1:0] iss_vd_hi;
  wire [NGRP-1:0] iss_vd_body;
  wire [NSRC_ISS*WORD_W-1:0] iss_word;

  // READ LOOKUP
  // Only the slot and operand checks refuse a read at once. A read of
  // another group than the operand's next one is arbitrated as a read of
  // that group, so the range and order compares stay off the grant, and it
  // is refused once granted. An operand read to its end waits on nothing.
  // The flags that decide a request are gathered per operand from flops,
  // so each port selects one bit of them.
  wire [NR-1:0] rd_take = rd_grant & rd_req & ~rd_late;
  wire [NR*NOPS-1:0] rd_take_op;  // port p: one-hot operand granted
  wire [NR*OPS_W-1:0] rd_op;
  reg [NOPS-1:0] op_known;  // slot in flight and operand declared
  reg [NOPS-1:0] op_go;  // and its next group eligible

  always @* begin : p_op_flags
    integer i;
    for (i = 0; i < NOPS; i = i + 1) begin
      op_known[i] = valid_reg[i/NOPND] & op_en_reg[i];
      op_go[i] = op_known[i] & (op_ready_reg[i] | op_end_reg[i]) & ~drain_hold[i/NOPND];
    end
  end

  generate
    for (gp = 0; gp < NR; gp = gp + 1) begin : g_rd
      wire [TAG_W-1:0] tag = rd_tag[gp*TAG_W+:TAG_W];
      wire [OPS_W-1:0] op = {tag, rd_opnd[gp*OPND_W+:OPND_W]};
      wire [GRP_W-1:0] group = rd_group[gp*GRP_W+:GRP_W];
      wire [PTR_W-1:0] group_wide = {1'b0, group};
      wire lookup = rst_n & rd_valid[gp];
      wire known = op_known[op];
      reg [NOPS-1:0] in_body;  // group in the operand's body, which is not read to its end
      reg [NOPS-1:0] at_ptr;  // group is the operand's next one
      reg [ERR_W-1:0] code;
      reg [ERR_W-1:0] late_code;

      // The group is checked against every operand, and the lookup selects
      // two answers rather than three pointers.
      always @* begin : p_group
        integer i;
        for (i = 0; i < NOPS; i = i + 1) begin
          in_body[i] = (group_wide >= op_lo_reg[i*PTR_W+:PTR_W]) &&
              (group_wide < op_hi_reg[i*PTR_W+:PTR_W]) && !op_end_reg[i];
          at_ptr[i] = group_wide == op_ptr_reg[i*PTR_W+:PTR_W];
        end
      end

      always @* begin
        if (!valid_reg[tag]) begin
          code = ERR_NOTAG;
        end else if (!known) begin
          code = ERR_OPERAND;
        end else begin
          code = ERR_NONE;
        end

        if (!in_body[op]) begin
          late_code = ERR_RANGE;
        end else if (!at_ptr[op]) begin
          late_code = ERR_ORDER;
        end else begin
          late_code = ERR_NONE;
        end
      end

      assign rd_op[gp*OPS_W+:OPS_W] = op;
      assign rd_req[gp] = lookup & op_go[op];
      assign rd_hazard[gp] = lookup & known & ~op_go[op];
      assign rd_drop[gp] = lookup & ~known;
      assign rd_late[gp] = lookup & known & (late_code != ERR_NONE);
      assign rd_err_code[gp*ERR_W+:ERR_W] = rd_drop[gp] ? code : rd_late[gp] ? late_code : ERR_NONE;
      assign rd_bank[gp*BANK_W+:BANK_W] = op_bank_reg[op*BANK_W+:BANK_W];
      assign rd_row[gp*ROW_W+:ROW_W] = op_row_reg[op*ROW_W+:ROW_W];
      assign rd_age[gp*TAG_W+:TAG_W] = rank[tag*TAG_W+:TAG_W];
      assign rd_take_op[gp*NOPS+:NOPS] = {{(NOPS - 1) {1'b0}}, rd_take[gp]} << op;
    end
  endgenerate

  // PORT PAIRS
  // The bank match and the age order of every two ports are worked out
  // once here, so the lanes' arbiters compare nothing on the lookup. Of two
  // equal ages the lower port ranks ahead.
  reg [NR*NR-1:0] rd_same;  // bit q of row p: ports p and q name one bank
  reg [NR*NR-1:0] rd_rival;
  reg [NR*NR-1:0] rd_first;
  reg [NR*BANKS-1:0] rd_bank_req;

  always @* begin : p_rd_pairs
    integer p;
    integer q;
    integer c;
    for (p = 0; p < NR; p = p + 1) begin
      for (q = 0; q < NR; q = q + 1) begin
        rd_same[p*NR+q] = (q != p) && rd_bank[p*BANK_W+:BANK_W] == rd_bank[q*BANK_W+:BANK_W];
        rd_rival[p*NR+q] = rd_req[q] && rd_same[p*NR+q];
        if (q < p) begin
          rd_first[p*NR+q] = rd_age[q*TAG_W+:TAG_W] <= rd_age[p*TAG_W+:TAG_W];
        end else if (q > p) begin
          rd_first[p*NR+q] = rd_age[q*TAG_W+:TAG_W] < rd_age[p*TAG_W+:TAG_W];
        end else begin
          rd_first[p*NR+q] = 1'b0;
        end
      end
      for (c = 0; c < BANKS; c = c + 1) begin
        rd_bank_req[p*BANKS+c] = rd_req[p] && rd_bank[p*BANK_W+:BANK_W] == c[BANK_W-1:0];
      end
    end
  end

  // SHARED WORDS
  // Ports that read one bank word for different operands can take one bank
  // read. A request whose operand a lower port also reads shares nothing,
  // so of two reads of one operand only the lower port can be granted and
  // the other is refused with ERR_ORDER once the pointer has moved.
  reg [NR-1:0] rd_twin;
  reg [NR*NR-1:0] rd_share;

  always @* begin : p_rd_share
    integer p;
    integer q;
    for (p = 0; p < NR; p = p + 1) begin
      rd_twin[p] = 1'b0;
      for (q = 0; q < p; q = q + 1) begin
        if (rd_valid[q] && rd_op[q*OPS_W+:OPS_W] == rd_op[p*OPS_W+:OPS_W]) begin
          rd_twin[p] = 1'b1;
        end
      end
    end
    for (p = 0; p < NR; p = p + 1) begin
      for (q = 0; q < NR; q = q + 1) begin
        rd_share[p*NR+q] = rd_same[p*NR+q] && !rd_twin[p] && !rd_twin[q] &&
            rd_row[p*ROW_W+:ROW_W] == rd_row[q*ROW_W+:ROW_W] &&
            rd_op[p*OPS_W+:OPS_W] != rd_op[q*OPS_W+:OPS_W];
      end
    end
  end

  // CROSS-LANE LOOKUP
  wire [OPS_W-1:0] xl_op = {xl_tag, xl_opnd};

  assign lk_inflight = valid_reg[xl_tag];
  assign lk_xlane = op_xlane_reg[xl_op];
  // rel_valid comes with the last window's last grant. A request in that
  // cycle is matched against it here, so that it is refused at once. The
  // WAR hold keeps op_hold_reg through that cycle, because its bank read
  // comes a cycle later.
  wire xl_releasing = rel_valid && (rel_tag == xl_tag) && (rel_opnd == xl_opnd);

  assign lk_released = ~op_hold_reg[xl_op] | xl_releasing;
  assign lk_drop = kill_free[xl_tag];
  assign lk_base = op_base_reg[xl_op*REG_W+:REG_W];
  assign lk_eew = op_eew_reg[xl_op*3+:3];
  assign lk_emul = op_emul_reg[xl_op*EMUL_W+:EMUL_W];
  assign lk_frac = op_frac_reg[xl_op*FRAC_W+:FRAC_W];

  // RANGE CHECK
  // A register group holds 2 ** n elements at its EEW, so index i is in range
  // when no bit of i at or above n is set. Every operand masks the index with
  // its own n, and the lookup selects one answer, which keeps the index
  // arithmetic off the tag. n is 0 when a fraction holds less than one
  // element, and at most VL_W.
  function [COUNT_W-1:0] count_log;
    input [2:0] eew;
    input [EMUL_W-1:0] emul;
    input [FRAC_W-1:0] frac;
    integer up;
    integer down;
    integer size;
    integer bits;
    begin
      up   = {{(32 - EMUL_W) {1'b0}}, emul};
      down = {{(32 - FRAC_W) {1'b0}}, frac};
      size = {30'd0, eew[1:0]};
      if (eew == EEW_1) begin
        bits = REG_BYTES_LOG + up - down + 3;
      end else begin
        bits = REG_BYTES_LOG + up - down - size;
      end
      if (bits < 0) begin
        count_log = {COUNT_W{1'b0}};
      end else if (bits > VL_W) begin
        count_log = VL_W[COUNT_W-1:0];
      end else begin
        count_log = bits[COUNT_W-1:0];
      end
    end
  endfunction

  reg [NOPS-1:0] op_in_range;

  always @* begin : p_in_range
    integer i;
    reg [VL_W-1:0] above;  // index bits at or above n
    for (i = 0; i < NOPS; i = i + 1) begin
      above = {VL_W{1'b1}} << count_log(op_eew_reg[i*3+:3], op_emul_reg[i*EMUL_W+:EMUL_W],
                                        op_frac_reg[i*FRAC_W+:FRAC_W]);
      op_in_range[i] = (xl_index & above) == {VL_W{1'b0}};
    end
  end

  assign lk_in_range = op_in_range[xl_op];

  // WRITTEN FLAGS
  // Every group of a cross-lane operand's register group clear of RAW, from
  // this cycle's closed bitmaps and slot contents, registered for the lookup
  // of the next cycle. The flag thus lags the closing write's acceptance
  // pulse by a cycle, which keeps the transfer buffer picks and the issue
  // request off its flop. A slot that issues is not yet valid, so its flag
  // stays low until the second cycle after the handshake. Both register
  // groups are aligned, so register k of an older destination is inside the
  // operand's group when it is one of its registers, and then only the
  // groups below the operand's count per register are compared.
  wire [NOPS-1:0] op_written_now;
  reg  [NOPS-1:0] op_written_prev_reg;  // op_written_now of the previous cycle

  genvar gx;

  generate
    for (gx = 0; gx < NOPS; gx = gx + 1) begin : g_written
      if (gx % NOPND == NOPND - 1) begin : g_mask
        // v0 is never read across lanes
        assign op_written_now[gx] = 1'b0;
      end else begin : g_source
        wire [REG_W-1:0] base = op_base_reg[gx*REG_W+:REG_W];
        wire [EMUL_W-1:0] emul = op_emul_reg[gx*EMUL_W+:EMUL_W];
        wire [FRAC_W-1:0] frac = op_frac_reg[gx*FRAC_W+:FRAC_W];
        wire [NSLOT-1:0] open_hit;
        reg [WPR-1:0] in_register;  // groups of a register inside the operand

        always @* begin : p_in_register
          integer g;
          for (g = 0; g < WPR; g = g + 1) begin
            in_register[g] = (g == 0) || ((g << frac) < WPR);
          end
        end

        for (gp = 0; gp < NSLOT; gp = gp + 1) begin : g_slot
          reg [NGRP-1:0] covered;

          always @* begin : p_covered
            integer k;
            reg [REG_W-1:0] distance;
            for (k = 0; k < NGRP / WPR; k = k + 1) begin
              distance = vd_base_reg[gp*REG_W+:REG_W] + k[REG_W-1:0] - base;
              covered[k*WPR+:WPR] = ((distance >> emul) == {REG_W{1'b0}}) ?
                  in_register : {WPR{1'b0}};
            end
          end

          assign open_hit[gp] = |(covered & ~closed_reg[gp*NGRP+:NGRP]);
        end

        assign op_written_now[gx] = valid_reg[gx/NOPND] &
            ~|(open_hit & older[(gx/NOPND)*NSLOT+:NSLOT]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      op_written_prev_reg <= {NOPS{1'b0}};
    end else begin
      op_written_prev_reg <= op_written_now;
    end
  end

  assign lk_written = op_written_prev_reg[xl_op] & ~drain_hold[xl_tag];

  // OLDEST OPEN TAG
  // Taken from the slots of the next cycle, the one being issued included,
  // but from this cycle's closed groups, so that no acceptance reaches the
  // flop. It moves past a slot one cycle after the slot's last acceptance.
  // The slot being issued is younger than every other, so it is named only
  // when no other is open, which keeps the issue checks off the search.
  wire [NSLOT-1:0] open_next = open & ~kill_free;
  wire iss_open = iss_fire & iss_ok & s_iss_vd_en & (iss_vd_lo < iss_vd_hi);
  reg open_found;
  reg [TAG_W-1:0] open_tag;
  reg oldest_valid_reg;
  reg [TAG_W-1:0] oldest_tag_reg;

  always @* begin : p_oldest
    integer r;
    reg [TAG_W-1:0] probe;
    open_found = 1'b0;
    open_tag = {TAG_W{1'b0}};
    for (r = NSLOT - 1; r >= 0; r = r - 1) begin
      probe = head_reg + r[TAG_W-1:0];
      if (open_next[probe]) begin
        open_found = 1'b1;
        open_tag = probe;
      end
    end
  end

  wire oldest_valid_next = open_found | iss_open;
  wire [TAG_W-1:0] oldest_tag_next = open_found ? open_tag : expected_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      oldest_valid_reg <= 1'b0;
    end else begin
      oldest_valid_reg <= oldest_valid_next;
    end
    oldest_tag_reg <= oldest_tag_next;
  end

  assign m_wr_oldest_valid = oldest_valid_reg;
  assign m_wr_oldest_tag = oldest_tag_reg;

  // WRITE PORT STAGES
  // The offered write's age is loaded with the offer from the oldest slot
  // that does not retire. An issue adds a younger slot and a kill frees the
  // offered tag or younger ones only, so neither moves the head past a tag
  // that stays in flight, and the age stays off the issue and kill inputs.
  reg [TAG_W-1:0] stage_head_next;

  always @* begin : p_stage_head
    integer i;
    reg [TAG_W-1:0] probe;
    reg found;
    stage_head_next = head_reg;
    found = 1'b0;
    for (i = 0; i < NSLOT; i = i + 1) begin
      probe = head_reg + i[TAG_W-1:0];
      if (!found && valid_reg[probe] && !retire[probe]) begin
        stage_head_next = probe;
        found = 1'b1;
      end
    end
  end

  wire [NW*WORD_W-1:0] wr_word;
  wire [NW-1:0] wr_last;
  wire [NW-1:0] wr_drop;
  wire [NW*ERR_W-1:0] wr_code;
  wire [NW*TAG_W-1:0] wr_drop_tag;

  generate
    for (gp = 0; gp < NW; gp = gp + 1) begin : g_wr
      dvr_wrport #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_wrport (
          .clk(clk),
          .rst_n(rst_n),
          .s_wr_valid(s_wr_valid[gp]),
          .s_wr_ready(s_wr_ready[gp]),
          .s_wr_tag(s_wr_tag[gp*TAG_W+:TAG_W]),
          .s_wr_group(s_wr_group[gp*GRP_W+:GRP_W]),
          .s_wr_data(s_wr_data[gp*DLEN+:DLEN]),
          .s_wr_elem_en(s_wr_elem_en[gp*DBYTES+:DBYTES]),
          .s_wr_last(s_wr_last[gp]),
          .valid(valid_reg),
          .older(older),
          .rank(rank),
          .head_next(stage_head_next),
          .vd_en(vd_en_reg),
          .vd_base(vd_base_reg),
          .vd_eew(vd_eew_reg),
          .vd_lo(vd_lo_reg),
          .vd_hi(vd_hi_reg),
          .vd_byte_lo(vd_byte_lo_reg),
          .vd_byte_hi(vd_byte_hi_reg),
          .vd_mask(vd_mask_reg),
          .closed(closed_reg),
          .op_war(op_war),
          .op_base(op_base_reg),
          .op_ptr(op_war_ptr),
          .op_hi(op_hi_reg),
          .oldest_valid(oldest_valid_reg),
          .oldest_tag(oldest_tag_reg),
          .kill_free(kill_free),
          .write_hold(write_hold),
          .drain_hold(drain_hold),
          .wq_count(wq_count),
          .wr_req(wr_req[gp]),
          .wr_tag(wr_tag[gp*TAG_W+:TAG_W]),
          .wr_group(wr_group[gp*GRP_W+:GRP_W]),
          .wr_last(wr_last[gp]),
          .wr_word(wr_word[gp*WORD_W+:WORD_W]),
          .wr_bank(wr_bank[gp*BANK_W+:BANK_W]),
          .wr_row(wr_row[gp*ROW_W+:ROW_W]),
          .wr_age(wr_age[gp*TAG_W+:TAG_W]),
          .wr_be(wr_be[gp*DBYTES+:DBYTES]),
          .wr_data(wr_data[gp*DLEN+:DLEN]),
          .wr_accept(wr_accept[gp]),
          .wr_drop(wr_drop[gp]),
          .wr_drop_code(wr_code[gp*ERR_W+:ERR_W]),
          .wr_drop_tag(wr_drop_tag[gp*TAG_W+:TAG_W]),
          .busy(wr_busy[gp*NSLOT+:NSLOT]),
          .accept_valid(m_wr_accept[gp]),
          .accept_tag(m_wr_accept_tag[gp*TAG_W+:TAG_W]),
          .accept_group(m_wr_accept_group[gp*GRP_W+:GRP_W])
      );
    end
  endgenerate

  // LOAD PORT
  // A tag takes a buffer entry only while more stay free than are kept for
  // the open loads older than it: three for the oldest of them, so that the
  // oldest open load returns a group per cycle, and one for every other.
  reg [NSLOT-1:0] load_reg;  // issued with the load flag
  reg [NSLOT-1:0] tb_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg <= {NSLOT{1'b0}};
    end else if (iss_fire) begin
      load_reg[expected_reg] <= s_iss_ld;
    end
  end

  wire [NSLOT-1:0] open_load = open & load_reg;

  always @* begin : p_tb_room
    integer t;
    integer s;
    reg [3:0] reserved;
    for (t = 0; t < NSLOT; t = t + 1) begin
      reserved = {2'd0, |(open_load & older[t*NSLOT+:NSLOT]), 1'b0};
      for (s = 0; s < NSLOT; s = s + 1) begin
        reserved = reserved + {3'd0, open_load[s] & older[t*NSLOT+s]};
      end
      tb_room[t] = (tb_free > reserved);
    end
  end

  assign ld_tag_ready = {NSLOT{rst_n}} & valid_reg & tb_room;

  wire [PTR_W-1:0] ld_group_wide = {1'b0, ld_group};
  reg  [ERR_W-1:0] ld_code;

  always @* begin
    if (!valid_reg[ld_tag]) begin
      ld_code = ERR_NOTAG;
    end else if (!vd_en_reg[ld_tag] || !load_reg[ld_tag]) begin
      ld_code = ERR_OPERAND;
    end else if ((ld_group_wide < vd_lo_reg[ld_tag*PTR_W+:PTR_W]) ||
                 (ld_group_wide >= vd_hi_reg[ld_tag*PTR_W+:PTR_W])) begin
      ld_code = ERR_RANGE;
    end else if (closed_reg[{ld_tag, ld_group}] || ld_last_reg[{ld_tag, ld_group}]) begin
      ld_code = ERR_CLOSED;
    end else begin
      ld_code = ERR_NONE;
    end
  end

  // The transfer buffer flags map the group for every tag themselves.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] ld_word;
  /* verilator lint_on UNUSEDSIGNAL */

  dvr_map #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_ld_map (
      .base_reg(vd_base_reg[ld_tag*REG_W+:REG_W]),
      .group(ld_group),
      .word(ld_word),
      .bank(ld_bank),
      .row(ld_row)
  );

  dvr_byteen #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_ld_byteen (
      .eew(vd_eew_reg[ld_tag*3+:3]),
      .byte_lo(vd_byte_lo_reg[ld_tag*BYTE_W+:BYTE_W]),
      .byte_hi(vd_byte_hi_reg[ld_tag*BYTE_W+:BYTE_W]),
      .group(ld_group & vd_mask_reg[ld_tag*GRP_W+:GRP_W]),
      .elem_en(ld_elem_en),
      .be(ld_be)
  );

  assign ld_drop = rst_n & ld_valid & (ld_code != ERR_NONE);
  assign ld_push = ld_valid & (ld_code == ERR_NONE) & ld_tag_ready[ld_tag];

  // TRANSFER BUFFER FLAGS
  wire [TB_DEPTH*WORD_W-1:0] tb_word;
  wire [TB_DEPTH-1:0] tb_flag;

  dvr_tbflag #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_tbflag (
      .clk(clk),
      .rst_n(rst_n),
      .tb_valid(tb_valid),
      .tb_alloc(tb_alloc),
      .tb_tag(tb_tag),
      .tb_group(tb_group),
      .tb_leave(tb_leave),
      .push_tag(ld_tag),
      .push_group(ld_group),
      .valid(valid_reg),
      .older(older),
      .vd_base(vd_base_reg),
      .closed(closed_reg),
      .op_en(op_war),
      .op_base(op_base_reg),
      .op_ptr(op_war_ptr),
      .op_hi(op_hi_reg),
      .write_hold(write_hold),
      .drain_hold(drain_hold),
      .tb_word(tb_word),
      .tb_clear(tb_flag)
  );

  assign tb_clear = tb_flag;

  // LOAD ACCEPTANCE
  // A return of a tag killed in the cycle it leaves is dropped in its queue
  // and not reported.
  reg ld_accept_reg;
  reg ld_accept_next;

  always @* begin : p_ld_accept
    integer e;
    ld_accept_next = 1'b0;
    for (e = 0; e < TB_DEPTH; e = e + 1) begin
      if (tb_leave[e] && tb_valid[e] && !kill_free[tb_tag[e*TAG_W+:TAG_W]]) begin
        ld_accept_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_accept_reg <= 1'b0;
    end else begin
      ld_accept_reg <= ld_accept_next;
    end
  end

  assign m_ld_accept = ld_accept_reg & rst_n;

  // READ READINESS
  // Every operand's next group is checked for RAW a cycle ahead, both for a
  // pointer that stays and for one that moves on this cycle's grant.
  wire [NOPS-1:0] ready_stay;
  wire [NOPS-1:0] ready_take;
  wire [NSRC_ISS-1:0] ready_issue;

  dvr_ready #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_ready (
      .op_word(op_word_reg),
      .op_after_word(op_after_word_reg),
      .iss_word(iss_word),
      .raw_tag(raw_tag),
      .raw_word(raw_word),
      .valid(valid_reg),
      .older(older),
      .vd_base(vd_base_reg),
      .closed(closed_reg),
      .wr_word(wr_word),
      .wr_tag(wr_tag),
      .wr_last(wr_last),
      .wr_close(wr_accept & wr_req),
      .tb_word(tb_word),
      .tb_tag(tb_tag),
      .tb_valid(tb_valid),
      .tb_last(tb_last),
      .tb_leave(tb_leave),
      .ready_stay(ready_stay),
      .ready_take(ready_take),
      .ready_issue(ready_issue),
      .raw_ok(raw_clear)
  );

  assign raw_ok = raw_clear & {XL_REQS{~drain_hold[raw_tag]}};

  // SLOT CONTENTS
  dvr_slots #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .iss_fire(iss_fire),
      .iss_fill(iss_fill),
      .s_iss_tag(s_iss_tag),
      .s_iss_spec(s_iss_spec),
      .s_iss_vsew(s_iss_vsew),
      .s_iss_vlmul(s_iss_vlmul),
      .s_iss_vill(s_iss_vill),
      .s_iss_vl(s_iss_vl),
      .s_iss_vstart(s_iss_vstart),
      .s_iss_vm(s_iss_vm),
      .s_iss_src_en(s_iss_src_en),
      .s_iss_src_reg(s_iss_src_reg),
      .s_iss_src_eew(s_iss_src_eew),
      .s_iss_src_xlane(s_iss_src_xlane),
      .s_iss_src_elem0(s_iss_src_elem0),
      .s_iss_vd_en(s_iss_vd_en),
      .s_iss_vd_reg(s_iss_vd_reg),
      .s_iss_vd_eew(s_iss_vd_eew),
      .s_iss_vd_elem0(s_iss_vd_elem0),
      .s_iss_nf(s_iss_nf),
      .expected_reg(expected_reg),
      .uncommitted(uncommitted),
      .iss_err_undo(iss_err_undo),
      .iss_code(iss_code),
      .iss_ok(iss_ok),
      .iss_vd_lo(iss_vd_lo),
      .iss_vd_hi(iss_vd_hi),
      .iss_vd_body(iss_vd_body),
      .iss_word(iss_word),
      .ready_issue(ready_issue),
      .rd_take_op(rd_take_op),
      .ready_stay(ready_stay),
      .ready_take(ready_take),
      .wr_tag(wr_tag),
      .wr_group(wr_group),
      .wr_last(wr_last),
      .wr_req(wr_req),
      .wr_accept(wr_accept),
      .tb_valid(tb_valid),
      .tb_tag(tb_tag),
      .tb_group(tb_group),
      .tb_last(tb_last),
      .tb_leave(tb_leave),
      .ld_push(ld_push),
      .ld_tag(ld_tag),
      .ld_group(ld_group),
      .ld_last(ld_last),
      .rel_valid(rel_valid),
      .rel_tag(rel_tag),
      .rel_opnd(rel_opnd),
      .vd_en_reg(vd_en_reg),
      .vd_base_reg(vd_base_reg),
      .vd_eew_reg(vd_eew_reg),
      .vd_lo_reg(vd_lo_reg),
      .vd_hi_reg(vd_hi_reg),
      .vd_byte_lo_reg(vd_byte_lo_reg),
      .vd_byte_hi_reg(vd_byte_hi_reg),
      .vd_mask_reg(vd_mask_reg),
      .closed_reg(closed_reg),
      .ld_last_reg(ld_last_reg),
      .op_en_reg(op_en_reg),
      .op_base_reg(op_base_reg),
      .op_lo_reg(op_lo_reg),
      .op_hi_reg(op_hi_reg),
      .op_ptr_reg(op_ptr_reg),
      .op_word_reg(op_word_reg),
      .op_bank_reg(op_bank_reg),
      .op_row_reg(op_row_reg),
      .op_after_word_reg(op_after_word_reg),
      .op_ready_reg(op_ready_reg),
      .op_end_reg(op_end_reg),
      .op_xlane_reg(op_xlane_reg),
      .op_hold_reg(op_hold_reg),
      .op_eew_reg(op_eew_reg),
      .op_emul_reg(op_emul_reg),
      .op_frac_reg(op_frac_reg),
      .op_war_ptr(op_war_ptr)
  );

  // COMMIT
  wire cmt_oldest = uncommitted[s_cmt_tag] & ~|(uncommitted & older[s_cmt_tag*NSLOT+:NSLOT]);
  wire cmt_clash;
  wire cmt_legal = s_cmt_valid & cmt_oldest;
  wire cmt_ok = cmt_legal & ~cmt_clash;
  wire cmt_err = s_cmt_valid & ~cmt_ok;

  // NEXT SLOT STATE
  reg [NSLOT-1:0] valid_next;
  reg [NSLOT-1:0] committed_next;
  reg [NSLOT-1:0] spec_next;
  reg [TAG_W-1:0] expected_next;
  reg [TAG_W-1:0] head_next;

  always @* begin : p_next
    valid_next = valid_reg & ~retire;
    committed_next = committed_reg;
    spec_next = spec_reg;
    expected_next = expected_reg;

    // Commit
    if (cmt_ok) begin
      committed_next[s_cmt_tag] = 1'b1;
    end

    // Issue into the expected slot
    if (iss_fire) begin
      valid_next[expected_reg] = 1'b1;
      committed_next[expected_reg] = 1'b0;
      spec_next[expected_reg] = s_iss_spec;
      expected_next = expected_reg + 1'b1;
    end

    // Kill frees T and every younger slot and expects T next
    if (kill_take) begin
      valid_next = valid_next & ~kill_free;
      expected_next = s_kill_tag;
    end
  end

  // HEAD
  // Head moves to the oldest slot still in flight, or to the expected tag.
  // The scan leaves out this cycle's issue, which keeps the issue ready off
  // the head. The issued slot is the youngest, so it becomes the head only
  // when no older slot stays, and the expected tag names it then.
  reg [NSLOT-1:0] stay;

  always @* begin : p_head
    integer i;
    reg [TAG_W-1:0] probe;
    reg found;
    stay = valid_reg & ~retire & ~({NSLOT{kill_take}} & kill_free);
    head_next = kill_take ? s_kill_tag : expected_reg;
    found = 1'b0;
    for (i = 0; i < NSLOT; i = i + 1) begin
      probe = head_reg + i[TAG_W-1:0];
      if (!found && stay[probe]) begin
        head_next = probe;
        found = 1'b1;
      end
    end
  end

  // ERROR SOURCES
  reg [NSRC-1:0] err_valid_next;
  reg [NSRC*ERR_W-1:0] err_code_next;
  reg [NSRC*TAG_W-1:0] err_tag_next;

  always @* begin : p_errors
    integer p;
    err_valid_next = {NSRC{1'b0}};
    err_code_next  = {NSRC * ERR_W{1'b0}};
    err_tag_next   = {NSRC * TAG_W{1'b0}};

    if (iss_fire && !iss_ok) begin
      err_valid_next[SRC_ISSUE] = 1'b1;
      err_code_next[SRC_ISSUE*ERR_W+:ERR_W] = iss_code;
      err_tag_next[SRC_ISSUE*TAG_W+:TAG_W] = expected_reg;
    end
    if (cmt_err) begin
      err_valid_next[SRC_COMMIT] = 1'b1;
      err_code_next[SRC_COMMIT*ERR_W+:ERR_W] = ERR_COMMIT;
      err_tag_next[SRC_COMMIT*TAG_W+:TAG_W] = s_cmt_tag;
    end
    if (kill_err) begin
      err_valid_next[SRC_KILL] = 1'b1;
      err_code_next[SRC_KILL*ERR_W+:ERR_W] = ERR_KILL;
      err_tag_next[SRC_KILL*TAG_W+:TAG_W] = s_kill_tag;
    end
    // Requests of a tag killed in the same cycle go without a report
    if (ld_drop && !kill_free[ld_tag]) begin
      err_valid_next[SRC_LOAD] = 1'b1;
      err_code_next[SRC_LOAD*ERR_W+:ERR_W] = ld_code;
      err_tag_next[SRC_LOAD*TAG_W+:TAG_W] = ld_tag;
    end
    // The stages leave out refusals of killed tags themselves
    for (p = 0; p < NW; p = p + 1) begin
      if (wr_drop[p]) begin
        err_valid_next[SRC_WRITE+p] = 1'b1;
        err_code_next[(SRC_WRITE+p)*ERR_W+:ERR_W] = wr_code[p*ERR_W+:ERR_W];
        err_tag_next[(SRC_WRITE+p)*TAG_W+:TAG_W] = wr_drop_tag[p*TAG_W+:TAG_W];
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NSLOT{1'b0}};
      committed_reg <= {NSLOT{1'b0}};
      spec_reg <= {NSLOT{1'b0}};
      expected_reg <= {TAG_W{1'b0}};
      head_reg <= {TAG_W{1'b0}};
      err_valid_reg <= {NSRC{1'b0}};
    end else begin
      valid_reg <= valid_next;
      committed_reg <= committed_next;
      spec_reg <= spec_next;
      expected_reg <= expected_next;
      head_reg <= head_next;
      err_valid_reg <= err_valid_next;
    end
  end

  // PAYLOADS
  always @(posedge clk) begin
    err_code_reg <= err_code_next;
    err_tag_reg  <= err_tag_next;
  end

  // OUTPUTS
  assign head_tag  = head_reg;

  // Reports of the cycle before a reset are dropped with the rest of the state.
  assign err_valid = err_valid_reg & {NSRC{rst_n}};
  assign err_code  = err_code_reg;
  assign err_tag   = err_tag_reg;

  // SPECULATION
  dvr_spec #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_spec (
      .clk(clk),
      .rst_n(rst_n),
      .s_iss_valid(s_iss_valid),
      .s_iss_ready(s_iss_ready),
      .s_iss_spec(s_iss_spec),
      .s_iss_vsew(s_iss_vsew),
      .s_iss_vlmul(s_iss_vlmul),
      .s_iss_vill(s_iss_vill),
      .s_iss_vl(s_iss_vl),
      .s_iss_vd_en(s_iss_vd_en),
      .s_iss_vd_reg(s_iss_vd_reg),
      .s_iss_vd_eew(s_iss_vd_eew),
      .s_iss_vd_elem0(s_iss_vd_elem0),
      .s_iss_nf(s_iss_nf),
      .iss_vd_body(iss_vd_body),
      .iss_ok(iss_ok),
      .iss_over(iss_err_undo),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_tag(s_cmt_tag),
      .cmt_legal(cmt_legal),
      .cmt_ok(cmt_ok),
      .cmt_clash(cmt_clash),
      .s_kill_valid(s_kill_valid),
      .s_kill_ready(s_kill_ready),
      .s_kill_tag(s_kill_tag),
      .s_kill_fault(s_kill_fault),
      .s_kill_index(s_kill_index),
      .kill_take(kill_take),
      .kill_err(kill_err),
      .kill_free(kill_free),
      .m_rb_valid(m_rb_valid),
      .m_rb_tag(m_rb_tag),
      .m_rb_fault(m_rb_fault),
      .m_rb_vstart(m_rb_vstart),
      .valid_reg(valid_reg),
      .committed_reg(committed_reg),
      .spec_reg(spec_reg),
      .expected_reg(expected_reg),
      .older(older),
      .vd_eew_reg(vd_eew_reg),
      .vd_mask_reg(vd_mask_reg),
      .wr_tag(wr_tag),
      .wr_group(wr_group),
      .wr_be(wr_be),
      .wr_req(wr_req),
      .wr_accept(wr_accept),
      .ld_tag(ld_tag),
      .ld_group(ld_group),
      .ld_be(ld_be),
      .ld_push(ld_push),
      .write_hold(write_hold),
      .drain_hold(drain_hold),
      .wr_save(wr_save),
      .ld_save(ld_save),
      .cmt_valid(cmt_valid),
      .cmt_tag(cmt_tag),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_fault(kill_fault),
      .kill_set(kill_set),
      .kill_group(kill_group),
      .kill_be(kill_be),
      .kill_mask(kill_mask),
      .reserve_ask(reserve_ask),
      .reserve_take(reserve_take),
      .reserve_tag(reserve_tag),
      .reserve_need(reserve_need),
      .reserve_room(reserve_room),
      .rb_busy(rb_busy),
      .rb_done(rb_done),
      .drain_busy(drain_busy),
      .tag_held(tag_held),
      .tag_busy(busy),
      .perf_iss_undo_stall(perf_iss_undo_stall)
  );

endmodule
