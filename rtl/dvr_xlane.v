// Cross-lane read port: request stage, window decode, group requests to the lanes and the byte funnel.

// Every unit takes the full parameter list and the shared header.
/* verilator lint_off UNUSEDPARAM */
module dvr_xlane #(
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
    lk_in_range,
    lk_released,
    lk_drop,
    lk_written,
    lk_base,
    lk_eew,
    lk_emul,
    lk_frac,
    raw_tag,
    raw_word,
    raw_ok,
    rel_valid,
    rel_tag,
    rel_opnd,
    kill_valid,
    rd_req,
    rd_grant,
    xl_req,
    xl_bank,
    xl_row,
    xl_rd_data
);

  `include "dvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DB_LOG = $clog2(DBYTES);
  localparam integer WPR_LOG = $clog2(WPR);
  localparam integer GRPX_W = GRP_W + 1;  // group numbers up to H + 2
  localparam integer BYTE_W = VL_W + 3;  // byte offset o of an element
  localparam integer EMUL_W = 2;  // log2 of the registers in the group
  localparam integer FRAC_W = 2;  // log2 of 1 / EMUL for a fraction
  localparam integer MAP_W = BANK_W + ROW_W;  // bank and row of a word
  localparam integer STAGES = XL_LATENCY - 1;  // handshake to shift stage
  localparam integer WAIT_W = $clog2(NR + 1);
  localparam [WAIT_W-1:0] WAIT_URGENT = NR[WAIT_W-1:0];

  // Group data sources at the shift stage, one-hot
  localparam integer SRC_HELD = 0;
  localparam integer SRC_A = 1;  // granted in the first bank cycle
  localparam integer SRC_B = 2;
  localparam integer SRC_B_NOW = 3;  // second group of a same-bank pair
  localparam integer SRC_W = 4;

  localparam [GRPX_W-1:0] GROUP_ONE = 1;
  localparam [GRPX_W-1:0] GROUP_TWO = 2;
  localparam [GRPX_W-1:0] REG_GROUPS = WPR[GRPX_W-1:0];
  localparam integer VLEN_BYTES = VLEN / 8;
  localparam [BYTE_W-1:0] REG_BYTES = VLEN_BYTES[BYTE_W-1:0];
  localparam integer WPR_LAST = WPR - 1;
  localparam [GRPX_W-1:0] GROUP_LAST = WPR_LAST[GRPX_W-1:0];  // last group of a register

  localparam integer REQ_A = 0;  // upper candidate H + 1, or the far window's G
  localparam integer REQ_B = 1;  // lower candidate H - 1, or the far window's G + 1

  // PORTS
  input clk;
  input rst_n;

  input s_xl_valid;
  output s_xl_ready;
  input [TAG_W-1:0] s_xl_tag;
  input [OPND_W-1:0] s_xl_opnd;
  input [VL_W-1:0] s_xl_index;
  input s_xl_last;
  output m_xl_valid;
  output [DLEN-1:0] m_xl_data;
  output m_xl_err;
  output [ERR_W-1:0] m_xl_err_code;

  input lk_inflight;
  input lk_xlane;
  input lk_in_range;  // index inside the register group
  input lk_released;
  input lk_drop;
  input lk_written;  // every group of the operand clear of RAW
  input [REG_W-1:0] lk_base;
  input [2:0] lk_eew;
  input [EMUL_W-1:0] lk_emul;
  input [FRAC_W-1:0] lk_frac;

  output [TAG_W-1:0] raw_tag;
  output [XL_REQS*WORD_W-1:0] raw_word;
  input [XL_REQS-1:0] raw_ok;

  output rel_valid;
  output [TAG_W-1:0] rel_tag;
  output [OPND_W-1:0] rel_opnd;

  input kill_valid;

  input [NR-1:0] rd_req;
  input [NR-1:0] rd_grant;

  output [XL_REQS-1:0] xl_req;
  output [XL_REQS*BANK_W-1:0] xl_bank;
  output [XL_REQS*ROW_W-1:0] xl_row;
  input [XL_REQS*DLEN-1:0] xl_rd_data;

  // HELPERS
  function [BYTE_W-1:0] element_byte;
    input [VL_W-1:0] index;
    input [2:0] eew;
    reg [BYTE_W-1:0] wide;
    begin
      wide = {{3{1'b0}}, index};
      if (eew == EEW_1) begin
        element_byte = wide >> 3;
      end else begin
        element_byte = wide << eew[1:0];
      end
    end
  endfunction

  // A fraction below one group still has its group 0
  function [GRPX_W-1:0] group_count;
    input [EMUL_W-1:0] emul;
    input [FRAC_W-1:0] frac;
    reg [GRPX_W-1:0] whole;
    begin
      whole = (REG_GROUPS << emul) >> frac;
      group_count = (whole == {GRPX_W{1'b0}}) ? GROUP_ONE : whole;
    end
  endfunction

  // Bits of group 0 inside a fractional register group, all set otherwise
  function [DLEN-1:0] group_bit_mask;
    input [FRAC_W-1:0] frac;
    reg [BYTE_W+2:0] bits;
    begin
      bits = {REG_BYTES >> frac, 3'b000};
      group_bit_mask = ~({DLEN{1'b1}} << bits);
    end
  endfunction

  // Lowest index bit of the group, so G = index >> group_position(EEW)
  function integer group_position;
    input [2:0] eew;
    begin
      case (eew)
        EEW_1:   group_position = DB_LOG + 3;
        EEW_16:  group_position = DB_LOG - 1;
        EEW_32:  group_position = DB_LOG - 2;
        EEW_64:  group_position = DB_LOG - 3;
        default: group_position = DB_LOG;
      endcase
    end
  endfunction

  function [VL_W-1:0] group_mask;
    input [2:0] eew;
    reg [VL_W-1:0] ones;
    begin
      ones = {VL_W{1'b1}};
      group_mask = ones << group_position(eew);
    end
  endfunction

  // Index bits of the byte offset in the group
  function [VL_W-1:0] offset_mask;
    input [2:0] eew;
    reg [VL_W-1:0] ones;
    begin
      ones = {VL_W{1'b1}};
      offset_mask = ~group_mask(eew) & ((eew == EEW_1) ? (ones << 3) : ones);
    end
  endfunction

  function [VL_W-1:0] group_target;
    input [GRPX_W-1:0] group;
    input [2:0] eew;
    reg [VL_W-1:0] wide;
    begin
      wide = {{(VL_W - GRPX_W) {1'b0}}, group};
      group_target = wide << group_position(eew);
    end
  endfunction

  // REGISTER BANK OFFSETS
  // Group g of register r lies in bank (offset(r) + g) mod BANKS, where
  // offset(r) is the bank of the register's group 0, a constant per register.
  wire [NREGS*BANK_W-1:0] reg_offset;

  genvar r;
  generate
    for (r = 0; r < NREGS; r = r + 1) begin : g_offset
      localparam [REG_W-1:0] REGISTER = r;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W-1:0] word;
      wire [ROW_W-1:0] row;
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
          .base_reg(REGISTER),
          .group({GRP_W{1'b0}}),
          .word(word),
          .bank(reg_offset[r*BANK_W+:BANK_W]),
          .row(row)
      );
    end
  endgenerate

  // Word of group J of the operand based at base. Groups past the register
  // group give a word that is never requested.
  function [WORD_W-1:0] group_word;
    input [REG_W-1:0] base;
    input [GRPX_W-1:0] group;
    reg [WORD_W+GRPX_W-1:0] sum;
    begin
      sum = {{(WORD_W + GRPX_W - REG_W) {1'b0}}, base} << WPR_LOG;
      sum = sum + {{WORD_W{1'b0}}, group};
      group_word = sum[WORD_W-1:0];
    end
  endfunction

  // Bank of a word
  function [BANK_W-1:0] word_bank;
    input [WORD_W-1:0] word;
    input [NREGS*BANK_W-1:0] offsets;
    reg [REG_W-1:0] register;
    reg [BANK_W-1:0] group_low;  // group index inside the register, mod BANKS
    integer b;
    begin
      register = word[WORD_W-1-:REG_W];
      for (b = 0; b < BANK_W; b = b + 1) begin
        group_low[b] = (b < WPR_LOG) && word[b];
      end
      word_bank = offsets[register*BANK_W+:BANK_W] + group_low;
    end
  endfunction

  // Bank and row of a word
  function [MAP_W-1:0] word_map;
    input [WORD_W-1:0] word;
    input [NREGS*BANK_W-1:0] offsets;
    reg [ROW_W-1:0] row;
    begin
      row = (ROWS > 1) ? word[WORD_W-1-:ROW_W] : {ROW_W{1'b0}};
      word_map = {word_bank(word, offsets), row};
    end
  endfunction

  // REGISTER BOUNDARIES
  // pair_after[r] is set when the last group of register r and group 0 of
  // register r + 1 lie in one bank.
  wire [NREGS-1:0] pair_after;

  generate
    for (r = 0; r < NREGS; r = r + 1) begin : g_boundary
      if (r == NREGS - 1) begin : g_top
        assign pair_after[r] = 1'b0;
      end else begin : g_inner
        localparam integer NEXT = (r + 1) * WPR;  // word of group 0 of r + 1
        localparam integer LAST = NEXT - 1;
        wire [BANK_W-1:0] last_bank = word_bank(LAST[WORD_W-1:0], reg_offset);
        wire [BANK_W-1:0] next_bank = word_bank(NEXT[WORD_W-1:0], reg_offset);
        assign pair_after[r] = last_bank == next_bank;
      end
    end
  endgenerate

  // READ-PORT WAITS
  // The stage's request takes its banks ahead of every read port, so it
  // stops while a read-port request would be urgent by its last grant:
  // urgent_in_reg[d] is set when one has waited NR - d cycles or more. The
  // counts repeat those of the lanes' arbiters from the same requests and
  // grants, so that the hold comes from flops of this unit.
  reg [NR*WAIT_W-1:0] wait_reg;
  reg [NR*WAIT_W-1:0] wait_next;
  reg [2:0] urgent_in_reg;
  reg [2:0] urgent_in_next;

  always @* begin : p_wait
    integer p;
    integer d;
    urgent_in_next = 3'b000;
    for (p = 0; p < NR; p = p + 1) begin
      if (!rd_req[p] || rd_grant[p]) begin
        wait_next[p*WAIT_W+:WAIT_W] = {WAIT_W{1'b0}};
      end else if (wait_reg[p*WAIT_W+:WAIT_W] == WAIT_URGENT) begin
        wait_next[p*WAIT_W+:WAIT_W] = WAIT_URGENT;
      end else begin
        wait_next[p*WAIT_W+:WAIT_W] = wait_reg[p*WAIT_W+:WAIT_W] + 1'b1;
      end
      for (d = 0; d < 3; d = d + 1) begin
        if (wait_next[p*WAIT_W+:WAIT_W] >= WAIT_URGENT - d[WAIT_W-1:0]) begin
          urgent_in_next[d] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= {NR * WAIT_W{1'b0}};
      urgent_in_reg <= 3'b000;
    end else begin
      wait_reg <= wait_next;
      urgent_in_reg <= urgent_in_next;
    end
  end

  // STREAM STATE
  reg ctx_valid_reg;
  reg ctx_valid_next;
  reg [TAG_W-1:0] ctx_tag_reg;
  reg [TAG_W-1:0] ctx_tag_next;
  reg [OPND_W-1:0] ctx_opnd_reg;
  reg [OPND_W-1:0] ctx_opnd_next;
  reg [REG_W-1:0] ctx_base_reg;
  reg [REG_W-1:0] ctx_base_next;
  reg [2:0] ctx_eew_reg;
  reg [2:0] ctx_eew_next;
  reg [GRPX_W-1:0] ctx_count_reg;  // groups of the register group
  reg [GRPX_W-1:0] ctx_count_next;
  reg [GRPX_W-1:0] held_reg;  // upper group H of the last window
  reg [GRPX_W-1:0] held_next;
  reg [WORD_W-1:0] up_word_reg;  // word of H + 1
  reg [WORD_W-1:0] up_word_next;
  reg [WORD_W-1:0] down_word_reg;  // and of H - 1
  reg [WORD_W-1:0] down_word_next;

  // REQUEST STAGE
  reg st_valid_reg;  // a window was taken in the last cycle
  reg st_a_reg;  // requester A asks for its bank in this cycle
  reg st_b_reg;
  reg st_pair_reg;  // B asks in the next cycle, since A and B share a bank
  reg st_last_reg;
  reg [TAG_W-1:0] st_tag_reg;
  reg [OPND_W-1:0] st_opnd_reg;
  reg [MAP_W-1:0] st_a_map_reg;
  reg [MAP_W-1:0] st_b_map_reg;
  reg rel_valid_reg;  // the window with last has its last grant in this cycle

  // LOOKUP DECODE
  // The lookup fields decide the errors and decode a far window into the
  // stage, off the path to the ready.
  // The byte offset's bits above the group count belong to an index that
  // is out of range.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BYTE_W-1:0] lk_byte = element_byte(s_xl_index, lk_eew);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DB_LOG-1:0] lk_shift = lk_byte[DB_LOG-1:0];
  wire [GRPX_W-1:0] lk_count = group_count(lk_emul, lk_frac);
  wire [GRPX_W-1:0] lk_group = lk_byte[DB_LOG+:GRPX_W];
  wire [GRPX_W-1:0] lk_group_up = lk_group + GROUP_ONE;
  wire lk_upper = (lk_shift != {DB_LOG{1'b0}}) && (lk_group_up < lk_count);

  // A window with last in the stage has not yet reached the lookup as a
  // release, so a request behind it for the same operand is refused here.
  wire st_releasing = st_valid_reg && st_last_reg && s_xl_tag == st_tag_reg &&
      s_xl_opnd == st_opnd_reg;

  reg [ERR_W-1:0] req_code;

  always @* begin
    if (!lk_inflight) begin
      req_code = ERR_NOTAG;
    end else if (!lk_xlane) begin
      req_code = ERR_OPERAND;
    end else if (!lk_in_range) begin
      req_code = ERR_RANGE;
    end else if (lk_released || st_releasing) begin
      req_code = ERR_ORDER;
    end else begin
      req_code = ERR_NONE;
    end
  end

  wire req_live = s_xl_valid && !lk_drop && rst_n;
  wire req_err = req_code != ERR_NONE;

  // NEAR WINDOW DECODE
  // Only the index is late here. The stream's EEW is fixed, so the group
  // compares run on the raw index bits against H - 1, H and H + 1 shifted
  // into index position, which the stream flops give early in the cycle.
  wire [GRPX_W-1:0] held_up = held_reg + GROUP_ONE;
  wire [GRPX_W-1:0] held_up2 = held_reg + GROUP_TWO;
  wire [GRPX_W-1:0] held_down = held_reg - GROUP_ONE;
  wire down_exists = held_reg != {GRPX_W{1'b0}};
  wire up_exists = held_up < ctx_count_reg;
  wire up2_exists = held_up2 < ctx_count_reg;

  wire [VL_W-1:0] group_bits = group_mask(ctx_eew_reg);
  wire [VL_W-1:0] offset_bits = offset_mask(ctx_eew_reg);
  wire [VL_W-1:0] target_held = group_target(held_reg, ctx_eew_reg);
  wire [VL_W-1:0] target_down = group_target(held_down, ctx_eew_reg);
  wire [VL_W-1:0] target_up = group_target(held_up, ctx_eew_reg);

  wire near_aligned = (s_xl_index & offset_bits) == {VL_W{1'b0}};

  wire ctx_match = ctx_valid_reg && s_xl_tag == ctx_tag_reg && s_xl_opnd == ctx_opnd_reg;
  wire at_held = ((s_xl_index ^ target_held) & group_bits) == {VL_W{1'b0}};
  wire at_down = down_exists && ((s_xl_index ^ target_down) & group_bits) == {VL_W{1'b0}};
  wire at_up = up_exists && ((s_xl_index ^ target_up) & group_bits) == {VL_W{1'b0}};

  wire near_up_new = at_held && !near_aligned && up_exists;  // lower held, upper H + 1
  wire near_up_only = at_up && (near_aligned || !up2_exists);  // lower H + 1 alone
  wire near_hit = ctx_match && (at_held || at_down || near_up_only);
  wire near_need_a = near_up_new || near_up_only;
  wire near_need_b = at_down;

  // READY
  // A near window waits for its new group's readiness, a far one for the
  // whole register group. The stage request's last grant comes one cycle
  // after the handshake for a near window and up to two for a far one, which
  // sets how early a waiting read port stops it.
  wire near_clear = near_need_a ? raw_ok[REQ_A] : near_need_b ? raw_ok[REQ_B] : 1'b1;
  wire near_stop = (near_need_a || near_need_b) ? urgent_in_reg[1] : urgent_in_reg[0];
  wire far_stop = urgent_in_reg[2];
  wire stage_busy = st_pair_reg;

  // The range check comes last, so it only selects between the answers for
  // an index inside and past the register group.
  wire inside_err = !lk_inflight || !lk_xlane || lk_released || st_releasing;
  reg go_inside;

  always @* begin
    if (inside_err) begin
      go_inside = !urgent_in_reg[0];
    end else if (near_hit) begin
      go_inside = near_clear && !near_stop;
    end else begin
      go_inside = lk_written && !far_stop;
    end
  end

  wire req_go = lk_in_range ? go_inside : !urgent_in_reg[0];

  assign s_xl_ready = req_live && !stage_busy && req_go;

  wire take = s_xl_ready;
  wire take_ok = take && !req_err;
  wire take_near = take_ok && near_hit;
  wire take_far = take_ok && !near_hit;

  // FAR WINDOW DECODE
  // Words of G - 1 to G + 2: G and G + 1 for the stage, and the candidates
  // around the new held group. lk_upper comes last, so it only selects
  // among words already formed.
  wire [WORD_W-1:0] word_far_down = group_word(lk_base, lk_group - GROUP_ONE);
  wire [WORD_W-1:0] word_far_lower = group_word(lk_base, lk_group);
  wire [WORD_W-1:0] word_far_upper = group_word(lk_base, lk_group_up);
  wire [WORD_W-1:0] word_far_up2 = group_word(lk_base, lk_group + GROUP_TWO);
  wire [MAP_W-1:0] map_far_lower = word_map(word_far_lower, reg_offset);
  wire [MAP_W-1:0] map_far_upper = word_map(word_far_upper, reg_offset);
  wire [GRPX_W-1:0] far_held = lk_upper ? lk_group_up : lk_group;

  // G and G + 1 share a bank only across a register boundary that the map
  // marks, so the pair needs no bank compare.
  wire [REG_W-1:0] far_register = lk_base + lk_group[GRPX_W-1:WPR_LOG];
  wire far_at_last = (lk_group & GROUP_LAST) == GROUP_LAST;
  wire far_pair = lk_upper && far_at_last && pair_after[far_register];

  // NEIGHBOUR WORDS
  wire [WORD_W-1:0] word_held_down2 = group_word(ctx_base_reg, held_reg - GROUP_TWO);
  wire [WORD_W-1:0] word_held = group_word(ctx_base_reg, held_reg);
  wire [WORD_W-1:0] word_held_up2 = group_word(ctx_base_reg, held_up2);

  // STREAM UPDATE
  // A near window moves H by one group at most, and the candidate words
  // follow from the neighbour words. A far window starts the stream afresh.
  wire near_move_up = near_up_new || near_up_only;
  wire near_move_down = at_down && near_aligned;

  always @* begin
    ctx_valid_next = ctx_valid_reg;
    ctx_tag_next = ctx_tag_reg;
    ctx_opnd_next = ctx_opnd_reg;
    ctx_base_next = ctx_base_reg;
    ctx_eew_next = ctx_eew_reg;
    ctx_count_next = ctx_count_reg;
    held_next = held_reg;
    up_word_next = up_word_reg;
    down_word_next = down_word_reg;

    if (take_near && near_move_up) begin
      held_next = held_up;
      up_word_next = word_held_up2;
      down_word_next = word_held;
    end else if (take_near && near_move_down) begin
      held_next = held_down;
      up_word_next = word_held;
      down_word_next = word_held_down2;
    end

    if (take_far) begin
      ctx_valid_next = 1'b1;
      ctx_tag_next = s_xl_tag;
      ctx_opnd_next = s_xl_opnd;
      ctx_base_next = lk_base;
      ctx_eew_next = lk_eew;
      ctx_count_next = lk_count;
      held_next = far_held;
      up_word_next = lk_upper ? word_far_up2 : word_far_upper;
      down_word_next = lk_upper ? word_far_lower : word_far_down;
    end

    // The operand is released with last, so its stream ends there.
    if (kill_valid || (take_ok && s_xl_last)) begin
      ctx_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg <= 1'b0;
      held_reg <= {GRPX_W{1'b0}};
    end else begin
      ctx_valid_reg <= ctx_valid_next;
      held_reg <= held_next;
    end
    ctx_tag_reg   <= ctx_tag_next;
    ctx_opnd_reg  <= ctx_opnd_next;
    ctx_base_reg  <= ctx_base_next;
    ctx_eew_reg   <= ctx_eew_next;
    ctx_count_reg <= ctx_count_next;
    up_word_reg   <= up_word_next;
    down_word_reg <= down_word_next;
  end

  assign raw_tag  = ctx_tag_reg;
  assign raw_word = {down_word_reg, up_word_reg};

  // STAGE UPDATE
  // The stage's groups were cleared of RAW at the handshake and stay clear,
  // so its requests go to the lanes unconditionally. Every request and the
  // release are set a cycle ahead, so that the lanes and the scoreboard take
  // them from flops.
  wire [MAP_W-1:0] map_up = word_map(up_word_reg, reg_offset);
  wire [MAP_W-1:0] map_down = word_map(down_word_reg, reg_offset);

  always @(posedge clk) begin
    if (!rst_n) begin
      st_valid_reg  <= 1'b0;
      st_a_reg      <= 1'b0;
      st_b_reg      <= 1'b0;
      st_pair_reg   <= 1'b0;
      rel_valid_reg <= 1'b0;
    end else begin
      st_valid_reg <= take_ok;
      st_a_reg <= take_far || (take_near && near_need_a);
      st_b_reg <= (take_far && lk_upper && !far_pair) || (take_near && near_need_b) || st_pair_reg;
      st_pair_reg <= take_far && far_pair;
      rel_valid_reg <= (take_ok && s_xl_last && !(take_far && far_pair)) ||
          (st_pair_reg && st_last_reg);
    end
    if (take) begin
      st_last_reg <= s_xl_last;
      st_tag_reg  <= s_xl_tag;
      st_opnd_reg <= s_xl_opnd;
    end
    // The maps matter only under a request, so they load in every cycle
    // but the first of a pair, whose G + 1 waits here for its grant. This
    // keeps the ready off their enable.
    if (!st_pair_reg) begin
      st_a_map_reg <= near_hit ? map_up : map_far_lower;
      st_b_map_reg <= near_hit ? map_down : map_far_upper;
    end
  end

  // BANK REQUESTS
  // Gated with the reset, as the response valid is, so a window in the
  // stage when reset is asserted reads no bank in the reset cycle.
  assign xl_req[REQ_A] = st_a_reg && rst_n;
  assign xl_req[REQ_B] = st_b_reg && rst_n;
  assign xl_bank = {st_b_map_reg[ROW_W+:BANK_W], st_a_map_reg[ROW_W+:BANK_W]};
  assign xl_row = {st_b_map_reg[ROW_W-1:0], st_a_map_reg[ROW_W-1:0]};

  // RELEASE
  // The release comes with the last window's last grant, so a younger
  // writer is accepted no earlier than the cycle of that bank read and
  // reaches no read of the window through the bypass.
  assign rel_valid = rel_valid_reg;
  assign rel_tag = st_tag_reg;
  assign rel_opnd = st_opnd_reg;

  // SOURCE SELECTS
  reg [SRC_W-1:0] take_lower_sel;
  reg [SRC_W-1:0] take_upper_sel;

  always @* begin
    take_lower_sel = {SRC_W{1'b0}};
    take_upper_sel = {SRC_W{1'b0}};
    if (take_far) begin
      take_lower_sel[SRC_A] = 1'b1;
      take_upper_sel[SRC_B] = lk_upper && !far_pair;
      take_upper_sel[SRC_B_NOW] = far_pair;
    end else if (take_near && at_held) begin
      take_lower_sel[SRC_HELD] = 1'b1;
      take_upper_sel[SRC_A] = near_up_new;
    end else if (take_near && at_down) begin
      take_lower_sel[SRC_B] = 1'b1;
      take_upper_sel[SRC_HELD] = !near_aligned;
    end else if (take_near) begin
      take_lower_sel[SRC_A] = 1'b1;
    end
  end

  // RESPONSE PIPELINE
  reg [STAGES-1:0] pipe_valid_reg;
  reg [STAGES-1:0] pipe_err_reg;
  reg [STAGES*ERR_W-1:0] pipe_code_reg;
  reg [STAGES*DB_LOG-1:0] pipe_shift_reg;
  reg [STAGES*SRC_W-1:0] pipe_lower_reg;
  reg [STAGES*SRC_W-1:0] pipe_upper_reg;
  reg [STAGES*FRAC_W-1:0] pipe_frac_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= {STAGES{1'b0}};
      pipe_err_reg   <= {STAGES{1'b0}};
      pipe_lower_reg <= {STAGES * SRC_W{1'b0}};
      pipe_upper_reg <= {STAGES * SRC_W{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[STAGES-2:0], take};
      pipe_err_reg   <= {pipe_err_reg[STAGES-2:0], take && req_err};
      pipe_lower_reg <= {pipe_lower_reg[(STAGES-1)*SRC_W-1:0], take_lower_sel};
      pipe_upper_reg <= {pipe_upper_reg[(STAGES-1)*SRC_W-1:0], take_upper_sel};
    end
    pipe_code_reg  <= {pipe_code_reg[(STAGES-1)*ERR_W-1:0], req_code};
    pipe_shift_reg <= {pipe_shift_reg[(STAGES-1)*DB_LOG-1:0], lk_shift};
    pipe_frac_reg  <= {pipe_frac_reg[(STAGES-1)*FRAC_W-1:0], lk_frac};
  end

  // LATE GROUP CAPTURE
  // Words granted in the first bank cycle arrive a cycle before the shift
  // stage and wait here, so every window leaves at the latency of a pair.
  wire [SRC_W-1:0] capture_lower = pipe_lower_reg[(STAGES-2)*SRC_W+:SRC_W];
  wire [SRC_W-1:0] capture_upper = pipe_upper_reg[(STAGES-2)*SRC_W+:SRC_W];
  wire [DLEN-1:0] data_a = xl_rd_data[REQ_A*DLEN+:DLEN];
  wire [DLEN-1:0] data_b = xl_rd_data[REQ_B*DLEN+:DLEN];

  reg [DLEN-1:0] late_a_reg;
  reg [DLEN-1:0] late_b_reg;

  always @(posedge clk) begin
    if (capture_lower[SRC_A] || capture_upper[SRC_A]) begin
      late_a_reg <= data_a;
    end
    if (capture_lower[SRC_B] || capture_upper[SRC_B]) begin
      late_b_reg <= data_b;
    end
  end

  // SHIFT STAGE
  wire shift_valid = pipe_valid_reg[STAGES-1];
  wire shift_err = pipe_err_reg[STAGES-1];
  wire [ERR_W-1:0] shift_code = pipe_code_reg[(STAGES-1)*ERR_W+:ERR_W];
  wire [DB_LOG-1:0] shift_amount = pipe_shift_reg[(STAGES-1)*DB_LOG+:DB_LOG];
  wire [SRC_W-1:0] lower_sel = pipe_lower_reg[(STAGES-1)*SRC_W+:SRC_W];
  wire [SRC_W-1:0] upper_sel = pipe_upper_reg[(STAGES-1)*SRC_W+:SRC_W];
  wire [FRAC_W-1:0] shift_frac = pipe_frac_reg[(STAGES-1)*FRAC_W+:FRAC_W];

  reg [DLEN-1:0] held_data_reg;  // words of group H

  function [DLEN-1:0] pick_group;
    input [SRC_W-1:0] sel;
    input [DLEN-1:0] held;
    input [DLEN-1:0] late_a;
    input [DLEN-1:0] late_b;
    input [DLEN-1:0] now_b;
    begin
      pick_group = ({DLEN{sel[SRC_HELD]}} & held) | ({DLEN{sel[SRC_A]}} & late_a) |
          ({DLEN{sel[SRC_B]}} & late_b) | ({DLEN{sel[SRC_B_NOW]}} & now_b);
    end
  endfunction

  // A fractional register group can end inside group 0, which is then the
  // lower group of every window. Its bytes past the end are cleared here
  // rather than at the decode.
  wire [DLEN-1:0] lower_picked = pick_group(lower_sel, held_data_reg, late_a_reg, late_b_reg, data_b);
  wire [DLEN-1:0] lower_data = lower_picked & group_bit_mask(shift_frac);
  wire [DLEN-1:0] upper_data = pick_group(upper_sel, held_data_reg, late_a_reg, late_b_reg, data_b);
  wire upper_used = |upper_sel;

  // Bytes past the upper group shift in as zero, which also covers the end
  // of a register group of whole groups, since no upper group is read there.
  wire [2*DLEN-1:0] pair = {upper_data, lower_data};
  // The upper half of the shifted pair is not part of the window.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*DLEN-1:0] pair_shifted = pair >> {shift_amount, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DLEN-1:0] window = pair_shifted[DLEN-1:0];

  always @(posedge clk) begin
    if (shift_valid && !shift_err) begin
      held_data_reg <= upper_used ? upper_data : lower_data;
    end
  end

  // RESPONSE
  reg m_xl_valid_reg;
  reg [DLEN-1:0] m_xl_data_reg;
  reg m_xl_err_reg;
  reg [ERR_W-1:0] m_xl_err_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_xl_valid_reg <= 1'b0;
      m_xl_err_reg   <= 1'b0;
    end else begin
      m_xl_valid_reg <= shift_valid;
      m_xl_err_reg   <= shift_valid && shift_err;
    end
    m_xl_data_reg <= shift_err ? {DLEN{1'b0}} : window;
    m_xl_err_code_reg <= shift_err ? shift_code : ERR_NONE;
  end

  // The valid flop is gated with the reset, so a response in flight when
  // reset is asserted is not returned in the reset cycle.
  assign m_xl_valid = m_xl_valid_reg && rst_n;
  assign m_xl_data = m_xl_data_reg;
  assign m_xl_err = m_xl_err_reg;
  assign m_xl_err_code = m_xl_err_code_reg;

endmodule
