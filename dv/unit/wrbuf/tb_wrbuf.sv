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

  localparam int CYCLES = 120000;
  localparam int DRAIN_CYCLES = 600;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int MAX_ERRORS = 10;
  localparam int TB_CNT_W = $clog2(TB_DEPTH + 1);
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int MIN_HITS = 20;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic [NW-1:0] wr_req;
  logic [NW*TAG_W-1:0] wr_tag;
  logic [NW*BANK_W-1:0] wr_bank;
  logic [NW*ROW_W-1:0] wr_row;
  logic [NW*TAG_W-1:0] wr_age;
  logic [NW*8-1:0] wr_be;
  logic [NW*64-1:0] wr_data;
  logic [NW-1:0] wr_accept;
  logic ld_push;
  logic [TAG_W-1:0] ld_tag;
  logic [GRP_W-1:0] ld_group;
  logic ld_last;
  logic [BANK_W-1:0] ld_bank;
  logic [ROW_W-1:0] ld_row;
  logic [7:0] ld_be;
  logic [63:0] ld_data;
  logic [TB_CNT_W-1:0] tb_free;
  logic [TB_DEPTH-1:0] tb_valid;
  logic [TB_DEPTH-1:0] tb_alloc;
  logic [TB_DEPTH*TAG_W-1:0] tb_tag;
  logic [TB_DEPTH*GRP_W-1:0] tb_group;
  logic [TB_DEPTH-1:0] tb_last;
  logic [TAG_W-1:0] head_tag;
  logic [TB_DEPTH-1:0] tb_clear;
  logic [TB_DEPTH-1:0] tb_leave;
  logic [NSLOT-1:0] tag_busy;
  logic [BANKS-1:0] bank_wr_en;
  logic [BANKS*ROW_W-1:0] bank_wr_row;
  logic [BANKS*64-1:0] bank_wr_data;
  logic [BANKS*8-1:0] bank_wr_be;
  logic [BANKS*ROW_W-1:0] byp_row;
  logic [BANKS*64-1:0] byp_data;
  logic [BANKS*8-1:0] byp_be;
  logic [NW-1:0] wr_save;
  logic [NW*GRP_W-1:0] wr_group;
  logic ld_save;
  logic cmt_valid;
  logic [TAG_W-1:0] cmt_tag;
  logic kill_arriving;
  logic kill_valid;
  logic [TAG_W-1:0] kill_tag;
  logic kill_fault;
  logic [NSLOT-1:0] kill_set;
  logic [GRP_W-1:0] kill_group;
  logic [7:0] kill_be;
  logic [BANKS-1:0] save_req;
  logic [BANKS*TAG_W-1:0] save_tag;
  logic [BANKS*ROW_W-1:0] save_row;
  logic [BANKS*GRP_W-1:0] save_group;
  logic [BANKS*TAG_W-1:0] save_age;
  logic [BANKS-1:0] save_grant;
  logic [BANKS-1:0] restore_valid;
  logic [BANKS*ROW_W-1:0] restore_row;
  logic [BANKS*64-1:0] restore_data;
  logic [BANKS*8-1:0] restore_be;
  logic [BANKS-1:0] restore_ready;

  always #5 clk = ~clk;

  dvr_wrbuf #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_req(wr_req),
      .wr_tag(wr_tag),
      .wr_bank(wr_bank),
      .wr_row(wr_row),
      .wr_age(wr_age),
      .wr_be(wr_be),
      .wr_data(wr_data),
      .wr_accept(wr_accept),
      .ld_push(ld_push),
      .ld_tag(ld_tag),
      .ld_group(ld_group),
      .ld_last(ld_last),
      .ld_bank(ld_bank),
      .ld_row(ld_row),
      .ld_be(ld_be),
      .ld_data(ld_data),
      .tb_free(tb_free),
      .tb_valid(tb_valid),
      .tb_alloc(tb_alloc),
      .tb_tag(tb_tag),
      .tb_group(tb_group),
      .tb_last(tb_last),
      .head_tag(head_tag),
      .tb_clear(tb_clear),
      .tb_leave(tb_leave),
      .tag_busy(tag_busy),
      .bank_wr_en(bank_wr_en),
      .bank_wr_row(bank_wr_row),
      .bank_wr_data(bank_wr_data),
      .bank_wr_be(bank_wr_be),
      .byp_row(byp_row),
      .byp_data(byp_data),
      .byp_be(byp_be),
      .wr_save(wr_save),
      .wr_group(wr_group),
      .ld_save(ld_save),
      .cmt_valid(cmt_valid),
      .cmt_tag(cmt_tag),
      .kill_arriving(kill_arriving),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_fault(kill_fault),
      .kill_set(kill_set),
      .kill_group(kill_group),
      .kill_be(kill_be),
      .kill_mask({GRP_W{1'b1}}),
      .save_req(save_req),
      .save_tag(save_tag),
      .save_row(save_row),
      .save_group(save_group),
      .save_age(save_age),
      .save_grant(save_grant),
      .restore_valid(restore_valid),
      .restore_row(restore_row),
      .restore_data(restore_data),
      .restore_be(restore_be),
      .restore_ready(restore_ready)
  );

  // MODEL
  // Queue entries carry the return number of a load return, or -1 for a
  // write-port write, so that every return can be counted at its bank write.
  // A dropped entry stays in its queue, dead, until it reaches the head.
  // Heads are held back by restores offered to their banks and by saves
  // that are not granted, so that the queues fill.
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GRP_W-1:0] group;
    logic [ROW_W-1:0] row;
    logic [7:0] be;
    logic [63:0] data;
    logic save;
    logic alive;
  } queue_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GRP_W-1:0] group;
    logic last;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [7:0] be;
    logic [63:0] data;
    logic save;
  } buffer_entry_t;

  bit granted[BANKS];  // the save of this cycle's head was granted in the last cycle
  bit landing[BANKS];  // a save granted two cycles ago lands now
  logic [TAG_W-1:0] landing_tag[BANKS];
  bit dropped[int];  // returns dropped by a kill

  queue_entry_t model_queue[BANKS][$];
  int model_queue_id[BANKS][$];
  logic [TB_DEPTH-1:0] model_valid;
  buffer_entry_t model_entry[TB_DEPTH];
  int model_id[TB_DEPTH];  // return number, which is also the arrival order
  int model_block[TB_DEPTH];  // cycles until the hazards clear
  int delivered[$];  // bank writes per return number
  int first_live;  // returns below this number were lost to a reset

  // Hazard flags, a flop as the chain drives them
  logic [TB_DEPTH-1:0] clear_q;
  assign tb_clear = clear_q;

  function automatic int rank(input logic [TAG_W-1:0] tag);
    return int'(TAG_W'(tag - head_tag));
  endfunction

  // The buffer orders its tags by the previous cycle's head
  logic [TAG_W-1:0] head_last;

  function automatic int rank_last(input logic [TAG_W-1:0] tag);
    return int'(TAG_W'(tag - head_last));
  endfunction

  function automatic logic same_group(input int i, input int j);
    return model_entry[i].tag == model_entry[j].tag && model_entry[i].group == model_entry[j].group;
  endfunction

  // Kill, fault and commit rules for an entry of tag and group
  function automatic bit drops(input logic [TAG_W-1:0] tag, input logic [GRP_W-1:0] group);
    return kill_valid && kill_set[tag] && !(kill_fault && tag == kill_tag && group <= kill_group);
  endfunction

  function automatic logic [7:0] trim(input logic [TAG_W-1:0] tag, input logic [GRP_W-1:0] group);
    return (kill_valid && kill_fault && tag == kill_tag && group == kill_group) ? kill_be : 8'h00;
  endfunction

  function automatic bit unsaves(input logic [TAG_W-1:0] tag);
    return kill_valid && kill_fault && tag == kill_tag || cmt_valid && tag == cmt_tag;
  endfunction

  // An entry may be nominated with its flag set, not dropped now, and no
  // earlier return of its group held without its flag
  function automatic logic model_eligible(input int i);
    if (!model_valid[i] || !clear_q[i]) return 1'b0;
    if (drops(model_entry[i].tag, model_entry[i].group)) return 1'b0;
    for (int j = 0; j < TB_DEPTH; j++) begin
      if (model_valid[j] && !clear_q[j] && j != i && same_group(i, j) &&
          model_id[j] < model_id[i])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // First eligible entry of a bank by the previous cycle's head, then by
  // arrival, leaving one entry out
  function automatic int model_first(input logic [TB_DEPTH-1:0] eligible, input int b,
                                     input int skip);
    int best;
    best = -1;
    for (int i = 0; i < TB_DEPTH; i++) begin
      if (eligible[i] && model_entry[i].bank == b && i != skip) begin
        if (best < 0 || rank_last(model_entry[i].tag) < rank_last(model_entry[best].tag) ||
            rank_last(model_entry[i].tag) == rank_last(model_entry[best].tag) &&
            model_id[i] < model_id[best]) begin
          best = i;
        end
      end
    end
    return best;
  endfunction

  // STIMULUS KNOBS
  int   phase_left;
  int   wr_pct;
  int   bank_span;
  int   ld_pct;
  int   block_pct;
  int   block_max;
  int   stall_pct;
  int   save_pct;
  int   grant_pct;
  int   kill_pct;
  int   commit_pct;
  int   reset_left;
  int   tag_span;
  int   group_span;
  logic draining;

  function automatic logic [BANK_W-1:0] pick_bank();
    return BANK_W'($urandom_range(bank_span - 1));
  endfunction

  // A few hot rows give bypass hits, the rest spread over the bank
  function automatic logic [ROW_W-1:0] pick_row();
    if ($urandom_range(9) < 8) return ROW_W'($urandom_range(2));
    return ROW_W'($urandom);
  endfunction

  function automatic logic [7:0] pick_be();
    int kind = $urandom_range(3);
    case (kind)
      0: return 8'hff;
      1: return 8'h00;
      default: return 8'($urandom);
    endcase
  endfunction

  // CHECKING
  int cycle = 0;
  int errors = 0;
  int returns_checked = 0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many mismatches");
  endtask

  // Every return pushed since the last reset has reached its bank exactly
  // once, or not at all while it is still held in the buffer or a queue.
  task automatic check_delivered();
    logic held[int];
    for (int i = 0; i < TB_DEPTH; i++) begin
      if (model_valid[i]) held[model_id[i]] = 1'b1;
    end
    for (int b = 0; b < BANKS; b++) begin
      foreach (model_queue_id[b][k]) begin
        if (model_queue_id[b][k] >= 0 && model_queue[b][k].alive) begin
          held[model_queue_id[b][k]] = 1'b1;
        end
      end
    end
    for (int id = first_live; id < delivered.size(); id++) begin
      automatic bit gone = held.exists(id) || dropped.exists(id);
      if (delivered[id] != (gone ? 0 : 1)) begin
        fail($sformatf(
             "return %0d reached its bank %0d times, held %b, dropped %b",
             id,
             delivered[id],
             held.exists(id),
             dropped.exists(id)
             ));
      end
      if (!gone) returns_checked++;
    end
  endtask

  // COVERAGE COUNTS
  int hit_port_accept = 0;
  int hit_buffer_accept = 0;
  int hit_room_refuse = 0;
  int hit_rank_refuse = 0;
  int hit_tie_refuse = 0;
  int hit_buffer_tie = 0;
  int hit_buffer_rank = 0;
  int hit_bypass_merge = 0;
  int hit_group_wait = 0;
  int hit_tag_order = 0;
  int hit_pass_same_bank = 0;
  int hit_pass_other_bank = 0;
  int hit_multi_leave = 0;
  int hit_buffer_full = 0;
  int hit_reset_busy = 0;
  int hit_stall = 0;
  int hit_save_write = 0;
  int hit_save_wait = 0;
  int hit_commit_clear = 0;
  int hit_kill_drop = 0;
  int hit_kill_push = 0;
  int hit_kill_head = 0;
  int hit_fault_trim = 0;
  int hit_restore = 0;
  int hit_save_ahead = 0;  // asked for behind a head that leaves
  int hit_save_run = 0;  // a saved write followed at once by the next one
  int hit_busy_landing = 0;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  initial begin
    logic [NW-1:0] exp_accept;
    logic [BANKS-1:0] exp_take;
    logic [TB_DEPTH-1:0] exp_leave;
    logic [TB_DEPTH-1:0] eligible;
    logic [TB_DEPTH-1:0] eligible_q;
    int nominee_q[BANKS];  // picked a cycle ahead
    int nominee_next[BANKS];
    bit kill_coming;
    logic [BANKS-1:0] exp_pop;
    logic [BANKS-1:0] exp_write;
    logic [BANKS-1:0] exp_restore;
    logic [BANKS-1:0] exp_save;
    queue_entry_t cand[BANKS];  // the head of the next cycle
    logic [NSLOT-1:0] exp_busy;
    logic [63:0] exp_byp_data;
    logic [7:0] exp_byp_be;
    int nominee[BANKS];
    int alloc_index;
    int overrides;

    rst_n = 1'b0;
    head_tag = '0;
    head_last = '0;
    clear_q = '0;
    model_valid = '0;
    first_live = 0;
    draining = 1'b0;
    phase_left = 0;
    reset_left = 3;
    save_grant = '0;
    eligible_q = '0;
    kill_coming = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      nominee_q[b] = -1;
      granted[b] = 1'b0;
      landing[b] = 1'b0;
    end

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // New phase of traffic
      if (phase_left == 0) begin
        phase_left = $urandom_range(800, 200);
        wr_pct = $urandom_range(90, 10);
        bank_span = $urandom_range(BANKS, 1);
        ld_pct = $urandom_range(90, 10);
        block_pct = $urandom_range(80, 10);
        block_max = $urandom_range(1) != 0 ? $urandom_range(400, 40) : $urandom_range(12, 2);
        tag_span = $urandom_range(8, 1);
        group_span = $urandom_range(4, 1);
        stall_pct = $urandom_range(1) != 0 ? $urandom_range(90, 30) : 0;
        save_pct = $urandom_range(1) != 0 ? $urandom_range(80, 10) : 0;
        grant_pct = $urandom_range(100, 20);
        kill_pct = $urandom_range(2) != 0 ? $urandom_range(4, 1) : 0;
        commit_pct = $urandom_range(10, 0);
      end
      phase_left--;

      // The last cycles only drain what is held
      if (cycle == CYCLES - DRAIN_CYCLES) begin
        draining  = 1'b1;
        stall_pct = 0;
        grant_pct = 100;
        kill_pct  = 0;
        for (int i = 0; i < TB_DEPTH; i++) model_block[i] = 0;
      end

      // Reset in mid-traffic
      if (!draining && reset_left == 0 && $urandom_range(999) < 2) begin
        reset_left = $urandom_range(3, 1);
      end
      rst_n = reset_left == 0;
      if (reset_left != 0) reset_left--;

      // Restores offered by the undo log, which hold the heads back. The log
      // offers none in the write cycle of a granted save.
      for (int b = 0; b < BANKS; b++) begin
        restore_valid[b] = rst_n && !granted[b] && $urandom_range(99) < stall_pct;
        restore_row[b*ROW_W+:ROW_W] = pick_row();
        restore_be[b*8+:8] = 8'($urandom);
        restore_data[b*64+:64] = {$urandom, $urandom};
      end

      // The oldest tag retires only when none of its returns is held
      if ($urandom_range(99) < 3) begin
        logic held;
        held = 1'b0;
        for (int i = 0; i < TB_DEPTH; i++) begin
          if (model_valid[i] && model_entry[i].tag == head_tag) held = 1'b1;
        end
        if (!held) head_tag = head_tag + 1'b1;
      end

      // Kill or fault of a tag and every younger one, and commits
      kill_valid = rst_n && kill_coming;
      kill_arriving = rst_n && $urandom_range(99) < kill_pct;
      kill_tag = head_tag + TAG_W'($urandom_range(tag_span - 1));
      kill_fault = $urandom_range(1) != 0;
      kill_group = GRP_W'($urandom_range(group_span - 1));
      kill_be = 8'($urandom);
      for (int t = 0; t < NSLOT; t++) kill_set[t] = rank(TAG_W'(t)) >= rank(kill_tag);
      cmt_valid = rst_n && $urandom_range(99) < commit_pct;
      cmt_tag = head_tag + TAG_W'($urandom_range(tag_span - 1));

      // Write ports
      for (int p = 0; p < NW; p++) begin
        wr_req[p] = !draining && $urandom_range(99) < wr_pct;
        wr_age[p*TAG_W+:TAG_W] = TAG_W'($urandom_range(tag_span - 1));
        wr_tag[p*TAG_W+:TAG_W] = head_tag + wr_age[p*TAG_W+:TAG_W];
        wr_bank[p*BANK_W+:BANK_W] = pick_bank();
        wr_row[p*ROW_W+:ROW_W] = pick_row();
        wr_be[p*8+:8] = pick_be();
        wr_data[p*64+:64] = {$urandom, $urandom};
        wr_group[p*GRP_W+:GRP_W] = GRP_W'($urandom_range(group_span - 1));
        wr_save[p] = $urandom_range(99) < save_pct;
      end

      // Load returns, only into a free entry
      ld_push = rst_n && !draining && model_valid != '1 && $urandom_range(99) < ld_pct;
      ld_tag = head_tag + TAG_W'($urandom_range(tag_span - 1));
      ld_group = GRP_W'($urandom_range(group_span - 1));
      ld_last = 1'($urandom);
      // Returns of one tag and group share a bank, as the bank map gives them
      ld_bank = BANK_W'((int'(ld_tag) + int'(ld_group)) % BANKS);
      ld_row = pick_row();
      ld_be = pick_be();
      ld_data = {$urandom, $urandom};
      ld_save = $urandom_range(99) < save_pct;

      for (int b = 0; b < BANKS; b++) begin
        byp_row[b*ROW_W+:ROW_W] = pick_row();
      end

      #1;

      // Nominees picked in the previous cycle, held while a kill comes in
      for (int i = 0; i < TB_DEPTH; i++) eligible[i] = model_eligible(i);
      for (int b = 0; b < BANKS; b++) begin
        nominee[b] = (kill_arriving || kill_valid) ? -1 : nominee_q[b];
      end

      // Bank pick: lowest age, then lowest port, the buffer last. A dead
      // entry still takes its room in the queue.
      exp_accept = '0;
      exp_take   = '0;
      exp_leave  = '0;
      for (int b = 0; b < BANKS; b++) begin
        int best;
        int best_age;
        best = -1;
        best_age = 0;
        for (int p = 0; p < NW; p++) begin
          if (wr_req[p] && wr_bank[p*BANK_W+:BANK_W] == b) begin
            if (best < 0 || int'(wr_age[p*TAG_W+:TAG_W]) < best_age) begin
              if (best >= 0) hit_rank_refuse++;
              best = p;
              best_age = int'(wr_age[p*TAG_W+:TAG_W]);
            end else if (int'(wr_age[p*TAG_W+:TAG_W]) == best_age) begin
              hit_tie_refuse++;
            end else begin
              hit_rank_refuse++;
            end
          end
        end
        if (nominee[b] >= 0) begin
          if (best < 0 || rank(model_entry[nominee[b]].tag) < best_age) begin
            if (best >= 0) hit_rank_refuse++;
            best = NW;
          end else if (rank(model_entry[nominee[b]].tag) == best_age) begin
            hit_buffer_tie++;
          end else begin
            hit_buffer_rank++;
          end
        end
        if (best >= 0) begin
          if (model_queue[b].size() < WQ_DEPTH) begin
            if (best == NW) begin
              exp_take[b] = rst_n;
              exp_leave[nominee[b]] = rst_n;
            end else begin
              exp_accept[best] = rst_n;
            end
          end else begin
            hit_room_refuse++;
          end
        end
      end

      // Nominees of the next cycle
      for (int b = 0; b < BANKS; b++) begin
        nominee_next[b] = model_first(eligible, b, exp_take[b] ? nominee[b] : -1);
      end

      // Heads: a granted head writes, then a restore goes first; a head
      // that needs a save waits; a dead or dropped head leaves without a
      // write. The save is asked for by the head of the next cycle, the
      // entry behind a head that leaves now.
      for (int b = 0; b < BANKS; b++) begin
        automatic bit filled = model_queue[b].size() != 0;
        automatic queue_entry_t h = filled ? model_queue[b][0] : '0;
        automatic bit gone = filled && (!h.alive || drops(h.tag, h.group));
        automatic bit waits = filled && h.alive && h.save && !granted[b];
        automatic bit behind;
        exp_restore[b] = rst_n && restore_valid[b] && !granted[b];
        exp_write[b] = rst_n && filled && !gone && !waits && !exp_restore[b];
        exp_pop[b] = rst_n && filled && (gone || exp_write[b]);
        behind = filled && (gone || exp_write[b]);
        if (behind) cand[b] = model_queue[b].size() > 1 ? model_queue[b][1] : '0;
        else cand[b] = h;
        exp_save[b] = rst_n && cand[b].alive && cand[b].save && !drops(cand[b].tag, cand[b].group) &&
            !unsaves(cand[b].tag);
        if (granted[b] && filled && h.alive) hit_save_write++;
        if (waits && exp_save[b]) hit_save_wait++;
        if (behind && exp_save[b]) hit_save_ahead++;
        if (filled && h.alive && drops(h.tag, h.group)) hit_kill_head++;
        if (exp_restore[b]) hit_restore++;
        if (exp_restore[b] && filled && h.alive && !gone) hit_stall++;
      end

      // Compare
      if (wr_accept !== exp_accept) begin
        fail($sformatf("wr_accept %b, model %b", wr_accept, exp_accept));
      end
      if (tb_leave !== exp_leave) begin
        fail($sformatf("tb_leave %b, model %b (eligible %b)", tb_leave, exp_leave, eligible));
      end
      if (tb_free !== (rst_n ? TB_CNT_W'(TB_DEPTH - $countones(model_valid)) : '0)) begin
        fail($sformatf("tb_free %0d, model holds %0d", tb_free, $countones(model_valid)));
      end
      if (tb_valid !== model_valid) begin
        fail($sformatf("tb_valid %b, model %b", tb_valid, model_valid));
      end
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (model_valid[i] && (tb_tag[i*TAG_W+:TAG_W] !== model_entry[i].tag ||
                               tb_group[i*GRP_W+:GRP_W] !== model_entry[i].group ||
                               tb_last[i] !== model_entry[i].last)) begin
          fail($sformatf(
               "entry %0d tag %0d group %0d last %b, model %0d %0d %b",
               i,
               tb_tag[i*TAG_W+:TAG_W],
               tb_group[i*GRP_W+:GRP_W],
               tb_last[i],
               model_entry[i].tag,
               model_entry[i].group,
               model_entry[i].last
               ));
        end
      end

      // The load push names exactly one free entry, unless its tag is
      // killed in the same cycle
      alloc_index = -1;
      if (ld_push && !drops(ld_tag, ld_group)) begin
        for (int i = 0; i < TB_DEPTH; i++) begin
          if (tb_alloc[i]) alloc_index = i;
        end
        if (!$onehot(tb_alloc) || model_valid[alloc_index]) begin
          fail($sformatf("tb_alloc %b for a push, held %b", tb_alloc, model_valid));
          alloc_index = -1;
        end
      end else if (tb_alloc !== '0) begin
        fail($sformatf("tb_alloc %b without a push", tb_alloc));
      end
      if (ld_push && drops(ld_tag, ld_group)) hit_kill_push++;

      // Rules on what actually leaves, apart from the model's choice
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (tb_leave[i] === 1'b1) begin
          if (!model_valid[i] || !eligible_q[i]) begin
            fail($sformatf("entry %0d left, held %b, eligible a cycle ago %b", i, model_valid[i],
                           eligible_q[i]));
          end
          for (int j = 0; j < TB_DEPTH; j++) begin
            if (model_valid[j] && j != i && same_group(i, j) && model_id[j] < model_id[i]) begin
              fail($sformatf("entry %0d left before entry %0d of its tag and group", i, j));
            end
            if (tb_leave[j] === 1'b1 && j != i && model_entry[j].bank == model_entry[i].bank) begin
              fail($sformatf("entries %0d and %0d left to one bank", i, j));
            end
          end
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        logic wanted;
        logic taken;
        wanted = 1'b0;
        taken  = 1'b0;
        wanted = nominee[b] >= 0;
        for (int i = 0; i < TB_DEPTH; i++) begin
          if (tb_leave[i] === 1'b1 && model_entry[i].bank == b) taken = 1'b1;
        end
        for (int p = 0; p < NW; p++) begin
          if (wr_accept[p] === 1'b1 && wr_bank[p*BANK_W+:BANK_W] == b) taken = 1'b1;
        end
        if (rst_n && wanted && model_queue[b].size() < WQ_DEPTH && !taken) begin
          fail($sformatf("bank %0d took nothing while a clear return waited", b));
        end
      end

      // A tag is busy while a live entry or a save on its way holds it
      exp_busy = '0;
      for (int b = 0; b < BANKS; b++) begin
        for (int k = 0; k < model_queue[b].size(); k++) begin
          if (model_queue[b][k].alive) exp_busy[model_queue[b][k].tag] = 1'b1;
        end
        if (landing[b]) begin
          if (!exp_busy[landing_tag[b]]) hit_busy_landing++;
          exp_busy[landing_tag[b]] = 1'b1;
        end
      end
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (model_valid[i]) exp_busy[model_entry[i].tag] = 1'b1;
      end
      if (tag_busy !== exp_busy) fail($sformatf("tag_busy %b, model %b", tag_busy, exp_busy));

      for (int b = 0; b < BANKS; b++) begin
        automatic queue_entry_t h = model_queue[b].size() != 0 ? model_queue[b][0] : '0;
        automatic logic [7:0] head_be = h.be & ~trim(h.tag, h.group);
        if (bank_wr_en[b] !== (exp_write[b] || exp_restore[b])) begin
          fail($sformatf(
               "bank %0d write enable %b, model head %b restore %b",
               b,
               bank_wr_en[b],
               exp_write[b],
               exp_restore[b]
               ));
        end else if (exp_restore[b] &&
                     (bank_wr_row[b*ROW_W+:ROW_W] !== restore_row[b*ROW_W+:ROW_W] ||
                      bank_wr_be[b*8+:8] !== restore_be[b*8+:8] ||
                      bank_wr_data[b*64+:64] !== restore_data[b*64+:64])) begin
          fail($sformatf("bank %0d restore write does not match the offer", b));
        end else if (exp_write[b] &&
                     (bank_wr_row[b*ROW_W+:ROW_W] !== h.row || bank_wr_be[b*8+:8] !== head_be ||
                      bank_wr_data[b*64+:64] !== h.data)) begin
          fail($sformatf(
               "bank %0d write row %0d be %h data %h, model %0d %h %h",
               b,
               bank_wr_row[b*ROW_W+:ROW_W],
               bank_wr_be[b*8+:8],
               bank_wr_data[b*64+:64],
               h.row,
               head_be,
               h.data
               ));
        end
        if (head_be != h.be && exp_write[b]) hit_fault_trim++;
        if (restore_ready[b] !== !granted[b]) begin
          fail($sformatf("bank %0d restore_ready %b after a grant %b", b, restore_ready[b],
                         granted[b]));
        end
        if (save_req[b] !== exp_save[b]) begin
          fail($sformatf("bank %0d save_req %b, model %b", b, save_req[b], exp_save[b]));
        end else if (exp_save[b] &&
                     (save_tag[b*TAG_W+:TAG_W] !== cand[b].tag ||
                      save_row[b*ROW_W+:ROW_W] !== cand[b].row ||
                      save_group[b*GRP_W+:GRP_W] !== cand[b].group ||
                      save_age[b*TAG_W+:TAG_W] !== TAG_W'(cand[b].tag - head_tag))) begin
          fail($sformatf(
               "bank %0d save tag %0d row %0d group %0d age %0d, model %0d %0d %0d",
               b,
               save_tag[b*TAG_W+:TAG_W],
               save_row[b*ROW_W+:ROW_W],
               save_group[b*GRP_W+:GRP_W],
               save_age[b*TAG_W+:TAG_W],
               cand[b].tag,
               cand[b].row,
               cand[b].group
               ));
        end

        exp_byp_data = '0;
        exp_byp_be = '0;
        overrides = 0;
        for (int k = 0; k < model_queue[b].size(); k++) begin
          if (model_queue[b][k].alive && model_queue[b][k].row == byp_row[b*ROW_W+:ROW_W]) begin
            if ((exp_byp_be & model_queue[b][k].be) != 0) overrides++;
            for (int y = 0; y < 8; y++) begin
              if (model_queue[b][k].be[y]) begin
                exp_byp_data[y*8+:8] = model_queue[b][k].data[y*8+:8];
                exp_byp_be[y] = 1'b1;
              end
            end
          end
        end
        if (overrides != 0) hit_bypass_merge++;
        if (byp_be[b*8+:8] !== exp_byp_be || byp_data[b*64+:64] !== exp_byp_data) begin
          fail($sformatf(
               "bank %0d bypass row %0d be %h data %h, model %h %h",
               b,
               byp_row[b*ROW_W+:ROW_W],
               byp_be[b*8+:8],
               byp_data[b*64+:64],
               exp_byp_be,
               exp_byp_data
               ));
        end
      end

      // The undo log grants some of the saves asked for
      for (int b = 0; b < BANKS; b++) begin
        save_grant[b] = exp_save[b] && $urandom_range(99) < grant_pct;
      end

      // Coverage of the buffer order rules
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (model_valid[i] && clear_q[i] && !eligible[i]) hit_group_wait++;
        if (!exp_leave[i]) continue;
        for (int j = 0; j < TB_DEPTH; j++) begin
          if (!model_valid[j] || j == i || model_id[j] > model_id[i]) continue;
          if (!eligible[j] && !same_group(i, j)) begin
            if (model_entry[j].bank == model_entry[i].bank) hit_pass_same_bank++;
            else hit_pass_other_bank++;
          end
          if (eligible[j] && model_entry[j].bank == model_entry[i].bank) hit_tag_order++;
        end
      end
      if ($countones(exp_leave) > 1) hit_multi_leave++;
      if (model_valid == '1) hit_buffer_full++;
      if (!rst_n && exp_busy != 0) hit_reset_busy++;
      hit_port_accept += $countones(exp_accept);
      hit_buffer_accept += $countones(exp_leave);

      // Advance the model at the clock edge
      @(posedge clk);
      head_last = rst_n ? head_tag : '0;
      kill_coming = rst_n && kill_arriving;
      eligible_q = rst_n ? eligible : '0;
      for (int b = 0; b < BANKS; b++) nominee_q[b] = rst_n ? nominee_next[b] : -1;
      if (!rst_n) begin
        check_delivered();
        for (int b = 0; b < BANKS; b++) begin
          model_queue[b].delete();
          model_queue_id[b].delete();
          granted[b] = 1'b0;
          landing[b] = 1'b0;
        end
        model_valid = '0;
        clear_q <= '0;
        first_live = delivered.size();
      end else begin
        for (int b = 0; b < BANKS; b++) begin
          landing[b] = granted[b];
          if (model_queue[b].size() != 0) landing_tag[b] = model_queue[b][0].tag;
          if (granted[b] && exp_pop[b] && save_grant[b]) hit_save_run++;
          granted[b] = save_grant[b];
          if (exp_pop[b]) begin
            automatic queue_entry_t h = model_queue[b].pop_front();
            automatic int id = model_queue_id[b].pop_front();
            if (id >= 0 && exp_write[b]) delivered[id]++;
            if (id >= 0 && !exp_write[b]) dropped[id] = 1'b1;
          end
        end

        // Kill, fault and commit on the queued entries
        for (int b = 0; b < BANKS; b++) begin
          foreach (model_queue[b][k]) begin
            automatic queue_entry_t q = model_queue[b][k];
            if (!q.alive) continue;
            if (drops(q.tag, q.group)) begin
              model_queue[b][k].alive = 1'b0;
              if (model_queue_id[b][k] >= 0) dropped[model_queue_id[b][k]] = 1'b1;
              hit_kill_drop++;
            end
            model_queue[b][k].be = q.be & ~trim(q.tag, q.group);
            if (unsaves(q.tag)) begin
              if (q.save && cmt_valid && q.tag == cmt_tag) hit_commit_clear++;
              model_queue[b][k].save = 1'b0;
            end
          end
        end

        // Pushes, with the same rules
        for (int p = 0; p < NW; p++) begin
          if (exp_accept[p]) begin
            automatic queue_entry_t q;
            q.tag = wr_tag[p*TAG_W+:TAG_W];
            q.group = wr_group[p*GRP_W+:GRP_W];
            q.row = wr_row[p*ROW_W+:ROW_W];
            q.be = wr_be[p*8+:8] & ~trim(q.tag, q.group);
            q.data = wr_data[p*64+:64];
            q.save = wr_save[p] && !unsaves(q.tag);
            q.alive = 1'b1;
            // A killed push takes its slot and leaves unwritten
            if (drops(q.tag, q.group)) begin
              q.alive = 1'b0;
              hit_kill_push++;
            end
            model_queue[wr_bank[p*BANK_W+:BANK_W]].push_back(q);
            model_queue_id[wr_bank[p*BANK_W+:BANK_W]].push_back(-1);
          end
        end
        for (int i = 0; i < TB_DEPTH; i++) begin
          if (exp_leave[i]) begin
            automatic buffer_entry_t e = model_entry[i];
            automatic queue_entry_t q;
            q.tag = e.tag;
            q.group = e.group;
            q.row = e.row;
            q.be = e.be & ~trim(e.tag, e.group);
            q.data = e.data;
            q.save = e.save && !unsaves(e.tag);
            q.alive = 1'b1;
            if (drops(e.tag, e.group)) begin
              dropped[model_id[i]] = 1'b1;
              hit_kill_push++;
            end else begin
              model_queue[e.bank].push_back(q);
              model_queue_id[e.bank].push_back(model_id[i]);
            end
          end
        end

        // Flags as the chain registers them: held, not new, not leaving, and no
        // hazard left. The flop is written after the edge, as the design's own
        // flops are, so that the design samples this cycle's leaves.
        for (int i = 0; i < TB_DEPTH; i++) begin
          clear_q[i] <= model_valid[i] && !exp_leave[i] && model_block[i] == 0 && alloc_index != i;
          if (model_valid[i] && model_block[i] != 0) model_block[i]--;
        end

        for (int i = 0; i < TB_DEPTH; i++) begin
          if (exp_leave[i]) model_valid[i] = 1'b0;
          if (model_valid[i]) begin
            if (drops(model_entry[i].tag, model_entry[i].group)) begin
              model_valid[i] = 1'b0;
              dropped[model_id[i]] = 1'b1;
              hit_kill_drop++;
            end
            model_entry[i].be &= ~trim(model_entry[i].tag, model_entry[i].group);
            if (unsaves(model_entry[i].tag)) model_entry[i].save = 1'b0;
          end
        end
        if (alloc_index >= 0) begin
          model_valid[alloc_index] = 1'b1;
          model_entry[alloc_index] = '{ld_tag, ld_group, ld_last, ld_bank, ld_row,
                                       ld_be & ~trim(ld_tag, ld_group), ld_data,
                                       ld_save && !unsaves(ld_tag)};
          model_id[alloc_index] = delivered.size();
          model_block[alloc_index] = $urandom_range(99) < block_pct ? $urandom_range(block_max, 1) :
              0;
          delivered.push_back(0);
        end
      end
    end

    if (model_valid != '0) fail($sformatf("buffer still holds %b after the drain", model_valid));
    for (int b = 0; b < BANKS; b++) begin
      if (model_queue[b].size() != 0) fail($sformatf("bank %0d queue not empty", b));
    end
    check_delivered();

    $display("accepts: port %0d buffer %0d; refused: room %0d rank %0d tie %0d buffer tie %0d",
             hit_port_accept, hit_buffer_accept, hit_room_refuse, hit_rank_refuse, hit_tie_refuse,
             hit_buffer_tie);
    $display("buffer lost on rank %0d, several leave %0d, passed a blocked one: %0d in its bank",
             hit_buffer_rank, hit_multi_leave, hit_pass_same_bank);
    $display("%0d in another bank, group wait %0d, tag order %0d, returns %0d (%0d delivered)",
             hit_pass_other_bank, hit_group_wait, hit_tag_order, delivered.size(), returns_checked);
    $display("bypass merges %0d, full %0d, reset busy %0d, heads held by restores %0d",
             hit_bypass_merge, hit_buffer_full, hit_reset_busy, hit_stall);
    $display("saved writes %0d, save waits %0d, saves ahead %0d, back to back %0d, %s %0d, %s %0d",
             hit_save_write, hit_save_wait, hit_save_ahead, hit_save_run, "commit clears",
             hit_commit_clear, "restores", hit_restore);
    $display("kill drops %0d, killed pushes %0d, killed heads %0d, trimmed writes %0d, %s %0d",
             hit_kill_drop, hit_kill_push, hit_kill_head, hit_fault_trim, "busy by a landing",
             hit_busy_landing);

    // Every rule must have been exercised
    if (hit_port_accept < MIN_HITS || hit_buffer_accept < MIN_HITS ||
        hit_room_refuse < MIN_HITS || hit_rank_refuse < MIN_HITS ||
        hit_tie_refuse < MIN_HITS && NW > 1 || hit_buffer_tie < MIN_HITS ||
        hit_buffer_rank < MIN_HITS || hit_bypass_merge < MIN_HITS ||
        hit_group_wait < MIN_HITS || hit_tag_order < MIN_HITS ||
        hit_pass_same_bank < MIN_HITS || hit_pass_other_bank < MIN_HITS ||
        hit_multi_leave < MIN_HITS || hit_buffer_full < MIN_HITS || hit_reset_busy < 3 ||
        hit_stall < MIN_HITS || returns_checked < MIN_HITS || hit_save_write < MIN_HITS ||
        hit_save_wait < MIN_HITS || hit_commit_clear < MIN_HITS || hit_kill_drop < MIN_HITS ||
        hit_kill_push < MIN_HITS || hit_kill_head < MIN_HITS || hit_fault_trim < MIN_HITS ||
        hit_restore < MIN_HITS || hit_save_ahead < MIN_HITS || hit_save_run < MIN_HITS ||
        hit_busy_landing < MIN_HITS) begin
      fail("a rule was not exercised enough");
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS wrbuf");
    $finish;
  end

endmodule
