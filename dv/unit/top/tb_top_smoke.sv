// Directed bring-up test of the register file top.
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
  `include "dvr_defs.vh"

  localparam int VLENB = VLEN / 8;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int LMUL1 = 0;
  localparam int LMUL8 = 3;
  localparam int VL_LMUL1 = VLEN / 8;  // VLMAX at SEW 8
  localparam int VL_LMUL8 = VLEN;
  localparam int RESET_CYCLES = 2;
  localparam int SEG_FIELDS = 3;
  // One group short of a register, or half a group at one group per register
  localparam int SEG_VL = (WPR > 1) ? DBYTES * (WPR - 1) : DBYTES / 2;
  localparam int SEG_GROUPS = (SEG_VL + DBYTES - 1) / DBYTES;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_iss_valid;
  logic s_iss_ready;
  logic [TAG_W-1:0] s_iss_tag;
  logic s_iss_spec;
  logic [2:0] s_iss_vsew;
  logic [2:0] s_iss_vlmul;
  logic s_iss_vill;
  logic [VL_W-1:0] s_iss_vl;
  logic [VL_W-1:0] s_iss_vstart;
  logic s_iss_vm;
  logic [2:0] s_iss_src_en;
  logic [3*REG_W-1:0] s_iss_src_reg;
  logic [8:0] s_iss_src_eew;
  logic [2:0] s_iss_src_xlane;
  logic [2:0] s_iss_src_elem0;
  logic s_iss_vd_en;
  logic [REG_W-1:0] s_iss_vd_reg;
  logic [2:0] s_iss_vd_eew;
  logic s_iss_vd_elem0;
  logic [2:0] s_iss_nf = 3'd0;
  logic s_cmt_valid;
  logic [TAG_W-1:0] s_cmt_tag;
  logic s_kill_valid;
  logic s_kill_ready;
  logic [TAG_W-1:0] s_kill_tag;
  logic s_kill_fault;
  logic [VL_W-1:0] s_kill_index;
  logic m_rb_valid;
  logic [TAG_W-1:0] m_rb_tag;
  logic m_rb_fault;
  logic [VL_W-1:0] m_rb_vstart;
  logic [NR-1:0] s_rd_valid;
  logic [NR-1:0] s_rd_ready;
  logic [NR*TAG_W-1:0] s_rd_tag;
  logic [NR*OPND_W-1:0] s_rd_opnd;
  logic [NR*GRP_W-1:0] s_rd_group;
  logic [NR-1:0] m_rd_valid;
  logic [NR*DLEN-1:0] m_rd_data;
  logic [NR-1:0] m_rd_err;
  logic [NR*ERR_W-1:0] m_rd_err_code;
  logic [NW-1:0] s_wr_valid;
  logic [NW-1:0] s_wr_ready;
  logic [NW*TAG_W-1:0] s_wr_tag;
  logic [NW*GRP_W-1:0] s_wr_group;
  logic [NW*DLEN-1:0] s_wr_data;
  logic [NW*DBYTES-1:0] s_wr_elem_en;
  logic [NW-1:0] s_wr_last;
  logic s_ld_valid;
  logic s_ld_ready;
  logic [TAG_W-1:0] s_ld_tag;
  logic [GRP_W-1:0] s_ld_group;
  logic [DLEN-1:0] s_ld_data;
  logic [DBYTES-1:0] s_ld_elem_en;
  logic s_ld_last;
  logic [NSLOT-1:0] m_ld_tag_ready;
  logic s_xl_valid;
  logic s_xl_ready;
  logic [TAG_W-1:0] s_xl_tag;
  logic [OPND_W-1:0] s_xl_opnd;
  logic [VL_W-1:0] s_xl_index;
  logic s_xl_last;
  logic m_xl_valid;
  logic [DLEN-1:0] m_xl_data;
  logic m_xl_err;
  logic [ERR_W-1:0] m_xl_err_code;
  logic [NSRC-1:0] m_err_valid;
  logic m_wr_oldest_valid;
  logic [TAG_W-1:0] m_wr_oldest_tag;
  logic [NW-1:0] m_wr_accept;
  logic [NW*TAG_W-1:0] m_wr_accept_tag;
  logic [NW*GRP_W-1:0] m_wr_accept_group;
  logic m_ld_accept;
  logic [NSRC*ERR_W-1:0] m_err_code;
  logic [NSRC*TAG_W-1:0] m_err_tag;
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
      .*
  );

  always #5 clk = ~clk;

  // REFERENCE STATE
  // Byte image of the register file as the test wrote it, in program order
  logic [7:0] image[NREGS*VLENB];
  bit known[NREGS*VLENB];

  typedef struct {
    int due;
    int group;
    logic [DLEN-1:0] data;
    logic [DBYTES-1:0] check;
    logic err;
    logic [ERR_W-1:0] code;
  } rd_expect_t;

  rd_expect_t rd_queue[NR][$];
  int cycle = 0;
  int bytes_checked = 0;
  int responses_checked = 0;
  int errors_seen = 0;

  int hazard_pulses = 0;
  int conflict_pulses = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      hazard_pulses   <= hazard_pulses + $countones(m_perf_rd_hazard);
      conflict_pulses <= conflict_pulses + $countones(m_perf_rd_conflict);
    end
  end

  task automatic fail(input string msg);
    $error("cycle %0d: %s", cycle, msg);
    $fatal(1, "FAIL tb_top_smoke");
  endtask

  function automatic int byte_index(input int base_reg, input int group, input int k);
    return base_reg * VLENB + group * DBYTES + k;
  endfunction

  function automatic logic [DLEN-1:0] random_group();
    logic [DLEN-1:0] value;
    for (int w = 0; w < DLEN / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // Fills the expected value of group J of an EEW 8 operand based at base_reg
  function automatic rd_expect_t expect_group(input int base_reg, input int group);
    rd_expect_t e;
    e.group = group;
    e.err   = 1'b0;
    e.code  = ERR_NONE;
    for (int k = 0; k < DBYTES; k++) begin
      e.data[k*8+:8] = image[byte_index(base_reg, group, k)];
      e.check[k] = known[byte_index(base_reg, group, k)];
    end
    return e;
  endfunction

  // RESPONSE AND ERROR MONITOR
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NR; p++) rd_queue[p].delete();
      if (s_iss_ready || s_kill_ready || (s_rd_ready != '0) || (s_wr_ready != '0) || s_ld_ready
          || s_xl_ready || (m_rd_valid != '0) || m_xl_valid || (m_ld_tag_ready != '0))
        fail("a ready or a response is high during reset");
    end else begin
      if (m_err_valid != '0)
        fail($sformatf(
             "unexpected error report: valid %b code %h tag %h", m_err_valid, m_err_code, m_err_tag
             ));
      if (m_xl_valid) fail("cross-lane response without a request");
      for (int p = 0; p < NR; p++) begin
        if (m_rd_valid[p]) begin
          rd_expect_t e;
          if (rd_queue[p].size() == 0 || rd_queue[p][0].due != cycle)
            fail($sformatf("read port %0d: response without a grant 3 cycles earlier", p));
          e = rd_queue[p].pop_front();
          if (m_rd_err[p] !== e.err || (e.err && m_rd_err_code[p*ERR_W+:ERR_W] !== e.code))
            fail($sformatf(
                 "read port %0d group %0d: err %b code %0d, expected err %b code %0d",
                 p,
                 e.group,
                 m_rd_err[p],
                 m_rd_err_code[p*ERR_W+:ERR_W],
                 e.err,
                 e.code
                 ));
          for (int k = 0; k < DBYTES; k++) begin
            if (e.check[k]) begin
              bytes_checked++;
              if (m_rd_data[p*DLEN+k*8+:8] !== e.data[k*8+:8])
                fail($sformatf(
                     "read port %0d group %0d byte %0d: got %h, expected %h",
                     p,
                     e.group,
                     k,
                     m_rd_data[p*DLEN+k*8+:8],
                     e.data[k*8+:8]
                     ));
            end
          end
          responses_checked++;
        end else if (rd_queue[p].size() != 0 && rd_queue[p][0].due <= cycle) begin
          fail($sformatf("read port %0d group %0d: response missing", p, rd_queue[p][0].group));
        end
      end
    end
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog expired");
  end

  // DRIVERS
  // Every driver changes inputs just after a rising edge and samples readies at the
  // falling edge, so a handshake seen there happens at the next rising edge.
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic issue(input int tag, input int vlmul, input int vl, input logic [2:0] src_en,
                       input int src_reg0, input int src_reg1, input logic vd_en, input int vd_reg,
                       input bit first_cycle);
    s_iss_valid = 1'b1;
    s_iss_tag = TAG_W'(tag);
    s_iss_spec = 1'b0;
    s_iss_vsew = VSEW_E8;
    s_iss_vlmul = 3'(vlmul);
    s_iss_vill = 1'b0;
    s_iss_vl = VL_W'(vl);
    s_iss_vstart = '0;
    s_iss_vm = 1'b1;
    s_iss_src_en = src_en;
    s_iss_src_reg = '0;
    s_iss_src_reg[0*REG_W+:REG_W] = REG_W'(src_reg0);
    s_iss_src_reg[1*REG_W+:REG_W] = REG_W'(src_reg1);
    s_iss_src_eew = {EEW_8, EEW_8, EEW_8};
    s_iss_src_xlane = '0;
    s_iss_src_elem0 = '0;
    s_iss_vd_en = vd_en;
    s_iss_vd_reg = REG_W'(vd_reg);
    s_iss_vd_eew = EEW_8;
    s_iss_vd_elem0 = 1'b0;
    @(negedge clk);
    if (first_cycle && !s_iss_ready) fail("issue refused in the first cycle after reset");
    while (!s_iss_ready) @(negedge clk);
    next_cycle();
    s_iss_valid = 1'b0;
  endtask

  task automatic commit(input int tag);
    s_cmt_valid = 1'b1;
    s_cmt_tag   = TAG_W'(tag);
    next_cycle();
    s_cmt_valid = 1'b0;
  endtask

  task automatic write_group(input int port, input int tag, input int vd_reg, input int group,
                             input logic [DLEN-1:0] data, input logic [DBYTES-1:0] elem_en);
    s_wr_valid[port] = 1'b1;
    s_wr_tag[port*TAG_W+:TAG_W] = TAG_W'(tag);
    s_wr_group[port*GRP_W+:GRP_W] = GRP_W'(group);
    s_wr_data[port*DLEN+:DLEN] = data;
    s_wr_elem_en[port*DBYTES+:DBYTES] = elem_en;
    s_wr_last[port] = 1'b1;
    do @(negedge clk); while (!s_wr_ready[port]);
    for (int k = 0; k < DBYTES; k++) begin
      if (elem_en[k]) begin
        image[byte_index(vd_reg, group, k)] = data[k*8+:8];
        known[byte_index(vd_reg, group, k)] = 1'b1;
      end
    end
    next_cycle();
    s_wr_valid[port] = 1'b0;
  endtask

  task automatic write_stream(input int port, input int tag, input int vd_reg, input int groups);
    for (int g = 0; g < groups; g++) write_group(port, tag, vd_reg, g, random_group(), '1);
  endtask

  task automatic load_return(input int tag, input int vd_reg, input int group,
                             input logic [DLEN-1:0] data, input logic [DBYTES-1:0] elem_en,
                             input logic last);
    s_ld_valid = 1'b1;
    s_ld_tag = TAG_W'(tag);
    s_ld_group = GRP_W'(group);
    s_ld_data = data;
    s_ld_elem_en = elem_en;
    s_ld_last = last;
    do @(negedge clk); while (!s_ld_ready);
    for (int k = 0; k < DBYTES; k++) begin
      if (elem_en[k]) begin
        image[byte_index(vd_reg, group, k)] = data[k*8+:8];
        known[byte_index(vd_reg, group, k)] = 1'b1;
      end
    end
    next_cycle();
    s_ld_valid = 1'b0;
  endtask

  task automatic read_group(input int port, input int tag, input int opnd, input int base_reg,
                            input int group);
    rd_expect_t e;
    s_rd_valid[port] = 1'b1;
    s_rd_tag[port*TAG_W+:TAG_W] = TAG_W'(tag);
    s_rd_opnd[port*OPND_W+:OPND_W] = OPND_W'(opnd);
    s_rd_group[port*GRP_W+:GRP_W] = GRP_W'(group);
    do @(negedge clk); while (!s_rd_ready[port]);
    e = expect_group(base_reg, group);
    e.due = cycle + RD_LATENCY;
    rd_queue[port].push_back(e);
    next_cycle();
    s_rd_valid[port] = 1'b0;
  endtask

  task automatic read_stream(input int port, input int tag, input int opnd, input int base_reg,
                             input int groups);
    for (int g = 0; g < groups; g++) read_group(port, tag, opnd, base_reg, g);
  endtask

  task automatic wait_responses();
    int pending;
    do begin
      next_cycle();
      pending = 0;
      for (int p = 0; p < NR; p++) pending += rd_queue[p].size();
    end while (pending != 0);
  endtask

  task automatic idle_inputs();
    s_iss_valid  = 1'b0;
    s_cmt_valid  = 1'b0;
    s_kill_valid = 1'b0;
    s_rd_valid   = '0;
    s_wr_valid   = '0;
    s_ld_valid   = 1'b0;
    s_xl_valid   = 1'b0;
  endtask

  // TEST SEQUENCE
  initial begin
    logic [DBYTES-1:0] even_bytes;
    int port_a;
    int port_b;
    rd_expect_t refused;

    for (int k = 0; k < DBYTES; k++) even_bytes[k] = (k % 2 == 0);
    idle_inputs();
    s_iss_tag = '0;
    s_iss_spec = 1'b0;
    s_iss_vsew = '0;
    s_iss_vlmul = '0;
    s_iss_vill = 1'b0;
    s_iss_vl = '0;
    s_iss_vstart = '0;
    s_iss_vm = 1'b1;
    s_iss_src_en = '0;
    s_iss_src_reg = '0;
    s_iss_src_eew = '0;
    s_iss_src_xlane = '0;
    s_iss_src_elem0 = '0;
    s_iss_vd_en = 1'b0;
    s_iss_vd_reg = '0;
    s_iss_vd_eew = '0;
    s_iss_vd_elem0 = 1'b0;
    s_cmt_tag = '0;
    s_kill_tag = '0;
    s_kill_fault = 1'b0;
    s_kill_index = '0;
    s_rd_tag = '0;
    s_rd_opnd = '0;
    s_rd_group = '0;
    s_wr_tag = '0;
    s_wr_group = '0;
    s_wr_data = '0;
    s_wr_elem_en = '0;
    s_wr_last = '0;
    s_ld_tag = '0;
    s_ld_group = '0;
    s_ld_data = '0;
    s_ld_elem_en = '0;
    s_ld_last = 1'b0;
    s_xl_tag = '0;
    s_xl_opnd = '0;
    s_xl_index = '0;
    s_xl_last = 1'b0;
    for (int i = 0; i < NREGS * VLENB; i++) known[i] = 1'b0;

    rst_n = 1'b0;
    repeat (4) next_cycle();
    rst_n = 1'b1;

    // V8 AND V16 AT LMUL 8
    issue(0, LMUL8, VL_LMUL8, 3'b000, 0, 0, 1'b1, 8, 1'b1);
    write_stream(0, 0, 8, NGRP);
    commit(0);
    issue(1, LMUL8, VL_LMUL8, 3'b000, 0, 0, 1'b1, 16, 1'b0);
    commit(1);
    write_stream(NW - 1, 1, 16, NGRP);

    // READ BACK, VS2 ON PORT 0 AND VS1 ON PORT 1
    issue(2, LMUL8, VL_LMUL8, 3'b011, 16, 8, 1'b0, 0, 1'b0);
    commit(2);
    fork
      read_stream(0, 2, OPND_VS2, 8, NGRP);
      read_stream(1, 2, OPND_VS1, 16, NGRP);
    join
    wait_responses();
    $display("tb_top_smoke: LMUL 8 write and read-back done at cycle %0d", cycle);

    // LOAD PORT WITH PARTIAL RETURNS INTO V24
    // Each group comes back as an even-byte part and a closing odd-byte part. The
    // reader of v24 is issued first, so its reads wait on the open groups.
    issue(3, LMUL1, VL_LMUL1, 3'b000, 0, 0, 1'b1, 24, 1'b0);
    commit(3);
    port_a = NR - 1;
    port_b = NR - 2;
    issue(4, LMUL1, VL_LMUL1, 3'b011, 8, 24, 1'b0, 0, 1'b0);
    commit(4);
    fork
      for (int g = 0; g < WPR; g++) begin
        load_return(3, 24, g, random_group(), even_bytes, 1'b0);
        repeat (g) next_cycle();
        load_return(3, 24, g, random_group(), ~even_bytes, 1'b1);
      end
      read_stream(port_a, 4, OPND_VS2, 24, WPR);
      read_stream(port_b, 4, OPND_VS1, 8, WPR);
    join
    wait_responses();
    $display("tb_top_smoke: load port read-back done at cycle %0d", cycle);

    // RESET WITH A WRITE OFFERED AND A READ IN FLIGHT
    // The register contents of v4 are unknown after this reset
    issue(5, LMUL1, VL_LMUL1, 3'b000, 0, 0, 1'b1, 4, 1'b0);
    commit(5);
    write_group(0, 5, 4, 0, random_group(), '1);
    for (int k = 0; k < VLENB; k++) known[byte_index(4, 0, k)] = 1'b0;
    issue(6, LMUL1, VL_LMUL1, 3'b010, 0, 8, 1'b0, 0, 1'b0);
    commit(6);
    fork
      read_group(0, 6, OPND_VS2, 8, 0);
      begin
        // Offered for one cycle only, which a write port allows
        s_wr_valid[NW-1] = (WPR > 1);
        s_wr_tag[(NW-1)*TAG_W+:TAG_W] = 3'd5;
        s_wr_group[(NW-1)*GRP_W+:GRP_W] = GRP_W'(WPR - 1);
        s_wr_last[NW-1] = 1'b1;
        next_cycle();
        s_wr_valid[NW-1] = 1'b0;
      end
    join
    idle_inputs();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) next_cycle();
    rst_n = 1'b1;

    // FIRST CYCLE AFTER RESET
    // Tag 3 is not in flight, so the read on port 1 is refused at once
    fork
      issue(0, LMUL8, VL_LMUL8, 3'b010, 0, 8, 1'b0, 0, 1'b1);
      begin
        s_rd_valid[1] = 1'b1;
        s_rd_tag[1*TAG_W+:TAG_W] = 3'd3;
        s_rd_opnd[1*OPND_W+:OPND_W] = OPND_VS2;
        s_rd_group[1*GRP_W+:GRP_W] = '0;
        @(negedge clk);
        if (!s_rd_ready[1]) fail("refused read not granted in the first cycle after reset");
        refused.due   = cycle + RD_LATENCY;
        refused.group = 0;
        refused.data  = '0;
        refused.check = '1;
        refused.err   = 1'b1;
        refused.code  = ERR_NOTAG;
        rd_queue[1].push_back(refused);
        next_cycle();
        s_rd_valid[1] = 1'b0;
      end
    join
    commit(0);
    read_stream(0, 0, OPND_VS2, 8, NGRP);
    wait_responses();

    // SEGMENT LOAD INTO V0 TO V2 AND SEGMENT STORE OF THEM
    // Field f of group g is group f x WPR + g. The store is issued before the
    // returns, which come field by field from the last, so its reads, one
    // group of every field in turn, wait on them.
    s_iss_nf = 3'(SEG_FIELDS - 1);
    issue(1, LMUL1, SEG_VL, 3'b000, 0, 0, 1'b1, 0, 1'b0);
    commit(1);
    issue(2, LMUL1, SEG_VL, 3'b100, 0, 0, 1'b0, 0, 1'b0);
    commit(2);
    s_iss_nf = '0;
    fork
      for (int f = SEG_FIELDS - 1; f >= 0; f--) begin
        for (int g = 0; g < SEG_GROUPS; g++) begin
          logic [DBYTES-1:0] body;
          for (int k = 0; k < DBYTES; k++) body[k] = (g * DBYTES + k < SEG_VL);
          load_return(1, 0, f * WPR + g, random_group(), body, 1'b1);
        end
      end
      for (int g = 0; g < SEG_GROUPS; g++) begin
        for (int f = 0; f < SEG_FIELDS; f++) read_group(0, 2, OPND_VS3, 0, f * WPR + g);
      end
    join
    wait_responses();

    // Eight instructions without operands take tags 3 to 2, so both segment
    // slots must have retired.
    for (int t = 3; t < 11; t++) begin
      issue(t % 8, LMUL1, 0, 3'b000, 0, 0, 1'b0, 0, 1'b0);
      commit(t % 8);
    end
    $display("tb_top_smoke: segment load and store done at cycle %0d", cycle);
    repeat (8) next_cycle();

    if (responses_checked < 2 * NGRP + 2 * WPR + NGRP + 1 + SEG_FIELDS * SEG_GROUPS ||
        bytes_checked == 0)
      fail($sformatf("only %0d responses checked", responses_checked));
    $display(
        "tb_top_smoke: %0d responses and %0d bytes checked, %0d hazard and %0d conflict cycles",
        responses_checked, bytes_checked, hazard_pulses, conflict_pulses);
    $display("PASS tb_top_smoke");
    $finish;
  end

endmodule
