  // EXACT BODIES, RESET COMMIT STATE AND CROSS-LANE OPERAND TESTS

  int edge_wait_limit = 4000;

  task automatic edge_stop(string msg);
    fail(msg);
    $error("%s %s %0d stopped during %s", test_name, cfg_name, seed, phase);
    $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
  endtask

  // HELPERS
  function automatic int top_sew();
    return (cfg_elen == 64) ? 3 : 2;
  endfunction

  function automatic bit edge_vtype(int sew, int lmul_log2);
    return (8 << sew) <= cfg_elen && vlmax_of(sew, lmul_log2) >= 1;
  endfunction

  // log2 of EMUL, 0 for the mask layout
  function automatic int edge_emul(int sew, int lmul_log2, int code);
    return (code == 4) ? 0 : lmul_log2 + code - sew;
  endfunction

  // Body range at EEW bits as the specification gives it, empty when
  // last is below first.
  function automatic void body_of(int bits, int vstart, int vl, output int first,
                                  output int last);
    first = 0;
    last  = -1;
    if (vstart >= vl) return;
    first = vstart * bits / DLEN;
    last  = (vl * bits + DLEN - 1) / DLEN - 1;
  endfunction

  function automatic bit [31:0] reg_bits(int base, int emul_log2);
    bit [31:0] bits;
    bits = '0;
    for (int r = base; r < base + emul_regs(emul_log2) && r < 32; r++) bits[r] = 1'b1;
    return bits;
  endfunction

  // an aligned register group clear of the registers taken
  function automatic int free_reg(int emul_log2, bit [31:0] taken);
    int r;
    for (int tries = 0; tries < 200; tries++) begin
      r = pick_reg(emul_log2);
      if ((reg_bits(r, emul_log2) & taken) == 0) return r;
    end
    return -1;
  endfunction

  // An EEW code, EEW 1 among them when mask is set, that gives a legal
  // EMUL at the vtype.
  function automatic int legal_eew(int sew, int lmul_log2, bit mask);
    int code;
    int emul_log2;
    for (int tries = 0; tries < 100; tries++) begin
      code = (mask && chance(20)) ? 4 : rnd_range(0, top_sew());
      emul_log2 = edge_emul(sew, lmul_log2, code);
      if (emul_log2 >= -3 && emul_log2 <= 3) return code;
    end
    return sew;
  endfunction

  // vstart at 0, inside the body, at the first element of the last group,
  // at vl - 1 or at vl
  function automatic int edge_vstart(int vl, int bits);
    int per;
    per = DLEN / bits;
    case (rnd_range(0, 7))
      0, 1, 2: return 0;
      3: return (vl > 1) ? rnd_range(1, vl - 1) : 0;
      4, 5: return ((vl - 1) / per) * per;
      6: return vl - 1;
      default: return vl;
    endcase
  endfunction

  task automatic edge_ports_idle(string what);
    bit busy;
    phase = what;
    for (int left = edge_wait_limit;; left--) begin
      busy = !env.ld.idle();
      foreach (env.rp[p]) if (!env.rp[p].idle()) busy = 1;
      foreach (env.wp[p]) if (!env.wp[p].idle()) busy = 1;
      if (!busy) break;
      if (left == 0) edge_stop($sformatf("%s: port requests not done", what));
      tick(1);
    end
  endtask

  task automatic edge_wait_tag(instr_c ins, string what);
    phase = what;
    for (int left = edge_wait_limit; ins.seq < 0; left--) begin
      if (left == 0) edge_stop($sformatf("%s: instruction not issued", what));
      tick(1);
    end
  endtask

  task automatic edge_wait_commit(instr_c ins, string what);
    phase = what;
    for (int left = edge_wait_limit; !ins.committed; left--) begin
      if (left == 0) edge_stop($sformatf("%s: tag %0d not committed", what, ins.tag));
      tick(1);
    end
  endtask

  // speculative instruction with empty bodies, complete at issue
  function automatic instr_c empty_instr();
    instr_c ins;
    ins = mk_read(8, 0, 0, 0, 0);
    ins.spec = 1;
    return ins;
  endfunction

  // EXACT REGISTER GROUP BODIES
  // At vl = VLMAX, vl x EEW / 8 is the register group of every operand, so
  // the last body group is the last group of the register group (of the
  // register itself at a fractional EMUL when it ends on a group boundary).
  function automatic instr_c exact_traffic(int kind, int sew, int lmul_log2, int eew);
    instr_c ins;
    int vl;
    int emul_log2;
    bit [31:0] taken;
    vl = vlmax_of(sew, lmul_log2);
    emul_log2 = edge_emul(sew, lmul_log2, eew);
    case (kind)
      K_LOAD: ins = mk_load(pick_reg(emul_log2), eew, sew, lmul_log2, vl);
      K_STORE: ins = mk_store(pick_reg(emul_log2), eew, sew, lmul_log2, vl);
      K_MASK: begin
        ins = new_instr(K_MASK, sew, lmul_log2, vl);
        ins.vm = chance(50) ? 0 : 1;
        ins.src_en[0] = 1;
        ins.src_en[1] = 1;
        ins.src_reg[0] = pick_reg(lmul_log2);
        ins.src_reg[1] = pick_reg(lmul_log2);
        taken = reg_bits(ins.src_reg[0], lmul_log2) | reg_bits(ins.src_reg[1], lmul_log2);
        if (ins.vm == 0) taken[0] = 1'b1;
        ins.vd_en = 1;
        ins.vd_eew = 4;
        ins.vd_reg = free_reg(0, taken);
      end
      default: begin
        // vs2 at EEW, as an index or a widening source, vs1 and vd at SEW
        ins = new_instr(K_ALU, sew, lmul_log2, vl);
        ins.src_en[1] = 1;
        ins.src_eew[1] = eew;
        ins.src_reg[1] = pick_reg(emul_log2);
        ins.vm = chance(40) ? 0 : 1;
        taken = reg_bits(ins.src_reg[1], emul_log2);
        if (ins.vm == 0) taken[0] = 1'b1;
        ins.vd_en = 1;
        ins.vd_reg = free_reg(lmul_log2, taken);
        if (chance(50)) begin
          ins.src_en[0] = 1;
          ins.src_reg[0] = free_reg(lmul_log2, reg_bits(ins.vd_reg, lmul_log2));
        end
      end
    endcase
    ins.vstart = edge_vstart(vl, eew_bits((kind == K_MASK) ? sew : eew));
    return ins;
  endfunction

  // Full-length loads, stores and operations at every vtype and EEW, then
  // segment operands whose every field fills its register group.
  task automatic exact_traffic_pass(int share);
    instr_c ins;
    int emul_log2;
    int sew;
    int eew;
    int lmul_log2;
    int nf;
    int count;
    count = 0;
    for (int s = 0; s <= top_sew(); s++)
    for (int l = -3; l <= 3; l++) begin
      if (!edge_vtype(s, l)) continue;
      for (int e = 0; e <= top_sew(); e++) begin
        emul_log2 = edge_emul(s, l, e);
        if (emul_log2 < -3 || emul_log2 > 3) continue;
        if (!chance(share)) continue;
        push(exact_traffic(K_LOAD, s, l, e));
        push(exact_traffic(K_STORE, s, l, e));
        push(exact_traffic(K_ALU, s, l, e));
        count += 3;
      end
      if (s == 0 && l == 3 || chance(share / 4)) begin
        push(exact_traffic(K_MASK, s, l, s));
        count++;
      end
    end
    for (int emul = 0; emul <= 2; emul++)
    for (int round = 0; round < 2; round++) begin
      seg_vtype(emul, sew, eew, lmul_log2);
      if (sew < 0) continue;
      nf = (round == 0) ? 8 >> emul : rnd_range(2, 8 >> emul);
      ins = seg_load(seg_reg(emul, nf), eew, sew, lmul_log2, vlmax_of(sew, lmul_log2), nf);
      ins.vstart = edge_vstart(ins.vl, eew_bits(eew));
      push(ins);
      ins = seg_store(seg_reg(emul, nf), eew, sew, lmul_log2, vlmax_of(sew, lmul_log2), nf);
      ins.vstart = edge_vstart(ins.vl, eew_bits(eew));
      push(ins);
      count += 2;
    end
    wait_idle("full-length traffic");
    $display("CHECK body_exact_group %s: %0d full-length instructions", cfg_name, count);
  endtask

  // A full-length instruction for the boundary probe: vs2 at the EEW
  // probed, vs1 and the destination at other EEWs, the mask in some rounds
  // and a cross-lane vs3 in others.
  function automatic instr_c exact_probe_instr(int sew, int lmul_log2, int eew, bit mask);
    instr_c ins;
    bit [31:0] taken;
    int code;
    int emul_log2;
    ins = new_instr(K_READ, sew, lmul_log2, vlmax_of(sew, lmul_log2));
    ins.vm = (mask || chance(40)) ? 0 : 1;
    taken = '0;
    if (ins.vm == 0) taken[0] = 1'b1;
    code = legal_eew(sew, lmul_log2, 1);
    emul_log2 = edge_emul(sew, lmul_log2, code);
    ins.vd_en = 1;
    ins.vd_eew = code;
    ins.vd_reg = free_reg(emul_log2, taken);
    taken = reg_bits(ins.vd_reg, emul_log2);
    ins.src_en[1] = 1;
    ins.src_eew[1] = eew;
    ins.src_reg[1] = free_reg(edge_emul(sew, lmul_log2, eew), taken);
    if (chance(60)) begin
      code = legal_eew(sew, lmul_log2, 1);
      ins.src_en[0] = 1;
      ins.src_eew[0] = code;
      ins.src_reg[0] = free_reg(edge_emul(sew, lmul_log2, code), taken);
    end
    if (chance(50)) begin
      code = legal_eew(sew, lmul_log2, 1);
      ins.src_en[2] = 1;
      ins.src_xlane[2] = 1;
      ins.src_eew[2] = code;
      ins.src_reg[2] = free_reg(edge_emul(sew, lmul_log2, code), taken);
    end
    ins.ld_port = chance(50);
    ins.vstart = edge_vstart(ins.vl, eew_bits(eew));
    return ins;
  endfunction

  // index of the element at byte offset of a cross-lane operand
  function automatic int exact_index(int bits, int offset);
    return (bits == 1) ? offset * 8 : offset / (bits / 8);
  endfunction

  // The read of the last group of an operand, returning its grant cycle.
  task automatic exact_last_read(instr_c ins, int opnd, int group, int port, output int granted);
    granted = -1;
    env.rp[port].push_raw(ins.tag, opnd, group, 0);
    for (int left = edge_wait_limit; granted < 0; left--) begin
      if (left == 0) edge_stop($sformatf("last read of tag %0d operand %0d not granted", ins.tag, opnd));
      tick(1);
      if (s_rd_valid[port] && s_rd_ready[port] && int'(s_rd_tag[port*3+:3]) == ins.tag &&
          int'(s_rd_opnd[port*2+:2]) == opnd && int'(s_rd_group[port*GRP_W+:GRP_W]) == group)
        granted = now + 1;
    end
  endtask

  // BOUNDARY PROBE
  // Every source is read to one group short of its end, with refused reads
  // just outside the body and of its last group out of order, and the
  // destination is closed except for its last group. The probe is then
  // committed and seven empty instructions follow, so the next issue needs
  // its slot. The last read of every source, the closing write of the last
  // destination group and the cross-lane release come in a random order,
  // and the issue must wait for the last of them. Refusals of an operand
  // read to its end, of a closed group and of a released cross-lane operand
  // are tried while the probe is still held by another part.
  task automatic exact_probe(instr_c ins, int round);
    instr_c fillers[$];
    instr_c next;
    xl_req_c last_request;
    int first[4];
    int last[4];
    int port[4];
    int dest_first;
    int dest_last;
    int bits;
    int span;
    int used;
    int order[$];
    int swap;
    int pick;
    int final_cycle;
    int commit_cycle;
    int granted;
    int part;
    bit xlane;
    wait_idle("before a boundary probe");
    env.core.hold_commit = 1;
    undo_manual(ins);
    body_of(eew_bits(ins.vd_eew), ins.vstart, ins.vl, dest_first, dest_last);
    if (dest_last >= dest_first && sub_log_need(ins.vd_reg, dest_first, dest_last) > UNDO_SUB_DEPTH)
      ins.spec = 0;
    else if (chance(20)) ins.spec = 0;
    push(ins);
    wait_issued();
    ins.bodies();
    xlane = ins.src_en[2] != 0 && ins.src_xlane[2] != 0;
    phase = $sformatf("boundary probe %0d", round);

    // bodies against the testbench's own
    used = 0;
    for (int o = 0; o < 4; o++) begin
      first[o] = 0;
      last[o]  = -1;
      port[o]  = 0;
      if (!ins.declared(o)) continue;
      bits = (o == 3) ? 1 : eew_bits(ins.src_eew[o]);
      body_of(bits, ins.vstart, ins.vl, first[o], last[o]);
      if (first[o] != ins.lo[o] || last[o] != ins.hi[o])
        fail($sformatf(
             "probe %0d: operand %0d body %0d..%0d, the testbench computes %0d..%0d",
             round,
             o,
             first[o],
             last[o],
             ins.lo[o],
             ins.hi[o]
             ));
      port[o] = used % NR;
      used++;
    end
    if (dest_first != ins.dlo || dest_last != ins.dhi)
      fail($sformatf(
           "probe %0d: destination body %0d..%0d, the testbench computes %0d..%0d",
           round,
           dest_first,
           dest_last,
           ins.dlo,
           ins.dhi
           ));

    // SOURCES UP TO THEIR LAST GROUP
    for (int o = 0; o < 4; o++) begin
      if (!ins.declared(o)) continue;
      if (last[o] < first[o]) begin
        env.rp[port[o]].push_raw(ins.tag, o, 0, ERR_RANGE);
        env.rp[port[o]].push_raw(ins.tag, o, NGRP - 1, ERR_RANGE);
        continue;
      end
      if (first[o] > 0) env.rp[port[o]].push_raw(ins.tag, o, first[o] - 1, ERR_RANGE);
      if (last[o] + 1 < NGRP) env.rp[port[o]].push_raw(ins.tag, o, last[o] + 1, ERR_RANGE);
      if (last[o] > first[o]) env.rp[port[o]].push_raw(ins.tag, o, last[o], ERR_ORDER);
      for (int g = first[o]; g < last[o]; g++) env.rp[port[o]].push_raw(ins.tag, o, g, 0);
    end

    // DESTINATION UP TO ITS LAST GROUP
    if (dest_last < dest_first) begin
      env.wp[0].add(raw_item(ins.tag, 0, 1, ERR_RANGE));
      if (ins.ld_port) env.ld.add(raw_item(ins.tag, NGRP - 1, 1, ERR_RANGE));
    end else begin
      if (dest_last + 1 < NGRP) begin
        env.wp[NW-1].add(raw_item(ins.tag, dest_last + 1, 1, ERR_RANGE));
        if (ins.ld_port) env.ld.add(raw_item(ins.tag, dest_last + 1, 1, ERR_RANGE));
      end
      if (dest_first > 0) env.wp[0].add(raw_item(ins.tag, dest_first - 1, 1, ERR_RANGE));
      for (int g = dest_first; g < dest_last; g++)
        if (ins.ld_port && g % 2 == 1) env.ld.add(raw_item(ins.tag, g, 1, 0));
        else env.wp[g%NW].add(raw_item(ins.tag, g, 1, 0));
      env.wp[dest_last%NW].add(raw_item(ins.tag, dest_last, 0, 0));
    end

    // CROSS-LANE WINDOWS AT THE END OF THE REGISTER GROUP
    if (xlane) begin
      bits = eew_bits(ins.src_eew[2]);
      span = xl.span_bytes(ins, 2);
      xl.push(ins, 2, exact_index(bits, (span > DBYTES) ? span - DBYTES : 0), 0);
      xl.push(ins, 2, exact_index(bits, span - ((bits > 8) ? bits / 8 : 1)), 0);
      if (span > DBYTES / 2) xl.push(ins, 2, exact_index(bits, span - DBYTES / 2), 0);
      xl.push_raw(ins.tag, 2, exact_index(bits, span), 0, ERR_RANGE);
      xl.push_raw(ins.tag, 2, (1 << VL_W) - 1, 1, ERR_RANGE);
      xl_wait("cross-lane windows at the end of the register group");
    end
    edge_ports_idle("probe requests up to the last groups");
    if (dest_last > dest_first) begin
      env.wp[0].add(raw_item(ins.tag, dest_first, 1, ERR_CLOSED));
      if (ins.ld_port) env.ld.add(raw_item(ins.tag, dest_first, 0, ERR_CLOSED));
      edge_ports_idle("writes to a closed group");
    end

    // COMMIT, THEN SEVEN MORE TAGS
    env.core.cmt_force = ins;
    edge_wait_commit(ins, "commit of the probe");
    commit_cycle = env.core.cmt_cycle;
    env.core.hold_commit = 0;
    for (int k = 0; k < 7; k++) begin
      fillers.push_back(empty_instr());
      push(fillers[k]);
    end
    next = empty_instr();
    push(next);
    edge_wait_tag(fillers[6], "seven empty instructions");

    // REMAINING PARTS
    for (int o = 0; o < 4; o++) if (ins.declared(o) && last[o] >= first[o]) order.push_back(o);
    if (dest_last >= dest_first) order.push_back(4);
    if (xlane) order.push_back(5);
    for (int k = order.size() - 1; k > 0; k--) begin
      pick = rnd_range(0, k);
      swap = order[k];
      order[k] = order[pick];
      order[pick] = swap;
    end
    final_cycle = commit_cycle;
    foreach (order[k]) begin
      tick(12);
      if (next.seq >= 0)
        fail($sformatf(
             "probe %0d: tag %0d issued again at cycle %0d, with %0d of its %0d remaining parts done",
             round,
             next.tag,
             next.issue_cycle,
             k,
             order.size()
             ));
      part = order[k];
      if (part < 4) begin
        exact_last_read(ins, part, last[part], port[part], granted);
        final_cycle = granted;
        if (k + 1 < order.size()) begin
          env.rp[port[part]].push_raw(ins.tag, part, last[part], ERR_RANGE);
          env.rp[port[part]].push_raw(ins.tag, part, first[part], ERR_RANGE);
          edge_ports_idle("reads after the last group");
        end
      end else if (part == 4) begin
        env.wp[dest_last%NW].add(raw_item(ins.tag, dest_last, 1, 0));
        phase = "closing write of the last destination group";
        for (int left = edge_wait_limit; !ins.closed.exists(dest_last); left--) begin
          if (left == 0) edge_stop("closing write of the last destination group not accepted");
          tick(1);
        end
        final_cycle = ins.closed[dest_last];
        if (k + 1 < order.size()) begin
          env.wp[0].add(raw_item(ins.tag, dest_last, 1, ERR_CLOSED));
          if (ins.ld_port) env.ld.add(raw_item(ins.tag, dest_last, 1, ERR_CLOSED));
          edge_ports_idle("writes to the closed last group");
        end
      end else begin
        bits = eew_bits(ins.src_eew[2]);
        xl.push(ins, 2, 0, 1);
        last_request = xl.q[$];
        xl_wait("cross-lane release");
        final_cycle = last_request.ready_at;
        if (k + 1 < order.size()) begin
          xl.push_raw(ins.tag, 2, 0, 1, ERR_ORDER);
          xl_wait("cross-lane request after the release");
        end
      end
    end
    ins.reads_left = 0;
    edge_wait_tag(next, "issue after the probe completes");
    if (next.tag != ins.tag)
      fail($sformatf("probe %0d: the eighth issue took tag %0d, the probe's is %0d", round, next.tag,
                     ins.tag));
    if (next.issue_cycle <= final_cycle)
      fail($sformatf(
           "probe %0d: tag %0d issued again at cycle %0d, its last part was done at %0d",
           round,
           next.tag,
           next.issue_cycle,
           final_cycle
           ));
    $display(
        "CHECK body_exact_group %s: probe %0d %s, tag %0d issued again %0d cycles after its last part",
        cfg_name, round, ins.text(), next.tag, next.issue_cycle - final_cycle);
    undo_finish(ins);
    wait_idle("after a boundary probe");
  endtask

  // UNDO ROOM AFTER A FULL-LENGTH RESERVATION
  // A speculative writer of a whole register group (its body cut to the
  // last group where the whole group does not fit a sub-log) reserves its
  // exact body count per sub-log. A second speculative writer must then be
  // taken when every sub-log keeps its RES_BOUND free, and held with the
  // stall event raised when one does not, until the first commits.
  task automatic exact_room_probe(int round);
    instr_c first;
    instr_c second;
    int count[16];
    int emul;
    int other;
    int low;
    int high;
    int most;
    int room;
    int bound;
    int stalls;
    int commit_at;
    data_t none[int];
    wait_idle("before an undo room probe");
    env.core.hold_commit = 1;
    emul = chance(50) ? 3 : rnd_range(0, 2);
    first = new_instr(K_ALU, 0, emul, vlmax_of(0, emul));
    first.vd_en = 1;
    first.vd_reg = pick_reg(emul);
    first.vstart = edge_vstart(first.vl, 8);
    body_of(8, first.vstart, first.vl, low, high);
    if (high >= low && sub_log_need(first.vd_reg, low, high) > UNDO_SUB_DEPTH) begin
      first.vstart = high * DBYTES;
      low = high;
    end
    undo_manual(first);
    push(first);
    wait_issued();
    first.bodies();

    // free entries from the bank map, without the model
    foreach (count[k]) count[k] = 0;
    for (int g = low; g <= high; g++)
      count[bank_of(first.vd_reg + g / WPR, g % WPR) % UNDO_SUBS]++;
    most = 0;
    foreach (count[k]) if (count[k] > most) most = count[k];
    room = UNDO_SUB_DEPTH - most;
    for (int k = 0; k < UNDO_SUBS; k++)
      if (dvr_model_undo_free(k) != UNDO_SUB_DEPTH - count[k])
        fail($sformatf(
             "room probe %0d: sub-log %0d has %0d free entries in the model, the bank map gives %0d",
             round,
             k,
             dvr_model_undo_free(k),
             UNDO_SUB_DEPTH - count[k]
             ));

    // an EMUL whose RES_BOUND is the room left, or one above it in odd
    // rounds, where one group more or less in the reservation turns the
    // ready
    other = rnd_range(0, 3);
    for (int e = 0; e <= 3; e++) if (res_bound(e) == room + round % 2) other = e;
    second = new_instr(K_ALU, 0, other, vlmax_of(0, other));
    second.vd_en = 1;
    second.vd_reg = free_reg(other, reg_bits(first.vd_reg, emul));
    body_of(8, 0, second.vl, low, high);
    bound = res_bound(other);
    undo_manual(second);
    if (sub_log_need(second.vd_reg, low, high) > UNDO_SUB_DEPTH) second.intent = ERR_UNDO;
    stalls = env.st_undo;
    push(second);
    tick(16);
    if (room >= bound && second.seq < 0)
      fail($sformatf(
           "room probe %0d: speculative issue at EMUL %0d held with %0d free entries in the fullest sub-log, RES_BOUND %0d",
           round,
           1 << other,
           room,
           bound
           ));
    if (room < bound && (second.seq >= 0 || env.st_undo == stalls))
      fail($sformatf(
           "room probe %0d: speculative issue at EMUL %0d with %0d free entries in the fullest sub-log, RES_BOUND %0d, issued %0d, stall cycles %0d",
           round,
           1 << other,
           room,
           bound,
           second.seq >= 0,
           env.st_undo - stalls
           ));
    $display(
        "CHECK body_exact_group %s: room probe %0d, writer of %0d groups at EMUL %0d leaves %0d free entries, RES_BOUND(%0d) %0d, issue %s",
        cfg_name, round, first.dhi - first.dlo + 1, 1 << emul, room, 1 << other, bound,
        (second.seq >= 0) ? string'("taken") : string'("held"));
    env.core.cmt_force = first;
    edge_wait_commit(first, "commit of the first writer");
    commit_at = env.core.cmt_cycle;
    edge_wait_tag(second, "second writer after the commit");
    if (room < bound && second.issue_cycle <= commit_at)
      fail($sformatf("room probe %0d: held issue taken at cycle %0d, the commit was at %0d", round,
                     second.issue_cycle, commit_at));
    xl_write_dest(first, none, "first writer's groups");
    undo_finish(first);
    if (second.exp_err == 0) xl_write_dest(second, none, "second writer's groups");
    undo_finish(second);
    env.core.hold_commit = 0;
    wait_idle("after an undo room probe");
  endtask

  task automatic test_body_exact_group();
    int round;
    int sew;
    int lmul_log2;
    int share;
    undo_init_regs();
    env.set_idle(5, 5, 5);
    share = (cfg_name == "large" || cfg_name == "wide") ? 35 : 100;

    // FULL-LENGTH TRAFFIC
    exact_traffic_pass(share);

    // with kills and faults
    env.core.kill_en = 1;
    env.core.fault_en = 1;
    env.core.fault_pct = 2;
    env.core.restart_faults = 1;
    exact_traffic_pass(share / 2);
    env.core.kill_en = 0;
    env.core.fault_en = 0;
    env.core.restart_faults = 0;
    wait_idle("full-length traffic with kills");

    // BOUNDARY PROBES
    // every EMUL at every EEW of vs2, then the whole mask register
    env.set_idle(0, 0, 0);
    round = 0;
    for (int emul_log2 = -3; emul_log2 <= 3; emul_log2++)
    for (int eew = 0; eew <= top_sew(); eew++) begin
      sew = -1;
      for (int tries = 0; tries < 40 && sew < 0; tries++) begin
        sew = rnd_range(0, top_sew());
        lmul_log2 = emul_log2 - eew + sew;
        if (lmul_log2 < -3 || lmul_log2 > 3 || !edge_vtype(sew, lmul_log2)) sew = -1;
      end
      if (sew < 0) continue;
      exact_probe(exact_probe_instr(sew, lmul_log2, eew, 0), round++);
    end
    for (int k = 0; k < 3; k++) exact_probe(exact_probe_instr(0, 3, 0, 1), round++);
    for (int k = 0; k < 16; k++) exact_room_probe(k);
    $display("CHECK body_exact_group %s: %0d boundary probes, %0d refused cross-lane requests",
             cfg_name, round, xl.st_refused);
    if (round < 7) fail($sformatf("body_exact_group: only %0d boundary probes ran", round));
    check_state("boundary probes");
  endtask

  // RESET AND THE COMMIT STATE OF THE SLOTS
  // A commit with no instruction of the testbench behind it, with the code
  // the status port must give one cycle after the handshake.
  task automatic commit_probe(int tag, int code, string what);
    phase = what;
    env.core.raw_cmt.push_back(tag);
    for (int left = edge_wait_limit;; left--) begin
      if (left == 0) edge_stop($sformatf("%s: commit of tag %0d not sent", what, tag));
      tick(1);
      if (s_cmt_valid && int'(s_cmt_tag) == tag) break;
    end
    tick(1);
    if (m_err_valid[SRC_COMMIT] != (code != 0) ||
        code != 0 && (int'(m_err_code[SRC_COMMIT*4+:4]) != code ||
                      int'(m_err_tag[SRC_COMMIT*3+:3]) != tag))
      fail($sformatf(
           "%s: commit of tag %0d, expected code %0d, seen valid %0d code %0d tag %0d",
           what,
           tag,
           code,
           m_err_valid[SRC_COMMIT],
           m_err_code[SRC_COMMIT*4+:4],
           m_err_tag[SRC_COMMIT*3+:3]
           ));
  endtask

  // A kill or fault of the tag, with a commit in the same cycle when one is
  // given. A refused request is checked on the status port, and an accepted
  // one must raise rollback done three cycles after its handshake, which
  // the core checks for tag, fault flag and vstart.
  task automatic kill_probe(int tag, bit fault, int index, int code, string what,
                            instr_c commit = null);
    int rollbacks;
    int commit_code;
    phase = what;
    rollbacks = env.core.rb_count;
    env.core.raw_kill(tag, fault, index, code);
    if (commit != null) env.core.cmt_force = commit;
    for (int left = edge_wait_limit;; left--) begin
      if (left == 0) edge_stop($sformatf("%s: %s of tag %0d not taken", what, kill_word(fault), tag));
      tick(1);
      if (s_kill_valid && s_kill_ready) break;
    end
    if (int'(s_kill_tag) != tag || (commit != null && !(s_cmt_valid && int'(s_cmt_tag) == commit.tag)))
      fail($sformatf("%s: the %s of tag %0d and its commit did not go out together", what,
                     kill_word(fault), tag));
    tick(1);
    if (m_err_valid[SRC_KILL] != (code != 0) ||
        code != 0 && (int'(m_err_code[SRC_KILL*4+:4]) != code ||
                      int'(m_err_tag[SRC_KILL*3+:3]) != tag))
      fail($sformatf(
           "%s: %s of tag %0d, expected code %0d, seen valid %0d code %0d tag %0d",
           what,
           kill_word(fault),
           tag,
           code,
           m_err_valid[SRC_KILL],
           m_err_code[SRC_KILL*4+:4],
           m_err_tag[SRC_KILL*3+:3]
           ));
    if (commit != null) begin
      commit_code = (commit.tag == tag && code == 0) ? ERR_COMMIT : 0;
      if (m_err_valid[SRC_COMMIT] != (commit_code != 0))
        fail($sformatf(
             "%s: commit of tag %0d beside the %s of tag %0d, expected code %0d, seen valid %0d code %0d",
             what,
             commit.tag,
             kill_word(fault),
             tag,
             commit_code,
             m_err_valid[SRC_COMMIT],
             m_err_code[SRC_COMMIT*4+:4]
             ));
    end
    if (code != 0) return;
    for (int left = edge_wait_limit; env.core.kill_wait_rb; left--) begin
      if (left == 0) edge_stop($sformatf("%s: no rollback done", what));
      tick(1);
    end
    if (env.core.rb_count != rollbacks + 1 || env.core.rb_last != 3)
      fail($sformatf("%s: rollback done %0d cycles after the %s of tag %0d, expected 3", what,
                     env.core.rb_last, kill_word(fault), tag));
    wait_drain(what);
  endtask

  // The first cycle after reset carries a commit of tag 0 beside its first
  // issue, which the commit cannot name, or a commit or a kill of tag 0
  // alone. Commits, kills and faults of every other tag, none issued since
  // the reset, are refused, and tag 0 then commits.
  task automatic first_cycle_probe(int variant, string what);
    instr_c first;
    int src;
    int code;
    int issue_at;
    env.core.hold_commit = 1;
    env.core.prog.delete();
    first = empty_instr();
    first.intent = 0;
    src = SRC_COMMIT;
    code = ERR_COMMIT;
    if (variant == 2) begin
      env.core.raw_kill(0, 0, 0, ERR_KILL);
      src  = SRC_KILL;
      code = ERR_KILL;
    end else begin
      env.core.raw_cmt.push_back(0);
    end
    if (variant == 0) begin
      env.core.prog.push_back(first);
      env.core.fast = 1;
    end
    issue_at = now + 2;
    tick(1);
    if (variant == 0 && !(s_iss_valid && s_iss_ready && s_cmt_valid && s_cmt_tag == 3'd0) ||
        variant == 1 && !(s_cmt_valid && s_cmt_tag == 3'd0) ||
        variant == 2 && !(s_kill_valid && s_kill_ready && s_kill_tag == 3'd0))
      fail($sformatf(
           "%s: first cycle after reset, issue valid %0d ready %0d, commit valid %0d tag %0d, kill valid %0d ready %0d",
           what,
           s_iss_valid,
           s_iss_ready,
           s_cmt_valid,
           s_cmt_tag,
           s_kill_valid,
           s_kill_ready
           ));
    tick(1);
    if (!(m_err_valid[src] && int'(m_err_code[src*4+:4]) == code && m_err_tag[src*3+:3] == 3'd0))
      fail($sformatf(
           "%s: %s of tag 0 in the first cycle after reset gave valid %0d code %0d, expected code %0d",
           what,
           (variant == 2) ? "a kill" : "a commit",
           m_err_valid[src],
           m_err_code[src*4+:4],
           code
           ));
    if (variant == 0) begin
      if (first.tag != 0 || first.issue_cycle != issue_at)
        fail($sformatf("%s: the first issue took tag %0d at cycle %0d, expected tag 0 at %0d",
                       what, first.tag, first.issue_cycle, issue_at));
    end else begin
      push(first);
      wait_issued();
      if (first.tag != 0)
        fail($sformatf("%s: the first issue after reset took tag %0d", what, first.tag));
    end
    for (int t = 1; t < 8; t++) commit_probe(t, ERR_COMMIT, what);
    for (int t = 1; t < 8; t++) kill_probe(t, t % 2, 0, ERR_KILL, what);
    env.core.cmt_force = first;
    edge_wait_commit(first, what);
    env.core.hold_commit = 0;
    wait_idle(what);
  endtask

  // Eight tags in turn, each first instance a speculative writer that is
  // killed or faulted, after refused commits, kills and faults of the tags
  // around it. The second instance varies, and commits.
  task automatic tag_sweep(int round, string what);
    instr_c first;
    instr_c second;
    int tag;
    int reg_num;
    int group;
    int index;
    for (int k = 0; k < 8; k++) begin
      env.core.hold_commit = 1;
      tag = dvr_model_expected_tag();
      reg_num = 16 + (round * 3 + k) % 16;
      group = (round + k) % WPR;
      first = one_group_writer(reg_num, group);
      push(first);
      wait_issued();
      if (first.tag != tag) fail($sformatf("%s: issue took tag %0d, expected %0d", what, first.tag, tag));
      wait_closed(first, group, what);

      // tags after it not issued since the reset, or retired
      commit_probe((tag + 1) % 8, ERR_COMMIT, what);
      kill_probe((tag + 1) % 8, 0, 0, ERR_KILL, what);
      kill_probe((tag + 1) % 8, 1, 0, ERR_KILL, what);
      kill_probe((tag + 7) % 8, 0, 0, ERR_KILL, what);
      commit_probe((tag + 7) % 8, ERR_COMMIT, what);
      kill_probe(tag, 1, first.vl, ERR_KILL, what);

      // the first instance goes, and the tag goes out again
      case ((round + k) % 3)
        0: kill_probe(tag, 0, 0, 0, what);
        1: begin
          index = rnd_range(first.vstart, first.vl - 1);
          kill_probe(tag, 1, index, 0, what);
        end
        default: kill_probe(tag, 0, 0, 0, what, first);
      endcase
      if (dvr_model_expected_tag() != tag)
        fail($sformatf("%s: expected tag %0d after the rollback of tag %0d", what,
                       dvr_model_expected_tag(), tag));
      case ((round + k) % 4)
        0: second = one_group_writer(reg_num, group);
        1: begin
          second = empty_instr();
          second.spec = 0;
        end
        2: begin
          second = mk_read(reg_num, 0, 0, 0, vlmax_of(0, 0));
          second.vill = 1;
          second.intent = 1;
          second.spec = 1;
        end
        default: begin
          second = mk_read(reg_num, 0, 0, 0, vlmax_of(0, 0));
          second.spec = 1;
        end
      endcase
      push(second);
      wait_issued();
      if (second.tag != tag)
        fail($sformatf("%s: the issue after the rollback of tag %0d took tag %0d", what, tag,
                       second.tag));
      env.core.hold_commit = 0;
      wait_idle(what);
    end
  endtask

  // Eight first instances, all speculative, none committed: writers, empty
  // instructions and refused issues. The ninth issue must wait for the
  // commit of the first. With every slot full again, a commit and a fault
  // of a tag that is not the oldest uncommitted are refused, and a fault
  // beside a commit of the next older tag is accepted.
  task automatic slot_sweep(int round, string what);
    instr_c list[$];
    instr_c ins;
    instr_c next;
    int held;
    int commit_at;
    int writers;
    env.core.hold_commit = 1;
    writers = 0;
    for (int k = 0; k < 8; k++) begin
      case ((k + round) % 4)
        0, 3: begin
          // as many uncommitted writers as the fullest sub-log lets issue
          if (writers < crowd_size()) ins = one_group_writer(24 + k % 8, k % WPR);
          else ins = empty_instr();
          writers += ins.kind == K_ALU;
        end
        1: begin
          ins = mk_read(8, 0, 0, 0, vlmax_of(0, 0) + 1);
          ins.intent = 5;
          ins.spec = 1;
        end
        default: ins = empty_instr();
      endcase
      list.push_back(ins);
      push(ins);
    end
    wait_issued();
    foreach (list[k]) if (list[k].kind == K_ALU) wait_closed(list[k], k % WPR, what);

    // NINTH ISSUE
    next = empty_instr();
    push(next);
    held = 0;
    for (int c = 0; c < 24; c++) begin
      tick(1);
      if (s_iss_valid && !s_iss_ready) held++;
    end
    if (next.seq >= 0 || held == 0)
      fail($sformatf(
           "%s: ninth issue with eight first instances uncommitted, issued %0d, held %0d cycles",
           what,
           next.seq >= 0,
           held
           ));
    env.core.cmt_force = list[0];
    edge_wait_commit(list[0], what);
    commit_at = env.core.cmt_cycle;
    edge_wait_tag(next, what);
    if (next.tag != list[0].tag || next.issue_cycle <= commit_at)
      fail($sformatf("%s: ninth issue took tag %0d at cycle %0d, after the commit of tag %0d at %0d",
                     what, next.tag, next.issue_cycle, list[0].tag, commit_at));

    // EVERY SLOT FULL AGAIN
    env.core.cmt_force = list[1];
    edge_wait_commit(list[1], what);
    commit_probe(list[3].tag, ERR_COMMIT, what);
    if (list[3].kind == K_ALU) begin
      kill_probe(list[3].tag, 1, list[3].vstart, ERR_KILL, what);
      kill_probe(list[3].tag, 1, list[3].vstart, 0, what, list[2]);
    end else begin
      kill_probe(list[3].tag, 0, 0, 0, what, list[2]);
    end
    env.core.hold_commit = 0;
    wait_idle(what);
  endtask

  // States before a mid-run reset: idle long after the last write, random
  // traffic in flight, full slots committed but incomplete, a rollback
  // running, and a commit in the last cycle before the reset.
  task automatic reset_setup(int round);
    instr_c list[$];
    instr_c ins;
    int cycles;
    case (round % 5)
      0: tick(300);
      1: begin
        cycles = rnd_range(100, 300);
        env.set_idle(15, 15, 15);
        for (int c = 0; c < cycles; c++) begin
          if (env.core.prog.size() < 4) env.core.prog.push_back(gen_random(pick_kind(), 3));
          tick(1);
        end
        env.set_idle(0, 0, 0);
      end
      2: begin
        tick(300);
        env.core.hold_commit = 1;
        for (int k = 0; k < 8; k++) begin
          ins = mk_read(k % 8, 0, 0, 0, vlmax_of(0, 0));
          undo_manual(ins);
          list.push_back(ins);
          push(ins);
        end
        wait_issued();
        for (int k = 0; k < 5; k++) begin
          env.core.cmt_force = list[k];
          edge_wait_commit(list[k], "commits before the reset");
        end
      end
      3: begin
        tick(300);
        env.core.hold_commit = 1;
        for (int k = 0; k < 4; k++) begin
          ins = (k < crowd_size()) ? one_group_writer(8 + k, k % WPR) : empty_instr();
          list.push_back(ins);
          push(ins);
        end
        wait_issued();
        foreach (list[k])
          if (list[k].kind == K_ALU) wait_closed(list[k], k % WPR, "writers before the reset");
        env.core.request_kill(list[1], 0, 0);
        while (env.core.kill_pending()) tick(1);
        tick(rnd_range(0, 3));
      end
      default: begin
        tick(300);
        env.core.hold_commit = 1;
        ins = empty_instr();
        push(ins);
        wait_issued();
        env.core.cmt_force = ins;
        tick(1);
        if (!(s_cmt_valid && int'(s_cmt_tag) == ins.tag))
          fail("commit before the reset not sent in the cycle before it");
      end
    endcase
    env.reset(rnd_range(1, 4));
    while (env.rst_pending != 0) tick(1);
    env.core.prog.delete();
    env.core.hold_commit = 0;
    env.set_idle(0, 0, 0);
  endtask

  task automatic test_reset_commit();
    int rounds;
    string what;
    env.set_idle(0, 0, 0);
    env.check_perf_sum = 0;

    // POWER-UP
    // register contents are unknown, so only the control state is checked
    slot_sweep(0, "first instances after power-up");
    tag_sweep(0, "tags after power-up");
    env.reset(2);
    while (env.rst_pending != 0) tick(1);
    first_cycle_probe(0, "first cycle after the second reset");

    // MID-RUN RESETS
    init_regs();
    rounds = (cfg_name == "large" || cfg_name == "wide") ? 5 : 10;
    for (int round = 1; round <= rounds; round++) begin
      reset_setup(round);
      what = $sformatf("reset round %0d", round);
      // The model clears its slots at the end of the last reset cycle, so
      // a sweep that asks it for the expected tag starts a cycle later.
      if (round % 2 == 1) first_cycle_probe(round / 2 % 3, what);
      else tick(1);
      if (round % 3 == 0) begin
        slot_sweep(round, what);
        tag_sweep(round, what);
      end else begin
        tag_sweep(round, what);
        slot_sweep(round, what);
      end
      $display("CHECK reset_commit %s: %s done, %0d refused kills, %0d rollbacks so far", cfg_name,
               what, env.core.refused_kills, env.core.rb_count);
      init_regs();
    end
    for (int i = 0; i < 100; i++) push(gen_random(pick_kind(), 3));
    wait_idle("traffic after the last reset");
  endtask

  // CROSS-LANE REQUESTS OF THE MASK OR AN ORDINARY OPERAND
  // A reader R declares the mask or not, one cross-lane source, one source
  // read through the read ports and a destination, which it closes last so
  // that its tag stays in flight to the end. Older writers keep v0 and the
  // ordinary source open while a stream of cross-lane requests naming the
  // mask, the ordinary source or an undeclared operand runs across their
  // closing writes. Each must be refused with ERR_OPERAND in its first
  // cycle, before and after the RAW clears, and none may release the
  // cross-lane source, which a younger writer of its registers shows.
  // The read-port reads of the mask and the ordinary source must wait for
  // the same closing writes.
  task automatic mask_round(int round);
    instr_c mask_writer;
    instr_c data_writer;
    instr_c reader;
    instr_c younger;
    instr_c list[$];
    wr_item_c items[$];
    xl_req_c last_request;
    data_t none[int];
    int variant;
    int sew;
    int lmul_log2;
    int xl_opnd;
    int plain_opnd;
    int xl_reg;
    int plain_reg;
    int span;
    int writes;
    int count;
    int opnd;
    int index;
    int first_close;
    int last_close;
    int stream_first;
    int stream_last;
    int taken_before;
    int notin;
    int port;
    bit [31:0] taken;
    variant = round % 4;
    xl_vtype(sew, lmul_log2);
    env.core.hold_commit = 1;

    // REGISTERS
    reader = new_instr(K_READ, sew, lmul_log2, vlmax_of(sew, lmul_log2));
    reader.vm = (variant == 2) ? 1 : 0;
    xl_opnd = (variant == 3) ? 0 : 1;
    plain_opnd = 1 - xl_opnd;
    taken = 32'h1;
    xl_reg = (variant == 1) ? 0 : free_reg(lmul_log2, taken);
    taken |= reg_bits(xl_reg, lmul_log2);
    plain_reg = (variant == 2) ? 0 : free_reg(lmul_log2, taken);
    taken |= reg_bits(plain_reg, lmul_log2);
    reader.vd_en = 1;
    reader.vd_elem0 = 1;
    reader.vd_reg = free_reg(0, taken);
    reader.src_en[xl_opnd] = 1;
    reader.src_xlane[xl_opnd] = 1;
    reader.src_reg[xl_opnd] = xl_reg;
    reader.src_en[plain_opnd] = 1;
    reader.src_reg[plain_opnd] = plain_reg;

    // The writers go without the speculative flag, each committed before
    // the next issue, because a whole register group does not fit a sub-log
    // at every build. Committed, they still hold their groups open.
    mask_writer = xl_writer(0, 0, 0);
    data_writer = xl_writer(plain_reg, sew, lmul_log2);
    list.push_back(mask_writer);
    list.push_back(data_writer);
    list.push_back(reader);
    foreach (list[k]) begin
      list[k].manual = 1;
      list[k].intent = 0;
      list[k].spec = (k == 2) ? 1 : 0;
      list[k].reads_left = 1;
      push(list[k]);
      wait_issued();
      list[k].bodies();
      if (k < 2 || round / 4 % 2 == 1) begin
        env.core.cmt_force = list[k];
        edge_wait_commit(list[k], "commits of the writers and the reader");
      end
    end
    phase = $sformatf("mask round %0d", round);

    // REFUSED STREAM ACROSS THE CLOSING WRITES
    // The writers close v0 and the ordinary source one group every other
    // cycle from a few cycles on.
    writes = 0;
    for (int g = mask_writer.dlo; g <= mask_writer.dhi; g++)
      env.wp[0].add(xl_item(mask_writer, g, rand_data(), now + 8 + 2 * writes++));
    for (int g = data_writer.dlo; g <= data_writer.dhi; g++)
      env.wp[NW-1].add(xl_item(data_writer, g, rand_data(), now + 8 + 2 * writes++));
    // In half the rounds the mask and the ordinary source are requested on
    // the read ports from the start, so those reads wait on the same RAW.
    if (round / 2 % 2 == 1) begin
      port = 0;
      for (int o = 0; o < 4; o++) begin
        if (reader.hi[o] < reader.lo[o]) continue;
        for (int g = reader.lo[o]; g <= reader.hi[o]; g++) env.rp[port].push_raw(reader.tag, o, g, 0);
        port = (port + 1) % NR;
      end
    end
    span = xl.span_bytes(reader, xl_opnd);
    notin = (reader.tag + 4) % 8;
    taken_before = xl.taken.size();
    xl.push_raw(notin, 3, 0, 0, ERR_NOTAG);
    count = 2 * writes + 30;
    for (int k = 0; k < count; k++) begin
      case (k % 4)
        0, 2: opnd = 3;
        1: opnd = plain_opnd;
        default: opnd = 2;
      endcase
      case (rnd_range(0, 3))
        0: index = 0;
        1: index = rnd_range(0, VLEN - 1);
        2: index = VLEN;
        default: index = (1 << VL_W) - 1;
      endcase
      xl.push_raw(reader.tag, opnd, index, chance(50), ERR_OPERAND);
    end
    xl_wait("refused stream");
    xl_wait_writes(mask_writer, "writer of v0");
    xl_wait_writes(data_writer, "writer of the ordinary source");
    first_close = 1 << 30;
    last_close = 0;
    foreach (mask_writer.closed[g]) begin
      if (mask_writer.closed[g] < first_close) first_close = mask_writer.closed[g];
      if (mask_writer.closed[g] > last_close) last_close = mask_writer.closed[g];
    end
    foreach (data_writer.closed[g]) if (data_writer.closed[g] > last_close) last_close = data_writer.closed[g];
    stream_first = xl.taken[taken_before].ready_at;
    stream_last = xl.taken[$].ready_at;
    $display(
        "CHECK xlane_mask_operand %s: round %0d variant %0d, %0d refused requests from cycle %0d to %0d, closing writes accepted from %0d to %0d",
        cfg_name, round, variant, count, stream_first, stream_last, first_close, last_close);
    if (stream_first >= first_close || stream_last <= last_close + 2)
      fail($sformatf(
           "mask round %0d: the refused stream (cycles %0d to %0d) did not span the closing writes (%0d to %0d)",
           round,
           stream_first,
           stream_last,
           first_close,
           last_close
           ));
    xl_finish(mask_writer);
    xl_finish(data_writer);

    // ORDINARY READS, THEN THE COMMITS
    if (round / 2 % 2 == 1) edge_ports_idle("mask and ordinary source reads");
    else xl_read_sources(reader, "mask and ordinary source reads");
    env.core.hold_commit = 0;
    for (int left = edge_wait_limit; !reader.committed; left--) begin
      if (left == 0) edge_stop("reader not committed");
      tick(1);
    end

    // WINDOWS AMONG REFUSALS, COMMITTED AND INCOMPLETE
    xl_settle();
    for (int k = 0; k < 4; k++) begin
      xl.push(reader, xl_opnd, rnd_range(0, span / (1 << sew) - 1), 0, k == 0);
      xl.push_raw(reader.tag, (k % 2) ? plain_opnd : 3, rnd_range(0, VLEN - 1), k == 3, ERR_OPERAND);
    end
    xl_wait("windows among refusals");

    // A younger writer of the cross-lane source waits for the release
    env.core.hold_commit = 1;
    younger = xl_writer(xl_reg, sew, lmul_log2);
    younger.spec = 0;
    xl_issue(younger);
    for (int g = younger.dlo; g <= younger.dhi; g++) begin
      items.push_back(xl_item(younger, g, rand_data(), 0));
      env.wp[g%NW].add(items[$]);
    end
    xl.push_raw(reader.tag, 3, 0, 1, ERR_OPERAND);
    xl.push_raw(reader.tag, plain_opnd, 0, 1, ERR_OPERAND);
    xl_wait("refusals with last before the release");
    tick(20);
    foreach (items[i])
      if (younger.closed.exists(items[i].group))
        fail($sformatf(
             "mask round %0d: younger write of v%0d group %0d accepted at %0d, before the cross-lane release",
             round,
             xl_reg,
             items[i].group,
             younger.closed[items[i].group]
             ));
    xl.push(reader, xl_opnd, 0, 1);
    last_request = xl.q[$];
    xl_wait("release");
    xl_wait_writes(younger, "younger writer after the release");
    foreach (items[i])
      if (younger.closed[items[i].group] < last_request.ready_at)
        fail($sformatf(
             "mask round %0d: younger write of v%0d group %0d accepted at %0d, the release was taken at %0d",
             round,
             xl_reg,
             items[i].group,
             younger.closed[items[i].group],
             last_request.ready_at
             ));

    // after the release
    xl.push_raw(reader.tag, 3, 0, 0, ERR_OPERAND);
    xl.push_raw(reader.tag, plain_opnd, 0, 1, ERR_OPERAND);
    xl.push_raw(reader.tag, xl_opnd, 0, 1, ERR_ORDER);
    xl.push_raw(reader.tag, 2, 0, 0, ERR_OPERAND);
    xl_wait("requests after the release");
    xl_write_dest(reader, none, "reader destination");
    xl_finish(reader);
    xl_finish(younger);
    env.core.hold_commit = 0;
    wait_idle("mask round");
  endtask

  task automatic test_xlane_mask_operand();
    int rounds;
    init_regs();
    env.set_idle(0, 0, 0);
    rounds = (cfg_name == "large" || cfg_name == "wide") ? 8 : 16;
    for (int round = 0; round < rounds; round++) mask_round(round);
    $display("CHECK xlane_mask_operand %s: %0d rounds, %0d refused cross-lane requests, %0d windows, %0d bytes compared",
             cfg_name, rounds, xl.st_refused, xl.st_windows, xl.st_bytes);
    xl_close("xlane_mask_operand");
  endtask
