// One 64-bit lane slice of the register file: read arbiter, write buffer, undo log and banks.
module dvr_lane #(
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
    resp_valid,
    resp_data,
    resp_err,
    resp_err_code,
    xl_req,
    xl_bank,
    xl_row,
    xl_grant,
    xl_rd_data,
    wr_req,
    wr_tag,
    wr_bank,
    wr_row,
    wr_age,
    wr_be,
    wr_data,
    wr_accept,
    wq_count,
    ld_push,
    ld_tag,
    ld_group,
    ld_last,
    ld_bank,
    ld_row,
    ld_be,
    ld_data,
    tb_free,
    tb_valid,
    tb_alloc,
    tb_tag,
    tb_group,
    tb_last,
    head_tag,
    tb_clear,
    tb_leave,
    tag_busy,
    wr_save,
    wr_group,
    ld_save,
    cmt_valid,
    cmt_tag,
    kill_valid,
    kill_tag,
    kill_fault,
    kill_set,
    kill_group,
    kill_be,
    kill_mask,
    reserve_ask,
    reserve_take,
    reserve_tag,
    reserve_need,
    reserve_room,
    rb_busy,
    rb_done,
    drain_busy,
    tag_held,
    perf_drain
);
  // Only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_BITS = 8 * LANE_BYTES;
  localparam integer FREE_W = $clog2(TB_DEPTH + 1);
  localparam integer QCNT_W = $clog2(WQ_DEPTH + 1);

  input wire clk;
  input wire rst_n;

  // READ PORTS
  input wire [NR-1:0] rd_req;
  input wire [NR-1:0] rd_drop;
  input wire [NR*ERR_W-1:0] rd_err_code;
  input wire [NR*BANK_W-1:0] rd_bank;
  input wire [NR*ROW_W-1:0] rd_row;
  input wire [NR*TAG_W-1:0] rd_age;
  input wire [NR*NR-1:0] rd_share;
  input wire [NR*NR-1:0] rd_rival;
  input wire [NR*NR-1:0] rd_first;
  input wire [NR*BANKS-1:0] rd_bank_req;
  output wire [NR-1:0] rd_grant;
  output wire [NR-1:0] resp_valid;
  output wire [NR*LANE_BITS-1:0] resp_data;
  output wire [NR-1:0] resp_err;
  output wire [NR*ERR_W-1:0] resp_err_code;

  // CROSS-LANE REQUESTERS
  input wire [XL_REQS-1:0] xl_req;
  input wire [XL_REQS*BANK_W-1:0] xl_bank;
  input wire [XL_REQS*ROW_W-1:0] xl_row;
  output wire [XL_REQS-1:0] xl_grant;
  output wire [XL_REQS*LANE_BITS-1:0] xl_rd_data;

  // WRITE PORTS
  input wire [NW-1:0] wr_req;
  input wire [NW*TAG_W-1:0] wr_tag;
  input wire [NW*BANK_W-1:0] wr_bank;
  input wire [NW*ROW_W-1:0] wr_row;
  input wire [NW*TAG_W-1:0] wr_age;
  input wire [NW*LANE_BYTES-1:0] wr_be;
  input wire [NW*LANE_BITS-1:0] wr_data;
  output wire [NW-1:0] wr_accept;
  output wire [BANKS*QCNT_W-1:0] wq_count;

  // LOAD PORT AND TRANSFER BUFFER
  input wire ld_push;
  input wire [TAG_W-1:0] ld_tag;
  input wire [GRP_W-1:0] ld_group;
  input wire ld_last;
  input wire [BANK_W-1:0] ld_bank;
  input wire [ROW_W-1:0] ld_row;
  input wire [LANE_BYTES-1:0] ld_be;
  input wire [LANE_BITS-1:0] ld_data;
  output wire [FREE_W-1:0] tb_free;
  output wire [TB_DEPTH-1:0] tb_valid;
  output wire [TB_DEPTH-1:0] tb_alloc;
  output wire [TB_DEPTH*TAG_W-1:0] tb_tag;
  output wire [TB_DEPTH*GRP_W-1:0] tb_group;
  output wire [TB_DEPTH-1:0] tb_last;
  input wire [TAG_W-1:0] head_tag;
  input wire [TB_DEPTH-1:0] tb_clear;
  output wire [TB_DEPTH-1:0] tb_leave;
  output wire [NSLOT-1:0] tag_busy;

  // SPECULATION
  input wire [NW-1:0] wr_save;
  input wire [NW*GRP_W-1:0] wr_group;
  input wire ld_save;
  input wire cmt_valid;
  input wire [TAG_W-1:0] cmt_tag;
  input wire kill_valid;
  input wire [TAG_W-1:0] kill_tag;
  input wire kill_fault;
  input wire [NSLOT-1:0] kill_set;
  input wire [GRP_W-1:0] kill_group;
  input wire [LANE_BYTES-1:0] kill_be;
  input wire [GRP_W-1:0] kill_mask;  // J to the group of its field
  input wire reserve_ask;
  input wire reserve_take;
  input wire [TAG_W-1:0] reserve_tag;
  input wire [NSUB*UNDO_CNT_W-1:0] reserve_need;
  output wire [NSUB*UNDO_CNT_W-1:0] reserve_room;
  output wire rb_busy;
  output wire rb_done;
  output wire drain_busy;
  output wire [NSLOT-1:0] tag_held;
  output wire perf_drain;

  // BANK BUSES
  wire [BANKS-1:0] bank_rd_en;
  wire [BANKS*ROW_W-1:0] bank_rd_row;
  wire [BANKS*LANE_BITS-1:0] bank_rd_data;
  wire [BANKS-1:0] bank_wr_en;
  wire [BANKS*ROW_W-1:0] bank_wr_row;
  wire [BANKS*LANE_BITS-1:0] bank_wr_data;
  wire [BANKS*LANE_BYTES-1:0] bank_wr_be;
  wire [BANKS*ROW_W-1:0] byp_row;
  wire [BANKS*LANE_BITS-1:0] byp_data;
  wire [BANKS*LANE_BYTES-1:0] byp_be;

  // SAVES AND RESTORES
  // The undo log picks one save per sub-log from flops, and the read
  // arbiter's save_win is the grant, so no read request reaches the log's
  // logic ahead of its read stage.
  wire [BANKS-1:0] save_req;
  wire [BANKS*TAG_W-1:0] save_tag;
  wire [BANKS*ROW_W-1:0] save_row;
  wire [BANKS*GRP_W-1:0] save_group;
  wire [BANKS*TAG_W-1:0] save_age;
  wire [BANKS-1:0] save_pick;
  wire [BANKS-1:0] save_win;
  wire [BANKS-1:0] restore_valid;
  wire [BANKS*ROW_W-1:0] restore_row;
  wire [BANKS*LANE_BITS-1:0] restore_data;
  wire [BANKS*LANE_BYTES-1:0] restore_be;
  wire [BANKS-1:0] restore_ready;

  // The scoreboard forms issue readiness and ERR_UNDO from reserve_room
  /* verilator lint_off UNUSEDSIGNAL */
  wire undo_reserve_fit;
  wire undo_reserve_over;
  wire undo_perf_stall;
  /* verilator lint_on UNUSEDSIGNAL */

  // KILL AND COMMIT REGISTERS
  // The commands cross the block from the scoreboard's flops and are
  // registered again here before they fan out to the queues, the buffer and
  // the log. The lane thus acts on a kill two cycles after its handshake.
  // A write or save of a killed tag that reaches a bank or the log in
  // between is undone by the log like any other.
  reg cmt_valid_reg;
  reg [TAG_W-1:0] cmt_tag_reg;
  reg kill_valid_reg;
  reg [TAG_W-1:0] kill_tag_reg;
  reg kill_fault_reg;
  reg [NSLOT-1:0] kill_set_reg;
  reg [GRP_W-1:0] kill_group_reg;
  reg [LANE_BYTES-1:0] kill_be_reg;
  reg [GRP_W-1:0] kill_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmt_valid_reg  <= 1'b0;
      kill_valid_reg <= 1'b0;
      kill_fault_reg <= 1'b0;
      kill_set_reg   <= {NSLOT{1'b0}};
    end else begin
      cmt_valid_reg  <= cmt_valid;
      kill_valid_reg <= kill_valid;
      kill_fault_reg <= kill_fault;
      kill_set_reg   <= kill_set;
    end
    cmt_tag_reg <= cmt_tag;
    kill_tag_reg <= kill_tag;
    kill_group_reg <= kill_group;
    kill_be_reg <= kill_be;
    kill_mask_reg <= kill_mask;
  end

  // READ ARBITER
  dvr_rdarb #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_rdarb (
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
      .save_req(save_pick),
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

  // WRITE BUFFER
  dvr_wrbuf #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_wrbuf (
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
      .wq_count(wq_count),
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
      .cmt_valid(cmt_valid_reg),
      .cmt_tag(cmt_tag_reg),
      .kill_arriving(kill_valid),
      .kill_valid(kill_valid_reg),
      .kill_tag(kill_tag_reg),
      .kill_fault(kill_fault_reg),
      .kill_set(kill_set_reg),
      .kill_group(kill_group_reg),
      .kill_be(kill_be_reg),
      .kill_mask(kill_mask_reg),
      .save_req(save_req),
      .save_tag(save_tag),
      .save_row(save_row),
      .save_group(save_group),
      .save_age(save_age),
      .save_grant(save_win),
      .restore_valid(restore_valid),
      .restore_row(restore_row),
      .restore_data(restore_data),
      .restore_be(restore_be),
      .restore_ready(restore_ready)
  );

  // UNDO LOG
  dvr_undo #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_undo (
      .clk(clk),
      .rst_n(rst_n),
      .reserve_ask(reserve_ask),
      .reserve_take(reserve_take),
      .reserve_tag(reserve_tag),
      .reserve_need(reserve_need),
      .reserve_room(reserve_room),
      .reserve_fit(undo_reserve_fit),
      .reserve_over(undo_reserve_over),
      .cmt_valid(cmt_valid_reg),
      .cmt_tag(cmt_tag_reg),
      .kill_valid(kill_valid_reg),
      .kill_tag(kill_tag_reg),
      .kill_fault(kill_fault_reg),
      .kill_set(kill_set_reg),
      .kill_group(kill_group_reg),
      .kill_be(kill_be_reg),
      .kill_mask(kill_mask_reg),
      .rb_busy(rb_busy),
      .rb_done(rb_done),
      .drain_busy(drain_busy),
      .save_req(save_req),
      .save_tag(save_tag),
      .save_row(save_row),
      .save_group(save_group),
      .save_pick(save_pick),
      .save_win(save_win),
      .save_data(bank_rd_data),
      .restore_valid(restore_valid),
      .restore_row(restore_row),
      .restore_data(restore_data),
      .restore_be(restore_be),
      .restore_ready(restore_ready),
      .tag_held(tag_held),
      .perf_stall(undo_perf_stall),
      .perf_drain(perf_drain)
  );

  // BANKS
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      dvr_bank #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_bank (
          .clk(clk),
          .rd_en(bank_rd_en[b]),
          .rd_row(bank_rd_row[b*ROW_W+:ROW_W]),
          .rd_data(bank_rd_data[b*LANE_BITS+:LANE_BITS]),
          .wr_en(bank_wr_en[b]),
          .wr_row(bank_wr_row[b*ROW_W+:ROW_W]),
          .wr_data(bank_wr_data[b*LANE_BITS+:LANE_BITS]),
          .wr_be(bank_wr_be[b*LANE_BYTES+:LANE_BYTES])
      );
    end
  endgenerate

endmodule
