module dvr_undo_chk #(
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
    reserve_room,
    reserve_fit,
    kill_valid,
    kill_tag,
    kill_fault,
    kill_set,
    kill_group,
    rb_busy,
    rb_done,
    drain_busy,
    save_req,
    save_tag,
    save_row,
    save_group,
    save_pick,
    save_win,
    restore_valid,
    restore_row,
    restore_data,
    restore_be,
    restore_ready,
    live_reg,
    pend_reg,
    entry_tag_reg,
    entry_share_reg,
    entry_row_reg,
    entry_group_reg,
    entry_rank,
    open_reg,
    reserved_reg,
    room_reg,
    read_valid_reg,
    read_tag_reg,
    read_group_reg,
    land_valid_reg,
    land_tag_reg,
    land_group_reg,
    land_live,
    land_pend,
    land_room,
    drain_read,
    drain_entry,
    out_valid_reg,
    out_entry_reg
);
  `include "dvr_defs.vh"

  localparam int WORD_BITS = 8 * LANE_BYTES;
  localparam int SUB_W = $clog2(NSUB);
  localparam int SHARE = BANKS / NSUB;
  localparam int SHARE_W = (SHARE > 1) ? $clog2(SHARE) : 1;
  localparam int ENTRY_W = (SUB_DEPTH > 1) ? $clog2(SUB_DEPTH) : 1;
  localparam int RB_SLACK = 6;
  localparam int KILL_DELAY = 2;  // kill handshake to the log's kill_valid
  localparam int RB_FROM_KILL = RB_LATENCY + 1;  // kill handshake to rollback done

  input logic clk;
  input logic rst_n;
  input logic [NSUB*UNDO_CNT_W-1:0] reserve_room;
  input logic reserve_fit;
  input logic kill_valid;
  input logic [TAG_W-1:0] kill_tag;
  input logic kill_fault;
  input logic [NSLOT-1:0] kill_set;
  input logic [GRP_W-1:0] kill_group;
  input logic rb_busy;
  input logic rb_done;
  input logic drain_busy;
  input logic [BANKS-1:0] save_req;
  input logic [BANKS*TAG_W-1:0] save_tag;
  input logic [BANKS*ROW_W-1:0] save_row;
  input logic [BANKS*GRP_W-1:0] save_group;
  input logic [BANKS-1:0] save_pick;
  input logic [BANKS-1:0] save_win;
  input logic [BANKS-1:0] restore_valid;
  input logic [BANKS*ROW_W-1:0] restore_row;
  input logic [BANKS*WORD_BITS-1:0] restore_data;
  input logic [BANKS*LANE_BYTES-1:0] restore_be;
  input logic [BANKS-1:0] restore_ready;
  input logic [UNDO_DEPTH-1:0] live_reg;
  input logic [UNDO_DEPTH-1:0] pend_reg;
  input logic [UNDO_DEPTH*TAG_W-1:0] entry_tag_reg;
  input logic [UNDO_DEPTH*SHARE_W-1:0] entry_share_reg;
  input logic [UNDO_DEPTH*ROW_W-1:0] entry_row_reg;
  input logic [UNDO_DEPTH*GRP_W-1:0] entry_group_reg;
  input logic [UNDO_DEPTH*TAG_W-1:0] entry_rank;
  input logic [NSLOT-1:0] open_reg;
  input logic [NSLOT*NSUB*UNDO_CNT_W-1:0] reserved_reg;
  input logic [NSUB*UNDO_CNT_W-1:0] room_reg;
  input logic [NSUB-1:0] read_valid_reg;
  input logic [NSUB*TAG_W-1:0] read_tag_reg;
  input logic [NSUB*GRP_W-1:0] read_group_reg;
  input logic [NSUB-1:0] land_valid_reg;
  input logic [NSUB*TAG_W-1:0] land_tag_reg;
  input logic [NSUB*GRP_W-1:0] land_group_reg;
  input logic [NSUB-1:0] land_live;
  input logic [NSUB-1:0] land_pend;
  input logic [NSUB-1:0] land_room;
  input logic [NSUB-1:0] drain_read;
  input logic [NSUB*ENTRY_W-1:0] drain_entry;
  input logic [NSUB-1:0] out_valid_reg;
  input logic [NSUB*ENTRY_W-1:0] out_entry_reg;

  // Every field comes in as an argument, since a function body called from
  // an assertion reads its signals unsampled in one of the simulators.
  function automatic logic [TAG_W-1:0] tag_of(logic [UNDO_DEPTH*TAG_W-1:0] tags, int e);
    return tags[e*TAG_W+:TAG_W];
  endfunction

  function automatic logic [GRP_W-1:0] group_of(logic [UNDO_DEPTH*GRP_W-1:0] groups, int e);
    return groups[e*GRP_W+:GRP_W];
  endfunction

  function automatic logic [TAG_W-1:0] rank_of(logic [UNDO_DEPTH*TAG_W-1:0] ranks, int e);
    return ranks[e*TAG_W+:TAG_W];
  endfunction

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> save_pick == '0 && restore_valid == '0 &&
                   !rb_done && !reserve_fit);

  // ENTRY STATE
  a_state_disjoint :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (live_reg & pend_reg) == '0);

  // A live entry belongs to an open tag
  logic live_owned;

  always_comb begin
    live_owned = 1'b1;
    for (int e = 0; e < UNDO_DEPTH; e++) begin
      if (live_reg[e] && !open_reg[tag_of(entry_tag_reg, e)]) live_owned = 1'b0;
    end
  end

  a_live_owned :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) live_owned);

  // ACCOUNTING
  // Entries held plus unused reservations never pass the sub-log, and the
  // room offered to issue never passes what is left.
  int used[NSUB];
  logic [NSUB-1:0] overbooked;
  logic [NSUB-1:0] room_over;

  always_comb begin
    for (int s = 0; s < NSUB; s++) begin
      used[s] = 0;
      for (int i = 0; i < SUB_DEPTH; i++) begin
        used[s] += int'(live_reg[s*SUB_DEPTH+i] | pend_reg[s*SUB_DEPTH+i]);
      end
      for (int t = 0; t < NSLOT; t++) begin
        used[s] += int'(reserved_reg[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W]);
      end
      overbooked[s] = used[s] > SUB_DEPTH;
      room_over[s]  = int'(room_reg[s*UNDO_CNT_W+:UNDO_CNT_W]) + used[s] > SUB_DEPTH;
    end
  end

  a_no_overbook :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) overbooked == '0);

  a_room_lower_bound :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) room_over == '0);

  a_room_port :
  assert property (@(posedge clk) reserve_room == room_reg);

  // ONE ENTRY PER (TAG, GROUP)
  // A tag's live entries, and separately its pending ones, name distinct
  // groups. Both share a sub-log, since one group is one word.
  logic twin;
  logic land_twin;

  always_comb begin
    twin = 1'b0;
    land_twin = 1'b0;
    for (int s = 0; s < NSUB; s++) begin
      for (int i = 0; i < SUB_DEPTH; i++) begin
        automatic int a = s * SUB_DEPTH + i;
        for (int j = i + 1; j < SUB_DEPTH; j++) begin
          automatic int b = s * SUB_DEPTH + j;
          if (tag_of(
                  entry_tag_reg, a
              ) == tag_of(
                  entry_tag_reg, b
              ) && group_of(
                  entry_group_reg, a
              ) == group_of(
                  entry_group_reg, b
              ) && ((live_reg[a] && live_reg[b]) || (pend_reg[a] && pend_reg[b]))) begin
            twin = 1'b1;
          end
        end
        if (land_live[s] && live_reg[a] && tag_of(
                entry_tag_reg, a
            ) == land_tag_reg[s*TAG_W+:TAG_W] && group_of(
                entry_group_reg, a
            ) == land_group_reg[s*GRP_W+:GRP_W]) begin
          land_twin = 1'b1;
        end
      end
    end
  end

  a_one_entry :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !twin);

  a_one_save :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !land_twin);

  // NO SAVE LOST
  // Every save that wins its bank reads it in the next cycle and lands in
  // the cycle after, except that a save read in its tag's kill cycle is
  // dropped. A save that lands live or pending finds a free entry, and a
  // live one finds its reservation.
  logic [NSUB-1:0] read_expected;
  logic [NSUB-1:0] land_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_expected <= '0;
      land_expected <= '0;
    end else begin
      for (int s = 0; s < NSUB; s++) begin
        automatic logic [TAG_W-1:0] tag = read_tag_reg[s*TAG_W+:TAG_W];
        read_expected[s] <= 1'b0;
        for (int h = 0; h < SHARE; h++) begin
          if (save_win[h*NSUB+s]) read_expected[s] <= 1'b1;
        end
        land_expected[s] <= read_valid_reg[s] && !(kill_valid && kill_set[tag]);
      end
    end
  end

  a_save_reads :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) read_valid_reg == read_expected);

  a_save_lands :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) land_valid_reg == land_expected);

  logic [NSUB-1:0] land_unreserved;

  always_comb begin
    for (int s = 0; s < NSUB; s++) begin
      automatic int t = int'(land_tag_reg[s*TAG_W+:TAG_W]);
      land_unreserved[s] = land_live[s] && reserved_reg[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W] == '0;
    end
  end

  a_land_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) ((land_live | land_pend) & ~land_room) == '0);

  a_land_reserved :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) land_unreserved == '0);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int S = b % NSUB;
    localparam int H = b / NSUB;
    logic row_pending;
    int   picks;

    always_comb begin
      row_pending = 1'b0;
      for (int i = 0; i < SUB_DEPTH; i++) begin
        automatic int e = S * SUB_DEPTH + i;
        if (pend_reg[e] && int'(entry_share_reg[e*SHARE_W+:SHARE_W]) == H &&
            entry_row_reg[e*ROW_W+:ROW_W] == save_row[b*ROW_W+:ROW_W]) begin
          row_pending = 1'b1;
        end
      end
      picks = 0;
      for (int h = 0; h < SHARE; h++) picks += int'(save_pick[h*NSUB+S]);
    end

    // SAVE REQUESTS
    a_save_open :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
                     save_req[b] |-> open_reg[save_tag[b*TAG_W+:TAG_W]]);

    a_pick_asked :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_pick[b] |-> save_req[b]);

    env_win_picked :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_win[b] |-> save_pick[b]);

    a_pick_row_clear :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_pick[b] |-> !row_pending);

    // A winning save has its bank's next write, so the drain offers no
    // restore there in that cycle and the queue head never saves twice.
    a_win_reserves_write :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_win[b] |=> !restore_valid[b]);

    a_pick_not_killed :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
                     save_pick[b] |-> !(kill_valid && kill_set[save_tag[b*TAG_W+:TAG_W]]));

    a_one_save_per_sublog :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) picks <= 1);

    // RESTORES
    a_restore_hold :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
                     restore_valid[b] && !restore_ready[b] |=> restore_valid[b] &&
                     $stable(
        restore_row[b*ROW_W+:ROW_W]
    ) && $stable(
        restore_data[b*WORD_BITS+:WORD_BITS]
    ) && $stable(
        restore_be[b*LANE_BYTES+:LANE_BYTES]
    ));
  end

  // DRAIN ORDER
  // The entry read for a restore has the youngest rank among the pending
  // entries of its sub-log that are not already offered.
  logic [NSUB-1:0] order_broken;

  always_comb begin
    for (int s = 0; s < NSUB; s++) begin
      automatic int picked = s * SUB_DEPTH + int'(drain_entry[s*ENTRY_W+:ENTRY_W]);
      order_broken[s] = drain_read[s] && !pend_reg[picked];
      for (int i = 0; i < SUB_DEPTH; i++) begin
        automatic int   e = s * SUB_DEPTH + i;
        automatic logic offered = out_valid_reg[s] && int'(out_entry_reg[s*ENTRY_W+:ENTRY_W]) == i;
        if (drain_read[s] && pend_reg[e] && !offered &&
            rank_of(entry_rank, e) > rank_of(entry_rank, picked)) begin
          order_broken[s] = 1'b1;
        end
      end
    end
  end

  a_drain_youngest_first :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) order_broken == '0);

  // A pending entry's rank is its tag less the tag of the last kill.
  logic [TAG_W-1:0] last_kill_tag;
  logic [UNDO_DEPTH-1:0] rank_broken;

  always_ff @(posedge clk) begin
    if (kill_valid) begin
      last_kill_tag <= kill_tag;
    end
  end

  always_comb begin
    for (int e = 0; e < UNDO_DEPTH; e++) begin
      rank_broken[e] = pend_reg[e] &&
          rank_of(entry_rank, e) != TAG_W'(tag_of(entry_tag_reg, e) - last_kill_tag);
    end
  end

  a_pending_rank :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) rank_broken == '0);

  // Kills are taken only with the log drained, and every entry of a
  // rollback is pending from the cycle after the log's kill.
  a_drain_after_kill :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) drain_read != '0 |-> !kill_valid);

  // ROLLBACK DONE
  // Counted from the kill handshake, KILL_DELAY cycles before the log sees
  // the kill, against the live entries at the log's kill.
  int rb_wait;
  int rb_bound;
  int live_now;

  always_comb begin
    live_now = $countones(live_reg) + $countones(land_live);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_wait  <= -1;
      rb_bound <= 0;
    end else if (kill_valid) begin
      rb_wait  <= KILL_DELAY + 1;
      rb_bound <= live_now / BANKS + RB_SLACK;
    end else if (rb_done) begin
      rb_wait <= -1;
    end else if (rb_wait >= 0) begin
      rb_wait <= rb_wait + 1;
    end
  end

  a_kill_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) kill_valid |-> !rb_done && !drain_busy);

  a_rb_done_after_kill :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) rb_done |-> rb_wait > 0);

  a_rb_done_bound :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) rb_wait <= rb_bound);

  a_rb_done_latency :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) rb_done |-> rb_wait == RB_FROM_KILL);

endmodule

bind dvr_undo dvr_undo_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chk (.*);
