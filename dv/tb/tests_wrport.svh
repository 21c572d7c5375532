  // WRITE PORT STAGE TESTS
  int wrport_wait_limit = 3000;

  task automatic wrport_stop(string msg);
    fail(msg);
    $error("%s %s %0d stopped during %s", test_name, cfg_name, seed, phase);
    $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
  endtask

  // HELPERS
  // A manual writer of a whole register group, written by the test.
  function automatic instr_c stage_writer(int reg_num, int lmul_log2);
    instr_c ins;
    ins = new_instr(K_ALU, 0, lmul_log2, vlmax_of(0, lmul_log2));
    ins.vd_en  = 1;
    ins.vd_reg = reg_num;
    undo_manual(ins);
    return ins;
  endfunction

  // A manual reader whose reads the test pushes as raw requests.
  function automatic instr_c stage_reader(int reg_num, int lmul_log2);
    instr_c ins;
    ins = mk_read(reg_num, 0, 0, lmul_log2, vlmax_of(0, lmul_log2));
    undo_manual(ins);
    return ins;
  endfunction

  function automatic int groups_of(int lmul_log2);
    return (lmul_log2 > 0) ? WPR << lmul_log2 : WPR;
  endfunction

  function automatic int staged(int port, instr_c ins);
    int n;
    n = 0;
    foreach (env.wp[port].stage[i]) if (env.wp[port].stage[i].ins == ins) n++;
    return n;
  endfunction

  task automatic wait_staged(int port, instr_c ins, int count, string what);
    phase = what;
    for (int left = wrport_wait_limit; staged(port, ins) < count; left--) begin
      if (left == 0)
        wrport_stop($sformatf(
                    "%0d writes of tag %0d not taken into the stage of port %0d",
                    count,
                    ins.tag,
                    port
                    ));
      tick(1);
    end
  endtask

  function automatic bit reads_idle();
    foreach (env.rp[p]) if (!env.rp[p].idle()) return 0;
    return 1;
  endfunction

  task automatic wait_reads(string what);
    phase = what;
    for (int left = wrport_wait_limit; !reads_idle(); left--) begin
      if (left == 0) wrport_stop("raw reads not granted");
      tick(1);
    end
  endtask

  task automatic wait_stage_empty(int port, string what);
    phase = what;
    for (int left = wrport_wait_limit; !env.wp[port].idle(); left--) begin
      if (left == 0) wrport_stop($sformatf("port %0d still holds writes", port));
      tick(1);
    end
  endtask

  task automatic read_back(int reg_num, int lmul_log2, string what);
    instr_c ins;
    ins = mk_read(reg_num, 0, 0, lmul_log2, vlmax_of(0, lmul_log2));
    ins.spec = 1;
    push(ins);
    wait_idle(what);
  endtask

  // KEPT ENTRY
  // Y's first two writes fill the pool of port p, held by WAW behind the
  // older writer O, and Y's third is refused. On the same port, the writer
  // replaces that offer with O's write, which m_wr_oldest_tag names, and the
  // kept entry takes it. On another port, O's writes go in there while Y's
  // third offer stays refused.
  task automatic kept_entry_round(int round, bit other_port);
    instr_c older;
    instr_c younger;
    int p;
    int q;
    int n;
    int lmul;
    longint replaced;
    longint kept;
    longint refused;
    lmul = (WPR >= 4) ? 0 : 1;
    n = groups_of(lmul);
    p = round % NW;
    q = other_port ? (p + 1) % NW : p;
    older = stage_writer(8, lmul);
    younger = stage_writer(8, lmul);
    push(older);
    push(younger);
    wait_issued();

    replaced = env.wp[p].st_replaced;
    kept = env.wp[p].st_kept;
    refused = env.wp[p].st_refused;
    env.wp[p].young_first = 1;
    for (int g = 0; g < n; g++) env.wp[p].add(undo_item(younger, g, rand_data(), all_en(), 1));
    wait_staged(p, younger, 2, "younger writes in the pool");
    phase = "younger write refused";
    for (int left = wrport_wait_limit; env.wp[p].st_refused == refused; left--) begin
      if (left == 0) wrport_stop("the third younger write was never refused");
      tick(1);
    end
    tick(rnd_range(1, 6));
    if (younger.closed.num() != 0)
      fail($sformatf(
           "kept_entry round %0d: a write of the younger tag %0d was accepted before the older writer closed v8",
           round,
           younger.tag
           ));

    for (int g = 0; g < n; g++) env.wp[q].add(undo_item(older, g, rand_data(), all_en(), 1));
    for (int g = 0; g < n; g++) wait_closed(older, g, "older writes");
    for (int g = 0; g < n; g++) wait_closed(younger, g, "younger writes");
    env.wp[p].young_first = 0;
    undo_finish(older);
    undo_finish(younger);
    $display(
        "CHECK wrport_kept_entry %s: round %0d, older writer on port %0d, younger on port %0d: %0d refused offers, %0d replaced by the oldest tag, %0d writes taken with two entries held",
        cfg_name, round, q, p, env.wp[p].st_refused - refused, env.wp[p].st_replaced - replaced,
        env.wp[p].st_kept - kept);
    if (!other_port && env.wp[p].st_replaced == replaced)
      fail($sformatf(
           "kept_entry round %0d: no refused offer of port %0d was replaced with the oldest tag's write",
           round,
           p
           ));
    if (!other_port && env.wp[p].st_kept == kept)
      fail($sformatf(
           "kept_entry round %0d: no write of port %0d was taken while two stage entries were held",
           round,
           p
           ));
    read_back(8, lmul, "read back after the shared port round");
  endtask

  task automatic test_wrport_kept_entry();
    undo_setup();
    for (int round = 0; round < 4; round++) kept_entry_round(round, 0);
    if (NW >= 2) for (int round = 0; round < 4; round++) kept_entry_round(round, 1);
  endtask

  // PARTIAL WRITES IN ORDER
  // W writes group 0 of v8 twice on one port, all bytes and then a random
  // part. The first is held by WAR on R, so both wait in the stage, and the
  // read after them must see the second write's bytes over the first's.
  task automatic test_wrport_partial_order();
    instr_c reader;
    instr_c writer;
    mask_t part;
    int p;
    undo_setup();
    for (int round = 0; round < 8; round++) begin
      p = round % NW;
      reader = new_instr(K_READ, 0, 0, DBYTES);
      reader.src_en[1] = 1;
      reader.src_reg[1] = 8;
      undo_manual(reader);
      writer = new_instr(K_ALU, 0, 0, DBYTES);
      writer.vd_en = 1;
      writer.vd_reg = 8;
      undo_manual(writer);
      push(reader);
      push(writer);
      wait_issued();

      part = rand_en();
      if (part == 0 || part == all_en()) part = all_en() >> (DBYTES / 2);
      env.wp[p].add(undo_item(writer, 0, rand_data(), all_en(), 0));
      env.wp[p].add(undo_item(writer, 0, rand_data(), part, 1));
      wait_staged(p, writer, 2, "two partial writes in the stage");
      tick(rnd_range(0, 5));
      if (writer.closed.exists(0) || staged(p, writer) != 2)
        fail($sformatf(
             "partial_order round %0d: a write of tag %0d left the stage before its older reader read the group",
             round,
             writer.tag
             ));
      env.rp[round%NR].push_raw(reader.tag, 1, 0, 0);
      wait_closed(writer, 0, "partial writes");
      wait_reads("older read");
      undo_finish(reader);
      undo_finish(writer);
      read_back(8, 0, "read after the partial writes");
    end
  endtask

  // CLOSING WRITE BEHIND ITS STAGE
  // R reads v12 and v8, X writes v12, A closes every group of v8 and B,
  // younger, writes v8 on another port. X and A wait in port p's stage on
  // WAR until R reads, while B waits in port q's stage. C reads v8 between A
  // and B, so it must see A's data and B must wait for it. v8 must end with
  // B's data.
  task automatic test_wrport_closing_order();
    instr_c r;
    instr_c x;
    instr_c a;
    instr_c c;
    instr_c b;
    int p;
    int q;
    if (NW < 2) wrport_stop("the closing order test needs two write ports");
    undo_setup();
    for (int round = 0; round < 6; round++) begin
      p = round % NW;
      q = (p + 1) % NW;
      r = new_instr(K_READ, 0, 0, vlmax_of(0, 0));
      r.src_en[0] = 1;
      r.src_reg[0] = 12;
      r.src_en[1] = 1;
      r.src_reg[1] = 8;
      undo_manual(r);
      x = stage_writer(12, 0);
      a = stage_writer(8, 0);
      c = mk_read(8, 0, 0, 0, vlmax_of(0, 0));
      c.spec = 1;
      b = stage_writer(8, 0);
      push(r);
      push(x);
      push(a);
      push(c);
      push(b);
      wait_issued();

      env.wp[p].add(undo_item(x, 0, rand_data(), all_en(), 1));
      for (int g = 0; g < WPR; g++) env.wp[p].add(undo_item(a, g, rand_data(), all_en(), 1));
      for (int g = 0; g < WPR; g++) env.wp[q].add(undo_item(b, g, rand_data(), all_en(), 1));
      wait_staged(q, b, 1, "younger writer in its stage");
      wait_staged(p, a, 1, "closing write in its stage");
      tick(rnd_range(0, 6));
      if (a.closed.num() != 0 || b.closed.num() != 0)
        fail($sformatf(
             "closing_order round %0d: a write of v8 was accepted before the older reader read v8",
             round
             ));

      for (int g = 0; g < WPR; g++) env.rp[0].push_raw(r.tag, 0, g, 0);
      for (int g = 0; g < WPR; g++) env.rp[1].push_raw(r.tag, 1, g, 0);
      for (int g = 1; g < WPR; g++) env.wp[p].add(undo_item(x, g, rand_data(), all_en(), 1));
      for (int g = 0; g < WPR; g++) wait_closed(b, g, "younger writer");
      for (int g = 0; g < WPR; g++) begin
        if (!a.closed.exists(g) || a.closed[g] >= b.closed[g])
          fail($sformatf(
               "closing_order round %0d: v8 group %0d closed by the younger tag %0d at cycle %0d, the older tag %0d at %0d",
               round,
               g,
               b.tag,
               b.closed[g],
               a.tag,
               a.closed.exists(g) ? a.closed[g] : -1
               ));
        if (!c.granted.exists(65536 + g) || c.granted[65536+g] > b.closed[g])
          fail($sformatf(
               "closing_order round %0d: v8 group %0d written by the younger tag %0d at cycle %0d before the older read of it",
               round,
               g,
               b.tag,
               b.closed[g]
               ));
      end
      for (int g = 0; g < WPR; g++) wait_closed(x, g, "older writer of v12");
      wait_reads("reads of the oldest reader");
      undo_finish(r);
      undo_finish(x);
      undo_finish(a);
      undo_finish(b);
      read_back(8, 0, "read after the closing order round");
    end
  endtask

  // KILL AND FAULT SWEEP
  // A speculative single-group writer T is the oldest uncommitted tag, and
  // its write is the first to its group, so it saves the old word. The kill
  // or fault comes k cycles after the write's handshake, for k from 0 to 8,
  // so it meets the write in the port stage, at the head of its bank queue,
  // in its save read and as the save lands. A fault at T's first element
  // restores the whole group. Every register is read back after each
  // rollback.
  task automatic test_wrport_kill_sweep();
    instr_c t;
    wr_item_c w;
    int p;
    int group;
    int offset;
    bit accepted;
    int dropped_count[2];
    int accepted_count[2];
    undo_setup();
    foreach (dropped_count[f]) begin
      dropped_count[f]  = 0;
      accepted_count[f] = 0;
    end
    for (int fault = 0; fault < 2; fault++)
    for (int k = 0; k <= 8; k++) begin
      p = k % NW;
      group = (k + fault) % WPR;
      env.core.hold_commit = 1;
      t = one_group_writer(16, group);
      undo_manual(t);
      push(t);
      wait_issued();

      // The write is taken two cycles after it is added, and so is the
      // kill after it is requested.
      w = undo_item(t, group, rand_data(), all_en(), 1);
      w.avail = now + 1;
      env.wp[p].add(w);
      tick(k);
      undo_kill(t, fault, fault ? t.vstart : 0, $sformatf("%s %0d cycles after the write", kill_word(
                fault), k));
      offset = (w.taken_at >= 0) ? env.core.kill_cycle - w.taken_at : -1;
      accepted = t.closed.exists(group) && t.closed[group] < env.core.kill_cycle;
      $display(
          "CHECK wrport_kill_sweep %s: %s requested %0d cycles after the write, handshake offset %0d, write accepted before it %0d",
          cfg_name, kill_word(fault), k, offset, accepted);
      if (offset > 0 && !accepted) dropped_count[fault]++;
      if (accepted) accepted_count[fault]++;
      env.core.hold_commit = 0;
      wait_drain("drain after the sweep rollback");
      check_state($sformatf("the %s %0d cycles after the write", kill_word(fault), k));
    end
    foreach (dropped_count[f])
    if (dropped_count[f] == 0 || accepted_count[f] == 0)
      fail($sformatf(
           "kill_sweep: the %s met the write in the port stage in %0d rounds and after its acceptance in %0d, both must happen",
           kill_word(
               f
           ),
           dropped_count[f],
           accepted_count[f]
           ));
  endtask

  // SUSTAINED STREAM
  // Port p writes every group of v(8p) to v(8p + 7) in order, all ports in
  // step. Group J of those four register groups lies in distinct banks, and
  // the writers are not speculative, so no save takes a bank. Every port
  // must take a write and pulse m_wr_accept in every cycle from its first
  // to its last, and the first pulse comes three cycles after the first
  // handshake at the earliest.
  task automatic test_wrport_stream();
    instr_c writers[$];
    instr_c w;
    int n;
    int banks[$];
    int offers[4];
    int refused[4];
    int taken[4][$];
    int pulses[4][$];
    bit done;
    if (NW > 4) wrport_stop("the stream test drives at most four write ports");
    undo_setup();
    n = groups_of(3);
    for (int k = 0; k < n; k++) begin
      banks.delete();
      for (int p = 0; p < NW; p++) begin
        foreach (banks[i])
        if (banks[i] == bank_of(8 * p + k / WPR, k % WPR))
          wrport_stop($sformatf("ports %0d and %0d write bank %0d in step %0d", i, p, banks[i], k));
        banks.push_back(bank_of(8 * p + k / WPR, k % WPR));
      end
    end

    for (int round = 0; round < 3; round++) begin
      writers.delete();
      for (int p = 0; p < NW; p++) begin
        w = stage_writer(8 * p, 3);
        w.spec = 0;
        writers.push_back(w);
        push(w);
      end
      wait_issued();
      while (!env.core.all_committed()) tick(1);
      foreach (offers[p]) begin
        offers[p]  = 0;
        refused[p] = 0;
        taken[p].delete();
        pulses[p].delete();
      end
      for (int p = 0; p < NW; p++)
      for (int k = 0; k < n; k++) begin
        wr_item_c item;
        item = undo_item(writers[p], k, rand_data(), all_en(), 1);
        item.avail = now + 1;
        env.wp[p].add(item);
      end

      phase = "write stream";
      done = 0;
      for (int left = wrport_wait_limit; !done; left--) begin
        if (left == 0) wrport_stop("the write stream did not finish");
        tick(1);
        for (int p = 0; p < NW; p++) begin
          if (s_wr_valid[p]) offers[p]++;
          if (s_wr_valid[p] && !s_wr_ready[p] && taken[p].size() != 0) refused[p]++;
          if (s_wr_valid[p] && s_wr_ready[p]) taken[p].push_back(now);
          if (m_wr_accept[p]) pulses[p].push_back(now);
        end
        done = 1;
        for (int p = 0; p < NW; p++) if (pulses[p].size() < n) done = 0;
      end
      for (int p = 0; p < NW; p++) begin
        $display(
            "CHECK wrport_stream %s: round %0d port %0d, %0d writes taken over %0d cycles, %0d pulses over %0d cycles, %0d offers refused after the first write",
            cfg_name, round, p, taken[p].size(), taken[p][$] - taken[p][0] + 1, pulses[p].size(),
            pulses[p][$] - pulses[p][0] + 1, refused[p]);
        if (refused[p] != 0 || taken[p].size() != n || taken[p][$] - taken[p][0] != n - 1)
          fail($sformatf(
               "stream round %0d: port %0d took %0d writes over %0d cycles with %0d offers refused, one per cycle expected",
               round,
               p,
               taken[p].size(),
               taken[p][$] - taken[p][0] + 1,
               refused[p]
               ));
        if (pulses[p].size() != n || pulses[p][$] - pulses[p][0] != n - 1)
          fail($sformatf(
               "stream round %0d: port %0d pulsed m_wr_accept %0d times over %0d cycles, one per cycle expected",
               round,
               p,
               pulses[p].size(),
               pulses[p][$] - pulses[p][0] + 1
               ));
        if (pulses[p][0] - taken[p][0] < 3)
          fail($sformatf(
               "stream round %0d: port %0d pulsed m_wr_accept %0d cycles after its first handshake",
               round,
               p,
               pulses[p][0] - taken[p][0]
               ));
      end
      foreach (writers[p]) undo_finish(writers[p]);
      wait_idle("write stream round");
      for (int p = 0; p < NW; p++) read_back(8 * p, 3, "read back of the stream");
    end
  endtask

  // WRITE ERRORS FROM THE STAGE
  // m writes v4 at LMUL 2 over half the group, so groups WPR and up lie
  // outside its body, and n has no destination. R reads group 0 of v4 ahead
  // of m. Each port gets a write of a tag not in flight, one without a
  // destination, one outside the body and a write to a closed group. On
  // port 0 a refused write then waits behind m's write of group 0, held by
  // WAR on R, and a second closing write of group 0 is refused only after
  // the first is accepted.
  task automatic test_wrport_errors();
    instr_c r;
    instr_c m;
    instr_c n;
    instr_c producer;
    instr_c consumer;
    int notin;
    int half;
    int rport;
    int group;
    longint errors_before[4];
    undo_setup();
    env.core.hold_commit = 1;
    half = vlmax_of(0, 1) / 2;
    r = new_instr(K_READ, 0, 0, DBYTES);
    r.src_en[1] = 1;
    r.src_reg[1] = 4;
    undo_manual(r);
    m = new_instr(K_READ, 0, 1, half);
    m.vd_en = 1;
    m.vd_reg = 4;
    undo_manual(m);
    n = stage_reader(16, 0);
    push(r);
    push(m);
    push(n);
    wait_issued();
    notin = (n.tag + 3) % 8;
    for (int p = 0; p < NW; p++) errors_before[p] = env.wp[p].st_errors;

    // every error on every port
    for (int p = 0; p < NW; p++) begin
      group = 1 + p % (WPR - 1);
      env.wp[p].add(raw_item(notin, 0, 1, ERR_NOTAG));
      env.wp[p].add(raw_item(n.tag, 0, 1, ERR_OPERAND));
      env.wp[p].add(raw_item(m.tag, 2 * WPR - 1, 1, ERR_RANGE));
      if (!m.closed.exists(group)) env.wp[p].add(raw_item(m.tag, group, 1, 0));
      env.wp[p].add(raw_item(m.tag, group, 1, ERR_CLOSED));
      wait_stage_empty(p, $sformatf("errors on port %0d", p));
    end

    // a refused write behind a held one
    env.wp[0].add(raw_item(m.tag, 0, 1, 0));
    env.wp[0].add(raw_item(notin, 0, 1, ERR_NOTAG));
    env.wp[0].add(raw_item(m.tag, 0, 1, ERR_CLOSED));
    tick(20);
    if (m.closed.exists(0))
      fail("errors: m's write of group 0 was accepted before the older reader read it");
    if (env.wp[0].st_errors - errors_before[0] < 5)
      fail("errors: the write of a tag not in flight waited behind a write held by WAR");
    env.rp[0].push_raw(r.tag, 1, 0, 0);
    for (int g = 0; g < WPR; g++) env.rp[NR-1].push_raw(n.tag, 1, g, 0);
    wait_stage_empty(0, "second closing write after the held one");
    wait_reads("reads of the older reader");
    for (int p = 0; p < NW; p++) begin
      $display("CHECK wrport_errors %s: port %0d reported %0d write errors", cfg_name, p,
               env.wp[p].st_errors - errors_before[p]);
      if (env.wp[p].st_errors - errors_before[p] < ((p == 0) ? 6 : 4))
        fail($sformatf("errors: port %0d reported %0d write errors", p,
                       env.wp[p].st_errors - errors_before[p]));
    end

    // reads refused off the grant path wait for the next group's RAW
    producer = stage_writer(20, 0);
    consumer = stage_reader(20, 0);
    push(producer);
    push(consumer);
    wait_issued();
    rport = NR - 1;
    env.rp[rport].push_raw(consumer.tag, 1, 1, ERR_ORDER);
    tick(12);
    if (env.rp[rport].idle())
      fail("errors: a read refused with ERR_ORDER was granted while the operand's next group waited on RAW");
    for (int g = 0; g < WPR; g++) env.wp[0].add(undo_item(producer, g, rand_data(), all_en(), 1));
    for (int g = 0; g < WPR; g++) wait_closed(producer, g, "producer of v20");
    for (int g = 0; g < WPR; g++) env.rp[rport].push_raw(consumer.tag, 1, g, 0);
    env.rp[rport].push_raw(consumer.tag, 1, 0, ERR_RANGE);
    wait_reads("reads of v20");

    for (int g = 1; g < WPR; g++)
    if (!m.closed.exists(g)) env.wp[g%NW].add(raw_item(m.tag, g, 1, 0));
    foreach (env.wp[p]) wait_stage_empty(p, "remaining writes of m");
    undo_finish(r);
    undo_finish(m);
    undo_finish(n);
    undo_finish(producer);
    undo_finish(consumer);
    env.core.hold_commit = 0;
    wait_idle("write errors");
    env.check_perf_sum = 1;
  endtask

  // QUEUE ROOM
  // Cross-lane windows of the older reader X take bank b in every cycle, and
  // a cross-lane read wins its bank ahead of every save, so the save of W's
  // first write to bank b is never granted and bank b's write queue fills.
  // Port p takes QUEUE_DEPTH + 1 writes of W to bank b, so at least one of
  // them must wait in the stage, and then writes of W to other banks. Each of
  // those must be accepted while a bank-b write waits.
  localparam int QUEUE_DEPTH = 4;  // writes a bank queue holds

  function automatic int staged_bank(int port, instr_c ins, int bank, int base);
    int n;
    n = 0;
    foreach (env.wp[port].stage[i])
    if (env.wp[port].stage[i].ins == ins && bank_of(base + env.wp[port].stage[i].group / WPR,
                                                    env.wp[port].stage[i].group % WPR) == bank)
      n++;
    return n;
  endfunction

  task automatic queue_room_round(int round);
    instr_c operand;
    instr_c x;
    instr_c w;
    data_t none[int];
    int p;
    int n;
    int bank;
    int per;
    int same[$];
    int windows[$];
    int blocked[$];
    int others[$];
    int taken[int];
    int waiting;
    int longest;
    p = round % NW;
    n = groups_of(3);
    per = DLEN / 8;

    // X reads v8 across lanes, W writes v16, both at LMUL 8 and SEW 8. X
    // is not speculative, so that W's undo reservation never waits for X's
    // commit, which the test holds back.
    operand = xl_writer(8, 0, 3);
    xl_issue(operand);
    xl_write_dest(operand, none, "queue room operand");
    xl_finish(operand);
    x = new_instr(K_READ, 0, 3, vlmax_of(0, 3));
    x.src_en[1] = 1;
    x.src_reg[1] = 8;
    x.src_xlane[1] = 1;
    x.vd_en = 1;
    x.vd_reg = 24;
    x.spec = 0;
    xl_issue(x);
    xl_settle();
    env.core.hold_commit = 1;
    w = stage_writer(16, 3);
    push(w);
    wait_issued();

    // Windows alternate between two groups of v8 in one bank, far apart,
    // so every window reads its bank again.
    bank = bank_of(8, round % WPR);
    for (int g = 0; g < n; g++) if (bank_of(8 + g / WPR, g % WPR) == bank) same.push_back(g);
    foreach (same[k]) if (windows.size() == 0 && same[k] - same[0] >= 2) windows = {same[0], same[k]};
    if (windows.size() < 2) wrport_stop($sformatf("no two far groups of v8 in bank %0d", bank));
    for (int g = 0; g < n; g++) begin
      if (bank_of(16 + g / WPR, g % WPR) == bank) blocked.push_back(g);
      else others.push_back(g);
    end
    for (int k = 0; k < 400; k++) xl.push(x, 1, windows[k%2] * per, k == 399);
    phase = "cross-lane windows on one bank";
    tick(4);
    if (xl.idle()) wrport_stop("the cross-lane windows did not start");

    // The first closing write of a bank-b group goes after a partial one
    // when the bank holds fewer groups than the queue has entries.
    if (blocked.size() <= QUEUE_DEPTH)
      env.wp[p].add(undo_item(w, blocked[0], rand_data(), all_en(), 0));
    for (int k = 0; k < blocked.size() && k <= QUEUE_DEPTH; k++)
      env.wp[p].add(undo_item(w, blocked[k], rand_data(), all_en(), 1));
    wait_staged(p, w, 1, "first write to the blocked bank");
    for (int k = 0; k < others.size() && k < 3 * QUEUE_DEPTH; k++)
      env.wp[p].add(undo_item(w, others[k], rand_data(), all_en(), 1));

    // Every write to another bank is accepted while a bank-b write waits
    phase = "writes past the full queue";
    waiting = 0;
    for (int left = wrport_wait_limit;; left--) begin
      int open;
      if (left == 0) wrport_stop("writes to other banks not accepted");
      tick(1);
      open = 0;
      for (int k = 0; k < others.size() && k < 3 * QUEUE_DEPTH; k++) begin
        if (!w.closed.exists(others[k])) open++;
      end
      foreach (env.wp[p].stage[i])
      if (env.wp[p].stage[i].ins == w && !taken.exists(env.wp[p].stage[i].group))
        taken[env.wp[p].stage[i].group] = env.wp[p].stage[i].taken_at;
      if (xl.idle()) wrport_stop("the cross-lane windows ended before the other writes");
      if (staged_bank(p, w, bank, 16) > waiting) waiting = staged_bank(p, w, bank, 16);
      if (open == 0) break;
    end
    longest = 0;
    for (int k = 0; k < others.size() && k < 3 * QUEUE_DEPTH; k++) begin
      int g = others[k];
      if (taken.exists(g) && w.closed[g] - taken[g] > longest) longest = w.closed[g] - taken[g];
    end
    $display(
        "CHECK wrport_queue_room %s: round %0d port %0d bank %0d, %0d writes to other banks accepted, the slowest %0d cycles after its handshake, up to %0d bank-%0d writes waiting in the stage",
        cfg_name, round, p, bank, (others.size() < 3 * QUEUE_DEPTH) ? others.size() :
        3 * QUEUE_DEPTH, longest, waiting, bank);
    if (waiting == 0)
      fail($sformatf(
           "queue_room round %0d: no write to bank %0d waited in the stage, so its queue never filled",
           round,
           bank
           ));

    // The windows end, bank b drains, and W writes the rest of v16
    xl_wait("end of the cross-lane windows");
    for (int k = QUEUE_DEPTH + 1; k < blocked.size(); k++)
      env.wp[p].add(undo_item(w, blocked[k], rand_data(), all_en(), 1));
    for (int k = 3 * QUEUE_DEPTH; k < others.size(); k++)
      env.wp[p].add(undo_item(w, others[k], rand_data(), all_en(), 1));
    for (int g = 0; g < n; g++) wait_closed(w, g, "writes of v16");
    env.core.hold_commit = 0;
    undo_finish(w);
    xl_write_dest(x, none, "queue room reader's destination");
    xl_finish(x);
    wait_idle("queue room round");
    read_back(16, 3, "read back after the full queue");
  endtask

  task automatic test_wrport_queue_room();
    undo_setup();
    for (int round = 0; round < 2 * NW; round++) queue_room_round(round);
    xl_close("wrport_queue_room");
  endtask

  // YOUNGER WRITE BEHIND AN OLDER STREAM
  // O writes v0 and Y writes v16, both at SEW 8 and LMUL 8 and not
  // speculative, and loads L of v8 and M of v24 follow each of them. Each
  // commits in the cycle after its issue. Port p takes Y's closing write
  // of group G and then OLDER_STREAM_WRITES writes of O, one per cycle, with
  // several to a group where O has few groups. O's other groups and Y's
  // other writes go on random ports. Y's write is clear of hazards from its
  // handshake, and the stage must offer O's writes ahead of it and then
  // accept it.
  //
  // L, older than Y, returns a burst of partial writes to G's bank as Y
  // enters the stage. L wins that bank in Y's first cycles, so O's first
  // write is offered before Y's and Y's waits behind the whole stream.
  localparam int OLDER_STREAM_WRITES = 96;  // writes of O through port p
  localparam int OLDER_STREAM_MIN = 64;  // O's writes that Y's must wait through
  localparam int OLDER_STREAM_BURST = 8;  // L's returns to G's bank

  function automatic int other_port(int p);
    int q;
    q = rnd_range(0, NW - 2);
    return (q >= p) ? q + 1 : q;
  endfunction

  function automatic instr_c stream_load(int reg_num);
    instr_c ins;
    ins = mk_load(reg_num, 0, 0, 3, vlmax_of(0, 3));
    undo_manual(ins);
    ins.spec = 0;
    return ins;
  endfunction

  task automatic older_stream_round(int round);
    instr_c older;
    instr_c younger;
    instr_c loads[2];
    wr_item_c held;
    int p;
    int n;
    int young_group;
    int bank;
    int same_bank[$];
    int port_of[];
    int count[];
    int open_writes[2][];  // writes of O and of Y per group not yet accepted
    int own[$];
    int passes;
    int sent[4][2];
    int pulses[4][2];
    int older_before;
    int older_after;
    int first_older;
    int last_older;
    int start;
    int waited;
    bit done;
    p = round % NW;
    n = groups_of(3);

    older = stage_writer(0, 3);
    older.spec = 0;
    loads[0] = stream_load(8);
    younger = stage_writer(16, 3);
    younger.spec = 0;
    loads[1] = stream_load(24);
    push(older);
    push(loads[0]);
    push(younger);
    push(loads[1]);
    wait_issued();
    start = older.issue_cycle;
    if (loads[0].issue_cycle - start != 2 || younger.issue_cycle - start != 4 ||
        loads[1].issue_cycle - start != 6)
      fail($sformatf(
           "older_stream round %0d: tags issued at cycles %0d, %0d, %0d and %0d, every second cycle expected",
           round,
           start,
           loads[0].issue_cycle,
           younger.issue_cycle,
           loads[1].issue_cycle
           ));
    phase = "commits of the four tags";
    for (int left = wrport_wait_limit; !env.core.all_committed(); left--) begin
      if (left == 0) wrport_stop("the four tags did not commit");
      tick(1);
    end

    // Port choice and write counts of O's groups
    port_of = new[n];
    count = new[n];
    foreach (port_of[g]) begin
      port_of[g] = (NW == 1 || g == 0 || chance(75)) ? p : other_port(p);
      count[g] = 0;
      if (port_of[g] == p) own.push_back(g);
      else count[g] = rnd_range(1, 2);
    end
    for (int k = 0; k < OLDER_STREAM_WRITES; k++) count[own[k%own.size()]]++;
    passes = 0;
    foreach (count[g]) if (count[g] > passes) passes = count[g];
    foreach (sent[q]) begin
      sent[q] = '{0, 0};
      pulses[q] = '{0, 0};
    end
    open_writes[0] = count;
    open_writes[1] = new[n];

    // L's burst to G's bank, then Y's write of G on port p
    young_group = rnd_range(0, n - 1);
    bank = bank_of(16 + young_group / WPR, young_group % WPR);
    for (int g = 0; g < n; g++) if (bank_of(8 + g / WPR, g % WPR) == bank) same_bank.push_back(g);
    for (int k = 0; k < OLDER_STREAM_BURST; k++) begin
      wr_item_c w;
      w = undo_item(loads[0], same_bank[k%same_bank.size()], rand_data(), all_en(), 0);
      w.avail = now;
      env.ld.add(w);
    end
    held = undo_item(younger, young_group, rand_data(), all_en(), 1);
    held.avail = now + 2;
    env.wp[p].add(held);
    sent[p][1]++;
    open_writes[1][young_group] = 1;

    // O's writes in passes over its groups, so that writes to one bank are
    // spread out and the last write of every group closes it
    for (int pass = 0; pass < passes; pass++)
    foreach (count[g])
    if (count[g] > pass) begin
      wr_item_c w;
      w = undo_item(older, g, rand_data(), all_en(), pass == count[g] - 1);
      w.avail = now + 3;
      env.wp[port_of[g]].add(w);
      sent[port_of[g]][0]++;
    end
    for (int g = 0; g < n; g++)
    if (g != young_group) begin
      int q;
      int writes;
      q = (NW == 1) ? p : other_port(p);
      writes = rnd_range(1, 2);
      open_writes[1][g] = writes;
      for (int k = 0; k < writes; k++) begin
        wr_item_c w;
        w = undo_item(younger, g, rand_data(), all_en(), k == writes - 1);
        w.avail = now + 3;
        env.wp[q].add(w);
        sent[q][1]++;
      end
    end

    // Acceptances by port, tag and group
    phase = "older stream";
    older_before = 0;
    older_after = 0;
    first_older = -1;
    last_older = -1;
    done = 0;
    for (int left = wrport_wait_limit; !done; left--) begin
      if (left == 0) wrport_stop("the write stream did not finish");
      tick(1);
      for (int q = 0; q < NW; q++)
      if (m_wr_accept[q]) begin
        int tag;
        int group;
        tag = int'(m_wr_accept_tag[q*3+:3]);
        group = int'(m_wr_accept_group[q*GRP_W+:GRP_W]);
        if (tag == older.tag || tag == younger.tag) begin
          int k;
          k = (tag == younger.tag);
          if (open_writes[k][group] == 0)
            fail($sformatf(
                 "older_stream round %0d: port %0d accepted a write of tag %0d group %0d more often than it was written",
                 round,
                 q,
                 tag,
                 group
                 ));
          else open_writes[k][group]--;
        end
        if (tag == older.tag) begin
          pulses[q][0]++;
          if (q == p && !younger.closed.exists(young_group)) older_before++;
          if (q == p && younger.closed.exists(young_group)) older_after++;
          if (q == p && first_older < 0) first_older = now;
          if (q == p) last_older = now;
        end else if (tag == younger.tag) begin
          pulses[q][1]++;
        end else begin
          fail($sformatf(
               "older_stream round %0d: port %0d accepted a write of tag %0d group %0d, which has no write in flight",
               round,
               q,
               tag,
               group
               ));
        end
      end
      done = 1;
      for (int g = 0; g < n; g++)
      if (!older.closed.exists(g) || !younger.closed.exists(g)) done = 0;
      foreach (env.wp[q]) if (!env.wp[q].idle()) done = 0;
    end

    waited = younger.closed[young_group] - held.taken_at;
    $display(
        "CHECK wrport_older_stream %s: round %0d port %0d, tags %0d and %0d issued from cycle %0d, tag %0d group %0d taken at cycle %0d and accepted at %0d after %0d cycles, %0d writes of tag %0d accepted on port %0d before it and %0d after, from cycle %0d to %0d",
        cfg_name, round, p, older.tag, younger.tag, start, younger.tag, young_group,
        held.taken_at, younger.closed[young_group], waited, older_before, older.tag, p,
        older_after, first_older, last_older);
    for (int q = 0; q < NW; q++)
    for (int k = 0; k < 2; k++)
    if (pulses[q][k] != sent[q][k])
      fail($sformatf(
           "older_stream round %0d: port %0d took %0d writes of tag %0d and pulsed m_wr_accept for %0d",
           round,
           q,
           sent[q][k],
           k ? younger.tag : older.tag,
           pulses[q][k]
           ));
    for (int k = 0; k < 2; k++)
    foreach (open_writes[k][g])
    if (open_writes[k][g] != 0)
      fail($sformatf(
           "older_stream round %0d: %0d writes of tag %0d group %0d never pulsed m_wr_accept",
           round,
           open_writes[k][g],
           k ? younger.tag : older.tag,
           g
           ));
    if (older_before <= OLDER_STREAM_MIN)
      fail($sformatf(
           "older_stream round %0d: the write of tag %0d waited through %0d writes of tag %0d on port %0d, the case needs more than %0d",
           round,
           younger.tag,
           older_before,
           older.tag,
           p,
           OLDER_STREAM_MIN
           ));

    // The loads close their groups once the stream is over
    phase = "burst of the older load";
    for (int left = wrport_wait_limit; !env.ld.idle(); left--) begin
      if (left == 0) wrport_stop("the burst of the older load was not taken");
      tick(1);
    end
    foreach (loads[i])
    for (int g = 0; g < n; g++) env.ld.add(undo_item(loads[i], g, rand_data(), all_en(), 1));
    foreach (loads[i]) for (int g = 0; g < n; g++) wait_closed(loads[i], g, "load returns");
    undo_finish(older);
    undo_finish(younger);
    foreach (loads[i]) undo_finish(loads[i]);
    check_state("the older stream round");
  endtask

  task automatic test_wrport_older_stream();
    undo_setup();
    env.core.cmt_min = 0;
    env.core.cmt_max = 0;
    env.core.slow_cmt_pct = 0;

    // An idle load port cycle in the burst can let Y's write into G's bank
    // before O's first write is ready, so the load port never strays.
    env.ld.stray_pct = 0;
    for (int round = 0; round < NW; round++) older_stream_round(round);
  endtask
