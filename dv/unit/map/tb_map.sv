module tb #(
    parameter int VLEN = 256,
    parameter int LANES = 2,
    parameter int BANKS = 4,
    parameter int ELEN = 64,
    parameter int NR = 5,
    parameter int NW = 2,
    parameter int UNDO_DEPTH = 32,
    parameter int NREGS = 32
);

  // GEOMETRY
  localparam int DLEN = 64 * LANES;
  localparam int WPR = VLEN / DLEN;
  localparam int NGRP = 8 * WPR;
  localparam int NWORD = NREGS * WPR;
  localparam int ROWS = NWORD / BANKS;
  localparam int REG_W = $clog2(NREGS);
  localparam int GRP_W = $clog2(NGRP);
  localparam int WORD_W = $clog2(NWORD);
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int WATCHDOG = NREGS * NGRP + 100;

  logic clk = 1'b0;
  logic [REG_W-1:0] base_reg;
  logic [GRP_W-1:0] group;
  logic [WORD_W-1:0] word;
  logic [BANK_W-1:0] bank;
  logic [ROW_W-1:0] row;

  int errors = 0;
  int bank_of[NREGS][NGRP];
  int row_of[NREGS][NGRP];

  always #5 clk = ~clk;

  dvr_map #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) dut (
      .base_reg(base_reg),
      .group(group),
      .word(word),
      .bank(bank),
      .row(row)
  );

  // REFERENCE
  function automatic int ref_skew(int r);
    int ratio = (BANKS > WPR) ? BANKS / WPR : 1;
    int value = r / ratio;
    int sum = 0;
    while (value > 0) begin
      sum += value % BANKS;
      value /= BANKS;
    end
    return sum % BANKS;
  endfunction

  function automatic void ref_map(input int base, input int grp, output int ref_word,
                                  output int ref_bank, output int ref_row);
    int holder = (base + grp / WPR) % NREGS;
    ref_word = (base * WPR + grp) % NWORD;
    ref_row  = ref_word / BANKS;
    ref_bank = (ref_word + ref_skew(holder)) % BANKS;
  endfunction

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired after %0d cycles", WATCHDOG);
    $fatal(1, "tb_map timed out");
  end

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endtask

  // EVERY REGISTER AND GROUP
  task automatic sweep();
    int exp_word, exp_bank, exp_row;
    for (int r = 0; r < NREGS; r++) begin
      for (int j = 0; j < NGRP; j++) begin
        base_reg = REG_W'(r);
        group = GRP_W'(j);
        #1;
        ref_map(r, j, exp_word, exp_bank, exp_row);
        if (int'(word) != exp_word || int'(bank) != exp_bank || int'(row) != exp_row) begin
          fail($sformatf(
               "v%0d group %0d: word %0d bank %0d row %0d, expected %0d %0d %0d",
               r,
               j,
               word,
               bank,
               row,
               exp_word,
               exp_bank,
               exp_row
               ));
        end
        bank_of[r][j] = int'(bank);
        row_of[r][j]  = int'(row);
        @(posedge clk);
      end
    end
  endtask

  // ONE TO ONE AND RANGE
  task automatic check_unique();
    int owner[int];
    for (int r = 0; r < NREGS; r++) begin
      for (int g = 0; g < WPR; g++) begin
        int slot = row_of[r][g] * BANKS + bank_of[r][g];
        if (bank_of[r][g] >= BANKS || row_of[r][g] >= ROWS) begin
          fail($sformatf(
               "v%0d group %0d: bank %0d row %0d out of range", r, g, bank_of[r][g], row_of[r][g]));
        end
        if (owner.exists(slot)) begin
          fail($sformatf(
               "v%0d group %0d shares bank %0d row %0d with word %0d",
               r,
               g,
               bank_of[r][g],
               row_of[r][g],
               owner[slot]
               ));
        end else begin
          owner[slot] = r * WPR + g;
        end
      end
    end
    if (owner.num() != NWORD) fail($sformatf("%0d of %0d words mapped", owner.num(), NWORD));
  endtask

  // V0, V8, V16 AND V24
  task automatic check_quad();
    if (BANKS < 4 || NREGS < 32) return;
    for (int j = 0; j < NGRP; j++) begin
      for (int x = 0; x < 4; x++) begin
        for (int y = x + 1; y < 4; y++) begin
          if (bank_of[8*x][j] == bank_of[8*y][j]) begin
            fail($sformatf(
                 "group %0d of v%0d and v%0d both in bank %0d", j, 8 * x, 8 * y, bank_of[8*x][j]));
          end
        end
      end
    end
  endtask

  // REGISTER STRIDES
  task automatic check_strides();
    int stride;
    for (int k = 0; k < 4; k++) begin
      stride = 1 << k;
      for (int r = 0; r + 3 * stride < NREGS; r++) begin
        for (int g = 0; g < WPR; g++) begin
          if (bank_of[r][g] == bank_of[r+stride][g] &&
              bank_of[r][g] == bank_of[r+2*stride][g] &&
              bank_of[r][g] == bank_of[r+3*stride][g]) begin
            fail($sformatf(
                 "stride %0d from v%0d group %0d: all four in bank %0d", stride, r, g, bank_of[r][g]
                 ));
          end
        end
      end
    end
  endtask

  // SEGMENT FIELDS
  // Group g of field f of a segment operand at R is J = f x GPF + g, with
  // GPF = M x WPR for M registers a field, and must map where group g of the
  // register group at R + f x M lies.
  task automatic check_fields();
    int checked = 0;
    for (int m = 1; m <= 8; m *= 2) begin
      for (int nf = 2; nf * m <= 8; nf++) begin
        for (int r = 0; r + nf * m <= NREGS; r += m) begin
          for (int f = 0; f < nf; f++) begin
            for (int g = 0; g < m * WPR; g++) begin
              int j = f * m * WPR + g;
              int field_reg = r + f * m;
              if (bank_of[r][j] != bank_of[field_reg][g] || row_of[r][j] != row_of[field_reg][g]) begin
                fail($sformatf(
                     "nf %0d, %0d registers a field, v%0d field %0d group %0d: J %0d at bank %0d row %0d, field at bank %0d row %0d",
                     nf, m, r, f, g, j, bank_of[r][j], row_of[r][j], bank_of[field_reg][g],
                     row_of[field_reg][g]));
              end
              checked++;
            end
          end
        end
      end
    end
    if (checked == 0) fail("no segment field checked");
    $display("segment field groups checked: %0d", checked);
  endtask

  // SAME-BANK NEIGHBOURS
  // Inside an aligned group of eight registers, the last group of one register and the
  // first of the next can share a bank.
  task automatic list_pairs();
    int pairs = 0;
    for (int r = 0; r + 1 < NREGS; r++) begin
      if ((r + 1) % 8 != 0 && bank_of[r][WPR-1] == bank_of[r+1][0]) begin
        $display("same-bank pair: base v%0d G %0d/%0d (v%0d/v%0d) bank %0d", r - r % 8,
                 (r % 8) * WPR + WPR - 1, (r % 8 + 1) * WPR, r, r + 1, bank_of[r][WPR-1]);
        pairs++;
      end
    end
    $display("same-bank pairs: %0d (VLEN %0d LANES %0d BANKS %0d)", pairs, VLEN, LANES, BANKS);
  endtask

  initial begin
    sweep();
    check_unique();
    check_quad();
    check_strides();
    check_fields();
    list_pairs();
    if (errors != 0) begin
      $error("%0d mismatches", errors);
      $fatal(1, "tb_map failed");
    end
    $display("checked %0d at %0t", NREGS * NGRP, $time);
    $display("PASS map");
    $finish;
  end

endmodule
