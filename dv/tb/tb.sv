module tb #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
);

  import dvr_tb_pkg::*;

  localparam integer DLEN = 64 * LANES;
  localparam integer DBYTES = DLEN / 8;
  localparam integer WPR = VLEN / DLEN;
  localparam integer NGRP = 8 * WPR;
  localparam integer GRP_W = $clog2(NGRP);
  localparam integer VL_W = $clog2(VLEN) + 1;
  localparam integer REG_W = $clog2(NREGS);
  localparam integer NSRC = 4 + NW;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ISSUE
  logic s_iss_valid = 1'b0;
  logic s_iss_ready;
  logic [2:0] s_iss_tag = '0;
  logic s_iss_spec = 1'b0;
  logic [2:0] s_iss_vsew = '0;
  logic [2:0] s_iss_vlmul = '0;
  logic s_iss_vill = 1'b0;
  logic [VL_W-1:0] s_iss_vl = '0;
  logic [VL_W-1:0] s_iss_vstart = '0;
  logic s_iss_vm = 1'b1;
  logic [2:0] s_iss_src_en = '0;
  logic [3*REG_W-1:0] s_iss_src_reg = '0;
  logic [8:0] s_iss_src_eew = '0;
  logic [2:0] s_iss_src_xlane = '0;
  logic [2:0] s_iss_src_elem0 = '0;
  logic s_iss_vd_en = 1'b0;
  logic [REG_W-1:0] s_iss_vd_reg = '0;
  logic [2:0] s_iss_vd_eew = '0;
  logic s_iss_vd_elem0 = 1'b0;

  // COMMIT AND KILL
  logic s_cmt_valid = 1'b0;
  logic [2:0] s_cmt_tag = '0;
  logic s_kill_valid = 1'b0;
  logic s_kill_ready;
  logic [2:0] s_kill_tag = '0;
  logic s_kill_fault = 1'b0;
  logic [VL_W-1:0] s_kill_index = '0;
  logic m_rb_valid;
  logic [2:0] m_rb_tag;
  logic m_rb_fault;
  logic [VL_W-1:0] m_rb_vstart;

  // READ PORTS
  logic [NR-1:0] s_rd_valid = '0;
  logic [NR-1:0] s_rd_ready;
  logic [NR*3-1:0] s_rd_tag = '0;
  logic [NR*2-1:0] s_rd_opnd = '0;
  logic [NR*GRP_W-1:0] s_rd_group = '0;
  logic [NR-1:0] m_rd_valid;
  logic [NR*DLEN-1:0] m_rd_data;
  logic [NR-1:0] m_rd_err;
  logic [NR*4-1:0] m_rd_err_code;

  // WRITE PORTS AND LOAD PORT
  logic [NW-1:0] s_wr_valid = '0;
  logic [NW-1:0] s_wr_ready;
  logic [NW*3-1:0] s_wr_tag = '0;
  logic [NW*GRP_W-1:0] s_wr_group = '0;
  logic [NW*DLEN-1:0] s_wr_data = '0;
  logic [NW*DBYTES-1:0] s_wr_elem_en = '0;
  logic [NW-1:0] s_wr_last = '0;
  logic s_ld_valid = 1'b0;
  logic s_ld_ready;
  logic [2:0] s_ld_tag = '0;
  logic [GRP_W-1:0] s_ld_group = '0;
  logic [DLEN-1:0] s_ld_data = '0;
  logic [DBYTES-1:0] s_ld_elem_en = '0;
  logic s_ld_last = 1'b0;
  logic [7:0] m_ld_tag_ready;

  // CROSS-LANE PORT
  logic s_xl_valid = 1'b0;
  logic s_xl_ready;
  logic [2:0] s_xl_tag = '0;
  logic [1:0] s_xl_opnd = '0;
  logic [VL_W-1:0] s_xl_index = '0;
  logic s_xl_last = 1'b0;
  logic m_xl_valid;
  logic [DLEN-1:0] m_xl_data;
  logic m_xl_err;
  logic [3:0] m_xl_err_code;

  // STATUS
  logic [NSRC-1:0] m_err_valid;
  logic [NSRC*4-1:0] m_err_code;
  logic [NSRC*3-1:0] m_err_tag;
  logic [NR-1:0] m_perf_rd_grant;
  logic [NR-1:0] m_perf_rd_conflict;
  logic [NR-1:0] m_perf_rd_hazard;
  logic m_perf_iss_undo_stall;
  logic m_perf_rollback;
  logic m_perf_drain;

  dvr_top #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_iss_valid(s_iss_valid),
      .s_iss_ready(s_iss_ready),
      .s_iss_tag(s_iss_tag),
      .s_iss_spec(s_iss_spec),
      .s_iss_vsew(s_iss_vsew),
      .s_iss_vlmul(s_iss_vlmul),
      .s_iss_vill(s_iss_vill),
      .s_iss_vl(s_iss_vl),
      .s_iss_vstart(s_iss_vstart),
      .s_iss_vm(s_iss_vm),
      .s_iss_src_en(s_iss_src_en),
      .s_iss_src_reg(s_iss_src_reg),
      .s_iss_src_eew(s_iss_src_eew),
      .s_iss_src_xlane(s_iss_src_xlane),
      .s_iss_src_elem0(s_iss_src_elem0),
      .s_iss_vd_en(s_iss_vd_en),
      .s_iss_vd_reg(s_iss_vd_reg),
      .s_iss_vd_eew(s_iss_vd_eew),
      .s_iss_vd_elem0(s_iss_vd_elem0),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_tag(s_cmt_tag),
      .s_kill_valid(s_kill_valid),
      .s_kill_ready(s_kill_ready),
      .s_kill_tag(s_kill_tag),
      .s_kill_fault(s_kill_fault),
      .s_kill_index(s_kill_index),
      .m_rb_valid(m_rb_valid),
      .m_rb_tag(m_rb_tag),
      .m_rb_fault(m_rb_fault),
      .m_rb_vstart(m_rb_vstart),
      .s_rd_valid(s_rd_valid),
      .s_rd_ready(s_rd_ready),
      .s_rd_tag(s_rd_tag),
      .s_rd_opnd(s_rd_opnd),
      .s_rd_group(s_rd_group),
      .m_rd_valid(m_rd_valid),
      .m_rd_data(m_rd_data),
      .m_rd_err(m_rd_err),
      .m_rd_err_code(m_rd_err_code),
      .s_wr_valid(s_wr_valid),
      .s_wr_ready(s_wr_ready),
      .s_wr_tag(s_wr_tag),
      .s_wr_group(s_wr_group),
      .s_wr_data(s_wr_data),
      .s_wr_elem_en(s_wr_elem_en),
      .s_wr_last(s_wr_last),
      .s_ld_valid(s_ld_valid),
      .s_ld_ready(s_ld_ready),
      .s_ld_tag(s_ld_tag),
      .s_ld_group(s_ld_group),
      .s_ld_data(s_ld_data),
      .s_ld_elem_en(s_ld_elem_en),
      .s_ld_last(s_ld_last),
      .m_ld_tag_ready(m_ld_tag_ready),
      .s_xl_valid(s_xl_valid),
      .s_xl_ready(s_xl_ready),
      .s_xl_tag(s_xl_tag),
      .s_xl_opnd(s_xl_opnd),
      .s_xl_index(s_xl_index),
      .s_xl_last(s_xl_last),
      .m_xl_valid(m_xl_valid),
      .m_xl_data(m_xl_data),
      .m_xl_err(m_xl_err),
      .m_xl_err_code(m_xl_err_code),
      .m_err_valid(m_err_valid),
      .m_err_code(m_err_code),
      .m_err_tag(m_err_tag),
      .m_perf_rd_grant(m_perf_rd_grant),
      .m_perf_rd_conflict(m_perf_rd_conflict),
      .m_perf_rd_hazard(m_perf_rd_hazard),
      .m_perf_iss_undo_stall(m_perf_iss_undo_stall),
      .m_perf_rollback(m_perf_rollback),
      .m_perf_drain(m_perf_drain)
  );

  env_c env;
  string test_name = "random";
  int unsigned seed = 1;
  int max_cycles = 1000000;
  string phase = "start";

  // SAMPLE AND DRIVE
  // The environment sees the outputs of the cycle that ends at this edge
  // and its requests for the next cycle go out as nonblocking assignments.
  always @(posedge clk) begin : glue
    data_t wide;
    instr_c ins;
    logic [NR-1:0] rd_valid_n;
    logic [NR*3-1:0] rd_tag_n;
    logic [NR*2-1:0] rd_opnd_n;
    logic [NR*GRP_W-1:0] rd_group_n;
    logic [NW-1:0] wr_valid_n;
    logic [NW*3-1:0] wr_tag_n;
    logic [NW*GRP_W-1:0] wr_group_n;
    logic [NW*DLEN-1:0] wr_data_n;
    logic [NW*DBYTES-1:0] wr_en_n;
    logic [NW-1:0] wr_last_n;
    if (env != null) begin
      env.in_rst_low = !rst_n;
      env.in_iss_ready = s_iss_ready;
      env.in_rd_ready = '0;
      env.in_rd_valid = '0;
      env.in_rd_err = '0;
      env.in_perf_grant = '0;
      env.in_perf_conf = '0;
      env.in_perf_haz = '0;
      for (int p = 0; p < NR; p++) begin
        env.in_rd_ready[p] = s_rd_ready[p];
        env.in_rd_valid[p] = m_rd_valid[p];
        env.in_rd_err[p] = m_rd_err[p];
        env.in_rd_code[p] = int'(m_rd_err_code[p*4+:4]);
        wide = '0;
        wide[DLEN-1:0] = m_rd_data[p*DLEN+:DLEN];
        env.in_rd_data[p] = wide;
        env.in_perf_grant[p] = m_perf_rd_grant[p];
        env.in_perf_conf[p] = m_perf_rd_conflict[p];
        env.in_perf_haz[p] = m_perf_rd_hazard[p];
      end
      env.in_wr_ready = '0;
      for (int p = 0; p < NW; p++) env.in_wr_ready[p] = s_wr_ready[p];
      env.in_ld_ready = s_ld_ready;
      env.in_ld_tag_ready = m_ld_tag_ready;
      env.in_err_valid = '0;
      for (int s = 0; s < NSRC; s++) begin
        env.in_err_valid[s] = m_err_valid[s];
        env.in_err_code[s]  = int'(m_err_code[s*4+:4]);
        env.in_err_tag[s]   = int'(m_err_tag[s*3+:3]);
      end
      env.in_kill_ready = s_kill_ready;
      env.in_rb_valid = m_rb_valid;
      env.in_rb_tag = int'(m_rb_tag);
      env.in_rb_fault = m_rb_fault;
      env.in_rb_vstart = int'(m_rb_vstart);
      env.in_xl_ready = s_xl_ready;
      env.in_xl_valid = m_xl_valid;
      env.in_undo_stall = m_perf_iss_undo_stall;

      env.step();

      // issue
      rst_n <= env.d_rst_n;
      s_iss_valid <= env.core.d_iss_valid;
      s_iss_tag <= 3'(env.core.d_iss_tag);
      ins = env.core.cur;
      if (ins == null && env.core.prog.size() != 0) ins = env.core.prog[0];
      if (ins != null) begin
        s_iss_spec <= ins.spec_eff[0];
        s_iss_vsew <= 3'(ins.vsew);
        s_iss_vlmul <= 3'(ins.vlmul);
        s_iss_vill <= ins.vill[0];
        s_iss_vl <= VL_W'(ins.vl);
        s_iss_vstart <= VL_W'(ins.vstart);
        s_iss_vm <= ins.vm[0];
        for (int o = 0; o < 3; o++) begin
          s_iss_src_en[o] <= ins.src_en[o][0];
          s_iss_src_reg[o*REG_W+:REG_W] <= REG_W'(ins.src_reg[o]);
          s_iss_src_eew[o*3+:3] <= 3'(ins.src_eew[o]);
          s_iss_src_xlane[o] <= ins.src_xlane[o][0];
          s_iss_src_elem0[o] <= ins.src_elem0[o][0];
        end
        s_iss_vd_en <= ins.vd_en[0];
        s_iss_vd_reg <= REG_W'(ins.vd_reg);
        s_iss_vd_eew <= 3'(ins.vd_eew);
        s_iss_vd_elem0 <= ins.vd_elem0[0];
      end

      // commit and kill
      s_cmt_valid <= env.core.d_cmt_valid;
      s_cmt_tag <= 3'(env.core.d_cmt_tag);
      s_kill_valid <= env.core.d_kill_valid;
      s_kill_tag <= 3'(env.core.d_kill_tag);
      s_kill_fault <= 1'b0;
      s_kill_index <= '0;

      // reads
      for (int p = 0; p < NR; p++) begin
        rd_valid_n[p] = env.rp[p].d_valid;
        rd_tag_n[p*3+:3] = 3'(env.rp[p].d_tag);
        rd_opnd_n[p*2+:2] = 2'(env.rp[p].d_opnd);
        rd_group_n[p*GRP_W+:GRP_W] = GRP_W'(env.rp[p].d_group);
      end
      s_rd_valid <= rd_valid_n;
      s_rd_tag   <= rd_tag_n;
      s_rd_opnd  <= rd_opnd_n;
      s_rd_group <= rd_group_n;

      // writes
      for (int p = 0; p < NW; p++) begin
        wr_valid_n[p] = env.wp[p].d_valid;
        wr_tag_n[p*3+:3] = 3'(env.wp[p].d_tag);
        wr_group_n[p*GRP_W+:GRP_W] = GRP_W'(env.wp[p].d_group);
        wr_data_n[p*DLEN+:DLEN] = env.wp[p].d_data[DLEN-1:0];
        wr_en_n[p*DBYTES+:DBYTES] = env.wp[p].d_en[DBYTES-1:0];
        wr_last_n[p] = env.wp[p].d_last;
      end
      s_wr_valid <= wr_valid_n;
      s_wr_tag <= wr_tag_n;
      s_wr_group <= wr_group_n;
      s_wr_data <= wr_data_n;
      s_wr_elem_en <= wr_en_n;
      s_wr_last <= wr_last_n;

      // load returns
      s_ld_valid <= env.ld.d_valid;
      s_ld_tag <= 3'(env.ld.d_tag);
      s_ld_group <= GRP_W'(env.ld.d_group);
      s_ld_data <= env.ld.d_data[DLEN-1:0];
      s_ld_elem_en <= env.ld.d_en[DBYTES-1:0];
      s_ld_last <= env.ld.d_last;

      if (env.wd_fired) begin
        $error("watchdog in %s %s %0d during %s", test_name, cfg_name, seed, phase);
        $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
      end
      if (fail_count >= fail_limit) begin
        $error("%0d failures in %s %s %0d, stopping", fail_count, test_name, cfg_name, seed);
        $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
      end
      if (now > max_cycles) begin
        fail($sformatf("run longer than %0d cycles", max_cycles));
        $error("cycle limit in %s %s %0d", test_name, cfg_name, seed);
        $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
      end
    end
  end

  // TEST HELPERS
  task automatic tick(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle(string what);
    phase = what;
    while (!env.idle() || env.rst_pending != 0) @(negedge clk);
  endtask

  task automatic push(instr_c ins);
    while (env.core.prog.size() >= 4) tick(1);
    env.core.prog.push_back(ins);
  endtask

  task automatic wait_issued();
    while (env.core.prog.size() != 0 || env.core.cur != null) tick(1);
    tick(1);
  endtask

  // Every byte of every register is written once with loads, so that the
  // final comparison covers the whole register file.
  task automatic init_regs();
    instr_c ins;
    for (int r = 0; r < 32; r += 8) begin
      ins = mk_load(r, 0, 0, 3, vlmax_of(0, 3));
      ins.en_full_pct = 100;
      ins.spec = 1;
      push(ins);
    end
    wait_idle("init");
  endtask

  task automatic final_check();
    longint known_before;
    longint known_after;
    instr_c ins;
    known_before = 0;
    foreach (env.rp[p]) known_before += env.rp[p].known_bytes;
    for (int r = 0; r < 32; r += 8) begin
      ins = mk_read(r, 0, 0, 3, vlmax_of(0, 3));
      ins.spec = 1;
      push(ins);
    end
    wait_idle("final check");
    known_after = 0;
    foreach (env.rp[p]) known_after += env.rp[p].known_bytes;
    $display("CHECK %s %s: final register read compared %0d of %0d bytes", test_name, cfg_name,
             known_after - known_before, 32 * VLEN / 8);
    if (known_after == known_before) fail("final register read compared no byte");
  endtask

  task automatic end_test();
    int merr;
    final_check();
    tick(20);
    merr = dvr_model_errors();
    if (merr != 0) fail($sformatf("model reports %0d internal errors", merr));
    if (dvr_model_in_flight() != 0)
      fail($sformatf("model holds %0d tags in flight at the end", dvr_model_in_flight()));
    env.perf_report(test_name);
    if (fail_count != 0) begin
      $error("%0d failures in %s %s %0d", fail_count, test_name, cfg_name, seed);
      $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
    end
    $display("PASS %s %s %0d", test_name, cfg_name, seed);
    $finish;
  endtask

  function automatic int pick_kind();
    int r;
    r = rnd_range(0, 99);
    if (r < 20) return K_ALU;
    if (r < 34) return K_FMA;
    if (r < 42) return K_MASK;
    if (r < 49) return K_WIDEN;
    if (r < 56) return K_NARROW;
    if (r < 63) return K_RED;
    if (r < 66) return K_MVXS;
    if (r < 69) return K_MVSX;
    if (r < 85) return K_LOAD;
    return K_STORE;
  endfunction

  function automatic int default_count();
    case (cfg_name)
      "large":  return 1500;
      "wide":   return 800;
      "elen32": return 3000;
      default:  return 5000;
    endcase
  endfunction

  // TESTS
  task automatic test_random();
    int n;
    int idle;
    n = default_count();
    void'($value$plusargs("n=%d", n));
    idle = 15;
    void'($value$plusargs("idle=%d", idle));
    init_regs();
    env.set_idle(idle, idle, idle);
    env.inject_pct = 2;
    for (int i = 0; i < n; i++) push(gen_random(pick_kind(), 3));
    wait_idle("random");
    env.inject_pct = 0;
    $display("CHECK random %s: %0d refused requests mixed into the traffic", cfg_name,
             env.injected);
  endtask

  task automatic test_chain_stream();
    instr_c ld;
    instr_c fma;
    instr_c st;
    int vlmax;
    int warm;
    int span;
    int start;
    int it;
    longint req;
    longint gnt;
    bit measuring;
    bit done;
    warm = 3000;
    span = 20000;
    void'($value$plusargs("span=%d", span));
    init_regs();
    env.set_idle(0, 0, 0);
    env.core.spec_pct = 100;
    env.core.cmt_min = 1;
    env.core.cmt_max = 10;
    env.core.slow_cmt_pct = 0;
    vlmax = vlmax_of(2, 3);
    start = now;
    it = 0;
    measuring = 0;
    done = 0;
    while (!done) begin
      if (env.core.prog.size() < 3) begin
        ld = mk_load((it % 2 != 0) ? 8 : 0, 2, 2, 3, vlmax);
        ld.spec = 1;
        fma = mk_op(K_FMA, 16, 24, ld.vd_reg, 2, 3, vlmax);
        fma.spec = 1;
        st = mk_store(16, 2, 2, 3, vlmax);
        st.spec = 1;
        env.core.prog.push_back(ld);
        env.core.prog.push_back(fma);
        env.core.prog.push_back(st);
        it++;
      end
      tick(1);
      if (!measuring && now - start >= warm) begin
        measuring = 1;
        start = now;
        foreach (env.sq_fma.rp[p]) env.sq_fma.rp[p].win = 1;
      end else if (measuring && now - start >= span) begin
        foreach (env.sq_fma.rp[p]) env.sq_fma.rp[p].win = 0;
        done = 1;
      end
    end
    wait_idle("chain stream");
    req = 0;
    gnt = 0;
    foreach (env.sq_fma.rp[p]) begin
      req += env.sq_fma.rp[p].win_req;
      gnt += env.sq_fma.rp[p].win_grant;
    end
    $display(
        "PERF chain_stream %s: %0d iterations, FMA read ports granted %0d of %0d requesting cycles (%0.3f) over %0d cycles",
        cfg_name, it, gnt, req, (req != 0) ? real'(gnt) / real'(req) : 0.0, span);
    if (req == 0) fail("chain stream: the FMA read ports never requested in the window");
  endtask

  // A younger load to the register fills the transfer buffer while the
  // first group of the older load is still outstanding.
  task automatic test_r1_transfer_buffer();
    instr_c t0;
    instr_c t1;
    instr_c t2;
    int vlmax;
    init_regs();
    env.set_idle(0, 0, 0);
    for (int round = 0; round < 6; round++) begin
      vlmax = vlmax_of(2, 0);
      t0 = mk_load(8 + round % 2, 2, 2, 0, vlmax);
      t0.spec = 1;
      t0.split_pct = (round >= 3) ? 30 : 0;
      t0.ld_lat_min = 20;
      t0.ld_lat_max = 30;
      t0.ld_group_lat[0] = 60;
      t1 = mk_op(K_ALU, 4, 12, t0.vd_reg, 2, 0, vlmax);
      t1.spec = 1;
      t2 = mk_load(t0.vd_reg, 2, 2, 0, vlmax);
      t2.spec = 1;
      t2.split_pct = (round >= 3) ? 30 : 0;
      t2.ld_lat_min = 20;
      t2.ld_lat_max = 20;
      push(t0);
      push(t1);
      push(t2);
      wait_idle("transfer buffer round");
    end
  endtask

  task automatic test_r5_partial_return();
    instr_c ld;
    instr_c consumer;
    int sew;
    int l;
    init_regs();
    env.set_idle(5, 5, 0);
    for (int round = 0; round < 12; round++) begin
      sew = rnd_range(0, (cfg_elen == 64) ? 3 : 2);
      l = rnd_range(0, 3);
      ld = mk_load(8, sew, sew, l, vlmax_of(sew, l));
      ld.spec = 1;
      ld.split_pct = 100;
      ld.split_gap = 15;
      ld.en_full_pct = 100;
      ld.ld_lat_min = 20;
      ld.ld_lat_max = 40;
      consumer = mk_op(K_ALU, 16, -1, 8, sew, l, vlmax_of(sew, l));
      consumer.spec = 1;
      push(ld);
      push(consumer);
      if (round % 3 == 2) begin
        consumer = mk_store(8, sew, sew, l, vlmax_of(sew, l));
        consumer.spec = 1;
        push(consumer);
      end
      wait_idle("partial return round");
    end
  endtask

  task automatic test_r6_element0();
    instr_c ins;
    instr_c m;
    int maxs;
    int vl;
    int vls[4];
    init_regs();
    env.set_idle(10, 10, 10);
    maxs = (cfg_elen == 64) ? 3 : 2;
    for (int sew = 0; sew <= maxs; sew++) begin
      vls[0] = vlmax_of(sew, 3);
      vls[1] = 1;
      vls[2] = 0;
      vls[3] = rnd_range(1, vlmax_of(sew, 3));
      for (int v = 0; v < 4; v++) begin
        vl = vls[v];
        for (int masked = 0; masked < 2; masked++) begin
          ins = new_instr(K_RED, sew, 3, vl);
          ins.src_en[0] = 1;
          ins.src_elem0[0] = 1;
          ins.src_reg[0] = 2;
          ins.src_en[1] = 1;
          ins.src_reg[1] = 8;
          ins.vd_en = 1;
          ins.vd_elem0 = 1;
          ins.vd_reg = 1;
          ins.vm = masked ? 0 : 1;
          ins.intent = 0;
          push(ins);
        end
        ins = new_instr(K_MVXS, sew, 3, vl);
        ins.src_en[1] = 1;
        ins.src_elem0[1] = 1;
        ins.src_reg[1] = 1;
        ins.intent = 0;
        push(ins);
        ins = new_instr(K_MVSX, sew, 3, vl);
        ins.vd_en = 1;
        ins.vd_elem0 = 1;
        ins.vd_reg = 5;
        ins.intent = 0;
        push(ins);
        ins = new_instr(K_MVSX, sew, 3, vl);
        ins.vd_en = 1;
        ins.vd_elem0 = 1;
        ins.vd_reg = 6;
        ins.vstart = 1;
        ins.intent = 0;
        push(ins);
        ins = mk_read(1, sew, sew, 0, vlmax_of(sew, 0));
        push(ins);
      end
    end
    wait_idle("element 0");

    // the body of an element-0 source is group 0 only, even at vl 0
    m = new_instr(K_READ, 0, 3, 0);
    m.src_en[1] = 1;
    m.src_elem0[1] = 1;
    m.src_reg[1] = 3;
    m.manual = 1;
    m.spec = 1;
    m.intent = 0;
    env.core.hold_commit = 1;
    push(m);
    wait_issued();
    env.rp[0].push_raw(m.tag, 1, 0, 0);
    env.rp[0].push_raw(m.tag, 1, 0, 11);
    env.rp[0].push_raw(m.tag, 1, 1, 11);
    while (!env.rp[0].idle()) tick(1);
    m.finished = 1;
    env.core.hold_commit = 0;
    wait_idle("element 0 range");
  endtask

  // NR reads of one group of registers at a register stride. The bank map
  // skew must spread them; the conflict rate is printed per stride.
  task automatic test_stride_conflict();
    instr_c ins[$];
    instr_c x;
    int reg_num;
    longint g0;
    longint c0;
    longint g1;
    longint c1;
    int stride;
    init_regs();
    env.set_idle(0, 0, 0);
    for (int si = 0; si < 4; si++) begin
      stride = 1 << si;
      g0 = 0;
      c0 = 0;
      foreach (env.rp[p]) begin
        g0 += env.rp[p].st_pgrant;
        c0 += env.rp[p].st_conf;
      end
      for (int round = 0; round < 4; round++) begin
        ins.delete();
        for (int p = 0; p < NR; p++) begin
          reg_num = (p * stride) % 32 + (p * stride) / 32;
          x = mk_read(reg_num, 0, 0, 0, vlmax_of(0, 0));
          x.manual = 1;
          x.spec = 1;
          x.intent = 0;
          ins.push_back(x);
          push(x);
        end
        wait_issued();
        for (int p = 0; p < NR; p++)
        for (int g = 0; g < WPR; g++) env.rp[p].push_raw(ins[p].tag, 1, g, 0);
        for (int p = 0; p < NR; p++) while (!env.rp[p].idle()) tick(1);
        foreach (ins[i]) ins[i].finished = 1;
        wait_idle("stride round");
      end
      g1 = 0;
      c1 = 0;
      foreach (env.rp[p]) begin
        g1 += env.rp[p].st_pgrant;
        c1 += env.rp[p].st_conf;
      end
      $display("PERF stride_conflict %s: stride %0d grants %0d conflicts %0d conflict rate %0.4f",
               cfg_name, stride, g1 - g0, c1 - c0,
               (g1 - g0 + c1 - c0 != 0) ? real'(c1 - c0) / real'(g1 - g0 + c1 - c0) : 0.0);
    end
  endtask

  // An older and a younger writer of v8 share a write port. The younger result
  // is ready first, waits on WAW, and must not keep the older one out.
  task automatic test_waw_shared_port();
    instr_c ld;
    instr_c older;
    instr_c younger;
    int vlmax;
    init_regs();
    env.set_idle(0, 0, 0);
    for (int round = 0; round < 8; round++) begin
      vlmax = vlmax_of(2, 0);
      ld = mk_load(16, 2, 2, 0, vlmax);
      ld.spec = 1;
      ld.ld_lat_min = 50;
      ld.ld_lat_max = 60;
      older = mk_op(K_FMA, 8, 16, 17, 2, 0, vlmax);
      older.spec = 1;
      younger = mk_op(K_ALU, 8, 20, 21, 2, 0, vlmax);
      younger.spec = 1;
      push(ld);
      push(older);
      push(younger);
      wait_idle("shared write port round");
    end
  endtask

  task automatic issue_error(instr_c ins, int code);
    ins.intent = code;
    if (ins.spec < 0) ins.spec = 1;
    push(ins);
  endtask

  task automatic test_errors();
    instr_c x;
    instr_c y;
    instr_c m;
    instr_c n;
    int v8;
    int notin;
    int half;
    init_regs();
    env.set_idle(0, 0, 0);
    v8 = vlmax_of(0, 0);

    // ISSUE ERRORS
    x = mk_read(8, 0, 0, 0, v8);
    x.vill = 1;
    issue_error(x, 1);
    x = mk_read(8, 0, 0, 0, v8);
    x.vsew = 4;
    issue_error(x, 1);
    x = mk_read(8, 0, 0, 0, v8);
    x.vsew = 7;
    issue_error(x, 1);
    x = mk_read(8, 0, 0, 0, v8);
    x.vlmul = 4;
    issue_error(x, 1);
    x = mk_read(8, 5, 0, 0, v8);
    issue_error(x, 2);
    x = mk_load(8, 7, 0, 0, v8);
    issue_error(x, 2);
    if (cfg_elen == 32) begin
      x = mk_read(8, 3, 3, 0, vlmax_of(3, 0));
      issue_error(x, 2);
      x = mk_read(8, 3, 0, 0, v8);
      issue_error(x, 2);
      x = mk_read(8, 2, 0, 3, vlmax_of(0, 3));
      issue_error(x, 3);
    end else begin
      x = mk_read(8, 3, 0, 3, vlmax_of(0, 3));
      issue_error(x, 3);
      x = mk_read(8, 0, 3, -1, 1);
      issue_error(x, 3);
    end
    x = mk_read(8, 0, 1, -3, 1);
    issue_error(x, 3);
    x = mk_read(9, 0, 0, 1, vlmax_of(0, 1));
    issue_error(x, 4);
    x = mk_load(4, 0, 0, 3, vlmax_of(0, 3));
    issue_error(x, 4);
    x = mk_read(8, 0, 0, 0, v8 + 1);
    issue_error(x, 5);
    x = mk_read(8, 0, 0, 0, v8);
    x.tag_override = -2;
    issue_error(x, 6);
    x = mk_read(8, 0, 0, 0, v8 + 1);
    x.vill = 1;
    issue_error(x, 1);
    x = mk_read(9, 0, 0, 1, vlmax_of(0, 1) + 1);
    issue_error(x, 4);
    x = mk_read(8, 0, 0, 0, v8 + 1);
    x.tag_override = -2;
    issue_error(x, 5);
    wait_idle("issue errors");

    // non-speculative issue behind an uncommitted instruction
    env.core.hold_commit = 1;
    x = mk_read(8, 0, 0, 0, v8);
    x.spec = 1;
    push(x);
    y = mk_read(16, 0, 0, 0, v8);
    y.spec = 0;
    y.force_present = 1;
    y.intent = 7;
    push(y);
    wait_issued();
    env.core.hold_commit = 0;
    wait_idle("non-speculative");

    // PROTOCOL ERRORS
    // m reads v8 and writes v4 at LMUL 2 over half the group, so groups
    // WPR to 2 WPR - 1 lie outside both bodies; n has no destination.
    half = vlmax_of(0, 1) / 2;
    m = new_instr(K_READ, 0, 1, half);
    m.src_en[1] = 1;
    m.src_reg[1] = 8;
    m.vd_en = 1;
    m.vd_reg = 4;
    m.manual = 1;
    m.spec = 1;
    m.intent = 0;
    n = mk_read(16, 0, 0, 0, v8);
    n.manual = 1;
    n.spec = 1;
    n.intent = 0;
    env.core.hold_commit = 1;
    push(m);
    push(n);
    wait_issued();
    notin = (n.tag + 3) % 8;

    // reads
    env.rp[0].push_raw(notin, 1, 0, 9);
    env.rp[0].push_raw(notin, 0, 2 * WPR - 1, 9);
    env.rp[0].push_raw(m.tag, 0, 0, 10);
    env.rp[0].push_raw(m.tag, 3, 0, 10);
    env.rp[0].push_raw(m.tag, 0, 2 * WPR - 1, 10);
    env.rp[0].push_raw(m.tag, 1, 2 * WPR - 1, 11);
    env.rp[0].push_raw(m.tag, 1, 1, 12);
    for (int g = 0; g < WPR; g++) env.rp[0].push_raw(m.tag, 1, g, 0);
    env.rp[0].push_raw(m.tag, 1, 0, 11);
    env.rp[0].push_raw(m.tag, 1, WPR - 1, 11);
    for (int g = 0; g < WPR; g++) env.rp[NR-1].push_raw(n.tag, 1, g, 0);
    for (int p = 0; p < NR; p++) while (!env.rp[p].idle()) tick(1);

    // writes
    for (int p = 0; p < NW; p++) env.wp[p].add(raw_item(notin, 0, 1, 9));
    env.wp[0].add(raw_item(n.tag, 0, 1, 10));
    env.wp[NW-1].add(raw_item(m.tag, 2 * WPR - 1, 1, 11));
    for (int g = 0; g < WPR; g++) env.wp[g%NW].add(raw_item(m.tag, g, 1, 0));
    env.wp[0].add(raw_item(m.tag, 0, 1, 13));
    env.wp[0].add(raw_item(m.tag, WPR - 1, 0, 13));
    for (int p = 0; p < NW; p++) while (!env.wp[p].idle()) tick(1);

    // load returns
    env.ld.add(raw_item(notin, 0, 1, 9));
    env.ld.add(raw_item(n.tag, 0, 1, 10));
    env.ld.add(raw_item(m.tag, 2 * WPR - 1, 1, 11));
    env.ld.add(raw_item(m.tag, 0, 1, 13));
    while (!env.ld.idle()) tick(1);

    // commits
    env.core.raw_cmt.push_back(n.tag);
    env.core.raw_cmt.push_back(notin);
    tick(4);
    m.finished = 1;
    n.finished = 1;
    env.core.hold_commit = 0;
    wait_idle("protocol errors");
    env.check_perf_sum = 1;
  endtask

  // Speculative LMUL 8 destinations held uncommitted fill the undo log. The
  // words of one such destination spread evenly over the sub-logs, so
  // exactly as many issue as fit, and the next waits for a commit.
  task automatic test_undo_stall();
    instr_c ins;
    int nsub;
    int per_sub;
    int fit;
    int issued;
    longint stalls;
    init_regs();
    env.set_idle(0, 0, 0);
    nsub = (BANKS < UNDO_DEPTH) ? BANKS : UNDO_DEPTH;
    per_sub = 8 * WPR / nsub;
    fit = (UNDO_DEPTH / nsub) / per_sub;
    if (fit > 4) fit = 4;
    for (int round = 0; round < 3; round++) begin
      issued = env.core.iss_count;
      stalls = env.st_undo;
      env.core.hold_commit = 1;
      for (int r = 0; r < 32; r += 8) begin
        ins = mk_load(r, 0, 0, 3, vlmax_of(0, 3));
        ins.spec = 1;
        push(ins);
      end
      tick(300);
      issued = env.core.iss_count - issued;
      $display(
          "CHECK undo_stall %s: %0d of 4 speculative LMUL 8 loads issued with commits held, %0d expected, %0d undo stall cycles",
          cfg_name, issued, fit, env.st_undo - stalls);
      if (issued != fit)
        fail($sformatf(
             "%0d speculative LMUL 8 destinations issued with commits held, the undo log holds %0d",
             issued,
             fit
             ));
      if (fit < 4 && env.st_undo == stalls)
        fail("issue held by a full undo log without m_perf_iss_undo_stall");
      env.core.hold_commit = 0;
      wait_idle("undo stall round");
    end
  endtask

  task automatic test_reset_traffic();
    instr_c first;
    int cycles_left;
    init_regs();
    env.set_idle(15, 15, 20);
    env.check_perf_sum = 0;
    for (int r = 0; r < 5; r++) begin
      cycles_left = rnd_range(150, 600);
      while (cycles_left > 0) begin
        if (env.core.prog.size() < 4) env.core.prog.push_back(gen_random(pick_kind(), 3));
        tick(1);
        cycles_left--;
      end
      env.reset(rnd_range(1, 4));
      tick(1);
      env.core.prog.delete();
      first = mk_read(8, 0, 0, 0, vlmax_of(0, 0));
      first.spec = 1;
      first.intent = 0;
      env.core.prog.push_back(first);
      env.core.fast = 1;
      env.sq_store.rp[0].fast = 1;
      env.sq_store.rp[0].idle_pct = 0;
      while (env.rst_pending != 0 || !rst_n) tick(1);
      tick(3);
      if (first.tag != 0 || first.issue_cycle == 0)
        fail($sformatf(
             "the first issue after reset got tag %0d at cycle %0d", first.tag, first.issue_cycle));
      env.sq_store.rp[0].idle_pct = 15;
    end
    wait_idle("reset traffic");

    // bytes in flight at a reset are unknown, so the final comparison
    // needs a fresh write of every register
    init_regs();
    for (int i = 0; i < 200; i++) push(gen_random(pick_kind(), 3));
    wait_idle("traffic after the last reset");
  endtask

  // RUN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    cfg_vlen = VLEN;
    cfg_lanes = LANES;
    cfg_banks = BANKS;
    cfg_elen = ELEN;
    cfg_nr = NR;
    cfg_nw = NW;
    cfg_undo = UNDO_DEPTH;
    cfg_nregs = NREGS;
    cfg_dlen = DLEN;
    cfg_dbytes = DBYTES;
    cfg_wpr = WPR;
    cfg_ngrp = NGRP;
    if (VLEN == 4096 && LANES == 8 && NR == 8) cfg_name = "large";
    else if (VLEN == 256 && LANES == 2) cfg_name = "small";
    else if (VLEN == 128 && LANES == 1) cfg_name = "lane1";
    else if (VLEN == 8192 && LANES == 16) cfg_name = "wide";
    else if (VLEN == 512 && ELEN == 32) cfg_name = "elen32";
    else cfg_name = "custom";
    rng_seed(seed);
    dvr_model_init(VLEN, LANES, BANKS, ELEN, NR, NW, UNDO_DEPTH, NREGS);
    env = new;
    if ($test$plusargs("kill")) env.core.kill_en = 1;
    if ($test$plusargs("fault")) begin
      env.core.kill_en  = 1;
      env.core.fault_en = 1;
    end
    env.reset(5);
    tick(8);
    phase = test_name;
    case (test_name)
      "random": test_random();
      "chain_stream": test_chain_stream();
      "r1_transfer_buffer": test_r1_transfer_buffer();
      "r5_partial_return": test_r5_partial_return();
      "r6_element0": test_r6_element0();
      "stride_conflict": test_stride_conflict();
      "errors": test_errors();
      "reset_traffic": test_reset_traffic();
      "undo_stall": test_undo_stall();
      "waw_shared_port": test_waw_shared_port();
      default: begin
        $error("unknown test %s", test_name);
        $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
      end
    endcase
    end_test();
  end

endmodule
