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

  localparam int WORD_BITS = 8 * LANE_BYTES;
  localparam int WAIT_BOUND = 2 * NR;
  localparam int RUN_CYCLES = 60000;
  localparam int DRAIN_CYCLES = 4 * NR + 8;
  localparam int WATCHDOG_CYCLES = RUN_CYCLES + 1000;
  localparam int HOT_ROWS = (ROWS < 4) ? ROWS : 4;

  // TRAFFIC PHASES
  localparam int RANDOM_END = RUN_CYCLES / 3;
  localparam int HOT_END = 2 * RUN_CYCLES / 3;
  localparam int HOT1_END = RANDOM_END + (HOT_END - RANDOM_END) / 3;
  localparam int HOT2_END = RANDOM_END + 2 * (HOT_END - RANDOM_END) / 3;
  localparam int BURST_END = 3 * RUN_CYCLES / 4;
  localparam int SAVE_BURST_END = 4 * RUN_CYCLES / 5;
  localparam int XL_BURST_END = 41 * RUN_CYCLES / 50;
  localparam int BURST_PERIOD = 2 * NR + 4;

  localparam int PH_IDLE = 0;
  localparam int PH_RANDOM = 1;
  localparam int PH_HOT1 = 2;
  localparam int PH_HOT2 = 3;
  localparam int PH_HOT3 = 4;
  localparam int PH_BURST = 5;
  localparam int PH_SAVE_BURST = 6;
  localparam int PH_MIXED = 7;
  localparam int PH_XL_BURST = 8;

  // Two resets in mid-traffic, in the hot and in the mixed phase
  localparam int RESET1_AT = RUN_CYCLES / 2;
  localparam int RESET1_LEN = 1;
  localparam int RESET2_AT = 5 * RUN_CYCLES / 6;
  localparam int RESET2_LEN = 3;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;
  int   cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      $fatal(1, "tb_rdarb failed");
    end
  end

  // DUT
  logic [NR-1:0] rd_req = '0;
  logic [NR-1:0] rd_drop = '0;
  logic [NR*ERR_W-1:0] rd_err_code = '0;
  logic [NR*BANK_W-1:0] rd_bank = '0;
  logic [NR*ROW_W-1:0] rd_row = '0;
  logic [NR*TAG_W-1:0] rd_age = '0;
  logic [NR*NR-1:0] rd_share;
  logic [NR*NR-1:0] rd_rival;
  logic [NR*NR-1:0] rd_first;
  logic [NR*BANKS-1:0] rd_bank_req;
  logic [NR-1:0] rd_grant;
  logic [XL_REQS-1:0] xl_req = '0;
  logic [XL_REQS*BANK_W-1:0] xl_bank = '0;
  logic [XL_REQS*ROW_W-1:0] xl_row = '0;
  logic [XL_REQS-1:0] xl_grant;
  logic [XL_REQS*WORD_BITS-1:0] xl_rd_data;
  logic [BANKS-1:0] save_req = '0;
  logic [BANKS*ROW_W-1:0] save_row = '0;
  logic [BANKS*TAG_W-1:0] save_age = '0;
  logic [BANKS-1:0] save_win;
  logic [BANKS-1:0] bank_rd_en;
  logic [BANKS*ROW_W-1:0] bank_rd_row;
  logic [BANKS*WORD_BITS-1:0] bank_rd_data;
  logic [BANKS*ROW_W-1:0] byp_row;
  logic [BANKS*WORD_BITS-1:0] byp_data;
  logic [BANKS*LANE_BYTES-1:0] byp_be;
  logic [NR-1:0] resp_valid;
  logic [NR*WORD_BITS-1:0] resp_data;
  logic [NR-1:0] resp_err;
  logic [NR*ERR_W-1:0] resp_err_code;

  dvr_rdarb #(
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
      .rd_req(rd_req),
      .rd_drop(rd_drop),
      .rd_err_code(rd_err_code),
      .rd_bank(rd_bank),
      .rd_row(rd_row),
      .rd_age(rd_age),
      .rd_share(rd_share),
      .rd_rival(rd_rival),
      .rd_first(rd_first),
      .rd_bank_req(rd_bank_req),
      .rd_grant(rd_grant),
      .xl_req(xl_req),
      .xl_bank(xl_bank),
      .xl_row(xl_row),
      .xl_grant(xl_grant),
      .xl_rd_data(xl_rd_data),
      .save_req(save_req),
      .save_row(save_row),
      .save_age(save_age),
      .save_win(save_win),
      .bank_rd_en(bank_rd_en),
      .bank_rd_row(bank_rd_row),
      .bank_rd_data(bank_rd_data),
      .byp_row(byp_row),
      .byp_data(byp_data),
      .byp_be(byp_be),
      .resp_valid(resp_valid),
      .resp_data(resp_data),
      .resp_err(resp_err),
      .resp_err_code(resp_err_code)
  );

  // SHARED WORDS
  // Each request names one of a few operands. Ports that read one bank and
  // row for different operands are marked as the lookup marks them, and a
  // request whose operand a lower port reads is marked with none.
  int rd_operand[NR];
  logic [NR-1:0] rd_twin;

  initial for (int p = 0; p < NR; p++) rd_operand[p] = 0;

  always_comb begin
    for (int p = 0; p < NR; p++) begin
      rd_twin[p] = 1'b0;
      for (int q = 0; q < p; q++) begin
        if ((rd_req[q] || rd_drop[q]) && rd_operand[q] == rd_operand[p]) rd_twin[p] = 1'b1;
      end
    end
    for (int p = 0; p < NR; p++) begin
      for (int q = 0; q < NR; q++) begin
        rd_share[p*NR+q] = p != q && !rd_twin[p] && !rd_twin[q] &&
            rd_bank[p*BANK_W+:BANK_W] == rd_bank[q*BANK_W+:BANK_W] &&
            rd_row[p*ROW_W+:ROW_W] == rd_row[q*ROW_W+:ROW_W] && rd_operand[p] != rd_operand[q];
      end
    end
  end

  // PORT PAIRS
  // Bank matches and age order of every two ports, as the lookup hands them over
  always_comb begin
    for (int p = 0; p < NR; p++) begin
      for (int q = 0; q < NR; q++) begin
        rd_rival[p*NR+q] = p != q && rd_req[q] &&
            rd_bank[p*BANK_W+:BANK_W] == rd_bank[q*BANK_W+:BANK_W];
        if (q < p) rd_first[p*NR+q] = rd_age[q*TAG_W+:TAG_W] <= rd_age[p*TAG_W+:TAG_W];
        else rd_first[p*NR+q] = q > p && rd_age[q*TAG_W+:TAG_W] < rd_age[p*TAG_W+:TAG_W];
      end
      for (int c = 0; c < BANKS; c++) begin
        rd_bank_req[p*BANKS+c] = rd_req[p] && rd_bank[p*BANK_W+:BANK_W] == BANK_W'(c);
      end
    end
  end

  task automatic fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_rdarb failed");
  endtask

  function automatic logic [WORD_BITS-1:0] merge_bytes(
      logic [WORD_BITS-1:0] old_word, logic [WORD_BITS-1:0] new_word, logic [LANE_BYTES-1:0] be);
    logic [WORD_BITS-1:0] result;
    result = old_word;
    for (int k = 0; k < LANE_BYTES; k++) begin
      if (be[k]) result[k*8+:8] = new_word[k*8+:8];
    end
    return result;
  endfunction

  function automatic int pick_row();
    if ($urandom_range(99) < 70) return $urandom_range(HOT_ROWS - 1);
    return $urandom_range(ROWS - 1);
  endfunction

  // BANKS
  // Behavioural 1R1W banks with a registered read that returns the old word
  // when the row is written in the same cycle.
  logic [WORD_BITS-1:0] mem[BANKS][ROWS];
  logic [WORD_BITS-1:0] bank_out[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_out
    assign bank_rd_data[b*WORD_BITS+:WORD_BITS] = bank_out[b];
  end

  // WRITE QUEUES
  // One queue per bank. The head writes its bank on a random subset of
  // cycles, so several writes to one row can be queued at once.
  int wq_count[BANKS];
  logic [ROW_W-1:0] wq_row[BANKS][WQ_DEPTH];
  logic [WORD_BITS-1:0] wq_data[BANKS][WQ_DEPTH];
  logic [LANE_BYTES-1:0] wq_be[BANKS][WQ_DEPTH];

  // Overlay of every queued write to the row read, in queue order
  always_comb begin
    byp_data = '0;
    byp_be   = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < WQ_DEPTH; i++) begin
        if (i < wq_count[b] && wq_row[b][i] == byp_row[b*ROW_W+:ROW_W]) begin
          for (int k = 0; k < LANE_BYTES; k++) begin
            if (wq_be[b][i][k]) begin
              byp_data[b*WORD_BITS+k*8+:8] = wq_data[b][i][k*8+:8];
              byp_be[b*LANE_BYTES+k] = 1'b1;
            end
          end
        end
      end
    end
  end

  // ARCHITECTURAL VALUE
  // Every queued write is applied here when it is pushed, so this is the
  // value a read must return in the cycle the bank is read.
  logic [WORD_BITS-1:0] arch[BANKS][ROWS];

  initial begin
    for (int b = 0; b < BANKS; b++) begin
      wq_count[b] = 0;
      for (int r = 0; r < ROWS; r++) begin
        mem[b][r]  = {$urandom, $urandom};
        arch[b][r] = mem[b][r];
      end
    end
  end

  // EXPECTED RESPONSES
  // Stage s holds the grants of s + 1 cycles ago.
  logic [NR-1:0] exp_valid[RD_LATENCY];
  logic [NR-1:0] exp_drop[RD_LATENCY];
  logic [ERR_W-1:0] exp_code[RD_LATENCY][NR];
  logic [BANK_W-1:0] exp_bank[RD_LATENCY][NR];
  logic [ROW_W-1:0] exp_row[RD_LATENCY][NR];
  logic [WORD_BITS-1:0] exp_data[RD_LATENCY][NR];
  logic [XL_REQS-1:0] exp_xl_valid[RD_LATENCY];
  logic [BANK_W-1:0] exp_xl_bank[RD_LATENCY][XL_REQS];
  logic [ROW_W-1:0] exp_xl_row[RD_LATENCY][XL_REQS];
  logic [WORD_BITS-1:0] exp_xl_data[RD_LATENCY][XL_REQS];

  // COVERAGE
  int n_resp = 0;
  int n_drop_resp = 0;
  int n_urgent_grant = 0;
  int n_multi_urgent = 0;
  int n_overlay = 0;
  int n_partial_overlay = 0;
  int n_reset_cycles = 0;
  int n_reset_inflight = 0;
  int n_save_win = 0;
  int n_save_beats_port = 0;
  int n_save_loses_tie = 0;
  int n_save_loses_urgent = 0;
  int n_save_word = 0;
  int max_wait = 0;
  int max_wait_saves = 0;
  int max_wait_xl_burst = 0;  // ports behind a cross-lane request and saves
  int n_xl_resp = 0;
  int n_xl_pair = 0;
  int n_xl_beats_save = 0;
  int n_xl_port_contend = 0;
  int n_shared = 0;  // ports granted with another port's bank read
  int n_same_operand = 0;  // ports left waiting behind a read of their word for their operand
  bit saw_xl[NR];  // a cross-lane request shared the port's bank while it waited
  int phase_now = PH_IDLE;
  bit saw_save[NR];  // a save took the port's bank while it waited

  // Saves won one and two cycles ago, with the row and the word it held
  logic [BANKS-1:0] save_won_d1 = '0;
  logic [BANKS-1:0] save_won_d2 = '0;
  logic [ROW_W-1:0] save_row_d1[BANKS];
  logic [WORD_BITS-1:0] save_word_d2[BANKS];

  int wait_cycles[NR];
  logic [NR-1:0] word_own;  // a granted port reads the word for the same operand
  logic stop_traffic = 1'b0;

  initial begin
    for (int s = 0; s < RD_LATENCY; s++) begin
      exp_valid[s] = '0;
      exp_drop[s]  = '0;
    end
    for (int p = 0; p < NR; p++) wait_cycles[p] = 0;
    for (int s = 0; s < RD_LATENCY; s++) exp_xl_valid[s] = '0;
  end

  // RESET SCHEDULE
  always @(posedge clk) begin
    if (cycle < 3) rst_n <= 1'b0;
    else if (cycle >= RESET1_AT && cycle < RESET1_AT + RESET1_LEN) rst_n <= 1'b0;
    else if (cycle >= RESET2_AT && cycle < RESET2_AT + RESET2_LEN) rst_n <= 1'b0;
    else rst_n <= 1'b1;
  end

  // RESPONSE AND GRANT CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      n_reset_cycles++;
      if (rd_grant != '0 || xl_grant != '0) fail("grant while reset is asserted");
      if (resp_valid != '0) fail("response while reset is asserted");
      for (int s = 0; s < RD_LATENCY; s++) begin
        if (exp_valid[s] != '0) n_reset_inflight++;
        exp_valid[s] = '0;
        exp_drop[s] = '0;
        exp_xl_valid[s] = '0;
      end
      for (int p = 0; p < NR; p++) begin
        wait_cycles[p] = 0;
        saw_save[p] = 1'b0;
        saw_xl[p] = 1'b0;
      end
      save_won_d1 = '0;
      save_won_d2 = '0;
    end else begin
      // responses due now
      for (int p = 0; p < NR; p++) begin
        if (resp_valid[p] != exp_valid[RD_LATENCY-1][p]) begin
          fail($sformatf(
               "port %0d response valid %0b, expected %0b",
               p,
               resp_valid[p],
               exp_valid[RD_LATENCY-1][p]
               ));
        end
        if (resp_valid[p]) begin
          n_resp++;
          if (resp_err[p] != exp_drop[RD_LATENCY-1][p]) begin
            fail(
                $sformatf(
                "port %0d response err %0b, expected %0b", p, resp_err[p], exp_drop[RD_LATENCY-1][p]
                ));
          end
          if (resp_err_code[p*ERR_W+:ERR_W] != exp_code[RD_LATENCY-1][p]) begin
            fail($sformatf(
                 "port %0d response code %0d, expected %0d",
                 p,
                 resp_err_code[p*ERR_W+:ERR_W],
                 exp_code[RD_LATENCY-1][p]
                 ));
          end
          if (resp_data[p*WORD_BITS+:WORD_BITS] != exp_data[RD_LATENCY-1][p]) begin
            fail($sformatf(
                 "port %0d bank %0d row %0d data %h, expected %h",
                 p,
                 exp_bank[RD_LATENCY-1][p],
                 exp_row[RD_LATENCY-1][p],
                 resp_data[p*WORD_BITS+:WORD_BITS],
                 exp_data[RD_LATENCY-1][p]
                 ));
          end
          if (resp_err[p]) n_drop_resp++;
        end
      end

      // cross-lane words due now, with no valid of their own
      for (int k = 0; k < XL_REQS; k++) begin
        if (exp_xl_valid[RD_LATENCY-1][k]) begin
          n_xl_resp++;
          if (xl_rd_data[k*WORD_BITS+:WORD_BITS] != exp_xl_data[RD_LATENCY-1][k]) begin
            fail($sformatf(
                 "cross-lane %0d bank %0d row %0d data %h, expected %h",
                 k,
                 exp_xl_bank[RD_LATENCY-1][k],
                 exp_xl_row[RD_LATENCY-1][k],
                 xl_rd_data[k*WORD_BITS+:WORD_BITS],
                 exp_xl_data[RD_LATENCY-1][k]
                 ));
          end
        end
      end
      for (int s = RD_LATENCY - 1; s > 0; s--) begin
        exp_xl_valid[s] = exp_xl_valid[s-1];
        exp_xl_bank[s]  = exp_xl_bank[s-1];
        exp_xl_row[s]   = exp_xl_row[s-1];
        if (s > 1) exp_xl_data[s] = exp_xl_data[s-1];
      end
      for (int k = 0; k < XL_REQS; k++) begin
        exp_xl_data[1][k] = arch[exp_xl_bank[0][k]][exp_xl_row[0][k]];
      end
      exp_xl_valid[0] = xl_grant;
      for (int k = 0; k < XL_REQS; k++) begin
        exp_xl_bank[0][k] = xl_bank[k*BANK_W+:BANK_W];
        exp_xl_row[0][k]  = xl_row[k*ROW_W+:ROW_W];
        if (xl_grant[k] && !xl_req[k]) fail($sformatf("cross-lane %0d granted idle", k));
        for (int p = 0; p < NR; p++) begin
          if (xl_grant[k] && rd_grant[p] && rd_req[p] &&
              xl_bank[k*BANK_W+:BANK_W] == rd_bank[p*BANK_W+:BANK_W]) begin
            fail($sformatf("cross-lane %0d and port %0d granted one bank", k, p));
          end
        end
      end
      if (&xl_req && xl_bank[0+:BANK_W] == xl_bank[BANK_W+:BANK_W])
        fail("testbench drove both cross-lane requests to one bank");

      // advance the expected pipeline; reads granted last cycle see the
      // architectural value of this cycle
      for (int s = RD_LATENCY - 1; s > 1; s--) begin
        exp_valid[s] = exp_valid[s-1];
        exp_drop[s]  = exp_drop[s-1];
        exp_code[s]  = exp_code[s-1];
        exp_bank[s]  = exp_bank[s-1];
        exp_row[s]   = exp_row[s-1];
        exp_data[s]  = exp_data[s-1];
      end
      exp_valid[1] = exp_valid[0];
      exp_drop[1]  = exp_drop[0];
      exp_code[1]  = exp_code[0];
      exp_bank[1]  = exp_bank[0];
      exp_row[1]   = exp_row[0];
      for (int p = 0; p < NR; p++) begin
        if (exp_valid[0][p] && !exp_drop[0][p]) begin
          exp_data[1][p] = arch[exp_bank[0][p]][exp_row[0][p]];
          if (byp_be[exp_bank[0][p]*LANE_BYTES+:LANE_BYTES] != '0) n_overlay++;
          if (byp_be[exp_bank[0][p]*LANE_BYTES+:LANE_BYTES] != '0 &&
              byp_be[exp_bank[0][p]*LANE_BYTES+:LANE_BYTES] != '1) begin
            n_partial_overlay++;
          end
        end else begin
          exp_data[1][p] = '0;
        end
      end

      // grants of this cycle
      exp_valid[0] = rd_grant;
      exp_drop[0]  = rd_drop;
      for (int p = 0; p < NR; p++) begin
        exp_code[0][p] = rd_drop[p] ? rd_err_code[p*ERR_W+:ERR_W] : ERR_NONE;
        exp_bank[0][p] = rd_bank[p*BANK_W+:BANK_W];
        exp_row[0][p]  = rd_row[p*ROW_W+:ROW_W];
      end

      // a port left out of a read of its word must read it for the same
      // operand as a granted port
      for (int p = 0; p < NR; p++) begin
        word_own[p] = 1'b0;
        for (int q = 0; q < NR; q++) begin
          if (q != p && rd_req[p] && rd_req[q] && rd_grant[q] && !rd_share[p*NR+q] &&
              rd_bank[p*BANK_W+:BANK_W] == rd_bank[q*BANK_W+:BANK_W] &&
              rd_row[p*ROW_W+:ROW_W] == rd_row[q*ROW_W+:ROW_W]) begin
            word_own[p] = 1'b1;
          end
        end
        if (word_own[p] && !rd_grant[p]) n_same_operand++;
      end

      for (int p = 0; p < NR; p++) begin
        if (rd_grant[p] && !rd_req[p] && !rd_drop[p]) fail($sformatf("port %0d granted idle", p));
        if (rd_drop[p] && !rd_grant[p]) fail($sformatf("port %0d drop not granted", p));
        for (int q = 0; q < NR; q++) begin
          if (q == p || !rd_req[p] || !rd_req[q] ||
              rd_bank[p*BANK_W+:BANK_W] != rd_bank[q*BANK_W+:BANK_W]) begin
            continue;
          end
          if (rd_grant[q] && rd_share[p*NR+q] && !rd_grant[p] && !word_own[p]) begin
            fail($sformatf("port %0d not granted with port %0d, which reads its word", p, q));
          end
          if (q < p) continue;
          if (rd_grant[p] && rd_grant[q] && !rd_share[p*NR+q]) begin
            fail($sformatf("ports %0d and %0d granted one bank for two words", p, q));
          end
          if (rd_grant[p] && rd_grant[q]) n_shared++;
          if (rd_req[p] && rd_req[q] && wait_cycles[p] >= NR && wait_cycles[q] >= NR &&
              rd_bank[p*BANK_W+:BANK_W] == rd_bank[q*BANK_W+:BANK_W]) begin
            n_multi_urgent++;
          end
        end
      end

      // saves: one more requester per bank, never urgent, losing every tie
      for (int b = 0; b < BANKS; b++) begin
        automatic bit port_won = 1'b0;
        automatic bit port_ahead = 1'b0;
        automatic bit port_urgent = 1'b0;
        automatic bit port_tie = 1'b0;
        automatic bit xl_waiting = 1'b0;
        for (int k = 0; k < XL_REQS; k++) begin
          if (xl_req[k] && xl_bank[k*BANK_W+:BANK_W] == BANK_W'(b)) begin
            // a save never wins over a cross-lane request
            xl_waiting = 1'b1;
            port_ahead = 1'b1;
            if (xl_grant[k]) port_won = 1'b1;
          end
        end
        if (xl_waiting && save_req[b] && !save_win[b]) n_xl_beats_save++;
        for (int p = 0; p < NR; p++) begin
          if (rd_req[p] && rd_bank[p*BANK_W+:BANK_W] == BANK_W'(b)) begin
            if (rd_grant[p]) port_won = 1'b1;
            if (wait_cycles[p] >= NR) port_urgent = 1'b1;
            if (rd_age[p*TAG_W+:TAG_W] == save_age[b*TAG_W+:TAG_W]) port_tie = 1'b1;
            if (wait_cycles[p] >= NR || rd_age[p*TAG_W+:TAG_W] <= save_age[b*TAG_W+:TAG_W]) begin
              port_ahead = 1'b1;
            end
          end
        end
        if (save_win[b] && !save_req[b]) fail($sformatf("bank %0d save won without a request", b));
        if (save_req[b] && save_win[b] == port_ahead) begin
          fail($sformatf("bank %0d save won %0b, a port ahead of it %0b", b, save_win[b], port_ahead
               ));
        end
        if (save_win[b] && port_won) fail($sformatf("bank %0d granted to a save and a port", b));
        if (save_req[b] && !save_win[b] && !port_won) fail($sformatf("bank %0d left idle", b));
        if (save_win[b]) begin
          n_save_win++;
          for (int p = 0; p < NR; p++) begin
            if (rd_req[p] && rd_bank[p*BANK_W+:BANK_W] == BANK_W'(b)) n_save_beats_port++;
          end
        end
        if (save_req[b] && port_urgent) n_save_loses_urgent++;
        if (save_req[b] && port_tie && !port_urgent) n_save_loses_tie++;

        // the save reads its row in the next cycle, the old word comes a cycle later
        if (save_won_d2[b]) begin
          n_save_word++;
          if (bank_rd_data[b*WORD_BITS+:WORD_BITS] != save_word_d2[b]) begin
            fail($sformatf(
                 "bank %0d saved word %h, expected %h",
                 b,
                 bank_rd_data[b*WORD_BITS+:WORD_BITS],
                 save_word_d2[b]
                 ));
          end
        end
        if (save_won_d1[b]) begin
          if (!bank_rd_en[b] || bank_rd_row[b*ROW_W+:ROW_W] != save_row_d1[b]) begin
            fail($sformatf("bank %0d save read of row %0d missing", b, save_row_d1[b]));
          end
          save_word_d2[b] = mem[b][save_row_d1[b]];
        end
        save_row_d1[b] = save_row[b*ROW_W+:ROW_W];
      end
      save_won_d2 = save_won_d1;
      save_won_d1 = save_win;

      // fairness bound
      for (int p = 0; p < NR; p++) begin
        for (int k = 0; k < XL_REQS; k++) begin
          if (rd_req[p] && xl_req[k] && xl_bank[k*BANK_W+:BANK_W] == rd_bank[p*BANK_W+:BANK_W]) begin
            saw_xl[p] = 1'b1;
            n_xl_port_contend++;
          end
        end
        if (rd_req[p] && rd_grant[p]) begin
          if (wait_cycles[p] >= NR) n_urgent_grant++;
          // Without a save or a cross-lane request in its way a port waits
          // at most 2 x NR - 2 cycles
          if (phase_now == PH_XL_BURST) begin
            if (wait_cycles[p] > max_wait_xl_burst) max_wait_xl_burst = wait_cycles[p];
          end else if (saw_xl[p]) begin
            // bounded by WAIT_BOUND below
          end else if (saw_save[p]) begin
            if (wait_cycles[p] > max_wait_saves) max_wait_saves = wait_cycles[p];
          end else begin
            if (wait_cycles[p] > WAIT_BOUND - 2) begin
              fail($sformatf("port %0d waited %0d cycles behind ports only", p, wait_cycles[p]));
            end
            if (wait_cycles[p] > max_wait) max_wait = wait_cycles[p];
          end
          wait_cycles[p] = 0;
          saw_save[p] = 1'b0;
          saw_xl[p] = 1'b0;
        end else if (rd_req[p]) begin
          wait_cycles[p]++;
          if (save_win[rd_bank[p*BANK_W+:BANK_W]]) saw_save[p] = 1'b1;
          if (wait_cycles[p] >= WAIT_BOUND) begin
            fail($sformatf("port %0d waited %0d cycles", p, wait_cycles[p]));
          end
        end else begin
          wait_cycles[p] = 0;
          saw_save[p] = 1'b0;
          saw_xl[p] = 1'b0;
        end
      end
      for (int k = 0; k < XL_REQS; k++) begin
        if (xl_req[k] && !xl_grant[k]) fail($sformatf("cross-lane %0d not granted at once", k));
      end
    end
  end

  // BANK AND QUEUE MODEL
  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      int count;
      logic [ROW_W-1:0] row_n[WQ_DEPTH];
      logic [WORD_BITS-1:0] data_n[WQ_DEPTH];
      logic [LANE_BYTES-1:0] be_n[WQ_DEPTH];
      int row;
      logic [WORD_BITS-1:0] data;
      logic [LANE_BYTES-1:0] be;

      if (bank_rd_en[b]) bank_out[b] <= mem[b][bank_rd_row[b*ROW_W+:ROW_W]];

      count = wq_count[b];
      for (int i = 0; i < WQ_DEPTH; i++) begin
        row_n[i]  = wq_row[b][i];
        data_n[i] = wq_data[b][i];
        be_n[i]   = wq_be[b][i];
      end

      // head writes the bank
      if (count > 0 && $urandom_range(99) < 45) begin
        mem[b][row_n[0]] <= merge_bytes(mem[b][row_n[0]], data_n[0], be_n[0]);
        for (int i = 0; i < WQ_DEPTH - 1; i++) begin
          row_n[i]  = row_n[i+1];
          data_n[i] = data_n[i+1];
          be_n[i]   = be_n[i+1];
        end
        count--;
      end

      // a new write joins the tail
      if (count < WQ_DEPTH && $urandom_range(99) < 40) begin
        row = pick_row();
        data = {$urandom, $urandom};
        be = LANE_BYTES'($urandom);
        row_n[count] = ROW_W'(row);
        data_n[count] = data;
        be_n[count] = be;
        arch[b][row] = merge_bytes(arch[b][row], data, be);
        count++;
      end

      wq_count[b] <= count;
      for (int i = 0; i < WQ_DEPTH; i++) begin
        wq_row[b][i]  <= row_n[i];
        wq_data[b][i] <= data_n[i];
        wq_be[b][i]   <= be_n[i];
      end
    end
  end

  // REQUESTERS
  // A request is held unchanged until granted.
  //  random   every bank, random ages, some drops
  //  hot      every port on one bank, re-requesting after a random gap, with
  //           port 0 the youngest, then the lower half of the ports the
  //           youngest, then all ages equal
  //  burst    every port requests bank 0 in the same cycle, port 0 the oldest
  //           and re-requesting at once, the others the youngest, which is
  //           the longest wait the priority allows (2 x NR - 2)
  //  burst with saves
  //           every port requests bank 0 at age 7 in the same cycle while a
  //           save of age 0 asks for bank 0 in every cycle, so the last port
  //           waits 2 x NR - 1 cycles
  //  mixed    as random, with a save on every bank in every cycle and the
  //           second reset
  // Saves are drawn afresh every cycle.
  always @(posedge clk) begin
    if (stop_traffic || cycle < 3) phase_now <= PH_IDLE;
    else if (cycle < RANDOM_END) phase_now <= PH_RANDOM;
    else if (cycle < HOT1_END) phase_now <= PH_HOT1;
    else if (cycle < HOT2_END) phase_now <= PH_HOT2;
    else if (cycle < HOT_END) phase_now <= PH_HOT3;
    else if (cycle < BURST_END) phase_now <= PH_BURST;
    else if (cycle < SAVE_BURST_END) phase_now <= PH_SAVE_BURST;
    else if (cycle < XL_BURST_END) phase_now <= PH_XL_BURST;
    else phase_now <= PH_MIXED;
  end

  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      logic ask;
      case (phase_now)
        PH_RANDOM: ask = $urandom_range(99) < 30;
        PH_HOT1, PH_HOT2, PH_HOT3: ask = $urandom_range(99) < 50;
        PH_SAVE_BURST, PH_XL_BURST: ask = b == 0;
        PH_MIXED: ask = 1'b1;
        default: ask = 1'b0;
      endcase
      save_req[b] <= ask;
      save_row[b*ROW_W+:ROW_W] <= ROW_W'(pick_row());
      save_age[b*TAG_W+:TAG_W] <=
          (phase_now == PH_SAVE_BURST || phase_now == PH_XL_BURST) ? 3'd0 : 3'($urandom);
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NR; p++) begin
      logic busy;
      logic start;
      int   phase;
      int   burst_pos;

      busy = (rd_req[p] || rd_drop[p]) && !(rst_n && rd_grant[p]);
      burst_pos = (cycle - HOT_END) % BURST_PERIOD;
      phase = (phase_now == PH_MIXED) ? PH_RANDOM :
          (phase_now == PH_XL_BURST) ? PH_SAVE_BURST : phase_now;

      case (phase)
        PH_IDLE:       start = 1'b0;
        PH_RANDOM:     start = $urandom_range(99) < 55;
        PH_BURST:      start = burst_pos == 0 || (p == 0 && burst_pos < BURST_PERIOD - 3);
        PH_SAVE_BURST: start = burst_pos == 0;
        default:       start = $urandom_range(99) < 75;
      endcase

      if (!busy) begin
        rd_req[p]  <= 1'b0;
        rd_drop[p] <= 1'b0;
      end

      if (!busy && start) begin
        if (phase == PH_RANDOM && $urandom_range(99) < 10) begin
          rd_drop[p] <= 1'b1;
          rd_err_code[p*ERR_W+:ERR_W] <= ERR_W'($urandom_range(ERR_NOTAG, ERR_ORDER));
        end else begin
          rd_req[p] <= 1'b1;
          rd_err_code[p*ERR_W+:ERR_W] <= ERR_W'($urandom);
        end
        rd_row[p*ROW_W+:ROW_W] <= ROW_W'(pick_row());
        // the bursts keep every port on its own operand's turn
        rd_operand[p] <= (phase == PH_RANDOM || phase == PH_HOT1 || phase == PH_HOT2 ||
                          phase == PH_HOT3) ? $urandom_range(2) : 0;
        case (phase)
          PH_HOT1: begin
            rd_bank[p*BANK_W+:BANK_W] <= '0;
            rd_age[p*TAG_W+:TAG_W] <= (p == 0) ? 3'd7 : 3'($urandom_range(6));
          end
          PH_HOT2: begin
            rd_bank[p*BANK_W+:BANK_W] <= '1;
            rd_age[p*TAG_W+:TAG_W] <= (p < NR / 2) ? 3'd7 : 3'($urandom_range(6));
          end
          PH_HOT3: begin
            rd_bank[p*BANK_W+:BANK_W] <= '0;
            rd_age[p*TAG_W+:TAG_W] <= 3'd3;
          end
          PH_BURST: begin
            rd_bank[p*BANK_W+:BANK_W] <= '0;
            rd_age[p*TAG_W+:TAG_W] <= (p == 0) ? 3'd0 : 3'd7;
          end
          PH_SAVE_BURST: begin
            rd_bank[p*BANK_W+:BANK_W] <= '0;
            rd_age[p*TAG_W+:TAG_W] <= 3'd7;
          end
          default: begin
            rd_bank[p*BANK_W+:BANK_W] <= BANK_W'($urandom_range(BANKS - 1));
            rd_age[p*TAG_W+:TAG_W] <= 3'($urandom);
          end
        endcase
      end
    end
  end

  // CROSS-LANE REQUESTERS
  // A model of the cross-lane port's request stage. A window taken in one
  // cycle asks for its banks in the next: A alone, A and B on two banks, or
  // A and then B on one bank a cycle later (a pair), with no take in the
  // cycle between. The stage takes no window while a port request would be
  // urgent by the window's last grant. In the cross-lane burst A asks for
  // bank 0 at full rate while every port bursts on bank 0 and saves of age
  // 0 ask in every cycle, so the last port waits 2 x NR - 1 cycles.
  int xl_port_wait[NR];  // waits at the start of the cycle, counted as the port counts them
  logic xl_second = 1'b0;  // the pair's B goes next

  initial for (int p = 0; p < NR; p++) xl_port_wait[p] = 0;

  always @(posedge clk) begin
    logic [2:0] urgent_by;
    logic start;
    logic two;
    logic pair;
    logic [BANK_W-1:0] bank_a;
    logic [BANK_W-1:0] bank_b;
    urgent_by = '0;
    for (int p = 0; p < NR; p++) begin
      for (int d = 0; d < 3; d++) if (xl_port_wait[p] >= NR - d) urgent_by[d] = 1'b1;
      xl_port_wait[p] = (rst_n && rd_req[p] && !rd_grant[p]) ? xl_port_wait[p] + 1 : 0;
    end
    case (phase_now)
      PH_RANDOM, PH_MIXED: start = $urandom_range(99) < 40;
      PH_HOT1, PH_HOT2, PH_HOT3: start = $urandom_range(99) < 50;
      PH_XL_BURST: start = 1'b1;
      default: start = 1'b0;
    endcase
    case (phase_now)
      PH_HOT1, PH_HOT3, PH_XL_BURST: bank_a = '0;
      PH_HOT2: bank_a = '1;
      default: bank_a = BANK_W'($urandom_range(BANKS - 1));
    endcase
    two  = phase_now != PH_XL_BURST && $urandom_range(99) < 40;
    pair = $urandom_range(99) < 20;
    bank_b = pair ? bank_a : bank_a + BANK_W'($urandom_range(1, BANKS - 1));

    if (!rst_n || stop_traffic) begin
      xl_req <= '0;
      xl_second <= 1'b0;
    end else if (xl_second) begin
      xl_req <= 2'b10;
      xl_second <= 1'b0;
      xl_row[ROW_W+:ROW_W] <= ROW_W'(pick_row());
    end else if (start && !urgent_by[pair ? 2 : 1]) begin
      xl_req <= {two && !pair, 1'b1};
      xl_second <= pair;
      if (pair) n_xl_pair++;
      xl_bank <= {bank_b, bank_a};
      xl_row <= {ROW_W'(pick_row()), ROW_W'(pick_row())};
    end else begin
      xl_req <= '0;
    end
  end

  // END OF TEST
  initial begin
    wait (cycle == RUN_CYCLES);
    stop_traffic = 1'b1;
    wait (cycle == RUN_CYCLES + DRAIN_CYCLES);
    @(negedge clk);
    if (rd_req != '0 || rd_drop != '0 || xl_req != '0) fail("requests left after the drain");
    for (int s = 0; s < RD_LATENCY; s++) begin
      if (exp_valid[s] != '0 || exp_xl_valid[s] != '0) fail("responses left after the drain");
    end
    $display("responses %0d, drops %0d, urgent grants %0d, urgent contention %0d", n_resp,
             n_drop_resp, n_urgent_grant, n_multi_urgent);
    $display("overlay reads %0d (partial %0d), reset cycles %0d, max wait %0d of bound %0d",
             n_overlay, n_partial_overlay, n_reset_cycles, max_wait, WAIT_BOUND);
    $display("save wins %0d over %0d waiting ports, ties lost %0d, urgent losses %0d, words %0d",
             n_save_win, n_save_beats_port, n_save_loses_tie, n_save_loses_urgent, n_save_word);
    $display("max wait with saves at full rate %0d", max_wait_saves);
    $display("cross-lane words %0d (pairs %0d), saves held back %0d, port contention %0d",
             n_xl_resp, n_xl_pair, n_xl_beats_save, n_xl_port_contend);
    $display("max port wait behind a cross-lane request and saves %0d", max_wait_xl_burst);
    $display("shared grants %0d, reads of one word for one operand kept apart %0d", n_shared,
             n_same_operand);
    if (n_shared < 1000) fail("too few shared grants");
    if (n_same_operand < 100) fail("too few reads of one word for one operand");
    if (n_xl_resp < RUN_CYCLES / 10) fail("too few cross-lane words checked");
    if (n_xl_beats_save < 100 || n_xl_port_contend < 1000)
      fail("too few cross-lane contention cases");
    if (max_wait_xl_burst != WAIT_BOUND - 1)
      fail("the longest wait behind a cross-lane request and saves was not reached");
    if (n_xl_pair < 100) fail("too few cross-lane pairs");
    if (n_resp + n_xl_resp < RUN_CYCLES) fail("too few responses checked");
    if (n_drop_resp < 100) fail("too few dropped requests checked");
    if (n_urgent_grant < 100) fail("too few urgent grants");
    if (n_multi_urgent < 100) fail("too few cycles with competing urgent requests");
    if (max_wait != WAIT_BOUND - 2) fail("the longest possible wait was not reached");
    if (max_wait_saves != WAIT_BOUND - 1) fail("the longest wait behind saves was not reached");
    if (n_save_win < 1000 || n_save_beats_port < 1000 || n_save_loses_tie < 100 ||
        n_save_loses_urgent < 100 || n_save_word < 1000) begin
      fail("too few save cases");
    end
    if (n_partial_overlay < 100) fail("too few reads through a partial overlay");
    if (n_reset_inflight < 2) fail("no reset hit reads in flight");
    $display("PASS rdarb");
    $finish;
  end

endmodule
