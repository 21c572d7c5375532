module tb #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
);

  `include "dvr_defs.vh"

  localparam int TRAFFIC_CYCLES = 40000;
  localparam int DRAIN_LIMIT = 5000;
  localparam int STALL_LIMIT = 4000;
  localparam int WATCHDOG_CYCLES = 80000;
  localparam int MAX_ERRORS = 5;
  localparam int QCNT_W = $clog2(WQ_DEPTH + 1);

  // DEVICE PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_iss_valid;
  logic s_iss_ready;
  logic [TAG_W-1:0] s_iss_tag;
  logic s_iss_spec;
  logic [2:0] s_iss_vsew;
  logic [2:0] s_iss_vlmul;
  logic s_iss_vill;
  logic [VL_W-1:0] s_iss_vl;
  logic [VL_W-1:0] s_iss_vstart;
  logic s_iss_vm;
  logic [2:0] s_iss_src_en;
  logic [3*REG_W-1:0] s_iss_src_reg;
  logic [8:0] s_iss_src_eew;
  logic [2:0] s_iss_src_xlane;
  logic [2:0] s_iss_src_elem0;
  logic s_iss_vd_en;
  logic [REG_W-1:0] s_iss_vd_reg;
  logic [2:0] s_iss_vd_eew;
  logic s_iss_vd_elem0;
  logic [2:0] s_iss_nf = 3'd0;
  logic s_iss_ld;
  logic s_cmt_valid;
  logic [TAG_W-1:0] s_cmt_tag;
  logic s_kill_valid;
  logic s_kill_ready;
  logic [TAG_W-1:0] s_kill_tag;
  logic s_kill_fault;
  logic [VL_W-1:0] s_kill_index;
  logic m_rb_valid;
  logic [TAG_W-1:0] m_rb_tag;
  logic m_rb_fault;
  logic [VL_W-1:0] m_rb_vstart;
  logic [NR-1:0] rd_valid;
  logic [NR*TAG_W-1:0] rd_tag;
  logic [NR*OPND_W-1:0] rd_opnd;
  logic [NR*GRP_W-1:0] rd_group;
  logic [NR-1:0] rd_req;
  logic [NR-1:0] rd_drop;
  logic [NR-1:0] rd_late;
  logic [NR*ERR_W-1:0] rd_err_code;
  logic [NR-1:0] rd_hazard;
  logic [NR*BANK_W-1:0] rd_bank;
  logic [NR*ROW_W-1:0] rd_row;
  logic [NR*TAG_W-1:0] rd_age;
  logic [NR*NR-1:0] rd_share;
  logic [NR*NR-1:0] rd_rival;
  logic [NR*NR-1:0] rd_first;
  logic [NR*BANKS-1:0] rd_bank_req;
  logic [NR-1:0] rd_grant;
  logic [TAG_W-1:0] xl_tag;
  logic [OPND_W-1:0] xl_opnd;
  logic [VL_W-1:0] xl_index;
  logic lk_inflight;
  logic lk_xlane;
  logic lk_in_range;
  logic lk_released;
  logic lk_drop;
  logic lk_written;
  logic [REG_W-1:0] lk_base;
  logic [2:0] lk_eew;
  logic [1:0] lk_emul;
  logic [1:0] lk_frac;
  logic [TAG_W-1:0] raw_tag;
  logic [XL_REQS*WORD_W-1:0] raw_word;
  logic [XL_REQS-1:0] raw_ok;
  logic rel_valid;
  logic [TAG_W-1:0] rel_tag;
  logic [OPND_W-1:0] rel_opnd;
  logic [NW-1:0] s_wr_valid;
  logic [NW-1:0] s_wr_ready;
  logic [NW*TAG_W-1:0] s_wr_tag;
  logic [NW*GRP_W-1:0] s_wr_group;
  logic [NW*DLEN-1:0] s_wr_data;
  logic [NW*DBYTES-1:0] s_wr_elem_en;
  logic [NW-1:0] s_wr_last;
  logic [NW-1:0] wr_req;
  logic [NW*TAG_W-1:0] wr_tag;
  logic [NW*GRP_W-1:0] wr_group;
  logic [NW*BANK_W-1:0] wr_bank;
  logic [NW*ROW_W-1:0] wr_row;
  logic [NW*TAG_W-1:0] wr_age;
  logic [NW*DBYTES-1:0] wr_be;
  logic [NW*DLEN-1:0] wr_data;
  logic [NW-1:0] wr_accept;
  logic [BANKS*QCNT_W-1:0] wq_count;
  logic m_wr_oldest_valid;
  logic [TAG_W-1:0] m_wr_oldest_tag;
  logic [NW-1:0] m_wr_accept;
  logic [NW*TAG_W-1:0] m_wr_accept_tag;
  logic [NW*GRP_W-1:0] m_wr_accept_group;
  logic m_ld_accept;
  logic ld_valid;
  logic [TAG_W-1:0] ld_tag;
  logic [GRP_W-1:0] ld_group;
  logic [DBYTES-1:0] ld_elem_en;
  logic ld_last;
  logic ld_push;
  logic ld_drop;
  logic [BANK_W-1:0] ld_bank;
  logic [ROW_W-1:0] ld_row;
  logic [DBYTES-1:0] ld_be;
  logic [NSLOT-1:0] ld_tag_ready;
  logic [3:0] tb_free;
  logic [TB_DEPTH-1:0] tb_valid;
  logic [TB_DEPTH-1:0] tb_alloc;
  logic [TB_DEPTH*TAG_W-1:0] tb_tag;
  logic [TB_DEPTH*GRP_W-1:0] tb_group;
  logic [TB_DEPTH-1:0] tb_last;
  logic [TB_DEPTH-1:0] tb_clear;
  logic [TB_DEPTH-1:0] tb_leave;
  logic [NSLOT-1:0] tag_busy;
  logic [TAG_W-1:0] head_tag;
  logic [NSRC-1:0] err_valid;
  logic [NSRC*ERR_W-1:0] err_code;
  logic [NSRC*TAG_W-1:0] err_tag;
  logic perf_iss_undo_stall;
  logic [NW-1:0] wr_save;
  logic ld_save;
  logic cmt_valid;
  logic [TAG_W-1:0] cmt_tag;
  logic kill_valid;
  logic [TAG_W-1:0] kill_tag;
  logic kill_fault;
  logic [NSLOT-1:0] kill_set;
  logic [GRP_W-1:0] kill_group;
  logic [DBYTES-1:0] kill_be;
  logic [GRP_W-1:0] kill_mask;
  logic reserve_ask;
  logic reserve_take;
  logic [TAG_W-1:0] reserve_tag;
  logic [NSUB*UNDO_CNT_W-1:0] reserve_need;
  logic [NSUB*UNDO_CNT_W-1:0] reserve_room;
  logic rb_busy;
  logic rb_done;
  logic drain_busy;
  logic [NSLOT-1:0] tag_held;

  dvr_chain #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_dut (
      .*
  );

  always #5 clk = ~clk;

  // FAILURES
  int errors = 0;
  int cycle = 0;

  string phase = "reset";

  task automatic fail(string msg);
    if (errors == 0) dump_slots();
    $error("cycle %0d (%s): %s", cycle, phase, msg);
    errors++;
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL tb_chain: %0d errors", errors);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_chain: watchdog after %0d cycles", cycle);
  end

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // REFERENCE MODEL
  // Age is kept as an issue sequence number and words as register x WPR +
  // group, so the model shares none of the unit's rank or bitmap arithmetic.
  bit m_valid[NSLOT];
  bit m_committed[NSLOT];
  longint m_seq[NSLOT];
  longint m_seq_next;
  int m_expected;
  bit m_has_dest[NSLOT];
  int m_vd_reg[NSLOT];
  int m_vd_eew[NSLOT];
  bit m_vd_elem0[NSLOT];
  int m_vl[NSLOT];
  int m_vstart[NSLOT];
  int m_dlo[NSLOT];
  int m_dhi[NSLOT];
  bit m_closed[NSLOT][NGRP];
  bit m_ldlast[NSLOT][NGRP];
  bit m_op_rd[NSLOT][NOPND];  // read through the read ports
  int m_op_reg[NSLOT][NOPND];
  int m_op_lo[NSLOT][NOPND];
  int m_op_hi[NSLOT][NOPND];
  int m_op_ptr[NSLOT][NOPND];
  bit m_op_xl[NSLOT][NOPND];  // declared cross-lane
  bit m_op_held[NSLOT][NOPND];  // cross-lane and not released
  int m_op_eew[NSLOT][NOPND];
  int m_op_emul[NSLOT][NOPND];  // log2 of the registers in the group
  int m_op_frac[NSLOT][NOPND];  // log2 of 1 / EMUL for a fraction
  bit m_written_prev[NSLOT][NOPND];  // register group clear of RAW in the last cycle

  bit m_spec[NSLOT];
  bit m_touched[NSLOT][NGRP];  // group saved since issue

  // Speculation state: a kill taken in the last cycle, the lane outputs
  // expected from it and the rollback fields it latched
  bit m_kill_rec;
  bit e_kill_valid;
  int e_kill_tag;
  bit e_kill_fault;
  logic [NSLOT-1:0] e_kill_set;
  int e_kill_group;
  logic [DBYTES-1:0] e_kill_be;
  bit e_cmt_valid;
  int e_cmt_tag;
  int m_rb_tag_seen;
  bit m_rb_fault_seen;
  int m_rb_vstart_seen;
  int res_bound[7];  // EMUL 1, 2, 4, 8, 1/2, 1/4, 1/8
  bit m_res_take;  // reservation sent to the logs this cycle
  int m_res_tag;
  int m_res_need[NSUB];
  bit e_res_take;  // and the one expected in the next cycle
  int e_res_tag;
  int e_res_need[NSUB];

  // Errors expected on the status port in the next cycle
  bit e_valid[NSRC];
  int e_code[NSRC];
  int e_tag[NSRC];

  function automatic int eew_bits(int eew);
    return (eew == 4) ? 1 : (8 << eew);
  endfunction

  function automatic void m_body(input int eew, input bit elem0, input bit is_dest, input int vl,
                                 input int vstart, output int lo, output int hi);
    int b;
    lo = 0;
    hi = 0;
    if (elem0) begin
      if (!is_dest || vstart < vl) hi = 1;
    end else if (vstart < vl) begin
      b  = eew_bits(eew);
      lo = (vstart * b) / DLEN;
      hi = (vl * b + DLEN - 1) / DLEN;
    end
  endfunction

  function automatic void m_reset();
    for (int s = 0; s < NSLOT; s++) begin
      m_valid[s] = 0;
      m_committed[s] = 0;
      for (int g = 0; g < NGRP; g++) m_touched[s][g] = 0;
    end
    m_kill_rec   = 0;
    foreach (m_drain_hold[s]) m_drain_hold[s] = 0;
    foreach (m_written_prev[s, o]) m_written_prev[s][o] = 0;
    m_res_take   = 0;
    e_res_take   = 0;
    e_kill_valid = 0;
    e_cmt_valid  = 0;
    m_expected   = 0;
    for (int n = 0; n < NSRC; n++) e_valid[n] = 0;
  endfunction

  function automatic bit m_older(int s, int t);
    return m_valid[s] && m_seq[s] < m_seq[t];
  endfunction

  function automatic int m_head();
    int h = m_expected;
    longint best = -1;
    for (int s = 0; s < NSLOT; s++) begin
      if (m_valid[s] && (best < 0 || m_seq[s] < best)) begin
        best = m_seq[s];
        h = s;
      end
    end
    return h;
  endfunction

  function automatic int m_rank(int t);
    return (t - m_head() + NSLOT) % NSLOT;
  endfunction

  function automatic bit m_dest_open(int s);
    if (!m_valid[s] || !m_has_dest[s]) return 0;
    for (int g = m_dlo[s]; g < m_dhi[s]; g++) if (!m_closed[s][g]) return 1;
    return 0;
  endfunction

  function automatic int m_oldest_uncommitted();
    int o = -1;
    for (int s = 0; s < NSLOT; s++) begin
      if (m_valid[s] && !m_committed[s] && (o < 0 || m_seq[s] < m_seq[o])) o = s;
    end
    return o;
  endfunction

  // Bank map of register r, group g of that register
  function automatic void m_map(input int base, input int group, output int bank, output int row);
    int r, g, a, shift, x, skew;
    r = base + group / WPR;
    g = group % WPR;
    a = r * WPR + g;
    row = a / BANKS;
    shift = 0;
    while ((1 << shift) < BANKS / WPR) shift++;
    x = r >> shift;
    skew = 0;
    while (x > 0) begin
      skew += x % BANKS;
      x /= BANKS;
    end
    bank = (a + skew) % BANKS;
  endfunction

  // RAW and WAW: an older destination with the word in an open body group
  function automatic bit m_writer_open(int t, int word);
    for (int s = 0; s < NSLOT; s++) begin
      if (!m_older(s, t) || !m_has_dest[s]) continue;
      for (int g = m_dlo[s]; g < m_dhi[s]; g++) begin
        if (!m_closed[s][g] && m_vd_reg[s] * WPR + g == word) return 1;
      end
    end
    return 0;
  endfunction

  // WAR: an older read operand that still has the word ahead of its pointer,
  // or an older cross-lane operand of that register group not yet released
  function automatic bit m_reader_ahead(int t, int word);
    for (int s = 0; s < NSLOT; s++) begin
      if (!m_older(s, t)) continue;
      for (int o = 0; o < NOPND; o++) begin
        if (m_op_held[s][o] && word >= m_op_reg[s][o] * WPR &&
            word < m_op_reg[s][o] * WPR + (WPR << m_op_emul[s][o]))
          return 1;
        if (!m_op_rd[s][o]) continue;
        if (word >= m_op_reg[s][o] * WPR + m_op_ptr[s][o] && word < m_op_reg[s][o] * WPR + m_op_hi[s][o])
          return 1;
      end
    end
    return 0;
  endfunction

  // The same without the cross-lane operands
  function automatic bit m_reader_ahead_ports(int t, int word);
    for (int s = 0; s < NSLOT; s++) begin
      if (!m_older(s, t)) continue;
      for (int o = 0; o < NOPND; o++) begin
        if (!m_op_rd[s][o]) continue;
        if (word >= m_op_reg[s][o] * WPR + m_op_ptr[s][o] && word < m_op_reg[s][o] * WPR + m_op_hi[s][o])
          return 1;
      end
    end
    return 0;
  endfunction

  function automatic int m_read_code(int t, int o, int j);
    if (!m_valid[t]) return ERR_NOTAG;
    if (!m_op_rd[t][o]) return ERR_OPERAND;
    if (j < m_op_lo[t][o] || j >= m_op_hi[t][o] || m_op_ptr[t][o] >= m_op_hi[t][o])
      return ERR_RANGE;
    if (j != m_op_ptr[t][o]) return ERR_ORDER;
    return ERR_NONE;
  endfunction

  function automatic int m_write_code(int t, int j, bit load);
    if (!m_valid[t]) return ERR_NOTAG;
    if (!m_has_dest[t] || (load && !g_is_load[t])) return ERR_OPERAND;
    if (j < m_dlo[t] || j >= m_dhi[t]) return ERR_RANGE;
    if (m_closed[t][j] || (load && m_ldlast[t][j])) return ERR_CLOSED;
    return ERR_NONE;
  endfunction

  // Bytes written, element by element
  function automatic logic [DBYTES-1:0] m_be(int t, int j, logic [DBYTES-1:0] en);
    logic [DBYTES-1:0] be;
    int eew, vl, vstart, size, n, bit_index;
    bit hit;
    eew = m_vd_eew[t];
    vl = m_vl[t];
    vstart = m_vstart[t];
    be = '0;
    for (int k = 0; k < DBYTES; k++) begin
      if (m_vd_elem0[t]) begin
        size  = (eew == 4) ? 1 : (1 << eew);
        be[k] = j == 0 && k < size && en[0] && vstart < vl;
      end else if (eew == 4) begin
        hit = 0;
        for (int b = 0; b < 8; b++) begin
          bit_index = (j * DBYTES + k) * 8 + b;
          if (bit_index >= vstart && bit_index < vl) hit = 1;
        end
        be[k] = en[k] && hit;
      end else begin
        size  = 1 << eew;
        n     = (j * DBYTES + k) / size;
        be[k] = n >= vstart && n < vl && en[n%(DBYTES/size)];
      end
    end
    return be;
  endfunction

  function automatic bit m_complete(int t);
    if (!m_committed[t] || tag_busy[t] || st_has(t)) return 0;
    if (m_dest_open(t)) return 0;
    for (int o = 0; o < NOPND; o++) if (m_op_rd[t][o] && m_op_ptr[t][o] < m_op_hi[t][o]) return 0;
    for (int o = 0; o < NOPND; o++) if (m_op_held[t][o]) return 0;
    return 1;
  endfunction

  // Free entries kept for the open loads older than the tag: three for the
  // oldest of them and one for every other
  function automatic int m_open_older(int t);
    int n = 0;
    for (int s = 0; s < NSLOT; s++) if (m_older(s, t) && m_dest_open(s) && g_is_load[s]) n++;
    return (n > 0) ? n + 2 : 0;
  endfunction

  function automatic logic [NSLOT-1:0] m_ld_ready();
    logic [NSLOT-1:0] ready;
    for (int t = 0; t < NSLOT; t++) ready[t] = rst_n && m_valid[t] && tb_free > m_open_older(t);
    return ready;
  endfunction

  // Issue checks on the descriptor now on the issue port
  function automatic int m_issue_code();
    bit decl [5];
    int eew  [5];
    bit elem0[5];
    int base [5];
    int sew, lmul8, num, emul, vlmax;
    for (int i = 0; i < 3; i++) begin
      decl[i]  = s_iss_src_en[i];
      eew[i]   = s_iss_src_eew[3*i+:3];
      elem0[i] = s_iss_src_elem0[i];
      base[i]  = s_iss_src_reg[REG_W*i+:REG_W];
    end
    decl[3]  = !s_iss_vm;
    eew[3]   = 4;
    elem0[3] = 0;
    base[3]  = 0;
    decl[4]  = s_iss_vd_en;
    eew[4]   = s_iss_vd_eew;
    elem0[4] = s_iss_vd_elem0;
    base[4]  = s_iss_vd_reg;

    if (s_iss_vill || s_iss_vsew > 3 || s_iss_vlmul == 3'b100) return ERR_VILL;
    sew   = 8 << s_iss_vsew;
    lmul8 = (s_iss_vlmul < 4) ? (8 << s_iss_vlmul) : (8 >> (8 - s_iss_vlmul));
    if (sew > ELEN) return ERR_SEW;
    for (int i = 0; i < 5; i++) begin
      if (decl[i] && (eew[i] > 4 || (eew[i] < 4 && (8 << eew[i]) > ELEN))) return ERR_SEW;
    end
    for (int i = 0; i < 5; i++) begin
      if (!decl[i] || eew[i] == 4 || elem0[i]) continue;
      num = lmul8 * (8 << eew[i]);  // EMUL x 8 x SEW
      if (num < sew || num > 64 * sew) return ERR_EMUL;
    end
    for (int i = 0; i < 5; i++) begin
      if (!decl[i] || eew[i] == 4 || elem0[i]) continue;
      emul = lmul8 * (8 << eew[i]) / sew / 8;
      if (emul >= 1 && (base[i] % emul != 0 || base[i] + emul > NREGS)) return ERR_ALIGN;
    end
    vlmax = lmul8 * VLEN / (8 * sew);
    if (s_iss_vl > vlmax) return ERR_VL;
    if (s_iss_tag != m_expected) return ERR_TAG;
    if (!s_iss_spec) begin
      for (int s = 0; s < NSLOT; s++) if (m_valid[s] && !m_committed[s]) return ERR_NONSPEC;
    end
    if (s_iss_spec && s_iss_vd_en) begin
      int need[NSUB];
      m_need(need);
      foreach (need[n]) if (need[n] > SUB_DEPTH) return ERR_UNDO;
    end
    return ERR_NONE;
  endfunction

  // Destination body groups of the offered issue per sub-log
  function automatic void m_need(output int need[NSUB]);
    int lo, hi, bank, row;
    foreach (need[n]) need[n] = 0;
    m_body(s_iss_vd_eew, s_iss_vd_elem0, 1, s_iss_vl, s_iss_vstart, lo, hi);
    for (int g = lo; g < hi; g++) begin
      m_map(s_iss_vd_reg, g, bank, row);
      need[bank%NSUB]++;
    end
  endfunction

  // Largest count one sub-log takes from a whole register group, over every
  // aligned base register, capped at the sub-log depth; a fractional group
  // is the first WPR / 2 ** k groups of one register, at least one
  function automatic void m_res_bounds();
    int bank, row, worst, regs, groups;
    int count[NSUB];
    for (int e = 0; e < 7; e++) begin
      worst  = 0;
      regs   = (e < 4) ? 1 << e : 1;
      groups = (e < 4) ? regs * WPR : (((WPR >> (e - 3)) > 0) ? WPR >> (e - 3) : 1);
      for (int base = 0; base + regs <= NREGS; base += regs) begin
        foreach (count[n]) count[n] = 0;
        for (int g = 0; g < groups; g++) begin
          m_map(base, g, bank, row);
          count[bank%NSUB]++;
        end
        foreach (count[n]) if (count[n] > worst) worst = count[n];
      end
      res_bound[e] = (worst > SUB_DEPTH) ? SUB_DEPTH : worst;
    end
  endfunction

  // bound index of the offered destination: log2 EMUL, 4 to 6 for 1/2 to
  // 1/8, EEW 1 and below 1/8 as 1, above 8 as 8
  function automatic int m_emul_log();
    int lmul_log, e;
    if (s_iss_vill || s_iss_vsew > 3 || s_iss_vlmul == 4 || s_iss_vd_eew > 4) return 3;
    if (s_iss_vd_elem0 || s_iss_vd_eew == 4) return 0;
    lmul_log = (s_iss_vlmul < 4) ? int'(s_iss_vlmul) : int'(s_iss_vlmul) - 8;
    // four-bit arithmetic as in the unit, which only reserved codes reach
    e = (lmul_log + int'(s_iss_vd_eew[1:0]) - int'(s_iss_vsew)) & 15;
    if (e >= 13) return 19 - e;
    if (e >= 8) return 0;
    if (e > 3) return 3;
    return e;
  endfunction

  function automatic bit m_room_ok();
    if (!(s_iss_spec && s_iss_vd_en)) return 1;
    // a reservation on its way to the logs is not in their room yet
    for (int n = 0; n < NSUB; n++) begin
      if (reserve_room[n*UNDO_CNT_W+:UNDO_CNT_W] <
          res_bound[m_emul_log()] + (m_res_take ? m_res_need[n] : 0))
        return 0;
    end
    return 1;
  endfunction

  // Issue ready without the reservation bound
  function automatic bit m_iss_clear();
    return rst_n && !s_kill_valid && !m_valid[m_expected] && !m_kill_rec && !rb_busy &&
        !tag_held[m_expected] && !tag_busy[m_expected] && !st_has(m_expected);
  endfunction

  function automatic bit m_kill_ready();
    return rst_n && !m_kill_rec && !rb_busy && !drain_busy;
  endfunction

  // Code of the kill now offered: 0 when taken
  function automatic int m_kill_code();
    int t;
    t = s_kill_tag;
    if (!m_valid[t] || m_committed[t] || !m_spec[t]) return ERR_KILL;
    if (!s_kill_fault) return ERR_NONE;
    // a legal commit of an older tag in the same cycle counts
    for (int s = 0; s < NSLOT; s++) begin
      if (m_valid[s] && !m_committed[s] && m_seq[s] < m_seq[t] &&
          !(s_cmt_valid && s == s_cmt_tag && s == m_oldest_uncommitted()))
        return ERR_KILL;
    end
    if (s_kill_index >= m_vl[t]) return ERR_KILL;
    if (m_vd_eew[t] == 4 && s_kill_index % 8 != 0) return ERR_KILL;
    return ERR_NONE;
  endfunction

  // Save flag of a write of tag t to group j with byte enables be
  function automatic bit m_save(int t, int j, logic [DBYTES-1:0] be);
    return m_valid[t] && m_spec[t] && !m_committed[t] && !m_touched[t][j] && be != '0;
  endfunction

  // WRITE PORT STAGES
  // Writes taken at a port wait here in arrival order until the lane takes
  // the one the unit offers, or the unit refuses one. A write's slot, its
  // destination and its range are checked at the handshake, and the rest
  // in every cycle.
  typedef struct {
    int port;
    int tag;
    int group;
    bit last;
    logic [DBYTES-1:0] en;
    int code;
    bit kept;
    longint seq;
  } st_entry_t;

  st_entry_t st[$];
  longint st_seq_next;
  int st_offer[NW];  // entry the unit must offer, or -1
  longint st_offer_seq[NW];  // the write picked for this cycle's offer, or -1
  int st_refuse[NW];  // entry the unit must refuse, or -1
  bit e_acc_valid[NW];  // acceptance pulses expected in the next cycle
  int e_acc_tag[NW];
  int e_acc_group[NW];
  bit e_ld_accept;
  longint watch_seq[NW];  // directed write followed to its end, or -1
  int watch_code[NW];  // -1 while it waits, -2 when killed

  function automatic bit st_has(int t);
    foreach (st[i]) if (st[i].tag == t) return 1;
    return 0;
  endfunction

  function automatic int st_code(int i);
    if (!m_valid[st[i].tag]) return ERR_NOTAG;
    if (st[i].code != ERR_NONE) return st[i].code;
    if (m_closed[st[i].tag][st[i].group]) return ERR_CLOSED;
    return ERR_NONE;
  endfunction

  function automatic bit st_checked(int i);
    return !m_hold() && !m_drain_hold[st[i].tag];
  endfunction

  function automatic bit st_hazard(int i);
    int word = m_vd_reg[st[i].tag] * WPR + st[i].group;
    return m_writer_open(st[i].tag, word) || m_reader_ahead(st[i].tag, word);
  endfunction

  // The offer was picked in the cycle before, and this cycle's holds
  // withdraw it. Arrival order alone picks the refusal.
  task automatic st_pick();
    for (int p = 0; p < NW; p++) begin
      st_offer[p]  = -1;
      st_refuse[p] = -1;
      foreach (st[i]) if (st[i].seq == st_offer_seq[p]) st_offer[p] = i;
      if (st_offer_seq[p] >= 0 && st_offer[p] < 0)
        fail($sformatf("write port %0d: the offered write left its stage", p));
      if (st_offer[p] >= 0 && !st_checked(st_offer[p])) st_offer[p] = -1;
    end
    foreach (st[i]) begin
      int p = st[i].port;
      if (!st_checked(i)) continue;
      if (st_code(i) != ERR_NONE && st_refuse[p] < 0) st_refuse[p] = i;
    end
  endtask

  // Next cycle's offer: a clear write that stays, whose bank queue keeps a
  // free entry whatever this cycle writes to it, the oldest instruction
  // first and then the earliest arrival. A closing write that leaves now
  // leaves the later writes of its group to be refused.
  function automatic void st_pick_next(bit killed[NSLOT]);
    for (int p = 0; p < NW; p++) begin
      bit taken;
      int next;
      taken = wr_accept[p] && st_offer[p] >= 0;
      next = -1;
      foreach (st[i]) begin
        int bank;
        int row;
        bit ahead;
        if (st[i].port != p || (taken && i == st_offer[p]) || i == st_refuse[p] ||
            killed[st[i].tag])
          continue;
        if (!st_checked(i) || st_code(i) != ERR_NONE || st_hazard(i)) continue;
        ahead = 0;
        for (int k = 0; k < i; k++) begin
          if (st[k].port == p && st[k].tag == st[i].tag && st[k].group == st[i].group &&
              !(taken && k == st_offer[p]) && k != st_refuse[p] && !killed[st[k].tag])
            ahead = 1;
        end
        if (taken && st[st_offer[p]].last && st[st_offer[p]].tag == st[i].tag &&
            st[st_offer[p]].group == st[i].group)
          ahead = 1;
        m_map(m_vd_reg[st[i].tag], st[i].group, bank, row);
        if (ahead || l_count[bank] >= WQ_DEPTH - 1) continue;
        if (next < 0 || m_seq[st[i].tag] < m_seq[st[next].tag]) next = i;
      end
      st_offer_seq[p] = (next >= 0) ? st[next].seq : -1;
    end
  endfunction

  function automatic void st_reset();
    st.delete();
    for (int p = 0; p < NW; p++) begin
      st_offer_seq[p] = -1;
      e_acc_valid[p] = 0;
      watch_seq[p] = -1;
      watch_code[p] = -1;
    end
    e_ld_accept = 0;
  endfunction

  // REQUESTER AND LANE MODELS
  bit g_is_load[NSLOT];
  int g_port[NSLOT][NGRP];  // write port of each destination group
  int g_left[NSLOT][NGRP];  // writes or returns still to send
  bit g_sent_last[NSLOT][NGRP];  // the closing write is taken
  bit iss_is_load;

  assign s_iss_ld = iss_is_load;

  bit rd_hold[NR];

  // Bank write queues, reduced to a lifetime per accepted write, and a
  // queue fill per bank drawn apart from it
  int q_tag[$];
  int q_life[$];
  int l_count[BANKS];

  // Transfer buffer entries, with an arrival number each
  bit b_valid[TB_DEPTH];
  int b_tag[TB_DEPTH];
  int b_group[TB_DEPTH];
  bit b_last[TB_DEPTH];
  int b_bank[TB_DEPTH];
  longint b_seq[TB_DEPTH];
  longint b_seq_next;
  int alloc_index;
  bit b_clear_next[TB_DEPTH];  // tb_clear expected in the next cycle

  // Undo log of lane 0, reduced to its status outputs
  int lm_rb;  // cycles of rollback left
  int lm_drain;  // restores left
  logic [NSLOT-1:0] lm_held;
  int lm_room[NSUB];
  int room_force;  // every sub-log shows this room when not negative
  bit lm_busy_force;  // tag_busy of the expected tag held high
  bit room_random;  // sub-log rooms wander

  // Directed requests replace the random ones for one cycle
  bit random_on;
  bit kill_on;
  bit d_kill;
  int d_kill_tag;
  bit d_kill_fault;
  int d_kill_index;
  int last_kill_code;
  bit issue_on;
  bit inject_on;
  bit tb_hold;
  bit d_iss;
  bit d_cmt;
  int d_cmt_tag;
  bit d_rd[NR];
  int d_rd_tag[NR];
  int d_rd_opnd[NR];
  int d_rd_group[NR];
  bit d_wr[NW];
  int d_wr_tag[NW];
  int d_wr_group[NW];
  bit d_wr_last[NW];
  logic [DBYTES-1:0] d_wr_en[NW];
  bit d_ld;
  int d_ld_tag;
  int d_ld_group;
  bit d_ld_last;
  bit d_xl;
  int d_xl_tag;
  int d_xl_opnd;
  bit d_rel;
  int d_rel_tag;
  int d_rel_opnd;

  // Codes the model gave the requests of the last cycle
  int last_iss_code;
  int last_rd_code[NR];
  int last_wr_code[NW];
  int last_ld_code;
  bit last_iss_fire;

  // COVERAGE
  int cov_iss[16];
  int cov_rd[16];
  int cov_wr[16];
  int cov_ld[16];
  int cov_cmt_err;
  int cov_raw;
  int cov_share;  // port pairs marked as reading one word
  int cov_drain_hold;  // reads and writes held for the drain
  int cov_waw;
  int cov_war;
  int cov_retire;
  int cov_reset;
  int cov_issue;
  int cov_reserved;
  int cov_held_back;
  int cov_overtake;
  int cov_multi_leave;
  int cov_blocked_entry;
  int cov_be[6];
  int cov_grant;
  int cov_accept;
  int cov_order_checks;
  int last_progress;
  int cov_kill;
  int cov_fault;
  int cov_kill_err;
  int cov_kill_busy;
  int cov_clash;
  int cov_undo_stall;
  int cov_err_undo;
  int cov_save[5];  // saved, group already saved, committed, not speculative, no byte
  int cov_killed_drop;
  int cov_xl_issue;
  int cov_xl_war;  // writes held by a cross-lane operand alone
  int cov_xl_lookup;
  int cov_xl_raw;
  int cov_xl_clear;
  int cov_xl_drop;
  int cov_release;
  int cov_xl_bypass;  // release seen by the lookup in its own cycle
  int cov_xl_frac;
  int cov_xl_in_range;
  int cov_xl_past_range;

  function automatic void lane_reset();
    st_reset();
    q_tag.delete();
    q_life.delete();
    foreach (l_count[b]) l_count[b] = 0;
    for (int e = 0; e < TB_DEPTH; e++) b_valid[e] = 0;
    for (int p = 0; p < NR; p++) rd_hold[p] = 0;
    lm_rb = 0;
    lm_drain = 0;
    lm_held = '0;
    foreach (lm_room[n]) lm_room[n] = SUB_DEPTH;
  endfunction

  function automatic int tb_count();
    int n = 0;
    foreach (b_valid[e]) n += b_valid[e];
    return n;
  endfunction

  // Lane outputs that come from its flops
  function automatic void lane_outputs();
    for (int b = 0; b < BANKS; b++) begin
      if (chance(10)) l_count[b] = chance(25) ? $urandom_range(WQ_DEPTH - 1, WQ_DEPTH) : 0;
      wq_count[b*QCNT_W+:QCNT_W] = QCNT_W'(l_count[b]);
    end
    tag_busy = '0;
    foreach (q_tag[i]) tag_busy[q_tag[i]] = 1'b1;
    tb_free  = 4'(TB_DEPTH - tb_count());
    tb_valid = '0;
    tb_tag   = '0;
    tb_group = '0;
    tb_last  = '0;
    tb_alloc = '0;
    tb_leave = '0;
    // Free entries show stale fields, which the unit must ignore
    for (int e = 0; e < TB_DEPTH; e++) begin
      if (!b_valid[e]) begin
        tb_tag[e*TAG_W+:TAG_W] = TAG_W'($urandom);
        tb_group[e*GRP_W+:GRP_W] = GRP_W'($urandom);
        tb_last[e] = chance(50);
        continue;
      end
      tag_busy[b_tag[e]] = 1'b1;
      tb_valid[e] = 1'b1;
      tb_tag[e*TAG_W+:TAG_W] = TAG_W'(b_tag[e]);
      tb_group[e*GRP_W+:GRP_W] = GRP_W'(b_group[e]);
      tb_last[e] = b_last[e];
    end
    if (lm_busy_force) tag_busy[m_expected] = 1'b1;

    // Undo log status
    rb_busy = lm_rb > 0;
    rb_done = lm_rb == 1;
    drain_busy = lm_drain > 0;
    tag_held = lm_held;
    for (int n = 0; n < NSUB; n++)
    reserve_room[n*UNDO_CNT_W+:UNDO_CNT_W] = UNDO_CNT_W'(room_force >= 0 ? room_force : lm_room[n]);
  endfunction

  // The rollback runs RB_LATENCY cycles from kill_valid, then a random
  // drain, and the rolled-back tags stay held for a while.
  function automatic void undo_step();
    if (lm_rb > 0) lm_rb--;
    else if (lm_drain > 0) lm_drain--;
    for (int t = 0; t < NSLOT; t++) if (lm_held[t] && lm_rb == 0 && chance(30)) lm_held[t] = 1'b0;
    for (int n = 0; n < NSUB; n++) begin
      if (room_random && chance(4)) lm_room[n] = $urandom_range(SUB_DEPTH);
      else if (lm_room[n] < SUB_DEPTH && chance(20)) lm_room[n]++;
    end
    if (kill_valid) begin
      lm_rb = RB_LATENCY;
      lm_drain = chance(30) ? 0 : $urandom_range(1, 12);
      lm_held = lm_held | kill_set;
    end
  endfunction

  // An entry may leave once its flag is set and no earlier return of its
  // (tag, group) is still in the buffer.
  function automatic bit tb_eligible(int e);
    if (!b_valid[e] || !tb_clear[e]) return 0;
    for (int f = 0; f < TB_DEPTH; f++) begin
      if (b_valid[f] && b_tag[f] == b_tag[e] && b_group[f] == b_group[e] && b_seq[f] < b_seq[e])
        return 0;
    end
    return 1;
  endfunction

  function automatic int tb_rank(int t);
    return int'(TAG_W'(t - head_tag));
  endfunction

  // Order of the bank pick: oldest tag, then earliest arrival
  function automatic bit tb_first(int e, int f);
    if (tb_rank(b_tag[e]) != tb_rank(b_tag[f])) return tb_rank(b_tag[e]) < tb_rank(b_tag[f]);
    return b_seq[e] < b_seq[f];
  endfunction

  // WAW or WAR against the model state, or a tag no longer in flight
  function automatic bit b_blocked(int e);
    int t, word;
    t = b_tag[e];
    if (!m_valid[t]) return 1;
    word = m_vd_reg[t] * WPR + b_group[e];
    return m_writer_open(t, word) || m_reader_ahead(t, word);
  endfunction

  function automatic int pick_reg(int emul);
    int pool;
    pool = 8 * $urandom_range(3);
    if (emul >= 8) return pool;
    return pool + emul * $urandom_range(8 / emul - 1);
  endfunction

  function automatic int lmul8_of(int vlmul);
    return (vlmul < 4) ? (8 << vlmul) : (8 >> (8 - vlmul));
  endfunction

  // A mostly legal descriptor with overlapping registers
  task automatic gen_issue();
    int sew, lmul8, vlmax, vsew, vlmul, eew, emul8, vl;
    int lmul_codes[7] = '{0, 1, 2, 3, 5, 6, 7};
    if (chance(4)) begin
      s_iss_tag = TAG_W'($urandom);
      s_iss_spec = chance(50);
      s_iss_vsew = 3'($urandom);
      s_iss_vlmul = 3'($urandom);
      s_iss_vill = chance(20);
      s_iss_vl = VL_W'($urandom_range(VLEN + 2));
      s_iss_vstart = VL_W'($urandom_range(VLEN));
      s_iss_vm = chance(50);
      s_iss_src_en = 3'($urandom);
      s_iss_src_reg = (3 * REG_W)'($urandom);
      s_iss_src_eew = 9'($urandom);
      s_iss_src_xlane = 3'($urandom);
      s_iss_src_elem0 = 3'($urandom);
      s_iss_vd_en = chance(80);
      s_iss_vd_reg = REG_W'($urandom);
      s_iss_vd_eew = 3'($urandom);
      s_iss_vd_elem0 = chance(10);
      iss_is_load = chance(30);
      return;
    end
    vsew  = $urandom_range((ELEN == 64) ? 3 : 2);
    vlmul = lmul_codes[$urandom_range(6)];
    sew   = 8 << vsew;
    lmul8 = lmul8_of(vlmul);
    vlmax = lmul8 * VLEN / (8 * sew);
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: vl = vlmax;
      4: vl = 0;
      5: vl = (vlmax > 0) ? 1 : 0;
      default: vl = $urandom_range(vlmax);
    endcase
    s_iss_tag = TAG_W'(chance(96) ? m_expected : $urandom);
    s_iss_spec = chance(92);
    s_iss_vsew = 3'(vsew);
    s_iss_vlmul = 3'(vlmul);
    s_iss_vill = chance(1);
    s_iss_vl = VL_W'(vl);
    s_iss_vstart = VL_W'(chance(70) ? 0 : (chance(90) ? $urandom_range(vl) : $urandom_range(VLEN)));
    s_iss_vm = chance(50);
    for (int i = 0; i < 3; i++) begin
      eew = vsew;
      case ($urandom_range(
          9
      ))
        0: eew = 4;
        1: if (vsew < 3 && (16 << vsew) <= ELEN) eew = vsew + 1;
        2: if (vsew > 0) eew = vsew - 1;
        default: eew = vsew;
      endcase
      emul8 = lmul8 * eew_bits(eew) / sew;
      if (eew != 4 && (emul8 < 1 || emul8 > 64)) eew = vsew;
      emul8 = (eew == 4) ? 8 : lmul8 * eew_bits(eew) / sew;
      s_iss_src_en[i] = chance(60);
      s_iss_src_eew[3*i+:3] = 3'(eew);
      s_iss_src_elem0[i] = chance(8);
      s_iss_src_xlane[i] = chance(10);
      s_iss_src_reg[REG_W*i+:REG_W] =
          REG_W'(s_iss_src_elem0[i] ? $urandom_range(31) : pick_reg(emul8 / 8));
    end
    eew = vsew;
    case ($urandom_range(
        9
    ))
      0: eew = 4;
      1, 2: if (vsew < 3 && (16 << vsew) <= ELEN) eew = vsew + 1;
      3: if (vsew > 0) eew = vsew - 1;
      default: eew = vsew;
    endcase
    emul8 = lmul8 * eew_bits(eew) / sew;
    if (eew != 4 && (emul8 < 1 || emul8 > 64)) eew = vsew;
    emul8 = (eew == 4) ? 8 : lmul8 * eew_bits(eew) / sew;
    s_iss_vd_en = chance(85);
    s_iss_vd_eew = 3'(eew);
    s_iss_vd_elem0 = chance(8);
    s_iss_vd_reg = REG_W'(s_iss_vd_elem0 ? $urandom_range(31) : pick_reg(emul8 / 8));
    iss_is_load = chance(35);
  endtask

  task automatic set_desc(int tag, bit spec, int vsew, int vlmul, int vl, int vstart, bit vm);
    s_iss_tag = TAG_W'(tag);
    s_iss_spec = spec;
    s_iss_vsew = 3'(vsew);
    s_iss_vlmul = 3'(vlmul);
    s_iss_vill = 1'b0;
    s_iss_vl = VL_W'(vl);
    s_iss_vstart = VL_W'(vstart);
    s_iss_vm = vm;
    s_iss_src_en = '0;
    s_iss_src_reg = '0;
    s_iss_src_eew = '0;
    s_iss_src_xlane = '0;
    s_iss_src_elem0 = '0;
    s_iss_vd_en = 1'b0;
    s_iss_vd_reg = '0;
    s_iss_vd_eew = '0;
    s_iss_vd_elem0 = 1'b0;
    iss_is_load = 0;
  endtask

  task automatic set_src(int i, int base, int eew, bit xlane, bit elem0);
    s_iss_src_en[i] = 1'b1;
    s_iss_src_reg[REG_W*i+:REG_W] = REG_W'(base);
    s_iss_src_eew[3*i+:3] = 3'(eew);
    s_iss_src_xlane[i] = xlane;
    s_iss_src_elem0[i] = elem0;
  endtask

  task automatic set_dest(int base, int eew, bit elem0);
    s_iss_vd_en = 1'b1;
    s_iss_vd_reg = REG_W'(base);
    s_iss_vd_eew = 3'(eew);
    s_iss_vd_elem0 = elem0;
  endtask

  // A request that breaks a protocol rule, or none when the draw was legal
  task automatic gen_bad_read(int p);
    int t, o, j;
    t = $urandom_range(NSLOT - 1);
    o = $urandom_range(NOPND - 1);
    j = $urandom_range(NGRP - 1);
    if (m_valid[t] && m_op_rd[t][o] && chance(60)) begin
      j = chance(50) ? m_op_ptr[t][o] + 1 : m_op_lo[t][o] - 1;
      if (j < 0 || j >= NGRP) j = $urandom_range(NGRP - 1);
    end
    if (m_read_code(t, o, j) == ERR_NONE) return;
    // At most one port holds a read that waits to be refused, so the legal
    // reads always have ports.
    for (int q = 0; q < NR; q++) begin
      if (q != p && rd_valid[q] && rd_tag[q*TAG_W+:TAG_W] == t && rd_opnd[q*OPND_W+:OPND_W] == o)
        return;
      if (q != p && rd_valid[q] && rd_hold[q] && m_read_code(
              rd_tag[q*TAG_W+:TAG_W], rd_opnd[q*OPND_W+:OPND_W], rd_group[q*GRP_W+:GRP_W]
          ) != ERR_NONE && m_read_code(t, o, j) > ERR_OPERAND)
        return;
    end
    rd_valid[p] = 1'b1;
    rd_tag[p*TAG_W+:TAG_W] = TAG_W'(t);
    rd_opnd[p*OPND_W+:OPND_W] = OPND_W'(o);
    rd_group[p*GRP_W+:GRP_W] = GRP_W'(j);
  endtask

  function automatic bit bad_write(input bit load, output int t, output int j);
    t = $urandom_range(NSLOT - 1);
    j = $urandom_range(NGRP - 1);
    if (m_valid[t] && m_has_dest[t] && chance(50)) begin
      // aim at a closed group or a taken closing return
      for (int g = 0; g < NGRP; g++) begin
        if (g >= m_dlo[t] && g < m_dhi[t] && (m_closed[t][g] || (load && m_ldlast[t][g]))) j = g;
      end
    end
    return m_write_code(t, j, load) != ERR_NONE;
  endfunction

  // Drives every request of the cycle from the model state
  // A random held cross-lane operand of a slot in flight, or t = -1
  task automatic pick_held(output int t, output int o);
    int count;
    count = 0;
    t = -1;
    o = 0;
    for (int i = 0; i < NSLOT * NOPND; i++) begin
      if (!m_valid[i/NOPND] || !m_op_held[i/NOPND][i%NOPND]) continue;
      count++;
      if ($urandom_range(count - 1) == 0) begin
        t = i / NOPND;
        o = i % NOPND;
      end
    end
  endtask

  task automatic drive_requests(bit in_reset);
    int t, j, n, pick, count;
    logic [DBYTES-1:0] en;

    // ISSUE
    s_iss_valid = 1'b0;
    if (d_iss) begin
      s_iss_valid = 1'b1;
    end else if (random_on && issue_on && chance(45)) begin
      s_iss_valid = 1'b1;
      gen_issue();
    end

    // COMMIT
    s_cmt_valid = 1'b0;
    s_cmt_tag   = '0;
    if (d_cmt) begin
      s_cmt_valid = 1'b1;
      s_cmt_tag   = TAG_W'(d_cmt_tag);
    end else if (random_on) begin
      t = m_oldest_uncommitted();
      if (t >= 0 && chance(30)) begin
        s_cmt_valid = 1'b1;
        s_cmt_tag   = TAG_W'(t);
      end else if (inject_on && chance(2)) begin
        s_cmt_valid = 1'b1;
        s_cmt_tag   = TAG_W'($urandom);
      end
    end

    // KILL
    s_kill_valid = 1'b0;
    s_kill_fault = 1'b0;
    s_kill_index = '0;
    if (d_kill) begin
      s_kill_valid = 1'b1;
      s_kill_tag   = TAG_W'(d_kill_tag);
      s_kill_fault = d_kill_fault;
      s_kill_index = VL_W'(d_kill_index);
    end else if (random_on && kill_on && chance(2)) begin
      s_kill_valid = 1'b1;
      t = $urandom_range(NSLOT - 1);
      n = m_oldest_uncommitted();
      if (chance(25) && n >= 0) begin
        s_kill_tag   = TAG_W'(n);
        s_kill_fault = 1'b1;
        s_kill_index = VL_W'($urandom_range(m_vl[n] + 1));
      end else begin
        s_kill_tag   = TAG_W'(t);
        s_kill_fault = chance(10);
        s_kill_index = VL_W'($urandom_range(VLEN));
      end
    end

    // READS
    for (int p = 0; p < NR; p++) begin
      if (rd_hold[p] && !in_reset) continue;
      rd_hold[p]  = 0;
      rd_valid[p] = 1'b0;
      if (d_rd[p]) begin
        rd_valid[p] = 1'b1;
        rd_tag[p*TAG_W+:TAG_W] = TAG_W'(d_rd_tag[p]);
        rd_opnd[p*OPND_W+:OPND_W] = OPND_W'(d_rd_opnd[p]);
        rd_group[p*GRP_W+:GRP_W] = GRP_W'(d_rd_group[p]);
      end else if (random_on && inject_on && chance(3)) begin
        gen_bad_read(p);
      end else if (random_on && chance(70)) begin
        // The oldest unread operand that no other port holds. Held reads
        // are never withdrawn, so taking a younger one could leave every
        // port waiting on a writer that waits on an older reader.
        count = 0;
        pick  = -1;
        for (int i = 0; i < NSLOT * NOPND; i++) begin
          bit taken;
          t = i / NOPND;
          n = i % NOPND;
          if (!m_valid[t] || !m_op_rd[t][n] || m_op_ptr[t][n] >= m_op_hi[t][n]) continue;
          taken = 0;
          for (int q = 0; q < NR; q++) begin
            if (q != p && rd_valid[q] && rd_tag[q*TAG_W+:TAG_W] == t && rd_opnd[q*OPND_W+:OPND_W] == n)
              taken = 1;
          end
          if (taken) continue;
          if (pick >= 0 && m_seq[t] > m_seq[pick/NOPND]) continue;
          if (pick < 0 || m_seq[t] < m_seq[pick/NOPND]) count = 0;
          count++;
          if ($urandom_range(count - 1) == 0) pick = i;
        end
        if (pick >= 0) begin
          t = pick / NOPND;
          n = pick % NOPND;
          rd_valid[p] = 1'b1;
          rd_tag[p*TAG_W+:TAG_W] = TAG_W'(t);
          rd_opnd[p*OPND_W+:OPND_W] = OPND_W'(n);
          rd_group[p*GRP_W+:GRP_W] = GRP_W'(m_op_ptr[t][n]);
        end
      end
      // A read refused after its grant is held until then, like a legal one
      if (rd_valid[p]) begin
        t = rd_tag[p*TAG_W+:TAG_W];
        n = rd_opnd[p*OPND_W+:OPND_W];
        j = rd_group[p*GRP_W+:GRP_W];
        rd_hold[p] = m_read_code(t, n, j) != ERR_NOTAG && m_read_code(t, n, j) != ERR_OPERAND;
      end
    end

    // CROSS-LANE LOOKUP AND RAW QUERY
    // The lookup favours held operands, and the query words favour the open
    // groups of destinations so that both answers are seen.
    xl_tag  = TAG_W'($urandom);
    xl_opnd = OPND_W'($urandom);
    if (d_xl) begin
      xl_tag  = TAG_W'(d_xl_tag);
      xl_opnd = OPND_W'(d_xl_opnd);
    end else if (chance(60)) begin
      pick_held(t, n);
      if (t >= 0) begin
        xl_tag  = TAG_W'(t);
        xl_opnd = OPND_W'(n);
      end
    end
    xl_index = VL_W'($urandom);
    if (chance(70) && m_valid[xl_tag] && m_op_xl[xl_tag][xl_opnd])
      xl_index = VL_W'($urandom_range(2 * m_xl_bytes(xl_tag, xl_opnd) * 8 /
                                      eew_bits(m_op_eew[xl_tag][xl_opnd])));
    raw_tag = TAG_W'($urandom);
    for (int k = 0; k < XL_REQS; k++) begin
      raw_word[k*WORD_W+:WORD_W] = WORD_W'($urandom_range(NWORD - 1));
      t = $urandom_range(NSLOT - 1);
      if (chance(70) && m_valid[t] && m_has_dest[t] && m_dhi[t] > m_dlo[t])
        raw_word[k*WORD_W+:WORD_W] = WORD_W'(m_vd_reg[t] * WPR + $urandom_range(
            m_dlo[t], m_dhi[t] - 1
        ));
    end

    // CROSS-LANE RELEASE
    rel_valid = 1'b0;
    rel_tag   = TAG_W'($urandom);
    rel_opnd  = OPND_W'($urandom);
    if (d_rel) begin
      rel_valid = 1'b1;
      rel_tag   = TAG_W'(d_rel_tag);
      rel_opnd  = OPND_W'(d_rel_opnd);
    end else if (random_on && !in_reset && chance(12)) begin
      pick_held(t, n);
      if (t >= 0) begin
        rel_valid = 1'b1;
        rel_tag   = TAG_W'(t);
        rel_opnd  = OPND_W'(n);
      end
    end

    // WRITES
    // A group's writes are drawn until its closing write is taken, since
    // the writes taken before it wait in the port stage.
    for (int p = 0; p < NW; p++) begin
      s_wr_valid[p] = 1'b0;
      s_wr_last[p] = 1'b0;
      for (int k = 0; k < DLEN / 32; k++) s_wr_data[p*DLEN+k*32+:32] = $urandom;
      en = '0;
      for (int k = 0; k < DBYTES; k++) en[k] = chance(75);
      if (chance(20)) en = '1;
      s_wr_elem_en[p*DBYTES+:DBYTES] = en;
      if (d_wr[p]) begin
        s_wr_valid[p] = 1'b1;
        s_wr_tag[p*TAG_W+:TAG_W] = TAG_W'(d_wr_tag[p]);
        s_wr_group[p*GRP_W+:GRP_W] = GRP_W'(d_wr_group[p]);
        s_wr_last[p] = d_wr_last[p];
        s_wr_elem_en[p*DBYTES+:DBYTES] = d_wr_en[p];
      end else if (random_on && inject_on && chance(3)) begin
        if (bad_write(0, t, j)) begin
          s_wr_valid[p] = 1'b1;
          s_wr_tag[p*TAG_W+:TAG_W] = TAG_W'(t);
          s_wr_group[p*GRP_W+:GRP_W] = GRP_W'(j);
          s_wr_last[p] = chance(50);
        end
      end else if (random_on && chance(80)) begin
        count = 0;
        pick  = -1;
        for (int i = 0; i < NSLOT * NGRP; i++) begin
          t = i / NGRP;
          j = i % NGRP;
          if (!m_valid[t] || g_is_load[t] || !m_has_dest[t]) continue;
          if (j < m_dlo[t] || j >= m_dhi[t] || m_closed[t][j] || g_sent_last[t][j] ||
              g_port[t][j] != p)
            continue;
          count++;
          if ($urandom_range(count - 1) == 0) pick = i;
        end
        if (pick >= 0) begin
          t = pick / NGRP;
          j = pick % NGRP;
          s_wr_valid[p] = 1'b1;
          s_wr_tag[p*TAG_W+:TAG_W] = TAG_W'(t);
          s_wr_group[p*GRP_W+:GRP_W] = GRP_W'(j);
          s_wr_last[p] = g_left[t][j] == 1;
        end
      end
    end

    // LOAD RETURNS
    ld_valid = 1'b0;
    ld_last = 1'b0;
    en = '0;
    for (int k = 0; k < DBYTES; k++) en[k] = chance(75);
    ld_elem_en = en;
    if (d_ld) begin
      ld_valid = 1'b1;
      ld_tag   = TAG_W'(d_ld_tag);
      ld_group = GRP_W'(d_ld_group);
      ld_last  = d_ld_last;
    end else if (random_on && inject_on && chance(3)) begin
      if (bad_write(1, t, j)) begin
        ld_valid = 1'b1;
        ld_tag   = TAG_W'(t);
        ld_group = GRP_W'(j);
        ld_last  = chance(50);
      end
    end else if (random_on && chance(75)) begin
      count = 0;
      pick  = -1;
      for (int i = 0; i < NSLOT * NGRP; i++) begin
        t = i / NGRP;
        j = i % NGRP;
        if (!m_valid[t] || !g_is_load[t] || !m_has_dest[t]) continue;
        if (j < m_dlo[t] || j >= m_dhi[t] || m_ldlast[t][j] || m_closed[t][j]) continue;
        count++;
        if ($urandom_range(count - 1) == 0) pick = i;
      end
      if (pick >= 0) begin
        t = pick / NGRP;
        j = pick % NGRP;
        ld_valid = 1'b1;
        ld_tag = TAG_W'(t);
        ld_group = GRP_W'(j);
        ld_last = g_left[t][j] == 1;
      end
    end
  endtask

  // Lane 0's grants and accepts: one per bank, oldest first, random conflicts
  task automatic lane_decide();
    int best;
    int best_age;
    bit bank_busy[BANKS];
    rd_grant = rd_drop;
    for (int b = 0; b < BANKS; b++) begin
      bank_busy[b] = chance(15);
      best = -1;
      best_age = NSLOT;
      for (int p = 0; p < NR; p++) begin
        if (rd_req[p] && rd_bank[p*BANK_W+:BANK_W] == b && rd_age[p*TAG_W+:TAG_W] < best_age) begin
          best = p;
          best_age = rd_age[p*TAG_W+:TAG_W];
        end
      end
      if (best >= 0 && !bank_busy[b]) rd_grant[best] = 1'b1;
    end

    // The push fills a random free entry
    alloc_index = -1;
    if (ld_push) begin
      int count = 0;
      for (int e = 0; e < TB_DEPTH; e++) begin
        if (b_valid[e]) continue;
        count++;
        if ($urandom_range(count - 1) == 0) alloc_index = e;
      end
      if (alloc_index < 0) fail("load pushed into a full buffer");
      else tb_alloc[alloc_index] = 1'b1;
    end

    // Per bank the buffer's nominee follows the write ports in age ties
    wr_accept = '0;
    for (int b = 0; b < BANKS; b++) begin
      int nominee;
      bank_busy[b] = chance(20);
      best = -1;
      best_age = NSLOT;
      for (int p = 0; p < NW; p++) begin
        if (wr_req[p] && wr_bank[p*BANK_W+:BANK_W] == b && wr_age[p*TAG_W+:TAG_W] < best_age) begin
          best = p;
          best_age = wr_age[p*TAG_W+:TAG_W];
        end
      end
      nominee = -1;
      for (int e = 0; e < TB_DEPTH; e++) begin
        if (tb_hold || b_bank[e] != b || !tb_eligible(e)) continue;
        if (nominee < 0 || tb_first(e, nominee)) nominee = e;
      end
      if (nominee >= 0 && tb_rank(b_tag[nominee]) < best_age) best = NW + nominee;
      if (best >= 0 && !bank_busy[b]) begin
        if (best >= NW) tb_leave[best-NW] = 1'b1;
        else wr_accept[best] = 1'b1;
      end
    end
  endtask

  // SPECULATION OUTPUTS
  bit last_wr_save [NW];
  bit last_ld_save;

  function automatic bit m_hold();
    return m_kill_rec || rb_busy || rb_done;
  endfunction

  // Tags issued during the restore drain wait for its end
  bit m_drain_hold[NSLOT];

  task automatic check_spec_outputs();
    bit ask;
    int code;
    int need [NSUB];

    // Kill handshake
    if (s_kill_ready !== m_kill_ready())
      fail($sformatf(
           "s_kill_ready %b, model %b (kill %b rollback %b drain %b)",
           s_kill_ready,
           m_kill_ready(),
           m_kill_rec,
           rb_busy,
           drain_busy
           ));
    last_kill_code = (s_kill_valid && s_kill_ready) ? m_kill_code() : -1;
    if (s_kill_valid && !s_kill_ready) cov_kill_busy++;

    // Commands of the last cycle to the lanes
    if (kill_valid !== e_kill_valid)
      fail($sformatf("kill_valid %b, model %b", kill_valid, e_kill_valid));
    if (e_kill_valid && (kill_tag != e_kill_tag || kill_fault !== e_kill_fault ||
                         kill_set !== e_kill_set))
      fail($sformatf(
           "kill tag %0d fault %b set %b, model %0d %b %b",
           kill_tag,
           kill_fault,
           kill_set,
           e_kill_tag,
           e_kill_fault,
           e_kill_set
           ));
    if (e_kill_valid && e_kill_fault && (kill_group != e_kill_group || kill_be !== e_kill_be))
      fail($sformatf(
           "fault group %0d be %h, model %0d %h", kill_group, kill_be, e_kill_group, e_kill_be));
    if (!e_kill_valid && (kill_fault || kill_set != '0)) fail("kill fields active without a kill");
    if (cmt_valid !== e_cmt_valid)
      fail($sformatf("cmt_valid %b, model %b", cmt_valid, e_cmt_valid));
    if (e_cmt_valid && cmt_tag != e_cmt_tag)
      fail($sformatf("cmt_tag %0d, model %0d", cmt_tag, e_cmt_tag));

    // Rollback done
    if (m_rb_valid !== rb_done) fail($sformatf("m_rb_valid %b, rb_done %b", m_rb_valid, rb_done));
    if (rb_done && (m_rb_tag != m_rb_tag_seen || m_rb_fault !== m_rb_fault_seen ||
                    m_rb_vstart != m_rb_vstart_seen))
      fail($sformatf(
           "rollback tag %0d fault %b vstart %0d, model %0d %b %0d",
           m_rb_tag,
           m_rb_fault,
           m_rb_vstart,
           m_rb_tag_seen,
           m_rb_fault_seen,
           m_rb_vstart_seen
           ));

    // Reservations of the last cycle's issue
    ask  = s_iss_valid && s_iss_spec && s_iss_vd_en;
    code = m_issue_code();
    if (reserve_ask !== ask) fail($sformatf("reserve_ask %b, model %b", reserve_ask, ask));
    if (reserve_take !== m_res_take)
      fail($sformatf("reserve_take %b, model %b", reserve_take, m_res_take));
    if (m_res_take && reserve_tag != m_res_tag)
      fail($sformatf("reserve_tag %0d, model %0d", reserve_tag, m_res_tag));
    for (int n = 0; n < NSUB && m_res_take; n++) begin
      if (reserve_need[n*UNDO_CNT_W+:UNDO_CNT_W] != m_res_need[n])
        fail($sformatf(
             "reserve_need[%0d] %0d, model %0d",
             n,
             reserve_need[n*UNDO_CNT_W+:UNDO_CNT_W],
             m_res_need[n]
             ));
    end
    e_res_take = ask && s_iss_ready && code == ERR_NONE;
    e_res_tag  = m_expected;
    m_need(need);
    foreach (need[n]) e_res_need[n] = need[n];
    if (perf_iss_undo_stall !== (ask && m_iss_clear() && !m_room_ok()))
      fail($sformatf(
           "perf_iss_undo_stall %b, model ask %b clear %b room %b",
           perf_iss_undo_stall,
           ask,
           m_iss_clear(),
           m_room_ok()
           ));
    if (perf_iss_undo_stall) cov_undo_stall++;

    // Save flags, taken before this cycle's commit is applied
    for (int p = 0; p < NW; p++) begin
      last_wr_save[p] =
          m_save(wr_tag[p*TAG_W+:TAG_W], wr_group[p*GRP_W+:GRP_W], wr_be[p*DBYTES+:DBYTES]);
    end
    last_ld_save = m_save(ld_tag, ld_group, ld_be);
  endtask

  // Bytes of a cross-lane operand's register group
  function automatic int m_xl_bytes(int t, int o);
    return ((VLEN / 8) << m_op_emul[t][o]) >> m_op_frac[t][o];
  endfunction

  // CYCLE CHECK
  // Lookup fields matter only for a tag in flight, and the query only for a
  // reader in flight, since the cross-lane unit checks the tag first.
  task automatic check_xlane_outputs();
    int t, o;
    bit drop;
    bit released;
    bit written;
    bit in_range;
    int count;
    t = xl_tag;
    o = xl_opnd;
    if (lk_inflight !== m_valid[t]) fail($sformatf("lk_inflight %b for tag %0d", lk_inflight, t));
    drop = last_kill_code == ERR_NONE && m_valid[t] && m_seq[t] >= m_seq[s_kill_tag];
    if (lk_drop !== drop) fail($sformatf("lk_drop %b for tag %0d, model %b", lk_drop, t, drop));
    if (drop) cov_xl_drop++;
    if (m_valid[t]) begin
      if (lk_xlane !== m_op_xl[t][o])
        fail($sformatf("lk_xlane %b for tag %0d opnd %0d", lk_xlane, t, o));
      if (m_op_xl[t][o]) begin
        cov_xl_lookup++;
        // Byte o of element i inside the register group
        in_range = ((m_op_eew[t][o] == 4) ? int'(xl_index) / 8 :
                    int'(xl_index) * eew_bits(m_op_eew[t][o]) / 8) < m_xl_bytes(t, o);
        if (lk_in_range !== in_range)
          fail($sformatf("lk_in_range %b for tag %0d opnd %0d index %0d, model %b",
                         lk_in_range, t, o, xl_index, in_range));
        if (in_range) cov_xl_in_range++;
        else cov_xl_past_range++;
        // A release arriving in this cycle is already seen by the lookup
        released = !m_op_held[t][o] || (rel_valid && rel_tag == t && rel_opnd == o);
        if (rel_valid && rel_tag == t && rel_opnd == o && m_op_held[t][o]) cov_xl_bypass++;
        if (m_op_frac[t][o] != 0) cov_xl_frac++;
        // Every group of the register group clear of RAW in the last cycle
        written = m_written_prev[t][o] && !m_drain_hold[t];
        if (lk_written !== written)
          fail($sformatf("lk_written %b for tag %0d opnd %0d, model %b", lk_written, t, o, written));
        if (lk_released !== released || lk_base != m_op_reg[t][o] ||
            lk_eew != m_op_eew[t][o] || lk_emul != m_op_emul[t][o] || lk_frac != m_op_frac[t][o])
          fail($sformatf(
               "lookup of tag %0d opnd %0d: released %b base %0d eew %0d emul %0d frac %0d, model %b %0d %0d %0d %0d",
               t,
               o,
               lk_released,
               lk_base,
               lk_eew,
               lk_emul,
               lk_frac,
               released,
               m_op_reg[t][o],
               m_op_eew[t][o],
               m_op_emul[t][o],
               m_op_frac[t][o]
               ));
      end
    end
    if (m_valid[raw_tag]) begin
      for (int k = 0; k < XL_REQS; k++) begin
        bit open;
        open = m_writer_open(raw_tag, raw_word[k*WORD_W+:WORD_W]);
        if (open) cov_xl_raw++;
        else cov_xl_clear++;
        if (raw_ok[k] !== (!open && !m_drain_hold[raw_tag]))
          fail($sformatf(
               "raw_ok[%0d] %b for tag %0d word %0d, model RAW %b",
               k,
               raw_ok[k],
               raw_tag,
               raw_word[k*WORD_W+:WORD_W],
               open
               ));
      end
    end

    // Written flags for the next cycle, from this cycle's slots
    foreach (m_written_prev[s, n]) begin
      m_written_prev[s][n] = m_valid[s] && m_op_xl[s][n];
      count = ((WPR << m_op_emul[s][n]) >> m_op_frac[s][n]) > 0 ?
          (WPR << m_op_emul[s][n]) >> m_op_frac[s][n] : 1;
      for (int w = 0; w < count && m_written_prev[s][n]; w++)
        if (m_writer_open(s, m_op_reg[s][n] * WPR + w)) m_written_prev[s][n] = 0;
    end
  endtask

  task automatic check_outputs();
    int t, o, j, n, code, bank, row, word;
    bit hazard;
    bit late;
    bit at_end;
    logic [NSLOT-1:0] ready;

    // TRANSFER BUFFER FLAGS, ONE CYCLE BEHIND, WITH THE HOLDS OF THE LAST CYCLE
    for (int e = 0; e < TB_DEPTH; e++) begin
      if (tb_clear[e] !== b_clear_next[e])
        fail($sformatf("tb_clear[%0d] = %b, model %b", e, tb_clear[e], b_clear_next[e]));
      if (tb_alloc[e])
        b_clear_next[e] = rst_n && ld_push && m_valid[ld_tag] && !m_writer_open(
            ld_tag, m_vd_reg[ld_tag] * WPR + ld_group
        ) && !m_reader_ahead(
            ld_tag, m_vd_reg[ld_tag] * WPR + ld_group
        ) && !m_drain_hold[ld_tag];
      else
        b_clear_next[e] = rst_n && b_valid[e] && !tb_leave[e] && !b_blocked(e) &&
            !m_drain_hold[b_tag[e]];
      b_clear_next[e] = b_clear_next[e] && !m_hold();
      if (rst_n && b_valid[e] && b_blocked(e)) cov_blocked_entry++;
    end

    // STATUS REPORTS OF THE LAST CYCLE
    for (int n = 0; n < NSRC; n++) begin
      if (err_valid[n] !== (rst_n && e_valid[n])) begin
        fail($sformatf("err_valid[%0d] = %b, model %b", n, err_valid[n], e_valid[n]));
      end else if (err_valid[n] && (err_code[n*ERR_W+:ERR_W] != e_code[n] || err_tag[n*TAG_W+:TAG_W] != e_tag[n])) begin
        fail($sformatf(
             "source %0d reports code %0d tag %0d, model code %0d tag %0d",
             n,
             err_code[n*ERR_W+:ERR_W],
             err_tag[n*TAG_W+:TAG_W],
             e_code[n],
             e_tag[n]
             ));
      end
    end

    if (!rst_n) begin
      if (s_iss_ready || rd_req != 0 || rd_drop != 0 || rd_hazard != 0 || wr_req != 0 ||
          s_wr_ready != 0 || ld_push || ld_drop || ld_tag_ready != 0 || s_kill_ready || reserve_ask)
        fail("output active in reset");
      last_kill_code = -1;
      return;
    end

    check_spec_outputs();
    check_xlane_outputs();

    // ISSUE
    if (s_iss_ready !== (m_iss_clear() && m_room_ok())) begin
      fail($sformatf(
           "s_iss_ready %b, model slot %0d valid %b kill %b rollback %b drain %b held %b busy %b room %b",
           s_iss_ready,
           m_expected,
           m_valid[m_expected],
           m_kill_rec,
           rb_busy,
           drain_busy,
           tag_held[m_expected],
           tag_busy[m_expected],
           m_room_ok()
           ));
    end
    if (head_tag != m_head()) fail($sformatf("head_tag %0d, model %0d", head_tag, m_head()));
    last_iss_fire = s_iss_valid && s_iss_ready;
    last_iss_code = m_issue_code();

    // READ LOOKUP
    for (int p = 0; p < NR; p++) begin
      last_rd_code[p] = -1;
      if (!rd_valid[p]) begin
        if (rd_req[p] || rd_drop[p] || rd_hazard[p])
          fail($sformatf("read port %0d active without valid", p));
        continue;
      end
      t = rd_tag[p*TAG_W+:TAG_W];
      o = rd_opnd[p*OPND_W+:OPND_W];
      j = rd_group[p*GRP_W+:GRP_W];
      code = m_read_code(t, o, j);
      last_rd_code[p] = code;
      cov_rd[code]++;
      // ERR_RANGE and ERR_ORDER come after the grant, which the read takes
      // as a read of the operand's next group.
      late = code == ERR_RANGE || code == ERR_ORDER;
      if (rd_drop[p] !== (code == ERR_NOTAG || code == ERR_OPERAND) || rd_late[p] !== late ||
          (code != ERR_NONE && rd_err_code[p*ERR_W+:ERR_W] != code)) begin
        fail($sformatf(
             "read port %0d tag %0d opnd %0d group %0d: drop %b late %b code %0d, model code %0d",
             p,
             t,
             o,
             j,
             rd_drop[p],
             rd_late[p],
             rd_err_code[p*ERR_W+:ERR_W],
             code
             ));
        continue;
      end
      if (code == ERR_NOTAG || code == ERR_OPERAND) continue;
      j = m_op_ptr[t][o];
      at_end = j >= m_op_hi[t][o];
      word   = m_op_reg[t][o] * WPR + j;
      hazard = !at_end && m_writer_open(t, word);
      if (hazard) cov_raw++;
      if (m_drain_hold[t]) cov_drain_hold++;
      hazard = hazard || m_drain_hold[t];
      if (rd_req[p] !== !hazard || rd_hazard[p] !== hazard) begin
        fail($sformatf(
             "read port %0d tag %0d opnd %0d group %0d: req %b hazard %b, model RAW %b",
             p,
             t,
             o,
             j,
             rd_req[p],
             rd_hazard[p],
             hazard
             ));
      end
      m_map(m_op_reg[t][o], j, bank, row);
      if (!at_end && (rd_bank[p*BANK_W+:BANK_W] != bank || rd_row[p*ROW_W+:ROW_W] != row)) begin
        fail($sformatf(
             "read port %0d bank %0d row %0d, model %0d %0d",
             p,
             rd_bank[p*BANK_W+:BANK_W],
             rd_row[p*ROW_W+:ROW_W],
             bank,
             row
             ));
      end
      if (rd_age[p*TAG_W+:TAG_W] != m_rank(t))
        fail($sformatf("read port %0d age %0d", p, rd_age[p*TAG_W+:TAG_W]));
    end

    // SHARED WORDS
    // Two eligible reads of one word for different operands are marked,
    // unless a lower port requests the operand of either.
    for (int p = 0; p < NR; p++) begin
      for (int q = 0; q < NR; q++) begin
        int tp, op, tq, oq;
        int bank_p, row_p, bank_q, row_q;
        bit twin;
        bit expect_share;
        if (!rd_req[p] || !rd_req[q]) continue;
        tp = rd_tag[p*TAG_W+:TAG_W];
        op = rd_opnd[p*OPND_W+:OPND_W];
        tq = rd_tag[q*TAG_W+:TAG_W];
        oq = rd_opnd[q*OPND_W+:OPND_W];
        if (m_op_ptr[tp][op] >= m_op_hi[tp][op] || m_op_ptr[tq][oq] >= m_op_hi[tq][oq]) continue;
        m_map(m_op_reg[tp][op], m_op_ptr[tp][op], bank_p, row_p);
        m_map(m_op_reg[tq][oq], m_op_ptr[tq][oq], bank_q, row_q);
        twin = 0;
        for (int r = 0; r < NR; r++) begin
          if (!rd_valid[r]) continue;
          if ((r < p && rd_tag[r*TAG_W+:TAG_W] == tp && rd_opnd[r*OPND_W+:OPND_W] == op) ||
              (r < q && rd_tag[r*TAG_W+:TAG_W] == tq && rd_opnd[r*OPND_W+:OPND_W] == oq))
            twin = 1;
        end
        expect_share = p != q && !twin && (tp != tq || op != oq) && bank_p == bank_q &&
            row_p == row_q;
        if (expect_share) cov_share++;
        if (rd_share[p*NR+q] !== expect_share)
          fail($sformatf("read ports %0d and %0d: rd_share %b, model %b", p, q,
                         rd_share[p*NR+q], expect_share));
      end
    end

    // PORT PAIRS
    // Bank matches and age order handed to the arbiters agree with the
    // banks and ages of the ports.
    for (int p = 0; p < NR; p++) begin
      for (int q = 0; q < NR; q++) begin
        bit expect_rival;
        bit expect_first;
        expect_rival = p != q && rd_req[q] &&
            rd_bank[p*BANK_W+:BANK_W] == rd_bank[q*BANK_W+:BANK_W];
        if (q < p) expect_first = rd_age[q*TAG_W+:TAG_W] <= rd_age[p*TAG_W+:TAG_W];
        else expect_first = q > p && rd_age[q*TAG_W+:TAG_W] < rd_age[p*TAG_W+:TAG_W];
        if (rd_rival[p*NR+q] !== expect_rival || rd_first[p*NR+q] !== expect_first)
          fail($sformatf("read ports %0d and %0d: rival %b first %b, expected %b %b", p, q,
                         rd_rival[p*NR+q], rd_first[p*NR+q], expect_rival, expect_first));
      end
      for (int c = 0; c < BANKS; c++) begin
        if (rd_bank_req[p*BANKS+c] !== (rd_req[p] && rd_bank[p*BANK_W+:BANK_W] == BANK_W'(c)))
          fail($sformatf("read port %0d bank %0d: request %b", p, c, rd_bank_req[p*BANKS+c]));
      end
    end

    // WRITE PORT STAGES
    // Readies from the stage's entries, the offer and the refusal expected
    // of every port, and the acceptance pulses of the last cycle
    st_pick();
    for (int p = 0; p < NW; p++) begin
      int pool;
      bit kept;
      bit ready_exp;
      pool = 0;
      kept = 0;
      foreach (st[i]) begin
        if (st[i].port != p) continue;
        if (st[i].kept) kept = 1;
        else pool++;
      end
      ready_exp = pool < 3 || (!kept && m_wr_oldest_valid && s_wr_tag[p*TAG_W+:TAG_W] == m_wr_oldest_tag);
      if (s_wr_ready[p] !== ready_exp)
        fail($sformatf(
             "write port %0d: ready %b with %0d pool entries and the kept one %s, tag %0d, oldest %b %0d",
             p,
             s_wr_ready[p],
             pool,
             kept ? "held" : "free",
             s_wr_tag[p*TAG_W+:TAG_W],
             m_wr_oldest_valid,
             m_wr_oldest_tag
             ));
      if (m_wr_accept[p] !== e_acc_valid[p] || (e_acc_valid[p] &&
          (m_wr_accept_tag[p*TAG_W+:TAG_W] != e_acc_tag[p] ||
           m_wr_accept_group[p*GRP_W+:GRP_W] != e_acc_group[p])))
        fail($sformatf(
             "write port %0d: acceptance %b tag %0d group %0d, model %b %0d %0d",
             p,
             m_wr_accept[p],
             m_wr_accept_tag[p*TAG_W+:TAG_W],
             m_wr_accept_group[p*GRP_W+:GRP_W],
             e_acc_valid[p],
             e_acc_tag[p],
             e_acc_group[p]
             ));

      foreach (st[i]) begin
        if (st[i].port != p || !st_checked(i) || st_code(i) != ERR_NONE) continue;
        word = m_vd_reg[st[i].tag] * WPR + st[i].group;
        if (m_writer_open(st[i].tag, word)) cov_waw++;
        else if (m_reader_ahead(st[i].tag, word)) begin
          cov_war++;
          if (!m_reader_ahead_ports(st[i].tag, word)) cov_xl_war++;
        end
        if (m_drain_hold[st[i].tag]) cov_drain_hold++;
      end

      last_wr_code[p] = -1;
      if (st_refuse[p] >= 0) last_wr_code[p] = st_code(st_refuse[p]);
      if (wr_req[p] !== (st_offer[p] >= 0)) begin
        fail($sformatf("write port %0d: offer %b, model entry %0d", p, wr_req[p], st_offer[p]));
        continue;
      end
      if (st_offer[p] < 0) continue;
      t = st[st_offer[p]].tag;
      j = st[st_offer[p]].group;
      if (wr_tag[p*TAG_W+:TAG_W] != t || wr_group[p*GRP_W+:GRP_W] != j) begin
        fail($sformatf(
             "write port %0d offers tag %0d group %0d, model tag %0d group %0d",
             p,
             wr_tag[p*TAG_W+:TAG_W],
             wr_group[p*GRP_W+:GRP_W],
             t,
             j
             ));
        continue;
      end
      if (wr_save[p] !== m_save(t, j, wr_be[p*DBYTES+:DBYTES])) begin
        fail($sformatf(
             "write port %0d tag %0d group %0d be %h: save %b, model spec %b committed %b touched %b",
             p,
             t,
             j,
             wr_be[p*DBYTES+:DBYTES],
             wr_save[p],
             m_spec[t],
             m_committed[t],
             m_touched[t][j]
             ));
      end
      if (wr_accept[p]) begin
        if (wr_save[p]) cov_save[0]++;
        else if (!m_spec[t]) cov_save[3]++;
        else if (m_committed[t]) cov_save[2]++;
        else if (m_touched[t][j]) cov_save[1]++;
        else cov_save[4]++;
      end
      m_map(m_vd_reg[t], j, bank, row);
      if (wr_bank[p*BANK_W+:BANK_W] != bank || wr_row[p*ROW_W+:ROW_W] != row) begin
        fail($sformatf(
             "write port %0d bank %0d row %0d, model %0d %0d",
             p,
             wr_bank[p*BANK_W+:BANK_W],
             wr_row[p*ROW_W+:ROW_W],
             bank,
             row
             ));
      end
      if (wr_be[p*DBYTES+:DBYTES] !== m_be(t, j, st[st_offer[p]].en)) begin
        fail($sformatf(
             "write port %0d tag %0d group %0d eew %0d elem0 %0d vstart %0d vl %0d en %h: be %h, model %h",
             p,
             t,
             j,
             m_vd_eew[t],
             m_vd_elem0[t],
             m_vstart[t],
             m_vl[t],
             st[st_offer[p]].en,
             wr_be[p*DBYTES+:DBYTES],
             m_be(
                 t, j, st[st_offer[p]].en
             )
             ));
      end
      if (wr_age[p*TAG_W+:TAG_W] != m_rank(t))
        fail($sformatf("write port %0d age %0d", p, wr_age[p*TAG_W+:TAG_W]));
    end

    // The oldest open tag shown from a flop follows the closing writes a
    // cycle late, so it may name a slot that has just closed but never one
    // with an open slot older.
    for (int s = 0; s < NSLOT; s++) begin
      if (m_dest_open(s) && !m_wr_oldest_valid)
        fail($sformatf("m_wr_oldest_valid low while slot %0d is open", s));
      if (m_dest_open(s) && m_wr_oldest_valid && m_older(s, m_wr_oldest_tag))
        fail($sformatf("m_wr_oldest_tag %0d while the older slot %0d is open", m_wr_oldest_tag, s));
    end
    if (m_ld_accept !== e_ld_accept)
      fail($sformatf("m_ld_accept %b, model %b", m_ld_accept, e_ld_accept));

    // LOAD PORT
    ready = m_ld_ready();
    if (ld_tag_ready !== ready)
      fail($sformatf("ld_tag_ready %b, model %b (tb_free %0d)", ld_tag_ready, ready, tb_free));
    last_ld_code = -1;
    if (!ld_valid) begin
      if (ld_push || ld_drop) fail("load port active without valid");
    end else begin
      t = ld_tag;
      j = ld_group;
      code = m_write_code(t, j, 1);
      last_ld_code = code;
      cov_ld[code]++;
      if (ld_drop !== (code != ERR_NONE) || ld_push !== (code == ERR_NONE && ready[t])) begin
        fail($sformatf(
             "load tag %0d group %0d: push %b drop %b, model code %0d ready %b",
             t,
             j,
             ld_push,
             ld_drop,
             code,
             ready[t]
             ));
      end
      if (code == ERR_NONE) begin
        m_map(m_vd_reg[t], j, bank, row);
        if (ld_bank != bank || ld_row != row)
          fail($sformatf("load bank %0d row %0d, model %0d %0d", ld_bank, ld_row, bank, row));
        if (ld_be !== m_be(t, j, ld_elem_en))
          fail($sformatf("load be %h, model %h", ld_be, m_be(t, j, ld_elem_en)));
        if (ld_push && ld_save !== m_save(t, j, ld_be))
          fail($sformatf(
               "load tag %0d group %0d: save %b, model %b", t, j, ld_save, m_save(t, j, ld_be)));
        if (tb_free == 1 && ld_push) cov_reserved++;
        if (!ready[t] && tb_free != 0) cov_held_back++;
      end
    end

    // TRANSFER BUFFER LEAVES
    n = 0;
    for (int e = 0; e < TB_DEPTH; e++) begin
      if (!tb_leave[e]) continue;
      n++;
      t = b_tag[e];
      word = m_vd_reg[t] * WPR + b_group[e];
      if (m_writer_open(t, word) || m_reader_ahead(t, word))
        fail($sformatf("entry %0d tag %0d group %0d left under a hazard", e, t, b_group[e]));
      for (int f = 0; f < TB_DEPTH; f++) begin
        if (b_valid[f] && b_seq[f] < b_seq[e] && b_blocked(f)) cov_overtake++;
      end
    end
    if (n > 1) cov_multi_leave++;
  endtask

  // MODEL UPDATE AT THE CLOCK EDGE
  // log2 EMUL of a source, fractions, EEW 1 and element 0 as one register
  function automatic int m_src_emul(int eew, bit elem0);
    int lmul_log, e;
    if (elem0 || eew >= 4) return 0;
    lmul_log = (s_iss_vlmul < 4) ? int'(s_iss_vlmul) : int'(s_iss_vlmul) - 8;
    e = lmul_log + eew - int'(s_iss_vsew);
    if (e < 0 || e > 3) return 0;
    return e;
  endfunction

  function automatic int m_src_frac(int eew, bit elem0);
    int lmul_log, e;
    if (elem0 || eew >= 4) return 0;
    lmul_log = (s_iss_vlmul < 4) ? int'(s_iss_vlmul) : int'(s_iss_vlmul) - 8;
    e = lmul_log + eew - int'(s_iss_vsew);
    if (e < -3 || e >= 0) return 0;
    return -e;
  endfunction

  task automatic m_issue_apply(int code);
    int t, lo, hi;
    t = m_expected;
    m_valid[t] = 1;
    m_committed[t] = 0;
    m_seq[t] = m_seq_next++;
    m_has_dest[t] = code == ERR_NONE && s_iss_vd_en;
    m_vd_reg[t] = s_iss_vd_reg;
    m_vd_eew[t] = s_iss_vd_eew;
    m_vd_elem0[t] = s_iss_vd_elem0;
    m_spec[t] = s_iss_spec;
    for (int g = 0; g < NGRP; g++) m_touched[t][g] = 0;
    if (code == ERR_UNDO) cov_err_undo++;
    m_vl[t] = s_iss_vl;
    m_vstart[t] = s_iss_vstart;
    m_body(s_iss_vd_eew, s_iss_vd_elem0, 1, s_iss_vl, s_iss_vstart, lo, hi);
    m_dlo[t] = m_has_dest[t] ? lo : 0;
    m_dhi[t] = m_has_dest[t] ? hi : 0;
    for (int g = 0; g < NGRP; g++) begin
      m_closed[t][g] = 0;
      m_ldlast[t][g] = 0;
      g_port[t][g]   = $urandom_range(NW - 1);
      g_left[t][g]   = 1 + (chance(40) ? $urandom_range(2) : 0);
      g_sent_last[t][g] = 0;
    end
    for (int o = 0; o < NOPND; o++) begin
      bit decl;
      bit xl;
      xl = 0;
      if (o < 3) begin
        decl = s_iss_src_en[o] && !s_iss_src_xlane[o];
        xl = s_iss_src_en[o] && s_iss_src_xlane[o];
        m_op_reg[t][o] = s_iss_src_reg[REG_W*o+:REG_W];
        m_op_eew[t][o] = s_iss_src_eew[3*o+:3];
        m_op_emul[t][o] = m_src_emul(s_iss_src_eew[3*o+:3], s_iss_src_elem0[o]);
        m_op_frac[t][o] = m_src_frac(s_iss_src_eew[3*o+:3], s_iss_src_elem0[o]);
        m_body(s_iss_src_eew[3*o+:3], s_iss_src_elem0[o], 0, s_iss_vl, s_iss_vstart, lo, hi);
      end else begin
        decl = !s_iss_vm;
        m_op_reg[t][o] = 0;
        m_op_eew[t][o] = 4;
        m_op_emul[t][o] = 0;
        m_op_frac[t][o] = 0;
        m_body(4, 0, 0, s_iss_vl, s_iss_vstart, lo, hi);
      end
      m_op_rd[t][o]   = code == ERR_NONE && decl;
      m_op_xl[t][o]   = code == ERR_NONE && xl;
      m_op_held[t][o] = code == ERR_NONE && xl;
      if (code == ERR_NONE && xl) cov_xl_issue++;
      m_op_lo[t][o]  = lo;
      m_op_hi[t][o]  = hi;
      m_op_ptr[t][o] = lo;
    end
    g_is_load[t] = iss_is_load;
    m_expected   = (m_expected + 1) % NSLOT;
  endtask

  task automatic m_update();
    bit retire[NSLOT];
    bit killed[NSLOT];
    int gone[$];
    bit kept_free[NW];
    bit kill_take;
    int t, o, j, word, oldest;

    if (!rst_n) begin
      m_reset();
      lane_reset();
      return;
    end

    for (int s = 0; s < NSLOT; s++) retire[s] = m_valid[s] && m_complete(s);
    for (int n = 0; n < NSRC; n++) e_valid[n] = 0;

    // Kill, decided on the state before this cycle's commit and issue
    kill_take = last_kill_code == ERR_NONE;
    for (int s = 0; s < NSLOT; s++) begin
      killed[s] = kill_take && ((m_valid[s] && m_seq[s] >= m_seq[s_kill_tag]) ||
                                (last_iss_fire && s == m_expected));
    end
    st_pick_next(killed);
    if (last_kill_code > 0) begin
      e_valid[SRC_KILL] = 1;
      e_code[SRC_KILL]  = last_kill_code;
      e_tag[SRC_KILL]   = s_kill_tag;
      cov_kill_err++;
    end

    // Commit
    e_cmt_valid = 0;
    if (s_cmt_valid) begin
      oldest = m_oldest_uncommitted();
      if (oldest >= 0 && oldest == s_cmt_tag && !(kill_take && s_cmt_tag == s_kill_tag)) begin
        m_committed[oldest] = 1;
        e_cmt_valid = 1;
        e_cmt_tag = oldest;
      end else begin
        if (kill_take && s_cmt_tag == s_kill_tag) cov_clash++;
        e_valid[SRC_COMMIT] = 1;
        e_code[SRC_COMMIT]  = ERR_COMMIT;
        e_tag[SRC_COMMIT]   = s_cmt_tag;
        cov_cmt_err++;
      end
    end

    // Read grants, checked against the writers they must wait for. A read
    // refused after its grant frees its port and moves no pointer.
    for (int p = 0; p < NR; p++) begin
      if (rd_grant[p] && (last_rd_code[p] == ERR_RANGE || last_rd_code[p] == ERR_ORDER))
        rd_hold[p] = 0;
      if (!rd_grant[p] || last_rd_code[p] != ERR_NONE) continue;
      t = rd_tag[p*TAG_W+:TAG_W];
      o = rd_opnd[p*OPND_W+:OPND_W];
      j = rd_group[p*GRP_W+:GRP_W];
      if (m_writer_open(t, m_op_reg[t][o] * WPR + j))
        fail($sformatf("read of tag %0d granted under RAW", t));
      cov_order_checks++;
      cov_grant++;
      rd_hold[p] = 0;
      m_op_ptr[t][o]++;
    end

    // Write port stages: the accepted write, the refused one and the writes
    // of killed tags leave, and the writes taken at the ports arrive.
    // The kept entry is free for a handshake only when it was free at the
    // start of the cycle.
    gone.delete();
    for (int p = 0; p < NW; p++) begin
      kept_free[p] = 1;
      foreach (st[i]) if (st[i].port == p && st[i].kept) kept_free[p] = 0;
    end
    for (int p = 0; p < NW; p++) begin
      e_acc_valid[p] = 0;
      if (wr_accept[p] && st_offer[p] >= 0) begin
        st_entry_t w;
        w = st[st_offer[p]];
        t = w.tag;
        j = w.group;
        word = m_vd_reg[t] * WPR + j;
        if (m_writer_open(t, word)) fail($sformatf("write of tag %0d accepted under WAW", t));
        if (m_reader_ahead(t, word)) fail($sformatf("write of tag %0d accepted under WAR", t));
        cov_order_checks++;
        cov_accept++;
        cov_be[m_vd_elem0[t]?5 : m_vd_eew[t]]++;
        cov_wr[ERR_NONE]++;
        if (w.last) m_closed[t][j] = 1;
        if (last_wr_save[p]) m_touched[t][j] = 1;
        q_tag.push_back(t);
        q_life.push_back($urandom_range(1, 4));
        e_acc_valid[p] = !killed[t];
        e_acc_tag[p] = t;
        e_acc_group[p] = j;
        if (w.seq == watch_seq[p]) watch_code[p] = killed[t] ? -2 : ERR_NONE;
        gone.push_back(st_offer[p]);
      end
      if (st_refuse[p] >= 0) begin
        t = st[st_refuse[p]].tag;
        if (killed[t]) begin
          cov_killed_drop++;
        end else begin
          e_valid[SRC_WRITE+p] = 1;
          e_code[SRC_WRITE+p]  = last_wr_code[p];
          e_tag[SRC_WRITE+p]   = t;
          cov_wr[last_wr_code[p]]++;
        end
        if (st[st_refuse[p]].seq == watch_seq[p]) watch_code[p] = killed[t] ? -2 : last_wr_code[p];
        gone.push_back(st_refuse[p]);
      end
    end
    foreach (st[i]) begin
      if (killed[st[i].tag] && !(i inside {gone})) begin
        if (st[i].seq == watch_seq[st[i].port]) watch_code[st[i].port] = -2;
        gone.push_back(i);
      end
    end
    gone.sort();
    for (int k = gone.size() - 1; k >= 0; k--) st.delete(gone[k]);

    for (int p = 0; p < NW; p++) begin
      st_entry_t w;
      if (!s_wr_valid[p] || !s_wr_ready[p] || killed[s_wr_tag[p*TAG_W+:TAG_W]]) continue;
      w.port = p;
      w.tag = s_wr_tag[p*TAG_W+:TAG_W];
      w.group = s_wr_group[p*GRP_W+:GRP_W];
      w.last = s_wr_last[p];
      w.en = s_wr_elem_en[p*DBYTES+:DBYTES];
      w.seq = st_seq_next++;
      w.code = m_write_code(w.tag, w.group, 0);
      if (w.code == ERR_CLOSED) w.code = ERR_NONE;
      w.kept = kept_free[p] && m_wr_oldest_valid && w.tag == m_wr_oldest_tag;
      st.push_back(w);
      if (d_wr[p]) watch_seq[p] = w.seq;
      if (m_valid[w.tag] && w.group < NGRP) begin
        if (g_left[w.tag][w.group] > 1) g_left[w.tag][w.group]--;
        else if (w.last) g_sent_last[w.tag][w.group] = 1;
      end
    end
    e_ld_accept = 0;
    for (int e = 0; e < TB_DEPTH; e++) if (tb_leave[e] && !killed[b_tag[e]]) e_ld_accept = 1;

    // Buffer leaves, checked for hazards in check_outputs
    for (int e = 0; e < TB_DEPTH; e++) begin
      if (!tb_leave[e]) continue;
      t = b_tag[e];
      j = b_group[e];
      cov_order_checks++;
      cov_accept++;
      if (b_last[e]) m_closed[t][j] = 1;
      q_tag.push_back(t);
      q_life.push_back($urandom_range(1, 4));
      b_valid[e] = 0;
    end

    if (last_ld_code > 0 && !killed[ld_tag]) begin
      e_valid[SRC_LOAD] = 1;
      e_code[SRC_LOAD]  = last_ld_code;
      e_tag[SRC_LOAD]   = ld_tag;
    end
    if (ld_push) begin
      t = ld_tag;
      j = ld_group;
      if (g_left[t][j] > 1) g_left[t][j]--;
      if (ld_last) m_ldlast[t][j] = 1;
      if (last_ld_save) m_touched[t][j] = 1;
      if (alloc_index >= 0) begin
        b_valid[alloc_index] = 1;
        b_tag[alloc_index]   = t;
        b_group[alloc_index] = j;
        b_last[alloc_index]  = ld_last;
        b_bank[alloc_index]  = ld_bank;
        b_seq[alloc_index]   = b_seq_next++;
      end
    end

    // The lanes drop every queued write and return of the rolled-back tags
    if (kill_valid) begin
      for (int i = q_tag.size() - 1; i >= 0; i--) begin
        if (kill_set[q_tag[i]]) begin
          q_tag.delete(i);
          q_life.delete(i);
        end
      end
      for (int e = 0; e < TB_DEPTH; e++) if (b_valid[e] && kill_set[b_tag[e]]) b_valid[e] = 0;
    end

    // Write queue drain
    for (int i = q_life.size() - 1; i >= 0; i--) begin
      q_life[i]--;
      if (q_life[i] == 0) begin
        q_tag.delete(i);
        q_life.delete(i);
      end
    end

    // Cross-lane release, ahead of an issue into the same slot
    if (rel_valid) begin
      if (m_op_held[rel_tag][rel_opnd]) cov_release++;
      m_op_held[rel_tag][rel_opnd] = 0;
    end

    // Drain hold, set in the issue cycle
    for (int s = 0; s < NSLOT; s++)
    m_drain_hold[s] = drain_busy && (m_drain_hold[s] || (last_iss_fire && s == m_expected));

    // Retire, then issue into the expected slot
    for (int s = 0; s < NSLOT; s++) begin
      if (retire[s]) begin
        m_valid[s] = 0;
        cov_retire++;
        last_progress = cycle;
      end
    end
    if (last_iss_fire) begin
      cov_iss[last_iss_code]++;
      cov_issue++;
      last_progress = cycle;
      if (last_iss_code != ERR_NONE) begin
        e_valid[SRC_ISSUE] = 1;
        e_code[SRC_ISSUE]  = last_iss_code;
        e_tag[SRC_ISSUE]   = m_expected;
      end
      m_issue_apply(last_iss_code);
    end

    // Kill: T and every younger slot go, and T is expected next
    e_kill_valid = kill_take;
    if (kill_take) begin
      t = s_kill_tag;
      e_kill_tag = t;
      e_kill_fault = s_kill_fault;
      m_kill_fields(t, s_kill_index, e_kill_group, e_kill_be);
      m_rb_tag_seen = t;
      m_rb_fault_seen = s_kill_fault;
      m_rb_vstart_seen = s_kill_fault ? int'(s_kill_index) : 0;
      for (int s = 0; s < NSLOT; s++) begin
        e_kill_set[s] = killed[s];
        if (killed[s]) m_valid[s] = 0;
      end
      for (int p = 0; p < NR; p++)
      if (rd_valid[p] && killed[rd_tag[p*TAG_W+:TAG_W]]) rd_hold[p] = 0;
      m_expected = t;
      if (s_kill_fault) cov_fault++;
      else cov_kill++;
      last_progress = cycle;
    end
    m_kill_rec = kill_take;
    m_res_take = e_res_take;
    m_res_tag  = e_res_tag;
    foreach (m_res_need[n]) m_res_need[n] = e_res_need[n];
    undo_step();
  endtask

  // Group of T's destination that holds the faulting element and its bytes
  // from that element up
  function automatic void m_kill_fields(input int t, input int index, output int group,
                                        output logic [DBYTES-1:0] be);
    longint offset;
    // reserved EEW codes, which only refused instructions carry, count by their low bits
    offset = (m_vd_eew[t] == 4) ? index / 8 : longint'(index) * (1 << (m_vd_eew[t] % 4));
    be = '0;
    if (offset / DBYTES >= NGRP) begin
      group = NGRP - 1;
    end else begin
      group = offset / DBYTES;
      for (int k = 0; k < DBYTES; k++) be[k] = k >= offset % DBYTES;
    end
  endfunction

  // CYCLE
  task automatic clear_directed();
    d_kill = 0;
    d_iss  = 0;
    d_cmt  = 0;
    d_ld   = 0;
    d_xl   = 0;
    d_rel  = 0;
    for (int p = 0; p < NR; p++) d_rd[p] = 0;
    for (int p = 0; p < NW; p++) d_wr[p] = 0;
  endtask

  // One process runs every cycle, and the test sequence only waits for it,
  // so the cycle work is elaborated once.
  event cycle_done;
  bit   reset_request = 1;

  always begin
    @(posedge clk);
    #1;
    rst_n = !reset_request;
    lane_outputs();
    drive_requests(reset_request);
    #1;
    lane_decide();
    #1;
    check_outputs();
    m_update();
    clear_directed();
    ->cycle_done;
  end

  task automatic step(bit reset_now = 0);
    reset_request = reset_now;
    @(cycle_done);
  endtask

  task automatic idle(int n);
    for (int i = 0; i < n; i++) step();
  endtask

  // DIRECTED HELPERS
  // Issues the descriptor on the port and commits it unless told to keep it
  task automatic expect_issue(int code, string what, bit keep = 0);
    int tries = 0;
    do begin
      d_iss = 1;
      step();
      tries++;
    end while (!last_iss_fire && tries < 50);
    if (!last_iss_fire) fail({what, ": issue not taken"});
    else if (last_iss_code != code)
      fail($sformatf("%s: model code %0d, expected %0d", what, last_iss_code, code));
    step();
    if (code != ERR_NONE && !(err_valid[SRC_ISSUE] && err_code[SRC_ISSUE*ERR_W+:ERR_W] == code))
      fail($sformatf("%s: no report of code %0d", what, code));
    if (!keep) commit_all();
  endtask

  task automatic expect_read(int p, int t, int o, int j, int code, string what);
    d_rd[p] = 1;
    d_rd_tag[p] = t;
    d_rd_opnd[p] = o;
    d_rd_group[p] = j;
    step();
    if (last_rd_code[p] != code)
      fail($sformatf("%s: model code %0d, expected %0d", what, last_rd_code[p], code));
    // hold a legal read until it is granted
    while (rd_hold[p]) step();
  endtask

  // Offers a write until its port stage takes it
  task automatic offer_write(int p, int t, int j, bit last, logic [DBYTES-1:0] en, string what);
    int tries = 0;
    watch_seq[p] = -1;
    watch_code[p] = -1;
    do begin
      d_wr[p] = 1;
      d_wr_tag[p] = t;
      d_wr_group[p] = j;
      d_wr_last[p] = last;
      d_wr_en[p] = en;
      step();
      tries++;
    end while (watch_seq[p] < 0 && tries < 50);
    if (watch_seq[p] < 0) fail({what, ": write not taken"});
  endtask

  // Waits until the write taken last on the port is accepted or refused
  task automatic finish_write(int p, int code, string what);
    int tries = 0;
    while (watch_seq[p] >= 0 && watch_code[p] == -1 && tries < 200) begin
      step();
      tries++;
    end
    if (watch_code[p] != code)
      fail($sformatf("%s: outcome %0d, expected %0d", what, watch_code[p], code));
  endtask

  task automatic expect_write(int p, int t, int j, bit last, logic [DBYTES-1:0] en, int code,
                              string what);
    offer_write(p, t, j, last, en, what);
    finish_write(p, code, what);
  endtask

  task automatic expect_load(int t, int j, bit last, int code, string what);
    d_ld = 1;
    d_ld_tag = t;
    d_ld_group = j;
    d_ld_last = last;
    step();
    if (last_ld_code != code)
      fail($sformatf("%s: model code %0d, expected %0d", what, last_ld_code, code));
    while (code == ERR_NONE && !ld_push) begin
      d_ld = 1;
      d_ld_tag = t;
      d_ld_group = j;
      d_ld_last = last;
      step();
    end
  endtask

  task automatic commit_all();
    int t;
    t = m_oldest_uncommitted();
    while (t >= 0) begin
      d_cmt = 1;
      d_cmt_tag = t;
      step();
      t = m_oldest_uncommitted();
    end
  endtask

  function automatic bit all_free();
    for (int s = 0; s < NSLOT; s++) if (m_valid[s]) return 0;
    return 1;
  endfunction

  // Finishes every instruction in flight with random traffic
  task automatic drain(string what);
    int start;
    start = cycle;
    issue_on = 0;
    inject_on = 0;
    random_on = 1;
    while (!all_free()) begin
      step();
      if (cycle - start > DRAIN_LIMIT) begin
        fail({what, ": slots never drained"});
        $fatal(1, "FAIL tb_chain: drain stalled");
      end
    end
    random_on = 0;
    issue_on  = 1;
    inject_on = 1;
  endtask

  function automatic void dump_slots();
    $display("unit: valid %b committed %b expected %0d; model expected %0d", u_dut.valid_reg,
             u_dut.committed_reg, u_dut.expected_reg, m_expected);
    for (int t = 0; t < NSLOT; t++) begin
      if (!m_valid[t]) continue;
      $display("slot %0d seq %0d committed %0d load %0d dest %0d v%0d [%0d,%0d) busy %0d", t,
               m_seq[t], m_committed[t], g_is_load[t], m_has_dest[t], m_vd_reg[t], m_dlo[t],
               m_dhi[t], tag_busy[t]);
      for (int g = m_dlo[t]; g < m_dhi[t]; g++) begin
        if (!m_closed[t][g])
          $display(
              "  open group %0d left %0d port %0d ldlast %0d",
              g,
              g_left[t][g],
              g_port[t][g],
              m_ldlast[t][g]
          );
      end
      for (int o = 0; o < NOPND; o++) begin
        if (m_op_rd[t][o])
          $display(
              "  operand %0d v%0d [%0d,%0d) ptr %0d",
              o,
              m_op_reg[t][o],
              m_op_lo[t][o],
              m_op_hi[t][o],
              m_op_ptr[t][o]
          );
      end
    end
    foreach (b_valid[e]) begin
      if (b_valid[e])
        $display(
            "buffer %0d: tag %0d group %0d last %0d seq %0d",
            e,
            b_tag[e],
            b_group[e],
            b_last[e],
            b_seq[e]
        );
    end
    for (int p = 0; p < NR; p++)
    $display("read port %0d valid %0d hold %0d", p, rd_valid[p], rd_hold[p]);
  endfunction

  // DIRECTED TESTS
  task automatic directed_issue_checks();
    int e, vlmax8, t;
    phase = "issue";
    // vill and reserved vtype codes
    set_desc(m_expected, 1, 0, 0, 1, 0, 1);
    s_iss_vill = 1'b1;
    expect_issue(ERR_VILL, "vill");
    set_desc(m_expected, 1, 4, 0, 1, 0, 1);
    expect_issue(ERR_VILL, "reserved vsew");
    set_desc(m_expected + 1, 1, 0, 4, 1, 0, 1);
    expect_issue(ERR_VILL, "reserved vlmul beats a wrong tag");

    // SEW and EEW above ELEN or reserved
    set_desc(m_expected, 1, 0, 0, 1, 0, 1);
    set_src(0, 4, 5, 0, 0);
    expect_issue(ERR_SEW, "reserved EEW");
    if (ELEN == 32) begin
      set_desc(m_expected, 1, 3, 0, 1, 0, 1);
      expect_issue(ERR_SEW, "SEW 64 above ELEN 32");
      set_desc(m_expected, 1, 2, 0, 1, 0, 1);
      set_dest(4, 3, 1);
      expect_issue(ERR_SEW, "element-0 EEW 64 above ELEN 32");
    end

    // EMUL outside 1/8 to 8
    set_desc(m_expected, 1, 0, 3, 8, 0, 1);
    set_dest(8, 1, 0);
    expect_issue(ERR_EMUL, "widening at LMUL 8");
    set_desc(m_expected, 1, 2, 5, 0, 0, 1);
    set_src(1, 3, 0, 0, 0);
    expect_issue(ERR_EMUL, "EMUL 1/32");

    // Alignment and register group past v31
    set_desc(m_expected, 1, 0, 1, 1, 0, 1);
    set_dest(3, 0, 0);
    expect_issue(ERR_ALIGN, "LMUL 2 at v3");
    set_desc(m_expected, 1, 0, 3, 1, 0, 1);
    set_src(1, 28, 0, 0, 0);
    expect_issue(ERR_ALIGN, "LMUL 8 at v28");
    set_desc(m_expected, 1, 0, 2, 1, 0, 1);
    set_src(0, 6, 1, 0, 0);
    expect_issue(ERR_ALIGN, "EMUL 8 source at v6");

    // vl above VLMAX
    set_desc(m_expected, 1, 0, 0, VLEN / 8 + 1, 0, 1);
    expect_issue(ERR_VL, "vl above VLMAX");
    set_desc(m_expected, 1, 1, 7, VLEN / 32 + 1, 0, 1);
    expect_issue(ERR_VL, "vl above VLMAX at LMUL 1/2");
    set_desc(m_expected, 1, 0, 3, VLEN, 0, 1);
    expect_issue(ERR_NONE, "vl equal to VLMAX at LMUL 8", 1);

    // Tag and speculation
    set_desc(m_expected + 3, 1, 0, 0, 1, 0, 1);
    expect_issue(ERR_TAG, "wrong tag", 1);
    set_desc(m_expected, 0, 0, 0, 1, 0, 1);
    expect_issue(ERR_NONSPEC, "non-speculative behind uncommitted");
    set_desc(m_expected, 0, 0, 0, 1, 0, 1);
    expect_issue(ERR_NONE, "non-speculative with all committed");
    drain("issue checks");

    // vredsum.vs v1, v8, v2 at LMUL 8, element-0 flags on vs1 and vd
    e = (ELEN == 64) ? 3 : 2;
    t = m_expected;
    set_desc(t, 1, e, 3, 8 * VLEN / (8 << e), 0, 1);
    set_src(0, 2, e, 0, 1);
    set_src(1, 8, e, 0, 0);
    set_dest(1, e, 1);
    expect_issue(ERR_NONE, "vredsum.vs at LMUL 8", 1);
    expect_read(0, t, 0, 1, ERR_RANGE, "scalar source past group 0");
    expect_read(0, t, 0, 0, ERR_NONE, "scalar source group 0");
    expect_read(0, t, 0, 0, ERR_RANGE, "scalar source read twice");
    expect_write(0, t, 1, 1, '1, ERR_RANGE, "scalar destination past group 0");
    expect_write(0, t, 0, 0, '1, ERR_NONE, "scalar destination partial write");
    if (wr_be[DBYTES-1:0] != DBYTES'((1 << (1 << e)) - 1))
      fail($sformatf("vredsum be %h", wr_be[DBYTES-1:0]));
    expect_write(0, t, 0, 1, '0, ERR_NONE, "scalar destination closing write, no enables");
    expect_write(0, t, 0, 1, '1, ERR_CLOSED, "scalar destination closed");
    for (int g = 0; g < NGRP; g++) expect_read(1, t, 1, g, ERR_NONE, "LMUL 8 source");
    expect_read(1, t, 1, NGRP - 1, ERR_RANGE, "LMUL 8 source read to its end");
    commit_all();
    drain("vredsum");

    // vmv.x.s with vl = 0 still reads group 0 and holds its slot
    t = m_expected;
    set_desc(t, 1, 0, 0, 0, 0, 1);
    set_src(1, 8, 0, 0, 1);
    expect_issue(ERR_NONE, "vmv.x.s vl 0", 1);
    commit_all();
    idle(6);
    if (!m_valid[t] || ld_tag_ready[t] !== 1'b1) fail("vmv.x.s retired before its read");
    expect_read(2 % NR, t, 1, 0, ERR_NONE, "vmv.x.s group 0");
    idle(2);
    if (m_valid[t]) fail("vmv.x.s did not retire after its read");

    // vmv.s.x writes element 0 whenever vstart is below vl
    t = m_expected;
    set_desc(t, 1, 1, 0, 4, 1, 1);
    set_dest(3, 1, 1);
    expect_issue(ERR_NONE, "vmv.s.x with vstart 1", 1);
    expect_write(0, t, 0, 1, '1, ERR_NONE, "vmv.s.x element 0");
    if (wr_be[DBYTES-1:0] != DBYTES'(3)) fail($sformatf("vmv.s.x be %h", wr_be[DBYTES-1:0]));
    commit_all();
    // the write may sit in a bank queue for up to four cycles
    for (int i = 0; i < 8 && m_valid[t]; i++) step();
    if (m_valid[t]) fail("vmv.s.x did not retire");

    // Empty destination body is complete at issue
    t = m_expected;
    set_desc(t, 1, 0, 0, 4, 5, 1);
    set_dest(4, 0, 0);
    expect_issue(ERR_NONE, "vstart above vl", 1);
    expect_write(0, t, 0, 1, '1, ERR_RANGE, "write to an empty body");
    commit_all();
    idle(2);
    if (m_valid[t]) fail("empty instruction did not retire");
  endtask

  task automatic directed_protocol_checks();
    int a, b, l, next;
    phase = "protocol";
    // a: vs1 v4 read, vs2 v5 cross-lane, vd v6 through the write ports
    a = m_expected;
    set_desc(a, 1, 0, 0, VLEN / 8, 0, 1);
    set_src(0, 4, 0, 0, 0);
    set_src(1, 5, 0, 1, 0);
    set_dest(6, 0, 0);
    expect_issue(ERR_NONE, "protocol instruction a", 1);
    // b: no destination, no operands
    b = m_expected;
    set_desc(b, 1, 0, 0, VLEN / 8, 0, 1);
    expect_issue(ERR_NONE, "protocol instruction b", 1);
    // l: a load to v12 with the mask operand
    l = m_expected;
    set_desc(l, 1, 0, 0, VLEN / 8, 0, 0);
    set_dest(12, 0, 0);
    iss_is_load = 1;
    expect_issue(ERR_NONE, "protocol instruction l", 1);

    expect_read(0, (l + 1) % NSLOT, 0, 0, ERR_NOTAG, "read of a free tag");
    expect_read(0, a, 2, 0, ERR_OPERAND, "read of an undeclared operand");
    expect_read(0, a, 1, 0, ERR_OPERAND, "read of a cross-lane operand");
    expect_read(0, a, 0, WPR, ERR_RANGE, "read past the body");
    if (WPR > 1) expect_read(0, a, 0, 1, ERR_ORDER, "read out of order");
    expect_read(0, l, 3, 0, ERR_NONE, "mask read");
    for (int g = 0; g < WPR; g++) expect_read(0, a, 0, g, ERR_NONE, "vs1 read");
    expect_read(0, a, 0, 0, ERR_RANGE, "read after the end");

    expect_write(0, (l + 1) % NSLOT, 0, 1, '1, ERR_NOTAG, "write of a free tag");
    expect_write(0, b, 0, 1, '1, ERR_OPERAND, "write without destination");
    expect_write(NW - 1, a, WPR, 1, '1, ERR_RANGE, "write past the body");
    expect_write(0, a, 0, 1, '1, ERR_NONE, "closing write");
    expect_write(NW - 1, a, 0, 0, '1, ERR_CLOSED, "write to a closed group");

    expect_load((l + 1) % NSLOT, 0, 1, ERR_NOTAG, "load of a free tag");
    expect_load(b, 0, 1, ERR_OPERAND, "load without destination");
    expect_load(a, 0, 1, ERR_OPERAND, "load of a destination issued without the load flag");
    expect_load(l, WPR, 1, ERR_RANGE, "load past the body");
    tb_hold = 1;
    expect_load(l, 0, 1, ERR_NONE, "closing load return");
    expect_load(l, 0, 0, ERR_CLOSED, "load after the closing return");
    tb_hold = 0;
    while (tb_count() != 0) step();
    expect_load(l, 0, 0, ERR_CLOSED, "load to a closed group");
    expect_write(0, l, 0, 1, '1, ERR_CLOSED, "write to a group closed by a load");

    // commit errors
    d_cmt = 1;
    d_cmt_tag = b;
    step();
    if (!e_valid[SRC_COMMIT]) fail("commit out of order accepted");
    commit_all();
    next = m_expected;
    set_desc(next, 1, 0, 0, 1, 0, 1);
    d_iss = 1;
    d_cmt = 1;
    d_cmt_tag = next;
    step();
    if (!last_iss_fire || !e_valid[SRC_COMMIT])
      fail("commit of the tag issued in the same cycle accepted");
    commit_all();
    drain("protocol checks");
    d_cmt = 1;
    d_cmt_tag = m_expected;
    step();
    if (!e_valid[SRC_COMMIT]) fail("commit with nothing in flight accepted");
    idle(2);
  endtask

  // A cross-lane operand holds a younger writer of its register group until
  // its release, and the lookup shows the release
  task automatic directed_xlane_checks();
    int a, w, f;
    phase = "cross-lane";
    // a: vs2 v8 to v9 cross-lane at EEW 8 and LMUL 2
    a = m_expected;
    set_desc(a, 1, 0, 1, VLEN / 4, 0, 1);
    set_src(1, 8, 0, 1, 0);
    expect_issue(ERR_NONE, "cross-lane reader", 1);
    // w: writes v9
    w = m_expected;
    set_desc(w, 1, 0, 0, VLEN / 8, 0, 1);
    set_dest(9, 0, 0);
    expect_issue(ERR_NONE, "writer of the held group", 1);

    offer_write(0, w, 0, 1, '1, "write under a held cross-lane operand");
    for (int i = 0; i < 4; i++) begin
      d_xl = 1;
      d_xl_tag = a;
      d_xl_opnd = 1;
      step();
      if (wr_accept[0] || wr_req[0]) fail("write accepted under a held cross-lane operand");
      if (!lk_inflight || !lk_xlane || lk_released || lk_base != 8 || lk_eew != 0 || lk_emul != 1)
        fail("lookup of the held cross-lane operand");
    end

    d_rel = 1;
    d_rel_tag = a;
    d_rel_opnd = 1;
    d_xl = 1;
    d_xl_tag = a;
    d_xl_opnd = 1;
    step();
    if (!lk_released) fail("release not seen in its own cycle");
    d_xl = 1;
    d_xl_tag = a;
    d_xl_opnd = 1;
    step();
    if (!lk_released) fail("release not seen in the next cycle");
    finish_write(0, ERR_NONE, "write after the release");

    // f: vs1 v20 cross-lane at EEW 8 and LMUL 1/4
    f = m_expected;
    set_desc(f, 1, 0, 6, VLEN / 32, 0, 1);
    set_src(0, 20, 0, 1, 0);
    expect_issue(ERR_NONE, "fractional cross-lane reader", 1);
    d_xl = 1;
    d_xl_tag = f;
    d_xl_opnd = 0;
    step();
    if (!lk_xlane || lk_released || lk_base != 20 || lk_emul != 0 || lk_frac != 2)
      fail("lookup of a cross-lane operand at EMUL 1/4");
    d_rel = 1;
    d_rel_tag = f;
    d_rel_opnd = 0;
    step();
    commit_all();
    drain("cross-lane checks");
  endtask

  // A clear return leaves past a blocked one, and a younger load finds no
  // entry while an older open load needs the last one
  task automatic directed_buffer_checks();
    int r, l1, l2, g, wait_cycles;
    phase = "buffer";
    // r reads v8 to v15 and writes nothing
    r = m_expected;
    set_desc(r, 1, 0, 3, VLEN, 0, 1);
    set_src(1, 8, 0, 0, 0);
    expect_issue(ERR_NONE, "buffer reader", 1);
    // l1 loads v8 to v15, held by WAR until r has read them
    l1 = m_expected;
    set_desc(l1, 1, 0, 3, VLEN, 0, 1);
    set_dest(8, 0, 0);
    iss_is_load = 1;
    expect_issue(ERR_NONE, "blocked load", 1);
    // l2 loads v16, free of hazards
    l2 = m_expected;
    set_desc(l2, 1, 0, 0, VLEN / 8, 0, 1);
    set_dest(16, 0, 0);
    iss_is_load = 1;
    expect_issue(ERR_NONE, "clear load", 1);

    expect_load(l1, 0, 0, ERR_NONE, "blocked return");
    expect_load(l2, 0, 1, ERR_NONE, "clear return behind the blocked one");
    for (int i = 0; i < 10 && !m_closed[l2][0]; i++) step();
    if (!m_closed[l2][0]) fail("clear return held behind a blocked one");
    if (tb_count() != 1) fail($sformatf("%0d entries left, expected the blocked one", tb_count()));

    // l1 fills the buffer, and l2 is refused the entry l1 still needs
    g = 1;
    while (tb_count() < TB_DEPTH - 1) begin
      expect_load(l1, g % NGRP, 0, ERR_NONE, "filling return");
      g++;
    end
    step();
    if (tb_free != 1 || ld_tag_ready[l1] !== 1'b1 || ld_tag_ready[l2] !== 1'b0)
      fail($sformatf(
           "one free entry: tb_free %0d, ready l1 %b l2 %b",
           tb_free,
           ld_tag_ready[l1],
           ld_tag_ready[l2]
           ));
    d_ld = 1;
    d_ld_tag = l2;
    d_ld_group = 1;
    d_ld_last = 0;
    step();
    if (ld_push || ld_drop || last_ld_code != ERR_NONE)
      fail("younger load took the reserved entry");
    expect_load(l1, g % NGRP, 0, ERR_NONE, "older load takes the last entry");
    step();
    if (tb_free != 0 || ld_tag_ready != '0) fail("ld_tag_ready with a full buffer");

    // Reading v8 to v15 releases l1's returns
    for (int j = 0; j < NGRP; j++) expect_read(0, r, 1, j, ERR_NONE, "reader releases the load");
    wait_cycles = 0;
    while (tb_count() != 0 && wait_cycles < 20 * TB_DEPTH) begin
      step();
      wait_cycles++;
    end
    if (tb_count() != 0) fail("released returns stayed in the buffer");
    commit_all();
    drain("buffer checks");
  endtask

  // Kill or fault offered until taken, then one more cycle so that its
  // commands to the lanes are checked
  task automatic do_kill(int t, bit fault, int index, int code, string what);
    int tries = 0;
    do begin
      d_kill = 1;
      d_kill_tag = t;
      d_kill_fault = fault;
      d_kill_index = index;
      step();
      tries++;
    end while (last_kill_code < 0 && tries < 50);
    if (last_kill_code != code)
      fail($sformatf("%s: kill code %0d, expected %0d", what, last_kill_code, code));
    step();
    if (!err_valid[SRC_KILL] && code != ERR_NONE) fail({what, ": kill error not reported"});
  endtask

  task automatic wait_rollback();
    int n = 0;
    while ((m_kill_rec || lm_rb > 0 || lm_drain > 0) && n < 100) begin
      step();
      n++;
    end
  endtask

  // One speculative LMUL 1 instruction writing vd at EEW 8, kept uncommitted
  task automatic spec_writer(output int t, input int vd, input bit spec);
    t = m_expected;
    set_desc(t, spec, 0, 0, VLEN / 8, 0, 1);
    set_dest(vd, 0, 0);
    expect_issue(ERR_NONE, "speculative writer", 1);
  endtask

  task automatic directed_spec_checks();
    int a, b, c, n, f, g, x, index, stalls, count_then;
    bit found;
    int need  [NSUB];
    phase = "spec";

    // Save flags: the first write of a group with a byte enabled saves
    spec_writer(a, 8, 1);
    count_then = cov_save[0];
    expect_write(0, a, 0, 0, '0, ERR_NONE, "write with no byte enabled");
    expect_write(0, a, 0, 0, '1, ERR_NONE, "first write of the group");
    expect_write(0, a, 0, 0, '1, ERR_NONE, "second write of the group");
    if (cov_save[0] != count_then + 1 || cov_save[4] == 0 || cov_save[1] == 0)
      fail("save flags: one save per group, none without a byte enabled");

    // Kill errors change nothing
    spec_writer(b, 16, 1);
    spec_writer(c, 24, 1);
    do_kill((c + 1) % NSLOT, 0, 0, ERR_KILL, "kill of a free tag");
    do_kill(b, 1, 0, ERR_KILL, "fault of a tag that is not the oldest");
    d_cmt = 1;
    d_cmt_tag = a;
    step();
    do_kill(a, 0, 0, ERR_KILL, "kill of a committed tag");
    if (!m_valid[a] || !m_valid[b] || !m_valid[c]) fail("a refused kill freed a slot");
    expect_write(NW - 1, a, WPR - 1, 1, '1, ERR_NONE, "write after commit");
    if (cov_save[2] == 0) fail("write after commit not seen");

    // Kill of b frees b and c, keeps a and expects b
    do_kill(b, 0, 0, ERR_NONE, "kill of a speculative tag");
    if (m_valid[b] || m_valid[c] || !m_valid[a] || m_expected != b)
      fail("kill did not free the younger slots");
    wait_rollback();
    expect_write(0, a, 0, 1, '1, ERR_NONE, "older write after the rollback");
    drain("kill");

    // A tag issued without the speculative flag saves nothing and cannot be killed
    spec_writer(n, 24, 0);
    expect_write(0, n, 0, 1, '1, ERR_NONE, "non-speculative write");
    if (cov_save[3] == 0) fail("non-speculative write not seen");
    do_kill(n, 0, 0, ERR_KILL, "kill of a non-speculative tag");
    commit_all();
    drain("non-speculative");

    // Fault at an element in the middle of an EEW 16 destination
    f = m_expected;
    set_desc(f, 1, 1, 1, VLEN / 8, 0, 1);
    set_dest(4, 1, 0);
    iss_is_load = 1;
    expect_issue(ERR_NONE, "faulting load", 1);
    spec_writer(g, 12, 1);
    index = VLEN / 16 + 3;
    do_kill(f, 1, index, ERR_NONE, "fault");
    if (m_valid[f] || m_valid[g]) fail("fault did not free its slots");
    wait_rollback();

    // A commit and a kill of one tag in one cycle
    spec_writer(g, 12, 1);
    count_then = cov_clash;
    d_cmt = 1;
    d_cmt_tag = g;
    do_kill(g, 0, 0, ERR_NONE, "kill with a commit of the same tag");
    if (cov_clash != count_then + 1) fail("commit and kill of one tag not seen together");
    wait_rollback();

    // An issue waits in a kill cycle
    spec_writer(x, 20, 1);
    set_desc(m_expected, 1, 0, 0, 1, 0, 1);
    d_iss = 1;
    do_kill(x, 0, 0, ERR_NONE, "kill with an issue offered in the same cycle");
    for (int t = 0; t < NSLOT; t++) if (m_valid[t]) fail($sformatf("slot %0d still valid", t));
    wait_rollback();

    // Fault element range: at vl, and not a whole byte of an EEW 1 destination
    f = m_expected;
    set_desc(f, 1, 0, 0, VLEN / 8, 0, 1);
    set_dest(0, 4, 0);
    expect_issue(ERR_NONE, "mask destination", 1);
    do_kill(f, 1, VLEN / 8, ERR_KILL, "fault at vl");
    do_kill(f, 1, 3, ERR_KILL, "fault inside a mask byte");
    do_kill(f, 1, 8, ERR_NONE, "fault at a mask byte");
    wait_rollback();

    // Issue of a tag the undo log still holds waits
    lm_held[m_expected] = 1'b1;
    set_desc(m_expected, 1, 0, 0, 1, 0, 1);
    d_iss = 1;
    step();
    if (last_iss_fire) fail("issue taken while its tag is held");
    lm_held = '0;
    expect_issue(ERR_NONE, "issue after the tag is released");

    // Reservation bound of an LMUL 8 destination
    room_force = res_bound[3] - 1;
    stalls = cov_undo_stall;
    for (int i = 0; i < 4; i++) begin
      set_desc(m_expected, 1, 0, 3, VLEN, 0, 1);
      set_dest(8, 0, 0);
      d_iss = 1;
      step();
      if (last_iss_fire) fail("LMUL 8 destination issued below its reservation bound");
    end
    if (cov_undo_stall - stalls != 4) fail("undo stall not reported");
    // withdraw the held offer before the descriptor changes
    step();
    set_desc(m_expected, 1, 0, 3, VLEN, 0, 1);
    expect_issue(ERR_NONE, "speculative issue without a destination");
    room_force = res_bound[3];
    set_desc(m_expected, 1, 0, 3, VLEN, 0, 1);
    set_dest(8, 0, 0);
    expect_issue(ERR_NONE, "LMUL 8 destination at its bound", 1);
    room_force = -1;
    commit_all();
    drain("reservation bound");

    // A destination that no sub-log can hold, where the build has one
    found = 0;
    for (int lmul = 0; lmul < 4 && !found; lmul++) begin
      for (int base = 0; base < NREGS && !found; base += 1 << lmul) begin
        set_desc(m_expected, 1, 0, lmul, lmul8_of(lmul) * VLEN / 64, 0, 1);
        set_dest(base, 0, 0);
        m_need(need);
        foreach (need[k]) if (need[k] > SUB_DEPTH) found = 1;
      end
    end
    if (found) begin
      s_iss_tag = TAG_W'(m_expected + 1);
      expect_issue(ERR_TAG, "wrong tag beats ERR_UNDO", 1);
      s_iss_tag = TAG_W'(m_expected);
      expect_issue(ERR_UNDO, "destination beyond a sub-log", 1);
      s_iss_spec = 1'b0;
      commit_all();
      expect_issue(ERR_NONE, "the same destination without the flag");
      drain("ERR_UNDO");
    end else begin
      $display("ERR_UNDO cannot occur at this build: no destination needs more than %0d entries",
               SUB_DEPTH);
    end
  endtask

  // MAIN
  initial begin
    int reset_left;
    int stall_start;
    m_seq_next = 0;
    random_on = 0;
    issue_on = 1;
    inject_on = 1;
    tb_hold = 0;
    b_seq_next = 0;
    foreach (b_clear_next[e]) b_clear_next[e] = 0;
    cov_held_back = 0;
    cov_overtake = 0;
    cov_multi_leave = 0;
    cov_blocked_entry = 0;
    s_kill_valid = 1'b0;
    s_kill_tag = '0;
    s_kill_fault = 1'b0;
    s_kill_index = '0;
    kill_on = 0;
    room_random = 0;
    room_force = -1;
    lm_busy_force = 0;
    last_kill_code = -1;
    cov_kill = 0;
    cov_fault = 0;
    cov_kill_err = 0;
    cov_kill_busy = 0;
    cov_clash = 0;
    cov_undo_stall = 0;
    cov_err_undo = 0;
    cov_killed_drop = 0;
    cov_xl_issue = 0;
    cov_xl_war = 0;
    cov_xl_lookup = 0;
    cov_xl_raw = 0;
    cov_xl_clear = 0;
    cov_xl_drop = 0;
    cov_release = 0;
    cov_xl_bypass = 0;
    cov_xl_frac = 0;
    cov_xl_in_range = 0;
    cov_xl_past_range = 0;
    foreach (cov_save[i]) cov_save[i] = 0;
    m_res_bounds();
    $display("reservation bounds for EMUL 1, 2, 4 and 8: %0d %0d %0d %0d of %0d", res_bound[0],
             res_bound[1], res_bound[2], res_bound[3], SUB_DEPTH);
    rd_valid = '0;
    rd_tag   = '0;
    rd_opnd  = '0;
    rd_group = '0;
    s_wr_valid = '0;
    s_wr_tag = '0;
    s_wr_group = '0;
    st_seq_next = 0;
    ld_tag   = '0;
    ld_group = '0;
    set_desc(0, 1, 0, 0, 0, 0, 1);
    m_reset();
    lane_reset();
    clear_directed();
    for (int i = 0; i < NR; i++) last_rd_code[i] = -1;
    for (int i = 0; i < NW; i++) last_wr_code[i] = -1;
    last_ld_code  = -1;
    last_iss_fire = 0;
    for (int i = 0; i < 16; i++) begin
      cov_iss[i] = 0;
      cov_rd[i]  = 0;
      cov_wr[i]  = 0;
      cov_ld[i]  = 0;
    end
    foreach (cov_be[i]) cov_be[i] = 0;

    for (int i = 0; i < 3; i++) step(1);
    cov_reset++;
    directed_issue_checks();
    directed_protocol_checks();
    directed_xlane_checks();
    directed_buffer_checks();
    directed_spec_checks();

    // RANDOM TRAFFIC WITH RESETS IN FLIGHT
    random_on = 1;
    kill_on = 1;
    room_random = 1;
    phase = "random";
    reset_left = 0;
    last_progress = cycle;
    for (int i = 0; i < TRAFFIC_CYCLES; i++) begin
      if (reset_left == 0 && i % 7919 == 7918) begin
        reset_left = $urandom_range(1, 3);
        cov_reset++;
      end
      step(reset_left > 0);
      if (reset_left > 0) begin
        reset_left--;
        last_progress = cycle;
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        dump_slots();
        $fatal(1, "FAIL tb_chain: no issue or retire for %0d cycles", STALL_LIMIT);
      end
    end
    kill_on = 0;
    drain("random traffic");
    idle(4);

    // COVERAGE
    $display("issues %0d retires %0d resets %0d grants %0d accepts %0d ordering checks %0d",
             cov_issue, cov_retire, cov_reset, cov_grant, cov_accept, cov_order_checks);
    $display("port pairs reading one word %0d", cov_share);
    $display("RAW %0d WAW %0d WAR %0d commit errors %0d reserved-entry pushes %0d", cov_raw,
             cov_waw, cov_war, cov_cmt_err, cov_reserved);
    $display("requests held for the restore drain %0d", cov_drain_hold);
    $display("blocked entry cycles %0d overtakes %0d multi-entry leaves %0d loads held back %0d",
             cov_blocked_entry, cov_overtake, cov_multi_leave, cov_held_back);
    $display("accepted writes by EEW 8/16/32/64/1/element 0: %0d %0d %0d %0d %0d %0d", cov_be[0],
             cov_be[1], cov_be[2], cov_be[3], cov_be[4], cov_be[5]);
    for (int c = ERR_NONE; c <= ERR_NONSPEC; c++)
    if (cov_iss[c] == 0) fail($sformatf("issue code %0d never seen", c));
    for (int c = ERR_NOTAG; c <= ERR_ORDER; c++)
    if (cov_rd[c] == 0) fail($sformatf("read code %0d never seen", c));
    foreach (cov_wr[c]) begin
      if ((c == ERR_NONE || (c >= ERR_NOTAG && c <= ERR_RANGE) || c == ERR_CLOSED) && cov_wr[c] == 0)
        fail($sformatf("write code %0d never seen", c));
      if ((c == ERR_NONE || (c >= ERR_NOTAG && c <= ERR_RANGE) || c == ERR_CLOSED) && cov_ld[c] == 0)
        fail($sformatf("load code %0d never seen", c));
    end
    if (cov_raw == 0 || cov_waw == 0 || cov_war == 0) fail("a hazard kind was never seen");
    if (cov_cmt_err == 0) fail("no commit error");
    $display(
        "cross-lane operands %0d releases %0d lookups %0d writes held %0d RAW %0d clear %0d drops %0d",
        cov_xl_issue, cov_release, cov_xl_lookup, cov_xl_war, cov_xl_raw, cov_xl_clear,
        cov_xl_drop);
    $display("cross-lane lookups in the release cycle %0d, at a fractional EMUL %0d",
             cov_xl_bypass, cov_xl_frac);
    $display("cross-lane indices in range %0d, past the register group %0d", cov_xl_in_range,
             cov_xl_past_range);
    if (cov_release == 0 || cov_xl_lookup == 0 || cov_xl_war == 0 || cov_xl_raw == 0 ||
        cov_xl_clear == 0 || cov_xl_drop == 0 || cov_xl_bypass == 0 || cov_xl_frac == 0 ||
        cov_xl_in_range == 0 || cov_xl_past_range == 0)
      fail("a cross-lane case was never seen");
    if (cov_overtake == 0 || cov_multi_leave == 0 || cov_held_back == 0 || cov_reserved == 0)
      fail("a transfer buffer case was never seen");
    if (cov_retire < 500 || cov_reset < 3) fail("too few retires or resets");
    $display("kills %0d faults %0d refused kills %0d kills held %0d commit-kill clashes %0d",
             cov_kill, cov_fault, cov_kill_err, cov_kill_busy, cov_clash);
    $display("undo stalls %0d ERR_UNDO %0d killed-tag errors dropped %0d", cov_undo_stall,
             cov_err_undo, cov_killed_drop);
    $display(
        "accepted writes: saved %0d, group saved %0d, committed %0d, not speculative %0d, no byte %0d",
        cov_save[0], cov_save[1], cov_save[2], cov_save[3], cov_save[4]);
    if (cov_kill < 20 || cov_fault < 5 || cov_kill_err < 20 || cov_kill_busy == 0 || cov_clash == 0)
      fail("too few kills, faults or kill errors");
    if (cov_undo_stall == 0) fail("no undo stall");
    for (int i = 0; i < 5; i++) begin
      if (cov_save[i] == 0) fail($sformatf("save case %0d never seen", i));
    end
    for (int i = 0; i < 6; i++) begin
      if (i == 3 && ELEN == 32) continue;
      if (cov_be[i] == 0) fail($sformatf("no accepted write at EEW class %0d", i));
    end
    if (errors != 0) $fatal(1, "FAIL tb_chain: %0d errors", errors);
    $display("PASS tb_chain");
    $finish;
  end

endmodule
