module en_host_cpl_chk #(
    parameter int QUEUES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] job_state[16],
    input logic [5:0] job_queue[16],
    input logic alloc_valid,
    input logic [3:0] alloc_job,
    input logic dec_valid,
    input logic [3:0] dec_job,
    input logic tcpl_valid,
    input logic [3:0] tcpl_job,
    input logic scpl_valid,
    input logic [3:0] scpl_job,
    input logic gcpl_valid,
    input logic [3:0] gcpl_job,
    input logic [15:0] job_read,
    input logic [15:0] job_rel,
    input logic jrel_valid,
    input logic [3:0] jrel_job,
    input logic [15:0] job_busy_r,
    input logic wr_done_valid,
    input logic track_out_valid,
    input logic wr_cmd_fire,
    input logic track_in_ready,
    input logic [QUEUES*5-1:0] sts_q_inflight,
    input logic [4:0] q_unissued[QUEUES],
    input logic [2:0] wr_state,
    input logic [3:0] wr_job,
    input logic [5:0] wr_queue,
    input logic wr_mark,
    input logic [15:0] job_mark
);

  localparam logic [2:0] JobFree = 3'd0;
  localparam logic [2:0] JobFetch = 3'd1;
  localparam logic [2:0] JobRun = 3'd2;
  localparam logic [2:0] JobIssued = 3'd5;
  localparam logic [2:0] WrAddr = 3'd3;

  for (genvar j = 0; j < 16; j++) begin : g_job
    a_state_code :
    assert property (@(posedge clk) disable iff (!rst_n) job_state[j] <= JobIssued)
    else $error("en_host_cpl: job %0d in state %0d", j, job_state[j]);
  end

  // events only reach jobs in the matching state
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> job_state[alloc_job] == JobFree)
  else $error("en_host_cpl: slot %0d taken twice", alloc_job);

  a_dec_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> job_state[dec_job] == JobFetch)
  else $error("en_host_cpl: entry for job %0d that is not fetching", dec_job);

  a_tcpl_run :
  assert property (@(posedge clk) disable iff (!rst_n) tcpl_valid |-> job_state[tcpl_job] == JobRun)
  else $error("en_host_cpl: tcpl for job %0d that is not running", tcpl_job);

  a_scpl_run :
  assert property (@(posedge clk) disable iff (!rst_n) scpl_valid |-> job_state[scpl_job] == JobRun)
  else $error("en_host_cpl: scpl for job %0d that is not running", scpl_job);

  a_gcpl_run :
  assert property (@(posedge clk) disable iff (!rst_n) gcpl_valid |-> job_state[gcpl_job] == JobRun)
  else $error("en_host_cpl: gcpl for job %0d that is not running", gcpl_job);

  a_scpl_gcpl :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(scpl_valid && gcpl_valid && scpl_job == gcpl_job))
  else $error("en_host_cpl: scpl and gcpl for job %0d", gcpl_job);

  a_jrel_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      jrel_valid |-> !job_read[jrel_job] || job_rel[jrel_job])
  else $error("en_host_cpl: jrel of read job %0d that took no buffers", jrel_job);

  a_jrel_idle :
  assert property (@(posedge clk) disable iff (!rst_n) jrel_valid |-> !job_busy_r[jrel_job])
  else $error("en_host_cpl: jrel of job %0d while busy", jrel_job);

  // write tracking never overflows or underflows
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> track_out_valid)
  else $error("en_host_cpl: write done with no write outstanding");

  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cmd_fire |-> track_in_ready)
  else $error("en_host_cpl: write issued with the tracking queue full");

  // the writer's queue is that of its job, so its mark equals the job's
  a_writer_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_state == WrAddr |-> wr_queue == job_queue[wr_job] && wr_mark == job_mark[wr_job])
  else $error("en_host_cpl: writer holds queue %0d for job %0d", wr_queue, wr_job);

  // queue counters match the job table
  logic [4:0] live_count[QUEUES];
  logic [4:0] unissued_count[QUEUES];

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      live_count[q] = '0;
      unissued_count[q] = '0;
    end
    for (int j = 0; j < 16; j++) begin
      if (job_state[j] != JobFree) live_count[job_queue[j]]++;
      if (job_state[j] != JobFree && job_state[j] != JobIssued) unissued_count[job_queue[j]]++;
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    a_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        sts_q_inflight[q*5+:5] == live_count[q] && q_unissued[q] == unissued_count[q])
    else
      $error(
          "en_host_cpl: queue %0d counts %0d of %0d, job table holds %0d of %0d",
          q,
          q_unissued[q],
          sts_q_inflight[q*5+:5],
          unissued_count[q],
          live_count[q]
      );
  end

endmodule

bind en_host_cpl en_host_cpl_chk #(
    .QUEUES(QUEUES)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_state      (job_state),
    .job_queue      (job_queue),
    .alloc_valid    (alloc_valid),
    .alloc_job      (alloc_job),
    .dec_valid      (dec_valid),
    .dec_job        (dec_job),
    .tcpl_valid     (tcpl_valid),
    .tcpl_job       (tcpl_job),
    .scpl_valid     (scpl_valid),
    .scpl_job       (scpl_job),
    .gcpl_valid     (gcpl_valid),
    .gcpl_job       (gcpl_job),
    .job_read       (job_read),
    .job_rel        (job_rel),
    .jrel_valid     (jrel_valid),
    .jrel_job       (jrel_job),
    .job_busy_r     (job_busy_r),
    .wr_done_valid  (wr_done_valid),
    .track_out_valid(track_out_valid),
    .wr_cmd_fire    (wr_cmd_fire),
    .track_in_ready (track_in_ready),
    .sts_q_inflight (sts_q_inflight),
    .q_unissued     (q_unissued),
    .wr_state       (wr_state),
    .wr_job         (wr_job),
    .wr_queue       (wr_queue),
    .wr_mark        (wr_mark),
    .job_mark       (job_mark)
);
