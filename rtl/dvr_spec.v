// Speculation side of the scoreboard: kills, commits to the lanes, undo reservations and save flags.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_spec #(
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
    s_iss_valid,
    s_iss_ready,
    s_iss_spec,
    s_iss_vsew,
    s_iss_vlmul,
    s_iss_vill,
    s_iss_vl,
    s_iss_vd_en,
    s_iss_vd_reg,
    s_iss_vd_eew,
    s_iss_vd_elem0,
    s_iss_nf,
    iss_vd_body,
    iss_ok,
    iss_over,
    s_cmt_valid,
    s_cmt_tag,
    cmt_legal,
    cmt_ok,
    cmt_clash,
    s_kill_valid,
    s_kill_ready,
    s_kill_tag,
    s_kill_fault,
    s_kill_index,
    kill_take,
    kill_err,
    kill_free,
    m_rb_valid,
    m_rb_tag,
    m_rb_fault,
    m_rb_vstart,
    valid_reg,
    committed_reg,
    spec_reg,
    expected_reg,
    older,
    vd_eew_reg,
    vd_mask_reg,
    wr_tag,
    wr_group,
    wr_be,
    wr_req,
    wr_accept,
    ld_tag,
    ld_group,
    ld_be,
    ld_push,
    write_hold,
    drain_hold,
    wr_save,
    ld_save,
    cmt_valid,
    cmt_tag,
    kill_valid,
    kill_tag,
    kill_fault,
    kill_set,
    kill_group,
    kill_be,
    kill_mask,
    reserve_ask,
    reserve_take,
    reserve_tag,
    reserve_need,
    reserve_room,
    rb_busy,
    rb_done,
    drain_busy,
    tag_held,
    tag_busy,
    perf_iss_undo_stall
);
  `include "dvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CONSTANTS
  localparam integer BYTE_W = VL_W + 3;
  localparam integer DB_W = $clog2(DBYTES);
  localparam integer SEL_W = BYTE_W - DB_W;
  localparam integer WPR_LOG = $clog2(WPR);
  localparam integer BANK_LOG = $clog2(BANKS);
  localparam integer SKEW_SHIFT = (BANK_LOG > WPR_LOG) ? BANK_LOG - WPR_LOG : 0;
  localparam integer NROOM = 16;  // EMUL 1, 2, 4, 8, 1/2, 1/4, 1/8, spans of 2 to 8, two of 8
  localparam integer ROOM_W = 4;
  localparam [ROOM_W-1:0] ROOM_SPAN_TOP = 4'd15;
  localparam [SEL_W-1:0] GROUP_END = NGRP[SEL_W-1:0];
  localparam integer GROUP_TOP = NGRP - 1;
  localparam [GRP_W-1:0] GROUP_LAST = GROUP_TOP[GRP_W-1:0];
  localparam [UNDO_CNT_W-1:0] SUB_FULL = SUB_DEPTH[UNDO_CNT_W-1:0];
  localparam [UNDO_CNT_W-1:0] COUNT_ONE = 1;
  localparam integer SUB_TOP = NSUB - 1;
  localparam [BANK_W-1:0] SUB_MASK = SUB_TOP[BANK_W-1:0];
  localparam integer RB_W = $clog2(RB_LATENCY + 1);
  localparam [RB_W-1:0] RB_START = RB_LATENCY[RB_W-1:0];

  // RESERVATION BOUND
  // Bank of word a of register r, as the bank map gives it
  function integer map_bank;
    input integer reg_index;
    input integer word;
    integer x;
    integer skew;
    begin
      x = reg_index >> SKEW_SHIFT;
      skew = 0;
      while (x > 0) begin
        skew = skew + (x & (BANKS - 1));
        x = x >> BANK_LOG;
      end
      map_bank = (word + skew) & (BANKS - 1);
    end
  endfunction

  // Most groups that one sub-log takes from a whole register group of
  // 2 ** emul_log registers, or of 1 / 2 ** frac_log of one register, over
  // every aligned base, capped at its depth
  function integer res_bound;
    input integer emul_log;
    input integer frac_log;
    integer emul;
    integer groups;
    integer base;
    integer sub;
    integer g;
    integer reg_index;
    integer count;
    integer worst;
    begin
      emul   = 1 << emul_log;
      groups = emul * WPR;
      if (frac_log > 0) begin
        groups = ((WPR >> frac_log) > 0) ? (WPR >> frac_log) : 1;
      end
      worst = 0;
      for (base = 0; base + emul <= NREGS; base = base + emul) begin
        for (sub = 0; sub < NSUB; sub = sub + 1) begin
          count = 0;
          for (g = 0; g < groups; g = g + 1) begin
            reg_index = base + (g >> WPR_LOG);
            if ((map_bank(
                    reg_index, (reg_index << WPR_LOG) + (g & (WPR - 1))
                ) & (NSUB - 1)) == sub) begin
              count = count + 1;
            end
          end
          if (count > worst) begin
            worst = count;
          end
        end
      end
      res_bound = (worst > SUB_DEPTH) ? SUB_DEPTH : worst;
    end
  endfunction

  localparam integer RES_EMUL_1 = res_bound(0, 0);
  localparam integer RES_EMUL_2 = res_bound(1, 0);
  localparam integer RES_EMUL_4 = res_bound(2, 0);
  localparam integer RES_EMUL_8 = res_bound(3, 0);
  localparam integer RES_EMUL_F2 = res_bound(0, 1);
  localparam integer RES_EMUL_F4 = res_bound(0, 2);
  localparam integer RES_EMUL_F8 = res_bound(0, 3);

  // Most groups that one sub-log takes from span consecutive whole
  // registers at any base, capped at its depth
  function integer span_bound;
    input integer span;
    integer base;
    integer sub;
    integer g;
    integer reg_index;
    integer count;
    integer worst;
    begin
      worst = 0;
      for (base = 0; base + span <= NREGS; base = base + 1) begin
        for (sub = 0; sub < NSUB; sub = sub + 1) begin
          count = 0;
          for (g = 0; g < span * WPR; g = g + 1) begin
            reg_index = base + (g >> WPR_LOG);
            if ((map_bank(
                    reg_index, (reg_index << WPR_LOG) + (g & (WPR - 1))
                ) & (NSUB - 1)) == sub) begin
              count = count + 1;
            end
          end
          if (count > worst) begin
            worst = count;
          end
        end
      end
      span_bound = (worst > SUB_DEPTH) ? SUB_DEPTH : worst;
    end
  endfunction

  localparam integer RES_SPAN_2 = span_bound(2);
  localparam integer RES_SPAN_3 = span_bound(3);
  localparam integer RES_SPAN_4 = span_bound(4);
  localparam integer RES_SPAN_5 = span_bound(5);
  localparam integer RES_SPAN_6 = span_bound(6);
  localparam integer RES_SPAN_7 = span_bound(7);
  localparam integer RES_SPAN_8 = span_bound(8);
  localparam [NROOM*UNDO_CNT_W-1:0] RES_BOUND = {
    RES_SPAN_8[UNDO_CNT_W-1:0],
    RES_SPAN_8[UNDO_CNT_W-1:0],
    RES_SPAN_8[UNDO_CNT_W-1:0],
    RES_SPAN_7[UNDO_CNT_W-1:0],
    RES_SPAN_6[UNDO_CNT_W-1:0],
    RES_SPAN_5[UNDO_CNT_W-1:0],
    RES_SPAN_4[UNDO_CNT_W-1:0],
    RES_SPAN_3[UNDO_CNT_W-1:0],
    RES_SPAN_2[UNDO_CNT_W-1:0],
    RES_EMUL_F8[UNDO_CNT_W-1:0],
    RES_EMUL_F4[UNDO_CNT_W-1:0],
    RES_EMUL_F2[UNDO_CNT_W-1:0],
    RES_EMUL_8[UNDO_CNT_W-1:0],
    RES_EMUL_4[UNDO_CNT_W-1:0],
    RES_EMUL_2[UNDO_CNT_W-1:0],
    RES_EMUL_1[UNDO_CNT_W-1:0]
  };

  // CLOCK AND RESET
  input clk;
  input rst_n;

  // ISSUE
  input s_iss_valid;
  output s_iss_ready;
  input s_iss_spec;
  input [2:0] s_iss_vsew;
  input [2:0] s_iss_vlmul;
  input s_iss_vill;
  input [VL_W-1:0] s_iss_vl;
  input s_iss_vd_en;
  input [REG_W-1:0] s_iss_vd_reg;
  input [2:0] s_iss_vd_eew;
  input s_iss_vd_elem0;
  input [NF_W-1:0] s_iss_nf;
  input [NGRP-1:0] iss_vd_body;  // body groups of every field
  input iss_ok;  // no issue check failed
  output iss_over;  // a sub-log cannot hold the destination

  // COMMIT
  input s_cmt_valid;
  input [TAG_W-1:0] s_cmt_tag;
  input cmt_legal;  // the commit names the oldest uncommitted tag
  input cmt_ok;  // the commit is applied
  output cmt_clash;  // the commit names the tag killed in this cycle

  // KILL AND ROLLBACK
  input s_kill_valid;
  output s_kill_ready;
  input [TAG_W-1:0] s_kill_tag;
  input s_kill_fault;
  input [VL_W-1:0] s_kill_index;
  output kill_take;
  output kill_err;
  output [NSLOT-1:0] kill_free;  // slots freed by the kill
  output m_rb_valid;
  output [TAG_W-1:0] m_rb_tag;
  output m_rb_fault;
  output [VL_W-1:0] m_rb_vstart;

  // SLOT STATE
  input [NSLOT-1:0] valid_reg;
  input [NSLOT-1:0] committed_reg;
  input [NSLOT-1:0] spec_reg;
  input [TAG_W-1:0] expected_reg;
  input [NSLOT*NSLOT-1:0] older;
  input [NSLOT*3-1:0] vd_eew_reg;
  input [NSLOT*GRP_W-1:0] vd_mask_reg;

  // WRITES AND LOAD RETURNS
  input [NW*TAG_W-1:0] wr_tag;
  input [NW*GRP_W-1:0] wr_group;
  input [NW*DBYTES-1:0] wr_be;
  input [NW-1:0] wr_req;
  input [NW-1:0] wr_accept;
  input [TAG_W-1:0] ld_tag;
  input [GRP_W-1:0] ld_group;
  input [DBYTES-1:0] ld_be;
  input ld_push;
  output write_hold;  // no write or buffer leave is accepted
  output [NSLOT-1:0] drain_hold;  // issued during the drain, no read or write yet

  // TO THE LANES
  output [NW-1:0] wr_save;
  output ld_save;
  output cmt_valid;
  output [TAG_W-1:0] cmt_tag;
  output kill_valid;
  output [TAG_W-1:0] kill_tag;
  output kill_fault;
  output [NSLOT-1:0] kill_set;
  output [GRP_W-1:0] kill_group;
  output [DBYTES-1:0] kill_be;
  output [GRP_W-1:0] kill_mask;  // J to the group of its field
  output reserve_ask;
  output reserve_take;
  output [TAG_W-1:0] reserve_tag;
  output [NSUB*UNDO_CNT_W-1:0] reserve_need;

  // FROM LANE 0
  input [NSUB*UNDO_CNT_W-1:0] reserve_room;
  input rb_busy;
  input rb_done;
  input drain_busy;
  input [NSLOT-1:0] tag_held;
  input [NSLOT-1:0] tag_busy;

  // STATUS
  output perf_iss_undo_stall;

  // REGISTERS
  reg kill_valid_reg;
  reg [RB_W-1:0] rb_count_reg;  // cycles to rollback done
  reg kill_fault_reg;
  reg [NSLOT-1:0] kill_set_reg;
  reg [TAG_W-1:0] kill_tag_reg;  // also the rollback tag until the next kill
  reg [GRP_W-1:0] kill_group_reg;
  reg [DBYTES-1:0] kill_be_reg;
  reg [GRP_W-1:0] kill_mask_reg;
  reg rb_fault_reg;
  reg [VL_W-1:0] rb_vstart_reg;
  reg cmt_valid_reg;
  reg [TAG_W-1:0] cmt_tag_reg;
  reg [NSLOT*NGRP-1:0] touched_reg;  // group saved since issue
  reg [NSLOT*VL_W-1:0] vl_reg;
  reg reserve_take_reg;
  reg [TAG_W-1:0] reserve_tag_reg;
  reg [NSUB*UNDO_CNT_W-1:0] reserve_need_reg;
  reg [NSLOT-1:0] drain_hold_reg;

  // ISSUE READY
  // The bound of each EMUL and span is compared against the registered
  // room ahead of the request, so the request only selects flags. The room
  // does not yet count a reservation on its way to the logs, so that one is
  // taken off here.
  reg [NROOM-1:0] room_ok;
  reg [2:0] emul_index;
  wire [3:0] emul_sum = {s_iss_vlmul[2], s_iss_vlmul} + {2'b00, s_iss_vd_eew[1:0]} -
      {1'b0, s_iss_vsew};
  wire emul_one = s_iss_vd_elem0 | (s_iss_vd_eew == EEW_1);
  wire emul_frac = emul_sum[3] & (emul_sum[2:0] >= 3'd5);  // 1/2 to 1/8
  // Reserved codes take the largest bound.
  wire code_bad = s_iss_vill | s_iss_vsew[2] | (s_iss_vlmul == VLMUL_RSV) |
      (s_iss_vd_eew[2] & (s_iss_vd_eew[1:0] != 2'd0));

  always @* begin : p_room
    integer e;
    integer s;
    reg [UNDO_CNT_W:0] want;
    for (e = 0; e < NROOM; e = e + 1) begin
      room_ok[e] = 1'b1;
      for (s = 0; s < NSUB; s = s + 1) begin
        want = {1'b0, RES_BOUND[e*UNDO_CNT_W+:UNDO_CNT_W]};
        if (reserve_take_reg) begin
          want = want + {1'b0, reserve_need_reg[s*UNDO_CNT_W+:UNDO_CNT_W]};
        end
        if ({1'b0, reserve_room[s*UNDO_CNT_W+:UNDO_CNT_W]} < want) begin
          room_ok[e] = 1'b0;
        end
      end
    end

    if (code_bad) begin
      emul_index = 3'd3;
    end else if (emul_one) begin
      emul_index = 3'd0;
    end else if (emul_frac) begin
      emul_index = 3'd3 - emul_sum[2:0];  // 4 to 6 for 1/2 to 1/8
    end else if (emul_sum[3]) begin
      emul_index = 3'd0;
    end else if (emul_sum[2:0] > 3'd3) begin
      emul_index = 3'd3;
    end else begin
      emul_index = {1'b0, emul_sum[1:0]};
    end
  end

  // SEGMENT SPAN
  // nf x max(1, EMUL) registers at any base. The flag of every field count
  // and field size is wired to its span's entry, so the request selects it
  // beside the EMUL flag and nf picks one of the two. Spans past eight, EMUL
  // 8 and bad codes take the bound of eight.
  wire emul_whole = ~emul_one & ~emul_sum[3];
  wire span_wide = code_bad | (emul_whole & (emul_sum[2:0] > 3'd2));
  wire [1:0] span_log = span_wide ? 2'd3 : (emul_whole ? emul_sum[1:0] : 2'd0);
  reg [4*NFIELD-1:0] span_ok;

  always @* begin : p_span
    integer l;
    integer f;
    integer regs;
    for (l = 0; l < 4; l = l + 1) begin
      for (f = 0; f < NFIELD; f = f + 1) begin
        regs = (f + 1) << l;
        if (l == 3 || regs > NFIELD) begin
          span_ok[l*NFIELD+f] = room_ok[ROOM_SPAN_TOP];
        end else if (regs == 1) begin
          span_ok[l*NFIELD+f] = room_ok[0];
        end else begin
          span_ok[l*NFIELD+f] = room_ok[regs+5];  // 7 to 13 for 2 to 8 registers
        end
      end
    end
  end

  wire room_emul = room_ok[{1'b0, emul_index}];
  wire room_span = span_ok[{span_log, s_iss_nf}];

  // ROLLBACK WINDOW
  // Rollback done comes a fixed RB_LATENCY cycles after kill_valid goes to
  // the lanes, so the scoreboard counts the window itself. The write hold
  // then comes from local flops instead of the lanes' rollback state.
  wire rb_window = kill_valid_reg | (rb_count_reg != {RB_W{1'b0}});

  wire undo_dest = s_iss_spec & s_iss_vd_en;
  wire iss_clear = rst_n & ~s_kill_valid & ~valid_reg[expected_reg] & ~rb_window & ~rb_busy &
      ~tag_held[expected_reg] & ~tag_busy[expected_reg];
  wire iss_room = ~undo_dest | ((s_iss_nf == {NF_W{1'b0}}) ? room_emul : room_span);

  assign s_iss_ready = iss_clear & iss_room;
  assign perf_iss_undo_stall = s_iss_valid & undo_dest & iss_clear & ~iss_room;

  // EXACT RESERVATION
  // An aligned run of NSUB words holds one word of each sub-log, because the
  // skew of the bank map only changes between runs, so a body adds at most
  // one group per run to a sub-log. Each sub-log's count is then a popcount
  // of one flag per run, and the late body bits only pass a select.
  localparam integer SUB_LOG = $clog2(NSUB);
  localparam integer RUN_LEAD = (WPR < NSUB) ? NSUB - WPR : 0;  // largest offset of group 0 in its run
  localparam integer NRUN = (RUN_LEAD + NGRP - 1) / NSUB + 1;
  localparam integer RUN_OFF_W = (SUB_LOG > 0) ? SUB_LOG : 1;

  wire [NGRP*BANK_W-1:0] group_bank;
  reg [RUN_OFF_W-1:0] run_offset;  // word of group 0 within its run
  reg [NGRP-1:0] group_carry;  // group sits one run further than its index says
  reg [NRUN*NSUB*NGRP-1:0] run_select;
  reg [NSUB*UNDO_CNT_W-1:0] need;
  reg over;

  genvar gg;
  generate
    for (gg = 0; gg < NGRP; gg = gg + 1) begin : g_need
      // Only the bank is counted
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W-1:0] word;
      wire [ ROW_W-1:0] row;
      /* verilator lint_on UNUSEDSIGNAL */

      dvr_map #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_map (
          .base_reg(s_iss_vd_reg),
          .group(gg[GRP_W-1:0]),
          .word(word),
          .bank(group_bank[gg*BANK_W+:BANK_W]),
          .row(row)
      );
    end
  endgenerate

  // Run selects from the base register only
  always @* begin : p_run_select
    integer g;
    integer r;
    integer s;
    integer b;
    reg [RUN_OFF_W:0] place_sum;
    run_offset = {RUN_OFF_W{1'b0}};
    for (b = WPR_LOG; b < SUB_LOG; b = b + 1) begin
      run_offset[b] = s_iss_vd_reg[b-WPR_LOG];
    end
    for (g = 0; g < NGRP; g = g + 1) begin
      place_sum = {1'b0, run_offset} + {1'b0, g[RUN_OFF_W-1:0]};
      group_carry[g] = place_sum[RUN_OFF_W];
    end
    for (r = 0; r < NRUN; r = r + 1) begin
      for (s = 0; s < NSUB; s = s + 1) begin
        run_select[(r*NSUB+s)*NGRP+:NGRP] = {NGRP{1'b0}};
        for (g = 0; g < NGRP; g = g + 1) begin
          // Only groups within reach of the run are compared.
          if (g + RUN_LEAD >= r * NSUB && g < (r + 1) * NSUB) begin
            run_select[(r*NSUB+s)*NGRP+g] = ((g / NSUB) + group_carry[g] == r) &&
                ((group_bank[g*BANK_W+:BANK_W] & SUB_MASK) == s[BANK_W-1:0]);
          end
        end
      end
    end
  end

  always @* begin : p_need
    integer r;
    integer s;
    reg [UNDO_CNT_W-1:0] count;
    over = 1'b0;
    for (s = 0; s < NSUB; s = s + 1) begin
      count = {UNDO_CNT_W{1'b0}};
      for (r = 0; r < NRUN; r = r + 1) begin
        if (|(iss_vd_body & run_select[(r*NSUB+s)*NGRP+:NGRP])) begin
          count = count + COUNT_ONE;
        end
      end
      need[s*UNDO_CNT_W+:UNDO_CNT_W] = count;
      // No count exceeds NRUN, so the compare is left out where NRUN fits a
      // sub-log.
      if (NRUN > SUB_DEPTH && count > SUB_FULL) begin
        over = 1'b1;
      end
    end
  end

  assign iss_over = undo_dest & over;
  assign reserve_ask = rst_n & s_iss_valid & undo_dest;
  assign reserve_take = reserve_take_reg;
  assign reserve_tag = reserve_tag_reg;
  assign reserve_need = reserve_need_reg;

  // KILL CHECKS
  // A fault needs T to be the oldest uncommitted tag once this cycle's
  // commit is counted, an element below T's vl, and a whole byte for EEW 1.
  wire [NSLOT-1:0] uncommitted = valid_reg & ~committed_reg;
  wire [NSLOT-1:0] kill_older = older[s_kill_tag*NSLOT+:NSLOT];
  wire [NSLOT-1:0] cmt_slot = {{(NSLOT - 1) {1'b0}}, cmt_legal} << s_cmt_tag;
  wire [2:0] fault_eew = vd_eew_reg[s_kill_tag*3+:3];
  wire kill_known = uncommitted[s_kill_tag] & spec_reg[s_kill_tag];
  wire fault_oldest = ~|(uncommitted & ~cmt_slot & kill_older);
  wire fault_index = (s_kill_index < vl_reg[s_kill_tag*VL_W+:VL_W]) &
      ((fault_eew != EEW_1) | (s_kill_index[2:0] == 3'd0));
  wire kill_fire = s_kill_valid & s_kill_ready;
  wire iss_fire = s_iss_valid & s_iss_ready;

  assign s_kill_ready = rst_n & ~rb_window & ~rb_busy & ~drain_busy;
  assign kill_take = kill_fire & kill_known & (~s_kill_fault | (fault_oldest & fault_index));
  assign kill_err = kill_fire & ~kill_take;
  assign kill_free = {NSLOT{kill_take}} & valid_reg & ~kill_older;
  assign cmt_clash = kill_take & s_cmt_valid & (s_cmt_tag == s_kill_tag);

  // FAULT GROUP
  // Byte o = i x EEW / 8 of the destination, i / 8 for EEW 1. A byte past
  // the register group leaves every byte of T in place.
  reg [BYTE_W-1:0] fault_byte;
  reg [ GRP_W-1:0] fault_group;
  reg [DBYTES-1:0] fault_be;

  always @* begin : p_fault
    fault_byte = {BYTE_W{1'b0}};
    fault_byte[VL_W-1:0] = s_kill_index;
    if (fault_eew == EEW_1) begin
      fault_byte = fault_byte >> 3;
    end else begin
      fault_byte = fault_byte << fault_eew[1:0];
    end

    if (fault_byte[BYTE_W-1:DB_W] >= GROUP_END) begin
      fault_group = GROUP_LAST;
      fault_be = {DBYTES{1'b0}};
    end else begin
      fault_group = fault_byte[DB_W+:GRP_W];
      fault_be = {DBYTES{1'b1}} << fault_byte[DB_W-1:0];
    end
  end

  // SAVE FLAGS
  // A write saves when it is the first of its group since issue that
  // enables a byte, while its tag can still be rolled back.
  reg [NW-1:0] wr_first;
  reg ld_first;
  reg [NSLOT*NGRP-1:0] touched_next;

  always @* begin : p_save
    integer p;
    reg [TAG_W-1:0] tag;
    reg [GRP_W-1:0] group;
    for (p = 0; p < NW; p = p + 1) begin
      tag = wr_tag[p*TAG_W+:TAG_W];
      group = wr_group[p*GRP_W+:GRP_W];
      wr_first[p] = uncommitted[tag] & spec_reg[tag] & ~touched_reg[{tag, group}] &
          (|wr_be[p*DBYTES+:DBYTES]);
    end
    ld_first = uncommitted[ld_tag] & spec_reg[ld_tag] & ~touched_reg[{ld_tag, ld_group}] & (|ld_be);

    touched_next = touched_reg;
    if (iss_fire) begin
      touched_next[expected_reg*NGRP+:NGRP] = {NGRP{1'b0}};
    end
    for (p = 0; p < NW; p = p + 1) begin
      if (wr_accept[p] && wr_req[p] && wr_first[p]) begin
        touched_next[{wr_tag[p*TAG_W+:TAG_W], wr_group[p*GRP_W+:GRP_W]}] = 1'b1;
      end
    end
    if (ld_push && ld_first) begin
      touched_next[{ld_tag, ld_group}] = 1'b1;
    end
  end

  assign wr_save = wr_first;
  assign ld_save = ld_first;

  // DRAIN HOLD
  // Issue resumes at rollback done, while restores may still be pending.
  // Every read, write and load return of a tag issued during the drain
  // waits until the drain ends, so none of them meets a row whose restore
  // is pending. Kills are refused until then, so the set only grows.
  wire [NSLOT-1:0] iss_slot = {{(NSLOT - 1) {1'b0}}, iss_fire} << expected_reg;
  wire [NSLOT-1:0] drain_hold_next = {NSLOT{drain_busy}} & (drain_hold_reg | iss_slot);

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
      rb_count_reg <= {RB_W{1'b0}};
      kill_fault_reg <= 1'b0;
      kill_set_reg <= {NSLOT{1'b0}};
      cmt_valid_reg <= 1'b0;
      touched_reg <= {NSLOT * NGRP{1'b0}};
      reserve_take_reg <= 1'b0;
      drain_hold_reg <= {NSLOT{1'b0}};
      kill_tag_reg <= {TAG_W{1'b0}};
      rb_fault_reg <= 1'b0;
      rb_vstart_reg <= {VL_W{1'b0}};
    end else begin
      kill_valid_reg <= kill_take;
      if (kill_take) begin
        kill_tag_reg  <= s_kill_tag;
        rb_fault_reg  <= s_kill_fault;
        rb_vstart_reg <= s_kill_fault ? s_kill_index : {VL_W{1'b0}};
      end
      if (kill_valid_reg) begin
        rb_count_reg <= RB_START;
      end else if (rb_count_reg != {RB_W{1'b0}}) begin
        rb_count_reg <= rb_count_reg - 1'b1;
      end
      kill_fault_reg <= kill_take & s_kill_fault;
      kill_set_reg <= kill_free;
      cmt_valid_reg <= cmt_ok;
      touched_reg <= touched_next;
      reserve_take_reg <= reserve_ask & s_iss_ready & iss_ok;
      drain_hold_reg <= drain_hold_next;
    end
  end

  // PAYLOADS
  always @(posedge clk) begin
    if (kill_take) begin
      kill_group_reg <= fault_group;
      kill_be_reg <= fault_be;
      kill_mask_reg <= vd_mask_reg[s_kill_tag*GRP_W+:GRP_W];
    end
    if (iss_fire) begin
      vl_reg[expected_reg*VL_W+:VL_W] <= s_iss_vl;
    end
    cmt_tag_reg <= s_cmt_tag;
    reserve_tag_reg <= expected_reg;
    reserve_need_reg <= need;
  end

  // OUTPUTS
  assign write_hold = rb_window;
  assign drain_hold = drain_hold_reg;
  assign cmt_valid = cmt_valid_reg;
  assign cmt_tag = cmt_tag_reg;
  assign kill_valid = kill_valid_reg;
  assign kill_tag = kill_tag_reg;
  assign kill_fault = kill_fault_reg;
  assign kill_set = kill_set_reg;
  assign kill_group = kill_group_reg;
  assign kill_be = kill_be_reg;
  assign kill_mask = kill_mask_reg;
  assign m_rb_valid = rb_done;
  assign m_rb_tag = kill_tag_reg;
  assign m_rb_fault = rb_fault_reg;
  assign m_rb_vstart = rb_vstart_reg;

endmodule
