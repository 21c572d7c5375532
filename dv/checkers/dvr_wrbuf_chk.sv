module dvr_wrbuf_chk #(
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
    wr_req,
    wr_bank,
    wr_age,
    wr_accept,
    ld_push,
    ld_tag,
    ld_group,
    ld_last,
    ld_bank,
    ld_row,
    ld_be,
    ld_data,
    tb_free,
    tb_valid,
    tb_alloc,
    tb_tag,
    tb_group,
    tb_last,
    head_tag,
    tb_clear,
    tb_leave,
    tag_busy,
    bank_wr_en,
    wq_count_reg,
    wq_valid_reg,
    wq_tag_reg,
    wq_push,
    wq_push_row,
    wq_push_be,
    wq_push_data,
    wq_pop,
    tb_valid_reg,
    kill_arriving,
    kill_valid,
    kill_tag,
    kill_fault,
    kill_set,
    kill_group,
    kill_mask,
    kill_be,
    save_req,
    save_grant,
    restore_valid,
    restore_ready,
    bank_wr_row,
    bank_wr_be,
    restore_row,
    restore_be,
    wq_head,
    wq_save_reg,
    wq_granted_reg,
    wq_drop,
    land_valid_reg,
    land_tag_reg
);
  `include "dvr_defs.vh"

  localparam integer WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer NQ = BANKS * WQ_DEPTH;
  localparam integer TB_CNT_W = $clog2(TB_DEPTH + 1);
  localparam integer WORD_BITS = 8 * LANE_BYTES;
  localparam integer WAIT_W = 8;

  input logic clk;
  input logic rst_n;
  input logic [NW-1:0] wr_req;
  input logic [NW*BANK_W-1:0] wr_bank;
  input logic [NW*TAG_W-1:0] wr_age;
  input logic [NW-1:0] wr_accept;
  input logic ld_push;
  input logic [TAG_W-1:0] ld_tag;
  input logic [GRP_W-1:0] ld_group;
  input logic ld_last;
  input logic [BANK_W-1:0] ld_bank;
  input logic [ROW_W-1:0] ld_row;
  input logic [LANE_BYTES-1:0] ld_be;
  input logic [WORD_BITS-1:0] ld_data;
  input logic [TB_CNT_W-1:0] tb_free;
  input logic [TB_DEPTH-1:0] tb_valid;
  input logic [TB_DEPTH-1:0] tb_alloc;
  input logic [TB_DEPTH*TAG_W-1:0] tb_tag;
  input logic [TB_DEPTH*GRP_W-1:0] tb_group;
  input logic [TB_DEPTH-1:0] tb_last;
  input logic [TAG_W-1:0] head_tag;
  input logic [TB_DEPTH-1:0] tb_clear;
  input logic [TB_DEPTH-1:0] tb_leave;
  input logic [NSLOT-1:0] tag_busy;
  input logic [BANKS-1:0] bank_wr_en;
  input logic [BANKS*WQ_CNT_W-1:0] wq_count_reg;
  input logic [NQ-1:0] wq_valid_reg;
  input logic [NQ*TAG_W-1:0] wq_tag_reg;
  input logic [BANKS-1:0] wq_push;
  input logic [BANKS*ROW_W-1:0] wq_push_row;
  input logic [BANKS*LANE_BYTES-1:0] wq_push_be;
  input logic [BANKS*WORD_BITS-1:0] wq_push_data;
  input logic [BANKS-1:0] wq_pop;
  input logic [TB_DEPTH-1:0] tb_valid_reg;
  input logic kill_arriving;
  input logic kill_valid;
  input logic [TAG_W-1:0] kill_tag;
  input logic kill_fault;
  input logic [NSLOT-1:0] kill_set;
  input logic [GRP_W-1:0] kill_group;
  input logic [GRP_W-1:0] kill_mask;  // J to the group of its field
  input logic [LANE_BYTES-1:0] kill_be;
  input logic [BANKS-1:0] save_req;
  input logic [BANKS-1:0] save_grant;
  input logic [BANKS-1:0] restore_valid;
  input logic [BANKS-1:0] restore_ready;
  input logic [BANKS*ROW_W-1:0] bank_wr_row;
  input logic [BANKS*LANE_BYTES-1:0] bank_wr_be;
  input logic [BANKS*ROW_W-1:0] restore_row;
  input logic [BANKS*LANE_BYTES-1:0] restore_be;
  input logic [BANKS*(BANK_W+$clog2(WQ_DEPTH))-1:0] wq_head;
  input logic [NQ-1:0] wq_save_reg;
  input logic [BANKS-1:0] wq_granted_reg;
  input logic [NQ-1:0] wq_drop;
  input logic [BANKS-1:0] land_valid_reg;
  input logic [BANKS*TAG_W-1:0] land_tag_reg;

  // A kill drops a tag of kill_set, except the faulting tag's groups up to
  // kill_group, and a fault trims the faulting tag's kill_group entries.
  // Both compare the group inside its field, so a segment destination keeps
  // the groups below the fault in every field.
  function automatic logic kill_drops(logic [TAG_W-1:0] tag, logic [GRP_W-1:0] group);
    return kill_valid && kill_set[tag] &&
        !(kill_fault && tag == kill_tag && (group & kill_mask) <= kill_group);
  endfunction

  function automatic logic kill_trims(logic [TAG_W-1:0] tag, logic [GRP_W-1:0] group);
    return kill_valid && kill_fault && tag == kill_tag && (group & kill_mask) == kill_group;
  endfunction

  // A function body reads its signals unsampled in an assertion, so the
  // properties use this wire instead of calling kill_drops.
  logic ld_dropped;
  assign ld_dropped = kill_drops(ld_tag, ld_group);

  // Queue state of the previous cycle
  logic [NQ-1:0] wq_valid_q;
  logic [NQ-1:0] wq_save_q;

  always_ff @(posedge clk) begin
    wq_valid_q <= rst_n ? wq_valid_reg : '0;
    wq_save_q  <= wq_save_reg;
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> wr_accept == '0 && tb_leave == '0 && tb_free == '0 &&
                   bank_wr_en == '0);

  // REQUESTS
  a_push_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) ld_push |-> tb_free != '0);

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) ld_push && !ld_dropped |-> $onehot(
      tb_alloc
  ) && (tb_alloc & tb_valid_reg) == '0);

  a_alloc_only_on_push :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
                   !ld_push || ld_dropped |-> tb_alloc == '0);

  for (genvar p = 0; p < NW; p++) begin : g_port
    a_wr_accept_asked :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) wr_accept[p] |-> wr_req[p]);
  end

  // The flag of an entry is a flop of the previous cycle's state, so it can
  // only name an entry that was held then and stayed, or was written then.
  for (genvar e = 0; e < TB_DEPTH; e++) begin : g_flag
    env_clear_held :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tb_clear[e] |-> $past(
        tb_alloc[e] || (tb_valid_reg[e] && !tb_leave[e])
    ));
  end

  // TRANSFER BUFFER SHADOW
  // Each entry as seen at the load push, with its arrival number.
  logic [TB_DEPTH-1:0] shadow_valid;
  logic [TAG_W-1:0] shadow_tag[TB_DEPTH];
  logic [GRP_W-1:0] shadow_group[TB_DEPTH];
  logic shadow_last[TB_DEPTH];
  logic [BANK_W-1:0] shadow_bank[TB_DEPTH];
  logic [ROW_W-1:0] shadow_row[TB_DEPTH];
  logic [LANE_BYTES-1:0] shadow_be[TB_DEPTH];
  logic [WORD_BITS-1:0] shadow_data[TB_DEPTH];
  longint unsigned shadow_seq[TB_DEPTH];
  longint unsigned arrivals;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      arrivals <= 0;
    end else begin
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (tb_leave[i] || kill_drops(shadow_tag[i], shadow_group[i])) shadow_valid[i] <= 1'b0;
        if (kill_trims(shadow_tag[i], shadow_group[i])) shadow_be[i] <= shadow_be[i] & ~kill_be;
        if (tb_alloc[i]) begin
          shadow_valid[i] <= 1'b1;
          shadow_tag[i]   <= ld_tag;
          shadow_group[i] <= ld_group;
          shadow_last[i]  <= ld_last;
          shadow_bank[i]  <= ld_bank;
          shadow_row[i]   <= ld_row;
          shadow_be[i]    <= ld_be & ~(kill_trims(ld_tag, ld_group) ? kill_be : '0);
          shadow_data[i]  <= ld_data;
          shadow_seq[i]   <= arrivals;
        end
      end
      if (|tb_alloc) arrivals <= arrivals + 1;
    end
  end

  // ELIGIBILITY AND RANK
  // An entry is eligible with its flag set, not dropped now and no earlier
  // return of its tag and group held without its flag. A bank's nominee is
  // taken from the eligible entries of the previous cycle that did not
  // leave then, and none leaves while a kill comes in.
  logic [TB_DEPTH-1:0] eligible;
  logic [TB_DEPTH-1:0] stays_eligible;  // eligible and not leaving
  logic [TB_DEPTH-1:0] stays_eligible_q;
  logic [TB_DEPTH-1:0] goes_first;  // no entry that stays eligible goes before it in its bank
  logic [TB_DEPTH-1:0] goes_first_q;
  logic [TAG_W-1:0] rank[TB_DEPTH];
  logic [BANKS-1:0] bank_room;
  logic [BANKS-1:0] bank_wanted;  // the bank has a nominee this cycle
  logic kill_hold;

  assign kill_hold = kill_arriving || kill_valid;

  always_comb begin
    for (int i = 0; i < TB_DEPTH; i++) begin
      rank[i] = shadow_tag[i] - head_tag;
      eligible[i] = shadow_valid[i] && tb_clear[i] && !kill_drops(shadow_tag[i], shadow_group[i]);
      for (int j = 0; j < TB_DEPTH; j++) begin
        if (shadow_valid[j] && !tb_clear[j] && shadow_tag[j] == shadow_tag[i] &&
            shadow_group[j] == shadow_group[i] && shadow_seq[j] < shadow_seq[i]) begin
          eligible[i] = 1'b0;
        end
      end
      stays_eligible[i] = eligible[i] && !tb_leave[i];
    end
    for (int i = 0; i < TB_DEPTH; i++) begin
      goes_first[i] = 1'b1;
      for (int j = 0; j < TB_DEPTH; j++) begin
        if (j != i && stays_eligible[j] && shadow_bank[j] == shadow_bank[i] &&
            (rank[j] < rank[i] || (rank[j] == rank[i] && shadow_seq[j] < shadow_seq[i]))) begin
          goes_first[i] = 1'b0;
        end
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_room[b]   = wq_count_reg[b*WQ_CNT_W+:WQ_CNT_W] < WQ_DEPTH;
      bank_wanted[b] = 1'b0;
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (stays_eligible_q[i] && shadow_bank[i] == BANK_W'(b) && !kill_hold) begin
          bank_wanted[b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    stays_eligible_q <= rst_n ? stays_eligible : '0;
    goes_first_q <= goes_first;
  end

  // BANK QUEUES
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [WQ_CNT_W-1:0] count;
    int held;
    int accepts;

    assign count = wq_count_reg[b*WQ_CNT_W+:WQ_CNT_W];
    assign held  = $countones(wq_valid_reg[b*WQ_DEPTH+:WQ_DEPTH]);

    always_comb begin
      accepts = 0;
      for (int p = 0; p < NW; p++) begin
        if (wr_accept[p] && wr_bank[p*BANK_W+:BANK_W] == b) accepts++;
      end
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (tb_leave[i] && shadow_bank[i] == b) accepts++;
      end
    end

    a_one_accept :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) accepts <= 1);

    a_push_is_accept :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) wq_push[b] == (accepts != 0));

    a_no_overflow :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) wq_push[b] |-> count < WQ_DEPTH);

    a_no_underflow :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) wq_pop[b] |-> count != 0);

    a_count_range :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) count <= WQ_DEPTH);

    a_valid_within_count :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) held <= count);

    // SAVES AND RESTORES
    logic [BANK_W+$clog2(WQ_DEPTH)-1:0] head;
    logic [BANK_W+$clog2(WQ_DEPTH)-1:0] next;  // the head of the next cycle
    logic head_valid;
    logic head_waits;  // the head needs a save not yet granted
    logic restore_take;
    logic save_lost_q;  // the save asked for in the previous cycle was not granted
    logic head_known;  // the head was in the queue with its save flag a cycle ago

    assign head = wq_head[b*(BANK_W+$clog2(WQ_DEPTH))+:BANK_W+$clog2(WQ_DEPTH)];
    assign next = wq_pop[b] ? {head[BANK_W+$clog2(WQ_DEPTH)-1:$clog2(WQ_DEPTH)],
                               head[$clog2(WQ_DEPTH)-1:0] + 1'b1} : head;
    assign head_valid = count != 0 && wq_valid_reg[head];
    assign head_waits = head_valid && wq_save_reg[head] && !wq_granted_reg[b] && !wq_drop[head];
    assign restore_take = restore_valid[b] && restore_ready[b];
    assign head_known = wq_valid_q[head] && wq_save_q[head];

    always_ff @(posedge clk) save_lost_q <= save_req[b] && !save_grant[b];

    env_grant_asked :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) save_grant[b] |-> save_req[b]);

    // The save is asked for by the entry that is the head in the next cycle
    a_save_asked_ahead :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        save_req[b] |-> wq_valid_reg[next] && wq_save_reg[next] && !wq_drop[next]);

    // A head never waits for its own save unless that save lost its bank
    // or the sub-log turn in the previous cycle, or it came in then, so a run
    // of first writes to one bank writes one per cycle.
    a_save_a_cycle_ahead :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        head_waits && head_known |-> save_lost_q);

    // The write of a granted save is its bank's next write, never a restore
    a_granted_head_writes :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        save_grant[b] |=> wq_granted_reg[b] && head_valid && !restore_valid[b] &&
        bank_wr_en[b] == !wq_drop[head] && wq_pop[b]);

    a_restore_taken :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) restore_valid[b] |-> restore_ready[b]);

    a_waiting_head_holds :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        head_waits |-> !wq_pop[b] && bank_wr_en[b] == restore_take);

    a_restore_first :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        restore_take |-> bank_wr_en[b] && (!wq_pop[b] || !head_valid || wq_drop[head]) &&
        bank_wr_row[b*ROW_W+:ROW_W] == restore_row[b*ROW_W+:ROW_W] &&
        bank_wr_be[b*LANE_BYTES+:LANE_BYTES] == restore_be[b*LANE_BYTES+:LANE_BYTES]);

    a_dropped_head_silent :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        count != 0 && (!wq_valid_reg[head] || wq_drop[head]) |->
        wq_pop[b] && bank_wr_en[b] == restore_take);

    // A return eligible in the previous cycle never waits behind a blocked
    // one: its bank takes a write whenever the queue has room and no kill
    // comes in.
    a_clear_not_held :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        bank_wanted[b] && bank_room[b] |-> wq_push[b]);
  end

  // LEAVING ENTRIES
  logic [TB_DEPTH-1:0] leave_order_ok;
  logic [TB_DEPTH-1:0] leave_oldest_ok;
  logic [TB_DEPTH-1:0] leave_port_ok;
  logic [TB_DEPTH-1:0] leave_payload_ok;

  always_comb begin
    for (int i = 0; i < TB_DEPTH; i++) begin
      leave_order_ok[i]  = 1'b1;
      leave_oldest_ok[i] = stays_eligible_q[i] && goes_first_q[i];
      leave_port_ok[i]   = 1'b1;
      for (int j = 0; j < TB_DEPTH; j++) begin
        if (shadow_valid[j] && shadow_tag[j] == shadow_tag[i] &&
            shadow_group[j] == shadow_group[i] && shadow_seq[j] < shadow_seq[i]) begin
          leave_order_ok[i] = 1'b0;
        end
      end
      for (int p = 0; p < NW; p++) begin
        if (wr_req[p] && wr_bank[p*BANK_W+:BANK_W] == shadow_bank[i] &&
            wr_age[p*TAG_W+:TAG_W] <= rank[i]) begin
          leave_port_ok[i] = 1'b0;
        end
      end
      leave_payload_ok[i] = wq_push[shadow_bank[i]] &&
          wq_push_row[shadow_bank[i]*ROW_W+:ROW_W] == shadow_row[i] &&
          wq_push_be[shadow_bank[i]*LANE_BYTES+:LANE_BYTES] == shadow_be[i] &&
          wq_push_data[shadow_bank[i]*WORD_BITS+:WORD_BITS] == shadow_data[i];
    end
  end

  // PORT PICK
  // A port request refused while its queue has room lost the bank to an
  // accepted write of an older instruction, or of the same one from a lower
  // port, or to a buffer return of an older instruction.
  logic [NW-1:0] port_beaten;

  always_comb begin
    for (int p = 0; p < NW; p++) begin
      logic [BANK_W-1:0] bank;
      logic [TAG_W-1:0] age;
      bank = wr_bank[p*BANK_W+:BANK_W];
      age = wr_age[p*TAG_W+:TAG_W];
      port_beaten[p] = !bank_room[bank];
      for (int q = 0; q < NW; q++) begin
        if (q != p && wr_accept[q] && wr_bank[q*BANK_W+:BANK_W] == bank &&
            (wr_age[q*TAG_W+:TAG_W] < age || (wr_age[q*TAG_W+:TAG_W] == age && q < p))) begin
          port_beaten[p] = 1'b1;
        end
      end
      for (int i = 0; i < TB_DEPTH; i++) begin
        if (tb_leave[i] && shadow_bank[i] == bank && rank[i] < age) port_beaten[p] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NW; p++) begin : g_port_pick
    a_port_loser_beaten :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        wr_req[p] && !wr_accept[p] |-> port_beaten[p]);
  end

  // OLDEST TAG WAIT
  // Cycles an entry of rank 0, eligible a cycle before, has found its bank
  // free of write ports with room in the queue and no kill coming in, and
  // still not left. Only returns of the same tag that arrived earlier can go
  // first, so the count stays below TB_DEPTH.
  logic [WAIT_W-1:0] oldest_wait[TB_DEPTH];
  logic [TB_DEPTH-1:0] oldest_passed;

  always_comb begin
    for (int i = 0; i < TB_DEPTH; i++) begin
      logic port_took;
      port_took = 1'b0;
      for (int p = 0; p < NW; p++) begin
        if (wr_accept[p] && wr_bank[p*BANK_W+:BANK_W] == shadow_bank[i]) port_took = 1'b1;
      end
      oldest_passed[i] = stays_eligible_q[i] && rank[i] == '0 && !tb_leave[i] && !port_took &&
          bank_room[shadow_bank[i]] && !kill_hold;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TB_DEPTH; i++) begin
      if (!rst_n || !stays_eligible_q[i] || rank[i] != '0 || tb_leave[i]) begin
        oldest_wait[i] <= '0;
      end else if (oldest_passed[i] && oldest_wait[i] != '1) begin
        oldest_wait[i] <= oldest_wait[i] + 1'b1;
      end
    end
  end

  for (genvar e = 0; e < TB_DEPTH; e++) begin : g_entry
    a_fields :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        shadow_valid[e] |-> tb_tag[e*TAG_W+:TAG_W] == shadow_tag[e] &&
        tb_group[e*GRP_W+:GRP_W] == shadow_group[e] && tb_last[e] == shadow_last[e]);

    a_leave_held :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tb_leave[e] |-> shadow_valid[e]);

    a_leave_flagged :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        tb_leave[e] |-> stays_eligible_q[e] && !kill_hold);

    a_arrival_order :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tb_leave[e] |-> leave_order_ok[e]);

    a_leave_oldest :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tb_leave[e] |-> leave_oldest_ok[e]);

    a_leave_after_ports :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tb_leave[e] |-> leave_port_ok[e]);

    a_leave_payload :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tb_leave[e] |-> leave_payload_ok[e]);

    a_oldest_wait :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) oldest_wait[e] < TB_DEPTH);
  end

  // COUNTS AND TAGS
  logic [TB_CNT_W-1:0] free_expected;
  logic [NSLOT-1:0] busy_expected;

  always_comb begin
    free_expected = TB_CNT_W'(TB_DEPTH - $countones(shadow_valid));
    busy_expected = '0;
    for (int e = 0; e < NQ; e++) begin
      if (wq_valid_reg[e]) busy_expected[wq_tag_reg[e*TAG_W+:TAG_W]] = 1'b1;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (land_valid_reg[b]) busy_expected[land_tag_reg[b*TAG_W+:TAG_W]] = 1'b1;
    end
    for (int i = 0; i < TB_DEPTH; i++) begin
      if (shadow_valid[i]) busy_expected[shadow_tag[i]] = 1'b1;
    end
  end

  a_shadow_valid :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      tb_valid_reg == shadow_valid && tb_valid == shadow_valid);

  a_free_count :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tb_free == free_expected);

  a_tag_busy :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tag_busy == busy_expected);

endmodule

bind dvr_wrbuf dvr_wrbuf_chk #(
    .VLEN(VLEN),
    .LANES(LANES),
    .BANKS(BANKS),
    .ELEN(ELEN),
    .NR(NR),
    .NW(NW),
    .UNDO_DEPTH(UNDO_DEPTH),
    .NREGS(NREGS)
) u_chk (.*);
