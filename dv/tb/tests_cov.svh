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
