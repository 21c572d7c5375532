// Bank write queues, load transfer buffer and bypass overlay of one lane.
module dvr_wrbuf #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    // Common parameter list, not used by this unit
    /* verilator lint_off UNUSEDPARAM */
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
) (
    clk,
    rst_n,
    wr_req,
    wr_tag,
    wr_bank,
    wr_row,
    wr_age,
    wr_be,
    wr_data,
    wr_accept,
    ld_push,
    ld_tag,
    ld_group,
    ld_last,
    ld_bank,
    ld_row,
    ld_be,
    ld_data,
    tb_free,
    tb_cand_valid,
    tb_cand_tag,
    tb_cand_group,
    tb_cand_last,
    head_tag,
    tb_cand_ok,
    tb_cand_age,
    tb_accept,
    tag_busy,
    bank_wr_en,
    bank_wr_row,
    bank_wr_data,
    bank_wr_be,
    byp_row,
    byp_data,
    byp_be
);
  // The shared header defines codes this unit has no use for
  /* verilator lint_off UNUSEDPARAM */
  `include "dvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_BITS = 8 * LANE_BYTES;
  localparam integer WQ_PTR_W = $clog2(WQ_DEPTH);
  localparam integer WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer NQ = BANKS * WQ_DEPTH;  // queue entries of all banks
  localparam integer WQ_IDX_W = BANK_W + WQ_PTR_W;
  localparam integer TB_CNT_W = $clog2(TB_DEPTH + 1);
  localparam integer NREQ = NW + 1;  // write ports, then the buffer
  localparam integer TB_REQ = NW;  // requester index of the buffer
  localparam [WQ_CNT_W-1:0] WQ_FULL = WQ_DEPTH[WQ_CNT_W-1:0];
  localparam [TB_CNT_W-1:0] TB_EMPTY = TB_DEPTH[TB_CNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // WRITE PORTS
  input wire [NW-1:0] wr_req;
  input wire [NW*TAG_W-1:0] wr_tag;
  input wire [NW*BANK_W-1:0] wr_bank;
  input wire [NW*ROW_W-1:0] wr_row;
  input wire [NW*TAG_W-1:0] wr_age;
  input wire [NW*LANE_BYTES-1:0] wr_be;
  input wire [NW*WORD_BITS-1:0] wr_data;
  output wire [NW-1:0] wr_accept;

  // LOAD RETURNS
  input wire ld_push;
  input wire [TAG_W-1:0] ld_tag;
  input wire [GRP_W-1:0] ld_group;
  input wire ld_last;
  input wire [BANK_W-1:0] ld_bank;
  input wire [ROW_W-1:0] ld_row;
  input wire [LANE_BYTES-1:0] ld_be;
  input wire [WORD_BITS-1:0] ld_data;

  // TRANSFER BUFFER CANDIDATE
  output wire [TB_CNT_W-1:0] tb_free;
  output reg tb_cand_valid;
  output reg [TAG_W-1:0] tb_cand_tag;
  output reg [GRP_W-1:0] tb_cand_group;
  output reg tb_cand_last;
  input wire [TAG_W-1:0] head_tag;
  input wire tb_cand_ok;
  input wire [TAG_W-1:0] tb_cand_age;
  output wire tb_accept;
  output reg [NSLOT-1:0] tag_busy;

  // BANK WRITE AND BYPASS
  output reg [BANKS-1:0] bank_wr_en;
  output reg [BANKS*ROW_W-1:0] bank_wr_row;
  output reg [BANKS*WORD_BITS-1:0] bank_wr_data;
  output reg [BANKS*LANE_BYTES-1:0] bank_wr_be;
  input wire [BANKS*ROW_W-1:0] byp_row;
  output reg [BANKS*WORD_BITS-1:0] byp_data;
  output reg [BANKS*LANE_BYTES-1:0] byp_be;

  // BANK QUEUE STATE
  reg [NQ-1:0] wq_valid_reg;
  reg [NQ-1:0] wq_valid_next;
  reg [BANKS*WQ_PTR_W-1:0] wq_rd_ptr_reg;
  reg [BANKS*WQ_PTR_W-1:0] wq_rd_ptr_next;
  reg [BANKS*WQ_PTR_W-1:0] wq_wr_ptr_reg;
  reg [BANKS*WQ_PTR_W-1:0] wq_wr_ptr_next;
  reg [BANKS*WQ_CNT_W-1:0] wq_count_reg;
  reg [BANKS*WQ_CNT_W-1:0] wq_count_next;
  reg [NQ*TAG_W-1:0] wq_tag_reg;
  reg [ROW_W-1:0] wq_row_reg[0:NQ-1];
  reg [WORD_BITS-1:0] wq_data_reg[0:NQ-1];
  reg [LANE_BYTES-1:0] wq_be_reg[0:NQ-1];

  // TRANSFER BUFFER STATE
  reg [TB_DEPTH-1:0] tb_valid_reg;
  reg [TB_DEPTH-1:0] tb_valid_next;
  reg [TB_DEPTH*TB_DEPTH-1:0] tb_before_reg;  // bit i*TB_DEPTH+j: i arrived before j
  reg [TB_DEPTH*TB_DEPTH-1:0] tb_before_next;
  reg [TB_CNT_W-1:0] tb_free_reg;
  reg [TB_CNT_W-1:0] tb_free_next;
  reg [TB_DEPTH*TAG_W-1:0] tb_tag_reg;
  reg [TB_DEPTH*GRP_W-1:0] tb_group_reg;
  reg [TB_DEPTH-1:0] tb_last_reg;
  reg [TB_DEPTH*BANK_W-1:0] tb_bank_reg;
  reg [ROW_W-1:0] tb_row_reg[0:TB_DEPTH-1];
  reg [LANE_BYTES-1:0] tb_be_reg[0:TB_DEPTH-1];
  reg [WORD_BITS-1:0] tb_data_reg[0:TB_DEPTH-1];

  // TRANSFER BUFFER CANDIDATE
  reg [TB_DEPTH*TAG_W-1:0] tb_rank;
  reg [TB_DEPTH-1:0] tb_cand_sel;
  reg [BANK_W-1:0] tb_cand_bank;
  reg [ROW_W-1:0] tb_cand_row;
  reg [LANE_BYTES-1:0] tb_cand_be;
  reg [WORD_BITS-1:0] tb_cand_data;

  always @* begin : c_cand
    integer i;
    integer j;
    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      tb_rank[i*TAG_W+:TAG_W] = tb_tag_reg[i*TAG_W+:TAG_W] - head_tag;
    end

    // Oldest tag first, then earliest arrival
    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      tb_cand_sel[i] = tb_valid_reg[i];
      for (j = 0; j < TB_DEPTH; j = j + 1) begin
        if (j != i && tb_valid_reg[j]) begin
          if (tb_rank[j*TAG_W+:TAG_W] < tb_rank[i*TAG_W+:TAG_W]) begin
            tb_cand_sel[i] = 1'b0;
          end
          if (tb_tag_reg[j*TAG_W+:TAG_W] == tb_tag_reg[i*TAG_W+:TAG_W] &&
              tb_before_reg[j*TB_DEPTH+i]) begin
            tb_cand_sel[i] = 1'b0;
          end
        end
      end
    end

    tb_cand_valid = |tb_valid_reg;
    tb_cand_tag = {TAG_W{1'b0}};
    tb_cand_group = {GRP_W{1'b0}};
    tb_cand_last = 1'b0;
    tb_cand_bank = {BANK_W{1'b0}};
    tb_cand_row = {ROW_W{1'b0}};
    tb_cand_be = {LANE_BYTES{1'b0}};
    tb_cand_data = {WORD_BITS{1'b0}};
    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      tb_cand_tag = tb_cand_tag | ({TAG_W{tb_cand_sel[i]}} & tb_tag_reg[i*TAG_W+:TAG_W]);
      tb_cand_group = tb_cand_group | ({GRP_W{tb_cand_sel[i]}} & tb_group_reg[i*GRP_W+:GRP_W]);
      tb_cand_last = tb_cand_last | (tb_cand_sel[i] & tb_last_reg[i]);
      tb_cand_bank = tb_cand_bank | ({BANK_W{tb_cand_sel[i]}} & tb_bank_reg[i*BANK_W+:BANK_W]);
      tb_cand_row = tb_cand_row | ({ROW_W{tb_cand_sel[i]}} & tb_row_reg[i]);
      tb_cand_be = tb_cand_be | ({LANE_BYTES{tb_cand_sel[i]}} & tb_be_reg[i]);
      tb_cand_data = tb_cand_data | ({WORD_BITS{tb_cand_sel[i]}} & tb_data_reg[i]);
    end
  end

  // REQUESTERS
  reg [NREQ-1:0] req_valid;
  reg [NREQ*BANK_W-1:0] req_bank;
  reg [NREQ*TAG_W-1:0] req_age;
  reg [NREQ*TAG_W-1:0] req_tag;
  reg [NREQ*ROW_W-1:0] req_row;
  reg [NREQ*LANE_BYTES-1:0] req_be;
  reg [NREQ*WORD_BITS-1:0] req_data;

  always @* begin : c_req
    req_valid = {tb_cand_valid & tb_cand_ok, wr_req};
    req_bank = {tb_cand_bank, wr_bank};
    req_age = {tb_cand_age, wr_age};
    req_tag = {tb_cand_tag, wr_tag};
    req_row = {tb_cand_row, wr_row};
    req_be = {tb_cand_be, wr_be};
    req_data = {tb_cand_data, wr_data};
  end

  // BANK PICK
  // A requester wins its bank unless another one in the same bank has a
  // lower age rank, or the same rank and a lower index. The buffer has the
  // highest index, so it loses every tie.
  reg [ NREQ-1:0] req_pick;
  reg [BANKS-1:0] wq_room;
  reg [ NREQ-1:0] req_accept;

  always @* begin : c_pick
    integer b;
    integer q;
    integer r;
    for (r = 0; r < NREQ; r = r + 1) begin
      req_pick[r] = req_valid[r];
      for (q = 0; q < NREQ; q = q + 1) begin
        if (q != r && req_valid[q] && req_bank[q*BANK_W+:BANK_W] == req_bank[r*BANK_W+:BANK_W]) begin
          if (req_age[q*TAG_W+:TAG_W] < req_age[r*TAG_W+:TAG_W]) begin
            req_pick[r] = 1'b0;
          end
          if (req_age[q*TAG_W+:TAG_W] == req_age[r*TAG_W+:TAG_W] && q < r) begin
            req_pick[r] = 1'b0;
          end
        end
      end
    end

    for (b = 0; b < BANKS; b = b + 1) begin
      wq_room[b] = wq_count_reg[b*WQ_CNT_W+:WQ_CNT_W] < WQ_FULL;
    end

    for (r = 0; r < NREQ; r = r + 1) begin
      req_accept[r] = rst_n & req_pick[r] & wq_room[req_bank[r*BANK_W+:BANK_W]];
    end
  end

  assign wr_accept = req_accept[NW-1:0];
  assign tb_accept = req_accept[TB_REQ];

  // QUEUE PUSH
  reg [BANKS-1:0] wq_push;
  reg [BANKS*TAG_W-1:0] wq_push_tag;
  reg [BANKS*ROW_W-1:0] wq_push_row;
  reg [BANKS*LANE_BYTES-1:0] wq_push_be;
  reg [BANKS*WORD_BITS-1:0] wq_push_data;
  always @* begin : c_push
    integer b;
    integer r;
    reg push_hit;
    wq_push = {BANKS{1'b0}};
    wq_push_tag = {BANKS * TAG_W{1'b0}};
    wq_push_row = {BANKS * ROW_W{1'b0}};
    wq_push_be = {BANKS * LANE_BYTES{1'b0}};
    wq_push_data = {BANKS * WORD_BITS{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (r = 0; r < NREQ; r = r + 1) begin
        push_hit = req_accept[r] && req_bank[r*BANK_W+:BANK_W] == b[BANK_W-1:0];
        wq_push[b] = wq_push[b] | push_hit;
        wq_push_tag[b*TAG_W+:TAG_W] = wq_push_tag[b*TAG_W+:TAG_W] |
            ({TAG_W{push_hit}} & req_tag[r*TAG_W+:TAG_W]);
        wq_push_row[b*ROW_W+:ROW_W] = wq_push_row[b*ROW_W+:ROW_W] |
            ({ROW_W{push_hit}} & req_row[r*ROW_W+:ROW_W]);
        wq_push_be[b*LANE_BYTES+:LANE_BYTES] = wq_push_be[b*LANE_BYTES+:LANE_BYTES] |
            ({LANE_BYTES{push_hit}} & req_be[r*LANE_BYTES+:LANE_BYTES]);
        wq_push_data[b*WORD_BITS+:WORD_BITS] = wq_push_data[b*WORD_BITS+:WORD_BITS] |
            ({WORD_BITS{push_hit}} & req_data[r*WORD_BITS+:WORD_BITS]);
      end
    end
  end

  // QUEUE HEAD
  // The head leaves in every cycle its queue is not empty and writes the
  // bank when its valid bit is set.
  reg [BANKS*WQ_IDX_W-1:0] wq_head;
  reg [BANKS*WQ_IDX_W-1:0] wq_tail;
  wire [BANKS-1:0] wq_pop;

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_queue
      localparam [BANK_W-1:0] BANK = gb;

      assign wq_pop[gb] = |wq_count_reg[gb*WQ_CNT_W+:WQ_CNT_W];

      always @* begin
        wq_head[gb*WQ_IDX_W+:WQ_IDX_W] = {BANK, wq_rd_ptr_reg[gb*WQ_PTR_W+:WQ_PTR_W]};
        wq_tail[gb*WQ_IDX_W+:WQ_IDX_W] = {BANK, wq_wr_ptr_reg[gb*WQ_PTR_W+:WQ_PTR_W]};
        bank_wr_en[gb] = rst_n & wq_pop[gb] & wq_valid_reg[wq_head[gb*WQ_IDX_W+:WQ_IDX_W]];
        bank_wr_row[gb*ROW_W+:ROW_W] = wq_row_reg[wq_head[gb*WQ_IDX_W+:WQ_IDX_W]];
        bank_wr_data[gb*WORD_BITS+:WORD_BITS] = wq_data_reg[wq_head[gb*WQ_IDX_W+:WQ_IDX_W]];
        bank_wr_be[gb*LANE_BYTES+:LANE_BYTES] = wq_be_reg[wq_head[gb*WQ_IDX_W+:WQ_IDX_W]];
      end
    end
  endgenerate

  // QUEUE NEXT STATE
  always @* begin : c_queue
    integer b;
    wq_valid_next  = wq_valid_reg;
    wq_rd_ptr_next = wq_rd_ptr_reg;
    wq_wr_ptr_next = wq_wr_ptr_reg;
    for (b = 0; b < BANKS; b = b + 1) begin
      if (wq_pop[b]) begin
        wq_valid_next[wq_head[b*WQ_IDX_W+:WQ_IDX_W]] = 1'b0;
        wq_rd_ptr_next[b*WQ_PTR_W+:WQ_PTR_W] = wq_rd_ptr_reg[b*WQ_PTR_W+:WQ_PTR_W] + 1'b1;
      end
      if (wq_push[b]) begin
        wq_valid_next[wq_tail[b*WQ_IDX_W+:WQ_IDX_W]] = 1'b1;
        wq_wr_ptr_next[b*WQ_PTR_W+:WQ_PTR_W] = wq_wr_ptr_reg[b*WQ_PTR_W+:WQ_PTR_W] + 1'b1;
      end
      wq_count_next[b*WQ_CNT_W+:WQ_CNT_W] = wq_count_reg[b*WQ_CNT_W+:WQ_CNT_W] +
          {{(WQ_CNT_W - 1) {1'b0}}, wq_push[b]} - {{(WQ_CNT_W - 1) {1'b0}}, wq_pop[b]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_valid_reg  <= {NQ{1'b0}};
      wq_rd_ptr_reg <= {BANKS * WQ_PTR_W{1'b0}};
      wq_wr_ptr_reg <= {BANKS * WQ_PTR_W{1'b0}};
      wq_count_reg  <= {BANKS * WQ_CNT_W{1'b0}};
    end else begin
      wq_valid_reg  <= wq_valid_next;
      wq_rd_ptr_reg <= wq_rd_ptr_next;
      wq_wr_ptr_reg <= wq_wr_ptr_next;
      wq_count_reg  <= wq_count_next;
    end
  end

  // Queue payload, not reset
  always @(posedge clk) begin : s_queue_payload
    integer b;
    for (b = 0; b < BANKS; b = b + 1) begin
      if (wq_push[b]) begin
        wq_tag_reg[wq_tail[b*WQ_IDX_W+:WQ_IDX_W]*TAG_W+:TAG_W] <= wq_push_tag[b*TAG_W+:TAG_W];
        wq_row_reg[wq_tail[b*WQ_IDX_W+:WQ_IDX_W]] <= wq_push_row[b*ROW_W+:ROW_W];
        wq_be_reg[wq_tail[b*WQ_IDX_W+:WQ_IDX_W]] <= wq_push_be[b*LANE_BYTES+:LANE_BYTES];
        wq_data_reg[wq_tail[b*WQ_IDX_W+:WQ_IDX_W]] <= wq_push_data[b*WORD_BITS+:WORD_BITS];
      end
    end
  end

  // BYPASS OVERLAY
  // Walk each queue from its head so that a younger entry overrides the
  // bytes of an older one to the same row.
  always @* begin : c_bypass
    integer b;
    integer k;
    integer y;
    reg [WQ_PTR_W-1:0] byp_slot;
    reg [WQ_IDX_W-1:0] e;
    byp_data = {BANKS * WORD_BITS{1'b0}};
    byp_be   = {BANKS * LANE_BYTES{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (k = 0; k < WQ_DEPTH; k = k + 1) begin
        byp_slot = wq_rd_ptr_reg[b*WQ_PTR_W+:WQ_PTR_W] + k[WQ_PTR_W-1:0];
        e = {wq_head[b*WQ_IDX_W+WQ_PTR_W+:BANK_W], byp_slot};
        if (wq_valid_reg[e] && wq_row_reg[e] == byp_row[b*ROW_W+:ROW_W]) begin
          for (y = 0; y < LANE_BYTES; y = y + 1) begin
            if (wq_be_reg[e][y]) begin
              byp_data[b*WORD_BITS+y*8+:8] = wq_data_reg[e][y*8+:8];
              byp_be[b*LANE_BYTES+y] = 1'b1;
            end
          end
        end
      end
    end
  end

  // TRANSFER BUFFER PUSH
  // Returns take the lowest free entry. The chain pushes only when tb_free
  // is not zero, so a push into a full buffer is dropped.
  wire [TB_DEPTH-1:0] tb_free_sel = ~tb_valid_reg & (tb_valid_reg + 1'b1);
  wire [TB_DEPTH-1:0] tb_push_sel = tb_free_sel & {TB_DEPTH{ld_push}};
  wire tb_push = |tb_push_sel;
  wire [TB_DEPTH-1:0] tb_leave_sel = tb_cand_sel & {TB_DEPTH{tb_accept}};

  always @* begin : c_buffer
    integer i;
    integer j;
    tb_valid_next  = (tb_valid_reg & ~tb_leave_sel) | tb_push_sel;

    // A new entry is younger than every other
    tb_before_next = tb_before_reg;
    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      if (tb_push_sel[i]) begin
        for (j = 0; j < TB_DEPTH; j = j + 1) begin
          tb_before_next[i*TB_DEPTH+j] = 1'b0;
          tb_before_next[j*TB_DEPTH+i] = j != i;
        end
      end
    end

    tb_free_next = tb_free_reg - {{(TB_CNT_W - 1) {1'b0}}, tb_push} +
        {{(TB_CNT_W - 1) {1'b0}}, tb_accept};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_valid_reg  <= {TB_DEPTH{1'b0}};
      tb_before_reg <= {TB_DEPTH * TB_DEPTH{1'b0}};
      tb_free_reg   <= TB_EMPTY;
    end else begin
      tb_valid_reg  <= tb_valid_next;
      tb_before_reg <= tb_before_next;
      tb_free_reg   <= tb_free_next;
    end
  end

  // Buffer payload, not reset
  always @(posedge clk) begin : s_buffer_payload
    integer i;
    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      if (tb_push_sel[i]) begin
        tb_tag_reg[i*TAG_W+:TAG_W] <= ld_tag;
        tb_group_reg[i*GRP_W+:GRP_W] <= ld_group;
        tb_last_reg[i] <= ld_last;
        tb_bank_reg[i*BANK_W+:BANK_W] <= ld_bank;
        tb_row_reg[i] <= ld_row;
        tb_be_reg[i] <= ld_be;
        tb_data_reg[i] <= ld_data;
      end
    end
  end

  assign tb_free = rst_n ? tb_free_reg : {TB_CNT_W{1'b0}};

  // TAGS HELD
  always @* begin : c_busy
    integer e;
    integer i;
    integer t;
    tag_busy = {NSLOT{1'b0}};
    for (t = 0; t < NSLOT; t = t + 1) begin
      for (e = 0; e < NQ; e = e + 1) begin
        if (wq_valid_reg[e] && wq_tag_reg[e*TAG_W+:TAG_W] == t[TAG_W-1:0]) begin
          tag_busy[t] = 1'b1;
        end
      end
      for (i = 0; i < TB_DEPTH; i = i + 1) begin
        if (tb_valid_reg[i] && tb_tag_reg[i*TAG_W+:TAG_W] == t[TAG_W-1:0]) begin
          tag_busy[t] = 1'b1;
        end
      end
    end
  end

endmodule
