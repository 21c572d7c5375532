module tb #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 64,
    parameter int VLEN = 256,
    parameter int LANES = 2,
    parameter int BANKS = 4,
    parameter int ELEN = 64,
    parameter int NR = 5,
    parameter int NW = 2,
    parameter int UNDO_DEPTH = 32,
    parameter int NREGS = 32
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int BYTES = WIDTH / 8;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 100;
  localparam bit USE_PAIR = (WIDTH == 64) && (DEPTH == 32);
  localparam bit USE_SMALL = (WIDTH == 64) && (DEPTH == 64);
  localparam bit USE_STACK = (WIDTH == 64) && (DEPTH >= 128) && (DEPTH % 128 == 0);

  logic clk = 1'b0;
  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;
  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic [BYTES-1:0] wr_be = '0;

  always #5 clk = ~clk;

  dvr_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_be(wr_be)
  );

  // IMPLEMENTATION PROBE
  // Each shape must elaborate the form the wrapper promises, so a wrong pick fails to build.
  wire [WIDTH-1:0] form_data;
  generate
    if (USE_PAIR) begin : g_expect_pair
      assign form_data = {
        dut.g_rf32.g_half[1].u_macro.rdata_out[31:0], dut.g_rf32.g_half[0].u_macro.rdata_out[31:0]
      };
    end else if (USE_SMALL) begin : g_expect_small
      assign form_data = dut.g_rf64.u_macro.rdata_out;
    end else if (USE_STACK) begin : g_expect_stack
      assign form_data = dut.g_rf128.data_mux;
      initial $display("%0d stacked macros", $size(dut.g_rf128.macro_data) / 64);
    end else begin : g_expect_flops
      assign form_data = dut.g_flops.rd_data_reg;
    end
  endgenerate

  // MODEL
  logic [WIDTH-1:0] model_data[int];
  logic [BYTES-1:0] model_known[int];
  logic [WIDTH-1:0] exp_data;
  logic [BYTES-1:0] exp_known = '0;
  int last_read = -1;

  int errors = 0;
  int compared = 0;
  int collisions = 0;
  int holds = 0;

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired after %0d cycles", WATCHDOG);
    $fatal(1, "tb_ram timed out");
  end

  function automatic logic [WIDTH-1:0] byte_mask(input logic [BYTES-1:0] be);
    logic [WIDTH-1:0] mask;
    for (int b = 0; b < BYTES; b++) mask[b*8+:8] = {8{be[b]}};
    return mask;
  endfunction

  // True when the write changes a byte that the model already knows at that row.
  function automatic bit changes_known(input int addr, input logic [WIDTH-1:0] data,
                                       input logic [BYTES-1:0] be);
    logic [WIDTH-1:0] mask;
    if (!model_known.exists(addr)) return 0;
    mask = byte_mask(be & model_known[addr]);
    return ((model_data[addr] ^ data) & mask) != '0;
  endfunction

  task automatic compare();
    logic [WIDTH-1:0] mask = byte_mask(exp_known);
    if (exp_known == '0) return;
    compared++;
    if (((rd_data ^ exp_data) & mask) != '0) begin
      errors++;
      if (errors <= 20) begin
        $error("row %0d: read %h, expected %h under mask %h", last_read, rd_data, exp_data, mask);
      end
    end
    if (form_data !== rd_data) begin
      errors++;
      if (errors <= 20) $error("probe %h differs from rd_data %h", form_data, rd_data);
    end
  endtask

  initial begin
    int cycle;
    int addr;
    logic [WIDTH-1:0] mask;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      compare();

      // STIMULUS
      rd_en   = ($urandom_range(99) < 60);
      wr_en   = ($urandom_range(99) < 70);
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      for (int w = 0; w < WIDTH; w += 32) wr_data[w+:32] = $urandom();
      case ($urandom_range(
          3
      ))
        0: wr_be = '1;
        1: wr_be = '0;
        default: for (int b = 0; b < BYTES; b++) wr_be[b] = $urandom_range(1);
      endcase
      if ($urandom_range(99) < 25) begin
        rd_en   = 1'b1;
        wr_en   = 1'b1;
        wr_addr = rd_addr;
      end

      // EXPECTED EFFECT OF THE NEXT EDGE
      if (rd_en) begin
        last_read = int'(rd_addr);
        exp_data  = model_data.exists(last_read) ? model_data[last_read] : '0;
        exp_known = model_known.exists(last_read) ? model_known[last_read] : '0;
        if (wr_en && wr_addr == rd_addr && changes_known(last_read, wr_data, wr_be)) begin
          collisions++;
        end
      end else if (wr_en && int'(wr_addr) == last_read && changes_known(
              last_read, wr_data, wr_be & exp_known
          )) begin
        holds++;
      end
      if (wr_en) begin
        addr = int'(wr_addr);
        if (!model_known.exists(addr)) begin
          model_known[addr] = '0;
          model_data[addr]  = '0;
        end
        mask = byte_mask(wr_be);
        model_data[addr] = (model_data[addr] & ~mask) | (wr_data & mask);
        model_known[addr] |= wr_be;
      end
    end

    $display("compares %0d, same-row read and write %0d, held reads %0d", compared, collisions,
             holds);
    if (compared < CYCLES / 4 || collisions == 0 || holds == 0) begin
      $error("too few checks");
      errors++;
    end
    if (errors != 0) begin
      $error("%0d mismatches", errors);
      $fatal(1, "tb_ram failed");
    end
    $display("PASS ram");
    $finish;
  end

endmodule
