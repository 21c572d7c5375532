module dvr_lsu_iq_chk #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer ELEN = 64,
    parameter integer NRD = 16,
    parameter integer SQ_DEPTH = 16,
    parameter integer WCB_DEPTH = 4,
    parameter integer NWR = 16,
    parameter integer NPROBE = 4,
    parameter integer PAGE_BYTES = 4096
) (
    clk,
    rst_n,
    s_iss_valid,
    s_iss_ready,
    s_iss_tag,
    s_iss_store,
    s_iss_mop,
    s_iss_vs2,
    s_iss_nf,
    s_iss_width,
    s_iss_vl,
    s_iss_vstart,
    s_iss_base,
    s_iss_stride,
    s_cmt_valid,
    s_cmt_tag,
    s_kill_valid,
    s_kill_ready,
    s_kill_tag,
    s_kill_fault,
    m_load_valid,
    m_load_ready,
    m_load_desc,
    m_store_valid,
    m_store_ready,
    m_store_desc,
    m_store_lo,
    m_store_hi,
    m_store_known,
    s_walk_valid,
    s_walk_tag,
    s_load_done_valid,
    s_load_done_ready,
    s_load_done_tag,
    s_load_done_status,
    s_load_done_index,
    s_store_done_valid,
    s_store_done_ready,
    s_store_done_tag,
    s_store_done_status,
    s_store_done_index,
    m_done_valid,
    m_done_tag,
    m_done_status,
    m_store_pending,
    busy_reg,
    store_reg,
    dispatched_reg,
    committed_reg,
    oldest_reg
);
  `include "dvr_lsu_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_iss_valid;
  input logic s_iss_ready;
  input logic [TAG_W-1:0] s_iss_tag;
  input logic s_iss_store;
  input logic [1:0] s_iss_mop;
  input logic [REG_W-1:0] s_iss_vs2;
  input logic [NF_W-1:0] s_iss_nf;
  input logic [2:0] s_iss_width;
  input logic [VL_W-1:0] s_iss_vl;
  input logic [VL_W-1:0] s_iss_vstart;
  input logic [ADDR_W-1:0] s_iss_base;
  input logic [ADDR_W-1:0] s_iss_stride;
  input logic s_cmt_valid;
  input logic [TAG_W-1:0] s_cmt_tag;
  input logic s_kill_valid;
  input logic s_kill_ready;
  input logic [TAG_W-1:0] s_kill_tag;
  input logic s_kill_fault;
  input logic m_load_valid;
  input logic m_load_ready;
  input logic [DESC_W-1:0] m_load_desc;
  input logic m_store_valid;
  input logic m_store_ready;
  input logic [DESC_W-1:0] m_store_desc;
  input logic [ADDR_W-1:0] m_store_lo;
  input logic [ADDR_W-1:0] m_store_hi;
  input logic m_store_known;
  input logic s_walk_valid;
  input logic [TAG_W-1:0] s_walk_tag;
  input logic s_load_done_valid;
  input logic s_load_done_ready;
  input logic [TAG_W-1:0] s_load_done_tag;
  input logic [STATUS_W-1:0] s_load_done_status;
  input logic [VL_W-1:0] s_load_done_index;
  input logic s_store_done_valid;
  input logic s_store_done_ready;
  input logic [TAG_W-1:0] s_store_done_tag;
  input logic [STATUS_W-1:0] s_store_done_status;
  input logic [VL_W-1:0] s_store_done_index;
  input logic m_done_valid;
  input logic [TAG_W-1:0] m_done_tag;
  input logic [STATUS_W-1:0] m_done_status;
  input logic m_store_pending;
  input logic [IQ_DEPTH-1:0] busy_reg;
  input logic [IQ_DEPTH-1:0] store_reg;
  input logic [IQ_DEPTH-1:0] dispatched_reg;
  input logic [IQ_DEPTH-1:0] committed_reg;
  input logic [TAG_W-1:0] oldest_reg;

  wire [TAG_W-1:0] load_tag = m_load_desc[DESC_TAG_LSB+:DESC_TAG_W];
  wire [TAG_W-1:0] store_tag = m_store_desc[DESC_TAG_LSB+:DESC_TAG_W];
  wire pending_store = |(busy_reg & store_reg & committed_reg);

  // Tags reported since their last issue, so that a second report shows
  logic [IQ_DEPTH-1:0] reported;
  logic [IQ_DEPTH-1:0] busy_last;

  always @(posedge clk) begin
    busy_last <= busy_reg;
    if (!rst_n) begin
      reported <= '0;
    end else begin
      if (m_done_valid) reported[m_done_tag] <= 1'b1;
      if (s_iss_valid && s_iss_ready) reported[s_iss_tag] <= 1'b0;
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_iss_ready && !s_kill_ready && !m_load_valid && !m_store_valid && !m_done_valid
      && !s_load_done_ready && !s_store_done_ready && !m_store_pending);

  // ISSUE
  a_issue_not_in_kill :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) s_kill_valid |-> !s_iss_ready);

  a_issue_hold :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_iss_valid && !s_iss_ready && !s_kill_valid |=> s_iss_valid && $stable(
      s_iss_tag
  ) && $stable(
      s_iss_store
  ) && $stable(
      s_iss_mop
  ) && $stable(
      s_iss_vs2
  ) && $stable(
      s_iss_nf
  ) && $stable(
      s_iss_width
  ) && $stable(
      s_iss_vl
  ) && $stable(
      s_iss_vstart
  ) && $stable(
      s_iss_base
  ) && $stable(
      s_iss_stride
  ));

  a_issue_tag_free :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_iss_valid && s_iss_ready |-> !busy_reg[s_iss_tag]);

  // COMMIT AND KILL
  a_kill_ready :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) s_kill_ready);

  a_commit_oldest :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_cmt_valid |-> s_cmt_tag == oldest_reg);

  a_commit_load_after_done :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_cmt_valid && busy_reg[s_cmt_tag] |-> store_reg[s_cmt_tag]);

  a_commit_not_while_pending :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) s_cmt_valid |-> !pending_store);

  a_kill_uncommitted :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_kill_valid |-> !(busy_reg[s_kill_tag] && committed_reg[s_kill_tag]));

  a_fault_after_done :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_kill_valid && s_kill_fault |-> !busy_reg[s_kill_tag]);

  a_pending_shows :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) pending_store |=> m_store_pending);

  // DISPATCH
  a_dispatch_not_in_kill :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_kill_valid |-> !m_load_valid && !m_store_valid);

  a_load_hold :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_load_valid && !m_load_ready |=> s_kill_valid || (m_load_valid && $stable(
      m_load_desc
  )));

  a_store_hold :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_store_valid && !m_store_ready |=> s_kill_valid || (m_store_valid && $stable(
      m_store_desc
  ) && $stable(
      m_store_lo
  ) && $stable(
      m_store_hi
  ) && $stable(
      m_store_known
  )));

  a_load_kind :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_load_valid |-> !m_load_desc[DESC_STORE_LSB] && busy_reg[load_tag] &&
      dispatched_reg[load_tag]);

  a_store_kind :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_store_valid |-> m_store_desc[DESC_STORE_LSB] && busy_reg[store_tag] &&
      dispatched_reg[store_tag]);

  a_store_range_order :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_store_valid && m_store_known |-> m_store_lo <= m_store_hi);

  // PIPE REPORTS AND WALK
  a_walk_entry :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_walk_valid |-> busy_reg[s_walk_tag] && store_reg[s_walk_tag] && dispatched_reg[s_walk_tag]);

  a_load_report_entry :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_load_done_valid && !s_kill_valid |-> busy_reg[s_load_done_tag] &&
      !store_reg[s_load_done_tag] && dispatched_reg[s_load_done_tag]);

  a_store_report_entry :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_store_done_valid && !s_kill_valid |-> busy_reg[s_store_done_tag] &&
      store_reg[s_store_done_tag] && dispatched_reg[s_store_done_tag]);

  a_load_report_hold :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_load_done_valid && !s_load_done_ready && !s_kill_valid |=> s_load_done_valid && $stable(
      s_load_done_tag
  ) && $stable(
      s_load_done_status
  ) && $stable(
      s_load_done_index
  ));

  a_store_report_hold :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_store_done_valid && !s_store_done_ready && !s_kill_valid |=> s_store_done_valid && $stable(
      s_store_done_tag
  ) && $stable(
      s_store_done_status
  ) && $stable(
      s_store_done_index
  ));

  a_store_report_priority :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) s_store_done_ready |-> !s_load_done_valid);

  // DONE
  a_done_of_held_entry :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_done_valid |-> busy_last[m_done_tag] && !busy_reg[m_done_tag]);

  a_one_done :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_done_valid |-> !reported[m_done_tag]);

endmodule

bind dvr_lsu_iq dvr_lsu_iq_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .ELEN(ELEN),
    .NRD(NRD),
    .SQ_DEPTH(SQ_DEPTH),
    .WCB_DEPTH(WCB_DEPTH),
    .NWR(NWR),
    .NPROBE(NPROBE),
    .PAGE_BYTES(PAGE_BYTES)
) u_chk (.*);
