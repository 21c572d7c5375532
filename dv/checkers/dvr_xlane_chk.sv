module dvr_xlane_chk #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
) (
    clk,
    rst_n,
    s_xl_valid,
    s_xl_ready,
    s_xl_tag,
    s_xl_opnd,
    s_xl_index,
    s_xl_last,
    m_xl_valid,
    m_xl_data,
    m_xl_err,
    m_xl_err_code,
    lk_inflight,
    lk_xlane,
    lk_released,
    lk_drop,
    lk_written,
    lk_base,
    lk_eew,
    lk_emul,
    lk_frac,
    raw_word,
    raw_ok,
    rel_valid,
    rel_tag,
    rel_opnd,
    kill_valid,
    rd_req,
    rd_grant,
    xl_req,
    xl_bank
);

  `include "dvr_defs.vh"

  localparam int SKEW_SHIFT = (BANKS > WPR) ? $clog2(BANKS / WPR) : 0;
  localparam int COUNT_MAX = 255;

  input logic clk;
  input logic rst_n;
  input logic s_xl_valid;
  input logic s_xl_ready;
  input logic [TAG_W-1:0] s_xl_tag;
  input logic [OPND_W-1:0] s_xl_opnd;
  input logic [VL_W-1:0] s_xl_index;
  input logic s_xl_last;
  input logic m_xl_valid;
  input logic [DLEN-1:0] m_xl_data;
  input logic m_xl_err;
  input logic [ERR_W-1:0] m_xl_err_code;
  input logic lk_inflight;
  input logic lk_xlane;
  input logic lk_released;
  input logic lk_drop;
  input logic lk_written;
  input logic [REG_W-1:0] lk_base;
  input logic [2:0] lk_eew;
  input logic [1:0] lk_emul;
  input logic [1:0] lk_frac;
  input logic [XL_REQS*WORD_W-1:0] raw_word;
  input logic [XL_REQS-1:0] raw_ok;
  input logic rel_valid;
  input logic [TAG_W-1:0] rel_tag;
  input logic [OPND_W-1:0] rel_opnd;
  input logic kill_valid;
  input logic [NR-1:0] rd_req;
  input logic [NR-1:0] rd_grant;
  input logic [XL_REQS-1:0] xl_req;
  input logic [XL_REQS*BANK_W-1:0] xl_bank;

  // WINDOW GEOMETRY
  // Recomputed from the lookup and the specification's formulas,
  // independently of the unit.
  function automatic int bank_of(int word);
    int digits;
    int skew;
    digits = (word / WPR) >> SKEW_SHIFT;
    skew   = 0;
    for (int d = 0; d < REG_W; d++) begin
      skew += digits % BANKS;
      digits /= BANKS;
    end
    return (word + skew) % BANKS;
  endfunction

  function automatic int group_bytes(logic [1:0] emul, logic [1:0] frac);
    return ((VLEN / 8) << emul) >> frac;
  endfunction

  function automatic int group_total(logic [1:0] emul, logic [1:0] frac);
    return (group_bytes(emul, frac) + DBYTES - 1) / DBYTES;
  endfunction

  function automatic int byte_of(logic [2:0] eew, logic [VL_W-1:0] index);
    return (eew == EEW_1) ? int'(index) / 8 : int'(index) << eew[1:0];
  endfunction

  int first_byte;
  int group;
  int word;
  bit upper;

  always_comb begin
    first_byte = byte_of(lk_eew, s_xl_index);
    group = first_byte / DBYTES;
    word = int'(lk_base) * WPR + group;
    upper = (first_byte % DBYTES != 0) && group + 1 < group_total(lk_emul, lk_frac);
  end

  // STREAM MODEL
  // The upper group of the last window taken, as the specification defines
  // near windows. A kill ends the stream, as the port does.
  logic ref_valid;
  logic [TAG_W-1:0] ref_tag;
  logic [OPND_W-1:0] ref_opnd;
  int ref_held;

  // Windows taken in the last two cycles
  logic took_ok_d1;
  logic took_last_d1;
  logic took_pair_d1;
  logic took_pair_d2;
  logic took_last_d2;
  logic [TAG_W-1:0] took_tag_d1;
  logic [OPND_W-1:0] took_opnd_d1;
  logic [TAG_W-1:0] took_tag_d2;
  logic [OPND_W-1:0] took_opnd_d2;
  logic [XL_REQS-1:0] took_req_d1;  // its bank requests

  // REFERENCE ERROR CODE
  // A window with last taken a cycle ago may not yet show in the lookup.
  // The range is judged on the first byte of the window, because a
  // fractional register group can be smaller than one element and still
  // hold index 0.
  function automatic logic [ERR_W-1:0] expected_code(logic inflight, logic xlane, logic released,
                                                     logic [2:0] eew, logic [1:0] emul,
                                                     logic [1:0] frac, logic [VL_W-1:0] index);
    if (!inflight) return ERR_NOTAG;
    if (!xlane) return ERR_OPERAND;
    if (byte_of(eew, index) >= group_bytes(emul, frac)) return ERR_RANGE;
    if (released) return ERR_ORDER;
    return ERR_NONE;
  endfunction

  logic released_now;
  logic [ERR_W-1:0] ref_code;

  assign released_now = lk_released ||
      (took_ok_d1 && took_last_d1 && took_tag_d1 == s_xl_tag && took_opnd_d1 == s_xl_opnd);
  assign ref_code = expected_code(lk_inflight, lk_xlane, released_now, lk_eew, lk_emul, lk_frac,
                                  s_xl_index);

  // NEAR WINDOWS
  logic near;
  logic new_lower;  // the window's lower group is not held
  logic new_upper;
  int new_word;
  logic [XL_REQS-1:0] req_vec;  // A for a group above the held one, B below

  always_comb begin
    near = ref_valid && ref_tag == s_xl_tag && ref_opnd == s_xl_opnd &&
        (group == ref_held || group == ref_held - 1 || (group == ref_held + 1 && !upper));
    new_lower = !near || group != ref_held;
    new_upper = upper && (!near || group == ref_held);
    new_word = (near && group == ref_held) ? word + 1 : word;
    if (!near) req_vec = {upper, 1'b1};
    else if (group == ref_held - 1) req_vec = 2'b10;
    else if (new_lower || new_upper) req_vec = 2'b01;
    else req_vec = 2'b00;
  end

  // Readiness of the near window's new group, from the candidate the port
  // offers for it
  logic new_clear;
  logic new_found;

  always_comb begin
    new_clear = 1'b0;
    new_found = 1'b0;
    for (int k = 0; k < XL_REQS; k++) begin
      if (int'(raw_word[k*WORD_W+:WORD_W]) == new_word) begin
        new_found = 1'b1;
        new_clear = new_clear || raw_ok[k];
      end
    end
  end

  // READ-PORT WAITS
  // Cycles each read-port request has waited, counted here from the
  // arbiters' requests and grants.
  int port_wait[NR];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NR; p++) begin
      if (!rst_n || !rd_req[p] || rd_grant[p]) port_wait[p] <= 0;
      else if (port_wait[p] < COUNT_MAX) port_wait[p] <= port_wait[p] + 1;
    end
  end

  // READY RULE
  // A request is taken when the stage is not in the second cycle of a
  // same-bank pair, its groups are clear of RAW, and no read-port request
  // would be urgent by its last grant: at once for a refused request or a
  // window of held groups, a cycle later for a near window with a new
  // group, two cycles later for any other window.
  int reach;
  logic clear;
  logic urgent_by_grant;
  logic exp_ready;

  always_comb begin
    if (ref_code != ERR_NONE) begin
      reach = 0;
      clear = 1'b1;
    end else if (near) begin
      reach = (new_lower || new_upper) ? 1 : 0;
      clear = !(new_lower || new_upper) || new_clear;
    end else begin
      reach = 2;
      clear = lk_written;
    end
    urgent_by_grant = 1'b0;
    for (int p = 0; p < NR; p++) if (port_wait[p] >= NR - reach) urgent_by_grant = 1'b1;
    exp_ready = s_xl_valid && !lk_drop && !took_pair_d1 && clear && !urgent_by_grant;
  end

  wire take = s_xl_valid && s_xl_ready;
  wire take_ok = take && ref_code == ERR_NONE;
  wire take_pair = take_ok && !near && upper && bank_of(word) == bank_of(word + 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid <= 1'b0;
      ref_held <= 0;
      took_ok_d1 <= 1'b0;
      took_pair_d1 <= 1'b0;
      took_pair_d2 <= 1'b0;
      took_req_d1 <= '0;
    end else begin
      if (take_ok) begin
        ref_valid <= !s_xl_last;
        ref_tag <= s_xl_tag;
        ref_opnd <= s_xl_opnd;
        ref_held <= upper ? group + 1 : group;
      end
      if (kill_valid) ref_valid <= 1'b0;
      took_ok_d1 <= take_ok;
      took_pair_d1 <= take_pair;
      took_pair_d2 <= took_pair_d1;
      took_req_d1 <= take_ok ? req_vec : 2'b00;
    end
    took_last_d1 <= s_xl_last;
    took_tag_d1 <= s_xl_tag;
    took_opnd_d1 <= s_xl_opnd;
    took_last_d2 <= took_last_d1;
    took_tag_d2 <= took_tag_d1;
    took_opnd_d2 <= took_opnd_d1;
  end

  // RESPONSE PIPELINE MODEL
  logic [XL_LATENCY-1:0] take_pipe;
  logic [XL_LATENCY-1:0] err_pipe;
  logic [ERR_W-1:0] code_pipe[XL_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_pipe <= '0;
      err_pipe  <= '0;
    end else begin
      take_pipe <= {take_pipe[XL_LATENCY-2:0], take};
      err_pipe  <= {err_pipe[XL_LATENCY-2:0], take && ref_code != ERR_NONE};
    end
    code_pipe[0] <= ref_code;
    for (int s = 1; s < XL_LATENCY; s++) code_pipe[s] <= code_pipe[s-1];
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_xl_ready && xl_req == '0 && !m_xl_valid);

  // HANDSHAKE
  a_ready_has_valid :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) s_xl_ready |-> s_xl_valid);

  a_drop_not_taken :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) lk_drop |-> !s_xl_ready);

  // A request offered while the stage is free, its groups are clear and no
  // read port is about to turn urgent is taken in that cycle, so a gather
  // of a written operand runs at one window per cycle.
  a_taken_when_ready :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) exp_ready |-> s_xl_ready);

  a_ready_by_rule :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) s_xl_ready |-> exp_ready);

  // A near window's new group is one of the port's two candidates.
  a_near_candidate :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      s_xl_valid && ref_code == ERR_NONE && near && (new_lower || new_upper) |-> new_found);

  // The requester holds a request until it is taken, unless its tag is killed.
  a_request_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      s_xl_valid && !s_xl_ready && !lk_drop |=>
      s_xl_valid && $stable(
      s_xl_tag
  ) && $stable(
      s_xl_opnd
  ) && $stable(
      s_xl_index
  ) && $stable(
      s_xl_last
  ));

  // BANK REQUESTS
  // A window's new groups ask for their banks in the cycle after the
  // handshake, except the second group of a same-bank pair, which asks a
  // cycle later.
  logic [XL_REQS-1:0] exp_xl_req;

  assign exp_xl_req = took_pair_d2 ? 2'b10 : took_pair_d1 ? 2'b01 : took_req_d1;

  a_bank_requests :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) xl_req == exp_xl_req);

  // The stage stops early enough that none of its bank reads falls on a
  // cycle with an urgent read-port request, which keeps the read ports'
  // 2 x NR bound.
  logic port_urgent;

  always_comb begin
    port_urgent = 1'b0;
    for (int p = 0; p < NR; p++) if (rd_req[p] && port_wait[p] >= NR) port_urgent = 1'b1;
  end

  a_no_bank_over_urgent :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) xl_req != '0 |-> !port_urgent);

  a_distinct_banks :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      &xl_req |-> xl_bank[0+:BANK_W] != xl_bank[BANK_W+:BANK_W]);

  // LATENCY AND ERRORS
  a_resp_latency :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) m_xl_valid == take_pipe[XL_LATENCY-1]);

  a_resp_err :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      m_xl_valid |-> m_xl_err == err_pipe[XL_LATENCY-1] &&
      m_xl_err_code == (m_xl_err ? code_pipe[XL_LATENCY-1] : ERR_NONE));

  a_err_zero_data :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) m_xl_valid && m_xl_err |-> m_xl_data == '0);

  // RELEASE
  // With the last grant of the window with last, so no younger write is
  // accepted before the bank read of that grant.
  logic rel_due;
  logic [TAG_W-1:0] rel_due_tag;
  logic [OPND_W-1:0] rel_due_opnd;

  always_comb begin
    rel_due = 1'b0;
    rel_due_tag = took_tag_d1;
    rel_due_opnd = took_opnd_d1;
    if (took_ok_d1 && took_last_d1 && !took_pair_d1) rel_due = 1'b1;
    if (took_pair_d2 && took_last_d2) begin
      rel_due = 1'b1;
      rel_due_tag = took_tag_d2;
      rel_due_opnd = took_opnd_d2;
    end
  end

  a_release_at_last_grant :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      rel_valid == rel_due && (!rel_valid || rel_tag == rel_due_tag && rel_opnd == rel_due_opnd));

endmodule

bind dvr_xlane dvr_xlane_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chk (.*);
