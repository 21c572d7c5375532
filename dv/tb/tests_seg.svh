  // SEGMENT TESTS

  int seg_wait_limit = 3000;

  function automatic instr_c seg_load(int vd, int eew, int sew, int lmul_log2, int vl, int nf);
    instr_c ins;
    ins = mk_load(vd, eew, sew, lmul_log2, vl);
    ins.nf = nf;
    return ins;
  endfunction

  function automatic instr_c seg_store(int vs3, int eew, int sew, int lmul_log2, int vl, int nf);
    instr_c ins;
    ins = mk_store(vs3, eew, sew, lmul_log2, vl);
    ins.nf = nf;
    return ins;
  endfunction

  // registers of one field at the vtype and EEW
  function automatic int seg_regs(int sew, int eew, int lmul_log2);
    return emul_regs(lmul_log2 + eew - sew);
  endfunction

  // A segment load, a segment store of the same registers and an ordinary
  // reader of every field, at the vtype given. The store and the readers
  // chain on the load field by field.
  task automatic seg_round(int nf, int sew, int eew, int lmul_log2, int body);
    instr_c ld;
    instr_c st;
    instr_c rd;
    int regs;
    int base;
    int vl;
    int vstart;
    regs = seg_regs(sew, eew, lmul_log2);
    base = seg_reg(lmul_log2 + eew - sew, nf);
    vl = vlmax_of(sew, lmul_log2);
    vstart = 0;
    if (body == 1) begin
      vl = rnd_range(1, vl);
      if (chance(50)) vstart = rnd_range(0, vl - 1);
    end else if (body == 2) begin
      vstart = vl;
    end
    ld = seg_load(base, eew, sew, lmul_log2, vl, nf);
    ld.vstart = vstart;
    st = seg_store(base, eew, sew, lmul_log2, vl, nf);
    st.vstart = vstart;
    push(ld);
    push(st);
    for (int f = 0; f < nf; f++) begin
      rd = mk_read(base + f * regs, eew, sew, lmul_log2, vl);
      rd.vstart = vstart;
      push(rd);
    end
  endtask

  // a vtype at which EEW gives the EMUL 2^emul_log2, -1 in sew when none does
  function automatic void seg_vtype(int emul_log2, output int sew, output int eew,
                                    output int lmul_log2);
    int maxs;
    maxs = (cfg_elen == 64) ? 3 : 2;
    for (int tries = 0; tries < 100; tries++) begin
      sew = rnd_range(0, maxs);
      eew = rnd_range(0, maxs);
      lmul_log2 = emul_log2 - eew + sew;
      if (lmul_log2 < -3 || lmul_log2 > 3) continue;
      if ((8 << sew) > (cfg_elen >> ((lmul_log2 < 0) ? -lmul_log2 : 0))) continue;
      if (vlmax_of(sew, lmul_log2) < 1) continue;
      return;
    end
    sew = -1;
  endfunction

  // TESTS
  // nf 2, 3 and 8 at EMUL 1, over whole, partial and empty bodies
  task automatic test_seg_fields();
    int nfs[3] = '{2, 3, 8};
    int sew;
    int eew;
    int lmul_log2;
    init_regs();
    env.set_idle(5, 5, 5);
    foreach (nfs[n]) begin
      for (int round = 0; round < 8; round++) begin
        seg_vtype(0, sew, eew, lmul_log2);
        if (sew < 0) fail("seg_fields: no vtype gives EMUL 1");
        else seg_round(nfs[n], sew, eew, lmul_log2, (round == 7) ? 2 : round % 2);
      end
      wait_idle($sformatf("segment fields, nf %0d", nfs[n]));
    end
  endtask

  // nf 2 at EMUL 4, the widest a segment of two fields can take, then nf 3
  // and 4 at EMUL 2
  task automatic test_seg_emul4();
    int sew;
    int eew;
    int lmul_log2;
    int emul;
    init_regs();
    env.set_idle(5, 5, 5);
    for (int round = 0; round < 10; round++) begin
      emul = (round < 6) ? 2 : 1;
      seg_vtype(emul, sew, eew, lmul_log2);
      if (sew < 0) fail($sformatf("seg_emul4: no vtype gives EMUL %0d", 1 << emul));
      else seg_round((round < 6) ? 2 : 3 + round % 2, sew, eew, lmul_log2, round % 2);
      if (round % 4 == 3) wait_idle("segments at EMUL 2 and 4");
    end
    wait_idle("segments at EMUL 2 and 4");
  endtask

  // EMUL 1/2 to 1/8: one register a field, most of it outside the body
  task automatic test_seg_fraction();
    int sew;
    int eew;
    int lmul_log2;
    init_regs();
    env.set_idle(5, 5, 5);
    for (int round = 0; round < 12; round++) begin
      // EMUL 1/8 needs ELEN 64, since LMUL is at least SEW / ELEN
      seg_vtype(-1 - round % 3, sew, eew, lmul_log2);
      if (sew < 0) continue;
      seg_round(rnd_range(2, 8), sew, eew, lmul_log2, (round / 3) % 2);
    end
    wait_idle("segments at a fractional EMUL");
  endtask

  // A segment load at EEW 32 faults at element i while a younger reader of
  // field 1 chains on it. Every group holding elements below i is closed in
  // every field, and field 1 has also returned the group above, which the
  // fault must restore. The load then restarts from vstart = i.
  task automatic test_seg_fault();
    instr_c load;
    instr_c reader;
    instr_c again;
    int nf;
    int vl;
    int per_group;
    int gi;
    int index;
    undo_setup();
    vl = vlmax_of(2, 0);
    per_group = DLEN / 32;
    gi = WPR / 2;
    for (int round = 0; round < 4; round++) begin
      nf = 2 + round % 2;
      index = gi * per_group + ((round == 3) ? 0 : 1 + round % (per_group - 1));
      load = seg_load(8, 2, 2, 0, vl, nf);
      undo_manual(load);
      reader = mk_read(9, 2, 2, 0, vl);
      reader.spec = 1;
      env.core.hold_commit = 1;
      push(load);
      push(reader);
      wait_issued();

      // returns below i in every field, and above it in field 1
      for (int f = nf - 1; f >= 0; f--)
      for (int g = 0; g <= gi; g++)
      if (g < gi || index % per_group != 0)
        env.ld.add(undo_item(load, f * WPR + g, rand_data(), rand_en(), 1));
      if (gi + 1 < WPR) env.ld.add(undo_item(load, WPR + gi + 1, rand_data(), all_en(), 1));
      for (int f = 0; f < nf; f++)
      for (int g = 0; g < gi; g++) wait_closed(load, f * WPR + g, "returns below the fault");
      if (gi + 1 < WPR) wait_closed(load, WPR + gi + 1, "return above the fault");
      phase = "reader of field 1";
      for (int left = seg_wait_limit; !reader.granted.exists(1 * 65536 + 0); left--) begin
        if (left == 0) undo_stop("the reader of field 1 was not granted");
        tick(1);
      end
      undo_kill(load, 1, index, "fault at a segment");
      if (!reader.killed) fail("seg_fault: the reader of field 1 outlived the fault");
      env.core.hold_commit = 0;
      check_state("the segment fault");

      // restart from vstart = i
      again = load.copy();
      again.vstart = index;
      undo_manual(again);
      env.core.hold_commit = 1;
      push(again);
      wait_issued();
      for (int f = 0; f < nf; f++)
      for (int g = gi; g < WPR; g++)
      env.ld.add(undo_item(again, f * WPR + g, rand_data(), all_en(), 1));
      for (int f = 0; f < nf; f++)
      for (int g = gi; g < WPR; g++) wait_closed(again, f * WPR + g, "restart returns");
      undo_finish(again);
      env.core.hold_commit = 0;
      check_state("the segment restart");
    end
  endtask

  // A segment store has read group 0 of both fields. A younger write to
  // group 0 of field 1 must wait, by the whole-operand WAR rule, until the
  // store has read to its end, while one to group 0 of field 0 may go.
  task automatic test_seg_war();
    instr_c store;
    instr_c low;
    instr_c high;
    init_regs();
    env.set_idle(0, 0, 0);
    for (int round = 0; round < 2; round++) begin
      store = seg_store(8, 0, 0, 0, vlmax_of(0, 0), 2);
      store.manual = 1;
      store.spec = 1;
      store.intent = 0;
      store.reads_left = 1;
      push(store);
      wait_issued();
      env.rp[0].push_raw(store.tag, 2, 0, 0);
      env.rp[0].push_raw(store.tag, 2, WPR, 0);
      while (!env.rp[0].idle()) tick(1);

      low = one_group_writer(8, 0);
      high = one_group_writer(9, 0);
      push((round == 0) ? low : high);
      push((round == 0) ? high : low);
      wait_issued();
      phase = "write below the store's next group";
      for (int left = seg_wait_limit; !low.closed.exists(0); left--) begin
        if (left == 0) undo_stop("seg_war: a write below the segment store's next group never went");
        tick(1);
      end
      tick(40);
      if (high.closed.exists(0))
        fail("seg_war: a write to a read group of field 1 was accepted before the store read to its end");

      for (int g = 1; g < WPR; g++) begin
        env.rp[0].push_raw(store.tag, 2, g, 0);
        env.rp[0].push_raw(store.tag, 2, WPR + g, 0);
      end
      while (!env.rp[0].idle()) tick(1);
      store.reads_left = 0;
      store.finished = 1;
      wait_idle("writes behind a segment store");
    end
  endtask

  // A kill in mid-segment: field 1 of the load has returned nothing while
  // fields 0 and 2 have, and a segment store chains on it. The first rounds
  // kill the load, the others only the store, which has read part of a
  // segment.
  task automatic test_seg_kill();
    instr_c load;
    instr_c store;
    instr_c reader;
    int vl;
    undo_setup();
    vl = vlmax_of(0, 0);
    for (int round = 0; round < 4; round++) begin
      load = seg_load(16, 0, 0, 0, vl, 3);
      undo_manual(load);
      store = seg_store(16, 0, 0, 0, vl, 3);
      store.spec = 1;
      reader = mk_read(17, 0, 0, 0, vl);
      reader.spec = 1;
      env.core.hold_commit = 1;
      push(load);
      push(store);
      push(reader);
      wait_issued();
      for (int g = 0; g < WPR; g++) env.ld.add(undo_item(load, g, rand_data(), rand_en(), 1));
      env.ld.add(undo_item(load, 2 * WPR, rand_data(), all_en(), 1));
      for (int g = 0; g < WPR; g++) wait_closed(load, g, "field 0");
      wait_closed(load, 2 * WPR, "field 2");
      phase = "segment store";
      for (int left = seg_wait_limit; !store.granted.exists(2 * 65536 + 0); left--) begin
        if (left == 0) undo_stop("the segment store read nothing");
        tick(1);
      end
      tick(4);
      if (store.granted.exists(2 * 65536 + WPR))
        fail("seg_kill: the store read field 1 before the load closed it");
      if (round < 2) begin
        undo_kill(load, 0, 0, "kill of the segment load");
        if (!store.killed || !reader.killed) fail("seg_kill: a younger instruction outlived the kill");
      end else begin
        undo_kill(store, 0, 0, "kill of the segment store");
        for (int g = 0; g < WPR; g++) env.ld.add(undo_item(load, WPR + g, rand_data(), all_en(), 1));
        for (int g = 1; g < WPR; g++) env.ld.add(undo_item(load, 2 * WPR + g, rand_data(), all_en(), 1));
        for (int g = 0; g < 3 * WPR; g++) wait_closed(load, g, "rest of the segment load");
        undo_finish(load);
      end
      env.core.hold_commit = 0;
      check_state("the kill in mid-segment");
    end
  endtask

  // every issue refusal of a segment operand, then the group errors of the
  // ports at a body of groups 1 up
  task automatic test_seg_errors();
    instr_c x;
    instr_c m;
    instr_c s;
    int v8;
    int notin;
    init_regs();
    env.set_idle(0, 0, 0);
    v8 = vlmax_of(0, 0);

    // ISSUE ERRORS
    x = seg_load(8, 0, 0, 2, vlmax_of(0, 2), 3);
    issue_error(x, 3);
    x = seg_store(8, 0, 0, 1, vlmax_of(0, 1), 5);
    issue_error(x, 3);
    x = seg_load(10, 0, 0, 2, vlmax_of(0, 2), 2);
    issue_error(x, 4);
    x = seg_load(28, 0, 0, 0, v8, 5);
    issue_error(x, 4);
    x = seg_store(30, 0, 0, 0, v8, 3);
    issue_error(x, 4);
    x = new_instr(K_MVSX, 0, 0, v8);
    x.vd_en = 1;
    x.vd_elem0 = 1;
    x.vd_reg = 30;
    x.nf = 3;
    issue_error(x, 4);
    x = seg_load(8, 0, 0, 0, v8, 2);
    x.src_en[2] = 1;
    x.src_reg[2] = 16;
    issue_error(x, 10);
    x = seg_store(16, 0, 0, 0, v8, 2);
    x.src_xlane[2] = 1;
    issue_error(x, 10);
    x = seg_load(9, 0, 0, 1, vlmax_of(0, 1), 2);
    x.src_en[2] = 1;
    x.src_reg[2] = 16;
    issue_error(x, 4);
    x = seg_load(8, 0, 0, 0, v8 + 1, 8);
    issue_error(x, 5);
    wait_idle("segment issue errors");

    // PORT ERRORS
    // m writes and s reads two fields from group 1 of each, so group WPR
    // (group 0 of field 1) lies between the bodies and group 0 before them.
    m = seg_load(8, 0, 0, 0, v8, 2);
    m.vstart = DBYTES;
    m.manual = 1;
    m.spec = 1;
    m.intent = 0;
    s = seg_store(16, 0, 0, 0, v8, 2);
    s.vstart = DBYTES;
    s.manual = 1;
    s.spec = 1;
    s.intent = 0;
    env.core.hold_commit = 1;
    push(m);
    push(s);
    wait_issued();
    notin = (s.tag + 3) % 8;

    // reads, segment-first
    env.rp[0].push_raw(s.tag, 2, WPR, 12);
    env.rp[0].push_raw(s.tag, 2, 0, 11);
    for (int g = 1; g < WPR; g++) begin
      env.rp[0].push_raw(s.tag, 2, g, 0);
      if (g + 1 < WPR) env.rp[0].push_raw(s.tag, 2, g + 1, 12);
      env.rp[0].push_raw(s.tag, 2, WPR + g, 0);
    end
    env.rp[0].push_raw(s.tag, 2, 2 * WPR - 1, 11);
    env.rp[0].push_raw(s.tag, 2, 2 * WPR, 11);
    env.rp[0].push_raw(notin, 2, 1, 9);
    while (!env.rp[0].idle()) tick(1);

    // writes and load returns
    env.wp[0].add(raw_item(m.tag, WPR, 1, 13));
    env.wp[0].add(raw_item(m.tag, 0, 1, 11));
    env.wp[0].add(raw_item(m.tag, 2 * WPR, 1, 11));
    for (int p = 0; p < NW; p++) while (!env.wp[p].idle()) tick(1);
    env.ld.add(raw_item(m.tag, WPR, 1, 13));
    env.ld.add(raw_item(m.tag, 2 * WPR, 1, 11));
    env.ld.add(raw_item(m.tag, 0, 1, 11));
    for (int g = 1; g < WPR; g++) begin
      env.ld.add(undo_item(m, g, rand_data(), all_en(), 1));
      env.ld.add(undo_item(m, WPR + g, rand_data(), all_en(), 1));
    end
    while (!env.ld.idle()) tick(1);
    env.ld.add(raw_item(m.tag, WPR + 1, 1, 13));
    while (!env.ld.idle()) tick(1);
    tick(4);
    m.finished = 1;
    s.finished = 1;
    env.core.hold_commit = 0;
    wait_idle("segment port errors");
  endtask

  // The random mixes with a quarter of the loads and stores drawn as segment
  // operands, and a report of how many were taken.
  function automatic void seg_count_report(string test);
    $display("CHECK %s %s: %0d segment loads and stores issued", test, cfg_name, seg_issued);
    if (seg_issued == 0) fail($sformatf("%s: no segment load or store issued", test));
  endfunction

  task automatic test_random_seg();
    seg_pct = 25;
    test_random();
    seg_count_report("random_seg");
  endtask

  task automatic test_random_spec_seg();
    seg_pct = 25;
    test_random_spec();
    seg_count_report("random_spec_seg");
  endtask
