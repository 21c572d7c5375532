// EMUL checks and body group range of one operand at its EEW.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_body #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
) (
    vsew,
    vlmul,
    vl,
    vstart,
    eew,
    elem0,
    is_dest,
    base_reg,
    fields,
    err_sew,
    err_emul,
    err_align,
    body_lo,
    body_hi,
    field_log,
    field_step,
    field_mask,
    span_hi
);
  `include "dvr_defs.vh"

  input [2:0] vsew;
  input [2:0] vlmul;
  input [VL_W-1:0] vl;
  input [VL_W-1:0] vstart;
  input [2:0] eew;
  input elem0;
  input is_dest;
  input [REG_W-1:0] base_reg;
  input [NF_W-1:0] fields;  // nf - 1
  output err_sew;
  output err_emul;
  output err_align;
  output [GRP_W:0] body_lo;
  output [GRP_W:0] body_hi;
  output [1:0] field_log;  // log2 of the registers of one field
  output [GRP_W:0] field_step;  // groups of one field
  output [GRP_W-1:0] field_mask;  // J to the group of its field
  output [GRP_W:0] span_hi;  // end of the last field's body

  // CONSTANTS
  localparam integer LOG_DLEN = $clog2(DLEN);
  localparam integer SHIFT_W = 4;
  localparam integer SHIFT_E1_I = LOG_DLEN;
  localparam integer SHIFT_E8_I = LOG_DLEN - 3;
  localparam integer SHIFT_E16_I = LOG_DLEN - 4;
  localparam integer SHIFT_E32_I = LOG_DLEN - 5;
  localparam integer SHIFT_E64_I = LOG_DLEN - 6;
  localparam [SHIFT_W-1:0] SHIFT_E1 = SHIFT_E1_I[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_E8 = SHIFT_E8_I[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_E16 = SHIFT_E16_I[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_E32 = SHIFT_E32_I[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_E64 = SHIFT_E64_I[SHIFT_W-1:0];
  localparam integer LOG_W = 5;  // signed log2 of EMUL
  localparam integer SPAN_W = REG_W + 4;  // base plus up to eight registers
  localparam [SPAN_W-1:0] SPAN_LIMIT = NREGS[SPAN_W-1:0];
  localparam [VL_W-1:0] GROUP_LIMIT = NGRP[VL_W-1:0];
  localparam [GRP_W:0] GROUP_TOP = NGRP[GRP_W:0];
  localparam [SPAN_W-1:0] FIELD_LIMIT = NFIELD[SPAN_W-1:0];
  localparam [GRP_W:0] REG_GROUPS = WPR[GRP_W:0];
  localparam integer SPAN_SUM_W = GRP_W + NF_W + 1;
  localparam integer WPR_LOG = $clog2(WPR);
  localparam [SPAN_SUM_W-1:0] SPAN_LIMIT_J = NGRP[SPAN_SUM_W-1:0];

  // EEW CLASSES
  wire eew_element = ~eew[2];
  wire eew_mask = (eew == EEW_1);
  wire eew_reserved = eew[2] & (eew[1:0] != 2'd0);
  wire ordinary = eew_element & ~elem0;

  assign err_sew = eew_reserved | ((ELEN < 64) & (eew == EEW_64));

  // EMUL
  wire signed [LOG_W-1:0] lmul_log = {{(LOG_W - 3) {vlmul[2]}}, vlmul};
  wire signed [LOG_W-1:0] eew_log = {{(LOG_W - 2) {1'b0}}, eew[1:0]};
  wire signed [LOG_W-1:0] sew_log = {{(LOG_W - 3) {1'b0}}, vsew};
  wire signed [LOG_W-1:0] emul_log = lmul_log + eew_log - sew_log;
  wire emul_low = (emul_log < -5'sd3);
  wire emul_high = (emul_log > 5'sd3);
  wire emul_bad = ordinary & (emul_low | emul_high);


  // ALIGNMENT
  // Every field takes max(1, EMUL) registers, and the mask layout and
  // element 0 take one.
  reg [SPAN_W-1:0] emul_regs;
  reg [SPAN_W-1:0] base_wide;
  reg [SPAN_W-1:0] span_regs;
  reg [SPAN_W-1:0] base_end;

  always @* begin
    emul_regs = 'd1;
    if (ordinary) begin
      case (emul_log)
        5'sd1:   emul_regs = 'd2;
        5'sd2:   emul_regs = 'd4;
        5'sd3:   emul_regs = 'd8;
        default: emul_regs = 'd1;
      endcase
    end
    base_wide = {SPAN_W{1'b0}};
    base_wide[REG_W-1:0] = base_reg;
    span_regs = emul_regs * ({{(SPAN_W - NF_W) {1'b0}}, fields} + 1'b1);
    base_end = base_wide + span_regs;
  end

  wire misaligned = |(base_wide & (emul_regs - 1'b1));
  wire past_end = (base_end > SPAN_LIMIT);
  wire span_over = (span_regs > FIELD_LIMIT);

  assign err_emul  = emul_bad | span_over;
  assign err_align = ~emul_bad & (misaligned | past_end);

  // BODY RANGE
  reg [SHIFT_W-1:0] shift;
  reg [VL_W-1:0] lo_full;
  reg [VL_W-1:0] hi_full;
  reg [GRP_W:0] lo_next;
  reg [GRP_W:0] hi_next;

  always @* begin
    case (eew)
      EEW_8:   shift = SHIFT_E8;
      EEW_16:  shift = SHIFT_E16;
      EEW_32:  shift = SHIFT_E32;
      EEW_64:  shift = SHIFT_E64;
      default: shift = SHIFT_E1;
    endcase
    lo_full = vstart >> shift;
    hi_full = (vl >> shift) + {{(VL_W - 1) {1'b0}}, |(vl & ~({VL_W{1'b1}} << shift))};

    lo_next = {(GRP_W + 1) {1'b0}};
    hi_next = {(GRP_W + 1) {1'b0}};
    if (elem0) begin
      // A source of element 0 is read even when vl is 0.
      hi_next[0] = ~is_dest | (vstart < vl);
    end else if ((eew_element | eew_mask) & (vstart < vl)) begin
      lo_next = (lo_full > GROUP_LIMIT) ? GROUP_TOP : lo_full[GRP_W:0];
      hi_next = (hi_full > GROUP_LIMIT) ? GROUP_TOP : hi_full[GRP_W:0];
    end
  end

  assign body_lo = lo_next;
  assign body_hi = hi_next;

  // FIELDS
  // One field keeps the whole index, so nf = 1 is the ordinary operand.
  reg [1:0] step_log;
  reg [GRP_W:0] step;
  reg [SPAN_SUM_W-1:0] span_full;

  always @* begin
    case (emul_regs[3:0])
      4'd2: step_log = 2'd1;
      4'd4: step_log = 2'd2;
      4'd8: step_log = 2'd3;
      default: step_log = 2'd0;
    endcase
    step = REG_GROUPS << step_log;
    span_full = {{NF_W{1'b0}}, hi_next};
    if (lo_next < hi_next) begin
      span_full = span_full + (({{(SPAN_SUM_W - NF_W) {1'b0}}, fields} << step_log) << WPR_LOG);
    end
  end

  assign field_log = step_log;
  assign field_step = step;
  assign field_mask = (fields == {NF_W{1'b0}}) ? {GRP_W{1'b1}} : step[GRP_W-1:0] - 1'b1;
  assign span_hi = (span_full > SPAN_LIMIT_J) ? GROUP_TOP : span_full[GRP_W:0];

endmodule
