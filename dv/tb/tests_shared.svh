  // SHARED BANK READS
  // Two ports read one group of one register in the same cycle, for two
  // instructions or for vs1 and vs2 of one instruction. Both must be granted
  // together, the grant counts as a grant on both ports and as no conflict,
  // and both responses carry the same word, which the read ports also check
  // against the reference model. In half the rounds an older writer of the
  // group holds both reads, so they turn eligible on its acceptance pulse
  // and must be granted in that cycle.
  function automatic instr_c shared_reader(int reg_num, int group, bit both);
    instr_c ins;
    ins = new_instr(K_READ, 0, 0, (group + 1) * DBYTES);
    ins.vstart = group * DBYTES;
    ins.src_en[1] = 1;
    ins.src_reg[1] = reg_num;
    if (both) begin
      ins.src_en[0]  = 1;
      ins.src_reg[0] = reg_num;
    end
    ins.manual = 1;
    ins.intent = 0;
    ins.spec = 1;
    ins.reads_left = 1;
    return ins;
  endfunction

  // whether port p requests the read of the tag and operand in this cycle
  function automatic bit shared_at(int p, int tag, int opnd);
    return s_rd_valid[p] && int'(s_rd_tag[p*3+:3]) == tag && int'(s_rd_opnd[p*2+:2]) == opnd;
  endfunction

  task automatic test_shared_read();
    instr_c writer;
    instr_c first;
    instr_c second;
    int rounds;
    int reg_num;
    int group;
    int port[2];
    int tag[2];
    int opnd[2];
    int asked[2];
    int granted[2];
    int pulse;
    int together;
    int after_write;
    bit wait_write;
    bit both;
    bit seen_conflict;
    bit [1:0] perf_grant;
    undo_setup();
    rounds = 16;
    together = 0;
    after_write = 0;
    for (int round = 0; round < rounds; round++) begin
      reg_num = rnd_range(1, 31);
      group = rnd_range(0, WPR - 1);
      both = round % 2;
      wait_write = (round / 2) % 2;
      writer = null;
      if (wait_write) begin
        // not speculative, so no save of the old word takes the bank
        writer = one_group_writer(reg_num, group);
        undo_manual(writer);
        writer.spec = 0;
        push(writer);
      end
      first = shared_reader(reg_num, group, both);
      push(first);
      second = first;
      if (!both) begin
        second = shared_reader(reg_num, group, 0);
        push(second);
      end
      wait_issued();

      // two ports, both requests in one cycle
      port[0] = rnd_range(0, NR - 1);
      port[1] = (port[0] + rnd_range(1, NR - 1)) % NR;
      tag[0] = first.tag;
      opnd[0] = 1;
      tag[1] = second.tag;
      opnd[1] = both ? 0 : 1;
      env.rp[port[0]].push(first, opnd[0], group, 0);
      env.rp[port[1]].push(second, opnd[1], group, 0);
      if (wait_write) begin
        tick(3);
        env.wp[0].add(undo_item(writer, group, rand_data(), all_en(), 1));
      end

      phase = "two reads of one group";
      asked = '{-1, -1};
      granted = '{-1, -1};
      pulse = -1;
      seen_conflict = 0;
      for (int left = 200; granted[0] < 0 || granted[1] < 0; left--) begin
        if (left == 0)
          fail($sformatf("shared_read: round %0d reads of v%0d group %0d not granted in 200 cycles",
                         round, reg_num, group));
        if (left == 0) break;
        tick(1);
        if (writer != null)
          for (int p = 0; p < NW; p++)
          if (m_wr_accept[p] && int'(m_wr_accept_tag[p*3+:3]) == writer.tag &&
              int'(m_wr_accept_group[p*GRP_W+:GRP_W]) == group)
            pulse = now;
        if (m_perf_rd_conflict[port[0]] || m_perf_rd_conflict[port[1]]) seen_conflict = 1;
        for (int k = 0; k < 2; k++) begin
          if (granted[k] >= 0 || !shared_at(port[k], tag[k], opnd[k])) continue;
          if (asked[k] < 0) asked[k] = now;
          if (s_rd_ready[port[k]]) granted[k] = now;
        end
      end

      // the events of the grant cycle show in the next
      tick(1);
      perf_grant = {m_perf_rd_grant[port[1]], m_perf_rd_grant[port[0]]};
      if (m_perf_rd_conflict[port[0]] || m_perf_rd_conflict[port[1]]) seen_conflict = 1;
      if (asked[0] != asked[1])
        fail($sformatf("shared_read: round %0d ports %0d and %0d first asked in cycles %0d and %0d",
                       round, port[0], port[1], asked[0], asked[1]));
      if (granted[0] != granted[1])
        fail($sformatf(
             "shared_read: round %0d reads of v%0d group %0d on ports %0d and %0d granted in cycles %0d and %0d, not together",
             round,
             reg_num,
             group,
             port[0],
             port[1],
             granted[0],
             granted[1]
             ));
      else together++;
      if (!wait_write && granted[0] != asked[0])
        fail($sformatf("shared_read: round %0d reads of a written group waited %0d cycles",
                       round, granted[0] - asked[0]));
      if (wait_write && granted[0] != pulse)
        fail($sformatf(
             "shared_read: round %0d reads granted in cycle %0d, the writer's acceptance pulse in cycle %0d",
             round,
             granted[0],
             pulse
             ));
      if (wait_write && granted[0] == pulse) after_write++;
      if (perf_grant != 2'b11)
        fail($sformatf("shared_read: round %0d grant events %b in the cycle after the grant", round,
                       perf_grant));
      if (seen_conflict) fail($sformatf("shared_read: round %0d counted a conflict", round));

      // both responses three cycles after the grant, with one word
      tick(2);
      if (!m_rd_valid[port[0]] || !m_rd_valid[port[1]] || m_rd_err[port[0]] || m_rd_err[port[1]])
        fail($sformatf("shared_read: round %0d responses valid %b%b err %b%b", round,
                       m_rd_valid[port[1]], m_rd_valid[port[0]], m_rd_err[port[1]],
                       m_rd_err[port[0]]));
      else if (m_rd_data[port[0]*DLEN+:DLEN] != m_rd_data[port[1]*DLEN+:DLEN])
        fail($sformatf("shared_read: round %0d ports %0d and %0d returned different data", round,
                       port[0], port[1]));

      tick(2);
      if (writer != null) undo_finish(writer);
      first.reads_left = 0;
      first.finished = 1;
      second.reads_left = 0;
      second.finished = 1;
      wait_idle("shared reads done");
    end
    $display(
        "CHECK shared_read %s: %0d of %0d pairs of reads of one group granted together, %0d of them on their writer's acceptance pulse",
        cfg_name, together, rounds, after_write);
    if (together != rounds) fail("shared_read: a pair of reads of one group was not granted together");
    if (after_write != rounds / 2) fail("shared_read: a pair behind a writer missed its acceptance pulse");
  endtask
