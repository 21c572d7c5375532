// Undo log of one lane: saved old words, reservations, rollback marking and restore drain.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_undo #(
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
    reserve_ask,
    reserve_take,
    reserve_tag,
    reserve_need,
    reserve_room,
    reserve_fit,
    reserve_over,
    cmt_valid,
    cmt_tag,
    kill_valid,
    kill_tag,
    kill_fault,
    kill_set,
    kill_group,
    kill_be,
    kill_mask,
    rb_busy,
    rb_done,
    drain_busy,
    save_req,
    save_tag,
    save_row,
    save_group,
    save_pick,
    save_win,
    save_data,
    restore_valid,
    restore_row,
    restore_data,
    restore_be,
    restore_ready,
    tag_held,
    perf_stall,
    perf_drain
);
  `include "dvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_BITS = 8 * LANE_BYTES;
  localparam integer SUB_W = $clog2(NSUB);
  localparam integer SHARE = BANKS / NSUB;  // banks per sub-log
  localparam integer SHARE_W = (SHARE > 1) ? $clog2(SHARE) : 1;
  localparam integer ENTRY_SHIFT = $clog2(SUB_DEPTH);
  localparam integer ENTRY_W = (SUB_DEPTH > 1) ? ENTRY_SHIFT : 1;
  // A one-entry sub-log still has a 1-bit RAM address, so its RAM gets two
  // rows to keep every address inside the array. The second row is unused.
  localparam integer RAM_DEPTH = (SUB_DEPTH > 1) ? SUB_DEPTH : 2;
  localparam integer SUM_W = UNDO_CNT_W + 4;  // entries and eight reservations
  localparam [UNDO_CNT_W-1:0] SUB_FULL = SUB_DEPTH[UNDO_CNT_W-1:0];
  localparam [SUM_W-1:0] SUB_FULL_SUM = SUB_DEPTH[SUM_W-1:0];
  localparam [LANE_BYTES-1:0] ALL_BYTES = {LANE_BYTES{1'b1}};

  input wire clk;
  input wire rst_n;

  // RESERVATIONS
  input wire reserve_ask;
  input wire reserve_take;
  input wire [TAG_W-1:0] reserve_tag;
  input wire [NSUB*UNDO_CNT_W-1:0] reserve_need;
  output wire [NSUB*UNDO_CNT_W-1:0] reserve_room;
  output reg reserve_fit;
  output reg reserve_over;

  // COMMIT AND ROLLBACK
  input wire cmt_valid;
  input wire [TAG_W-1:0] cmt_tag;
  input wire kill_valid;
  input wire [TAG_W-1:0] kill_tag;
  input wire kill_fault;
  input wire [NSLOT-1:0] kill_set;
  input wire [GRP_W-1:0] kill_group;
  input wire [LANE_BYTES-1:0] kill_be;
  input wire [GRP_W-1:0] kill_mask;  // J to the group of its field
  output wire rb_busy;
  output wire rb_done;
  output wire drain_busy;

  // SAVES
  input wire [BANKS-1:0] save_req;
  input wire [BANKS*TAG_W-1:0] save_tag;
  input wire [BANKS*ROW_W-1:0] save_row;
  input wire [BANKS*GRP_W-1:0] save_group;
  output reg [BANKS-1:0] save_pick;  // to the read arbiter
  input wire [BANKS-1:0] save_win;  // the picked save won its bank's read slot
  input wire [BANKS*WORD_BITS-1:0] save_data;

  // RESTORES
  output reg [BANKS-1:0] restore_valid;
  output reg [BANKS*ROW_W-1:0] restore_row;
  output reg [BANKS*WORD_BITS-1:0] restore_data;
  output reg [BANKS*LANE_BYTES-1:0] restore_be;
  input wire [BANKS-1:0] restore_ready;

  // STATUS
  output reg [NSLOT-1:0] tag_held;
  output wire perf_stall;
  output wire perf_drain;

  // ENTRY STATE
  // Entry i of sub-log s is bit s * SUB_DEPTH + i. An entry is free when
  // neither its live nor its pending bit is set.
  reg [UNDO_DEPTH-1:0] live_reg;
  reg [UNDO_DEPTH-1:0] live_next;
  reg [UNDO_DEPTH-1:0] pend_reg;
  reg [UNDO_DEPTH-1:0] pend_next;
  reg [UNDO_DEPTH-1:0] part_reg;  // restores only the bytes of kill_be_reg
  reg [UNDO_DEPTH-1:0] part_next;
  reg [UNDO_DEPTH*TAG_W-1:0] entry_tag_reg;
  reg [UNDO_DEPTH*SHARE_W-1:0] entry_share_reg;  // which bank of the sub-log
  reg [UNDO_DEPTH*ROW_W-1:0] entry_row_reg;
  reg [UNDO_DEPTH*GRP_W-1:0] entry_group_reg;
  reg [UNDO_DEPTH*TAG_W-1:0] entry_rank;  // tag less the last kill's tag

  // TAG STATE
  // A tag is open from its reservation to its commit or rollback. Reserved
  // counts are indexed tag * NSUB + sub-log.
  reg [NSLOT-1:0] open_reg;
  reg [NSLOT-1:0] open_next;
  reg [NSLOT*NSUB*UNDO_CNT_W-1:0] reserved_reg;
  reg [NSLOT*NSUB*UNDO_CNT_W-1:0] reserved_next;
  reg [NSUB*UNDO_CNT_W-1:0] room_reg;
  reg [NSUB*UNDO_CNT_W-1:0] room_next;

  // SAVES ON THEIR WAY
  // A save wins its bank in one cycle, reads the bank in the next while the
  // queue head writes, and lands one cycle later.
  reg [NSUB-1:0] read_valid_reg;
  reg [NSUB-1:0] read_valid_next;
  reg [NSUB*TAG_W-1:0] read_tag_reg;
  reg [NSUB*TAG_W-1:0] read_tag_next;
  reg [NSUB*SHARE_W-1:0] read_share_reg;
  reg [NSUB*SHARE_W-1:0] read_share_next;
  reg [NSUB*ROW_W-1:0] read_row_reg;
  reg [NSUB*ROW_W-1:0] read_row_next;
  reg [NSUB*GRP_W-1:0] read_group_reg;
  reg [NSUB*GRP_W-1:0] read_group_next;
  reg [NSUB-1:0] land_valid_reg;
  reg [NSUB-1:0] land_valid_next;
  reg [NSUB*TAG_W-1:0] land_tag_reg;
  reg [NSUB*TAG_W-1:0] land_tag_next;
  reg [NSUB*SHARE_W-1:0] land_share_reg;
  reg [NSUB*SHARE_W-1:0] land_share_next;
  reg [NSUB*ROW_W-1:0] land_row_reg;
  reg [NSUB*ROW_W-1:0] land_row_next;
  reg [NSUB*GRP_W-1:0] land_group_reg;
  reg [NSUB*GRP_W-1:0] land_group_next;
  reg [NSUB*SHARE_W-1:0] turn_reg;
  reg [NSUB*SHARE_W-1:0] turn_next;

  // ROLLBACK AND DRAIN
  reg rb_done_reg;
  reg [TAG_W-1:0] kill_tag_reg;
  reg [LANE_BYTES-1:0] kill_be_reg;
  reg [NSUB-1:0] out_valid_reg;  // restore read from the RAM, offered to the bank
  reg [NSUB-1:0] out_valid_next;
  reg [NSUB*ENTRY_W-1:0] out_entry_reg;
  reg [NSUB*ENTRY_W-1:0] out_entry_next;
  wire [NSUB*WORD_BITS-1:0] ram_data;

  // ROLLBACK RULE
  // Every live entry of a tag in kill_set turns restore-pending, except that
  // a fault of T frees T's entries of groups below kill_group and restores
  // only the kill_be bytes of its entry of kill_group, in every field.
  reg [UNDO_DEPTH-1:0] entry_kill;
  reg [UNDO_DEPTH-1:0] entry_below;
  reg [UNDO_DEPTH-1:0] entry_edge;
  reg [UNDO_DEPTH-1:0] entry_commit;

  always @* begin : c_entry_rule
    integer e;
    reg [TAG_W-1:0] tag;
    reg [GRP_W-1:0] group;
    for (e = 0; e < UNDO_DEPTH; e = e + 1) begin
      tag = entry_tag_reg[e*TAG_W+:TAG_W];
      group = entry_group_reg[e*GRP_W+:GRP_W] & kill_mask;
      entry_kill[e] = kill_valid & live_reg[e] & kill_set[tag];
      entry_below[e] = kill_fault & (tag == kill_tag) & (group < kill_group);
      entry_edge[e] = kill_fault & (tag == kill_tag) & (group == kill_group);
      entry_commit[e] = cmt_valid & live_reg[e] & (tag == cmt_tag);
    end
  end

  // LANDING
  // A save lands two cycles after it wins its bank, with the bank's old
  // word, in the lowest free entry of its sub-log. One that lands in the
  // kill cycle of its tag read the bank in the cycle its write went in, so
  // it turns restore-pending.
  reg [NSUB-1:0] land_live;
  reg [NSUB-1:0] land_pend;
  reg [NSUB-1:0] land_part;
  reg [NSUB-1:0] land_room;
  reg [NSUB-1:0] land_alloc;
  reg [NSUB*ENTRY_W-1:0] land_entry;
  reg [NSUB*WORD_BITS-1:0] land_data;
  reg [NSUB*TAG_W-1:0] land_rank;
  wire [TAG_W-1:0] rank_base = kill_valid ? kill_tag : kill_tag_reg;

  always @* begin : c_land
    integer s;
    integer i;
    integer h;
    reg [TAG_W-1:0] tag;
    reg [GRP_W-1:0] group;
    reg killed;
    reg faulting;
    land_entry = {NSUB * ENTRY_W{1'b0}};
    land_data  = {NSUB * WORD_BITS{1'b0}};
    for (s = 0; s < NSUB; s = s + 1) begin
      tag = land_tag_reg[s*TAG_W+:TAG_W];
      group = land_group_reg[s*GRP_W+:GRP_W] & kill_mask;
      killed = kill_valid & kill_set[tag];
      faulting = kill_fault & (tag == kill_tag);

      land_pend[s] = land_valid_reg[s] & killed & ~(faulting & (group < kill_group));
      land_live[s] = land_valid_reg[s] & ~killed & open_reg[tag] & ~(cmt_valid & (cmt_tag == tag));
      land_part[s] = faulting & (group == kill_group);
      land_rank[s*TAG_W+:TAG_W] = tag - rank_base;

      land_room[s] = 1'b0;
      for (i = SUB_DEPTH - 1; i >= 0; i = i - 1) begin
        if (!live_reg[s*SUB_DEPTH+i] && !pend_reg[s*SUB_DEPTH+i]) begin
          land_room[s] = 1'b1;
          land_entry[s*ENTRY_W+:ENTRY_W] = i[ENTRY_W-1:0];
        end
      end
      land_alloc[s] = (land_live[s] | land_pend[s]) & land_room[s];

      for (h = 0; h < SHARE; h = h + 1) begin
        if (land_share_reg[s*SHARE_W+:SHARE_W] == h[SHARE_W-1:0]) begin
          land_data[s*WORD_BITS+:WORD_BITS] = save_data[((h<<SUB_W)+s)*WORD_BITS+:WORD_BITS];
        end
      end
    end
  end

  // ENTRY NEXT STATE
  reg [NSUB-1:0] restore_take;

  genvar ge;
  generate
    for (ge = 0; ge < UNDO_DEPTH; ge = ge + 1) begin : g_entry
      localparam integer SUB = ge >> ENTRY_SHIFT;
      localparam integer INDEX = ge & (SUB_DEPTH - 1);

      wire alloc = land_alloc[SUB] && land_entry[SUB*ENTRY_W+:ENTRY_W] == INDEX[ENTRY_W-1:0];
      wire done = restore_take[SUB] && out_entry_reg[SUB*ENTRY_W+:ENTRY_W] == INDEX[ENTRY_W-1:0];

      always @* begin
        live_next[ge] = (live_reg[ge] & ~entry_commit[ge] & ~entry_kill[ge]) |
            (alloc & land_live[SUB]);
        pend_next[ge] = (pend_reg[ge] & ~done) | (entry_kill[ge] & ~entry_below[ge]) |
            (alloc & land_pend[SUB]);
        if (alloc) begin
          part_next[ge] = land_part[SUB];
        end else if (entry_kill[ge]) begin
          part_next[ge] = entry_edge[ge];
        end else begin
          part_next[ge] = part_reg[ge];
        end
      end

      // Payload, not reset
      always @(posedge clk) begin
        if (alloc) begin
          entry_tag_reg[ge*TAG_W+:TAG_W] <= land_tag_reg[SUB*TAG_W+:TAG_W];
          entry_share_reg[ge*SHARE_W+:SHARE_W] <= land_share_reg[SUB*SHARE_W+:SHARE_W];
          entry_row_reg[ge*ROW_W+:ROW_W] <= land_row_reg[SUB*ROW_W+:ROW_W];
          entry_group_reg[ge*GRP_W+:GRP_W] <= land_group_reg[SUB*GRP_W+:GRP_W];
        end
      end

      // The rank is kept in a flop and recounted at every kill, to keep the
      // subtraction and the kill tag's fan-out off the drain pick.
      always @(posedge clk) begin
        if (alloc) begin
          entry_rank[ge*TAG_W+:TAG_W] <= land_rank[SUB*TAG_W+:TAG_W];
        end else if (kill_valid) begin
          entry_rank[ge*TAG_W+:TAG_W] <= entry_tag_reg[ge*TAG_W+:TAG_W] - kill_tag;
        end
      end
    end
  endgenerate

  // RESERVATIONS
  // A save that lands live turns one reserved entry into a live one.
  // Commit and rollback release what is left.
  reg [NSUB*UNDO_CNT_W-1:0] need_cap;

  always @* begin : c_reserve
    integer t;
    integer s;
    reg killed;
    reg taken;
    reg committed;
    reg [UNDO_CNT_W-1:0] count;
    for (s = 0; s < NSUB; s = s + 1) begin
      if (reserve_need[s*UNDO_CNT_W+:UNDO_CNT_W] > SUB_FULL) begin
        need_cap[s*UNDO_CNT_W+:UNDO_CNT_W] = SUB_FULL;
      end else begin
        need_cap[s*UNDO_CNT_W+:UNDO_CNT_W] = reserve_need[s*UNDO_CNT_W+:UNDO_CNT_W];
      end
    end

    for (t = 0; t < NSLOT; t = t + 1) begin
      killed = kill_valid & kill_set[t];
      taken = reserve_take & (reserve_tag == t[TAG_W-1:0]) & ~killed;
      committed = cmt_valid & (cmt_tag == t[TAG_W-1:0]);
      open_next[t] = taken | (open_reg[t] & ~killed & ~committed);
      for (s = 0; s < NSUB; s = s + 1) begin
        count = reserved_reg[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W];
        if (taken) begin
          count = need_cap[s*UNDO_CNT_W+:UNDO_CNT_W];
        end else if (killed || committed) begin
          count = {UNDO_CNT_W{1'b0}};
        end else if (land_live[s] && land_tag_reg[s*TAG_W+:TAG_W] == t[TAG_W-1:0] &&
                     count != {UNDO_CNT_W{1'b0}}) begin
          count = count - 1'b1;
        end
        reserved_next[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W] = count;
      end
    end
  end

  // ROOM
  // Room is counted from the registers, except that a commit's release is
  // counted in its own cycle. The commit reaches the log two cycles after
  // its handshake, and the release must show in the third. A reservation
  // taken in a cycle is taken off at once, which keeps the count a lower
  // bound.
  always @* begin : c_room
    integer s;
    integer i;
    integer t;
    reg [SUM_W-1:0] used;
    reg [UNDO_CNT_W-1:0] left;
    for (s = 0; s < NSUB; s = s + 1) begin
      used = {SUM_W{1'b0}};
      for (i = 0; i < SUB_DEPTH; i = i + 1) begin
        used = used + {{(SUM_W - 1) {1'b0}}, live_reg[s*SUB_DEPTH+i] | pend_reg[s*SUB_DEPTH+i]};
        used = used - {{(SUM_W - 1) {1'b0}}, entry_commit[s*SUB_DEPTH+i]};
      end
      for (t = 0; t < NSLOT; t = t + 1) begin
        if (!(cmt_valid && cmt_tag == t[TAG_W-1:0])) begin
          used = used + {4'd0, reserved_reg[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W]};
        end
      end
      if (reserve_take) begin
        used = used + {4'd0, need_cap[s*UNDO_CNT_W+:UNDO_CNT_W]};
      end
      left = SUB_FULL - used[UNDO_CNT_W-1:0];
      if (used >= SUB_FULL_SUM) begin
        room_next[s*UNDO_CNT_W+:UNDO_CNT_W] = {UNDO_CNT_W{1'b0}};
      end else begin
        room_next[s*UNDO_CNT_W+:UNDO_CNT_W] = left;
      end
    end
  end

  assign reserve_room = room_reg;

  always @* begin : c_fit
    integer s;
    reserve_fit  = rst_n;
    reserve_over = 1'b0;
    for (s = 0; s < NSUB; s = s + 1) begin
      if (reserve_need[s*UNDO_CNT_W+:UNDO_CNT_W] > room_reg[s*UNDO_CNT_W+:UNDO_CNT_W]) begin
        reserve_fit = 1'b0;
      end
      if (reserve_need[s*UNDO_CNT_W+:UNDO_CNT_W] > SUB_FULL) begin
        reserve_over = 1'b1;
      end
    end
  end

  assign perf_stall = rst_n & reserve_ask & ~reserve_over & ~reserve_fit;

  // RESTORE OUTPUT
  // The entry offered stays pending until its restore is taken. Its byte
  // enables leave out the bytes that an older pending restore of the same
  // word writes later, so only the oldest saved value reaches the bank.
  reg [NSUB*SHARE_W-1:0] out_share;
  reg [NSUB*ROW_W-1:0] out_row;
  reg [NSUB*TAG_W-1:0] out_rank;
  reg [NSUB-1:0] out_part;
  reg [NSUB*LANE_BYTES-1:0] out_be;
  reg [BANKS-1:0] restore_offer;

  always @* begin : c_out
    integer s;
    integer i;
    integer e;
    integer b;
    reg [LANE_BYTES-1:0] older_bytes;
    out_share = {NSUB * SHARE_W{1'b0}};
    out_row   = {NSUB * ROW_W{1'b0}};
    out_rank  = {NSUB * TAG_W{1'b0}};
    out_part  = {NSUB{1'b0}};
    for (s = 0; s < NSUB; s = s + 1) begin
      for (i = 0; i < SUB_DEPTH; i = i + 1) begin
        e = s * SUB_DEPTH + i;
        if (out_entry_reg[s*ENTRY_W+:ENTRY_W] == i[ENTRY_W-1:0]) begin
          out_share[s*SHARE_W+:SHARE_W] = entry_share_reg[e*SHARE_W+:SHARE_W];
          out_row[s*ROW_W+:ROW_W] = entry_row_reg[e*ROW_W+:ROW_W];
          out_rank[s*TAG_W+:TAG_W] = entry_rank[e*TAG_W+:TAG_W];
          out_part[s] = part_reg[e];
        end
      end

      older_bytes = {LANE_BYTES{1'b0}};
      for (i = 0; i < SUB_DEPTH; i = i + 1) begin
        e = s * SUB_DEPTH + i;
        if (pend_reg[e] && out_entry_reg[s*ENTRY_W+:ENTRY_W] != i[ENTRY_W-1:0] &&
            entry_share_reg[e*SHARE_W+:SHARE_W] == out_share[s*SHARE_W+:SHARE_W] &&
            entry_row_reg[e*ROW_W+:ROW_W] == out_row[s*ROW_W+:ROW_W] &&
            entry_rank[e*TAG_W+:TAG_W] < out_rank[s*TAG_W+:TAG_W]) begin
          older_bytes = older_bytes | (part_reg[e] ? kill_be_reg : ALL_BYTES);
        end
      end
      out_be[s*LANE_BYTES+:LANE_BYTES] = (out_part[s] ? kill_be_reg : ALL_BYTES) & ~older_bytes;
    end

    for (b = 0; b < BANKS; b = b + 1) begin
      s = b & (NSUB - 1);
      restore_offer[b] = out_valid_reg[s] && out_share[s*SHARE_W+:SHARE_W] == b[SUB_W+:SHARE_W];
      restore_valid[b] = rst_n & restore_offer[b];
      restore_row[b*ROW_W+:ROW_W] = out_row[s*ROW_W+:ROW_W];
      restore_data[b*WORD_BITS+:WORD_BITS] = ram_data[s*WORD_BITS+:WORD_BITS];
      restore_be[b*LANE_BYTES+:LANE_BYTES] = out_be[s*LANE_BYTES+:LANE_BYTES];
    end

    restore_take = {NSUB{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      restore_take[b&(NSUB-1)] = restore_take[b&(NSUB-1)] | (restore_valid[b] & restore_ready[b]);
    end
  end

  assign perf_drain = |restore_take;

  // DRAIN SELECT
  // From rollback done on, each sub-log reads its youngest pending entry
  // from the RAM whenever its output stage is empty or being taken. It
  // offers none in a cycle in which a save of the entry's bank is picked,
  // because a pick that wins has the bank's write in the next cycle for its
  // queue head. The skip uses the pick rather than the win, and gates only
  // the output stage, to keep the read arbiter off the RAM's read enable.
  reg [NSUB-1:0] drain_read;  // the entry read is offered in the next cycle
  reg [NSUB-1:0] drain_fetch;  // RAM read enable
  reg [NSUB*ENTRY_W-1:0] drain_entry;

  always @* begin : c_drain
    integer s;
    integer i;
    integer e;
    integer r;
    integer h;
    reg [SUB_DEPTH-1:0] candidate;
    reg [NSLOT-1:0] rank_seen;
    reg [TAG_W-1:0] top;
    reg [SHARE_W-1:0] share;
    reg found;
    reg skip;
    drain_entry = {NSUB * ENTRY_W{1'b0}};
    for (s = 0; s < NSUB; s = s + 1) begin
      rank_seen = {NSLOT{1'b0}};
      for (i = 0; i < SUB_DEPTH; i = i + 1) begin
        e = s * SUB_DEPTH + i;
        candidate[i] = pend_reg[e] &
            ~(out_valid_reg[s] & (out_entry_reg[s*ENTRY_W+:ENTRY_W] == i[ENTRY_W-1:0]));
        if (candidate[i]) begin
          rank_seen[entry_rank[e*TAG_W+:TAG_W]] = 1'b1;
        end
      end

      top = {TAG_W{1'b0}};
      for (r = 0; r < NSLOT; r = r + 1) begin
        if (rank_seen[r]) begin
          top = r[TAG_W-1:0];
        end
      end

      found = 1'b0;
      share = {SHARE_W{1'b0}};
      for (i = SUB_DEPTH - 1; i >= 0; i = i - 1) begin
        e = s * SUB_DEPTH + i;
        if (candidate[i] && entry_rank[e*TAG_W+:TAG_W] == top) begin
          found = 1'b1;
          drain_entry[s*ENTRY_W+:ENTRY_W] = i[ENTRY_W-1:0];
          share = entry_share_reg[e*SHARE_W+:SHARE_W];
        end
      end

      skip = 1'b0;
      for (h = 0; h < SHARE; h = h + 1) begin
        if (save_pick[(h<<SUB_W)+s] && share == h[SHARE_W-1:0]) begin
          skip = 1'b1;
        end
      end

      drain_fetch[s] = rst_n & found & (~out_valid_reg[s] | restore_take[s]);
      drain_read[s] = drain_fetch[s] & ~skip;
      out_valid_next[s] = drain_read[s] | (out_valid_reg[s] & ~restore_take[s]);
      if (drain_read[s]) begin
        out_entry_next[s*ENTRY_W+:ENTRY_W] = drain_entry[s*ENTRY_W+:ENTRY_W];
      end else begin
        out_entry_next[s*ENTRY_W+:ENTRY_W] = out_entry_reg[s*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // PENDING ROWS
  // A pending entry holds its row against saves. Reads never meet such a
  // row, so no lookup is offered to them.
  reg [BANKS-1:0] save_pend;

  always @* begin : c_pending
    integer b;
    integer s;
    integer i;
    integer e;
    reg [SHARE_W-1:0] share;
    for (b = 0; b < BANKS; b = b + 1) begin
      s = b & (NSUB - 1);
      share = b[SUB_W+:SHARE_W];
      save_pend[b] = 1'b0;
      for (i = 0; i < SUB_DEPTH; i = i + 1) begin
        e = s * SUB_DEPTH + i;
        if (pend_reg[e] && entry_share_reg[e*SHARE_W+:SHARE_W] == share &&
            entry_row_reg[e*ROW_W+:ROW_W] == save_row[b*ROW_W+:ROW_W]) begin
          save_pend[b] = 1'b1;
        end
      end
    end
  end

  // SAVE PICK
  // One save per sub-log and cycle, from flops only. Banks that share a
  // sub-log take turns, and the turn moves on whether or not the pick wins
  // its bank. A tag rolled back in this cycle takes none. The
  // read arbiter then decides whether the pick wins its bank's read slot.
  reg [BANKS-1:0] save_ok;

  always @* begin : c_pick
    integer b;
    integer c;
    integer s;
    reg [SHARE_W-1:0] distance_b;
    reg [SHARE_W-1:0] distance_c;
    for (b = 0; b < BANKS; b = b + 1) begin
      save_ok[b] = save_req[b] & ~save_pend[b] & ~(kill_valid & kill_set[save_tag[b*TAG_W+:TAG_W]]);
    end

    for (b = 0; b < BANKS; b = b + 1) begin
      s = b & (NSUB - 1);
      distance_b = b[SUB_W+:SHARE_W] - turn_reg[s*SHARE_W+:SHARE_W];
      save_pick[b] = rst_n & save_ok[b];
      for (c = 0; c < BANKS; c = c + 1) begin
        distance_c = c[SUB_W+:SHARE_W] - turn_reg[s*SHARE_W+:SHARE_W];
        if (c != b && (c & (NSUB - 1)) == s && save_ok[c] && distance_c < distance_b) begin
          save_pick[b] = 1'b0;
        end
      end
    end
  end

  // SAVE PIPELINE
  // The read stage takes the picked save's fields whether or not it won, so
  // only the valid bit waits for the read arbiter. A save whose tag is
  // rolled back while its bank is read is dropped, since its queue head
  // is dropped or trimmed in the same cycle and writes no byte it would
  // restore.
  always @* begin : c_save
    integer s;
    integer h;
    integer b;
    reg [TAG_W-1:0] tag;
    read_valid_next = {NSUB{1'b0}};
    read_tag_next = {NSUB * TAG_W{1'b0}};
    read_share_next = {NSUB * SHARE_W{1'b0}};
    read_row_next = {NSUB * ROW_W{1'b0}};
    read_group_next = {NSUB * GRP_W{1'b0}};
    turn_next = turn_reg;
    for (s = 0; s < NSUB; s = s + 1) begin
      for (h = 0; h < SHARE; h = h + 1) begin
        b = (h << SUB_W) + s;
        if (save_pick[b]) begin
          read_tag_next[s*TAG_W+:TAG_W] = save_tag[b*TAG_W+:TAG_W];
          read_share_next[s*SHARE_W+:SHARE_W] = h[SHARE_W-1:0];
          read_row_next[s*ROW_W+:ROW_W] = save_row[b*ROW_W+:ROW_W];
          read_group_next[s*GRP_W+:GRP_W] = save_group[b*GRP_W+:GRP_W];
          if (SHARE > 1) begin
            turn_next[s*SHARE_W+:SHARE_W] = h[SHARE_W-1:0] + 1'b1;
          end
        end
        if (save_win[b]) begin
          read_valid_next[s] = 1'b1;
        end
      end

      tag = read_tag_reg[s*TAG_W+:TAG_W];
      land_valid_next[s] = read_valid_reg[s] & ~(kill_valid & kill_set[tag]);
    end
    land_tag_next   = read_tag_reg;
    land_share_next = read_share_reg;
    land_row_next   = read_row_reg;
    land_group_next = read_group_reg;
  end

  // ROLLBACK
  // Every save that read its bank before the kill has landed by the cycle
  // after it, so rollback done follows one cycle later and the drain may
  // start then.
  assign rb_busy = kill_valid | rb_done_reg;
  assign rb_done = rst_n & rb_done_reg;
  assign drain_busy = |pend_reg;

  // TAGS HELD
  // A pending entry does not hold its tag. Its rank was fixed at the kill,
  // and the new instance of the tag gets no save before the drain ends.
  // Entries freed by a commit no longer hold their tag in the commit's
  // cycle, so a retired tag can be issued again in the cycle after its slot
  // frees.
  always @* begin : c_held
    integer t;
    integer e;
    integer s;
    for (t = 0; t < NSLOT; t = t + 1) begin
      tag_held[t] = 1'b0;
      for (e = 0; e < UNDO_DEPTH; e = e + 1) begin
        if (live_reg[e] && !entry_commit[e] && entry_tag_reg[e*TAG_W+:TAG_W] == t[TAG_W-1:0]) begin
          tag_held[t] = 1'b1;
        end
      end
      for (s = 0; s < NSUB; s = s + 1) begin
        if (read_valid_reg[s] && read_tag_reg[s*TAG_W+:TAG_W] == t[TAG_W-1:0]) begin
          tag_held[t] = 1'b1;
        end
        if (land_valid_reg[s] && land_tag_reg[s*TAG_W+:TAG_W] == t[TAG_W-1:0]) begin
          tag_held[t] = 1'b1;
        end
      end
    end
  end

  // OLD WORDS
  genvar gs;
  generate
    for (gs = 0; gs < NSUB; gs = gs + 1) begin : g_sub
      dvr_ram #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(WORD_BITS)
      ) u_ram (
          .clk(clk),
          .rd_en(drain_fetch[gs]),
          .rd_addr(drain_entry[gs*ENTRY_W+:ENTRY_W]),
          .rd_data(ram_data[gs*WORD_BITS+:WORD_BITS]),
          .wr_en(land_alloc[gs]),
          .wr_addr(land_entry[gs*ENTRY_W+:ENTRY_W]),
          .wr_data(land_data[gs*WORD_BITS+:WORD_BITS]),
          .wr_be(ALL_BYTES)
      );
    end
  endgenerate

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {UNDO_DEPTH{1'b0}};
      pend_reg <= {UNDO_DEPTH{1'b0}};
      part_reg <= {UNDO_DEPTH{1'b0}};
      open_reg <= {NSLOT{1'b0}};
      reserved_reg <= {NSLOT * NSUB * UNDO_CNT_W{1'b0}};
      room_reg <= {NSUB{SUB_FULL}};
      read_valid_reg <= {NSUB{1'b0}};
      land_valid_reg <= {NSUB{1'b0}};
      turn_reg <= {NSUB * SHARE_W{1'b0}};
      rb_done_reg <= 1'b0;
      out_valid_reg <= {NSUB{1'b0}};
      out_entry_reg <= {NSUB * ENTRY_W{1'b0}};
    end else begin
      live_reg <= live_next;
      pend_reg <= pend_next;
      part_reg <= part_next;
      open_reg <= open_next;
      reserved_reg <= reserved_next;
      room_reg <= room_next;
      read_valid_reg <= read_valid_next;
      land_valid_reg <= land_valid_next;
      turn_reg <= turn_next;
      rb_done_reg <= kill_valid;
      out_valid_reg <= out_valid_next;
      out_entry_reg <= out_entry_next;
    end
  end

  // Save payload, not reset
  always @(posedge clk) begin
    read_tag_reg   <= read_tag_next;
    read_share_reg <= read_share_next;
    read_row_reg   <= read_row_next;
    read_group_reg <= read_group_next;
    land_tag_reg   <= land_tag_next;
    land_share_reg <= land_share_next;
    land_row_reg   <= land_row_next;
    land_group_reg <= land_group_next;
    if (kill_valid) begin
      kill_tag_reg <= kill_tag;
      kill_be_reg  <= kill_be;
    end
  end

endmodule
