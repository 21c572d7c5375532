module dvr_wrbuf_chk #(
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
    wr_req,
    wr_bank,
    wr_accept,
    ld_push,
    ld_tag,
    ld_group,
    tb_free,
    tb_cand_valid,
    tb_cand_tag,
    tb_cand_group,
    head_tag,
    tb_cand_ok,
    tb_accept,
    tag_busy,
    bank_wr_en,
    wq_count_reg,
    wq_valid_reg,
    wq_tag_reg,
    wq_push,
    wq_pop,
    tb_valid_reg,
    tb_push_sel,
    tb_cand_sel,
    tb_cand_bank
);
  `include "dvr_defs.vh"

  localparam integer WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer NQ = BANKS * WQ_DEPTH;
  localparam integer TB_CNT_W = $clog2(TB_DEPTH + 1);

  input logic clk;
  input logic rst_n;
  input logic [NW-1:0] wr_req;
  input logic [NW*BANK_W-1:0] wr_bank;
  input logic [NW-1:0] wr_accept;
  input logic ld_push;
  input logic [TAG_W-1:0] ld_tag;
  input logic [GRP_W-1:0] ld_group;
  input logic [TB_CNT_W-1:0] tb_free;
  input logic tb_cand_valid;
  input logic [TAG_W-1:0] tb_cand_tag;
  input logic [GRP_W-1:0] tb_cand_group;
  input logic [TAG_W-1:0] head_tag;
  input logic tb_cand_ok;
  input logic tb_accept;
  input logic [NSLOT-1:0] tag_busy;
  input logic [BANKS-1:0] bank_wr_en;
  input logic [BANKS*WQ_CNT_W-1:0] wq_count_reg;
  input logic [NQ-1:0] wq_valid_reg;
  input logic [NQ*TAG_W-1:0] wq_tag_reg;
  input logic [BANKS-1:0] wq_push;
  input logic [BANKS-1:0] wq_pop;
  input logic [TB_DEPTH-1:0] tb_valid_reg;
  input logic [TB_DEPTH-1:0] tb_push_sel;
  input logic [TB_DEPTH-1:0] tb_cand_sel;
  input logic [BANK_W-1:0] tb_cand_bank;

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> wr_accept == '0 && !tb_accept && tb_free == '0 &&
                   bank_wr_en == '0);

  // REQUESTS
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) ld_push |-> tb_free != '0);

  a_tb_accept_asked :
  assert property (@(posedge clk) disable iff (!rst_n) tb_accept |-> tb_cand_valid && tb_cand_ok);

  for (genvar p = 0; p < NW; p++) begin : g_port
    a_wr_accept_asked :
    assert property (@(posedge clk) disable iff (!rst_n) wr_accept[p] |-> wr_req[p]);
  end

  // BANK QUEUES
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [WQ_CNT_W-1:0] count;
    int held;
    int accepts;

    assign count = wq_count_reg[b*WQ_CNT_W+:WQ_CNT_W];
    assign held  = $countones(wq_valid_reg[b*WQ_DEPTH+:WQ_DEPTH]);

    always_comb begin
      accepts = 0;
      for (int p = 0; p < NW; p++) begin
        if (wr_accept[p] && wr_bank[p*BANK_W+:BANK_W] == b) accepts++;
      end
      if (tb_accept && tb_cand_bank == b) accepts++;
    end

    a_one_accept :
    assert property (@(posedge clk) disable iff (!rst_n) accepts <= 1);

    a_push_is_accept :
    assert property (@(posedge clk) disable iff (!rst_n) wq_push[b] == (accepts != 0));

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) wq_push[b] |-> count < WQ_DEPTH);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) wq_pop[b] |-> count != 0);

    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= WQ_DEPTH);

    a_valid_within_count :
    assert property (@(posedge clk) disable iff (!rst_n) held <= count);
  end

  // TRANSFER BUFFER SHADOW
  // Each entry's tag, group and arrival number as seen at the load push.
  logic [TB_DEPTH-1:0] shadow_valid;
  logic [TAG_W-1:0] shadow_tag[TB_DEPTH];
  logic [GRP_W-1:0] shadow_group[TB_DEPTH];
  longint unsigned shadow_seq[TB_DEPTH];
  longint unsigned arrivals;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      arrivals <= 0;
    end else begin
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (tb_accept && tb_cand_sel[i]) shadow_valid[i] <= 1'b0;
        if (tb_push_sel[i]) begin
          shadow_valid[i] <= 1'b1;
          shadow_tag[i]   <= ld_tag;
          shadow_group[i] <= ld_group;
          shadow_seq[i]   <= arrivals;
        end
      end
      if (|tb_push_sel) arrivals <= arrivals + 1;
    end
  end

  logic [TB_CNT_W-1:0] free_expected;
  logic sel_ok;
  logic order_ok;
  logic oldest_ok;
  logic fields_ok;
  logic [NSLOT-1:0] busy_expected;

  always_comb begin
    free_expected = TB_CNT_W'(TB_DEPTH - $countones(shadow_valid));
    sel_ok = tb_cand_valid ? $onehot(tb_cand_sel) : tb_cand_sel == '0;
    order_ok = 1'b1;
    oldest_ok = 1'b1;
    fields_ok = 1'b1;
    for (int i = 0; i < TB_DEPTH; i++) begin
      if (shadow_valid[i] && TAG_W'(shadow_tag[i] - head_tag) < TAG_W'(tb_cand_tag - head_tag)) begin
        oldest_ok = 1'b0;
      end
      if (tb_cand_sel[i]) begin
        if (shadow_tag[i] != tb_cand_tag || shadow_group[i] != tb_cand_group) fields_ok = 1'b0;
        for (int j = 0; j < TB_DEPTH; j++) begin
          if (shadow_valid[j] && shadow_tag[j] == shadow_tag[i] &&
              shadow_group[j] == shadow_group[i] && shadow_seq[j] < shadow_seq[i]) begin
            order_ok = 1'b0;
          end
        end
      end
    end

    busy_expected = '0;
    for (int e = 0; e < NQ; e++) begin
      if (wq_valid_reg[e]) busy_expected[wq_tag_reg[e*TAG_W+:TAG_W]] = 1'b1;
    end
    for (int i = 0; i < TB_DEPTH; i++) begin
      if (shadow_valid[i]) busy_expected[shadow_tag[i]] = 1'b1;
    end
  end

  a_shadow_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tb_valid_reg == shadow_valid);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) tb_free == free_expected);

  a_cand_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tb_cand_valid == (shadow_valid != '0));

  a_cand_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) sel_ok);

  a_cand_fields :
  assert property (@(posedge clk) disable iff (!rst_n) tb_cand_valid |-> fields_ok);

  a_cand_oldest_tag :
  assert property (@(posedge clk) disable iff (!rst_n) tb_cand_valid |-> oldest_ok);

  a_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n) tb_accept |-> order_ok);

  a_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tag_busy == busy_expected);

endmodule

bind dvr_wrbuf dvr_wrbuf_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chk (.*);
