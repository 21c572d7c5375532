package dvr_tb_pkg;

  `include "dvr_model_dpi.svh"

  typedef bit [MODEL_DLEN-1:0] data_t;
  typedef bit [MODEL_DBYTES-1:0] mask_t;

  // CONFIGURATION
  int cfg_vlen;
  int cfg_lanes;
  int cfg_banks;
  int cfg_elen;
  int cfg_nr;
  int cfg_nw;
  int cfg_undo;
  int cfg_nregs;
  int cfg_dlen;
  int cfg_dbytes;
  int cfg_wpr;
  int cfg_ngrp;
  string cfg_name = "small";
  string cfg_test = "random";

  // CYCLE AND FAILURES
  int now;
  int fail_count;
  int fail_limit = 12;

  function automatic void fail(string msg);
    fail_count++;
    $display("FAIL %s cycle %0d: %s", cfg_name, now, msg);
  endfunction

  // INSTRUCTION KINDS
  localparam int K_ALU = 0;
  localparam int K_FMA = 1;
  localparam int K_MASK = 2;
  localparam int K_WIDEN = 3;
  localparam int K_NARROW = 4;
  localparam int K_RED = 5;
  localparam int K_MVXS = 6;
  localparam int K_MVSX = 7;
  localparam int K_LOAD = 8;
  localparam int K_STORE = 9;
  localparam int K_READ = 10;

  // ERROR CODES
  localparam int ERR_UNDO = 8;
  localparam int ERR_NOTAG = 9;
  localparam int ERR_OPERAND = 10;
  localparam int ERR_RANGE = 11;
  localparam int ERR_ORDER = 12;
  localparam int ERR_CLOSED = 13;
  localparam int ERR_KILL = 14;
  localparam int ERR_COMMIT = 15;

  // ERROR SOURCES
  localparam int SRC_ISSUE = 0;
  localparam int SRC_COMMIT = 1;
  localparam int SRC_KILL = 2;
  localparam int SRC_LOAD = 3;
  localparam int SRC_WRITE = 4;

  // RANDOM NUMBERS
  // A private xorshift generator keeps every run reproducible from +seed
  // alone, whatever the simulator does with its own seeds.
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
    repeat (8) void'(rnd32());
  endfunction

  function automatic int rnd_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rnd32() % (hi - lo + 1));
  endfunction

  function automatic string kill_word(bit fault);
    return fault ? string'("fault") : string'("kill");
  endfunction

  function automatic bit chance(int pct);
    return rnd_range(0, 99) < pct;
  endfunction

  function automatic data_t rand_data();
    data_t d;
    for (int i = 0; i < MODEL_DLEN / 32; i++) d[i*32+:32] = rnd32();
    return d;
  endfunction

  function automatic data_t data_mask();
    data_t d;
    d = '0;
    for (int i = 0; i < cfg_dlen; i++) d[i] = 1'b1;
    return d;
  endfunction

  function automatic mask_t all_en();
    mask_t m;
    m = '0;
    for (int i = 0; i < cfg_dbytes; i++) m[i] = 1'b1;
    return m;
  endfunction

  function automatic mask_t rand_en();
    mask_t m;
    for (int i = 0; i < MODEL_DBYTES / 32; i++) m[i*32+:32] = rnd32();
    return m & all_en();
  endfunction

  // CODES
  function automatic int eew_bits(int code);
    return (code == 4) ? 1 : (8 << code);
  endfunction

  function automatic int lmul_code(int lmul_log2);
    return (lmul_log2 >= 0) ? lmul_log2 : 8 + lmul_log2;
  endfunction

  // Largest vl for SEW code and LMUL given as a power of two.
  function automatic int vlmax_of(int sew, int lmul_log2);
    int v;
    v = cfg_vlen / (8 << sew);
    if (lmul_log2 >= 0) return v << lmul_log2;
    return v >> (-lmul_log2);
  endfunction

  // BANK MAP AND UNDO SUB-LOGS
  function automatic int bank_of(int reg_num, int group);
    int shift;
    int value;
    int skew;
    shift = 0;
    while ((cfg_wpr << (shift + 1)) <= cfg_banks) shift++;
    value = reg_num >> shift;
    skew  = 0;
    while (value > 0) begin
      skew += value % cfg_banks;
      value /= cfg_banks;
    end
    return (reg_num * cfg_wpr + group + skew) % cfg_banks;
  endfunction

  function automatic int undo_subs();
    return (cfg_banks < cfg_undo) ? cfg_banks : cfg_undo;
  endfunction

  function automatic int undo_sub_depth();
    return cfg_undo / undo_subs();
  endfunction

  // undo entries that groups first to last of an operand based at reg_num
  // need in their fullest sub-log
  function automatic int sub_log_need(int reg_num, int first, int last);
    int count[16];
    int sub;
    int most;
    foreach (count[s]) count[s] = 0;
    for (int j = first; j <= last; j++) begin
      sub = bank_of(reg_num + j / cfg_wpr, j % cfg_wpr) % undo_subs();
      count[sub]++;
    end
    most = 0;
    foreach (count[s]) if (count[s] > most) most = count[s];
    return most;
  endfunction

  // RES_BOUND(EMUL) over every aligned base register, since a misaligned
  // destination is refused and reserves nothing
  int res_bound_table[7] = '{-1, -1, -1, -1, -1, -1, -1};

  function automatic int res_bound(int emul_log2);
    int regs;
    int groups;
    int most;
    int need;
    if (res_bound_table[emul_log2+3] >= 0) return res_bound_table[emul_log2+3];
    regs   = (emul_log2 > 0) ? (1 << emul_log2) : 1;
    groups = (emul_log2 >= 0) ? (cfg_wpr << emul_log2) : (cfg_wpr >> (-emul_log2));
    if (groups < 1) groups = 1;
    most = 0;
    for (int r = 0; r + regs <= cfg_nregs; r += regs) begin
      need = sub_log_need(r, 0, groups - 1);
      if (need > most) most = need;
    end
    if (most > undo_sub_depth()) most = undo_sub_depth();
    res_bound_table[emul_log2+3] = most;
    return most;
  endfunction

  // RES_SPAN(S): S consecutive whole registers from any base
  int res_span_table[9] = '{default: -1};

  function automatic int res_span(int regs);
    int most;
    int need;
    if (res_span_table[regs] >= 0) return res_span_table[regs];
    most = 0;
    for (int b = 0; b + regs <= cfg_nregs; b++) begin
      need = sub_log_need(b, 0, regs * cfg_wpr - 1);
      if (need > most) most = need;
    end
    if (most > undo_sub_depth()) most = undo_sub_depth();
    res_span_table[regs] = most;
    return most;
  endfunction

  typedef class seq_c;
  typedef class port_c;
  typedef class core_c;

  // INSTRUCTION
  class instr_c;
    int kind;
    int seq = -1;
    int tag = -1;
    int tag_override = -1;
    int spec = -1;
    int spec_eff;
    bit force_present;
    int vsew;
    int vlmul;
    int vill;
    int vl;
    int vstart;
    int vm = 1;
    int src_en[3];
    int src_reg[3];
    int src_eew[3];
    int src_xlane[3];
    int src_elem0[3];
    int vd_en;
    int vd_reg;
    int vd_eew;
    int vd_elem0;
    int nf = 1;  // fields of the destination and vs3
    bit ld_port;  // issued with the load flag though not a load
    bit manual;
    int intent = -1;
    int exp_err;
    int issue_cycle;
    int commit_at;
    bit committed;
    bit finished;
    bit killed;
    bit faulting;

    // rollback roles
    bit probe;
    bit hold_fault;
    bit no_fault;
    int trap_at = -1;

    // bodies of vs1, vs2, vs3, mask and the destination, each from its
    // first group to the last field's last for a segment operand
    int lo[4];
    int hi[4];
    int dlo;
    int dhi;

    // body of one field, field count and groups from one field to the next,
    // at 4 for the destination
    int field_lo[5];
    int field_hi[5];
    int fields[5];
    int field_step[5];
    int nb;
    int beat_left[];
    data_t beat_acc[];
    int next_beat;
    int next_dest;
    int reads_left;
    int writes_left;
    data_t salt;

    // execution controls
    int lat_min = 1;
    int lat_max = 3;
    int en_full_pct = 70;
    int split_pct = 10;
    int ld_lat_min = 20;
    int ld_lat_max = 60;
    int ld_group_lat[int];
    int split_gap = 3;
    seq_c owner;
    int closed[int];
    int granted[int];
    int saved[int];

    function string text();
      return $sformatf(
          "kind %0d tag %0d seq %0d sew %0d lmul %0d vl %0d vstart %0d vm %0d src_en %0d%0d%0d regs %0d/%0d/%0d eew %0d/%0d/%0d elem0 %0d%0d%0d vd_en %0d reg %0d eew %0d elem0 %0d nf %0d",
          kind,
          tag,
          seq,
          vsew,
          vlmul,
          vl,
          vstart,
          vm,
          src_en[0],
          src_en[1],
          src_en[2],
          src_reg[0],
          src_reg[1],
          src_reg[2],
          src_eew[0],
          src_eew[1],
          src_eew[2],
          src_elem0[0],
          src_elem0[1],
          src_elem0[2],
          vd_en,
          vd_reg,
          vd_eew,
          vd_elem0,
          nf
      );
    endfunction

    // A fresh instance of the descriptor, for a resend or a restart.
    function instr_c copy();
      instr_c c;
      c = new;
      c.kind = kind;
      c.vsew = vsew;
      c.vlmul = vlmul;
      c.vill = vill;
      c.vl = vl;
      c.vstart = vstart;
      c.vm = vm;
      c.src_en = src_en;
      c.src_reg = src_reg;
      c.src_eew = src_eew;
      c.src_xlane = src_xlane;
      c.src_elem0 = src_elem0;
      c.vd_en = vd_en;
      c.vd_reg = vd_reg;
      c.vd_eew = vd_eew;
      c.vd_elem0 = vd_elem0;
      c.nf = nf;
      c.en_full_pct = en_full_pct;
      c.split_pct = split_pct;
      c.ld_lat_min = ld_lat_min;
      c.ld_lat_max = ld_lat_max;
      c.split_gap = split_gap;
      c.no_fault = no_fault;
      return c;
    endfunction

    function bit declared(int opnd);
      if (opnd == 3) return vm == 0;
      return src_en[opnd] != 0 && src_xlane[opnd] == 0;
    endfunction

    function void bodies();
      int e;
      nb = 0;
      for (int o = 0; o < 4; o++) begin
        lo[o] = 0;
        hi[o] = -1;
        if (!declared(o)) continue;
        if (o < 3 && src_elem0[o] != 0) begin
          hi[o] = 0;
        end else if (vstart < vl) begin
          e = (o == 3) ? 1 : eew_bits(src_eew[o]);
          lo[o] = vstart * e / cfg_dlen;
          hi[o] = (vl * e + cfg_dlen - 1) / cfg_dlen - 1;
        end
      end
      dlo = 0;
      dhi = -1;
      if (vd_en != 0) begin
        if (vd_elem0 != 0) begin
          if (vstart < vl) dhi = 0;
        end else if (vstart < vl) begin
          e   = eew_bits(vd_eew);
          dlo = vstart * e / cfg_dlen;
          dhi = (vl * e + cfg_dlen - 1) / cfg_dlen - 1;
        end
      end

      // segment fields
      for (int o = 0; o < 5; o++) begin
        field_lo[o] = (o == 4) ? dlo : lo[o];
        field_hi[o] = (o == 4) ? dhi : hi[o];
        fields[o] = 1;
        field_step[o] = cfg_ngrp;
        if (nf > 1 && (o == 2 || o == 4) && field_hi[o] >= field_lo[o]) begin
          fields[o] = nf;
          field_step[o] = (o == 4) ? field_regs(vd_eew, vd_elem0) * cfg_wpr :
              field_regs(src_eew[2], src_elem0[2]) * cfg_wpr;
          if (o == 4) dhi = (nf - 1) * field_step[o] + field_hi[o];
          else hi[o] = (nf - 1) * field_step[o] + field_hi[o];
        end
        if (seq_len(o) > nb) nb = seq_len(o);
      end
    endfunction

    // registers of one field, max(1, EMUL)
    function int field_regs(int code, int elem0);
      int l;
      if (code == 4 || elem0 != 0) return 1;
      l = ((vlmul < 4) ? vlmul : vlmul - 8) + code - vsew;
      return (l > 0) ? 1 << l : 1;
    endfunction

    // Groups of an operand (4 for the destination) in the order they are
    // read, segment-first for a segment operand.
    function int seq_len(int o);
      if (field_hi[o] < field_lo[o]) return 0;
      return (field_hi[o] - field_lo[o] + 1) * fields[o];
    endfunction

    function int seq_group(int o, int k);
      return (k % fields[o]) * field_step[o] + field_lo[o] + k / fields[o];
    endfunction

    function bit in_body(int o, int group);
      int inner;
      inner = group % field_step[o];
      return group >= 0 && group / field_step[o] < fields[o] && inner >= field_lo[o] &&
          inner <= field_hi[o];
    endfunction

    // Groups between the bodies of the fields are closed at issue, and the
    // ordering checks count them as read and closed long before.
    function void close_gaps();
      for (int j = dlo; j <= dhi; j++) if (!in_body(4, j)) closed[j] = -1;
      for (int j = lo[2]; j <= hi[2]; j++) if (!in_body(2, j)) granted[2*65536+j] = -1;
    endfunction

    // register word (row and bank address) of group J of an operand
    function int src_word(int opnd, int group);
      return ((opnd == 3) ? 0 : src_reg[opnd]) * cfg_wpr + group;
    endfunction

    function int dst_word(int group);
      return vd_reg * cfg_wpr + group;
    endfunction

    function bit checked();
      return exp_err == 0 && !manual && !killed && (kind == K_LOAD || owner != null);
    endfunction

    function void check_finish();
      if (reads_left == 0 && writes_left == 0 && next_beat >= nb) finished = 1;
    endfunction

    function void read_done(int beat, data_t data);
      beat_acc[beat] ^= data;
      beat_left[beat]--;
      reads_left--;
      emit();
      check_finish();
    endfunction

    function void write_done();
      writes_left--;
      check_finish();
    endfunction

    // Destination groups go out once every read of their beat and of the
    // beats before it has returned, so a group is never written before the
    // same instruction has read it as vs3.
    function void emit();
      int len;
      int wbeat;
      len = seq_len(4);
      while (next_beat < nb && beat_left[next_beat] == 0) begin
        while (next_dest < len) begin
          wbeat = ((next_dest + 1) * nb + len - 1) / len - 1;
          if (wbeat != next_beat) break;
          owner.send_write(this, seq_group(4, next_dest), beat_acc[next_beat] ^ salt);
          next_dest++;
        end
        next_beat++;
      end
    endfunction

    // RES_BOUND of the destination: the largest bound for an illegal vtype
    // or EEW code, -1 for an EMUL outside 1/8 to 8
    function int dest_bound();
      int lmul;
      int e;
      int most;
      if (nf > 1) return seg_bound();
      if (vill != 0 || vsew > 3 || vlmul == 4 || vd_eew > 4) begin
        most = 0;
        for (int k = -3; k <= 3; k++) if (res_bound(k) > most) most = res_bound(k);
        return most;
      end
      if (vd_elem0 != 0 || vd_eew == 4) return res_bound(0);
      lmul = (vlmul < 4) ? vlmul : vlmul - 8;
      e = lmul + vd_eew - vsew;
      return (e < -3 || e > 3) ? -1 : res_bound(e);
    endfunction

    // RES_SPAN(nf x M) of a segment destination, RES_SPAN(8) for an illegal
    // vtype or EEW code or a span past eight registers
    function int seg_bound();
      int e;
      int span;
      if (vill != 0 || vsew > 3 || vlmul == 4 || vd_eew > 4) return res_span(8);
      if (vd_elem0 != 0 || vd_eew == 4) return res_span(nf);
      e = ((vlmul < 4) ? vlmul : vlmul - 8) + vd_eew - vsew;
      if (e > 3) return res_span(8);
      span = nf * ((e > 0) ? 1 << e : 1);
      return res_span((span > 8) ? 8 : span);
    endfunction

    function mask_t pick_en();
      mask_t en;
      if (vd_elem0 != 0) begin
        en = '0;
        en[0] = chance(90);
        return en;
      end
      if (en_full_pct >= 100) return all_en();
      if (chance(3)) return '0;
      if (chance(en_full_pct)) return all_en();
      return rand_en();
    endfunction
  endclass

  // ORDERING CHECKS
  // Independent of the model: a read may be granted only after every older
  // writer of its group has handed over the closing write, and a write-port
  // write only after older writers closed the group and older readers read
  // it. Load returns are accepted later than their handshake, so only the
  // handshake order is checked for them.
  function automatic void raw_check(core_c core, instr_c ins, int opnd, int group);
    int w;
    instr_c x;
    w = ins.src_word(opnd, group);
    foreach (core.inflight[i]) begin
      x = core.inflight[i];
      if (x.seq >= ins.seq || !x.checked()) continue;
      for (int j = x.dlo; j <= x.dhi; j++)
      if (x.dst_word(j) == w && !x.closed.exists(j))
        fail($sformatf(
             "RAW: tag %0d opnd %0d group %0d granted before older tag %0d closed its group %0d",
             ins.tag,
             opnd,
             group,
             x.tag,
             j
             ));
    end
  endfunction

  // A read is eligible in the cycle of the acceptance pulse of every older
  // writer's closing write of its group. Load returns are taken by the
  // transfer buffer before they count, so a read behind a load is never
  // timed. Manual writers count too, since the acceptance pulses close
  // their groups. Returns 1 when eligible, 0 when held by a write-port
  // writer and 2 when held by a load.
  function automatic int read_eligible(core_c core, instr_c ins, int opnd, int group);
    int w;
    instr_c x;
    w = ins.src_word(opnd, group);
    foreach (core.inflight[i]) begin
      x = core.inflight[i];
      if (x.seq >= ins.seq || x.exp_err != 0 || x.killed) continue;
      if (!x.manual && !x.checked()) continue;
      for (int j = x.dlo; j <= x.dhi; j++) begin
        if (x.dst_word(j) != w) continue;
        if (x.kind == K_LOAD) return 2;
        if (!x.closed.exists(j)) return 0;
      end
    end
    foreach (core.buffered[i]) begin
      x = core.buffered[i];
      for (int j = x.dlo; j <= x.dhi; j++) if (x.dst_word(j) == w) return 2;
    end
    return 1;
  endfunction

  // A load return taken at or after the kill handshake cannot leave the
  // transfer buffer until the cycle after rollback done, so a read behind
  // it cannot be granted before the cycle after that.
  function automatic void held_return_check(core_c core, instr_c ins, int opnd, int group);
    int w;
    instr_c x;
    w = ins.src_word(opnd, group);
    foreach (core.inflight[i]) begin
      x = core.inflight[i];
      if (x.seq >= ins.seq || x.kind != K_LOAD || !x.checked()) continue;
      for (int j = x.dlo; j <= x.dhi; j++)
      if (x.dst_word(j) == w && x.closed.exists(j) && x.closed[j] >= core.kill_cycle)
        fail($sformatf(
             "read of tag %0d opnd %0d group %0d granted during the rollback of the kill at cycle %0d, behind the return of load tag %0d group %0d taken at cycle %0d",
             ins.tag,
             opnd,
             group,
             core.kill_cycle,
             x.tag,
             j,
             x.closed[j]
             ));
    end
  endfunction

  function automatic void dump_older(core_c core, instr_c ins);
    instr_c x;
    $display("  reader: %s issued at %0d", ins.text(), ins.issue_cycle);
    foreach (core.inflight[i]) begin
      x = core.inflight[i];
      if (x.seq >= ins.seq) continue;
      $display(
          "  older: %s issued at %0d committed %0d finished %0d dest groups %0d..%0d closed %p",
          x.text(), x.issue_cycle, x.committed, x.finished, x.dlo, x.dhi, x.closed);
    end
  endfunction

  function automatic void waw_war_check(core_c core, instr_c ins, int group);
    int w;
    instr_c x;
    w = ins.dst_word(group);
    foreach (core.inflight[i]) begin
      x = core.inflight[i];
      if (x.seq >= ins.seq || !x.checked()) continue;
      for (int j = x.dlo; j <= x.dhi; j++)
      if (x.dst_word(j) == w && !x.closed.exists(j))
        fail($sformatf(
             "WAW: write of tag %0d group %0d taken before older tag %0d closed its group %0d",
             ins.tag,
             group,
             x.tag,
             j
             ));
      for (int o = 0; o < 4; o++)
      for (int j = x.lo[o]; j <= x.hi[o]; j++)
      if (x.src_word(o, j) == w && !x.granted.exists(o * 65536 + j))
        fail($sformatf(
             "WAR: write of tag %0d group %0d taken before older tag %0d read opnd %0d group %0d",
             ins.tag,
             group,
             x.tag,
             o,
             j
             ));
    end
  endfunction

  // READ REQUEST AND EXPECTED RESPONSE
  class rd_req_c;
    instr_c ins;
    int held;
    int eligible_wait;
    int hazard_pulses;
    int conflict_pulses;
    bit write_blocked;
    bit load_blocked;
    int eligible_at = -1;
    int tag;
    int opnd;
    int group;
    int beat;
    bit raw;
    int intent = -1;
  endclass

  class rd_exp_c;
    int due;
    int err;
    data_t data;
    mask_t known;
    rd_req_c req;
    bit ignore;
    int event_seen = -1;  // m_perf_rd_grant in the cycle after the grant
  endclass

  // WRITE OR LOAD RETURN
  class wr_item_c;
    instr_c ins;
    int tag;
    int group;
    data_t data;
    mask_t en;
    bit last;
    bit raw;
    int avail;
    int intent = -1;
    int first_offer = -1;
    int taken_at = -1;
    int err_from = -1;  // first cycle the port stage can see its error
    int err_age;
    wr_item_c next;
  endclass

  // ERROR REPORTS
  class err_exp_c;
    int src;
    int due;
    int code;
    int tag;
  endclass

  class err_chk_c;
    int nsrc;
    err_exp_c q[$];

    function void expect_err(int src, int code, int tag);
      err_exp_c e;
      if (code <= 0) return;
      e = new;
      e.src = src;
      e.due = now + 1;
      e.code = code;
      e.tag = tag;
      q.push_back(e);
    endfunction

    // Write errors come from the port stages at no fixed time, so the write
    // ports match their own sources.
    function void check(bit [7:0] valid, int code[8], int tag[8]);
      int idx;
      for (int s = 0; s < SRC_WRITE; s++) begin
        idx = -1;
        foreach (q[i]) if (q[i].src == s && q[i].due == now) idx = i;
        if (idx >= 0) begin
          if (!valid[s] || code[s] != q[idx].code || tag[s] != q[idx].tag)
            fail($sformatf(
                 "error source %0d: expected code %0d tag %0d, seen valid %0d code %0d tag %0d",
                 s,
                 q[idx].code,
                 q[idx].tag,
                 valid[s],
                 code[s],
                 tag[s]
                 ));
          q.delete(idx);
        end else if (valid[s]) begin
          fail($sformatf("error source %0d: unexpected code %0d tag %0d", s, code[s], tag[s]));
        end
      end
      for (int i = q.size() - 1; i >= 0; i--) if (q[i].due < now) q.delete(i);
    endfunction
  endclass

  // READ PORT
  class rd_port_c;
    int id;
    core_c core;
    rd_req_c q[$];
    rd_req_c cur;
    rd_exp_c pend[$];
    int idle_pct = 10;
    bit fast;
    bit d_valid;
    int d_tag;
    int d_opnd;
    int d_group;
    longint st_req;
    longint st_grant;
    longint st_grant_ok;
    longint st_conf;
    longint st_haz;
    longint st_pgrant;
    bit win;
    longint win_req;
    longint win_grant;
    longint known_bytes;
    longint checked_reads;
    longint dep_reads;
    longint dep_first;
    longint dep_delay;
    longint events_matched;
    longint events_open;

    function void push(instr_c ins, int opnd, int group, int beat);
      rd_req_c r;
      r = new;
      r.ins = ins;
      r.tag = ins.tag;
      r.opnd = opnd;
      r.group = group;
      r.beat = beat;
      q.push_back(r);
    endfunction

    function void push_raw(int tag, int opnd, int group, int intent, bit front = 0);
      rd_req_c r;
      r = new;
      r.raw = 1;
      r.tag = tag;
      r.opnd = opnd;
      r.group = group;
      r.intent = intent;
      if (front) q.push_front(r);
      else q.push_back(r);
    endfunction

    // A read the test expects to be refused with ERR_RANGE or ERR_ORDER is
    // arbitrated as a read of the operand's next group, so it waits on that
    // group's RAW readiness, and on nothing once the operand is read to its
    // end.
    function int wait_group();
      if (cur.raw && (cur.intent == ERR_RANGE || cur.intent == ERR_ORDER))
        return dvr_model_next_group(cur.tag, cur.opnd);
      return cur.group;
    endfunction

    function void grant(bit ready);
      rd_exp_c e;
      instr_c x;
      int eligible;
      int group;
      if (!d_valid) return;
      st_req++;
      if (win) win_req++;
      cur.held++;
      eligible = 1;
      x = cur.raw ? core.find_live(cur.tag) : cur.ins;
      group = wait_group();
      if (x != null && !x.killed && group >= 0 && x.declared(cur.opnd))
        eligible = read_eligible(core, x, cur.opnd, group);
      if (eligible == 0) cur.write_blocked = 1;
      if (eligible == 2) cur.load_blocked = 1;
      if (eligible == 1 && cur.write_blocked && cur.eligible_at < 0) cur.eligible_at = now;
      if (!ready) begin
        // a read of a row with a restore pending waits for the drain
        if (eligible == 1 && !core.kill_wait_rb && !core.draining) begin
          cur.eligible_wait++;
          if (cur.eligible_wait == 2 * cfg_nr + 1)
            fail($sformatf(
                 "read port %0d: eligible read of tag %0d opnd %0d group %0d (word %0d) not granted within %0d cycles, held %0d cycles with %0d hazard and %0d conflict pulses",
                 id,
                 cur.tag,
                 cur.opnd,
                 cur.group,
                 (x != null) ? x.src_word(
                     cur.opnd, cur.group
                 ) : -1,
                 2 * cfg_nr,
                 cur.held,
                 cur.hazard_pulses,
                 cur.conflict_pulses
                 ));
          if (cur.eligible_wait == 2 * cfg_nr + 1 && x != null) dump_older(core, x);
        end
        return;
      end
      st_grant++;
      if (win) win_grant++;
      if (cur.write_blocked && !cur.load_blocked && cur.eligible_at >= 0) begin
        dep_reads++;
        if (cur.eligible_at == now) dep_first++;
        dep_delay += now - cur.eligible_at;
      end
      if (!cur.raw && cur.ins != null && !cur.ins.killed) begin
        raw_check(core, cur.ins, cur.opnd, cur.group);
        if (core.return_window()) held_return_check(core, cur.ins, cur.opnd, cur.group);
        cur.ins.granted[cur.opnd*65536+cur.group] = now;
      end
      e = new;
      e.due = now + 3;
      e.req = cur;
      if (cur.ins != null && cur.ins.killed) begin
        e.ignore = 1;
      end else begin
        e.err = dvr_model_read(cur.tag, cur.opnd, cur.group, e.data, e.known);
        if (cur.intent >= 0 && e.err != cur.intent)
          fail($sformatf(
               "model gives code %0d where the test expects %0d for a read of tag %0d opnd %0d group %0d",
               e.err,
               cur.intent,
               cur.tag,
               cur.opnd,
               cur.group
               ));
        if (!cur.raw && e.err != 0)
          fail($sformatf(
               "model refuses a testbench read with code %0d: tag %0d opnd %0d group %0d",
               e.err,
               cur.tag,
               cur.opnd,
               cur.group
               ));
      end
      if (e.err == 0) st_grant_ok++;
      if ((e.err == ERR_NOTAG || e.err == ERR_OPERAND) && cur.held != 1)
        fail($sformatf(
             "read port %0d: refused read of tag %0d (code %0d) granted after %0d cycles, not at once",
             id,
             cur.tag,
             e.err,
             cur.held
             ));
      if ((e.err == ERR_RANGE || e.err == ERR_ORDER) && eligible == 0)
        fail($sformatf(
             "read port %0d: read of tag %0d opnd %0d group %0d refused with code %0d and granted while the operand's next group %0d waits on RAW",
             id,
             cur.tag,
             cur.opnd,
             cur.group,
             e.err,
             group
             ));
      pend.push_back(e);
      cur = null;
    endfunction

    function void respond(bit valid, data_t data, bit err, int code);
      rd_exp_c e;
      int bad;
      int first;
      data = data & data_mask();
      if (pend.size() == 0 || pend[0].due != now) begin
        if (valid) fail($sformatf("read port %0d: response without a grant 3 cycles before", id));
        return;
      end
      e = pend.pop_front();
      if (e.event_seen >= 0) event_match(e, valid, err);
      if (!e.ignore) begin
        checked_reads++;
        if (!valid) begin
          fail($sformatf(
               "read port %0d: no response 3 cycles after the grant of tag %0d opnd %0d group %0d",
               id,
               e.req.tag,
               e.req.opnd,
               e.req.group
               ));
        end else if (e.err != 0) begin
          if (!err || code != e.err)
            fail($sformatf(
                 "read port %0d tag %0d opnd %0d group %0d: expected error %0d, seen err %0d code %0d",
                 id,
                 e.req.tag,
                 e.req.opnd,
                 e.req.group,
                 e.err,
                 err,
                 code
                 ));
          else if (data != 0)
            fail($sformatf("read port %0d: refused read returns nonzero data", id));
        end else if (err) begin
          fail($sformatf(
               "read port %0d tag %0d opnd %0d group %0d: expected no error, seen code %0d",
               id,
               e.req.tag,
               e.req.opnd,
               e.req.group,
               code
               ));
        end else begin
          bad   = 0;
          first = -1;
          for (int k = 0; k < cfg_dbytes; k++) begin
            if (!e.known[k]) continue;
            known_bytes++;
            if (data[k*8+:8] != e.data[k*8+:8]) begin
              bad++;
              if (first < 0) first = k;
            end
          end
          if (bad != 0)
            fail($sformatf(
                 "read port %0d tag %0d opnd %0d group %0d: %0d bytes differ, first byte %0d expected %02h seen %02h",
                 id,
                 e.req.tag,
                 e.req.opnd,
                 e.req.group,
                 bad,
                 first,
                 e.data[first*8+:8],
                 data[first*8+:8]
                 ));
        end
      end
      if (!e.req.raw && e.req.ins != null && !e.req.ins.killed)
        e.req.ins.read_done(e.req.beat, data);
    endfunction

    // A read of a tag killed in its own cycle can be answered without an
    // error even where it was refused, so such an answer leaves its grant
    // event unchecked. An error or a missing answer means it was refused.
    function void event_match(rd_exp_c e, bit valid, bit err);
      bit counted;
      if (e.ignore && valid && !err) begin
        events_open++;
        return;
      end
      counted = !e.ignore && e.err == 0;
      events_matched++;
      if (e.event_seen != counted)
        fail($sformatf(
             "read port %0d: m_perf_rd_grant %0d in cycle %0d after the grant of tag %0d opnd %0d group %0d, which was %s",
             id,
             e.event_seen,
             e.due - 2,
             e.req.tag,
             e.req.opnd,
             e.req.group,
             counted ? "not refused" : "refused"
             ));
    endfunction

    function void drive();
      if (cur == null && q.size() != 0) begin
        if (fast || !chance(idle_pct)) begin
          cur  = q.pop_front();
          fast = 0;
        end
      end
      d_valid = (cur != null);
      if (cur != null) begin
        d_tag   = cur.tag;
        d_opnd  = cur.opnd;
        d_group = cur.group;
      end
    endfunction

    function void drop_killed();
      if (cur != null && cur.ins != null && cur.ins.killed) cur = null;
      for (int i = q.size() - 1; i >= 0; i--) if (q[i].ins != null && q[i].ins.killed) q.delete(i);
    endfunction

    function void flush();
      q.delete();
      pend.delete();
      cur = null;
      d_valid = 0;
    endfunction

    function bit idle();
      return q.size() == 0 && cur == null && pend.size() == 0;
    endfunction
  endclass

  // WRITE PORT OR LOAD PORT
  // A write-port write waits in the port stage from its handshake until an
  // acceptance pulse or an error report names it, or a kill drops it.
  localparam int STAGE_POOL = 3;
  localparam int STAGE_ENTRIES = 4;
  localparam int WR_ERR_BOUND = 4;  // cycles from the first check that can refuse a write to its report

  class port_c;
    int id;
    core_c core;
    bit is_load;
    wr_item_c pool[$];
    wr_item_c stage[$];
    wr_item_c cur;
    int idle_pct = 10;
    int stray_pct = 5;
    int young_first;  // offer the youngest result and replace a refused offer
    bit refused_last;
    bit [7:0] tag_ready;
    bit d_valid;
    int d_tag;
    int d_group;
    data_t d_data;
    mask_t d_en;
    bit d_last;
    err_chk_c ec;
    longint st_taken;
    longint st_refused;
    longint st_accepts;
    longint st_errors;
    longint st_kept;  // writes taken with two stage entries already held
    longint st_replaced;
    int last_accept = -1;

    function void add(wr_item_c w);
      pool.push_back(w);
    endfunction

    function void accept(bit ready, bit [7:0] tag_ready_now);
      int err;
      instr_c owner;
      if (!d_valid) return;
      if (is_load && !cur.raw && ready != tag_ready_now[cur.tag])
        fail($sformatf(
             "load port: s_ld_ready %0d while m_ld_tag_ready[%0d] is %0d",
             ready,
             cur.tag,
             tag_ready_now[cur.tag]
             ));
      refused_last = !ready;
      if (!ready) begin
        st_refused++;
        return;
      end
      st_taken++;
      foreach (pool[i])
      if (pool[i] == cur) begin
        pool.delete(i);
        break;
      end
      if ((cur.ins != null && cur.ins.killed) || (cur.raw && core.killed_now(cur.tag))) begin
        cur = null;
        return;
      end
      if (!is_load) begin
        if (stage.size() >= STAGE_POOL) st_kept++;
        cur.taken_at = now;
        stage.push_back(cur);
        if (cur.next != null) begin
          cur.next.avail = now + rnd_range(1, (cur.ins != null) ? cur.ins.split_gap : 1);
          pool.push_back(cur.next);
        end
        cur = null;
        return;
      end
      if (!cur.raw && cur.ins != null && cur.last) cur.ins.closed[cur.group] = now;
      err = dvr_model_write(cur.tag, cur.group, cur.data, cur.en, cur.last, -1);
      if (cur.raw && err == 0 && cur.last) begin
        owner = core.find_live(cur.tag);
        if (owner != null) owner.closed[cur.group] = now;
      end
      if (err == 0 && cur.ins != null) cur.ins.saved[cur.group] = 1;
      if (cur.intent >= 0 && err != cur.intent)
        fail($sformatf(
             "model gives code %0d where the test expects %0d for a load return of tag %0d group %0d",
             err,
             cur.intent,
             cur.tag,
             cur.group
             ));
      if (!cur.raw && err != 0)
        fail($sformatf(
             "model refuses a testbench load return with code %0d: tag %0d group %0d last %0d",
             err,
             cur.tag,
             cur.group,
             cur.last
             ));
      ec.expect_err(SRC_LOAD, err, cur.tag);
      if (err != 0 && cur.first_offer != now)
        fail($sformatf(
             "load port: refused request of tag %0d (code %0d) offered from cycle %0d taken at %0d",
             cur.tag,
             err,
             cur.first_offer,
             now
             ));
      if (cur.next != null) begin
        cur.next.avail = now + rnd_range(1, (cur.ins != null) ? cur.ins.split_gap : 1);
        pool.push_back(cur.next);
      end
      if (!cur.raw && cur.ins != null) cur.ins.write_done();
      cur = null;
    endfunction

    // PORT STAGE
    // no earlier write of the same (tag, group) ahead of it
    function bit stage_head(int index);
      for (int i = 0; i < index; i++)
      if (stage[i].tag == stage[index].tag && stage[i].group == stage[index].group) return 0;
      return 1;
    endfunction

    function int stage_code(int index);
      if (!stage_head(index)) return 0;
      return dvr_model_write_code(stage[index].tag, stage[index].group);
    endfunction

    // The write an acceptance pulse names: the first of its (tag, group).
    function wr_item_c take_accepted(int tag, int group);
      wr_item_c w;
      foreach (stage[i])
      if (stage[i].tag == tag && stage[i].group == group) begin
        w = stage[i];
        stage.delete(i);
        st_accepts++;
        last_accept = now + 1;
        return w;
      end
      fail($sformatf(
           "write port %0d: m_wr_accept with tag %0d group %0d, which no write in the port stage has",
           id,
           tag,
           group
           ));
      return null;
    endfunction

    // An accepted write goes to the model, which orders it against every
    // other access. Called in the pulse cycle, while now is still the cycle
    // of its entry into the bank queue.
    function void commit_accepted(wr_item_c w);
      int err;
      instr_c owner;
      err = dvr_model_write(w.tag, w.group, w.data, w.en, w.last, id);
      if (err == 0 && w.ins != null) w.ins.saved[w.group] = 1;
      if (err != 0)
        fail($sformatf(
             "write port %0d: write of tag %0d group %0d taken at cycle %0d accepted, the model refuses it with code %0d",
             id,
             w.tag,
             w.group,
             w.taken_at,
             err
             ));
      else if (w.intent > 0)
        fail($sformatf(
             "write port %0d: write of tag %0d group %0d accepted where the test expects code %0d",
             id,
             w.tag,
             w.group,
             w.intent
             ));
      if (core.in_rollback(now))
        fail($sformatf(
             "write port %0d: write of tag %0d group %0d accepted in cycle %0d, after the kill at cycle %0d and before rollback done",
             id,
             w.tag,
             w.group,
             now,
             core.kill_cycle
             ));
      if (!w.raw && w.ins != null && !w.ins.killed) begin
        if (w.last) w.ins.closed[w.group] = now;
        w.ins.write_done();
      end else if (w.raw && err == 0 && w.last) begin
        owner = core.find_live(w.tag);
        if (owner != null) owner.closed[w.group] = now;
      end
    endfunction

    // An error report names the first write of its tag that the stage can
    // refuse now.
    function void error_report(int code, int tag);
      int exp;
      wr_item_c w;
      foreach (stage[i]) begin
        if (stage[i].tag != tag) continue;
        exp = stage_code(i);
        if (exp == 0) continue;
        w = stage[i];
        stage.delete(i);
        st_errors++;
        if (code != exp)
          fail($sformatf(
               "write port %0d: error code %0d for the write of tag %0d group %0d taken at cycle %0d, the model gives %0d",
               id,
               code,
               tag,
               w.group,
               w.taken_at,
               exp
               ));
        if (w.intent >= 0 && exp != w.intent)
          fail($sformatf(
               "model gives code %0d where the test expects %0d for a write of tag %0d group %0d",
               exp,
               w.intent,
               w.tag,
               w.group
               ));
        if (!w.raw)
          fail($sformatf(
               "model refuses a testbench write with code %0d: tag %0d group %0d last %0d",
               exp,
               w.tag,
               w.group,
               w.last
               ));
        if (now < w.taken_at + 2)
          fail($sformatf(
               "write port %0d: error %0d for the write of tag %0d reported %0d cycles after its handshake",
               id,
               code,
               tag,
               now - w.taken_at
               ));
        return;
      end
      fail($sformatf(
           "write port %0d: error code %0d for tag %0d, and no write of that tag in the port stage is refused",
           id,
           code,
           tag
           ));
    endfunction

    // A kill drops the writes of killed tags in the stage without a report.
    function void stage_drop_killed();
      for (int i = stage.size() - 1; i >= 0; i--)
      if ((stage[i].ins != null && stage[i].ins.killed) ||
          (stage[i].raw && core.killed_now(stage[i].tag)))
        stage.delete(i);
    endfunction

    // Runs at the end of every cycle. Rollback and drain cycles do not count
    // towards the bound, since the stages wait through them.
    function void stage_tick(bit paused);
      for (int i = 0; i < stage.size(); i++) begin
        if (stage[i].err_from < 0) begin
          if (stage_code(i) == 0) continue;
          stage[i].err_from = (stage[i].taken_at + 1 > now) ? stage[i].taken_at + 1 : now;
        end
        if (now < stage[i].err_from || paused) continue;
        stage[i].err_age++;
        if (stage[i].err_age == WR_ERR_BOUND + 1)
          fail($sformatf(
               "write port %0d: no error report for the write of tag %0d group %0d (code %0d) taken at cycle %0d, refusable from cycle %0d",
               id,
               stage[i].tag,
               stage[i].group,
               stage_code(i),
               stage[i].taken_at,
               stage[i].err_from
               ));
      end
    endfunction

    function bit stage_has_tag(int tag);
      foreach (stage[i]) if (stage[i].tag == tag) return 1;
      return 0;
    endfunction

    function bit stage_refusable();
      foreach (stage[i]) if (stage_code(i) != 0) return 1;
      return 0;
    endfunction

    // s_wr_ready against the entries the testbench knows to be held. Held
    // lies between held_min and held_max because a refused write may free
    // its entry in the cycle of its check or of its report. The kept entry
    // only ever holds a write of the tag that m_wr_oldest_tag shows.
    function void ready_check(bit ready, int held_min, int held_max, bit oldest_valid,
                              int oldest_tag, bit oldest_stable);
      bit oldest;
      bit must_low;
      if (!d_valid) return;
      oldest = oldest_valid && d_tag == oldest_tag;
      if ((held_max < STAGE_POOL || (held_max < STAGE_ENTRIES && oldest)) && !ready)
        fail($sformatf(
             "write port %0d: s_wr_ready low for tag %0d with at most %0d stage entries held, oldest open tag %0d valid %0d",
             id,
             d_tag,
             held_max,
             oldest_tag,
             oldest_valid
             ));
      must_low = held_min >= STAGE_ENTRIES;
      if (held_min >= STAGE_POOL && !oldest && oldest_stable && !stage_refusable() &&
          (!oldest_valid || !stage_has_tag(oldest_tag)))
        must_low = 1;
      if (ready && must_low)
        fail($sformatf(
             "write port %0d: s_wr_ready high for tag %0d with %0d stage entries held, oldest open tag %0d valid %0d",
             id,
             d_tag,
             held_min,
             oldest_tag,
             oldest_valid
             ));
    endfunction

    // A shared write port offers a result of the tag that m_wr_oldest_tag
    // names when it holds one, and otherwise the oldest instruction's first
    // result, so a younger write never holds the port against an older one.
    // With young_first it offers the youngest result and replaces a refused
    // offer with one of the named tag. The load port returns groups in
    // random order among the tags it may take.
    function void drive(bit [7:0] tag_ready_now);
      int best;
      int named;
      int ready_list[$];
      int any_list  [$];
      tag_ready = tag_ready_now;
      cur = null;
      d_valid = 0;
      best = -1;
      foreach (pool[i])
      if (pool[i].raw && pool[i].avail <= now) begin
        best = i;
        break;
      end

      // A refused test-made write gives way to a write of the named tag,
      // or a stage full of younger writes held behind that tag never drains.
      if (best >= 0 && !is_load && refused_last && core.oldest_valid)
        foreach (pool[i])
        if (!pool[i].raw && pool[i].avail <= now && pool[i].tag == core.oldest_tag) begin
          best = i;
          break;
        end
      if (best < 0 && chance(idle_pct)) return;
      if (best < 0 && !is_load) begin
        named = -1;
        foreach (pool[i])
        if (!pool[i].raw && pool[i].avail <= now) begin
          if (core.oldest_valid && pool[i].tag == core.oldest_tag && named < 0) named = i;
          if (best < 0 || (young_first ? pool[i].ins.seq > pool[best].ins.seq :
                                         pool[i].ins.seq < pool[best].ins.seq))
            best = i;
        end
        if (named >= 0 && (!young_first || refused_last)) begin
          if (young_first && named != best) st_replaced++;
          best = named;
        end
      end else if (best < 0) begin
        foreach (pool[i])
        if (pool[i].avail <= now && (pool[i].raw || !pool[i].ins.faulting)) begin
          any_list.push_back(i);
          if (tag_ready[pool[i].tag]) ready_list.push_back(i);
        end
        if (ready_list.size() != 0 && !chance(stray_pct))
          best = ready_list[rnd_range(0, ready_list.size()-1)];
        else if (any_list.size() != 0 && chance(30))
          best = any_list[rnd_range(0, any_list.size()-1)];
      end
      if (best < 0) return;
      cur = pool[best];
      if (cur.first_offer < 0) cur.first_offer = now + 1;
      d_valid = 1;
      d_tag = cur.tag;
      d_group = cur.group;
      d_data = cur.data & data_mask();
      d_en = cur.en & all_en();
      d_last = cur.last;
    endfunction

    function void drop_killed();
      for (int i = pool.size() - 1; i >= 0; i--)
      if (pool[i].ins != null && pool[i].ins.killed) pool.delete(i);
    endfunction

    // Writes left in the stage at a reset may or may not reach their banks.
    function void flush();
      foreach (stage[i]) dvr_model_write_lost(stage[i].tag, stage[i].group, stage[i].en);
      pool.delete();
      stage.delete();
      cur = null;
      d_valid = 0;
      refused_last = 0;
    endfunction

    function bit idle();
      return pool.size() == 0 && stage.size() == 0;
    endfunction
  endclass

  // Builds the one or two writes of a group, the second closing it.
  function automatic wr_item_c make_write(instr_c ins, int group, data_t data, int avail);
    wr_item_c first;
    wr_item_c second;
    mask_t en;
    mask_t part;
    en = ins.pick_en();
    first = new;
    first.ins = ins;
    first.tag = ins.tag;
    first.group = group;
    first.data = data;
    first.en = en;
    first.last = 1;
    first.avail = avail;
    if (chance(ins.split_pct)) begin
      part = rand_en();
      second = new;
      second.ins = ins;
      second.tag = ins.tag;
      second.group = group;
      second.data = data ^ rand_data();
      second.en = en & ~part;
      second.last = 1;
      first.en = en & part;
      first.last = 0;
      first.next = second;
      ins.writes_left += 2;
    end else begin
      ins.writes_left += 1;
    end
    return first;
  endfunction

  function automatic wr_item_c raw_item(int tag, int group, bit last, int intent);
    wr_item_c w;
    w = new;
    w.raw = 1;
    w.tag = tag;
    w.group = group;
    w.data = rand_data();
    w.en = all_en();
    w.last = last;
    w.intent = intent;
    w.avail = 0;
    return w;
  endfunction

  // READ SEQUENCER AND EXECUTION UNIT
  // Instructions of the units that share read ports pass through one
  // sequencer in program order, so a port never holds a younger request
  // while an older instruction still needs it.
  class seq_c;
    string name;
    rd_port_c rp[$];
    port_c wp[$];
    int lat_min = 1;
    int lat_max = 3;

    function void dispatch(instr_c ins);
      int k[4];
      int port_of[4];
      int nops;
      int len;
      ins.owner = this;
      ins.bodies();
      if (ins.kind != K_FMA) begin
        ins.lat_min = lat_min;
        ins.lat_max = lat_max;
      end
      ins.salt = rand_data();
      ins.beat_left = new[(ins.nb > 0) ? ins.nb : 1];
      ins.beat_acc = new[(ins.nb > 0) ? ins.nb : 1];
      foreach (ins.beat_acc[b]) ins.beat_acc[b] = '0;
      nops = 0;
      for (int o = 0; o < 4; o++) begin
        k[o] = 0;
        port_of[o] = 0;
        if (ins.hi[o] >= ins.lo[o]) begin
          port_of[o] = nops % rp.size();
          nops++;
        end
      end
      for (int b = 0; b < ins.nb; b++) begin
        for (int o = 0; o < 4; o++) begin
          len = ins.seq_len(o);
          if (len <= 0 || k[o] >= len) continue;
          if (k[o] * ins.nb / len != b) continue;
          rp[port_of[o]].push(ins, o, ins.seq_group(o, k[o]), b);
          ins.beat_left[b]++;
          ins.reads_left++;
          k[o]++;
        end
      end
      ins.emit();
      ins.check_finish();
    endfunction

    function void send_write(instr_c ins, int group, data_t data);
      port_c p;
      p = wp[group%wp.size()];
      p.add(make_write(ins, group, data, now + rnd_range(ins.lat_min, ins.lat_max)));
    endfunction
  endclass

  // Clears the enables of elements at or above the element of a trap.
  function automatic void trim_write(wr_item_c w, int first_element, int trap_at);
    for (wr_item_c part = w; part != null; part = part.next)
    for (int k = 0; k < MODEL_DBYTES; k++) if (first_element + k >= trap_at) part.en[k] = 1'b0;
  endfunction

  // LOAD UNIT
  // A non-speculative load saves nothing, so the unit never writes an
  // element at or above one that may still fault. The trap is known before
  // the first return here, so the unit sends the elements below it and
  // closes the other groups empty.
  function automatic void load_dispatch(instr_c ins, port_c ld);
    int lat;
    int per_group;
    int g;
    wr_item_c w;
    ins.bodies();
    ins.next_beat = ins.nb;
    per_group = cfg_dlen / eew_bits(ins.vd_eew);
    for (int k = 0; k < ins.seq_len(4); k++) begin
      g = ins.seq_group(4, k);
      lat = ins.ld_group_lat.exists(g) ? ins.ld_group_lat[g] :
          rnd_range(ins.ld_lat_min, ins.ld_lat_max);
      w = make_write(ins, g, rand_data(), ins.issue_cycle + lat);
      if (ins.trap_at >= 0) trim_write(w, (g % ins.field_step[4]) * per_group, ins.trap_at);
      ld.add(w);
    end
    ins.check_finish();
  endfunction

  // SCALAR CORE
  class core_c;
    instr_c prog[$];
    instr_c cur;
    instr_c inflight[$];
    instr_c issued[$];
    instr_c buffered[$];  // retired loads whose returns may still wait in the transfer buffer
    instr_c faulted[$];  // fault targets until their tag is issued again
    err_chk_c ec;
    bit oldest_valid;  // m_wr_oldest_valid and m_wr_oldest_tag of the last cycle
    int oldest_tag;
    bit [7:0] kill_mask;  // tags the last kill removed
    bit [7:0] raw_write_tags;  // tags of test-made writes not yet accepted or refused
    int seq_next;
    int hold_commit;
    int cmt_min = 1;
    int cmt_max = 12;
    int slow_cmt_pct = 8;
    int iss_idle_pct = 20;
    int spec_pct = 85;
    bit fast;
    int raw_cmt[$];
    int iss_count;
    int retire_count;
    int last_progress;

    bit d_iss_valid;
    int d_iss_tag;
    bit d_cmt_valid;
    int d_cmt_tag;
    bit d_cmt_raw;
    instr_c cmt_cur;

    // kill and fault driver
    bit kill_en;
    bit fault_en;
    int kill_pct = 1;
    int fault_pct = 1;
    int trap_pct = 50;
    bit restart_faults;
    bit probe_after_rb;
    instr_c kill_cur;
    bit kill_raw;  // aimed at a tag with an expected code
    int kill_intent = -1;
    int kill_tag;
    bit kill_fault;
    int kill_index;
    int kill_offered;
    int kill_idle_refused;
    bit kill_wait_rb;
    int kill_cycle = -1;
    int kill_live;
    int kill_bound;
    int kill_withdrawn;
    instr_c cmt_force;
    int cmt_cycle = -1;
    instr_c undo_refused;
    instr_c trap_ins;
    bit d_kill_valid;
    int d_kill_tag;
    bit d_kill_fault;
    int d_kill_index;
    int kill_count;
    int fault_count;
    int refused_kills;
    int resend_count;
    int trap_count;

    // rollback figures
    // A rollback is open from its kill handshake until s_kill_ready is
    // high again, and its drain counts the m_perf_drain pulses in between.
    // It finishes with its last restore write, the last cycle of
    // m_perf_drain, or at rollback done when nothing drains.
    int rb_count;
    longint rb_sum;
    int rb_max;
    int rb_last = -1;
    int rb_cycle = -1;
    int rb_over;
    bit draining;
    bit rb_open;
    int drain_cur;
    int drain_end = -1;  // cycle of the last drain pulse
    int drain_last = -1;
    int drain_rollbacks;
    longint drain_sum;
    int drain_max;
    int drain_stray;  // drain pulses with no rollback open
    int bound_min = -1;
    int live_max;
    int finish_last = -1;
    int ready_last = -1;
    real limit_last;
    int finish_max;
    int finish_over;

    // the rollback of the run with the least margin to its bound
    int worst_done = -1;
    int worst_finish;
    int worst_ready;
    real worst_limit;

    // The checks of the issue ready against the free entries are on in the
    // undo log tests only, while the block takes no reservation.
    bit room_check;

    // entries freed per sub-log by the last commits, newest first
    int cmt_freed[4][16];
    int cmt_freed_cycle[4] = '{default: -1};

    // slot history for the issue ready check
    int tag_retired_at[8] = '{default: -1000};
    bit tag_load[8];
    int tag_seq[8];
    int tag_quiet[8];
    instr_c retired_ins[8];

    function bit all_committed();
      foreach (inflight[i]) if (!inflight[i].committed) return 0;
      return 1;
    endfunction

    function instr_c oldest_uncommitted();
      foreach (inflight[i]) if (!inflight[i].committed) return inflight[i];
      return null;
    endfunction

    // The youngest instance of the tag. The testbench finishes a reader
    // when its last response comes, three cycles after the block may have
    // retired it, so two instances of a tag can be in flight here for a
    // few cycles.
    function instr_c find_live(int tag);
      for (int i = inflight.size() - 1; i >= 0; i--)
      if (inflight[i].tag == tag && !inflight[i].killed) return inflight[i];
      return null;
    endfunction

    // a tag removed by the kill taken in this cycle
    function bit killed_now(int tag);
      return kill_cycle == now && kill_mask[tag];
    endfunction

    // from the cycle after the kill handshake to rollback done, both in,
    // for any cycle up to the present one
    function bit in_rollback(int cycle);
      if (kill_cycle < 0 || cycle <= kill_cycle) return 0;
      return kill_wait_rb || cycle <= rb_cycle;
    endfunction

    function void issue_handshake(bit ready);
      int exp_tag;
      int err;
      instr_c ins;
      if (!d_iss_valid || !ready) return;
      ins = cur;
      cur = null;
      if (room_check && ins.spec_eff != 0 && ins.vd_en != 0) room_at_issue(ins);
      exp_tag = dvr_model_expected_tag();
      err = dvr_model_issue(
          d_iss_tag,
          ins.spec_eff,
          ins.vsew,
          ins.vlmul,
          ins.vill,
          ins.vl,
          ins.vstart,
          ins.vm,
          ins.src_en[0] | (ins.src_en[1] << 1) | (ins.src_en[2] << 2),
          ins.src_reg[0],
          ins.src_reg[1],
          ins.src_reg[2],
          ins.src_eew[0],
          ins.src_eew[1],
          ins.src_eew[2],
          ins.src_xlane[0] | (ins.src_xlane[1] << 1) | (ins.src_xlane[2] << 2),
          ins.src_elem0[0] | (ins.src_elem0[1] << 1) | (ins.src_elem0[2] << 2),
          ins.vd_en,
          ins.vd_reg,
          ins.vd_eew,
          ins.vd_elem0,
          ins.nf - 1,
          ins.kind == K_LOAD || ins.ld_port
      );
      ins.tag = exp_tag;
      ins.exp_err = err;
      ins.bodies();
      if (err == 0) ins.close_gaps();
      ins.seq = seq_next++;
      ins.issue_cycle = now;
      ins.commit_at = now +
          (chance(slow_cmt_pct) ? rnd_range(20, 80) : rnd_range(cmt_min, cmt_max));
      ins.committed = 0;
      ins.finished = 0;
      ins.killed = 0;
      if (ins.intent >= 0 && err != ins.intent)
        fail(
            $sformatf(
            "model gives issue code %0d where the test expects %0d: %s", err, ins.intent, ins.text()
            ));
      if (err < 0)
        fail($sformatf(
             "issue of tag %0d taken while the model still holds its slot: %s", exp_tag, ins.text()
             ));
      else if (ins.intent < 0 && err != 0 && !(err == ERR_UNDO && ins.spec_eff != 0))
        fail($sformatf("model refuses a generated instruction with code %0d: %s", err, ins.text()));
      ec.expect_err(SRC_ISSUE, err, exp_tag);
      for (int i = buffered.size() - 1; i >= 0; i--)
      if (buffered[i].tag == ins.tag) buffered.delete(i);
      for (int i = faulted.size() - 1; i >= 0; i--)
      if (faulted[i].tag == ins.tag) faulted.delete(i);
      inflight.push_back(ins);
      iss_count++;
      if (err == 0 && ins.nf > 1) seg_issued++;
      last_progress = now;

      // A destination no sub-log can hold is killed at once and sent again
      // without the flag once every older instruction has committed.
      if (err == ERR_UNDO && ins.intent < 0 && !ins.manual) begin
        undo_refused = ins;
        request_kill(ins, 0, 0);
      end
      ins.hold_fault = fault_en && err == 0 && ins.kind == K_LOAD && ins.spec_eff == 0 &&
          !ins.manual && !ins.no_fault;
      if (ins.hold_fault) begin
        trap_ins = ins;
        if (ins.vstart < ins.vl && chance(trap_pct))
          ins.trap_at = rnd_range(ins.vstart, ins.vl - 1);
      end
      if (err != 0) ins.finished = 1;
      else if (!ins.manual) issued.push_back(ins);
    endfunction

    // A speculative issue with a destination is taken only while every
    // sub-log has RES_BOUND(EMUL) free entries. The block's count of free
    // entries lags the model's, never leads it.
    function void room_at_issue(instr_c ins);
      int bound;
      int room;
      bound = ins.dest_bound();
      for (int sub = 0; sub < undo_subs(); sub++) begin
        room = dvr_model_undo_free(sub);
        if (room < bound) begin
          fail($sformatf(
               "speculative issue of tag %0d taken while undo sub-log %0d has %0d free entries, below RES_BOUND %0d of its destination",
               dvr_model_expected_tag(),
               sub,
               room,
               bound
               ));
          return;
        end
      end
    endfunction

    // The slot of a retired instruction is free once its writes have left
    // the write queues and the transfer buffer. Those drain within a few
    // cycles unless an older instruction holds a load return by WAW or WAR,
    // so a load's slot counts as free only after a quiet spell in which
    // nothing older was in flight.
    function bit slot_known_free(int tag);
      if (dvr_model_slot_busy(tag) != 0) return 0;
      if (now - tag_retired_at[tag] < 32) return 0;
      return !tag_load[tag] || tag_quiet[tag] >= 16;
    endfunction

    function void note_retired(instr_c ins, bit load);
      retired_ins[ins.tag] = ins;
      tag_retired_at[ins.tag] = now;
      tag_load[ins.tag] = load;
      tag_seq[ins.tag] = ins.seq;
      tag_quiet[ins.tag] = 0;
    endfunction

    function void quiet_tick(bit busy);
      bit older;
      for (int t = 0; t < 8; t++) begin
        if (!tag_load[t]) continue;
        older = busy;
        foreach (inflight[i]) if (inflight[i].seq < tag_seq[t]) older = 1;
        tag_quiet[t] = older ? 0 : tag_quiet[t] + 1;
      end
    endfunction

    // A commit and a kill of one tag in one cycle is ERR_COMMIT.
    function void commit_handshake();
      int err;
      bit same;
      if (!d_cmt_valid) return;
      cmt_cycle = now;
      for (int k = 3; k > 0; k--) begin
        cmt_freed[k] = cmt_freed[k-1];
        cmt_freed_cycle[k] = cmt_freed_cycle[k-1];
      end
      for (int sub = 0; sub < undo_subs(); sub++) cmt_freed[0][sub] = -dvr_model_undo_free(sub);
      err = dvr_model_commit(d_cmt_tag);
      for (int sub = 0; sub < undo_subs(); sub++) cmt_freed[0][sub] += dvr_model_undo_free(sub);
      cmt_freed_cycle[0] = now;
      ec.expect_err(SRC_COMMIT, err, d_cmt_tag);
      same = kill_cycle == now && kill_tag == d_cmt_tag;
      if (same && err != ERR_COMMIT)
        fail($sformatf(
             "model gives code %0d for a commit of tag %0d killed in the same cycle", err, d_cmt_tag
             ));
      if (!d_cmt_raw && !same) begin
        if (err != 0)
          fail($sformatf("model refuses the commit of tag %0d with code %0d", d_cmt_tag, err));
        cmt_cur.committed = 1;
      end
    endfunction

    function void retire();
      for (int i = inflight.size() - 1; i >= 0; i--)
      if (inflight[i].committed && inflight[i].finished) begin
        if (inflight[i].kind == K_LOAD && inflight[i].exp_err == 0) buffered.push_back(inflight[i]);
        note_retired(inflight[i], inflight[i].kind == K_LOAD && inflight[i].exp_err == 0);
        inflight.delete(i);
        retire_count++;
        last_progress = now;
      end
    endfunction

    function void drive_commit();
      instr_c ins;
      d_cmt_valid = 0;
      d_cmt_raw = 0;
      cmt_cur = null;
      if (cmt_force != null) begin
        d_cmt_valid = 1;
        d_cmt_tag = cmt_force.tag;
        cmt_cur = cmt_force;
        cmt_force = null;
        return;
      end
      if (d_kill_valid) return;
      if (raw_cmt.size() != 0) begin
        d_cmt_valid = 1;
        d_cmt_raw   = 1;
        d_cmt_tag   = raw_cmt.pop_front();
        return;
      end
      if (hold_commit != 0) return;
      ins = oldest_uncommitted();
      if (ins == null || now < ins.commit_at) return;
      if (ins == undo_refused) return;
      if (raw_write_tags[ins.tag]) return;
      if (trap_ins != null && ins.seq > trap_ins.seq) return;
      d_cmt_valid = 1;
      d_cmt_tag = ins.tag;
      cmt_cur = ins;
    endfunction

    // Every instruction that may be killed or may fault goes speculative.
    function bit may_undo(instr_c ins);
      return kill_en || (fault_en && ins.kind == K_LOAD && !ins.no_fault);
    endfunction

    // An issue offered and not taken stays offered, so a kill waits for it.
    function void drive_issue();
      bit offered;
      offered = d_iss_valid && cur != null;
      d_iss_valid = 0;
      if (d_kill_valid || kill_wait_rb) return;
      if (kill_pending() && !offered) return;
      if (cur == null && prog.size() != 0) begin
        if (fast || !chance(iss_idle_pct)) begin
          cur = prog.pop_front();
          if (cur.spec >= 0) cur.spec_eff = cur.spec;
          else cur.spec_eff = may_undo(cur) ? 1 : chance(spec_pct);
        end
      end
      if (cur == null) return;
      if (cur.spec_eff == 0 && !cur.force_present &&
          (!all_committed() || d_cmt_valid || trap_ins != null))
        return;
      fast = 0;
      d_iss_valid = 1;
      if (cur.tag_override >= 0) d_iss_tag = cur.tag_override;
      else if (cur.tag_override == -2) d_iss_tag = (dvr_model_expected_tag() + 1) % 8;
      else d_iss_tag = dvr_model_expected_tag();
    endfunction

    // KILL DRIVER
    function bit kill_pending();
      return kill_raw || kill_cur != null;
    endfunction

    function void request_kill(instr_c target, bit fault, int index);
      kill_cur = target;
      kill_raw = 0;
      kill_intent = -1;
      kill_fault = fault;
      kill_index = fault ? index : 0;
      kill_offered = 0;
      if (fault) target.faulting = 1;
    endfunction

    function void raw_kill(int tag, bit fault, int index, int intent);
      kill_cur = null;
      kill_raw = 1;
      kill_intent = intent;
      kill_tag = tag;
      kill_fault = fault;
      kill_index = index;
      kill_offered = 0;
    endfunction

    // Live undo entries of a lane as the model counts them: the distinct
    // (tag, group) pairs that open speculative tags wrote with a byte. Load
    // returns count from their handshake, so this may exceed the block's.
    function int live_entries();
      return dvr_model_undo_live();
    endfunction

    // from the cycle after the kill handshake to rollback done, both in
    function bit rollback_window();
      return (kill_wait_rb && now > kill_cycle) || (rb_cycle > kill_cycle && now == rb_cycle);
    endfunction

    // A return that cannot leave the transfer buffer before the cycle after
    // rollback done makes a read behind it eligible a cycle later still.
    function bit return_window();
      return (kill_wait_rb && now > kill_cycle) || (rb_cycle > kill_cycle && now <= rb_cycle + 1);
    endfunction

    // From the kill handshake to rollback done both readies stay low, and
    // the issue stays held while restores drain. The rollback closes when
    // s_kill_ready is high again.
    function void rollback_track(bit kill_ready, bit drain, bit iss_ready);
      real margin;
      if (!rb_open || now == kill_cycle) begin
        drain_stray += drain;
        return;
      end
      if (drain) begin
        drain_cur++;
        drain_end = now;
      end
      if (kill_wait_rb) begin
        if (kill_ready)
          fail($sformatf(
               "s_kill_ready high %0d cycles after the %s of tag %0d, before rollback done",
               now - kill_cycle,
               kill_word(
                   kill_fault
               ),
               kill_tag
               ));
        if (iss_ready)
          fail($sformatf(
               "s_iss_ready high %0d cycles after the %s of tag %0d, before rollback done",
               now - kill_cycle,
               kill_word(
                   kill_fault
               ),
               kill_tag
               ));
        return;
      end
      if (!kill_ready) return;
      rb_open = 0;
      drain_last = drain_cur;
      drain_rollbacks++;
      drain_sum += drain_cur;
      if (drain_cur > drain_max) drain_max = drain_cur;
      if (bound_min < 0 || kill_bound < bound_min) bound_min = kill_bound;

      // finish against the bound
      finish_last = rb_last;
      if (drain_end > kill_cycle && drain_end - kill_cycle > finish_last)
        finish_last = drain_end - kill_cycle;
      ready_last = now - kill_cycle;
      limit_last = real'(kill_live) / cfg_banks + 6.0;
      margin = limit_last - finish_last;
      if (finish_last > finish_max) finish_max = finish_last;
      if (worst_done < 0 || margin < worst_limit - worst_finish) begin
        worst_done   = rb_last;
        worst_finish = finish_last;
        worst_ready  = ready_last;
        worst_limit  = limit_last;
      end
      $display(
          "CHECK rollback %s %s: %s of tag %0d at cycle %0d, live entries %0d, bound %0.3f, rollback done after %0d cycles, drain %0d cycles, last restore write after %0d cycles, s_kill_ready after %0d cycles",
          cfg_test, cfg_name, kill_word(kill_fault), kill_tag, kill_cycle, kill_live, limit_last,
          rb_last, drain_cur, finish_last, ready_last);
      if (margin < 0.0) begin
        finish_over++;
        $display(
            "PERF rollback_finish %s %s: last restore write %0d cycles after the %s of tag %0d at cycle %0d, past the bound of %0.3f (%0d live entries / %0d banks + 6)",
            cfg_test, cfg_name, finish_last, kill_word(kill_fault), kill_tag, kill_cycle,
            limit_last, kill_live, cfg_banks);
      end
    endfunction

    // One line per run for collection. Done and bound are the longest and
    // the tightest of the run, and the figures from finish on belong to the
    // rollback with the least margin.
    function void rollback_summary();
      if (rb_count == 0) return;
      $display(
          "PERF rollback %s %s done %0d drain %0d bound %0d finish %0d kill_ready %0d limit %0.3f margin %0.3f beyond %0d",
          cfg_test, cfg_name, rb_max, drain_max, bound_min, worst_finish, worst_ready, worst_limit,
          worst_limit - worst_finish, finish_over);
    endfunction

    // s_kill_ready may stay low only while a rollback or a drain runs. One
    // cycle of slack covers the end of the drain.
    function void kill_ready_check(bit ready, bit rollback, bit drain);
      if (!d_kill_valid || ready) begin
        kill_idle_refused = 0;
        return;
      end
      if (rollback || drain || kill_wait_rb) kill_idle_refused = 0;
      else kill_idle_refused++;
      if (kill_idle_refused == 2)
        fail($sformatf(
             "%s of tag %0d not taken with no rollback or drain running",
             kill_word(
                 d_kill_fault
             ),
             d_kill_tag
             ));
    endfunction

    function void kill_handshake(bit ready);
      int err;
      int tag;
      int live;
      instr_c target;
      if (!d_kill_valid || !ready) return;
      tag  = d_kill_tag;
      live = live_entries();
      err  = dvr_model_kill(tag, kill_fault, kill_index);
      ec.expect_err(SRC_KILL, err, tag);
      target = kill_cur;
      if (kill_raw) begin
        if (kill_intent >= 0 && err != kill_intent)
          fail($sformatf(
               "model gives code %0d where the test expects %0d for a %s of tag %0d",
               err,
               kill_intent,
               kill_word(
                   kill_fault
               ),
               tag
               ));
        if (err != 0 && kill_offered != 1)
          fail($sformatf(
               "refused %s of tag %0d (code %0d) taken after %0d cycles, not at once",
               kill_word(
                   kill_fault
               ),
               tag,
               err,
               kill_offered
               ));
        kill_raw = 0;
        kill_offered = 0;
        if (err != 0) begin
          refused_kills++;
          return;
        end
        foreach (inflight[i]) if (inflight[i].tag == tag) target = inflight[i];
        if (target == null) begin
          fail($sformatf("model takes a kill of tag %0d that the core does not hold", tag));
          return;
        end
      end else if (err != 0) begin
        fail($sformatf(
             "model refuses the %s of tag %0d with code %0d", kill_word(kill_fault), tag, err));
        kill_cur = null;
        kill_offered = 0;
        return;
      end

      kill_tag   = tag;
      kill_cycle = now;
      kill_live  = live;
      kill_bound = kill_live / cfg_banks + 6;
      if (kill_live > live_max) live_max = kill_live;
      rb_open   = 1;
      drain_cur = 0;
      drain_end = -1;
      kill_mask = '0;
      for (int i = inflight.size() - 1; i >= 0; i--)
      if (inflight[i].seq >= target.seq) begin
        kill_mask[inflight[i].tag] = 1;
        inflight[i].killed = 1;
        inflight.delete(i);
      end
      if (kill_fault) begin
        faulted.push_back(target);
        fault_count++;
        note_retired(target, 1);
        if (target.kind == K_LOAD) buffered.push_back(target);
        if (restart_faults && !target.manual) prog.push_front(restart(target, kill_index));
      end else begin
        kill_count++;
      end
      if (target == undo_refused) begin
        instr_c again;
        again = target.copy();
        again.spec = 0;
        prog.push_front(again);
        undo_refused = null;
        resend_count++;
      end
      kill_cur = null;
      kill_offered = 0;
      kill_wait_rb = 1;
      last_progress = now;
    endfunction

    function instr_c restart(instr_c ins, int vstart);
      instr_c again;
      again = ins.copy();
      again.vstart = vstart;
      return again;
    endfunction

    function void rollback_seen(bit valid, int tag, bit fault, int vstart);
      int latency;
      instr_c probe;
      if (!valid) return;
      if (!kill_wait_rb) begin
        fail("rollback done without a kill");
        return;
      end
      if (tag != kill_tag || fault != kill_fault || vstart != kill_index)
        fail($sformatf(
             "rollback done: expected tag %0d fault %0d vstart %0d, seen tag %0d fault %0d vstart %0d",
             kill_tag,
             kill_fault,
             kill_index,
             tag,
             fault,
             vstart
             ));
      latency  = now - kill_cycle;
      rb_last  = latency;
      rb_cycle = now;
      rb_count++;
      rb_sum += latency;
      if (latency > rb_max) rb_max = latency;
      if (latency > kill_bound) begin
        rb_over++;
        fail($sformatf(
             "rollback done %0d cycles after the %s of tag %0d, beyond %0d live entries / %0d banks + 6 = %0d",
             latency,
             kill_word(
                 kill_fault
             ),
             kill_tag,
             kill_live,
             cfg_banks,
             kill_bound
             ));
      end
      kill_wait_rb  = 0;
      last_progress = now;

      // every register read back behind the rollback
      if (probe_after_rb)
        for (int r = 24; r >= 0; r -= 8) begin
          probe = new_instr(K_READ, 0, 3, vlmax_of(0, 3));
          probe.src_en[1] = 1;
          probe.src_reg[1] = r;
          probe.src_eew[1] = 0;
          probe.probe = 1;
          prog.push_front(probe);
        end
    endfunction

    // A load faults at the first element of its lowest open group, in any
    // field, so every group below the element is closed in every field. Its
    // returns stop from here on.
    function void pick_fault();
      instr_c x;
      int g;
      int j;
      int element;
      x = oldest_uncommitted();
      if (x == null || x.kind != K_LOAD || x.exp_err != 0 || x.manual || x.spec_eff == 0) return;
      g = -1;
      for (int k = 0; k < x.seq_len(4); k++) begin
        j = x.seq_group(4, k);
        if (!x.closed.exists(j) && (g < 0 || j % x.field_step[4] < g)) g = j % x.field_step[4];
      end
      if (g < 0) return;
      element = g * cfg_dlen / eew_bits(x.vd_eew);
      request_kill(x, 1, (element < x.vstart) ? x.vstart : element);
    endfunction

    function void pick_kill();
      instr_c cands[$];
      foreach (inflight[i])
      if (!inflight[i].committed && inflight[i].spec_eff != 0 && !inflight[i].manual &&
          !inflight[i].probe)
        cands.push_back(inflight[i]);
      if (cands.size() != 0) request_kill(cands[rnd_range(0, cands.size()-1)], 0, 0);
    endfunction

    // A random kill or fault is not picked while an issue is held, because
    // it would wait for that issue, which may wait for the commits that a
    // pending kill holds back through trap_check.
    function void drive_kill();
      bit held;
      d_kill_valid = 0;
      if (kill_wait_rb) return;
      held = d_iss_valid && cur != null;
      if (!kill_pending() && kill_en && chance(kill_pct) && !held) pick_kill();
      if (!kill_pending() && fault_en && chance(fault_pct) && !held) pick_fault();
      if (!kill_pending()) return;
      if (kill_cur != null && kill_cur.committed) begin
        kill_cur.faulting = 0;
        kill_cur = null;
        kill_withdrawn++;
        return;
      end
      if (d_iss_valid && cur != null) return;
      d_kill_valid = 1;
      d_kill_tag   = kill_raw ? kill_tag : kill_cur.tag;
      d_kill_fault = kill_fault;
      d_kill_index = kill_index;
      kill_offered++;
    endfunction

    // A load sent without the flag that traps at element i has written
    // only below i. Every younger instruction is killed and the load
    // restarts from vstart = i.
    function void trap_check();
      instr_c younger;
      if (trap_ins == null || !trap_ins.finished || kill_pending() || kill_wait_rb) return;
      if (trap_ins.trap_at >= 0) begin
        foreach (inflight[i])
        if (inflight[i].seq > trap_ins.seq && younger == null) younger = inflight[i];
        if (younger != null) request_kill(younger, 0, 0);
        prog.push_front(restart(trap_ins, trap_ins.trap_at));
        prog[0].no_fault = 1;
        trap_count++;
      end
      trap_ins = null;
    endfunction

    function void flush();
      if (cur != null) prog.push_front(cur);
      cur = null;
      inflight.delete();
      issued.delete();
      buffered.delete();
      faulted.delete();
      raw_cmt.delete();
      kill_cur = null;
      kill_raw = 0;
      kill_wait_rb = 0;
      rb_open = 0;
      kill_offered = 0;
      kill_idle_refused = 0;
      foreach (tag_load[t]) begin
        tag_retired_at[t] = -1000;
        tag_load[t] = 0;
      end
      cmt_force = null;
      undo_refused = null;
      trap_ins = null;
      d_iss_valid = 0;
      d_cmt_valid = 0;
      d_kill_valid = 0;
    endfunction

    function bit idle();
      return prog.size() == 0 && cur == null && inflight.size() == 0 && raw_cmt.size() == 0 &&
          !kill_pending() && !kill_wait_rb && trap_ins == null;
    endfunction
  endclass

  // TESTBENCH ENVIRONMENT
  class env_c;
    core_c core;
    err_chk_c ec;
    rd_port_c rp[$];
    port_c wp[$];
    port_c ld;
    seq_c sq_fma;
    seq_c sq_alu;
    seq_c sq_misc;
    seq_c sq_store;
    int rst_pending;
    int rst_cycles;
    bit first_after_reset;
    int wd_limit = 5000;
    bit wd_fired;
    bit check_perf_sum = 1;
    int inject_pct;
    int injected;
    longint cycles;

    // sampled inputs and outputs
    bit in_rst_low;
    bit in_iss_valid;
    bit in_iss_spec;
    bit in_iss_vd_en;
    bit in_iss_ready;
    bit [7:0] in_rd_req;
    bit [7:0] in_rd_ready;
    bit [7:0] in_rd_valid;
    bit [7:0] in_rd_err;
    data_t in_rd_data[8];
    int in_rd_code[8];
    bit [7:0] in_wr_ready;
    bit in_ld_ready;
    bit [7:0] in_ld_tag_ready;
    bit [7:0] in_err_valid;
    int in_err_code[8];
    int in_err_tag[8];
    bit [7:0] in_perf_grant;
    bit [7:0] in_perf_conf;
    bit [7:0] in_perf_haz;
    bit in_kill_ready;
    bit in_rb_valid;
    int in_rb_tag;
    bit in_rb_fault;
    int in_rb_vstart;
    bit in_xl_ready;
    bit in_xl_valid;
    bit in_undo_stall;
    bit in_perf_rollback;
    bit in_perf_drain;
    bit [7:0] in_wr_accept;
    int in_wr_accept_tag[8];
    int in_wr_accept_group[8];
    bit in_ld_accept;
    bit in_oldest_valid;
    int in_oldest_tag;
    int oldest_changed = -1000;  // last cycle m_wr_oldest_valid or m_wr_oldest_tag changed
    int reset_at = -1000;  // last reset cycle
    longint st_oldest_checked;
    longint st_ld_accepts;
    int kill_limit = 500;
    longint st_undo;
    longint st_iss_held;
    longint st_iss_held_undo;
    longint st_undo_free;  // stall pulses while no issue is held
    longint st_ld_reserve;
    int room_streak;
    int room_release = -1000;  // last cycle of a rollback or drain
    int room_lag = 3;  // cycles from a commit to its release in the block's room
    instr_c room_ins;
    instr_c room_held;
    instr_c room_stalled;
    longint room_checked;  // cycles the ready was held to the undo bound
    int killed_read_end[8] = '{default: -1000};  // last response of a killed tag's read

    // event history
    bit [7:0] rd_taken;  // read handshakes of the last cycle
    bit [7:0] rd_held;  // read requests of the last cycle not granted
    bit last_perf_rollback;
    bit last_rb_valid;
    bit undo_used;  // a speculative destination was issued since reset
    longint event_cycles;

    // drive
    bit d_rst_n;

    function new();
      int f;
      int r;
      int a;
      int m;
      void'($value$plusargs("test=%s", cfg_test));
      void'($value$plusargs("room_lag=%d", room_lag));
      ec = new;
      ec.nsrc = 4 + cfg_nw;
      core = new;
      core.ec = ec;
      for (int p = 0; p < cfg_nr; p++) begin
        rd_port_c x;
        x = new;
        x.id = p;
        x.core = core;
        rp.push_back(x);
      end
      for (int p = 0; p < cfg_nw; p++) begin
        port_c w;
        w = new;
        w.id = p;
        w.ec = ec;
        w.core = core;
        wp.push_back(w);
      end
      ld = new;
      ld.id = -1;
      ld.is_load = 1;
      ld.ec = ec;
      ld.core = core;
      ld.idle_pct = 5;
      sq_fma = new;
      sq_fma.name = "fma";
      sq_alu = new;
      sq_alu.name = "alu";
      sq_store = new;
      sq_store.name = "store";

      // read ports: the FMA takes up to three, the store one, the rest
      // goes to the ALU and the other units
      f = (cfg_nr >= 5) ? 3 : cfg_nr - 2;
      r = cfg_nr - 1 - f;
      a = (r >= 2) ? (r + 1) / 2 : r;
      m = r - a;
      for (int p = 0; p < f; p++) sq_fma.rp.push_back(rp[p]);
      for (int p = f; p < f + a; p++) sq_alu.rp.push_back(rp[p]);
      if (m > 0) begin
        sq_misc = new;
        sq_misc.name = "misc";
        for (int p = f + a; p < f + a + m; p++) sq_misc.rp.push_back(rp[p]);
      end else begin
        sq_misc = sq_alu;
      end
      sq_store.rp.push_back(rp[cfg_nr-1]);

      // write ports
      if (cfg_nw >= 4) begin
        sq_fma.wp.push_back(wp[0]);
        sq_alu.wp.push_back(wp[1]);
        sq_alu.wp.push_back(wp[3]);
        if (sq_misc != sq_alu) sq_misc.wp.push_back(wp[2]);
        else sq_alu.wp.push_back(wp[2]);
      end else if (cfg_nw >= 2) begin
        sq_fma.wp.push_back(wp[0]);
        sq_alu.wp.push_back(wp[1]);
        if (sq_misc != sq_alu) begin
          sq_misc.wp.push_back(wp[0]);
          sq_misc.wp.push_back(wp[1]);
        end else begin
          sq_alu.wp.push_back(wp[0]);
        end
        if (cfg_nw == 3) sq_alu.wp.push_back(wp[2]);
      end else begin
        sq_fma.wp.push_back(wp[0]);
        sq_alu.wp.push_back(wp[0]);
        if (sq_misc != sq_alu) sq_misc.wp.push_back(wp[0]);
      end
      sq_fma.lat_min = 4;
      sq_fma.lat_max = 4;
      sq_alu.lat_min = 1;
      sq_alu.lat_max = 3;
      if (sq_misc != sq_alu) begin
        sq_misc.lat_min = 2;
        sq_misc.lat_max = 6;
      end
      d_rst_n = 0;
    endfunction

    function void set_idle(int rd_pct, int wr_pct, int iss_pct);
      foreach (rp[p]) rp[p].idle_pct = rd_pct;
      foreach (wp[p]) wp[p].idle_pct = wr_pct;
      ld.idle_pct = wr_pct;
      core.iss_idle_pct = iss_pct;
    endfunction

    function void dispatch(instr_c ins);
      case (ins.kind)
        K_FMA: begin
          ins.lat_min = 4;
          ins.lat_max = 4;
          sq_fma.dispatch(ins);
        end
        K_ALU: sq_alu.dispatch(ins);
        K_MASK, K_WIDEN, K_NARROW, K_RED, K_MVXS, K_MVSX: sq_misc.dispatch(ins);
        K_LOAD: load_dispatch(ins, ld);
        default: sq_store.dispatch(ins);
      endcase
    endfunction

    function void flush_all();
      core.flush();
      foreach (rp[p]) rp[p].flush();
      foreach (wp[p]) wp[p].flush();
      ld.flush();
      ec.q.delete();
    endfunction

    function void reset(int n);
      rst_pending = n;
    endfunction

    function bit idle();
      if (!core.idle()) return 0;
      foreach (rp[p]) if (!rp[p].idle()) return 0;
      foreach (wp[p]) if (!wp[p].idle()) return 0;
      return ld.idle();
    endfunction

    // Called at every rising clock edge with the outputs of the cycle that
    // ends there. Requests for the next cycle are left in the d_ fields.
    function void step();
      bit cmt_first;
      now++;
      if (in_rst_low) begin
        dvr_model_reset();
        rst_cycles++;
        check_reset();
        first_after_reset = 1;
        reset_at = now;
        rd_taken = '0;
        rd_held = '0;
        undo_used = 0;
      end else begin
        cycles++;
        rst_cycles = 0;
        ec.check(in_err_valid, in_err_code, in_err_tag);
        event_check();
        if (first_after_reset && core.d_iss_valid && !in_iss_ready)
          fail("the issue presented in the first cycle after reset was not taken");
        first_after_reset = 0;
        undo_ready_check();
        core.kill_ready_check(in_kill_ready, in_perf_rollback, in_perf_drain);
        core.rollback_seen(in_rb_valid, in_rb_tag, in_rb_fault, in_rb_vstart);
        core.rollback_track(in_kill_ready, in_perf_drain, in_iss_ready);
        if (in_oldest_valid != core.oldest_valid || in_oldest_tag != core.oldest_tag)
          oldest_changed = now;
        core.oldest_valid = in_oldest_valid;
        core.oldest_tag = in_oldest_tag;
        oldest_check();
        stage_events();

        // A fault counts a commit of the next older tag in its cycle. Any
        // other commit goes after the reads and writes of its cycle.
        cmt_first = core.d_cmt_valid && core.d_kill_valid && core.d_kill_fault &&
            core.d_kill_tag != core.d_cmt_tag;
        if (cmt_first) core.commit_handshake();
        core.kill_handshake(in_kill_ready);
        foreach (wp[p]) wp[p].stage_drop_killed();
        core.draining = in_perf_drain;
        core.quiet_tick(core.kill_wait_rb || core.rb_open || in_perf_drain || in_perf_rollback);
        st_undo += in_undo_stall;
        count_load_reserve();
        foreach (rp[p]) begin
          if (rp[p].d_valid) begin
            rp[p].cur.hazard_pulses += in_perf_haz[p];
            rp[p].cur.conflict_pulses += in_perf_conf[p];
          end
          rp[p].st_pgrant += in_perf_grant[p];
          rp[p].st_conf += in_perf_conf[p];
          rp[p].st_haz += in_perf_haz[p];
        end
        note_killed_reads();
        foreach (rp[p]) rp[p].respond(in_rd_valid[p], in_rd_data[p], in_rd_err[p], in_rd_code[p]);
        foreach (rp[p]) rp[p].grant(in_rd_ready[p]);
        foreach (wp[p]) wp[p].accept(in_wr_ready[p], in_ld_tag_ready);
        ld.accept(in_ld_ready, in_ld_tag_ready);
        if (core.d_iss_valid && !in_iss_ready) begin
          st_iss_held++;
          st_iss_held_undo += in_undo_stall;
        end else begin
          st_undo_free += in_undo_stall;
        end
        if (!cmt_first) core.commit_handshake();
        event_history();
        core.issue_handshake(in_iss_ready);
        while (core.issued.size() != 0) dispatch(core.issued.pop_front());
        core.retire();
        core.trap_check();
        foreach (wp[p])
        wp[p].stage_tick(core.kill_wait_rb || in_perf_rollback || in_perf_drain || in_rb_valid);
        dvr_model_cycle(in_kill_ready);
        if (!core.idle() && now - core.last_progress > wd_limit && !wd_fired) begin
          wd_fired = 1;
          fail($sformatf(
               "watchdog: nothing issued or retired for %0d cycles, %0d in flight, oldest %s",
               wd_limit,
               core.inflight.size(),
               (core.inflight.size() != 0) ? core.inflight[0].text() : "none"
               ));
        end
        if (core.kill_offered > kill_limit && !wd_fired) begin
          wd_fired = 1;
          fail($sformatf(
               "watchdog: %s of tag %0d offered for %0d cycles and not taken",
               kill_word(
                   core.d_kill_fault
               ),
               core.d_kill_tag,
               core.kill_offered
               ));
        end
        if (core.kill_wait_rb && now - core.kill_cycle > kill_limit && !wd_fired) begin
          wd_fired = 1;
          fail($sformatf(
               "watchdog: no rollback done %0d cycles after the %s of tag %0d",
               now - core.kill_cycle,
               kill_word(
                   core.kill_fault
               ),
               core.kill_tag
               ));
        end
      end

      // next cycle
      if (rst_pending > 0) begin
        rst_pending--;
        d_rst_n = 0;
        flush_all();
        drive_reset_probe();
        return;
      end
      d_rst_n = 1;
      if (core.kill_wait_rb || core.d_kill_valid) drop_killed();
      if (inject_pct > 0 && chance(inject_pct)) inject();
      core.raw_write_tags = '0;
      foreach (wp[p]) begin
        foreach (wp[p].pool[i]) if (wp[p].pool[i].raw) core.raw_write_tags[wp[p].pool[i].tag] = 1;
        foreach (wp[p].stage[i]) if (wp[p].stage[i].raw) core.raw_write_tags[wp[p].stage[i].tag] = 1;
      end
      core.drive_kill();
      core.drive_commit();
      core.drive_issue();
      foreach (rp[p]) rp[p].drive();
      foreach (wp[p]) wp[p].drive(in_ld_tag_ready);
      ld.drive(in_ld_tag_ready);
    endfunction

    // PERFORMANCE EVENTS
    // The read events of a cycle show in the next, so they are held against
    // the read requests of the cycle before, and a grant event waits in its
    // read's expected response until the answer shows whether the read was
    // refused. The other events show in the cycle they count.
    function void event_check();
      rd_exp_c e;
      event_cycles++;
      for (int p = 0; p < cfg_nr; p++) begin
        if (first_after_reset) begin
          if (in_perf_grant[p] || in_perf_conf[p] || in_perf_haz[p])
            fail($sformatf(
                 "read port %0d: events grant %0d conflict %0d hazard %0d in the first cycle after reset",
                 p,
                 in_perf_grant[p],
                 in_perf_conf[p],
                 in_perf_haz[p]
                 ));
        end else begin
          if (in_perf_grant[p] && !rd_taken[p])
            fail($sformatf("m_perf_rd_grant[%0d] high with no read granted in the cycle before", p));
          if ((in_perf_conf[p] || in_perf_haz[p]) && !rd_held[p])
            fail($sformatf(
                 "read port %0d: conflict %0d hazard %0d with no read held in the cycle before",
                 p,
                 in_perf_conf[p],
                 in_perf_haz[p]
                 ));
          if (in_perf_conf[p] && in_perf_haz[p])
            fail($sformatf("m_perf_rd_conflict[%0d] and m_perf_rd_hazard[%0d] both high", p, p));
        end

        // grant event and its read
        if (!rd_taken[p]) continue;
        e = (rp[p].pend.size() != 0) ? rp[p].pend[$] : null;
        if (e == null || e.due != now + 2)
          fail($sformatf("read port %0d: no response awaited for the grant of cycle %0d", p, now - 1));
        else e.event_seen = in_perf_grant[p];
      end

      // rollback
      if (first_after_reset && in_perf_rollback)
        fail("m_perf_rollback high in the first cycle after reset");
      if (reset_at != now - 1 && last_perf_rollback != (last_rb_valid || in_rb_valid))
        fail($sformatf(
             "m_perf_rollback %0d in cycle %0d, with m_rb_valid %0d there and %0d in the next cycle",
             last_perf_rollback,
             now - 1,
             last_rb_valid,
             in_rb_valid
             ));

      // drain
      // Restores are written from the fourth cycle after the kill handshake,
      // and s_kill_ready rises in the cycle after the last one.
      if (in_perf_drain) begin
        if (first_after_reset) fail("m_perf_drain high in the first cycle after reset");
        else if (!core.rb_open) fail("m_perf_drain high with no rollback open");
        else if (now - core.kill_cycle < 4)
          fail($sformatf(
               "m_perf_drain high %0d cycles after the %s handshake of tag %0d",
               now - core.kill_cycle,
               kill_word(
                   core.kill_fault
               ),
               core.kill_tag
               ));
        else if (in_kill_ready) fail("m_perf_drain high with s_kill_ready high");
      end

      // undo stall
      // An empty undo log has room for any destination, so nothing can be
      // held for want of room before a speculative destination is issued.
      if (in_undo_stall) begin
        if (first_after_reset) fail("m_perf_iss_undo_stall high in the first cycle after reset");
        else if (!undo_used)
          fail("m_perf_iss_undo_stall high with no speculative destination issued since reset");
        else if (!in_iss_valid || in_iss_ready || !in_iss_spec || !in_iss_vd_en)
          fail($sformatf(
               "m_perf_iss_undo_stall high with issue valid %0d ready %0d speculative %0d destination %0d",
               in_iss_valid,
               in_iss_ready,
               in_iss_spec,
               in_iss_vd_en
               ));
      end
    endfunction

    function void event_history();
      for (int p = 0; p < cfg_nr; p++) begin
        rd_taken[p] = in_rd_req[p] && in_rd_ready[p];
        rd_held[p]  = in_rd_req[p] && !in_rd_ready[p];
      end
      last_perf_rollback = in_perf_rollback;
      last_rb_valid = in_rb_valid;
      if (in_iss_valid && in_iss_ready && in_iss_spec && in_iss_vd_en) undo_used = 1;
    endfunction

    // WRITE PORT STAGES
    // An acceptance pulse names a write that entered its bank queue in the
    // cycle before. It is taken in the middle of the pulse cycle, before
    // that cycle's end, where now still counts the cycle before, so the
    // model has the write ahead of every read, cross-lane request, kill and
    // commit of the pulse cycle. Every pulse is checked against WAW and WAR
    // before any of them closes a group.
    function void take_accepts();
      wr_item_c taken[8];
      if (in_wr_accept == 0) return;
      for (int p = 0; p < cfg_nw; p++) begin
        taken[p] = null;
        if (in_wr_accept[p]) taken[p] = wp[p].take_accepted(in_wr_accept_tag[p], in_wr_accept_group[p]);
      end
      for (int p = 0; p < cfg_nw; p++)
      if (taken[p] != null && !taken[p].raw && taken[p].ins != null && !taken[p].ins.killed)
        waw_war_check(core, taken[p].ins, taken[p].group);
      for (int p = 0; p < cfg_nw; p++) if (taken[p] != null) wp[p].commit_accepted(taken[p]);
    endfunction

    // Error reports name writes the stage checked in the cycle before.
    function void stage_events();
      int held[8];
      int refused[8];
      for (int p = 0; p < cfg_nw; p++) begin
        held[p] = wp[p].stage.size();
        refused[p] = in_err_valid[SRC_WRITE+p];
        if (in_err_valid[SRC_WRITE+p])
          wp[p].error_report(in_err_code[SRC_WRITE+p], in_err_tag[SRC_WRITE+p]);
      end
      for (int p = 0; p < cfg_nw; p++)
      wp[p].ready_check(in_wr_ready[p], held[p] - refused[p], held[p], in_oldest_valid,
                        in_oldest_tag, now - oldest_changed > 2);
      if (in_ld_accept) begin
        st_ld_accepts++;
        if (core.in_rollback(now - 1))
          fail($sformatf(
               "m_ld_accept: a load return left the transfer buffer in cycle %0d, after the kill at cycle %0d and before rollback done",
               now - 1,
               core.kill_cycle
               ));
      end
    endfunction

    // m_wr_oldest_tag against the testbench's view of open instructions.
    // The outputs come from flops, so an instruction counts as surely open
    // only once it has been open for the last four cycles, and one closed
    // within the last five may still be shown. A load group may wait in the
    // transfer buffer after its closing return, so an issued load is always
    // possibly open. Kills and resets pause the check.
    function bit surely_open(instr_c x);
      if (x.exp_err != 0 || x.vd_en == 0 || x.dhi < x.dlo || x.issue_cycle > now - 4) return 0;
      for (int g = x.dlo; g <= x.dhi; g++)
      if (!x.closed.exists(g) || x.closed[g] >= now - 1) return 1;
      return 0;
    endfunction

    function bit possibly_open(instr_c x);
      if (x.exp_err != 0 || x.vd_en == 0 || x.dhi < x.dlo || x.issue_cycle > now - 1) return 0;
      if (x.kind == K_LOAD) return 1;
      for (int g = x.dlo; g <= x.dhi; g++)
      if (!x.closed.exists(g) || x.closed[g] >= now - 5) return 1;
      return 0;
    endfunction

    // The instance of the tag that may be open, or else any instance.
    function instr_c named_by_oldest(int tag);
      instr_c found[$];
      for (int i = core.inflight.size() - 1; i >= 0; i--)
      if (core.inflight[i].tag == tag) found.push_back(core.inflight[i]);
      foreach (core.buffered[i]) if (core.buffered[i].tag == tag) found.push_back(core.buffered[i]);
      foreach (core.faulted[i]) if (core.faulted[i].tag == tag) found.push_back(core.faulted[i]);
      if (now - core.tag_retired_at[tag] <= 5 && core.retired_ins[tag] != null)
        found.push_back(core.retired_ins[tag]);
      foreach (found[i]) if (possibly_open(found[i])) return found[i];
      return (found.size() != 0) ? found[0] : null;
    endfunction

    function void oldest_check();
      instr_c first;
      instr_c named;
      bit faulted;
      if (core.kill_wait_rb || core.rb_open || now - core.kill_cycle < 6 || now - reset_at < 6)
        return;
      first = null;
      foreach (core.inflight[i])
      if (first == null && surely_open(core.inflight[i])) first = core.inflight[i];
      named = in_oldest_valid ? named_by_oldest(in_oldest_tag) : null;
      faulted = 0;
      foreach (core.faulted[i]) if (core.faulted[i] == named) faulted = 1;
      st_oldest_checked++;
      if (first != null && !in_oldest_valid)
        fail($sformatf(
             "m_wr_oldest_valid low while tag %0d, issued at cycle %0d, has an open destination group",
             first.tag,
             first.issue_cycle
             ));
      if (!in_oldest_valid || faulted) return;
      if (named == null || !possibly_open(named))
        fail($sformatf(
             "m_wr_oldest_tag %0d names no instruction with an open destination group%s%s",
             in_oldest_tag,
             (first != null) ? $sformatf(", the oldest is tag %0d", first.tag) : "",
             (named != null) ? $sformatf(
                 ", it names %s issued at %0d, destination groups %0d..%0d closed at %p",
                 named.text(),
                 named.issue_cycle,
                 named.dlo,
                 named.dhi,
                 named.closed
             ) : ""
             ));
      else if (first != null && named.seq > first.seq)
        fail($sformatf(
             "m_wr_oldest_tag %0d, while the older tag %0d has an open destination group",
             in_oldest_tag,
             first.tag
             ));
    endfunction

    // A speculative issue with a destination, offered while every sub-log
    // holds RES_BOUND(EMUL) free entries, may be held only while its slot is
    // busy or a rollback or drain runs. The block's count is registered and
    // may show a commit's release up to room_lag cycles after the commit
    // handshake, so releases of later commits are not counted. A rollback
    // frees entries with no stated latency, so the check also waits
    // room_lag cycles after one ends. A read granted before a kill still
    // returns its data, so the slot of a killed tag counts as busy until the
    // cycle after the last such response.
    function void undo_ready_check();
      instr_c ins;
      bit fits;
      int bound;
      ins = core.cur;
      if (core.kill_wait_rb || core.rb_open || in_perf_drain || in_perf_rollback || in_rb_valid)
        room_release = now;
      if (ins != room_ins) begin
        room_ins = ins;
        room_streak = 0;
      end
      fits  = 0;
      bound = -1;
      if (core.d_iss_valid && ins != null && ins.spec_eff != 0 && ins.vd_en != 0 &&
          now - room_release >= room_lag && core.d_iss_tag == dvr_model_expected_tag() &&
          core.slot_known_free(
              core.d_iss_tag
          ) && !killed_read_busy(
              core.d_iss_tag
          )) begin
        bound = ins.dest_bound();
        if (bound >= 0) fits = room_shown(bound);
      end
      // room shown two cycles in a row
      room_streak = fits ? room_streak + 1 : 0;
      if (!core.room_check || room_streak < 2) return;
      room_checked++;
      if (!in_iss_ready && ins != room_held)
        fail($sformatf(
             "s_iss_ready low for a speculative issue of tag %0d while every undo sub-log has shown at least its RES_BOUND of %0d free entries for %0d cycles: %s",
             core.d_iss_tag,
             bound,
             room_streak,
             ins.text()
             ));
      if (in_undo_stall && ins != room_stalled)
        fail($sformatf(
             "m_perf_iss_undo_stall high for tag %0d while every undo sub-log has shown at least its RES_BOUND of %0d free entries for %0d cycles",
             core.d_iss_tag,
             bound,
             room_streak
             ));
      if (!in_iss_ready) room_held = ins;
      if (in_undo_stall) room_stalled = ins;
    endfunction

    // every sub-log has the bound's free entries without the releases of
    // commits the block may not show yet
    function bit room_shown(int bound);
      int room;
      for (int sub = 0; sub < undo_subs(); sub++) begin
        room = dvr_model_undo_free(sub);
        for (int k = 0; k < 4; k++)
        if (core.cmt_freed_cycle[k] > now - room_lag) room -= core.cmt_freed[k][sub];
        if (room < bound) return 0;
      end
      return 1;
    endfunction

    // reads of a killed instance of the tag still to respond
    function bit killed_read_busy(int tag);
      foreach (rp[p])
      foreach (rp[p].pend[i])
      if (rp[p].pend[i].req.tag == tag &&
          (rp[p].pend[i].req.ins == null || rp[p].pend[i].req.ins.killed))
        return 1;
      return now - killed_read_end[tag] < 2;
    endfunction

    function void note_killed_reads();
      rd_exp_c e;
      foreach (rp[p])
      if (rp[p].pend.size() != 0 && rp[p].pend[0].due == now) begin
        e = rp[p].pend[0];
        if (e.req.ins == null || e.req.ins.killed) killed_read_end[e.req.tag] = now;
      end
    endfunction

    // Requests that must be refused, mixed into live traffic. Only tags of
    // uncommitted instructions are used, so none can retire and come back
    // as an instruction that would take the request. A refused write waits
    // in its port stage, where the block holds its tag's slot but the model
    // does not, so the commits stop at its tag until it is reported.
    function void inject();
      instr_c cands[$];
      instr_c x;
      instr_c oldest;
      int p;
      oldest = core.oldest_uncommitted();
      foreach (core.inflight[i])
      if (!core.inflight[i].committed && core.inflight[i].exp_err == 0 && !core.inflight[i].manual)
        cands.push_back(core.inflight[i]);
      if (cands.size() == 0) return;
      x = cands[rnd_range(0, cands.size()-1)];
      case (rnd_range(
          0, 3
      ))
        0:
        if (x.vm != 0) begin
          p = rnd_range(0, cfg_nr - 1);
          if (rp[p].cur == null) begin
            rp[p].push_raw(x.tag, 3, 0, 10, 1);
            rp[p].fast = 1;
            injected++;
          end
        end
        1:
        if (x.vd_en == 0) begin
          wp[rnd_range(0, cfg_nw-1)].add(raw_item(x.tag, 0, 1, 10));
          injected++;
        end
        2:
        if (x.vd_en == 0) begin
          ld.add(raw_item(x.tag, 0, 1, 10));
          injected++;
        end
        default:
        if (x != oldest && core.raw_cmt.size() == 0) begin
          core.raw_cmt.push_back(x.tag);
          injected++;
        end
      endcase
    endfunction

    // cycles in which the load port takes one in-flight load and refuses
    // another, which is the last transfer buffer entry kept for the oldest
    function void count_load_reserve();
      bit high;
      bit low;
      high = 0;
      low  = 0;
      foreach (core.inflight[i])
      if (core.inflight[i].kind == K_LOAD && core.inflight[i].exp_err == 0 && !core.inflight[i].finished) begin
        if (in_ld_tag_ready[core.inflight[i].tag]) high = 1;
        else low = 1;
      end
      if (high && low) st_ld_reserve++;
    endfunction

    function void drop_killed();
      foreach (rp[p]) rp[p].drop_killed();
      foreach (wp[p]) wp[p].drop_killed();
      ld.drop_killed();
    endfunction

    // While reset is low every port is offered a request, and none may be
    // taken.
    function void drive_reset_probe();
      core.d_iss_valid = 1;
      core.d_iss_tag = 0;
      core.d_cmt_valid = 0;
      core.d_kill_valid = 0;
      foreach (rp[p]) begin
        rp[p].d_valid = 1;
        rp[p].d_tag   = 0;
        rp[p].d_opnd  = 1;
        rp[p].d_group = 0;
      end
      foreach (wp[p]) begin
        wp[p].d_valid = 1;
        wp[p].d_tag = 0;
        wp[p].d_group = 0;
        wp[p].d_data = '0;
        wp[p].d_en = '0;
        wp[p].d_last = 1;
      end
      ld.d_valid = 1;
      ld.d_tag = 0;
      ld.d_group = 0;
      ld.d_data = '0;
      ld.d_en = '0;
      ld.d_last = 1;
    endfunction

    // Responses granted before reset may still leave their flops in the
    // first reset cycle, so response outputs are checked from the second.
    function void check_reset();
      if (in_iss_ready) fail("s_iss_ready high during reset");
      if (in_rd_ready != 0) fail($sformatf("s_rd_ready %b during reset", in_rd_ready));
      if (in_wr_ready != 0) fail($sformatf("s_wr_ready %b during reset", in_wr_ready));
      if (in_ld_ready) fail("s_ld_ready high during reset");
      if (in_ld_tag_ready != 0) fail($sformatf("m_ld_tag_ready %b during reset", in_ld_tag_ready));
      if (rst_cycles > 1) begin
        if (in_rd_valid != 0) fail($sformatf("m_rd_valid %b in reset", in_rd_valid));
        if (in_err_valid != 0) fail($sformatf("m_err_valid %b in reset", in_err_valid));
        if (in_rb_valid) fail("m_rb_valid in reset");
      end
    endfunction

    function void perf_report(string test);
      longint g;
      longint c;
      longint h;
      longint pg;
      longint kb;
      longint nreads;
      longint gok;
      gok = 0;
      g = 0;
      c = 0;
      h = 0;
      pg = 0;
      kb = 0;
      nreads = 0;
      foreach (rp[p]) begin
        g += rp[p].st_grant;
        gok += rp[p].st_grant_ok;
        pg += rp[p].st_pgrant;
        c += rp[p].st_conf;
        h += rp[p].st_haz;
        kb += rp[p].known_bytes;
        nreads += rp[p].checked_reads;
      end
      $display(
          "PERF %s %s: cycles %0d instructions %0d read grants %0d (perf pulses %0d) conflicts %0d conflict rate %0.4f hazard stalls %0d undo stall cycles %0d, load port one-entry cycles %0d, bytes checked %0d in %0d reads",
          test, cfg_name, cycles, core.iss_count, g, pg, c,
          (pg + c != 0) ? real'(c) / real'(pg + c) : 0.0, h, st_undo, st_ld_reserve, kb, nreads);
      begin
        longint dr;
        longint df;
        longint dd;
        dr = 0;
        df = 0;
        dd = 0;
        foreach (rp[p]) begin
          dr += rp[p].dep_reads;
          df += rp[p].dep_first;
          dd += rp[p].dep_delay;
        end
        $display(
            "PERF %s %s: dependent reads behind a write-port producer %0d, granted in the first eligible cycle %0d (%0.3f), mean delay %0.2f cycles",
            test, cfg_name, dr, df, (dr != 0) ? real'(df) / real'(dr) : 0.0,
            (dr != 0) ? real'(dd) / real'(dr) : 0.0);
      end

      if (core.kill_cycle >= 0) begin
        $display(
            "PERF %s %s: rollbacks %0d of %0d kills and %0d faults, rollback done mean %0.2f max %0d cycles, %0d beyond the bound, drain mean %0.2f max %0d cycles, last restore write max %0d cycles, %0d beyond the bound, live entries at most %0d",
            test, cfg_name, core.rb_count, core.kill_count, core.fault_count,
            (core.rb_count != 0) ? real'(core.rb_sum) / real'(core.rb_count) : 0.0, core.rb_max,
            core.rb_over,
            (core.drain_rollbacks != 0) ? real'(core.drain_sum) / real'(core.drain_rollbacks) : 0.0,
            core.drain_max, core.finish_max, core.finish_over, core.live_max);
      end
      core.rollback_summary();
      begin
        longint accepts;
        longint errors;
        accepts = 0;
        errors = 0;
        foreach (wp[p]) begin
          accepts += wp[p].st_accepts;
          errors += wp[p].st_errors;
        end
        $display(
            "CHECK %s %s: %0d write acceptance pulses, %0d write errors from the port stages, %0d load acceptance pulses, m_wr_oldest_tag checked in %0d cycles",
            test, cfg_name, accepts, errors, st_ld_accepts, st_oldest_checked);
        if (st_oldest_checked == 0) fail("m_wr_oldest_tag was never checked");
      end
      $display(
          "CHECK %s %s: a speculative issue was offered with RES_BOUND free entries in every sub-log for three cycles or more in %0d cycles",
          test, cfg_name, room_checked);

      begin
        longint matched;
        longint unmatched;
        matched = 0;
        unmatched = 0;
        foreach (rp[p]) begin
          matched += rp[p].events_matched;
          unmatched += rp[p].events_open;
        end
        $display(
            "CHECK %s %s: performance events checked in %0d cycles, %0d grant events matched with their reads, %0d reads of killed tags answered without an error left unmatched",
            test, cfg_name, event_cycles, matched, unmatched);
        if (event_cycles == 0) fail("the performance events were never checked");
        if (g != 0 && matched == 0) fail("no grant event was matched with its read");
      end

      // refused reads are granted but raise no grant pulse
      if (check_perf_sum && gok != pg)
        fail($sformatf("m_perf_rd_grant pulses %0d differ from accepted read grants %0d", pg, gok));
    endfunction
  endclass

  // INSTRUCTION BUILDERS
  function automatic instr_c new_instr(int kind, int sew, int lmul_log2, int vl);
    instr_c i;
    i = new;
    i.kind = kind;
    i.vsew = sew;
    i.vlmul = lmul_code(lmul_log2);
    i.vl = vl;
    for (int o = 0; o < 3; o++) begin
      i.src_en[o] = 0;
      i.src_reg[o] = 0;
      i.src_eew[o] = sew;
      i.src_xlane[o] = 0;
      i.src_elem0[o] = 0;
    end
    i.vd_eew = sew;
    return i;
  endfunction

  function automatic instr_c mk_load(int vd, int eew, int sew, int lmul_log2, int vl);
    instr_c i;
    i = new_instr(K_LOAD, sew, lmul_log2, vl);
    i.vd_en = 1;
    i.vd_reg = vd;
    i.vd_eew = eew;
    return i;
  endfunction

  function automatic instr_c mk_read(int vs, int eew, int sew, int lmul_log2, int vl);
    instr_c i;
    i = new_instr(K_READ, sew, lmul_log2, vl);
    i.src_en[1] = 1;
    i.src_reg[1] = vs;
    i.src_eew[1] = eew;
    return i;
  endfunction

  function automatic instr_c mk_store(int vs3, int eew, int sew, int lmul_log2, int vl);
    instr_c i;
    i = new_instr(K_STORE, sew, lmul_log2, vl);
    i.src_en[2] = 1;
    i.src_reg[2] = vs3;
    i.src_eew[2] = eew;
    return i;
  endfunction

  function automatic instr_c mk_op(int kind, int vd, int vs1, int vs2, int sew, int lmul_log2,
                                   int vl);
    instr_c i;
    i = new_instr(kind, sew, lmul_log2, vl);
    i.vd_en = 1;
    i.vd_reg = vd;
    i.src_en[1] = 1;
    i.src_reg[1] = vs2;
    if (vs1 >= 0) begin
      i.src_en[0]  = 1;
      i.src_reg[0] = vs1;
    end
    if (kind == K_FMA) begin
      i.src_en[2]  = 1;
      i.src_reg[2] = vd;
    end
    return i;
  endfunction

  // RANDOM INSTRUCTIONS
  // Share of random loads and stores drawn as segment operands, in percent
  int seg_pct = 10;
  int seg_issued;

  function automatic int emul_regs(int emul_log2);
    return (emul_log2 > 0) ? (1 << emul_log2) : 1;
  endfunction

  function automatic int pick_reg(int emul_log2);
    int n;
    n = emul_regs(emul_log2);
    return rnd_range(0, 32 / n - 1) * n;
  endfunction

  // base of nf fields that ends at v31 or below
  function automatic int seg_reg(int emul_log2, int nf);
    int n;
    n = emul_regs(emul_log2);
    return rnd_range(0, (32 - nf * n) / n) * n;
  endfunction

  function automatic bit overlap(int a, int na, int b, int nb);
    return a < b + nb && b < a + na;
  endfunction

  // Draws a legal instruction of the kind. Registers are drawn until the
  // destination overlaps no source, except the cases where the write of a
  // group always follows the reads of the same bytes (vd = vs3 or vd = vs2
  // at the same EEW, and element-0 destinations).
  function automatic instr_c gen_random(int kind, int max_lmul_log2);
    instr_c i;
    int maxs;
    int sew;
    int l;
    int vlmax;
    int vl;
    int e;
    int emul;
    int sl;
    int dl;
    int ok;
    int tries;
    maxs = (cfg_elen == 64) ? 3 : 2;
    if (kind == K_WIDEN || kind == K_NARROW) maxs = maxs - 1;
    for (tries = 0; tries < 100; tries++) begin
      sew = rnd_range(0, maxs);
      l   = rnd_range(-3, max_lmul_log2);
      if ((kind == K_WIDEN || kind == K_NARROW) && l > 2) l = 2;
      if ((8 << sew) > (cfg_elen >> ((l < 0) ? -l : 0))) continue;
      vlmax = vlmax_of(sew, l);
      if (vlmax < 1) continue;
      break;
    end
    if (tries == 100) begin
      sew = 0;
      l = 0;
      vlmax = vlmax_of(0, 0);
    end
    if (chance(55)) vl = vlmax;
    else if (chance(6)) vl = 0;
    else vl = rnd_range(1, vlmax);
    i = new_instr(kind, sew, l, vl);
    if (chance(10)) i.vstart = rnd_range(0, vl);
    i.vm = (kind == K_LOAD || kind == K_MVXS || kind == K_MVSX) ? 1 : (chance(25) ? 0 : 1);
    for (tries = 0; tries < 200; tries++) begin
      ok = 1;
      case (kind)
        K_ALU, K_FMA, K_MASK: begin
          i.src_en[0] = (kind == K_ALU) ? chance(70) : 1;
          i.src_en[1] = 1;
          i.src_reg[0] = pick_reg(l);
          i.src_reg[1] = pick_reg(l);
          i.vd_en = 1;
          if (kind == K_MASK) begin
            i.vd_eew = 4;
            i.vd_reg = rnd_range(0, 31);
            dl = 0;
          end else begin
            i.vd_reg = pick_reg(l);
            dl = l;
            if (kind == K_ALU && chance(20)) i.vd_reg = i.src_reg[1];
          end
          if (kind == K_FMA) begin
            i.src_en[2]  = 1;
            i.src_reg[2] = i.vd_reg;
          end
          for (int o = 0; o < 2; o++)
          if (i.src_en[o] && overlap(i.vd_reg, emul_regs(dl), i.src_reg[o], emul_regs(l)))
            if (!(kind == K_ALU && o == 1 && i.vd_reg == i.src_reg[1])) ok = 0;
        end
        K_WIDEN: begin
          i.src_en[0] = 1;
          i.src_en[1] = 1;
          i.src_reg[0] = pick_reg(l);
          i.src_reg[1] = pick_reg(l);
          i.vd_en = 1;
          i.vd_eew = sew + 1;
          i.vd_reg = pick_reg(l + 1);
          for (int o = 0; o < 2; o++)
          if (overlap(i.vd_reg, emul_regs(l + 1), i.src_reg[o], emul_regs(l))) ok = 0;
        end
        K_NARROW: begin
          i.src_en[0] = 1;
          i.src_en[1] = 1;
          i.src_reg[0] = pick_reg(l);
          i.src_eew[1] = sew + 1;
          i.src_reg[1] = pick_reg(l + 1);
          i.vd_en = 1;
          i.vd_reg = pick_reg(l);
          if (overlap(i.vd_reg, emul_regs(l), i.src_reg[0], emul_regs(l))) ok = 0;
          if (overlap(i.vd_reg, emul_regs(l), i.src_reg[1], emul_regs(l + 1))) ok = 0;
        end
        K_RED: begin
          i.src_en[0] = 1;
          i.src_elem0[0] = 1;
          i.src_reg[0] = rnd_range(0, 31);
          i.src_en[1] = 1;
          i.src_reg[1] = pick_reg(l);
          i.vd_en = 1;
          i.vd_elem0 = 1;
          i.vd_reg = rnd_range(0, 31);
        end
        K_MVXS: begin
          i.src_en[1] = 1;
          i.src_elem0[1] = 1;
          i.src_reg[1] = rnd_range(0, 31);
        end
        K_MVSX: begin
          i.vd_en = 1;
          i.vd_elem0 = 1;
          i.vd_reg = rnd_range(0, 31);
        end
        K_LOAD, K_STORE: begin
          e = rnd_range(0, maxs);
          emul = l + e - sew;
          i.nf = 1;
          if (emul < -3 || emul > 3) begin
            ok = 0;
          end else begin
            if (seg_pct > 0 && emul_regs(emul) < 8 && chance(seg_pct))
              i.nf = rnd_range(2, 8 / emul_regs(emul));
            if (kind == K_LOAD) begin
              i.vd_en  = 1;
              i.vd_eew = e;
              i.vd_reg = (i.nf > 1) ? seg_reg(emul, i.nf) : pick_reg(emul);
            end else begin
              i.src_en[2]  = 1;
              i.src_eew[2] = e;
              i.src_reg[2] = (i.nf > 1) ? seg_reg(emul, i.nf) : pick_reg(emul);
            end
          end
        end
        default: ;
      endcase
      if (ok && i.vm == 0 && i.vd_en && !i.vd_elem0) begin
        dl = (i.vd_eew == 4) ? 0 : l + i.vd_eew - sew;
        if (overlap(i.vd_reg, emul_regs(dl), 0, 1)) ok = 0;
      end
      if (ok) break;
    end
    if (!ok) begin
      i = mk_read(0, 0, 0, 0, vlmax_of(0, 0));
    end
    return i;
  endfunction

endpackage
