// Assertions bound to the register file top.
module dvr_top_chk #(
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
    s_kill_valid,
    s_kill_ready,
    s_rd_valid,
    s_rd_ready,
    m_perf_rd_conflict,
    s_rd_tag,
    s_rd_opnd,
    s_rd_group,
    m_rd_valid,
    m_rd_data,
    m_rd_err,
    m_rd_err_code,
    s_wr_valid,
    s_wr_ready,
    s_ld_valid,
    s_ld_ready,
    s_ld_tag,
    m_ld_tag_ready,
    m_ld_accept,
    s_xl_valid,
    s_xl_ready,
    s_xl_tag,
    s_xl_opnd,
    s_xl_index,
    s_xl_last,
    m_xl_valid,
    m_err_valid,
    m_err_code,
    rd_drop,
    tb_valid,
    wr_accept,
    tb_leave,
    rb_busy,
    drain_busy,
    kill_valid
);
  `include "dvr_defs.vh"

  localparam integer CODE_W = 3;
  localparam integer ISS_SRCS = 3;

  input logic clk;
  input logic rst_n;
  input logic s_iss_valid;
  input logic s_iss_ready;
  input logic [TAG_W-1:0] s_iss_tag;
  input logic s_iss_spec;
  input logic [CODE_W-1:0] s_iss_vsew;
  input logic [CODE_W-1:0] s_iss_vlmul;
  input logic s_iss_vill;
  input logic [VL_W-1:0] s_iss_vl;
  input logic [VL_W-1:0] s_iss_vstart;
  input logic s_iss_vm;
  input logic [ISS_SRCS-1:0] s_iss_src_en;
  input logic [ISS_SRCS*REG_W-1:0] s_iss_src_reg;
  input logic [ISS_SRCS*CODE_W-1:0] s_iss_src_eew;
  input logic [ISS_SRCS-1:0] s_iss_src_xlane;
  input logic [ISS_SRCS-1:0] s_iss_src_elem0;
  input logic s_iss_vd_en;
  input logic [REG_W-1:0] s_iss_vd_reg;
  input logic [CODE_W-1:0] s_iss_vd_eew;
  input logic s_iss_vd_elem0;
  input logic [CODE_W-1:0] s_iss_nf;
  input logic s_kill_valid;
  input logic s_kill_ready;
  input logic [NR-1:0] s_rd_valid;
  input logic [NR-1:0] s_rd_ready;
  input logic [NR-1:0] m_perf_rd_conflict;
  input logic [NR*TAG_W-1:0] s_rd_tag;
  input logic [NR*OPND_W-1:0] s_rd_opnd;
  input logic [NR*GRP_W-1:0] s_rd_group;
  input logic [NR-1:0] m_rd_valid;
  input logic [NR*DLEN-1:0] m_rd_data;
  input logic [NR-1:0] m_rd_err;
  input logic [NR*ERR_W-1:0] m_rd_err_code;
  input logic [NW-1:0] s_wr_valid;
  input logic [NW-1:0] s_wr_ready;
  input logic s_ld_valid;
  input logic s_ld_ready;
  input logic [TAG_W-1:0] s_ld_tag;
  input logic [NSLOT-1:0] m_ld_tag_ready;
  input logic m_ld_accept;
  input logic s_xl_valid;
  input logic s_xl_ready;
  input logic [TAG_W-1:0] s_xl_tag;
  input logic [OPND_W-1:0] s_xl_opnd;
  input logic [VL_W-1:0] s_xl_index;
  input logic s_xl_last;
  input logic m_xl_valid;
  input logic [NSRC-1:0] m_err_valid;
  input logic [NSRC*ERR_W-1:0] m_err_code;
  input logic [NR-1:0] rd_drop;
  input logic [TB_DEPTH-1:0] tb_valid;
  input logic [NW-1:0] wr_accept;
  input logic [TB_DEPTH-1:0] tb_leave;
  input logic rb_busy;
  input logic drain_busy;
  input logic kill_valid;

  logic kill_taken;
  logic [NR-1:0] rd_taken;
  logic [NR-1:0] rd_taken_d1;
  logic [NR-1:0] rd_taken_d2;
  logic [NR-1:0] rd_taken_d3;
  logic [XL_LATENCY-1:0] xl_taken_pipe;

  assign kill_taken = s_kill_valid && s_kill_ready;
  assign rd_taken   = s_rd_valid & s_rd_ready;

  // ENVIRONMENT: REQUESTS HELD UNTIL READY
  // These check the testbench, not the design. A kill frees the requesters of the
  // killed tags to withdraw, so the cycle of a kill handshake is exempt.
  env_iss_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      s_iss_valid && !s_iss_ready && !kill_taken |=> s_iss_valid && $stable(
      {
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
        s_iss_nf
      }
  ));

  for (genvar p = 0; p < NR; p++) begin : g_rd_port
    env_rd_held :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        s_rd_valid[p] && !s_rd_ready[p] && !kill_taken |=> s_rd_valid[p] && $stable(
        {s_rd_tag[p*TAG_W+:TAG_W], s_rd_opnd[p*OPND_W+:OPND_W], s_rd_group[p*GRP_W+:GRP_W]}
    ));

    // READ RESPONSES
    a_rd_ready_valid :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) s_rd_ready[p] |-> s_rd_valid[p]);
    a_rd_refused_at_once :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) rd_drop[p] |-> s_rd_ready[p]);
    a_conflict_not_granted :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        m_perf_rd_conflict[p] |-> $past(s_rd_valid[p] && !s_rd_ready[p]));
    a_rd_refused_response :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        m_rd_valid[p] && m_rd_err[p] |->
        (m_rd_err_code[p*ERR_W+:ERR_W] != ERR_NONE) && (m_rd_data[p*DLEN+:DLEN] == '0));
  end

  env_xl_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      s_xl_valid && !s_xl_ready && !kill_taken |=> s_xl_valid && $stable(
      {s_xl_tag, s_xl_opnd, s_xl_index, s_xl_last}
  ));

  // SEGMENT OPERANDS
  // A segment issue that declares both the destination and vs3, or a
  // cross-lane vs3, is refused with some code.
  a_segment_refused :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      s_iss_valid && s_iss_ready && s_iss_nf != '0 && s_iss_src_en[OPND_VS3] &&
      (s_iss_vd_en || s_iss_src_xlane[OPND_VS3]) |=> m_err_valid[SRC_ISSUE]);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !s_iss_ready && !s_kill_ready && (s_rd_ready == '0) && (s_wr_ready == '0)
      && !s_ld_ready && !s_xl_ready && (m_rd_valid == '0) && !m_xl_valid && (m_ld_tag_ready == '0));

  // RESPONSE LATENCY
  // Expected responses are tracked in a pipeline that reset clears, since reads
  // granted before a reset are not returned.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_taken_d1   <= '0;
      rd_taken_d2   <= '0;
      rd_taken_d3   <= '0;
      xl_taken_pipe <= '0;
    end else begin
      rd_taken_d1   <= rd_taken;
      rd_taken_d2   <= rd_taken_d1;
      rd_taken_d3   <= rd_taken_d2;
      xl_taken_pipe <= {xl_taken_pipe[XL_LATENCY-2:0], s_xl_valid && s_xl_ready};
    end
  end

  a_rd_latency :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) m_rd_valid == rd_taken_d3);
  a_xl_latency :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) m_xl_valid == xl_taken_pipe[XL_LATENCY-1]);

  // LOAD READY AND ACCEPTANCE
  a_ld_ready_valid :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) s_ld_ready |-> s_ld_valid);
  a_ld_tag_ready_taken :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      s_ld_valid && m_ld_tag_ready[s_ld_tag] |-> s_ld_ready);
  a_ld_accept_after_leave :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) m_ld_accept |-> $past(tb_leave != '0));

  // ERROR REPORTS
  for (genvar s = 0; s < NSRC; s++) begin : g_err
    a_err_code :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        m_err_valid[s] |-> m_err_code[s*ERR_W+:ERR_W] != ERR_NONE);
  end

  // ROLLBACK HOLDS
  // From the cycle after an accepted kill to rollback done nothing is
  // written, and neither a kill nor an issue is taken until the drain ends.
  a_kill_holds_writes :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      kill_valid |-> (wr_accept == '0) && (tb_leave == '0) && !s_kill_ready && !s_iss_ready);

  a_rollback_holds_writes :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      rb_busy |-> (wr_accept == '0) && (tb_leave == '0));

  a_rollback_holds_issue :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      rb_busy |-> !s_iss_ready && !s_kill_ready);

  a_drain_holds_kill :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) drain_busy |-> !s_kill_ready);

  // LANES AGREE
  // Every lane sees the same control inputs, so every decision must match lane 0
  for (genvar l = 1; l < LANES; l++) begin : g_agree
    a_rd_grant :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.rd_grant == g_lane[0].u_lane.rd_grant);
    a_resp_valid :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.resp_valid == g_lane[0].u_lane.resp_valid);
    a_wr_accept :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.wr_accept == g_lane[0].u_lane.wr_accept);
    a_tb_free :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.tb_free == g_lane[0].u_lane.tb_free);
    a_tb_valid :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.tb_valid == g_lane[0].u_lane.tb_valid);
    a_tb_alloc :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.tb_alloc == g_lane[0].u_lane.tb_alloc);
    a_tb_leave :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.tb_leave == g_lane[0].u_lane.tb_leave);
    for (genvar e = 0; e < TB_DEPTH; e++) begin : g_entry
      a_tb_entry :
      assert property (@(posedge clk) disable iff ($sampled(!rst_n))
          tb_valid[e] |->
          (g_lane[l].u_lane.tb_tag[e*TAG_W+:TAG_W] == g_lane[0].u_lane.tb_tag[e*TAG_W+:TAG_W])
          && (g_lane[l].u_lane.tb_group[e*GRP_W+:GRP_W]
              == g_lane[0].u_lane.tb_group[e*GRP_W+:GRP_W])
          && (g_lane[l].u_lane.tb_last[e] == g_lane[0].u_lane.tb_last[e]));
    end
    a_tag_busy :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.tag_busy == g_lane[0].u_lane.tag_busy);
    a_rb_busy :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.rb_busy == g_lane[0].u_lane.rb_busy);
    a_rb_done :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.rb_done == g_lane[0].u_lane.rb_done);
    a_drain_busy :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.drain_busy == g_lane[0].u_lane.drain_busy);
    a_tag_held :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.tag_held == g_lane[0].u_lane.tag_held);
    a_reserve_room :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        g_lane[l].u_lane.reserve_room == g_lane[0].u_lane.reserve_room);
  end

endmodule

bind dvr_top dvr_top_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chk (.*);
