// Hazards of one word against the destinations and read operands of older slots.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_hazard #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
) (
    word,
    older,
    vd_base,
    closed,
    op_en,
    op_base,
    op_ptr,
    op_hi,
    dest_hit,
    read_hit
);
  `include "dvr_defs.vh"

  localparam integer PTR_W = GRP_W + 1;
  localparam integer NOPS = NSLOT * NOPND;
  localparam integer WPR_W = $clog2(WPR);
  localparam integer CMP_W = (WORD_W > PTR_W) ? WORD_W : PTR_W;

  input [WORD_W-1:0] word;
  input [NSLOT-1:0] older;  // valid slots older than the requester
  input [NSLOT*REG_W-1:0] vd_base;
  input [NSLOT*NGRP-1:0] closed;
  input [NOPS-1:0] op_en;  // operands still read through the read ports
  input [NOPS*REG_W-1:0] op_base;
  input [NOPS*PTR_W-1:0] op_ptr;
  input [NOPS*PTR_W-1:0] op_hi;
  output dest_hit;
  output read_hit;

  wire [NSLOT-1:0] dest_open;
  wire [ NOPS-1:0] read_ahead;

  genvar s;
  genvar i;
  generate
    // OPEN DESTINATION GROUPS
    for (s = 0; s < NSLOT; s = s + 1) begin : g_dest
      reg  [WORD_W-1:0] base_word;
      wire [WORD_W-1:0] offset;
      wire              in_group;
      wire [ GRP_W-1:0] index;

      always @* begin
        base_word = {WORD_W{1'b0}};
        base_word[WORD_W-1:WPR_W] = vd_base[s*REG_W+:REG_W];
      end

      // Word addresses wrap, so a word below the base lands past NGRP.
      assign offset = word - base_word;

      if (WORD_W > GRP_W) begin : g_wide
        assign in_group = (offset[WORD_W-1:GRP_W] == {(WORD_W - GRP_W) {1'b0}});
        assign index = offset[GRP_W-1:0];
      end else begin : g_narrow
        reg [GRP_W-1:0] index_wide;
        always @* begin
          index_wide = {GRP_W{1'b0}};
          index_wide[WORD_W-1:0] = offset;
        end
        assign in_group = 1'b1;
        assign index = index_wide;
      end

      wire [NGRP-1:0] slot_closed = closed[s*NGRP+:NGRP];

      assign dest_open[s] = in_group & ~slot_closed[index];
    end

    // READ OPERANDS AHEAD OF THE WORD
    for (i = 0; i < NOPS; i = i + 1) begin : g_read
      reg [WORD_W-1:0] base_word;
      reg [ CMP_W-1:0] offset;
      reg [ CMP_W-1:0] ptr;
      reg [ CMP_W-1:0] hi;

      always @* begin
        base_word = {WORD_W{1'b0}};
        base_word[WORD_W-1:WPR_W] = op_base[i*REG_W+:REG_W];
        offset = {CMP_W{1'b0}};
        offset[WORD_W-1:0] = word - base_word;
        ptr = {CMP_W{1'b0}};
        ptr[PTR_W-1:0] = op_ptr[i*PTR_W+:PTR_W];
        hi = {CMP_W{1'b0}};
        hi[PTR_W-1:0] = op_hi[i*PTR_W+:PTR_W];
      end

      assign read_ahead[i] = older[i/NOPND] & op_en[i] & (offset >= ptr) & (offset < hi);
    end
  endgenerate

  assign dest_hit = |(older & dest_open);
  assign read_hit = |read_ahead;

endmodule
