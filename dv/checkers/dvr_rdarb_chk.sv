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
    rd_grant,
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
  localparam int COUNT_MAX = 255;

  input logic clk;
  input logic rst_n;
  input logic [NR-1:0] rd_req;
  input logic [NR-1:0] rd_drop;
  input logic [NR*ERR_W-1:0] rd_err_code;
  input logic [NR*BANK_W-1:0] rd_bank;
  input logic [NR*ROW_W-1:0] rd_row;
  input logic [NR*TAG_W-1:0] rd_age;
  input logic [NR-1:0] rd_grant;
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

  // WAIT MODEL
  // Cycles each port has held rd_req without a grant, counted independently
  // of the arbiter and wide enough to show any overrun of the bound.
  int wait_cnt[NR];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NR; p++) begin
      if (!rst_n || !rd_req[p] || rd_grant[p]) begin
        wait_cnt[p] <= 0;
      end else if (wait_cnt[p] < COUNT_MAX) begin
        wait_cnt[p] <= wait_cnt[p] + 1;
      end
    end
  end

  // REFERENCE PRIORITY
  // Urgent first, then the longer wait among urgent requests, then the lower
  // age, then the lower port.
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

  logic [BANK_W-1:0] port_bank[NR];
  logic [NR-1:0] rival_wins[NR];  // bit q: port q outranks p on p's bank
  logic [NR-1:0] save_wins;  // a save of the port's bank outranks it
  logic [BANKS-1:0] save_loses;  // a port request outranks the save

  always_comb begin
    for (int p = 0; p < NR; p++) begin
      port_bank[p] = rd_bank[p*BANK_W+:BANK_W];
    end
    for (int p = 0; p < NR; p++) begin
      for (int q = 0; q < NR; q++) begin
        rival_wins[p][q] = q != p && rd_req[q] && port_bank[q] == port_bank[p] && wins_over(
            wait_cnt[q], wait_cnt[p], rd_age[q*TAG_W+:TAG_W], rd_age[p*TAG_W+:TAG_W], q, p);
      end
      // A save is a request that never waited, after every port
      save_wins[p] = save_req[port_bank[p]] && wins_over(
          0, wait_cnt[p], save_age[port_bank[p]*TAG_W+:TAG_W], rd_age[p*TAG_W+:TAG_W], NR, p);
    end
    for (int b = 0; b < BANKS; b++) begin
      save_loses[b] = 1'b0;
      for (int q = 0; q < NR; q++) begin
        if (rd_req[q] && port_bank[q] == BANK_W'(b) &&
            wins_over(wait_cnt[q], 0, rd_age[q*TAG_W+:TAG_W], save_age[b*TAG_W+:TAG_W], q, NR)) begin
          save_loses[b] = 1'b1;
        end
      end
    end
  end

  // GRANT PIPELINE MODEL
  logic [NR-1:0] grant_pipe[RD_LATENCY];
  logic [NR-1:0] drop_pipe[RD_LATENCY];
  logic [NR*ERR_W-1:0] code_pipe[RD_LATENCY];
  logic [BANKS-1:0] bank_grant_d1;
  logic [BANKS-1:0] save_win_d1;
  logic [BANKS*ROW_W-1:0] bank_row_d1;

  logic [BANKS-1:0] bank_grant;
  logic [BANKS*ROW_W-1:0] bank_row;

  logic [NR-1:0] bank_taken;  // another request holds the port's bank

  always_comb begin
    bank_grant = '0;
    bank_row   = '0;
    for (int p = 0; p < NR; p++) begin
      if (rd_grant[p] && rd_req[p]) begin
        bank_grant[port_bank[p]] = 1'b1;
        bank_row[port_bank[p]*ROW_W+:ROW_W] = rd_row[p*ROW_W+:ROW_W];
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (save_win[b]) bank_row[b*ROW_W+:ROW_W] = save_row[b*ROW_W+:ROW_W];
    end
    for (int p = 0; p < NR; p++) begin
      bank_taken[p] = bank_grant[port_bank[p]] || save_win[port_bank[p]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < RD_LATENCY; s++) begin
        grant_pipe[s] <= '0;
        drop_pipe[s]  <= '0;
        code_pipe[s]  <= '0;
      end
      bank_grant_d1 <= '0;
      save_win_d1   <= '0;
    end else begin
      grant_pipe[0] <= rd_grant;
      drop_pipe[0]  <= rd_drop & rd_grant;
      code_pipe[0]  <= rd_err_code;
      for (int s = 1; s < RD_LATENCY; s++) begin
        grant_pipe[s] <= grant_pipe[s-1];
        drop_pipe[s]  <= drop_pipe[s-1];
        code_pipe[s]  <= code_pipe[s-1];
      end
      bank_grant_d1 <= bank_grant;
      save_win_d1   <= save_win;
    end
    bank_row_d1 <= bank_row;
  end

  // RESET
  a_reset_no_grant :
  assert property (@(posedge clk) !rst_n |-> rd_grant == '0);
  a_reset_no_resp :
  assert property (@(posedge clk) !rst_n |-> resp_valid == '0);

  // PER-PORT RULES
  for (genvar p = 0; p < NR; p++) begin : g_port
    a_req_drop_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(rd_req[p] && rd_drop[p]));

    a_grant_has_request :
    assert property (@(posedge clk) disable iff (!rst_n) rd_grant[p] |-> rd_req[p] || rd_drop[p]);

    a_drop_at_once :
    assert property (@(posedge clk) disable iff (!rst_n) rd_drop[p] |-> rd_grant[p]);

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[p] && wait_cnt[p] == WAIT_BOUND - 1 |-> rd_grant[p]);

    // A request left waiting lost its bank to a granted request.
    a_loser_was_beaten :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[p] && !rd_grant[p] |-> bank_taken[p]);

    a_resp_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        resp_valid[p] == grant_pipe[RD_LATENCY-1][p]);

    a_resp_err :
    assert property (@(posedge clk) disable iff (!rst_n)
        resp_valid[p] |-> resp_err[p] == drop_pipe[RD_LATENCY-1][p]);

    a_drop_resp :
    assert property (@(posedge clk) disable iff (!rst_n)
        resp_valid[p] && resp_err[p] |->
        resp_data[p*WORD_BITS+:WORD_BITS] == '0 &&
        resp_err_code[p*ERR_W+:ERR_W] == code_pipe[RD_LATENCY-1][p*ERR_W+:ERR_W]);

    a_priority :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_grant[p] && rd_req[p] |-> rival_wins[p] == '0 && !save_wins[p]);
  end

  // PER-BANK RULES
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [NR-1:0] bank_grants;
    logic [NR-1:0] urgent_here;  // ports of this bank that have waited NR cycles

    always_comb begin
      for (int p = 0; p < NR; p++) begin
        bank_grants[p] = rd_grant[p] && rd_req[p] && port_bank[p] == b;
        urgent_here[p] = port_bank[p] == b && wait_cnt[p] >= NR;
      end
    end

    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0({bank_grants, save_win[b]}));

    // SAVES
    a_save_requested :
    assert property (@(posedge clk) disable iff (!rst_n) save_win[b] |-> save_req[b]);

    a_save_priority :
    assert property (@(posedge clk) disable iff (!rst_n)
        save_req[b] |-> save_win[b] == !save_loses[b]);

    a_save_not_urgent :
    assert property (@(posedge clk) disable iff (!rst_n)
        save_win[b] |-> (rd_req & urgent_here) == '0);

    a_bank_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_rd_en[b] == (bank_grant_d1[b] || save_win_d1[b]));

    a_bank_row :
    assert property (@(posedge clk) disable iff (!rst_n)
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
