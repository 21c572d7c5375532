module tb #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
);

  `include "dvr_defs.vh"

  localparam int NOPS = NSLOT * NOPND;
  localparam int CYCLES = 6000;
  localparam int WATCHDOG = CYCLES + 100;
  localparam int MAX_ERRORS = 10;
  localparam int MIN_HITS = 50;

  // DEVICE PORTS
  logic clk = 1'b0;
  logic [NOPS*WORD_W-1:0] op_word;
  logic [NOPS*WORD_W-1:0] op_after_word;
  logic [NOPND*WORD_W-1:0] iss_word;
  logic [NSLOT-1:0] valid;
  logic [NSLOT*NSLOT-1:0] older;
  logic [NSLOT*REG_W-1:0] vd_base;
  logic [NSLOT*NGRP-1:0] closed;
  logic [NW*WORD_W-1:0] wr_word;
  logic [NW*TAG_W-1:0] wr_tag;
  logic [NW-1:0] wr_last;
  logic [NW-1:0] wr_close;
  logic [TB_DEPTH*WORD_W-1:0] tb_word;
  logic [TB_DEPTH*TAG_W-1:0] tb_tag;
  logic [TB_DEPTH-1:0] tb_valid;
  logic [TB_DEPTH-1:0] tb_last;
  logic [TB_DEPTH-1:0] tb_leave;
  logic [NOPS-1:0] ready_stay;
  logic [NOPS-1:0] ready_take;
  logic [NOPND-1:0] ready_issue;

  dvr_ready #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) dut (
      .op_word(op_word),
      .op_after_word(op_after_word),
      .iss_word(iss_word),
      .valid(valid),
      .older(older),
      .vd_base(vd_base),
      .closed(closed),
      .wr_word(wr_word),
      .wr_tag(wr_tag),
      .wr_last(wr_last),
      .wr_close(wr_close),
      .tb_word(tb_word),
      .tb_tag(tb_tag),
      .tb_valid(tb_valid),
      .tb_last(tb_last),
      .tb_leave(tb_leave),
      .ready_stay(ready_stay),
      .ready_take(ready_take),
      .ready_issue(ready_issue)
  );

  always #5 clk = ~clk;

  // FAILURES
  int errors = 0;
  int cycle = 0;

  task automatic fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL tb_ready: %0d errors", errors);
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "FAIL tb_ready: watchdog after %0d cycles", WATCHDOG);
  end

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // REFERENCE STATE
  // Age is a rank per slot and destinations are lists of register words, so
  // the model shares none of the unit's bit-vector arithmetic.
  bit m_valid[NSLOT];
  int m_rank[NSLOT];
  int m_base[NSLOT];
  bit m_closed[NSLOT][NGRP];
  int m_op_word[NSLOT][NOPND];
  int m_after_word[NSLOT][NOPND];
  int m_iss_word[NOPND];
  bit m_wr_close[NW];
  bit m_wr_last[NW];
  int m_wr_tag[NW];
  int m_wr_word[NW];
  bit m_tb_leave[TB_DEPTH];
  bit m_tb_valid[TB_DEPTH];
  bit m_tb_last[TB_DEPTH];
  int m_tb_tag[TB_DEPTH];
  int m_tb_word[TB_DEPTH];

  // COVERAGE
  int n_ready[3][2];
  int n_rescued = 0;  // blocked by the flops, cleared by a closer
  int n_blocked_in_group = 0;
  int n_outside = 0;  // older open slot, word outside its group

  // Position of word in the group of slot s, or -1 when outside. Groups wrap
  // past the last register.
  function automatic int group_index(int s, int word);
    int offset = word - m_base[s] * WPR;
    while (offset < 0) offset += NWORD;
    return (offset < NGRP) ? offset : -1;
  endfunction

  function automatic bit closes_now(int s, int word);
    for (int p = 0; p < NW; p++) begin
      if (m_wr_close[p] && m_wr_last[p] && m_wr_tag[p] == s && m_wr_word[p] == word) return 1'b1;
    end
    for (int e = 0; e < TB_DEPTH; e++) begin
      if (m_tb_leave[e] && m_tb_valid[e] && m_tb_last[e] && m_tb_tag[e] == s &&
          m_tb_word[e] == word)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reader -1 is a new issue, younger than every valid slot.
  function automatic bit is_older(int s, int reader);
    if (!m_valid[s]) return 1'b0;
    if (reader < 0) return 1'b1;
    return m_rank[s] < m_rank[reader];
  endfunction

  function automatic bit expect_clear(int reader, int word);
    bit stale = 1'b0;
    bit rescued = 1'b0;
    for (int s = 0; s < NSLOT; s++) begin
      int index;
      if (!is_older(s, reader)) continue;
      index = group_index(s, word);
      if (index < 0) begin
        n_outside++;
        continue;
      end
      if (m_closed[s][index]) continue;
      n_blocked_in_group++;
      if (closes_now(s, word)) rescued = 1'b1;
      else stale = 1'b1;
    end
    if (!stale && rescued) n_rescued++;
    return !stale;
  endfunction

  // STIMULUS
  function automatic int pick_word();
    int s;
    int index;
    if (chance(35)) return $urandom_range(NWORD - 1);
    s = $urandom_range(NSLOT - 1);
    if (chance(15)) index = NGRP + $urandom_range(1);
    else if (chance(15)) index = NGRP - 1;
    else index = $urandom_range(NGRP - 1);
    return (m_base[s] * WPR + index) % NWORD;
  endfunction

  // A closer often carries a checked word and the tag of a slot that holds it.
  function automatic void pick_closer(output int tag, output int word);
    int reader = $urandom_range(NSLOT - 1);
    int operand = $urandom_range(NOPND - 1);
    int source = $urandom_range(3);
    case (source)
      0: word = m_op_word[reader][operand];
      1: word = m_after_word[reader][operand];
      2: word = m_iss_word[operand];
      default: word = pick_word();
    endcase
    tag = $urandom_range(NSLOT - 1);
    if (chance(70)) begin
      for (int tries = 0; tries < 16; tries++) begin
        int s = $urandom_range(NSLOT - 1);
        if (group_index(s, word) >= 0) begin
          tag = s;
          break;
        end
      end
    end
  endfunction

  function automatic void shuffle_ranks();
    int order[NSLOT];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) m_rank[order[i]] = i;
  endfunction

  function automatic void randomize_state();
    int density = $urandom_range(100);
    for (int s = 0; s < NSLOT; s++) begin
      int mode = $urandom_range(3);
      int align = chance(50) ? 1 << $urandom_range(3) : 1;
      m_valid[s] = $urandom_range(99) < density;
      m_base[s]  = $urandom_range(NREGS - 1) / align * align;
      for (int i = 0; i < NGRP; i++) begin
        case (mode)
          0: m_closed[s][i] = 1'b0;
          1: m_closed[s][i] = 1'b1;
          2: m_closed[s][i] = chance(50);
          default: m_closed[s][i] = chance(90);
        endcase
      end
    end
    shuffle_ranks();

    for (int t = 0; t < NSLOT; t++) begin
      for (int o = 0; o < NOPND; o++) begin
        m_op_word[t][o] = pick_word();
        m_after_word[t][o] = chance(60) ? (m_op_word[t][o] + 1) % NWORD : pick_word();
      end
    end
    for (int o = 0; o < NOPND; o++) m_iss_word[o] = pick_word();

    for (int p = 0; p < NW; p++) begin
      m_wr_close[p] = chance(60);
      m_wr_last[p]  = chance(60);
      pick_closer(m_wr_tag[p], m_wr_word[p]);
    end
    for (int e = 0; e < TB_DEPTH; e++) begin
      m_tb_leave[e] = chance(40);
      m_tb_valid[e] = chance(70);
      m_tb_last[e]  = chance(60);
      pick_closer(m_tb_tag[e], m_tb_word[e]);
    end
  endfunction

  task automatic drive();
    for (int s = 0; s < NSLOT; s++) begin
      valid[s] = m_valid[s];
      vd_base[s*REG_W+:REG_W] = REG_W'(m_base[s]);
      for (int i = 0; i < NGRP; i++) closed[s*NGRP+i] = m_closed[s][i];
    end
    for (int t = 0; t < NSLOT; t++) begin
      for (int s = 0; s < NSLOT; s++) older[t*NSLOT+s] = is_older(s, t);
      for (int o = 0; o < NOPND; o++) begin
        op_word[(t*NOPND+o)*WORD_W+:WORD_W] = WORD_W'(m_op_word[t][o]);
        op_after_word[(t*NOPND+o)*WORD_W+:WORD_W] = WORD_W'(m_after_word[t][o]);
      end
    end
    for (int o = 0; o < NOPND; o++) iss_word[o*WORD_W+:WORD_W] = WORD_W'(m_iss_word[o]);
    for (int p = 0; p < NW; p++) begin
      wr_close[p] = m_wr_close[p];
      wr_last[p] = m_wr_last[p];
      wr_tag[p*TAG_W+:TAG_W] = TAG_W'(m_wr_tag[p]);
      wr_word[p*WORD_W+:WORD_W] = WORD_W'(m_wr_word[p]);
    end
    for (int e = 0; e < TB_DEPTH; e++) begin
      tb_leave[e] = m_tb_leave[e];
      tb_valid[e] = m_tb_valid[e];
      tb_last[e] = m_tb_last[e];
      tb_tag[e*TAG_W+:TAG_W] = TAG_W'(m_tb_tag[e]);
      tb_word[e*WORD_W+:WORD_W] = WORD_W'(m_tb_word[e]);
    end
  endtask

  // COMPARE
  task automatic compare(int kind, string name, int reader, int operand, int word, bit seen);
    bit expected = expect_clear(reader, word);
    n_ready[kind][expected]++;
    if (seen !== expected)
      fail($sformatf(
           "%s slot %0d operand %0d word %0d: expected %0b, seen %0b",
           name,
           reader,
           operand,
           word,
           expected,
           seen
           ));
  endtask

  task automatic check();
    for (int t = 0; t < NSLOT; t++) begin
      for (int o = 0; o < NOPND; o++) begin
        compare(0, "ready_stay", t, o, m_op_word[t][o], ready_stay[t*NOPND+o]);
        compare(1, "ready_take", t, o, m_after_word[t][o], ready_take[t*NOPND+o]);
      end
    end
    for (int o = 0; o < NOPND; o++) compare(2, "ready_issue", -1, o, m_iss_word[o], ready_issue[o]);
  endtask

  // MAIN LOOP
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      randomize_state();
      drive();
      #1;
      check();
    end

    $display("stay %0d/%0d take %0d/%0d issue %0d/%0d (clear/blocked)", n_ready[0][1],
             n_ready[0][0], n_ready[1][1], n_ready[1][0], n_ready[2][1], n_ready[2][0]);
    $display("rescued by a closer %0d, open in group %0d, outside group %0d", n_rescued,
             n_blocked_in_group, n_outside);
    for (int k = 0; k < 3; k++) begin
      if (n_ready[k][0] < MIN_HITS || n_ready[k][1] < MIN_HITS) begin
        $error("readiness kind %0d not seen both ways", k);
        errors++;
      end
    end
    if (n_rescued < MIN_HITS) begin
      $error("closers cleared only %0d checks", n_rescued);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL tb_ready: %0d errors", errors);
    $display("PASS ready VLEN %0d LANES %0d NREGS %0d NW %0d", VLEN, LANES, NREGS, NW);
    $finish;
  end

endmodule
