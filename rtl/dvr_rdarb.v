// Read arbiter, bank read and bypass merge of one lane.

// Every unit takes the full parameter list and the shared header.
/* verilator lint_off UNUSEDPARAM */
module dvr_rdarb #(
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
    xl_rd_data,
    save_req,
    save_row,
    save_age,
    save_win,
    bank_rd_en,
    bank_rd_row,
    bank_rd_data,
    byp_row,
    byp_data,
    byp_be,
    resp_valid,
    resp_data,
    resp_err,
    resp_err_code
);

  `include "dvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_BITS = 8 * LANE_BYTES;
  localparam integer NREQ = NR + XL_REQS;  // ports, then the cross-lane requesters
  localparam integer WAIT_W = $clog2(NR + NREQ - 1);  // room for a wait of NR + NREQ - 2
  localparam [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};
  localparam [WAIT_W-1:0] WAIT_URGENT = NR[WAIT_W-1:0];

  // PORTS
  input clk;
  input rst_n;

  input [NR-1:0] rd_req;
  input [NR-1:0] rd_drop;
  input [NR*ERR_W-1:0] rd_err_code;
  input [NR*BANK_W-1:0] rd_bank;
  input [NR*ROW_W-1:0] rd_row;
  input [NR*TAG_W-1:0] rd_age;
  input [NR*NR-1:0] rd_share;  // bit q of row p: port q reads p's word for another operand
  input [NR*NR-1:0] rd_rival;  // bit q of row p: port q requests p's bank
  input [NR*NR-1:0] rd_first;  // bit q of row p: q's age ranks ahead of p's
  input [NR*BANKS-1:0] rd_bank_req;  // bit c of row p: port p requests bank c
  output [NR-1:0] rd_grant;

  input [XL_REQS-1:0] xl_req;
  input [XL_REQS*BANK_W-1:0] xl_bank;
  input [XL_REQS*ROW_W-1:0] xl_row;
  output [XL_REQS-1:0] xl_grant;
  output [XL_REQS*WORD_BITS-1:0] xl_rd_data;

  input [BANKS-1:0] save_req;
  input [BANKS*ROW_W-1:0] save_row;
  input [BANKS*TAG_W-1:0] save_age;
  output [BANKS-1:0] save_win;

  output [BANKS-1:0] bank_rd_en;
  output [BANKS*ROW_W-1:0] bank_rd_row;
  input [BANKS*WORD_BITS-1:0] bank_rd_data;

  output [BANKS*ROW_W-1:0] byp_row;
  input [BANKS*WORD_BITS-1:0] byp_data;
  input [BANKS*LANE_BYTES-1:0] byp_be;

  output [NR-1:0] resp_valid;
  output [NR*WORD_BITS-1:0] resp_data;
  output [NR-1:0] resp_err;
  output [NR*ERR_W-1:0] resp_err_code;

  genvar b;

  // REQUESTERS
  wire [NREQ-1:0] req_valid = {xl_req, rd_req};
  wire [NREQ*BANK_W-1:0] req_bank = {xl_bank, rd_bank};
  wire [NREQ*ROW_W-1:0] req_row = {xl_row, rd_row};

  // WAIT COUNTERS
  // A request that has turned urgent loses only to urgent requests that
  // have waited at least as long, each of which is then granted and falls
  // behind. One other requester at least took the bank while it was not
  // urgent and cannot pass it again, so no wait exceeds the bank's
  // requesters plus NR - 2. Saves are never urgent, so they can delay a
  // request only before it turns urgent, which adds one cycle.
  // The cross-lane requests win their banks outright and never wait. The
  // cross-lane port stops taking windows while a port request would turn
  // urgent by the window's last grant, so they too take a bank only before
  // a waiting request turns urgent, and every wait stays at 2 x NR - 1 or
  // less. The counter has room for NR + NREQ - 2.
  reg [NREQ*WAIT_W-1:0] wait_reg;
  reg [NREQ*WAIT_W-1:0] wait_next;

  // WAIT RANKS
  // The waits come from flops, so the order they give between two ports is
  // settled before the requests arrive and only the age compare is left
  // on the grant path. Bit q of row p: port q ranks above p by its wait
  // (wait_over), or the waits leave the two to their ages (wait_even). An
  // urgent request ranks by its wait, and a waiting but not yet urgent one
  // as if it had not waited.
  reg [NR-1:0] urgent;
  reg [NR*NR-1:0] wait_over;
  reg [NR*NR-1:0] wait_even;

  always @* begin : wait_rank
    integer p;
    integer q;
    for (p = 0; p < NR; p = p + 1) begin
      urgent[p] = wait_reg[p*WAIT_W+:WAIT_W] >= WAIT_URGENT;
    end
    for (p = 0; p < NR; p = p + 1) begin
      for (q = 0; q < NR; q = q + 1) begin
        wait_over[p*NR+q] = urgent[q] &&
            (!urgent[p] || wait_reg[q*WAIT_W+:WAIT_W] > wait_reg[p*WAIT_W+:WAIT_W]);
        wait_even[p*NR+q] = (urgent[q] == urgent[p]) &&
            (!urgent[q] || wait_reg[q*WAIT_W+:WAIT_W] == wait_reg[p*WAIT_W+:WAIT_W]);
      end
    end
  end

  // ARBITRATION
  // Bit q of row p is set when port q wins over p on p's bank. The
  // cross-lane requests come first, since the two never name one bank.
  // Among ports the wait rank, then the age and then the port number
  // decide, so every bank has one leading request. The lookup hands over
  // the bank matches and the age order of the ports. The cross-lane banks
  // come from flops and are decoded before the port requests arrive.
  reg [NR*NR-1:0] port_beaten;
  reg [BANKS-1:0] xl_bank_on;  // a cross-lane request names the bank
  reg [NR-1:0] xl_over;  // a cross-lane request takes the port's bank

  always @* begin : arbitrate
    integer p;
    integer q;
    integer c;
    for (c = 0; c < BANKS; c = c + 1) begin
      xl_bank_on[c] = 1'b0;
      for (q = NR; q < NREQ; q = q + 1) begin
        if (req_valid[q] && req_bank[q*BANK_W+:BANK_W] == c[BANK_W-1:0]) begin
          xl_bank_on[c] = 1'b1;
        end
      end
    end
    port_beaten = {NR * NR{1'b0}};
    for (p = 0; p < NR; p = p + 1) begin
      xl_over[p] = |(rd_bank_req[p*BANKS+:BANKS] & xl_bank_on);
      for (q = 0; q < NR; q = q + 1) begin
        if (q != p) begin
          port_beaten[p*NR+q] = rd_rival[p*NR+q] &&
              (wait_over[p*NR+q] || (wait_even[p*NR+q] && rd_first[p*NR+q]));
        end
      end
    end
  end

  // SAVES
  // A save ranks as a port that has not waited and comes after every port,
  // so it loses every tie and never beats an urgent request. It beats the
  // leading port of its bank exactly when it beats every port there, so
  // each port is ranked against the save of its own bank beside the
  // arbitration, and only a lead the save does not outrank grants.
  reg [NR*BANKS-1:0] save_ahead;  // bit c of row p: p ranks ahead of bank c's save
  reg [NR-1:0] save_over;  // a save on the port's bank outranks it
  reg [BANKS-1:0] save_beaten;

  always @* begin : save_rank
    integer q;
    integer c;
    for (q = 0; q < NR; q = q + 1) begin
      save_over[q] = 1'b0;
      for (c = 0; c < BANKS; c = c + 1) begin
        save_ahead[q*BANKS+c] = urgent[q] ||
            rd_age[q*TAG_W+:TAG_W] <= save_age[c*TAG_W+:TAG_W];
        if (rd_bank_req[q*BANKS+c] && save_req[c] && !save_ahead[q*BANKS+c]) begin
          save_over[q] = 1'b1;
        end
      end
    end
    for (c = 0; c < BANKS; c = c + 1) begin
      save_beaten[c] = 1'b0;
      for (q = 0; q < NR; q = q + 1) begin
        if (rd_bank_req[q*BANKS+c] && save_ahead[q*BANKS+c]) begin
          save_beaten[c] = 1'b1;
        end
      end
      if (xl_bank_on[c]) begin
        save_beaten[c] = 1'b1;
      end
    end
  end

  wire [BANKS-1:0] save_take = save_req & ~save_beaten;

  // SHARED READS
  // A port is granted when the leading request of its bank is the port
  // itself or a port that rd_share marks as reading its word for another
  // operand, and the bank's save does not outrank that lead.
  reg [NR-1:0] port_lead;
  reg [NR*NR-1:0] port_group;  // bit q of row p: port q's lead grants p
  reg [NR-1:0] port_grant;

  always @* begin : share
    integer p;
    integer q;
    for (p = 0; p < NR; p = p + 1) begin
      port_lead[p] = rd_req[p] && !xl_over[p] && !(|port_beaten[p*NR+:NR]);
      for (q = 0; q < NR; q = q + 1) begin
        port_group[p*NR+q] = (q == p) || rd_share[p*NR+q];
      end
    end
    for (p = 0; p < NR; p = p + 1) begin
      port_grant[p] = rd_req[p] && |(port_lead & ~save_over & port_group[p*NR+:NR]);
    end
  end

  wire [NREQ-1:0] req_grant = {xl_req, port_grant};

  assign save_win = save_take & {BANKS{rst_n}};

  assign rd_grant = (port_grant | rd_drop) & {NR{rst_n}};
  assign xl_grant = xl_req & {XL_REQS{rst_n}};

  always @* begin : wait_count
    integer p;
    for (p = 0; p < NREQ; p = p + 1) begin
      if (!req_valid[p] || req_grant[p]) begin
        wait_next[p*WAIT_W+:WAIT_W] = {WAIT_W{1'b0}};
      end else if (wait_reg[p*WAIT_W+:WAIT_W] == WAIT_MAX) begin
        wait_next[p*WAIT_W+:WAIT_W] = WAIT_MAX;
      end else begin
        wait_next[p*WAIT_W+:WAIT_W] = wait_reg[p*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= {NREQ * WAIT_W{1'b0}};
    end else begin
      wait_reg <= wait_next;
    end
  end

  // STAGE 1 BANK GRANTS
  // A bank won by a save is read for the undo log and steers no port. Every
  // request granted on a bank names one row.
  reg [BANKS-1:0] s1_save_reg;
  reg [BANKS-1:0] s1_bank_valid_reg;
  reg [BANKS-1:0] s1_bank_valid_next;
  reg [BANKS*ROW_W-1:0] s1_bank_row_reg;
  reg [BANKS*ROW_W-1:0] s1_bank_row_next;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank_grant
      localparam [BANK_W-1:0] BANK_ID = b;
      reg [NREQ-1:0] hit;

      always @* begin : bank_grant
        integer p;
        s1_bank_row_next[b*ROW_W+:ROW_W] = {ROW_W{save_win[b]}} & save_row[b*ROW_W+:ROW_W];
        for (p = 0; p < NREQ; p = p + 1) begin
          if (p < NR) begin
            hit[p] = req_grant[p] && rd_bank_req[p*BANKS+b];
          end else begin
            hit[p] = req_grant[p] && req_bank[p*BANK_W+:BANK_W] == BANK_ID;
          end
          if (hit[p]) begin
            s1_bank_row_next[b*ROW_W+:ROW_W] = s1_bank_row_next[b*ROW_W+:ROW_W] |
                req_row[p*ROW_W+:ROW_W];
          end
        end
        s1_bank_valid_next[b] = |hit;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_save_reg       <= {BANKS{1'b0}};
      s1_bank_valid_reg <= {BANKS{1'b0}};
    end else begin
      s1_save_reg       <= save_win;
      s1_bank_valid_reg <= s1_bank_valid_next;
    end
    s1_bank_row_reg <= s1_bank_row_next;
  end

  // STAGE 1 REQUESTER BANKS
  // Each requester keeps the bank it was granted, so several can take one
  // bank's word.
  reg [NREQ-1:0] s1_req_valid_reg;
  reg [NREQ*BANK_W-1:0] s1_req_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_req_valid_reg <= {NREQ{1'b0}};
    end else begin
      s1_req_valid_reg <= req_grant;
    end
    s1_req_bank_reg <= req_bank;
  end

  // STAGE 1 PORT STATUS
  reg [NR-1:0] s1_port_valid_reg;
  reg [NR-1:0] s1_port_drop_reg;
  reg [NR*ERR_W-1:0] s1_port_code_reg;
  reg [NR*ERR_W-1:0] s1_port_code_next;

  always @* begin : port_code
    integer p;
    for (p = 0; p < NR; p = p + 1) begin
      s1_port_code_next[p*ERR_W+:ERR_W] = rd_drop[p] ? rd_err_code[p*ERR_W+:ERR_W] : ERR_NONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_port_valid_reg <= {NR{1'b0}};
      s1_port_drop_reg  <= {NR{1'b0}};
    end else begin
      s1_port_valid_reg <= rd_grant;
      s1_port_drop_reg  <= rd_drop;
    end
    s1_port_code_reg <= s1_port_code_next;
  end

  // STAGE 2 BANK READ AND OVERLAY
  assign bank_rd_en  = s1_bank_valid_reg | s1_save_reg;
  assign bank_rd_row = s1_bank_row_reg;
  assign byp_row     = s1_bank_row_reg;

  reg [NREQ-1:0] s2_req_valid_reg;
  reg [NREQ*BANK_W-1:0] s2_req_bank_reg;
  reg [BANKS*WORD_BITS-1:0] s2_byp_data_reg;
  reg [BANKS*LANE_BYTES-1:0] s2_byp_be_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_req_valid_reg <= {NREQ{1'b0}};
    end else begin
      s2_req_valid_reg <= s1_req_valid_reg;
    end
    s2_req_bank_reg <= s1_req_bank_reg;
  end

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank_overlay
      always @(posedge clk) begin
        if (s1_bank_valid_reg[b]) begin
          s2_byp_data_reg[b*WORD_BITS+:WORD_BITS] <= byp_data[b*WORD_BITS+:WORD_BITS];
          s2_byp_be_reg[b*LANE_BYTES+:LANE_BYTES] <= byp_be[b*LANE_BYTES+:LANE_BYTES];
        end
      end
    end
  endgenerate

  // STAGE 2 PORT STATUS
  reg [NR-1:0] s2_port_valid_reg;
  reg [NR-1:0] s2_port_drop_reg;
  reg [NR*ERR_W-1:0] s2_port_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_port_valid_reg <= {NR{1'b0}};
      s2_port_drop_reg  <= {NR{1'b0}};
    end else begin
      s2_port_valid_reg <= s1_port_valid_reg;
      s2_port_drop_reg  <= s1_port_drop_reg;
    end
    s2_port_code_reg <= s1_port_code_reg;
  end

  // STAGE 3 MERGE
  reg [BANKS*WORD_BITS-1:0] bank_word;

  always @* begin : merge
    integer k;
    for (k = 0; k < BANKS * LANE_BYTES; k = k + 1) begin
      bank_word[k*8+:8] = s2_byp_be_reg[k] ? s2_byp_data_reg[k*8+:8] : bank_rd_data[k*8+:8];
    end
  end

  // STAGE 3 REQUESTER STEERING
  // A dropped request selects no bank, so its data stays zero.
  reg [NREQ*WORD_BITS-1:0] resp_data_next;

  always @* begin : steer
    integer p;
    for (p = 0; p < NREQ; p = p + 1) begin
      resp_data_next[p*WORD_BITS+:WORD_BITS] = {WORD_BITS{s2_req_valid_reg[p]}} &
          bank_word[s2_req_bank_reg[p*BANK_W+:BANK_W]*WORD_BITS+:WORD_BITS];
    end
  end

  // RESPONSE
  reg [NR-1:0] resp_valid_reg;
  reg [NREQ*WORD_BITS-1:0] resp_data_reg;
  reg [NR-1:0] resp_err_reg;
  reg [NR*ERR_W-1:0] resp_err_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg <= {NR{1'b0}};
      resp_err_reg   <= {NR{1'b0}};
    end else begin
      resp_valid_reg <= s2_port_valid_reg;
      resp_err_reg   <= s2_port_drop_reg;
    end
    resp_data_reg <= resp_data_next;
    resp_err_code_reg <= s2_port_code_reg;
  end

  // The valid flop is gated with the reset, so a response already in flight
  // when reset is asserted is not returned in the reset cycle.
  assign resp_valid = resp_valid_reg & {NR{rst_n}};
  assign resp_data = resp_data_reg[NR*WORD_BITS-1:0];
  assign xl_rd_data = resp_data_reg[NREQ*WORD_BITS-1:NR*WORD_BITS];
  assign resp_err = resp_err_reg;
  assign resp_err_code = resp_err_code_reg;

endmodule
