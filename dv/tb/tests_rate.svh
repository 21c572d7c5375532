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
  // request has waited as long as the window allows: NR cycles for a window
  // with no new group, NR - 1 for a near window with one and NR - 2 for a
  // far window. The operand must be fully written.
  instr_c rate_prev;
  int rate_held = -1;
  bit rate_gap;
  longint rate_windows;
  longint rate_far;
  longint rate_double;
  bit rate_last_double;  // the last window taken needed two groups of one bank
  longint rate_tail_double;  // rounds ending on such a window, with no cycle after it to count
  longint rate_held_urgent;
  longint rate_ready_wrong[2];  // cycles with the ready low where it must be high, and high where low

  function automatic void rate_xl_cycle(instr_c ins, int rd_wait, string name);
    int group;
    bit two;
    bit same;
    bit near;
    bit gap;
    bit urgent;
    bit expect_ready;
    int limit;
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
    if (!near) limit = NR - 2;
    else if (group == rate_held && !two) limit = NR;
    else limit = NR - 1;
    urgent = rd_wait >= limit;
    expect_ready = !gap && !urgent;
    if (s_xl_ready != expect_ready) rate_ready_wrong[expect_ready]++;
    if (s_xl_ready != expect_ready && rate_ready_wrong[expect_ready] == 1)
      fail($sformatf(
           "%s: s_xl_ready %0d at cycle %0d for the %s window at index %0d (group %0d%s, held %0d), expected %0d: %s (longest read-port wait %0d cycles, limit %0d)",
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
               urgent ? "a read-port request has waited past the window's limit" :
               "the operand is written and no read-port request waited past the window's limit",
           rd_wait,
           limit
           ));
    if (urgent && !s_xl_ready) rate_held_urgent++;
    if (!s_xl_ready) return;
    rate_windows++;
    rate_last_double = !near && same;
    if (!near) rate_far++;
    if (!near && same) begin
      rate_double++;
      rate_gap = 1;
    end
    rate_prev = ins;
    rate_held = group + two;
  endfunction

  function automatic void rate_ready_summary(string name);
    $display("CHECK %s %s: s_xl_ready low in %0d cycles where it must be high, high in %0d where it must be low",
             name, cfg_name, rate_ready_wrong[1], rate_ready_wrong[0]);
    if (rate_ready_wrong[1] + rate_ready_wrong[0] > 1)
      fail($sformatf("%s: s_xl_ready against the rule in %0d cycles, the first reported above", name,
                     rate_ready_wrong[1] + rate_ready_wrong[0]));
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
    if (rate_last_double) rate_tail_double++;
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
    rate_ready_summary("xlane_gather_rate");
    if (rate_far == 0) fail("xlane_gather_rate took no far window");
    if (cycles != rate_windows + rate_double - rate_tail_double)
      fail($sformatf(
           "xlane_gather_rate: %0d windows took %0d cycles, %0d with one cycle after each same-bank window but the last of a round",
           rate_windows,
           cycles,
           rate_windows + rate_double - rate_tail_double
           ));
    xl_close("xlane_gather_rate");
  endtask

  // CROSS-LANE AGAINST THE READ PORTS
  // A gather at full rate whose every window names bank B, against readers
  // on every read port whose groups all lie in bank B. All ports start
  // waiting in one cycle behind the cross-lane port. Each read must still be
  // granted in one of its first 2 x NR eligible cycles.
  int rate_rd_busy[8];
  int rate_rd_wait[8];
  int rate_rd_longest;
  longint rate_rd_grants;
  longint rate_rd_hazard;
  longint rate_urgent_cycles;
  bit rate_rd_open;  // the last cycle's requests wait for their events
  bit rate_rd_ready[8];  // the last cycle's grants

  // The hazard event of a cycle shows in the next, so the waits are first
  // updated with the last cycle's grants and events. The longest wait of a
  // read-port request before this cycle is returned.
  function automatic int rate_rd_cycle(string name);
    int longest;
    if (rate_rd_open) begin
      for (int p = 0; p < NR; p++) begin
        if (!rate_rd_busy[p]) continue;
        if (rate_rd_ready[p]) begin
          rate_rd_grants++;
          if (rate_rd_wait[p] > rate_rd_longest) rate_rd_longest = rate_rd_wait[p];
          if (rate_rd_wait[p] >= 2 * NR)
            fail($sformatf(
                 "%s: read port %0d granted at cycle %0d after waiting %0d eligible cycles, beyond 2 x NR",
                 name,
                 p,
                 now,
                 rate_rd_wait[p]
                 ));
          rate_rd_busy[p] = 0;
        end else if (m_perf_rd_hazard[p]) begin
          rate_rd_hazard++;
        end else begin
          rate_rd_wait[p]++;
        end
      end
    end
    longest = 0;
    for (int p = 0; p < NR; p++) begin
      if (!s_rd_valid[p]) rate_rd_busy[p] = 0;
      else if (!rate_rd_busy[p]) begin
        rate_rd_busy[p] = 1;
        rate_rd_wait[p] = 0;
      end
      if (rate_rd_busy[p] && rate_rd_wait[p] > longest) longest = rate_rd_wait[p];
      rate_rd_ready[p] = s_rd_ready[p];
    end
    if (longest >= NR) rate_urgent_cycles++;
    rate_rd_open = 1;
    return longest;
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

  // One round: a gather and seven readers. The reads go out together once
  // the gather runs at full rate, and the gather ends after the last read.
  task automatic rate_bound_round(int bank, ref int cycles);
    instr_c gather;
    instr_c readers[$];
    int group;
    int port;
    int start;
    int rd_wait;
    bit two;
    bit same;
    int picks[$];

    // the gather reads v8 at SEW 32 and LMUL 8, and every window names the bank
    gather = new_instr(K_READ, 2, 3, vlmax_of(2, 3));
    gather.src_en[1] = 1;
    gather.src_xlane[1] = 1;
    gather.src_reg[1] = 8;
    gather.manual = 1;
    gather.intent = 0;
    gather.spec = 1;
    gather.reads_left = 1;
    push(gather);
    for (int k = 0; k < 7; k++) begin
      readers.push_back(rate_bank_reader(bank));
      push(readers[k]);
    end
    wait_issued();
    for (int i = 0; i < gather.vl; i++) begin
      rate_window(gather, 1, i, group, two, same);
      if (rate_bank(8, group) == bank || (two && rate_bank(8, group + 1) == bank))
        picks.push_back(i);
    end
    xl_settle();

    phase = "cross-lane against the read ports";
    start = now + 1;
    port = 0;
    for (int left = rate_wait_limit; readers.size() != 0; left--) begin
      if (left == 0) rate_stop("reads not done");
      while (xl.q.size() < 4) xl.push(gather, 1, picks[rnd_range(0, picks.size()-1)], 0);
      if (now + 1 == start + 4) begin
        foreach (readers[k]) begin
          readers[k].bodies();
          for (int o = 0; o < 4; o++) begin
            if (readers[k].hi[o] < readers[k].lo[o]) continue;
            env.rp[port].push_raw(readers[k].tag, o, readers[k].lo[o], 0);
            port = (port + 1) % NR;
          end
        end
      end
      if (now + 1 > start + 4)
        for (int k = readers.size() - 1; k >= 0; k--)
        if (!rate_port_holds(readers[k].tag)) begin
          readers[k].reads_left = 0;
          readers[k].finished = 1;
          readers.delete(k);
        end
      tick(1);
      rd_wait = rate_rd_cycle("xlane_bound");
      rate_xl_cycle(gather, rd_wait, "xlane_bound");
    end
    cycles += now + 1 - start;
    rate_rd_open = 0;
    xl.push(gather, 1, picks[0], 1);
    xl_wait("last window");
    xl_finish(gather);
    wait_idle("round against the read ports");
  endtask

  task automatic test_xlane_bound();
    int bank;
    int rounds;
    int cycles;
    init_regs();
    env.set_idle(0, 0, 0);
    env.core.slow_cmt_pct = 0;
    env.core.cmt_min = 1;
    env.core.cmt_max = 4;
    rounds = 40;
    cycles = 0;
    for (int r = 0; r < rounds; r++) begin
      bank = r % BANKS;
      rate_bound_round(bank, cycles);
    end

    $display(
        "PERF xlane_bound %s: %0d windows in %0d cycles, %0d read grants in %0d rounds, longest read wait %0d cycles (bound 2 x NR = %0d), %0d cycles with a read waiting NR cycles or more, %0d cycles with the cross-lane request held by a read wait, %0d read cycles held by a hazard",
        cfg_name, rate_windows, cycles, rate_rd_grants, rounds, rate_rd_longest, 2 * NR,
        rate_urgent_cycles, rate_held_urgent, rate_rd_hazard);
    rate_ready_summary("xlane_bound");
    if (rate_rd_grants == 0) fail("xlane_bound: no read granted");
    if (rate_rd_longest < NR)
      fail($sformatf("xlane_bound: the longest read wait was %0d cycles, no read waited NR cycles",
                     rate_rd_longest));
    if (rate_held_urgent == 0) fail("xlane_bound: no cross-lane request was held by a waiting read");
    xl_close("xlane_bound");
  endtask

  // WRITERS OF ONE BANK
  // Speculative writers at SEW 8 whose bodies run from a group of the bank
  // to the per-th group of the bank in their register group, as many as
  // the undo sub-logs take at once and at most eight.
  function automatic int rate_bank_groups(instr_c ins, int bank, ref int groups[$]);
    groups.delete();
    for (int g = ins.dlo; g <= ins.dhi; g++) if (rate_bank(ins.vd_reg, g) == bank) groups.push_back(g);
    return groups.size();
  endfunction

  function automatic instr_c rate_bank_writer(int base, int lmul_log2, int bank, int per);
    instr_c ins;
    int lo;
    int hi;
    int seen;
    lo = -1;
    hi = -1;
    seen = 0;
    for (int g = 0; g < (WPR << lmul_log2) && hi < 0; g++)
    if (rate_bank(base, g) == bank) begin
      if (lo < 0) lo = g;
      seen++;
      if (seen == per) hi = g;
    end
    if (hi < 0) return null;
    ins = new_instr(K_ALU, 0, lmul_log2, (hi + 1) * DBYTES);
    ins.vstart = lo * DBYTES;
    ins.vd_en = 1;
    ins.vd_reg = base;
    undo_manual(ins);
    ins.bodies();
    return ins;
  endfunction

  function automatic void rate_bank_writers(int bank, int most, ref instr_c list[$]);
    int per;
    int lmul_log2;
    int bound;
    int room[16];
    int need[16];
    bit fits;
    instr_c ins;
    instr_c pool[$];
    per = (UNDO_SUB_DEPTH / 8 > 0) ? UNDO_SUB_DEPTH / 8 : 1;
    list.delete();
    lmul_log2 = 0;
    forever begin
      pool.delete();
      for (int r = 0; r < 32; r += 1 << lmul_log2) begin
        ins = rate_bank_writer(r, lmul_log2, bank, per);
        if (ins != null) pool.push_back(ins);
      end
      if (pool.size() >= most || lmul_log2 == 3) break;
      lmul_log2++;
    end
    pool.shuffle();
    bound = res_bound(lmul_log2);
    foreach (room[s]) room[s] = UNDO_SUB_DEPTH;
    foreach (pool[k]) begin
      if (list.size() == most) break;
      fits = 1;
      for (int s = 0; s < UNDO_SUBS; s++) if (room[s] < bound) fits = 0;
      if (!fits) break;
      foreach (need[s]) need[s] = 0;
      for (int g = pool[k].dlo; g <= pool[k].dhi; g++)
        need[rate_bank(pool[k].vd_reg, g) % UNDO_SUBS]++;
      for (int s = 0; s < UNDO_SUBS; s++) room[s] -= need[s];
      list.push_back(pool[k]);
    end
  endfunction

  // issues the writers and closes every group of theirs outside the bank
  task automatic rate_writers_ready(instr_c list[$], int bank, string what);
    int port;
    env.core.hold_commit = 1;
    foreach (list[k]) push(list[k]);
    wait_issued();
    port = 0;
    foreach (list[k])
    for (int g = list[k].dlo; g <= list[k].dhi; g++)
    if (rate_bank(list[k].vd_reg, g) != bank) begin
      env.wp[port].add(undo_item(list[k], g, rand_data(), all_en(), 1));
      port = (port + 1) % NW;
    end
    foreach (list[k])
    for (int g = list[k].dlo; g <= list[k].dhi; g++)
    if (rate_bank(list[k].vd_reg, g) != bank) wait_closed(list[k], g, what);
  endtask

  // STREAM OF FIRST WRITES
  // A first write of every group of the bank, then the closing writes of
  // the same groups, each pair through one port. The closing writes keep
  // the queue fed, so the acceptance pulses show the rate at which the
  // first writes leave it.
  wr_item_c rate_first[$];
  wr_item_c rate_second[$];
  int rate_port_of[$];
  bit rate_second_sent[4];
  int rate_accepts[$];  // cycles of acceptance pulses of the stream
  int rate_accepts_first[$];  // writer and group of every first write accepted
  int rate_first_at[$];

  function automatic void rate_stream_start(instr_c list[$], int bank);
    int groups[$];
    int port;
    rate_first.delete();
    rate_second.delete();
    rate_port_of.delete();
    rate_accepts.delete();
    rate_accepts_first.delete();
    rate_first_at.delete();
    foreach (rate_second_sent[p]) rate_second_sent[p] = 0;
    port = 0;
    foreach (list[k]) begin
      void'(rate_bank_groups(list[k], bank, groups));
      foreach (groups[j]) begin
        rate_first.push_back(undo_item(list[k], groups[j], rand_data(), all_en(), 0));
        rate_second.push_back(undo_item(list[k], groups[j], rand_data(), all_en(), 1));
        rate_port_of.push_back(port);
        env.wp[port].add(rate_first[$]);
        port = (port + 1) % NW;
      end
    end
  endfunction

  function automatic bit rate_in_pool(wr_item_c w);
    foreach (env.wp[p]) foreach (env.wp[p].pool[i]) if (env.wp[p].pool[i] == w) return 1;
    return 0;
  endfunction

  // A port gets its closing writes while it offers its last first write,
  // so that it has a write to offer in the cycle after.
  function automatic void rate_stream_step();
    int left;
    for (int p = 0; p < NW; p++) begin
      if (rate_second_sent[p]) continue;
      left = 0;
      foreach (rate_first[i]) if (rate_port_of[i] == p && rate_in_pool(rate_first[i])) left++;
      if (left > 1) continue;
      foreach (rate_second[i]) if (rate_port_of[i] == p) env.wp[p].add(rate_second[i]);
      rate_second_sent[p] = 1;
    end
  endfunction

  // acceptance pulses of this cycle for writes of the stream
  function automatic void rate_accept_cycle(instr_c list[$], int bank, string name);
    int count;
    int tag;
    int group;
    bit first;
    count = 0;
    for (int p = 0; p < NW; p++) begin
      if (!m_wr_accept[p]) continue;
      tag   = int'(m_wr_accept_tag[p*3+:3]);
      group = int'(m_wr_accept_group[p*GRP_W+:GRP_W]);
      foreach (list[k]) begin
        if (list[k].tag != tag || list[k].killed) continue;
        if (rate_bank(list[k].vd_reg, group) != bank) continue;
        count++;
        first = 1;
        foreach (rate_accepts_first[i]) if (rate_accepts_first[i] == k * NGRP + group) first = 0;
        if (first) begin
          rate_accepts_first.push_back(k * NGRP + group);
          rate_first_at.push_back(now + 1);
        end
        rate_accepts.push_back(now + 1);
      end
    end
    if (count > 1)
      fail($sformatf("%s: %0d writes to bank %0d accepted in cycle %0d", name, count, bank, now));
  endfunction

  function automatic bit rate_stream_done();
    return rate_accepts.size() == rate_first.size() + rate_second.size();
  endfunction

  // first cycle after which the pulses stopped being one per cycle, or -1
  function automatic int rate_first_gap();
    for (int i = 1; i < rate_accepts.size(); i++)
    if (rate_accepts[i] != rate_accepts[i-1] + 1) return i;
    return -1;
  endfunction

  // SAVE RATE
  // Every first write of a speculative writer saves the old word, and a run
  // of them into one bank must be written at one per cycle. The run is as
  // long as the undo sub-log of the bank takes.
  task automatic test_save_rate();
    instr_c list[$];
    int bank;
    int rounds;
    int gap;
    int span;
    longint writes;
    longint cycles;
    undo_setup();
    rounds = 2 * BANKS;
    writes = 0;
    cycles = 0;
    for (int round = 0; round < rounds; round++) begin
      bank = round % BANKS;
      rate_bank_writers(bank, 8, list);
      rate_writers_ready(list, bank, "groups outside the bank");
      tick(2 * NGRP / BANKS + 8);

      phase = "first writes to one bank";
      rate_stream_start(list, bank);
      for (int left = rate_wait_limit; !rate_stream_done(); left--) begin
        if (left == 0) rate_stop("first writes of the stream not accepted");
        rate_stream_step();
        tick(1);
        rate_accept_cycle(list, bank, "save_rate");
      end
      span = rate_accepts[$] - rate_accepts[0] + 1;
      gap  = rate_first_gap();
      $display(
          "PERF save_rate %s: round %0d bank %0d, %0d writers, %0d first writes and %0d closing writes accepted in %0d cycles",
          cfg_name, round, bank, list.size(), rate_first.size(), rate_second.size(), span);
      if (gap >= 0)
        fail($sformatf(
             "save_rate: writes to bank %0d accepted one per cycle for %0d writes from cycle %0d, the next at cycle %0d",
             bank,
             gap,
             rate_accepts[0],
             rate_accepts[gap]
             ));
      writes += rate_accepts.size();
      cycles += span;

      // half the rounds roll the run back, which restores every saved word
      if (round % 2) undo_kill(list[0], 0, 0, "kill of the writers");
      else foreach (list[k]) undo_finish(list[k]);
      env.core.hold_commit = 0;
      check_state("a run of first writes to one bank");
    end
    $display("PERF save_rate %s: %0d writes to one bank accepted in %0d cycles (%0.3f per cycle)",
             cfg_name, writes, cycles, (cycles != 0) ? real'(writes) / real'(cycles) : 0.0);
    if (writes == 0) fail("save_rate: no write accepted");
  endtask

  // DESIGN REVIEW V5
  // The older half of the writers streams first writes into bank B while
  // the younger half, whose words of bank B are already saved, is killed.
  // The kill moves one cycle further into the stream each round, so the
  // restore drain meets the saves of the queued first writes at every
  // offset. After the drain, writers that the model's free entries allow
  // must all issue, which a second entry for one (tag, group) would
  // prevent, and the state is compared with the model after the older
  // writers are committed or killed.
  task automatic test_v5_restore_save();
    instr_c list[$];
    instr_c older[$];
    instr_c younger[$];
    instr_c fill[$];
    instr_c ins;
    int groups[$];
    int bank;
    int rounds;
    int start;
    int offset;
    int drain_first;
    int drain_last;
    int met;
    int room;
    int used[32];
    bit meets;
    undo_setup();
    met = 0;
    rounds = 1;
    for (offset = 0; offset < rounds; offset++) begin
      bank = offset % BANKS;
      rate_bank_writers(bank, 8, list);
      older.delete();
      younger.delete();
      foreach (list[k]) if (k < list.size() / 2) older.push_back(list[k]);
      else younger.push_back(list[k]);
      rate_writers_ready(list, bank, "groups outside the bank");

      // words of the bank saved by the younger writers
      foreach (younger[k]) begin
        void'(rate_bank_groups(younger[k], bank, groups));
        foreach (groups[j]) env.wp[j % NW].add(undo_item(younger[k], groups[j], rand_data(), all_en(), 1));
      end
      foreach (younger[k]) begin
        void'(rate_bank_groups(younger[k], bank, groups));
        foreach (groups[j]) wait_closed(younger[k], groups[j], "saved words of the bank");
      end
      tick(2 * NGRP / BANKS + 8);

      // the older writers' stream, with the kill at the offset
      phase = "first writes across a kill";
      rate_stream_start(older, bank);
      if (offset == 0) rounds = rate_first.size() + rate_second.size() + 6;
      start = now + 1;
      drain_first = -1;
      drain_last = -1;
      for (int left = rate_wait_limit; !rate_stream_done() || env.core.kill_pending() ||
           env.core.kill_wait_rb || env.core.rb_open || now + 1 <= start + offset; left--) begin
        if (left == 0) rate_stop("stream or rollback not done");
        rate_stream_step();
        if (now + 1 == start + offset) env.core.request_kill(younger[0], 0, 0);
        tick(1);
        rate_accept_cycle(older, bank, "v5_restore_save");
        if (m_perf_drain) begin
          if (drain_first < 0) drain_first = now + 1;
          drain_last = now + 1;
        end
      end

      // A first write accepted from two cycles before the drain to its end
      // can be at the head of the queue when the drain reaches the bank.
      meets = 0;
      foreach (rate_first_at[i])
      if (drain_first >= 0 && rate_first_at[i] >= drain_first - 2 && rate_first_at[i] <= drain_last)
        meets = 1;
      met += meets;
      $display(
          "CHECK v5_restore_save %s: offset %0d bank %0d, kill at cycle %0d (%0d cycles into the stream), drain from cycle %0d to %0d, first writes accepted from %0d to %0d%s",
          cfg_name, offset, bank, env.core.kill_cycle, env.core.kill_cycle - start, drain_first,
          drain_last, rate_first_at[0], rate_first_at[$], meets ? ", some next to the drain" : "");

      // writers up to the free entries of the bank's sub-log
      foreach (used[r]) used[r] = 0;
      foreach (older[k])
      for (int r = 0; r < emul_regs(older[k].vlmul); r++) used[older[k].vd_reg+r] = 1;
      fill.delete();
      room = dvr_model_undo_free(bank % UNDO_SUBS);
      for (int r = 0; r < 32 && room - fill.size() >= res_bound(0) && older.size() + fill.size() < 8;
           r++) begin
        if (used[r]) continue;
        ins = rate_bank_writer(r, 0, bank, 1);
        if (ins == null) continue;
        fill.push_back(ins);
        push(ins);
      end
      phase = "writers in the freed entries";
      for (int left = 200; left > 0 && (env.core.prog.size() != 0 || env.core.cur != null); left--)
        tick(1);
      if (env.core.prog.size() != 0 || env.core.cur != null)
        fail($sformatf(
             "v5_restore_save: %0d speculative writers of bank %0d, which the model's %0d free entries of its sub-log allow, not all issued within 200 cycles",
             fill.size(),
             bank,
             room
             ));
      wait_issued();

      // the older writers committed, or killed with the writers after them
      if (offset % 2) begin
        undo_kill(older[0], 0, 0, "kill of the older writers");
      end else begin
        foreach (fill[k]) env.wp[k % NW].add(undo_item(fill[k], fill[k].dlo, rand_data(), all_en(), 1));
        foreach (fill[k]) wait_closed(fill[k], fill[k].dlo, "writers in the freed entries");
        foreach (older[k]) undo_finish(older[k]);
        foreach (fill[k]) undo_finish(fill[k]);
      end
      env.core.hold_commit = 0;
      check_state("a rollback across a stream of first writes");
    end
    $display("PERF v5_restore_save %s: %0d offsets swept, %0d with first writes accepted next to the drain",
             cfg_name, rounds, met);
    if (met == 0) fail("v5_restore_save: no first write of the bank was accepted next to the drain");
  endtask
