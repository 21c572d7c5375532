  // CROSS-LANE REQUEST
  class xl_req_c;
    instr_c ins;
    int tag;
    int opnd;
    int index;
    bit last;
    int intent = -1;
    bit timed;
    bit gather;
    int allowed;  // bit n set: a ready n cycles into the offer is legal
    bit two_one_bank;  // two groups in one bank
    bit pair;  // a far window of two groups in one bank
    bit pair_unsure;  // the same, unless the window is near
    bit excused;  // a read port or a pair could hold it in a cycle it waited
    bit near;
    string after;  // the previous window, for messages
    int offered_at = -1;
    int ready_at = -1;
    int due;
    int err;
    bit ignore;
    bit dropped;
    bit answered;
    data_t exp_data;
    mask_t exp_known;
    data_t seen_data;

    function string text();
      return $sformatf("tag %0d opnd %0d index %0d last %0d", tag, opnd, index, last);
    endfunction

    function int longest();
      for (int n = 31; n > 0; n--) if (allowed[n]) return n;
      return 1;
    endfunction

    function string choices();
      string s;
      s = "";
      for (int n = 1; n < 32; n++)
      if (allowed[n]) s = (s == "") ? $sformatf("%0d", n) : $sformatf("%s or %0d", s, n);
      return s;
    endfunction
  endclass

  // CROSS-LANE USER
  // One request at a time, held until its ready. The reference model is
  // asked at the ready, and the response must follow exactly six cycles
  // after the handshake (Cross-lane port).
  //
  // A timed window must be taken in its first cycle, or in its second when
  // it follows a far window of two groups in one bank. A read-port request
  // that turns urgent before the window's banks are read can hold the
  // window, so a window offered while a read port has been refused for
  // NR - 2 cycles or more is not timed, and a refused request must be taken
  // at once only while no read port has been refused for NR cycles. Refused
  // is valid without ready, which covers every request the block counts as
  // waiting.
  class xl_agent_c;
    core_c core;
    xl_req_c q[$];
    xl_req_c cur;
    xl_req_c pend[$];
    xl_req_c taken[$];
    int hold_limit = 1000;
    int latency = 6;
    int nr;
    int rd_wait[];  // cycles each read port has been refused, up to the last
    int pair_at = -10;  // cycle of the last take of a same-bank pair
    bit pair_sure;
    bit stop;
    bit d_valid;
    int d_tag;
    int d_opnd;
    int d_index;
    bit d_last;

    // previous window of the stream
    instr_c prev_ins;
    int prev_opnd;
    int prev_group;  // held group of the last window
    bit prev_unsure;

    longint st_windows;
    longint st_refused;
    longint st_timed;
    longint st_near;
    longint st_far;
    longint st_double;
    longint st_bytes;
    longint st_responses;
    longint st_dropped;

    function void push(instr_c ins, int opnd, int index, bit last, bit timed = 0, bit gather = 0);
      xl_req_c r;
      r = new;
      r.ins = ins;
      r.tag = ins.tag;
      r.opnd = opnd;
      r.index = index;
      r.last = last;
      r.intent = 0;
      r.timed = timed;
      r.gather = gather;
      q.push_back(r);
    endfunction

    function void push_raw(int tag, int opnd, int index, bit last, int intent);
      xl_req_c r;
      r = new;
      r.tag = tag;
      r.opnd = opnd;
      r.index = index;
      r.last = last;
      r.intent = intent;
      q.push_back(r);
    endfunction

    // register group bytes of a source, one register for EEW 1
    function int span_bytes(instr_c ins, int opnd);
      int code;
      int lmul_log2;
      int emul_log2;
      if (opnd == 3 || ins.src_eew[opnd] == 4 || ins.src_elem0[opnd] != 0) return cfg_vlen / 8;
      code = ins.src_eew[opnd];
      lmul_log2 = (ins.vlmul < 4) ? ins.vlmul : ins.vlmul - 8;
      emul_log2 = lmul_log2 + code - ins.vsew;
      if (emul_log2 >= 0) return (cfg_vlen / 8) << emul_log2;
      return (cfg_vlen / 8) >> (-emul_log2);
    endfunction

    function int offset_of(instr_c ins, int opnd, int index);
      if (opnd == 3 || ins.src_eew[opnd] == 4) return index / 8;
      return index * eew_bits(ins.src_eew[opnd]) / 8;
    endfunction

    function int group_of(xl_req_c r);
      return offset_of(r.ins, r.opnd, r.index) / cfg_dbytes;
    endfunction

    // The window needs its upper group only when it starts inside a group
    // and that group is not the last of the register group.
    function bit needs_two(xl_req_c r);
      return offset_of(r.ins, r.opnd, r.index) % cfg_dbytes != 0 &&
          (group_of(r) + 1) * cfg_dbytes < span_bytes(r.ins, r.opnd);
    endfunction

    function int reg_of(instr_c ins, int opnd);
      return (opnd == 3) ? 0 : ins.src_reg[opnd];
    endfunction

    function int bank_of_word(int word);
      int shift;
      int value;
      int skew;
      shift = 0;
      while ((cfg_wpr << (shift + 1)) <= cfg_banks) shift++;
      value = (word / cfg_wpr) >> shift;
      skew  = 0;
      while (value > 0) begin
        skew += value % cfg_banks;
        value /= cfg_banks;
      end
      return (word + skew) % cfg_banks;
    endfunction

    // READY TIMING
    function void set_timing(xl_req_c r, int cycle);
      int first;
      int word;
      bit two;
      first = group_of(r);
      two = needs_two(r);
      word = reg_of(r.ins, r.opnd) * cfg_wpr + first;
      r.two_one_bank = two && bank_of_word(word) == bank_of_word(word + 1);
      r.near = prev_ins == r.ins && prev_opnd == r.opnd &&
          (first == prev_group || first == prev_group - 1 || (first == prev_group + 1 && !two));
      r.pair = r.two_one_bank && !r.near;
      r.pair_unsure = r.two_one_bank && prev_unsure;
      if (prev_ins == r.ins && prev_opnd == r.opnd)
        r.after = $sformatf("group %0d with group %0d held", first, prev_group);
      else r.after = $sformatf("group %0d, first of the operand", first);
      r.allowed = 0;
      if (pair_at == cycle) begin
        r.allowed[2] = 1;
        if (!pair_sure) r.allowed[1] = 1;
      end else begin
        r.allowed[1] = 1;
      end
    endfunction

    function int rd_wait_max();
      int longest;
      longest = 0;
      foreach (rd_wait[p]) if (rd_wait[p] > longest) longest = rd_wait[p];
      return longest;
    endfunction

    function void respond(int cycle, bit valid, data_t data, bit err, int code);
      xl_req_c r;
      int bad;
      int first;
      data = data & data_mask();
      if (pend.size() == 0 || pend[0].due != cycle) begin
        if (valid)
          fail($sformatf("cross-lane port: response without a request %0d cycles before", latency));
        return;
      end
      r = pend.pop_front();
      r.answered = 1;
      r.seen_data = data;
      if (r.ignore) return;
      if (!valid) begin
        fail($sformatf(
             "cross-lane port: no response %0d cycles after the handshake of %s at %0d",
             latency,
             r.text(),
             r.ready_at
             ));
        return;
      end
      st_responses++;

      // The requester drops a window whose tag was killed after its ready.
      if (r.dropped) begin
        st_dropped++;
        return;
      end

      if (r.err != 0) begin
        if (!err || code != r.err)
          fail($sformatf(
               "cross-lane port %s: expected error %0d, seen err %0d code %0d",
               r.text(),
               r.err,
               err,
               code
               ));
        else if (data != 0)
          fail($sformatf("cross-lane port %s: refused request returns data", r.text()));
      end else if (err) begin
        fail($sformatf("cross-lane port %s: expected a window, seen error code %0d", r.text(), code
             ));
      end else begin
        bad   = 0;
        first = -1;
        for (int k = 0; k < cfg_dbytes; k++) begin
          if (!r.exp_known[k]) continue;
          st_bytes++;
          if (data[k*8+:8] != r.exp_data[k*8+:8]) begin
            bad++;
            if (first < 0) first = k;
          end
        end
        if (bad != 0)
          fail($sformatf(
               "cross-lane port %s: %0d window bytes differ, first byte %0d expected %02h seen %02h",
               r.text(),
               bad,
               first,
               r.exp_data[first*8+:8],
               data[first*8+:8]
               ));
      end
    endfunction

    function void take(int cycle, bit killed_now);
      int held;
      cur.ready_at = cycle;
      held = cycle - cur.offered_at + 1;
      cur.due = cycle + latency;
      cur.ignore = killed_now;
      pend.push_back(cur);
      taken.push_back(cur);

      // Keep a request of a tag killed in this cycle from the model, because
      // the block drops it and the model would flag RAW on it.
      if (killed_now) begin
        cur = null;
        return;
      end

      cur.err =
          dvr_model_xlane(cur.tag, cur.opnd, cur.index, cur.last, cur.exp_data, cur.exp_known);
      if (cur.intent >= 0 && cur.err != cur.intent)
        fail($sformatf(
             "model gives code %0d where the test expects %0d for the cross-lane request %s",
             cur.err,
             cur.intent,
             cur.text()
             ));
      if (cur.err != 0) begin
        st_refused++;
        prev_unsure = 1;
        if (held != 1 && !cur.excused)
          fail($sformatf(
               "cross-lane port: refused request %s (code %0d) offered from cycle %0d taken at %0d",
               cur.text(),
               cur.err,
               cur.offered_at,
               cycle
               ));
      end else begin
        st_windows++;
        if (cur.timed) begin
          st_timed++;
          if (cur.near) st_near++;
          else st_far++;
          if (cur.pair) st_double++;
          if (held > 31 || !cur.allowed[held])
            fail($sformatf(
                 "cross-lane timing: %s window %s (%s) took %0d cycles from the offer at %0d, expected %s",
                 cur.near ? "near" : "far",
                 cur.text(),
                 cur.after,
                 held,
                 cur.offered_at,
                 cur.choices()
                 ));
        end
        if (cur.ins != null) begin
          if (cur.pair || cur.pair_unsure) begin
            pair_at   = cycle;
            pair_sure = cur.pair && !cur.pair_unsure;
          end
          prev_ins = cur.ins;
          prev_opnd = cur.opnd;
          prev_group = group_of(cur) + needs_two(cur);
          prev_unsure = 0;
        end
      end
      cur = null;
    endfunction

    // Whether a kill offered in this cycle is taken follows the kill port
    // rules, so the requests of the killed tags stop from the next cycle.
    function bit is_killed(instr_c ins, bit kill_now, int kill_tag, bit kill_fault);
      instr_c target;
      if (ins == null) return 0;
      if (ins.killed) return 1;
      if (!kill_now) return 0;
      foreach (core.inflight[i]) if (core.inflight[i].tag == kill_tag) target = core.inflight[i];
      if (target == null || target.committed || target.spec_eff == 0) return 0;
      if (kill_fault && target != core.oldest_uncommitted()) return 0;
      return kill_fault ? ins.seq > target.seq : ins.seq >= target.seq;
    endfunction

    function void sample (int cycle, bit ready, bit rsp_valid, data_t rsp_data, bit rsp_err,
                          int rsp_code, bit kill_now, int kill_tag, bit kill_fault,
                          bit [15:0] rd_valid, bit [15:0] rd_ready);
      int held;
      bit killed;
      bit may_wait;
      respond(cycle, rsp_valid, rsp_data, rsp_err, rsp_code);
      may_wait = rd_wait_max() >= nr || pair_at == cycle - 1;
      if (cur != null && d_valid && rd_wait_max() >= nr - 2) cur.timed = 0;
      foreach (rd_wait[p]) rd_wait[p] = (rd_valid[p] && !rd_ready[p]) ? rd_wait[p] + 1 : 0;
      if (cur != null && d_valid) begin
        killed = is_killed(cur.ins, kill_now, kill_tag, kill_fault);
        if (ready) begin
          take(cycle, killed);
        end else begin
          held = cycle - cur.offered_at + 1;
          if (may_wait) cur.excused = 1;
          if (cur.intent > 0 && held == 1 && !may_wait)
            fail($sformatf(
                 "cross-lane port: request %s, refused by code %0d, not taken at once",
                 cur.text(),
                 cur.intent
                 ));
          if (cur.timed && held == cur.longest() && !killed)
            fail($sformatf(
                 "cross-lane timing: %s window %s (%s) offered at %0d not taken within %0d cycles",
                 cur.near ? "near" : "far",
                 cur.text(),
                 cur.after,
                 cur.offered_at,
                 held
                 ));
          if (held >= hold_limit) begin
            fail($sformatf(
                 "cross-lane port: request %s offered from cycle %0d not taken in %0d cycles",
                 cur.text(),
                 cur.offered_at,
                 held
                 ));
            stop = 1;
          end
        end
      end

      // KILL
      // Surviving requests offered across a kill are not timed, because
      // restores can hold the banks.
      if (kill_now) begin
        if (cur != null && is_killed(cur.ins, kill_now, kill_tag, kill_fault)) cur = null;
        if (cur != null) cur.timed = 0;
        for (int i = q.size() - 1; i >= 0; i--)
        if (is_killed(q[i].ins, kill_now, kill_tag, kill_fault)) q.delete(i);
        foreach (q[i]) q[i].timed = 0;
        foreach (pend[i])
        if (is_killed(pend[i].ins, kill_now, kill_tag, kill_fault)) pend[i].dropped = 1;
        if (is_killed(prev_ins, kill_now, kill_tag, kill_fault)) prev_ins = null;
        prev_unsure = 1;
      end
    endfunction

    function void drive(int cycle);
      if (cur == null && q.size() != 0) begin
        cur = q.pop_front();
        cur.offered_at = cycle + 1;
        if (cur.ins != null) begin
          set_timing(cur, cycle);
        end else begin
          cur.allowed = 0;
          cur.allowed[1] = 1;
        end
      end
      d_valid = cur != null;
      if (cur != null) begin
        d_tag   = cur.tag;
        d_opnd  = cur.opnd;
        d_index = cur.index;
        d_last  = cur.last;
      end
    endfunction

    function void flush();
      q.delete();
      pend.delete();
      cur = null;
      d_valid = 0;
      prev_ins = null;
      foreach (rd_wait[p]) rd_wait[p] = 0;
      pair_at = -10;
    endfunction

    function bit idle();
      return q.size() == 0 && cur == null && pend.size() == 0;
    endfunction
  endclass

  xl_agent_c xl;

  // CROSS-LANE GLUE
  // The agent samples at the falling edge, so the model sees a cross-lane
  // request before the writes of the same cycle, which the environment
  // hands over at the rising edge. Requests change at the rising edge.
  always @(negedge clk) begin : xl_glue
    data_t wide;
    if (env != null && xl == null) begin
      xl = new;
      xl.core = env.core;
      xl.nr = NR;
      xl.rd_wait = new[NR];
    end
    if (xl != null) begin
      if (!rst_n) begin
        xl.flush();
      end else begin
        wide = '0;
        wide[DLEN-1:0] = m_xl_data;
        xl.sample(now + 1, s_xl_ready, m_xl_valid, wide, m_xl_err, int'(m_xl_err_code),
                  s_kill_valid && s_kill_ready, int'(s_kill_tag), s_kill_fault, 16'(s_rd_valid),
                  16'(s_rd_ready));
        xl.drive(now + 1);
      end
      if (xl.stop) begin
        $error("cross-lane request not taken in %s %s %0d during %s", test_name, cfg_name, seed,
               phase);
        $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
      end
    end
  end

  always @(posedge clk) begin : xl_drive
    if (xl != null) begin
      s_xl_valid <= xl.d_valid;
      s_xl_tag   <= 3'(xl.d_tag);
      s_xl_opnd  <= 2'(xl.d_opnd);
      s_xl_index <= VL_W'(xl.d_index);
      s_xl_last  <= xl.d_last;
    end
  end
