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

  localparam int REG_BYTES = VLEN / 8;
  localparam int NREQ = NR + XL_REQS;
  localparam int WAIT_BOUND = 2 * NR;
  localparam int RUN_CYCLES = 100000;
  localparam int PHASE_CYCLES = 2000;
  localparam int RESET_AT = RUN_CYCLES / 2;
  localparam int RESET_LEN = 3;
  localparam int STALL_LIMIT = 600;
  localparam int WATCHDOG_CYCLES = RUN_CYCLES + 4 * STALL_LIMIT;
  localparam int BANK_LOG = $clog2(BANKS);
  localparam int WPR_LOG = $clog2(WPR);
  localparam int SKEW_SHIFT = (BANK_LOG > WPR_LOG) ? BANK_LOG - WPR_LOG : 0;
  localparam int MAX_EEW = (ELEN == 64) ? 3 : 2;

  // Stream kinds
  localparam int K_SLIDE = 0;  // one group per window from a random offset
  localparam int K_CRAWL = 1;  // random moves of one group or less
  localparam int K_GATHER = 2;  // random indices
  localparam int K_REDUCE = 3;  // aligned windows
  localparam int K_CROSS = 4;  // windows across register boundaries
  localparam int K_WOBBLE = 5;  // moves up and down by one group or less
  localparam int K_TAIL = 6;  // windows running past the end of the group
  localparam int NKINDS = 7;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;
  int   cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      $fatal(1, "tb_xlane failed");
    end
  end

  // DUT
  logic s_xl_valid = 1'b0;
  logic s_xl_ready;
  logic [TAG_W-1:0] s_xl_tag = '0;
  logic [OPND_W-1:0] s_xl_opnd = '0;
  logic [VL_W-1:0] s_xl_index = '0;
  logic s_xl_last = 1'b0;
  logic m_xl_valid;
  logic [DLEN-1:0] m_xl_data;
  logic m_xl_err;
  logic [ERR_W-1:0] m_xl_err_code;
  logic lk_inflight;
  logic lk_xlane;
  logic lk_in_range;
  logic lk_released;
  logic lk_drop;
  logic lk_written;
  logic [REG_W-1:0] lk_base;
  logic [2:0] lk_eew;
  logic [1:0] lk_emul;
  logic [1:0] lk_frac;
  logic [TAG_W-1:0] raw_tag;
  logic [XL_REQS*WORD_W-1:0] raw_word;
  logic [XL_REQS-1:0] raw_ok;
  logic rel_valid;
  logic [TAG_W-1:0] rel_tag;
  logic [OPND_W-1:0] rel_opnd;
  logic kill_valid = 1'b0;
  logic [NR-1:0] rd_req;
  logic [NR-1:0] rd_grant;
  logic [XL_REQS-1:0] xl_req;
  logic [XL_REQS*BANK_W-1:0] xl_bank;
  logic [XL_REQS*ROW_W-1:0] xl_row;
  logic [XL_REQS*DLEN-1:0] xl_rd_data = '0;

  dvr_xlane #(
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
      .s_xl_valid(s_xl_valid),
      .s_xl_ready(s_xl_ready),
      .s_xl_tag(s_xl_tag),
      .s_xl_opnd(s_xl_opnd),
      .s_xl_index(s_xl_index),
      .s_xl_last(s_xl_last),
      .m_xl_valid(m_xl_valid),
      .m_xl_data(m_xl_data),
      .m_xl_err(m_xl_err),
      .m_xl_err_code(m_xl_err_code),
      .lk_inflight(lk_inflight),
      .lk_xlane(lk_xlane),
      .lk_in_range(lk_in_range),
      .lk_released(lk_released),
      .lk_drop(lk_drop),
      .lk_written(lk_written),
      .lk_base(lk_base),
      .lk_eew(lk_eew),
      .lk_emul(lk_emul),
      .lk_frac(lk_frac),
      .raw_tag(raw_tag),
      .raw_word(raw_word),
      .raw_ok(raw_ok),
      .rel_valid(rel_valid),
      .rel_tag(rel_tag),
      .rel_opnd(rel_opnd),
      .kill_valid(kill_valid),
      .rd_req(rd_req),
      .rd_grant(rd_grant),
      .xl_req(xl_req),
      .xl_bank(xl_bank),
      .xl_row(xl_row),
      .xl_rd_data(xl_rd_data)
  );

  task automatic fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_xlane failed");
  endtask

  // BANK MAP MODEL
  // Written from the specification's formula, independently of dvr_map.
  function automatic int map_skew(int register);
    int x = register >> SKEW_SHIFT;
    int sum = 0;
    while (x > 0) begin
      sum += x % BANKS;
      x /= BANKS;
    end
    return sum % BANKS;
  endfunction

  function automatic int map_bank(int word);
    return (word + map_skew(word / WPR)) % BANKS;
  endfunction

  function automatic int map_word(int bank, int row);
    for (int k = 0; k < BANKS; k++) begin
      if (map_bank(row * BANKS + k) == bank) return row * BANKS + k;
    end
    return -1;
  endfunction

  // OPERAND GEOMETRY
  // EMUL is 2 ** emul registers, or 1 / 2 ** frac of one for a fraction
  function automatic int group_bytes(int emul, int frac);
    return (REG_BYTES << emul) >> frac;
  endfunction

  function automatic int group_count(int emul, int frac);
    return (group_bytes(emul, frac) + DBYTES - 1) / DBYTES;
  endfunction

  function automatic int element_count(int eew, int emul, int frac);
    if (eew == EEW_1) return VLEN;
    return group_bytes(emul, frac) >> eew;
  endfunction

  function automatic int group_elements(int eew);
    if (eew == EEW_1) return DLEN;
    return DBYTES >> eew;
  endfunction

  function automatic int byte_of(int eew, int index);
    if (eew == EEW_1) return index / 8;
    return index << eew;
  endfunction

  // REGISTER CONTENTS
  // ref_word is the value program order gives to every reader in flight,
  // bank_word what a bank read returns. They differ only in words that an
  // older writer has not closed yet (pending).
  logic [DLEN-1:0] ref_word[NWORD];
  logic [DLEN-1:0] bank_word[NWORD];
  bit pending[NWORD];
  int n_pending = 0;

  function automatic logic [DLEN-1:0] random_word();
    logic [DLEN-1:0] value;
    for (int k = 0; k < DLEN / 32; k++) value[k*32+:32] = $urandom;
    return value;
  endfunction

  initial begin
    for (int w = 0; w < NWORD; w++) begin
      ref_word[w]  = random_word();
      bank_word[w] = ref_word[w];
      pending[w]   = 1'b0;
    end
  end

  // SCOREBOARD MODEL
  bit slot_busy[NSLOT];
  bit op_decl[NSLOT][NOPND];
  bit op_xl[NSLOT][NOPND];
  int op_base[NSLOT][NOPND];
  int op_eew[NSLOT][NOPND];
  int op_emul[NSLOT][NOPND];
  int op_frac[NSLOT][NOPND];
  bit op_rel[NSLOT][NOPND];  // release seen, the hold on younger writers ends
  bit op_order[NSLOT][NOPND];  // released as the lookup shows it
  bit op_done[NSLOT][NOPND];  // request with last taken
  bit op_made[NSLOT][NOPND];  // stream generated
  int stream_q[NSLOT][NOPND][$];
  int head_tag = 0;
  int next_tag = 0;
  int n_busy = 0;

  // KILL STATE
  bit kill_now = 1'b0;  // kill handshake in this cycle
  bit [NSLOT-1:0] kill_set = '0;
  int last_kill_cycle = -100;

  always_comb begin
    lk_inflight = slot_busy[s_xl_tag];
    lk_xlane = op_decl[s_xl_tag][s_xl_opnd] && op_xl[s_xl_tag][s_xl_opnd];
    lk_in_range = byte_of(op_eew[s_xl_tag][s_xl_opnd], int'(s_xl_index)) <
        group_bytes(op_emul[s_xl_tag][s_xl_opnd], op_frac[s_xl_tag][s_xl_opnd]);
    lk_released = op_order[s_xl_tag][s_xl_opnd];
    lk_base = REG_W'(op_base[s_xl_tag][s_xl_opnd]);
    lk_eew = 3'(op_eew[s_xl_tag][s_xl_opnd]);
    lk_emul = 2'(op_emul[s_xl_tag][s_xl_opnd]);
    lk_frac = 2'(op_frac[s_xl_tag][s_xl_opnd]);
    lk_drop = kill_now && kill_set[s_xl_tag];
    lk_written = operand_written(int'(s_xl_tag), int'(s_xl_opnd));
  end

  // Every group of the operand's register group clear of RAW
  function automatic bit operand_written(int tag, int opnd);
    int first = op_base[tag][opnd] * WPR;
    for (int w = first; w < first + group_count(op_emul[tag][opnd], op_frac[tag][opnd]); w++) begin
      if (w < NWORD && pending[w]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // RAW: the scoreboard answers for the queried words from its own state.
  always_comb begin
    for (int k = 0; k < XL_REQS; k++) begin
      raw_ok[k] = !pending[raw_word[k*WORD_W+:WORD_W]];
    end
  end

  function automatic bit word_held(int word, int except_tag);
    for (int t = 0; t < NSLOT; t++) begin
      if (!slot_busy[t] || t == except_tag) continue;
      for (int o = 0; o < NOPND; o++) begin
        if (op_decl[t][o] && op_xl[t][o] && !op_rel[t][o] && word >= op_base[t][o] * WPR &&
            word < op_base[t][o] * WPR + group_count(
                op_emul[t][o], op_frac[t][o]
            )) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // LANE ARBITER MODEL
  // NR read ports with random traffic, ranked as dvr_rdarb ranks them. The
  // cross-lane requests win their banks outright.
  bit port_valid[NR];
  int port_bank[NR];
  int port_age[NR];
  int req_wait[NREQ];
  bit req_valid[NREQ];
  int req_bank[NREQ];
  bit req_win[NREQ];

  function automatic bit beats(int q, int p);
    bit urgent_q = req_wait[q] >= NR;
    bit urgent_p = req_wait[p] >= NR;
    if (urgent_q != urgent_p) return urgent_q;
    if (urgent_q && req_wait[q] != req_wait[p]) return req_wait[q] > req_wait[p];
    if (port_age[q] != port_age[p]) return port_age[q] < port_age[p];
    return q < p;
  endfunction

  always_comb begin
    for (int p = 0; p < NR; p++) begin
      req_valid[p] = port_valid[p];
      req_bank[p]  = port_bank[p];
    end
    for (int k = 0; k < XL_REQS; k++) begin
      req_valid[NR+k] = xl_req[k];
      req_bank[NR+k]  = int'(xl_bank[k*BANK_W+:BANK_W]);
    end
    for (int p = 0; p < NREQ; p++) begin
      req_win[p] = req_valid[p];
      for (int q = 0; q < NREQ; q++) begin
        if (p < NR && q != p && req_valid[q] && req_bank[q] == req_bank[p] &&
            (q >= NR || beats(q, p))) begin
          req_win[p] = 1'b0;
        end
      end
    end
    for (int p = 0; p < NR; p++) begin
      rd_req[p]   = port_valid[p];
      rd_grant[p] = req_win[p];
    end
  end

  // Lane return pipeline: grant, bank read, data on xl_rd_data
  bit ret1_valid[XL_REQS];
  int ret1_word[XL_REQS];
  bit ret2_valid[XL_REQS];
  logic [DLEN-1:0] ret2_data[XL_REQS];

  // REQUESTER
  bit cur_valid = 1'b0;
  int cur_tag;
  int cur_opnd;
  int cur_index;
  bit cur_last;
  int cur_first;
  bit cur_after_last;  // same operand as the last request taken a cycle ago
  int pick_tag = -1;
  int pick_opnd = -1;

  // Model of the unit's stream, for the ready
  bit ctx_valid = 1'b0;
  int ctx_tag;
  int ctx_opnd;
  int ctx_held;

  // Windows taken one and two cycles ago, whose groups the bank requests read
  typedef struct {
    bit valid;
    bit pair;
    int tag;
    int opnd;
    int index;
  } window_t;
  window_t stage1 = '{default: 0};
  window_t stage2 = '{default: 0};

  // EXPECTED RESPONSES
  typedef struct {
    int due;
    bit err;
    logic [ERR_W-1:0] code;
    logic [DLEN-1:0] data;
    int tag;
    int opnd;
    int index;
    bit dropped;  // tag killed after the handshake, so the requester drops the data
  } resp_t;
  resp_t resp_q[$];
  int rel_due = -1;
  bit rel_seen = 1'b0;  // release of the last cycle
  int rel_seen_tag;
  int rel_seen_opnd;
  int rel_exp_tag;
  int rel_exp_opnd;

  // PHASES
  bit quiet_phase;
  int port_density;

  // COVERAGE
  int n_take = 0;
  int n_near = 0;
  int n_far = 0;
  int n_same_bank = 0;
  int n_held_only = 0;
  int n_down = 0;
  int n_tail_zero = 0;
  int n_eew1 = 0;
  int n_err[16];
  int n_kill = 0;
  int n_kill_mid = 0;
  int n_rel = 0;
  int n_ready_checked = 0;
  int n_ready_stop = 0;
  int n_ready_busy = 0;
  int n_full_rate = 0;
  int n_kind[NKINDS];
  int n_urgent = 0;
  int n_pending_made = 0;
  int n_boundary = 0;
  int n_v15_end = 0;
  int n_v16_start = 0;
  int n_kill_far = 0;
  int n_order_next = 0;
  int n_frac = 0;
  int n_frac_zero = 0;
  int n_frac_range = 0;
  int max_wait = 0;

  initial begin
    for (int c = 0; c < 16; c++) n_err[c] = 0;
    for (int k = 0; k < NKINDS; k++) n_kind[k] = 0;
    for (int p = 0; p < NR; p++) port_valid[p] = 1'b0;
    for (int p = 0; p < NREQ; p++) req_wait[p] = 0;
    for (int k = 0; k < XL_REQS; k++) begin
      ret1_valid[k] = 1'b0;
      ret2_valid[k] = 1'b0;
    end
    for (int t = 0; t < NSLOT; t++) begin
      slot_busy[t] = 1'b0;
      for (int o = 0; o < NOPND; o++) begin
        op_decl[t][o] = 1'b0;
        op_xl[t][o] = 1'b0;
        op_base[t][o] = 0;
        op_eew[t][o] = 0;
        op_emul[t][o] = 0;
        op_frac[t][o] = 0;
        op_rel[t][o] = 1'b0;
        op_order[t][o] = 1'b0;
        op_done[t][o] = 1'b0;
        op_made[t][o] = 1'b0;
      end
    end
  end

  // EXPECTED WINDOW
  function automatic logic [DLEN-1:0] expected_window(int tag, int opnd, int index);
    logic [DLEN-1:0] window = '0;
    int base = op_base[tag][opnd];
    int total = group_bytes(op_emul[tag][opnd], op_frac[tag][opnd]);
    int first = byte_of(op_eew[tag][opnd], index);
    for (int k = 0; k < DBYTES; k++) begin
      int b = first + k;
      if (b < total) window[k*8+:8] = ref_word[base*WPR+b/DBYTES][(b%DBYTES)*8+:8];
    end
    return window;
  endfunction

  // Every bank read must be a group of the presented window.
  function automatic bit window_needs(int tag, int opnd, int index, int word);
    int total = group_count(op_emul[tag][opnd], op_frac[tag][opnd]);
    int first = byte_of(op_eew[tag][opnd], index);
    int group = first / DBYTES;
    bit upper = (first % DBYTES != 0) && group + 1 < total;
    int lower_word = op_base[tag][opnd] * WPR + group;
    return word == lower_word || (upper && word == lower_word + 1);
  endfunction

  function automatic logic [ERR_W-1:0] expected_code(int tag, int opnd, int index);
    if (!slot_busy[tag]) return ERR_NOTAG;
    if (!(op_decl[tag][opnd] && op_xl[tag][opnd])) return ERR_OPERAND;
    if (index >= element_count(op_eew[tag][opnd], op_emul[tag][opnd], op_frac[tag][opnd]))
      return ERR_RANGE;
    if (op_order[tag][opnd]) return ERR_ORDER;
    return ERR_NONE;
  endfunction

  // STREAM GENERATION
  function automatic void make_stream(int tag, int opnd);
    int eew = op_eew[tag][opnd];
    int emul = op_emul[tag][opnd];
    int frac = op_frac[tag][opnd];
    int count = element_count(eew, emul, frac);
    int step = group_elements(eew);
    int kind = $urandom_range(NKINDS - 1);
    int index;
    int windows;
    if (kind == K_CROSS && emul == 0) kind = K_SLIDE;
    n_kind[kind]++;
    stream_q[tag][opnd].delete();
    case (kind)
      K_SLIDE: begin
        index = $urandom_range(2 * step);
        if (index >= count) index = $urandom_range(count - 1);
        windows = $urandom_range(1, 24);
        while (index < count && windows > 0) begin
          stream_q[tag][opnd].push_back(index);
          index += step;
          windows--;
        end
      end
      K_CRAWL, K_WOBBLE: begin
        index   = $urandom_range(count - 1);
        windows = $urandom_range(2, 16);
        while (windows > 0) begin
          stream_q[tag][opnd].push_back(index);
          if (kind == K_WOBBLE && $urandom_range(1)) index -= $urandom_range(step);
          else index += $urandom_range(step);
          if (index < 0) index = 0;
          if (index >= count) break;
          windows--;
        end
      end
      K_GATHER: begin
        windows = $urandom_range(1, 8);
        repeat (windows) stream_q[tag][opnd].push_back($urandom_range(count - 1));
      end
      K_REDUCE: begin
        for (int g = 0; g < group_count(emul, frac) && g < 16; g++)
        stream_q[tag][opnd].push_back(g * step);
      end
      K_CROSS: begin
        // A window that starts a few bytes below a register boundary
        int boundary = $urandom_range(1, (1 << emul) - 1) * REG_BYTES;
        int below = $urandom_range(1, DBYTES - 1);
        int first = boundary - below;
        index   = (eew == EEW_1) ? first * 8 + $urandom_range(7) : first >> eew;
        windows = $urandom_range(1, 4);
        while (index < count && windows > 0) begin
          stream_q[tag][opnd].push_back(index);
          index += step;
          windows--;
        end
      end
      default: begin
        index = count - $urandom_range(1, 2 * step);
        if (index < 0) index = 0;
        while (index < count) begin
          stream_q[tag][opnd].push_back(index);
          index += $urandom_range(1, step);
        end
      end
    endcase
    if (stream_q[tag][opnd].size() == 0) stream_q[tag][opnd].push_back(0);
    op_made[tag][opnd] = 1'b1;
  endfunction

  // READY RULE
  // The stage takes a request at once unless the cycle follows a window of
  // two groups in one bank, the window waits for RAW (its new group when
  // near, the whole register group when far), or a read-port request would
  // be urgent by the window's last grant: none for a refused request or a
  // window of held groups, one cycle after the handshake for a near window
  // with a new group, two for a far one. stop is set when only the last
  // holds it.
  function automatic bit ready_rule(int tag, int opnd, int index, bit busy, output bit stop);
    int eew = op_eew[tag][opnd];
    int total = group_count(op_emul[tag][opnd], op_frac[tag][opnd]);
    int first = byte_of(eew, index);
    int group = first / DBYTES;
    bit upper = (first % DBYTES != 0) && group + 1 < total;
    int word = op_base[tag][opnd] * WPR + group;
    int reach;
    int new_word;
    bit clear;
    bit urgent_by;
    stop = 1'b0;
    if (busy) return 1'b0;
    new_word = -1;
    if (expected_code(tag, opnd, index) != ERR_NONE) begin
      reach = 0;
      clear = 1'b1;
    end else if (ctx_valid && ctx_tag == tag && ctx_opnd == opnd &&
                 (group == ctx_held || group == ctx_held - 1 ||
                  (group == ctx_held + 1 && !upper))) begin
      if (group == ctx_held && upper) new_word = word + 1;
      else if (group != ctx_held) new_word = word;
      reach = (new_word >= 0) ? 1 : 0;
      clear = new_word < 0 || !pending[new_word];
    end else begin
      reach = 2;
      clear = operand_written(tag, opnd);
    end
    urgent_by = 1'b0;
    for (int p = 0; p < NR; p++) if (req_wait[p] >= NR - reach) urgent_by = 1'b1;
    stop = clear && urgent_by;
    return clear && !urgent_by;
  endfunction

  // Stream model update at a take, as the unit moves its held group
  function automatic bit track_take(int tag, int opnd, int index, bit last);
    int eew = op_eew[tag][opnd];
    int total = group_count(op_emul[tag][opnd], op_frac[tag][opnd]);
    int first = byte_of(eew, index);
    int group = first / DBYTES;
    bit upper = (first % DBYTES != 0) && group + 1 < total;
    bit near = ctx_valid && ctx_tag == tag && ctx_opnd == opnd &&
        (group == ctx_held || group == ctx_held - 1 || (group == ctx_held + 1 && !upper));
    if (near) begin
      n_near++;
      if (group == ctx_held && !upper) n_held_only++;
      if (group == ctx_held - 1) n_down++;
    end else begin
      n_far++;
      if (upper && map_bank(
              op_base[tag][opnd] * WPR + group
          ) == map_bank(
              op_base[tag][opnd] * WPR + group + 1
          )) begin
        n_same_bank++;
      end
    end
    if (upper && (op_base[tag][opnd] * WPR + group + 1) % WPR == 0) n_boundary++;
    if (op_base[tag][opnd] * WPR + group + (upper ? 1 : 0) == 16 * WPR - 1) n_v15_end++;
    if (op_base[tag][opnd] * WPR + group == 16 * WPR) n_v16_start++;
    if ((first % DBYTES != 0) && group + 1 >= total) n_tail_zero++;
    if (eew == EEW_1) n_eew1++;
    ctx_valid = !last;
    ctx_tag   = tag;
    ctx_opnd  = opnd;
    ctx_held  = upper ? group + 1 : group;
    return !near && upper && map_bank(
        op_base[tag][opnd] * WPR + group
    ) == map_bank(
        op_base[tag][opnd] * WPR + group + 1
    );
  endfunction

  // ERROR REQUESTS
  function automatic bit pick_error(output int tag, output int opnd, output int index);
    int kind = $urandom_range(3);
    int tries;
    tag   = 0;
    opnd  = 0;
    index = 0;
    case (kind)
      0: begin
        if (n_busy == NSLOT) return 1'b0;
        tag   = (next_tag + $urandom_range(NSLOT - n_busy - 1)) % NSLOT;
        opnd  = $urandom_range(NOPND - 1);
        index = $urandom_range(VLEN - 1);
        return 1'b1;
      end
      1: begin
        for (tries = 0; tries < 16; tries++) begin
          tag  = $urandom_range(NSLOT - 1);
          opnd = $urandom_range(NOPND - 1);
          if (slot_busy[tag] && !(op_decl[tag][opnd] && op_xl[tag][opnd])) begin
            index = $urandom_range(VLEN - 1);
            return 1'b1;
          end
        end
        return 1'b0;
      end
      2: begin
        for (tries = 0; tries < 16; tries++) begin
          tag  = $urandom_range(NSLOT - 1);
          opnd = $urandom_range(NOPND - 1);
          if (slot_busy[tag] && op_decl[tag][opnd] && op_xl[tag][opnd]) begin
            int count = element_count(op_eew[tag][opnd], op_emul[tag][opnd], op_frac[tag][opnd]);
            index = $urandom_range(count, (1 << VL_W) - 1);
            return 1'b1;
          end
        end
        return 1'b0;
      end
      default: begin
        for (tries = 0; tries < 16; tries++) begin
          tag  = $urandom_range(NSLOT - 1);
          opnd = $urandom_range(NOPND - 1);
          if (slot_busy[tag] && op_decl[tag][opnd] && op_xl[tag][opnd] && op_order[tag][opnd]) begin
            index = $urandom_range(
                element_count(op_eew[tag][opnd], op_emul[tag][opnd], op_frac[tag][opnd]) - 1);
            return 1'b1;
          end
        end
        return 1'b0;
      end
    endcase
  endfunction

  // ISSUE
  function automatic void issue(bit quiet);
    int tag = next_tag;
    bit any_xl = 1'b0;
    slot_busy[tag] = 1'b1;
    for (int o = 0; o < NOPND; o++) begin
      int choice = $urandom_range(99);
      op_rel[tag][o]   = 1'b0;
      op_order[tag][o] = 1'b0;
      op_done[tag][o]  = 1'b0;
      op_made[tag][o]  = 1'b0;
      stream_q[tag][o].delete();
      op_decl[tag][o] = choice < 85;
      op_xl[tag][o]   = o != OPND_MASK && choice < 65;
      op_frac[tag][o] = 0;
      if (o == OPND_MASK) begin
        op_base[tag][o] = 0;
        op_eew[tag][o]  = EEW_1;
        op_emul[tag][o] = 0;
      end else if ($urandom_range(99) < 15) begin
        op_eew[tag][o]  = EEW_1;
        op_emul[tag][o] = 0;
        op_base[tag][o] = $urandom_range(NREGS - 1);
      end else if ($urandom_range(99) < 20) begin
        // Fractional EMUL, no smaller than EEW / ELEN
        op_eew[tag][o]  = $urandom_range(MAX_EEW);
        op_emul[tag][o] = 0;
        op_frac[tag][o] = $urandom_range(1, 3);
        while (op_frac[tag][o] > 0 &&
               (REG_BYTES >> op_frac[tag][o]) < (REG_BYTES << op_eew[tag][o]) * 8 / ELEN) begin
          op_frac[tag][o]--;
        end
        op_base[tag][o] = $urandom_range(NREGS - 1);
      end else begin
        op_eew[tag][o]  = $urandom_range(MAX_EEW);
        op_emul[tag][o] = $urandom_range(3);
        if ($urandom_range(99) < 15) begin
          // groups that end at v15 or start at v16
          op_emul[tag][o] = 3;
          op_base[tag][o] = $urandom_range(1) ? 8 : 16;
        end else begin
          op_base[tag][o] = $urandom_range((NREGS >> op_emul[tag][o]) - 1) << op_emul[tag][o];
        end
      end
      if (op_decl[tag][o] && op_xl[tag][o]) any_xl = 1'b1;
    end
    if (!any_xl) begin
      op_decl[tag][0] = 1'b1;
      op_xl[tag][0]   = 1'b1;
    end

    // Older writers still to close some words of the new operands
    if (!quiet) begin
      for (int o = 0; o < NOPND; o++) begin
        if (!(op_decl[tag][o] && op_xl[tag][o])) continue;
        for (
            int w = op_base[tag][o] * WPR;
            w < op_base[tag][o] * WPR + group_count(op_emul[tag][o], op_frac[tag][o]);
            w++
        ) begin
          if (!pending[w] && !word_held(w, tag) && $urandom_range(99) < 20) begin
            pending[w]  = 1'b1;
            ref_word[w] = random_word();
            n_pending++;
            n_pending_made++;
          end
        end
      end
    end

    next_tag = (next_tag + 1) % NSLOT;
    n_busy++;
  endfunction

  // RESET OF THE MODEL
  function automatic bit after_reset(int now);
    return now >= 3 && now < 3 + 2 * NR ||
        now >= RESET_AT + RESET_LEN && now < RESET_AT + RESET_LEN + 2 * NR;
  endfunction

  function automatic void reset_model();
    for (int w = 0; w < NWORD; w++) begin
      if (pending[w]) bank_word[w] = ref_word[w];
      pending[w] = 1'b0;
    end
    n_pending = 0;
    for (int t = 0; t < NSLOT; t++) slot_busy[t] = 1'b0;
    for (int p = 0; p < NR; p++) port_valid[p] = 1'b0;
    for (int p = 0; p < NREQ; p++) req_wait[p] = 0;
    for (int k = 0; k < XL_REQS; k++) begin
      ret1_valid[k] = 1'b0;
      ret2_valid[k] = 1'b0;
    end
    head_tag = 0;
    next_tag = 0;
    n_busy = 0;
    kill_now = 1'b0;
    kill_set = '0;
    cur_valid = 1'b0;
    ctx_valid = 1'b0;
    stage1 = '{default: 0};
    stage2 = '{default: 0};
    resp_q.delete();
    rel_due = -1;
    rel_seen = 1'b0;
  endfunction

  // CYCLE
  // Every edge first samples what the unit did in the cycle that ended,
  // then, after the unit's flops have settled, updates the models and
  // drives the next cycle.
  always @(posedge clk) begin
    bit sampled_rst;
    bit take;
    bit take_err;
    bit granted[NREQ];
    bit xl_valid_now[XL_REQS];
    int xl_word_now[XL_REQS];
    logic [DLEN-1:0] bank_now[XL_REQS];
    bit rel_now;
    int rel_tag_now;
    int rel_opnd_now;
    bit kill_was;
    bit [NSLOT-1:0] kill_set_was;
    bit dropped;
    bit valid_was[NREQ];
    bit done;
    bit found;
    int now;
    int younger;
    int victim;
    bit last_taken;
    bit want_error;
    int window_end;
    int last_tag;
    int last_opnd;
    int rank;
    int tag;
    int opnd;
    int index;
    logic [ERR_W-1:0] code;
    resp_t r;
    bit exp_ready;
    bit exp_stop;
    window_t taken_window;

    now = cycle;
    sampled_rst = rst_n;

    // SAMPLE
    take = 1'b0;
    take_err = 1'b0;
    taken_window = '{default: 0};
    last_taken = 1'b0;
    dropped = 1'b0;
    if (!sampled_rst) begin
      if (s_xl_ready) fail("ready while reset is asserted");
      if (m_xl_valid) fail("response while reset is asserted");
      if (xl_req != '0) fail("bank request while reset is asserted");
    end else begin
      // responses due now
      if (resp_q.size() > 0 && resp_q[0].due == now) begin
        r = resp_q.pop_front();
        if (!m_xl_valid) fail("response missing");
        if (m_xl_err != r.err || m_xl_err_code != r.code) begin
          fail($sformatf(
               "response err %0b code %0d, expected err %0b code %0d",
               m_xl_err,
               m_xl_err_code,
               r.err,
               r.code
               ));
        end
        if (m_xl_data != r.data && !r.dropped) begin
          for (int k = 0; k < DBYTES; k++) begin
            if (m_xl_data[k*8+:8] != r.data[k*8+:8]) begin
              fail($sformatf(
                   "window of tag %0d operand %0d index %0d taken in cycle %0d: byte %0d is %02h, expected %02h",
                   r.tag,
                   r.opnd,
                   r.index,
                   r.due - XL_LATENCY,
                   k,
                   m_xl_data[k*8+:8],
                   r.data[k*8+:8]
                   ));
            end
          end
        end
      end else if (m_xl_valid) begin
        fail("response without a request");
      end

      // release
      rel_now = rel_valid;
      rel_tag_now = int'(rel_tag);
      rel_opnd_now = int'(rel_opnd);
      if (rel_now != (rel_due == now)) begin
        fail($sformatf("release %0b, expected %0b", rel_now, rel_due == now));
      end
      if (rel_now && (rel_tag_now != rel_exp_tag || rel_opnd_now != rel_exp_opnd)) begin
        fail($sformatf(
             "release of tag %0d operand %0d, expected tag %0d operand %0d",
             rel_tag_now,
             rel_opnd_now,
             rel_exp_tag,
             rel_exp_opnd
             ));
      end

      // request
      if (s_xl_valid && lk_drop) dropped = 1'b1;
      if (s_xl_valid && !dropped) begin
        exp_ready = ready_rule(cur_tag, cur_opnd, cur_index, stage1.valid && stage1.pair,
                               exp_stop);
        n_ready_checked++;
        if (exp_stop) n_ready_stop++;
        if (stage1.valid && stage1.pair) n_ready_busy++;
        if (s_xl_ready != exp_ready) begin
          fail($sformatf(
               "ready %0b, expected %0b for tag %0d operand %0d index %0d offered from cycle %0d",
               s_xl_ready,
               exp_ready,
               cur_tag,
               cur_opnd,
               cur_index,
               cur_first
               ));
        end
      end else if (s_xl_ready) begin
        fail("ready for a dropped request");
      end
      if (s_xl_valid && s_xl_ready) begin
        code = expected_code(cur_tag, cur_opnd, cur_index);
        take = 1'b1;
        take_err = code != ERR_NONE;
        n_take++;
        r.due   = now + XL_LATENCY;
        r.err   = take_err;
        r.code  = code;
        r.data  = take_err ? '0 : expected_window(cur_tag, cur_opnd, cur_index);
        r.tag   = cur_tag;
        r.opnd  = cur_opnd;
        r.index = cur_index;
        r.dropped = 1'b0;
        resp_q.push_back(r);
        if (take_err) begin
          n_err[code]++;
          if (code == ERR_ORDER && cur_after_last) n_order_next++;
          if (code == ERR_RANGE && slot_busy[cur_tag] && op_frac[cur_tag][cur_opnd] != 0)
            n_frac_range++;
        end else begin
          if (stage1.valid && !stage1.pair && stage1.tag == cur_tag && stage1.opnd == cur_opnd)
            n_full_rate++;
          taken_window.valid = 1'b1;
          taken_window.tag = cur_tag;
          taken_window.opnd = cur_opnd;
          taken_window.index = cur_index;
          taken_window.pair = track_take(cur_tag, cur_opnd, cur_index, cur_last);
          if (op_frac[cur_tag][cur_opnd] != 0) begin
            window_end = byte_of(op_eew[cur_tag][cur_opnd], cur_index) + DBYTES;
            n_frac++;
            if (window_end > group_bytes(0, op_frac[cur_tag][cur_opnd])) n_frac_zero++;
          end
          if (cur_last) begin
            last_taken = 1'b1;
            last_tag = cur_tag;
            last_opnd = cur_opnd;
            rel_due = now + (taken_window.pair ? 2 : 1);
            rel_exp_tag = cur_tag;
            rel_exp_opnd = cur_opnd;
            op_done[cur_tag][cur_opnd] = 1'b1;
          end
        end
      end else if (s_xl_valid && !dropped && now - cur_first > STALL_LIMIT) begin
        fail($sformatf(
             "request of tag %0d operand %0d index %0d waits for %0d cycles",
             cur_tag,
             cur_opnd,
             cur_index,
             now - cur_first
             ));
      end

      // grants and the wait bound
      for (int p = 0; p < NREQ; p++) begin
        granted[p]   = req_win[p];
        valid_was[p] = req_valid[p];
        if (req_valid[p] && !granted[p] && req_wait[p] + 1 >= WAIT_BOUND) begin
          fail($sformatf("requester %0d waits %0d cycles, bound %0d", p, req_wait[p] + 1, WAIT_BOUND
               ));
        end
        if (granted[p] && req_wait[p] >= NR) n_urgent++;
        if (req_wait[p] > max_wait) max_wait = req_wait[p];
      end

      // Bank requests come in the cycle after the handshake, and the second
      // group of a same-bank pair a cycle later.
      for (int k = 0; k < XL_REQS; k++) begin
        window_t source;
        source = (k == 1 && stage2.valid && stage2.pair) ? stage2 : stage1;
        xl_valid_now[k] = granted[NR+k];
        xl_word_now[k]  = -1;
        if (granted[NR+k]) begin
          xl_word_now[k] = map_word(int'(xl_bank[k*BANK_W+:BANK_W]), int'(xl_row[k*ROW_W+:ROW_W]));
          if (xl_word_now[k] < 0) fail("cross-lane request names no word");
          if (!source.valid) fail($sformatf("requester %0d asks for a bank with no window taken", k));
          else if (!window_needs(source.tag, source.opnd, source.index, xl_word_now[k])) begin
            fail($sformatf(
                 "requester %0d reads word %0d, which the window of tag %0d operand %0d index %0d does not need",
                 k,
                 xl_word_now[k],
                 source.tag,
                 source.opnd,
                 source.index
                 ));
          end
          if (stage1.valid && stage1.pair && k == 1) fail("pair's second group asked for with its first");
        end
        bank_now[k] = ret1_valid[k] ? bank_word[ret1_word[k]] : 'x;
      end
    end

    kill_was = kill_now;
    kill_set_was = kill_set;

    #1;

    // UPDATE
    if (!sampled_rst) rel_now = 1'b0;
    if (cycle >= RESET_AT && cycle < RESET_AT + RESET_LEN || cycle < 3) begin
      rst_n <= 1'b0;
      s_xl_valid <= 1'b0;
      kill_valid <= 1'b0;
      reset_model();
    end else begin
      rst_n <= 1'b1;

      // Lane data: bank read of last cycle's grants, data of the grants
      // three cycles ago
      for (int k = 0; k < XL_REQS; k++) begin
        xl_rd_data[k*DLEN+:DLEN] <= ret2_valid[k] ? ret2_data[k] : random_word();
        ret2_valid[k] = ret1_valid[k];
        ret2_data[k]  = bank_now[k];
        ret1_valid[k] = xl_valid_now[k];
        ret1_word[k]  = xl_word_now[k];
      end

      // wait counters and port traffic
      for (int p = 0; p < NREQ; p++) begin
        if (!valid_was[p] || granted[p] || !sampled_rst) req_wait[p] = 0;
        else req_wait[p]++;
      end
      for (int p = 0; p < NR; p++) begin
        if (granted[p]) port_valid[p] = 1'b0;
        // Every port asks for bank 0 for a while after a reset, so the unit's
        // copy of the read waits is checked from its reset value on.
        if (after_reset(cycle)) begin
          port_valid[p] = 1'b1;
          port_bank[p]  = 0;
          port_age[p]   = p;
        end
        if (!port_valid[p] && !quiet_phase && $urandom_range(99) < port_density) begin
          port_valid[p] = 1'b1;
          port_bank[p]  = $urandom_range(BANKS - 1);
          port_age[p]   = $urandom_range(NSLOT - 1);
          // In the dense phase half the ports aim at the banks of the
          // cross-lane requesters, which delays their grants.
          if (port_density > 50 && $urandom_range(1)) begin
            port_bank[p] = int'(xl_bank[$urandom_range(XL_REQS-1)*BANK_W+:BANK_W]);
          end
        end
      end

      // release seen by the scoreboard, then kill
      // The lookup shows the release from the cycle after the last request's
      // handshake. rel_valid comes with the last grant, and the hold on
      // younger writers ends a cycle later, when the scoreboard's flag
      // clears, so their first write reaches the bank reads of the cycle
      // after that.
      if (last_taken) op_order[last_tag][last_opnd] = 1'b1;
      if (rel_seen) op_rel[rel_seen_tag][rel_seen_opnd] = 1'b1;
      rel_seen = rel_now;
      rel_seen_tag = rel_tag_now;
      rel_seen_opnd = rel_opnd_now;
      kill_valid <= kill_was;
      if (kill_was) begin
        for (int t = 0; t < NSLOT; t++) begin
          if (kill_set_was[t]) begin
            slot_busy[t] = 1'b0;
            n_busy--;
          end
        end
        next_tag = $countones(kill_set_was) == 0 ? next_tag : kill_tag_of(kill_set_was);
        foreach (resp_q[i]) if (kill_set_was[resp_q[i].tag]) resp_q[i].dropped = 1'b1;
        if (n_busy == 0) head_tag = next_tag;
        if (dropped || (cur_valid && !take && kill_set_was[cur_tag])) cur_valid = 1'b0;
      end
      // the unit ends its stream in the cycle kill_valid is seen
      if (kill_valid) ctx_valid = 1'b0;
      kill_now = 1'b0;
      kill_set = '0;
      if (take) cur_valid = 1'b0;
      stage2 = stage1;
      stage1 = taken_window;

      // older writers close words, younger writers change unheld words
      for (int w = 0; w < NWORD; w++) begin
        if (pending[w] && $urandom_range(99) < (quiet_phase ? 50 : 3)) begin
          pending[w]   = 1'b0;
          bank_word[w] = ref_word[w];
          n_pending--;
        end
      end
      if ($urandom_range(99) < 30) begin
        younger = $urandom_range(NWORD - 1);
        if (!pending[younger] && !word_held(younger, -1)) begin
          ref_word[younger]  = random_word();
          bank_word[younger] = ref_word[younger];
        end
      end

      // retire the oldest instruction once its operands are released
      if (n_busy > 0 && $urandom_range(99) < 50) begin
        done = 1'b1;
        for (int o = 0; o < NOPND; o++) begin
          if (op_decl[head_tag][o] && op_xl[head_tag][o] && !op_rel[head_tag][o]) done = 1'b0;
        end
        if (done && !(rel_due >= now) && !rel_seen) begin
          slot_busy[head_tag] = 1'b0;
          n_busy--;
          head_tag = (head_tag + 1) % NSLOT;
        end
      end

      // phase
      quiet_phase  = (cycle / PHASE_CYCLES) % 3 == 2;
      port_density = ((cycle / PHASE_CYCLES) % 3 == 1) ? 70 : 25;

      // issue
      if (n_busy < NSLOT && cycle - last_kill_cycle > 3 && $urandom_range(99) < 20) begin
        issue(quiet_phase);
      end

      // kill in mid-stream
      if (!quiet_phase && n_busy > 0 && cycle - last_kill_cycle > 8 && $urandom_range(
              999
          ) < 3) begin
        victim = cur_valid && slot_busy[cur_tag] && $urandom_range(1) ?
            cur_tag : (head_tag + $urandom_range(n_busy - 1)) % NSLOT;
        rank = (victim - head_tag + NSLOT) % NSLOT;
        kill_now = 1'b1;
        for (int t = 0; t < NSLOT; t++) begin
          if (slot_busy[t] && (t - head_tag + NSLOT) % NSLOT >= rank) kill_set[t] = 1'b1;
        end
        if (ctx_valid && kill_set[ctx_tag]) n_kill_mid++;
        n_kill++;
        if (stage1.valid && !(ctx_valid && ctx_tag == stage1.tag && ctx_opnd == stage1.opnd))
          n_kill_far++;
        last_kill_cycle = cycle;
      end


      // next request
      if (!cur_valid) begin
        found = 1'b0;
        cur_after_last = 1'b0;
        want_error = $urandom_range(99) < (quiet_phase ? 3 : 10);
        if (after_reset(cycle)) want_error = 1'b1;
        if (last_taken && slot_busy[last_tag] && $urandom_range(99) < 25) begin
          found = 1'b1;
          cur_after_last = 1'b1;
          tag = last_tag;
          opnd = last_opnd;
          index = $urandom_range(
              element_count(op_eew[tag][opnd], op_emul[tag][opnd], op_frac[tag][opnd]) - 1);
          cur_last = $urandom_range(1);
        end else if (want_error && pick_error(tag, opnd, index)) begin
          found = 1'b1;
          cur_last = $urandom_range(1);
        end else begin
          if (pick_tag >= 0 && slot_busy[pick_tag] && op_decl[pick_tag][pick_opnd] &&
              op_xl[pick_tag][pick_opnd] && !op_done[pick_tag][pick_opnd] &&
              $urandom_range(
                  99
              ) < 75) begin
            found = 1'b1;
          end else begin
            for (int tries = 0; tries < 16 && !found; tries++) begin
              pick_tag = $urandom_range(NSLOT - 1);
              pick_opnd = $urandom_range(NOPND - 1);
              found = slot_busy[pick_tag] && op_decl[pick_tag][pick_opnd] &&
                  op_xl[pick_tag][pick_opnd] && !op_done[pick_tag][pick_opnd];
            end
          end
          if (found) begin
            tag  = pick_tag;
            opnd = pick_opnd;
            if (!op_made[tag][opnd]) make_stream(tag, opnd);
            index = stream_q[tag][opnd].pop_front();
            cur_last = stream_q[tag][opnd].size() == 0;
          end
        end
        if (found) begin
          cur_valid = 1'b1;
          cur_tag   = tag;
          cur_opnd  = opnd;
          cur_index = index;
          cur_first = cycle;
        end
      end
      s_xl_valid <= cur_valid;
      s_xl_tag   <= TAG_W'(cur_tag);
      s_xl_opnd  <= OPND_W'(cur_opnd);
      s_xl_index <= VL_W'(cur_index);
      s_xl_last  <= cur_last;
    end
  end

  function automatic int kill_tag_of(bit [NSLOT-1:0] set);
    // the oldest tag of the set is the killed one, and issue continues there
    for (int r = 0; r < NSLOT; r++) begin
      if (set[(head_tag+r)%NSLOT]) return (head_tag + r) % NSLOT;
    end
    return next_tag;
  endfunction

  // END OF TEST
  initial begin
    wait (cycle == RUN_CYCLES);
    $display("takes %0d: near %0d (held only %0d, down %0d), far %0d (same bank %0d)", n_take,
             n_near, n_held_only, n_down, n_far, n_same_bank);
    $display("tail zero %0d, eew1 %0d, register boundary %0d", n_tail_zero, n_eew1, n_boundary);
    $display("ready checked %0d, held by a read port %0d, after a pair %0d, back-to-back windows %0d",
             n_ready_checked, n_ready_stop, n_ready_busy, n_full_rate);
    $display("end of v15 %0d, start of v16 %0d, kills of a far window %0d", n_v15_end, n_v16_start,
             n_kill_far);
    $display(
        "fractional windows %0d (bytes past the end %0d, out of range %0d), order right after last %0d",
        n_frac, n_frac_zero, n_frac_range, n_order_next);
    $display("errors: notag %0d operand %0d range %0d order %0d", n_err[ERR_NOTAG],
             n_err[ERR_OPERAND], n_err[ERR_RANGE], n_err[ERR_ORDER]);
    $display("kills %0d (mid-stream %0d), pending words made %0d, urgent grants %0d, max wait %0d",
             n_kill, n_kill_mid, n_pending_made, n_urgent, max_wait);
    $display(
        "stream kinds: slide %0d crawl %0d gather %0d reduce %0d cross %0d wobble %0d tail %0d",
        n_kind[K_SLIDE], n_kind[K_CRAWL], n_kind[K_GATHER], n_kind[K_REDUCE], n_kind[K_CROSS],
        n_kind[K_WOBBLE], n_kind[K_TAIL]);
    if (n_near < 500) fail("too few near windows");
    if (n_far < 200) fail("too few far windows");
    if (n_held_only == 0 || n_down == 0) fail("near cases not all covered");
    if (n_tail_zero == 0 || n_eew1 == 0 || n_boundary == 0 || n_v15_end == 0 || n_v16_start == 0) begin
      fail("window shapes not all covered");
    end
    if (n_err[ERR_NOTAG] == 0 || n_err[ERR_OPERAND] == 0 || n_err[ERR_RANGE] == 0 ||
        n_err[ERR_ORDER] == 0) begin
      fail("error codes not all covered");
    end
    if (n_kill_mid == 0) fail("no kill in mid-stream");
    if (n_order_next == 0) fail("no request right after the last one");
    if (n_frac == 0 || n_frac_zero == 0 || n_frac_range == 0) fail("fractional EMUL not covered");
    if (n_ready_stop < 100) fail("too few requests held by a read port");
    if (n_full_rate < 500) fail("too few windows in consecutive cycles");
    if (n_urgent == 0) fail("no urgent grant");
    for (int k = 0; k < NKINDS; k++) if (n_kind[k] == 0) fail("stream kinds not all covered");
    // The map has same-bank neighbours only at some shapes (one lane, two banks here).
    if (LANES == 1 && BANKS == 2 && (n_same_bank == 0 || n_ready_busy == 0))
      fail("no window with two groups in one bank");
    $display("PASS tb_xlane");
    $finish;
  end

endmodule
