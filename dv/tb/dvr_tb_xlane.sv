  // CROSS-LANE REQUEST
  class xl_req_c;
    instr_c ins;
    int tag;
    int opnd;
    int index;
    bit last;
    int intent = -1;
    bit timed;
    int expect_cycles;
    int offered_at = -1;
    int ready_at = -1;
    int due;
    int err;
    bit ignore;
    bit answered;
    data_t exp_data;
    mask_t exp_known;
    data_t seen_data;

    function string text();
      return $sformatf("tag %0d opnd %0d index %0d last %0d", tag, opnd, index, last);
    endfunction
  endclass

  // CROSS-LANE USER
  // One request at a time, held until its ready. The reference model is
  // asked at the ready, and the response must follow exactly four cycles
  // later.
  class xl_agent_c;
    core_c core;
    xl_req_c q[$];
    xl_req_c cur;
    xl_req_c pend[$];
    xl_req_c taken[$];
    int hold_limit = 1000;
    bit stop;
    bit d_valid;
    int d_tag;
    int d_opnd;
    int d_index;
    bit d_last;

    // last window of the stream, whose upper group the port keeps
    instr_c kept_ins;
    int kept_opnd;
    int kept_group = -1;

    longint st_windows;
    longint st_refused;
    longint st_timed;
    longint st_double;
    longint st_bytes;

    function void push(instr_c ins, int opnd, int index, bit last, bit timed = 0);
      xl_req_c r;
      r = new;
      r.ins = ins;
      r.tag = ins.tag;
      r.opnd = opnd;
      r.index = index;
      r.last = last;
      r.intent = 0;
      r.timed = timed;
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

    // Cycles from the first offer to the ready for a window with no hazard
    // and no other traffic: two when it needs two new groups in one bank.
    function int window_cycles(xl_req_c r);
      int first;
      int word;
      bit kept;
      first = offset_of(r.ins, r.opnd, r.index) / cfg_dbytes;
      if ((first + 1) * cfg_dbytes >= span_bytes(r.ins, r.opnd)) return 1;
      kept = kept_ins == r.ins && kept_opnd == r.opnd;
      if (kept && (kept_group == first || kept_group == first + 1)) return 1;
      word = reg_of(r.ins, r.opnd) * cfg_wpr + first;
      return (bank_of_word(word) == bank_of_word(word + 1)) ? 2 : 1;
    endfunction

    function void respond(int cycle, bit valid, data_t data, bit err, int code);
      xl_req_c r;
      int bad;
      int first;
      data = data & data_mask();
      if (pend.size() == 0 || pend[0].due != cycle) begin
        if (valid) fail("cross-lane port: response without a request 4 cycles before");
        return;
      end
      r = pend.pop_front();
      r.answered = 1;
      r.seen_data = data;
      if (r.ignore) return;
      if (!valid) begin
        fail($sformatf(
             "cross-lane port: no response 4 cycles after the ready of %s taken at %0d",
             r.text(),
             r.ready_at
             ));
      end else if (r.err != 0) begin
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
      cur.err =
          dvr_model_xlane(cur.tag, cur.opnd, cur.index, cur.last, cur.exp_data, cur.exp_known);
      cur.due = cycle + 4;
      cur.ignore = killed_now;
      if (cur.intent >= 0 && cur.err != cur.intent)
        fail($sformatf(
             "model gives code %0d where the test expects %0d for the cross-lane request %s",
             cur.err,
             cur.intent,
             cur.text()
             ));
      if (cur.err != 0) begin
        st_refused++;
        if (held != 1)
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
          if (cur.expect_cycles == 2) st_double++;
          if (held != cur.expect_cycles)
            fail($sformatf(
                 "cross-lane timing: window %s took %0d cycles from the offer at %0d, expected %0d",
                 cur.text(),
                 held,
                 cur.offered_at,
                 cur.expect_cycles
                 ));
        end
        kept_ins  = cur.ins;
        kept_opnd = cur.opnd;
        if (cur.ins != null) begin
          kept_group = offset_of(cur.ins, cur.opnd, cur.index) / cfg_dbytes;
          if ((kept_group + 1) * cfg_dbytes < span_bytes(cur.ins, cur.opnd)) kept_group++;
        end
      end
      pend.push_back(cur);
      taken.push_back(cur);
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
                          int rsp_code, bit kill_now, int kill_tag, bit kill_fault);
      int held;
      bit killed;
      respond(cycle, rsp_valid, rsp_data, rsp_err, rsp_code);
      if (cur != null && d_valid) begin
        killed = is_killed(cur.ins, kill_now, kill_tag, kill_fault);
        if (ready) begin
          take(cycle, killed);
        end else begin
          held = cycle - cur.offered_at + 1;
          if (cur.intent > 0 && held == 1)
            fail($sformatf(
                 "cross-lane port: request %s, refused by code %0d, not taken at once",
                 cur.text(),
                 cur.intent
                 ));
          if (cur.timed && held == cur.expect_cycles && !killed)
            fail($sformatf(
                 "cross-lane timing: window %s offered at %0d not taken within %0d cycles",
                 cur.text(),
                 cur.offered_at,
                 cur.expect_cycles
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
      if (kill_now) begin
        if (cur != null && is_killed(cur.ins, kill_now, kill_tag, kill_fault)) cur = null;
        for (int i = q.size() - 1; i >= 0; i--)
        if (is_killed(q[i].ins, kill_now, kill_tag, kill_fault)) q.delete(i);
        kept_ins = null;
      end
    endfunction

    function void drive(int cycle);
      if (cur == null && q.size() != 0) begin
        cur = q.pop_front();
        cur.offered_at = cycle + 1;
        cur.expect_cycles = (cur.ins != null) ? window_cycles(cur) : 1;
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
      kept_ins = null;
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
    end
    if (xl != null) begin
      if (!rst_n) begin
        xl.flush();
      end else begin
        wide = '0;
        wide[DLEN-1:0] = m_xl_data;
        xl.sample(now + 1, s_xl_ready, m_xl_valid, wide, m_xl_err, int'(m_xl_err_code),
                  s_kill_valid && s_kill_ready, int'(s_kill_tag), s_kill_fault);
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
