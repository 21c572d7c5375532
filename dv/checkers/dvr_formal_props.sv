// Ordering, progress and ownership properties of the top, shared by the proofs and the simulations.

// The testbenches release the reset with a nonblocking assignment on a clock
// edge, so simulation reads it as sampled at the edge. The proofs' reader has
// no $sampled.
`ifdef FORMAL
`define DVR_PROPS_OFF (!rst_n)
`else
`define DVR_PROPS_OFF ($sampled(!rst_n))
`endif

module dvr_order_props #(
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
    s_iss_vsew,
    s_iss_vlmul,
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
    s_cmt_valid,
    s_cmt_tag,
    kill_valid,
    kill_tag,
    kill_set,
    err_valid,
    rd_req,
    rd_grant,
    rd_tag,
    rd_opnd,
    rd_group,
    wr_req,
    wr_accept,
    wr_tag,
    wr_group,
    wr_last,
    tb_leave,
    tb_tag,
    tb_group,
    tb_last,
    retire,
    tb_valid,
    tb_flag,
    head_tag,
    slot_expected,
    slot_valid,
    slot_committed,
    vd_en,
    vd_base,
    vd_lo,
    vd_hi,
    vd_closed,
    op_en_all,
    op_base_all,
    op_hi_all,
    op_ptr_all,
    op_word_all,
    op_after_all,
    op_ready_all,
    op_end_all,
    watch_word,
    watch_tag,
    watch_opnd,
    expected_q,
    inflight_q,
    committed_q,
    writes,
    closed,
    op_en,
    op_next_q,
    op_hi_q,
    iss_fire,
    wr_take,
    wr_hit,
    wr_bank_model,
    tb_hit,
    tb_bank_model,
    hit_count,
    watch_bank,
    watch_row
);
  `include "dvr_defs.vh"

  localparam integer CODE_W = 3;
  localparam integer ISS_SRCS = 3;
  localparam integer PTR_W = GRP_W + 1;
  localparam integer WPR_W = (WPR > 1) ? $clog2(WPR) : 0;
  localparam integer BANK_LOG = $clog2(BANKS);
  localparam integer SKEW_SHIFT = (BANK_LOG > WPR_W) ? BANK_LOG - WPR_W : 0;
  localparam integer LOG_DLEN = $clog2(DLEN);
  localparam integer FULL_W = REG_W + WPR_W + PTR_W + 1;  // word address without wrap
  localparam integer CNT_W = 4;
  localparam integer NOPS = NSLOT * NOPND;

  input logic clk;
  input logic rst_n;
  input logic s_iss_valid;
  input logic s_iss_ready;
  input logic [CODE_W-1:0] s_iss_vsew;
  input logic [CODE_W-1:0] s_iss_vlmul;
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
  input logic [CODE_W-1:0] s_iss_nf;  // fields less one of vd and vs3
  input logic s_cmt_valid;
  input logic [TAG_W-1:0] s_cmt_tag;
  input logic kill_valid;  // accepted kill, one cycle after its handshake
  input logic [TAG_W-1:0] kill_tag;
  input logic [NSLOT-1:0] kill_set;
  input logic [NSRC-1:0] err_valid;
  input logic [NR-1:0] rd_req;
  input logic [NR-1:0] rd_grant;
  input logic [NR*TAG_W-1:0] rd_tag;
  input logic [NR*OPND_W-1:0] rd_opnd;
  input logic [NR*GRP_W-1:0] rd_group;
  input logic [NW-1:0] wr_req;
  input logic [NW-1:0] wr_accept;
  input logic [NW*TAG_W-1:0] wr_tag;
  input logic [NW*GRP_W-1:0] wr_group;
  input logic [NW-1:0] wr_last;
  input logic [TB_DEPTH-1:0] tb_leave;
  input logic [TB_DEPTH*TAG_W-1:0] tb_tag;
  input logic [TB_DEPTH*GRP_W-1:0] tb_group;
  input logic [TB_DEPTH-1:0] tb_last;
  input logic [NSLOT-1:0] retire;  // slots the scoreboard frees now
  input logic [TB_DEPTH-1:0] tb_valid;
  input logic [TB_DEPTH-1:0] tb_flag;  // registered clear flags of the buffer entries

  // SCOREBOARD STATE, FOR THE AUXILIARY INVARIANTS
  input logic [TAG_W-1:0] head_tag;
  input logic [TAG_W-1:0] slot_expected;
  input logic [NSLOT-1:0] slot_valid;
  input logic [NSLOT-1:0] slot_committed;
  input logic [NSLOT-1:0] vd_en;
  input logic [NSLOT*REG_W-1:0] vd_base;
  input logic [NSLOT*PTR_W-1:0] vd_lo;
  input logic [NSLOT*PTR_W-1:0] vd_hi;
  input logic [NSLOT*NGRP-1:0] vd_closed;
  input logic [NOPS-1:0] op_en_all;
  input logic [NOPS*REG_W-1:0] op_base_all;
  input logic [NOPS*PTR_W-1:0] op_hi_all;
  input logic [NOPS*PTR_W-1:0] op_ptr_all;
  input logic [NOPS*WORD_W-1:0] op_word_all;
  input logic [NOPS*WORD_W-1:0] op_after_all;
  input logic [NOPS-1:0] op_ready_all;
  input logic [NOPS-1:0] op_end_all;
  input logic [WORD_W-1:0] watch_word;
  input logic [TAG_W-1:0] watch_tag;
  input logic [OPND_W-1:0] watch_opnd;

  // SHADOW, FOR THE LANE PROPERTIES
  output logic [TAG_W-1:0] expected_q;
  output logic [NSLOT-1:0] inflight_q;
  output logic [NSLOT-1:0] committed_q;
  output logic [NSLOT-1:0] writes;
  output logic [NSLOT-1:0] closed;
  output logic op_en;
  output logic [PTR_W-1:0] op_next_q;
  output logic [PTR_W-1:0] op_hi_q;
  output logic iss_fire;
  output logic [NW-1:0] wr_take;
  output logic [NW-1:0] wr_hit;
  output logic [NW*BANK_W-1:0] wr_bank_model;
  output logic [TB_DEPTH-1:0] tb_hit;
  output logic [TB_DEPTH*BANK_W-1:0] tb_bank_model;
  output logic [CNT_W-1:0] hit_count;
  output logic [BANK_W-1:0] watch_bank;
  output logic [ROW_W-1:0] watch_row;

  // MODEL FUNCTIONS
  // Body ranges and the bank map are worked out from the specification,
  // without the units that compute them in the design.
  function automatic integer eew_log(input logic [CODE_W-1:0] eew);
    eew_log = (eew == EEW_1) ? 0 : 3 + int'(eew[1:0]);
  endfunction

  function automatic integer body_lo(input logic [VL_W-1:0] vl, input logic [VL_W-1:0] vstart,
                                     input logic [CODE_W-1:0] eew, input logic elem0);
    if (elem0 || vstart >= vl) begin
      body_lo = 0;
    end else begin
      body_lo = (int'(vstart) << eew_log(eew)) >> LOG_DLEN;
    end
  endfunction

  function automatic integer body_hi(input logic [VL_W-1:0] vl, input logic [VL_W-1:0] vstart,
                                     input logic [CODE_W-1:0] eew, input logic elem0,
                                     input logic is_dest);
    if (elem0) begin
      body_hi = (!is_dest || vstart < vl) ? 1 : 0;
    end else if (vstart >= vl) begin
      body_hi = 0;
    end else begin
      body_hi = ((int'(vl) << eew_log(eew)) + DLEN - 1) >> LOG_DLEN;
    end
  endfunction

  // log2 of the groups from one field of a segment operand to the next,
  // max(1, EMUL) x WPR, with EMUL past 8 cut to 8 for a refused issue
  function automatic integer field_log(input logic [CODE_W-1:0] vsew,
                                       input logic [CODE_W-1:0] vlmul,
                                       input logic [CODE_W-1:0] eew, input logic elem0);
    integer emul;
    emul = (vlmul[2] ? int'(vlmul) - 8 : int'(vlmul)) + int'(eew[1:0]) - int'(vsew);
    if (eew == EEW_1 || elem0 || emul < 0) emul = 0;
    field_log = WPR_W + ((emul > 3) ? 3 : emul);
  endfunction

  function automatic logic [BANK_W-1:0] map_bank(input logic [WORD_W-1:0] word);
    logic [ REG_W-1:0] holder;
    logic [BANK_W-1:0] skew;
    holder = REG_W'(word >> WPR_W) >> SKEW_SHIFT;
    skew   = '0;
    for (int d = 0; d < REG_W; d += BANK_LOG) begin
      skew = skew + BANK_W'(holder >> d);
    end
    map_bank = BANK_W'(word) + skew;
  endfunction

  function automatic logic [FULL_W-1:0] full_word(input logic [REG_W-1:0] base,
                                                  input logic [GRP_W-1:0] group);
    full_word = (FULL_W'(base) << WPR_W) + FULL_W'(group);
  endfunction

  // Any bank write that is not the watched word's row counts for nothing
  logic [FULL_W-1:0] watch_full;

  assign watch_bank = map_bank(watch_word);
  assign watch_row  = ROW_W'(watch_word >> BANK_LOG);
  assign watch_full = FULL_W'(watch_word);

  // SHADOW STATE
  logic [NSLOT-1:0] writes_q;  // destination body holds the watched word
  logic [NSLOT-1:0] closed_q;  // watched word closed, or never written
  logic [NSLOT-1:0] accepted_q;  // a write of the watched word accepted
  logic [REG_W-1:0] vd_reg_q[NSLOT];
  logic [NSLOT-1:0] seg_q;  // issued with more than one field
  logic check_q;  // issue of the last cycle, its error shows now
  logic [TAG_W-1:0] check_tag_q;
  logic op_en_q;  // watched operand read through the read ports
  logic [REG_W-1:0] op_base_q;
  logic [CODE_W-1:0] op_nf_q;  // its fields less one, read g outer, f inner
  logic [CODE_W-1:0] op_field_q;  // field of its next group
  logic [CODE_W:0] op_field_log_q;
  logic [PTR_W-1:0] op_end_q;  // first group past the last field's body

  // Age from the issue order, oldest first. The issue count is passed in,
  // since a function body called from an assertion reads its signals
  // unsampled in one of the simulators.
  function automatic logic [TAG_W-1:0] age_of(input logic [TAG_W-1:0] expected,
                                              input logic [TAG_W-1:0] tag);
    age_of = expected - TAG_W'(1) - tag;
  endfunction

  function automatic logic older(input logic [TAG_W-1:0] expected,
                                 input logic [TAG_W-1:0] first,
                                 input logic [TAG_W-1:0] second);
    older = age_of(expected, first) > age_of(expected, second);
  endfunction

  // ISSUE
  logic issue_bad;
  logic iss_writes;
  logic iss_op_en;
  logic [REG_W-1:0] iss_op_base;
  integer iss_op_lo;
  integer iss_op_hi;
  logic [CODE_W-1:0] iss_op_nf;
  integer iss_op_field_log;

  assign iss_fire  = s_iss_valid && s_iss_ready;
  assign issue_bad = check_q && err_valid[SRC_ISSUE];

  always_comb begin
    integer lo;
    integer hi;
    integer offset;
    integer step_log;
    integer inner;
    lo = body_lo(s_iss_vl, s_iss_vstart, s_iss_vd_eew, s_iss_vd_elem0);
    hi = body_hi(s_iss_vl, s_iss_vstart, s_iss_vd_eew, s_iss_vd_elem0, 1'b1);
    offset = int'(watch_word) - (int'(s_iss_vd_reg) << WPR_W);

    // the watched word lies in the body of one of the destination's fields
    step_log = field_log(s_iss_vsew, s_iss_vlmul, s_iss_vd_eew, s_iss_vd_elem0);
    inner = offset & ((1 << step_log) - 1);
    iss_writes = s_iss_vd_en && offset >= 0 && (offset >> step_log) <= int'(s_iss_nf) &&
        inner >= lo && inner < hi;

    iss_op_nf = '0;
    iss_op_field_log = WPR_W;
    if (watch_opnd == OPND_MASK) begin
      iss_op_en   = !s_iss_vm;
      iss_op_base = '0;
      iss_op_lo   = body_lo(s_iss_vl, s_iss_vstart, EEW_1, 1'b0);
      iss_op_hi   = body_hi(s_iss_vl, s_iss_vstart, EEW_1, 1'b0, 1'b0);
    end else begin
      iss_op_en = s_iss_src_en[watch_opnd] && !s_iss_src_xlane[watch_opnd];
      iss_op_base = s_iss_src_reg[watch_opnd*REG_W+:REG_W];
      iss_op_lo = body_lo(
        s_iss_vl,
        s_iss_vstart,
        s_iss_src_eew[watch_opnd*CODE_W+:CODE_W],
        s_iss_src_elem0[watch_opnd]
      );
      iss_op_hi = body_hi(
        s_iss_vl,
        s_iss_vstart,
        s_iss_src_eew[watch_opnd*CODE_W+:CODE_W],
        s_iss_src_elem0[watch_opnd],
        1'b0
      );
      if (watch_opnd == OPND_VS3) begin
        iss_op_nf = s_iss_nf;
        iss_op_field_log = field_log(
          s_iss_vsew,
          s_iss_vlmul,
          s_iss_src_eew[OPND_VS3*CODE_W+:CODE_W],
          s_iss_src_elem0[OPND_VS3]
        );
      end
    end
  end

  // A refused issue is known one cycle late, from its error report
  always_comb begin
    writes = writes_q;
    closed = closed_q;
    op_en  = op_en_q;
    if (issue_bad) begin
      writes[check_tag_q] = 1'b0;
      closed[check_tag_q] = 1'b1;
      if (check_tag_q == watch_tag) begin
        op_en = 1'b0;
      end
    end
  end

  // WRITES ACCEPTED INTO THE BANK QUEUES
  logic [NSLOT-1:0] accept_now;
  logic [NSLOT-1:0] close_now;

  always_comb begin
    logic [ TAG_W-1:0] tag;
    logic [FULL_W-1:0] full;
    accept_now = '0;
    close_now  = '0;
    hit_count  = '0;
    for (int p = 0; p < NW; p++) begin
      tag = wr_tag[p*TAG_W+:TAG_W];
      full = full_word(vd_reg_q[tag], wr_group[p*GRP_W+:GRP_W]);
      wr_take[p] = wr_req[p] && wr_accept[p];
      wr_hit[p] = wr_take[p] && full == watch_full;
      wr_bank_model[p*BANK_W+:BANK_W] = map_bank(WORD_W'(full));
      if (wr_hit[p]) begin
        accept_now[tag] = 1'b1;
        close_now[tag] = close_now[tag] | wr_last[p];
        hit_count = hit_count + 1'b1;
      end
    end
    for (int e = 0; e < TB_DEPTH; e++) begin
      tag = tb_tag[e*TAG_W+:TAG_W];
      full = full_word(vd_reg_q[tag], tb_group[e*GRP_W+:GRP_W]);
      tb_hit[e] = tb_leave[e] && full == watch_full;
      tb_bank_model[e*BANK_W+:BANK_W] = map_bank(WORD_W'(full));
      if (tb_hit[e]) begin
        accept_now[tag] = 1'b1;
        close_now[tag] = close_now[tag] | tb_last[e];
        hit_count = hit_count + 1'b1;
      end
    end
  end

  // READS GRANTED
  logic [NR-1:0] rd_take;
  logic [NR-1:0] rd_watch;
  logic [NR-1:0] rd_watch_hit;
  logic [NR-1:0] rd_watch_order;

  always_comb begin
    logic [GRP_W-1:0] group;
    for (int p = 0; p < NR; p++) begin
      group = rd_group[p*GRP_W+:GRP_W];
      rd_take[p] = rd_req[p] && rd_grant[p];
      rd_watch[p] = rd_take[p] && rd_tag[p*TAG_W+:TAG_W] == watch_tag &&
          rd_opnd[p*OPND_W+:OPND_W] == watch_opnd;
      rd_watch_hit[p] = rd_watch[p] && full_word(op_base_q, group) == watch_full;
      rd_watch_order[p] = op_en &&
          PTR_W'(group) == (PTR_W'(op_field_q) << op_field_log_q) + op_next_q &&
          op_next_q < op_hi_q;
    end
  end

  // HAZARD VIOLATIONS
  logic read_raw_bad;
  logic read_war_bad;
  logic write_waw_bad;
  logic write_war_bad;
  logic write_open_bad;
  logic op_pending;

  always_comb begin
    logic [FULL_W-1:0] offset;
    offset = watch_full - full_word(op_base_q, '0);
    op_pending = inflight_q[watch_tag] && op_en && op_base_q <= REG_W'(watch_word >> WPR_W) &&
        op_next_q < op_hi_q && PTR_W'(offset) >= op_next_q && PTR_W'(offset) < op_end_q &&
        offset < FULL_W'(NGRP);

    read_raw_bad = 1'b0;
    read_war_bad = 1'b0;
    if (|rd_watch_hit) begin
      for (int s = 0; s < NSLOT; s++) begin
        if (inflight_q[s] && older(expected_q, TAG_W'(s), watch_tag) && writes[s] && !closed[s]) begin
          read_raw_bad = 1'b1;
        end
        if (inflight_q[s] && older(expected_q, watch_tag, TAG_W'(s)) && (accepted_q[s] || accept_now[s])) begin
          read_war_bad = 1'b1;
        end
      end
    end

    write_waw_bad  = 1'b0;
    write_war_bad  = 1'b0;
    write_open_bad = 1'b0;
    for (int a = 0; a < NSLOT; a++) begin
      if (accept_now[a]) begin
        for (int s = 0; s < NSLOT; s++) begin
          if (inflight_q[s] && older(expected_q, TAG_W'(s), TAG_W'(a)) && writes[s] && !closed[s]) begin
            write_waw_bad = 1'b1;
          end
        end
        if (op_pending && older(expected_q, watch_tag, TAG_W'(a))) begin
          write_war_bad = 1'b1;
        end
        if (!writes[a] || closed[a]) begin
          write_open_bad = 1'b1;
        end
      end
    end
  end

  // COMMIT MODEL
  logic commit_ok;

  always_comb begin
    commit_ok = s_cmt_valid && inflight_q[s_cmt_tag] && !committed_q[s_cmt_tag];
    for (int s = 0; s < NSLOT; s++) begin
      if (inflight_q[s] && !committed_q[s] && older(expected_q, TAG_W'(s), s_cmt_tag)) begin
        commit_ok = 1'b0;
      end
    end
  end


  // SHADOW UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_q <= '0;
      inflight_q <= '0;
      seg_q <= '0;
      committed_q <= '0;
      writes_q <= '0;
      closed_q <= '1;
      accepted_q <= '0;
      check_q <= 1'b0;
      op_en_q <= 1'b0;
    end else begin
      inflight_q <= inflight_q & ~retire;
      if (commit_ok) begin
        committed_q[s_cmt_tag] <= 1'b1;
      end
      writes_q   <= writes;
      closed_q   <= closed | close_now;
      accepted_q <= accepted_q | accept_now;
      op_en_q    <= op_en;
      check_q    <= iss_fire;
      if (iss_fire) begin
        expected_q <= expected_q + 1'b1;
        check_tag_q <= expected_q;
        inflight_q[expected_q] <= 1'b1;
        committed_q[expected_q] <= 1'b0;
        writes_q[expected_q] <= iss_writes;
        closed_q[expected_q] <= !iss_writes;
        accepted_q[expected_q] <= 1'b0;
        vd_reg_q[expected_q] <= s_iss_vd_reg;
        seg_q[expected_q] <= s_iss_nf != '0;
        if (expected_q == watch_tag) begin
          op_en_q   <= iss_op_en;
          op_base_q <= iss_op_base;
          op_next_q <= PTR_W'(iss_op_lo);
          op_hi_q   <= PTR_W'(iss_op_hi);
          op_nf_q <= iss_op_nf;
          op_field_q <= '0;
          op_field_log_q <= (CODE_W + 1)'(iss_op_field_log);
          op_end_q <= PTR_W'((int'(iss_op_nf) << iss_op_field_log) + iss_op_hi);
        end
      end

      // g pointer and field of the next read
      if (|rd_watch) begin
        if (op_field_q == op_nf_q) begin
          op_field_q <= '0;
          op_next_q  <= op_next_q + 1'b1;
        end else begin
          op_field_q <= op_field_q + 1'b1;
        end
      end

      // The scoreboard frees the killed slots at the handshake, and the
      // shadow follows when the kill reaches the lanes. No issue is taken
      // in that cycle.
      if (kill_valid) begin
        inflight_q <= inflight_q & ~retire & ~kill_set;
        expected_q <= kill_tag;
      end
    end
  end

  // HAZARDS
  // The proof checks the reads of each cycle in that cycle, so that its
  // induction step needs no extra cycle for the sampled form.
`ifdef FORMAL
  always @* begin
    if (rst_n) begin
      a_read_raw : assert (!read_raw_bad);
      a_read_war : assert (!read_war_bad);
    end
  end
`else
  a_read_raw :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !read_raw_bad);
  a_read_war :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !read_war_bad);
`endif
  a_write_waw :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !write_waw_bad);
  a_write_war :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !write_war_bad);
  a_write_open :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !write_open_bad);

  // READ ORDER
  a_read_order :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF (rd_watch & ~rd_watch_order) == '0);
  a_read_once :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF (rd_watch & (rd_watch - 1'b1)) == '0);
  a_issue_free_slot :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !iss_fire || !inflight_q[expected_q]);

  // AUXILIARY INVARIANTS
  // The step of the induction needs the shadow tied to the slot registers.
  // They hold for every watched choice, so the simulations check them too.
  // The proof runs with one field, so the body, destination and operand
  // invariants are stated for slots issued with one field and skip the rest.
  logic [TAG_W+OPND_W-1:0] watch_op;
  logic aux_slots;
  logic aux_age;
  logic aux_body;
  logic aux_dest;
  logic aux_operand;
  logic aux_ready;
  logic aux_war;
  logic aux_buffer;

  assign watch_op = {watch_tag, watch_opnd};

  function automatic logic [WORD_W-1:0] wrap_word(input logic [REG_W-1:0] base,
                                                  input logic [PTR_W-1:0] group);
    wrap_word = WORD_W'((FULL_W'(base) << WPR_W) + FULL_W'(group));
  endfunction

  // Kill in flight: the slots are freed, the shadow follows a cycle later
  always_comb begin
    if (kill_valid) begin
      aux_slots = slot_valid == (inflight_q & ~kill_set) && slot_expected == kill_tag &&
          inflight_q[kill_tag];
      for (int s = 0; s < NSLOT; s++) begin
        if (inflight_q[s] && kill_set[s] == older(expected_q, TAG_W'(s), kill_tag)) begin
          aux_slots = 1'b0;
        end
      end
    end else begin
      aux_slots = slot_valid == inflight_q && slot_expected == expected_q;
    end
    if ((slot_committed & slot_valid) != (committed_q & slot_valid)) begin
      aux_slots = 1'b0;
    end
  end

  // Age order: head is in flight, every slot in flight lies between head
  // and the expected tag, and commits come oldest first
  always_comb begin
    aux_age = slot_valid == '0 || slot_valid[head_tag];
    for (int s = 0; s < NSLOT; s++) begin
      for (int t = 0; t < NSLOT; t++) begin
        if (inflight_q[s] && inflight_q[t] && older(expected_q, TAG_W'(s), TAG_W'(t)) &&
            committed_q[t] && !committed_q[s]) begin
          aux_age = 1'b0;
        end
      end
      if (slot_valid[s] && slot_expected != head_tag &&
          TAG_W'(TAG_W'(s) - head_tag) >= TAG_W'(slot_expected - head_tag)) begin
        aux_age = 1'b0;
      end
      if (inflight_q[s] && expected_q != head_tag &&
          TAG_W'(TAG_W'(s) - head_tag) >= TAG_W'(expected_q - head_tag)) begin
        aux_age = 1'b0;
      end
    end
  end

  // Closed flags: every group outside the body is closed, and a body stays
  // inside the register file
  always_comb begin
    logic [REG_W-1:0] base;
    logic [PTR_W-1:0] lo;
    logic [PTR_W-1:0] hi;
    aux_body = 1'b1;
    for (int s = 0; s < NSLOT; s++) begin
      base = vd_base[s*REG_W+:REG_W];
      lo = vd_lo[s*PTR_W+:PTR_W];
      hi = vd_hi[s*PTR_W+:PTR_W];
      if (slot_valid[s] && !seg_q[s] && vd_en[s] && lo < hi &&
          (FULL_W'(base) << WPR_W) + FULL_W'(hi) > FULL_W'(NWORD)) begin
        aux_body = 1'b0;
      end
      for (int g = 0; g < NGRP; g++) begin
        if (slot_valid[s] && !seg_q[s] && !vd_closed[s*NGRP+g] &&
            !(vd_en[s] && g >= lo && g < hi)) begin
          aux_body = 1'b0;
        end
      end
    end
  end

  // Watched word in every destination: the shadow's writers and closed bits
  always_comb begin
    logic [REG_W-1:0] base;
    logic [FULL_W-1:0] offset;
    logic in_body;
    aux_dest = 1'b1;
    for (int s = 0; s < NSLOT; s++) begin
      base = vd_base[s*REG_W+:REG_W];
      offset = watch_full - (FULL_W'(base) << WPR_W);
      in_body = vd_en[s] && watch_full >= (FULL_W'(base) << WPR_W) &&
          offset >= FULL_W'(vd_lo[s*PTR_W+:PTR_W]) && offset < FULL_W'(vd_hi[s*PTR_W+:PTR_W]);
      if (inflight_q[s] && !seg_q[s] && (vd_reg_q[s] != base || writes[s] != in_body ||
                            (in_body && closed[s] != vd_closed[s*NGRP+GRP_W'(offset)]) ||
                            (!in_body && !closed[s]))) begin
        aux_dest = 1'b0;
      end
    end
  end

  // Watched operand: its pointer, range and cached maps and flags
  always_comb begin
    aux_operand = 1'b1;
    if (inflight_q[watch_tag] && op_en_all[watch_op] != op_en) begin
      aux_operand = 1'b0;
    end
    if (inflight_q[watch_tag] && op_en && op_nf_q == '0) begin
      if (op_base_all[watch_op*REG_W+:REG_W] != op_base_q ||
          op_ptr_all[watch_op*PTR_W+:PTR_W] != op_next_q ||
          op_hi_all[watch_op*PTR_W+:PTR_W] != op_hi_q || op_next_q > op_hi_q ||
          (FULL_W'(op_base_q) << WPR_W) + FULL_W'(op_hi_q) > FULL_W'(NWORD) ||
          op_end_all[watch_op] != (op_next_q >= op_hi_q)) begin
        aux_operand = 1'b0;
      end
      if (op_next_q < op_hi_q &&
          op_word_all[watch_op*WORD_W+:WORD_W] != wrap_word(op_base_q, op_next_q)) begin
        aux_operand = 1'b0;
      end
      if (op_next_q + 1'b1 < op_hi_q &&
          op_after_all[watch_op*WORD_W+:WORD_W] != wrap_word(op_base_q, op_next_q + 1'b1)) begin
        aux_operand = 1'b0;
      end
    end
  end

  // Ready flags of every operand: no older slot in flight has the next word
  // open. This is the scoreboard's own check a cycle later, so the step
  // needs no watched choice for it.
  always_comb begin
    logic [TAG_W-1:0] tag;
    logic [WORD_W-1:0] offset;
    aux_ready = 1'b1;
    for (int i = 0; i < NOPS; i++) begin
      tag = TAG_W'(i / NOPND);
      if (inflight_q[tag] && op_en_all[i] && op_ready_all[i] &&
          op_ptr_all[i*PTR_W+:PTR_W] < op_hi_all[i*PTR_W+:PTR_W]) begin
        for (int s = 0; s < NSLOT; s++) begin
          offset = op_word_all[i*WORD_W+:WORD_W] -
              WORD_W'(FULL_W'(vd_base[s*REG_W+:REG_W]) << WPR_W);
          if (inflight_q[s] && older(expected_q, TAG_W'(s), tag) &&
              FULL_W'(offset) < FULL_W'(NGRP) && !vd_closed[s*NGRP+GRP_W'(offset)]) begin
            aux_ready = 1'b0;
          end
        end
      end
    end
  end

  // No younger writer took the watched word while the operand still reads it
  always_comb begin
    aux_war = 1'b1;
    for (int s = 0; s < NSLOT; s++) begin
      if (op_pending && inflight_q[s] && older(expected_q, watch_tag, TAG_W'(s)) && accepted_q[s]) begin
        aux_war = 1'b0;
      end
    end
  end

  // Buffer entries: inside their destination body, and no clear flag on a
  // younger return of the watched word while the operand still reads it
  always_comb begin
    logic [TAG_W-1:0] tag;
    logic [GRP_W-1:0] group;
    aux_buffer = 1'b1;
    for (int e = 0; e < TB_DEPTH; e++) begin
      tag   = tb_tag[e*TAG_W+:TAG_W];
      group = tb_group[e*GRP_W+:GRP_W];
      if (tb_valid[e] && inflight_q[tag] &&
          !(vd_en[tag] && PTR_W'(group) >= vd_lo[tag*PTR_W+:PTR_W] &&
            PTR_W'(group) < vd_hi[tag*PTR_W+:PTR_W])) begin
        aux_buffer = 1'b0;
      end
      if (tb_valid[e] && tb_flag[e] && inflight_q[tag] && older(expected_q, watch_tag, tag) &&
          op_pending && full_word(vd_reg_q[tag], group) == watch_full) begin
        aux_buffer = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always @* begin
    if (rst_n) begin
      a_aux_slots : assert (aux_slots);
      a_aux_age : assert (aux_age);
      a_aux_body : assert (aux_body);
      a_aux_dest : assert (aux_dest);
      a_aux_operand : assert (aux_operand);
      a_aux_ready : assert (aux_ready);
      a_aux_war : assert (aux_war);
      a_aux_buffer : assert (aux_buffer);
    end
  end
`else
  a_aux_slots :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_slots);
  a_aux_age :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_age);
  a_aux_body :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_body);
  a_aux_dest :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_dest);
  a_aux_operand :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_operand);
  a_aux_ready :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_ready);
  a_aux_war :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_war);
  a_aux_buffer :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_buffer);
`endif

  // REACHED EVENTS
  logic read_after_writer;

  always_comb begin
    read_after_writer = 1'b0;
    for (int s = 0; s < NSLOT; s++) begin
      if (|rd_watch_hit && inflight_q[s] && older(expected_q, TAG_W'(s), watch_tag) && writes[s]) begin
        read_after_writer = 1'b1;
      end
    end
  end

  c_read_after_writer :
  cover property (@(posedge clk) disable iff `DVR_PROPS_OFF read_after_writer);

endmodule


module dvr_formal_props #(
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
    s_iss_vsew,
    s_iss_vlmul,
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
    s_cmt_valid,
    s_cmt_tag,
    kill_valid,
    kill_tag,
    kill_set,
    s_rd_ready,
    s_rd_tag,
    s_rd_opnd,
    s_rd_group,
    m_rd_valid,
    m_rd_err,
    wr_tag,
    wr_group,
    wr_data,
    s_ld_tag,
    s_ld_group,
    s_ld_data,
    m_err_valid,
    rd_req,
    rd_drop,
    rd_late,
    wr_req,
    wr_accept,
    wr_be,
    ld_push,
    ld_be,
    tb_leave,
    tb_tag,
    tb_group,
    tb_last
);
  `include "dvr_defs.vh"

  localparam integer CODE_W = 3;
  localparam integer ISS_SRCS = 3;
  localparam integer LANE_BITS = 8 * LANE_BYTES;
  localparam integer PTR_W = GRP_W + 1;
  localparam integer WPR_W = (WPR > 1) ? $clog2(WPR) : 0;
  localparam integer BANK_LOG = $clog2(BANKS);
  localparam integer SKEW_SHIFT = (BANK_LOG > WPR_W) ? BANK_LOG - WPR_W : 0;
  localparam integer FULL_W = REG_W + WPR_W + PTR_W + 1;  // word address without wrap
  localparam integer CNT_W = 4;
  localparam integer WAIT_W = 4;
  localparam integer PROGRESS_LIMIT = 2 * NR;

  input logic clk;
  input logic rst_n;
  input logic s_iss_valid;
  input logic s_iss_ready;
  input logic [CODE_W-1:0] s_iss_vsew;
  input logic [CODE_W-1:0] s_iss_vlmul;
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
  input logic [CODE_W-1:0] s_iss_nf;  // fields less one of vd and vs3
  input logic s_cmt_valid;
  input logic [TAG_W-1:0] s_cmt_tag;
  input logic kill_valid;  // accepted kill, one cycle after its handshake
  input logic [TAG_W-1:0] kill_tag;
  input logic [NSLOT-1:0] kill_set;
  input logic [NR-1:0] s_rd_ready;
  input logic [NR*TAG_W-1:0] s_rd_tag;
  input logic [NR*OPND_W-1:0] s_rd_opnd;
  input logic [NR*GRP_W-1:0] s_rd_group;
  input logic [NR-1:0] m_rd_valid;
  input logic [NR-1:0] m_rd_err;
  input logic [NW*TAG_W-1:0] wr_tag;  // writes offered by the port stages
  input logic [NW*GRP_W-1:0] wr_group;
  input logic [NW*DLEN-1:0] wr_data;
  input logic [TAG_W-1:0] s_ld_tag;
  input logic [GRP_W-1:0] s_ld_group;
  input logic [DLEN-1:0] s_ld_data;
  input logic [NSRC-1:0] m_err_valid;
  input logic [NR-1:0] rd_req;
  input logic [NR-1:0] rd_drop;
  input logic [NR-1:0] rd_late;  // arbitrated, then refused
  input logic [NW-1:0] wr_req;
  input logic [NW-1:0] wr_accept;
  input logic [NW*DBYTES-1:0] wr_be;
  input logic ld_push;
  input logic [DBYTES-1:0] ld_be;
  input logic [TB_DEPTH-1:0] tb_leave;
  input logic [TB_DEPTH*TAG_W-1:0] tb_tag;
  input logic [TB_DEPTH*GRP_W-1:0] tb_group;
  input logic [TB_DEPTH-1:0] tb_last;

  // DESIGN STATE
  // Lane 0 stands for every lane, since the top checker holds them equal.
  logic [NSLOT-1:0] valid_reg;
  logic [NSLOT-1:0] committed_reg;
  logic [TAG_W-1:0] expected_reg;
  logic [NSLOT-1:0] retire;
  logic [NW-1:0] wr_last;
  logic [BANKS-1:0] bank_wr_en;
  logic [BANKS*ROW_W-1:0] bank_wr_row;
  logic [BANKS*LANE_BITS-1:0] bank_wr_data;
  logic [BANKS*LANE_BYTES-1:0] bank_wr_be;
  logic [TB_DEPTH*LANE_BITS-1:0] tb_data;
  logic [TB_DEPTH*LANE_BYTES-1:0] tb_be;

  assign valid_reg = u_chain.valid_reg;
  assign committed_reg = u_chain.committed_reg;
  assign expected_reg = u_chain.expected_reg;
  assign retire = u_chain.retire;
  assign wr_last = u_chain.wr_last;
  assign bank_wr_en = g_lane[0].u_lane.bank_wr_en;
  assign bank_wr_row = g_lane[0].u_lane.bank_wr_row;
  assign bank_wr_data = g_lane[0].u_lane.bank_wr_data;
  assign bank_wr_be = g_lane[0].u_lane.bank_wr_be;
  assign tb_data = g_lane[0].u_lane.u_wrbuf.tb_data_reg;
  assign tb_be = g_lane[0].u_lane.u_wrbuf.tb_be_reg;

  // WATCHED WORD, OPERAND AND LOAD GROUP
  // Drawn at every reset. The proofs of the units leave their own watched
  // choices free and constant, so a property shown for one holds for all.
  logic [WORD_W-1:0] watch_word;
  logic [TAG_W-1:0] watch_tag;
  logic [OPND_W-1:0] watch_opnd;
  logic [TAG_W-1:0] watch_ld_tag;
  logic [GRP_W-1:0] watch_ld_group;
  logic pick_write;
  logic pick_load;

  // A private generator keeps the stimulus of the testbench unchanged
  logic [31:0] lfsr_q = 32'h1;
  logic [31:0] lfsr_next;

  assign lfsr_next = {lfsr_q[30:0], lfsr_q[31] ^ lfsr_q[21] ^ lfsr_q[1] ^ lfsr_q[0]};

  always @(posedge clk) begin
    lfsr_q <= lfsr_next;
    if (!rst_n) begin
      watch_word <= WORD_W'(lfsr_q);
      watch_tag <= TAG_W'(lfsr_q >> 8);
      watch_opnd <= OPND_W'(lfsr_q >> 12);
      watch_ld_tag <= TAG_W'(lfsr_q >> 16);
      watch_ld_group <= GRP_W'(lfsr_q >> 20);
    end
    pick_write <= lfsr_q[3];
    pick_load  <= lfsr_q[7];
  end

  // SLOTS, HAZARDS AND READ ORDER
  logic [TAG_W-1:0] expected_q;
  logic [NSLOT-1:0] inflight_q;
  logic [NSLOT-1:0] committed_q;
  logic [NSLOT-1:0] writes;
  logic [NSLOT-1:0] closed;
  logic op_en;
  logic [PTR_W-1:0] op_next_q;
  logic [PTR_W-1:0] op_hi_q;
  logic iss_fire;
  logic [NW-1:0] wr_take;
  logic [NW-1:0] wr_hit;
  logic [NW*BANK_W-1:0] wr_bank_model;
  logic [TB_DEPTH-1:0] tb_hit;
  logic [TB_DEPTH*BANK_W-1:0] tb_bank_model;
  logic [CNT_W-1:0] hit_count;
  logic [BANK_W-1:0] watch_bank;
  logic [ROW_W-1:0] watch_row;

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
      .s_iss_nf(s_iss_nf),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_tag(s_cmt_tag),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_set(kill_set),
      .err_valid(m_err_valid),
      .rd_req(rd_req & ~rd_late),
      .rd_grant(s_rd_ready),
      .rd_tag(s_rd_tag),
      .rd_opnd(s_rd_opnd),
      .rd_group(s_rd_group),
      .wr_req(wr_req),
      .wr_accept(wr_accept),
      .wr_tag(wr_tag),
      .wr_group(wr_group),
      .wr_last(wr_last),
      .tb_leave(tb_leave),
      .tb_tag(tb_tag),
      .tb_group(tb_group),
      .tb_last(tb_last),
      .retire(retire),
      .tb_valid(u_chain.tb_valid),
      .tb_flag(u_chain.tb_flag),
      .head_tag(u_chain.head_tag),
      .slot_expected(expected_reg),
      .slot_valid(valid_reg),
      .slot_committed(committed_reg),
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
      .writes(writes),
      .closed(closed),
      .op_en(op_en),
      .op_next_q(op_next_q),
      .op_hi_q(op_hi_q),
      .iss_fire(iss_fire),
      .wr_take(wr_take),
      .wr_hit(wr_hit),
      .wr_bank_model(wr_bank_model),
      .tb_hit(tb_hit),
      .tb_bank_model(tb_bank_model),
      .hit_count(hit_count),
      .watch_bank(watch_bank),
      .watch_row(watch_row)
  );

  logic [NR-1:0] rd_take;

  assign rd_take = rd_req & ~rd_late & s_rd_ready;

  // WATCHED QUEUE WRITE
  // One write of the watched word is picked at random when it is accepted.
  // The bank queue is first in first out, so it must be the bank write to
  // that row that comes after the ones already queued for it.
  logic bank_hit;
  logic [CNT_W-1:0] queued_q;  // writes of the watched word accepted, not yet in the bank
  logic write_valid_q;
  logic [TAG_W-1:0] write_tag_q;
  logic [CNT_W-1:0] write_ahead_q;
  logic [CNT_W-1:0] write_age_q;
  logic [LANE_BITS-1:0] write_data_q;
  logic [LANE_BYTES-1:0] write_be_q;
  logic write_pick;
  logic [TAG_W-1:0] pick_tag;
  logic [LANE_BITS-1:0] pick_data;
  logic [LANE_BYTES-1:0] pick_be;
  logic [LANE_BITS-1:0] bank_data;
  logic [LANE_BYTES-1:0] bank_be;
  logic [LANE_BITS-1:0] write_mask;

  // A restore also writes the bank, ahead of the queue head, and is no queued
  // write. The head can wait for its save or behind a restore, so the latency
  // bound counts the queue's pops, not cycles.
  logic [BANKS-1:0] restore_take;
  logic [BANKS-1:0] queue_pop;
  logic killed_q;  // a rollback has dropped queued writes since reset

  assign restore_take = g_lane[0].u_lane.u_wrbuf.restore_valid &
      g_lane[0].u_lane.u_wrbuf.restore_ready;
  assign queue_pop = g_lane[0].u_lane.u_wrbuf.wq_pop;
  assign bank_hit = bank_wr_en[watch_bank] && !restore_take[watch_bank] &&
      bank_wr_row[watch_bank*ROW_W+:ROW_W] == watch_row;
  assign bank_data = bank_wr_data[watch_bank*LANE_BITS+:LANE_BITS];
  assign bank_be = bank_wr_be[watch_bank*LANE_BYTES+:LANE_BYTES];
  // The watched queue write and load return stop at the first rollback,
  // since the watch keeps no count of the entries a kill drops.
  assign write_pick = pick_write && !killed_q && !write_valid_q && (|wr_hit || |tb_hit);

  always_comb begin
    pick_tag  = '0;
    pick_data = '0;
    pick_be   = '0;
    for (int e = 0; e < TB_DEPTH; e++) begin
      if (tb_hit[e]) begin
        pick_tag  = tb_tag[e*TAG_W+:TAG_W];
        pick_data = tb_data[e*LANE_BITS+:LANE_BITS];
        pick_be   = tb_be[e*LANE_BYTES+:LANE_BYTES];
      end
    end
    for (int p = NW - 1; p >= 0; p--) begin
      if (wr_hit[p]) begin
        pick_tag  = wr_tag[p*TAG_W+:TAG_W];
        pick_data = wr_data[p*DLEN+:LANE_BITS];
        pick_be   = wr_be[p*DBYTES+:LANE_BYTES];
      end
    end
    for (int k = 0; k < LANE_BYTES; k++) begin
      write_mask[k*8+:8] = {8{write_be_q[k]}};
    end
  end

  // WATCHED LOAD RETURN
  // Returns of one (tag, group) leave the transfer buffer in arrival order.
  logic load_push;
  logic load_leave;
  logic [CNT_W-1:0] held_q;  // returns of the watched group in the buffer
  logic load_valid_q;
  logic [CNT_W-1:0] load_ahead_q;
  logic [LANE_BITS-1:0] load_data_q;
  logic [LANE_BYTES-1:0] load_be_q;
  logic load_pick;
  logic [LANE_BITS-1:0] load_mask;
  logic [LANE_BITS-1:0] leave_data;
  logic [LANE_BYTES-1:0] leave_be;

  assign load_push = ld_push && s_ld_tag == watch_ld_tag && s_ld_group == watch_ld_group;
  assign load_pick = pick_load && !killed_q && !load_valid_q && load_push;

  // Returns of one group share a bank, so at most one of them leaves per cycle
  always_comb begin
    load_leave = 1'b0;
    leave_data = '0;
    leave_be   = '0;
    for (int e = 0; e < TB_DEPTH; e++) begin
      if (tb_leave[e] && tb_tag[e*TAG_W+:TAG_W] == watch_ld_tag &&
          tb_group[e*GRP_W+:GRP_W] == watch_ld_group) begin
        load_leave = 1'b1;
        leave_data = tb_data[e*LANE_BITS+:LANE_BITS];
        leave_be   = tb_be[e*LANE_BYTES+:LANE_BYTES];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < LANE_BYTES; k++) begin
      load_mask[k*8+:8] = {8{load_be_q[k]}};
    end
  end

  // READ RESPONSES AND WAITS
  logic [NR-1:0] grant_d1_q;
  logic [NR-1:0] grant_d2_q;
  logic [NR-1:0] grant_d3_q;
  logic [NR-1:0] drop_d1_q;
  logic [NR-1:0] drop_d2_q;
  logic [NR-1:0] drop_d3_q;
  logic [NR*TAG_W-1:0] rd_tag_d1_q;
  logic [NR-1:0] tag_killed_d1;  // a refusal in its tag's kill cycle comes back without a report

  always_comb begin
    for (int p = 0; p < NR; p++) tag_killed_d1[p] = kill_set[rd_tag_d1_q[p*TAG_W+:TAG_W]];
  end

  logic [NR*WAIT_W-1:0] wait_q;
  logic [NR-1:0] rd_waiting;

  assign rd_waiting = rd_req & ~s_rd_ready;

  // SHADOW UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
      write_valid_q <= 1'b0;
      killed_q <= 1'b0;
      held_q <= '0;
      load_valid_q <= 1'b0;
      grant_d1_q <= '0;
      grant_d2_q <= '0;
      grant_d3_q <= '0;
      drop_d1_q <= '0;
      drop_d2_q <= '0;
      drop_d3_q <= '0;
      wait_q <= '0;
    end else begin
      // Watched queue write
      queued_q <= queued_q + hit_count - CNT_W'(bank_hit);
      if (write_pick) begin
        write_valid_q <= 1'b1;
        write_tag_q <= pick_tag;
        write_ahead_q <= queued_q - CNT_W'(bank_hit);
        write_age_q <= CNT_W'(1);
        write_data_q <= pick_data;
        write_be_q <= pick_be;
      end else if (write_valid_q) begin
        write_age_q <= write_age_q + CNT_W'(queue_pop[watch_bank]);
        if (bank_hit) begin
          if (write_ahead_q == '0) begin
            write_valid_q <= 1'b0;
          end
          write_ahead_q <= write_ahead_q - 1'b1;
        end
      end

      // Watched load return
      held_q <= held_q + CNT_W'(load_push) - CNT_W'(load_leave);
      if (load_pick) begin
        load_valid_q <= 1'b1;
        load_ahead_q <= held_q - CNT_W'(load_leave);
        load_data_q  <= s_ld_data[LANE_BITS-1:0];
        load_be_q    <= ld_be[LANE_BYTES-1:0];
      end else if (load_valid_q && load_leave) begin
        if (load_ahead_q == '0) begin
          load_valid_q <= 1'b0;
        end
        load_ahead_q <= load_ahead_q - 1'b1;
      end

      if (kill_valid) begin
        killed_q <= 1'b1;
        write_valid_q <= 1'b0;
        load_valid_q <= 1'b0;
      end

      // Responses and waits
      grant_d1_q <= s_rd_ready;
      grant_d2_q <= grant_d1_q;
      grant_d3_q <= grant_d2_q;
      drop_d1_q  <= (rd_drop | rd_late) & s_rd_ready;
      rd_tag_d1_q <= s_rd_tag;
      drop_d2_q  <= drop_d1_q & ~tag_killed_d1;
      drop_d3_q  <= drop_d2_q;
      for (int p = 0; p < NR; p++) begin
        if (!rd_waiting[p]) begin
          wait_q[p*WAIT_W+:WAIT_W] <= '0;
        end else if (wait_q[p*WAIT_W+:WAIT_W] != '1) begin
          wait_q[p*WAIT_W+:WAIT_W] <= wait_q[p*WAIT_W+:WAIT_W] + 1'b1;
        end
      end
    end
  end

  // SLOT LIFE
  logic retire_bad;

  always_comb begin
    retire_bad = 1'b0;
    for (int t = 0; t < NSLOT; t++) begin
      if (retire[t]) begin
        if (!committed_q[t] || (writes[t] && !closed[t])) begin
          retire_bad = 1'b1;
        end
        if (TAG_W'(t) == watch_tag && op_en && op_next_q < op_hi_q) begin
          retire_bad = 1'b1;
        end
        if ((write_valid_q && write_tag_q == TAG_W'(t)) ||
            (load_valid_q && watch_ld_tag == TAG_W'(t))) begin
          retire_bad = 1'b1;
        end
      end
    end
  end

  // BANK OWNERSHIP
  logic bank_shared;

  always_comb begin
    logic [CNT_W-1:0] takers;
    bank_shared = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      takers = '0;
      for (int e = 0; e < TB_DEPTH; e++) begin
        takers = takers + CNT_W'(tb_leave[e] && tb_bank_model[e*BANK_W+:BANK_W] == BANK_W'(b));
      end
      for (int p = 0; p < NW; p++) begin
        takers = takers + CNT_W'(wr_take[p] && wr_bank_model[p*BANK_W+:BANK_W] == BANK_W'(b));
      end
      if (takers > CNT_W'(1)) begin
        bank_shared = 1'b1;
      end
    end
  end

  // DELIVERY
  a_rd_response :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF
      m_rd_valid == grant_d3_q && m_rd_err == drop_d3_q);
  a_queue_no_extra :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF killed_q || !bank_hit || queued_q != '0);
  a_queue_in_order :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF
      !(write_valid_q && bank_hit && write_ahead_q == '0) ||
      (bank_be == write_be_q && ((bank_data ^ write_data_q) & write_mask) == '0));
  a_queue_latency :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF
      !write_valid_q || write_age_q <= CNT_W'(WQ_DEPTH));
  a_buffer_no_extra :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF killed_q || !load_leave || held_q != '0);
  a_buffer_in_order :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF
      !(load_valid_q && load_leave && load_ahead_q == '0) ||
      (leave_be == load_be_q && ((leave_data ^ load_data_q) & load_mask) == '0));

  // PROGRESS
  for (genvar p = 0; p < NR; p++) begin : g_progress
    a_read_progress :
    assert property (@(posedge clk) disable iff `DVR_PROPS_OFF
        !rd_waiting[p] || wait_q[p*WAIT_W+:WAIT_W] < WAIT_W'(PROGRESS_LIMIT - 1));
  end

  // OWNERSHIP
  a_bank_one_write :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !bank_shared);
  a_retire_done :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !retire_bad);
  a_slots_match :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF
      kill_valid || (expected_reg == expected_q && valid_reg == inflight_q &&
      (committed_reg & valid_reg) == (committed_q & inflight_q)));

  // REACHED EVENTS
  logic [NR-1:0] read_waited;

  always_comb begin
    for (int p = 0; p < NR; p++) begin
      read_waited[p] = wait_q[p*WAIT_W+:WAIT_W] != '0;
    end
  end

  c_write_banked :
  cover property (@(posedge clk) disable iff `DVR_PROPS_OFF
      write_valid_q && bank_hit && write_ahead_q == '0 && write_age_q > CNT_W'(1));
  c_load_left :
  cover property (@(posedge clk) disable iff `DVR_PROPS_OFF
      load_valid_q && load_leave && load_ahead_q == '0);
  c_read_waited :
  cover property (@(posedge clk) disable iff `DVR_PROPS_OFF |(rd_take & read_waited));

endmodule

bind dvr_top dvr_formal_props #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_formal_props (.*);

module dvr_save_props #(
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
    cmt_valid,
    cmt_tag,
    kill_valid,
    kill_tag,
    kill_fault,
    kill_set,
    kill_group,
    kill_mask,
    save_tag,
    save_row,
    save_group,
    save_win,
    restore_valid,
    restore_row,
    restore_ready,
    live_reg,
    pend_reg,
    entry_tag_reg,
    entry_group_reg,
    entry_share_reg,
    entry_row_reg,
    read_valid_reg,
    read_tag_reg,
    read_group_reg,
    read_share_reg,
    read_row_reg,
    land_valid_reg,
    land_tag_reg,
    land_group_reg,
    land_share_reg,
    land_row_reg
);
  `include "dvr_defs.vh"

  localparam integer CNT_W = 4;
  localparam integer SUB_W = $clog2(NSUB);
  localparam integer SHARE = BANKS / NSUB;
  localparam integer SHARE_W = (SHARE > 1) ? $clog2(SHARE) : 1;

  input logic clk;
  input logic rst_n;
  input logic cmt_valid;
  input logic [TAG_W-1:0] cmt_tag;
  input logic kill_valid;
  input logic [TAG_W-1:0] kill_tag;
  input logic kill_fault;
  input logic [NSLOT-1:0] kill_set;
  input logic [GRP_W-1:0] kill_group;
  input logic [GRP_W-1:0] kill_mask;  // J to the group of its field
  input logic [BANKS*TAG_W-1:0] save_tag;
  input logic [BANKS*ROW_W-1:0] save_row;
  input logic [BANKS*GRP_W-1:0] save_group;
  input logic [BANKS-1:0] save_win;
  input logic [BANKS-1:0] restore_valid;
  input logic [BANKS*ROW_W-1:0] restore_row;
  input logic [BANKS-1:0] restore_ready;
  input logic [UNDO_DEPTH-1:0] live_reg;
  input logic [UNDO_DEPTH-1:0] pend_reg;
  input logic [UNDO_DEPTH*TAG_W-1:0] entry_tag_reg;
  input logic [UNDO_DEPTH*GRP_W-1:0] entry_group_reg;
  input logic [UNDO_DEPTH*SHARE_W-1:0] entry_share_reg;
  input logic [UNDO_DEPTH*ROW_W-1:0] entry_row_reg;
  input logic [NSUB-1:0] read_valid_reg;
  input logic [NSUB*TAG_W-1:0] read_tag_reg;
  input logic [NSUB*GRP_W-1:0] read_group_reg;
  input logic [NSUB*SHARE_W-1:0] read_share_reg;
  input logic [NSUB*ROW_W-1:0] read_row_reg;
  input logic [NSUB-1:0] land_valid_reg;
  input logic [NSUB*TAG_W-1:0] land_tag_reg;
  input logic [NSUB*GRP_W-1:0] land_group_reg;
  input logic [NSUB*SHARE_W-1:0] land_share_reg;
  input logic [NSUB*ROW_W-1:0] land_row_reg;

  // WATCHED GROUP
  logic [TAG_W-1:0] watch_tag;
  logic [GRP_W-1:0] watch_group;

`ifdef FORMAL
  assign watch_tag   = `DVR_HARNESS.watch_save_tag;
  assign watch_group = `DVR_HARNESS.watch_save_group;
`else
  logic [31:0] lfsr_q = 32'h5;

  always @(posedge clk) begin
    lfsr_q <= {lfsr_q[30:0], lfsr_q[31] ^ lfsr_q[21] ^ lfsr_q[1] ^ lfsr_q[0]};
    if (!rst_n) begin
      watch_tag   <= TAG_W'(lfsr_q);
      watch_group <= GRP_W'(lfsr_q >> 8);
    end
  end
`endif

  // SAVED COPIES
  // Entries, saves reading their bank and saves landing that hold the
  // watched group's old word, and where each one sits. A save on its way
  // counts as live, since a kill turns it pending only as it lands, in the
  // same cycle as the live entries.
  logic [BANKS-1:0] bank_q;  // bank and row of the watched save
  logic [ROW_W-1:0] row_q;
  logic [CNT_W-1:0] copies;
  logic copy_live;  // live entry or a save on its way
  logic copy_pending;
  logic copy_away;  // kept for another bank or row than the save's
  logic copy_read;  // a save reading its bank

  always_comb begin
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic hit;
    copies = '0;
    copy_live = 1'b0;
    copy_pending = 1'b0;
    copy_away = 1'b0;
    copy_read = 1'b0;
    for (int e = 0; e < UNDO_DEPTH; e++) begin
      hit = (live_reg[e] || pend_reg[e]) && entry_tag_reg[e*TAG_W+:TAG_W] == watch_tag &&
          entry_group_reg[e*GRP_W+:GRP_W] == watch_group;
      bank = BANK_W'((int'(entry_share_reg[e*SHARE_W+:SHARE_W]) << SUB_W) + e / SUB_DEPTH);
      row = entry_row_reg[e*ROW_W+:ROW_W];
      copies = copies + CNT_W'(hit);
      copy_live = copy_live | (hit && live_reg[e]);
      copy_pending = copy_pending | (hit && pend_reg[e]);
      copy_away = copy_away | (hit && (!bank_q[bank] || row != row_q));
    end
    for (int s = 0; s < NSUB; s++) begin
      hit = read_valid_reg[s] && read_tag_reg[s*TAG_W+:TAG_W] == watch_tag &&
          read_group_reg[s*GRP_W+:GRP_W] == watch_group;
      bank = BANK_W'((int'(read_share_reg[s*SHARE_W+:SHARE_W]) << SUB_W) + s);
      copies = copies + CNT_W'(hit);
      copy_live = copy_live | hit;
      copy_read = copy_read | hit;
      copy_away = copy_away | (hit && (!bank_q[bank] || read_row_reg[s*ROW_W+:ROW_W] != row_q));
      hit = land_valid_reg[s] && land_tag_reg[s*TAG_W+:TAG_W] == watch_tag &&
          land_group_reg[s*GRP_W+:GRP_W] == watch_group;
      bank = BANK_W'((int'(land_share_reg[s*SHARE_W+:SHARE_W]) << SUB_W) + s);
      copies = copies + CNT_W'(hit);
      copy_live = copy_live | hit;
      copy_away = copy_away | (hit && (!bank_q[bank] || land_row_reg[s*ROW_W+:ROW_W] != row_q));
    end
  end

  // SPECIFIED STATE
  // Saved from its win to the commit or rollback of its tag, then restoring
  // until its restore is taken. A fault frees the saves of the faulting
  // tag's groups that lie below the fault group inside their field. A save
  // that reads its bank in the kill cycle restores nothing, because its head
  // is dropped or trimmed in that cycle and never writes the old bytes.
  logic watch_win;
  logic watch_commit;
  logic watch_kill;
  logic watch_freed;
  logic won_q;  // the watched save won in the last cycle
  logic saved_q;
  logic restoring_q;
  logic restored_q;  // the watched row was restored in the last cycle

  always_comb begin
    watch_win = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (save_win[b] && save_tag[b*TAG_W+:TAG_W] == watch_tag &&
          save_group[b*GRP_W+:GRP_W] == watch_group) begin
        watch_win = 1'b1;
      end
    end
  end

  assign watch_commit = cmt_valid && cmt_tag == watch_tag;
  assign watch_kill = kill_valid && kill_set[watch_tag];
  assign watch_freed = kill_fault && kill_tag == watch_tag &&
      (watch_group & kill_mask) < kill_group;

  always @(posedge clk) begin
    if (!rst_n) begin
      won_q <= 1'b0;
      saved_q <= 1'b0;
      restoring_q <= 1'b0;
      restored_q <= 1'b0;
    end else begin
      won_q <= watch_win;
      restored_q <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (restore_valid[b] && restore_ready[b] && bank_q[b] &&
            restore_row[b*ROW_W+:ROW_W] == row_q) begin
          restored_q <= 1'b1;
        end
        if (save_win[b] && save_tag[b*TAG_W+:TAG_W] == watch_tag &&
            save_group[b*GRP_W+:GRP_W] == watch_group) begin
          bank_q <= BANKS'(1) << b;
          row_q  <= save_row[b*ROW_W+:ROW_W];
        end
      end
      if (watch_win) begin
        saved_q <= 1'b1;
      end
      if (watch_commit || watch_kill) begin
        saved_q <= 1'b0;
      end
      if (saved_q && watch_kill) begin
        restoring_q <= !watch_freed && !won_q;
      end
      if (restoring_q && copies == '0) begin
        restoring_q <= 1'b0;
      end
    end
  end

  a_save_single :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF copies <= CNT_W'(1));
  a_save_kept :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !saved_q || copies == CNT_W'(1));
  a_save_restored :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF
      !restoring_q || copies != '0 || restored_q);

  // Induction needs these as well
  a_save_placed :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF
      !(saved_q || restoring_q) || !copy_away);
  a_save_live :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !saved_q || !copy_pending);
  a_save_pending :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF !restoring_q || !copy_live);
  a_save_reading :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF won_q == copy_read);

  c_save_committed :
  cover property (@(posedge clk) disable iff `DVR_PROPS_OFF saved_q && watch_commit);
  c_save_restored :
  cover property (@(posedge clk) disable iff `DVR_PROPS_OFF restoring_q && restored_q);
`ifdef FORMAL
  // Proof harness only. In simulation the watched group is drawn at random,
  // and a kill in the one cycle its save is read is too rare to count on.
  c_save_dropped :
  cover property (@(posedge clk) disable iff `DVR_PROPS_OFF saved_q && won_q && watch_kill);
`endif

endmodule

bind dvr_undo dvr_save_props #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_save_props (.*);

// Write port stage entries, for the ordering proof: arrival order is a strict
// total order, and a checked entry of a tag in flight holds a body group of
// its destination and that group's word.
module dvr_order_entry_props #(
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
    valid,
    vd_en,
    vd_base,
    vd_lo,
    vd_hi,
    ent_valid_reg,
    ent_before_reg,
    ent_tag_reg,
    ent_group_reg,
    ent_code_reg,
    ent_word_reg
);
  `include "dvr_defs.vh"

  localparam integer PTR_W = GRP_W + 1;
  localparam integer WPR_W = (WPR > 1) ? $clog2(WPR) : 0;
  localparam integer NENT = 4;  // the port stage's entries
  localparam integer FULL_W = REG_W + WPR_W + PTR_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [NSLOT-1:0] valid;
  input logic [NSLOT-1:0] vd_en;
  input logic [NSLOT*REG_W-1:0] vd_base;
  input logic [NSLOT*PTR_W-1:0] vd_lo;
  input logic [NSLOT*PTR_W-1:0] vd_hi;
  input logic [NENT-1:0] ent_valid_reg;
  input logic [NENT*NENT-1:0] ent_before_reg;
  input logic [NENT*TAG_W-1:0] ent_tag_reg;
  input logic [NENT*GRP_W-1:0] ent_group_reg;
  input logic [NENT*ERR_W-1:0] ent_code_reg;
  input logic [NENT*WORD_W-1:0] ent_word_reg;

  logic aux_entry;
  logic aux_arrival;

  always_comb begin
    aux_arrival = 1'b1;
    for (int e = 0; e < NENT; e++) begin
      for (int f = 0; f < NENT; f++) begin
        if (ent_valid_reg[e] && ent_valid_reg[f] && e != f &&
            ent_before_reg[e*NENT+f] == ent_before_reg[f*NENT+e]) begin
          aux_arrival = 1'b0;
        end
        for (int g = 0; g < NENT; g++) begin
          if (ent_valid_reg[e] && ent_valid_reg[f] && ent_valid_reg[g] &&
              ent_before_reg[e*NENT+f] && ent_before_reg[f*NENT+g] && !ent_before_reg[e*NENT+g]) begin
            aux_arrival = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    logic [TAG_W-1:0] tag;
    logic [GRP_W-1:0] group;
    logic [WORD_W-1:0] word;
    aux_entry = 1'b1;
    for (int e = 0; e < NENT; e++) begin
      tag = ent_tag_reg[e*TAG_W+:TAG_W];
      group = ent_group_reg[e*GRP_W+:GRP_W];
      word = WORD_W'((FULL_W'(vd_base[tag*REG_W+:REG_W]) << WPR_W) + FULL_W'(group));
      if (ent_valid_reg[e] && ent_code_reg[e*ERR_W+:ERR_W] == ERR_NONE && valid[tag] &&
          !(vd_en[tag] && PTR_W'(group) >= vd_lo[tag*PTR_W+:PTR_W] &&
            PTR_W'(group) < vd_hi[tag*PTR_W+:PTR_W] && ent_word_reg[e*WORD_W+:WORD_W] == word)) begin
        aux_entry = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always @* begin
    if (rst_n) begin
      a_aux_arrival : assert (aux_arrival);
      a_aux_entry : assert (aux_entry);
    end
  end
`else
  a_aux_arrival :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_arrival);
  a_aux_entry :
  assert property (@(posedge clk) disable iff `DVR_PROPS_OFF aux_entry);
`endif

endmodule

bind dvr_wrport dvr_order_entry_props #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_order_entry_props (.*);

`undef DVR_PROPS_OFF
