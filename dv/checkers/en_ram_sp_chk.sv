module en_ram_sp_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  a_known_enable :
  assert property (@(posedge clk) !$isunknown(en))
  else $error("en_ram_sp: en unknown");

  a_known_access :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("en_ram_sp: we or addr unknown");

  a_addr_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH)
  else $error("en_ram_sp: address %0d outside depth %0d", addr, DEPTH);

endmodule

bind en_ram_sp en_ram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
