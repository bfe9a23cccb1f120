module en_host_fetch_chk #(
    parameter int QUEUES = 64,
    parameter int SLOTS  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic beat_put,
    input logic adm_in_ready,
    input logic beat_read,
    input logic gadm_in_ready,
    input logic rd_dat_valid,
    input logic rd_credit,
    input logic order_out_valid,
    input logic commit,
    input logic [5:0] queue_s4,
    input logic [3:0] slot_s4,
    input logic [11:0] head_s4,
    input logic [11:0] fetch_ptr[QUEUES],
    input logic [11:0] sq_head[QUEUES],
    input logic [QUEUES*4-1:0] cfg_q_size,
    input logic [QUEUES-1:0] cfg_q_reset,
    input logic [QUEUES-1:0] cpl_q_rerr,
    input logic [15:0] cpl_slot_free,
    input logic beat_valid_s1,
    input logic [5:0] beat_queue_s1,
    input logic [11:0] beat_next_s1,
    input logic [$clog2(SLOTS+1)-1:0] adm_count,
    input logic [$clog2(SLOTS+1)-1:0] gadm_count,
    input logic grant_valid_s3,
    input logic valid_s4,
    input logic rd_cmd_valid,
    input logic rd_cmd_ready
);

  // a queue as deep as the slots has room for every entry
  a_adm_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_put |-> adm_in_ready)
  else $error("en_host_fetch: entry with no room in the admission queue");

  a_gadm_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_read |-> gadm_in_ready)
  else $error("en_host_fetch: entry with no room in the read-path queue");

  a_one_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_put && beat_read))
  else $error("en_host_fetch: entry sent to both admission queues");

  a_queued_slots :
  assert property (@(posedge clk) disable iff (!rst_n) adm_count + gadm_count <= SLOTS)
  else
    $error("en_host_fetch: %0d and %0d entries queued for %0d slots", adm_count, gadm_count, SLOTS);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_dat_valid |-> order_out_valid)
  else $error("en_host_fetch: returned entry with no fetch outstanding");

  // every beat returns its credit in the next cycle, so client 0 never waits on the admissions
  a_credit_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rd_credit == $past(rd_dat_valid))
  else $error("en_host_fetch: credit not returned with its beat");

  // beats of a queue land in ring order, and a new ring starts with no fetch in flight
  a_land_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_s1 |-> beat_next_s1 ==
      ((sq_head[beat_queue_s1] + 12'd1) & ~(12'hFFF << cfg_q_size[beat_queue_s1*4+:4])))
  else
    $error(
        "en_host_fetch: beat of queue %0d lands out of order at head %0d",
        beat_queue_s1,
        sq_head[beat_queue_s1]
    );

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    a_reset_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_q_reset[q] |-> fetch_ptr[q] == sq_head[q] && !(beat_valid_s1 && beat_queue_s1 == q))
    else $error("en_host_fetch: queue %0d reset with a fetch in flight", q);
  end

  // state read at the grant is still current when the entry is committed
  a_commit_head :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> head_s4 == fetch_ptr[queue_s4])
  else $error("en_host_fetch: commit of queue %0d at stale fetch pointer %0d", queue_s4, head_s4);

  a_commit_slot :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> cpl_slot_free[slot_s4])
  else $error("en_host_fetch: commit into job slot %0d that is taken", slot_s4);

  a_commit_ring_error :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !cpl_q_rerr[queue_s4])
  else $error("en_host_fetch: commit of queue %0d with RING_ERROR set", queue_s4);

  // The command of a commit is first presented two cycles later, and RING_ERROR of its queue is
  // still clear then, so no command follows a ring error.
  logic [1:0] commit_d;
  logic [5:0] commit_queue_d[2];
  logic       cmd_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_d <= '0;
      cmd_held <= 1'b0;
    end else begin
      commit_d <= {commit_d[0], commit};
      cmd_held <= rd_cmd_valid && !rd_cmd_ready;
    end
  end

  always_ff @(posedge clk) begin
    commit_queue_d[0] <= queue_s4;
    commit_queue_d[1] <= commit_queue_d[0];
  end

  a_cmd_presented :
  assert property (@(posedge clk) disable iff (!rst_n) commit_d[1] |-> rd_cmd_valid && !cmd_held)
  else $error("en_host_fetch: command of queue %0d not presented two cycles after its commit",
              commit_queue_d[1]);

  a_cmd_before_ring_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commit_d[0] |-> !cpl_q_rerr[commit_queue_d[0]]) and
      (commit_d[1] |-> !cpl_q_rerr[commit_queue_d[1]]))
  else $error("en_host_fetch: command of queue %0d presented with RING_ERROR set", commit_d[1] ?
              commit_queue_d[1] : commit_queue_d[0]);

  // one grant in the loop at a time
  a_single_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid_s3 && valid_s4))
  else $error("en_host_fetch: two grants in flight");

endmodule

bind en_host_fetch en_host_fetch_chk #(
    .QUEUES(QUEUES),
    .SLOTS (SLOTS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_put       (beat_put),
    .adm_in_ready   (adm_in_ready),
    .beat_read      (beat_read),
    .gadm_in_ready  (gadm_in_ready),
    .rd_dat_valid   (rd_dat_valid),
    .rd_credit      (rd_credit),
    .order_out_valid(order_out_valid),
    .commit         (commit),
    .queue_s4       (queue_s4),
    .slot_s4        (slot_s4),
    .head_s4        (head_s4),
    .fetch_ptr      (fetch_ptr),
    .sq_head        (sq_head),
    .cfg_q_size     (cfg_q_size),
    .cfg_q_reset    (cfg_q_reset),
    .cpl_q_rerr     (cpl_q_rerr),
    .cpl_slot_free  (cpl_slot_free),
    .beat_valid_s1  (beat_valid_s1),
    .beat_queue_s1  (beat_queue_s1),
    .beat_next_s1   (beat_next_s1),
    .adm_count      (adm_count),
    .gadm_count     (gadm_count),
    .grant_valid_s3 (grant_valid_s3),
    .valid_s4       (valid_s4),
    .rd_cmd_valid   (rd_cmd_valid),
    .rd_cmd_ready   (rd_cmd_ready)
);
