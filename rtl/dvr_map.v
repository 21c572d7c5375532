// Register and group of an operand to word, bank and row of the bank array.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_map #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
) (
    base_reg,
    group,
    word,
    bank,
    row
);
  `include "dvr_defs.vh"

  input [REG_W-1:0] base_reg;
  input [GRP_W-1:0] group;
  output [WORD_W-1:0] word;
  output [BANK_W-1:0] bank;
  output [ROW_W-1:0] row;

  // SHIFTS
  localparam integer WPR_W = $clog2(WPR);
  localparam integer BANK_LOG = $clog2(BANKS);
  localparam integer SKEW_SHIFT = (BANK_LOG > WPR_W) ? BANK_LOG - WPR_W : 0;
  localparam integer SUM_W = (GRP_W > WORD_W) ? GRP_W : WORD_W;
  localparam integer DIGITS = (REG_W + BANK_W - 1) / BANK_W;
  localparam integer DIGIT_PAD_W = DIGITS * BANK_W;

  reg [SUM_W-1:0] base_wide;
  reg [SUM_W-1:0] group_wide;
  // Carries past NWORD are dropped, because word addresses wrap.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W-1:0] word_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DIGIT_PAD_W-1:0] skew_digits;
  reg [BANK_W-1:0] skew;
  wire [REG_W-1:0] holder;
  integer d;

  // WORD ADDRESS
  always @* begin
    base_wide = {SUM_W{1'b0}};
    group_wide = {SUM_W{1'b0}};
    base_wide[REG_W-1:0] = base_reg;
    group_wide[GRP_W-1:0] = group;
    word_sum = (base_wide << WPR_W) + group_wide;
  end

  assign word   = word_sum[WORD_W-1:0];
  assign holder = word[WORD_W-1:WPR_W];

  // SKEW
  always @* begin
    skew_digits = {DIGIT_PAD_W{1'b0}};
    skew_digits[REG_W-1:0] = holder >> SKEW_SHIFT;
    skew = {BANK_W{1'b0}};
    for (d = 0; d < DIGITS; d = d + 1) begin
      skew = skew + skew_digits[d*BANK_W+:BANK_W];
    end
  end

  assign bank = word[BANK_W-1:0] + skew;

  // ROW
  generate
    if (ROWS > 1) begin : g_row
      assign row = word[WORD_W-1:BANK_LOG];
    end else begin : g_row_single
      assign row = 1'b0;
    end
  endgenerate

endmodule
