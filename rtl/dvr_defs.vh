// Shared widths, codes and field positions of the register file.
// Included inside every module body after its parameter list, so each
// includer declares VLEN, LANES, BANKS, ELEN, NR, NW, UNDO_DEPTH and NREGS.

// GEOMETRY
localparam integer DLEN = 64 * LANES;  // bits per element group
localparam integer DBYTES = DLEN / 8;
localparam integer WPR = VLEN / DLEN;  // groups (lane words) per register
localparam integer NGRP = 8 * WPR;  // groups of an LMUL 8 operand
localparam integer GRP_W = $clog2(NGRP);
localparam integer NWORD = NREGS * WPR;  // words per lane
localparam integer WORD_W = $clog2(NWORD);
localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
localparam integer ROWS = NWORD / BANKS;
localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
localparam integer REG_W = $clog2(NREGS);
localparam integer VL_W = $clog2(VLEN) + 1;  // vl and vstart, 0 to VLEN
localparam integer LANE_BYTES = 8;

// SCOREBOARD
localparam integer TAG_W = 3;
localparam integer NSLOT = 8;
localparam integer NOPND = 4;  // vs1, vs2, vs3, mask
localparam integer OPND_W = 2;
localparam integer WQ_DEPTH = 4;  // bank write queue entries
localparam integer TB_DEPTH = 8;  // load transfer buffer entries
localparam integer NSUB = (BANKS < UNDO_DEPTH) ? BANKS : UNDO_DEPTH;
localparam integer SUB_DEPTH = UNDO_DEPTH / NSUB;
localparam integer UNDO_CNT_W = ((GRP_W > $clog2(SUB_DEPTH)) ? GRP_W : $clog2(SUB_DEPTH)) + 1;
localparam integer XL_REQS = 2;  // cross-lane bank requesters in every lane

// SEGMENTS
localparam integer NF_W = 3;  // field count less one
localparam integer NFIELD = 8;  // most fields, and most registers of a segment operand

// OPERAND SELECT
localparam [1:0] OPND_VS1 = 2'd0;
localparam [1:0] OPND_VS2 = 2'd1;
localparam [1:0] OPND_VS3 = 2'd2;
localparam [1:0] OPND_MASK = 2'd3;

// VSEW CODES
localparam [2:0] VSEW_E8 = 3'd0;
localparam [2:0] VSEW_E16 = 3'd1;
localparam [2:0] VSEW_E32 = 3'd2;
localparam [2:0] VSEW_E64 = 3'd3;

// VLMUL CODES
localparam [2:0] VLMUL_M1 = 3'b000;
localparam [2:0] VLMUL_M2 = 3'b001;
localparam [2:0] VLMUL_M4 = 3'b010;
localparam [2:0] VLMUL_M8 = 3'b011;
localparam [2:0] VLMUL_RSV = 3'b100;
localparam [2:0] VLMUL_MF8 = 3'b101;
localparam [2:0] VLMUL_MF4 = 3'b110;
localparam [2:0] VLMUL_MF2 = 3'b111;

// EEW CODES
localparam [2:0] EEW_8 = 3'd0;
localparam [2:0] EEW_16 = 3'd1;
localparam [2:0] EEW_32 = 3'd2;
localparam [2:0] EEW_64 = 3'd3;
localparam [2:0] EEW_1 = 3'd4;  // mask layout, one bit per element

// ERROR CODES
localparam integer ERR_W = 4;
localparam [3:0] ERR_NONE = 4'd0;
localparam [3:0] ERR_VILL = 4'd1;
localparam [3:0] ERR_SEW = 4'd2;
localparam [3:0] ERR_EMUL = 4'd3;
localparam [3:0] ERR_ALIGN = 4'd4;
localparam [3:0] ERR_VL = 4'd5;
localparam [3:0] ERR_TAG = 4'd6;
localparam [3:0] ERR_NONSPEC = 4'd7;
localparam [3:0] ERR_UNDO = 4'd8;
localparam [3:0] ERR_NOTAG = 4'd9;
localparam [3:0] ERR_OPERAND = 4'd10;
localparam [3:0] ERR_RANGE = 4'd11;
localparam [3:0] ERR_ORDER = 4'd12;
localparam [3:0] ERR_CLOSED = 4'd13;
localparam [3:0] ERR_KILL = 4'd14;
localparam [3:0] ERR_COMMIT = 4'd15;

// ERROR SOURCES
localparam integer SRC_ISSUE = 0;
localparam integer SRC_COMMIT = 1;
localparam integer SRC_KILL = 2;
localparam integer SRC_LOAD = 3;
localparam integer SRC_WRITE = 4;  // write port p reports as SRC_WRITE + p
localparam integer NSRC = SRC_WRITE + NW;

// LATENCIES
localparam integer RD_LATENCY = 3;
localparam integer XL_LATENCY = 6;  // cross-lane handshake to response
localparam integer RB_LATENCY = 2;  // kill handshake to rollback done
