  // KILL CYCLE, SMALL GROUP AND BUFFERED FAULT TESTS

  int kill_wait_limit = 3000;
  longint small_bytes;  // window bytes compared with the register
  int small_windows;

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

  // Waits until two cycles before the one delay cycles after the issue
  // handshake, so that requests set up on return go out in that cycle.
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

  // CROSS-LANE GROUP OF A FEW BYTES
  // EEW = SEW at LMUL 1/8 gives a register group of VLEN / 64 bytes, which
  // at the small build is less than one element of SEW 64, so VLMAX is 0.
  // ELEN 32 allows no SEW 64, and there the group holds two elements.
  function automatic instr_c small_group_reader(int reg_num, int sew, int vl);
    instr_c ins;
    ins = new_instr(K_READ, sew, -3, vl);
    ins.src_en[0] = 1;
    ins.src_xlane[0] = 1;
    ins.src_reg[0] = reg_num;
    ins.manual = 1;
    ins.intent = 0;
    ins.spec = 1;
    ins.reads_left = 1;
    return ins;
  endfunction

  // Issues the reader and returns just after the clock edge of its
  // handshake, so that a request made now goes out two cycles after it.
  task automatic issue_for_window(instr_c ins, string what);
    phase = what;
    env.core.fast = 1;
    push(ins);
    for (int left = kill_wait_limit; ins.seq < 0; left--) begin
      if (left == 0) xl_stop($sformatf("%s: reader not issued", what));
      @(posedge clk);
      #1;
    end
  endtask

  // The window of a taken request against the register as the model holds
  // it now, bytes past the group zero.
  function automatic void small_window_check(xl_req_c r, int reg_num, int ebytes, int span,
                                             string what);
    data_t value;
    mask_t known;
    int shift;
    int bad;
    int first;
    int unknown;
    unknown = 0;
    for (int k = 0; k < DBYTES; k++) if (!r.exp_known[k]) unknown++;
    if (!r.answered || r.err != 0 || unknown != 0) begin
      fail($sformatf("%s: window at index %0d answered %0d, code %0d, %0d bytes unknown to the model",
                     what, r.index, r.answered, r.err, unknown));
      return;
    end
    dvr_model_peek(reg_num, 0, value, known);
    shift = r.index * ebytes;
    bad = 0;
    first = -1;
    for (int k = 0; k < DBYTES; k++) begin
      if (shift + k < span) begin
        if (!known[shift+k]) fail($sformatf("%s: byte %0d of v%0d unknown to the model", what,
                                            shift + k, reg_num));
        if (r.seen_data[k*8+:8] == value[(shift+k)*8+:8]) continue;
      end else if (r.seen_data[k*8+:8] == 0) begin
        continue;
      end
      bad++;
      if (first < 0) first = k;
    end
    small_bytes += DBYTES;
    small_windows++;
    if (bad != 0)
      fail($sformatf(
           "%s: window at index %0d of v%0d, a group of %0d bytes: %0d bytes wrong, first byte %0d seen %02h",
           what,
           r.index,
           reg_num,
           span,
           bad,
           first,
           r.seen_data[first*8+:8]
           ));
  endfunction

  // requests taken since the count given, refused ones left out
  function automatic void small_windows_since(int count, ref xl_req_c list[$]);
    list.delete();
    for (int k = count; k < xl.taken.size(); k++)
      if (xl.taken[k].err == 0) list.push_back(xl.taken[k]);
  endfunction

  task automatic test_xlane_small_group();
    instr_c ins;
    instr_c writer;
    xl_req_c list[$];
    data_t none[int];
    int sew;
    int ebytes;
    int span;
    int past;
    int vlmax;
    int windows;
    int count;
    int expected;
    init_regs();
    env.set_idle(0, 0, 0);
    env.core.hold_commit = 1;
    sew = (ELEN == 64) ? 3 : 2;
    ebytes = 1 << sew;
    span = VLEN / 64;
    past = (span + ebytes - 1) / ebytes;

    // index 0 with last, two cycles after the issue
    ins = small_group_reader(5, sew, 0);
    issue_for_window(ins, "window two cycles after the issue");
    count = xl.taken.size();
    xl.push(ins, 0, 0, 1);
    xl_wait("window two cycles after the issue");
    small_windows_since(count, list);
    if (list.size() != 1)
      xl_stop($sformatf("window two cycles after the issue: %0d windows taken, expected 1", list.size()));
    small_window_check(list[0], 5, ebytes, span, "window two cycles after the issue");
    if (list[0].offered_at != ins.issue_cycle + 2 || list[0].ready_at != list[0].offered_at)
      fail($sformatf(
           "window of a reader issued in cycle %0d offered in cycle %0d and taken in cycle %0d",
           ins.issue_cycle,
           list[0].offered_at,
           list[0].ready_at
           ));
    xl_finish(ins);

    // the first index past the group, then every index inside it
    ins = small_group_reader(9, sew, 0);
    issue_for_window(ins, "indices past and inside the group");
    count = xl.taken.size();
    xl.push_raw(ins.tag, 0, past, 0, ERR_RANGE);
    for (int i = 0; i < past; i++) xl.push(ins, 0, i, i == past - 1);
    xl_wait("indices past and inside the group");
    small_windows_since(count, list);
    if (list.size() != past)
      fail($sformatf("indices inside the group: %0d windows taken, expected %0d", list.size(),
                     past));
    foreach (list[k]) small_window_check(list[k], 9, ebytes, span, "indices inside the group");
    xl_finish(ins);
    expected = past + 2;

    // behind an older writer of the whole register
    writer = xl_writer(13, 0, 0);
    xl_issue(writer);
    ins = small_group_reader(13, sew, 0);
    issue_for_window(ins, "window behind a writer");
    count = xl.taken.size();
    xl.push(ins, 0, 0, 1);
    xl_write_dest(writer, none, "writer of the register");
    xl_wait("window behind a writer");
    small_windows_since(count, list);
    if (list.size() != 1)
      xl_stop($sformatf("window behind a writer: %0d windows taken, expected 1", list.size()));
    xl_finish(writer);
    xl_finish(ins);
    env.core.hold_commit = 0;
    wait_idle("window behind a writer");
    if (list[0].ready_at < writer.closed[0] + 2)
      fail($sformatf(
           "far window behind a writer taken in cycle %0d, the closing write entered its queue in %0d",
           list[0].ready_at,
           writer.closed[0]
           ));
    small_window_check(list[0], 13, ebytes, span, "window behind a writer");

    // a body of VLMAX elements, checked by the model
    env.core.hold_commit = 1;
    for (int s = sew; s >= 0; s--) begin
      vlmax = vlmax_of(s, -3);
      if (vlmax < 1) continue;
      ebytes = 1 << s;
      past = (span + ebytes - 1) / ebytes;
      ins = small_group_reader(17, s, vlmax);
      issue_for_window(ins, "body of VLMAX elements");
      xl.push_raw(ins.tag, 0, past, 0, ERR_RANGE);
      for (int i = 0; i < past; i++) xl.push(ins, 0, i, i == past - 1);
      xl_wait("body of VLMAX elements");
      xl_finish(ins);
      break;
    end
    env.core.hold_commit = 0;
    wait_idle("small register groups");
    windows = xl.st_windows;
    $display(
        "CHECK xlane_small_group %s: group of %0d bytes at LMUL 1/8, %0d windows of an empty body with %0d bytes compared to the register, %0d windows and %0d bytes checked by the model, %0d refused",
        cfg_name, span, small_windows, small_bytes, windows, xl.st_bytes, xl.st_refused);
    if (small_windows != expected)
      fail($sformatf("%0d windows of an empty body compared, expected %0d", small_windows,
                     expected));
    if (xl.st_refused != 2)
      fail($sformatf("%0d cross-lane requests refused, expected 2", xl.st_refused));
    xl_close("xlane_small_group");
  endtask

  // SEGMENT FAULT WITH RETURNS IN THE TRANSFER BUFFER
  // O loads v0 to v3 at LMUL 4 and commits at once, with its upper half
  // held back. T loads two fields at LMUL 2 into the same registers, so its
  // field 1 waits in the transfer buffer on WAW behind O. T faults at
  // element i, and the rest of O comes in during the rollback.
  task automatic seg_buffer_round(int index);
    instr_c older;
    instr_c load;
    instr_c again;
    int half;
    int per_field;
    int gi;
    int taken;
    int held;
    int still;
    int fault_at;
    half = 2 * WPR;
    per_field = 2 * WPR;
    gi = index / DBYTES;
    env.core.hold_commit = 1;
    env.core.fast = 1;
    older = mk_load(0, 0, 0, 2, vlmax_of(0, 2));
    undo_manual(older);
    load = seg_load(0, 0, 0, 1, vlmax_of(0, 1), 2);
    undo_manual(load);
    push(older);
    push(load);
    wait_taken(older, "older load issued");
    env.core.cmt_force = older;
    wait_taken(load, "segment load issued");
    for (int g = 0; g < half; g++) env.ld.add(undo_item(older, g, rand_data(), all_en(), 1));
    for (int g = 0; g < half; g++) wait_closed(older, g, "lower half of the older load");
    if (!older.committed) undo_stop("the older load is not committed");
    tick(3);

    // groups below the fault first, in every field
    for (int g = 0; g <= gi; g++)
    for (int f = 0; f < 2; f++)
    env.ld.add(undo_item(load, f * per_field + g, rand_data(), rand_en(), 1));
    for (int g = 0; g <= gi; g++)
    for (int f = 0; f < 2; f++) wait_closed(load, f * per_field + g, "segment returns below the fault");
    for (int f = 0; f < 2; f++)
    for (int g = gi + 1; g < per_field; g++)
    env.ld.add(undo_item(load, f * per_field + g, rand_data(), rand_en(), 1));

    // until every return is taken or the buffer takes no more
    phase = "segment returns";
    still = 0;
    taken = load.closed.num();
    while (taken < 2 * per_field && still < 16) begin
      tick(1);
      still = (load.closed.num() == taken) ? still + 1 : 0;
      taken = load.closed.num();
    end
    held = 0;
    for (int g = 0; g < per_field; g++) if (load.closed.exists(per_field + g)) held++;
    if (held == 0) undo_stop("no return of field 1 waits in the transfer buffer");

    tick(1);
    env.core.request_kill(load, 1, index);
    phase = "segment fault";
    for (int left = kill_wait_limit; env.core.kill_pending(); left--) begin
      if (left == 0) undo_stop("segment fault not taken");
      tick(1);
    end
    fault_at = env.core.kill_cycle;
    tick(2);
    for (int g = half; g < 4 * WPR; g++) env.ld.add(undo_item(older, g, rand_data(), all_en(), 1));
    wait_rollback("segment fault");
    for (int g = half; g < 4 * WPR; g++) wait_closed(older, g, "upper half of the older load");
    $display(
        "CHECK seg_fault_buffer %s: fault at element %0d in cycle %0d, %0d of %0d segment returns taken, %0d of field 1 behind the older load, rollback done after %0d cycles",
        cfg_name, index, fault_at, taken, 2 * per_field, held, env.core.rb_last);
    undo_finish(older);
    env.core.hold_commit = 0;
    check_state("the segment fault");

    // restart, a later load and their commits
    again = env.core.restart(load, index);
    again.spec = 1;
    push(again);
    push(mk_load(0, 0, 0, 2, vlmax_of(0, 2)));
    wait_idle("loads after the segment fault");
    check_state("loads after the segment fault");
  endtask

  task automatic test_seg_fault_buffer();
    undo_setup();
    seg_buffer_round(0);
    seg_buffer_round(DBYTES / 2);
    seg_buffer_round(DBYTES + 3);
  endtask
