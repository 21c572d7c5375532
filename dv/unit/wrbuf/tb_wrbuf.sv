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

  localparam int CYCLES = 40000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int MAX_ERRORS = 10;
  localparam int TB_CNT_W = $clog2(TB_DEPTH + 1);
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int NREQ = NW + 1;
  localparam int MIN_HITS = 20;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic [NW-1:0] wr_req;
  logic [NW*TAG_W-1:0] wr_tag;
  logic [NW*BANK_W-1:0] wr_bank;
  logic [NW*ROW_W-1:0] wr_row;
  logic [NW*TAG_W-1:0] wr_age;
  logic [NW*8-1:0] wr_be;
  logic [NW*64-1:0] wr_data;
  logic [NW-1:0] wr_accept;
  logic ld_push;
  logic [TAG_W-1:0] ld_tag;
  logic [GRP_W-1:0] ld_group;
  logic ld_last;
  logic [BANK_W-1:0] ld_bank;
  logic [ROW_W-1:0] ld_row;
  logic [7:0] ld_be;
  logic [63:0] ld_data;
  logic [TB_CNT_W-1:0] tb_free;
  logic tb_cand_valid;
  logic [TAG_W-1:0] tb_cand_tag;
  logic [GRP_W-1:0] tb_cand_group;
  logic tb_cand_last;
  logic [TAG_W-1:0] head_tag;
  logic tb_cand_ok;
  logic [TAG_W-1:0] tb_cand_age;
  logic tb_accept;
  logic [NSLOT-1:0] tag_busy;
  logic [BANKS-1:0] bank_wr_en;
  logic [BANKS*ROW_W-1:0] bank_wr_row;
  logic [BANKS*64-1:0] bank_wr_data;
  logic [BANKS*8-1:0] bank_wr_be;
  logic [BANKS*ROW_W-1:0] byp_row;
  logic [BANKS*64-1:0] byp_data;
  logic [BANKS*8-1:0] byp_be;

  always #5 clk = ~clk;

  dvr_wrbuf #(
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
      .wr_req(wr_req),
      .wr_tag(wr_tag),
      .wr_bank(wr_bank),
      .wr_row(wr_row),
      .wr_age(wr_age),
      .wr_be(wr_be),
      .wr_data(wr_data),
      .wr_accept(wr_accept),
      .ld_push(ld_push),
      .ld_tag(ld_tag),
      .ld_group(ld_group),
      .ld_last(ld_last),
      .ld_bank(ld_bank),
      .ld_row(ld_row),
      .ld_be(ld_be),
      .ld_data(ld_data),
      .tb_free(tb_free),
      .tb_cand_valid(tb_cand_valid),
      .tb_cand_tag(tb_cand_tag),
      .tb_cand_group(tb_cand_group),
      .tb_cand_last(tb_cand_last),
      .head_tag(head_tag),
      .tb_cand_ok(tb_cand_ok),
      .tb_cand_age(tb_cand_age),
      .tb_accept(tb_accept),
      .tag_busy(tag_busy),
      .bank_wr_en(bank_wr_en),
      .bank_wr_row(bank_wr_row),
      .bank_wr_data(bank_wr_data),
      .bank_wr_be(bank_wr_be),
      .byp_row(byp_row),
      .byp_data(byp_data),
      .byp_be(byp_be)
  );

  // HEAD STALLS
  // Heads never wait in this unit, so a queue holds at most one entry. The
  // test holds heads back by forcing the pop, so that the queues fill and the
  // room check and the multi-entry overlay are reached.
  logic [BANKS-1:0] stall_mask;
  logic [BANKS-1:0] stalled_pop;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      stalled_pop[b] = u_dut.wq_count_reg[b*WQ_CNT_W+:WQ_CNT_W] != 0 && !stall_mask[b];
    end
  end

  // MODEL
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [ROW_W-1:0] row;
    logic [7:0] be;
    logic [63:0] data;
  } queue_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GRP_W-1:0] group;
    logic last;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [7:0] be;
    logic [63:0] data;
  } buffer_entry_t;

  queue_entry_t model_queue[BANKS][$];
  buffer_entry_t model_buffer[$];  // arrival order

  function automatic int rank(input logic [TAG_W-1:0] tag);
    return int'(TAG_W'(tag - head_tag));
  endfunction

  // Earliest arrival among the entries of the lowest rank, -1 when empty
  function automatic int model_cand();
    int best = -1;
    for (int i = 0; i < model_buffer.size(); i++) begin
      if (best < 0 || rank(model_buffer[i].tag) < rank(model_buffer[best].tag)) best = i;
    end
    return best;
  endfunction

  // STIMULUS KNOBS
  int phase_left;
  int wr_pct;
  int bank_span;
  int ld_pct;
  int ok_pct;
  int stall_pct;
  int reset_left;
  int tag_span;

  function automatic logic [BANK_W-1:0] pick_bank();
    return BANK_W'($urandom_range(bank_span - 1));
  endfunction

  // A few hot rows give bypass hits, the rest spread over the bank
  function automatic logic [ROW_W-1:0] pick_row();
    if ($urandom_range(9) < 8) return ROW_W'($urandom_range(2));
    return ROW_W'($urandom);
  endfunction

  function automatic logic [7:0] pick_be();
    int kind = $urandom_range(3);
    case (kind)
      0: return 8'hff;
      1: return 8'h00;
      default: return 8'($urandom);
    endcase
  endfunction

  // CHECKING
  int cycle = 0;
  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many mismatches");
  endtask

  // COVERAGE COUNTS
  int hit_port_accept = 0;
  int hit_buffer_accept = 0;
  int hit_room_refuse = 0;
  int hit_rank_refuse = 0;
  int hit_tie_refuse = 0;
  int hit_buffer_tie = 0;
  int hit_bypass_merge = 0;
  int hit_same_group = 0;
  int hit_tag_order = 0;
  int hit_buffer_full = 0;
  int hit_reset_busy = 0;
  int hit_stall = 0;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  initial begin
    logic [NREQ-1:0] exp_accept;
    logic [BANKS-1:0] exp_pop;
    logic [NSLOT-1:0] exp_busy;
    logic [63:0] exp_byp_data;
    logic [7:0] exp_byp_be;
    logic forced;
    int cand;
    int overrides;

    rst_n = 1'b0;
    head_tag = '0;
    stall_mask = '0;
    forced = 1'b0;
    phase_left = 0;
    reset_left = 3;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // New phase of traffic
      if (phase_left == 0) begin
        phase_left = $urandom_range(800, 200);
        wr_pct = $urandom_range(90, 10);
        bank_span = $urandom_range(BANKS, 1);
        ld_pct = $urandom_range(90, 10);
        ok_pct = $urandom_range(95, 20);
        tag_span = $urandom_range(8, 1);
        stall_pct = $urandom_range(1) != 0 ? $urandom_range(90, 30) : 0;
        if (stall_pct != 0 && !forced) begin
          force u_dut.wq_pop = stalled_pop;
          forced = 1'b1;
        end else if (stall_pct == 0 && forced) begin
          release u_dut.wq_pop;
          forced = 1'b0;
        end
      end
      phase_left--;

      // Reset in mid-traffic
      if (reset_left == 0 && $urandom_range(999) < 2) reset_left = $urandom_range(3, 1);
      rst_n = reset_left == 0;
      if (reset_left != 0) reset_left--;

      for (int b = 0; b < BANKS; b++) begin
        stall_mask[b] = $urandom_range(99) < stall_pct;
      end

      if ($urandom_range(99) < 3) head_tag = head_tag + 1'b1;

      // Write ports
      for (int p = 0; p < NW; p++) begin
        wr_req[p] = $urandom_range(99) < wr_pct;
        wr_tag[p*TAG_W+:TAG_W] = TAG_W'($urandom);
        wr_bank[p*BANK_W+:BANK_W] = pick_bank();
        wr_row[p*ROW_W+:ROW_W] = pick_row();
        wr_age[p*TAG_W+:TAG_W] = TAG_W'($urandom_range(tag_span - 1));
        wr_be[p*8+:8] = pick_be();
        wr_data[p*64+:64] = {$urandom, $urandom};
      end

      // Load returns, only into a free entry
      ld_push = rst_n && model_buffer.size() < TB_DEPTH && $urandom_range(99) < ld_pct;
      ld_tag = head_tag + TAG_W'($urandom_range(tag_span - 1));
      ld_group = GRP_W'($urandom_range(3));
      ld_last = 1'($urandom);
      ld_bank = pick_bank();
      ld_row = pick_row();
      ld_be = pick_be();
      ld_data = {$urandom, $urandom};

      // Hazard answer for the candidate, as the chain gives it
      cand = model_cand();
      tb_cand_ok = $urandom_range(99) < ok_pct;
      tb_cand_age = cand >= 0 ? TAG_W'(rank(model_buffer[cand].tag)) : TAG_W'($urandom);

      for (int b = 0; b < BANKS; b++) begin
        byp_row[b*ROW_W+:ROW_W] = pick_row();
      end

      #1;

      // Bank pick: lowest age, then lowest index, the buffer last
      exp_accept = '0;
      for (int b = 0; b < BANKS; b++) begin
        logic [NREQ-1:0] asks;
        int age[NREQ];
        int best;
        best = -1;
        for (int r = 0; r < NREQ; r++) begin
          if (r < NW) begin
            asks[r] = wr_req[r] && wr_bank[r*BANK_W+:BANK_W] == b;
            age[r]  = int'(wr_age[r*TAG_W+:TAG_W]);
          end else begin
            asks[r] = cand >= 0 && tb_cand_ok && model_buffer[cand].bank == b;
            age[r]  = int'(tb_cand_age);
          end
          if (asks[r] && (best < 0 || age[r] < age[best])) best = r;
        end
        if (best >= 0) begin
          for (int r = 0; r < NREQ; r++) begin
            if (asks[r] && r != best && age[r] == age[best]) begin
              if (r == NW) hit_buffer_tie++;
              else hit_tie_refuse++;
            end else if (asks[r] && r != best) begin
              hit_rank_refuse++;
            end
          end
          if (model_queue[b].size() < WQ_DEPTH) exp_accept[best] = rst_n;
          else hit_room_refuse++;
        end
      end

      for (int b = 0; b < BANKS; b++) begin
        exp_pop[b] = model_queue[b].size() != 0 && !(forced && stall_mask[b]);
        if (forced && stall_mask[b] && model_queue[b].size() != 0) hit_stall++;
      end

      // Compare
      if (wr_accept !== exp_accept[NW-1:0]) begin
        fail($sformatf("wr_accept %b, model %b", wr_accept, exp_accept[NW-1:0]));
      end
      if (tb_accept !== exp_accept[NW]) begin
        fail($sformatf("tb_accept %b, model %b", tb_accept, exp_accept[NW]));
      end
      if (tb_free !== (rst_n ? TB_CNT_W'(TB_DEPTH - model_buffer.size()) : '0)) begin
        fail($sformatf("tb_free %0d, model holds %0d", tb_free, model_buffer.size()));
      end
      if (tb_cand_valid !== (cand >= 0)) begin
        fail($sformatf("tb_cand_valid %b, model %0d entries", tb_cand_valid, model_buffer.size()));
      end else if (cand >= 0 && (tb_cand_tag !== model_buffer[cand].tag ||
                                 tb_cand_group !== model_buffer[cand].group ||
                                 tb_cand_last !== model_buffer[cand].last)) begin
        fail($sformatf(
             "candidate tag %0d group %0d last %b, model %0d %0d %b",
             tb_cand_tag,
             tb_cand_group,
             tb_cand_last,
             model_buffer[cand].tag,
             model_buffer[cand].group,
             model_buffer[cand].last
             ));
      end

      exp_busy = '0;
      for (int b = 0; b < BANKS; b++) begin
        for (int k = 0; k < model_queue[b].size(); k++) exp_busy[model_queue[b][k].tag] = 1'b1;
      end
      for (int i = 0; i < model_buffer.size(); i++) exp_busy[model_buffer[i].tag] = 1'b1;
      if (tag_busy !== exp_busy) fail($sformatf("tag_busy %b, model %b", tag_busy, exp_busy));

      for (int b = 0; b < BANKS; b++) begin
        if (bank_wr_en[b] !== (exp_pop[b] && rst_n)) begin
          fail($sformatf("bank %0d write enable %b, model %b", b, bank_wr_en[b], exp_pop[b]));
        end else if (exp_pop[b] && rst_n &&
                     (bank_wr_row[b*ROW_W+:ROW_W] !== model_queue[b][0].row ||
                      bank_wr_be[b*8+:8] !== model_queue[b][0].be ||
                      bank_wr_data[b*64+:64] !== model_queue[b][0].data)) begin
          fail($sformatf(
               "bank %0d write row %0d be %h data %h, model %0d %h %h",
               b,
               bank_wr_row[b*ROW_W+:ROW_W],
               bank_wr_be[b*8+:8],
               bank_wr_data[b*64+:64],
               model_queue[b][0].row,
               model_queue[b][0].be,
               model_queue[b][0].data
               ));
        end

        exp_byp_data = '0;
        exp_byp_be = '0;
        overrides = 0;
        for (int k = 0; k < model_queue[b].size(); k++) begin
          if (model_queue[b][k].row == byp_row[b*ROW_W+:ROW_W]) begin
            if ((exp_byp_be & model_queue[b][k].be) != 0) overrides++;
            for (int y = 0; y < 8; y++) begin
              if (model_queue[b][k].be[y]) begin
                exp_byp_data[y*8+:8] = model_queue[b][k].data[y*8+:8];
                exp_byp_be[y] = 1'b1;
              end
            end
          end
        end
        if (overrides != 0) hit_bypass_merge++;
        if (byp_be[b*8+:8] !== exp_byp_be || byp_data[b*64+:64] !== exp_byp_data) begin
          fail($sformatf(
               "bank %0d bypass row %0d be %h data %h, model %h %h",
               b,
               byp_row[b*ROW_W+:ROW_W],
               byp_be[b*8+:8],
               byp_data[b*64+:64],
               exp_byp_be,
               exp_byp_data
               ));
        end
      end

      // Coverage of the buffer order rules
      if (exp_accept[NW]) begin
        for (int i = 0; i < model_buffer.size(); i++) begin
          if (i != cand && model_buffer[i].tag == model_buffer[cand].tag &&
              model_buffer[i].group == model_buffer[cand].group) begin
            hit_same_group++;
          end
        end
        if (cand != 0) hit_tag_order++;
      end
      if (model_buffer.size() == TB_DEPTH) hit_buffer_full++;
      if (!rst_n && exp_busy != 0) hit_reset_busy++;
      hit_port_accept += $countones(exp_accept[NW-1:0]);
      if (exp_accept[NW]) hit_buffer_accept++;

      // Advance the model at the clock edge
      @(posedge clk);
      if (!rst_n) begin
        for (int b = 0; b < BANKS; b++) model_queue[b].delete();
        model_buffer.delete();
      end else begin
        for (int b = 0; b < BANKS; b++) begin
          if (exp_pop[b]) void'(model_queue[b].pop_front());
        end
        for (int r = 0; r < NREQ; r++) begin
          queue_entry_t entry;
          logic [BANK_W-1:0] bank;
          if (exp_accept[r]) begin
            if (r < NW) begin
              bank = wr_bank[r*BANK_W+:BANK_W];
              entry.tag = wr_tag[r*TAG_W+:TAG_W];
              entry.row = wr_row[r*ROW_W+:ROW_W];
              entry.be = wr_be[r*8+:8];
              entry.data = wr_data[r*64+:64];
            end else begin
              bank = model_buffer[cand].bank;
              entry.tag = model_buffer[cand].tag;
              entry.row = model_buffer[cand].row;
              entry.be = model_buffer[cand].be;
              entry.data = model_buffer[cand].data;
              model_buffer.delete(cand);
            end
            model_queue[bank].push_back(entry);
          end
        end
        if (ld_push) begin
          model_buffer.push_back('{ld_tag, ld_group, ld_last, ld_bank, ld_row, ld_be, ld_data});
        end
      end
    end

    $display("accepts: port %0d buffer %0d; refused: room %0d rank %0d tie %0d buffer tie %0d",
             hit_port_accept, hit_buffer_accept, hit_room_refuse, hit_rank_refuse, hit_tie_refuse,
             hit_buffer_tie);
    $display(
        "bypass merges %0d, same group %0d, tag order %0d, full %0d, reset busy %0d, stall %0d",
        hit_bypass_merge, hit_same_group, hit_tag_order, hit_buffer_full, hit_reset_busy,
        hit_stall);

    // Every rule must have been exercised
    if (hit_port_accept < MIN_HITS || hit_buffer_accept < MIN_HITS ||
        hit_room_refuse < MIN_HITS || hit_rank_refuse < MIN_HITS ||
        hit_tie_refuse < MIN_HITS && NW > 1 || hit_buffer_tie < MIN_HITS ||
        hit_bypass_merge < MIN_HITS || hit_same_group < MIN_HITS || hit_tag_order < MIN_HITS ||
        hit_buffer_full < MIN_HITS || hit_reset_busy < 3 || hit_stall < MIN_HITS) begin
      fail("a rule was not exercised enough");
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS wrbuf");
    $finish;
  end

endmodule
