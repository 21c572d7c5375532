module dvr_chain_chk #(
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
    s_iss_valid,
    s_iss_ready,
    rd_req,
    rd_drop,
    rd_hazard,
    rd_late,
    rd_grant,
    wr_tag,
    wr_req,
    wr_drop,
    wr_accept,
    wr_word,
    ld_valid,
    ld_tag,
    ld_push,
    ld_drop,
    ld_tag_ready,
    tb_free,
    tb_valid,
    tb_alloc,
    tb_tag,
    tb_clear,
    tb_leave,
    tb_word,
    valid_reg,
    load_reg,
    committed_reg,
    closed_reg,
    expected_reg,
    head_reg,
    spec_reg,
    s_kill_valid,
    s_kill_ready,
    s_kill_tag,
    kill_take,
    kill_free,
    kill_valid,
    kill_set,
    write_hold,
    wr_save,
    ld_save,
    oldest_valid_reg,
    oldest_tag_reg
);

  `include "dvr_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_iss_valid;
  input logic s_iss_ready;
  input logic [NR-1:0] rd_req;
  input logic [NR-1:0] rd_drop;
  input logic [NR-1:0] rd_hazard;
  input logic [NR-1:0] rd_late;
  input logic [NR-1:0] rd_grant;
  input logic [NW*TAG_W-1:0] wr_tag;
  input logic [NW-1:0] wr_req;
  input logic [NW-1:0] wr_drop;
  input logic [NW-1:0] wr_accept;
  input logic [NW*WORD_W-1:0] wr_word;
  input logic ld_valid;
  input logic [TAG_W-1:0] ld_tag;
  input logic ld_push;
  input logic ld_drop;
  input logic [NSLOT-1:0] ld_tag_ready;
  input logic [3:0] tb_free;
  input logic [TB_DEPTH-1:0] tb_valid;
  input logic [TB_DEPTH-1:0] tb_alloc;
  input logic [TB_DEPTH*TAG_W-1:0] tb_tag;
  input logic [TB_DEPTH-1:0] tb_clear;
  input logic [TB_DEPTH-1:0] tb_leave;
  input logic [TB_DEPTH*WORD_W-1:0] tb_word;
  input logic [NSLOT-1:0] valid_reg;
  input logic [NSLOT-1:0] load_reg;
  input logic [NSLOT-1:0] committed_reg;
  input logic [NSLOT*NGRP-1:0] closed_reg;
  input logic [TAG_W-1:0] expected_reg;
  input logic [TAG_W-1:0] head_reg;
  input logic [NSLOT-1:0] spec_reg;
  input logic s_kill_valid;
  input logic s_kill_ready;
  input logic [TAG_W-1:0] s_kill_tag;
  input logic kill_take;
  input logic [NSLOT-1:0] kill_free;
  input logic kill_valid;
  input logic [NSLOT-1:0] kill_set;
  input logic write_hold;
  input logic [NW-1:0] wr_save;
  input logic ld_save;
  input logic oldest_valid_reg;
  input logic [TAG_W-1:0] oldest_tag_reg;

  // SLOT WINDOW
  // Every slot in flight lies between head and the expected tag, and head
  // itself is in flight unless nothing is.
  logic [TAG_W-1:0] window;
  logic [NSLOT-1:0] in_window;

  always_comb begin
    window = expected_reg - head_reg;
    for (int t = 0; t < NSLOT; t++) begin
      logic [TAG_W-1:0] rank;
      rank = TAG_W'(t) - head_reg;
      in_window[t] = (rank < window) || (window == '0 && valid_reg[head_reg]);
    end
  end

  // OLDEST OPEN TAG
  // Found by walking the ranks from head, independently of the unit.
  logic oldest_found;
  logic [TAG_W-1:0] oldest_tag;

  always_comb begin
    oldest_found = 1'b0;
    oldest_tag   = '0;
    for (int r = 0; r < NSLOT; r++) begin
      logic [TAG_W-1:0] t;
      t = head_reg + TAG_W'(r);
      if (!oldest_found && valid_reg[t] && !(&closed_reg[t*NGRP+:NGRP])) begin
        oldest_found = 1'b1;
        oldest_tag   = t;
      end
    end
  end

  // LOAD TAG READINESS
  // Walking the ranks from head, a tag is ready while the free entries
  // outnumber those kept for the open loads met before it: three for the
  // first and one for each other.
  logic [NSLOT-1:0] ready_rule;

  always_comb begin
    int open_seen;
    int kept;
    open_seen  = 0;
    ready_rule = '0;
    for (int r = 0; r < NSLOT; r++) begin
      logic [TAG_W-1:0] t;
      t = head_reg + TAG_W'(r);
      kept = (open_seen > 0) ? open_seen + 2 : 0;
      ready_rule[t] = valid_reg[t] && (int'(tb_free) > kept);
      if (valid_reg[t] && load_reg[t] && !(&closed_reg[t*NGRP+:NGRP])) open_seen++;
    end
  end

  // OLDEST OPEN TAG SHOWN
  // The flop follows the closing writes a cycle late, so it may still name
  // a slot that has just closed, but never one with an open slot older.
  logic shown_has_older;

  always_comb begin
    shown_has_older = 1'b0;
    for (int s = 0; s < NSLOT; s++) begin
      if (valid_reg[s] && !(&closed_reg[s*NGRP+:NGRP]) &&
          TAG_W'(TAG_W'(s) - head_reg) < TAG_W'(oldest_tag_reg - head_reg)) begin
        shown_has_older = 1'b1;
      end
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_iss_ready && rd_req == '0 && rd_drop == '0 && wr_req == '0 && wr_drop == '0 &&
      !ld_push && !ld_drop && ld_tag_ready == '0);

  a_reset_tb_clear :
  assert property (@(posedge clk) !rst_n |=> tb_clear == '0);

  // ISSUE ORDER
  a_issue_free_slot :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      s_iss_valid && s_iss_ready |-> !valid_reg[expected_reg]);

  a_issue_in_order :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      s_iss_valid && s_iss_ready && !kill_take |=> expected_reg == $past(
      expected_reg
  ) + 1'b1 && valid_reg[$past(
      expected_reg
  )]);

  a_expected_holds :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      rst_n && !(s_iss_valid && s_iss_ready) && !kill_take |=> expected_reg == $past(
      expected_reg
  ));

  a_head_in_flight :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) valid_reg != '0 |-> valid_reg[head_reg]);

  a_head_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      valid_reg == '0 |-> head_reg == expected_reg);

  a_in_window :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (valid_reg & ~in_window) == '0);

  // LOAD PROGRESS
  a_oldest_load_progress :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      oldest_found && tb_free != 4'd0 |-> ld_tag_ready[oldest_tag]);

  a_oldest_shown :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) oldest_found |-> oldest_valid_reg);

  a_oldest_no_older_open :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) oldest_valid_reg |-> !shown_has_older);

  a_ld_tag_ready_in_flight :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (ld_tag_ready & ~valid_reg) == '0);

  a_ld_tag_ready_rule :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) ld_tag_ready == ready_rule);

  a_ld_push_ready :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      ld_push |-> ld_valid && ld_tag_ready[ld_tag] && !ld_drop);

  a_ld_drop_valid :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) ld_drop |-> ld_valid);

  // TRANSFER BUFFER FLAGS
  logic push_in_flight;

  always_comb push_in_flight = ld_push && valid_reg[ld_tag];

  // A faulting tag's kept entries outlive its slot and are flagged as well.
  for (genvar e = 0; e < TB_DEPTH; e++) begin : g_tb
    a_tb_clear_late :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tb_clear[e] |-> $past(
        (tb_alloc[e] && push_in_flight) || (tb_valid[e] && !tb_alloc[e] && !tb_leave[e])
    ));

    a_tb_leave_clear :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tb_leave[e] |-> tb_valid[e] && tb_clear[e]);

    for (genvar f = e + 1; f < TB_DEPTH; f++) begin : g_pair
      a_tb_one_leave_per_word :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          tb_leave[e] && tb_leave[f] |->
          tb_word[e*WORD_W+:WORD_W] != tb_word[f*WORD_W+:WORD_W]);
    end
  end

  // READ PORTS
  for (genvar p = 0; p < NR; p++) begin : g_rd
    a_req_drop_exclusive :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(
        {rd_req[p], rd_drop[p], rd_hazard[p]}
    ));

    a_grant_has_request :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) rd_grant[p] |-> rd_req[p] || rd_drop[p]);

    a_late_arbitrated :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) rd_late[p] |-> rd_req[p] || rd_hazard[p]);
  end

  // WRITE PORTS
  for (genvar p = 0; p < NW; p++) begin : g_wr
    a_accept_has_request :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) wr_accept[p] |-> wr_req[p]);

    for (genvar q = p + 1; q < NW; q++) begin : g_pair
      a_one_writer_per_word :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          wr_accept[p] && wr_accept[q] && wr_word[p*WORD_W+:WORD_W] == wr_word[q*WORD_W+:WORD_W]
          |-> wr_tag[p*TAG_W+:TAG_W] == wr_tag[q*TAG_W+:TAG_W]);
    end

    for (genvar e = 0; e < TB_DEPTH; e++) begin : g_tb
      a_one_writer_per_word_tb :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          wr_accept[p] && tb_leave[e] && wr_word[p*WORD_W+:WORD_W] == tb_word[e*WORD_W+:WORD_W]
          |-> wr_tag[p*TAG_W+:TAG_W] == tb_tag[e*TAG_W+:TAG_W]);
    end
  end

  // KILL
  // A kill is taken only while none is recorded, frees T and every younger
  // slot, and holds the writes and the buffer until the rollback ends.
  a_no_issue_with_kill :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) s_kill_valid |-> !s_iss_ready);

  a_kill_ready_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) kill_valid |-> !s_kill_ready);

  a_kill_taken :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      kill_take |-> s_kill_valid && s_kill_ready && valid_reg[s_kill_tag] &&
      !committed_reg[s_kill_tag] && spec_reg[s_kill_tag] && kill_free[s_kill_tag]);

  a_kill_expects_tag :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      kill_take |=> kill_valid && (expected_reg == $past(
      s_kill_tag
  )) && ((valid_reg & kill_set) == '0));

  logic [NSLOT-1:0] not_older;

  always_comb begin
    for (int t = 0; t < NSLOT; t++) begin
      not_older[t] = valid_reg[t] && (TAG_W'(t - head_reg) >= TAG_W'(s_kill_tag - head_reg));
    end
  end

  a_kill_frees_younger :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      kill_take |-> (kill_free & valid_reg) == not_older);

  // The buffer flags take the hold a cycle later, and the lanes gate their
  // nominees with the kill for the cycles in between.
  a_hold_writes :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) write_hold |-> wr_req == '0);

  a_hold_flags :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) write_hold |=> tb_clear == '0);

  a_hold_after_kill :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) kill_valid |-> write_hold);

  // SAVE FLAGS
  for (genvar p = 0; p < NW; p++) begin : g_save
    a_save_speculative :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        wr_save[p] |-> valid_reg[wr_tag[p*TAG_W+:TAG_W]] && spec_reg[wr_tag[p*TAG_W+:TAG_W]] &&
        !committed_reg[wr_tag[p*TAG_W+:TAG_W]]);
  end

  a_ld_save_speculative :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      ld_save |-> valid_reg[ld_tag] && spec_reg[ld_tag] && !committed_reg[ld_tag]);

  // SLOT LIFE
  for (genvar s = 0; s < NSLOT; s++) begin : g_slot
    a_closed_never_clears :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rst_n && valid_reg[s] ##1 valid_reg[s] |->
        (closed_reg[s*NGRP+:NGRP] & $past(
        closed_reg[s*NGRP+:NGRP]
    )) == $past(
        closed_reg[s*NGRP+:NGRP]
    ));

    a_retire_committed :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rst_n && valid_reg[s] ##1 !valid_reg[s] |-> $past(
        committed_reg[s] || kill_free[s]
    ));

    a_commit_holds :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rst_n && valid_reg[s] && committed_reg[s] ##1 valid_reg[s] |-> committed_reg[s]);
  end

endmodule

bind dvr_chain dvr_chain_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chk (.*);
