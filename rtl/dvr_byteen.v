// Byte enables of one destination group from element enables and the body bytes.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_byteen #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
) (
    eew,
    byte_lo,
    byte_hi,
    group,
    elem_en,
    be
);
  `include "dvr_defs.vh"

  localparam integer BYTE_W = VL_W + 3;
  localparam integer DB_W = $clog2(DBYTES);
  localparam integer SEL_W = BYTE_W - DB_W;

  input [2:0] eew;
  input [BYTE_W-1:0] byte_lo;  // first body byte of the register group
  input [BYTE_W-1:0] byte_hi;  // one past the last body byte
  input [GRP_W-1:0] group;
  input [DBYTES-1:0] elem_en;
  output [DBYTES-1:0] be;

  // BODY BYTES OF THIS GROUP
  reg  [ SEL_W-1:0] group_wide;
  wire [ SEL_W-1:0] lo_group = byte_lo[BYTE_W-1:DB_W];
  wire [ SEL_W-1:0] hi_group = byte_hi[BYTE_W-1:DB_W];
  wire [  DB_W-1:0] lo_byte = byte_lo[DB_W-1:0];
  wire [  DB_W-1:0] hi_byte = byte_hi[DB_W-1:0];
  wire [DBYTES-1:0] from_lo = {DBYTES{1'b1}} << lo_byte;
  wire [DBYTES-1:0] below_hi = ~({DBYTES{1'b1}} << hi_byte);
  reg  [DBYTES-1:0] lo_mask;
  reg  [DBYTES-1:0] hi_mask;

  always @* begin
    group_wide = {SEL_W{1'b0}};
    group_wide[GRP_W-1:0] = group;

    if (group_wide > lo_group) begin
      lo_mask = {DBYTES{1'b1}};
    end else if (group_wide == lo_group) begin
      lo_mask = from_lo;
    end else begin
      lo_mask = {DBYTES{1'b0}};
    end

    if (group_wide < hi_group) begin
      hi_mask = {DBYTES{1'b1}};
    end else if (group_wide == hi_group) begin
      hi_mask = below_hi;
    end else begin
      hi_mask = {DBYTES{1'b0}};
    end
  end

  // ELEMENT ENABLES PER BYTE
  wire [DBYTES-1:0] en_16;
  wire [DBYTES-1:0] en_32;
  wire [DBYTES-1:0] en_64;
  reg  [DBYTES-1:0] en_byte;

  genvar k;
  generate
    for (k = 0; k < DBYTES; k = k + 1) begin : g_byte
      assign en_16[k] = elem_en[k/2];
      assign en_32[k] = elem_en[k/4];
      assign en_64[k] = elem_en[k/8];
    end
  endgenerate

  always @* begin
    case (eew)
      EEW_16:  en_byte = en_16;
      EEW_32:  en_byte = en_32;
      EEW_64:  en_byte = en_64;
      default: en_byte = elem_en;
    endcase
  end

  assign be = lo_mask & hi_mask & en_byte;

endmodule
