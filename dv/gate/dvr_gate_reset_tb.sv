`timescale 1ns / 1ps

module dvr_gate_reset_tb #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
);
  /* verilator lint_off UNUSEDPARAM */
  `include "dvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RESET_CYCLES = 4;
  localparam integer RUN_CYCLES = 16;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // INPUTS AT REST
  logic s_iss_valid = 1'b0;
  logic [TAG_W-1:0] s_iss_tag = '0;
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
  logic [2:0] s_iss_nf = 3'd0;
  logic s_iss_ld = 1'b0;
  logic s_cmt_valid = 1'b0;
  logic [TAG_W-1:0] s_cmt_tag = '0;
  logic s_kill_valid = 1'b0;
  logic [TAG_W-1:0] s_kill_tag = '0;
  logic s_kill_fault = 1'b0;
  logic [VL_W-1:0] s_kill_index = '0;
  logic [NR-1:0] s_rd_valid = '0;
  logic [NR*TAG_W-1:0] s_rd_tag = '0;
  logic [NR*OPND_W-1:0] s_rd_opnd = '0;
  logic [NR*GRP_W-1:0] s_rd_group = '0;
  logic [NW-1:0] s_wr_valid = '0;
  logic [NW*TAG_W-1:0] s_wr_tag = '0;
  logic [NW*GRP_W-1:0] s_wr_group = '0;
  logic [NW*DLEN-1:0] s_wr_data = '0;
  logic [NW*DBYTES-1:0] s_wr_elem_en = '0;
  logic [NW-1:0] s_wr_last = '0;
  logic s_ld_valid = 1'b0;
  logic [TAG_W-1:0] s_ld_tag = '0;
  logic [GRP_W-1:0] s_ld_group = '0;
  logic [DLEN-1:0] s_ld_data = '0;
  logic [DBYTES-1:0] s_ld_elem_en = '0;
  logic s_ld_last = 1'b0;
  logic s_xl_valid = 1'b0;
  logic [TAG_W-1:0] s_xl_tag = '0;
  logic [OPND_W-1:0] s_xl_opnd = '0;
  logic [VL_W-1:0] s_xl_index = '0;
  logic s_xl_last = 1'b0;

  // OUTPUTS
  logic s_iss_ready;
  logic s_kill_ready;
  logic m_rb_valid;
  logic [TAG_W-1:0] m_rb_tag;
  logic m_rb_fault;
  logic [VL_W-1:0] m_rb_vstart;
  logic [NR-1:0] s_rd_ready;
  logic [NR-1:0] m_rd_valid;
  logic [NR*DLEN-1:0] m_rd_data;
  logic [NR-1:0] m_rd_err;
  logic [NR*4-1:0] m_rd_err_code;
  logic [NW-1:0] s_wr_ready;
  logic s_ld_ready;
  logic [NSLOT-1:0] m_ld_tag_ready;
  logic s_xl_ready;
  logic m_xl_valid;
  logic [DLEN-1:0] m_xl_data;
  logic m_xl_err;
  logic [3:0] m_xl_err_code;
  logic [NSRC-1:0] m_err_valid;
  logic [NSRC*4-1:0] m_err_code;
  logic [NSRC*TAG_W-1:0] m_err_tag;
  logic [NR-1:0] m_perf_rd_grant;
  logic [NR-1:0] m_perf_rd_conflict;
  logic [NR-1:0] m_perf_rd_hazard;
  logic m_perf_iss_undo_stall;
  logic m_perf_rollback;
  logic m_perf_drain;
`ifdef DVR_WRITE_STAGE
  logic m_wr_oldest_valid;
  logic [TAG_W-1:0] m_wr_oldest_tag;
  logic [NW-1:0] m_wr_accept;
  logic [NW*TAG_W-1:0] m_wr_accept_tag;
  logic [NW*GRP_W-1:0] m_wr_accept_group;
  logic m_ld_accept;
`endif

  // The netlist has no parameters; its sizes are those of the file list it was built from.
  dvr_top u_dut (.*);

  // CONTROL OUTPUTS
  // Every output but the read and cross-lane data, which carry register contents.
  wire [1023:0] control = {  // zero-extended, wide enough for every legal build
    s_iss_ready, s_kill_ready, m_rb_valid, m_rb_tag, m_rb_fault, m_rb_vstart,
    s_rd_ready, m_rd_valid, m_rd_err, m_rd_err_code,
    s_wr_ready, s_ld_ready, m_ld_tag_ready,
    s_xl_ready, m_xl_valid, m_xl_err, m_xl_err_code,
    m_err_valid, m_err_code, m_err_tag,
    m_perf_rd_grant, m_perf_rd_conflict, m_perf_rd_hazard,
`ifdef DVR_WRITE_STAGE
    m_wr_oldest_valid, m_wr_oldest_tag, m_wr_accept, m_wr_accept_tag, m_wr_accept_group,
    m_ld_accept,
`endif
    m_perf_iss_undo_stall, m_perf_rollback, m_perf_drain
  };

  function automatic string unknown_names();
    string names = "";
    if ($isunknown(s_iss_ready)) names = {names, " s_iss_ready"};
    if ($isunknown(s_kill_ready)) names = {names, " s_kill_ready"};
    if ($isunknown(m_rb_valid)) names = {names, " m_rb_valid"};
    if ($isunknown(m_rb_tag)) names = {names, " m_rb_tag"};
    if ($isunknown(m_rb_fault)) names = {names, " m_rb_fault"};
    if ($isunknown(m_rb_vstart)) names = {names, " m_rb_vstart"};
    if ($isunknown(s_rd_ready)) names = {names, " s_rd_ready"};
    if ($isunknown(m_rd_valid)) names = {names, " m_rd_valid"};
    if ($isunknown(m_rd_err)) names = {names, " m_rd_err"};
    if ($isunknown(m_rd_err_code)) names = {names, " m_rd_err_code"};
    if ($isunknown(s_wr_ready)) names = {names, " s_wr_ready"};
    if ($isunknown(s_ld_ready)) names = {names, " s_ld_ready"};
    if ($isunknown(m_ld_tag_ready)) names = {names, " m_ld_tag_ready"};
    if ($isunknown(s_xl_ready)) names = {names, " s_xl_ready"};
    if ($isunknown(m_xl_valid)) names = {names, " m_xl_valid"};
    if ($isunknown(m_xl_err)) names = {names, " m_xl_err"};
    if ($isunknown(m_xl_err_code)) names = {names, " m_xl_err_code"};
    if ($isunknown(m_err_valid)) names = {names, " m_err_valid"};
    if ($isunknown(m_err_code)) names = {names, " m_err_code"};
    if ($isunknown(m_err_tag)) names = {names, " m_err_tag"};
    if ($isunknown(m_perf_rd_grant)) names = {names, " m_perf_rd_grant"};
    if ($isunknown(m_perf_rd_conflict)) names = {names, " m_perf_rd_conflict"};
    if ($isunknown(m_perf_rd_hazard)) names = {names, " m_perf_rd_hazard"};
    if ($isunknown(m_perf_iss_undo_stall)) names = {names, " m_perf_iss_undo_stall"};
    if ($isunknown(m_perf_rollback)) names = {names, " m_perf_rollback"};
    if ($isunknown(m_perf_drain)) names = {names, " m_perf_drain"};
`ifdef DVR_WRITE_STAGE
    if ($isunknown(m_wr_oldest_valid)) names = {names, " m_wr_oldest_valid"};
    if ($isunknown(m_wr_oldest_tag)) names = {names, " m_wr_oldest_tag"};
    if ($isunknown(m_wr_accept)) names = {names, " m_wr_accept"};
    if ($isunknown(m_wr_accept_tag)) names = {names, " m_wr_accept_tag"};
    if ($isunknown(m_wr_accept_group)) names = {names, " m_wr_accept_group"};
    if ($isunknown(m_ld_accept)) names = {names, " m_ld_accept"};
`endif
    return names;
  endfunction

  // CHECKS
  // The registers start unknown and are set by the first edge with rst_n low. From the second
  // edge on every ready and valid must be low, and once rst_n is high every control output must
  // be known. Outputs are checked at the falling edge, when they have settled.
  logic in_reset_check = 1'b0;
  logic known_check = 1'b0;
  int unsigned unknown_cycles = 0;

  always @(negedge clk) begin
    if (in_reset_check) begin
      a_idle_in_reset :
      assert (!s_iss_ready && !s_kill_ready && s_rd_ready == '0 && s_wr_ready == '0 &&
              !s_ld_ready && m_ld_tag_ready == '0 && !s_xl_ready && m_rd_valid == '0 &&
              !m_xl_valid && !m_rb_valid);
    end
    if (known_check) begin
      a_control_known :
      assert (!$isunknown(control))
      else begin
        unknown_cycles++;
        $error("control outputs unknown at %0t:%s", $time, unknown_names());
      end
    end
  end

  initial begin
    repeat (2) @(posedge clk);
    in_reset_check = 1'b1;
    repeat (RESET_CYCLES - 1) @(negedge clk);
    rst_n = 1'b1;
    in_reset_check = 1'b0;
    known_check = 1'b1;
    repeat (RUN_CYCLES) @(negedge clk);
    if (unknown_cycles != 0) $fatal(1, "FAIL %0d cycles with unknown control outputs", unknown_cycles);
    if ($isunknown(s_iss_ready) || !s_iss_ready) $fatal(1, "FAIL s_iss_ready not high after reset");
    $display("PASS control outputs known for %0d cycles after reset", RUN_CYCLES);
    $finish;
  end
endmodule
