module en_host_fetch_chk #(
    parameter int CREDITS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic beat_put,
    input logic adm_in_ready,
    input logic rd_dat_valid,
    input logic order_out_valid,
    input logic commit,
    input logic cmd_in_ready,
    input logic order_in_ready,
    input logic [11:0] head_s4,
    input logic [11:0] tail_s4,
    input logic [$clog2(CREDITS+1)-1:0] credit_owed,
    input logic [$clog2(CREDITS+1)-1:0] adm_count,
    input logic grant_valid_s3,
    input logic valid_s4
);

  // credits keep the admission queue from overflow
  a_adm_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_put |-> adm_in_ready)
  else $error("en_host_fetch: entry with no room in the admission queue");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_dat_valid |-> order_out_valid)
  else $error("en_host_fetch: returned entry with no fetch outstanding");

  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> cmd_in_ready && order_in_ready && head_s4 != tail_s4)
  else $error("en_host_fetch: commit without room or entries");

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_owed + adm_count <= CREDITS)
  else $error("en_host_fetch: %0d credits owed with %0d queued", credit_owed, adm_count);

  // one grant in the loop at a time
  a_single_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid_s3 && valid_s4))
  else $error("en_host_fetch: two grants in flight");

endmodule

bind en_host_fetch en_host_fetch_chk #(
    .CREDITS(CREDITS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_put       (beat_put),
    .adm_in_ready   (adm_in_ready),
    .rd_dat_valid   (rd_dat_valid),
    .order_out_valid(order_out_valid),
    .commit         (commit),
    .cmd_in_ready   (cmd_in_ready),
    .order_in_ready (order_in_ready),
    .head_s4        (head_s4),
    .tail_s4        (tail_s4),
    .credit_owed    (credit_owed),
    .adm_count      (adm_count),
    .grant_valid_s3 (grant_valid_s3),
    .valid_s4       (valid_s4)
);
