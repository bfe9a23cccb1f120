module en_host_fetch_chk #(
    parameter int QUEUES  = 64,
    parameter int CREDITS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic beat_put,
    input logic adm_in_ready,
    input logic beat_read,
    input logic gadm_in_ready,
    input logic rd_dat_valid,
    input logic order_out_valid,
    input logic commit,
    input logic [5:0] queue_s4,
    input logic [3:0] slot_s4,
    input logic [11:0] head_s4,
    input logic [11:0] sq_head[QUEUES],
    input logic [15:0] cpl_slot_free,
    input logic [$clog2(CREDITS+1)-1:0] credit_owed,
    input logic [$clog2(CREDITS+1)-1:0] adm_count,
    input logic [$clog2(CREDITS+1)-1:0] gadm_count,
    input logic grant_valid_s3,
    input logic valid_s4
);

  // credits keep the admission queue from overflow
  a_adm_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_put |-> adm_in_ready)
  else $error("en_host_fetch: entry with no room in the admission queue");

  a_gadm_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_read |-> gadm_in_ready)
  else $error("en_host_fetch: entry with no room in the read-path queue");

  a_one_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_put && beat_read))
  else $error("en_host_fetch: entry sent to both admission queues");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_dat_valid |-> order_out_valid)
  else $error("en_host_fetch: returned entry with no fetch outstanding");

  // state read at the grant is still current when the entry is committed
  a_commit_head :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> head_s4 == sq_head[queue_s4])
  else $error("en_host_fetch: commit of queue %0d at stale head %0d", queue_s4, head_s4);

  a_commit_slot :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> cpl_slot_free[slot_s4])
  else $error("en_host_fetch: commit into job slot %0d that is taken", slot_s4);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_owed + adm_count + gadm_count <= CREDITS)
  else
    $error(
        "en_host_fetch: %0d credits owed with %0d and %0d queued",
        credit_owed,
        adm_count,
        gadm_count
    );

  // one grant in the loop at a time
  a_single_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid_s3 && valid_s4))
  else $error("en_host_fetch: two grants in flight");

endmodule

bind en_host_fetch en_host_fetch_chk #(
    .QUEUES (QUEUES),
    .CREDITS(CREDITS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_put       (beat_put),
    .adm_in_ready   (adm_in_ready),
    .beat_read      (beat_read),
    .gadm_in_ready  (gadm_in_ready),
    .rd_dat_valid   (rd_dat_valid),
    .order_out_valid(order_out_valid),
    .commit         (commit),
    .queue_s4       (queue_s4),
    .slot_s4        (slot_s4),
    .head_s4        (head_s4),
    .sq_head        (sq_head),
    .cpl_slot_free  (cpl_slot_free),
    .credit_owed    (credit_owed),
    .adm_count      (adm_count),
    .gadm_count     (gadm_count),
    .grant_valid_s3 (grant_valid_s3),
    .valid_s4       (valid_s4)
);
