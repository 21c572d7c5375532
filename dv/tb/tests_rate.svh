  // RATE TESTS
  int rate_wait_limit = 20000;

  task automatic rate_stop(string msg);
    fail(msg);
    $error("%s %s %0d stopped during %s", test_name, cfg_name, seed, phase);
    $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
  endtask

  function automatic int rate_bank(int base, int group);
    return bank_of(base + group / WPR, group % WPR);
  endfunction

  // CROSS-LANE WINDOWS
  // First group of the window at the index, whether the window needs the
  // group above, and whether both groups lie in one bank.
  function automatic void rate_window(instr_c ins, int opnd, int index, output int group,
                                      output bit two, output bit same_bank);
    int base;
    int offset;
    int span;
    int emul_log2;
    base = (opnd == 3) ? 0 : ins.src_reg[opnd];
    if (opnd == 3 || ins.src_eew[opnd] == 4) begin
      offset = index / 8;
      span   = VLEN / 8;
    end else begin
      offset = index * eew_bits(ins.src_eew[opnd]) / 8;
      emul_log2 = ((ins.vlmul < 4) ? ins.vlmul : ins.vlmul - 8) + ins.src_eew[opnd] - ins.vsew;
      span = (emul_log2 >= 0) ? (VLEN / 8) << emul_log2 : (VLEN / 8) >> (-emul_log2);
    end
    group = offset / DBYTES;
    two = offset % DBYTES != 0 && (group + 1) * DBYTES < span;
    same_bank = two && rate_bank(base, group) == rate_bank(base, group + 1);
  endfunction

  // STREAM WATCH
  // The port takes any window in the cycle it is offered, unless the last
  // window took two groups of one bank in the cycle before or a read-port
  // request has waited NR cycles. The operand must be fully written.
  instr_c rate_prev;
  int rate_held = -1;
  bit rate_gap;
  longint rate_windows;
  longint rate_far;
  longint rate_double;
  longint rate_held_urgent;

  function automatic void rate_xl_cycle(instr_c ins, bit urgent, string name);
    int group;
    bit two;
    bit same;
    bit near;
    bit gap;
    bit expect_ready;
    gap = rate_gap;
    rate_gap = 0;
    if (!s_xl_valid) return;
    if (int'(s_xl_tag) != ins.tag || int'(s_xl_opnd) != 1) begin
      fail($sformatf("%s: cross-lane request of tag %0d opnd %0d, not of the stream of tag %0d",
                     name, s_xl_tag, s_xl_opnd, ins.tag));
      return;
    end
    rate_window(ins, 1, int'(s_xl_index), group, two, same);
    near = rate_prev == ins && rate_held >= 0 &&
        (group == rate_held || group == rate_held - 1 || (group == rate_held + 1 && !two));
    expect_ready = !gap && !urgent;
    if (s_xl_ready != expect_ready)
      fail($sformatf(
           "%s: s_xl_ready %0d at cycle %0d for the %s window at index %0d (group %0d%s, held %0d), expected %0d: %s",
           name,
           s_xl_ready,
           now + 1,
           near ? "near" : "far",
           int'(s_xl_index),
           group,
           two ? " and the one above" : "",
           rate_held,
           expect_ready,
           gap ? "the last window took two groups of one bank in the cycle before" :
               urgent ? "a read-port request has waited NR cycles" : "the operand is written"
           ));
    if (urgent && !s_xl_ready) rate_held_urgent++;
    if (!s_xl_ready) return;
    rate_windows++;
    if (!near) rate_far++;
    if (!near && same) begin
      rate_double++;
      rate_gap = 1;
    end
    rate_prev = ins;
    rate_held = group + two;
  endfunction

  // GATHER RATE
  // vrgather.vv at random indices of a register group written just before,
  // with no other traffic, so every window is taken in the cycle it is
  // offered except behind one that needs two groups of one bank.
  task automatic rate_gather_round(int count, ref longint cycles);
    instr_c writer;
    instr_c ins;
    data_t none[int];
    int sew;
    int lmul_log2;
    int vlmax;
    int first;
    int last;
    xl_vtype(sew, lmul_log2);
    vlmax = vlmax_of(sew, lmul_log2);
    ins = new_instr(K_READ, sew, lmul_log2, vlmax);
    xl_two_regs(lmul_log2, 0, ins.src_reg[1], ins.vd_reg);
    ins.src_en[1] = 1;
    ins.src_xlane[1] = 1;
    ins.vd_en = 1;

    // operand
    writer = xl_writer(ins.src_reg[1], sew, lmul_log2);
    xl_issue(writer);
    xl_write_dest(writer, none, "gather operand");
    xl_finish(writer);

    // gather
    xl_issue(ins);
    xl_settle();
    phase = "gather at rate";
    for (int k = 0; k < count; k++) xl.push(ins, 1, rnd_range(0, vlmax - 1), k == count - 1);
    first = -1;
    last  = -1;
    for (int left = rate_wait_limit; !xl.idle(); left--) begin
      if (left == 0) rate_stop("gather windows not done");
      tick(1);
      if (s_rd_valid != 0) fail("xlane_gather_rate: a read port requested during the gather");
      if (s_xl_valid && first < 0) first = now + 1;
      if (s_xl_valid && s_xl_ready) last = now + 1;
      rate_xl_cycle(ins, 0, "xlane_gather_rate");
    end
    if (first >= 0 && last >= first) cycles += last - first + 1;
    xl_write_dest(ins, none, "gather destination");
    xl_finish(ins);
  endtask

  task automatic test_xlane_gather_rate();
    int rounds;
    longint cycles;
    init_regs();
    env.set_idle(0, 0, 0);
    rounds = (cfg_name == "large") ? 12 : 30;
    cycles = 0;
    for (int r = 0; r < rounds; r++) rate_gather_round(rnd_range(24, 64), cycles);
    wait_idle("gathers at rate");
    $display("PERF xlane_gather %s: windows %0d cycles %0d (%0.3f per cycle), far %0d, same-bank %0d",
             cfg_name, rate_windows, cycles,
             (cycles != 0) ? real'(rate_windows) / real'(cycles) : 0.0, rate_far, rate_double);
    if (rate_far == 0) fail("xlane_gather_rate took no far window");
    if (cycles != rate_windows + rate_double)
      fail($sformatf(
           "xlane_gather_rate: %0d windows took %0d cycles, %0d with one cycle after each same-bank window",
           rate_windows,
           cycles,
           rate_windows + rate_double
           ));
    xl_close("xlane_gather_rate");
  endtask

  // CROSS-LANE AGAINST THE READ PORTS
  // A gather at full rate whose every window names bank B, against readers
  // on every read port whose groups all lie in bank B. The reads are handed
  // out in batches, so all ports start waiting in one cycle behind the
  // cross-lane port. Each read must still be granted in one of its first
  // 2 x NR eligible cycles.
  int rate_rd_busy[8];
  int rate_rd_wait[8];
  int rate_rd_longest;
  longint rate_rd_grants;
  longint rate_rd_hazard;
  longint rate_urgent_cycles;

  // whether a read-port request has waited NR cycles, then the waits
  // updated with this cycle's grants
  function automatic bit rate_rd_cycle(string name);
    bit urgent;
    urgent = 0;
    for (int p = 0; p < NR; p++) begin
      if (!s_rd_valid[p]) rate_rd_busy[p] = 0;
      else if (!rate_rd_busy[p]) begin
        rate_rd_busy[p] = 1;
        rate_rd_wait[p] = 0;
      end
      if (rate_rd_busy[p] && rate_rd_wait[p] >= NR) urgent = 1;
    end
    if (urgent) rate_urgent_cycles++;
    for (int p = 0; p < NR; p++) begin
      if (!rate_rd_busy[p]) continue;
      if (s_rd_ready[p]) begin
        rate_rd_grants++;
        if (rate_rd_wait[p] > rate_rd_longest) rate_rd_longest = rate_rd_wait[p];
        if (rate_rd_wait[p] >= 2 * NR)
          fail($sformatf(
               "%s: read port %0d granted at cycle %0d after waiting %0d eligible cycles, beyond 2 x NR",
               name,
               p,
               now + 1,
               rate_rd_wait[p]
               ));
        rate_rd_busy[p] = 0;
      end else if (m_perf_rd_hazard[p]) begin
        rate_rd_hazard++;
      end else begin
        rate_rd_wait[p]++;
      end
    end
    return urgent;
  endfunction

  // single-group reader of vs1, vs2, vs3 and, where v0 lies in the bank, the mask
  function automatic instr_c rate_bank_reader(int bank);
    instr_c ins;
    int group;
    int regs[$];
    group = rnd_range(0, WPR - 1);
    for (int r = 0; r < 32; r++) if (rate_bank(r, group) == bank) regs.push_back(r);
    ins = new_instr(K_READ, 0, 0, (group + 1) * DBYTES);
    ins.vstart = group * DBYTES;
    for (int o = 0; o < 3; o++) begin
      ins.src_en[o]  = 1;
      ins.src_reg[o] = regs[rnd_range(0, regs.size()-1)];
    end
    ins.vm = (rate_bank(0, 0) == bank) ? 0 : 1;
    ins.manual = 1;
    ins.intent = 0;
    ins.spec = 1;
    return ins;
  endfunction

  function automatic bit rate_port_holds(int tag);
    foreach (env.rp[p]) begin
      if (env.rp[p].cur != null && env.rp[p].cur.tag == tag) return 1;
      foreach (env.rp[p].q[i]) if (env.rp[p].q[i].tag == tag) return 1;
      foreach (env.rp[p].pend[i]) if (env.rp[p].pend[i].req.tag == tag) return 1;
    end
    return 0;
  endfunction

  function automatic bit rate_ports_idle();
    foreach (env.rp[p]) if (!env.rp[p].idle()) return 0;
    return 1;
  endfunction

  task automatic test_xlane_bound();
    instr_c gather;
    instr_c waiting[$];
    instr_c reading[$];
    instr_c ins;
    int bank;
    int total;
    int made;
    int port;
    int group;
    int start;
    int cycles;
    int batches;
    bit two;
    bit same;
    bit urgent;
    int picks[$];
    init_regs();
    env.set_idle(0, 0, 0);
    env.core.slow_cmt_pct = 0;
    env.core.cmt_min = 1;
    env.core.cmt_max = 4;
    bank = 0;
    total = (cfg_name == "large") ? 150 : 300;

    // the gather reads v8 at SEW 32 and LMUL 8, and every window names the bank
    gather = new_instr(K_READ, 2, 3, vlmax_of(2, 3));
    gather.src_en[1] = 1;
    gather.src_xlane[1] = 1;
    gather.src_reg[1] = 8;
    xl_issue(gather);
    for (int i = 0; i < gather.vl; i++) begin
      rate_window(gather, 1, i, group, two, same);
      if (rate_bank(8, group) == bank || (two && rate_bank(8, group + 1) == bank))
        picks.push_back(i);
    end
    xl_settle();

    phase = "cross-lane against the read ports";
    made = 0;
    port = 0;
    batches = 0;
    start = now + 1;
    for (int left = rate_wait_limit * 4; made < total || reading.size() != 0 ||
         waiting.size() != 0; left--) begin
      if (left == 0) rate_stop("readers not done");

      // readers
      while (made < total && waiting.size() + reading.size() < 7) begin
        ins = rate_bank_reader(bank);
        env.core.prog.push_back(ins);
        waiting.push_back(ins);
        made++;
      end
      if (rate_ports_idle() && waiting.size() != 0 && waiting[0].seq >= 0) begin
        while (waiting.size() != 0 && waiting[0].seq >= 0) begin
          ins = waiting.pop_front();
          ins.bodies();
          for (int o = 0; o < 4; o++) begin
            if (ins.hi[o] < ins.lo[o]) continue;
            env.rp[port].push_raw(ins.tag, o, ins.lo[o], 0);
            port = (port + 1) % NR;
          end
          reading.push_back(ins);
        end
        batches++;
      end
      for (int k = reading.size() - 1; k >= 0; k--)
      if (!rate_port_holds(reading[k].tag)) begin
        reading[k].reads_left = 0;
        reading[k].finished = 1;
        reading.delete(k);
      end

      // windows
      while (xl.q.size() < 4) xl.push(gather, 1, picks[rnd_range(0, picks.size()-1)], 0);

      tick(1);
      urgent = rate_rd_cycle("xlane_bound");
      rate_xl_cycle(gather, urgent, "xlane_bound");
    end
    cycles = now + 1 - start;
    xl.push(gather, 1, picks[0], 1);
    xl_wait("last window");
    xl_finish(gather);
    wait_idle("cross-lane against the read ports");

    $display(
        "PERF xlane_bound %s: %0d windows in %0d cycles, %0d read grants in bank %0d in %0d batches, longest read wait %0d cycles (bound 2 x NR = %0d), %0d cycles with a read waiting NR cycles or more, cross-lane request held by it %0d cycles, %0d read cycles held by a hazard",
        cfg_name, rate_windows, cycles, rate_rd_grants, bank, batches, rate_rd_longest, 2 * NR,
        rate_urgent_cycles, rate_held_urgent, rate_rd_hazard);
    if (rate_rd_grants == 0) fail("xlane_bound: no read granted");
    if (rate_rd_longest < NR)
      fail($sformatf("xlane_bound: the longest read wait was %0d cycles, no read waited NR cycles",
                     rate_rd_longest));
    if (rate_held_urgent == 0) fail("xlane_bound: no cross-lane request was held by a waiting read");
    xl_close("xlane_bound");
  endtask
