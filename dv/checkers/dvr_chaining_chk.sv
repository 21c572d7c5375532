module dvr_chaining_chk #(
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
    s_rd_valid,
    s_rd_tag,
    s_rd_opnd,
    rd_req,
    rd_drop,
    rd_hazard,
    rd_bank,
    rd_grant,
    wr_req,
    wr_tag,
    wr_group,
    wr_accept,
    tb_leave,
    tb_tag,
    tb_group,
    tb_last,
    xl_req,
    xl_bank
);
  `include "dvr_defs.vh"

  localparam int SKEW_SHIFT = (BANKS > WPR) ? $clog2(BANKS / WPR) : 0;
  localparam int WAIT_LIMIT = 2 * NR;
  localparam int WAIT_MAX = 255;

  input logic clk;
  input logic rst_n;
  input logic [NR-1:0] s_rd_valid;
  input logic [NR*TAG_W-1:0] s_rd_tag;
  input logic [NR*OPND_W-1:0] s_rd_opnd;
  input logic [NR-1:0] rd_req;
  input logic [NR-1:0] rd_drop;
  input logic [NR-1:0] rd_hazard;
  input logic [NR*BANK_W-1:0] rd_bank;
  input logic [NR-1:0] rd_grant;
  input logic [NW-1:0] wr_req;
  input logic [NW*TAG_W-1:0] wr_tag;
  input logic [NW*GRP_W-1:0] wr_group;
  input logic [NW-1:0] wr_accept;
  input logic [TB_DEPTH-1:0] tb_leave;
  input logic [TB_DEPTH*TAG_W-1:0] tb_tag;
  input logic [TB_DEPTH*GRP_W-1:0] tb_group;
  input logic [TB_DEPTH-1:0] tb_last;
  input logic [XL_REQS-1:0] xl_req;
  input logic [XL_REQS*BANK_W-1:0] xl_bank;

  // SCOREBOARD FLOPS
  logic [NSLOT-1:0] slot_valid;
  logic [TAG_W-1:0] head;
  logic [NSLOT*REG_W-1:0] vd_base;
  logic [NSLOT*NGRP-1:0] closed;
  logic [NSLOT*NOPND*REG_W-1:0] op_base;
  logic [NSLOT*NOPND*(GRP_W+1)-1:0] op_ptr;
  logic [NSLOT*NOPND*(GRP_W+1)-1:0] op_hi;
  logic [NSLOT-1:0] drain_hold;  // issued during the restore drain
  logic [NW-1:0] wr_last;

  assign slot_valid = u_chain.valid_reg;
  assign head = u_chain.head_reg;
  assign vd_base = u_chain.vd_base_reg;
  assign closed = u_chain.closed_reg;
  assign op_base = u_chain.op_base_reg;
  assign op_ptr = u_chain.op_ptr_reg;
  assign op_hi = u_chain.op_hi_reg;
  assign wr_last = u_chain.wr_last;
  assign drain_hold = u_chain.drain_hold;

  // BANK MAP
  function automatic int bank_of(int word);
    int digits;
    int skew;
    digits = (word / WPR) >> SKEW_SHIFT;
    skew   = 0;
    for (int d = 0; d < REG_W; d++) begin
      skew += digits % BANKS;
      digits /= BANKS;
    end
    return (word + skew) % BANKS;
  endfunction

  // READ REQUESTS
  // A read is arbitrated as a read of its operand's next group, whatever
  // group it names, and an operand read to its end waits on nothing.
  int req_rank[NR];
  int req_word[NR];
  int req_bank[NR];
  logic [NR-1:0] req_checked;
  logic [NR-1:0] req_blocked;
  logic [NR-1:0] req_at_end;

  always_comb begin
    for (int p = 0; p < NR; p++) begin
      logic [TAG_W-1:0] tag;
      logic [TAG_W-1:0] rank;
      int operand;
      int base;
      int ptr;
      tag = s_rd_tag[p*TAG_W+:TAG_W];
      rank = tag - head;
      operand = int'(tag) * NOPND + int'(s_rd_opnd[p*OPND_W+:OPND_W]);
      base = int'(op_base[operand*REG_W+:REG_W]);
      ptr = int'(op_ptr[operand*(GRP_W+1)+:(GRP_W+1)]);
      req_rank[p] = int'(rank);
      req_word[p] = base * WPR + ptr;
      req_bank[p] = bank_of(req_word[p]);
      req_at_end[p] = ptr >= int'(op_hi[operand*(GRP_W+1)+:(GRP_W+1)]);
      req_checked[p] = s_rd_valid[p] && !rd_drop[p];

      // An older slot blocks the read while the word lies in its
      // destination group and is not yet closed.
      req_blocked[p] = drain_hold[tag];
      for (int s = 0; s < NSLOT; s++) begin
        logic [TAG_W-1:0] slot_rank;
        int offset;
        slot_rank = TAG_W'(s) - head;
        offset = req_word[p] - int'(vd_base[s*REG_W+:REG_W]) * WPR;
        if (slot_valid[s] && (slot_rank < rank) && (offset >= 0) && (offset < NGRP) &&
            !req_at_end[p]) begin
          if (!closed[s*NGRP+offset]) begin
            req_blocked[p] = 1'b1;
          end
        end
      end
    end
  end

  // WAIT COUNTERS
  // Kept here rather than read from the arbiter, so a broken counter there
  // shows up as a wrong grant.
  int wait_cycles[NR];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NR; p++) begin
      if (!rst_n || !rd_req[p] || rd_grant[p]) begin
        wait_cycles[p] <= 0;
      end else if (wait_cycles[p] < WAIT_MAX) begin
        wait_cycles[p] <= wait_cycles[p] + 1;
      end
    end
  end

  // BANK WINNERS
  logic [NR-1:0] urgent;
  logic [NR*NR-1:0] beaten_by;
  logic [NR*NR-1:0] beaten_urgent_by;

  always_comb begin
    for (int p = 0; p < NR; p++) begin
      urgent[p] = wait_cycles[p] >= NR;
    end
    for (int p = 0; p < NR; p++) begin
      for (int q = 0; q < NR; q++) begin
        logic rival;
        logic first_in_age;
        logic longer_wait;
        rival = (q != p) && rd_req[q] && rd_grant[q] && (req_bank[q] == req_bank[p]);
        first_in_age = (req_rank[q] < req_rank[p]) || ((req_rank[q] == req_rank[p]) && (q < p));
        longer_wait = (wait_cycles[q] > wait_cycles[p]) ||
            ((wait_cycles[q] == wait_cycles[p]) && first_in_age);
        beaten_by[p*NR+q] = rival && (urgent[q] || first_in_age);
        beaten_urgent_by[p*NR+q] = rival && urgent[q] && longer_wait;
      end
    end
  end

  // SAVES
  // Every lane takes the same save decisions, so lane 0 stands for all
  logic [BANKS-1:0] save_won;
  assign save_won = g_lane[0].u_lane.save_win;

  // CROSS-LANE BANKS
  // The cross-lane port's request takes its banks ahead of every read port
  logic [BANKS-1:0] xl_named;

  always_comb begin
    xl_named = '0;
    for (int k = 0; k < XL_REQS; k++) begin
      if (xl_req[k]) begin
        xl_named[xl_bank[k*BANK_W+:BANK_W]] = 1'b1;
      end
    end
  end

  // CLOSING ACCEPTS
  // A write closes its group when it enters its bank queue, not at its
  // handshake, and a dependent read can be granted in the next cycle.
  logic [NSLOT*NGRP-1:0] closing;

  always_comb begin
    closing = '0;
    for (int p = 0; p < NW; p++) begin
      if (wr_req[p] && wr_accept[p] && wr_last[p]) begin
        closing[{wr_tag[p*TAG_W+:TAG_W], wr_group[p*GRP_W+:GRP_W]}] = 1'b1;
      end
    end
    for (int e = 0; e < TB_DEPTH; e++) begin
      if (tb_leave[e] && tb_last[e]) begin
        closing[{tb_tag[e*TAG_W+:TAG_W], tb_group[e*GRP_W+:GRP_W]}] = 1'b1;
      end
    end
  end

  // SHARED WORDS
  // A read of the word that a granted read of another operand takes is
  // granted with it, unless a lower port reads its operand as well.
  logic [NR-1:0] req_twin;
  logic [NR-1:0] req_rides;

  always_comb begin
    for (int p = 0; p < NR; p++) begin
      req_twin[p] = 1'b0;
      for (int q = 0; q < p; q++) begin
        if (s_rd_valid[q] && s_rd_tag[q*TAG_W+:TAG_W] == s_rd_tag[p*TAG_W+:TAG_W] &&
            s_rd_opnd[q*OPND_W+:OPND_W] == s_rd_opnd[p*OPND_W+:OPND_W]) begin
          req_twin[p] = 1'b1;
        end
      end
    end
    for (int p = 0; p < NR; p++) begin
      req_rides[p] = 1'b0;
      for (int q = 0; q < NR; q++) begin
        if (q != p && rd_req[q] && rd_grant[q] && !req_twin[q] && !req_at_end[q] &&
            req_word[q] == req_word[p] &&
            {s_rd_tag[q*TAG_W+:TAG_W], s_rd_opnd[q*OPND_W+:OPND_W]} !=
            {s_rd_tag[p*TAG_W+:TAG_W], s_rd_opnd[p*OPND_W+:OPND_W]}) begin
          req_rides[p] = 1'b1;
        end
      end
    end
  end

  // ELIGIBILITY
  for (genvar p = 0; p < NR; p++) begin : g_rd
    a_rd_eligible :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rd_req[p] == (req_checked[p] && !req_blocked[p]));

    a_rd_held_by_raw :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rd_hazard[p] == (req_checked[p] && req_blocked[p]));

    a_rd_bank :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rd_req[p] && !req_at_end[p] |-> int'(rd_bank[p*BANK_W+:BANK_W]) == req_bank[p]);

    // GRANT
    // A save of an older tag, never an urgent one, and the cross-lane port
    // can also take the bank
    a_rd_lost_bank :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rd_req[p] && !rd_grant[p] |->
        |beaten_by[p*NR+:NR] || save_won[req_bank[p]] || xl_named[req_bank[p]]);

    a_rd_shared :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rd_req[p] && !req_at_end[p] && !req_twin[p] && req_rides[p] |-> rd_grant[p]);

    a_rd_urgent_first :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rd_req[p] && !rd_grant[p] && urgent[p] |-> |beaten_urgent_by[p*NR+:NR]);

    a_rd_wait_bound :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) wait_cycles[p] < WAIT_LIMIT);
  end

  // CLOSED BITMAP
  // A slot that stays in flight gains exactly the groups closed by the
  // previous cycle's accepts, so RAW clears in the cycle after the accept.
  for (genvar s = 0; s < NSLOT; s++) begin : g_slot
    a_closed_follows_accepts :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        slot_valid[s] ##1 slot_valid[s] |->
        closed[s*NGRP+:NGRP] == $past(
        closed[s*NGRP+:NGRP] | closing[s*NGRP+:NGRP]
    ));
  end

endmodule

bind dvr_top dvr_chaining_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chaining_chk (.*);
