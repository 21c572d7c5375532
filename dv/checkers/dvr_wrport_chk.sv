module dvr_wrport_chk #(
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
    s_wr_last,
    valid,
    older,
    closed,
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
    wr_bank,
    wr_data,
    wr_accept,
    wr_drop,
    wr_drop_tag,
    busy,
    accept_valid,
    accept_tag,
    accept_group,
    ent_valid_reg,
    ent_before_reg,
    ent_tag_reg,
    ent_group_reg,
    ent_bank_reg,
    ent_last_reg,
    ent_data_reg,
    ent_clear,
    refuse,
    fill_sel,
    offer_entry_reg
);
  `include "dvr_defs.vh"

  localparam int NENT = 4;
  localparam int KEPT = 3;
  localparam int QCNT_W = $clog2(WQ_DEPTH + 1);
  localparam int NSHADOW = 8;  // more than the stage holds, so an extra write shows
  localparam int WAIT_LIMIT = 64;

  input logic clk;
  input logic rst_n;
  input logic s_wr_valid;
  input logic s_wr_ready;
  input logic [TAG_W-1:0] s_wr_tag;
  input logic [GRP_W-1:0] s_wr_group;
  input logic [DLEN-1:0] s_wr_data;
  input logic s_wr_last;
  input logic [NSLOT-1:0] valid;
  input logic [NSLOT*NSLOT-1:0] older;
  input logic [NSLOT*NGRP-1:0] closed;
  input logic oldest_valid;
  input logic [TAG_W-1:0] oldest_tag;
  input logic [NSLOT-1:0] kill_free;
  input logic write_hold;
  input logic [NSLOT-1:0] drain_hold;
  input logic [BANKS*QCNT_W-1:0] wq_count;
  input logic wr_req;
  input logic [TAG_W-1:0] wr_tag;
  input logic [GRP_W-1:0] wr_group;
  input logic wr_last;
  input logic [BANK_W-1:0] wr_bank;
  input logic [DLEN-1:0] wr_data;
  input logic wr_accept;
  input logic wr_drop;
  input logic [TAG_W-1:0] wr_drop_tag;
  input logic [NSLOT-1:0] busy;
  input logic accept_valid;
  input logic [TAG_W-1:0] accept_tag;
  input logic [GRP_W-1:0] accept_group;
  input logic [NENT-1:0] ent_valid_reg;
  input logic [NENT*NENT-1:0] ent_before_reg;  // bit i*NENT+j: i arrived before j
  input logic [NENT*TAG_W-1:0] ent_tag_reg;
  input logic [NENT*GRP_W-1:0] ent_group_reg;
  input logic [NENT*BANK_W-1:0] ent_bank_reg;
  input logic [NENT-1:0] ent_last_reg;
  input logic [NENT*DLEN-1:0] ent_data_reg;
  input logic [NENT-1:0] ent_clear;
  input logic [NENT-1:0] refuse;
  input logic [NENT-1:0] fill_sel;
  input logic [NENT-1:0] offer_entry_reg;

  // OPEN SLOTS OLDER THAN THE KEPT WRITE
  logic [NSLOT-1:0] open;
  logic [TAG_W-1:0] kept_tag;
  logic kept_has_older;

  always_comb begin
    kept_tag = ent_tag_reg[KEPT*TAG_W+:TAG_W];
    kept_has_older = 1'b0;
    for (int s = 0; s < NSLOT; s++) begin
      open[s] = valid[s] && !(&closed[s*NGRP+:NGRP]);
      if (open[s] && older[int'(kept_tag)*NSLOT+s]) kept_has_older = 1'b1;
    end
  end

  // LEAVING WRITES
  // The refused entry, read from the stage only for its group and data
  logic refused;
  logic [GRP_W-1:0] refused_group;
  logic refused_last;
  logic [DLEN-1:0] refused_data;

  always_comb begin
    refused = wr_drop;
    refused_group = '0;
    refused_last = 1'b0;
    refused_data = '0;
    for (int e = 0; e < NENT; e++) begin
      if (refuse[e]) begin
        refused_group = ent_group_reg[e*GRP_W+:GRP_W];
        refused_last = ent_last_reg[e];
        refused_data = ent_data_reg[e*DLEN+:DLEN];
      end
    end
  end

  // SHADOW OF THE TAKEN WRITES
  // Every write taken at the port is kept here in arrival order until it is
  // accepted, refused or killed. A write that leaves must be the earliest one
  // held of its tag and group, with the same data and last flag.
  logic [NSHADOW-1:0] held_valid;
  logic [TAG_W-1:0] held_tag[NSHADOW];
  logic [GRP_W-1:0] held_group[NSHADOW];
  logic held_last[NSHADOW];
  logic [DLEN-1:0] held_data[NSHADOW];
  int held_seq[NSHADOW];
  int next_seq;
  logic lost;  // a leaving write matched no held write
  logic overflow;

  function automatic int earliest(logic [NSHADOW-1:0] present, logic [TAG_W-1:0] tag,
                                  logic [GRP_W-1:0] group);
    int found;
    found = -1;
    for (int i = 0; i < NSHADOW; i++) begin
      if (present[i] && held_tag[i] == tag && held_group[i] == group &&
          (found < 0 || held_seq[i] < held_seq[found])) begin
        found = i;
      end
    end
    return found;
  endfunction

  always_ff @(posedge clk) begin
    logic [NSHADOW-1:0] present;
    int i;
    int slot;
    if (!rst_n) begin
      held_valid <= '0;
      next_seq <= 0;
      lost <= 1'b0;
      overflow <= 1'b0;
    end else begin
      present = held_valid;
      lost <= 1'b0;
      overflow <= 1'b0;
      if (wr_req && wr_accept && !kill_free[wr_tag]) begin
        i = earliest(present, wr_tag, wr_group);
        if (i < 0 || held_last[i] != wr_last || held_data[i] != wr_data) lost <= 1'b1;
        if (i >= 0) present[i] = 1'b0;
      end
      if (refused) begin
        i = earliest(present, wr_drop_tag, refused_group);
        if (i < 0 || held_last[i] != refused_last || held_data[i] != refused_data) lost <= 1'b1;
        if (i >= 0) present[i] = 1'b0;
      end
      for (i = 0; i < NSHADOW; i++) begin
        if (present[i] && kill_free[held_tag[i]]) present[i] = 1'b0;
      end
      if (s_wr_valid && s_wr_ready && !kill_free[s_wr_tag]) begin
        slot = -1;
        for (i = NSHADOW - 1; i >= 0; i--) begin
          if (!present[i]) slot = i;
        end
        if (slot < 0) begin
          overflow <= 1'b1;
        end else begin
          present[slot] = 1'b1;
          held_tag[slot] <= s_wr_tag;
          held_group[slot] <= s_wr_group;
          held_last[slot] <= s_wr_last;
          held_data[slot] <= s_wr_data;
          held_seq[slot] <= next_seq;
          next_seq <= next_seq + 1;
        end
      end
      held_valid <= present;
    end
  end

  // WAIT OF THE STAGE'S PICK
  // An entry counts the cycles in which it is the write the stage must offer
  // next but is not on offer. That write is clear, not killed and has room,
  // and no other such entry belongs to an older instruction or to its own
  // instruction with an earlier arrival. The offer is chosen a cycle ahead,
  // so a working stage adds one cycle per change of pick, and a stage that
  // never offers its pick reaches WAIT_LIMIT. Refusals by the bank are not
  // counted because the bank serves older instructions and lower ports first.
  int clear_wait[NENT];
  logic [NSLOT-1:0] held_tags;
  logic [NENT-1:0] ent_room;
  logic [NENT-1:0] ent_ready;
  logic [NENT-1:0] ent_pick;
  logic [NENT-1:0] ent_offered;
  logic [BANKS*QCNT_W-1:0] last_count;

  always_comb begin
    for (int e = 0; e < NENT; e++) begin
      ent_room[e] =
          int'(wq_count[int'(ent_bank_reg[e*BANK_W+:BANK_W])*QCNT_W+:QCNT_W]) < WQ_DEPTH - 1;
      ent_ready[e] = ent_clear[e] && !kill_free[ent_tag_reg[e*TAG_W+:TAG_W]] && ent_room[e];
      ent_offered[e] = wr_req && offer_entry_reg[e];
    end
    for (int e = 0; e < NENT; e++) begin
      logic [TAG_W-1:0] tag;
      tag = ent_tag_reg[e*TAG_W+:TAG_W];
      ent_pick[e] = ent_ready[e];
      for (int f = 0; f < NENT; f++) begin
        logic [TAG_W-1:0] other;
        other = ent_tag_reg[f*TAG_W+:TAG_W];
        if (f != e && ent_ready[f] && (older[int'(tag)*NSLOT+int'(other)] ||
            (other == tag && ent_before_reg[f*NENT+e]))) begin
          ent_pick[e] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) last_count <= wq_count;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NENT; e++) begin
      if (!rst_n || !ent_clear[e] || !ent_room[e] ||
          (wr_req && wr_accept && wr_tag == ent_tag_reg[e*TAG_W+:TAG_W]
          && wr_group == ent_group_reg[e*GRP_W+:GRP_W])) begin
        clear_wait[e] <= 0;
      end else if (ent_pick[e] && !ent_offered[e] && clear_wait[e] < WAIT_LIMIT) begin
        clear_wait[e] <= clear_wait[e] + 1;
      end
    end
  end

  always_comb begin
    held_tags = '0;
    for (int e = 0; e < NENT; e++) begin
      if (ent_valid_reg[e]) held_tags[ent_tag_reg[e*TAG_W+:TAG_W]] = 1'b1;
    end
  end

  // ENTRIES
  a_none_lost :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !lost && !overflow);

  a_entry_count :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      $countones(held_valid) == $countones(ent_valid_reg));

  a_busy_tags :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) busy == held_tags);

  // KEPT ENTRY
  // It takes only the oldest open tag, and no older slot is open while it
  // holds a write.
  a_kept_fill :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      fill_sel[KEPT] |-> oldest_valid && s_wr_tag == oldest_tag);

  a_kept_oldest :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      ent_valid_reg[KEPT] |-> !kept_has_older);

  a_ready_pool :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      !(&ent_valid_reg[KEPT-1:0]) |-> s_wr_ready);

  // OFFER AND ACCEPTANCE
  a_offer_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      wr_req |-> !write_hold && !drain_hold[wr_tag]);

  // A write is offered only to a queue that kept a free entry after any
  // write of the cycle before.
  a_offer_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      wr_req |-> int'(last_count[int'(wr_bank)*QCNT_W+:QCNT_W]) < WQ_DEPTH - 1);

  a_accept_pulse :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      (wr_req && wr_accept && !kill_free[wr_tag]) |=> accept_valid &&
      accept_tag == $past(wr_tag) && accept_group == $past(wr_group));

  a_accept_only :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      accept_valid |-> $past(wr_req && wr_accept));

  a_clear_wait :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      clear_wait[0] < WAIT_LIMIT && clear_wait[1] < WAIT_LIMIT && clear_wait[2] < WAIT_LIMIT &&
      clear_wait[3] < WAIT_LIMIT);

endmodule

bind dvr_wrport dvr_wrport_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chk (.*);
