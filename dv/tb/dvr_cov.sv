module dvr_cov #(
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
    s_iss_vsew,
    s_iss_vlmul,
    s_iss_vill,
    s_iss_vl,
    s_iss_vm,
    s_iss_src_en,
    s_iss_src_eew,
    s_iss_src_elem0,
    s_iss_vd_en,
    s_iss_vd_eew,
    s_iss_vd_elem0,
    s_iss_nf,
    s_cmt_valid,
    s_kill_valid,
    s_kill_ready,
    s_kill_tag,
    s_kill_fault,
    s_kill_index,
    m_rb_valid,
    s_rd_valid,
    s_rd_ready,
    s_rd_tag,
    s_rd_opnd,
    s_rd_group,
    s_wr_valid,
    s_ld_valid,
    s_ld_ready,
    s_ld_tag,
    s_ld_group,
    s_ld_last,
    s_xl_valid,
    s_xl_ready,
    s_xl_index,
    m_err_valid,
    m_err_code,
    m_perf_iss_undo_stall,
    tb_valid,
    kill_valid,
    kill_set,
    drain_busy
);
  `include "dvr_defs.vh"

  localparam integer CODE_W = 3;
  localparam integer ISS_SRCS = 3;
  localparam integer WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam integer HEAD_W = BANK_W + WQ_IDX_W;
  localparam integer NQ = BANKS * WQ_DEPTH;
  localparam integer WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer SHARE = BANKS / NSUB;
  localparam integer SHARE_W = (SHARE > 1) ? $clog2(SHARE) : 1;

  input logic clk;
  input logic rst_n;
  input logic s_iss_valid;
  input logic s_iss_ready;
  input logic [TAG_W-1:0] s_iss_tag;
  input logic [CODE_W-1:0] s_iss_vsew;
  input logic [CODE_W-1:0] s_iss_vlmul;
  input logic s_iss_vill;
  input logic [VL_W-1:0] s_iss_vl;
  input logic s_iss_vm;
  input logic [ISS_SRCS-1:0] s_iss_src_en;
  input logic [ISS_SRCS*CODE_W-1:0] s_iss_src_eew;
  input logic [ISS_SRCS-1:0] s_iss_src_elem0;
  input logic s_iss_vd_en;
  input logic [CODE_W-1:0] s_iss_vd_eew;
  input logic s_iss_vd_elem0;
  input logic [CODE_W-1:0] s_iss_nf;
  input logic s_cmt_valid;
  input logic s_kill_valid;
  input logic s_kill_ready;
  input logic [TAG_W-1:0] s_kill_tag;
  input logic s_kill_fault;
  input logic [VL_W-1:0] s_kill_index;
  input logic m_rb_valid;
  input logic [NR-1:0] s_rd_valid;
  input logic [NR-1:0] s_rd_ready;
  input logic [NR*TAG_W-1:0] s_rd_tag;
  input logic [NR*OPND_W-1:0] s_rd_opnd;
  input logic [NR*GRP_W-1:0] s_rd_group;
  input logic [NW-1:0] s_wr_valid;
  input logic s_ld_valid;
  input logic s_ld_ready;
  input logic [TAG_W-1:0] s_ld_tag;
  input logic [GRP_W-1:0] s_ld_group;
  input logic s_ld_last;
  input logic s_xl_valid;
  input logic s_xl_ready;
  input logic [VL_W-1:0] s_xl_index;
  input logic [NSRC-1:0] m_err_valid;
  input logic [NSRC*ERR_W-1:0] m_err_code;
  input logic m_perf_iss_undo_stall;
  input logic [TB_DEPTH-1:0] tb_valid;
  input logic kill_valid;  // accepted kill, one cycle after its handshake
  input logic [NSLOT-1:0] kill_set;
  input logic drain_busy;

  // DESIGN STATE
  // Lane 0 stands for every lane, since the top checker holds them equal.
  logic [NSLOT-1:0] valid_reg;
  logic [NSLOT-1:0] committed_reg;
  logic [TAG_W-1:0] head_reg;
  logic [TAG_W-1:0] expected_reg;
  logic [NR-1:0] rd_req;
  logic [NR-1:0] rd_grant;
  logic [NR-1:0] rd_drop;
  logic [NR*BANK_W-1:0] rd_bank;
  logic [NR-1:0] rd_hazard;  // the event output shows it a cycle later
  logic [NR*ROW_W-1:0] rd_row;
  logic [XL_REQS-1:0] xl_grant;
  logic [XL_REQS*BANK_W-1:0] xl_bank;
  logic [BANKS-1:0] save_win;
  logic [BANKS-1:0] bank_rd_en;
  logic [BANKS*ROW_W-1:0] byp_row;
  logic [NW-1:0] wr_req;
  logic [NW-1:0] wr_accept;
  logic [NW*BANK_W-1:0] wr_bank;
  logic [BANKS-1:0] wq_push;
  logic [BANKS*ROW_W-1:0] wq_push_row;
  logic [BANKS*HEAD_W-1:0] wq_head;
  logic [BANKS*WQ_CNT_W-1:0] wq_count_reg;
  logic [NQ-1:0] wq_valid_reg;
  logic [NQ-1:0] wq_drop;
  logic [BANKS-1:0] save_req;
  logic [BANKS-1:0] save_grant;
  logic [NSUB-1:0] read_valid_reg;
  logic [UNDO_DEPTH-1:0] pend_reg;
  logic [UNDO_DEPTH*SHARE_W-1:0] entry_share_reg;
  logic [UNDO_DEPTH*ROW_W-1:0] entry_row_reg;
  logic [NSUB-1:0] land_valid_reg;
  logic [BANKS-1:0] restore_valid;
  logic [BANKS-1:0] restore_ready;
  logic lk_inflight;
  logic lk_xlane;
  logic lk_released;
  logic lk_drop;
  logic [CODE_W-1:0] lk_eew;
  logic [1:0] lk_emul;
  logic [1:0] lk_frac;
  logic near_take;
  logic far_take;
  logic far_same_bank_reg;
  logic xl_ctx_valid;
  logic [TAG_W-1:0] xl_ctx_tag;

  assign valid_reg = u_chain.valid_reg;
  assign committed_reg = u_chain.committed_reg;
  assign head_reg = u_chain.head_reg;
  assign expected_reg = u_chain.expected_reg;
  assign rd_req = g_lane[0].u_lane.u_rdarb.rd_req;
  assign rd_grant = g_lane[0].u_lane.u_rdarb.rd_grant;
  assign rd_drop = g_lane[0].u_lane.u_rdarb.rd_drop;
  assign rd_bank = g_lane[0].u_lane.u_rdarb.rd_bank;
  assign rd_row = g_lane[0].u_lane.u_rdarb.rd_row;
  assign rd_hazard = u_chain.rd_hazard;
  assign xl_grant = g_lane[0].u_lane.u_rdarb.xl_grant;
  assign xl_bank = g_lane[0].u_lane.u_rdarb.xl_bank;
  assign save_win = g_lane[0].u_lane.u_rdarb.save_win;
  assign bank_rd_en = g_lane[0].u_lane.u_rdarb.bank_rd_en;
  assign byp_row = g_lane[0].u_lane.u_rdarb.byp_row;
  assign wr_req = g_lane[0].u_lane.u_wrbuf.wr_req;
  assign wr_accept = g_lane[0].u_lane.u_wrbuf.wr_accept;
  assign wr_bank = g_lane[0].u_lane.u_wrbuf.wr_bank;
  assign wq_push = g_lane[0].u_lane.u_wrbuf.wq_push;
  assign wq_push_row = g_lane[0].u_lane.u_wrbuf.wq_push_row;
  assign wq_head = g_lane[0].u_lane.u_wrbuf.wq_head;
  assign wq_count_reg = g_lane[0].u_lane.u_wrbuf.wq_count_reg;
  assign wq_valid_reg = g_lane[0].u_lane.u_wrbuf.wq_valid_reg;
  assign wq_drop = g_lane[0].u_lane.u_wrbuf.wq_drop;
  assign save_req = g_lane[0].u_lane.u_undo.save_req;
  assign save_grant = g_lane[0].u_lane.u_wrbuf.save_grant;
  assign read_valid_reg = g_lane[0].u_lane.u_undo.read_valid_reg;
  assign pend_reg = g_lane[0].u_lane.u_undo.pend_reg;
  assign entry_share_reg = g_lane[0].u_lane.u_undo.entry_share_reg;
  assign entry_row_reg = g_lane[0].u_lane.u_undo.entry_row_reg;
  assign land_valid_reg = g_lane[0].u_lane.u_undo.land_valid_reg;
  assign restore_valid = g_lane[0].u_lane.u_undo.restore_valid;
  assign restore_ready = g_lane[0].u_lane.u_undo.restore_ready;
  assign lk_inflight = u_xlane.lk_inflight;
  assign lk_xlane = u_xlane.lk_xlane;
  assign lk_released = u_xlane.lk_released;
  assign lk_drop = u_xlane.lk_drop;
  assign lk_eew = u_xlane.lk_eew;
  assign lk_emul = u_xlane.lk_emul;
  assign lk_frac = u_xlane.lk_frac;
  // The cross-lane checker keeps the stream the specification defines
  assign near_take = u_xlane.u_chk.take_ok && u_xlane.u_chk.near;
  assign far_take = u_xlane.u_chk.take_ok && !u_xlane.u_chk.near;
  assign far_same_bank_reg = u_xlane.u_chk.take_pair;
  assign xl_ctx_valid = u_xlane.u_chk.ref_valid;
  assign xl_ctx_tag = u_xlane.u_chk.ref_tag;

  // ISSUE
  logic iss_take;
  logic iss_q;
  logic [CODE_W-1:0] vsew_q;
  logic [CODE_W-1:0] vlmul_q;
  logic src_eew1_q;
  logic src_elem0_q;
  logic vd_eew1_q;
  logic vd_elem0_q;
  logic widen_q;
  logic narrow_q;
  logic iss_ok;
  logic [ERR_W-1:0] iss_code;
  logic [VL_W-1:0] tag_vl[NSLOT];
  logic [CODE_W-1:0] tag_eew[NSLOT];

  assign iss_take = s_iss_valid && s_iss_ready;
  assign iss_ok = iss_q && !m_err_valid[SRC_ISSUE];
  assign iss_code = m_err_code[SRC_ISSUE*ERR_W+:ERR_W];

  always_ff @(posedge clk) begin
    iss_q <= rst_n && iss_take;
    if (iss_take) begin
      vsew_q <= s_iss_vsew;
      vlmul_q <= s_iss_vlmul;
      src_eew1_q <= !s_iss_vm;
      src_elem0_q <= |(s_iss_src_en & s_iss_src_elem0);
      narrow_q <= 1'b0;
      for (int o = 0; o < ISS_SRCS; o++) begin
        if (s_iss_src_en[o] && s_iss_src_eew[o*CODE_W+:CODE_W] == EEW_1) src_eew1_q <= 1'b1;
        if (s_iss_src_en[o] && !s_iss_src_elem0[o] &&
            s_iss_src_eew[o*CODE_W+:CODE_W] == s_iss_vsew + 1'b1 &&
            s_iss_vd_en && !s_iss_vd_elem0 && s_iss_vd_eew == s_iss_vsew) begin
          narrow_q <= 1'b1;
        end
      end
      vd_eew1_q <= s_iss_vd_en && !s_iss_vd_elem0 && s_iss_vd_eew == EEW_1;
      vd_elem0_q <= s_iss_vd_en && s_iss_vd_elem0;
      widen_q <= s_iss_vd_en && !s_iss_vd_elem0 && s_iss_vsew < VSEW_E64 &&
          s_iss_vd_eew == s_iss_vsew + 1'b1;
      tag_vl[s_iss_tag] <= s_iss_vl;
      tag_eew[s_iss_tag] <= s_iss_vd_eew;
    end
  end

  covergroup cg_vtype;
    option.per_instance = 0;
    cp_sew_lmul : coverpoint {vsew_q, vlmul_q} {
      bins e8_mf8 = {{VSEW_E8, VLMUL_MF8}};
      bins e8_mf4 = {{VSEW_E8, VLMUL_MF4}};
      bins e8_mf2 = {{VSEW_E8, VLMUL_MF2}};
      bins e8_m1 = {{VSEW_E8, VLMUL_M1}};
      bins e8_m2 = {{VSEW_E8, VLMUL_M2}};
      bins e8_m4 = {{VSEW_E8, VLMUL_M4}};
      bins e8_m8 = {{VSEW_E8, VLMUL_M8}};
      bins e16_mf4 = {{VSEW_E16, VLMUL_MF4}};
      bins e16_mf2 = {{VSEW_E16, VLMUL_MF2}};
      bins e16_m1 = {{VSEW_E16, VLMUL_M1}};
      bins e16_m2 = {{VSEW_E16, VLMUL_M2}};
      bins e16_m4 = {{VSEW_E16, VLMUL_M4}};
      bins e16_m8 = {{VSEW_E16, VLMUL_M8}};
      bins e32_mf2 = {{VSEW_E32, VLMUL_MF2}};
      bins e32_m1 = {{VSEW_E32, VLMUL_M1}};
      bins e32_m2 = {{VSEW_E32, VLMUL_M2}};
      bins e32_m4 = {{VSEW_E32, VLMUL_M4}};
      bins e32_m8 = {{VSEW_E32, VLMUL_M8}};
      bins e64_m1 = {{VSEW_E64, VLMUL_M1}};
      bins e64_m2 = {{VSEW_E64, VLMUL_M2}};
      bins e64_m4 = {{VSEW_E64, VLMUL_M4}};
      bins e64_m8 = {{VSEW_E64, VLMUL_M8}};
    }
    cp_src_eew1 : coverpoint src_eew1_q {bins hit = {1'b1};}
    cp_src_elem0 : coverpoint src_elem0_q {bins hit = {1'b1};}
    cp_vd_eew1 : coverpoint vd_eew1_q {bins hit = {1'b1};}
    cp_vd_elem0 : coverpoint vd_elem0_q {bins hit = {1'b1};}
    cp_widening : coverpoint widen_q {bins hit = {1'b1};}
    cp_narrowing : coverpoint narrow_q {bins hit = {1'b1};}
  endgroup

  covergroup cg_issue_error;
    option.per_instance = 0;
    cp_code : coverpoint iss_code {
      bins vill = {ERR_VILL};
      bins sew = {ERR_SEW};
      bins emul = {ERR_EMUL};
      bins align = {ERR_ALIGN};
      bins vl = {ERR_VL};
      bins tag = {ERR_TAG};
      bins nonspec = {ERR_NONSPEC};
      bins undo = {ERR_UNDO};
    }
  endgroup

  // READS
  // Waits are counted here as the arbiter checker counts them, and a bank
  // read with queued writes of its row is found from a row kept per queue
  // entry, written at the push from the head and the count.
  int rd_wait[NR];
  logic [ROW_W-1:0] wq_row[NQ];
  logic [BANKS-1:0] save_win_q;
  logic lost_to_port;
  logic lost_to_xlane;
  logic lost_to_save;
  logic urgent_grant;
  int merge_max;
  logic restore_wait;

  always_comb begin
    lost_to_port = 1'b0;
    lost_to_xlane = 1'b0;
    lost_to_save = 1'b0;
    urgent_grant = 1'b0;
    for (int p = 0; p < NR; p++) begin
      automatic logic [BANK_W-1:0] bank = rd_bank[p*BANK_W+:BANK_W];
      if (rd_req[p] && !rd_grant[p]) begin
        for (int q = 0; q < NR; q++) begin
          if (q != p && rd_grant[q] && rd_req[q] && rd_bank[q*BANK_W+:BANK_W] == bank) begin
            lost_to_port = 1'b1;
          end
        end
        for (int x = 0; x < XL_REQS; x++) begin
          if (xl_grant[x] && xl_bank[x*BANK_W+:BANK_W] == bank) lost_to_xlane = 1'b1;
        end
        if (save_win[bank]) lost_to_save = 1'b1;
      end
      if (rd_req[p] && rd_grant[p] && rd_wait[p] >= NR) urgent_grant = 1'b1;
    end
    merge_max = 0;
    for (int b = 0; b < BANKS; b++) begin
      automatic int merged = 0;
      for (int i = 0; i < WQ_DEPTH; i++) begin
        automatic int e = b * WQ_DEPTH + i;
        if (wq_valid_reg[e] && !wq_drop[e] && wq_row[e] == byp_row[b*ROW_W+:ROW_W]) merged++;
      end
      if (bank_rd_en[b] && !save_win_q[b] && merged > merge_max) merge_max = merged;
    end
    restore_wait = 1'b0;
    for (int p = 0; p < NR; p++) begin
      for (int e = 0; e < UNDO_DEPTH; e++) begin
        automatic int bank = int'(entry_share_reg[e*SHARE_W+:SHARE_W]) * NSUB + e / SUB_DEPTH;
        if (s_rd_valid[p] && rd_hazard[p] && pend_reg[e] &&
            bank == int'(rd_bank[p*BANK_W+:BANK_W]) &&
            entry_row_reg[e*ROW_W+:ROW_W] == rd_row[p*ROW_W+:ROW_W]) begin
          restore_wait = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NR; p++) begin
      if (!rst_n || !rd_req[p] || rd_grant[p]) rd_wait[p] <= 0;
      else rd_wait[p] <= rd_wait[p] + 1;
    end
    for (int b = 0; b < BANKS; b++) begin
      automatic int head = int'(wq_head[b*HEAD_W+:HEAD_W]);
      automatic int count = int'(wq_count_reg[b*WQ_CNT_W+:WQ_CNT_W]);
      automatic int tail = b * WQ_DEPTH + (head % WQ_DEPTH + count) % WQ_DEPTH;
      if (wq_push[b]) wq_row[tail] <= wq_push_row[b*ROW_W+:ROW_W];
    end
    save_win_q <= rst_n ? save_win : '0;
  end

  covergroup cg_read;
    option.per_instance = 0;
    cp_lost_to_port : coverpoint lost_to_port {bins hit = {1'b1};}
    cp_lost_to_xlane : coverpoint lost_to_xlane {bins hit = {1'b1};}
    cp_lost_to_save : coverpoint lost_to_save {bins hit = {1'b1};}
    cp_urgent_grant : coverpoint urgent_grant {bins hit = {1'b1};}
    cp_bypass : coverpoint merge_max {
      bins one = {1};
      bins several = {[2:WQ_DEPTH]};
    }
    cp_restore_wait : coverpoint restore_wait {bins hit = {1'b1};}
  endgroup

  // WRITES AND LOAD RETURNS
  logic tb_full;
  logic keep_refusal;
  logic partial_return;
  logic queue_full_hold;

  always_comb begin
    queue_full_hold = 1'b0;
    for (int p = 0; p < NW; p++) begin
      automatic int bank = int'(wr_bank[p*BANK_W+:BANK_W]);
      if (wr_req[p] && !wr_accept[p] && wq_count_reg[bank*WQ_CNT_W+:WQ_CNT_W] == WQ_DEPTH) begin
        queue_full_hold = 1'b1;
      end
    end
  end

  assign tb_full = &tb_valid;
  assign keep_refusal = s_ld_valid && !s_ld_ready && !tb_full;
  assign partial_return = s_ld_valid && s_ld_ready && !s_ld_last;

  covergroup cg_write;
    option.per_instance = 0;
    cp_tb_full : coverpoint tb_full {bins hit = {1'b1};}
    cp_keep_refusal : coverpoint keep_refusal {bins hit = {1'b1};}
    cp_partial_return : coverpoint partial_return {bins hit = {1'b1};}
    cp_queue_full_hold : coverpoint queue_full_hold {bins hit = {1'b1};}
  endgroup

  // KILL AND FAULT
  // The handshake is kept for the cycle the kill is taken, which drops
  // refused kills.
  logic kill_take;
  logic kill_q;
  logic fault_q;
  logic commit_q;
  logic oldest_q;
  logic youngest_q;
  logic [1:0] place_q;
  logic last_q;
  logic [TAG_W-1:0] oldest;
  logic kill_accept;
  logic [3:0] save_stage;
  logic [3:0] save_stage_q;

  localparam [1:0] PLACE_ELEM0 = 2'd0;
  localparam [1:0] PLACE_INSIDE = 2'd1;
  localparam [1:0] PLACE_BOUNDARY = 2'd2;

  assign kill_take = s_kill_valid && s_kill_ready;
  assign kill_accept = kill_valid && kill_q;
  assign save_stage = {|land_valid_reg, |read_valid_reg, |save_grant, |save_req};

  always_comb begin
    oldest = head_reg;
    for (int r = NSLOT - 1; r >= 0; r--) begin
      automatic logic [TAG_W-1:0] t = head_reg + TAG_W'(r);
      if (valid_reg[t] && !committed_reg[t]) oldest = t;
    end
  end

  always_ff @(posedge clk) begin
    kill_q <= rst_n && kill_take;
    if (kill_take) begin
      automatic int bits = (tag_eew[s_kill_tag] == EEW_1) ? 1 : 8 << tag_eew[s_kill_tag];
      automatic longint offset = longint'(s_kill_index) * bits;
      fault_q <= s_kill_fault;
      commit_q <= s_cmt_valid;
      oldest_q <= s_kill_tag == oldest;
      youngest_q <= s_kill_tag == expected_reg - 1'b1;
      if (s_kill_index == '0) place_q <= PLACE_ELEM0;
      else if (offset % DLEN == 0) place_q <= PLACE_BOUNDARY;
      else place_q <= PLACE_INSIDE;
      last_q <= s_kill_index == tag_vl[s_kill_tag] - 1'b1;
      save_stage_q <= save_stage;
    end
  end

  covergroup cg_kill;
    option.per_instance = 0;
    cp_kind : coverpoint fault_q {
      bins kill = {1'b0};
      bins fault = {1'b1};
    }
    cp_with_commit : coverpoint commit_q iff (!fault_q) {bins hit = {1'b1};}
    cp_oldest : coverpoint oldest_q iff (!fault_q) {bins hit = {1'b1};}
    cp_youngest : coverpoint youngest_q iff (!fault_q) {bins hit = {1'b1};}
    cp_fault_at : coverpoint place_q iff (fault_q) {
      bins elem0 = {PLACE_ELEM0};
      bins within_group = {PLACE_INSIDE};
      bins boundary = {PLACE_BOUNDARY};
    }
    cp_fault_last : coverpoint last_q iff (fault_q) {bins hit = {1'b1};}
    cp_save_requested : coverpoint save_stage_q[0] {bins hit = {1'b1};}
    cp_save_granted : coverpoint save_stage_q[1] {bins hit = {1'b1};}
    cp_save_read : coverpoint save_stage_q[2] {bins hit = {1'b1};}
    cp_save_landing : coverpoint save_stage_q[3] {bins hit = {1'b1};}
    x_save_requested : cross cp_kind, cp_save_requested;
    x_save_granted : cross cp_kind, cp_save_granted;
    x_save_read : cross cp_kind, cp_save_read;
    x_save_landing : cross cp_kind, cp_save_landing;
  endgroup

  // ROLLBACK
  // Restores are counted per sub-log from the kill to the end of the drain.
  logic rb_open;
  logic rb_seen;
  int restores[NSUB];
  int restore_max;
  logic rb_close;

  always_comb begin
    restore_max = 0;
    for (int s = 0; s < NSUB; s++) begin
      if (restores[s] > restore_max) restore_max = restores[s];
    end
  end

  assign rb_close = rb_open && rb_seen && !drain_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || rb_close) begin
      rb_open <= 1'b0;
      rb_seen <= 1'b0;
    end else if (kill_valid) begin
      rb_open <= 1'b1;
    end else if (m_rb_valid) begin
      rb_seen <= 1'b1;
    end
    for (int s = 0; s < NSUB; s++) begin
      automatic int taken = 0;
      for (int b = s; b < BANKS; b += NSUB) taken += int'(restore_valid[b] && restore_ready[b]);
      if (!rst_n || kill_valid) restores[s] <= taken;
      else if (rb_open) restores[s] <= restores[s] + taken;
    end
  end

  covergroup cg_rollback;
    option.per_instance = 0;
    cp_restores : coverpoint restore_max {
      bins none = {0};
      bins one = {1};
      bins several = {[2:$]};
    }
  endgroup

  logic undo_stall;
  assign undo_stall = s_iss_valid && m_perf_iss_undo_stall;

  covergroup cg_undo_stall;
    option.per_instance = 0;
    cp_stall : coverpoint undo_stall {bins hit = {1'b1};}
  endgroup

  // CROSS-LANE
  logic xl_take;
  longint xl_bytes;
  longint xl_offset;
  logic xl_ok;
  logic xl_past_end;
  logic xl_eew1;
  logic xl_fraction;
  logic xl_kill_stream;

  always_comb begin
    xl_bytes = (lk_eew == EEW_1) ? VLEN / 8 : ((longint'(VLEN / 8) << lk_emul) >> lk_frac);
    xl_offset = (lk_eew == EEW_1) ? longint'(s_xl_index) / 8 :
        longint'(s_xl_index) << lk_eew[1:0];
  end

  assign xl_take = s_xl_valid && s_xl_ready;
  assign xl_ok = xl_take && !lk_drop && lk_inflight && lk_xlane && !lk_released &&
      xl_offset < xl_bytes;
  assign xl_past_end = xl_ok && xl_offset + DBYTES > xl_bytes;
  assign xl_eew1 = xl_ok && lk_eew == EEW_1;
  assign xl_fraction = xl_ok && lk_eew != EEW_1 && lk_frac != '0;
  assign xl_kill_stream = kill_accept && xl_ctx_valid_q && kill_set[xl_ctx_tag_q];

  logic xl_ctx_valid_q;
  logic [TAG_W-1:0] xl_ctx_tag_q;

  always_ff @(posedge clk) begin
    xl_ctx_valid_q <= xl_ctx_valid;
    xl_ctx_tag_q <= xl_ctx_tag;
  end

  covergroup cg_xlane;
    option.per_instance = 0;
    cp_near : coverpoint near_take {bins hit = {1'b1};}
    cp_far : coverpoint far_take {bins hit = {1'b1};}
    cp_far_same_bank : coverpoint far_take && far_same_bank_reg {bins hit = {1'b1};}
    cp_past_end : coverpoint xl_past_end {bins hit = {1'b1};}
    cp_eew1 : coverpoint xl_eew1 {bins hit = {1'b1};}
    cp_fraction : coverpoint xl_fraction {bins hit = {1'b1};}
    cp_kill_stream : coverpoint xl_kill_stream {bins hit = {1'b1};}
  endgroup

  // RESET
  // A request counts as pending at reset when it was offered in the last
  // cycle before it.
  logic rst_q;
  logic reset_fall;
  logic iss_offer_q;
  logic rd_offer_q;
  logic wr_offer_q;
  logic ld_offer_q;
  logic xl_offer_q;
  logic kill_offer_q;

  assign reset_fall = rst_q && !rst_n;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    iss_offer_q <= s_iss_valid;
    rd_offer_q <= |s_rd_valid;
    wr_offer_q <= |s_wr_valid;
    ld_offer_q <= s_ld_valid;
    xl_offer_q <= s_xl_valid;
    kill_offer_q <= s_kill_valid;
  end

  covergroup cg_reset;
    option.per_instance = 0;
    cp_issue : coverpoint iss_offer_q || s_iss_valid {bins hit = {1'b1};}
    cp_read : coverpoint rd_offer_q || |s_rd_valid {bins hit = {1'b1};}
    cp_write : coverpoint wr_offer_q || |s_wr_valid {bins hit = {1'b1};}
    cp_load : coverpoint ld_offer_q || s_ld_valid {bins hit = {1'b1};}
    cp_xlane : coverpoint xl_offer_q || s_xl_valid {bins hit = {1'b1};}
    cp_kill : coverpoint kill_offer_q || s_kill_valid {bins hit = {1'b1};}
  endgroup

  // SEGMENTS
  // The field count and the groups of one field are kept per tag from its
  // issue, so that reads and returns of fields 1 and up can be told apart.
  localparam [1:0] SEG_FRACTION = 2'd0;
  localparam [1:0] SEG_ONE = 2'd1;
  localparam [1:0] SEG_TWO = 2'd2;
  localparam [1:0] SEG_FOUR = 2'd3;

  logic [CODE_W-1:0] nf_q;
  logic seg_load_q;
  logic [1:0] seg_emul_q;
  logic [CODE_W-1:0] tag_nf[NSLOT];
  int tag_field_groups[NSLOT];
  logic seg_kill_q;
  logic field_read;
  logic field_return;

  always_ff @(posedge clk) begin
    if (iss_take) begin
      automatic logic [CODE_W-1:0] code = s_iss_vd_en ? s_iss_vd_eew :
          s_iss_src_eew[OPND_VS3*CODE_W+:CODE_W];
      automatic logic elem0 = s_iss_vd_en ? s_iss_vd_elem0 : s_iss_src_elem0[OPND_VS3];
      automatic int lmul = (s_iss_vlmul < 4) ? int'(s_iss_vlmul) : int'(s_iss_vlmul) - 8;
      automatic int emul = (code == EEW_1 || elem0) ? 0 : lmul + int'(code) - int'(s_iss_vsew);
      automatic logic segment = s_iss_vd_en || s_iss_src_en[OPND_VS3];
      nf_q <= segment ? s_iss_nf : '0;
      seg_load_q <= s_iss_vd_en;
      if (emul < 0) seg_emul_q <= SEG_FRACTION;
      else if (emul == 0) seg_emul_q <= SEG_ONE;
      else if (emul == 1) seg_emul_q <= SEG_TWO;
      else seg_emul_q <= SEG_FOUR;
      tag_nf[s_iss_tag] <= segment ? s_iss_nf : '0;
      tag_field_groups[s_iss_tag] <= ((emul > 0) ? 1 << emul : 1) * WPR;
    end
    if (kill_take) seg_kill_q <= tag_nf[s_kill_tag] != '0;
  end

  always_comb begin
    field_read = 1'b0;
    for (int p = 0; p < NR; p++) begin
      automatic int tag = int'(s_rd_tag[p*TAG_W+:TAG_W]);
      if (s_rd_valid[p] && s_rd_ready[p] && !rd_drop[p] &&
          s_rd_opnd[p*OPND_W+:OPND_W] == OPND_VS3 && tag_nf[tag] != '0 &&
          int'(s_rd_group[p*GRP_W+:GRP_W]) >= tag_field_groups[tag]) begin
        field_read = 1'b1;
      end
    end
  end

  assign field_return = s_ld_valid && s_ld_ready && tag_nf[s_ld_tag] != '0 &&
      int'(s_ld_group) >= tag_field_groups[s_ld_tag];

  covergroup cg_segment;
    option.per_instance = 0;
    cp_nf : coverpoint nf_q {
      bins two = {1};
      bins three = {2};
      bins four_to_seven = {[3:6]};
      bins eight = {7};
    }
    cp_kind : coverpoint seg_load_q {
      bins store = {1'b0};
      bins load = {1'b1};
    }
    cp_emul : coverpoint seg_emul_q {
      bins fraction = {SEG_FRACTION};
      bins one = {SEG_ONE};
      bins two = {SEG_TWO};
      bins four = {SEG_FOUR};
    }
    x_nf_kind : cross cp_nf, cp_kind;
  endgroup

  covergroup cg_segment_error;
    option.per_instance = 0;
    cp_code : coverpoint iss_code {
      bins emul = {ERR_EMUL};
      bins align = {ERR_ALIGN};
      bins operand = {ERR_OPERAND};
    }
  endgroup

  covergroup cg_segment_flow;
    option.per_instance = 0;
    cp_field_read : coverpoint field_read {bins hit = {1'b1};}
    cp_field_return : coverpoint field_return {bins hit = {1'b1};}
  endgroup

  covergroup cg_segment_kill;
    option.per_instance = 0;
    cp_kind : coverpoint fault_q {
      bins kill = {1'b0};
      bins fault = {1'b1};
    }
  endgroup

  // SAMPLING
  cg_vtype u_vtype = new;
  cg_issue_error u_issue_error = new;
  cg_read u_read = new;
  cg_write u_write = new;
  cg_kill u_kill = new;
  cg_rollback u_rollback = new;
  cg_undo_stall u_undo_stall = new;
  cg_xlane u_xlane_cov = new;
  cg_reset u_reset = new;
  cg_segment u_segment = new;
  cg_segment_error u_segment_error = new;
  cg_segment_flow u_segment_flow = new;
  cg_segment_kill u_segment_kill = new;

  always @(posedge clk) begin
    if (reset_fall) u_reset.sample();
    if (rst_n) begin
      if (iss_ok) u_vtype.sample();
      if (m_err_valid[SRC_ISSUE]) u_issue_error.sample();
      if (iss_ok && nf_q != '0) u_segment.sample();
      if (m_err_valid[SRC_ISSUE] && nf_q != '0) u_segment_error.sample();
      u_segment_flow.sample();
      if (kill_accept && seg_kill_q) u_segment_kill.sample();
      u_read.sample();
      u_write.sample();
      if (kill_accept) u_kill.sample();
      if (rb_close) u_rollback.sample();
      u_undo_stall.sample();
      u_xlane_cov.sample();
    end
  end

endmodule

bind dvr_top dvr_cov #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_cov (.*);

module dvr_cov_wrport #(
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
    s_wr_valid,
    s_wr_ready,
    valid,
    older,
    vd_en,
    vd_base,
    closed,
    op_war,
    op_base,
    op_ptr,
    op_hi,
    write_hold,
    drain_hold,
    ent_valid_reg,
    ent_tag_reg,
    ent_group_reg,
    ent_clear,
    fill_sel
);
  `include "dvr_defs.vh"

  localparam integer PTR_W = GRP_W + 1;
  localparam integer NOPS = NSLOT * NOPND;
  localparam integer NENT = 4;
  localparam integer KEPT = 3;

  input logic clk;
  input logic rst_n;
  input logic s_wr_valid;
  input logic s_wr_ready;
  input logic [NSLOT-1:0] valid;
  input logic [NSLOT*NSLOT-1:0] older;
  input logic [NSLOT-1:0] vd_en;
  input logic [NSLOT*REG_W-1:0] vd_base;
  input logic [NSLOT*NGRP-1:0] closed;
  input logic [NOPS-1:0] op_war;
  input logic [NOPS*REG_W-1:0] op_base;
  input logic [NOPS*PTR_W-1:0] op_ptr;
  input logic [NOPS*PTR_W-1:0] op_hi;
  input logic write_hold;
  input logic [NSLOT-1:0] drain_hold;
  input logic [NENT-1:0] ent_valid_reg;
  input logic [NENT*TAG_W-1:0] ent_tag_reg;
  input logic [NENT*GRP_W-1:0] ent_group_reg;
  input logic [NENT-1:0] ent_clear;
  input logic [NENT-1:0] fill_sel;

  // HOLD REASONS
  // An entry that is not clear is put down to WAW when an older slot has the
  // same word of its destination open, and to WAR when an older operand has
  // the word still to read. Groups are compared as words from each base
  // register, which is exact for every operand the testbench gives.
  logic held_waw;
  logic held_war;
  logic pool_refusal;
  logic kept_used;

  always_comb begin
    held_waw = 1'b0;
    held_war = 1'b0;
    for (int e = 0; e < NENT; e++) begin
      automatic int tag = int'(ent_tag_reg[e*TAG_W+:TAG_W]);
      automatic int word = int'(vd_base[tag*REG_W+:REG_W]) * WPR +
          int'(ent_group_reg[e*GRP_W+:GRP_W]);
      if (ent_valid_reg[e] && !ent_clear[e] && !write_hold && !drain_hold[tag]) begin
        for (int s = 0; s < NSLOT; s++) begin
          automatic int group = word - int'(vd_base[s*REG_W+:REG_W]) * WPR;
          if (valid[s] && older[tag*NSLOT+s]) begin
            if (vd_en[s] && group >= 0 && group < NGRP && !closed[s*NGRP+group]) held_waw = 1'b1;
            for (int o = 0; o < NOPND; o++) begin
              automatic int op = s * NOPND + o;
              automatic int read = word - int'(op_base[op*REG_W+:REG_W]) * WPR;
              if (op_war[op] && read >= int'(op_ptr[op*PTR_W+:PTR_W]) &&
                  read <= int'(op_hi[op*PTR_W+:PTR_W])) begin
                held_war = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  assign pool_refusal = s_wr_valid && !s_wr_ready && &ent_valid_reg[KEPT-1:0];
  assign kept_used = fill_sel[KEPT];

  covergroup cg_wrport;
    option.per_instance = 0;
    cp_held_waw : coverpoint held_waw {bins hit = {1'b1};}
    cp_held_war : coverpoint held_war {bins hit = {1'b1};}
    cp_pool_refusal : coverpoint pool_refusal {bins hit = {1'b1};}
    cp_kept_used : coverpoint kept_used {bins hit = {1'b1};}
  endgroup

  cg_wrport u_wrport_cov = new;

  always @(posedge clk) begin
    if (rst_n) u_wrport_cov.sample();
  end

endmodule

bind dvr_wrport dvr_cov_wrport #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_cov (.*);
