module en_pack_chk #(
    parameter int IN_BYTES  = 32,
    parameter int OUT_BYTES = 32
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input logic                           in_ready,
    input logic [ $clog2(IN_BYTES+1)-1:0] in_bytes,
    input logic                           out_valid,
    input logic                           out_ready,
    input logic [        OUT_BYTES*8-1:0] out_data,
    input logic [$clog2(OUT_BYTES+1)-1:0] out_bytes,
    input logic                           out_last
);

  logic [OUT_BYTES*8-1:0] high_lanes;

  always_comb begin
    high_lanes = '0;
    for (int lane = 0; lane < OUT_BYTES; lane++)
    if (lane >= out_bytes) high_lanes[lane*8+:8] = 8'hFF;
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("en_pack: in_valid or out_ready unknown");

  a_in_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> int'(in_bytes) <= IN_BYTES)
  else $error("en_pack: in_bytes %0d above %0d", in_bytes, IN_BYTES);

  a_full_words :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_last |-> int'(out_bytes) == OUT_BYTES)
  else $error("en_pack: short word %0d without last", out_bytes);

  a_out_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> int'(out_bytes) <= OUT_BYTES)
  else $error("en_pack: out_bytes %0d above %0d", out_bytes, OUT_BYTES);

  a_zero_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_data & high_lanes) == '0)
  else $error("en_pack: lanes above out_bytes not zero");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      {out_data, out_bytes, out_last}
  ))
  else $error("en_pack: output dropped or changed while stalled");

endmodule

bind en_pack en_pack_chk #(
    .IN_BYTES (IN_BYTES),
    .OUT_BYTES(OUT_BYTES)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_bytes (in_bytes),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .out_bytes(out_bytes),
    .out_last (out_last)
);
