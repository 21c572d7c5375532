// Write port stage: four checked entries between a write port and the bank write queues.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_wrport #(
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
    rst_n,
    s_wr_valid,
    s_wr_ready,
    s_wr_tag,
    s_wr_group,
    s_wr_data,
    s_wr_elem_en,
    s_wr_last,
    valid,
    older,
    rank,
    head_next,
    vd_en,
    vd_base,
    vd_eew,
    vd_lo,
    vd_hi,
    vd_byte_lo,
    vd_byte_hi,
    vd_mask,
    closed,
    op_war,
    op_base,
    op_ptr,
    op_hi,
    oldest_valid,
    oldest_tag,
    kill_free,
    write_hold,
    drain_hold,
    wq_count,
    wr_req,
    wr_tag,
    wr_group,
    wr_last,
    wr_word,
    wr_bank,
    wr_row,
    wr_age,
    wr_be,
    wr_data,
    wr_accept,
    wr_drop,
    wr_drop_code,
    wr_drop_tag,
    busy,
    accept_valid,
    accept_tag,
    accept_group
);
  `include "dvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PTR_W = GRP_W + 1;
  localparam integer NOPS = NSLOT * NOPND;
  localparam integer BYTE_W = VL_W + 3;
  localparam integer NENT = 4;  // three pool entries and the kept one
  localparam integer KEPT = 3;
  localparam integer QCNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer SPARE = WQ_DEPTH - 1;
  localparam [QCNT_W-1:0] QUEUE_SPARE = SPARE[QCNT_W-1:0];

  input clk;
  input rst_n;

  // WRITE PORT
  input s_wr_valid;
  output s_wr_ready;
  input [TAG_W-1:0] s_wr_tag;
  input [GRP_W-1:0] s_wr_group;
  input [DLEN-1:0] s_wr_data;
  input [DBYTES-1:0] s_wr_elem_en;
  input s_wr_last;

  // SLOT STATE
  input [NSLOT-1:0] valid;
  input [NSLOT*NSLOT-1:0] older;  // row t: valid slots older than tag t
  input [NSLOT*TAG_W-1:0] rank;  // distance from the oldest slot
  input [TAG_W-1:0] head_next;  // oldest slot of the next cycle
  input [NSLOT-1:0] vd_en;
  input [NSLOT*REG_W-1:0] vd_base;
  input [NSLOT*3-1:0] vd_eew;
  input [NSLOT*PTR_W-1:0] vd_lo;
  input [NSLOT*PTR_W-1:0] vd_hi;
  input [NSLOT*BYTE_W-1:0] vd_byte_lo;
  input [NSLOT*BYTE_W-1:0] vd_byte_hi;
  input [NSLOT*GRP_W-1:0] vd_mask;  // J to the group of its field
  input [NSLOT*NGRP-1:0] closed;
  input [NOPS-1:0] op_war;  // operands that hold younger writers
  input [NOPS*REG_W-1:0] op_base;
  input [NOPS*PTR_W-1:0] op_ptr;
  input [NOPS*PTR_W-1:0] op_hi;
  input oldest_valid;  // oldest slot with an open destination group
  input [TAG_W-1:0] oldest_tag;

  // KILL AND ROLLBACK
  input [NSLOT-1:0] kill_free;  // slots freed by a kill in this cycle
  input write_hold;
  input [NSLOT-1:0] drain_hold;

  // BANK QUEUES
  input [BANKS*QCNT_W-1:0] wq_count;  // lane 0's queue fill, from flops

  // WRITE TO THE BANK QUEUES
  output wr_req;
  output [TAG_W-1:0] wr_tag;
  output [GRP_W-1:0] wr_group;
  output wr_last;
  output [WORD_W-1:0] wr_word;
  output [BANK_W-1:0] wr_bank;
  output [ROW_W-1:0] wr_row;
  output [TAG_W-1:0] wr_age;
  output [DBYTES-1:0] wr_be;
  output [DLEN-1:0] wr_data;
  input wr_accept;

  // REFUSED WRITE, REGISTERED BY THE ERROR REPORT
  output wr_drop;
  output [ERR_W-1:0] wr_drop_code;
  output [TAG_W-1:0] wr_drop_tag;

  // STATUS
  output [NSLOT-1:0] busy;  // tags with a write in the stage
  output accept_valid;
  output [TAG_W-1:0] accept_tag;
  output [GRP_W-1:0] accept_group;

  genvar ge;

  // ENTRIES
  reg [NENT-1:0] ent_valid_reg;
  reg [NENT*NENT-1:0] ent_before_reg;  // bit i*NENT+j: i arrived before j
  reg [NENT*TAG_W-1:0] ent_tag_reg;
  reg [NENT*GRP_W-1:0] ent_group_reg;
  reg [NENT-1:0] ent_last_reg;
  reg [NENT*ERR_W-1:0] ent_code_reg;  // errors known at the handshake
  reg [NENT*WORD_W-1:0] ent_word_reg;
  reg [NENT*BANK_W-1:0] ent_bank_reg;
  reg [NENT*ROW_W-1:0] ent_row_reg;
  reg [NENT*DBYTES-1:0] ent_be_reg;
  reg [NENT*DLEN-1:0] ent_data_reg;

  // OFFER, PICKED IN THE CYCLE BEFORE
  reg [NENT-1:0] offer_entry_reg;
  reg offer_valid_reg;
  reg [TAG_W-1:0] offer_tag_reg;
  reg [TAG_W-1:0] offer_age_reg;  // rank of the offered tag in this cycle
  reg [GRP_W-1:0] offer_group_reg;
  reg offer_last_reg;
  reg [WORD_W-1:0] offer_word_reg;
  reg [BANK_W-1:0] offer_bank_reg;
  reg [ROW_W-1:0] offer_row_reg;
  reg [DBYTES-1:0] offer_be_reg;
  reg [DLEN-1:0] offer_data_reg;

  reg accept_valid_reg;
  reg [TAG_W-1:0] accept_tag_reg;
  reg [GRP_W-1:0] accept_group_reg;

  // READY
  // The kept entry takes only the oldest tag with an open destination group.
  wire keep_hit = ~ent_valid_reg[KEPT] & oldest_valid & (s_wr_tag == oldest_tag);
  wire pool_free = ~&ent_valid_reg[KEPT-1:0];

  assign s_wr_ready = rst_n & (pool_free | keep_hit);

  // FILL
  // The map, the byte enables and the errors that cannot change while the
  // write waits are taken at the handshake, off the acceptance path. A write
  // of a tag killed in this cycle is dropped.
  wire fire = s_wr_valid & s_wr_ready & ~kill_free[s_wr_tag];
  wire [PTR_W-1:0] fill_group_wide = {1'b0, s_wr_group};
  wire [WORD_W-1:0] fill_word;
  wire [BANK_W-1:0] fill_bank;
  wire [ROW_W-1:0] fill_row;
  wire [DBYTES-1:0] fill_be;
  reg [ERR_W-1:0] fill_code;
  reg [NENT-1:0] fill_sel;

  always @* begin : p_fill
    integer e;
    if (!valid[s_wr_tag]) begin
      fill_code = ERR_NOTAG;
    end else if (!vd_en[s_wr_tag]) begin
      fill_code = ERR_OPERAND;
    end else if ((fill_group_wide < vd_lo[s_wr_tag*PTR_W+:PTR_W]) ||
                 (fill_group_wide >= vd_hi[s_wr_tag*PTR_W+:PTR_W])) begin
      fill_code = ERR_RANGE;
    end else begin
      fill_code = ERR_NONE;
    end

    fill_sel = {NENT{1'b0}};
    if (keep_hit) begin
      fill_sel[KEPT] = 1'b1;
    end else begin
      for (e = KEPT - 1; e >= 0; e = e - 1) begin
        if (!ent_valid_reg[e]) begin
          fill_sel = {{(NENT - 1) {1'b0}}, 1'b1} << e;
        end
      end
    end
    fill_sel = fill_sel & {NENT{fire}};
  end

  dvr_map #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_map (
      .base_reg(vd_base[s_wr_tag*REG_W+:REG_W]),
      .group(s_wr_group),
      .word(fill_word),
      .bank(fill_bank),
      .row(fill_row)
  );

  dvr_byteen #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_byteen (
      .eew(vd_eew[s_wr_tag*3+:3]),
      .byte_lo(vd_byte_lo[s_wr_tag*BYTE_W+:BYTE_W]),
      .byte_hi(vd_byte_hi[s_wr_tag*BYTE_W+:BYTE_W]),
      .group(s_wr_group & vd_mask[s_wr_tag*GRP_W+:GRP_W]),
      .elem_en(s_wr_elem_en),
      .be(fill_be)
  );

  // ENTRY CHECKS
  // Every entry is checked from its flops in every cycle. An entry waits
  // while a rollback holds the writes and while the restore drain holds its
  // tag.
  wire [NENT-1:0] ent_waw;
  wire [NENT-1:0] ent_war;
  reg [NENT-1:0] ent_killed;
  reg [NENT-1:0] ent_checked;
  reg [NENT-1:0] ent_error;
  reg [NENT-1:0] ent_clear;
  reg [NENT*ERR_W-1:0] ent_code;
  reg [NENT*TAG_W-1:0] ent_rank;

  generate
    for (ge = 0; ge < NENT; ge = ge + 1) begin : g_check
      wire [TAG_W-1:0] tag = ent_tag_reg[ge*TAG_W+:TAG_W];

      dvr_hazard #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_hazard (
          .word(ent_word_reg[ge*WORD_W+:WORD_W]),
          .older(older[tag*NSLOT+:NSLOT]),
          .vd_base(vd_base),
          .closed(closed),
          .op_en(op_war),
          .op_base(op_base),
          .op_ptr(op_ptr),
          .op_hi(op_hi),
          .dest_hit(ent_waw[ge]),
          .read_hit(ent_war[ge])
      );
    end
  endgenerate

  always @* begin : p_check
    integer e;
    reg [TAG_W-1:0] tag;
    for (e = 0; e < NENT; e = e + 1) begin
      tag = ent_tag_reg[e*TAG_W+:TAG_W];

      // A slot that retired since the handshake is no longer in flight.
      if (!valid[tag]) begin
        ent_code[e*ERR_W+:ERR_W] = ERR_NOTAG;
      end else if (ent_code_reg[e*ERR_W+:ERR_W] != ERR_NONE) begin
        ent_code[e*ERR_W+:ERR_W] = ent_code_reg[e*ERR_W+:ERR_W];
      end else if (closed[{tag, ent_group_reg[e*GRP_W+:GRP_W]}]) begin
        ent_code[e*ERR_W+:ERR_W] = ERR_CLOSED;
      end else begin
        ent_code[e*ERR_W+:ERR_W] = ERR_NONE;
      end

      ent_rank[e*TAG_W+:TAG_W] = rank[tag*TAG_W+:TAG_W];
      ent_killed[e] = ent_valid_reg[e] & kill_free[tag];
      ent_checked[e] = ent_valid_reg[e] & ~write_hold & ~drain_hold[tag];
      ent_error[e] = ent_checked[e] & (ent_code[e*ERR_W+:ERR_W] != ERR_NONE);
      ent_clear[e] = ent_checked[e] & (ent_code[e*ERR_W+:ERR_W] == ERR_NONE) & ~ent_waw[e] &
          ~ent_war[e];
    end
  end

  // REFUSAL
  // The first refused entry to arrive leaves with its report. The offered
  // entry is not refused while it is offered, so that it never leaves twice.
  reg [NENT-1:0] refuse;

  always @* begin : p_refuse
    integer e;
    integer f;
    for (e = 0; e < NENT; e = e + 1) begin
      refuse[e] = ent_error[e] & ~offer_entry_reg[e];
      for (f = 0; f < NENT; f = f + 1) begin
        if (f != e && ent_error[f] && ent_before_reg[f*NENT+e]) begin
          refuse[e] = 1'b0;
        end
      end
    end
  end

  // OFFER
  // The offer is a set of flops, picked a cycle ahead from this cycle's
  // checks, because hazards against older slots only clear. A clear entry is
  // offered next when its bank queue has two free entries now, since one may
  // fill in this cycle. The oldest instruction's entry goes first, then the
  // earliest arrival, so writes of one tag and group leave in order. Two
  // picks are made, and this cycle's accept selects between them.
  wire offer_hold = write_hold | drain_hold[offer_tag_reg];
  wire offer_taken = offer_valid_reg & ~offer_hold & wr_accept;
  reg [BANKS-1:0] queue_room;
  reg [NENT-1:0] stay_ready;  // offerable next cycle if this offer stays
  reg [NENT-1:0] taken_ready;  // offerable next cycle if this offer leaves
  reg [NENT-1:0] stay_pick;
  reg [NENT-1:0] taken_pick;

  always @* begin : p_offer
    integer b;
    integer e;
    integer f;
    reg [TAG_W-1:0] rank_e;
    reg [TAG_W-1:0] rank_f;
    reg behind_offer;
    for (b = 0; b < BANKS; b = b + 1) begin
      queue_room[b] = wq_count[b*QCNT_W+:QCNT_W] < QUEUE_SPARE;
    end

    // A closing write leaves the later writes of its group to be refused.
    for (e = 0; e < NENT; e = e + 1) begin
      behind_offer = offer_last_reg & (ent_tag_reg[e*TAG_W+:TAG_W] == offer_tag_reg) &
          (ent_group_reg[e*GRP_W+:GRP_W] == offer_group_reg);
      stay_ready[e] = ent_clear[e] & ~ent_killed[e] & queue_room[ent_bank_reg[e*BANK_W+:BANK_W]];
      taken_ready[e] = stay_ready[e] & ~offer_entry_reg[e] & ~behind_offer;
    end

    for (e = 0; e < NENT; e = e + 1) begin
      stay_pick[e] = stay_ready[e];
      taken_pick[e] = taken_ready[e];
      rank_e = ent_rank[e*TAG_W+:TAG_W];
      for (f = 0; f < NENT; f = f + 1) begin
        rank_f = ent_rank[f*TAG_W+:TAG_W];
        if (f != e && ((rank_f < rank_e) || ((rank_f == rank_e) && ent_before_reg[f*NENT+e]))) begin
          if (stay_ready[f]) begin
            stay_pick[e] = 1'b0;
          end
          if (taken_ready[f]) begin
            taken_pick[e] = 1'b0;
          end
        end
      end
    end
  end

  wire [NENT-1:0] offer_entry_next = offer_taken ? taken_pick : stay_pick;

  // NEXT OFFER FIELDS
  // A one-hot pick of entry flops
  reg [TAG_W-1:0] next_tag;
  reg [GRP_W-1:0] next_group;
  reg next_last;
  reg [WORD_W-1:0] next_word;
  reg [BANK_W-1:0] next_bank;
  reg [ROW_W-1:0] next_row;
  reg [DBYTES-1:0] next_be;
  reg [DLEN-1:0] next_data;
  reg [TAG_W-1:0] drop_tag;
  reg [ERR_W-1:0] drop_code;

  always @* begin : p_pick
    integer e;
    next_tag = {TAG_W{1'b0}};
    next_group = {GRP_W{1'b0}};
    next_last = 1'b0;
    next_word = {WORD_W{1'b0}};
    next_bank = {BANK_W{1'b0}};
    next_row = {ROW_W{1'b0}};
    next_be = {DBYTES{1'b0}};
    next_data = {DLEN{1'b0}};
    drop_tag = {TAG_W{1'b0}};
    drop_code = {ERR_W{1'b0}};
    for (e = 0; e < NENT; e = e + 1) begin
      next_tag = next_tag | ({TAG_W{offer_entry_next[e]}} & ent_tag_reg[e*TAG_W+:TAG_W]);
      next_group = next_group | ({GRP_W{offer_entry_next[e]}} & ent_group_reg[e*GRP_W+:GRP_W]);
      next_last = next_last | (offer_entry_next[e] & ent_last_reg[e]);
      next_word = next_word | ({WORD_W{offer_entry_next[e]}} & ent_word_reg[e*WORD_W+:WORD_W]);
      next_bank = next_bank | ({BANK_W{offer_entry_next[e]}} & ent_bank_reg[e*BANK_W+:BANK_W]);
      next_row = next_row | ({ROW_W{offer_entry_next[e]}} & ent_row_reg[e*ROW_W+:ROW_W]);
      next_be = next_be | ({DBYTES{offer_entry_next[e]}} & ent_be_reg[e*DBYTES+:DBYTES]);
      next_data = next_data | ({DLEN{offer_entry_next[e]}} & ent_data_reg[e*DLEN+:DLEN]);
      drop_tag = drop_tag | ({TAG_W{refuse[e]}} & ent_tag_reg[e*TAG_W+:TAG_W]);
      drop_code = drop_code | ({ERR_W{refuse[e]}} & ent_code[e*ERR_W+:ERR_W]);
    end
  end

  // OFFERED WRITE
  // The holds are the only logic between flops and the lanes.
  assign wr_req = rst_n & offer_valid_reg & ~offer_hold;
  assign wr_tag = offer_tag_reg;
  assign wr_group = offer_group_reg;
  assign wr_last = offer_last_reg;
  assign wr_word = offer_word_reg;
  assign wr_bank = offer_bank_reg;
  assign wr_row = offer_row_reg;
  assign wr_age = offer_age_reg;
  assign wr_be = offer_be_reg;
  assign wr_data = offer_data_reg;

  // Refusals of a tag killed in this cycle go without a report
  assign wr_drop = rst_n & |(refuse & ~ent_killed);
  assign wr_drop_code = drop_code;
  assign wr_drop_tag = drop_tag;

  // NEXT STATE
  // A write taken by its bank queue in the kill cycle is dropped there by
  // the registered kill, so only its acceptance report is suppressed.
  wire [NENT-1:0] leave = (offer_entry_reg & {NENT{offer_taken}}) | refuse | ent_killed;
  wire accepted = offer_taken & ~kill_free[offer_tag_reg];
  reg [NENT-1:0] ent_valid_next;
  reg [NENT*NENT-1:0] ent_before_next;

  always @* begin : p_next
    integer e;
    integer f;
    ent_valid_next  = (ent_valid_reg & ~leave) | fill_sel;
    ent_before_next = ent_before_reg;
    for (e = 0; e < NENT; e = e + 1) begin
      if (fill_sel[e]) begin
        for (f = 0; f < NENT; f = f + 1) begin
          ent_before_next[e*NENT+f] = 1'b0;
          ent_before_next[f*NENT+e] = f != e;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ent_valid_reg <= {NENT{1'b0}};
      ent_before_reg <= {NENT * NENT{1'b0}};
      offer_entry_reg <= {NENT{1'b0}};
      offer_valid_reg <= 1'b0;
      accept_valid_reg <= 1'b0;
    end else begin
      ent_valid_reg <= ent_valid_next;
      ent_before_reg <= ent_before_next;
      offer_entry_reg <= offer_entry_next;
      offer_valid_reg <= |offer_entry_next;
      accept_valid_reg <= accepted;
    end
  end

  // Entry and offer payload, not reset
  always @(posedge clk) begin : p_payload
    integer e;
    for (e = 0; e < NENT; e = e + 1) begin
      if (fill_sel[e]) begin
        ent_tag_reg[e*TAG_W+:TAG_W] <= s_wr_tag;
        ent_group_reg[e*GRP_W+:GRP_W] <= s_wr_group;
        ent_last_reg[e] <= s_wr_last;
        ent_code_reg[e*ERR_W+:ERR_W] <= fill_code;
        ent_word_reg[e*WORD_W+:WORD_W] <= fill_word;
        ent_bank_reg[e*BANK_W+:BANK_W] <= fill_bank;
        ent_row_reg[e*ROW_W+:ROW_W] <= fill_row;
        ent_be_reg[e*DBYTES+:DBYTES] <= fill_be;
        ent_data_reg[e*DLEN+:DLEN] <= s_wr_data;
      end
    end
    offer_tag_reg <= next_tag;
    offer_age_reg <= next_tag - head_next;
    offer_group_reg <= next_group;
    offer_last_reg <= next_last;
    offer_word_reg <= next_word;
    offer_bank_reg <= next_bank;
    offer_row_reg <= next_row;
    offer_be_reg <= next_be;
    offer_data_reg <= next_data;
    accept_tag_reg <= offer_tag_reg;
    accept_group_reg <= offer_group_reg;
  end

  // TAGS HELD
  reg [NSLOT-1:0] held;

  always @* begin : p_busy
    integer e;
    held = {NSLOT{1'b0}};
    for (e = 0; e < NENT; e = e + 1) begin
      if (ent_valid_reg[e]) begin
        held[ent_tag_reg[e*TAG_W+:TAG_W]] = 1'b1;
      end
    end
  end

  assign busy = held;
  assign accept_valid = accept_valid_reg & rst_n;
  assign accept_tag = accept_tag_reg;
  assign accept_group = accept_group_reg;

endmodule
