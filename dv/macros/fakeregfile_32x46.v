// Simulation model of the 32 x 46 register-file macro.
module fakeregfile_32x46 (
    rdata_out,
    raddr_in,
    ren_in,
    rclk,
    wdata_in,
    waddr_in,
    wen_in,
    wmask_in,
    wclk
);
  localparam integer DEPTH = 32;
  localparam integer WIDTH = 46;
  localparam integer ADDR_W = 5;

  output [WIDTH-1:0] rdata_out;
  input [ADDR_W-1:0] raddr_in;
  input ren_in;
  input rclk;
  input [WIDTH-1:0] wdata_in;
  input [ADDR_W-1:0] waddr_in;
  input wen_in;
  input [WIDTH-1:0] wmask_in;
  input wclk;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // A same-edge read of the written row returns the old word; the Liberty does not promise it.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata_reg;

endmodule
