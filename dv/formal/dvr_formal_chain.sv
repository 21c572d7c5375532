// Proof harness of the scoreboard: free lane outputs under the lane protocol, and the ordering properties.
module dvr_formal_chain #(
    parameter integer VLEN = 128,
    parameter integer LANES = 1,
    parameter integer BANKS = 2,
    parameter integer ELEN = 64,
    parameter integer NR = 3,
    parameter integer NW = 1,
    parameter integer UNDO_DEPTH = 8,
    parameter integer NREGS = 4,
    parameter bit LOADS = 1'b1,  // load port and transfer buffer in use
    parameter bit XLANE = 1'b0  // cross-lane operands issued and released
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
    rd_valid,
    rd_tag,
    rd_opnd,
    rd_group,
    rd_grant,
    xl_tag,
    xl_opnd,
    xl_index,
    raw_tag,
    raw_word,
    rel_valid,
    rel_tag,
    rel_opnd,
    s_wr_valid,
    s_wr_tag,
    s_wr_group,
    s_wr_elem_en,
    s_wr_last,
    wr_accept,
    ld_valid,
    ld_tag,
    ld_group,
    ld_elem_en,
    ld_last,
    tb_pick,
    queue_busy,
    reserve_room,
    rb_busy,
    rb_done,
    drain_busy,
    tag_held,
    watch_word,
    watch_tag,
    watch_opnd
);
  `include "dvr_defs.vh"

  localparam integer CODE_W = 3;
  localparam integer ISS_SRCS = 3;
  localparam integer FREE_W = 4;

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
  input logic [NR-1:0] rd_valid;
  input logic [NR*TAG_W-1:0] rd_tag;
  input logic [NR*OPND_W-1:0] rd_opnd;
  input logic [NR*GRP_W-1:0] rd_group;
  input logic [NR-1:0] rd_grant;
  input logic [TAG_W-1:0] xl_tag;
  input logic [OPND_W-1:0] xl_opnd;
  input logic [VL_W-1:0] xl_index;
  input logic [TAG_W-1:0] raw_tag;
  input logic [XL_REQS*WORD_W-1:0] raw_word;
  input logic rel_valid;
  input logic [TAG_W-1:0] rel_tag;
  input logic [OPND_W-1:0] rel_opnd;
  input logic [NW-1:0] s_wr_valid;
  input logic [NW*TAG_W-1:0] s_wr_tag;
  input logic [NW*GRP_W-1:0] s_wr_group;
  input logic [NW*DBYTES-1:0] s_wr_elem_en;
  input logic [NW-1:0] s_wr_last;
  input logic [NW-1:0] wr_accept;
  input logic ld_valid;
  input logic [TAG_W-1:0] ld_tag;
  input logic [GRP_W-1:0] ld_group;
  input logic [DBYTES-1:0] ld_elem_en;
  input logic ld_last;
  input logic [TB_DEPTH-1:0] tb_pick;  // buffer entries that the banks would take
  input logic [NSLOT-1:0] queue_busy;  // tags with queued writes or saves on their way
  input logic [NSUB*UNDO_CNT_W-1:0] reserve_room;
  input logic rb_busy;
  input logic rb_done;
  input logic drain_busy;
  input logic [NSLOT-1:0] tag_held;

  // WATCHED CHOICES
  // Free inputs that the environment holds constant over the run
  input logic [WORD_W-1:0] watch_word;
  input logic [TAG_W-1:0] watch_tag;
  input logic [OPND_W-1:0] watch_opnd;

  // SCOREBOARD
  // The lanes are left out, and the properties read no data. Write data is
  // tied off, and byte enables, bank queue accepts, read grants, cross-lane
  // RAW words and releases, and the undo log's room, rollback status and
  // held tags are free, which only adds behaviour. The write buffer's tag
  // busy flags are free too, but cover every tag the buffer model holds, as
  // the lane's do, so that a tag is never issued again under a kept return.
  logic s_iss_ready;
  logic [NR-1:0] rd_req;
  logic [NR-1:0] rd_late;
  logic [NW-1:0] wr_req;
  logic [NW*TAG_W-1:0] wr_tag;
  logic [NW*GRP_W-1:0] wr_group;
  logic [NW-1:0] wr_last;
  logic [NSLOT-1:0] tag_busy;
  logic ld_push;
  logic [TB_DEPTH-1:0] tb_clear;
  logic kill_valid;
  logic [TAG_W-1:0] kill_tag;
  logic kill_fault;
  logic [NSLOT-1:0] kill_set;
  logic [GRP_W-1:0] kill_group;
  logic [GRP_W-1:0] kill_mask;
  logic [NSRC-1:0] err_valid;
  logic [FREE_W-1:0] tb_free;
  logic [TB_DEPTH-1:0] tb_valid;
  logic [TB_DEPTH-1:0] tb_alloc;
  logic [TB_DEPTH*TAG_W-1:0] tb_tag;
  logic [TB_DEPTH*GRP_W-1:0] tb_group;
  logic [TB_DEPTH-1:0] tb_last;
  logic [TB_DEPTH-1:0] tb_leave;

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
      .s_iss_nf(3'd0),
      .s_iss_ld(s_iss_ld),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_tag(s_cmt_tag),
      .s_kill_valid(s_kill_valid),
      .s_kill_ready(),
      .s_kill_tag(s_kill_tag),
      .s_kill_fault(s_kill_fault),
      .s_kill_index(s_kill_index),
      .m_rb_valid(),
      .m_rb_tag(),
      .m_rb_fault(),
      .m_rb_vstart(),
      .rd_valid(rd_valid),
      .rd_tag(rd_tag),
      .rd_opnd(rd_opnd),
      .rd_group(rd_group),
      .rd_req(rd_req),
      .rd_drop(),
      .rd_late(rd_late),
      .rd_err_code(),
      .rd_hazard(),
      .rd_bank(),
      .rd_row(),
      .rd_age(),
      .rd_share(),
      .rd_grant(rd_grant),
      .xl_tag(xl_tag),
      .xl_opnd(xl_opnd),
      .xl_index(xl_index),
      .lk_inflight(),
      .lk_xlane(),
      .lk_in_range(),
      .lk_released(),
      .lk_drop(),
      .lk_base(),
      .lk_eew(),
      .lk_emul(),
      .lk_frac(),
      .lk_written(),
      .raw_tag(raw_tag),
      .raw_word(raw_word),
      .raw_ok(),
      .rel_valid(rel_valid),
      .rel_tag(rel_tag),
      .rel_opnd(rel_opnd),
      .s_wr_valid(s_wr_valid),
      .s_wr_ready(),
      .s_wr_tag(s_wr_tag),
      .s_wr_group(s_wr_group),
      .s_wr_data('0),
      .s_wr_elem_en(s_wr_elem_en),
      .s_wr_last(s_wr_last),
      .wr_req(wr_req),
      .wr_tag(wr_tag),
      .wr_group(wr_group),
      .wr_bank(),
      .wr_row(),
      .wr_age(),
      .wr_be(),
      .wr_data(),
      .wr_accept(wr_accept),
      .m_wr_oldest_valid(),
      .m_wr_oldest_tag(),
      .m_wr_accept(),
      .m_wr_accept_tag(),
      .m_wr_accept_group(),
      .ld_valid(ld_valid),
      .ld_tag(ld_tag),
      .ld_group(ld_group),
      .ld_elem_en(ld_elem_en),
      .ld_last(ld_last),
      .ld_push(ld_push),
      .ld_drop(),
      .ld_bank(),
      .ld_row(),
      .ld_be(),
      .ld_tag_ready(),
      .tb_free(tb_free),
      .tb_valid(tb_valid),
      .tb_alloc(tb_alloc),
      .tb_tag(tb_tag),
      .tb_group(tb_group),
      .tb_last(tb_last),
      .tb_clear(tb_clear),
      .tb_leave(tb_leave),
      .m_ld_accept(),
      .tag_busy(tag_busy),
      .head_tag(),
      .wr_save(),
      .ld_save(),
      .cmt_valid(),
      .cmt_tag(),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_fault(kill_fault),
      .kill_set(kill_set),
      .kill_group(kill_group),
      .kill_be(),
      .kill_mask(kill_mask),
      .reserve_ask(),
      .reserve_take(),
      .reserve_tag(),
      .reserve_need(),
      .reserve_room(reserve_room),
      .rb_busy(rb_busy),
      .rb_done(rb_done),
      .drain_busy(drain_busy),
      .tag_held(tag_held),
      .err_valid(err_valid),
      .err_code(),
      .err_tag(),
      .perf_iss_undo_stall()
  );

  // PROPERTIES
  // The closing flag of the offered write is not on the scoreboard's ports.
  assign wr_last = u_chain.wr_last;

  logic [TAG_W-1:0] expected_q;
  logic [NSLOT-1:0] inflight_q;
  logic [NSLOT-1:0] committed_q;

  dvr_order_props #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .s_iss_valid(s_iss_valid),
      .s_iss_ready(s_iss_ready),
      .s_iss_vsew(s_iss_vsew),
      .s_iss_vlmul(s_iss_vlmul),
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
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_tag(s_cmt_tag),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_set(kill_set),
      .err_valid(err_valid),
      .rd_req(rd_req & ~rd_late),
      .rd_grant(rd_grant),
      .rd_tag(rd_tag),
      .rd_opnd(rd_opnd),
      .rd_group(rd_group),
      .wr_req(wr_req),
      .wr_accept(wr_accept),
      .wr_tag(wr_tag),
      .wr_group(wr_group),
      .wr_last(wr_last),
      .tb_leave(tb_leave),
      .tb_tag(tb_tag),
      .tb_group(tb_group),
      .tb_last(tb_last),
      .retire(u_chain.retire),
      .tb_valid(tb_valid),
      .tb_flag(u_chain.tb_flag),
      .head_tag(u_chain.head_tag),
      .slot_expected(u_chain.expected_reg),
      .slot_valid(u_chain.valid_reg),
      .slot_committed(u_chain.committed_reg),
      .vd_en(u_chain.vd_en_reg),
      .vd_base(u_chain.vd_base_reg),
      .vd_lo(u_chain.vd_lo_reg),
      .vd_hi(u_chain.vd_hi_reg),
      .vd_closed(u_chain.closed_reg),
      .op_en_all(u_chain.op_en_reg),
      .op_base_all(u_chain.op_base_reg),
      .op_hi_all(u_chain.op_hi_reg),
      .op_ptr_all(u_chain.op_ptr_reg),
      .op_word_all(u_chain.op_word_reg),
      .op_after_all(u_chain.op_after_word_reg),
      .op_ready_all(u_chain.op_ready_reg),
      .op_end_all(u_chain.op_end_reg),
      .watch_word(watch_word),
      .watch_tag(watch_tag),
      .watch_opnd(watch_opnd),
      .expected_q(expected_q),
      .inflight_q(inflight_q),
      .committed_q(committed_q),
      .writes(),
      .closed(),
      .op_en(),
      .op_next_q(),
      .op_hi_q(),
      .iss_fire(),
      .wr_take(),
      .wr_hit(),
      .wr_bank_model(),
      .tb_hit(),
      .tb_bank_model(),
      .hit_count(),
      .watch_bank(),
      .watch_row()
  );

  // RESET AND WATCH
  // The run starts in reset and may reset again at any cycle.
  logic start = 1'b1;
  logic [WORD_W+TAG_W+OPND_W-1:0] watch_q;

  always @(posedge clk) begin
    start   <= 1'b0;
    watch_q <= {watch_word, watch_tag, watch_opnd};
  end

  always @* begin
    if (start) begin
      assume (!rst_n);
    end else begin
      assume (watch_q == {watch_word, watch_tag, watch_opnd});
    end
  end

  // LANE GRANTS
  always @* begin
    assume ((rd_grant & ~rd_req) == '0);
    assume ((wr_accept & ~wr_req) == '0);
    if (!XLANE) begin
      assume (s_iss_src_xlane == '0);
      assume (!rel_valid);
    end
    if (!LOADS) begin
      assume (!ld_valid);
    end
  end

  // TRANSFER BUFFER
  // Kept as the write buffer keeps it: a return takes the lowest free entry,
  // an entry leaves only when flagged clear and with no earlier return of
  // its (tag, group) held, and a kill drops what the write buffer drops.
  logic [TB_DEPTH-1:0] tb_valid_q;
  logic [TB_DEPTH*TAG_W-1:0] tb_tag_q;
  logic [TB_DEPTH*GRP_W-1:0] tb_group_q;
  logic [TB_DEPTH-1:0] tb_last_q;
  logic [TB_DEPTH*TB_DEPTH-1:0] tb_ahead_q;  // bit i * TB_DEPTH + j: entry i is ahead of j
  logic [TB_DEPTH-1:0] tb_eligible;
  logic [TB_DEPTH-1:0] tb_drop;
  logic ld_kill;
  logic [NSLOT-1:0] held;  // tags with a return in the buffer

  function automatic logic killed(input logic [TAG_W-1:0] tag, input logic [GRP_W-1:0] group,
                                  input logic valid, input logic [TAG_W-1:0] ktag,
                                  input logic fault, input logic [NSLOT-1:0] set,
                                  input logic [GRP_W-1:0] kgroup, input logic [GRP_W-1:0] kmask);
    killed = valid && set[tag] && !(fault && tag == ktag && (group & kmask) <= kgroup);
  endfunction

  always @* begin
    ld_kill = killed(ld_tag, ld_group, kill_valid, kill_tag, kill_fault, kill_set, kill_group,
                     kill_mask);
    for (int j = 0; j < TB_DEPTH; j++) begin
      tb_drop[j] = killed(tb_tag_q[j*TAG_W+:TAG_W], tb_group_q[j*GRP_W+:GRP_W], kill_valid,
                          kill_tag, kill_fault, kill_set, kill_group, kill_mask);
      tb_eligible[j] = tb_valid_q[j] && tb_clear[j];
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (tb_valid_q[i] && tb_ahead_q[i*TB_DEPTH+j]) begin
          tb_eligible[j] = 1'b0;
        end
      end
    end
    tb_alloc = ~tb_valid_q & (tb_valid_q + 1'b1) & {TB_DEPTH{ld_push && !ld_kill}};
    tb_leave = tb_pick & tb_eligible & {TB_DEPTH{rst_n}};
    tb_free  = '0;
    for (int j = 0; j < TB_DEPTH; j++) begin
      tb_free = tb_free + FREE_W'(!tb_valid_q[j]);
    end
    tb_free = rst_n ? tb_free : '0;
    held = '0;
    for (int j = 0; j < TB_DEPTH; j++) begin
      if (tb_valid_q[j]) begin
        held[tb_tag_q[j*TAG_W+:TAG_W]] = 1'b1;
      end
    end
  end

  assign tb_valid = tb_valid_q;
  assign tag_busy = queue_busy | held;
  assign tb_tag   = tb_tag_q;
  assign tb_group = tb_group_q;
  assign tb_last  = tb_last_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_valid_q <= '0;
      tb_ahead_q <= '0;
    end else begin
      tb_valid_q <= (tb_valid_q & ~tb_leave & ~tb_drop) | tb_alloc;
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (tb_alloc[i]) begin
          tb_tag_q[i*TAG_W+:TAG_W] <= ld_tag;
          tb_group_q[i*GRP_W+:GRP_W] <= ld_group;
          tb_last_q[i] <= ld_last;
          for (int j = 0; j < TB_DEPTH; j++) begin
            tb_ahead_q[i*TB_DEPTH+j] <= 1'b0;
            tb_ahead_q[j*TB_DEPTH+i] <= j != i && tb_valid_q[j] &&
                tb_tag_q[j*TAG_W+:TAG_W] == ld_tag && tb_group_q[j*GRP_W+:GRP_W] == ld_group;
          end
        end
      end
    end
  end

endmodule
