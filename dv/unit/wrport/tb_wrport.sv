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

  localparam int PTR_W = GRP_W + 1;
  localparam int NOPS = NSLOT * NOPND;
  localparam int BYTE_W = VL_W + 3;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 100;
  localparam int MAX_ERRORS = 10;
  localparam int MIN_HITS = 20;
  localparam int POOL = 3;
  localparam int QCNT_W = $clog2(WQ_DEPTH + 1);
  localparam int SKEW_SHIFT = (BANKS > WPR) ? $clog2(BANKS / WPR) : 0;

  // DEVICE PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_wr_valid;
  logic s_wr_ready;
  logic [TAG_W-1:0] s_wr_tag;
  logic [GRP_W-1:0] s_wr_group;
  logic [DLEN-1:0] s_wr_data;
  logic [DBYTES-1:0] s_wr_elem_en;
  logic s_wr_last;
  logic [NSLOT-1:0] valid;
  logic [NSLOT*NSLOT-1:0] older;
  logic [NSLOT*TAG_W-1:0] rank;
  logic [TAG_W-1:0] head_next;
  logic [NSLOT-1:0] vd_en;
  logic [NSLOT*REG_W-1:0] vd_base;
  logic [NSLOT*3-1:0] vd_eew;
  logic [NSLOT*PTR_W-1:0] vd_lo;
  logic [NSLOT*PTR_W-1:0] vd_hi;
  logic [NSLOT*BYTE_W-1:0] vd_byte_lo;
  logic [NSLOT*BYTE_W-1:0] vd_byte_hi;
  logic [NSLOT*NGRP-1:0] closed;
  logic [NOPS-1:0] op_war;
  logic [NOPS*REG_W-1:0] op_base;
  logic [NOPS*PTR_W-1:0] op_ptr;
  logic [NOPS*PTR_W-1:0] op_hi;
  logic oldest_valid;
  logic [TAG_W-1:0] oldest_tag;
  logic [NSLOT-1:0] kill_free;
  logic write_hold;
  logic [NSLOT-1:0] drain_hold;
  logic [BANKS*QCNT_W-1:0] wq_count;
  logic wr_req;
  logic [TAG_W-1:0] wr_tag;
  logic [GRP_W-1:0] wr_group;
  logic wr_last;
  logic [WORD_W-1:0] wr_word;
  logic [BANK_W-1:0] wr_bank;
  logic [ROW_W-1:0] wr_row;
  logic [TAG_W-1:0] wr_age;
  logic [DBYTES-1:0] wr_be;
  logic [DLEN-1:0] wr_data;
  logic wr_accept;
  logic wr_drop;
  logic [ERR_W-1:0] wr_drop_code;
  logic [TAG_W-1:0] wr_drop_tag;
  logic [NSLOT-1:0] busy;
  logic accept_valid;
  logic [TAG_W-1:0] accept_tag;
  logic [GRP_W-1:0] accept_group;

  dvr_wrport #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_wr_valid(s_wr_valid),
      .s_wr_ready(s_wr_ready),
      .s_wr_tag(s_wr_tag),
      .s_wr_group(s_wr_group),
      .s_wr_data(s_wr_data),
      .s_wr_elem_en(s_wr_elem_en),
      .s_wr_last(s_wr_last),
      .valid(valid),
      .older(older),
      .rank(rank),
      .head_next(head_next),
      .vd_en(vd_en),
      .vd_base(vd_base),
      .vd_eew(vd_eew),
      .vd_lo(vd_lo),
      .vd_hi(vd_hi),
      .vd_byte_lo(vd_byte_lo),
      .vd_byte_hi(vd_byte_hi),
      .vd_mask({NSLOT * GRP_W{1'b1}}),
      .closed(closed),
      .op_war(op_war),
      .op_base(op_base),
      .op_ptr(op_ptr),
      .op_hi(op_hi),
      .oldest_valid(oldest_valid),
      .oldest_tag(oldest_tag),
      .kill_free(kill_free),
      .write_hold(write_hold),
      .drain_hold(drain_hold),
      .wq_count(wq_count),
      .wr_req(wr_req),
      .wr_tag(wr_tag),
      .wr_group(wr_group),
      .wr_last(wr_last),
      .wr_word(wr_word),
      .wr_bank(wr_bank),
      .wr_row(wr_row),
      .wr_age(wr_age),
      .wr_be(wr_be),
      .wr_data(wr_data),
      .wr_accept(wr_accept),
      .wr_drop(wr_drop),
      .wr_drop_code(wr_drop_code),
      .wr_drop_tag(wr_drop_tag),
      .busy(busy),
      .accept_valid(accept_valid),
      .accept_tag(accept_tag),
      .accept_group(accept_group)
  );

  always #5 clk = ~clk;

  // FAILURES
  int errors = 0;
  int cycle = 0;

  task automatic fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL tb_wrport: %0d errors", errors);
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "FAIL tb_wrport: watchdog after %0d cycles", WATCHDOG);
  end

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // REFERENCE SLOTS
  // Tags are issued in order from the expected tag, and the rank of a tag
  // is its distance from the oldest one in flight.
  bit m_valid[NSLOT];
  int m_head;
  int m_expected;
  bit m_vd_en[NSLOT];
  int m_base[NSLOT];
  int m_eew[NSLOT];
  int m_lo[NSLOT];
  int m_hi[NSLOT];
  int m_byte_lo[NSLOT];
  int m_byte_hi[NSLOT];
  bit m_closed[NSLOT][NGRP];
  bit m_op_war[NOPS];
  int m_op_base[NOPS];
  int m_op_ptr[NOPS];
  int m_op_hi[NOPS];

  function automatic int rank_of(int t);
    return (t - m_head + NSLOT) % NSLOT;
  endfunction

  function automatic bit is_older(int s, int t);
    return m_valid[s] && rank_of(s) < rank_of(t);
  endfunction

  function automatic bit is_open(int s);
    if (!m_valid[s]) return 1'b0;
    for (int g = 0; g < NGRP; g++) if (!m_closed[s][g]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int oldest_open();
    for (int r = 0; r < NSLOT; r++) begin
      int t = (m_head + r) % NSLOT;
      if (is_open(t)) return t;
    end
    return -1;
  endfunction

  function automatic void move_head();
    for (int r = 0; r < NSLOT; r++) begin
      int t = (m_head + r) % NSLOT;
      if (m_valid[t]) begin
        m_head = t;
        return;
      end
    end
    m_head = m_expected;
  endfunction

  // BANK MAP AND BYTE ENABLES
  function automatic int word_of(int base, int group);
    return (base * WPR + group) % NWORD;
  endfunction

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

  function automatic logic [DBYTES-1:0] be_of(int s, int group, logic [DBYTES-1:0] en);
    logic [DBYTES-1:0] be;
    for (int k = 0; k < DBYTES; k++) begin
      int position = group * DBYTES + k;
      int bit_index = (m_eew[s] >= 1 && m_eew[s] <= 3) ? k >> m_eew[s] : k;
      be[k] = position >= m_byte_lo[s] && position < m_byte_hi[s] && en[bit_index];
    end
    return be;
  endfunction

  // HAZARDS
  function automatic bit waw_of(int tag, int word);
    for (int s = 0; s < NSLOT; s++) begin
      int offset = (word - m_base[s] * WPR + NWORD) % NWORD;
      if (is_older(s, tag) && offset < NGRP && !m_closed[s][offset]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit war_of(int tag, int word);
    for (int i = 0; i < NOPS; i++) begin
      int offset = (word - m_op_base[i] * WPR + NWORD) % NWORD;
      if (is_older(i / NOPND, tag) && m_op_war[i] && offset >= m_op_ptr[i] && offset < m_op_hi[i])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // REFERENCE STAGE
  // Entries in arrival order
  typedef struct {
    int tag;
    int group;
    bit last;
    logic [DLEN-1:0] data;
    logic [DBYTES-1:0] en;
    int code;  // known at the handshake
    bit kept;
    int id;
  } entry_t;

  entry_t stage[$];
  int next_id = 0;
  int offer_id = -1;  // entry offered in this cycle, picked in the last

  function automatic int code_now(int i);
    entry_t e = stage[i];
    if (!m_valid[e.tag]) return ERR_NOTAG;
    if (e.code != ERR_NONE) return e.code;
    if (m_closed[e.tag][e.group]) return ERR_CLOSED;
    return ERR_NONE;
  endfunction

  function automatic bit behind(int i);
    for (int j = 0; j < i; j++) begin
      if (stage[j].tag == stage[i].tag && stage[j].group == stage[i].group) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int index_of(int id);
    foreach (stage[i]) if (stage[i].id == id) return i;
    return -1;
  endfunction

  // STIMULUS STATE
  int t_count[BANKS];
  bit t_hold;
  bit t_drain[NSLOT];
  bit t_kill;
  int t_kill_tag;

  // COVERAGE
  int n_offer = 0;
  int n_accept = 0;
  int n_kept = 0;
  int n_waw = 0;
  int n_war = 0;
  int n_behind = 0;
  int n_killed = 0;
  int n_full = 0;
  int n_no_room = 0;
  int n_code[16];

  // SLOT EVENTS
  function automatic void issue_slot(int t);
    int align = 1 << $urandom_range(3);
    m_valid[t] = 1'b1;
    m_vd_en[t] = chance(92);
    m_base[t] = $urandom_range(NREGS - 1) / align * align;
    m_eew[t] = $urandom_range(4);
    m_lo[t] = chance(70) ? 0 : $urandom_range(NGRP - 1);
    m_hi[t] = m_lo[t] + $urandom_range(1, (NGRP - m_lo[t] < 6) ? NGRP - m_lo[t] : 6);
    m_byte_lo[t] = m_lo[t] * DBYTES + (chance(50) ? 0 : $urandom_range(DBYTES - 1));
    m_byte_hi[t] = m_hi[t] * DBYTES - (chance(50) ? 0 : $urandom_range(DBYTES - 1));
    for (int g = 0; g < NGRP; g++) m_closed[t][g] = !m_vd_en[t] || g < m_lo[t] || g >= m_hi[t];
    for (int o = 0; o < NOPND; o++) begin
      int i = t * NOPND + o;
      m_op_war[i] = chance(30);
      m_op_base[i] = $urandom_range(NREGS - 1);
      m_op_ptr[i] = $urandom_range(3);
      m_op_hi[i] = m_op_ptr[i] + $urandom_range(4);
    end
  endfunction

  function automatic bit stage_has(int t);
    foreach (stage[i]) if (stage[i].tag == t) return 1'b1;
    return 1'b0;
  endfunction

  // At the end of a cycle: retire and issue, which give the next cycle's
  // oldest slot. A tag with a write in the stage neither retires nor is
  // issued again.
  function automatic void evolve_slots();
    for (int t = 0; t < NSLOT; t++) begin
      if (m_valid[t] && !is_open(t) && !stage_has(t) && chance(20)) m_valid[t] = 1'b0;
    end
    move_head();
    if (!m_valid[m_expected] && !stage_has(m_expected) && chance(40)) begin
      issue_slot(m_expected);
      m_expected = (m_expected + 1) % NSLOT;
    end
    move_head();
  endfunction

  // Between cycles: close other groups and move read pointers
  function automatic void evolve();
    // Only a write of the same tag and group closes a group that the stage
    // holds a write of.
    if (chance(10)) begin
      int t = $urandom_range(NSLOT - 1);
      int g = $urandom_range(NGRP - 1);
      bit held = 1'b0;
      foreach (stage[i]) if (stage[i].tag == t && stage[i].group == g) held = 1'b1;
      if (!held) m_closed[t][g] = 1'b1;
    end
    for (int i = 0; i < NOPS; i++) begin
      if (m_op_war[i] && chance(10)) m_op_ptr[i]++;
      if (m_op_ptr[i] >= m_op_hi[i]) m_op_war[i] = 1'b0;
    end
  endfunction

  // DRIVE
  task automatic drive();
    int oldest = oldest_open();
    for (int s = 0; s < NSLOT; s++) begin
      valid[s] = m_valid[s];
      rank[s*TAG_W+:TAG_W] = TAG_W'(rank_of(s));
      vd_en[s] = m_vd_en[s];
      vd_base[s*REG_W+:REG_W] = REG_W'(m_base[s]);
      vd_eew[s*3+:3] = 3'(m_eew[s]);
      vd_lo[s*PTR_W+:PTR_W] = PTR_W'(m_lo[s]);
      vd_hi[s*PTR_W+:PTR_W] = PTR_W'(m_hi[s]);
      vd_byte_lo[s*BYTE_W+:BYTE_W] = BYTE_W'(m_byte_lo[s]);
      vd_byte_hi[s*BYTE_W+:BYTE_W] = BYTE_W'(m_byte_hi[s]);
      for (int g = 0; g < NGRP; g++) closed[s*NGRP+g] = m_closed[s][g];
      for (int t = 0; t < NSLOT; t++) older[t*NSLOT+s] = is_older(s, t);
      drain_hold[s] = t_drain[s];
      kill_free[s] = t_kill && m_valid[s] && rank_of(s) >= rank_of(t_kill_tag);
    end
    for (int i = 0; i < NOPS; i++) begin
      op_war[i] = m_op_war[i];
      op_base[i*REG_W+:REG_W] = REG_W'(m_op_base[i]);
      op_ptr[i*PTR_W+:PTR_W] = PTR_W'(m_op_ptr[i]);
      op_hi[i*PTR_W+:PTR_W] = PTR_W'(m_op_hi[i]);
    end
    oldest_valid = oldest >= 0;
    oldest_tag = TAG_W'((oldest >= 0) ? oldest : 0);
    write_hold = t_hold;
    for (int b = 0; b < BANKS; b++) wq_count[b*QCNT_W+:QCNT_W] = QCNT_W'(t_count[b]);

    // A write mostly names an open group of a slot in flight, the oldest
    // open slot's one in a third of the cycles.
    s_wr_valid = chance(80);
    s_wr_tag = TAG_W'($urandom_range(NSLOT - 1));
    if (oldest >= 0 && chance(30)) s_wr_tag = TAG_W'(oldest);
    if (m_valid[s_wr_tag] && chance(90)) begin
      s_wr_group = GRP_W'($urandom_range(m_lo[s_wr_tag], m_hi[s_wr_tag] - 1));
    end else begin
      s_wr_group = GRP_W'($urandom_range(NGRP - 1));
    end
    s_wr_last = chance(70);
    for (int k = 0; k < DLEN / 32; k++) s_wr_data[k*32+:32] = $urandom;
    for (int k = 0; k < DBYTES; k++) s_wr_elem_en[k] = chance(80);
    wr_accept = chance(75);
  endtask

  // CHECK
  logic expect_accept;
  int expect_accept_tag;
  int expect_accept_group;

  task automatic check();
    int offer = -1;
    int refuse = -1;
    int pool_used = 0;
    bit kept_used = 1'b0;
    bit ready;
    logic [NSLOT-1:0] tags = '0;

    foreach (stage[i]) begin
      if (stage[i].kept) kept_used = 1'b1;
      else pool_used++;
      tags[stage[i].tag] = 1'b1;
    end
    ready = pool_used < POOL || (!kept_used && oldest_valid && s_wr_tag == oldest_tag);
    if (s_wr_ready !== ready) fail($sformatf("s_wr_ready %b, expected %b", s_wr_ready, ready));
    if (busy !== tags) fail($sformatf("busy %b, expected %b", busy, tags));
    if (pool_used == POOL && !ready) n_full++;

    // The offer was picked in the cycle before, and the holds of this cycle
    // withdraw it. The earliest refused entry leaves.
    offer = index_of(offer_id);
    if (offer_id >= 0 && offer < 0) fail($sformatf("offered entry %0d left the stage", offer_id));
    if (offer >= 0 && (t_hold || t_drain[stage[offer].tag])) offer = -1;
    foreach (stage[i]) begin
      int code = code_now(i);
      bit checked = !t_hold && !t_drain[stage[i].tag] && !behind(i);
      if (behind(i)) n_behind++;
      if (checked && code != ERR_NONE && refuse < 0) refuse = i;
    end

    if (wr_req !== (offer >= 0)) fail($sformatf("wr_req %b, expected offer %0d", wr_req, offer));
    if (offer >= 0 && wr_req) begin
      entry_t e = stage[offer];
      int word = word_of(m_base[e.tag], e.group);
      n_offer++;
      if (wr_tag != e.tag || wr_group != e.group || wr_last != e.last || wr_data != e.data)
        fail($sformatf("offer tag %0d group %0d, expected tag %0d group %0d", wr_tag, wr_group,
                       e.tag, e.group));
      if (wr_word != word || wr_bank != bank_of(word) || wr_row != word / BANKS)
        fail($sformatf("offer word %0d bank %0d row %0d, expected word %0d", wr_word, wr_bank,
                       wr_row, word));
      if (wr_age != rank_of(e.tag)) fail($sformatf("offer age %0d", wr_age));
      if (wr_be !== be_of(e.tag, e.group, e.en))
        fail($sformatf("offer be %h, expected %h", wr_be, be_of(e.tag, e.group, e.en)));
    end

    if (refuse >= 0 && !kill_free[stage[refuse].tag]) begin
      if (!wr_drop || wr_drop_tag != stage[refuse].tag || wr_drop_code != code_now(refuse))
        fail($sformatf("refusal %b tag %0d code %0d, expected tag %0d code %0d", wr_drop,
                       wr_drop_tag, wr_drop_code, stage[refuse].tag, code_now(refuse)));
      n_code[code_now(refuse)]++;
    end else if (wr_drop) begin
      fail($sformatf("refusal of tag %0d without a refusable entry", wr_drop_tag));
    end

    if (accept_valid !== expect_accept ||
        (expect_accept && (accept_tag != expect_accept_tag || accept_group != expect_accept_group)))
      fail($sformatf("accept %b tag %0d group %0d, expected %b tag %0d group %0d", accept_valid,
                     accept_tag, accept_group, expect_accept, expect_accept_tag,
                     expect_accept_group));

    // Next cycle's offer: a clear entry that stays, whose bank queue keeps a
    // free entry whatever this cycle writes to it, the oldest tag first and
    // then the earliest arrival. A closing write that leaves now leaves the
    // later writes of its group to be refused.
    begin
      bit gone[$];
      bit taken;
      int next_offer;
      bit no_room;
      taken = offer >= 0 && wr_accept;
      foreach (stage[i]) gone.push_back((i == offer && taken) || i == refuse ||
                                        kill_free[stage[i].tag]);
      next_offer = -1;
      no_room = 1'b0;
      foreach (stage[i]) begin
        entry_t e = stage[i];
        int word = word_of(m_base[e.tag], e.group);
        bit ahead = 1'b0;
        if (gone[i] || t_hold || t_drain[e.tag] || code_now(i) != ERR_NONE) continue;
        for (int j = 0; j < i; j++) begin
          if (!gone[j] && stage[j].tag == e.tag && stage[j].group == e.group) ahead = 1'b1;
        end
        if (taken && stage[offer].last && stage[offer].tag == e.tag &&
            stage[offer].group == e.group)
          ahead = 1'b1;
        if (ahead) continue;
        if (waw_of(e.tag, word)) begin
          n_waw++;
          continue;
        end
        if (war_of(e.tag, word)) begin
          n_war++;
          continue;
        end
        if (t_count[bank_of(word)] >= WQ_DEPTH - 1) begin
          no_room = 1'b1;
          continue;
        end
        if (next_offer < 0 || rank_of(e.tag) < rank_of(stage[next_offer].tag)) next_offer = i;
      end
      if (no_room && next_offer >= 0) n_no_room++;
      offer_id = (next_offer >= 0) ? stage[next_offer].id : -1;

      expect_accept = 1'b0;
      if (taken) begin
        entry_t e = stage[offer];
        if (!kill_free[e.tag]) begin
          expect_accept = 1'b1;
          expect_accept_tag = e.tag;
          expect_accept_group = e.group;
          n_accept++;
          if (e.last) m_closed[e.tag][e.group] = 1'b1;
        end
      end
      for (int i = stage.size() - 1; i >= 0; i--) begin
        if (gone[i]) begin
          if (kill_free[stage[i].tag]) n_killed++;
          stage.delete(i);
        end
      end
    end
    if (s_wr_valid && s_wr_ready && !kill_free[s_wr_tag]) begin
      entry_t e;
      e.tag = s_wr_tag;
      e.group = s_wr_group;
      e.last = s_wr_last;
      e.data = s_wr_data;
      e.en = s_wr_elem_en;
      e.kept = !kept_used && oldest_valid && s_wr_tag == oldest_tag;
      e.id = next_id++;
      if (!m_valid[e.tag]) e.code = ERR_NOTAG;
      else if (!m_vd_en[e.tag]) e.code = ERR_OPERAND;
      else if (e.group < m_lo[e.tag] || e.group >= m_hi[e.tag]) e.code = ERR_RANGE;
      else e.code = ERR_NONE;
      if (e.kept) n_kept++;
      stage.push_back(e);
    end

    // A kill frees its slots and expects the killed tag next
    if (t_kill) begin
      for (int s = 0; s < NSLOT; s++) if (kill_free[s]) m_valid[s] = 1'b0;
      m_expected = t_kill_tag;
      move_head();
    end
    evolve_slots();
    head_next = TAG_W'(m_head);
  endtask

  // MAIN LOOP
  initial begin
    foreach (m_valid[t]) begin
      m_valid[t] = 1'b0;
      for (int g = 0; g < NGRP; g++) m_closed[t][g] = 1'b1;
      t_drain[t] = 1'b0;
    end
    for (int i = 0; i < NOPS; i++) m_op_war[i] = 1'b0;
    m_head = 0;
    m_expected = 0;
    expect_accept = 1'b0;
    t_hold = 1'b0;
    t_kill = 1'b0;
    t_kill_tag = 0;
    foreach (t_count[b]) t_count[b] = 0;
    head_next = '0;
    drive();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      evolve();
      t_hold = chance(3);
      for (int b = 0; b < BANKS; b++) begin
        if (chance(30)) t_count[b] = chance(25) ? $urandom_range(WQ_DEPTH - 1, WQ_DEPTH) : 0;
      end
      for (int t = 0; t < NSLOT; t++) t_drain[t] = chance(2);
      t_kill = chance(2) && m_valid[(m_head + 1) % NSLOT];
      t_kill_tag = (m_head + 1 + $urandom_range(1)) % NSLOT;
      if (!m_valid[t_kill_tag]) t_kill = 1'b0;
      drive();
      #1;
      check();
      @(negedge clk);
    end

    $display("offers %0d, accepts %0d, kept fills %0d, full pool %0d, offers past a full queue %0d",
             n_offer, n_accept, n_kept, n_full, n_no_room);
    $display("waits: WAW %0d, WAR %0d, behind its group %0d; killed entries %0d", n_waw, n_war,
             n_behind, n_killed);
    $display("refusals: NOTAG %0d, OPERAND %0d, RANGE %0d, CLOSED %0d", n_code[ERR_NOTAG],
             n_code[ERR_OPERAND], n_code[ERR_RANGE], n_code[ERR_CLOSED]);
    if (n_accept < MIN_HITS || n_kept < MIN_HITS || n_waw < MIN_HITS || n_war < MIN_HITS ||
        n_behind < MIN_HITS || n_killed < MIN_HITS || n_full < MIN_HITS ||
        n_no_room < MIN_HITS) begin
      $error("a case was reached fewer than %0d times", MIN_HITS);
      errors++;
    end
    foreach (n_code[c]) begin
      if ((c == ERR_NOTAG || c == ERR_OPERAND || c == ERR_RANGE || c == ERR_CLOSED) &&
          n_code[c] < MIN_HITS) begin
        $error("refusal code %0d reached %0d times", c, n_code[c]);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "FAIL tb_wrport: %0d errors", errors);
    $display("PASS wrport VLEN %0d LANES %0d BANKS %0d", VLEN, LANES, BANKS);
    $finish;
  end

endmodule
