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
  logic [2:0] s_iss_nf = '0;
  logic s_iss_ld = 1'b0;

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
  logic m_wr_oldest_valid;
  logic [2:0] m_wr_oldest_tag;
  logic [NW-1:0] m_wr_accept;
  logic [NW*3-1:0] m_wr_accept_tag;
  logic [NW*GRP_W-1:0] m_wr_accept_group;
  logic m_ld_accept;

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
      .s_iss_nf(s_iss_nf),
      .s_iss_ld(s_iss_ld),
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
      .m_wr_oldest_valid(m_wr_oldest_valid),
      .m_wr_oldest_tag(m_wr_oldest_tag),
      .m_wr_accept(m_wr_accept),
      .m_wr_accept_tag(m_wr_accept_tag),
      .m_wr_accept_group(m_wr_accept_group),
      .m_ld_accept(m_ld_accept),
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
      env.in_iss_valid = s_iss_valid;
      env.in_iss_spec = s_iss_spec;
      env.in_iss_vd_en = s_iss_vd_en;
      env.in_iss_ready = s_iss_ready;
      env.in_rd_req = '0;
      env.in_rd_ready = '0;
      env.in_rd_valid = '0;
      env.in_rd_err = '0;
      env.in_perf_grant = '0;
      env.in_perf_conf = '0;
      env.in_perf_haz = '0;
      for (int p = 0; p < NR; p++) begin
        env.in_rd_req[p] = s_rd_valid[p];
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
      env.in_oldest_valid = m_wr_oldest_valid;
      env.in_oldest_tag = int'(m_wr_oldest_tag);
      env.in_ld_accept = m_ld_accept;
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
      env.in_perf_rollback = m_perf_rollback;
      env.in_perf_drain = m_perf_drain;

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
        s_iss_nf <= 3'(ins.nf - 1);
        s_iss_ld <= ins.kind == K_LOAD || ins.ld_port;
      end

      // commit and kill
      s_cmt_valid <= env.core.d_cmt_valid;
      s_cmt_tag <= 3'(env.core.d_cmt_tag);
      s_kill_valid <= env.core.d_kill_valid;
      s_kill_tag <= 3'(env.core.d_kill_tag);
      s_kill_fault <= env.core.d_kill_fault;
      s_kill_index <= VL_W'(env.core.d_kill_index);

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

  // ACCEPTANCE PULSES
  // Writes named by m_wr_accept go to the model in the middle of the pulse
  // cycle, ahead of the reads and cross-lane requests sampled at its end.
  always @(negedge clk) begin : accepts
    if (env != null && rst_n) begin
      env.in_wr_accept = '0;
      for (int p = 0; p < NW; p++) begin
        env.in_wr_accept[p] = m_wr_accept[p];
        env.in_wr_accept_tag[p] = int'(m_wr_accept_tag[p*3+:3]);
        env.in_wr_accept_group[p] = int'(m_wr_accept_group[p*GRP_W+:GRP_W]);
      end
      env.take_accepts();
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

  // age of a load among the loads that still have returns to hand over,
  // 0 for the oldest
  function automatic int load_age(instr_c ins);
    int age;
    age = 0;
    foreach (env.core.inflight[i]) begin
      if (env.core.inflight[i] == ins) return age;
      if (env.core.inflight[i].kind == K_LOAD && env.core.inflight[i].exp_err == 0 &&
          !env.core.inflight[i].finished)
        age++;
    end
    return age;
  endfunction

  task automatic test_chain_stream();
    instr_c ld;
    instr_c fma;
    instr_c st;
    instr_c stores[$];
    int vlmax;
    int warm;
    int span;
    int start;
    int it;
    int port;
    int cycles;
    int completed;
    longint req;
    longint gnt;
    longint port_req;
    longint port_gnt;
    longint raw_load;
    longint raw_acc;
    longint conflict;
    longint other;
    longint pulse_skew;
    longint ld_refused_tag;
    longint ld_refused_other;
    longint ld_held;
    longint load_wait[3];
    longint load_blocked[3];
    real rate;
    bit waiting;
    bit age_waiting[3];
    bit age_blocked[3];
    int age;
    bit measuring;
    bit done;
    bit last_seen;
    bit last_valid[8];
    bit last_ready[8];
    int last_opnd[8];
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
    cycles = 0;
    completed = 0;
    req = 0;
    gnt = 0;
    raw_load = 0;
    raw_acc = 0;
    conflict = 0;
    other = 0;
    pulse_skew = 0;
    ld_refused_tag = 0;
    ld_refused_other = 0;
    ld_held = 0;
    foreach (load_wait[i]) begin
      load_wait[i] = 0;
      load_blocked[i] = 0;
    end
    measuring = 0;
    done = 0;
    last_seen = 0;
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
        stores.push_back(st);
        it++;
      end
      tick(1);
      if (!measuring && now - start >= warm) begin
        measuring = 1;
        start = now;
        foreach (env.sq_fma.rp[p]) env.sq_fma.rp[p].win = 1;
      end else if (measuring && now - start >= span) begin
        foreach (env.sq_fma.rp[p]) env.sq_fma.rp[p].win = 0;
        measuring = 0;
        done = 1;
      end

      // The events of a cycle show in the next, so the requests of the
      // last measured cycle are sorted now.
      if (last_seen) begin
        foreach (env.sq_fma.rp[i]) begin
          port = env.sq_fma.rp[i].id;
          if (m_perf_rd_grant[port] != (last_valid[port] && last_ready[port])) pulse_skew++;
          if (!last_valid[port]) continue;
          if (last_ready[port]) gnt++;
          else if (m_perf_rd_hazard[port] && last_opnd[port] == 1) raw_load++;
          else if (m_perf_rd_hazard[port] && last_opnd[port] == 2) raw_acc++;
          else if (m_perf_rd_conflict[port]) conflict++;
          else other++;
        end
        last_seen = 0;
      end

      // iterations completed
      while (stores.size() != 0 && stores[0].finished) begin
        void'(stores.pop_front());
        if (measuring) completed++;
      end
      if (!measuring) continue;
      cycles++;

      // FMA read ports
      // The read ports count the same window at the clock edge, so the
      // breakdown below must add up to their figures.
      foreach (env.sq_fma.rp[i]) begin
        port = env.sq_fma.rp[i].id;
        last_valid[port] = s_rd_valid[port];
        last_ready[port] = s_rd_ready[port];
        last_opnd[port]  = int'(s_rd_opnd[port*2+:2]);
        if (s_rd_valid[port]) req++;
      end
      last_seen = 1;

      // load port
      if (s_ld_valid && !s_ld_ready) begin
        if (!m_ld_tag_ready[s_ld_tag]) ld_refused_tag++;
        else ld_refused_other++;
      end
      waiting = 0;
      age_waiting = '{0, 0, 0};
      age_blocked = '{0, 0, 0};
      foreach (env.ld.pool[i])
      if (!env.ld.pool[i].raw && env.ld.pool[i].avail <= now) begin
        waiting = 1;
        age = load_age(env.ld.pool[i].ins);
        if (age > 2) age = 2;
        age_waiting[age] = 1;
        if (!m_ld_tag_ready[env.ld.pool[i].tag]) age_blocked[age] = 1;
      end
      if (waiting && !s_ld_valid) ld_held++;
      foreach (age_waiting[i]) begin
        load_wait[i] += age_waiting[i];
        load_blocked[i] += age_blocked[i];
      end
    end
    wait_idle("chain stream");

    port_req = 0;
    port_gnt = 0;
    foreach (env.sq_fma.rp[p]) begin
      port_req += env.sq_fma.rp[p].win_req;
      port_gnt += env.sq_fma.rp[p].win_grant;
    end
    rate = (req != 0) ? real'(gnt) / real'(req) : 0.0;
    $display(
        "PERF chain_stream %s: %0d iterations, FMA read ports granted %0d of %0d requesting cycles (%0.3f) over %0d cycles",
        cfg_name, it, port_gnt, port_req,
        (port_req != 0) ? real'(port_gnt) / real'(port_req) : 0.0, span);
    $display(
        "PERF chain_stream %s: window of %0d cycles after %0d of warm-up, %0d iterations completed in it",
        cfg_name, cycles, warm, completed);
    $display(
        "PERF chain_stream %s: FMA requesting cycles not granted %0d: RAW on the loaded operand %0d, RAW on the accumulator %0d, bank conflict %0d, other %0d",
        cfg_name, req - gnt, raw_load, raw_acc, conflict, other);
    $display(
        "PERF chain_stream %s: load port offers refused %0d (tag not taken %0d, other %0d), cycles with a return waiting and none offered %0d",
        cfg_name, ld_refused_tag + ld_refused_other, ld_refused_tag, ld_refused_other, ld_held);
    $display(
        "PERF chain_stream %s: cycles with a return waiting (tag not taken) of the oldest open load %0d (%0d), the second %0d (%0d), a younger one %0d (%0d)",
        cfg_name, load_wait[0], load_blocked[0], load_wait[1], load_blocked[1], load_wait[2],
        load_blocked[2]);

    if (req == 0) fail("chain stream: the FMA read ports never requested in the window");
    if (cycles != span)
      fail($sformatf("chain stream: window of %0d cycles, %0d intended", cycles, span));
    if (req != port_req || gnt != port_gnt)
      fail($sformatf(
           "chain stream: breakdown counted %0d grants of %0d requests, the read ports %0d of %0d",
           gnt,
           req,
           port_gnt,
           port_req
           ));
    if (pulse_skew != 0)
      fail(
          $sformatf(
          "chain stream: m_perf_rd_grant differed from the grant of its cycle %0d times", pulse_skew
          ));

    // The target applies to the large build only.
    if (cfg_name == "large" && rate < 0.9)
      fail($sformatf(
           "chain stream: FMA read ports granted %0d of %0d requesting cycles (%0.1f%%), the target is at least 90%%",
           gnt,
           req,
           100.0 * rate
           ));
  endtask

  // Entries kept for the open loads older than a load: three for the oldest
  // open load and one for every other.
  function automatic int kept_entries(int older_open);
    return (older_open > 0) ? older_open + 2 : 0;
  endfunction

  // Bit x.tag of m_ld_tag_ready against the range of free entries and of
  // entries kept for older open loads that the testbench can tell.
  // Returns 1 where the bit must be high, 2 where it must be low and 0 where
  // either is legal.
  function automatic int tag_ready_bound(int round, instr_c x, string name, int free_min,
                                         int free_max, int kept_min, int kept_max);
    if (free_min > kept_max) begin
      if (!m_ld_tag_ready[x.tag])
        fail($sformatf(
             "buffer_drain round %0d: m_ld_tag_ready[%0d] of the %s load low with at least %0d free entries and at most %0d kept for older open instructions",
             round,
             x.tag,
             name,
             free_min,
             kept_max
             ));
      return 1;
    end
    if (free_max <= kept_min) begin
      if (m_ld_tag_ready[x.tag])
        fail($sformatf(
             "buffer_drain round %0d: m_ld_tag_ready[%0d] of the %s load high with at most %0d free entries and at least %0d kept for older open instructions",
             round,
             x.tag,
             name,
             free_max,
             kept_min
             ));
      return 2;
    end
    return 0;
  endfunction

  // Load a (v8) is older than load b (v16). The test holds back the reads of
  // r, which is older than b and reads v16, so every return of b waits on
  // WAR and stays in the transfer buffer. c reads v8, and its grants show
  // when the returns of a have left the buffer. With a pace, the groups of a
  // come in order that many cycles apart, so those grants bound the free
  // entries tightly. Pace 0 makes them all ready at once.
  //
  // r writes no load destination, so it keeps no entry. a is the oldest open
  // load and keeps three entries, and its returns leave two cycles after
  // their handshake because nothing older touches v8. Its tag must then be
  // taken in every cycle from its first return until its last, so a offered
  // every cycle drains at one return per cycle.
  task automatic drain_round(int round, bit r_dest, bit r_first, int split, int pace);
    instr_c a;
    instr_c b;
    instr_c c;
    instr_c r;
    int vlmax;
    int ngrp;
    int rport;
    int cport;
    int t0;
    int a_in[];
    int a_at[$];
    int a_total;
    int a_proven;
    int a_open_min;
    int a_open_max;
    int a_refused;
    int a_low;
    int a_high;
    int a_high_drain;
    int b_in;
    int b_fill;
    int b_limit;
    int b_low;
    int first_offer;
    int first_accept;
    int last_accept;
    int occ_min;
    int occ_max;
    int group;
    bit a_oldest;
    int a_waiting;
    int a_dropped;
    int a_rate_cycles;
    vlmax = vlmax_of(2, 3);
    ngrp = 8 * WPR;
    rport = env.sq_fma.rp[0].id;
    cport = env.sq_store.rp[0].id;
    a = mk_load(8, 2, 2, 3, vlmax);
    a.spec = 1;
    a.en_full_pct = 100;
    a.split_pct = split;
    a.ld_lat_min = 80;
    a.ld_lat_max = 80;
    if (pace > 0) for (int g = 0; g < ngrp; g++) a.ld_group_lat[g] = 80 + pace * g;
    r = mk_read(16, 2, 2, 3, vlmax);
    r.manual = 1;
    r.spec = 1;
    r.intent = 0;
    if (r_dest) begin
      r.vd_en  = 1;
      r.vd_reg = 24;
    end
    b = mk_load(16, 2, 2, 3, vlmax);
    b.spec = 1;
    b.en_full_pct = 100;
    b.split_pct = split;
    b.ld_lat_min = 20;
    b.ld_lat_max = 20;
    c = mk_read(8, 2, 2, 3, vlmax);
    c.spec = 1;
    if (r_first) push(r);
    push(a);
    if (!r_first) push(r);
    push(b);
    push(c);

    a_in = new[ngrp];
    foreach (a_in[g]) a_in[g] = 0;
    a_total = 0;
    a_proven = 0;
    a_refused = 0;
    a_low = 0;
    a_high = 0;
    a_high_drain = 0;
    b_in = 0;
    b_fill = -1;
    b_limit = 8 - kept_entries(1);
    b_low = 0;
    first_offer = -1;
    first_accept = -1;
    last_accept = -1;
    a_oldest = 1;
    a_dropped = 0;
    a_rate_cycles = 0;
    t0 = now;
    while (!(a.finished && c.finished)) begin
      tick(1);
      if (now - t0 > 4000) begin
        fail($sformatf(
             "buffer_drain round %0d: older load not drained in 4000 cycles, %0d of its returns taken, the younger load holds %0d entries",
             round,
             a_total,
             b_in
             ));
        break;
      end

      // returns of a known to have left
      if (s_rd_valid[cport] && s_rd_ready[cport] && int'(s_rd_tag[cport*3+:3]) == c.tag) begin
        group = int'(s_rd_group[cport*GRP_W+:GRP_W]);
        a_proven += a_in[group];
      end

      // entries taken before this cycle
      // A return leaves two cycles after its handshake at the earliest, and
      // its entry counts as free from the cycle after the leave.
      occ_max = b_in + a_total - a_proven;
      occ_min = b_in;
      foreach (a_at[i]) if (a_at[i] >= now - 2) occ_min++;
      a_open_min = a.finished ? 0 : 1;
      a_open_max = (a.finished && a_proven == a_total) ? 0 : 1;

      // tag readies against the rule
      if (a.tag >= 0 && a.issue_cycle <= now && !a.finished)
        if (tag_ready_bound(
                round,
                a,
                "older",
                8 - occ_max,
                8 - occ_min,
                kept_entries(0),
                kept_entries(0)
            ) == 1) begin
          a_high++;
          if (first_offer >= 0) a_high_drain++;
        end
      if (b.tag >= 0 && b.issue_cycle <= now && !b.finished)
        if (tag_ready_bound(
                round,
                b,
                "younger",
                8 - occ_max,
                8 - occ_min,
                kept_entries(a_open_min),
                kept_entries(a_open_max)
            ) == 2)
          b_low++;

      // one return per cycle for the oldest open load
      a_waiting = 0;
      foreach (env.ld.pool[i]) if (env.ld.pool[i].ins == a && env.ld.pool[i].avail <= now) a_waiting++;
      if (a_oldest && first_accept >= 0 && first_accept < now && !a.finished) begin
        a_rate_cycles++;
        if (!m_ld_tag_ready[a.tag]) begin
          a_dropped++;
          if (a_dropped <= 3)
            fail($sformatf(
                 "buffer_drain round %0d: m_ld_tag_ready[%0d] of the oldest open load low %0d cycles after its first return, with %0d of its returns taken and %0d waiting",
                 round,
                 a.tag,
                 now - first_accept,
                 a_total,
                 a_waiting
                 ));
        end
      end

      // returns offered and taken in this cycle
      if (first_offer >= 0 && !a.finished && !m_ld_tag_ready[a.tag]) a_low++;
      if (s_ld_valid && int'(s_ld_tag) == a.tag) begin
        if (first_offer < 0) begin
          first_offer = now;
          b_fill = b_in;
        end
        if (!s_ld_ready) a_refused++;
      end
      if (s_ld_valid && s_ld_ready && int'(s_ld_tag) == b.tag) b_in++;
      if (s_ld_valid && s_ld_ready && int'(s_ld_tag) == a.tag) begin
        group = int'(s_ld_group);
        a_in[group]++;
        a_total++;
        a_at.push_back(now);
        if (first_accept < 0) first_accept = now;
        last_accept = now;
      end
    end
    $display(
        "PERF buffer_drain %s: round %0d pace %0d, the younger load took %0d entries with %0d older open loads, the older load's %0d returns were taken from its first offer at cycle %0d to its last accept at cycle %0d, %0d cycles, its tag not taken in %0d of them, %0d offers refused",
        cfg_name, round, pace, b_fill, 1, a_total, first_offer, last_accept,
        last_accept - first_offer + 1, a_low, a_refused);
    $display(
        "CHECK buffer_drain %s: round %0d, m_ld_tag_ready bound high for the older load in %0d cycles, %0d of them after its first return, and low for the younger in %0d",
        cfg_name, round, a_high, a_high_drain, b_low);
    if (a_oldest)
      $display(
          "CHECK buffer_drain %s: round %0d, the oldest open load's tag held high in %0d of %0d cycles from its first return to its last",
          cfg_name, round, a_rate_cycles - a_dropped, a_rate_cycles);
    if (a_oldest && pace == 0 && split == 0 && last_accept - first_accept + 1 != a_total)
      fail($sformatf(
           "buffer_drain round %0d: the oldest open load's %0d returns, offered every cycle, were taken over %0d cycles",
           round,
           a_total,
           last_accept - first_accept + 1
           ));
    if (a_oldest && a_rate_cycles == 0)
      fail($sformatf(
           "buffer_drain round %0d: no cycle after the oldest open load's first return was checked",
           round
           ));
    if (b_fill != b_limit)
      fail($sformatf(
           "buffer_drain round %0d: the younger load took %0d entries before the older load's first return, the rule lets it take %0d",
           round,
           b_fill,
           b_limit
           ));
    if (b_low == 0 || a_high == 0)
      fail($sformatf(
           "buffer_drain round %0d: the younger load was never held at its limit (%0d cycles) or the older load never owed an entry (%0d cycles)",
           round,
           b_low,
           a_high
           ));
    if (pace > 0 && a_high_drain == 0)
      fail($sformatf(
           "buffer_drain round %0d: no free entry of the older load was proven while it drained",
           round
           ));

    // release b
    for (int g = 0; g < ngrp; g++) env.rp[rport].push_raw(r.tag, 1, g, 0);
    if (r_dest) for (int g = 0; g < ngrp; g++) env.wp[g%NW].add(raw_item(r.tag, g, 1, 0));
    while (!env.rp[rport].idle()) tick(1);
    foreach (env.wp[p]) while (!env.wp[p].idle()) tick(1);
    r.finished = 1;
    wait_idle("buffer drain round");
    tick(100);
  endtask

  // Every load here is speculative, and at one lane one LMUL 8 destination
  // fills a sub-log, so the younger load issues only once the older one has
  // committed. Commits come quickly to keep the rounds' timing.
  task automatic test_buffer_drain();
    init_regs();
    env.set_idle(0, 0, 0);
    env.ld.stray_pct = 0;
    env.core.slow_cmt_pct = 0;
    env.core.cmt_max = 4;
    tick(100);
    drain_round(0, 0, 0, 0, 0);
    drain_round(1, 1, 0, 0, 0);
    drain_round(2, 1, 1, 30, 0);
    drain_round(3, 0, 0, 30, 0);
    drain_round(4, 0, 0, 0, 4);
    drain_round(5, 1, 1, 0, 2);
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
    instr_c q;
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
    // WPR to 2 WPR - 1 lie outside both bodies, and it is issued with the
    // load flag; n has no destination; q writes v12 group 0 without the
    // load flag.
    half = vlmax_of(0, 1) / 2;
    m = new_instr(K_READ, 0, 1, half);
    m.src_en[1] = 1;
    m.src_reg[1] = 8;
    m.vd_en = 1;
    m.vd_reg = 4;
    m.ld_port = 1;
    m.manual = 1;
    m.spec = 1;
    m.intent = 0;
    n = mk_read(16, 0, 0, 0, v8);
    n.manual = 1;
    n.spec = 1;
    n.intent = 0;
    q = new_instr(K_READ, 0, 0, 1);
    q.vd_en = 1;
    q.vd_reg = 12;
    q.manual = 1;
    q.spec = 1;
    q.intent = 0;
    env.core.hold_commit = 1;
    push(m);
    push(n);
    push(q);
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
    // A write in a port stage closes nothing, so the writes to closed groups
    // go in only once the closing writes are accepted.
    for (int p = 0; p < NW; p++) while (!env.wp[p].idle()) tick(1);
    env.wp[0].add(raw_item(m.tag, 0, 1, 13));
    env.wp[0].add(raw_item(m.tag, WPR - 1, 0, 13));
    for (int p = 0; p < NW; p++) while (!env.wp[p].idle()) tick(1);

    // load returns
    env.ld.add(raw_item(notin, 0, 1, 9));
    env.ld.add(raw_item(n.tag, 0, 1, 10));
    env.ld.add(raw_item(m.tag, 2 * WPR - 1, 1, 11));
    env.ld.add(raw_item(m.tag, 0, 1, 13));
    env.ld.add(raw_item(q.tag, 0, 1, 10));
    while (!env.ld.idle()) tick(1);
    env.wp[0].add(raw_item(q.tag, 0, 1, 0));
    while (!env.wp[0].idle()) tick(1);

    // commits
    env.core.raw_cmt.push_back(n.tag);
    env.core.raw_cmt.push_back(notin);
    tick(4);
    m.finished = 1;
    n.finished = 1;
    q.finished = 1;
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
    wr_item_c w;
    int cycles_left;
    int last;
    int rport;
    int rd_at;
    int wr_at;
    int ld_at;
    init_regs();
    env.set_idle(15, 15, 20);
    env.check_perf_sum = 0;
    rport = env.sq_fma.rp[0].id;
    for (int r = 0; r < 5; r++) begin
      // traffic until a read, a write and a load return are all in flight
      cycles_left = rnd_range(150, 600);
      rd_at = -10;
      wr_at = -10;
      ld_at = -10;
      while (cycles_left > 0 || now - rd_at > 1 || now != wr_at || now - ld_at > 1) begin
        if (env.core.prog.size() < 4) env.core.prog.push_back(gen_random(pick_kind(), 3));
        tick(1);
        cycles_left--;
        if ((s_rd_valid & s_rd_ready) != 0) rd_at = now;
        if ((s_wr_valid & s_wr_ready) != 0) wr_at = now;
        if (s_ld_valid && s_ld_ready) ld_at = now;
        if (cycles_left < -5000) begin
          fail("reset_traffic: no cycle with a read, a write and a load return in flight");
          break;
        end
      end
      $display(
          "CHECK reset_traffic %s: reset %0d after cycle %0d, last read grant at %0d, write accept at %0d, load return at %0d",
          cfg_name, r, now, rd_at, wr_at, ld_at);
      env.reset(rnd_range(1, 4));
      while (env.rst_pending != 0) tick(1);
      if (rst_n) fail("reset_traffic: rst_n high in the last reset cycle");
      last = now;

      // FIRST CYCLE AFTER RESET
      // Tag 0 is issued while the read, write and load ports each carry a
      // request of tag 4, which is not in flight and must be taken at once.
      env.core.prog.delete();
      first = mk_op(K_ALU, 9, -1, 8, 0, 0, DBYTES);
      first.manual = 1;
      first.spec = 1;
      first.intent = 0;
      env.core.prog.push_back(first);
      env.core.fast = 1;
      env.rp[rport].push_raw(4, 1, 0, 9);
      env.rp[rport].fast = 1;
      env.wp[0].add(raw_item(4, 0, 1, 9));
      env.ld.add(raw_item(4, 0, 1, 9));
      w = raw_item(0, 0, 1, 0);
      w.avail = last + 2;
      env.wp[0].add(w);
      tick(1);
      if (!(s_iss_valid && s_iss_ready))
        fail($sformatf(
             "reset_traffic: issue valid %0d ready %0d in the first cycle after reset",
             s_iss_valid,
             s_iss_ready
             ));
      if (!(s_rd_valid[rport] && s_rd_ready[rport] && s_wr_valid[0] && s_wr_ready[0] && s_ld_valid && s_ld_ready))
        fail($sformatf(
             "reset_traffic: read valid %0d ready %0d, write valid %0d ready %0d, load valid %0d ready %0d in the first cycle after reset",
             s_rd_valid[rport],
             s_rd_ready[rport],
             s_wr_valid[0],
             s_wr_ready[0],
             s_ld_valid,
             s_ld_ready
             ));

      // second cycle, the first in which tag 0 can be read and written
      env.rp[rport].push_raw(0, 1, 0, 0);
      env.rp[rport].fast = 1;
      tick(1);
      if (first.tag != 0 || first.issue_cycle != last + 2)
        fail($sformatf(
             "reset_traffic: the first issue after reset got tag %0d at cycle %0d, expected tag 0 at %0d",
             first.tag,
             first.issue_cycle,
             last + 2
             ));
      if (!(s_rd_valid[rport] && s_rd_tag[rport*3+:3] == 3'd0 && s_wr_valid[0] && s_wr_tag[2:0] == 3'd0))
        fail(
            "reset_traffic: the read and the write of tag 0 were not offered in the second cycle after reset");
      while (!env.rp[rport].idle() || !env.wp[0].idle()) tick(1);
      first.finished = 1;
    end
    wait_idle("reset traffic");

    // bytes in flight at a reset are unknown, so the final comparison
    // needs a fresh write of every register
    init_regs();
    for (int i = 0; i < 200; i++) push(gen_random(pick_kind(), 3));
    wait_idle("traffic after the last reset");
  endtask

  `include "tests_undo.svh"
  `include "tests_xlane.svh"
  `include "tests_wrport.svh"
  `include "tests_rate.svh"
  `include "tests_shared.svh"
  `include "tests_cov.svh"
  `include "tests_seg.svh"
  `include "tests_kill.svh"
  `include "tests_edge.svh"

  // RUN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("seg_pct=%d", seg_pct));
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
    else if (VLEN == 1024 && LANES == 1 && BANKS == 16) cfg_name = "narrow";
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
      "buffer_drain": test_buffer_drain();
      "r1_transfer_buffer": test_r1_transfer_buffer();
      "r5_partial_return": test_r5_partial_return();
      "r6_element0": test_r6_element0();
      "stride_conflict": test_stride_conflict();
      "errors": test_errors();
      "reset_traffic": test_reset_traffic();
      "undo_stall": test_undo_stall();
      "waw_shared_port": test_waw_shared_port();
      "s4_indexed_fault": test_s4_indexed_fault();
      "fault_lmul8": test_fault_lmul8();
      "same_group_twice": test_same_group_twice();
      "kill_at_commit": test_kill_at_commit();
      "widening_vstart": test_widening_vstart();
      "log_full": test_log_full();
      "crowded_rollback": test_crowded_rollback();
      "rollback_bound": test_rollback_bound(0, 1);
      "rollback_spread": test_rollback_bound(2, 2);
      "tag_reuse": test_tag_reuse();
      "rollback_reset": test_rollback_reset();
      "random_spec": test_random_spec();
      "kill_errors": test_kill_errors();
      "xlane_slide": test_xlane_slide();
      "xlane_gather": test_xlane_gather();
      "xlane_reduction": test_xlane_reduction();
      "r2_xlane_bank": test_r2_xlane_bank();
      "xlane_hazards": test_xlane_hazards();
      "xlane_kill": test_xlane_kill();
      "xlane_errors": test_xlane_errors();
      "wrport_kept_entry": test_wrport_kept_entry();
      "wrport_partial_order": test_wrport_partial_order();
      "wrport_closing_order": test_wrport_closing_order();
      "wrport_kill_sweep": test_wrport_kill_sweep();
      "wrport_stream": test_wrport_stream();
      "wrport_errors": test_wrport_errors();
      "wrport_queue_room": test_wrport_queue_room();
      "wrport_older_stream": test_wrport_older_stream();
      "xlane_gather_rate": test_xlane_gather_rate();
      "xlane_bound": test_xlane_bound();
      "save_rate": test_save_rate();
      "shared_read": test_shared_read();
      "v5_restore_save": test_v5_restore_save();
      "cov_xlane_ports": test_cov_xlane_ports();
      "cov_xlane_reset": test_cov_xlane_reset();
      "cov_merge": test_cov_merge();
      "seg_fields": test_seg_fields();
      "seg_emul4": test_seg_emul4();
      "seg_fraction": test_seg_fraction();
      "seg_fault": test_seg_fault();
      "seg_kill": test_seg_kill();
      "seg_war": test_seg_war();
      "seg_errors": test_seg_errors();
      "random_seg": test_random_seg();
      "random_spec_seg": test_random_spec_seg();
      "kill_read_refusal": test_kill_read_refusal();
      "xlane_small_group": test_xlane_small_group();
      "seg_fault_buffer": test_seg_fault_buffer();
      "body_exact_group": test_body_exact_group();
      "reset_commit": test_reset_commit();
      "xlane_mask_operand": test_xlane_mask_operand();
      default: begin
        $error("unknown test %s", test_name);
        $fatal(1, "FAIL %s %s %0d", test_name, cfg_name, seed);
      end
    endcase
    end_test();
  end

endmodule
