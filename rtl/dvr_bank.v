// One bank of a lane, ROWS words of 64 bits with byte enables.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_bank #(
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
    rd_en,
    rd_row,
    rd_data,
    wr_en,
    wr_row,
    wr_data,
    wr_be
);
  `include "dvr_defs.vh"

  localparam integer WORD_BITS = 8 * LANE_BYTES;

  input clk;
  input rd_en;
  input [ROW_W-1:0] rd_row;
  output [WORD_BITS-1:0] rd_data;
  input wr_en;
  input [ROW_W-1:0] wr_row;
  input [WORD_BITS-1:0] wr_data;
  input [LANE_BYTES-1:0] wr_be;

  dvr_ram #(
      .DEPTH(ROWS),
      .WIDTH(WORD_BITS)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_row),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_row),
      .wr_data(wr_data),
      .wr_be(wr_be)
  );

endmodule
