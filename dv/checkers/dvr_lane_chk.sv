// Assertions bound to every lane slice.
module dvr_lane_chk #(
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
    rd_bank,
    rd_row,
    rd_grant,
    wr_req,
    wr_bank,
    wr_accept,
    tb_free,
    tb_valid,
    tb_alloc,
    tb_clear,
    tb_leave,
    bank_rd_en,
    bank_rd_row,
    bank_wr_en,
    bank_wr_row,
    kill_valid_reg,
    kill_set_reg,
    cmt_valid_reg,
    cmt_tag_reg,
    reserve_take,
    reserve_tag,
    save_req,
    save_tag,
    save_group,
    save_pick,
    save_win,
    restore_valid
);
  `include "dvr_defs.vh"

  localparam integer FREE_W = $clog2(TB_DEPTH + 1);

  input logic clk;
  input logic rst_n;
  input logic [NR-1:0] rd_req;
  input logic [NR-1:0] rd_drop;
  input logic [NR*BANK_W-1:0] rd_bank;
  input logic [NR*ROW_W-1:0] rd_row;
  input logic [NR-1:0] rd_grant;
  input logic [NW-1:0] wr_req;
  input logic [NW*BANK_W-1:0] wr_bank;
  input logic [NW-1:0] wr_accept;
  input logic [FREE_W-1:0] tb_free;
  input logic [TB_DEPTH-1:0] tb_valid;
  input logic [TB_DEPTH-1:0] tb_alloc;
  input logic [TB_DEPTH-1:0] tb_clear;
  input logic [TB_DEPTH-1:0] tb_leave;
  input logic [BANKS-1:0] bank_rd_en;
  input logic [BANKS*ROW_W-1:0] bank_rd_row;
  input logic [BANKS-1:0] bank_wr_en;
  input logic [BANKS*ROW_W-1:0] bank_wr_row;
  input logic kill_valid_reg;
  input logic [NSLOT-1:0] kill_set_reg;
  input logic cmt_valid_reg;
  input logic [TAG_W-1:0] cmt_tag_reg;
  input logic reserve_take;
  input logic [TAG_W-1:0] reserve_tag;
  input logic [BANKS-1:0] save_req;
  input logic [BANKS*TAG_W-1:0] save_tag;
  input logic [BANKS*GRP_W-1:0] save_group;
  input logic [BANKS-1:0] save_pick;
  input logic [BANKS-1:0] save_win;
  input logic [BANKS-1:0] restore_valid;

  // SAVED GROUPS
  // Groups of each tag whose save has won its bank since the tag's
  // reservation. The lanes' commit and kill end the instance.
  logic [NSLOT*NGRP-1:0] saved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saved <= '0;
    end else begin
      for (int t = 0; t < NSLOT; t++) begin
        if ((kill_valid_reg && kill_set_reg[t]) || (cmt_valid_reg && cmt_tag_reg == TAG_W'(t)) ||
            (reserve_take && reserve_tag == TAG_W'(t))) begin
          saved[t*NGRP+:NGRP] <= '0;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (save_win[b]) saved[{save_tag[b*TAG_W+:TAG_W], save_group[b*GRP_W+:GRP_W]}] <= 1'b1;
      end
    end
  end

  // BANK ROWS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [NR-1:0] rd_hit;  // ports granted a bank read of this bank
    logic [NW-1:0] wr_hit;  // write ports accepted into this bank

    for (genvar p = 0; p < NR; p++) begin : g_rd
      assign rd_hit[p] = rd_grant[p] && rd_req[p] && (rd_bank[p*BANK_W+:BANK_W] == BANK_W'(b));
    end
    for (genvar p = 0; p < NW; p++) begin : g_wr
      assign wr_hit[p] = wr_accept[p] && (wr_bank[p*BANK_W+:BANK_W] == BANK_W'(b));
    end

    a_rd_row_range :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        bank_rd_en[b] |-> (32'(bank_rd_row[b*ROW_W+:ROW_W]) < ROWS));
    a_wr_row_range :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        bank_wr_en[b] |-> (32'(bank_wr_row[b*ROW_W+:ROW_W]) < ROWS));
    // Ports granted one bank share its one read, so they name one row
    logic rd_rows_differ;

    always_comb begin
      rd_rows_differ = 1'b0;
      for (int p = 0; p < NR; p++) begin
        for (int q = 0; q < NR; q++) begin
          if (rd_hit[p] && rd_hit[q] && rd_row[p*ROW_W+:ROW_W] != rd_row[q*ROW_W+:ROW_W]) begin
            rd_rows_differ = 1'b1;
          end
        end
      end
    end

    a_rd_one_per_bank :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !rd_rows_differ);
    a_wr_one_per_bank :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(wr_hit));

    // A save that wins its bank reads the row its head writes in the next
    // cycle, so the read returns the old word. Only a kill reaching the lane
    // in that cycle blocks the write.
    a_save_won_bank :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_win[b] |-> save_pick[b] && save_req[b]);
    // A save that wins has its bank's next write, so the restore drain
    // offers nothing there in that cycle, and a (tag, group) wins a save once
    a_save_reserves_write :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_win[b] |=> !restore_valid[b]);
    a_one_save_per_group :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        save_win[b] |-> !saved[{save_tag[b*TAG_W+:TAG_W], save_group[b*GRP_W+:GRP_W]}]);
    a_save_read_with_write :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        save_win[b] |=> bank_rd_en[b] &&
        bank_rd_row[b*ROW_W+:ROW_W] == bank_wr_row[b*ROW_W+:ROW_W] &&
        (bank_wr_en[b] || kill_valid_reg));
  end

  // GRANTS AND ACCEPTS
  a_rd_grant_requested :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (rd_grant & ~(rd_req | rd_drop)) == '0);
  a_rd_drop_granted :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (rd_drop & ~rd_grant) == '0);
  a_wr_accept_requested :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (wr_accept & ~wr_req) == '0);
  a_tb_leave_flagged :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (tb_leave & ~(tb_valid & tb_clear)) == '0);
  a_tb_alloc_free :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(
      tb_alloc
  ) && (tb_alloc & tb_valid) == '0);
  a_tb_free_range :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) 32'(tb_free) <= TB_DEPTH);

endmodule

bind dvr_lane dvr_lane_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chk (.*);
