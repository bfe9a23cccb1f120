module en_ram_1r1w_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 128
) (
    input logic                     clk,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr
);

  a_known_enable :
  assert property (@(posedge clk) !$isunknown({rd_en, wr_en}))
  else $error("en_ram_1r1w: enable unknown");

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr) && int'(rd_addr) < DEPTH)
  else $error("en_ram_1r1w: read address %0d outside depth %0d", rd_addr, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr) && int'(wr_addr) < DEPTH)
  else $error("en_ram_1r1w: write address %0d outside depth %0d", wr_addr, DEPTH);

endmodule

bind en_ram_1r1w en_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
