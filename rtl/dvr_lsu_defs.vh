// Shared widths, codes and descriptor fields of the load-store unit.
// Included inside every LSU module body after its parameter list, so each
// includer declares VLEN, LANES, ELEN, NRD, SQ_DEPTH, WCB_DEPTH, NWR, NPROBE
// and PAGE_BYTES.

// REGISTER FILE CONSTANTS
// The register file's header needs its own parameters. The LSU sets only
// VLEN, LANES and ELEN, and these values size nothing the LSU uses.
localparam integer BANKS = 2;
localparam integer NR = 3;
localparam integer NW = 1;
localparam integer UNDO_DEPTH = 8;
localparam integer NREGS = 32;
`include "dvr_defs.vh"

// GEOMETRY
localparam integer ADDR_W = 64;
localparam integer BEAT_OFF_W = $clog2(DBYTES);  // byte within a beat
localparam integer PAGE_OFF_W = $clog2(PAGE_BYTES);
localparam integer BEAT_ADDR_W = ADDR_W - BEAT_OFF_W;
localparam integer EVL_W = VL_W;  // whole-register evl is at most VLEN
localparam integer EMUL_W = 3;  // signed log2 of EMUL, -3 to 3
localparam integer IQ_DEPTH = 8;
localparam integer IQ_IDX_W = 3;
localparam integer NREQ = 3;  // register file read requesters

// QUEUES AND IDS
localparam integer RD_ID_W = $clog2(NRD);
localparam integer WR_ID_W = $clog2(NWR);
localparam integer PROBE_ID_W = (NPROBE > 1) ? $clog2(NPROBE) : 1;
localparam integer MEM_ID_W = 1 + ((RD_ID_W > PROBE_ID_W) ? RD_ID_W : PROBE_ID_W);
localparam integer SQ_IDX_W = $clog2(SQ_DEPTH);
localparam integer WCB_IDX_W = (WCB_DEPTH > 1) ? $clog2(WCB_DEPTH) : 1;
localparam integer WCB_IDLE = 16;  // cycles without a merge before a write

// REQUESTERS
localparam integer REQ_INDEX = 0;
localparam integer REQ_DATA = 1;
localparam integer REQ_MASK = 2;

// MOP CODES
localparam [1:0] MOP_UNIT = 2'b00;
localparam [1:0] MOP_INDEX_UNORDERED = 2'b01;
localparam [1:0] MOP_STRIDED = 2'b10;
localparam [1:0] MOP_INDEX_ORDERED = 2'b11;

// LUMOP AND SUMOP CODES
localparam [4:0] UMOP_UNIT = 5'b00000;
localparam [4:0] UMOP_WHOLE = 5'b01000;
localparam [4:0] UMOP_MASK = 5'b01011;
localparam [4:0] UMOP_FOF = 5'b10000;  // loads only

// WIDTH CODES
localparam [2:0] WIDTH_E8 = 3'b000;
localparam [2:0] WIDTH_E16 = 3'b101;
localparam [2:0] WIDTH_E32 = 3'b110;
localparam [2:0] WIDTH_E64 = 3'b111;

// ACCESS CLASSES
localparam integer CLASS_W = 3;
localparam [2:0] CLASS_UNIT = 3'd0;
localparam [2:0] CLASS_STRIDED = 3'd1;
localparam [2:0] CLASS_INDEXED = 3'd2;
localparam [2:0] CLASS_WHOLE = 3'd3;
localparam [2:0] CLASS_MASK = 3'd4;

// DONE STATUS
localparam integer STATUS_W = 2;
localparam [1:0] DONE_COMPLETE = 2'd0;
localparam [1:0] DONE_FAULT = 2'd1;
localparam [1:0] DONE_TRIM = 2'd2;
localparam [1:0] DONE_ERROR = 2'd3;

// CAUSES
// A fault carries the RISC-V exception code and an error the issue error
// code, the register file's codes below 16 and the LSU's own above.
localparam integer CAUSE_W = 5;
localparam [4:0] CAUSE_NONE = 5'd0;
localparam [4:0] CAUSE_LOAD_MISALIGNED = 5'd4;
localparam [4:0] CAUSE_LOAD_ACCESS = 5'd5;
localparam [4:0] CAUSE_STORE_MISALIGNED = 5'd6;
localparam [4:0] CAUSE_STORE_ACCESS = 5'd7;
localparam [4:0] CAUSE_LOAD_PAGE = 5'd13;
localparam [4:0] CAUSE_STORE_PAGE = 5'd15;
localparam [4:0] CAUSE_VILL = {1'b0, ERR_VILL};
localparam [4:0] CAUSE_SEW = {1'b0, ERR_SEW};
localparam [4:0] CAUSE_EMUL = {1'b0, ERR_EMUL};
localparam [4:0] CAUSE_ALIGN = {1'b0, ERR_ALIGN};
localparam [4:0] CAUSE_VL = {1'b0, ERR_VL};
localparam [4:0] CAUSE_RESERVED = 5'd16;
localparam [4:0] CAUSE_OVERLAP = 5'd17;

// DESCRIPTOR FIELDS
// The decoded descriptor that the queue keeps and hands to the pipes, as
// _LSB and _W pairs from bit 0 up.
localparam integer DESC_TAG_LSB = 0;
localparam integer DESC_TAG_W = TAG_W;
localparam integer DESC_STORE_LSB = DESC_TAG_LSB + DESC_TAG_W;
localparam integer DESC_CLASS_LSB = DESC_STORE_LSB + 1;
localparam integer DESC_FOF_LSB = DESC_CLASS_LSB + CLASS_W;
localparam integer DESC_ORDERED_LSB = DESC_FOF_LSB + 1;
localparam integer DESC_VM_LSB = DESC_ORDERED_LSB + 1;
localparam integer DESC_NF_LSB = DESC_VM_LSB + 1;  // fields minus one
localparam integer DESC_EEW_LSB = DESC_NF_LSB + NF_W;  // data EEW code
localparam integer DESC_EMUL_LSB = DESC_EEW_LSB + 3;  // data EMUL, signed log2
localparam integer DESC_IDX_EEW_LSB = DESC_EMUL_LSB + EMUL_W;
localparam integer DESC_IDX_EMUL_LSB = DESC_IDX_EEW_LSB + 3;
localparam integer DESC_VD_LSB = DESC_IDX_EMUL_LSB + EMUL_W;  // vd or vs3
localparam integer DESC_VS2_LSB = DESC_VD_LSB + REG_W;
localparam integer DESC_EVL_LSB = DESC_VS2_LSB + REG_W;
localparam integer DESC_VSTART_LSB = DESC_EVL_LSB + EVL_W;
localparam integer DESC_BASE_LSB = DESC_VSTART_LSB + VL_W;
localparam integer DESC_STRIDE_LSB = DESC_BASE_LSB + ADDR_W;
localparam integer DESC_W = DESC_STRIDE_LSB + ADDR_W;
