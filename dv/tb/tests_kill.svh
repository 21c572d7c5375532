  // KILL CYCLE, SMALL GROUP AND BUFFERED FAULT TESTS

  int kill_wait_limit = 3000;

  // HELPERS
  // speculative reader of vs1 at SEW 8 and LMUL 1, vs2 and the mask left
  // undeclared
  function automatic instr_c kill_reader(int reg_num);
    instr_c ins;
    ins = new_instr(K_READ, 0, 0, vlmax_of(0, 0));
    ins.src_en[0] = 1;
    ins.src_reg[0] = reg_num;
    undo_manual(ins);
    return ins;
  endfunction

  // A read of an instruction that the kill in its cycle removes. The read
  // port drops its response unchecked, and the test checks it on the pins.
  function automatic rd_req_c killed_read(instr_c ins, int opnd, int group);
    rd_req_c r;
    r = new;
    r.raw = 1;
    r.ins = ins;
    r.tag = ins.tag;
    r.opnd = opnd;
    r.group = group;
    return r;
  endfunction

  // a read of a live tag, answered with the code given
  function automatic rd_req_c live_read(int tag, int opnd, int group, int code);
    rd_req_c r;
    r = new;
    r.raw = 1;
    r.tag = tag;
    r.opnd = opnd;
    r.group = group;
    r.intent = code;
    return r;
  endfunction

  // Returns in the cycle two before the one delay cycles after the issue
  // handshake, so that requests set up now go out in that cycle.
  task automatic wait_issue_plus(instr_c ins, int delay, string what);
    phase = what;
    for (int left = kill_wait_limit; ins.seq < 0; left--) begin
      if (left == 0) undo_stop($sformatf("%s: instruction not issued", what));
      tick(1);
    end
    if (delay > 2) tick(delay - 2);
  endtask

  task automatic wait_rollback(string what);
    phase = what;
    for (int left = kill_wait_limit; env.core.kill_pending() || env.core.kill_wait_rb; left--) begin
      if (left == 0) undo_stop($sformatf("%s: no rollback done", what));
      tick(1);
    end
    wait_drain(what);
  endtask

  // KILL WITH READS
  // The kill of target and every read go out in the next cycle but one. A
  // read of a killed tag may go unanswered or be answered without an
  // error, and nothing may be reported on the status port.
  task automatic kill_with_reads(instr_c target, rd_req_c reads[$], int ports[$], string what);
    bit [NR-1:0] killed_ports;
    bit [NR-1:0] granted;
    int kill_at;
    int cycle;
    int answered;
    phase = what;
    killed_ports = '0;
    env.core.request_kill(target, 0, 0);
    foreach (reads[k]) begin
      env.rp[ports[k]].q.push_back(reads[k]);
      env.rp[ports[k]].fast = 1;
      if (reads[k].ins != null) killed_ports[ports[k]] = 1;
    end
    kill_at = now + 2;
    tick(1);

    // kill cycle
    if (!(s_kill_valid && s_kill_ready && s_kill_tag == 3'(target.tag)))
      undo_stop($sformatf(
                "%s: kill of tag %0d not taken in cycle %0d (valid %0d ready %0d)",
                what,
                target.tag,
                kill_at,
                s_kill_valid,
                s_kill_ready
                ));
    foreach (reads[k])
    if (!s_rd_valid[ports[k]] || s_rd_tag[ports[k]*3+:3] != 3'(reads[k].tag))
      undo_stop($sformatf("%s: read port %0d not requesting in the kill cycle", what, ports[k]));
    granted = s_rd_ready & killed_ports;

    // responses and status
    answered = 0;
    for (int k = 0; k < 8; k++) begin
      cycle = now + 1;
      for (int p = 0; p < NR; p++) begin
        if (!killed_ports[p] || !m_rd_valid[p]) continue;
        answered++;
        if (m_rd_err[p])
          fail($sformatf(
               "%s: read port %0d answers the read of a tag killed in cycle %0d with error code %0d in cycle %0d",
               what,
               p,
               kill_at,
               m_rd_err_code[p*4+:4],
               cycle
               ));
      end
      for (int s = 0; s < NSRC; s++)
      if (m_err_valid[s])
        fail($sformatf(
             "%s: error source %0d reports code %0d tag %0d in cycle %0d, after the kill in cycle %0d",
             what,
             s,
             m_err_code[s*4+:4],
             m_err_tag[s*3+:3],
             cycle,
             kill_at
             ));
      tick(1);
    end
    if (env.core.kill_cycle != kill_at)
      fail($sformatf("%s: kill taken in cycle %0d, not %0d", what, env.core.kill_cycle, kill_at));
    $display(
        "CHECK kill_read_refusal %s: %s, kill of tag %0d issued in cycle %0d in cycle %0d, reads of killed tags on ports %b, granted %b, %0d answered",
        cfg_name, what, target.tag, target.issue_cycle, kill_at, killed_ports, granted, answered);
    wait_rollback(what);
    wait_reads(what);
  endtask

  // TESTS
  // A read of a killed tag in the kill cycle is dropped without an error
  // report, whether its group is wrong, outside the body or its operand is
  // undeclared. The reads of an older live tag in the same cycle are still
  // refused.
  task automatic test_kill_read_refusal();
    instr_c first;
    instr_c second;
    rd_req_c reads[$];
    int ports[$];
    env.check_perf_sum = 0;  // whether a dropped read counts as a grant is left open
    env.set_idle(0, 0, 0);
    env.core.hold_commit = 1;
    env.core.fast = 1;

    // wrong group, first issue out of reset
    first = kill_reader(2);
    push(first);
    wait_issue_plus(first, 3, "wrong group out of reset");
    kill_with_reads(first, '{killed_read(first, 0, 1)}, '{0}, "wrong group out of reset");
    env.core.hold_commit = 0;
    undo_setup();

    // undeclared vs2
    env.core.hold_commit = 1;
    env.core.fast = 1;
    first = kill_reader(2);
    push(first);
    wait_issue_plus(first, 3, "undeclared operand");
    kill_with_reads(first, '{killed_read(first, 1, 0)}, '{0}, "undeclared operand");
    env.core.hold_commit = 0;
    check_state("undeclared operand");

    // group outside the body
    env.core.hold_commit = 1;
    env.core.fast = 1;
    first = kill_reader(2);
    push(first);
    wait_issue_plus(first, 4, "group outside the body");
    kill_with_reads(first, '{killed_read(first, 0, WPR)}, '{0}, "group outside the body");
    env.core.hold_commit = 0;
    check_state("group outside the body");

    // reads of a younger tag killed with the older one
    env.core.hold_commit = 1;
    env.core.fast = 1;
    first = kill_reader(2);
    second = kill_reader(10);
    push(first);
    push(second);
    wait_issue_plus(second, 2, "younger tag");
    reads = '{killed_read(second, 0, 1), killed_read(second, 1, 0), killed_read(second, 3, 0)};
    ports = '{0, 1, 2};
    kill_with_reads(first, reads, ports, "younger tag");
    env.core.hold_commit = 0;
    check_state("younger tag");

    // kill of the younger tag while the older one is refused
    env.core.hold_commit = 1;
    env.core.fast = 1;
    first = kill_reader(2);
    second = kill_reader(10);
    push(first);
    push(second);
    wait_issue_plus(second, 3, "older tag live");
    reads = '{
        killed_read(second, 0, 1),
        live_read(first.tag, 0, 1, ERR_ORDER),
        live_read(first.tag, 1, 0, ERR_OPERAND)
    };
    ports = '{0, 1, 2};
    kill_with_reads(second, reads, ports, "older tag live");
    for (int g = 0; g < WPR; g++) env.rp[0].push_raw(first.tag, 0, g, 0);
    wait_reads("older tag read to its end");
    undo_finish(first);
    env.core.hold_commit = 0;
    check_state("older tag live");
  endtask
