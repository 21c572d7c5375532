// Proof harness: the top with free inputs, the environment rules and the watched choices.
module dvr_formal_top #(
    parameter integer VLEN = 128,
    parameter integer LANES = 1,
    parameter integer BANKS = 2,
    parameter integer ELEN = 64,
    parameter integer NR = 3,
    parameter integer NW = 1,
    parameter integer UNDO_DEPTH = 8,
    parameter integer NREGS = 4
) (
    clk,
    rst_n,
    s_iss_valid,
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
    s_iss_ld,
    s_cmt_valid,
    s_cmt_tag,
    s_kill_valid,
    s_kill_tag,
    s_kill_fault,
    s_kill_index,
    s_rd_valid,
    s_rd_tag,
    s_rd_opnd,
    s_rd_group,
    s_wr_valid,
    s_wr_tag,
    s_wr_group,
    s_wr_data,
    s_wr_elem_en,
    s_wr_last,
    s_ld_valid,
    s_ld_tag,
    s_ld_group,
    s_ld_data,
    s_ld_elem_en,
    s_ld_last,
    s_xl_valid,
    s_xl_tag,
    s_xl_opnd,
    s_xl_index,
    s_xl_last,
    watch_word,
    watch_tag,
    watch_opnd,
    watch_ld_tag,
    watch_ld_group,
    watch_save_tag,
    watch_save_group,
    pick_write,
    pick_load
);
  `include "dvr_defs.vh"

  localparam integer CODE_W = 3;
  localparam integer ISS_SRCS = 3;
  localparam integer RD_REQ_W = TAG_W + OPND_W + GRP_W;
  localparam integer WATCH_W = WORD_W + 3 * TAG_W + OPND_W + 2 * GRP_W;

  input logic clk;
  input logic rst_n;
  input logic s_iss_valid;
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
  input logic s_iss_ld;
  input logic s_cmt_valid;
  input logic [TAG_W-1:0] s_cmt_tag;
  input logic s_kill_valid;
  input logic [TAG_W-1:0] s_kill_tag;
  input logic s_kill_fault;
  input logic [VL_W-1:0] s_kill_index;
  input logic [NR-1:0] s_rd_valid;
  input logic [NR*TAG_W-1:0] s_rd_tag;
  input logic [NR*OPND_W-1:0] s_rd_opnd;
  input logic [NR*GRP_W-1:0] s_rd_group;
  input logic [NW-1:0] s_wr_valid;
  input logic [NW*TAG_W-1:0] s_wr_tag;
  input logic [NW*GRP_W-1:0] s_wr_group;
  input logic [NW*DLEN-1:0] s_wr_data;
  input logic [NW*DBYTES-1:0] s_wr_elem_en;
  input logic [NW-1:0] s_wr_last;
  input logic s_ld_valid;
  input logic [TAG_W-1:0] s_ld_tag;
  input logic [GRP_W-1:0] s_ld_group;
  input logic [DLEN-1:0] s_ld_data;
  input logic [DBYTES-1:0] s_ld_elem_en;
  input logic s_ld_last;
  input logic s_xl_valid;
  input logic [TAG_W-1:0] s_xl_tag;
  input logic [OPND_W-1:0] s_xl_opnd;
  input logic [VL_W-1:0] s_xl_index;
  input logic s_xl_last;
  input logic pick_write;  // watch the queue write accepted now
  input logic pick_load;  // watch the load return pushed now

  // WATCHED CHOICES
  // Free inputs that the environment holds constant over the run
  input logic [WORD_W-1:0] watch_word;
  input logic [TAG_W-1:0] watch_tag;
  input logic [OPND_W-1:0] watch_opnd;
  input logic [TAG_W-1:0] watch_ld_tag;
  input logic [GRP_W-1:0] watch_ld_group;
  input logic [TAG_W-1:0] watch_save_tag;
  input logic [GRP_W-1:0] watch_save_group;

  // DESIGN
  logic s_iss_ready;
  logic s_kill_ready;
  logic [NR-1:0] s_rd_ready;
  logic [NW-1:0] s_wr_ready;
  logic s_ld_ready;
  logic s_xl_ready;

  dvr_top #(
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
      .s_iss_nf(3'd0),
      .s_iss_ld(s_iss_ld),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_tag(s_cmt_tag),
      .s_kill_valid(s_kill_valid),
      .s_kill_ready(s_kill_ready),
      .s_kill_tag(s_kill_tag),
      .s_kill_fault(s_kill_fault),
      .s_kill_index(s_kill_index),
      .m_rb_valid(),
      .m_rb_tag(),
      .m_rb_fault(),
      .m_rb_vstart(),
      .s_rd_valid(s_rd_valid),
      .s_rd_ready(s_rd_ready),
      .s_rd_tag(s_rd_tag),
      .s_rd_opnd(s_rd_opnd),
      .s_rd_group(s_rd_group),
      .m_rd_valid(),
      .m_rd_data(),
      .m_rd_err(),
      .m_rd_err_code(),
      .s_wr_valid(s_wr_valid),
      .s_wr_ready(s_wr_ready),
      .s_wr_tag(s_wr_tag),
      .s_wr_group(s_wr_group),
      .s_wr_data(s_wr_data),
      .s_wr_elem_en(s_wr_elem_en),
      .s_wr_last(s_wr_last),
      .s_ld_valid(s_ld_valid),
      .s_ld_ready(s_ld_ready),
      .s_ld_tag(s_ld_tag),
      .s_ld_group(s_ld_group),
      .s_ld_data(s_ld_data),
      .s_ld_elem_en(s_ld_elem_en),
      .s_ld_last(s_ld_last),
      .m_ld_tag_ready(),
      .s_xl_valid(s_xl_valid),
      .s_xl_ready(s_xl_ready),
      .s_xl_tag(s_xl_tag),
      .s_xl_opnd(s_xl_opnd),
      .s_xl_index(s_xl_index),
      .s_xl_last(s_xl_last),
      .m_xl_valid(),
      .m_xl_data(),
      .m_xl_err(),
      .m_xl_err_code(),
      .m_err_valid(),
      .m_err_code(),
      .m_err_tag(),
      .m_perf_rd_grant(),
      .m_perf_rd_conflict(),
      .m_perf_rd_hazard(),
      .m_perf_iss_undo_stall(),
      .m_perf_rollback(),
      .m_perf_drain()
  );

  // ENVIRONMENT
  // The run starts in reset and may reset again at any cycle.
  logic start = 1'b1;

  always @(posedge clk) begin
    start <= 1'b0;
  end

  always @* begin
    if (start) begin
      assume (!rst_n);
    end
  end

  logic [WATCH_W-1:0] watch_q;

  always @(posedge clk) begin
    watch_q <= {
      watch_word, watch_tag, watch_opnd, watch_ld_tag, watch_ld_group, watch_save_tag, watch_save_group
    };
  end

  always @* begin
    if (!start) begin
      assume (watch_q == {
        watch_word, watch_tag, watch_opnd, watch_ld_tag, watch_ld_group, watch_save_tag, watch_save_group
      });
    end
  end

  // A read request is held, unchanged, until it is granted.
  logic [NR-1:0] rd_held_q;
  logic [NR*RD_REQ_W-1:0] rd_request_q;

  always @(posedge clk) begin
    rd_held_q <= {NR{rst_n}} & s_rd_valid & ~s_rd_ready;
    for (int p = 0; p < NR; p++) begin
      rd_request_q[p*RD_REQ_W+:RD_REQ_W] <= {
        s_rd_tag[p*TAG_W+:TAG_W], s_rd_opnd[p*OPND_W+:OPND_W], s_rd_group[p*GRP_W+:GRP_W]
      };
    end
  end

  always @* begin
    for (int p = 0; p < NR; p++) begin
      if (rst_n && rd_held_q[p]) begin
        assume (s_rd_valid[p]);
        assume (rd_request_q[p*RD_REQ_W+:RD_REQ_W] == {
          s_rd_tag[p*TAG_W+:TAG_W], s_rd_opnd[p*OPND_W+:OPND_W], s_rd_group[p*GRP_W+:GRP_W]
        });
      end
    end
  end

  // All writes of one (tag, group) come through one port. The rule is kept
  // for the watched word only, which is all its properties rely on.
  localparam integer PORT_W = $clog2(NW + 1);
  localparam integer WPR_W = (WPR > 1) ? $clog2(WPR) : 0;
  localparam integer FULL_W = REG_W + WPR_W + GRP_W + 1;

  logic [TAG_W-1:0] env_expected_q;
  logic [REG_W-1:0] env_vd_reg_q[NSLOT];
  logic [NSLOT-1:0] env_used_q;
  logic [NSLOT*PORT_W-1:0] env_port_q;
  logic [NW:0] offer;  // write ports, then the load port
  logic [(NW+1)*TAG_W-1:0] offer_tag;
  logic [NW:0] offer_taken;

  always @* begin
    logic [ TAG_W-1:0] tag;
    logic [FULL_W-1:0] full;
    for (int p = 0; p <= NW; p++) begin
      if (p < NW) begin
        tag = s_wr_tag[p*TAG_W+:TAG_W];
        full = (FULL_W'(env_vd_reg_q[tag]) << WPR_W) + FULL_W'(s_wr_group[p*GRP_W+:GRP_W]);
        offer[p] = s_wr_valid[p] && full == FULL_W'(watch_word);
        offer_taken[p] = s_wr_ready[p];
      end else begin
        tag = s_ld_tag;
        full = (FULL_W'(env_vd_reg_q[tag]) << WPR_W) + FULL_W'(s_ld_group);
        offer[p] = s_ld_valid && full == FULL_W'(watch_word);
        offer_taken[p] = s_ld_ready;
      end
      offer_tag[p*TAG_W+:TAG_W] = tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      env_expected_q <= '0;
    end else if (s_iss_valid && s_iss_ready) begin
      env_expected_q <= env_expected_q + 1'b1;
      env_vd_reg_q[env_expected_q] <= s_iss_vd_reg;
      env_used_q[env_expected_q] <= 1'b0;
    end
    for (int p = 0; p <= NW; p++) begin
      if (rst_n && offer[p] && offer_taken[p]) begin
        env_used_q[offer_tag[p*TAG_W+:TAG_W]] <= 1'b1;
        env_port_q[offer_tag[p*TAG_W+:TAG_W]*PORT_W+:PORT_W] <= PORT_W'(p);
      end
    end
  end

  always @* begin
    for (int p = 0; p <= NW; p++) begin
      if (rst_n && offer[p]) begin
        assume (!env_used_q[offer_tag[p*TAG_W+:TAG_W]] ||
                env_port_q[offer_tag[p*TAG_W+:TAG_W]*PORT_W+:PORT_W] == PORT_W'(p));
        for (int q = 0; q < p; q++) begin
          assume (!offer[q] || offer_tag[q*TAG_W+:TAG_W] != offer_tag[p*TAG_W+:TAG_W]);
        end
      end
    end
  end

endmodule
