  // UNDO LOG TESTS
  localparam integer UNDO_SUBS = (BANKS < UNDO_DEPTH) ? BANKS : UNDO_DEPTH;
  localparam integer UNDO_SUB_DEPTH = UNDO_DEPTH / UNDO_SUBS;

  int undo_wait_limit = 3000;

  task automatic undo_stop(string msg);
    fail(msg);
    env.core.rollback_summary();
    $error("%s %s %0d stopped during %s", test_name, cfg_name, seed, phase);
    $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
  endtask

  // HELPERS
  // Every register is written once, speculatively where a sub-log holds the
  // whole LMUL 8 group, so that no test begins with an ERR_UNDO refusal.
  task automatic undo_init_regs();
    instr_c ins;
    env.core.room_check = 1;
    for (int r = 0; r < 32; r += 8) begin
      ins = mk_load(r, 0, 0, 3, vlmax_of(0, 3));
      ins.en_full_pct = 100;
      ins.spec = sub_log_need(r, 0, 8 * WPR - 1) <= UNDO_SUB_DEPTH;
      push(ins);
    end
    wait_idle("init");
  endtask

  task automatic undo_setup();
    undo_init_regs();
    env.set_idle(0, 0, 0);
    env.core.spec_pct = 100;
  endtask

  function automatic longint known_total();
    longint n;
    n = 0;
    foreach (env.rp[p]) n += env.rp[p].known_bytes;
    return n;
  endfunction

  // Every register is read back behind everything older and compared with
  // the model, which holds the architectural state once the block is idle.
  task automatic check_state(string what);
    instr_c ins;
    longint bytes_at_start;
    wait_idle(what);
    bytes_at_start = known_total();
    for (int r = 0; r < 32; r += 8) begin
      ins = mk_read(r, 0, 0, 3, vlmax_of(0, 3));
      ins.spec = 1;
      push(ins);
    end
    wait_idle(what);
    if (known_total() == bytes_at_start)
      fail($sformatf("state read after %s compared no byte", what));
  endtask

  // A manual instruction stays open until the test finishes it.
  function automatic void undo_manual(instr_c ins);
    ins.manual = 1;
    ins.spec = 1;
    ins.intent = 0;
    ins.reads_left = 1;
  endfunction

  function automatic void undo_finish(instr_c ins);
    ins.reads_left = 0;
    ins.finished   = 1;
  endfunction

  function automatic wr_item_c undo_item(instr_c ins, int group, data_t data, mask_t en, bit last);
    wr_item_c w;
    w = new;
    w.ins = ins;
    w.tag = ins.tag;
    w.group = group;
    w.data = data;
    w.en = en;
    w.last = last;
    ins.writes_left++;
    return w;
  endfunction

  // writer of one group only
  function automatic instr_c one_group_writer(int reg_num, int group);
    instr_c ins;
    ins = new_instr(K_ALU, 0, 0, (group + 1) * DBYTES);
    ins.vstart = group * DBYTES;
    ins.vd_en = 1;
    ins.vd_reg = reg_num;
    ins.en_full_pct = 100;
    ins.spec = 1;
    return ins;
  endfunction

  task automatic wait_closed(instr_c ins, int group, string what);
    phase = what;
    for (int left = undo_wait_limit; !ins.closed.exists(group); left--) begin
      if (left == 0) undo_stop($sformatf("group %0d of tag %0d not closed", group, ins.tag));
      tick(1);
    end
  endtask

  task automatic wait_taken(instr_c ins, string what);
    phase = what;
    for (int left = undo_wait_limit; ins.seq < 0; left--) begin
      if (left == 0) undo_stop("instruction not issued");
      tick(1);
    end
  endtask

  // Kills or faults the target, then waits for rollback done.
  task automatic undo_kill(instr_c target, bit fault, int index, string what);
    int rollbacks;
    phase = what;
    rollbacks = env.core.rb_count;
    env.core.request_kill(target, fault, index);
    while (env.core.kill_pending() || env.core.kill_wait_rb) tick(1);
    if (env.core.rb_count == rollbacks)
      undo_stop($sformatf("the %s of tag %0d was withdrawn", kill_word(fault), target.tag));
  endtask

  // until s_kill_ready is high again
  task automatic wait_drain(string what);
    phase = what;
    for (int left = undo_wait_limit; env.core.rb_open; left--) begin
      if (left == 0) undo_stop("the restore drain does not end");
      tick(1);
    end
  endtask

  // Single-group writers of one sub-log are held once it has fewer than
  // RES_BOUND(1) free entries, so a crowd is at most a sub-log deep.
  function automatic int crowd_size();
    int n;
    n = UNDO_SUB_DEPTH - res_bound(0) + 1;
    return (n < 8) ? n : 8;
  endfunction

  // words of one bank, or one word as many times
  function automatic void crowd_words(bit same, ref int words[$]);
    int bank;
    int size;
    size = crowd_size();
    words.delete();
    bank = bank_of(8, 0);
    for (int r = 0; r < 32 && words.size() < size; r++)
    for (int g = 0; g < WPR && words.size() < size; g++)
    if (same ? (r == 8 && g == 0) : bank_of(r, g) == bank) words.push_back(r * WPR + g);
    while (words.size() < size) words.push_back(words[0]);
  endfunction

  task automatic crowd_issue(bit same, ref instr_c list[$], ref int words[$]);
    instr_c ins;
    crowd_words(same, words);
    list.delete();
    env.core.hold_commit = 1;
    foreach (words[k]) begin
      ins = one_group_writer(words[k] / WPR, words[k] % WPR);
      list.push_back(ins);
      push(ins);
    end
    wait_issued();
    foreach (list[k]) wait_closed(list[k], words[k] % WPR, "crowded writers");
  endtask

  // TESTS
  // vluxei32.v v8, (a0), v8 at LMUL 4 faults at element 5 after a group
  // above it was written with data fetched through the old indices.
  task automatic test_s4_indexed_fault();
    instr_c load;
    instr_c again;
    int groups;
    int below;
    int above;
    undo_setup();
    groups = 4 * WPR;
    below  = 5 * 32 / DLEN;
    above  = below + 1;
    for (int round = 0; round < 2; round++) begin
      load = new_instr(K_LOAD, 2, 2, vlmax_of(2, 2));
      load.vd_en = 1;
      load.vd_reg = 8;
      load.vd_eew = 2;
      load.src_en[1] = 1;
      load.src_reg[1] = 8;
      load.src_eew[1] = 2;
      undo_manual(load);
      env.core.hold_commit = 1;
      push(load);
      wait_issued();

      // indices first, as the load unit fetches ahead
      for (int g = 0; g < groups; g++) env.rp[0].push_raw(load.tag, 1, g, 0);
      while (!env.rp[0].idle()) tick(1);
      env.ld.add(undo_item(load, above + round, rand_data(), all_en(), 1));
      wait_closed(load, above + round, "return above element 5");
      for (int g = 0; g <= below; g++) env.ld.add(undo_item(load, g, rand_data(), all_en(), 1));
      for (int g = 0; g <= below; g++) wait_closed(load, g, "returns below element 5");
      undo_kill(load, 1, 5, "fault at element 5");
      env.core.hold_commit = 0;
      check_state("the fault at element 5");

      // restart from vstart = 5, which must read the old indices
      again = load.copy();
      again.vstart = 5;
      undo_manual(again);
      env.core.hold_commit = 1;
      push(again);
      wait_issued();
      for (int g = below; g < groups; g++) env.rp[0].push_raw(again.tag, 1, g, 0);
      while (!env.rp[0].idle()) tick(1);
      for (int g = below; g < groups; g++)
      env.ld.add(undo_item(again, g, rand_data(), all_en(), 1));
      for (int g = below; g < groups; g++) wait_closed(again, g, "restart returns");
      undo_finish(again);
      env.core.hold_commit = 0;
      check_state("the restart from vstart 5");
    end
  endtask

  function automatic bit partly_written(instr_c ins);
    return ins.closed.num() != 0 && ins.closed.num() < ins.dhi - ins.dlo + 1;
  endfunction

  function automatic bit chain_part_way(instr_c load, instr_c compare, instr_c fma, int half);
    return load.closed.num() == half + 1 && partly_written(compare) && partly_written(fma);
  endfunction

  // The compare closes group 0 of v0 only once groups 0 to 7 of the load
  // are closed, so at least those come in before the fault.
  function automatic int lmul8_half(int groups);
    return (groups / 2 < 7) ? 7 : groups / 2;
  endfunction

  function automatic void sub_log_take(int reg_num, int groups, ref int room[16]);
    for (int j = 0; j < groups; j++) room[bank_of(reg_num + j / WPR, j % WPR) % UNDO_SUBS]--;
  endfunction

  // The FMA must issue behind the load and the compare with commits held,
  // so the three share the longest vl, in whole groups, that leaves the FMA
  // its RES_BOUND. Zero means no vl does.
  function automatic int lmul8_groups();
    int room[16];
    bit fits;
    for (int groups = 8 * WPR; groups > 0; groups--) begin
      foreach (room[s]) room[s] = UNDO_SUB_DEPTH;
      sub_log_take(8, groups, room);
      fits = log_fits(0, room);
      sub_log_take(0, (groups + 7) / 8, room);
      if (fits && log_fits(3, room) && groups >= lmul8_half(groups) + 2) return groups;
    end
    return 0;
  endfunction

  // The compare writes v0 from the load's v8 and the FMA takes v0 as its
  // mask. Groups above half of the load stay out until the fault.
  task automatic test_fault_lmul8();
    instr_c load;
    instr_c compare;
    instr_c fma;
    int groups;
    int vl;
    int half;
    int per_group;
    int index;
    undo_setup();
    per_group = DLEN / 8;
    groups = lmul8_groups();
    if (groups == 0)
      undo_stop($sformatf(
                "an LMUL 8 FMA needs RES_BOUND %0d of the %0d entries of a sub-log, which the load and the compare ahead of it leave no vl",
                res_bound(3),
                UNDO_SUB_DEPTH
                ));
    vl   = groups * per_group;
    half = lmul8_half(groups);
    $display("CHECK fault_lmul8 %s: vl %0d of %0d, %0d groups, fault after group %0d", cfg_name, vl,
             vlmax_of(0, 3), groups, half);
    for (int round = 0; round < 2; round++) begin
      load = mk_load(8, 0, 0, 3, vl);
      load.spec = 1;
      for (int g = 0; g < groups; g++) load.ld_group_lat[g] = (g <= half) ? 10 + 2 * g : 1000000;
      compare = mk_op(K_MASK, 0, 16, 8, 0, 3, vl);
      compare.vd_eew = 4;
      compare.spec = 1;
      fma = mk_op(K_FMA, 24, 16, 8, 0, 3, vl);
      fma.vm = 0;
      fma.spec = 1;
      env.core.hold_commit = 1;
      push(load);
      push(compare);
      push(fma);
      wait_issued();

      phase = "chained writers part-way";
      for (int left = undo_wait_limit; !chain_part_way(load, compare, fma, half); left--) begin
        if (left == 0)
          undo_stop($sformatf(
                    "chain did not reach the fault point: load %0d groups closed, compare %0d, FMA %0d",
                    load.closed.num(),
                    compare.closed.num(),
                    fma.closed.num()
                    ));
        tick(1);
      end
      index = (round == 0) ? (half + 1) * per_group : half * per_group + per_group / 2;
      undo_kill(load, 1, index, "fault of the LMUL 8 load");
      env.core.hold_commit = 0;
      check_state("the fault of the LMUL 8 load");

      load = env.core.restart(load, index);
      load.spec = 1;
      push(load);
      wait_idle("restart of the LMUL 8 load");
      check_state("the restart of the LMUL 8 load");
    end
  endtask

  // A speculative writer writes group 0 of v8 in two parts.
  task automatic test_same_group_twice();
    instr_c first;
    instr_c second;
    mask_t part;
    int per_group;
    undo_setup();
    per_group = DLEN / 8;
    for (int round = 0; round < 8; round++) begin
      env.core.hold_commit = 1;
      first = new_instr(K_ALU, 0, 0, DBYTES);
      first.vd_en = 1;
      first.vd_reg = 8;
      undo_manual(first);
      push(first);
      wait_issued();
      part = rand_en();
      env.wp[0].add(undo_item(first, 0, rand_data(), part, 0));
      env.wp[0].add(undo_item(first, 0, rand_data(), all_en() & ~part, 1));
      wait_closed(first, 0, "two writes of one group");
      case (round % 4)
        0: undo_kill(first, 0, 0, "kill of the writer");
        1, 2: begin
          second = first.copy();
          undo_manual(second);
          push(second);
          wait_issued();
          part = rand_en();
          env.wp[NW-1].add(undo_item(second, 0, rand_data(), part, 0));
          env.wp[NW-1].add(undo_item(second, 0, rand_data(), ~part & all_en(), 1));
          wait_closed(second, 0, "younger writes of the group");
          if (round % 4 == 1) begin
            undo_kill(first, 0, 0, "kill of both writers");
          end else begin
            undo_kill(second, 0, 0, "kill of the younger writer");
            undo_finish(first);
          end
        end
        default: undo_kill(first, 1, rnd_range(1, per_group - 1), "fault inside the group");
      endcase
      env.core.hold_commit = 0;
      check_state("the rollback of a group written twice");
    end
  endtask

  // Even rounds kill the younger writer and odd rounds the committing one.
  // The last two fault the younger writer, which the commit makes the
  // oldest uncommitted in the same cycle.
  task automatic test_kill_at_commit();
    instr_c older;
    instr_c younger;
    instr_c target;
    bit fault;
    undo_setup();
    for (int round = 0; round < 8; round++) begin
      env.core.hold_commit = 1;
      older = one_group_writer(8 + round % 4, round % WPR);
      younger = one_group_writer(16 + round % 4, 0);
      push(older);
      push(younger);
      wait_issued();
      wait_closed(older, round % WPR, "writers before the kill");
      wait_closed(younger, 0, "writers before the kill");
      fault = round >= 6;
      target = (round % 2 == 0 || fault) ? younger : older;
      env.core.cmt_force = older;
      undo_kill(target, fault, fault ? DBYTES / 2 : 0, "kill in the commit cycle");
      if (env.core.kill_cycle != env.core.cmt_cycle)
        undo_stop($sformatf(
                  "kill of tag %0d taken at cycle %0d, the commit of tag %0d at cycle %0d",
                  target.tag,
                  env.core.kill_cycle,
                  older.tag,
                  env.core.cmt_cycle
                  ));
      if (older.committed != (target == younger))
        fail($sformatf(
             "tag %0d committed %0d after a kill of tag %0d in its commit cycle",
             older.tag,
             older.committed,
             target.tag
             ));
      env.core.hold_commit = 0;
      check_state("a kill in the commit cycle");
    end
  endtask

  // vwadd.vv v2, v3, v5 at LMUL 1: the EMUL 2 destination v2-v3 overlaps
  // the source v3 in its highest-numbered part.
  task automatic test_widening_vstart();
    instr_c widen;
    instr_c again;
    int per_dest;
    int index;
    undo_setup();
    for (int sew = 0; sew <= ((ELEN == 64) ? 2 : 1); sew++) begin
      widen = new_instr(K_WIDEN, sew, 0, vlmax_of(sew, 0));
      widen.src_en[0] = 1;
      widen.src_reg[0] = 5;
      widen.src_en[1] = 1;
      widen.src_reg[1] = 3;
      widen.vd_en = 1;
      widen.vd_reg = 2;
      widen.vd_eew = sew + 1;
      undo_manual(widen);
      env.core.hold_commit = 1;
      push(widen);
      wait_issued();

      // both sources read, then v2 and the first group of v3 written
      for (int g = 0; g < WPR; g++) begin
        env.rp[0].push_raw(widen.tag, 1, g, 0);
        env.rp[1].push_raw(widen.tag, 0, g, 0);
      end
      while (!env.rp[0].idle() || !env.rp[1].idle()) tick(1);
      for (int g = 0; g <= WPR; g++)
      if (g < 2 || g == WPR) env.wp[g%NW].add(undo_item(widen, g, rand_data(), all_en(), 1));
      for (int g = 0; g <= WPR; g++)
      if (g < 2 || g == WPR) wait_closed(widen, g, "widening writes");

      // fault inside destination group 1, with v3 already overwritten
      per_dest = DLEN / (16 << sew);
      index = per_dest + per_dest / 2;
      undo_kill(widen, 1, index, "fault of the widening add");
      env.core.hold_commit = 0;
      check_state("the fault of the widening add");

      again = widen.copy();
      again.vstart = index;
      again.spec = 1;
      push(again);
      wait_idle("restart of the widening add");
      check_state("the restart of the widening add");
    end
  endtask

  // LOG FULL
  // free entries per sub-log after speculative loads of EMUL 2^emul at the
  // bases of writers first to last
  function automatic void log_room(int emul, int first, int last, int round, ref int room[16]);
    int regs;
    int groups;
    int base;
    regs   = (emul > 0) ? (1 << emul) : 1;
    groups = (emul >= 0) ? (WPR << emul) : (WPR >> (-emul));
    if (groups < 1) groups = 1;
    foreach (room[s]) room[s] = UNDO_SUB_DEPTH;
    for (int k = first; k <= last; k++) begin
      base = log_base(emul, k, round);
      for (int j = 0; j < groups; j++) room[bank_of(base+j/WPR, j%WPR)%UNDO_SUBS]--;
    end
  endfunction

  function automatic int log_base(int emul, int k, int round);
    int regs;
    regs = (emul > 0) ? (1 << emul) : 1;
    return ((k + round) * regs) % 32;
  endfunction

  function automatic bit log_fits(int emul, ref int room[16]);
    for (int s = 0; s < UNDO_SUBS; s++) if (room[s] < res_bound(emul)) return 0;
    return 1;
  endfunction

  // loads that issue with commits held before the ready rule holds the next
  function automatic int log_fit(int emul, int round);
    int room[16];
    for (int k = 0; k < 7; k++) begin
      log_room(emul, 0, k - 1, round, room);
      if (!log_fits(emul, room)) return k;
    end
    return 7;
  endfunction

  // The widest destination that a sub-log holds whole, and several of it
  // where the log has room for more than one.
  function automatic int log_emul();
    int groups;
    int regs;
    int pick;
    int fit;
    bit over;
    pick = 99;
    for (int emul = 3; emul >= -3; emul--) begin
      groups = (emul >= 0) ? (WPR << emul) : (WPR >> (-emul));
      if (groups < 1) groups = 1;
      regs = (emul > 0) ? (1 << emul) : 1;
      over = 0;
      for (int r = 0; r + regs <= 32; r += regs)
      if (sub_log_need(r, 0, groups - 1) > UNDO_SUB_DEPTH) over = 1;
      if (over) continue;
      fit = log_fit(emul, 0);
      if (fit >= 2 && fit <= 6) return emul;
      if (fit == 1 && pick == 99) pick = emul;
    end
    return pick;
  endfunction

  // Speculative loads with commits held fill the undo log, and the next one
  // is held with m_perf_iss_undo_stall until commits free enough entries.
  task automatic test_log_full();
    instr_c ins;
    instr_c held;
    instr_c loads[$];
    int room[16];
    int emul;
    int fit;
    int frees;
    int issued;
    int left;
    int never;
    int resends;
    longint held_cycles;
    longint stall_cycles;
    longint free_stalls;
    undo_setup();
    emul = log_emul();
    if (emul == 99) begin
      fail("no destination shape fills the undo log with one to six loads at this build");
      emul = 3;
    end
    for (int round = 0; round < 2 && emul != 99; round++) begin
      fit = log_fit(emul, round);
      env.core.hold_commit = 1;
      issued = env.core.iss_count;
      loads.delete();
      for (int k = 0; k <= fit; k++) begin
        ins = mk_load(log_base(emul, k, round), 0, 0, emul, vlmax_of(0, emul));
        ins.spec = 1;
        loads.push_back(ins);
        push(ins);
      end
      held = ins;
      tick(200);
      held_cycles  = env.st_iss_held;
      stall_cycles = env.st_iss_held_undo;
      free_stalls  = env.st_undo_free;
      tick(50);
      held_cycles  = env.st_iss_held - held_cycles;
      stall_cycles = env.st_iss_held_undo - stall_cycles;
      free_stalls  = env.st_undo_free - free_stalls;
      $display(
          "CHECK log_full %s: %0d of %0d EMUL 2^%0d loads issued with commits held, %0d fit under RES_BOUND %0d of %0d entries, issue held %0d of 50 cycles with %0d stall pulses",
          cfg_name, env.core.iss_count - issued, fit + 1, emul, fit, res_bound(emul),
          UNDO_SUB_DEPTH, held_cycles, stall_cycles);
      if (env.core.iss_count - issued != fit)
        fail($sformatf(
             "%0d speculative EMUL 2^%0d loads issued with commits held, the ready rule lets %0d issue",
             env.core.iss_count - issued,
             emul,
             fit
             ));
      if (held_cycles != 50 || stall_cycles != held_cycles)
        fail($sformatf(
             "issue held %0d of 50 cycles by a full undo log, m_perf_iss_undo_stall in %0d",
             held_cycles,
             stall_cycles
             ));
      if (free_stalls != 0)
        fail($sformatf("m_perf_iss_undo_stall in %0d cycles with no issue held", free_stalls));

      // commits of the oldest loads free their entries
      frees = 1;
      while (frees < fit) begin
        log_room(emul, frees, fit - 1, round, room);
        if (log_fits(emul, room)) break;
        frees++;
      end
      for (int k = 0; k < frees && held.seq < 0; k++) begin
        env.core.cmt_force = loads[k];
        tick(1);
        left = (k == frees - 1) ? 200 : 20;
        while (held.seq < 0 && left > 0) begin
          tick(1);
          left--;
        end
        if (held.seq >= 0 && k < frees - 1)
          fail($sformatf(
               "the held load issued after %0d commits, %0d needed to free RES_BOUND %0d entries",
               k + 1,
               frees,
               res_bound(
                   emul
               )
               ));
      end
      if (held.seq < 0) fail($sformatf("%0d commits did not release the undo log", frees));
      else
        $display(
            "CHECK log_full %s: held load issued %0d cycles after commit %0d",
            cfg_name,
            held.issue_cycle - env.core.cmt_cycle,
            frees
        );
      env.core.hold_commit = 0;
      check_state("the undo log released");
    end

    // a destination that no sub-log can hold
    never = -1;
    for (int r = 24; r >= 0; r -= 8)
      if (sub_log_need(r, 0, 8 * WPR - 1) > UNDO_SUB_DEPTH) never = r;
    if (never < 0) begin
      fail($sformatf(
           "no destination needs more than the %0d entries of a sub-log at this build, so the ERR_UNDO refusal is not reached",
           UNDO_SUB_DEPTH
           ));
      return;
    end
    env.core.fault_en = 1;
    env.core.fault_pct = 0;
    resends = env.core.resend_count;
    for (int round = 0; round < 4; round++) begin
      env.core.trap_pct = (round < 2) ? 0 : 100;
      push(mk_load(never, 0, 0, 3, vlmax_of(0, 3)));
      wait_idle("ERR_UNDO refusal and resend");
    end
    env.core.fault_en = 0;
    if (env.core.resend_count - resends < 4)
      fail($sformatf(
           "%0d of 4 loads refused with ERR_UNDO were sent again", env.core.resend_count - resends
           ));
    check_state("the loads sent without the flag");
  endtask

  // Single-group writers in one bank, as many as the sub-log takes, are
  // killed from the oldest. Where that is one writer, the widest destination
  // that fits is written whole and killed as well.
  task automatic test_crowded_rollback();
    instr_c list[$];
    int words[$];
    instr_c wide;
    int emul;
    int groups;
    int rounds;
    int resume;
    string what;
    undo_setup();
    rounds = (crowd_size() < 8) ? 6 : 4;
    for (int round = 0; round < rounds; round++) begin
      if (round < 4) begin
        crowd_issue(round % 2, list, words);
        undo_kill(list[0], 0, 0, "kill of the crowded writers");
        groups = list.size();
      end else begin
        emul = -3;
        for (int e = 3; e >= -3 && emul == -3; e--)
        if (res_bound(e) >= sub_log_need(0, 0, ((e >= 0) ? (WPR << e) : (WPR >> (-e))) - 1))
          emul = e;
        groups = (emul >= 0) ? (WPR << emul) : (WPR >> (-emul));
        if (groups < 1) groups = 1;
        env.core.hold_commit = 1;
        wide = mk_load(0, 0, 0, emul, vlmax_of(0, emul));
        wide.spec = 1;
        wide.en_full_pct = 100;
        push(wide);
        wait_issued();
        for (int g = 0; g < groups; g++) wait_closed(wide, g, "widest speculative writer");
        undo_kill(wide, 0, 0, "kill of the widest writer");
      end

      // issue resume
      for (int left = undo_wait_limit; !env.in_iss_ready && left > 0; left--) tick(1);
      resume = env.in_iss_ready ? now - env.core.kill_cycle : -1;
      wait_drain("crowded drain");
      if (round >= 4) what = $sformatf("%0d groups of one writer from v0", groups);
      else if (round % 2) what = $sformatf("one word written by %0d writers", groups);
      else what = $sformatf("%0d words of bank %0d", groups, bank_of(8, 0));
      $display(
          "PERF crowded_rollback %s: %s, live entries %0d, bound %0.3f cycles, rollback done after %0d cycles, drain %0d cycles, last restore write after %0d cycles (%s the bound), issue ready after %0d cycles",
          cfg_name, what, env.core.kill_live, env.core.limit_last, env.core.rb_last,
          env.core.drain_last, env.core.finish_last,
          (env.core.finish_last <= env.core.limit_last) ? string'("within") : string'("beyond"),
          resume);
      if (env.core.kill_live != groups)
        fail($sformatf(
             "the killed writers handed over %0d groups, not %0d", env.core.kill_live, groups));
      env.core.hold_commit = 0;
      check_state("the crowded rollback");
    end
  endtask

  // ROLLBACK BOUND
  // words of one bank, group 0 of every register first
  function automatic void bank_words(int bank, int count, ref int words[$]);
    words.delete();
    for (int g = 0; g < WPR && words.size() < count; g++)
    for (int r = 0; r < 32 && words.size() < count; r++)
    if (bank_of(r, g) == bank) words.push_back(r * WPR + g);
  endfunction

  function automatic int busiest_bank(ref int load[16]);
    int most;
    most = 0;
    foreach (load[b]) if (load[b] > most) most = load[b];
    return most;
  endfunction

  // Whole registers, each the one that leaves the busiest bank least busy,
  // while every sub-log still has RES_BOUND(1) free for the next issue.
  function automatic void spread_regs(int count, ref int regs[$], ref int load[16]);
    int room[16];
    bit used[32];
    int best;
    int best_peak;
    int peak;
    regs.delete();
    foreach (load[b]) load[b] = 0;
    foreach (room[s]) room[s] = UNDO_SUB_DEPTH;
    foreach (used[r]) used[r] = 0;
    while (regs.size() < count && log_fits(0, room)) begin
      best = -1;
      best_peak = 0;
      for (int r = 0; r < 32; r++) begin
        if (used[r]) continue;
        for (int g = 0; g < WPR; g++) load[bank_of(r, g)]++;
        peak = busiest_bank(load);
        for (int g = 0; g < WPR; g++) load[bank_of(r, g)]--;
        if (best < 0 || peak < best_peak) begin
          best = r;
          best_peak = peak;
        end
      end
      used[best] = 1;
      regs.push_back(best);
      for (int g = 0; g < WPR; g++) begin
        load[bank_of(best, g)]++;
        room[bank_of(best, g) % UNDO_SUBS]--;
      end
    end
  endfunction

  function automatic instr_c register_writer(int reg_num);
    instr_c ins;
    ins = new_instr(K_ALU, 0, 0, vlmax_of(0, 0));
    ins.vd_en = 1;
    ins.vd_reg = reg_num;
    ins.en_full_pct = 100;
    ins.spec = 1;
    return ins;
  endfunction

  // Speculative writers are killed from the oldest once every closing write
  // is accepted and its save has landed, and each rollback must write its
  // last restore within live entries / BANKS + 6 cycles of the kill. Rounds
  // 0 and 1 crowd bank 0 with five writers and with as many as its sub-log
  // takes; round 2 spreads whole registers over the banks. A reader issued
  // right behind rollback done must not be granted before the last drain
  // pulse.
  task automatic test_rollback_bound(int first_round, int last_round);
    instr_c list[$];
    instr_c reader;
    int words[$];
    int regs[$];
    int load[16];
    int groups;
    int first;
    int grant;
    int drain_end;
    string what;
    undo_setup();
    for (int round = first_round; round <= last_round; round++) begin
      if (round == 1 && crowd_size() <= 5) continue;
      list.delete();
      if (round < 2) begin
        bank_words(0, (round == 1 || crowd_size() < 5) ? crowd_size() : 5, words);
        foreach (words[k]) list.push_back(one_group_writer(words[k] / WPR, words[k] % WPR));
        groups = list.size();
        what = $sformatf("%0d single-group writers of bank 0", groups);
      end else begin
        spread_regs(8, regs, load);
        foreach (regs[k]) list.push_back(register_writer(regs[k]));
        groups = list.size() * WPR;
        what = $sformatf("%0d whole-register writers, at most %0d words in one bank", list.size(),
                         busiest_bank(load));
      end
      if (list.size() == 0) undo_stop($sformatf("round %0d has no writer", round));

      env.core.hold_commit = 1;
      foreach (list[k]) push(list[k]);
      wait_issued();
      foreach (list[k])
      for (int g = list[k].dlo; g <= list[k].dhi; g++) wait_closed(list[k], g, "writers");

      // With no read traffic the saves land within a few cycles.
      tick(16);
      reader = mk_read(list[0].vd_reg, 0, 0, 0, vlmax_of(0, 0));
      reader.spec = 1;
      env.core.prog.push_back(reader);
      env.core.fast = 1;
      undo_kill(list[0], 0, 0, "kill of the oldest writer");
      wait_drain("restore drain");
      drain_end = env.core.drain_end;

      // reader behind the drain
      wait_taken(reader, "reader behind the rollback");
      first = reader.lo[1];
      phase = "read behind the drain";
      for (int left = undo_wait_limit; !reader.granted.exists(65536 + first); left--) begin
        if (left == 0) undo_stop("the read behind the rollback was not granted");
        tick(1);
      end
      grant = reader.granted[65536+first];

      $display(
          "PERF rollback_bound %s: %s, live entries %0d, rollback done after %0d cycles, drain %0d cycles, last restore write after %0d cycles, s_kill_ready after %0d cycles, bound %0.3f cycles, margin %0.3f, reader issued after %0d and granted after %0d cycles",
          cfg_name, what, env.core.kill_live, env.core.rb_last, env.core.drain_last,
          env.core.finish_last, env.core.ready_last, env.core.limit_last,
          env.core.limit_last - env.core.finish_last, reader.issue_cycle - env.core.kill_cycle,
          grant - env.core.kill_cycle);
      if (env.core.kill_live != groups)
        fail($sformatf("%s: the model counts %0d live entries, not %0d", what, env.core.kill_live,
                       groups));
      if (env.core.finish_last > env.core.limit_last)
        fail($sformatf(
             "%s: last restore write %0d cycles after the kill, past %0d live entries / %0d banks + 6 = %0.3f",
             what,
             env.core.finish_last,
             env.core.kill_live,
             BANKS,
             env.core.limit_last
             ));
      if (drain_end < 0)
        fail($sformatf("%s: no m_perf_drain pulse for %0d restores", what, groups));
      else if (reader.issue_cycle <= drain_end && grant <= drain_end)
        fail($sformatf(
             "%s: reader issued at cycle %0d during the drain granted at cycle %0d, before the last drain pulse at cycle %0d",
             what,
             reader.issue_cycle,
             grant,
             drain_end
             ));
      env.core.hold_commit = 0;
      check_state("the rollback");
    end
    if (env.core.drain_stray != 0)
      fail($sformatf("m_perf_drain high in %0d cycles with no rollback open", env.core.drain_stray));
  endtask

  task automatic test_tag_reuse();
    instr_c load;
    instr_c reader;
    instr_c next;
    instr_c list[$];
    int tag;
    undo_setup();

    // right after a kill, the killed tag goes out again
    for (int round = 0; round < 4; round++) begin
      env.core.hold_commit = 1;
      load = mk_load(8, 0, 0, 0, vlmax_of(0, 0));
      load.spec = 1;
      reader = mk_read(8, 0, 0, 0, vlmax_of(0, 0));
      reader.spec = 1;
      push(load);
      push(reader);
      wait_issued();
      for (int g = 0; g < WPR; g++) wait_closed(load, g, "load before the kill");
      tag = load.tag;
      next = (round % 2) ? one_group_writer(8, round % WPR) : mk_read(8, 0, 0, 0, vlmax_of(0, 0));
      next.spec = 1;
      env.core.prog.push_back(next);
      env.core.fast = 1;
      undo_kill(load, 0, 0, "kill before the reuse");
      wait_taken(next, "issue after the kill");
      $display("CHECK tag_reuse %s: tag %0d issued again %0d cycles after rollback done", cfg_name,
               next.tag, next.issue_cycle - env.core.kill_cycle - env.core.rb_last);
      if (next.tag != tag)
        fail($sformatf("the issue after the kill of tag %0d took tag %0d", tag, next.tag));
      if (round % 2) begin
        wait_closed(next, round % WPR, "writer at the reused tag");
        undo_kill(next, 0, 0, "kill of the reused tag");
      end
      env.core.hold_commit = 0;
      check_state("reuse after a kill");
    end

    // right after a retire, the ninth issue takes the freed slot
    for (int round = 0; round < 2; round++) begin
      env.core.hold_commit = 1;
      list.delete();
      for (int k = 0; k < 8; k++) begin
        list.push_back(one_group_writer(16 + k, round % WPR));
        push(list[k]);
      end
      wait_issued();
      foreach (list[k]) wait_closed(list[k], round % WPR, "eight writers in flight");
      next = round ? one_group_writer(16, round % WPR) : mk_read(16, 0, 0, 0, vlmax_of(0, 0));
      next.spec = 1;
      env.core.prog.push_back(next);
      env.core.fast = 1;
      tick(20);
      if (next.seq >= 0)
        fail($sformatf("a ninth instruction issued with eight in flight, tag %0d", next.tag));
      env.core.cmt_force = list[0];
      wait_taken(next, "issue after the retire");
      $display("CHECK tag_reuse %s: tag %0d issued again %0d cycles after its commit", cfg_name,
               next.tag, next.issue_cycle - env.core.cmt_cycle);
      if (next.tag != list[0].tag)
        fail($sformatf("the issue after the retire of tag %0d took tag %0d", list[0].tag, next.tag
             ));
      env.core.hold_commit = 0;
      check_state("reuse after a retire");
    end

    // A fault keeps a return that may still sit in the block, and the
    // reused tag is killed at once. The kept elements must stay.
    for (int round = 0; round < 2; round++) begin
      env.core.hold_commit = 1;
      load = mk_load(8, 0, 0, 0, vlmax_of(0, 0));
      load.spec = 1;
      load.en_full_pct = 100;
      for (int g = 0; g < WPR; g++) load.ld_group_lat[g] = (g == 0) ? 10 : 1000000;
      push(load);
      wait_issued();
      wait_closed(load, 0, "kept return");
      tag  = load.tag;
      next = one_group_writer(8, 0);
      env.core.prog.push_back(next);
      env.core.fast = 1;
      undo_kill(load, 1, DBYTES, "fault above the kept return");
      wait_taken(next, "issue after the fault");
      if (next.tag != tag)
        fail($sformatf("the issue after the fault of tag %0d took tag %0d", tag, next.tag));
      wait_closed(next, 0, "writer at the reused tag");
      undo_kill(next, 0, 0, "kill of the reused tag");
      env.core.hold_commit = 0;
      check_state("a kill of the tag reused after a fault");
    end
  endtask

  // Reset falls in the cycle after the kill handshake, a cycle later, at
  // the first cycle of the drain, and two cycles into it.
  task automatic test_rollback_reset();
    instr_c list[$];
    int words[$];
    instr_c first;
    instr_c writer;
    longint bytes_at_start;
    int left;
    int spare;
    bit ended;
    undo_setup();
    for (int round = 0; round < 4; round++) begin
      tick(300);
      crowd_issue(0, list, words);
      env.core.request_kill(list[0], 0, 0);
      phase = "kill before the reset";
      left  = undo_wait_limit;
      while (!(s_kill_valid && s_kill_ready)) begin
        tick(1);
        left--;
        if (left == 0) undo_stop("kill not taken");
      end
      ended = 0;
      if (round < 2) begin
        if (round == 1) begin
          tick(1);
          ended = m_rb_valid;
        end
      end else begin
        phase = "drain before the reset";
        left  = undo_wait_limit;
        while (!m_perf_drain) begin
          tick(1);
          left--;
          if (left == 0) undo_stop("no restore drain after the kill");
        end
        if (round == 3) begin
          tick(2);
          ended = !m_perf_drain;
        end
      end
      if (ended)
        fail($sformatf(
             "the %s ended before the reset of round %0d",
             (round < 2) ? string'("rollback") : string'("drain"),
             round
             ));
      env.reset(2);
      env.core.hold_commit = 0;
      tick(1);

      // an issue in the first cycle after reset, its read next
      spare = 0;
      foreach (words[k]) if (words[k] / WPR == spare) spare = words[k] / WPR + 1;
      env.core.prog.delete();
      first = mk_read(spare, 0, 0, 0, vlmax_of(0, 0));
      first.spec = 1;
      first.intent = 0;
      writer = one_group_writer(words[0] / WPR, words[0] % WPR);
      env.core.prog.push_back(first);
      env.core.prog.push_back(writer);
      env.core.fast = 1;
      env.sq_store.rp[0].fast = 1;
      bytes_at_start = known_total();
      while (env.rst_pending != 0 || !rst_n) tick(1);
      wait_idle("access after the reset");
      if (first.tag != 0) fail($sformatf("the first issue after reset took tag %0d", first.tag));
      if (known_total() == bytes_at_start) fail("the read after the reset compared no byte");
      init_regs();
    end
  endtask

  task automatic test_random_spec();
    int n;
    int idle;
    n = default_count();

    // At the narrow build every destination of more than one group per
    // sub-log is refused, killed and sent again, so fewer instructions fit
    // in the run time.
    if (cfg_name == "narrow") n = 1500;
    void'($value$plusargs("n=%d", n));
    idle = 15;
    void'($value$plusargs("idle=%d", idle));
    undo_init_regs();
    env.set_idle(idle, idle, idle);
    env.core.kill_en = 1;
    env.core.fault_en = 1;
    env.core.fault_pct = 2;
    env.core.restart_faults = 1;
    env.core.probe_after_rb = 1;
    for (int i = 0; i < n; i++) push(gen_random(pick_kind(), 3));
    wait_idle("random speculative traffic");
    env.core.kill_en = 0;
    env.core.fault_en = 0;
    env.core.probe_after_rb = 0;
    $display("CHECK random_spec %s: %0d kills, %0d faults, %0d rollbacks, %0d withdrawn", cfg_name,
             env.core.kill_count, env.core.fault_count, env.core.rb_count, env.core.kill_withdrawn);
    if (env.core.kill_count == 0 || env.core.fault_count == 0)
      fail("random speculative traffic took no kill or no fault");

    // issue-ready check exercised
    $display("CHECK random_spec %s: issue ready checked against the undo room in %0d cycles",
             cfg_name, env.room_checked);
    if (env.room_checked == 0) fail("the issue-ready check saw no cycle with room and a free slot");
  endtask

  // Kills and faults the block must refuse with ERR_KILL, changing nothing.
  task automatic test_kill_errors();
    instr_c plain;
    instr_c reader;
    int refused;
    int tags[4];
    bit faults[4];
    undo_setup();
    for (int round = 0; round < 2; round++) begin
      env.core.hold_commit = 1;
      plain = one_group_writer(8, round % WPR);
      plain.spec = 0;
      reader = mk_read(8, 0, 0, 0, vlmax_of(0, 0));
      reader.spec = 1;
      push(plain);
      push(reader);
      wait_issued();
      wait_closed(plain, round % WPR, "non-speculative writer");
      refused = env.core.refused_kills;
      tags = '{plain.tag, plain.tag, (reader.tag + 3) % 8, reader.tag};
      faults = '{0, 1, 0, 1};
      foreach (tags[k]) begin
        phase = "refused kills";
        env.core.raw_kill(tags[k], faults[k], 0, ERR_KILL);
        while (env.core.kill_pending()) tick(1);
      end
      if (env.core.refused_kills - refused != 4)
        fail($sformatf("%0d of 4 kills refused", env.core.refused_kills - refused));
      env.core.hold_commit = 0;
      wait_idle("after the refused kills");
      env.core.raw_kill(plain.tag, 0, 0, ERR_KILL);
      while (env.core.kill_pending()) tick(1);
      check_state("refused kills");
    end

    // faults of the oldest uncommitted tag at an element out of range
    for (int round = 0; round < 2; round++) begin
      env.core.hold_commit = 1;
      if (round == 0) begin
        plain = one_group_writer(8, 0);
      end else begin
        plain = mk_op(K_MASK, 4, 16, 24, 0, 0, vlmax_of(0, 0));
        plain.vd_eew = 4;
        plain.spec = 1;
      end
      push(plain);
      wait_issued();
      for (int g = plain.dlo; g <= plain.dhi; g++)
      wait_closed(plain, g, "writer before the faults");
      refused = env.core.refused_kills;
      phase   = "refused faults";
      env.core.raw_kill(plain.tag, 1, plain.vl, ERR_KILL);
      while (env.core.kill_pending()) tick(1);
      env.core.raw_kill(plain.tag, 1, (round == 0) ? plain.vl + 1 : 4, ERR_KILL);
      while (env.core.kill_pending()) tick(1);
      if (env.core.refused_kills - refused != 2)
        fail($sformatf("%0d of 2 faults out of range refused", env.core.refused_kills - refused));
      env.core.hold_commit = 0;
      check_state("faults out of range");
    end
  endtask
