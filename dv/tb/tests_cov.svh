  // COVERAGE TESTS

  // A cross-lane stream of v16 beside port reads of v8, so that the two meet
  // in the banks.
  task automatic test_cov_xlane_ports();
    instr_c stream;
    instr_c reader;
    int ngrp;
    int conflicts;
    init_regs();
    env.set_idle(0, 0, 0);
    ngrp = 8 * WPR;
    conflicts = 0;
    for (int round = 0; round < 3; round++) begin
      stream = new_instr(K_READ, 0, 3, vlmax_of(0, 3));
      stream.src_en[1] = 1;
      stream.src_xlane[1] = 1;
      stream.src_reg[1] = 16;
      xl_issue(stream);
      reader = new_instr(K_READ, 0, 3, vlmax_of(0, 3));
      reader.src_en[1] = 1;
      reader.src_reg[1] = 8;
      xl_issue(reader);
      for (int g = 0; g < ngrp; g++) xl.push(stream, 1, g * DBYTES + round, g == ngrp - 1);
      fork
        xl_read_sources(reader, "port reads beside a cross-lane stream");
        while (!xl.idle()) begin
          tick(1);
          if (m_perf_rd_conflict != '0) conflicts++;
        end
      join
      xl_wait("cross-lane stream beside port reads");
      xl_finish(stream);
      xl_finish(reader);
      wait_idle("port reads beside a cross-lane stream");
    end
    $display("CHECK cov_xlane_ports %s: %0d cycles with a read conflict beside the stream",
             cfg_name, conflicts);
    if (conflicts == 0) fail("cov_xlane_ports: no read conflict beside the stream");
  endtask

  // A reset while a cross-lane request waits on RAW behind a writer that
  // never writes
  task automatic test_cov_xlane_reset();
    instr_c stream;
    instr_c writer;
    init_regs();
    env.set_idle(0, 0, 0);
    writer = xl_writer(16, 0, 3);
    xl_issue(writer);
    stream = new_instr(K_READ, 0, 3, vlmax_of(0, 3));
    stream.src_en[1] = 1;
    stream.src_xlane[1] = 1;
    stream.src_reg[1] = 16;
    xl_issue(stream);
    xl.push(stream, 1, 0, 0);
    for (int left = 100; !s_xl_valid; left--) begin
      if (left == 0) xl_stop("no cross-lane request offered before the reset");
      tick(1);
    end
    tick(2);
    if (!s_xl_valid || s_xl_ready) fail("cov_xlane_reset: the cross-lane request was not waiting");
    env.reset(2);
    while (env.rst_pending != 0) tick(1);

    // bytes in flight at the reset are unknown
    init_regs();
    for (int i = 0; i < 50; i++) push(gen_random(pick_kind(), 3));
    wait_idle("traffic after the reset");
  endtask

  // Several writes of one row queued behind a restore drain, then read. The
  // restores of a killed crowd in one bank go ahead of that bank's queued
  // writes, so the parts of an older, non-speculative writer accepted after
  // rollback done wait in the queue while a reader of the row, issued
  // before the kill, is granted.
  task automatic test_cov_merge();
    instr_c writer;
    instr_c reader;
    instr_c list[$];
    int words[$];
    int word;
    int reg_num;
    int group;
    int parts;
    bit taken;
    init_regs();
    env.set_idle(0, 0, 0);
    env.core.spec_pct = 100;
    for (int round = 0; round < 4; round++) begin
      // a word of the crowd's bank that the crowd leaves alone
      // Six writers leave two tags for the writer and the reader.
      crowd_words(0, words);
      while (words.size() > 6) void'(words.pop_back());
      word = -1;
      for (int w = 32 * WPR - 1; w >= 0 && word < 0; w--) begin
        taken = 0;
        foreach (words[k]) if (words[k] == w) taken = 1;
        if (!taken && bank_of(w / WPR, w % WPR) == bank_of(8, 0)) word = w;
      end
      if (word < 0) undo_stop("no free word in the crowd's bank");
      reg_num = word / WPR;
      group = word % WPR;
      parts = 2 + round % 2;

      // writer and reader of the word, both committed
      writer = one_group_writer(reg_num, group);
      undo_manual(writer);
      writer.spec = 0;
      reader = new_instr(K_READ, 0, 0, (group + 1) * DBYTES);
      reader.vstart = group * DBYTES;
      reader.src_en[1] = 1;
      reader.src_reg[1] = reg_num;
      undo_manual(reader);
      reader.spec = 0;
      env.core.hold_commit = 0;
      push(writer);
      push(reader);
      wait_issued();
      while (!writer.committed || !reader.committed) tick(1);
      env.rp[0].push_raw(reader.tag, 1, group, 0);

      // crowd of speculative writers in the same bank, killed with the
      // writer's parts offered in the kill cycle
      list.delete();
      env.core.hold_commit = 1;
      foreach (words[k]) begin
        list.push_back(one_group_writer(words[k] / WPR, words[k] % WPR));
        push(list[k]);
      end
      wait_issued();
      foreach (list[k]) wait_closed(list[k], words[k] % WPR, "crowded writers");
      for (int k = 0; k < parts; k++)
      env.wp[0].add(undo_item(writer, group, rand_data(), rand_en(), k == parts - 1));
      undo_kill(list[0], 0, 0, "kill of the crowd");
      wait_closed(writer, group, "writes behind the restores");
      while (!env.rp[0].idle()) tick(1);
      undo_finish(writer);
      undo_finish(reader);
      env.core.hold_commit = 0;
      check_state("the read behind queued writes");
    end
  endtask
