// Proof harness of the undo log: free scoreboard and write buffer outputs under their protocol.
module dvr_formal_undo #(
    parameter integer VLEN = 128,
    parameter integer LANES = 1,
    parameter integer BANKS = 2,
    parameter integer ELEN = 64,
    parameter integer NR = 3,
    parameter integer NW = 1,
    parameter integer UNDO_DEPTH = 8,
    parameter integer NREGS = 4
) (
    clk,
    rst_n,
    reserve_ask,
    reserve_take,
    reserve_tag,
    reserve_need,
    cmt_valid,
    cmt_tag,
    kill_valid,
    kill_tag,
    kill_fault,
    kill_set,
    kill_group,
    kill_mask,
    kill_be,
    save_req,
    save_tag,
    save_row,
    save_group,
    save_win,
    save_data,
    restore_ready,
    watch_save_tag,
    watch_save_group
);
  `include "dvr_defs.vh"

  localparam integer WORD_BITS = 8 * LANE_BYTES;
  localparam integer SUB_W = $clog2(NSUB);

  input logic clk;
  input logic rst_n;
  input logic reserve_ask;
  input logic reserve_take;
  input logic [TAG_W-1:0] reserve_tag;
  input logic [NSUB*UNDO_CNT_W-1:0] reserve_need;
  input logic cmt_valid;
  input logic [TAG_W-1:0] cmt_tag;
  input logic kill_valid;
  input logic [TAG_W-1:0] kill_tag;
  input logic kill_fault;
  input logic [NSLOT-1:0] kill_set;
  input logic [GRP_W-1:0] kill_group;
  input logic [GRP_W-1:0] kill_mask;  // free, so faults of segment destinations are covered
  input logic [LANE_BYTES-1:0] kill_be;
  input logic [BANKS-1:0] save_req;
  input logic [BANKS*TAG_W-1:0] save_tag;
  input logic [BANKS*ROW_W-1:0] save_row;
  input logic [BANKS*GRP_W-1:0] save_group;
  input logic [BANKS-1:0] save_win;
  input logic [BANKS*WORD_BITS-1:0] save_data;
  input logic [BANKS-1:0] restore_ready;

  // WATCHED CHOICES
  // Free inputs that the environment holds constant over the run
  input logic [TAG_W-1:0] watch_save_tag;
  input logic [GRP_W-1:0] watch_save_group;

  // UNDO LOG
  logic reserve_fit;
  logic rb_busy;
  logic rb_done;
  logic drain_busy;
  logic [BANKS-1:0] save_pick;
  logic [NSLOT-1:0] tag_held;

  dvr_undo #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) u_undo (
      .clk(clk),
      .rst_n(rst_n),
      .reserve_ask(reserve_ask),
      .reserve_take(reserve_take),
      .reserve_tag(reserve_tag),
      .reserve_need(reserve_need),
      .reserve_room(),
      .reserve_fit(reserve_fit),
      .reserve_over(),
      .cmt_valid(cmt_valid),
      .cmt_tag(cmt_tag),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_fault(kill_fault),
      .kill_set(kill_set),
      .kill_group(kill_group),
      .kill_be(kill_be),
      .kill_mask(kill_mask),
      .rb_busy(rb_busy),
      .rb_done(rb_done),
      .drain_busy(drain_busy),
      .save_req(save_req),
      .save_tag(save_tag),
      .save_row(save_row),
      .save_group(save_group),
      .save_pick(save_pick),
      .save_win(save_win),
      .save_data(save_data),
      .restore_valid(),
      .restore_row(),
      .restore_data(),
      .restore_be(),
      .restore_ready(restore_ready),
      .tag_held(tag_held),
      .perf_stall(),
      .perf_drain()
  );

  // RESET AND WATCH
  logic start = 1'b1;
  logic [TAG_W+GRP_W-1:0] watch_q;

  always @(posedge clk) begin
    start   <= 1'b0;
    watch_q <= {watch_save_tag, watch_save_group};
  end

  always @* begin
    if (start) begin
      assume (!rst_n);
    end else begin
      assume (watch_q == {watch_save_tag, watch_save_group});
    end
  end

  // TAG LIFE
  // A speculative tag reserves its entries at issue, into a slot that the
  // log no longer holds, and is open until its commit or rollback. Tags
  // issued during a drain send no save before it ends.
  logic [NSLOT-1:0] open_q;
  logic [NSLOT-1:0] late_q;  // issued while a drain ran
  logic [NSLOT*NSUB*UNDO_CNT_W-1:0] left_q;  // reserved entries not yet won by a save
  logic [NSLOT-1:0] watch_done_q;  // watched group saved by this instance of its tag
  logic [NSLOT-1:0] retired_q;  // committed, with saves still on their way

  always @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      late_q <= '0;
      left_q <= '0;
      watch_done_q <= '0;
      retired_q <= '0;
    end else begin
      retired_q <= retired_q & tag_held;
      if (cmt_valid && open_q[cmt_tag]) begin
        retired_q[cmt_tag] <= 1'b1;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (save_win[b]) begin
          left_q[(int'(save_tag[b*TAG_W+:TAG_W])*NSUB+(b%NSUB))*UNDO_CNT_W+:UNDO_CNT_W] <=
              left_q[(int'(save_tag[b*TAG_W+:TAG_W])*NSUB+(b%NSUB))*UNDO_CNT_W+:UNDO_CNT_W] - 1'b1;
          if (save_tag[b*TAG_W+:TAG_W] == watch_save_tag &&
              save_group[b*GRP_W+:GRP_W] == watch_save_group) begin
            watch_done_q[watch_save_tag] <= 1'b1;
          end
        end
      end
      for (int t = 0; t < NSLOT; t++) begin
        if ((kill_valid && kill_set[t]) || (cmt_valid && cmt_tag == TAG_W'(t))) begin
          open_q[t] <= 1'b0;
          for (int s = 0; s < NSUB; s++) begin
            left_q[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W] <= '0;
          end
        end
        if (!drain_busy) begin
          late_q[t] <= 1'b0;
        end
      end
      if (reserve_take) begin
        open_q[reserve_tag] <= 1'b1;
        late_q[reserve_tag] <= drain_busy;
        watch_done_q[reserve_tag] <= 1'b0;
        for (int s = 0; s < NSUB; s++) begin
          left_q[(int'(reserve_tag)*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W] <=
              (reserve_need[s*UNDO_CNT_W+:UNDO_CNT_W] > UNDO_CNT_W'(SUB_DEPTH)) ?
              UNDO_CNT_W'(SUB_DEPTH) : reserve_need[s*UNDO_CNT_W+:UNDO_CNT_W];
        end
      end
    end
  end

  always @* begin
    if (rst_n) begin
      if (reserve_take) begin
        assume (reserve_fit && !kill_valid);
        assume (!open_q[reserve_tag] && !tag_held[reserve_tag]);
        assume (!(kill_valid && kill_set[reserve_tag]));
        assume (!rb_busy || rb_done);
      end

      // A kill names its tag and younger ones, none of them committed, and
      // comes only while no rollback or drain runs. The log's rb_busy
      // includes kill_valid itself, so the rule reads rb_done.
      if (kill_valid) begin
        assume (kill_set[kill_tag] && (kill_set & retired_q) == '0);
        assume (!rb_done && !drain_busy);
        assume (!(cmt_valid && kill_set[cmt_tag]));
      end

      // Saves come from open tags within their reservation. A group lives in
      // one bank, and the watched one is saved once. The read arbiter lets
      // only a picked save win.
      for (int b = 0; b < BANKS; b++) begin
        assume (!save_win[b] || save_pick[b]);
        if (save_req[b]) begin
          assume (open_q[save_tag[b*TAG_W+:TAG_W]]);
          assume (!(late_q[save_tag[b*TAG_W+:TAG_W]] && drain_busy));
          assume (left_q[(int'(save_tag[b*TAG_W+:TAG_W])*NSUB+(b%NSUB))*UNDO_CNT_W+:UNDO_CNT_W] !=
                  '0);
          assume (!(save_tag[b*TAG_W+:TAG_W] == watch_save_tag &&
                    save_group[b*GRP_W+:GRP_W] == watch_save_group && watch_done_q[watch_save_tag]));
          for (int c = 0; c < b; c++) begin
            assume (!(save_req[c] && save_tag[c*TAG_W+:TAG_W] == save_tag[b*TAG_W+:TAG_W] &&
                      save_group[c*GRP_W+:GRP_W] == save_group[b*GRP_W+:GRP_W]));
          end
        end
      end
    end
  end

  // AUXILIARY INVARIANTS
  // Induction needs the log's own bookkeeping tied to the tag life above.
  // Reservations are taken off when a save lands live, so a save on its way
  // still counts as reserved. The room offered is bounded only where a
  // reservation may be taken, which is all the proof needs. A save of a
  // killed tag never reaches the landing stage, so every landing save of an
  // open tag is booked.
  localparam integer CNT_W = UNDO_CNT_W + 4;

  logic [NSLOT-1:0] open_reg;
  logic [NSLOT*NSUB*UNDO_CNT_W-1:0] reserved_reg;
  logic [NSUB*UNDO_CNT_W-1:0] room_reg;
  logic [UNDO_DEPTH-1:0] live_reg;
  logic [UNDO_DEPTH-1:0] pend_reg;
  logic [UNDO_DEPTH*TAG_W-1:0] entry_tag_reg;
  logic [NSUB-1:0] read_valid_reg;
  logic [NSUB*TAG_W-1:0] read_tag_reg;
  logic [NSUB-1:0] land_valid_reg;
  logic [NSUB*TAG_W-1:0] land_tag_reg;
  logic saved_q;
  logic copy_live;

  assign open_reg = u_undo.open_reg;
  assign reserved_reg = u_undo.reserved_reg;
  assign room_reg = u_undo.room_reg;
  assign live_reg = u_undo.live_reg;
  assign pend_reg = u_undo.pend_reg;
  assign entry_tag_reg = u_undo.entry_tag_reg;
  assign read_valid_reg = u_undo.read_valid_reg;
  assign read_tag_reg = u_undo.read_tag_reg;
  assign land_valid_reg = u_undo.land_valid_reg;
  assign land_tag_reg = u_undo.land_tag_reg;
  assign saved_q = u_undo.u_save_props.saved_q;
  assign copy_live = u_undo.u_save_props.copy_live;

  logic aux_open;
  logic aux_reserved;
  logic aux_used;
  logic aux_owned;
  logic aux_watch;
  logic aux_pending;

  always @* begin
    logic [CNT_W-1:0] used;
    logic [CNT_W-1:0] booked;
    aux_open = open_q == open_reg;
    aux_reserved = 1'b1;
    aux_used = 1'b1;
    aux_owned = (live_reg & pend_reg) == '0;
    aux_pending = 1'b1;
    for (int s = 0; s < NSUB; s++) begin
      used = '0;
      for (int i = 0; i < SUB_DEPTH; i++) begin
        used = used + CNT_W'(live_reg[s*SUB_DEPTH+i] || pend_reg[s*SUB_DEPTH+i]);
      end
      for (int t = 0; t < NSLOT; t++) begin
        used = used + CNT_W'(reserved_reg[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W]);
        booked = CNT_W'(left_q[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W]) +
            CNT_W'(read_valid_reg[s] && read_tag_reg[s*TAG_W+:TAG_W] == TAG_W'(t)) +
            CNT_W'(land_valid_reg[s] && land_tag_reg[s*TAG_W+:TAG_W] == TAG_W'(t));
        if (open_reg[t] ? CNT_W'(reserved_reg[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W]) != booked :
            reserved_reg[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W] != '0 ||
            left_q[(t*NSUB+s)*UNDO_CNT_W+:UNDO_CNT_W] != '0) begin
          aux_reserved = 1'b0;
        end
      end
      if (used > CNT_W'(SUB_DEPTH) || ((!rb_busy || rb_done) &&
          used + CNT_W'(room_reg[s*UNDO_CNT_W+:UNDO_CNT_W]) > CNT_W'(SUB_DEPTH))) begin
        aux_used = 1'b0;
      end
    end
    for (int e = 0; e < UNDO_DEPTH; e++) begin
      if (live_reg[e] && !open_reg[entry_tag_reg[e*TAG_W+:TAG_W]]) begin
        aux_owned = 1'b0;
      end
      if (pend_reg[e] && open_q[entry_tag_reg[e*TAG_W+:TAG_W]] &&
          !late_q[entry_tag_reg[e*TAG_W+:TAG_W]]) begin
        aux_pending = 1'b0;
      end
    end
    aux_watch = !open_q[watch_save_tag] ||
        (watch_done_q[watch_save_tag] == saved_q && (saved_q || !copy_live));

    if (rst_n && !start) begin
      a_aux_open : assert (aux_open);
      a_aux_reserved : assert (aux_reserved);
      a_aux_used : assert (aux_used);
      a_aux_owned : assert (aux_owned);
      a_aux_watch : assert (aux_watch);
      a_aux_pending : assert (aux_pending);
    end
  end

endmodule
