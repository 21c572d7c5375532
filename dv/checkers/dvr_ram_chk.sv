// Address and enable checks on every RAM wrapper.
module dvr_ram_chk #(
    parameter integer DEPTH = 16,
    parameter integer WIDTH = 64
) (
    input logic clk,
    input logic rd_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    input logic wr_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input logic [WIDTH/8-1:0] wr_be
);

  // KNOWN CONTROLS
  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("dvr_ram read address unknown");

  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("dvr_ram write address unknown");

  a_wr_be_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_be))
  else $error("dvr_ram byte enables unknown");

  // ADDRESS RANGE
  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> (rd_addr < DEPTH))
  else $error("dvr_ram read address %0d past depth %0d", rd_addr, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> (wr_addr < DEPTH))
  else $error("dvr_ram write address %0d past depth %0d", wr_addr, DEPTH);

endmodule

bind dvr_ram dvr_ram_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk (.*);
