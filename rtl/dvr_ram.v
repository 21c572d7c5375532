// One-read one-write RAM wrapper, flops or register-file macros.
module dvr_ram #(
    parameter integer DEPTH = 16,
    parameter integer WIDTH = 64
) (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data,
    wr_be
);
  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer BYTES = WIDTH / 8;

  input clk;
  input rd_en;
  input [ADDR_W-1:0] rd_addr;
  output [WIDTH-1:0] rd_data;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input [BYTES-1:0] wr_be;

  // SHAPE SELECTION
  localparam integer MACRO_WIDTH = 64;
  localparam integer PAIR_DEPTH = 32;
  localparam integer PAIR_WIDTH = 46;  // word of each macro of the pair
  localparam integer HALF_WIDTH = WIDTH / 2;
  localparam integer SMALL_DEPTH = 64;
  localparam integer STACK_DEPTH = 128;
  localparam integer STACK_ADDR_W = 7;
  localparam USE_PAIR = (WIDTH == MACRO_WIDTH) && (DEPTH == PAIR_DEPTH);
  localparam USE_SMALL = (WIDTH == MACRO_WIDTH) && (DEPTH == SMALL_DEPTH);
  localparam USE_STACK = (WIDTH == MACRO_WIDTH) && (DEPTH >= STACK_DEPTH) &&
      ((DEPTH % STACK_DEPTH) == 0);

  // BIT MASK
  reg [WIDTH-1:0] bit_mask;
  integer b;

  always @* begin
    for (b = 0; b < BYTES; b = b + 1) begin
      bit_mask[b*8+:8] = {8{wr_be[b]}};
    end
  end

  generate
    if (USE_PAIR) begin : g_rf32
      // Bytes 0 to 3 go to the first macro and bytes 4 to 7 to the second, each in its low
      // 32 bits. The top 14 bits of both are masked off and never read.
      genvar h;
      for (h = 0; h < 2; h = h + 1) begin : g_half
        /* verilator lint_off UNUSEDSIGNAL */
        wire [PAIR_WIDTH-1:0] half_data;
        /* verilator lint_on UNUSEDSIGNAL */

        fakeregfile_32x46 u_macro (
            .rclk(clk),
            .ren_in(rd_en),
            .raddr_in(rd_addr),
            .rdata_out(half_data),
            .wclk(clk),
            .wen_in(wr_en),
            .waddr_in(wr_addr),
            .wdata_in({{(PAIR_WIDTH - HALF_WIDTH) {1'b0}}, wr_data[h*HALF_WIDTH+:HALF_WIDTH]}),
            .wmask_in({{(PAIR_WIDTH - HALF_WIDTH) {1'b0}}, bit_mask[h*HALF_WIDTH+:HALF_WIDTH]})
        );

        assign rd_data[h*HALF_WIDTH+:HALF_WIDTH] = half_data[HALF_WIDTH-1:0];
      end

    end else if (USE_SMALL) begin : g_rf64
      fakeregfile_64x64 u_macro (
          .rclk(clk),
          .ren_in(rd_en),
          .raddr_in(rd_addr),
          .rdata_out(rd_data),
          .wclk(clk),
          .wen_in(wr_en),
          .waddr_in(wr_addr),
          .wdata_in(wr_data),
          .wmask_in(bit_mask)
      );

    end else if (USE_STACK) begin : g_rf128
      localparam integer NMACRO = DEPTH / STACK_DEPTH;
      localparam integer SEL_W = (NMACRO > 1) ? $clog2(NMACRO) : 1;

      wire [NMACRO*MACRO_WIDTH-1:0] macro_data;
      wire [SEL_W-1:0] rd_sel;
      wire [SEL_W-1:0] wr_sel;
      reg [SEL_W-1:0] sel_reg;
      reg [WIDTH-1:0] data_mux;
      integer m;

      if (NMACRO > 1) begin : g_sel
        assign rd_sel = rd_addr[ADDR_W-1:STACK_ADDR_W];
        assign wr_sel = wr_addr[ADDR_W-1:STACK_ADDR_W];
      end else begin : g_sel_none
        assign rd_sel = 1'b0;
        assign wr_sel = 1'b0;
      end

      // MACROS
      genvar k;
      for (k = 0; k < NMACRO; k = k + 1) begin : g_macro
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(rd_en & (rd_sel == k)),
            .raddr_in(rd_addr[STACK_ADDR_W-1:0]),
            .rdata_out(macro_data[k*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk(clk),
            .wen_in(wr_en & (wr_sel == k)),
            .waddr_in(wr_addr[STACK_ADDR_W-1:0]),
            .wdata_in(wr_data),
            .wmask_in(bit_mask)
        );
      end

      // READ SELECT
      // The select follows the macro outputs, which hold until the next read.
      always @(posedge clk) begin
        if (rd_en) begin
          sel_reg <= rd_sel;
        end
      end

      always @* begin
        data_mux = {WIDTH{1'b0}};
        for (m = 0; m < NMACRO; m = m + 1) begin
          if (sel_reg == m[SEL_W-1:0]) begin
            data_mux = macro_data[m*MACRO_WIDTH+:MACRO_WIDTH];
          end
        end
      end

      assign rd_data = data_mux;

    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= (mem[wr_addr] & ~bit_mask) | (wr_data & bit_mask);
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
