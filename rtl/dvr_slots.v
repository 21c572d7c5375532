// Slot contents of the scoreboard: issue checks and the destination and operand registers.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_slots #(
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
    iss_fire,
    iss_fill,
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
    expected_reg,
    uncommitted,
    iss_err_undo,
    iss_code,
    iss_ok,
    iss_vd_lo,
    iss_vd_hi,
    iss_vd_body,
    iss_word,
    ready_issue,
    rd_take_op,
    ready_stay,
    ready_take,
    wr_tag,
    wr_group,
    wr_last,
    wr_req,
    wr_accept,
    tb_valid,
    tb_tag,
    tb_group,
    tb_last,
    tb_leave,
    ld_push,
    ld_tag,
    ld_group,
    ld_last,
    rel_valid,
    rel_tag,
    rel_opnd,
    vd_en_reg,
    vd_base_reg,
    vd_eew_reg,
    vd_lo_reg,
    vd_hi_reg,
    vd_byte_lo_reg,
    vd_byte_hi_reg,
    vd_mask_reg,
    closed_reg,
    ld_last_reg,
    op_en_reg,
    op_base_reg,
    op_lo_reg,
    op_hi_reg,
    op_ptr_reg,
    op_word_reg,
    op_bank_reg,
    op_row_reg,
    op_after_word_reg,
    op_ready_reg,
    op_end_reg,
    op_xlane_reg,
    op_hold_reg,
    op_eew_reg,
    op_emul_reg,
    op_frac_reg,
    op_war_ptr
);
  `include "dvr_defs.vh"

  // CONSTANTS
  localparam integer PTR_W = GRP_W + 1;
  localparam integer NOPS = NSLOT * NOPND;
  localparam integer OPS_W = TAG_W + OPND_W;
  localparam integer BYTE_W = VL_W + 3;
  localparam integer NSRC_ISS = 4;  // issue checks run on vs1, vs2, vs3 and the mask
  localparam integer NBODY = NSRC_ISS + 1;  // and the destination
  localparam [VL_W-1:0] VLEN_VL = VLEN[VL_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [GRP_W-1:0] GRP_TWO = 2;
  localparam [BYTE_W-1:0] BYTE_ONE = 1;
  localparam integer EMUL_W = 2;  // log2 of the registers in a group
  localparam integer FRAC_W = 2;  // log2 of 1 / EMUL for a fraction
  localparam [PTR_W-1:0] REG_GROUPS = WPR[PTR_W-1:0];
  localparam integer SEG_OPND = 2;  // vs3, the only read operand with fields

  // CLOCK AND RESET
  input clk;
  input rst_n;

  // ISSUE
  input iss_fire;
  input iss_fill;  // expected slot free and a request present, from flops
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
  input [TAG_W-1:0] expected_reg;
  input [NSLOT-1:0] uncommitted;
  input iss_err_undo;  // a sub-log cannot hold the destination
  output [ERR_W-1:0] iss_code;
  output iss_ok;
  output [PTR_W-1:0] iss_vd_lo;
  output [PTR_W-1:0] iss_vd_hi;  // end of the span of every field
  output [NGRP-1:0] iss_vd_body;
  output [NSRC_ISS*WORD_W-1:0] iss_word;  // map of every operand's first group
  input [NSRC_ISS-1:0] ready_issue;

  // READ TAKES
  input [NR*NOPS-1:0] rd_take_op;
  input [NOPS-1:0] ready_stay;
  input [NOPS-1:0] ready_take;

  // CLOSING WRITES AND RETURNS
  input [NW*TAG_W-1:0] wr_tag;
  input [NW*GRP_W-1:0] wr_group;
  input [NW-1:0] wr_last;
  input [NW-1:0] wr_req;
  input [NW-1:0] wr_accept;
  input [TB_DEPTH-1:0] tb_valid;
  input [TB_DEPTH*TAG_W-1:0] tb_tag;
  input [TB_DEPTH*GRP_W-1:0] tb_group;
  input [TB_DEPTH-1:0] tb_last;
  input [TB_DEPTH-1:0] tb_leave;
  input ld_push;
  input [TAG_W-1:0] ld_tag;
  input [GRP_W-1:0] ld_group;
  input ld_last;

  // CROSS-LANE RELEASE
  input rel_valid;
  input [TAG_W-1:0] rel_tag;
  input [OPND_W-1:0] rel_opnd;

  // DESTINATION FIELDS
  output [NSLOT-1:0] vd_en_reg;
  output [NSLOT*REG_W-1:0] vd_base_reg;
  output [NSLOT*3-1:0] vd_eew_reg;
  output [NSLOT*PTR_W-1:0] vd_lo_reg;
  output [NSLOT*PTR_W-1:0] vd_hi_reg;
  output [NSLOT*BYTE_W-1:0] vd_byte_lo_reg;
  output [NSLOT*BYTE_W-1:0] vd_byte_hi_reg;
  output [NSLOT*GRP_W-1:0] vd_mask_reg;
  output [NSLOT*NGRP-1:0] closed_reg;
  output [NSLOT*NGRP-1:0] ld_last_reg;

  // OPERAND FIELDS
  output [NOPS-1:0] op_en_reg;
  output [NOPS*REG_W-1:0] op_base_reg;
  output [NOPS*PTR_W-1:0] op_lo_reg;
  output [NOPS*PTR_W-1:0] op_hi_reg;
  output [NOPS*PTR_W-1:0] op_ptr_reg;
  output [NOPS*WORD_W-1:0] op_word_reg;
  output [NOPS*BANK_W-1:0] op_bank_reg;
  output [NOPS*ROW_W-1:0] op_row_reg;
  output [NOPS*WORD_W-1:0] op_after_word_reg;
  output [NOPS-1:0] op_ready_reg;
  output [NOPS-1:0] op_end_reg;
  output [NOPS-1:0] op_xlane_reg;
  output [NOPS-1:0] op_hold_reg;
  output [NOPS*3-1:0] op_eew_reg;
  output [NOPS*EMUL_W-1:0] op_emul_reg;
  output [NOPS*FRAC_W-1:0] op_frac_reg;

  // SEGMENT READS
  output [NOPS*PTR_W-1:0] op_war_ptr;  // lowest group still held against younger writers

  // DESTINATIONS
  reg [NSLOT-1:0] vd_en_reg;
  reg [NSLOT*REG_W-1:0] vd_base_reg;
  reg [NSLOT*3-1:0] vd_eew_reg;
  reg [NSLOT*PTR_W-1:0] vd_lo_reg;
  reg [NSLOT*PTR_W-1:0] vd_hi_reg;
  reg [NSLOT*BYTE_W-1:0] vd_byte_lo_reg;  // body bytes [lo, hi) for byte enables
  reg [NSLOT*BYTE_W-1:0] vd_byte_hi_reg;
  reg [NSLOT*GRP_W-1:0] vd_mask_reg;  // J to the group of its field
  reg [NSLOT*NGRP-1:0] closed_reg;
  reg [NSLOT*NGRP-1:0] ld_last_reg;  // closing load return taken

  // READ OPERANDS, INDEX TAG x NOPND + OPERAND
  reg [NOPS-1:0] op_en_reg;  // declared and read through the read ports
  reg [NOPS*REG_W-1:0] op_base_reg;
  reg [NOPS*PTR_W-1:0] op_lo_reg;
  reg [NOPS*PTR_W-1:0] op_hi_reg;
  reg [NOPS*PTR_W-1:0] op_ptr_reg;  // next group to read
  reg [NOPS*WORD_W-1:0] op_word_reg;  // map of the next group
  reg [NOPS*BANK_W-1:0] op_bank_reg;
  reg [NOPS*ROW_W-1:0] op_row_reg;
  reg [NOPS*WORD_W-1:0] op_after_word_reg;  // map of the group after it
  reg [NOPS*BANK_W-1:0] op_after_bank_reg;
  reg [NOPS*ROW_W-1:0] op_after_row_reg;
  reg [NOPS-1:0] op_ready_reg;  // next group clear of RAW
  reg [NOPS-1:0] op_end_reg;  // read to the end of its body
  reg [NOPS-1:0] op_xlane_reg;  // declared cross-lane
  reg [NOPS-1:0] op_hold_reg;  // cross-lane and not yet released
  reg [NOPS*3-1:0] op_eew_reg;
  reg [NOPS*EMUL_W-1:0] op_emul_reg;
  reg [NOPS*FRAC_W-1:0] op_frac_reg;

  // VS3 FIELDS, INDEX TAG
  reg [NSLOT*NF_W-1:0] seg_last_reg;  // nf - 1
  reg [NSLOT*NF_W-1:0] seg_field_reg;  // field of the next group
  reg [NSLOT*PTR_W-1:0] seg_group_reg;  // its group inside the field
  reg [NSLOT*PTR_W-1:0] seg_step_reg;  // groups of one field
  reg [NSLOT*PTR_W-1:0] seg_war_reg;

  genvar go;
  genvar gi;

  // EMUL CODE
  // Fractions, the mask layout and element 0 take one register.
  function [EMUL_W-1:0] emul_code;
    input [2:0] vlmul;
    input [2:0] vsew;
    input [2:0] eew;
    input elem0;
    reg [4:0] sum;
    begin
      sum = {{2{vlmul[2]}}, vlmul} + {3'b000, eew[1:0]} - {2'b00, vsew};
      if (eew[2] || elem0 || sum[4] || (sum > 5'd3)) begin
        emul_code = {EMUL_W{1'b0}};
      end else begin
        emul_code = sum[EMUL_W-1:0];
      end
    end
  endfunction

  // Fractional EMUL as log2 of its denominator, 0 for one register or more
  function [FRAC_W-1:0] frac_code;
    input [2:0] vlmul;
    input [2:0] vsew;
    input [2:0] eew;
    input elem0;
    reg [4:0] sum;
    reg [4:0] magnitude;
    begin
      sum = {{2{vlmul[2]}}, vlmul} + {3'b000, eew[1:0]} - {2'b00, vsew};
      magnitude = -sum;
      if (eew[2] || elem0 || !sum[4] || (magnitude > 5'd3)) begin
        frac_code = {FRAC_W{1'b0}};
      end else begin
        frac_code = magnitude[FRAC_W-1:0];
      end
    end
  endfunction

  // ISSUE CHECKS
  wire [NBODY-1:0] body_declared = {s_iss_vd_en, ~s_iss_vm, s_iss_src_en};
  wire [NBODY*3-1:0] body_eew = {s_iss_vd_eew, EEW_1, s_iss_src_eew};
  wire [NBODY-1:0] body_elem0 = {s_iss_vd_elem0, 1'b0, s_iss_src_elem0};
  wire [NBODY*REG_W-1:0] body_reg = {s_iss_vd_reg, {REG_W{1'b0}}, s_iss_src_reg};
  wire [NBODY-1:0] body_err_sew;
  wire [NBODY-1:0] body_err_emul;
  wire [NBODY-1:0] body_err_align;
  wire [NBODY*PTR_W-1:0] body_lo;
  wire [NBODY*PTR_W-1:0] body_hi;
  wire [NBODY*PTR_W-1:0] body_step;
  // Only the destination's field size and mask are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NBODY*2-1:0] body_log;
  wire [NBODY*GRP_W-1:0] body_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NBODY*PTR_W-1:0] body_span;

  generate
    for (go = 0; go < NBODY; go = go + 1) begin : g_body
      dvr_body #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_body (
          .vsew(s_iss_vsew),
          .vlmul(s_iss_vlmul),
          .vl(s_iss_vl),
          .vstart(s_iss_vstart),
          .eew(body_eew[go*3+:3]),
          .elem0(body_elem0[go]),
          .is_dest(go == NSRC_ISS),
          .base_reg(body_reg[go*REG_W+:REG_W]),
          .fields((go == NSRC_ISS || go == SEG_OPND) ? s_iss_nf : {NF_W{1'b0}}),
          .err_sew(body_err_sew[go]),
          .err_emul(body_err_emul[go]),
          .err_align(body_err_align[go]),
          .body_lo(body_lo[go*PTR_W+:PTR_W]),
          .body_hi(body_hi[go*PTR_W+:PTR_W]),
          .field_log(body_log[go*2+:2]),
          .field_step(body_step[go*PTR_W+:PTR_W]),
          .field_mask(body_mask[go*GRP_W+:GRP_W]),
          .span_hi(body_span[go*PTR_W+:PTR_W])
      );
    end
  endgenerate

  // VLMAX = VLEN >> (3 + vsew - log2 LMUL), a shift of 0 to 9
  wire [3:0] vlmax_shift = 4'd3 + {2'b00, s_iss_vsew[1:0]} - {s_iss_vlmul[2], s_iss_vlmul};
  wire [VL_W-1:0] vlmax = VLEN_VL >> vlmax_shift;

  wire iss_err_vill = s_iss_vill | s_iss_vsew[2] | (s_iss_vlmul == VLMUL_RSV);
  wire iss_err_sew = ((ELEN < 64) & (s_iss_vsew == VSEW_E64)) | |(body_declared & body_err_sew);
  wire iss_err_emul = |(body_declared & body_err_emul);
  wire iss_err_align = |(body_declared & body_err_align);
  wire iss_err_vl = (s_iss_vl > vlmax);
  wire iss_err_tag = (s_iss_tag != expected_reg);
  wire iss_err_nonspec = ~s_iss_spec & |uncommitted;
  wire iss_segment = (s_iss_nf != {NF_W{1'b0}});
  wire iss_err_operand = iss_segment & s_iss_src_en[SEG_OPND] &
      (s_iss_vd_en | s_iss_src_xlane[SEG_OPND]);
  reg [ERR_W-1:0] iss_code;

  always @* begin
    if (iss_err_vill) begin
      iss_code = ERR_VILL;
    end else if (iss_err_sew) begin
      iss_code = ERR_SEW;
    end else if (iss_err_emul) begin
      iss_code = ERR_EMUL;
    end else if (iss_err_align) begin
      iss_code = ERR_ALIGN;
    end else if (iss_err_vl) begin
      iss_code = ERR_VL;
    end else if (iss_err_tag) begin
      iss_code = ERR_TAG;
    end else if (iss_err_nonspec) begin
      iss_code = ERR_NONSPEC;
    end else if (iss_err_undo) begin
      iss_code = ERR_UNDO;
    end else if (iss_err_operand) begin
      iss_code = ERR_OPERAND;
    end else begin
      iss_code = ERR_NONE;
    end
  end

  wire iss_ok = (iss_code == ERR_NONE);

  // ISSUE SLOT CONTENTS
  // A refused instruction keeps no operands and no destination, so it is
  // complete at issue.
  wire [PTR_W-1:0] iss_vd_lo = body_lo[NSRC_ISS*PTR_W+:PTR_W];
  wire [PTR_W-1:0] iss_vd_hi = body_span[NSRC_ISS*PTR_W+:PTR_W];
  wire [PTR_W-1:0] iss_vd_field_hi = body_hi[NSRC_ISS*PTR_W+:PTR_W];
  wire [1:0] iss_vd_log = body_log[NSRC_ISS*2+:2];
  wire [GRP_W-1:0] iss_vd_mask = body_mask[NSRC_ISS*GRP_W+:GRP_W];
  wire [NSRC_ISS-1:0] iss_op_xlane = {1'b0, s_iss_src_xlane};
  wire [NSRC_ISS-1:0] iss_op_live = body_declared[NSRC_ISS-1:0] & {NSRC_ISS{iss_ok}};
  wire [NSRC_ISS-1:0] iss_op_en = iss_op_live & ~iss_op_xlane;
  wire [NSRC_ISS-1:0] iss_op_hold = iss_op_live & iss_op_xlane;
  reg [NGRP-1:0] iss_vd_body;
  reg [NGRP-1:0] iss_closed;
  reg [BYTE_W-1:0] iss_byte_lo;
  reg [BYTE_W-1:0] iss_byte_hi;
  reg [BYTE_W-1:0] iss_vl_wide;
  reg [BYTE_W-1:0] iss_vstart_wide;

  // Field and group of every J are constants for each field size, so the
  // body takes compares against constants and no field arithmetic. It
  // leads to ERR_UNDO and so to the slot state written at an issue.
  always @* begin : p_iss_body
    integer j;
    integer e;
    integer group;
    reg [3:0] in_field;
    for (j = 0; j < NGRP; j = j + 1) begin
      for (e = 0; e < 4; e = e + 1) begin
        group = j % (WPR << e);
        in_field[e] = (group >= iss_vd_lo) & (group < iss_vd_field_hi) &
            ((j / (WPR << e)) <= s_iss_nf);
      end
      if (iss_segment) begin
        iss_vd_body[j] = in_field[iss_vd_log];
      end else begin
        iss_vd_body[j] = (j >= iss_vd_lo) & (j < iss_vd_field_hi);
      end
    end
  end

  always @* begin : p_iss_slot
    iss_closed = ~({NGRP{iss_ok & s_iss_vd_en}} & iss_vd_body);

    iss_vl_wide = {BYTE_W{1'b0}};
    iss_vl_wide[VL_W-1:0] = s_iss_vl;
    iss_vstart_wide = {BYTE_W{1'b0}};
    iss_vstart_wide[VL_W-1:0] = s_iss_vstart;
    if (s_iss_vd_elem0) begin
      // Exactly the bytes of element 0
      iss_byte_lo = {BYTE_W{1'b0}};
      if (s_iss_vd_eew == EEW_1) begin
        iss_byte_hi = BYTE_ONE;
      end else begin
        iss_byte_hi = BYTE_ONE << s_iss_vd_eew[1:0];
      end
    end else if (s_iss_vd_eew == EEW_1) begin
      // Mask layout: every byte that holds a bit of the body
      iss_byte_lo = iss_vstart_wide >> 3;
      iss_byte_hi = (iss_vl_wide + 'd7) >> 3;
    end else begin
      iss_byte_lo = iss_vstart_wide << s_iss_vd_eew[1:0];
      iss_byte_hi = iss_vl_wide << s_iss_vd_eew[1:0];
    end
  end

  // Maps of the first two body groups of every operand
  wire [NSRC_ISS*WORD_W-1:0] iss_word;
  wire [NSRC_ISS*BANK_W-1:0] iss_bank;
  wire [ NSRC_ISS*ROW_W-1:0] iss_row;
  wire [NSRC_ISS*WORD_W-1:0] iss_after_word;
  wire [NSRC_ISS*BANK_W-1:0] iss_after_bank;
  wire [ NSRC_ISS*ROW_W-1:0] iss_after_row;

  generate
    for (go = 0; go < NSRC_ISS; go = go + 1) begin : g_iss_map
      wire [GRP_W-1:0] first = body_lo[go*PTR_W+:GRP_W];
      wire [GRP_W-1:0] second;

      // The second read of a segment operand is the same group of field 1.
      if (go == SEG_OPND) begin : g_field
        assign second = first + (iss_segment ? body_step[go*PTR_W+:GRP_W] : {{(GRP_W - 1) {1'b0}}, 1'b1});
      end else begin : g_plain
        assign second = first + {{(GRP_W - 1) {1'b0}}, 1'b1};
      end

      dvr_map #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_first (
          .base_reg(body_reg[go*REG_W+:REG_W]),
          .group(first),
          .word(iss_word[go*WORD_W+:WORD_W]),
          .bank(iss_bank[go*BANK_W+:BANK_W]),
          .row(iss_row[go*ROW_W+:ROW_W])
      );

      dvr_map #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_second (
          .base_reg(body_reg[go*REG_W+:REG_W]),
          .group(second),
          .word(iss_after_word[go*WORD_W+:WORD_W]),
          .bank(iss_after_bank[go*BANK_W+:BANK_W]),
          .row(iss_after_row[go*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // READ GRANT SELECT
  // An operand is granted on one port at most. A read is taken only at its
  // operand's next group, so the map of the group two reads ahead is formed
  // for every operand from the flops, and a grant only selects it.
  reg [NOPS-1:0] op_take;
  wire [NOPS*WORD_W-1:0] op_take_word;
  wire [NOPS*BANK_W-1:0] op_take_bank;
  wire [NOPS*ROW_W-1:0] op_take_row;

  always @* begin : p_take
    integer i;
    integer p;
    op_take = {NOPS{1'b0}};
    for (i = 0; i < NOPS; i = i + 1) begin
      for (p = 0; p < NR; p = p + 1) begin
        op_take[i] = op_take[i] | rd_take_op[p*NOPS+i];
      end
    end
  end

  // NEXT SLOT CONTENTS
  reg [NSLOT-1:0] vd_en_next;
  reg [NSLOT*REG_W-1:0] vd_base_next;
  reg [NSLOT*3-1:0] vd_eew_next;
  reg [NSLOT*PTR_W-1:0] vd_lo_next;
  reg [NSLOT*PTR_W-1:0] vd_hi_next;
  reg [NSLOT*BYTE_W-1:0] vd_byte_lo_next;
  reg [NSLOT*BYTE_W-1:0] vd_byte_hi_next;
  reg [NSLOT*GRP_W-1:0] vd_mask_next;
  reg [NSLOT*NGRP-1:0] closed_next;
  reg [NSLOT*NGRP-1:0] ld_last_next;
  reg [NOPS-1:0] op_en_next;
  reg [NOPS*REG_W-1:0] op_base_next;
  reg [NOPS*PTR_W-1:0] op_lo_next;
  reg [NOPS*PTR_W-1:0] op_hi_next;
  reg [NOPS*PTR_W-1:0] op_ptr_next;
  reg [NOPS*WORD_W-1:0] op_word_next;
  reg [NOPS*BANK_W-1:0] op_bank_next;
  reg [NOPS*ROW_W-1:0] op_row_next;
  reg [NOPS*WORD_W-1:0] op_after_word_next;
  reg [NOPS*BANK_W-1:0] op_after_bank_next;
  reg [NOPS*ROW_W-1:0] op_after_row_next;
  reg [NOPS-1:0] op_ready_next;
  reg [NOPS-1:0] op_end_next;
  reg [NOPS-1:0] op_xlane_next;
  reg [NOPS-1:0] op_hold_next;
  reg [NOPS*3-1:0] op_eew_next;
  reg [NOPS*EMUL_W-1:0] op_emul_next;
  reg [NOPS*FRAC_W-1:0] op_frac_next;
  reg [NSLOT*NF_W-1:0] seg_last_next;
  reg [NSLOT*NF_W-1:0] seg_field_next;
  reg [NSLOT*PTR_W-1:0] seg_group_next;
  reg [NSLOT*PTR_W-1:0] seg_step_next;
  reg [NSLOT*PTR_W-1:0] seg_war_next;

  // SEGMENT ORDER
  // Fields go inner: the group after field f is the same group of field
  // f + 1, and after the last field the next group of field 0. The state
  // after a grant is formed from the flops, so a grant only selects it.
  reg [NSLOT-1:0] seg_on;
  reg [NSLOT*GRP_W-1:0] seg_after;
  reg [NOPS*PTR_W-1:0] op_war_ptr;
  reg [NSLOT*PTR_W-1:0] take_ptr;
  reg [NSLOT*NF_W-1:0] take_field;
  reg [NSLOT*PTR_W-1:0] take_group;
  reg [NSLOT*PTR_W-1:0] take_war;

  always @* begin : p_order
    integer t;
    integer i;
    reg [NF_W-1:0] last;
    reg [NF_W-1:0] field;
    reg [PTR_W-1:0] ptr;
    reg [PTR_W-1:0] group;
    reg [PTR_W-1:0] step;
    // The top bit is past NGRP, reached only after the last read.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [PTR_W-1:0] after;
    /* verilator lint_on UNUSEDSIGNAL */
    for (t = 0; t < NSLOT; t = t + 1) begin
      last = seg_last_reg[t*NF_W+:NF_W];
      field = seg_field_reg[t*NF_W+:NF_W];
      ptr = op_ptr_reg[(t*NOPND+SEG_OPND)*PTR_W+:PTR_W];
      group = seg_group_reg[t*PTR_W+:PTR_W];
      step = seg_step_reg[t*PTR_W+:PTR_W];
      seg_on[t] = (last != {NF_W{1'b0}});

      if (field == last) begin
        take_field[t*NF_W+:NF_W]   = {NF_W{1'b0}};
        take_group[t*PTR_W+:PTR_W] = group + PTR_ONE;
        take_ptr[t*PTR_W+:PTR_W]   = ptr + PTR_ONE;
        if (seg_on[t]) begin
          take_ptr[t*PTR_W+:PTR_W] = group + PTR_ONE;
        end
      end else begin
        take_field[t*NF_W+:NF_W]   = field + 1'b1;
        take_group[t*PTR_W+:PTR_W] = group;
        take_ptr[t*PTR_W+:PTR_W]   = ptr + step;
      end
      // Read to its end, the operand holds no younger write.
      if (ptr + PTR_ONE >= op_hi_reg[(t*NOPND+SEG_OPND)*PTR_W+:PTR_W]) begin
        take_war[t*PTR_W+:PTR_W] = op_hi_reg[(t*NOPND+SEG_OPND)*PTR_W+:PTR_W];
      end else begin
        take_war[t*PTR_W+:PTR_W] = take_group[t*PTR_W+:PTR_W];
      end

      if (field == last) begin
        after = group + PTR_ONE + step;
      end else if (field + 1'b1 == last) begin
        after = group + PTR_ONE;
      end else begin
        after = ptr + (step << 1);
      end
      seg_after[t*GRP_W+:GRP_W] = after[GRP_W-1:0];
    end
    for (i = 0; i < NOPS; i = i + 1) begin
      if (i % NOPND == SEG_OPND) begin
        op_war_ptr[i*PTR_W+:PTR_W] = seg_war_reg[(i/NOPND)*PTR_W+:PTR_W];
      end else begin
        op_war_ptr[i*PTR_W+:PTR_W] = op_ptr_reg[i*PTR_W+:PTR_W];
      end
    end
  end

  // MAPS TWO READS AHEAD
  // A segment operand's next groups run across its fields.
  generate
    for (gi = 0; gi < NOPS; gi = gi + 1) begin : g_take_map
      wire [GRP_W-1:0] next = op_ptr_reg[gi*PTR_W+:GRP_W];
      wire [GRP_W-1:0] after;

      if (gi % NOPND == SEG_OPND) begin : g_field
        assign after = seg_on[gi/NOPND] ? seg_after[(gi/NOPND)*GRP_W+:GRP_W] : next + GRP_TWO;
      end else begin : g_plain
        assign after = next + GRP_TWO;
      end

      dvr_map #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_take (
          .base_reg(op_base_reg[gi*REG_W+:REG_W]),
          .group(after),
          .word(op_take_word[gi*WORD_W+:WORD_W]),
          .bank(op_take_bank[gi*BANK_W+:BANK_W]),
          .row(op_take_row[gi*ROW_W+:ROW_W])
      );
    end
  endgenerate

  always @* begin : p_next
    integer p;
    integer e;
    integer o;
    integer i;
    integer t;
    reg [TAG_W-1:0] close_tag;
    reg [OPS_W-1:0] fill_op;
    reg [EMUL_W-1:0] iss_op_emul;

    t = 0;
    close_tag = {TAG_W{1'b0}};
    fill_op = {OPS_W{1'b0}};
    iss_op_emul = {EMUL_W{1'b0}};
    vd_en_next = vd_en_reg;
    vd_base_next = vd_base_reg;
    vd_eew_next = vd_eew_reg;
    vd_lo_next = vd_lo_reg;
    vd_hi_next = vd_hi_reg;
    vd_byte_lo_next = vd_byte_lo_reg;
    vd_byte_hi_next = vd_byte_hi_reg;
    vd_mask_next = vd_mask_reg;
    closed_next = closed_reg;
    ld_last_next = ld_last_reg;
    op_en_next = op_en_reg;
    op_base_next = op_base_reg;
    op_lo_next = op_lo_reg;
    op_hi_next = op_hi_reg;
    op_ptr_next = op_ptr_reg;
    op_word_next = op_word_reg;
    op_bank_next = op_bank_reg;
    op_row_next = op_row_reg;
    op_after_word_next = op_after_word_reg;
    op_after_bank_next = op_after_bank_reg;
    op_after_row_next = op_after_row_reg;
    op_ready_next = op_ready_reg;
    op_end_next = op_end_reg;
    op_xlane_next = op_xlane_reg;
    op_hold_next = op_hold_reg;
    op_eew_next = op_eew_reg;
    op_emul_next = op_emul_reg;
    op_frac_next = op_frac_reg;
    seg_last_next = seg_last_reg;
    seg_field_next = seg_field_reg;
    seg_group_next = seg_group_reg;
    seg_step_next = seg_step_reg;
    seg_war_next = seg_war_reg;

    // Read grants shift the operand's maps
    for (i = 0; i < NOPS; i = i + 1) begin
      if (op_take[i]) begin
        op_ptr_next[i*PTR_W+:PTR_W] = op_ptr_reg[i*PTR_W+:PTR_W] + PTR_ONE;
        if (i % NOPND == SEG_OPND) begin
          t = i / NOPND;
          op_ptr_next[i*PTR_W+:PTR_W] = take_ptr[t*PTR_W+:PTR_W];
          seg_field_next[t*NF_W+:NF_W] = take_field[t*NF_W+:NF_W];
          seg_group_next[t*PTR_W+:PTR_W] = take_group[t*PTR_W+:PTR_W];
          seg_war_next[t*PTR_W+:PTR_W] = take_war[t*PTR_W+:PTR_W];
        end
        op_word_next[i*WORD_W+:WORD_W] = op_after_word_reg[i*WORD_W+:WORD_W];
        op_bank_next[i*BANK_W+:BANK_W] = op_after_bank_reg[i*BANK_W+:BANK_W];
        op_row_next[i*ROW_W+:ROW_W] = op_after_row_reg[i*ROW_W+:ROW_W];
        op_after_word_next[i*WORD_W+:WORD_W] = op_take_word[i*WORD_W+:WORD_W];
        op_after_bank_next[i*BANK_W+:BANK_W] = op_take_bank[i*BANK_W+:BANK_W];
        op_after_row_next[i*ROW_W+:ROW_W] = op_take_row[i*ROW_W+:ROW_W];
      end
      op_ready_next[i] = op_take[i] ? ready_take[i] : ready_stay[i];
      if (op_take[i]) begin
        op_end_next[i] = (op_ptr_reg[i*PTR_W+:PTR_W] + PTR_ONE >= op_hi_reg[i*PTR_W+:PTR_W]);
      end
    end

    // Closing writes and returns
    for (p = 0; p < NW; p = p + 1) begin
      close_tag = wr_tag[p*TAG_W+:TAG_W];
      if (wr_accept[p] && wr_req[p] && wr_last[p]) begin
        closed_next[{close_tag, wr_group[p*GRP_W+:GRP_W]}] = 1'b1;
      end
    end
    for (e = 0; e < TB_DEPTH; e = e + 1) begin
      close_tag = tb_tag[e*TAG_W+:TAG_W];
      if (tb_leave[e] && tb_valid[e] && tb_last[e]) begin
        closed_next[{close_tag, tb_group[e*GRP_W+:GRP_W]}] = 1'b1;
      end
    end
    if (ld_push && ld_last) begin
      ld_last_next[{ld_tag, ld_group}] = 1'b1;
    end

    // Cross-lane release. An issue into the same slot in this cycle comes
    // after it and keeps its own hold.
    if (rel_valid) begin
      op_hold_next[{rel_tag, rel_opnd}] = 1'b0;
    end

    // Issue fill of the expected slot
    // Payloads, the closed flags and the ready flags are written whenever
    // the expected slot is free and a request is present, so their enable
    // comes from flops and not from the issue checks. Every reader of them
    // is gated by the slot being in flight, and a fire always writes them
    // again.
    if (iss_fill) begin
      vd_base_next[expected_reg*REG_W+:REG_W] = s_iss_vd_reg;
      vd_eew_next[expected_reg*3+:3] = s_iss_vd_eew;
      vd_lo_next[expected_reg*PTR_W+:PTR_W] = iss_vd_lo;
      vd_hi_next[expected_reg*PTR_W+:PTR_W] = iss_vd_hi;
      vd_byte_lo_next[expected_reg*BYTE_W+:BYTE_W] = iss_byte_lo;
      vd_byte_hi_next[expected_reg*BYTE_W+:BYTE_W] = iss_byte_hi;
      vd_mask_next[expected_reg*GRP_W+:GRP_W] = iss_vd_mask;
      closed_next[expected_reg*NGRP+:NGRP] = iss_closed;
      for (o = 0; o < NSRC_ISS; o = o + 1) begin
        fill_op = {expected_reg, o[OPND_W-1:0]};
        iss_op_emul = emul_code(s_iss_vlmul, s_iss_vsew, body_eew[o*3+:3], body_elem0[o]);
        op_base_next[fill_op*REG_W+:REG_W] = body_reg[o*REG_W+:REG_W];
        op_eew_next[fill_op*3+:3] = body_eew[o*3+:3];
        op_emul_next[fill_op*EMUL_W+:EMUL_W] = iss_op_emul;
        op_frac_next[fill_op*FRAC_W+:FRAC_W] =
            frac_code(s_iss_vlmul, s_iss_vsew, body_eew[o*3+:3], body_elem0[o]);
        op_lo_next[fill_op*PTR_W+:PTR_W] = body_lo[o*PTR_W+:PTR_W];
        op_hi_next[fill_op*PTR_W+:PTR_W] = body_span[o*PTR_W+:PTR_W];
        if (iss_op_xlane[o]) begin
          op_hi_next[fill_op*PTR_W+:PTR_W] = REG_GROUPS << iss_op_emul;
        end
        if (o == SEG_OPND) begin
          seg_group_next[expected_reg*PTR_W+:PTR_W] = body_lo[o*PTR_W+:PTR_W];
          seg_step_next[expected_reg*PTR_W+:PTR_W] = body_step[o*PTR_W+:PTR_W];
          seg_war_next[expected_reg*PTR_W+:PTR_W] =
              iss_op_xlane[o] ? {PTR_W{1'b0}} : body_lo[o*PTR_W+:PTR_W];
        end
        op_word_next[fill_op*WORD_W+:WORD_W] = iss_word[o*WORD_W+:WORD_W];
        op_bank_next[fill_op*BANK_W+:BANK_W] = iss_bank[o*BANK_W+:BANK_W];
        op_row_next[fill_op*ROW_W+:ROW_W] = iss_row[o*ROW_W+:ROW_W];
        op_after_word_next[fill_op*WORD_W+:WORD_W] = iss_after_word[o*WORD_W+:WORD_W];
        op_after_bank_next[fill_op*BANK_W+:BANK_W] = iss_after_bank[o*BANK_W+:BANK_W];
        op_after_row_next[fill_op*ROW_W+:ROW_W] = iss_after_row[o*ROW_W+:ROW_W];
        op_ready_next[fill_op] = ready_issue[o];
      end
    end

    // State of the expected slot
    if (iss_fire) begin
      vd_en_next[expected_reg] = iss_ok & s_iss_vd_en;
      ld_last_next[expected_reg*NGRP+:NGRP] = {NGRP{1'b0}};
      for (o = 0; o < NSRC_ISS; o = o + 1) begin
        fill_op = {expected_reg, o[OPND_W-1:0]};
        op_en_next[fill_op] = iss_op_en[o];
        op_xlane_next[fill_op] = iss_op_hold[o];
        op_hold_next[fill_op] = iss_op_hold[o];
        op_ptr_next[fill_op*PTR_W+:PTR_W] =
            iss_op_xlane[o] ? {PTR_W{1'b0}} : body_lo[o*PTR_W+:PTR_W];
        if (o == SEG_OPND) begin
          seg_last_next[expected_reg*NF_W+:NF_W] = s_iss_nf;
          seg_field_next[expected_reg*NF_W+:NF_W] = {NF_W{1'b0}};
        end
        op_end_next[fill_op] = body_lo[o*PTR_W+:PTR_W] >= body_hi[o*PTR_W+:PTR_W];
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      vd_en_reg <= {NSLOT{1'b0}};
      closed_reg <= {NSLOT * NGRP{1'b1}};
      ld_last_reg <= {NSLOT * NGRP{1'b0}};
      op_en_reg <= {NOPS{1'b0}};
      op_ptr_reg <= {NOPS * PTR_W{1'b0}};
      op_ready_reg <= {NOPS{1'b0}};
      op_end_reg <= {NOPS{1'b0}};
      op_xlane_reg <= {NOPS{1'b0}};
      op_hold_reg <= {NOPS{1'b0}};
      seg_last_reg <= {NSLOT * NF_W{1'b0}};
      seg_field_reg <= {NSLOT * NF_W{1'b0}};
    end else begin
      vd_en_reg <= vd_en_next;
      closed_reg <= closed_next;
      ld_last_reg <= ld_last_next;
      op_en_reg <= op_en_next;
      op_ptr_reg <= op_ptr_next;
      op_ready_reg <= op_ready_next;
      op_end_reg <= op_end_next;
      op_xlane_reg <= op_xlane_next;
      op_hold_reg <= op_hold_next;
      seg_last_reg <= seg_last_next;
      seg_field_reg <= seg_field_next;
    end
  end

  // PAYLOADS
  always @(posedge clk) begin
    vd_base_reg <= vd_base_next;
    vd_eew_reg <= vd_eew_next;
    vd_lo_reg <= vd_lo_next;
    vd_hi_reg <= vd_hi_next;
    vd_byte_lo_reg <= vd_byte_lo_next;
    vd_byte_hi_reg <= vd_byte_hi_next;
    vd_mask_reg <= vd_mask_next;
    seg_group_reg <= seg_group_next;
    seg_step_reg <= seg_step_next;
    seg_war_reg <= seg_war_next;
    op_base_reg <= op_base_next;
    op_eew_reg <= op_eew_next;
    op_emul_reg <= op_emul_next;
    op_frac_reg <= op_frac_next;
    op_lo_reg <= op_lo_next;
    op_hi_reg <= op_hi_next;
    op_word_reg <= op_word_next;
    op_bank_reg <= op_bank_next;
    op_row_reg <= op_row_next;
    op_after_word_reg <= op_after_word_next;
    op_after_bank_reg <= op_after_bank_next;
    op_after_row_reg <= op_after_row_next;
  end

endmodule
