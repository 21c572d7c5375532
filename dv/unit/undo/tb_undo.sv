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

  localparam int CYCLES = 60000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int MAX_ERRORS = 10;
  localparam int MIN_HITS = 10;
  localparam int WORD_BITS = 8 * LANE_BYTES;
  localparam int SHARE = BANKS / NSUB;
  localparam int SHARE_W = (SHARE > 1) ? $clog2(SHARE) : 1;
  localparam int ENTRY_W = (SUB_DEPTH > 1) ? $clog2(SUB_DEPTH) : 1;
  localparam int CROWD = (SUB_DEPTH < 8) ? SUB_DEPTH : 8;
  localparam int RB_SLACK = 6;
  localparam int KILL_DELAY = 2;  // kill handshake to the log's kill_valid
  localparam int RB_FROM_KILL = RB_LATENCY + 1;  // kill handshake to rollback done
  localparam int RB_AFTER_KILL = RB_FROM_KILL - KILL_DELAY;
  localparam int CHECK_PERIOD = 200;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic reserve_ask;
  logic reserve_take;
  logic [TAG_W-1:0] reserve_tag;
  logic [NSUB*UNDO_CNT_W-1:0] reserve_need;
  logic [NSUB*UNDO_CNT_W-1:0] reserve_room;
  logic reserve_fit;
  logic reserve_over;
  logic cmt_valid;
  logic [TAG_W-1:0] cmt_tag;
  logic kill_valid;
  logic [TAG_W-1:0] kill_tag;
  logic kill_fault;
  logic [NSLOT-1:0] kill_set;
  logic [GRP_W-1:0] kill_group;
  logic [LANE_BYTES-1:0] kill_be;
  logic rb_busy;
  logic rb_done;
  logic drain_busy;
  logic [BANKS-1:0] save_req;
  logic [BANKS*TAG_W-1:0] save_tag;
  logic [BANKS*ROW_W-1:0] save_row;
  logic [BANKS*GRP_W-1:0] save_group;
  logic [BANKS-1:0] save_pick;
  logic [BANKS-1:0] save_win;
  logic [BANKS*WORD_BITS-1:0] save_data;
  logic [BANKS-1:0] restore_valid;
  logic [BANKS*ROW_W-1:0] restore_row;
  logic [BANKS*WORD_BITS-1:0] restore_data;
  logic [BANKS*LANE_BYTES-1:0] restore_be;
  logic [BANKS-1:0] restore_ready;
  logic [NSLOT-1:0] tag_held;
  logic perf_stall;
  logic perf_drain;

  always #5 clk = ~clk;

  dvr_undo #(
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
      .reserve_ask(reserve_ask),
      .reserve_take(reserve_take),
      .reserve_tag(reserve_tag),
      .reserve_need(reserve_need),
      .reserve_room(reserve_room),
      .reserve_fit(reserve_fit),
      .reserve_over(reserve_over),
      .cmt_valid(cmt_valid),
      .cmt_tag(cmt_tag),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_fault(kill_fault),
      .kill_set(kill_set),
      .kill_group(kill_group),
      .kill_be(kill_be),
      .kill_mask({GRP_W{1'b1}}),
      .rb_busy(rb_busy),
      .rb_done(rb_done),
      .drain_busy(drain_busy),
      .save_req(save_req),
      .save_tag(save_tag),
      .save_row(save_row),
      .save_group(save_group),
      .save_pick(save_pick),
      .save_win(save_win),
      .save_data(save_data),
      .restore_valid(restore_valid),
      .restore_row(restore_row),
      .restore_data(restore_data),
      .restore_be(restore_be),
      .restore_ready(restore_ready),
      .tag_held(tag_held),
      .perf_stall(perf_stall),
      .perf_drain(perf_drain)
  );

  // BANK MAP
  // Word a = R x WPR + J of a group J based at register R sits in row
  // a / BANKS of bank (a + skew) mod BANKS.
  function automatic int skew(int register);
    int shift = (BANKS > WPR) ? $clog2(BANKS / WPR) : 0;
    int digits = register >> shift;
    int sum = 0;
    while (digits != 0) begin
      sum += digits % BANKS;
      digits = digits / BANKS;
    end
    return sum % BANKS;
  endfunction

  function automatic int bank_of(int word);
    return (word + skew(word / WPR)) % BANKS;
  endfunction

  function automatic int row_of(int word);
    return word / BANKS;
  endfunction

  function automatic int sub_of(int bank);
    return bank % NSUB;
  endfunction

  // MODEL STATE
  typedef struct {
    int tag;
    int inst;
    int word;
    int bank;
    int row;
    int group;
    logic [63:0] data;
    bit pend;
    bit part;
  } entry_t;

  typedef struct {
    bit valid;
    bit kill;
    bit part;
    int tag;
    int inst;
    int word;
    int bank;
    int row;
    int group;
    logic [63:0] data;
  } landing_t;

  typedef struct {
    int tag;
    int inst;
    int word;
    int row;
    int group;
    logic [7:0] be;
    logic [63:0] data;
    bit save;
  } write_t;

  typedef struct {
    int inst;
    logic [7:0] be;
    logic [63:0] data;
  } change_t;

  logic [63:0] mem[BANKS][ROWS];  // the banks
  logic [63:0] settled[NWORD];  // permanent value of each word
  change_t history[NWORD][$];  // accepted writes not yet permanent, in order
  write_t queue[BANKS][$];
  entry_t log_model[NSUB][$];
  landing_t reading[NSUB];  // granted saves reading their banks
  landing_t landing[NSUB];
  bit head_granted[BANKS];  // the head's save was granted, it writes now

  // Scoreboard side
  bit slot_valid[NSLOT];
  bit slot_faulted[NSLOT];
  int slot_inst[NSLOT];
  bit slot_spec[NSLOT];
  bit slot_committed[NSLOT];
  int slot_base[NSLOT];
  int slot_lo[NSLOT];
  int slot_hi[NSLOT];
  bit slot_closed[NSLOT][NGRP];
  bit slot_saved[NSLOT][NGRP];  // a write with a save request was accepted
  bit slot_overwritten[NSLOT][NGRP];  // that write reached the bank
  int slot_left[NSLOT][NGRP];
  int order[$];  // tags in flight, oldest first
  int expected_tag;
  int next_inst;
  int reserved[NSLOT][NSUB];
  bit open[NSLOT];
  int room[NSUB];
  int turn[NSUB];
  int kill_tag_model;
  logic [7:0] kill_be_model;

  // Issue candidate
  bit cand_valid;
  bit cand_spec;
  int cand_base;
  int cand_lo;
  int cand_hi;
  int cand_need[NSUB];
  bit cand_over;

  // Rollback tracking
  bit rollback_active;
  int rollback_cycle;
  int rollback_bound;
  int restores_max;
  int drain_cycles;
  bit drain_stalled;

  // Measurements
  int rollbacks = 0;
  int rb_latency_max = 0;
  int live_max = 0;
  int drain_max = 0;
  int restores_max_seen = 0;
  int drains_past_bound = 0;

  int lane;
  int cycle = 0;
  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many mismatches");
  endtask

  // COVERAGE COUNTS
  int hit_save_live = 0;
  int hit_save_drop = 0;
  int hit_kill = 0;
  int hit_fault = 0;
  int hit_fault_free = 0;
  int hit_partial = 0;
  int hit_skip = 0;
  int hit_kill_landing = 0;
  int hit_kill_read = 0;
  int hit_kill_refused = 0;
  int hit_crowd = 0;
  int hit_stall = 0;
  int hit_over = 0;
  int hit_turn = 0;
  int hit_restore_wait = 0;
  int hit_reset_rollback = 0;
  int hit_reset_drain = 0;
  int hit_issue_after_reset = 0;
  int hit_nonspec = 0;
  int hit_same_word = 0;
  int hit_early_issue = 0;
  int hit_save_lost = 0;  // a picked save lost its bank to a read
  int hit_save_by_restore = 0;  // a save picked while its bank takes a restore
  int hit_drain_skip = 0;  // the drain skipped a bank whose save won

  // STIMULUS KNOBS
  localparam int PH_RANDOM = 0;
  localparam int PH_HOT = 1;
  localparam int PH_CROWD_WORD = 2;
  localparam int PH_CROWD_BANK = 3;
  localparam int PH_FAULT = 4;
  localparam int PH_RESET = 5;
  localparam int NPHASE = 6;

  int phase;
  int phase_left;
  int kill_pct;
  int fault_pct;
  int commit_pct;
  int issue_pct;
  int write_pct;
  int busy_pct;
  int spec_pct;
  int reset_pct;
  int read_pct;
  bit early_issue;
  int reset_left;
  bit reset_seen;
  int hot_register;
  int crowd_word;
  int crowd_words  [$];
  int crowd_next;

  // Words of one bank in distinct rows, each group 0 of its register or
  // the group after it.
  task automatic pick_crowd();
    int bank;
    bit used_row[ROWS];
    crowd_words.delete();
    bank = $urandom_range(BANKS - 1);
    for (int r = 0; r < ROWS; r++) used_row[r] = 1'b0;
    for (int w = 0; w < NWORD && crowd_words.size() < 8; w++) begin
      if (bank_of(w) == bank && !used_row[row_of(w)]) begin
        used_row[row_of(w)] = 1'b1;
        crowd_words.push_back(w);
      end
    end
    crowd_words.shuffle();
    crowd_word = crowd_words[0];
    crowd_next = 0;
  endtask

  task automatic new_phase();
    phase = $urandom_range(NPHASE - 1);
    phase_left = $urandom_range(2000, 600);
    issue_pct = $urandom_range(90, 30);
    write_pct = $urandom_range(90, 40);
    commit_pct = $urandom_range(30, 3);
    kill_pct = $urandom_range(4, 1);
    fault_pct = $urandom_range(60, 10);
    busy_pct = $urandom_range(1) != 0 ? $urandom_range(40, 5) : 0;
    spec_pct = $urandom_range(100, 85);
    reset_pct = 0;
    read_pct = $urandom_range(1) != 0 ? $urandom_range(50, 5) : 0;
    early_issue = $urandom_range(1) != 0;
    hot_register = 8 * $urandom_range(NREGS / 8 - 1) + $urandom_range(1);
    case (phase)
      PH_CROWD_WORD, PH_CROWD_BANK: begin
        commit_pct = 0;
        spec_pct   = 100;
        issue_pct  = 90;
        write_pct  = 90;
        pick_crowd();
      end
      PH_FAULT: begin
        fault_pct = 90;
        kill_pct  = $urandom_range(6, 3);
      end
      PH_RESET: reset_pct = $urandom_range(30, 5);
      default:  ;
    endcase
  endtask

  // ISSUE CANDIDATES
  task automatic new_candidate();
    int emul;
    int groups;
    int word;
    for (int s = 0; s < NSUB; s++) cand_need[s] = 0;
    cand_spec = $urandom_range(99) < spec_pct;
    // During a drain, aim at the word whose restore drains last
    if (rollback_active && early_issue) begin
      automatic int low = NSLOT;
      word = -1;
      for (int s = 0; s < NSUB; s++) begin
        foreach (log_model[s][k]) begin
          if (log_model[s][k].pend && rank_of(log_model[s][k].tag) < low) begin
            low  = rank_of(log_model[s][k].tag);
            word = log_model[s][k].word;
          end
        end
      end
      if (word >= 0) begin
        cand_base = word / WPR;
        cand_lo = word % WPR;
        cand_hi = cand_lo + 1;
        cand_need[sub_of(bank_of(word))] = 1;
        cand_over = 1'b0;
        cand_valid = 1'b1;
        return;
      end
    end
    case (phase)
      PH_CROWD_WORD, PH_CROWD_BANK: begin
        word = (phase == PH_CROWD_WORD) ? crowd_word : crowd_words[crowd_next];
        crowd_next = (crowd_next + 1) % crowd_words.size();
        cand_base = word / WPR;
        cand_lo = word % WPR;
        cand_hi = cand_lo + 1;
      end
      PH_FAULT: begin
        // Short bodies that fit, so that faults meet live entries below them
        emul = 1 << $urandom_range(3);
        cand_base = emul * $urandom_range(NREGS / emul - 1);
        cand_lo = $urandom_range(emul * WPR - 1);
        cand_hi = cand_lo + $urandom_range(4, 1);
        if (cand_hi > emul * WPR) cand_hi = emul * WPR;
      end
      PH_HOT: begin
        cand_base = hot_register;
        cand_lo   = $urandom_range((WPR > 2) ? 2 : WPR - 1);
        cand_hi   = cand_lo + $urandom_range(2, 1);
        if (cand_hi > WPR) cand_hi = WPR;
      end
      default: begin
        emul = 1 << $urandom_range(3);
        cand_base = emul * $urandom_range(NREGS / emul - 1);
        groups = emul * WPR;
        if ($urandom_range(1) != 0) begin
          cand_lo = 0;
          cand_hi = groups;
        end else begin
          cand_lo = $urandom_range(groups);
          cand_hi = $urandom_range(groups, cand_lo);
        end
      end
    endcase
    for (int j = cand_lo; j < cand_hi; j++) begin
      cand_need[sub_of(bank_of(cand_base*WPR+j))]++;
    end
    cand_over = 1'b0;
    for (int s = 0; s < NSUB; s++) begin
      if (cand_need[s] > SUB_DEPTH) cand_over = 1'b1;
    end
    cand_valid = 1'b1;
  endtask

  // MODEL QUERIES
  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int rank_of(int tag);
    return (tag - kill_tag_model) & (NSLOT - 1);
  endfunction

  function automatic logic [7:0] mask_of(entry_t entry);
    return entry.part ? kill_be_model : 8'hff;
  endfunction

  function automatic bit row_pending(int bank, int row);
    int s = sub_of(bank);
    foreach (log_model[s][k]) begin
      if (log_model[s][k].pend && log_model[s][k].bank == bank && log_model[s][k].row == row) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [7:0] restore_bytes(int bank, int row);
    int s = sub_of(bank);
    logic [7:0] bytes = 8'h00;
    foreach (log_model[s][k]) begin
      if (log_model[s][k].pend && log_model[s][k].bank == bank && log_model[s][k].row == row) begin
        bytes |= mask_of(log_model[s][k]);
      end
    end
    return bytes;
  endfunction

  // The pending entry a restore of row in bank must come from: the youngest
  // rank of the sub-log, -1 when there is none
  function automatic int restore_pick(int bank, int row);
    int s = sub_of(bank);
    int top = -1;
    int pick = -1;
    foreach (log_model[s][k]) begin
      automatic int rank = rank_of(log_model[s][k].tag);
      if (log_model[s][k].pend && rank > top) top = rank;
    end
    foreach (log_model[s][k]) begin
      automatic entry_t entry = log_model[s][k];
      if (entry.pend && rank_of(entry.tag) == top && entry.bank == bank && entry.row == row) begin
        pick = k;
      end
    end
    return pick;
  endfunction

  // Bytes an older pending restore of the same word writes later
  function automatic logic [7:0] older_bytes(int s, int pick);
    entry_t picked = log_model[s][pick];
    logic [7:0] bytes = 8'h00;
    foreach (log_model[s][k]) begin
      automatic entry_t entry = log_model[s][k];
      automatic bit older = rank_of(entry.tag) < rank_of(picked.tag);
      if (k != pick && entry.pend && entry.bank == picked.bank && entry.row == picked.row && older)
      begin
        bytes |= mask_of(entry);
      end
    end
    return bytes;
  endfunction

  function automatic bit any_pending();
    for (int s = 0; s < NSUB; s++) begin
      foreach (log_model[s][k]) if (log_model[s][k].pend) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A commit's release counts in its own cycle
  function automatic int used_of(int s, int committing);
    int used = 0;
    foreach (log_model[s][k]) used += int'(log_model[s][k].pend || log_model[s][k].tag != committing);
    for (int t = 0; t < NSLOT; t++) if (t != committing) used += reserved[t][s];
    return used;
  endfunction

  function automatic int position(int tag);
    foreach (order[k]) if (order[k] == tag) return k;
    return -1;
  endfunction

  function automatic bit all_committed();
    foreach (order[k]) if (!slot_committed[order[k]]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int oldest_open();
    foreach (order[k]) if (!slot_committed[order[k]]) return order[k];
    return -1;
  endfunction

  function automatic bit queued_of(int inst);
    for (int b = 0; b < BANKS; b++) begin
      foreach (queue[b][k]) if (queue[b][k].inst == inst) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Live entries of a tag committed in this cycle no longer hold it
  function automatic bit held_model(int tag, int committing = -1);
    for (int s = 0; s < NSUB; s++) begin
      if (reading[s].valid && reading[s].tag == tag) return 1'b1;
      if (landing[s].valid && landing[s].tag == tag) return 1'b1;
      foreach (log_model[s][k]) begin
        if (!log_model[s][k].pend && log_model[s][k].tag == tag && tag != committing) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // WAW: every older instruction in flight has closed the word
  function automatic bit write_clear(int tag, int word);
    int here = position(tag);
    for (int k = 0; k < here; k++) begin
      automatic int x = order[k];
      automatic int j = word - slot_base[x] * WPR;
      if (j >= slot_lo[x] && j < slot_hi[x] && !slot_closed[x][j]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // FAULT MASK
  // Byte k of group J restores when J x DBYTES + k >= i x EEW / 8, or for
  // EEW 1 when the byte holds element i or one above it. The scoreboard
  // sends the group holding that byte and this lane's slice of its mask.
  task automatic fault_mask(input int index, input int eew, output int group,
                            output logic [7:0] be);
    int first = (eew == 1) ? index / 8 : index * eew / 8;
    int offset = first % DBYTES;
    group = first / DBYTES;
    for (int y = 0; y < 8; y++) be[y] = lane * 8 + y >= offset;
  endtask

  // ARCHITECTURAL CHECK
  // Bank contents with the queued writes laid over them against the
  // settled words with the writes not yet permanent laid over them.
  task automatic check_state(input string when);
    int mismatches = 0;
    for (int w = 0; w < NWORD; w++) begin
      automatic int bank = bank_of(w);
      automatic int row = row_of(w);
      automatic logic [63:0] seen = mem[bank][row];
      automatic logic [63:0] expect_word = settled[w];
      foreach (queue[bank][k]) begin
        automatic write_t q = queue[bank][k];
        if (q.row == row) begin
          for (int y = 0; y < 8; y++) if (q.be[y]) seen[y*8+:8] = q.data[y*8+:8];
        end
      end
      foreach (history[w][k]) begin
        for (int y = 0; y < 8; y++) begin
          if (history[w][k].be[y]) expect_word[y*8+:8] = history[w][k].data[y*8+:8];
        end
      end
      if (seen !== expect_word && mismatches < 3) begin
        mismatches++;
        fail($sformatf(
             "%s: word %0d (bank %0d row %0d) holds %h, expected %h",
             when,
             w,
             bank,
             row,
             seen,
             expect_word
             ));
      end
    end
  endtask

  // DUT LOG AGAINST THE MODEL
  // Each live or pending entry of the DUT matches one model entry of its
  // sub-log, so every (tag, group) has exactly one entry.
  task automatic check_log();
    for (int s = 0; s < NSUB; s++) begin
      bit matched  [$];
      int held = 0;
      foreach (log_model[s][k]) matched.push_back(1'b0);
      for (int i = 0; i < SUB_DEPTH; i++) begin
        automatic int e = s * SUB_DEPTH + i;
        automatic bit live = u_dut.live_reg[e];
        automatic bit pend = u_dut.pend_reg[e];
        automatic int tag = int'(u_dut.entry_tag_reg[e*TAG_W+:TAG_W]);
        automatic int group = int'(u_dut.entry_group_reg[e*GRP_W+:GRP_W]);
        automatic int row = int'(u_dut.entry_row_reg[e*ROW_W+:ROW_W]);
        automatic int bank = int'(u_dut.entry_share_reg[e*SHARE_W+:SHARE_W]) * NSUB + s;
        automatic bit found = 1'b0;
        if (!live && !pend) continue;
        held++;
        foreach (log_model[s][k]) begin
          if (!found && !matched[k] && log_model[s][k].tag == tag &&
              log_model[s][k].group == group && log_model[s][k].pend == pend &&
              log_model[s][k].bank == bank && log_model[s][k].row == row) begin
            matched[k] = 1'b1;
            found = 1'b1;
            if (pend && log_model[s][k].part != u_dut.part_reg[e]) begin
              fail($sformatf(
                   "sub-log %0d entry %0d partial flag %b, model %b",
                   s,
                   i,
                   u_dut.part_reg[e],
                   log_model[s][k].part
                   ));
            end
          end
        end
        if (!found) begin
          fail($sformatf(
               "sub-log %0d entry %0d (%s tag %0d group %0d) not in the model",
               s,
               i,
               pend ? "pending" : "live",
               tag,
               group
               ));
        end
      end
      if (held != log_model[s].size()) begin
        fail($sformatf("sub-log %0d holds %0d entries, model %0d", s, held, log_model[s].size()));
      end
    end
  endtask

  // ONE ENTRY PER OVERWRITTEN GROUP
  // Until its commit or rollback, a speculative instruction holds exactly
  // one live entry, or a save on its way, for every group it overwrote.
  task automatic check_overwritten();
    foreach (order[x]) begin
      automatic int t = order[x];
      if (!slot_spec[t] || slot_committed[t]) continue;
      for (int j = slot_lo[t]; j < slot_hi[t]; j++) begin
        automatic int held = 0;
        for (int s = 0; s < NSUB; s++) begin
          foreach (log_model[s][k]) begin
            if (!log_model[s][k].pend && log_model[s][k].inst == slot_inst[t] &&
                log_model[s][k].group == j) begin
              held++;
            end
          end
          if (landing[s].valid && !landing[s].kill && landing[s].inst == slot_inst[t] &&
              landing[s].group == j) begin
            held++;
          end
        end
        if (held != int'(slot_overwritten[t][j])) begin
          fail($sformatf(
               "tag %0d group %0d holds %0d entries, overwritten %b",
               t,
               j,
               held,
               slot_overwritten[t][j]
               ));
        end
      end
    end
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  // MAIN LOOP
  initial begin
    int kill_target;
    bit do_kill;
    bit do_fault;
    int fault_index;
    int fault_eew;
    int fault_group;
    logic [7:0] fault_be;
    bit do_commit;
    int commit_target;
    bit do_issue;
    int issue_tag;
    bit slot_free;
    bit rollback_open;
    bit issue_ok;
    int write_tag[NW];
    int write_group[NW];
    bit write_valid[NW];
    bit busy[BANKS];
    bit head_go[BANKS];
    bit restore_go[BANKS];
    bit grant_seen[BANKS];
    int restore_row_seen[BANKS];
    logic [7:0] restore_be_seen[BANKS];
    bit drain_seen;
    bit probe_over;
    logic [63:0] captured[BANKS];
    bit captured_valid[BANKS];
    bit after_reset;
    int rb_expect;

    lane = $urandom_range(LANES - 1);
    rst_n = 1'b0;
    reset_left = 3;
    reset_seen = 1'b0;
    after_reset = 1'b0;
    next_inst = 1;
    rb_expect = -1;
    rollback_active = 1'b0;
    new_phase();
    for (int b = 0; b < BANKS; b++) begin
      captured_valid[b] = 1'b0;
      for (int r = 0; r < ROWS; r++) mem[b][r] = {$urandom, $urandom};
    end

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (phase_left == 0) new_phase();
      phase_left--;

      // Reset, often in a rollback or a drain
      if (reset_left == 0 && cycle > 10) begin
        automatic bit busy_now = (rb_busy || drain_busy) && (chance(reset_pct) || chance(1));
        automatic bit draining = drain_busy && !rb_busy && phase == PH_RESET && chance(50);
        if (busy_now || draining) begin
          reset_left = $urandom_range(3, 1);
        end else if ($urandom_range(9999) < 3) begin
          reset_left = $urandom_range(3, 1);
        end
        if (reset_left != 0 && rb_busy) hit_reset_rollback++;
        if (reset_left != 0 && drain_busy && !rb_busy) hit_reset_drain++;
      end
      after_reset = reset_seen && reset_left == 0;
      rst_n = reset_left == 0;
      if (reset_left != 0) begin
        reset_left--;
        reset_seen = 1'b1;
      end else begin
        reset_seen = 1'b0;
      end

      // Defaults
      reserve_ask = 1'b0;
      reserve_take = 1'b0;
      reserve_tag = TAG_W'(expected_tag);
      reserve_need = '0;
      cmt_valid = 1'b0;
      cmt_tag = '0;
      kill_valid = 1'b0;
      kill_tag = '0;
      kill_fault = 1'b0;
      kill_set = '0;
      kill_group = '0;
      kill_be = '0;
      save_req = '0;
      save_tag = '0;
      save_row = '0;
      save_group = '0;
      do_kill = 1'b0;
      do_fault = 1'b0;
      do_commit = 1'b0;
      do_issue = 1'b0;
      for (int p = 0; p < NW; p++) write_valid[p] = 1'b0;

      for (int b = 0; b < BANKS; b++) begin
        busy[b] = $urandom_range(99) < busy_pct;
        restore_ready[b] = !busy[b] && !head_granted[b];
        save_data[b*64+:64] = captured_valid[b] ? captured[b] : {$urandom, $urandom};
        captured_valid[b] = 1'b0;
      end

      // KILL OR FAULT
      if (rst_n && !rollback_active && order.size() != 0) begin
        automatic int oldest = oldest_open();
        automatic bit crowded = 1'b0;
        if ((phase == PH_CROWD_WORD || phase == PH_CROWD_BANK) && oldest >= 0) begin
          for (int s = 0; s < NSUB; s++) begin
            automatic int live = 0;
            foreach (log_model[s][k]) live += int'(!log_model[s][k].pend);
            if (live >= CROWD) crowded = 1'b1;
          end
        end
        // Aim at the tag of a save reading or landing now, or at an older one
        for (int s = 0; s < NSUB; s++) begin
          automatic int t = landing[s].tag;
          automatic int u = reading[s].tag;
          automatic bit aim = chance(3 * kill_pct);
          if (aim && landing[s].valid && slot_valid[t] && slot_spec[t] && !slot_committed[t]) begin
            do_kill = 1'b1;
            kill_target = t;
          end
          aim = chance(3 * kill_pct);
          if (aim && reading[s].valid && slot_valid[u] && slot_spec[u] && !slot_committed[u]) begin
            do_kill = 1'b1;
            kill_target = u;
          end
        end
        if (crowded || $urandom_range(99) < kill_pct) begin
          do_kill = 1'b1;
          kill_target = order[$urandom_range(order.size()-1)];
          if (crowded) kill_target = oldest;
          // A target without entries can be issued again during the drain
          if (early_issue && chance(50)) begin
            for (int k = order.size() - 2; k >= 0; k--) begin
              automatic int x = order[k];
              if (slot_spec[x] && !slot_committed[x] && !held_model(x)) kill_target = x;
            end
          end
        end
        if (do_kill && oldest >= 0 && slot_spec[oldest] && $urandom_range(99) < fault_pct) begin
          automatic int t = oldest;
          automatic int first_open = slot_hi[t];
          kill_target = t;
          for (int j = slot_lo[t]; j < slot_hi[t]; j++) begin
            if (!slot_closed[t][j] && first_open == slot_hi[t]) first_open = j;
          end
          if (slot_hi[t] > slot_lo[t]) begin
            // Groups below the fault group are closed, and so is the fault
            // group when it holds elements below i
            automatic int top = first_open < slot_hi[t] ? first_open : slot_hi[t] - 1;
            automatic int group = $urandom_range(1) != 0 ? top : $urandom_range(top, slot_lo[t]);
            automatic int offset = (group < first_open) ? $urandom_range(DBYTES - 1) : 0;
            automatic int eew_code = $urandom_range((ELEN == 64) ? 4 : 3);
            fault_eew = (eew_code == 0) ? 1 : 4 << eew_code;
            if (fault_eew == 1) begin
              fault_index = (group * DBYTES + offset) * 8 + $urandom_range(7);
            end else begin
              offset = offset - offset % (fault_eew / 8);
              fault_index = (group * DBYTES + offset) / (fault_eew / 8);
            end
            fault_mask(fault_index, fault_eew, fault_group, fault_be);
            do_fault = 1'b1;
          end
        end
        if (do_kill && (!slot_spec[kill_target] || slot_committed[kill_target])) begin
          do_kill  = 1'b0;
          do_fault = 1'b0;
        end
      end

      if (do_kill) begin
        kill_valid = 1'b1;
        kill_tag   = TAG_W'(kill_target);
        kill_fault = do_fault;
        for (int k = position(kill_target); k < order.size(); k++) kill_set[order[k]] = 1'b1;
        if (do_fault) begin
          kill_group = GRP_W'(fault_group);
          kill_be = fault_be;
        end
      end

      // COMMIT
      if (rst_n && order.size() != 0 && $urandom_range(99) < commit_pct) begin
        commit_target = oldest_open();
        if (commit_target >= 0 && !(do_kill && kill_set[commit_target])) begin
          do_commit = 1'b1;
          cmt_valid = 1'b1;
          cmt_tag   = TAG_W'(commit_target);
        end
      end

      // ISSUE
      // A destination that no sub-log can hold is offered once, refused
      // with ERR_UNDO and sent again without the speculative flag.
      if (!cand_valid) new_candidate();
      probe_over = rst_n && cand_over && cand_spec;
      if (probe_over) begin
        reserve_ask = 1'b1;
        for (int s = 0; s < NSUB; s++) begin
          reserve_need[s*UNDO_CNT_W+:UNDO_CNT_W] = UNDO_CNT_W'(cand_need[s]);
        end
      end
      issue_tag = expected_tag;
      slot_free = !slot_valid[issue_tag] && !slot_faulted[issue_tag] && !held_model(issue_tag);
      // Some phases issue from the cycle after rollback done, as the block
      // does, and the others wait for the drain to end. The log holds saves
      // of pending rows.
      rollback_open = !rollback_active || early_issue && cycle > rb_expect;
      issue_ok = rst_n && !probe_over && !do_kill && rollback_open && slot_free;
      if (issue_ok && (cand_spec || all_committed()) && (chance(issue_pct) || after_reset)) begin
        do_issue = 1'b1;
        if (cand_spec) begin
          reserve_ask = 1'b1;
          for (int s = 0; s < NSUB; s++) begin
            reserve_need[s*UNDO_CNT_W+:UNDO_CNT_W] = UNDO_CNT_W'(cand_need[s]);
          end
        end
      end

      // WRITES
      if (rst_n) begin
        bit bank_taken[BANKS];
        for (int b = 0; b < BANKS; b++) bank_taken[b] = 1'b0;
        for (int p = 0; p < NW; p++) begin
          automatic int t;
          automatic int j;
          automatic int word;
          if (order.size() == 0 || $urandom_range(99) >= write_pct) continue;
          t = order[$urandom_range(order.size()-1)];
          if (slot_hi[t] == slot_lo[t] || (do_kill && kill_set[t])) continue;
          j = $urandom_range(slot_hi[t] - 1, slot_lo[t]);
          for (int k = slot_lo[t]; k < slot_hi[t] && slot_closed[t][j]; k++) j = k;
          if (slot_closed[t][j]) continue;
          word = slot_base[t] * WPR + j;
          if (bank_taken[bank_of(word)] || queue[bank_of(word)].size() >= WQ_DEPTH) continue;
          if (!write_clear(t, word)) continue;
          bank_taken[bank_of(word)] = 1'b1;
          write_valid[p] = 1'b1;
          write_tag[p] = t;
          write_group[p] = j;
        end
      end

      // BANK WRITE PATH REQUESTS
      // A head asks for its save until it is granted and writes in the next
      // cycle. Some heads ask even in the cycle their tag is killed.
      for (int b = 0; b < BANKS; b++) begin
        if (rst_n && queue[b].size() != 0 && queue[b][0].save && !busy[b] && !head_granted[b])
        begin
          save_req[b] = 1'b1;
          save_tag[b*TAG_W+:TAG_W] = TAG_W'(queue[b][0].tag);
          save_row[b*ROW_W+:ROW_W] = ROW_W'(queue[b][0].row);
          save_group[b*GRP_W+:GRP_W] = GRP_W'(queue[b][0].group);
        end
      end

      #1;

      // Reservation decision
      if (do_issue && cand_spec) begin
        automatic bit fit = 1'b1;
        for (int s = 0; s < NSUB; s++) if (cand_need[s] > room[s]) fit = 1'b0;
        if (reserve_fit !== fit) fail($sformatf("reserve_fit %b, model %b", reserve_fit, fit));
        if (!fit) begin
          do_issue = 1'b0;
          hit_stall++;
        end
        reserve_take = do_issue;
      end
      if (probe_over) begin
        if (reserve_over !== 1'b1) fail("reserve_over low for a destination no sub-log holds");
        hit_over++;
        cand_spec = 1'b0;
      end else if (reserve_over !== 1'b0) begin
        fail("reserve_over for a request that fits every sub-log");
      end
      if (perf_stall !== (rst_n && reserve_ask && !reserve_fit && !probe_over)) begin
        fail($sformatf("perf_stall %b with ask %b fit %b", perf_stall, reserve_ask, reserve_fit));
      end

      #1;

      // OUTPUT CHECKS
      if (!rst_n) begin
        if (save_pick !== '0 || restore_valid !== '0 || rb_done !== 1'b0 ||
            reserve_fit !== 1'b0) begin
          fail("outputs not quiet in reset");
        end
      end else begin
        for (int s = 0; s < NSUB; s++) begin
          if (int'(reserve_room[s*UNDO_CNT_W+:UNDO_CNT_W]) != room[s]) begin
            fail($sformatf(
                 "sub-log %0d room %0d, model %0d",
                 s,
                 reserve_room[s*UNDO_CNT_W+:UNDO_CNT_W],
                 room[s]
                 ));
          end
        end
        for (int t = 0; t < NSLOT; t++) begin
          automatic bit held = held_model(t, do_commit ? commit_target : -1);
          if (tag_held[t] !== held) begin
            fail($sformatf("tag_held[%0d] %b, model %b", t, tag_held[t], held));
          end
        end
        if (drain_busy !== any_pending()) begin
          fail($sformatf("drain_busy %b, model %b", drain_busy, any_pending()));
        end
        if (rb_done !== (cycle == rb_expect)) begin
          fail($sformatf("rb_done %b, expected in cycle %0d", rb_done, rb_expect));
        end
        check_log();
        check_overwritten();
      end

      // Restores, youngest rank first in each sub-log
      for (int b = 0; b < BANKS; b++) begin
        restore_go[b] = 1'b0;
        if (rst_n && restore_valid[b]) begin
          automatic int s = sub_of(b);
          automatic int row = int'(restore_row[b*ROW_W+:ROW_W]);
          automatic int pick = restore_pick(b, row);
          automatic entry_t entry;
          automatic logic [7:0] older;
          automatic logic [7:0] be;
          if (pick < 0) begin
            fail($sformatf("bank %0d restore of row %0d is not the youngest pending entry", b, row
                 ));
          end else begin
            entry = log_model[s][pick];
            older = older_bytes(s, pick);
            be = mask_of(entry) & ~older;
            if (restore_data[b*64+:64] !== entry.data || restore_be[b*8+:8] !== be) begin
              fail($sformatf(
                   "bank %0d restore row %0d data %h be %h, model %h %h",
                   b,
                   row,
                   restore_data[b*64+:64],
                   restore_be[b*8+:8],
                   entry.data,
                   be
                   ));
            end
            if (restore_ready[b]) begin
              restore_go[b] = 1'b1;
              restore_row_seen[b] = row;
              restore_be_seen[b] = restore_be[b*8+:8];
              if (entry.part) hit_partial++;
              if (older != 0) hit_skip++;
            end else begin
              hit_restore_wait++;
              drain_stalled = 1'b1;
            end
          end
          for (int c = b + 1; c < BANKS; c++) begin
            if (sub_of(c) == s && restore_valid[c]) fail("two restores from one sub-log");
          end
        end
      end

      // Save picks: one per sub-log, taking turns, never on a pending row
      // and never to a tag killed in this cycle. The turn moves on at every
      // pick. A read port may then take the picked save's bank.
      for (int s = 0; s < NSUB; s++) begin
        automatic int eligible = 0;
        automatic int picked = 0;
        automatic int winner = -1;
        for (int h = 0; h < SHARE; h++) begin
          automatic int b = h * NSUB + s;
          automatic int row = int'(save_row[b*ROW_W+:ROW_W]);
          automatic bit killed = do_kill && kill_set[save_tag[b*TAG_W+:TAG_W]];
          automatic bit ok = save_req[b] && !row_pending(b, row) && !killed;
          if (save_req[b] && killed) hit_kill_refused++;
          if (ok && restore_valid[b]) hit_save_by_restore++;
          eligible += int'(ok);
          if (save_pick[b]) begin
            picked++;
            winner = h;
            if (!ok) fail($sformatf("bank %0d save picked against the rules", b));
          end
        end
        if (rst_n && picked != (eligible != 0 ? 1 : 0)) begin
          fail($sformatf("sub-log %0d picked %0d saves of %0d eligible", s, picked, eligible));
        end
        if (eligible > 1) begin
          hit_turn++;
          if (winner != turn[s]) fail($sformatf("sub-log %0d pick out of turn", s));
        end
        if (winner >= 0 && SHARE > 1) turn[s] = (winner + 1) % SHARE;
      end
      for (int b = 0; b < BANKS; b++) begin
        save_win[b] = save_pick[b] && !chance(read_pct);
        if (save_pick[b] && !save_win[b]) hit_save_lost++;
      end
      #1;

      // A save that wins its bank has that bank's next write, so the drain
      // offers no entry of the bank read in the cycle its save is picked
      for (int b = 0; b < BANKS; b++) begin
        automatic int s = sub_of(b);
        automatic int top = -1;
        automatic bit offered = 1'b0;
        if (!save_pick[b]) continue;
        foreach (log_model[s][k]) begin
          if (log_model[s][k].pend && rank_of(log_model[s][k].tag) > top) begin
            top = rank_of(log_model[s][k].tag);
          end
        end
        foreach (log_model[s][k]) begin
          automatic entry_t entry = log_model[s][k];
          if (entry.pend && entry.bank == b && rank_of(entry.tag) == top) begin
            drain_stalled = 1'b1;
            hit_drain_skip++;
            break;
          end
        end
        if (u_dut.drain_read[s] && int'(u_dut.entry_share_reg[
            (s*SUB_DEPTH+int'(u_dut.drain_entry[s*ENTRY_W+:ENTRY_W]))*SHARE_W+:SHARE_W]) * NSUB + s == b)
        begin
          fail($sformatf("bank %0d restore read in the cycle its save was picked", b));
        end
      end

      // Queue heads: a granted head writes, then a restore goes first, and a
      // head that needs a save waits for its grant
      for (int b = 0; b < BANKS; b++) begin
        head_go[b] = 1'b0;
        if (rst_n && head_granted[b]) begin
          head_go[b] = 1'b1;
        end else if (rst_n && queue[b].size() != 0 && !busy[b] && !restore_valid[b]) begin
          if (!queue[b][0].save) begin
            // A faulting tag's kept write may share a word with its own
            // restore, but never a byte
            head_go[b] = 1'b1;
            if ((queue[b][0].be & restore_bytes(b, queue[b][0].row)) != 0) begin
              fail("a queued write meets a pending restore of the same bytes");
            end
          end
        end
      end

      for (int b = 0; b < BANKS; b++) grant_seen[b] = save_win[b];
      drain_seen = perf_drain;

      // Live entries at the kill, with a save landing as it is taken
      if (do_kill) begin
        automatic int live = 0;
        for (int s = 0; s < NSUB; s++) begin
          foreach (log_model[s][k]) live += int'(!log_model[s][k].pend);
          live += int'(landing[s].valid && !landing[s].kill);
        end
        rollback_bound = live / BANKS + RB_SLACK;
        if (RB_FROM_KILL > rollback_bound) begin
          fail($sformatf("rollback done after %0d cycles, bound %0d", RB_FROM_KILL, rollback_bound));
        end
        if (live > live_max) live_max = live;
      end

      // Coverage of the kill timing
      if (do_kill) begin
        for (int s = 0; s < NSUB; s++) begin
          if (landing[s].valid && kill_set[landing[s].tag]) hit_kill_landing++;
          if (reading[s].valid && kill_set[reading[s].tag]) hit_kill_read++;
        end
        for (int b = 0; b < BANKS; b++) begin
          if (save_pick[b] && kill_set[queue[b][0].tag]) fail("save picked for a killed tag");
        end
      end
      if (after_reset && do_issue) hit_issue_after_reset++;

      // ADVANCE THE MODEL AT THE CLOCK EDGE
      @(posedge clk);
      if (!rst_n) begin
        for (int t = 0; t < NSLOT; t++) begin
          slot_valid[t] = 1'b0;
          slot_faulted[t] = 1'b0;
          open[t] = 1'b0;
          for (int s = 0; s < NSUB; s++) reserved[t][s] = 0;
        end
        order.delete();
        expected_tag = 0;
        for (int s = 0; s < NSUB; s++) begin
          log_model[s].delete();
          reading[s].valid = 1'b0;
          landing[s].valid = 1'b0;
          room[s] = SUB_DEPTH;
          turn[s] = 0;
        end
        for (int b = 0; b < BANKS; b++) begin
          queue[b].delete();
          head_granted[b] = 1'b0;
        end
        for (int w = 0; w < NWORD; w++) begin
          history[w].delete();
          settled[w] = mem[bank_of(w)][row_of(w)];
        end
        rollback_active = 1'b0;
        rb_expect = -1;
        cand_valid = 1'b0;
        continue;
      end

      // Room from this cycle's registers, less the reservation taken now
      for (int s = 0; s < NSUB; s++) begin
        automatic int left = SUB_DEPTH - used_of(s, do_commit ? commit_target : -1) -
            (reserve_take ? cand_need[s] : 0);
        room[s] = left < 0 ? 0 : left;
      end

      // Entries: commit frees, a rollback marks, a taken restore frees
      for (int s = 0; s < NSUB; s++) begin
        for (int k = log_model[s].size() - 1; k >= 0; k--) begin
          automatic entry_t entry = log_model[s][k];
          automatic bit remove = 1'b0;
          if (!entry.pend && do_commit && entry.tag == commit_target) remove = 1'b1;
          if (!entry.pend && do_kill && kill_set[entry.tag]) begin
            if (do_fault && entry.tag == kill_target && entry.group < fault_group) begin
              remove = 1'b1;
              hit_fault_free++;
            end else begin
              log_model[s][k].pend = 1'b1;
              log_model[s][k].part = do_fault && entry.tag == kill_target &&
                  entry.group == fault_group;
            end
          end
          if (remove) log_model[s].delete(k);
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (restore_go[b]) begin
          automatic int s = sub_of(b);
          automatic int pick = restore_pick(b, restore_row_seen[b]);
          automatic entry_t entry = log_model[s][pick];
          for (int y = 0; y < 8; y++) begin
            if (restore_be_seen[b][y]) mem[b][entry.row][y*8+:8] = entry.data[y*8+:8];
          end
          log_model[s].delete(pick);
        end
      end

      // Saves landing now
      for (int s = 0; s < NSUB; s++) begin
        automatic landing_t l = landing[s];
        automatic bit killed = do_kill && kill_set[l.tag];
        automatic bit below = do_fault && l.tag == kill_target && l.group < fault_group;
        automatic entry_t entry;
        if (!l.valid) continue;
        entry.tag   = l.tag;
        entry.inst  = l.inst;
        entry.bank  = l.bank;
        entry.row   = l.row;
        entry.group = l.group;
        entry.word  = l.word;
        entry.data  = l.data;
        if (killed && !below) begin
          entry.pend = 1'b1;
          entry.part = do_fault && l.tag == kill_target && l.group == fault_group;
        end else if (!killed && open[l.tag] && !(do_commit && commit_target == l.tag)) begin
          entry.pend = 1'b0;
          entry.part = 1'b0;
          if (reserved[l.tag][s] == 0)
            fail($sformatf("save of tag %0d without a reservation", l.tag));
          else reserved[l.tag][s]--;
          hit_save_live++;
        end else begin
          hit_save_drop++;
          continue;
        end
        if (log_model[s].size() >= SUB_DEPTH) begin
          fail($sformatf("sub-log %0d has no room for a save", s));
        end
        log_model[s].push_back(entry);
      end

      // Reservations
      for (int t = 0; t < NSLOT; t++) begin
        automatic bit killed = do_kill && kill_set[t];
        if (reserve_take && t == expected_tag && !killed) begin
          open[t] = 1'b1;
          for (int s = 0; s < NSUB; s++) reserved[t][s] = cand_need[s];
        end else if (killed || (do_commit && t == commit_target)) begin
          open[t] = 1'b0;
          for (int s = 0; s < NSUB; s++) reserved[t][s] = 0;
        end
      end

      // Saves that won in the last cycle read the old word as their heads
      // write, and land in the next cycle. One read in its tag's kill cycle
      // is dropped, as its head is dropped or trimmed then.
      for (int s = 0; s < NSUB; s++) begin
        automatic landing_t r = reading[s];
        automatic bit killed = do_kill && kill_set[r.tag];
        landing[s].valid = 1'b0;
        if (!r.valid) continue;
        captured[r.bank] = mem[r.bank][r.row];
        captured_valid[r.bank] = 1'b1;
        if (slot_valid[r.tag] && slot_inst[r.tag] == r.inst) slot_overwritten[r.tag][r.group] = 1'b1;
        if (killed) continue;
        landing[s] = r;
        landing[s].kill = 1'b0;
        landing[s].part = 1'b0;
        landing[s].data = mem[r.bank][r.row];
      end

      // Saves granted now
      for (int s = 0; s < NSUB; s++) reading[s].valid = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (grant_seen[b]) begin
          automatic int s = sub_of(b);
          automatic write_t q = queue[b][0];
          reading[s].valid = 1'b1;
          reading[s].kill  = 1'b0;
          reading[s].part  = 1'b0;
          reading[s].tag   = q.tag;
          reading[s].inst  = q.inst;
          reading[s].bank  = b;
          reading[s].row   = q.row;
          reading[s].group = q.group;
          reading[s].word  = q.word;
        end
      end

      // Queue heads write their banks. The write of a head killed in this
      // cycle is blocked, and a faulting tag's head keeps the bytes below
      // the fault.
      for (int b = 0; b < BANKS; b++) begin
        if (head_go[b]) begin
          automatic write_t q = queue[b].pop_front();
          automatic logic [7:0] be = q.be;
          if (do_kill && kill_set[q.tag] && q.inst == slot_inst[q.tag]) begin
            if (do_fault && q.tag == kill_target) begin
              if (q.group > fault_group) be = 8'h00;
              if (q.group == fault_group) be &= ~fault_be;
            end else begin
              be = 8'h00;
            end
          end
          for (int y = 0; y < 8; y++) if (be[y]) mem[b][q.row][y*8+:8] = q.data[y*8+:8];
        end
        head_granted[b] = grant_seen[b];
      end

      // Accepted writes
      for (int p = 0; p < NW; p++) begin
        automatic int t = write_tag[p];
        automatic int j = write_group[p];
        automatic int word = slot_base[t] * WPR + j;
        automatic write_t q;
        automatic bit any_lane;
        automatic bit permanent;
        automatic int be_kind;
        if (!write_valid[p]) continue;
        q.tag   = t;
        q.inst  = slot_inst[t];
        q.word  = word;
        q.row   = row_of(word);
        q.group = j;
        q.data  = {$urandom, $urandom};
        be_kind = $urandom_range(4);
        case (be_kind)
          0: q.be = 8'h00;
          1, 2: q.be = 8'hff;
          default: q.be = 8'($urandom);
        endcase
        any_lane = q.be != 0 || (LANES > 1 && $urandom_range(1) != 0);
        q.save   = slot_spec[t] && !slot_committed[t] && !slot_saved[t][j] && any_lane;
        if (q.save) slot_saved[t][j] = 1'b1;
        queue[bank_of(word)].push_back(q);
        permanent = !slot_spec[t] || slot_committed[t];
        if (q.be != 0) begin
          if (permanent) begin
            if (history[word].size() != 0) fail("permanent write behind a speculative one");
            for (int y = 0; y < 8; y++) if (q.be[y]) settled[word][y*8+:8] = q.data[y*8+:8];
          end else begin
            history[word].push_back('{slot_inst[t], q.be, q.data});
          end
        end
        slot_left[t][j]--;
        if (slot_left[t][j] == 0) slot_closed[t][j] = 1'b1;
      end

      // Commit: queued saves are cleared and the writes become permanent
      if (do_commit) begin
        automatic int inst = slot_inst[commit_target];
        slot_committed[commit_target] = 1'b1;
        for (int b = 0; b < BANKS; b++) begin
          foreach (queue[b][k]) if (queue[b][k].inst == inst) queue[b][k].save = 1'b0;
        end
        for (int w = 0; w < NWORD; w++) begin
          while (history[w].size() != 0 && history[w][0].inst == inst) begin
            automatic change_t c = history[w].pop_front();
            for (int y = 0; y < 8; y++) if (c.be[y]) settled[w][y*8+:8] = c.data[y*8+:8];
          end
          foreach (history[w][k]) begin
            if (history[w][k].inst == inst) begin
              fail($sformatf(
                   "committed write of %0d to word %0d behind one of %0d",
                   inst,
                   w,
                   history[w][0].inst
                   ));
            end
          end
        end
      end

      // Kill or fault
      if (do_kill) begin
        hit_kill++;
        if (do_fault) hit_fault++;
        for (int b = 0; b < BANKS; b++) begin
          for (int k = queue[b].size() - 1; k >= 0; k--) begin
            automatic int t = queue[b][k].tag;
            if (!kill_set[t] || queue[b][k].inst != slot_inst[t]) continue;
            if (do_fault && t == kill_target) begin
              queue[b][k].save = 1'b0;
              if (queue[b][k].group > fault_group) queue[b][k].be = 8'h00;
              if (queue[b][k].group == fault_group) queue[b][k].be &= ~fault_be;
              if (queue[b][k].group >= fault_group && queue[b][k].be == 0) queue[b].delete(k);
            end else begin
              queue[b].delete(k);
            end
          end
        end
        for (int w = 0; w < NWORD; w++) begin
          for (int k = history[w].size() - 1; k >= 0; k--) begin
            automatic int inst = history[w][k].inst;
            foreach (order[x]) begin
              automatic int t = order[x];
              if (!kill_set[t] || slot_inst[t] != inst) continue;
              if (do_fault && t == kill_target) begin
                automatic int j = w - slot_base[t] * WPR;
                if (j > fault_group) history[w][k].be = 8'h00;
                if (j == fault_group) history[w][k].be &= ~fault_be;
                if (history[w][k].be == 0) history[w].delete(k);
              end else begin
                history[w].delete(k);
              end
            end
          end
        end
        if (do_fault) begin
          automatic int inst = slot_inst[kill_target];
          for (int w = 0; w < NWORD; w++) begin
            while (history[w].size() != 0 && history[w][0].inst == inst) begin
              automatic change_t c = history[w].pop_front();
              for (int y = 0; y < 8; y++) if (c.be[y]) settled[w][y*8+:8] = c.data[y*8+:8];
            end
          end
        end
        for (int k = order.size() - 1, first = position(kill_target); k >= first; k--) begin
          automatic int t = order[k];
          slot_valid[t] = 1'b0;
          if (do_fault && t == kill_target) slot_faulted[t] = 1'b1;
          order.delete(k);
        end
        expected_tag = kill_target;
        kill_tag_model = kill_target;
        kill_be_model = fault_be;
        rb_expect = cycle + RB_AFTER_KILL;
        rollback_active = 1'b1;
        if (early_issue) cand_valid = 1'b0;
        rollback_cycle = cycle;
        restores_max   = -1;
        drain_cycles   = 0;
        drain_stalled  = 1'b0;
      end

      // Issue
      if (do_issue) begin
        automatic int t = expected_tag;
        slot_valid[t] = 1'b1;
        slot_inst[t] = next_inst++;
        slot_spec[t] = cand_spec;
        slot_committed[t] = 1'b0;
        slot_base[t] = cand_base;
        slot_lo[t] = cand_lo;
        slot_hi[t] = cand_hi;
        for (int j = 0; j < NGRP; j++) begin
          slot_closed[t][j] = 1'b0;
          slot_saved[t][j] = 1'b0;
          slot_overwritten[t][j] = 1'b0;
          slot_left[t][j] = $urandom_range(3, 1);
        end
        if (!cand_spec) hit_nonspec++;
        if (rollback_active) hit_early_issue++;
        order.push_back(t);
        expected_tag = (t + 1) % NSLOT;
        cand_valid   = 1'b0;
      end

      // Retire
      for (int t = 0; t < NSLOT; t++) begin
        automatic bit done = 1'b1;
        if (slot_valid[t]) begin
          for (int j = slot_lo[t]; j < slot_hi[t]; j++) done &= slot_closed[t][j];
          if (slot_committed[t] && done && !queued_of(slot_inst[t])) begin
            slot_valid[t] = 1'b0;
            order.delete(position(t));
          end
        end else if (slot_faulted[t] && !queued_of(slot_inst[t]) && !held_model(t)) begin
          slot_faulted[t] = 1'b0;
        end
      end

      // Rollback and drain measurement
      if (rollback_active) begin
        if (drain_seen) drain_cycles++;
        if (cycle == rollback_cycle + RB_AFTER_KILL - 1) begin
          restores_max = 0;
          for (int s = 0; s < NSUB; s++) begin
            automatic int pending = 0;
            foreach (log_model[s][k]) pending += int'(log_model[s][k].pend);
            if (pending > restores_max) restores_max = pending;
            foreach (log_model[s][k]) begin
              for (int x = k + 1; x < log_model[s].size(); x++) begin
                if (log_model[s][k].pend && log_model[s][x].pend &&
                    log_model[s][k].bank == log_model[s][x].bank &&
                    log_model[s][k].row == log_model[s][x].row) begin
                  hit_same_word++;
                end
              end
            end
          end
          if (restores_max >= CROWD && CROWD > 1) hit_crowd++;
        end
        if (cycle >= rollback_cycle + RB_AFTER_KILL && !any_pending()) begin
          rollbacks++;
          if (!drain_stalled && drain_cycles != restores_max) begin
            fail($sformatf("drain of %0d restores took %0d cycles", restores_max, drain_cycles));
          end
          if (drain_cycles > rollback_bound) drains_past_bound++;
          if (restores_max > restores_max_seen) restores_max_seen = restores_max;
          if (drain_cycles > drain_max) drain_max = drain_cycles;
          rollback_active = 1'b0;
          check_state("after the drain");
        end
      end
      if (!rollback_active && cycle % CHECK_PERIOD == 0) check_state("in traffic");
    end

    $display("rollbacks %0d, rollback done %0d cycles after the kill handshake, %s %0d",
             rollbacks, RB_FROM_KILL, "live entries at a kill up to", live_max);
    $display("drain up to %0d cycles for up to %0d restores in one sub-log, %0d drains past %s",
             drain_max, restores_max_seen, drains_past_bound, "live / BANKS + 6");
    $display("saves %0d, dropped %0d, kills %0d, faults %0d, freed at fault %0d", hit_save_live,
             hit_save_drop, hit_kill, hit_fault, hit_fault_free);
    $display("partial restores %0d, skipped bytes %0d, kill at landing %0d, kill at read %0d",
             hit_partial, hit_skip, hit_kill_landing, hit_kill_read);
    $display("saves of killed tags refused %0d, lost to a read %0d, beside a restore %0d, %s %0d",
             hit_kill_refused, hit_save_lost, hit_save_by_restore, "drain skips",
             hit_drain_skip);
    $display("crowded drains %0d, same word %0d, stalls %0d, refused %0d", hit_crowd,
             hit_same_word, hit_stall, hit_over);
    $display(
        "turns %0d, restore waits %0d, resets in rollback %0d, in drain %0d, issue after reset %0d",
        hit_turn, hit_restore_wait, hit_reset_rollback, hit_reset_drain, hit_issue_after_reset);
    $display("non-speculative %0d, issues in a drain %0d", hit_nonspec, hit_early_issue);

    // Every rule must have been exercised. With one-entry sub-logs, faults
    // find few live entries below the fault group and a drain is too short
    // for an issue to meet it, so those counts are relaxed there. A save
    // beside a restore needs a tag issued during the drain, which is rare.
    if (hit_save_live < MIN_HITS || hit_save_drop < MIN_HITS || hit_kill < MIN_HITS ||
        hit_fault < MIN_HITS || hit_fault_free < (SUB_DEPTH > 1 ? MIN_HITS : 3) ||
        hit_partial < MIN_HITS ||
        hit_skip < MIN_HITS && SUB_DEPTH > 1 || hit_kill_landing < MIN_HITS ||
        hit_kill_read < MIN_HITS || hit_kill_refused < MIN_HITS || hit_save_lost < MIN_HITS ||
        hit_save_by_restore < (SUB_DEPTH > 1 ? 2 : 0) || hit_crowd < MIN_HITS && CROWD > 1 ||
        hit_same_word < MIN_HITS && SUB_DEPTH > 1 || hit_stall < MIN_HITS ||
        hit_over < MIN_HITS && NGRP / NSUB > SUB_DEPTH ||
        hit_restore_wait < MIN_HITS || hit_reset_rollback < 3 || hit_reset_drain < 3 ||
        hit_issue_after_reset < 3 || hit_nonspec < MIN_HITS ||
        hit_early_issue < MIN_HITS && SUB_DEPTH > 1) begin
      fail("a rule was not exercised enough");
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS undo");
    $finish;
  end

endmodule
