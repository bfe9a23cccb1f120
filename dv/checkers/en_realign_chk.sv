module en_realign_chk #(
    parameter int BEAT_BYTES = 64
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input logic                          in_ready,
    input logic [$clog2(BEAT_BYTES)-1:0] in_offset,
    input logic                          in_last,
    input logic [  $clog2(BEAT_BYTES):0] in_end,
    input logic                          out_valid,
    input logic                          out_ready,
    input logic [      BEAT_BYTES*8-1:0] out_data,
    input logic [  $clog2(BEAT_BYTES):0] out_bytes,
    input logic                          out_last
);

  logic [BEAT_BYTES*8-1:0] high_lanes;
  logic                    first;

  // the beat after a last, or after reset, starts a packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first <= 1'b1;
    else if (in_valid && in_ready) first <= in_last;
  end

  always_comb begin
    high_lanes = '0;
    for (int lane = 0; lane < BEAT_BYTES; lane++)
    if (lane >= out_bytes) high_lanes[lane*8+:8] = 8'hFF;
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("en_realign: in_valid or out_ready unknown");

  a_in_end_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last |-> int'(in_end) >= 1 && int'(in_end) <= BEAT_BYTES)
  else $error("en_realign: in_end %0d out of range", in_end);

  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last && first |-> int'(in_end) > int'(in_offset))
  else $error("en_realign: single beat ends at %0d before offset %0d", in_end, in_offset);

  a_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_last |-> int'(out_bytes) == BEAT_BYTES)
  else $error("en_realign: short beat %0d without last", out_bytes);

  a_out_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> int'(out_bytes) >= 1 && int'(out_bytes) <= BEAT_BYTES)
  else $error("en_realign: out_bytes %0d out of range", out_bytes);

  a_zero_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_data & high_lanes) == '0)
  else $error("en_realign: lanes above out_bytes not zero");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      {out_data, out_bytes, out_last}
  ))
  else $error("en_realign: output dropped or changed while stalled");

endmodule

bind en_realign en_realign_chk #(
    .BEAT_BYTES(BEAT_BYTES)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_offset(in_offset),
    .in_last  (in_last),
    .in_end   (in_end),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .out_bytes(out_bytes),
    .out_last (out_last)
);
