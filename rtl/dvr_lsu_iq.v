// Descriptor queue of the load-store unit, eight entries indexed by tag.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_lsu_iq #(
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
    s_cmt_valid,
    s_cmt_tag,
    s_kill_valid,
    s_kill_ready,
    s_kill_tag,
    s_kill_fault,
    m_load_valid,
    m_load_ready,
    m_load_desc,
    m_store_valid,
    m_store_ready,
    m_store_desc,
    m_store_lo,
    m_store_hi,
    m_store_known,
    s_walk_valid,
    s_walk_tag,
    s_load_done_valid,
    s_load_done_ready,
    s_load_done_tag,
    s_load_done_status,
    s_load_done_index,
    s_load_done_cause,
    s_store_done_valid,
    s_store_done_ready,
    s_store_done_tag,
    s_store_done_status,
    s_store_done_index,
    s_store_done_cause,
    m_done_valid,
    m_done_tag,
    m_done_status,
    m_done_index,
    m_done_cause,
    m_store_pending,
    m_busy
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
  input wire s_cmt_valid;
  input wire [TAG_W-1:0] s_cmt_tag;
  input wire s_kill_valid;
  output wire s_kill_ready;
  input wire [TAG_W-1:0] s_kill_tag;
  input wire s_kill_fault;
  output wire m_load_valid;
  input wire m_load_ready;
  output wire [DESC_W-1:0] m_load_desc;
  output wire m_store_valid;
  input wire m_store_ready;
  output wire [DESC_W-1:0] m_store_desc;
  output wire [ADDR_W-1:0] m_store_lo;
  output wire [ADDR_W-1:0] m_store_hi;
  output wire m_store_known;
  input wire s_walk_valid;
  input wire [TAG_W-1:0] s_walk_tag;
  input wire s_load_done_valid;
  output wire s_load_done_ready;
  input wire [TAG_W-1:0] s_load_done_tag;
  input wire [STATUS_W-1:0] s_load_done_status;
  input wire [VL_W-1:0] s_load_done_index;
  input wire [CAUSE_W-1:0] s_load_done_cause;
  input wire s_store_done_valid;
  output wire s_store_done_ready;
  input wire [TAG_W-1:0] s_store_done_tag;
  input wire [STATUS_W-1:0] s_store_done_status;
  input wire [VL_W-1:0] s_store_done_index;
  input wire [CAUSE_W-1:0] s_store_done_cause;
  output wire m_done_valid;
  output wire [TAG_W-1:0] m_done_tag;
  output wire [STATUS_W-1:0] m_done_status;
  output wire [VL_W-1:0] m_done_index;
  output wire [CAUSE_W-1:0] m_done_cause;
  output wire m_store_pending;
  output wire m_busy;

  // Range arithmetic widths: an index below 2^VL_W times a signed 64-bit
  // stride, split into 16-bit chunks so that no stage multiplies wider
  localparam integer CHUNK_W = 16;
  localparam integer PART_W = VL_W + CHUNK_W;
  localparam integer LOW_W = VL_W + 2 * CHUNK_W + 1;
  localparam integer HIGH_W = VL_W + 2 * CHUNK_W + 2;
  localparam integer PROD_W = VL_W + 66;
  localparam integer OVER_W = PROD_W - ADDR_W;
  localparam integer HALF_W = ADDR_W / 2;
  localparam [IQ_DEPTH-1:0] NONE = {IQ_DEPTH{1'b0}};
  localparam [IQ_DEPTH-1:0] ONE = {{(IQ_DEPTH - 1) {1'b0}}, 1'b1};

  // ENTRY STATE
  reg [IQ_DEPTH-1:0] busy_reg;  // issued, done not yet reported
  reg [IQ_DEPTH-1:0] decoded_reg;  // legal with a body, descriptor written
  reg [IQ_DEPTH-1:0] store_reg;
  reg [IQ_DEPTH-1:0] dispatched_reg;
  reg [IQ_DEPTH-1:0] committed_reg;
  reg [IQ_DEPTH-1:0] walked_reg;  // store queued every access it makes
  reg [IQ_DEPTH-1:0] ranged_reg;  // range computed
  reg [IQ_DEPTH-1:0] known_reg;  // range computed and known
  reg [DESC_W-1:0] desc_reg[0:IQ_DEPTH-1];
  reg [ADDR_W-1:0] lo_reg[0:IQ_DEPTH-1];
  reg [ADDR_W-1:0] hi_reg[0:IQ_DEPTH-1];
  reg [IQ_DEPTH-1:0] older_reg[0:IQ_DEPTH-1];  // [a][b]: a issued before b
  reg [IQ_DEPTH-1:0] overlap_reg[0:IQ_DEPTH-1];  // [a][b]: ranges meet

  reg [TAG_W-1:0] oldest_reg;  // oldest uncommitted tag
  reg free_reg;
  reg m_store_pending_reg;
  reg m_busy_reg;

  integer e;
  integer k;

  // DECODE
  wire dec_ready;
  wire dec_valid;
  wire [DESC_W-1:0] dec_desc;
  wire dec_error;
  wire [CAUSE_W-1:0] dec_cause;

  assign s_kill_ready = rst_n;
  wire kill_take = s_kill_valid & rst_n;
  assign s_iss_ready = dec_ready & free_reg & ~s_kill_valid;
  wire issue_take = s_iss_valid & s_iss_ready;

  dvr_lsu_decode #(
      .VLEN(VLEN),
      .LANES(LANES),
      .ELEN(ELEN),
      .NRD(NRD),
      .SQ_DEPTH(SQ_DEPTH),
      .WCB_DEPTH(WCB_DEPTH),
      .NWR(NWR),
      .NPROBE(NPROBE),
      .PAGE_BYTES(PAGE_BYTES)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .s_iss_valid(s_iss_valid & free_reg & ~s_kill_valid),
      .s_iss_ready(dec_ready),
      .s_iss_tag(s_iss_tag),
      .s_iss_store(s_iss_store),
      .s_iss_mop(s_iss_mop),
      .s_iss_vs2(s_iss_vs2),
      .s_iss_nf(s_iss_nf),
      .s_iss_mew(s_iss_mew),
      .s_iss_width(s_iss_width),
      .s_iss_vsew(s_iss_vsew),
      .s_iss_vlmul(s_iss_vlmul),
      .s_iss_vill(s_iss_vill),
      .s_iss_vl(s_iss_vl),
      .s_iss_vstart(s_iss_vstart),
      .s_iss_vm(s_iss_vm),
      .s_iss_vd(s_iss_vd),
      .s_iss_base(s_iss_base),
      .s_iss_stride(s_iss_stride),
      .m_dec_valid(dec_valid),
      .m_dec_ready(1'b1),
      .m_dec_desc(dec_desc),
      .m_dec_error(dec_error),
      .m_dec_cause(dec_cause)
  );

  // KILL
  // Age is the distance from the oldest uncommitted tag. A committed store
  // waiting for its done report is older than all of them and never killed.
  wire [TAG_W-1:0] kill_age = s_kill_tag - oldest_reg;
  reg [IQ_DEPTH-1:0] killed;
  reg [TAG_W-1:0] entry_age;

  always @* begin
    for (e = 0; e < IQ_DEPTH; e = e + 1) begin
      entry_age = e[TAG_W-1:0] - oldest_reg;
      killed[e] = kill_take & busy_reg[e] & ~committed_reg[e]
          & ((entry_age > kill_age) | ((entry_age == kill_age) & ~s_kill_fault));
    end
  end

  // COMMIT
  // A kill and a commit of one tag is an issuer error, and the kill wins.
  wire commit_take = s_cmt_valid & rst_n & ~(kill_take & (s_kill_tag == s_cmt_tag));
  wire [IQ_DEPTH-1:0] commit_hit = commit_take ? (ONE << s_cmt_tag) : NONE;

  // OWN REPORTS
  wire [TAG_W-1:0] dec_tag = dec_desc[DESC_TAG_LSB+:DESC_TAG_W];
  wire dec_empty = (dec_desc[DESC_VSTART_LSB+:VL_W] >= dec_desc[DESC_EVL_LSB+:EVL_W]);
  wire dec_live = dec_valid & ~killed[dec_tag];
  wire own_report = dec_live & (dec_error | dec_empty);
  wire dec_enter = dec_live & ~dec_error & ~dec_empty;

  // DONE ARBITER
  // Own reports first, then the load pipe, then the store pipe. A pipe's
  // report of a tag killed in the same cycle is taken and dropped.
  assign s_load_done_ready  = rst_n & ~own_report;
  assign s_store_done_ready = rst_n & ~own_report & ~s_load_done_valid;
  wire load_report = s_load_done_valid & s_load_done_ready & ~killed[s_load_done_tag];
  wire store_report = s_store_done_valid & s_store_done_ready & ~killed[s_store_done_tag];

  reg m_done_valid_reg;
  reg [TAG_W-1:0] m_done_tag_reg;
  reg [STATUS_W-1:0] m_done_status_reg;
  reg [VL_W-1:0] m_done_index_reg;
  reg [CAUSE_W-1:0] m_done_cause_reg;
  reg [TAG_W-1:0] report_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_done_valid_reg <= 1'b0;
    end else begin
      m_done_valid_reg <= own_report | load_report | store_report;
    end
  end

  always @(posedge clk) begin
    if (own_report) begin
      m_done_tag_reg <= dec_tag;
      m_done_status_reg <= dec_error ? DONE_ERROR : DONE_COMPLETE;
      m_done_index_reg <= {VL_W{1'b0}};
      m_done_cause_reg <= dec_cause;
    end else if (s_load_done_valid) begin
      m_done_tag_reg <= s_load_done_tag;
      m_done_status_reg <= s_load_done_status;
      m_done_index_reg <= s_load_done_index;
      m_done_cause_reg <= s_load_done_cause;
    end else begin
      m_done_tag_reg <= s_store_done_tag;
      m_done_status_reg <= s_store_done_status;
      m_done_index_reg <= s_store_done_index;
      m_done_cause_reg <= s_store_done_cause;
    end
  end

  always @* begin
    if (own_report) begin
      report_tag = dec_tag;
    end else if (load_report) begin
      report_tag = s_load_done_tag;
    end else begin
      report_tag = s_store_done_tag;
    end
  end

  wire [IQ_DEPTH-1:0] report_hit = (own_report | load_report | store_report) ? (ONE << report_tag) : NONE;
  wire [IQ_DEPTH-1:0] issue_hit = issue_take ? (ONE << s_iss_tag) : NONE;
  wire [IQ_DEPTH-1:0] walk_hit = (s_walk_valid & rst_n) ? (ONE << s_walk_tag) : NONE;
  wire [IQ_DEPTH-1:0] enter_hit = dec_enter ? (ONE << dec_tag) : NONE;
  wire [IQ_DEPTH-1:0] busy_next = (busy_reg & ~killed & ~report_hit) | issue_hit;

  // RANGE PIPELINE
  // Stage 0 holds the operands taken from the decode output, stage 1 the
  // partial products of the range's two element indices, stage 2 their
  // halves, stage 3 the offsets and stage 4 the sums, which are compared
  // with every other entry's range.
  wire [CLASS_W-1:0] dec_class = dec_desc[DESC_CLASS_LSB+:CLASS_W];
  wire [1:0] dec_eew = dec_desc[DESC_EEW_LSB+:2];
  wire [NF_W-1:0] dec_nf = dec_desc[DESC_NF_LSB+:NF_W];
  wire [VL_W-1:0] dec_vstart = dec_desc[DESC_VSTART_LSB+:VL_W];
  wire [VL_W-1:0] dec_last = dec_desc[DESC_EVL_LSB+:EVL_W] - {{(VL_W - 1) {1'b0}}, 1'b1};
  wire [ADDR_W-1:0] dec_stride = dec_desc[DESC_STRIDE_LSB+:ADDR_W];
  wire dec_strided = (dec_class == CLASS_STRIDED);

  // Bytes of one element with all its fields, at most 64
  wire [6:0] extent = {3'b000, {1'b0, dec_nf} + 4'd1} << dec_eew;
  wire [ADDR_W-1:0] step = dec_strided ? dec_stride : {{(ADDR_W - 7) {1'b0}}, extent};
  wire negative = dec_strided & dec_stride[ADDR_W-1];
  wire [VL_W-1:0] low_index = negative ? dec_last : dec_vstart;
  wire [VL_W-1:0] high_index = negative ? dec_vstart : dec_last;

  reg stage0_valid_reg;
  reg [TAG_W-1:0] stage0_tag_reg;
  reg stage0_unknown_reg;
  reg [ADDR_W-1:0] stage0_base_reg;
  reg [5:0] stage0_extent_reg;  // extent minus one
  reg [ADDR_W-1:0] stage0_step_reg;
  reg [VL_W-1:0] stage0_low_index_reg;
  reg [VL_W-1:0] stage0_high_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage0_valid_reg <= 1'b0;
    end else begin
      stage0_valid_reg <= dec_enter;
    end
  end

  always @(posedge clk) begin
    stage0_tag_reg <= dec_tag;
    stage0_unknown_reg <= (dec_class == CLASS_INDEXED);
    stage0_base_reg <= dec_desc[DESC_BASE_LSB+:ADDR_W];
    stage0_extent_reg <= extent[5:0] - 6'd1;
    stage0_step_reg <= step;
    stage0_low_index_reg <= low_index;
    stage0_high_index_reg <= high_index;
  end

  reg stage1_valid_reg;
  reg [TAG_W-1:0] stage1_tag_reg;
  reg stage1_unknown_reg;
  reg [ADDR_W-1:0] stage1_base_reg;
  reg [5:0] stage1_extent_reg;  // extent minus one
  reg [PART_W-1:0] stage1_low_part_reg[0:2];
  reg signed [PART_W:0] stage1_low_top_reg;
  reg [PART_W-1:0] stage1_high_part_reg[0:2];
  reg signed [PART_W:0] stage1_high_top_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= stage0_valid_reg & ~killed[stage0_tag_reg];
    end
  end

  always @(posedge clk) begin
    stage1_tag_reg <= stage0_tag_reg;
    stage1_unknown_reg <= stage0_unknown_reg;
    stage1_base_reg <= stage0_base_reg;
    stage1_extent_reg <= stage0_extent_reg;
    for (k = 0; k < 3; k = k + 1) begin
      stage1_low_part_reg[k]  <= stage0_low_index_reg * stage0_step_reg[k*CHUNK_W+:CHUNK_W];
      stage1_high_part_reg[k] <= stage0_high_index_reg * stage0_step_reg[k*CHUNK_W+:CHUNK_W];
    end
    stage1_low_top_reg <= $signed(
        {1'b0, stage0_low_index_reg}
    ) * $signed(
        stage0_step_reg[3*CHUNK_W+:CHUNK_W]
    );
    stage1_high_top_reg <= $signed(
        {1'b0, stage0_high_index_reg}
    ) * $signed(
        stage0_step_reg[3*CHUNK_W+:CHUNK_W]
    );
  end

  reg stage2_valid_reg;
  reg [TAG_W-1:0] stage2_tag_reg;
  reg stage2_unknown_reg;
  reg [ADDR_W-1:0] stage2_base_reg;
  reg [LOW_W-1:0] stage2_low_lower_reg;
  reg signed [HIGH_W-1:0] stage2_low_upper_reg;
  reg [LOW_W-1:0] stage2_high_lower_reg;
  reg signed [HIGH_W-1:0] stage2_high_upper_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid_reg <= 1'b0;
    end else begin
      stage2_valid_reg <= stage1_valid_reg & ~killed[stage1_tag_reg];
    end
  end

  always @(posedge clk) begin
    stage2_tag_reg <= stage1_tag_reg;
    stage2_unknown_reg <= stage1_unknown_reg;
    stage2_base_reg <= stage1_base_reg;
    stage2_low_lower_reg <= {{(LOW_W - PART_W) {1'b0}}, stage1_low_part_reg[0]}
        + ({{(LOW_W - PART_W) {1'b0}}, stage1_low_part_reg[1]} << CHUNK_W);
    stage2_low_upper_reg <= $signed(
        {{(HIGH_W - PART_W) {1'b0}}, stage1_low_part_reg[2]}
    ) + ($signed(
        {{(HIGH_W - PART_W - 1) {stage1_low_top_reg[PART_W]}}, stage1_low_top_reg}
    ) <<< CHUNK_W);
    stage2_high_lower_reg <= {{(LOW_W - PART_W) {1'b0}}, stage1_high_part_reg[0]}
        + ({{(LOW_W - PART_W) {1'b0}}, stage1_high_part_reg[1]} << CHUNK_W)
        + {{(LOW_W - 6) {1'b0}}, stage1_extent_reg};
    stage2_high_upper_reg <= $signed(
        {{(HIGH_W - PART_W) {1'b0}}, stage1_high_part_reg[2]}
    ) + ($signed(
        {{(HIGH_W - PART_W - 1) {stage1_high_top_reg[PART_W]}}, stage1_high_top_reg}
    ) <<< CHUNK_W);
  end

  reg stage3_valid_reg;
  reg [TAG_W-1:0] stage3_tag_reg;
  reg stage3_unknown_reg;
  reg [ADDR_W-1:0] stage3_base_reg;
  reg signed [PROD_W-1:0] stage3_low_reg;
  reg signed [PROD_W-1:0] stage3_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage3_valid_reg <= 1'b0;
    end else begin
      stage3_valid_reg <= stage2_valid_reg & ~killed[stage2_tag_reg];
    end
  end

  always @(posedge clk) begin
    stage3_tag_reg <= stage2_tag_reg;
    stage3_unknown_reg <= stage2_unknown_reg;
    stage3_base_reg <= stage2_base_reg;
    stage3_low_reg <= $signed(
        {{(PROD_W - LOW_W) {1'b0}}, stage2_low_lower_reg}
    ) + ($signed(
        {{(PROD_W - HIGH_W) {stage2_low_upper_reg[HIGH_W-1]}}, stage2_low_upper_reg}
    ) <<< (2 * CHUNK_W));
    stage3_high_reg <= $signed(
        {{(PROD_W - LOW_W) {1'b0}}, stage2_high_lower_reg}
    ) + ($signed(
        {{(PROD_W - HIGH_W) {stage2_high_upper_reg[HIGH_W-1]}}, stage2_high_upper_reg}
    ) <<< (2 * CHUNK_W));
  end

  // A range that leaves the address space counts as unknown. The sum stays
  // a 64-bit add, and the offset's upper bits and the carry, checked in the
  // next stage, decide the wrap.
  // The 64-bit base add is split into carry-select halves to fit the cycle
  wire [HALF_W:0] low_bottom = {1'b0, stage3_base_reg[HALF_W-1:0]} + {1'b0, stage3_low_reg[HALF_W-1:0]};
  wire [HALF_W:0] low_top0 = {1'b0, stage3_base_reg[ADDR_W-1:HALF_W]} + {1'b0, stage3_low_reg[ADDR_W-1:HALF_W]};
  wire [HALF_W:0] low_top1 = {1'b0, stage3_base_reg[ADDR_W-1:HALF_W]} + {1'b0, stage3_low_reg[ADDR_W-1:HALF_W]} + 1'b1;
  wire [HALF_W:0] high_bottom = {1'b0, stage3_base_reg[HALF_W-1:0]} + {1'b0, stage3_high_reg[HALF_W-1:0]};
  wire [HALF_W:0] high_top0 = {1'b0, stage3_base_reg[ADDR_W-1:HALF_W]} + {1'b0, stage3_high_reg[ADDR_W-1:HALF_W]};
  wire [HALF_W:0] high_top1 = {1'b0, stage3_base_reg[ADDR_W-1:HALF_W]} + {1'b0, stage3_high_reg[ADDR_W-1:HALF_W]} + 1'b1;
  wire [ADDR_W:0] low_sum = {low_bottom[HALF_W] ? low_top1 : low_top0, low_bottom[HALF_W-1:0]};
  wire [ADDR_W:0] high_sum = {high_bottom[HALF_W] ? high_top1 : high_top0, high_bottom[HALF_W-1:0]};

  reg stage4_valid_reg;
  reg [TAG_W-1:0] stage4_tag_reg;
  reg stage4_unknown_reg;
  reg [ADDR_W:0] stage4_low_sum_reg;
  reg [ADDR_W:0] stage4_high_sum_reg;
  reg [OVER_W-1:0] stage4_low_over_reg;
  reg [OVER_W-1:0] stage4_high_over_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage4_valid_reg <= 1'b0;
    end else begin
      stage4_valid_reg <= stage3_valid_reg & ~killed[stage3_tag_reg];
    end
  end

  always @(posedge clk) begin
    stage4_tag_reg <= stage3_tag_reg;
    stage4_unknown_reg <= stage3_unknown_reg;
    stage4_low_sum_reg <= low_sum;
    stage4_high_sum_reg <= high_sum;
    stage4_low_over_reg <= stage3_low_reg[PROD_W-1:ADDR_W];
    stage4_high_over_reg <= stage3_high_reg[PROD_W-1:ADDR_W];
  end

  wire [ADDR_W-1:0] stage4_lo = stage4_low_sum_reg[ADDR_W-1:0];
  wire [ADDR_W-1:0] stage4_hi = stage4_high_sum_reg[ADDR_W-1:0];
  wire low_fits = ((stage4_low_over_reg == {OVER_W{1'b0}}) & ~stage4_low_sum_reg[ADDR_W])
      | ((stage4_low_over_reg == {OVER_W{1'b1}}) & stage4_low_sum_reg[ADDR_W]);
  wire high_fits = ((stage4_high_over_reg == {OVER_W{1'b0}}) & ~stage4_high_sum_reg[ADDR_W])
      | ((stage4_high_over_reg == {OVER_W{1'b1}}) & stage4_high_sum_reg[ADDR_W]);
  wire stage4_known = ~stage4_unknown_reg & low_fits & high_fits;

  wire range_write = stage4_valid_reg & ~killed[stage4_tag_reg];
  wire [IQ_DEPTH-1:0] range_hit = range_write ? (ONE << stage4_tag_reg) : NONE;
  reg [IQ_DEPTH-1:0] range_meets;

  always @* begin
    for (e = 0; e < IQ_DEPTH; e = e + 1) begin
      range_meets[e] = (stage4_lo <= hi_reg[e]) & (lo_reg[e] <= stage4_hi);
    end
  end

  // DISPATCH
  // Each pipe takes the oldest descriptor of its kind. A load waits at the
  // head while an older store that has not queued every access has a range
  // that is unknown or meets the load's.
  reg  [IQ_DEPTH-1:0] load_first;
  reg  [IQ_DEPTH-1:0] store_first;
  reg  [IQ_DEPTH-1:0] load_blocked;
  wire [IQ_DEPTH-1:0] load_candidate = busy_reg & decoded_reg & ~store_reg & ~dispatched_reg;
  wire [IQ_DEPTH-1:0] store_candidate = busy_reg & decoded_reg & store_reg & ~dispatched_reg;
  wire [IQ_DEPTH-1:0] holding_store = busy_reg & store_reg & ~walked_reg;

  always @* begin
    for (e = 0; e < IQ_DEPTH; e = e + 1) begin
      load_first[e]   = load_candidate[e];
      store_first[e]  = store_candidate[e];
      load_blocked[e] = 1'b0;
      for (k = 0; k < IQ_DEPTH; k = k + 1) begin
        if (older_reg[k][e]) begin
          load_first[e] = load_first[e] & ~load_candidate[k];
          store_first[e] = store_first[e] & ~store_candidate[k];
          load_blocked[e] = load_blocked[e]
              | (holding_store[k] & ~(known_reg[k] & known_reg[e] & ~overlap_reg[k][e]));
        end
      end
    end
  end

  reg m_load_valid_reg;
  reg [DESC_W-1:0] m_load_desc_reg;
  reg [TAG_W-1:0] m_load_tag_reg;
  reg m_store_valid_reg;
  reg [DESC_W-1:0] m_store_desc_reg;
  reg [TAG_W-1:0] m_store_tag_reg;
  reg [ADDR_W-1:0] m_store_lo_reg;
  reg [ADDR_W-1:0] m_store_hi_reg;
  reg m_store_known_reg;

  // Nothing is dispatched or taken in a kill cycle, so a pipe never takes
  // a descriptor that the kill drops.
  assign m_load_valid  = m_load_valid_reg & rst_n & ~s_kill_valid;
  assign m_store_valid = m_store_valid_reg & rst_n & ~s_kill_valid;
  wire load_go = ~kill_take & |(load_first & ~load_blocked) & (~m_load_valid_reg | m_load_ready);
  wire store_go = ~kill_take & |(store_first & ranged_reg) & (~m_store_valid_reg | m_store_ready);
  wire [IQ_DEPTH-1:0] load_hit = load_go ? load_first : NONE;
  wire [IQ_DEPTH-1:0] store_hit = store_go ? store_first : NONE;

  reg [DESC_W-1:0] load_pick;
  reg [DESC_W-1:0] store_pick;
  reg [ADDR_W-1:0] store_lo_pick;
  reg [ADDR_W-1:0] store_hi_pick;

  always @* begin
    load_pick = {DESC_W{1'b0}};
    store_pick = {DESC_W{1'b0}};
    store_lo_pick = {ADDR_W{1'b0}};
    store_hi_pick = {ADDR_W{1'b0}};
    for (e = 0; e < IQ_DEPTH; e = e + 1) begin
      load_pick = load_pick | (desc_reg[e] & {DESC_W{load_first[e]}});
      store_pick = store_pick | (desc_reg[e] & {DESC_W{store_first[e]}});
      store_lo_pick = store_lo_pick | (lo_reg[e] & {ADDR_W{store_first[e]}});
      store_hi_pick = store_hi_pick | (hi_reg[e] & {ADDR_W{store_first[e]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_load_valid_reg <= 1'b0;
    end else if (load_go) begin
      m_load_valid_reg <= 1'b1;
    end else if (killed[m_load_tag_reg] | (m_load_valid & m_load_ready)) begin
      m_load_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_store_valid_reg <= 1'b0;
    end else if (store_go) begin
      m_store_valid_reg <= 1'b1;
    end else if (killed[m_store_tag_reg] | (m_store_valid & m_store_ready)) begin
      m_store_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_go) begin
      m_load_desc_reg <= load_pick;
      m_load_tag_reg  <= load_pick[DESC_TAG_LSB+:DESC_TAG_W];
    end
    if (store_go) begin
      m_store_desc_reg <= store_pick;
      m_store_tag_reg <= store_pick[DESC_TAG_LSB+:DESC_TAG_W];
      m_store_lo_reg <= store_lo_pick;
      m_store_hi_reg <= store_hi_pick;
      m_store_known_reg <= |(store_first & known_reg);
    end
  end

  assign m_load_desc = m_load_desc_reg;
  assign m_store_desc = m_store_desc_reg;
  assign m_store_lo = m_store_lo_reg;
  assign m_store_hi = m_store_hi_reg;
  assign m_store_known = m_store_known_reg;

  // ENTRY UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= NONE;
      decoded_reg <= NONE;
      dispatched_reg <= NONE;
      committed_reg <= NONE;
      walked_reg <= NONE;
      ranged_reg <= NONE;
      known_reg <= NONE;
    end else begin
      busy_reg <= busy_next;
      decoded_reg <= (decoded_reg | enter_hit) & busy_next & ~issue_hit;
      dispatched_reg <= (dispatched_reg | load_hit | store_hit) & busy_next & ~issue_hit;
      committed_reg <= (committed_reg | (commit_hit & busy_reg)) & busy_next & ~issue_hit;
      walked_reg <= (walked_reg | walk_hit) & busy_next & ~issue_hit;
      ranged_reg <= (ranged_reg | range_hit) & busy_next & ~issue_hit;
      known_reg <= (known_reg | (range_hit & {IQ_DEPTH{stage4_known}})) & busy_next & ~issue_hit;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < IQ_DEPTH; e = e + 1) begin
      if (issue_hit[e]) begin
        store_reg[e] <= s_iss_store;
      end
      if (enter_hit[e]) begin
        desc_reg[e] <= dec_desc;
      end
      if (range_hit[e]) begin
        lo_reg[e] <= stage4_lo;
        hi_reg[e] <= stage4_hi;
      end
    end
  end

  // An entry issued now is younger than every entry held
  always @(posedge clk) begin
    for (e = 0; e < IQ_DEPTH; e = e + 1) begin
      for (k = 0; k < IQ_DEPTH; k = k + 1) begin
        if (issue_hit[k]) begin
          older_reg[e][k] <= busy_reg[e] & (e != k);
        end else if (issue_hit[e]) begin
          older_reg[e][k] <= 1'b0;
        end
        if (range_hit[k]) begin
          overlap_reg[e][k] <= range_meets[e];
        end else if (range_hit[e]) begin
          overlap_reg[e][k] <= range_meets[k];
        end
      end
    end
  end

  // STATUS
  // A committed store shows as pending until the cycle of its done report,
  // so the flag is taken from the entries before the report frees them.
  always @(posedge clk) begin
    if (!rst_n) begin
      oldest_reg <= {TAG_W{1'b0}};
      free_reg <= 1'b1;
      m_store_pending_reg <= 1'b0;
      m_busy_reg <= 1'b0;
    end else begin
      if (commit_take) begin
        oldest_reg <= oldest_reg + {{(TAG_W - 1) {1'b0}}, 1'b1};
      end
      free_reg <= ~&busy_next;
      m_store_pending_reg <= |(busy_reg & store_reg & (committed_reg | commit_hit));
      m_busy_reg <= |busy_next;
    end
  end

  assign m_done_valid = m_done_valid_reg & rst_n;
  assign m_done_tag = m_done_tag_reg;
  assign m_done_status = m_done_status_reg;
  assign m_done_index = m_done_index_reg;
  assign m_done_cause = m_done_cause_reg;
  assign m_store_pending = m_store_pending_reg & rst_n;
  assign m_busy = m_busy_reg & rst_n;

endmodule
