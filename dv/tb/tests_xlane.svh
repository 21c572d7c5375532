  // CROSS-LANE TESTS
  `include "dvr_tb_xlane.sv"

  int xl_wait_limit = 3000;

  task automatic xl_stop(string msg);
    fail(msg);
    $error("%s %s %0d stopped during %s", test_name, cfg_name, seed, phase);
    $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
  endtask

  // HELPERS
  // A manual instruction is read, written and finished by the test.
  task automatic xl_issue(instr_c ins);
    ins.manual = 1;
    ins.intent = 0;
    if (ins.spec < 0) ins.spec = 1;
    ins.reads_left = 1;
    push(ins);
    wait_issued();
    ins.bodies();
  endtask

  function automatic void xl_finish(instr_c ins);
    ins.reads_left = 0;
    ins.finished   = 1;
  endfunction

  function automatic instr_c xl_writer(int reg_num, int sew, int lmul_log2);
    instr_c ins;
    ins = new_instr(K_ALU, sew, lmul_log2, vlmax_of(sew, lmul_log2));
    ins.vd_en = 1;
    ins.vd_reg = reg_num;
    return ins;
  endfunction

  function automatic wr_item_c xl_item(instr_c ins, int group, data_t data, int avail);
    wr_item_c w;
    w = new;
    w.ins = ins;
    w.tag = ins.tag;
    w.group = group;
    w.data = data;
    w.en = all_en();
    w.last = 1;
    w.avail = avail;
    ins.writes_left++;
    return w;
  endfunction

  task automatic xl_wait_writes(instr_c ins, string what);
    phase = what;
    for (int left = xl_wait_limit; ins.writes_left != 0; left--) begin
      if (left == 0) xl_stop($sformatf("writes of tag %0d not accepted", ins.tag));
      tick(1);
    end
  endtask

  // closing writes of every destination group, in group order
  task automatic xl_write_dest(instr_c ins, data_t data[int], string what);
    for (int g = ins.dlo; g <= ins.dhi; g++)
      env.wp[g%NW].add(xl_item(ins, g, data.exists(g) ? data[g] : rand_data(), 0));
    xl_wait_writes(ins, what);
  endtask

  // every group of the ordinary sources through the read ports
  task automatic xl_read_sources(instr_c ins, string what);
    int port;
    port = 0;
    for (int o = 0; o < 4; o++) begin
      if (ins.hi[o] < ins.lo[o]) continue;
      for (int g = ins.lo[o]; g <= ins.hi[o]; g++) env.rp[port].push_raw(ins.tag, o, g, 0);
      port = (port + 1) % NR;
    end
    phase = what;
    for (int left = xl_wait_limit;; left--) begin
      bit busy;
      busy = 0;
      foreach (env.rp[p]) if (!env.rp[p].idle()) busy = 1;
      if (!busy) break;
      if (left == 0) xl_stop("ordinary source reads not done");
      tick(1);
    end
  endtask

  task automatic xl_wait(string what);
    phase = what;
    for (int left = xl_wait_limit * 4; !xl.idle(); left--) begin
      if (left == 0) xl_stop("cross-lane requests not done");
      tick(1);
    end
  endtask

  function automatic void xl_vtype(output int sew, output int lmul_log2);
    int maxs;
    maxs = (cfg_elen == 64) ? 3 : 2;
    for (int tries = 0; tries < 100; tries++) begin
      sew = rnd_range(0, maxs);
      lmul_log2 = rnd_range(-3, 3);
      if ((8 << sew) > (cfg_elen >> ((lmul_log2 < 0) ? -lmul_log2 : 0))) continue;
      if (vlmax_of(sew, lmul_log2) >= 1) return;
    end
    sew = 0;
    lmul_log2 = 0;
  endfunction

  // two register groups of EMUL 2^lmul_log2 that do not overlap, neither
  // of them v0 when the mask is used
  function automatic void xl_two_regs(int lmul_log2, bit no_v0, output int a, output int b);
    int n;
    bit clash;
    n = emul_regs(lmul_log2);
    do begin
      a = pick_reg(lmul_log2);
      b = pick_reg(lmul_log2);
      clash = overlap(a, n, b, n) || (no_v0 && (a == 0 || b == 0));
    end while (clash);
  endfunction

  function automatic int xl_held(xl_req_c r);
    return r.ready_at - r.offered_at + 1;
  endfunction

  // Let the last round's queued writes drain before a timed stream, because
  // their saves use the bank read slots and can take a bank from a window.
  task automatic xl_settle();
    tick(2 * NGRP / BANKS + 8);
  endtask

  // closing checks of a test
  function automatic void xl_close(string name);
    int unanswered;
    unanswered = 0;
    foreach (xl.taken[i]) if (!xl.taken[i].answered) unanswered++;
    if (unanswered != 0)
      fail($sformatf("%s: %0d cross-lane requests without a response", name, unanswered));
    if (xl.st_windows == 0) fail($sformatf("%s: no cross-lane window taken", name));
    if (xl.st_bytes == 0) fail($sformatf("%s: no window byte compared", name));
  endfunction

  // SLIDES
  // vslideup and vslidedown: a window per destination group, each one
  // group above the last, so the stream runs at one window per cycle.
  task automatic xl_slide_round(bit down);
    instr_c ins;
    xl_req_c win[int];
    data_t result[int];
    int sew;
    int lmul_log2;
    int vlmax;
    int per;
    int offset;
    int index;
    int groups[$];
    int starts[$];
    xl_vtype(sew, lmul_log2);
    vlmax = vlmax_of(sew, lmul_log2);
    per = DLEN / (8 << sew);
    offset = chance(85) ? rnd_range(0, vlmax - 1) : rnd_range(vlmax, vlmax + per);
    ins = new_instr(K_READ, sew, lmul_log2, chance(60) ? vlmax : rnd_range(1, vlmax));
    ins.vm = chance(30) ? 0 : 1;
    xl_two_regs(lmul_log2, ins.vm == 0, ins.src_reg[1], ins.vd_reg);
    ins.src_en[1] = 1;
    ins.src_xlane[1] = 1;
    ins.vd_en = 1;
    xl_issue(ins);
    xl_read_sources(ins, "slide mask");
    xl_settle();

    phase = down ? "vslidedown" : "vslideup";
    for (int j = ins.dlo; j <= ins.dhi; j++) begin
      if (down) begin
        index = j * per + offset;
        if (index >= vlmax) break;
      end else begin
        if ((j + 1) * per <= offset) continue;
        index = j * per - offset;
        if (index < 0) index = 0;
      end
      groups.push_back(j);
      starts.push_back(index);
    end
    if (starts.size() == 0) begin
      groups.push_back(-1);
      starts.push_back(0);
    end
    foreach (starts[k]) begin
      xl.push(ins, 1, starts[k], k == starts.size() - 1, 1);
      win[groups[k]] = xl.q[$];
    end
    xl_wait(phase);
    foreach (win[j]) if (j >= 0) result[j] = win[j].seen_data;
    xl_write_dest(ins, result, "slide destination");
    xl_finish(ins);
  endtask

  task automatic test_xlane_slide();
    int rounds;
    init_regs();
    env.set_idle(0, 0, 0);
    rounds = (cfg_name == "large") ? 24 : 60;
    for (int r = 0; r < rounds; r++) xl_slide_round((r % 2) == 1);
    wait_idle("slides");
    $display(
        "CHECK xlane_slide %s: %0d rounds, %0d windows, %0d timed (%0d near, %0d far, %0d same-bank), %0d bytes compared",
        cfg_name, rounds, xl.st_windows, xl.st_timed, xl.st_near, xl.st_far, xl.st_double,
        xl.st_bytes);
    if (xl.st_near == 0) fail("xlane_slide timed no near window");
    if (xl.st_far == 0) fail("xlane_slide timed no far window");
    xl_close("xlane_slide");
  endtask

  // GATHERS
  // vrgather.vv: the indices are written first, read back through a read
  // port, and every element then takes a window of its own.
  task automatic xl_gather_round();
    instr_c idx_writer;
    instr_c ins;
    data_t index_data[int];
    data_t none[int];
    int sew;
    int lmul_log2;
    int vlmax;
    int per;
    int ebytes;
    int top;
    int value;
    int list[$];
    int idx[];
    int vs1;
    int nreg;
    bit clash;
    xl_vtype(sew, lmul_log2);
    vlmax = vlmax_of(sew, lmul_log2);
    per = DLEN / (8 << sew);
    ebytes = 1 << sew;
    top = vlmax + vlmax / 4 + 1;
    if (sew == 0 && top > 255) top = 255;
    if (sew == 1 && top > 65535) top = 65535;

    ins = new_instr(K_READ, sew, lmul_log2, rnd_range(1, (vlmax < 160) ? vlmax : 160));
    xl_two_regs(lmul_log2, 0, ins.src_reg[1], ins.vd_reg);
    nreg = emul_regs(lmul_log2);
    do begin
      vs1   = pick_reg(lmul_log2);
      clash = overlap(vs1, nreg, ins.src_reg[1], nreg) || overlap(vs1, nreg, ins.vd_reg, nreg);
    end while (clash);

    // INDICES
    idx = new[vlmax];
    idx_writer = xl_writer(vs1, sew, lmul_log2);
    xl_issue(idx_writer);
    for (int g = idx_writer.dlo; g <= idx_writer.dhi; g++) index_data[g] = rand_data();
    for (int e = 0; e < vlmax; e++) begin
      idx[e] = rnd_range(0, top);
      for (int b = 0; b < ebytes; b++) begin
        value = (b < 4) ? (idx[e] >> (8 * b)) & 255 : 0;
        index_data[e/per][((e%per)*ebytes+b)*8+:8] = 8'(value);
      end
    end
    xl_write_dest(idx_writer, index_data, "gather indices");
    xl_finish(idx_writer);

    // GATHER
    ins.src_en[0] = 1;
    ins.src_reg[0] = vs1;
    ins.src_en[1] = 1;
    ins.src_xlane[1] = 1;
    ins.vd_en = 1;
    xl_issue(ins);
    xl_read_sources(ins, "gather index read");
    xl_settle();
    phase = "vrgather";
    for (int e = ins.vstart; e < ins.vl; e++) if (idx[e] < vlmax) list.push_back(idx[e]);
    if (list.size() == 0) list.push_back(0);
    foreach (list[k]) xl.push(ins, 1, list[k], k == list.size() - 1, 1, 1);
    xl_wait(phase);
    xl_write_dest(ins, none, "gather destination");
    xl_finish(ins);
  endtask

  task automatic test_xlane_gather();
    int rounds;
    init_regs();
    env.set_idle(0, 0, 0);
    rounds = (cfg_name == "large") ? 16 : 40;
    for (int r = 0; r < rounds; r++) xl_gather_round();
    wait_idle("gathers");
    $display(
        "CHECK xlane_gather %s: %0d rounds, %0d windows, %0d timed (%0d near, %0d far, %0d same-bank), %0d bytes compared",
        cfg_name, rounds, xl.st_windows, xl.st_timed, xl.st_near, xl.st_far, xl.st_double,
        xl.st_bytes);
    if (xl.st_far == 0) fail("xlane_gather timed no far window");
    xl_close("xlane_gather");
  endtask

  // REDUCTIONS
  // vredsum.vs reads vs2 through aligned windows, one per group, and the
  // scalar vs1 and vd through element 0.
  task automatic xl_reduction_round();
    instr_c ins;
    data_t result[int];
    int sew;
    int lmul_log2;
    int per;
    int last_group;
    int vlmax;
    xl_vtype(sew, lmul_log2);
    per = DLEN / (8 << sew);
    vlmax = vlmax_of(sew, lmul_log2);
    ins = new_instr(K_READ, sew, lmul_log2, chance(50) ? vlmax : rnd_range(1, vlmax));
    ins.vm = chance(25) ? 0 : 1;
    ins.src_en[0] = 1;
    ins.src_elem0[0] = 1;
    ins.src_reg[0] = rnd_range(0, 31);
    ins.src_en[1] = 1;
    ins.src_xlane[1] = 1;
    ins.src_reg[1] = pick_reg(lmul_log2);
    while (ins.vm == 0 && ins.src_reg[1] == 0) ins.src_reg[1] = pick_reg(lmul_log2);
    ins.vd_en = 1;
    ins.vd_elem0 = 1;
    ins.vd_reg = rnd_range(0, 31);
    xl_issue(ins);
    xl_read_sources(ins, "reduction scalar and mask");
    xl_settle();
    phase = "vredsum";
    last_group = (ins.vl * (8 << sew) + DLEN - 1) / DLEN - 1;
    for (int j = 0; j <= last_group; j++) xl.push(ins, 1, j * per, j == last_group, 1);
    xl_wait(phase);
    result[0] = rand_data();
    xl_write_dest(ins, result, "reduction result");
    xl_finish(ins);
  endtask

  task automatic test_xlane_reduction();
    int rounds;
    init_regs();
    env.set_idle(0, 0, 0);
    rounds = (cfg_name == "large") ? 24 : 60;
    for (int r = 0; r < rounds; r++) xl_reduction_round();
    wait_idle("reductions");
    $display(
        "CHECK xlane_reduction %s: %0d rounds, %0d windows, %0d timed (%0d near, %0d far), %0d bytes compared",
        cfg_name, rounds, xl.st_windows, xl.st_timed, xl.st_near, xl.st_far, xl.st_bytes);
    if (xl.st_near == 0) fail("xlane_reduction timed no near window");
    xl_close("xlane_reduction");
  endtask

  // DESIGN REVIEW R2
  // Every window is taken in its first cycle, except one offered right
  // after a far window whose two groups share a bank, which is taken in its
  // second. Pairs are visited from the top down, so the first window of
  // every pair is two or more groups away from the last one and far, and
  // the next one, one group up, is near.
  task automatic test_r2_xlane_bank();
    instr_c ins;
    instr_c writer;
    xl_req_c r;
    xl_req_c reqs[$];
    int expect_held[$];
    int ngrp;
    int pairs;
    int doubles;
    int held;
    int word;
    bit same;
    init_regs();
    env.set_idle(0, 0, 0);
    ngrp = 8 * WPR;

    // SAME-BANK PAIRS
    for (int base = 8; base <= 16; base += 8) begin
      ins = new_instr(K_READ, 0, 3, vlmax_of(0, 3));
      ins.src_en[1] = 1;
      ins.src_xlane[1] = 1;
      ins.src_reg[1] = base;
      xl_issue(ins);
      xl_settle();
      phase = "same-bank pairs";
      reqs.delete();
      expect_held.delete();
      pairs = 0;
      for (int g = ngrp - 2; g >= 0; g--) begin
        word = base * WPR + g;
        same = xl.bank_of_word(word) == xl.bank_of_word(word + 1);
        if (!same && (g % WPR) != WPR - 1) continue;
        pairs += same;
        xl.push(ins, 1, g * DBYTES + 1, 0, 1);
        reqs.push_back(xl.q[$]);
        expect_held.push_back(1);
        xl.push(ins, 1, (g + 1) * DBYTES + 1, 0, 1);
        reqs.push_back(xl.q[$]);
        expect_held.push_back(same ? 2 : 1);
      end
      xl.push(ins, 1, 0, 1, 1);
      xl_wait(phase);
      doubles = 0;
      foreach (reqs[k]) begin
        held = xl_held(reqs[k]);
        if (held == 2) doubles++;
        if (held != expect_held[k])
          fail($sformatf(
               "R2: window at index %0d of v%0d took %0d cycles, expected %0d",
               reqs[k].index,
               base,
               held,
               expect_held[k]
               ));
      end
      $display(
          "CHECK r2_xlane_bank %s: v%0d to v%0d, %0d register edges and same-bank pairs visited, %0d same-bank pairs, %0d windows waited behind one",
          cfg_name, base, base + 7, reqs.size() / 2, pairs, doubles);
      if (BANKS == 2 && pairs == 0) fail("R2: no same-bank pair found at two banks");
      xl_finish(ins);
    end

    // END OF V15
    // The last window of v8 to v15 reads past the register group, where v16
    // group 0 would be. An older writer keeps v16 open, which must not hold
    // the window, and the bytes past v15 read as zero. The window is the
    // first of its stream, so only v8 to v15 being written lets it go in
    // its first cycle.
    writer = xl_writer(16, 0, 0);
    xl_issue(writer);
    ins = new_instr(K_READ, 0, 3, vlmax_of(0, 3));
    ins.src_en[1] = 1;
    ins.src_xlane[1] = 1;
    ins.src_reg[1] = 8;
    xl_issue(ins);
    xl_settle();
    phase = "end of v15";
    xl.push(ins, 1, (ngrp - 1) * DBYTES + DBYTES / 2, 0, 1);
    r = xl.q[$];
    xl.push(ins, 1, ngrp * DBYTES - 1, 1, 1);
    xl_wait(phase);
    held = xl_held(r);
    if (held != 1) fail($sformatf("R2: last window of v15 took %0d cycles with v16 open", held));
    begin
      data_t none[int];
      xl_write_dest(writer, none, "v16 writer");
    end
    xl_finish(writer);
    xl_finish(ins);
    wait_idle("R2");
    xl_close("r2_xlane_bank");
  endtask

  // HAZARDS
  // RAW: every window waits for the closing writes of both of its groups.
  // WAR: a younger writer of the operand waits for the request with last.
  // The write may be taken in the cycle of that request, as a younger write
  // may be for a read port grant, and the window data then shows whether
  // it was.
  task automatic xl_raw_round(bit descending);
    instr_c producer;
    instr_c reader;
    data_t none[int];
    int ngrp;
    int g;
    int need;
    longint delay;
    int count;
    int last_close;
    ngrp = 2 * WPR;
    producer = xl_writer(8, 0, 1);
    reader = new_instr(K_READ, 0, 1, vlmax_of(0, 1));
    reader.src_en[1] = 1;
    reader.src_xlane[1] = 1;
    reader.src_reg[1] = 8;
    xl_manual_pair(producer, reader);
    phase = "RAW";
    for (int j = 0; j < ngrp; j++) xl.push(reader, 1, j * DBYTES + DBYTES / 2, j == ngrp - 1);
    for (int k = 0; k < ngrp; k++) begin
      g = descending ? ngrp - 1 - k : k;
      env.wp[0].add(xl_item(producer, g, rand_data(), now + 6 + 6 * k));
    end
    xl_wait(phase);
    xl_wait_writes(producer, "RAW producer");
    delay = 0;
    count = 0;
    foreach (xl.taken[i]) begin
      if (xl.taken[i].ins != reader) continue;
      g = xl.taken[i].index / DBYTES;
      need = producer.closed[g];
      if (g + 1 < ngrp && producer.closed[g+1] > need) need = producer.closed[g+1];
      if (xl.taken[i].ready_at <= need)
        fail($sformatf(
             "RAW: window %s taken at %0d, the closing writes of its groups were accepted at %0d and %0d",
             xl.taken[i].text(),
             xl.taken[i].ready_at,
             producer.closed[g],
             (g + 1 < ngrp) ? producer.closed[g+1] : -1
             ));
      delay += xl.taken[i].ready_at - need;
      count++;
    end
    if (count != ngrp) fail($sformatf("RAW: %0d of %0d windows taken", count, ngrp));

    // The first window is far, so it waits for the whole register group. The
    // last closing write enters its bank queue in cycle c and its acceptance
    // pulse comes in c + 1, so the window is taken in c + 2.
    last_close = 0;
    for (int k = 0; k < ngrp; k++) if (producer.closed[k] > last_close) last_close = producer.closed[k];
    foreach (xl.taken[i]) begin
      if (xl.taken[i].ins != reader) continue;
      if (xl.taken[i].ready_at != last_close + 2)
        fail($sformatf(
             "RAW: first window %s taken at %0d, expected %0d, since the last closing write of the register group was accepted at %0d",
             xl.taken[i].text(),
             xl.taken[i].ready_at,
             last_close + 2,
             last_close
             ));
      break;
    end
    $display(
        "PERF xlane_hazards %s: %s closing writes, %0d windows, mean %0.2f cycles after the later closing write",
        cfg_name, descending ? string'("descending") : string'("ascending"), count,
        (count != 0) ? real'(delay) / real'(count) : 0.0);
    xl_finish(producer);
    xl_finish(reader);
  endtask

  task automatic xl_manual_pair(instr_c older, instr_c younger);
    older.manual = 1;
    older.intent = 0;
    older.spec = 1;
    older.reads_left = 1;
    younger.manual = 1;
    younger.intent = 0;
    younger.spec = 1;
    younger.reads_left = 1;
    push(older);
    push(younger);
    wait_issued();
    older.bodies();
    younger.bodies();
  endtask

  task automatic xl_war_round();
    instr_c reader;
    instr_c writer;
    wr_item_c items[$];
    xl_req_c last_req;
    int ngrp;
    ngrp = 2 * WPR;
    reader = new_instr(K_READ, 0, 1, vlmax_of(0, 1));
    reader.src_en[1] = 1;
    reader.src_xlane[1] = 1;
    reader.src_reg[1] = 16;
    writer = xl_writer(16, 0, 1);
    xl_manual_pair(reader, writer);
    phase = "WAR";
    for (int j = 0; j < ngrp; j++) xl.push(reader, 1, j * DBYTES + 3, 0);
    xl_wait(phase);

    // the writer offers every group while the operand is still held
    for (int g = 0; g < ngrp; g++) begin
      items.push_back(xl_item(writer, g, rand_data(), 0));
      env.wp[g%NW].add(items[$]);
    end
    tick(30);
    xl.push(reader, 1, 5, 1);
    last_req = xl.q[$];
    xl_wait(phase);
    xl_wait_writes(writer, "WAR writer");
    foreach (items[i]) begin
      // Only the first write of each port is offered before the release,
      // because a port offers one write at a time.
      if (i < NW && (items[i].first_offer < 0 || items[i].first_offer >= last_req.ready_at))
        fail($sformatf(
             "WAR: write of group %0d first offered at %0d, not before the release at %0d",
             items[i].group,
             items[i].first_offer,
             last_req.ready_at
             ));
      if (writer.closed[items[i].group] < last_req.ready_at)
        fail($sformatf(
             "WAR: younger write of v16 group %0d accepted at %0d, the request with last was taken at %0d",
             items[i].group,
             writer.closed[items[i].group],
             last_req.ready_at
             ));
    end
    xl_finish(reader);
    xl_finish(writer);
  endtask

  task automatic test_xlane_hazards();
    init_regs();
    env.set_idle(0, 0, 0);
    for (int r = 0; r < 4; r++) begin
      xl_raw_round((r % 2) == 1);
      xl_war_round();
    end
    wait_idle("hazards");
    $display("CHECK xlane_hazards %s: %0d windows, %0d bytes compared", cfg_name, xl.st_windows,
             xl.st_bytes);
    xl_close("xlane_hazards");
  endtask

  // KILL
  // A kill in mid-stream releases the operand. The requests of the tag stop,
  // a later writer of the register is taken, and a new reader sees the new
  // value.
  task automatic test_xlane_kill();
    instr_c ins;
    instr_c writer;
    instr_c again;
    int ngrp;
    int kill_at;
    int taken_before;
    data_t none[int];
    init_regs();
    env.set_idle(0, 0, 0);
    ngrp = 8 * WPR;
    for (int round = 0; round < 3; round++) begin
      env.core.hold_commit = 1;
      ins = new_instr(K_READ, 0, 3, vlmax_of(0, 3));
      ins.src_en[1] = 1;
      ins.src_xlane[1] = 1;
      ins.src_reg[1] = 16;
      xl_issue(ins);
      tick(2);
      phase = "stream before the kill";
      for (int g = 0; g < ngrp; g++) xl.push(ins, 1, g * DBYTES + 3, g == ngrp - 1);
      taken_before = xl.taken.size();
      for (int left = xl_wait_limit; xl.taken.size() < taken_before + 2 + round; left--) begin
        if (left == 0) xl_stop("cross-lane windows not taken before the kill");
        tick(1);
      end
      env.core.request_kill(ins, 0, 0);
      phase = "kill";
      for (int left = xl_wait_limit; env.core.kill_pending() || env.core.kill_wait_rb; left--) begin
        if (left == 0) xl_stop("kill of the cross-lane reader not done");
        tick(1);
      end
      kill_at = env.core.kill_cycle;
      xl_wait("responses after the kill");
      foreach (xl.taken[i]) begin
        if (xl.taken[i].ins != ins) continue;
        if (xl.taken[i].ready_at > kill_at)
          fail($sformatf(
               "kill: window %s of the killed tag taken at %0d, after the kill at %0d",
               xl.taken[i].text(),
               xl.taken[i].ready_at,
               kill_at
               ));
        if (xl.taken[i].last && xl.taken[i].ready_at < kill_at)
          fail(
              $sformatf(
              "kill: the stream ended at %0d, before the kill at %0d", xl.taken[i].ready_at, kill_at
              ));
      end
      env.core.hold_commit = 0;

      // the register is free again, and the writer takes the killed tag
      writer = xl_writer(16, 0, 3);
      xl_issue(writer);
      if (writer.tag != ins.tag)
        fail($sformatf(
             "kill: the writer after the kill got tag %0d, the killed tag is %0d",
             writer.tag,
             ins.tag
             ));
      xl_write_dest(writer, none, "writer after the kill");
      xl_finish(writer);
      again = new_instr(K_READ, 0, 3, vlmax_of(0, 3));
      again.src_en[1] = 1;
      again.src_xlane[1] = 1;
      again.src_reg[1] = 16;
      xl_issue(again);
      xl_settle();
      phase = "stream after the kill";
      for (int g = 0; g < ngrp; g++) xl.push(again, 1, g * DBYTES + 5, g == ngrp - 1, 1);
      xl_wait(phase);
      xl_finish(again);
      wait_idle("kill round");
    end
    $display(
        "CHECK xlane_kill %s: %0d windows, %0d answered after a kill and dropped, %0d timed, %0d bytes compared",
        cfg_name, xl.st_windows, xl.st_dropped, xl.st_timed, xl.st_bytes);
    if (xl.st_timed == 0) fail("xlane_kill timed no window after the kill");
    xl_close("xlane_kill");
  endtask

  // PROTOCOL ERRORS
  // Every refused request is taken in its first cycle and answered with its
  // code and zero data. When several rules break, the first row of the
  // Protocol errors table gives the code.
  task automatic test_xlane_errors();
    instr_c m;
    instr_c n;
    int notin;
    int span;
    init_regs();
    env.set_idle(0, 0, 0);
    env.core.hold_commit = 1;

    // m reads v8 at EMUL 2 across lanes and v12 through the read ports
    m = new_instr(K_READ, 0, 1, vlmax_of(0, 1));
    m.src_en[0] = 1;
    m.src_reg[0] = 12;
    m.src_en[1] = 1;
    m.src_xlane[1] = 1;
    m.src_reg[1] = 8;
    xl_issue(m);
    notin = (m.tag + 3) % 8;
    span  = 2 * VLEN / 8;
    tick(2);
    phase = "cross-lane errors";

    xl.push_raw(notin, 1, 0, 0, 9);
    xl.push_raw(notin, 2, span, 1, 9);
    xl.push_raw(m.tag, 2, 0, 0, 10);
    xl.push_raw(m.tag, 3, 0, 0, 10);
    xl.push_raw(m.tag, 0, 0, 0, 10);
    xl.push_raw(m.tag, 0, span, 0, 10);
    xl.push_raw(m.tag, 1, span, 0, 11);
    xl.push_raw(m.tag, 1, (1 << VL_W) - 1, 0, 11);
    xl.push_raw(m.tag, 1, span - 1, 0, 0);
    xl.push_raw(m.tag, 1, 0, 0, 0);
    xl.push_raw(m.tag, 1, 5, 1, 0);
    xl.push_raw(m.tag, 1, 0, 0, 12);
    xl.push_raw(m.tag, 1, span, 1, 11);
    xl.push_raw(m.tag, 1, 3, 1, 12);
    xl.push_raw(m.tag, 0, 3, 1, 10);
    xl_wait(phase);

    // the cross-lane operand through a read port
    env.rp[0].push_raw(m.tag, 1, 0, 10);
    xl_read_sources(m, "read port errors");
    xl_finish(m);
    env.core.hold_commit = 0;
    wait_idle("cross-lane errors");

    // m has retired, so its tag is no longer in flight
    xl.push_raw(m.tag, 1, 0, 1, 9);
    xl_wait("request of a retired tag");

    // MASK LAYOUT AND FRACTIONAL EMUL
    // n reads v4 at EEW 1 and v20 at EEW 8 under SEW 32 and LMUL 1/2, so
    // EMUL 1/8 and a register group of VLEN / 64 bytes.
    env.core.hold_commit = 1;
    n = new_instr(K_READ, 2, -1, vlmax_of(2, -1));
    n.src_en[0] = 1;
    n.src_xlane[0] = 1;
    n.src_eew[0] = 4;
    n.src_reg[0] = 4;
    n.src_en[1] = 1;
    n.src_xlane[1] = 1;
    n.src_eew[1] = 0;
    n.src_reg[1] = 20;
    xl_issue(n);
    tick(2);
    phase = "mask layout and fractional EMUL";
    xl.push_raw(n.tag, 1, VLEN / 64, 0, 11);
    xl.push_raw(n.tag, 0, VLEN, 0, 11);
    xl.push(n, 1, 1, 0);
    xl.push(n, 1, VLEN / 64 - 1, 1);
    xl.push(n, 0, 13, 0);
    xl.push(n, 0, VLEN - 1, 1);
    xl.push_raw(n.tag, 0, 0, 0, 12);
    xl_wait(phase);
    xl_finish(n);
    env.core.hold_commit = 0;
    wait_idle("mask layout and fractional EMUL");

    $display(
        "CHECK xlane_errors %s: %0d refused cross-lane requests, %0d windows, %0d bytes compared",
        cfg_name, xl.st_refused, xl.st_windows, xl.st_bytes);
    if (xl.st_refused != 16)
      fail($sformatf("xlane_errors: %0d refused cross-lane requests, expected 16", xl.st_refused));
    xl_close("xlane_errors");
  endtask
