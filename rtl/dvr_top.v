// Vector register file top: scoreboard, lane slices and port assembly.
module dvr_top #(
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
    s_iss_valid,
    s_iss_ready,
    s_iss_tag,
    s_iss_spec,
    s_iss_vsew,
    s_iss_vlmul,
    s_iss_vill,
    s_iss_vl,
    s_iss_vstart,
    s_iss_vm,
    s_iss_src_en,
    s_iss_src_reg,
    s_iss_src_eew,
    s_iss_src_xlane,
    s_iss_src_elem0,
    s_iss_vd_en,
    s_iss_vd_reg,
    s_iss_vd_eew,
    s_iss_vd_elem0,
    s_iss_nf,
    s_iss_ld,
    s_cmt_valid,
    s_cmt_tag,
    s_kill_valid,
    s_kill_ready,
    s_kill_tag,
    s_kill_fault,
    s_kill_index,
    m_rb_valid,
    m_rb_tag,
    m_rb_fault,
    m_rb_vstart,
    s_rd_valid,
    s_rd_ready,
    s_rd_tag,
    s_rd_opnd,
    s_rd_group,
    m_rd_valid,
    m_rd_data,
    m_rd_err,
    m_rd_err_code,
    s_wr_valid,
    s_wr_ready,
    s_wr_tag,
    s_wr_group,
    s_wr_data,
    s_wr_elem_en,
    s_wr_last,
    s_ld_valid,
    s_ld_ready,
    s_ld_tag,
    s_ld_group,
    s_ld_data,
    s_ld_elem_en,
    s_ld_last,
    m_ld_tag_ready,
    m_wr_oldest_valid,
    m_wr_oldest_tag,
    m_wr_accept,
    m_wr_accept_tag,
    m_wr_accept_group,
    m_ld_accept,
    s_xl_valid,
    s_xl_ready,
    s_xl_tag,
    s_xl_opnd,
    s_xl_index,
    s_xl_last,
    m_xl_valid,
    m_xl_data,
    m_xl_err,
    m_xl_err_code,
    m_err_valid,
    m_err_code,
    m_err_tag,
    m_perf_rd_grant,
    m_perf_rd_conflict,
    m_perf_rd_hazard,
    m_perf_iss_undo_stall,
    m_perf_rollback,
    m_perf_drain
);
  // Only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_BITS = 8 * LANE_BYTES;
  localparam integer FREE_W = $clog2(TB_DEPTH + 1);
  localparam integer QCNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer ISS_SRCS = 3;  // vs1, vs2 and vs3 fields of the issue port
  localparam integer CODE_W = 3;  // vsew, vlmul and EEW codes
  localparam integer EMUL_W = 2;  // log2 of the registers in a group
  localparam integer FRAC_W = 2;  // log2 of 1 / EMUL for a fraction

  input wire clk;
  input wire rst_n;

  // ISSUE
  input wire s_iss_valid;
  output wire s_iss_ready;
  input wire [TAG_W-1:0] s_iss_tag;
  input wire s_iss_spec;
  input wire [CODE_W-1:0] s_iss_vsew;
  input wire [CODE_W-1:0] s_iss_vlmul;
  input wire s_iss_vill;
  input wire [VL_W-1:0] s_iss_vl;
  input wire [VL_W-1:0] s_iss_vstart;
  input wire s_iss_vm;
  input wire [ISS_SRCS-1:0] s_iss_src_en;
  input wire [ISS_SRCS*REG_W-1:0] s_iss_src_reg;
  input wire [ISS_SRCS*CODE_W-1:0] s_iss_src_eew;
  input wire [ISS_SRCS-1:0] s_iss_src_xlane;
  input wire [ISS_SRCS-1:0] s_iss_src_elem0;
  input wire s_iss_vd_en;
  input wire [REG_W-1:0] s_iss_vd_reg;
  input wire [CODE_W-1:0] s_iss_vd_eew;
  input wire s_iss_vd_elem0;
  input wire [NF_W-1:0] s_iss_nf;
  input wire s_iss_ld;

  // COMMIT, KILL AND ROLLBACK
  input wire s_cmt_valid;
  input wire [TAG_W-1:0] s_cmt_tag;
  input wire s_kill_valid;
  output wire s_kill_ready;
  input wire [TAG_W-1:0] s_kill_tag;
  input wire s_kill_fault;
  input wire [VL_W-1:0] s_kill_index;
  output wire m_rb_valid;
  output wire [TAG_W-1:0] m_rb_tag;
  output wire m_rb_fault;
  output wire [VL_W-1:0] m_rb_vstart;

  // READ PORTS
  input wire [NR-1:0] s_rd_valid;
  output wire [NR-1:0] s_rd_ready;
  input wire [NR*TAG_W-1:0] s_rd_tag;
  input wire [NR*OPND_W-1:0] s_rd_opnd;
  input wire [NR*GRP_W-1:0] s_rd_group;
  output wire [NR-1:0] m_rd_valid;
  output wire [NR*DLEN-1:0] m_rd_data;
  output wire [NR-1:0] m_rd_err;
  output wire [NR*ERR_W-1:0] m_rd_err_code;

  // WRITE PORTS
  input wire [NW-1:0] s_wr_valid;
  output wire [NW-1:0] s_wr_ready;
  input wire [NW*TAG_W-1:0] s_wr_tag;
  input wire [NW*GRP_W-1:0] s_wr_group;
  input wire [NW*DLEN-1:0] s_wr_data;
  input wire [NW*DBYTES-1:0] s_wr_elem_en;
  input wire [NW-1:0] s_wr_last;

  // LOAD PORT
  input wire s_ld_valid;
  output wire s_ld_ready;
  input wire [TAG_W-1:0] s_ld_tag;
  input wire [GRP_W-1:0] s_ld_group;
  input wire [DLEN-1:0] s_ld_data;
  input wire [DBYTES-1:0] s_ld_elem_en;
  input wire s_ld_last;
  output wire [NSLOT-1:0] m_ld_tag_ready;

  // WRITE STATUS
  output wire m_wr_oldest_valid;
  output wire [TAG_W-1:0] m_wr_oldest_tag;
  output wire [NW-1:0] m_wr_accept;
  output wire [NW*TAG_W-1:0] m_wr_accept_tag;
  output wire [NW*GRP_W-1:0] m_wr_accept_group;
  output wire m_ld_accept;

  // CROSS-LANE PORT
  input wire s_xl_valid;
  output wire s_xl_ready;
  input wire [TAG_W-1:0] s_xl_tag;
  input wire [OPND_W-1:0] s_xl_opnd;
  input wire [VL_W-1:0] s_xl_index;
  input wire s_xl_last;
  output wire m_xl_valid;
  output wire [DLEN-1:0] m_xl_data;
  output wire m_xl_err;
  output wire [ERR_W-1:0] m_xl_err_code;

  // STATUS
  output wire [NSRC-1:0] m_err_valid;
  output wire [NSRC*ERR_W-1:0] m_err_code;
  output wire [NSRC*TAG_W-1:0] m_err_tag;
  output wire [NR-1:0] m_perf_rd_grant;
  output wire [NR-1:0] m_perf_rd_conflict;
  output wire [NR-1:0] m_perf_rd_hazard;
  output wire m_perf_iss_undo_stall;
  output wire m_perf_rollback;
  output wire m_perf_drain;

  // PARAMETER CHECKS
  generate
    if (((VLEN & (VLEN - 1)) != 0) || (VLEN < 128) || (VLEN > 8192)) begin : g_error_vlen
      dvr_error_vlen_not_power_of_two_128_to_8192 u_error ();
    end
    if (VLEN < 64 * LANES) begin : g_error_vlen_lanes
      dvr_error_vlen_below_64_x_lanes u_error ();
    end
    if (((LANES & (LANES - 1)) != 0) || (LANES < 1) || (LANES > 16)) begin : g_error_lanes
      dvr_error_lanes_not_power_of_two_1_to_16 u_error ();
    end
    if (((BANKS & (BANKS - 1)) != 0) || (BANKS < 2) || (BANKS > 16)) begin : g_error_banks
      dvr_error_banks_not_power_of_two_2_to_16 u_error ();
    end
    // WPR is zero when VLEN is below DLEN, so the rule is checked as BANKS x DLEN <= 32 x VLEN
    if (BANKS * 64 * LANES > 32 * VLEN) begin : g_error_banks_wpr
      dvr_error_banks_above_32_x_wpr u_error ();
    end
    if ((ELEN != 32) && (ELEN != 64)) begin : g_error_elen
      dvr_error_elen_not_32_or_64 u_error ();
    end
    if ((NR < 3) || (NR > 8)) begin : g_error_nr
      dvr_error_nr_not_3_to_8 u_error ();
    end
    if ((NW < 1) || (NW > 4)) begin : g_error_nw
      dvr_error_nw_not_1_to_4 u_error ();
    end
    if (((UNDO_DEPTH & (UNDO_DEPTH - 1)) != 0) || (UNDO_DEPTH < 8) || (UNDO_DEPTH > 256))
    begin : g_error_undo_depth
      dvr_error_undo_depth_not_power_of_two_8_to_256 u_error ();
    end
    if ((NREGS != 32) && (NREGS != 4)) begin : g_error_nregs
      dvr_error_nregs_not_32_or_4 u_error ();
    end
  endgenerate

  // SCOREBOARD TO LANES
  wire [NR-1:0] rd_req;
  wire [NR-1:0] rd_drop;
  wire [NR-1:0] rd_late;
  wire [NR*ERR_W-1:0] rd_err_code;
  wire [NR-1:0] rd_hazard;
  wire [NR*BANK_W-1:0] rd_bank;
  wire [NR*ROW_W-1:0] rd_row;
  wire [NR*TAG_W-1:0] rd_age;
  wire [NR*NR-1:0] rd_share;
  wire [NR*NR-1:0] rd_rival;
  wire [NR*NR-1:0] rd_first;
  wire [NR*BANKS-1:0] rd_bank_req;
  wire [NW-1:0] wr_req;
  wire [NW*TAG_W-1:0] wr_tag;
  wire [NW*GRP_W-1:0] wr_group;
  wire [NW*BANK_W-1:0] wr_bank;
  wire [NW*ROW_W-1:0] wr_row;
  wire [NW*TAG_W-1:0] wr_age;
  wire [NW*DBYTES-1:0] wr_be;
  wire [NW*DLEN-1:0] wr_data;
  wire ld_push;
  wire ld_drop;
  wire [BANK_W-1:0] ld_bank;
  wire [ROW_W-1:0] ld_row;
  wire [DBYTES-1:0] ld_be;
  wire [NSLOT-1:0] ld_tag_ready;
  wire [TB_DEPTH-1:0] tb_clear;
  wire [TAG_W-1:0] head_tag;
  wire [NW-1:0] wr_save;
  wire ld_save;
  wire cmt_valid;
  wire [TAG_W-1:0] cmt_tag;
  wire kill_valid;
  wire [TAG_W-1:0] kill_tag;
  wire kill_fault;
  wire [NSLOT-1:0] kill_set;
  wire [GRP_W-1:0] kill_group;
  wire [DBYTES-1:0] kill_be;
  wire [GRP_W-1:0] kill_mask;
  wire reserve_ask;
  wire reserve_take;
  wire [TAG_W-1:0] reserve_tag;
  wire [NSUB*UNDO_CNT_W-1:0] reserve_need;

  // CROSS-LANE HOOKS
  wire lk_inflight;
  wire lk_xlane;
  wire lk_in_range;
  wire lk_released;
  wire lk_drop;
  wire lk_written;
  wire [REG_W-1:0] lk_base;
  wire [2:0] lk_eew;
  wire [EMUL_W-1:0] lk_emul;
  wire [FRAC_W-1:0] lk_frac;
  wire [TAG_W-1:0] raw_tag;
  wire [XL_REQS*WORD_W-1:0] raw_word;
  wire [XL_REQS-1:0] raw_ok;
  wire rel_valid;
  wire [TAG_W-1:0] rel_tag;
  wire [OPND_W-1:0] rel_opnd;
  wire [XL_REQS-1:0] xl_req;
  wire [XL_REQS*BANK_W-1:0] xl_bank;
  wire [XL_REQS*ROW_W-1:0] xl_row;
  wire [XL_REQS*DLEN-1:0] xl_rd_data;

  // LANE 0 TO SCOREBOARD
  wire [NR-1:0] rd_grant;
  wire [NR-1:0] resp_valid;
  wire [NR*DLEN-1:0] resp_data;
  wire [NR-1:0] resp_err;
  wire [NR*ERR_W-1:0] resp_err_code;
  wire [NW-1:0] wr_accept;
  wire [BANKS*QCNT_W-1:0] wq_count;
  wire [FREE_W-1:0] tb_free;
  wire [TB_DEPTH-1:0] tb_valid;
  wire [TB_DEPTH-1:0] tb_alloc;
  wire [TB_DEPTH*TAG_W-1:0] tb_tag;
  wire [TB_DEPTH*GRP_W-1:0] tb_group;
  wire [TB_DEPTH-1:0] tb_last;
  wire [TB_DEPTH-1:0] tb_leave;
  wire [NSLOT-1:0] tag_busy;
  wire [NSUB*UNDO_CNT_W-1:0] reserve_room;
  wire rb_busy;
  wire rb_done;
  wire drain_busy;
  wire [NSLOT-1:0] tag_held;
  wire perf_drain;

  // PER-LANE DECISIONS
  // Lanes 1 and up repeat lane 0's decisions, which only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES*NR-1:0] lane_rd_grant;
  wire [LANES*XL_REQS-1:0] lane_xl_grant;
  wire [LANES*NR-1:0] lane_resp_valid;
  wire [LANES*NR-1:0] lane_resp_err;
  wire [LANES*NR*ERR_W-1:0] lane_resp_err_code;
  wire [LANES*NW-1:0] lane_wr_accept;
  wire [LANES*BANKS*QCNT_W-1:0] lane_wq_count;
  wire [LANES*FREE_W-1:0] lane_tb_free;
  wire [LANES*TB_DEPTH-1:0] lane_tb_valid;
  wire [LANES*TB_DEPTH-1:0] lane_tb_alloc;
  wire [LANES*TB_DEPTH*TAG_W-1:0] lane_tb_tag;
  wire [LANES*TB_DEPTH*GRP_W-1:0] lane_tb_group;
  wire [LANES*TB_DEPTH-1:0] lane_tb_last;
  wire [LANES*TB_DEPTH-1:0] lane_tb_leave;
  wire [LANES*NSLOT-1:0] lane_tag_busy;
  wire [LANES*NSUB*UNDO_CNT_W-1:0] lane_reserve_room;
  wire [LANES-1:0] lane_rb_busy;
  wire [LANES-1:0] lane_rb_done;
  wire [LANES-1:0] lane_drain_busy;
  wire [LANES*NSLOT-1:0] lane_tag_held;
  wire [LANES-1:0] lane_perf_drain;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_grant = lane_rd_grant[NR-1:0];
  assign resp_valid = lane_resp_valid[NR-1:0];
  assign resp_err = lane_resp_err[NR-1:0];
  assign resp_err_code = lane_resp_err_code[NR*ERR_W-1:0];
  assign wr_accept = lane_wr_accept[NW-1:0];
  assign wq_count = lane_wq_count[BANKS*QCNT_W-1:0];
  assign tb_free = lane_tb_free[FREE_W-1:0];
  assign tb_valid = lane_tb_valid[TB_DEPTH-1:0];
  assign tb_alloc = lane_tb_alloc[TB_DEPTH-1:0];
  assign tb_tag = lane_tb_tag[TB_DEPTH*TAG_W-1:0];
  assign tb_group = lane_tb_group[TB_DEPTH*GRP_W-1:0];
  assign tb_last = lane_tb_last[TB_DEPTH-1:0];
  assign tb_leave = lane_tb_leave[TB_DEPTH-1:0];
  assign tag_busy = lane_tag_busy[NSLOT-1:0];
  assign reserve_room = lane_reserve_room[NSUB*UNDO_CNT_W-1:0];
  assign rb_busy = lane_rb_busy[0];
  assign rb_done = lane_rb_done[0];
  assign drain_busy = lane_drain_busy[0];
  assign tag_held = lane_tag_held[NSLOT-1:0];
  assign perf_drain = lane_perf_drain[0];

  // SCOREBOARD
  dvr_chain #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .s_iss_valid(s_iss_valid),
      .s_iss_ready(s_iss_ready),
      .s_iss_tag(s_iss_tag),
      .s_iss_spec(s_iss_spec),
      .s_iss_vsew(s_iss_vsew),
      .s_iss_vlmul(s_iss_vlmul),
      .s_iss_vill(s_iss_vill),
      .s_iss_vl(s_iss_vl),
      .s_iss_vstart(s_iss_vstart),
      .s_iss_vm(s_iss_vm),
      .s_iss_src_en(s_iss_src_en),
      .s_iss_src_reg(s_iss_src_reg),
      .s_iss_src_eew(s_iss_src_eew),
      .s_iss_src_xlane(s_iss_src_xlane),
      .s_iss_src_elem0(s_iss_src_elem0),
      .s_iss_vd_en(s_iss_vd_en),
      .s_iss_vd_reg(s_iss_vd_reg),
      .s_iss_vd_eew(s_iss_vd_eew),
      .s_iss_vd_elem0(s_iss_vd_elem0),
      .s_iss_nf(s_iss_nf),
      .s_iss_ld(s_iss_ld),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_tag(s_cmt_tag),
      .s_kill_valid(s_kill_valid),
      .s_kill_ready(s_kill_ready),
      .s_kill_tag(s_kill_tag),
      .s_kill_fault(s_kill_fault),
      .s_kill_index(s_kill_index),
      .m_rb_valid(m_rb_valid),
      .m_rb_tag(m_rb_tag),
      .m_rb_fault(m_rb_fault),
      .m_rb_vstart(m_rb_vstart),
      .rd_valid(s_rd_valid),
      .rd_tag(s_rd_tag),
      .rd_opnd(s_rd_opnd),
      .rd_group(s_rd_group),
      .rd_req(rd_req),
      .rd_drop(rd_drop),
      .rd_late(rd_late),
      .rd_err_code(rd_err_code),
      .rd_hazard(rd_hazard),
      .rd_bank(rd_bank),
      .rd_row(rd_row),
      .rd_age(rd_age),
      .rd_share(rd_share),
      .rd_rival(rd_rival),
      .rd_first(rd_first),
      .rd_bank_req(rd_bank_req),
      .rd_grant(rd_grant),
      .xl_tag(s_xl_tag),
      .xl_opnd(s_xl_opnd),
      .xl_index(s_xl_index),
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
      .s_wr_valid(s_wr_valid),
      .s_wr_ready(s_wr_ready),
      .s_wr_tag(s_wr_tag),
      .s_wr_group(s_wr_group),
      .s_wr_data(s_wr_data),
      .s_wr_elem_en(s_wr_elem_en),
      .s_wr_last(s_wr_last),
      .wr_req(wr_req),
      .wr_tag(wr_tag),
      .wr_group(wr_group),
      .wr_bank(wr_bank),
      .wr_row(wr_row),
      .wr_age(wr_age),
      .wr_be(wr_be),
      .wr_data(wr_data),
      .wr_accept(wr_accept),
      .wq_count(wq_count),
      .m_wr_oldest_valid(m_wr_oldest_valid),
      .m_wr_oldest_tag(m_wr_oldest_tag),
      .m_wr_accept(m_wr_accept),
      .m_wr_accept_tag(m_wr_accept_tag),
      .m_wr_accept_group(m_wr_accept_group),
      .ld_valid(s_ld_valid),
      .ld_tag(s_ld_tag),
      .ld_group(s_ld_group),
      .ld_elem_en(s_ld_elem_en),
      .ld_last(s_ld_last),
      .ld_push(ld_push),
      .ld_drop(ld_drop),
      .ld_bank(ld_bank),
      .ld_row(ld_row),
      .ld_be(ld_be),
      .ld_tag_ready(ld_tag_ready),
      .tb_free(tb_free),
      .tb_valid(tb_valid),
      .tb_alloc(tb_alloc),
      .tb_tag(tb_tag),
      .tb_group(tb_group),
      .tb_last(tb_last),
      .tb_clear(tb_clear),
      .tb_leave(tb_leave),
      .m_ld_accept(m_ld_accept),
      .tag_busy(tag_busy),
      .head_tag(head_tag),
      .wr_save(wr_save),
      .ld_save(ld_save),
      .cmt_valid(cmt_valid),
      .cmt_tag(cmt_tag),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_fault(kill_fault),
      .kill_set(kill_set),
      .kill_group(kill_group),
      .kill_be(kill_be),
      .kill_mask(kill_mask),
      .reserve_ask(reserve_ask),
      .reserve_take(reserve_take),
      .reserve_tag(reserve_tag),
      .reserve_need(reserve_need),
      .reserve_room(reserve_room),
      .rb_busy(rb_busy),
      .rb_done(rb_done),
      .drain_busy(drain_busy),
      .tag_held(tag_held),
      .err_valid(m_err_valid),
      .err_code(m_err_code),
      .err_tag(m_err_tag),
      .perf_iss_undo_stall(m_perf_iss_undo_stall)
  );

  // LANES
  genvar l;
  genvar p;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [NW*LANE_BYTES-1:0] lane_wr_be;
      wire [NW*LANE_BITS-1:0] lane_wr_data;
      wire [NR*LANE_BITS-1:0] lane_resp_data;
      wire [XL_REQS*LANE_BITS-1:0] lane_xl_rd_data;

      // Lane l owns bytes 8l to 8l + 7 of every group
      for (p = 0; p < NW; p = p + 1) begin : g_wr
        assign lane_wr_be[p*LANE_BYTES+:LANE_BYTES] = wr_be[p*DBYTES+l*LANE_BYTES+:LANE_BYTES];
        assign lane_wr_data[p*LANE_BITS+:LANE_BITS] = wr_data[p*DLEN+l*LANE_BITS+:LANE_BITS];
      end
      for (p = 0; p < NR; p = p + 1) begin : g_rd
        assign resp_data[p*DLEN+l*LANE_BITS+:LANE_BITS] = lane_resp_data[p*LANE_BITS+:LANE_BITS];
      end
      for (p = 0; p < XL_REQS; p = p + 1) begin : g_xl
        assign xl_rd_data[p*DLEN+l*LANE_BITS+:LANE_BITS] = lane_xl_rd_data[p*LANE_BITS+:LANE_BITS];
      end

      dvr_lane #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_lane (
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
          .rd_grant(lane_rd_grant[l*NR+:NR]),
          .resp_valid(lane_resp_valid[l*NR+:NR]),
          .resp_data(lane_resp_data),
          .resp_err(lane_resp_err[l*NR+:NR]),
          .resp_err_code(lane_resp_err_code[l*NR*ERR_W+:NR*ERR_W]),
          .xl_req(xl_req),
          .xl_bank(xl_bank),
          .xl_row(xl_row),
          .xl_grant(lane_xl_grant[l*XL_REQS+:XL_REQS]),
          .xl_rd_data(lane_xl_rd_data),
          .wr_req(wr_req),
          .wr_tag(wr_tag),
          .wr_bank(wr_bank),
          .wr_row(wr_row),
          .wr_age(wr_age),
          .wr_be(lane_wr_be),
          .wr_data(lane_wr_data),
          .wr_accept(lane_wr_accept[l*NW+:NW]),
          .wq_count(lane_wq_count[l*BANKS*QCNT_W+:BANKS*QCNT_W]),
          .ld_push(ld_push),
          .ld_tag(s_ld_tag),
          .ld_group(s_ld_group),
          .ld_last(s_ld_last),
          .ld_bank(ld_bank),
          .ld_row(ld_row),
          .ld_be(ld_be[l*LANE_BYTES+:LANE_BYTES]),
          .ld_data(s_ld_data[l*LANE_BITS+:LANE_BITS]),
          .tb_free(lane_tb_free[l*FREE_W+:FREE_W]),
          .tb_valid(lane_tb_valid[l*TB_DEPTH+:TB_DEPTH]),
          .tb_alloc(lane_tb_alloc[l*TB_DEPTH+:TB_DEPTH]),
          .tb_tag(lane_tb_tag[l*TB_DEPTH*TAG_W+:TB_DEPTH*TAG_W]),
          .tb_group(lane_tb_group[l*TB_DEPTH*GRP_W+:TB_DEPTH*GRP_W]),
          .tb_last(lane_tb_last[l*TB_DEPTH+:TB_DEPTH]),
          .head_tag(head_tag),
          .tb_clear(tb_clear),
          .tb_leave(lane_tb_leave[l*TB_DEPTH+:TB_DEPTH]),
          .tag_busy(lane_tag_busy[l*NSLOT+:NSLOT]),
          .wr_save(wr_save),
          .wr_group(wr_group),
          .ld_save(ld_save),
          .cmt_valid(cmt_valid),
          .cmt_tag(cmt_tag),
          .kill_valid(kill_valid),
          .kill_tag(kill_tag),
          .kill_fault(kill_fault),
          .kill_set(kill_set),
          .kill_group(kill_group),
          .kill_be(kill_be[l*LANE_BYTES+:LANE_BYTES]),
          .kill_mask(kill_mask),
          .reserve_ask(reserve_ask),
          .reserve_take(reserve_take),
          .reserve_tag(reserve_tag),
          .reserve_need(reserve_need),
          .reserve_room(lane_reserve_room[l*NSUB*UNDO_CNT_W+:NSUB*UNDO_CNT_W]),
          .rb_busy(lane_rb_busy[l]),
          .rb_done(lane_rb_done[l]),
          .drain_busy(lane_drain_busy[l]),
          .tag_held(lane_tag_held[l*NSLOT+:NSLOT]),
          .perf_drain(lane_perf_drain[l])
      );
    end
  endgenerate

  // PORT READIES
  assign s_rd_ready = rd_grant;
  assign s_ld_ready = ld_push | ld_drop;

  // LATE READ REFUSALS
  // A read with a wrong group is arbitrated as a read of its operand's next
  // group, so its refusal follows the grant down a pipeline of its own and
  // replaces the response the lanes return.
  //
  // A read refused in the cycle its tag is killed goes without a report. Each
  // port's tag is checked against the registered kill set a cycle after the
  // grant, and the result masks the late refusal and, at the response, the
  // lanes' refusal of a read dropped at once. The kill thus adds no load to
  // the grant and the read lookup, which end at the read ready.
  reg [RD_LATENCY*NR-1:0] late_valid_reg;
  reg [RD_LATENCY*NR*ERR_W-1:0] late_code_reg;
  reg [NR*TAG_W-1:0] late_tag_reg;
  reg [(RD_LATENCY-1)*NR-1:0] killed_reg;
  wire [NR-1:0] late_take = rd_grant & rd_late;
  reg [NR-1:0] late_killed;

  always @* begin : c_late_killed
    integer port;
    for (port = 0; port < NR; port = port + 1) begin
      late_killed[port] = kill_set[late_tag_reg[port*TAG_W+:TAG_W]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      late_valid_reg <= {RD_LATENCY * NR{1'b0}};
      killed_reg <= {(RD_LATENCY - 1) * NR{1'b0}};
    end else begin
      late_valid_reg <= {
        late_valid_reg[(RD_LATENCY-1)*NR-1:NR], late_valid_reg[NR-1:0] & ~late_killed, late_take
      };
      killed_reg <= {killed_reg[(RD_LATENCY-2)*NR-1:0], late_killed};
    end
    late_code_reg <= {late_code_reg[(RD_LATENCY-1)*NR*ERR_W-1:0], rd_err_code};
    late_tag_reg  <= s_rd_tag;
  end

  wire [NR-1:0] late_valid = late_valid_reg[(RD_LATENCY-1)*NR+:NR];
  wire [NR*ERR_W-1:0] late_code = late_code_reg[(RD_LATENCY-1)*NR*ERR_W+:NR*ERR_W];
  wire [NR-1:0] quiet = killed_reg[(RD_LATENCY-2)*NR+:NR];

  // RESPONSES
  genvar r;
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_resp
      assign m_rd_data[r*DLEN+:DLEN] = {DLEN{~late_valid[r]}} & resp_data[r*DLEN+:DLEN];
      assign m_rd_err_code[r*ERR_W+:ERR_W] = late_valid[r] ? late_code[r*ERR_W+:ERR_W] :
          {ERR_W{~quiet[r]}} & resp_err_code[r*ERR_W+:ERR_W];
    end
  endgenerate

  assign m_rd_valid = resp_valid;
  assign m_rd_err = (resp_err & ~quiet) | late_valid;
  assign m_ld_tag_ready = ld_tag_ready;

  // PERFORMANCE EVENTS
  // The read events are registered and show a cycle late, which keeps the
  // grant path out of the output budget.
  reg [NR-1:0] perf_rd_grant_reg;
  reg [NR-1:0] perf_rd_conflict_reg;
  reg [NR-1:0] perf_rd_hazard_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      perf_rd_grant_reg    <= {NR{1'b0}};
      perf_rd_conflict_reg <= {NR{1'b0}};
      perf_rd_hazard_reg   <= {NR{1'b0}};
    end else begin
      perf_rd_grant_reg    <= rd_req & rd_grant & ~rd_late;
      perf_rd_conflict_reg <= rd_req & ~rd_grant;
      perf_rd_hazard_reg   <= rd_hazard;
    end
  end

  assign m_perf_rd_grant = perf_rd_grant_reg;
  assign m_perf_rd_conflict = perf_rd_conflict_reg;
  assign m_perf_rd_hazard = perf_rd_hazard_reg;
  assign m_perf_rollback = rb_busy;
  assign m_perf_drain = perf_drain;

  // CROSS-LANE PORT
  dvr_xlane #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_xlane (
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

endmodule
