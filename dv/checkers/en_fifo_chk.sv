module en_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("en_fifo: in_valid or out_ready unknown");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("en_fifo: count %0d above depth %0d", count, DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (int'(count) != DEPTH))
  else $error("en_fifo: in_ready %0d with count %0d", in_ready, count);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != 0)
  else $error("en_fifo: out_valid while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("en_fifo: count %0d does not follow pushes and pops", count);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("en_fifo: output dropped or changed while stalled");

endmodule

bind en_fifo en_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
