module en_hfc_hist_chk #(
    parameter int LANES = 16,
    parameter int CNT_W = $clog2(LANES + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               in_valid,
    input logic [  CNT_W-1:0] in_bytes,
    input logic [  LANES-1:0] in_seq,
    input logic               in_last,
    input logic               done,
    input logic [       16:0] lit_total,
    input logic [       16:0] seq_total,
    input logic               rot,
    input logic [      179:0] head,
    input logic               slot_valid
);

  localparam int LIT_MAX = 8192;
  localparam int SEQ_MAX = 16384;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_in_bytes :
  assert property (in_valid |-> in_bytes >= 1 && int'(in_bytes) <= LANES);
  a_totals :
  assert property (int'(lit_total) + int'(seq_total) <= 65536);
  // no read out while counts still move
  a_rot_quiet :
  assert property (rot |-> !slot_valid && !in_valid && !clear);

  for (genvar s = 0; s < 12; s++) begin : g_stream
    a_count_max :
    assert property (rot |-> int'(head[15*s+:15]) <= (s < 8 ? LIT_MAX : SEQ_MAX))
    else $error("en_hfc_hist: stream %0d count %0d over its limit", s, head[15*s+:15]);
  end

endmodule

bind en_hfc_hist en_hfc_hist_chk #(
    .LANES(LANES),
    .CNT_W(CNT_W)
) u_chk (
    .*
);
