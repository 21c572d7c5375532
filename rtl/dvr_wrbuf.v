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
    wq_count,
    ld_push,
    ld_tag,
    ld_group,
    ld_last,
    ld_bank,
    ld_row,
    ld_be,
    ld_data,
    tb_free,
    tb_valid,
    tb_alloc,
    tb_tag,
    tb_group,
    tb_last,
    head_tag,
    tb_clear,
    tb_leave,
    tag_busy,
    bank_wr_en,
    bank_wr_row,
    bank_wr_data,
    bank_wr_be,
    byp_row,
    byp_data,
    byp_be,
    wr_save,
    wr_group,
    ld_save,
    cmt_valid,
    cmt_tag,
    kill_arriving,
    kill_valid,
    kill_tag,
    kill_fault,
    kill_set,
    kill_group,
    kill_be,
    kill_mask,
    save_req,
    save_tag,
    save_row,
    save_group,
    save_age,
    save_grant,
    restore_valid,
    restore_row,
    restore_data,
    restore_be,
    restore_ready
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
  output reg [NW-1:0] wr_accept;
  output wire [BANKS*WQ_CNT_W-1:0] wq_count;  // queue fill, from flops

  // LOAD RETURNS
  input wire ld_push;
  input wire [TAG_W-1:0] ld_tag;
  input wire [GRP_W-1:0] ld_group;
  input wire ld_last;
  input wire [BANK_W-1:0] ld_bank;
  input wire [ROW_W-1:0] ld_row;
  input wire [LANE_BYTES-1:0] ld_be;
  input wire [WORD_BITS-1:0] ld_data;

  // TRANSFER BUFFER ENTRIES
  output wire [TB_CNT_W-1:0] tb_free;
  output wire [TB_DEPTH-1:0] tb_valid;
  output wire [TB_DEPTH-1:0] tb_alloc;
  output wire [TB_DEPTH*TAG_W-1:0] tb_tag;
  output wire [TB_DEPTH*GRP_W-1:0] tb_group;
  output wire [TB_DEPTH-1:0] tb_last;
  input wire [TAG_W-1:0] head_tag;
  input wire [TB_DEPTH-1:0] tb_clear;
  output reg [TB_DEPTH-1:0] tb_leave;
  output reg [NSLOT-1:0] tag_busy;

  // BANK WRITE AND BYPASS
  output reg [BANKS-1:0] bank_wr_en;
  output reg [BANKS*ROW_W-1:0] bank_wr_row;
  output reg [BANKS*WORD_BITS-1:0] bank_wr_data;
  output reg [BANKS*LANE_BYTES-1:0] bank_wr_be;
  input wire [BANKS*ROW_W-1:0] byp_row;
  output reg [BANKS*WORD_BITS-1:0] byp_data;
  output reg [BANKS*LANE_BYTES-1:0] byp_be;

  // SPECULATION
  input wire [NW-1:0] wr_save;
  input wire [NW*GRP_W-1:0] wr_group;
  input wire ld_save;
  input wire cmt_valid;
  input wire [TAG_W-1:0] cmt_tag;
  input wire kill_arriving;  // the lane registers a kill now, so kill_valid follows
  input wire kill_valid;
  input wire [TAG_W-1:0] kill_tag;
  input wire kill_fault;
  input wire [NSLOT-1:0] kill_set;
  input wire [GRP_W-1:0] kill_group;
  input wire [LANE_BYTES-1:0] kill_be;
  input wire [GRP_W-1:0] kill_mask;  // J to the group of its field

  // SAVES AND RESTORES
  output reg [BANKS-1:0] save_req;
  output reg [BANKS*TAG_W-1:0] save_tag;
  output reg [BANKS*ROW_W-1:0] save_row;
  output reg [BANKS*GRP_W-1:0] save_group;
  output reg [BANKS*TAG_W-1:0] save_age;
  input wire [BANKS-1:0] save_grant;
  input wire [BANKS-1:0] restore_valid;
  input wire [BANKS*ROW_W-1:0] restore_row;
  input wire [BANKS*WORD_BITS-1:0] restore_data;
  input wire [BANKS*LANE_BYTES-1:0] restore_be;
  output reg [BANKS-1:0] restore_ready;

  // BANK QUEUE STATE
  reg [NQ-1:0] wq_valid_reg;
  reg [NQ-1:0] wq_valid_next;
  reg [BANKS*WQ_PTR_W-1:0] wq_rd_ptr_reg;
  reg [BANKS*WQ_PTR_W-1:0] wq_rd_ptr_next;
  reg [BANKS*WQ_PTR_W-1:0] wq_wr_ptr_reg;
  reg [BANKS*WQ_PTR_W-1:0] wq_wr_ptr_next;
  reg [BANKS*WQ_CNT_W-1:0] wq_count_reg;
  reg [BANKS*WQ_CNT_W-1:0] wq_count_next;
  reg [NQ-1:0] wq_save_reg;  // the entry's write needs a save
  reg [NQ-1:0] wq_save_next;
  reg [BANKS-1:0] wq_granted_reg;  // the head's save was granted, the head writes
  reg [BANKS-1:0] land_valid_reg;  // a granted save lands in the undo log
  reg [BANKS*TAG_W-1:0] land_tag_reg;  // the tag of the head written with its save
  reg [NQ*TAG_W-1:0] wq_tag_reg;
  reg [NQ*GRP_W-1:0] wq_group_reg;
  reg [ROW_W-1:0] wq_row_reg[0:NQ-1];
  reg [WORD_BITS-1:0] wq_data_reg[0:NQ-1];
  reg [LANE_BYTES-1:0] wq_be_reg[0:NQ-1];

  // TRANSFER BUFFER STATE
  reg [TB_DEPTH-1:0] tb_valid_reg;
  reg [TB_DEPTH-1:0] tb_valid_next;
  reg [TB_DEPTH*TB_DEPTH-1:0] tb_before_reg;  // bit i*TB_DEPTH+j: i arrived before j
  reg [TB_DEPTH*TB_DEPTH-1:0] tb_before_next;
  reg [TB_DEPTH*TB_DEPTH-1:0] tb_ahead_reg;  // the same, for one tag and group only
  reg [TB_DEPTH*TB_DEPTH-1:0] tb_ahead_next;
  reg [TB_CNT_W-1:0] tb_free_reg;
  reg [TB_CNT_W-1:0] tb_free_next;
  reg [TB_DEPTH*TAG_W-1:0] tb_tag_reg;
  reg [TB_DEPTH*GRP_W-1:0] tb_group_reg;
  reg [TB_DEPTH-1:0] tb_last_reg;
  reg [TB_DEPTH-1:0] tb_save_reg;
  reg [TB_DEPTH-1:0] tb_save_next;
  reg [TB_DEPTH*BANK_W-1:0] tb_bank_reg;
  reg [TB_DEPTH*ROW_W-1:0] tb_row_reg;
  reg [TB_DEPTH*LANE_BYTES-1:0] tb_be_reg;
  reg [TB_DEPTH*WORD_BITS-1:0] tb_data_reg;

  assign wq_count = wq_count_reg;
  assign tb_valid = tb_valid_reg;
  assign tb_tag   = tb_tag_reg;
  assign tb_group = tb_group_reg;
  assign tb_last  = tb_last_reg;

  // ROLLBACK AND COMMIT RULES
  // A kill drops every entry of a tag in kill_set, a write pushed in that
  // cycle included. A fault keeps the faulting tag's entries of kill_group
  // and below in every field, trims those of kill_group to the bytes below the fault and
  // clears the tag's save flags. A commit clears the save flags of its tag.
  // The rules of a pushed write are taken from its port, beside the bank
  // pick, and a dropped push still takes its slot, which leaves unwritten.
  reg [NQ-1:0] wq_drop;
  reg [NQ-1:0] wq_trim;
  reg [NQ-1:0] wq_unsave;
  reg [TB_DEPTH-1:0] tb_drop;
  reg [TB_DEPTH-1:0] tb_trim;
  reg [TB_DEPTH-1:0] tb_unsave;
  reg [NW-1:0] wr_drop;
  reg [NW-1:0] wr_trim;
  reg [NW-1:0] wr_unsave;
  reg ld_kill;
  reg ld_trim;
  reg ld_unsave;

  always @* begin : c_rules
    integer e;
    integer i;
    integer p;
    reg [TAG_W-1:0] tag;
    reg [GRP_W-1:0] group;
    reg faulting;
    for (e = 0; e < NQ; e = e + 1) begin
      tag = wq_tag_reg[e*TAG_W+:TAG_W];
      group = wq_group_reg[e*GRP_W+:GRP_W] & kill_mask;
      faulting = kill_valid & kill_fault & (tag == kill_tag);
      wq_drop[e] = kill_valid & kill_set[tag] & ~(faulting & (group <= kill_group));
      wq_trim[e] = faulting & (group == kill_group);
      wq_unsave[e] = faulting | (cmt_valid & (tag == cmt_tag));
    end

    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      tag = tb_tag_reg[i*TAG_W+:TAG_W];
      group = tb_group_reg[i*GRP_W+:GRP_W] & kill_mask;
      faulting = kill_valid & kill_fault & (tag == kill_tag);
      tb_drop[i] = kill_valid & kill_set[tag] & ~(faulting & (group <= kill_group));
      tb_trim[i] = faulting & (group == kill_group);
      tb_unsave[i] = faulting | (cmt_valid & (tag == cmt_tag));
    end

    for (p = 0; p < NW; p = p + 1) begin
      tag = wr_tag[p*TAG_W+:TAG_W];
      group = wr_group[p*GRP_W+:GRP_W] & kill_mask;
      faulting = kill_valid & kill_fault & (tag == kill_tag);
      wr_drop[p] = kill_valid & kill_set[tag] & ~(faulting & (group <= kill_group));
      wr_trim[p] = faulting & (group == kill_group);
      wr_unsave[p] = faulting | (cmt_valid & (tag == cmt_tag));
    end

    faulting  = kill_valid & kill_fault & (ld_tag == kill_tag);
    group     = ld_group & kill_mask;
    ld_kill   = kill_valid & kill_set[ld_tag] & ~(faulting & (group <= kill_group));
    ld_trim   = faulting & (group == kill_group);
    ld_unsave = faulting | (cmt_valid & (ld_tag == cmt_tag));
  end

  // TAG ORDER
  // The order of the buffer's tags comes from the previous cycle's head. The
  // head never moves past a tag that still has an entry here, so the order
  // of the tags held is the same under either head. Entry i goes before
  // entry j when its tag is older, or when both have one tag and i arrived
  // first.
  reg [TAG_W-1:0] head_last_reg;
  reg [TB_DEPTH*TB_DEPTH-1:0] tb_first;  // bit i*TB_DEPTH+j: i goes before j

  always @* begin : c_order
    integer i;
    integer j;
    reg [TAG_W-1:0] rank_i;
    reg [TAG_W-1:0] rank_j;
    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      for (j = 0; j < TB_DEPTH; j = j + 1) begin
        rank_i = tb_tag_reg[i*TAG_W+:TAG_W] - head_last_reg;
        rank_j = tb_tag_reg[j*TAG_W+:TAG_W] - head_last_reg;
        tb_first[i*TB_DEPTH+j] = (rank_i < rank_j) ||
            (rank_i == rank_j && tb_before_reg[i*TB_DEPTH+j]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_last_reg <= {TAG_W{1'b0}};
    end else begin
      head_last_reg <= head_tag;
    end
  end

  // ELIGIBLE ENTRIES
  // Flag set, not dropped now, and no earlier return of its tag and group
  // held without its flag. An earlier return that has its flag goes first
  // by the order above, so partial returns of a group leave in arrival
  // order one per cycle.
  reg [TB_DEPTH-1:0] tb_eligible;

  always @* begin : c_eligible
    integer i;
    integer j;
    for (j = 0; j < TB_DEPTH; j = j + 1) begin
      tb_eligible[j] = tb_valid_reg[j] & tb_clear[j] & ~tb_drop[j];
      for (i = 0; i < TB_DEPTH; i = i + 1) begin
        if (tb_valid_reg[i] && !tb_clear[i] && tb_ahead_reg[i*TB_DEPTH+j]) begin
          tb_eligible[j] = 1'b0;
        end
      end
    end
  end

  // BANK NOMINEES
  // Each bank's nominee is picked a cycle ahead, the first eligible entry
  // of the bank in the order above. When the nominee leaves, the pick for
  // the next cycle leaves it out.
  reg [BANKS*TB_DEPTH-1:0] tb_nominee_reg;  // this cycle's nominee, picked in the last
  reg [BANKS*TB_DEPTH-1:0] tb_nominee_next;
  reg [BANKS-1:0] tb_nom_valid_reg;
  reg [BANKS-1:0] tb_nom_valid_next;
  reg [BANKS*TAG_W-1:0] tb_nom_tag_reg;
  reg [BANKS*TAG_W-1:0] tb_nom_tag_next;
  reg [BANKS-1:0] tb_take;

  always @* begin : c_nominee_next
    integer b;
    integer i;
    integer j;
    reg [TB_DEPTH-1:0] at_bank;
    reg [TB_DEPTH-1:0] at_bank_rest;
    reg [TB_DEPTH-1:0] pick;
    reg [TB_DEPTH-1:0] pick_rest;
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < TB_DEPTH; i = i + 1) begin
        at_bank[i] = tb_eligible[i] & (tb_bank_reg[i*BANK_W+:BANK_W] == b[BANK_W-1:0]);
      end
      at_bank_rest = at_bank & ~tb_nominee_reg[b*TB_DEPTH+:TB_DEPTH];

      for (j = 0; j < TB_DEPTH; j = j + 1) begin
        pick[j] = at_bank[j];
        pick_rest[j] = at_bank_rest[j];
        for (i = 0; i < TB_DEPTH; i = i + 1) begin
          if (i != j && tb_first[i*TB_DEPTH+j]) begin
            if (at_bank[i]) begin
              pick[j] = 1'b0;
            end
            if (at_bank_rest[i]) begin
              pick_rest[j] = 1'b0;
            end
          end
        end
      end

      if (tb_take[b]) begin
        tb_nominee_next[b*TB_DEPTH+:TB_DEPTH] = pick_rest;
        tb_nom_valid_next[b] = |at_bank_rest;
      end else begin
        tb_nominee_next[b*TB_DEPTH+:TB_DEPTH] = pick;
        tb_nom_valid_next[b] = |at_bank;
      end

      tb_nom_tag_next[b*TAG_W+:TAG_W] = {TAG_W{1'b0}};
      for (i = 0; i < TB_DEPTH; i = i + 1) begin
        if (tb_nominee_next[b*TB_DEPTH+i]) begin
          tb_nom_tag_next[b*TAG_W+:TAG_W] = tb_nom_tag_next[b*TAG_W+:TAG_W] |
              tb_tag_reg[i*TAG_W+:TAG_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_nominee_reg   <= {BANKS * TB_DEPTH{1'b0}};
      tb_nom_valid_reg <= {BANKS{1'b0}};
    end else begin
      tb_nominee_reg   <= tb_nominee_next;
      tb_nom_valid_reg <= tb_nom_valid_next;
    end
    tb_nom_tag_reg <= tb_nom_tag_next;
  end

  // NOMINEE FIELDS
  // No entry leaves in the two cycles the kill takes to reach these
  // registers. The flags are low from then until rollback done.
  reg [BANKS-1:0] tb_nom_valid;
  reg [BANKS*TAG_W-1:0] tb_nom_age;
  reg [BANKS*GRP_W-1:0] tb_nom_group;
  reg [BANKS-1:0] tb_nom_save;
  reg [BANKS-1:0] tb_nom_unsave;
  reg [BANKS*ROW_W-1:0] tb_nom_row;
  reg [BANKS*LANE_BYTES-1:0] tb_nom_be;
  reg [BANKS*WORD_BITS-1:0] tb_nom_data;

  always @* begin : c_nominee
    integer b;
    integer i;
    for (b = 0; b < BANKS; b = b + 1) begin
      tb_nom_valid[b] = tb_nom_valid_reg[b] & ~kill_arriving & ~kill_valid;
      tb_nom_age[b*TAG_W+:TAG_W] = tb_nom_tag_reg[b*TAG_W+:TAG_W] - head_tag;
      tb_nom_group[b*GRP_W+:GRP_W] = {GRP_W{1'b0}};
      tb_nom_save[b] = 1'b0;
      tb_nom_unsave[b] = 1'b0;
      tb_nom_row[b*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      tb_nom_be[b*LANE_BYTES+:LANE_BYTES] = {LANE_BYTES{1'b0}};
      tb_nom_data[b*WORD_BITS+:WORD_BITS] = {WORD_BITS{1'b0}};
      for (i = 0; i < TB_DEPTH; i = i + 1) begin
        if (tb_nominee_reg[b*TB_DEPTH+i]) begin
          tb_nom_group[b*GRP_W+:GRP_W] = tb_nom_group[b*GRP_W+:GRP_W] |
              tb_group_reg[i*GRP_W+:GRP_W];
          tb_nom_save[b] = tb_nom_save[b] | tb_save_reg[i];
          tb_nom_unsave[b] = tb_nom_unsave[b] | tb_unsave[i];
          tb_nom_row[b*ROW_W+:ROW_W] = tb_nom_row[b*ROW_W+:ROW_W] | tb_row_reg[i*ROW_W+:ROW_W];
          tb_nom_be[b*LANE_BYTES+:LANE_BYTES] = tb_nom_be[b*LANE_BYTES+:LANE_BYTES] |
              tb_be_reg[i*LANE_BYTES+:LANE_BYTES];
          tb_nom_data[b*WORD_BITS+:WORD_BITS] = tb_nom_data[b*WORD_BITS+:WORD_BITS] |
              tb_data_reg[i*WORD_BITS+:WORD_BITS];
        end
      end
    end
  end

  // BANK PICK
  // A write port loses its bank to another port of lower age rank, or of the
  // same rank and a lower number, and to a buffer nominee of lower rank. The
  // nominee loses every tie. Only wr_req and wr_age arrive late here.
  reg [NW-1:0] wr_pick;
  reg [BANKS-1:0] tb_pick;
  reg [BANKS-1:0] wq_room;

  always @* begin : c_pick
    integer b;
    integer p;
    integer q;
    reg [BANK_W-1:0] bank;
    for (b = 0; b < BANKS; b = b + 1) begin
      wq_room[b] = wq_count_reg[b*WQ_CNT_W+:WQ_CNT_W] < WQ_FULL;
    end

    for (p = 0; p < NW; p = p + 1) begin
      bank = wr_bank[p*BANK_W+:BANK_W];
      wr_pick[p] = wr_req[p];
      for (q = 0; q < NW; q = q + 1) begin
        if (q != p && wr_req[q] && wr_bank[q*BANK_W+:BANK_W] == bank) begin
          if (wr_age[q*TAG_W+:TAG_W] < wr_age[p*TAG_W+:TAG_W]) begin
            wr_pick[p] = 1'b0;
          end
          if (wr_age[q*TAG_W+:TAG_W] == wr_age[p*TAG_W+:TAG_W] && q < p) begin
            wr_pick[p] = 1'b0;
          end
        end
      end
      if (tb_nom_valid[bank] && tb_nom_age[bank*TAG_W+:TAG_W] < wr_age[p*TAG_W+:TAG_W]) begin
        wr_pick[p] = 1'b0;
      end
      wr_accept[p] = rst_n & wr_pick[p] & wq_room[bank];
    end

    for (b = 0; b < BANKS; b = b + 1) begin
      tb_pick[b] = tb_nom_valid[b];
      for (p = 0; p < NW; p = p + 1) begin
        if (wr_req[p] && wr_bank[p*BANK_W+:BANK_W] == b[BANK_W-1:0] &&
            wr_age[p*TAG_W+:TAG_W] <= tb_nom_age[b*TAG_W+:TAG_W]) begin
          tb_pick[b] = 1'b0;
        end
      end
      tb_take[b] = rst_n & tb_pick[b] & wq_room[b];
    end
  end

  // LEAVING ENTRIES
  always @* begin : c_leave
    integer b;
    tb_leave = {TB_DEPTH{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      tb_leave = tb_leave | (tb_nominee_reg[b*TB_DEPTH+:TB_DEPTH] & {TB_DEPTH{tb_take[b]}});
    end
  end

  // QUEUE PUSH
  reg [BANKS-1:0] wq_push;
  reg [BANKS-1:0] wq_push_drop;
  reg [BANKS-1:0] wq_push_save;
  reg [BANKS*TAG_W-1:0] wq_push_tag;
  reg [BANKS*GRP_W-1:0] wq_push_group;
  reg [BANKS*ROW_W-1:0] wq_push_row;
  reg [BANKS*LANE_BYTES-1:0] wq_push_be;
  reg [BANKS*WORD_BITS-1:0] wq_push_data;

  always @* begin : c_push
    integer b;
    integer p;
    reg push_hit;
    for (b = 0; b < BANKS; b = b + 1) begin
      wq_push[b] = tb_take[b];
      wq_push_drop[b] = 1'b0;
      wq_push_tag[b*TAG_W+:TAG_W] = {TAG_W{tb_take[b]}} & tb_nom_tag_reg[b*TAG_W+:TAG_W];
      wq_push_group[b*GRP_W+:GRP_W] = {GRP_W{tb_take[b]}} & tb_nom_group[b*GRP_W+:GRP_W];
      wq_push_save[b] = tb_take[b] & tb_nom_save[b] & ~tb_nom_unsave[b];
      wq_push_row[b*ROW_W+:ROW_W] = {ROW_W{tb_take[b]}} & tb_nom_row[b*ROW_W+:ROW_W];
      wq_push_be[b*LANE_BYTES+:LANE_BYTES] = {LANE_BYTES{tb_take[b]}} &
          tb_nom_be[b*LANE_BYTES+:LANE_BYTES];
      wq_push_data[b*WORD_BITS+:WORD_BITS] = {WORD_BITS{tb_take[b]}} &
          tb_nom_data[b*WORD_BITS+:WORD_BITS];
      for (p = 0; p < NW; p = p + 1) begin
        push_hit = wr_accept[p] && wr_bank[p*BANK_W+:BANK_W] == b[BANK_W-1:0];
        wq_push[b] = wq_push[b] | push_hit;
        wq_push_drop[b] = wq_push_drop[b] | (push_hit & wr_drop[p]);
        wq_push_tag[b*TAG_W+:TAG_W] = wq_push_tag[b*TAG_W+:TAG_W] |
            ({TAG_W{push_hit}} & wr_tag[p*TAG_W+:TAG_W]);
        wq_push_group[b*GRP_W+:GRP_W] = wq_push_group[b*GRP_W+:GRP_W] |
            ({GRP_W{push_hit}} & wr_group[p*GRP_W+:GRP_W]);
        wq_push_save[b] = wq_push_save[b] | (push_hit & wr_save[p] & ~wr_unsave[p]);
        wq_push_row[b*ROW_W+:ROW_W] = wq_push_row[b*ROW_W+:ROW_W] |
            ({ROW_W{push_hit}} & wr_row[p*ROW_W+:ROW_W]);
        wq_push_be[b*LANE_BYTES+:LANE_BYTES] = wq_push_be[b*LANE_BYTES+:LANE_BYTES] |
            ({LANE_BYTES{push_hit}} & wr_be[p*LANE_BYTES+:LANE_BYTES] &
             ~({LANE_BYTES{wr_trim[p]}} & kill_be));
        wq_push_data[b*WORD_BITS+:WORD_BITS] = wq_push_data[b*WORD_BITS+:WORD_BITS] |
            ({WORD_BITS{push_hit}} & wr_data[p*WORD_BITS+:WORD_BITS]);
      end
    end
  end

  // QUEUE HEAD
  // A head whose write needs a save writes in the cycle after its save is
  // granted, when the save reads the old word. The save is asked for by the
  // entry that will be the head in the next cycle, the one behind a head
  // that leaves now, so a run of such writes goes at one per cycle. A
  // restore offered by the undo log writes ahead of the head, and the log
  // never offers one in a granted head's write cycle. A dropped head leaves
  // without a write.
  reg [BANKS*WQ_IDX_W-1:0] wq_head;
  reg [BANKS*WQ_IDX_W-1:0] wq_tail;
  reg [BANKS-1:0] wq_pop;

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_queue
      localparam [BANK_W-1:0] BANK = gb;
      wire [WQ_PTR_W-1:0] rd_ptr = wq_rd_ptr_reg[gb*WQ_PTR_W+:WQ_PTR_W];
      wire [WQ_IDX_W-1:0] head = {BANK, rd_ptr};
      wire [WQ_IDX_W-1:0] behind = {BANK, rd_ptr + 1'b1};
      wire filled = |wq_count_reg[gb*WQ_CNT_W+:WQ_CNT_W];
      wire head_valid = filled & wq_valid_reg[head];
      wire head_hold = wq_save_reg[head] & ~wq_granted_reg[gb];
      wire restore_take = restore_valid[gb] & ~wq_granted_reg[gb];
      wire head_write = head_valid & ~wq_drop[head] & ~head_hold & ~restore_take;
      wire head_leave = filled & (~wq_valid_reg[head] | wq_drop[head] | head_write);
      wire [WQ_IDX_W-1:0] next = head_leave ? behind : head;
      wire [TAG_W-1:0] next_tag = wq_tag_reg[next*TAG_W+:TAG_W];

      always @* begin
        wq_head[gb*WQ_IDX_W+:WQ_IDX_W] = head;
        wq_tail[gb*WQ_IDX_W+:WQ_IDX_W] = {BANK, wq_wr_ptr_reg[gb*WQ_PTR_W+:WQ_PTR_W]};
        wq_pop[gb] = head_leave;
        restore_ready[gb] = ~wq_granted_reg[gb];

        // An empty slot behind the head is never valid
        save_req[gb] = rst_n & wq_valid_reg[next] & wq_save_reg[next] & ~wq_drop[next] &
            ~wq_unsave[next];
        save_tag[gb*TAG_W+:TAG_W] = next_tag;
        save_row[gb*ROW_W+:ROW_W] = wq_row_reg[next];
        save_group[gb*GRP_W+:GRP_W] = wq_group_reg[next*GRP_W+:GRP_W];
        save_age[gb*TAG_W+:TAG_W] = next_tag - head_tag;

        bank_wr_en[gb] = rst_n & (restore_take | head_write);
        if (restore_take) begin
          bank_wr_row[gb*ROW_W+:ROW_W] = restore_row[gb*ROW_W+:ROW_W];
          bank_wr_data[gb*WORD_BITS+:WORD_BITS] = restore_data[gb*WORD_BITS+:WORD_BITS];
          bank_wr_be[gb*LANE_BYTES+:LANE_BYTES] = restore_be[gb*LANE_BYTES+:LANE_BYTES];
        end else begin
          bank_wr_row[gb*ROW_W+:ROW_W] = wq_row_reg[head];
          bank_wr_data[gb*WORD_BITS+:WORD_BITS] = wq_data_reg[head];
          bank_wr_be[gb*LANE_BYTES+:LANE_BYTES] = wq_be_reg[head] &
              ~({LANE_BYTES{wq_trim[head]}} & kill_be);
        end
      end
    end
  endgenerate

  // QUEUE NEXT STATE
  always @* begin : c_queue
    integer b;
    wq_valid_next  = wq_valid_reg & ~wq_drop;
    wq_save_next   = wq_save_reg & ~wq_unsave;
    wq_rd_ptr_next = wq_rd_ptr_reg;
    wq_wr_ptr_next = wq_wr_ptr_reg;
    for (b = 0; b < BANKS; b = b + 1) begin
      if (wq_pop[b]) begin
        wq_valid_next[wq_head[b*WQ_IDX_W+:WQ_IDX_W]] = 1'b0;
        wq_save_next[wq_head[b*WQ_IDX_W+:WQ_IDX_W]] = 1'b0;
        wq_rd_ptr_next[b*WQ_PTR_W+:WQ_PTR_W] = wq_rd_ptr_reg[b*WQ_PTR_W+:WQ_PTR_W] + 1'b1;
      end
      if (wq_push[b]) begin
        wq_valid_next[wq_tail[b*WQ_IDX_W+:WQ_IDX_W]] = ~wq_push_drop[b];
        wq_save_next[wq_tail[b*WQ_IDX_W+:WQ_IDX_W]] = wq_push_save[b] & ~wq_push_drop[b];
        wq_wr_ptr_next[b*WQ_PTR_W+:WQ_PTR_W] = wq_wr_ptr_reg[b*WQ_PTR_W+:WQ_PTR_W] + 1'b1;
      end
      wq_count_next[b*WQ_CNT_W+:WQ_CNT_W] = wq_count_reg[b*WQ_CNT_W+:WQ_CNT_W] +
          {{(WQ_CNT_W - 1) {1'b0}}, wq_push[b]} - {{(WQ_CNT_W - 1) {1'b0}}, wq_pop[b]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_valid_reg   <= {NQ{1'b0}};
      wq_save_reg    <= {NQ{1'b0}};
      wq_granted_reg <= {BANKS{1'b0}};
      land_valid_reg <= {BANKS{1'b0}};
      wq_rd_ptr_reg  <= {BANKS * WQ_PTR_W{1'b0}};
      wq_wr_ptr_reg  <= {BANKS * WQ_PTR_W{1'b0}};
      wq_count_reg   <= {BANKS * WQ_CNT_W{1'b0}};
    end else begin
      wq_valid_reg   <= wq_valid_next;
      wq_save_reg    <= wq_save_next;
      wq_granted_reg <= save_grant;
      land_valid_reg <= wq_granted_reg;
      wq_rd_ptr_reg  <= wq_rd_ptr_next;
      wq_wr_ptr_reg  <= wq_wr_ptr_next;
      wq_count_reg   <= wq_count_next;
    end
  end

  // Queue payload, not reset
  always @(posedge clk) begin : s_queue_payload
    integer b;
    integer e;
    reg [WQ_IDX_W-1:0] tail;
    for (e = 0; e < NQ; e = e + 1) begin
      if (wq_trim[e]) begin
        wq_be_reg[e] <= wq_be_reg[e] & ~kill_be;
      end
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      land_tag_reg[b*TAG_W+:TAG_W] <= wq_tag_reg[wq_head[b*WQ_IDX_W+:WQ_IDX_W]*TAG_W+:TAG_W];
      tail = wq_tail[b*WQ_IDX_W+:WQ_IDX_W];
      if (wq_push[b]) begin
        wq_tag_reg[tail*TAG_W+:TAG_W] <= wq_push_tag[b*TAG_W+:TAG_W];
        wq_group_reg[tail*GRP_W+:GRP_W] <= wq_push_group[b*GRP_W+:GRP_W];
        wq_row_reg[tail] <= wq_push_row[b*ROW_W+:ROW_W];
        wq_be_reg[tail] <= wq_push_be[b*LANE_BYTES+:LANE_BYTES];
        wq_data_reg[tail] <= wq_push_data[b*WORD_BITS+:WORD_BITS];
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
  // is not zero, so a push into a full buffer is dropped, and so is the
  // return of a tag killed in the same cycle.
  wire [TB_DEPTH-1:0] tb_free_sel = ~tb_valid_reg & (tb_valid_reg + 1'b1);
  wire [TB_DEPTH-1:0] tb_push_sel = tb_free_sel & {TB_DEPTH{ld_push & ~ld_kill}};

  assign tb_alloc = tb_push_sel;

  always @* begin : c_buffer
    integer i;
    integer j;
    tb_valid_next = (tb_valid_reg & ~tb_leave & ~tb_drop) | tb_push_sel;
    tb_save_next   = (tb_save_reg & ~tb_unsave & ~tb_push_sel) |
        (tb_push_sel & {TB_DEPTH{ld_save & ~ld_unsave}});

    // A new entry comes after every entry held
    tb_before_next = tb_before_reg;
    tb_ahead_next = tb_ahead_reg;
    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      if (tb_push_sel[i]) begin
        for (j = 0; j < TB_DEPTH; j = j + 1) begin
          tb_before_next[i*TB_DEPTH+j] = 1'b0;
          tb_before_next[j*TB_DEPTH+i] = j != i;
          tb_ahead_next[i*TB_DEPTH+j] = 1'b0;
          tb_ahead_next[j*TB_DEPTH+i] = j != i && tb_valid_reg[j] &&
              tb_tag_reg[j*TAG_W+:TAG_W] == ld_tag && tb_group_reg[j*GRP_W+:GRP_W] == ld_group;
        end
      end
    end

    tb_free_next = {TB_CNT_W{1'b0}};
    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      tb_free_next = tb_free_next + {{(TB_CNT_W - 1) {1'b0}}, ~tb_valid_next[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_valid_reg  <= {TB_DEPTH{1'b0}};
      tb_save_reg   <= {TB_DEPTH{1'b0}};
      tb_before_reg <= {TB_DEPTH * TB_DEPTH{1'b0}};
      tb_ahead_reg  <= {TB_DEPTH * TB_DEPTH{1'b0}};
      tb_free_reg   <= TB_EMPTY;
    end else begin
      tb_valid_reg  <= tb_valid_next;
      tb_save_reg   <= tb_save_next;
      tb_before_reg <= tb_before_next;
      tb_ahead_reg  <= tb_ahead_next;
      tb_free_reg   <= tb_free_next;
    end
  end

  // Buffer payload, not reset
  always @(posedge clk) begin : s_buffer_payload
    integer i;
    for (i = 0; i < TB_DEPTH; i = i + 1) begin
      if (tb_trim[i]) begin
        tb_be_reg[i*LANE_BYTES+:LANE_BYTES] <= tb_be_reg[i*LANE_BYTES+:LANE_BYTES] & ~kill_be;
      end
      if (tb_push_sel[i]) begin
        tb_tag_reg[i*TAG_W+:TAG_W] <= ld_tag;
        tb_group_reg[i*GRP_W+:GRP_W] <= ld_group;
        tb_last_reg[i] <= ld_last;
        tb_bank_reg[i*BANK_W+:BANK_W] <= ld_bank;
        tb_row_reg[i*ROW_W+:ROW_W] <= ld_row;
        tb_be_reg[i*LANE_BYTES+:LANE_BYTES] <= ld_be & ~({LANE_BYTES{ld_trim}} & kill_be);
        tb_data_reg[i*WORD_BITS+:WORD_BITS] <= ld_data;
      end
    end
  end

  assign tb_free = rst_n ? tb_free_reg : {TB_CNT_W{1'b0}};

  // TAGS HELD
  // A save between its grant and its landing holds its tag as well.
  always @* begin : c_busy
    integer b;
    integer e;
    integer i;
    integer t;
    tag_busy = {NSLOT{1'b0}};
    for (t = 0; t < NSLOT; t = t + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (land_valid_reg[b] && land_tag_reg[b*TAG_W+:TAG_W] == t[TAG_W-1:0]) begin
          tag_busy[t] = 1'b1;
        end
      end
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
