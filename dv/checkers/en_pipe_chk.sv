module en_pipe_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             pipe_main_valid,
    input logic             pipe_skid_valid
);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("en_pipe: in_valid or out_ready unknown");

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ))
  else $error("en_pipe: input dropped or changed while not ready");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("en_pipe: output dropped or changed while stalled");

  a_skid_behind_main :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_skid_valid |-> pipe_main_valid)
  else $error("en_pipe: skid register full with the output register empty");

  a_ready_when_draining :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |=> in_ready)
  else $error("en_pipe: input not ready after a transfer out");

endmodule

bind en_pipe en_pipe_chk #(
    .WIDTH(WIDTH)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_ready       (in_ready),
    .in_data        (in_data),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_data       (out_data),
    .pipe_main_valid(pipe_main_valid),
    .pipe_skid_valid(pipe_skid_valid)
);
