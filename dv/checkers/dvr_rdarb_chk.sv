module dvr_rdarb_chk #(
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
    rd_req,
    rd_drop,
    rd_err_code,
    rd_bank,
    rd_row,
    rd_age,
    rd_share,
    rd_rival,
    rd_first,
    rd_bank_req,
    rd_grant,
    xl_req,
    xl_bank,
    xl_row,
    xl_grant,
    save_req,
    save_row,
    save_age,
    save_win,
    bank_rd_en,
    bank_rd_row,
    byp_row,
    resp_valid,
    resp_data,
    resp_err,
    resp_err_code
);

  `include "dvr_defs.vh"

  localparam int WORD_BITS = 8 * LANE_BYTES;
  localparam int WAIT_BOUND = 2 * NR;
  localparam int NREQ = NR + XL_REQS;  // ports, then the cross-lane requesters
  localparam int COUNT_MAX = 255;

  input logic clk;
  input logic rst_n;
  input logic [NR-1:0] rd_req;
  input logic [NR-1:0] rd_drop;
  input logic [NR*ERR_W-1:0] rd_err_code;
  input logic [NR*BANK_W-1:0] rd_bank;
  input logic [NR*ROW_W-1:0] rd_row;
  input logic [NR*TAG_W-1:0] rd_age;
  input logic [NR*NR-1:0] rd_share;
  input logic [NR*NR-1:0] rd_rival;
  input logic [NR*NR-1:0] rd_first;
  input logic [NR*BANKS-1:0] rd_bank_req;
  input logic [NR-1:0] rd_grant;
  input logic [XL_REQS-1:0] xl_req;
  input logic [XL_REQS*BANK_W-1:0] xl_bank;
  input logic [XL_REQS*ROW_W-1:0] xl_row;
  input logic [XL_REQS-1:0] xl_grant;
  input logic [BANKS-1:0] save_req;
  input logic [BANKS*ROW_W-1:0] save_row;
  input logic [BANKS*TAG_W-1:0] save_age;
  input logic [BANKS-1:0] save_win;
  input logic [BANKS-1:0] bank_rd_en;
  input logic [BANKS*ROW_W-1:0] bank_rd_row;
  input logic [BANKS*ROW_W-1:0] byp_row;
  input logic [NR-1:0] resp_valid;
  input logic [NR*WORD_BITS-1:0] resp_data;
  input logic [NR-1:0] resp_err;
  input logic [NR*ERR_W-1:0] resp_err_code;

  // REQUESTERS
  logic [  NREQ-1:0] req;
  logic [  NREQ-1:0] grant;
  logic [BANK_W-1:0] req_bank[NREQ];
  logic [ ROW_W-1:0] req_row [NREQ];
  logic [ TAG_W-1:0] req_age [NREQ];

  always_comb begin
    req   = {xl_req, rd_req};
    grant = {xl_grant, rd_grant & ~rd_drop};
    for (int p = 0; p < NREQ; p++) begin
      if (p < NR) begin
        req_bank[p] = rd_bank[p*BANK_W+:BANK_W];
        req_row[p]  = rd_row[p*ROW_W+:ROW_W];
        req_age[p]  = rd_age[p*TAG_W+:TAG_W];
      end else begin
        req_bank[p] = xl_bank[(p-NR)*BANK_W+:BANK_W];
        req_row[p]  = xl_row[(p-NR)*ROW_W+:ROW_W];
        req_age[p]  = '0;  // never compared, the requests win outright
      end
    end
  end

  // WAIT MODEL
  // Cycles each requester has held its request without a grant, counted
  // independently of the arbiter and wide enough to show any overrun of the
  // bound.
  int wait_cnt[NREQ];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NREQ; p++) begin
      if (!rst_n || !req[p] || grant[p]) begin
        wait_cnt[p] <= 0;
      end else if (wait_cnt[p] < COUNT_MAX) begin
        wait_cnt[p] <= wait_cnt[p] + 1;
      end
    end
  end

  // REFERENCE PRIORITY
  // Urgent first, then the longer wait among urgent requests, then the lower
  // age, then the lower requester number.
  function automatic logic wins_over(int wait_w, int wait_l, logic [TAG_W-1:0] age_w,
                                     logic [TAG_W-1:0] age_l, int port_w, int port_l);
    logic urgent_w;
    logic urgent_l;
    urgent_w = wait_w >= NR;
    urgent_l = wait_l >= NR;
    if (urgent_w != urgent_l) return urgent_w;
    if (urgent_w && wait_w != wait_l) return wait_w > wait_l;
    if (age_w != age_l) return age_w < age_l;
    return port_w < port_l;
  endfunction

  logic [NREQ-1:0] rival_wins[NREQ];  // bit q: requester q outranks p on p's bank
  logic [NREQ-1:0] save_wins;  // a save of the requester's bank outranks it
  logic [BANKS-1:0] save_loses;  // a request outranks the save
  logic [BANKS-1:0] xl_on_bank;

  // A cross-lane request outranks every port, and a save is a port request
  // that never waited, after every port. A save thus beats no one on a bank
  // that a cross-lane request names.
  always_comb begin
    xl_on_bank = '0;
    for (int q = NR; q < NREQ; q++) begin
      if (req[q]) xl_on_bank[req_bank[q]] = 1'b1;
    end
    for (int p = 0; p < NREQ; p++) begin
      for (int q = 0; q < NREQ; q++) begin
        rival_wins[p][q] = q != p && req[q] && req_bank[q] == req_bank[p] && p < NR &&
            (q >= NR || wins_over(wait_cnt[q], wait_cnt[p], req_age[q], req_age[p], q, p));
      end
      save_wins[p] = save_req[req_bank[p]] && !xl_on_bank[req_bank[p]] &&
          wins_over(0, wait_cnt[p], save_age[req_bank[p]*TAG_W+:TAG_W], req_age[p], NR, p);
    end
    for (int b = 0; b < BANKS; b++) begin
      save_loses[b] = 1'b0;
      for (int q = 0; q < NREQ; q++) begin
        if (req[q] && req_bank[q] == BANK_W'(b) && (q >= NR || wins_over(
                wait_cnt[q], 0, req_age[q], save_age[b*TAG_W+:TAG_W], q, NR
            ))) begin
          save_loses[b] = 1'b1;
        end
      end
    end
  end

  // SHARED GRANTS
  // The request that the priority picks leads its bank, and a port that
  // the lookup marks as reading the leading port's word is granted with it.
  logic [NREQ-1:0] leader;
  logic [NR-1:0] shares_leader;

  always_comb begin
    for (int p = 0; p < NREQ; p++) begin
      leader[p] = req[p] && rival_wins[p] == '0 && !(p < NR && save_wins[p]);
    end
    for (int p = 0; p < NR; p++) begin
      shares_leader[p] = 1'b0;
      for (int q = 0; q < NR; q++) begin
        if (leader[q] && rd_share[p*NR+q]) shares_leader[p] = 1'b1;
      end
    end
  end

  // GRANT PIPELINE MODEL
  logic [NR-1:0] grant_pipe[RD_LATENCY];
  logic [NR-1:0] drop_pipe[RD_LATENCY];
  logic [NR*ERR_W-1:0] code_pipe[RD_LATENCY];
  logic [NR*NR-1:0] share_pipe[RD_LATENCY];  // bit q of row p: granted together
  logic [BANKS-1:0] bank_grant_d1;
  logic [BANKS-1:0] save_win_d1;
  logic [BANKS*ROW_W-1:0] bank_row_d1;

  logic [BANKS-1:0] bank_grant;
  logic [BANKS*ROW_W-1:0] bank_row;

  logic [NREQ-1:0] bank_taken;  // another request holds the requester's bank

  always_comb begin
    bank_grant = '0;
    bank_row   = '0;
    for (int p = 0; p < NREQ; p++) begin
      if (grant[p] && req[p]) bank_grant[req_bank[p]] = 1'b1;
      if (grant[p] && req[p] && leader[p]) bank_row[req_bank[p]*ROW_W+:ROW_W] = req_row[p];
    end
    for (int b = 0; b < BANKS; b++) begin
      if (save_win[b]) bank_row[b*ROW_W+:ROW_W] = save_row[b*ROW_W+:ROW_W];
    end
    for (int p = 0; p < NREQ; p++) begin
      bank_taken[p] = bank_grant[req_bank[p]] || save_win[req_bank[p]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < RD_LATENCY; s++) begin
        grant_pipe[s] <= '0;
        drop_pipe[s]  <= '0;
        code_pipe[s]  <= '0;
        share_pipe[s] <= '0;
      end
      bank_grant_d1 <= '0;
      save_win_d1   <= '0;
    end else begin
      grant_pipe[0] <= rd_grant;
      drop_pipe[0]  <= rd_drop & rd_grant;
      code_pipe[0]  <= rd_err_code;
      for (int p = 0; p < NR; p++) begin
        for (int q = 0; q < NR; q++) begin
          share_pipe[0][p*NR+q] <= rd_share[p*NR+q] && rd_req[p] && rd_req[q] &&
              rd_grant[p] && rd_grant[q];
        end
      end
      for (int s = 1; s < RD_LATENCY; s++) begin
        grant_pipe[s] <= grant_pipe[s-1];
        drop_pipe[s]  <= drop_pipe[s-1];
        code_pipe[s]  <= code_pipe[s-1];
        share_pipe[s] <= share_pipe[s-1];
      end
      bank_grant_d1 <= bank_grant;
      save_win_d1   <= save_win;
    end
    bank_row_d1 <= bank_row;
  end

  // RESET
  a_reset_no_grant :
  assert property (@(posedge clk) !rst_n |-> rd_grant == '0 && xl_grant == '0);
  a_reset_no_resp :
  assert property (@(posedge clk) !rst_n |-> resp_valid == '0);

  // PER-PORT RULES
  for (genvar p = 0; p < NR; p++) begin : g_port
    a_req_drop_exclusive :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(rd_req[p] && rd_drop[p]));

    a_grant_has_request :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) rd_grant[p] |-> rd_req[p] || rd_drop[p]);

    a_drop_at_once :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) rd_drop[p] |-> rd_grant[p]);

    // The pair and bank flags agree with the ports' banks and ages
    for (genvar q = 0; q < NR; q++) begin : g_pair
      a_rival :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          rd_rival[p*NR+q] == (p != q && rd_req[q] &&
          rd_bank[p*BANK_W+:BANK_W] == rd_bank[q*BANK_W+:BANK_W]));

      a_first :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          rd_first[p*NR+q] == (q < p ? rd_age[q*TAG_W+:TAG_W] <= rd_age[p*TAG_W+:TAG_W] :
          q > p && rd_age[q*TAG_W+:TAG_W] < rd_age[p*TAG_W+:TAG_W]));
    end

    for (genvar c = 0; c < BANKS; c++) begin : g_bank_req
      a_bank_req :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          rd_bank_req[p*BANKS+c] == (rd_req[p] && rd_bank[p*BANK_W+:BANK_W] == BANK_W'(c)));
    end

    a_resp_latency :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        resp_valid[p] == grant_pipe[RD_LATENCY-1][p]);

    a_resp_err :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        resp_valid[p] |-> resp_err[p] == drop_pipe[RD_LATENCY-1][p]);

    a_drop_resp :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        resp_valid[p] && resp_err[p] |->
        resp_data[p*WORD_BITS+:WORD_BITS] == '0 &&
        resp_err_code[p*ERR_W+:ERR_W] == code_pipe[RD_LATENCY-1][p*ERR_W+:ERR_W]);

  end

  // PER-REQUESTER RULES
  for (genvar p = 0; p < NREQ; p++) begin : g_requester
    a_wait_bound :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        req[p] && wait_cnt[p] == WAIT_BOUND - 1 |-> grant[p]);

    // A request left waiting lost its bank to a granted request.
    a_loser_was_beaten :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) req[p] && !grant[p] |-> bank_taken[p]);

    a_priority :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        grant[p] && req[p] |-> leader[p] || (p < NR && shares_leader[p]));

    a_bank_one_row :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        grant[p] && req[p] |-> req_row[p] == bank_row[req_bank[p]*ROW_W+:ROW_W]);
  end

  // SHARED WORDS
  // Only ports that read one bank and row are marked, in both directions,
  // and every one of them is granted with its leader and gets its word.
  for (genvar p = 0; p < NR; p++) begin : g_share
    a_share_granted :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        rd_req[p] && shares_leader[p] |-> rd_grant[p]);

    for (genvar q = 0; q < NR; q++) begin : g_pair
      a_share_same_word :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          rd_share[p*NR+q] && rd_req[p] && rd_req[q] |->
          p != q && req_bank[p] == req_bank[q] && req_row[p] == req_row[q]);

      a_share_both_ways :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          rd_req[p] && rd_req[q] |-> rd_share[p*NR+q] == rd_share[q*NR+p]);

      a_share_same_data :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          share_pipe[RD_LATENCY-1][p*NR+q] |->
          resp_data[p*WORD_BITS+:WORD_BITS] == resp_data[q*WORD_BITS+:WORD_BITS]);
    end
  end

  // CROSS-LANE REQUESTERS
  // The cross-lane port's request stage counts on its grants in the cycle
  // of the request, and on A and B never naming one bank in one cycle.
  a_xl_granted :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) xl_grant == xl_req);

  a_xl_distinct_banks :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      &xl_req |-> xl_bank[0+:BANK_W] != xl_bank[BANK_W+:BANK_W]);

  a_xl_grant_has_request :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (xl_grant & ~xl_req) == '0);

  // PER-BANK RULES
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [NREQ-1:0] bank_grants;
    logic [NREQ-1:0] urgent_here;  // requesters of this bank that have waited NR cycles
    logic xl_here;

    always_comb begin
      xl_here = 1'b0;
      for (int p = 0; p < NREQ; p++) begin
        bank_grants[p] = grant[p] && req[p] && req_bank[p] == b;
        urgent_here[p] = req_bank[p] == b && wait_cnt[p] >= NR;
        if (p >= NR && req[p] && req_bank[p] == b) xl_here = 1'b1;
      end
    end

    // Sharers ride on their leader, so one request or save leads each bank
    a_one_grant :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        $onehot0({bank_grants & leader, save_win[b]}));

    a_save_alone :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_win[b] |-> bank_grants == '0);

    // SAVES
    a_save_requested :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_win[b] |-> save_req[b]);

    a_save_priority :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        save_req[b] |-> save_win[b] == !save_loses[b]);

    a_save_not_urgent :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_win[b] |-> (req & urgent_here) == '0);

    a_save_after_xl :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_win[b] |-> !xl_here);

    a_bank_read :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        bank_rd_en[b] == (bank_grant_d1[b] || save_win_d1[b]));

    a_bank_row :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        bank_rd_en[b] |->
        bank_rd_row[b*ROW_W+:ROW_W] == bank_row_d1[b*ROW_W+:ROW_W] &&
        byp_row[b*ROW_W+:ROW_W] == bank_row_d1[b*ROW_W+:ROW_W]);
  end

endmodule

bind dvr_rdarb dvr_rdarb_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chk (.*);
