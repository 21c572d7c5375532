// Decode stage of the load-store unit's descriptor queue.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_lsu_decode #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer ELEN = 64,
    parameter integer NRD = 16,
    parameter integer SQ_DEPTH = 16,
    parameter integer WCB_DEPTH = 4,
    parameter integer NWR = 16,
    parameter integer NPROBE = 4,
    parameter integer PAGE_BYTES = 4096
) (
    clk,
    rst_n,
    s_iss_valid,
    s_iss_ready,
    s_iss_tag,
    s_iss_store,
    s_iss_mop,
    s_iss_vs2,
    s_iss_nf,
    s_iss_mew,
    s_iss_width,
    s_iss_vsew,
    s_iss_vlmul,
    s_iss_vill,
    s_iss_vl,
    s_iss_vstart,
    s_iss_vm,
    s_iss_vd,
    s_iss_base,
    s_iss_stride,
    m_dec_valid,
    m_dec_ready,
    m_dec_desc,
    m_dec_error,
    m_dec_cause
);
  `include "dvr_lsu_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_iss_valid;
  output wire s_iss_ready;
  input wire [TAG_W-1:0] s_iss_tag;
  input wire s_iss_store;
  input wire [1:0] s_iss_mop;
  input wire [REG_W-1:0] s_iss_vs2;
  input wire [NF_W-1:0] s_iss_nf;
  input wire s_iss_mew;
  input wire [2:0] s_iss_width;
  input wire [2:0] s_iss_vsew;
  input wire [2:0] s_iss_vlmul;
  input wire s_iss_vill;
  input wire [VL_W-1:0] s_iss_vl;
  input wire [VL_W-1:0] s_iss_vstart;
  input wire s_iss_vm;
  input wire [REG_W-1:0] s_iss_vd;
  input wire [ADDR_W-1:0] s_iss_base;
  input wire [ADDR_W-1:0] s_iss_stride;
  output wire m_dec_valid;
  input wire m_dec_ready;
  output wire [DESC_W-1:0] m_dec_desc;
  output wire m_dec_error;
  output wire [CAUSE_W-1:0] m_dec_cause;

  // Sums of signed log2 values, wide enough for -9 to 9
  localparam integer LOG_W = 5;
  localparam [VL_W-1:0] VLEN_VL = VLEN[VL_W-1:0];

  reg m_dec_valid_reg;
  reg [DESC_W-1:0] m_dec_desc_reg;
  reg m_dec_error_reg;
  reg [CAUSE_W-1:0] m_dec_cause_reg;

  // ACCESS CLASS
  wire mop_unit = (s_iss_mop == MOP_UNIT);
  wire indexed = s_iss_mop[0];
  wire strided = (s_iss_mop == MOP_STRIDED);
  wire umop_unit = mop_unit & (s_iss_vs2 == UMOP_UNIT);
  wire umop_whole = mop_unit & (s_iss_vs2 == UMOP_WHOLE);
  wire umop_mask = mop_unit & (s_iss_vs2 == UMOP_MASK);
  wire umop_fof = mop_unit & (s_iss_vs2 == UMOP_FOF) & ~s_iss_store;
  wire umop_bad = mop_unit & ~(umop_unit | umop_whole | umop_mask | umop_fof);
  wire uses_vtype = ~umop_whole;

  reg [CLASS_W-1:0] access_class;

  always @* begin
    if (indexed) begin
      access_class = CLASS_INDEXED;
    end else if (strided) begin
      access_class = CLASS_STRIDED;
    end else if (umop_whole) begin
      access_class = CLASS_WHOLE;
    end else if (umop_mask) begin
      access_class = CLASS_MASK;
    end else begin
      access_class = CLASS_UNIT;
    end
  end

  // WIDTH
  reg width_ok;
  reg [1:0] width_log;  // log2 of the width's EEW / 8

  always @* begin
    width_ok = 1'b1;
    case (s_iss_width)
      WIDTH_E8:  width_log = 2'd0;
      WIDTH_E16: width_log = 2'd1;
      WIDTH_E32: width_log = 2'd2;
      WIDTH_E64: width_log = 2'd3;
      default: begin
        width_ok  = 1'b0;
        width_log = 2'd0;
      end
    endcase
  end

  // Whole-register nf counts registers, which must be a power of two
  reg whole_nf_ok;
  reg [1:0] whole_log;

  always @* begin
    whole_nf_ok = 1'b1;
    case (s_iss_nf)
      3'd0: whole_log = 2'd0;
      3'd1: whole_log = 2'd1;
      3'd3: whole_log = 2'd2;
      3'd7: whole_log = 2'd3;
      default: begin
        whole_nf_ok = 1'b0;
        whole_log   = 2'd0;
      end
    endcase
  end

  // EEW AND EMUL
  wire [LOG_W-1:0] lmul_log = {{(LOG_W - 3) {s_iss_vlmul[2]}}, s_iss_vlmul};
  wire [LOG_W-1:0] sew_log = {{(LOG_W - 2) {1'b0}}, s_iss_vsew[1:0]};
  wire [LOG_W-1:0] width_emul = {{(LOG_W - 2) {1'b0}}, width_log} - sew_log + lmul_log;
  wire [1:0] data_log = umop_mask ? 2'd0 : (indexed ? s_iss_vsew[1:0] : width_log);
  reg [LOG_W-1:0] data_emul;

  always @* begin
    if (indexed) begin
      data_emul = lmul_log;
    end else if (umop_whole) begin
      data_emul = {{(LOG_W - 2) {1'b0}}, whole_log};
    end else if (umop_mask) begin
      data_emul = {LOG_W{1'b0}};
    end else begin
      data_emul = width_emul;
    end
  end

  wire data_emul_ok = ($signed(data_emul) >= -3) & ($signed(data_emul) <= 3);
  wire index_emul_ok = ($signed(width_emul) >= -3) & ($signed(width_emul) <= 3);

  // Registers of one field and of the index, as log2, fractions taking one
  wire [1:0] data_regs_log = data_emul[LOG_W-1] ? 2'd0 : data_emul[1:0];
  wire [1:0] index_regs_log = width_emul[LOG_W-1] ? 2'd0 : width_emul[1:0];
  wire [3:0] fields = (umop_whole | umop_mask) ? 4'd1 : {1'b0, s_iss_nf} + 4'd1;
  wire [6:0] dest_regs = {3'b000, fields} << data_regs_log;
  wire [3:0] index_regs = 4'd1 << index_regs_log;

  // ERROR CHECKS
  wire err_reserved = s_iss_mew | ~width_ok | umop_bad
      | (umop_whole & (~whole_nf_ok | ~s_iss_vm | (s_iss_store & (s_iss_width != WIDTH_E8))))
      | (umop_mask & ((s_iss_width != WIDTH_E8) | (s_iss_nf != 3'd0) | ~s_iss_vm));

  wire err_vill = uses_vtype & (s_iss_vill | s_iss_vsew[2] | (s_iss_vlmul == VLMUL_RSV));

  wire elen32 = (ELEN < 64);
  wire err_sew = elen32
      & ((uses_vtype & (s_iss_vsew[1:0] == 2'd3)) | (data_log == 2'd3) | (indexed & (width_log == 2'd3)));

  wire err_emul = ~data_emul_ok | (indexed & ~index_emul_ok) | (dest_regs > 7'd8);

  wire [3:0] data_mask = (4'd1 << data_regs_log) - 4'd1;
  wire [3:0] index_mask = index_regs - 4'd1;
  wire [6:0] dest_end = {2'b00, s_iss_vd} + dest_regs;
  wire [6:0] index_end = {2'b00, s_iss_vs2} + {3'b000, index_regs};
  wire err_align = |(s_iss_vd[3:0] & data_mask) | (dest_end > 7'd32)
      | (indexed & |(s_iss_vs2[3:0] & index_mask));

  // Destination and index overlaps that RVV 1.0 reserves
  wire index_overlap = ({2'b00, s_iss_vd} < index_end) & ({2'b00, s_iss_vs2} < dest_end);
  wire data_narrower = (s_iss_vsew[1:0] < width_log);
  wire data_wider = (s_iss_vsew[1:0] > width_log);
  wire overlap_legal = (s_iss_nf == 3'd0)
      & ((~data_narrower & ~data_wider)
         | (data_narrower & (s_iss_vd == s_iss_vs2))
         | (data_wider & ~width_emul[LOG_W-1] & (index_end == dest_end)));
  wire err_overlap = ~s_iss_store
      & ((~s_iss_vm & (s_iss_vd == {REG_W{1'b0}})) | (indexed & index_overlap & ~overlap_legal));

  // VLMAX = VLEN >> (3 + vsew - log2 LMUL), a shift of 0 to 9
  wire [3:0] vlmax_shift = 4'd3 + {2'b00, s_iss_vsew[1:0]} - lmul_log[3:0];
  wire [VL_W-1:0] vlmax = VLEN_VL >> vlmax_shift;
  wire err_vl = uses_vtype & (s_iss_vl > vlmax);

  reg [CAUSE_W-1:0] cause;

  always @* begin
    if (err_reserved) begin
      cause = CAUSE_RESERVED;
    end else if (err_vill) begin
      cause = CAUSE_VILL;
    end else if (err_sew) begin
      cause = CAUSE_SEW;
    end else if (err_emul) begin
      cause = CAUSE_EMUL;
    end else if (err_align) begin
      cause = CAUSE_ALIGN;
    end else if (err_overlap) begin
      cause = CAUSE_OVERLAP;
    end else if (err_vl) begin
      cause = CAUSE_VL;
    end else begin
      cause = CAUSE_NONE;
    end
  end

  // EVL
  wire [VL_W-1:0] mask_evl = (s_iss_vl >> 3) + {{(VL_W - 1) {1'b0}}, |s_iss_vl[2:0]};
  wire [VL_W-1:0] whole_evl = (VLEN_VL >> (3 + width_log)) << whole_log;
  reg  [VL_W-1:0] evl;

  always @* begin
    if (umop_whole) begin
      evl = whole_evl;
    end else if (umop_mask) begin
      evl = mask_evl;
    end else begin
      evl = s_iss_vl;
    end
  end

  // DESCRIPTOR
  reg [DESC_W-1:0] desc;

  always @* begin
    desc = {DESC_W{1'b0}};
    desc[DESC_TAG_LSB+:DESC_TAG_W] = s_iss_tag;
    desc[DESC_STORE_LSB] = s_iss_store;
    desc[DESC_CLASS_LSB+:CLASS_W] = access_class;
    desc[DESC_FOF_LSB] = umop_fof;
    desc[DESC_ORDERED_LSB] = (s_iss_mop == MOP_INDEX_ORDERED);
    desc[DESC_VM_LSB] = s_iss_vm;
    desc[DESC_NF_LSB+:NF_W] = (umop_whole | umop_mask) ? {NF_W{1'b0}} : s_iss_nf;
    desc[DESC_EEW_LSB+:3] = {1'b0, data_log};
    desc[DESC_EMUL_LSB+:EMUL_W] = data_emul[EMUL_W-1:0];
    if (indexed) begin
      desc[DESC_IDX_EEW_LSB+:3] = {1'b0, width_log};
      desc[DESC_IDX_EMUL_LSB+:EMUL_W] = width_emul[EMUL_W-1:0];
    end
    desc[DESC_VD_LSB+:REG_W] = s_iss_vd;
    desc[DESC_VS2_LSB+:REG_W] = s_iss_vs2;
    desc[DESC_EVL_LSB+:EVL_W] = evl;
    desc[DESC_VSTART_LSB+:VL_W] = s_iss_vstart;
    desc[DESC_BASE_LSB+:ADDR_W] = s_iss_base;
    desc[DESC_STRIDE_LSB+:ADDR_W] = s_iss_stride;
  end

  // OUTPUT STAGE
  assign s_iss_ready = rst_n & (~m_dec_valid_reg | m_dec_ready);
  wire take = s_iss_valid & s_iss_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_dec_valid_reg <= 1'b0;
    end else if (take) begin
      m_dec_valid_reg <= 1'b1;
    end else if (m_dec_ready) begin
      m_dec_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      m_dec_desc_reg  <= desc;
      m_dec_error_reg <= (cause != CAUSE_NONE);
      m_dec_cause_reg <= cause;
    end
  end

  assign m_dec_valid = m_dec_valid_reg & rst_n;
  assign m_dec_desc  = m_dec_desc_reg;
  assign m_dec_error = m_dec_error_reg;
  assign m_dec_cause = m_dec_cause_reg;

endmodule
