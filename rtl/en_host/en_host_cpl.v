module en_host_cpl #(
    parameter integer QUEUES = 64,
    parameter integer SLOTS  = 16
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [ QUEUES*4-1:0] cfg_q_size,
    input wire [QUEUES*12-1:0] cfg_q_cq_head,
    input wire [ QUEUES*8-1:0] cfg_q_coal_count,
    input wire [   QUEUES-1:0] cfg_q_reset,
    input wire [   QUEUES-1:0] cfg_q_rerr_clear,
    input wire                 cfg_msi_error_clear,

    // queue context
    output wire        ctx_rd_req,
    output wire [ 5:0] ctx_rd_queue,
    input  wire        ctx_rd_grant,
    input  wire [58:0] ctx_cq_base,
    input  wire [61:0] ctx_msi_addr,
    input  wire [31:0] ctx_msi_data,
    input  wire [23:0] ctx_coal_time,

    // allocation and decode
    input wire        alloc_valid,
    input wire [ 3:0] alloc_job,
    input wire [ 5:0] alloc_queue,
    input wire [11:0] alloc_index,
    input wire        dec_valid,
    input wire [ 3:0] dec_job,
    input wire        dec_err,
    input wire        dec_invalid,
    input wire [15:0] dec_cmd_id,
    input wire [31:0] dec_len,

    // job ends
    input  wire        tcpl_valid,
    output wire        tcpl_ready,
    input  wire [ 3:0] tcpl_job,
    input  wire [ 7:0] tcpl_status,
    input  wire        scpl_valid,
    output wire        scpl_ready,
    input  wire [ 3:0] scpl_job,
    input  wire [ 1:0] scpl_tier,
    input  wire [ 2:0] scpl_profile,
    input  wire [ 1:0] scpl_unit,
    input  wire [ 3:0] scpl_pool,
    input  wire [ 4:0] scpl_k,
    input  wire [ 2:0] scpl_m,
    input  wire [31:0] scpl_clen,
    input  wire        gcpl_valid,
    output wire        gcpl_ready,
    input  wire [ 3:0] gcpl_job,
    input  wire [ 7:0] gcpl_status,
    input  wire [ 1:0] gcpl_tier,
    input  wire [ 2:0] gcpl_profile,
    input  wire [ 1:0] gcpl_unit,
    input  wire [ 3:0] gcpl_pool,
    input  wire [31:0] gcpl_clen,
    input  wire [31:0] gcpl_len,
    input  wire [63:0] gcpl_result,
    input  wire        gcpl_rel,
    input  wire [15:0] job_busy,
    input  wire [15:0] job_err,
    output reg         jrel_valid,
    output reg  [ 3:0] jrel_job,
    output reg         jrel_abort,

    // dma write client 0
    output wire         wr_cmd_valid,
    input  wire         wr_cmd_ready,
    output reg  [ 63:0] wr_cmd_addr,
    output reg  [ 12:0] wr_cmd_len,
    output wire [  3:0] wr_cmd_job,
    output wire         wr_cmd_tagged,
    output wire         wr_dat_valid,
    input  wire         wr_dat_ready,
    output reg  [255:0] wr_dat_data,
    output wire         wr_dat_last,
    input  wire         wr_done_valid,
    input  wire         wr_done_err,

    // state for fetch and registers
    output wire [   QUEUES-1:0] cpl_q_rerr,
    output wire                 cpl_cqerr_valid,
    output wire [          5:0] cpl_cqerr_queue,
    output wire [   QUEUES-1:0] cpl_q_room,
    output wire [         15:0] cpl_slot_free,
    output wire [QUEUES*12-1:0] sts_q_cq_tail,
    output wire [QUEUES*16-1:0] sts_q_lost,
    output wire [ QUEUES*5-1:0] sts_q_inflight,
    output reg  [          4:0] sts_jobs,
    output reg                  sts_msi_error
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer JOBS = 16;
  localparam integer GROUP = 8;
  localparam integer GROUPS = QUEUES / GROUP;

  localparam [2:0] JOB_FREE = 3'd0;
  localparam [2:0] JOB_FETCH = 3'd1;
  localparam [2:0] JOB_RUN = 3'd2;
  localparam [2:0] JOB_IDLEWAIT = 3'd3;
  localparam [2:0] JOB_READY = 3'd4;
  localparam [2:0] JOB_ISSUED = 3'd5;

  localparam [2:0] WR_IDLE = 3'd0;
  localparam [2:0] WR_LOAD_JOB = 3'd1;
  localparam [2:0] WR_LOAD_QUEUE = 3'd2;
  localparam [2:0] WR_ADDR = 3'd3;
  localparam [2:0] WR_SEND = 3'd4;
  localparam [2:0] WR_MSI_LOAD = 3'd5;
  localparam [2:0] WR_MSI_SEND = 3'd6;
  localparam [2:0] WR_MSI_FORM = 3'd7;

  localparam TRACK_CQ = 1'b0;
  localparam TRACK_MSI = 1'b1;

  integer              i;

  // job table
  reg     [       2:0] job_state       [  0:JOBS-1];
  reg     [       5:0] job_queue       [  0:JOBS-1];
  reg     [      11:0] job_index       [  0:JOBS-1];
  reg     [      15:0] job_cmd_id      [  0:JOBS-1];
  reg     [      31:0] job_len         [  0:JOBS-1];
  reg     [       7:0] job_status      [  0:JOBS-1];
  reg     [       1:0] job_tier        [  0:JOBS-1];
  reg     [       2:0] job_profile     [  0:JOBS-1];
  reg     [       1:0] job_unit        [  0:JOBS-1];
  reg     [       3:0] job_pool        [  0:JOBS-1];
  reg     [      63:0] job_result      [  0:JOBS-1];
  reg     [      31:0] job_clen        [  0:JOBS-1];
  reg     [      23:0] job_coal_time   [  0:JOBS-1];
  reg     [  JOBS-1:0] job_lost;
  reg     [  JOBS-1:0] job_read;
  reg     [  JOBS-1:0] job_rel;
  reg     [  JOBS-1:0] job_dep         [  0:JOBS-1];
  reg     [  JOBS-1:0] job_busy_r;
  reg     [  JOBS-1:0] job_err_r;
  wire    [  JOBS-1:0] job_unissued;
  wire    [  JOBS-1:0] job_live;
  wire    [  JOBS-1:0] job_head;
  wire    [  JOBS-1:0] job_open;
  wire    [  JOBS-1:0] job_mark;
  wire    [  JOBS-1:0] alloc_same;
  wire    [  JOBS-1:0] dep_clear;

  // queue state
  reg     [      11:0] q_cq_tail       [0:QUEUES-1];
  reg                  q_phase         [0:QUEUES-1];
  reg     [       4:0] q_unissued      [0:QUEUES-1];
  reg     [       4:0] q_inflight      [0:QUEUES-1];
  reg     [QUEUES-1:0] q_rerr;
  reg     [      15:0] q_lost          [0:QUEUES-1];
  reg     [      11:0] q_used_s1       [0:QUEUES-1];
  reg     [QUEUES-1:0] q_room;
  reg     [       7:0] q_coal_count    [0:QUEUES-1];
  reg     [      23:0] q_deadline      [0:QUEUES-1];
  reg     [QUEUES-1:0] q_due;
  wire    [QUEUES-1:0] q_msi_req;

  // job ends
  reg     [  JOBS-1:0] release_pick;
  reg                  release_found;
  reg     [       3:0] release_job;
  wire                 release_read;

  // fetch error
  wire    [       5:0] ferr_queue;
  reg     [  JOBS-1:0] ferr_oldest;
  reg     [      11:0] ferr_index;
  reg                  ferr_valid_s1;
  reg     [       5:0] ferr_queue_s1;
  reg     [      11:0] ferr_index_s1;

  // write done
  wire                 track_in_ready;
  // verilator lint_off UNUSEDSIGNAL
  // the done pulses follow the commands, the fill level is only checked
  wire                 track_out_valid;
  wire    [       4:0] track_out_data;
  wire    [       5:0] track_count;
  // verilator lint_on UNUSEDSIGNAL
  reg                  done_valid_s1;
  reg                  done_kind_s1;
  reg     [       3:0] done_job_s1;
  reg     [       5:0] done_queue_s1;
  reg                  done_err_s1;
  wire    [       5:0] done_queue;
  reg                  cqerr_s2;
  reg     [       3:0] cqerr_job_s2;
  reg     [       5:0] cqerr_queue_s2;
  reg     [      11:0] cqerr_index_s2;
  reg                  cpl_done_s2;
  reg     [       5:0] cpl_queue_s2;
  reg     [      23:0] cpl_time_s2;
  reg     [      23:0] now;
  wire                 cqerr_s1;

  // writer
  reg     [       2:0] wr_state;
  reg     [       3:0] wr_job;
  reg     [       5:0] wr_queue;
  reg     [     255:0] wr_entry;
  reg     [      58:0] wr_base;
  reg     [      11:0] wr_tail;
  reg     [      11:0] wr_mask;
  reg                  wr_phase;
  reg                  wr_cmd_sent;
  reg                  wr_dat_sent;
  wire    [  JOBS-1:0] cq_req;
  wire    [  JOBS-1:0] cq_grant;
  wire                 take_msi;
  wire                 take_cq;
  wire                 wr_mark;
  wire                 wr_drop;
  wire                 wr_issue;
  reg                  issue_s1;
  wire                 wr_cmd_fire;
  wire                 wr_dat_fire;
  wire                 wr_complete;
  wire    [      11:0] wr_tail_next;
  reg     [       3:0] cq_grant_job;

  // msi scan
  reg                  msi_clear_s1;
  reg                  msi_clear_s2;
  reg     [       5:0] msi_queue_s1;
  reg     [       5:0] msi_queue_s2;
  reg     [       2:0] msi_group;
  reg                  msi_valid;
  reg     [       5:0] msi_queue;
  reg                  msi_found;
  reg     [       2:0] msi_bit;

  assign tcpl_ready = 1'b1;
  assign scpl_ready = 1'b1;
  assign gcpl_ready = 1'b1;

  // job classes
  genvar j;
  genvar q;
  generate
    for (j = 0; j < JOBS; j = j + 1) begin : g_class
      assign job_live[j] = job_state[j] != JOB_FREE;
      assign job_unissued[j] = job_state[j] != JOB_FREE && job_state[j] != JOB_ISSUED;
      assign job_head[j] = job_dep[j] == {JOBS{1'b0}};
      assign alloc_same[j] = job_unissued[j] && job_queue[j] == alloc_queue;
      assign cq_req[j] = job_state[j] == JOB_READY && job_head[j] && !(issue_s1 && wr_job == j);
      assign dep_clear[j] = (issue_s1 || wr_drop) && wr_job == j;
      assign cpl_slot_free[j] = job_state[j] == JOB_FREE && j < SLOTS;
      assign job_open[j] = job_unissued[j] && !(wr_state == WR_SEND && wr_job == j) &&
          !(issue_s1 && wr_job == j);
      assign job_mark[j] = (dec_valid && dec_err && job_queue[j] == ferr_queue) ||
          (cqerr_s1 && job_queue[j] == done_queue_s1);
    end
  endgenerate

  // release of a finished stripe job
  always @(*) begin
    release_found = 1'b0;
    release_job   = 4'd0;
    release_pick  = {JOBS{1'b0}};
    for (i = JOBS - 1; i >= 0; i = i - 1) begin
      if (job_state[i] == JOB_IDLEWAIT && !job_busy_r[i]) begin
        release_found = 1'b1;
        release_job   = i[3:0];
      end
    end
    if (release_found) release_pick[release_job] = 1'b1;
  end

  // a read-path job releases only when it took buffers, and keeps the status of gcpl
  assign release_read = job_read[release_job];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_busy_r <= {JOBS{1'b1}};
      job_err_r  <= {JOBS{1'b0}};
      jrel_valid <= 1'b0;
      jrel_job   <= 4'd0;
      jrel_abort <= 1'b0;
    end else begin
      job_busy_r <= job_busy;
      job_err_r  <= job_err;
      jrel_valid <= release_found && (!release_read || job_rel[release_job]);
      jrel_job   <= release_job;
      jrel_abort <= release_read ? job_status[release_job] != EN_ST_OK : job_err_r[release_job];
    end
  end

  // oldest job of the queue whose entry is not yet committed to the writer
  assign ferr_queue = job_queue[dec_job];

  always @(*) begin
    ferr_index = job_index[dec_job];
    for (i = 0; i < JOBS; i = i + 1) begin
      ferr_oldest[i] = job_open[i] && (job_dep[i] & job_open) == {JOBS{1'b0}} &&
          job_queue[i] == ferr_queue;
      if (ferr_oldest[i]) ferr_index = job_index[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ferr_valid_s1 <= 1'b0;
    else ferr_valid_s1 <= dec_valid && dec_err;
  end

  always @(posedge clk) begin
    ferr_queue_s1 <= ferr_queue;
    ferr_index_s1 <= ferr_index;
  end

  // job table updates
  generate
    for (j = 0; j < JOBS; j = j + 1) begin : g_job

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          job_state[j] <= JOB_FREE;
          job_lost[j]  <= 1'b0;
          job_dep[j]   <= {JOBS{1'b0}};
          job_read[j]  <= 1'b0;
          job_rel[j]   <= 1'b0;
        end else begin
          if (alloc_valid && alloc_job == j) begin
            job_read[j] <= 1'b0;
            job_rel[j]  <= 1'b0;
          end else if (gcpl_valid && gcpl_job == j) begin
            job_read[j] <= 1'b1;
            job_rel[j]  <= gcpl_rel;
          end

          if (alloc_valid && alloc_job == j) begin
            job_state[j] <= JOB_FETCH;
            job_lost[j] <= q_rerr[alloc_queue] ||
                (dec_valid && dec_err && alloc_queue == ferr_queue) ||
                (ferr_valid_s1 && alloc_queue == ferr_queue_s1) ||
                (cqerr_s1 && alloc_queue == done_queue_s1);
            job_dep[j] <= alloc_same & ~dep_clear;
          end else begin
            job_dep[j] <= job_dep[j] & ~dep_clear;
            if (job_mark[j]) job_lost[j] <= 1'b1;
            if (dec_valid && dec_job == j) begin
              if (dec_err) begin
                job_state[j] <= JOB_READY;
                job_lost[j]  <= 1'b1;
              end else if (dec_invalid) begin
                job_state[j] <= JOB_READY;
              end else begin
                job_state[j] <= JOB_RUN;
              end
            end
            if (tcpl_valid && tcpl_job == j) job_state[j] <= JOB_READY;
            if (scpl_valid && scpl_job == j) job_state[j] <= JOB_IDLEWAIT;
            if (gcpl_valid && gcpl_job == j) job_state[j] <= JOB_IDLEWAIT;
            if (release_pick[j]) job_state[j] <= JOB_READY;
            if (issue_s1 && wr_job == j) job_state[j] <= JOB_ISSUED;
            if (wr_drop && wr_job == j) job_state[j] <= JOB_FREE;
            if (done_valid_s1 && done_kind_s1 == TRACK_CQ && !done_err_s1 && done_job_s1 == j)
              job_state[j] <= JOB_FREE;
            if (cqerr_s2 && cqerr_job_s2 == j) job_state[j] <= JOB_FREE;
          end
        end
      end

      always @(posedge clk) begin
        if (alloc_valid && alloc_job == j) begin
          job_queue[j] <= alloc_queue;
          job_index[j] <= alloc_index;
        end
        if (dec_valid && dec_job == j) begin
          job_cmd_id[j]  <= dec_cmd_id;
          job_len[j]     <= dec_len;
          job_status[j]  <= dec_invalid ? EN_ST_INVALID : EN_ST_OK;
          job_tier[j]    <= 2'd0;
          job_profile[j] <= 3'd0;
          job_unit[j]    <= 2'd0;
          job_pool[j]    <= 4'd0;
          job_result[j]  <= 64'd0;
          job_clen[j]    <= 32'd0;
        end
        if (tcpl_valid && tcpl_job == j) job_status[j] <= tcpl_status;
        if (scpl_valid && scpl_job == j) begin
          job_tier[j]    <= scpl_tier;
          job_profile[j] <= scpl_profile;
          job_unit[j]    <= scpl_unit;
          job_pool[j]    <= scpl_pool;
          job_result[j]  <= {48'd0, 5'd0, scpl_m, 3'd0, scpl_k};
          job_clen[j]    <= scpl_clen;
        end
        if (gcpl_valid && gcpl_job == j) begin
          job_status[j]  <= gcpl_status;
          job_tier[j]    <= gcpl_tier;
          job_profile[j] <= gcpl_profile;
          job_unit[j]    <= gcpl_unit;
          job_pool[j]    <= gcpl_pool;
          job_result[j]  <= gcpl_result;
          job_clen[j]    <= gcpl_clen;
          job_len[j]     <= gcpl_len;
        end
        if (release_pick[j] && !job_read[j]) begin
          job_status[j] <= job_err_r[j] ? EN_ST_DMA_ERROR : EN_ST_OK;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_jobs <= 5'd0;
    end else begin
      sts_jobs <= sts_jobs_sum(job_live);
    end
  end

  function [4:0] sts_jobs_sum;
    input [JOBS-1:0] live;
    integer n;
    begin
      sts_jobs_sum = 5'd0;
      for (n = 0; n < JOBS; n = n + 1) sts_jobs_sum = sts_jobs_sum + {4'd0, live[n]};
    end
  endfunction

  // write completions in command order
  en_fifo #(
      .WIDTH(5),
      .DEPTH(32)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_cmd_fire),
      .in_ready (track_in_ready),
      .in_data  ({wr_state == WR_MSI_SEND ? TRACK_MSI : TRACK_CQ, wr_job}),
      .out_valid(track_out_valid),
      .out_ready(wr_done_valid),
      .out_data (track_out_data),
      .count    (track_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_valid_s1 <= 1'b0;
    else done_valid_s1 <= wr_done_valid;
  end

  assign done_queue = job_queue[track_out_data[3:0]];

  always @(posedge clk) begin
    done_kind_s1  <= track_out_data[4];
    done_job_s1   <= track_out_data[3:0];
    done_queue_s1 <= done_queue;
    done_err_s1   <= wr_done_err;
  end

  // A failed CQ write is named to the fetch in the cycle of its done. RING_ERROR follows three
  // cycles after the done, once the command of a commit made in that cycle has been presented,
  // and the slot of the failed entry is freed with it so that the queue never reads idle first.
  assign cpl_cqerr_valid = wr_done_valid && wr_done_err && track_out_data[4] == TRACK_CQ;
  assign cpl_cqerr_queue = done_queue;
  assign cqerr_s1 = done_valid_s1 && done_kind_s1 == TRACK_CQ && done_err_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cqerr_s2 <= 1'b0;
    else cqerr_s2 <= cqerr_s1;
  end

  always @(posedge clk) begin
    cqerr_job_s2   <= done_job_s1;
    cqerr_queue_s2 <= done_queue_s1;
    cqerr_index_s2 <= job_index[done_job_s1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_msi_error <= 1'b0;
    end else begin
      if (done_valid_s1 && done_kind_s1 == TRACK_MSI && done_err_s1) sts_msi_error <= 1'b1;
      else if (cfg_msi_error_clear) sts_msi_error <= 1'b0;
    end
  end

  // coalescing input, one stage after the done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_done_s2 <= 1'b0;
      now         <= 24'd0;
    end else begin
      cpl_done_s2 <= done_valid_s1 && done_kind_s1 == TRACK_CQ && !done_err_s1;
      now         <= now + 24'd1;
    end
  end

  // COAL.time comes with the entry, read from the context when its CQ slot was addressed
  always @(posedge clk) begin
    cpl_queue_s2 <= done_queue_s1;
    cpl_time_s2  <= job_coal_time[done_job_s1];
  end

  // per queue state
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
      wire [11:0] mask = ~(12'hFFF << cfg_q_size[q*4+:4]);
      wire [7:0] coal_limit = cfg_q_coal_count[q*8+:8];
      wire alloc_hit = alloc_valid && alloc_queue == q;
      wire out_hit = (issue_s1 || wr_drop) && wr_queue == q;
      wire done_hit = done_valid_s1 && done_kind_s1 == TRACK_CQ && !done_err_s1 &&
          done_queue_s1 == q;
      wire drop_hit = wr_drop && wr_queue == q;
      wire cqerr_hit = cqerr_s2 && cqerr_queue_s2 == q;
      wire ferr_hit = ferr_valid_s1 && ferr_queue_s1 == q;
      wire count_hit = cpl_done_s2 && cpl_queue_s2 == q && coal_limit != 8'd0;
      wire msi_hit = msi_clear_s2 && msi_queue_s2 == q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_cq_tail[q]  <= 12'd0;
          q_phase[q]    <= 1'b1;
          q_unissued[q] <= 5'd0;
          q_inflight[q] <= 5'd0;
          q_rerr[q]     <= 1'b0;
          q_lost[q]     <= 16'd0;
          q_used_s1[q]  <= 12'd0;
          q_room[q]     <= 1'b0;
        end else begin
          if (cfg_q_reset[q]) begin
            q_cq_tail[q] <= 12'd0;
            q_phase[q]   <= 1'b1;
          end else if (issue_s1 && wr_queue == q) begin
            q_cq_tail[q] <= wr_tail_next;
            if (wr_tail_next == 12'd0) q_phase[q] <= !q_phase[q];
          end

          q_unissued[q] <= q_unissued[q] + {4'd0, alloc_hit} - {4'd0, out_hit};
          // a write done, a failed write and a dropped entry of the queue can end three jobs in
          // one cycle
          q_inflight[q] <= q_inflight[q] + {4'd0, alloc_hit} - {4'd0, done_hit} - {4'd0, drop_hit} -
              {4'd0, cqerr_hit};

          if ((cqerr_hit || ferr_hit) && !q_rerr[q]) begin
            q_rerr[q] <= 1'b1;
            q_lost[q] <= {4'd0, cqerr_hit ? cqerr_index_s2 : ferr_index_s1};
          end else if (cfg_q_rerr_clear[q]) begin
            q_rerr[q] <= 1'b0;
          end

          // room for one more reserved entry
          q_used_s1[q] <= (q_cq_tail[q] - cfg_q_cq_head[q*12+:12]) & mask;
          q_room[q] <= {1'b0, q_used_s1[q]} + {8'd0, q_unissued[q]} < {1'b0, mask};
        end
      end

      // coalescing
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_coal_count[q] <= 8'd0;
          q_deadline[q]   <= 24'd0;
          q_due[q]        <= 1'b0;
        end else begin
          if (msi_hit) begin
            q_coal_count[q] <= 8'd0;
            q_due[q]        <= 1'b0;
          end else begin
            if (count_hit && q_coal_count[q] != 8'hFF) q_coal_count[q] <= q_coal_count[q] + 8'd1;

            // the deadline is checked in every cycle, a done counted in that cycle included
            if (count_hit && q_coal_count[q] == 8'd0) begin
              q_deadline[q] <= now + cpl_time_s2;
              q_due[q]      <= cpl_time_s2 == 24'd0;
            end else if (q_coal_count[q] != 8'd0 && now == q_deadline[q]) begin
              q_due[q] <= 1'b1;
            end
          end
        end
      end

      assign q_msi_req[q] = q_coal_count[q] != 8'd0 && coal_limit != 8'd0 &&
          (q_coal_count[q] >= coal_limit || q_due[q]);

      assign cpl_q_rerr[q] = q_rerr[q];
      assign cpl_q_room[q] = q_room[q];
      assign sts_q_cq_tail[q*12+:12] = q_cq_tail[q];
      assign sts_q_lost[q*16+:16] = q_lost[q];
      assign sts_q_inflight[q*5+:5] = q_inflight[q];
    end
  endgenerate

  // the clear lines up with the done pipeline, so an entry done before the msi is covered by it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msi_clear_s1 <= 1'b0;
      msi_clear_s2 <= 1'b0;
    end else begin
      msi_clear_s1 <= wr_complete && wr_state == WR_MSI_SEND;
      msi_clear_s2 <= msi_clear_s1;
    end
  end

  always @(posedge clk) begin
    msi_queue_s1 <= wr_queue;
    msi_queue_s2 <= msi_queue_s1;
  end

  // msi scan, one group of eight queues per cycle
  always @(*) begin
    msi_found = 1'b0;
    msi_bit   = 3'd0;
    for (i = GROUP - 1; i >= 0; i = i - 1) begin
      if (q_msi_req[{msi_group, i[2:0]}]) begin
        msi_found = 1'b1;
        msi_bit   = i[2:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msi_group <= 3'd0;
      msi_valid <= 1'b0;
      msi_queue <= 6'd0;
    end else begin
      msi_group <= {29'd0, msi_group} == GROUPS - 1 ? 3'd0 : msi_group + 3'd1;
      if (take_msi) begin
        msi_valid <= 1'b0;
      end else if (!msi_valid && wr_state != WR_MSI_LOAD && wr_state != WR_MSI_SEND &&
                   wr_state != WR_MSI_FORM && !msi_clear_s1 && !msi_clear_s2) begin
        msi_valid <= msi_found;
        msi_queue <= {msi_group, msi_bit};
      end
    end
  end

  // cq entry writer
  en_arb_rr #(
      .N(JOBS)
  ) u_cq_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cq_req),
      .grant  (cq_grant),
      .advance(take_cq)
  );

  always @(*) begin
    cq_grant_job = 4'd0;
    for (i = 0; i < JOBS; i = i + 1) if (cq_grant[i]) cq_grant_job = i[3:0];
  end

  assign take_msi = wr_state == WR_IDLE && msi_valid && track_in_ready;
  assign take_cq = wr_state == WR_IDLE && !take_msi && cq_req != {JOBS{1'b0}} && track_in_ready;
  // wr_queue is the queue of wr_job here, so the marks compare it and skip the job table
  assign wr_mark = (dec_valid && dec_err && wr_queue == ferr_queue) ||
      (cqerr_s1 && wr_queue == done_queue_s1);
  assign wr_drop = wr_state == WR_ADDR && (job_lost[wr_job] || wr_mark);
  assign wr_cmd_fire = wr_cmd_valid && wr_cmd_ready;
  assign wr_dat_fire = wr_dat_valid && wr_dat_ready;
  assign wr_complete = (wr_state == WR_SEND || wr_state == WR_MSI_SEND) &&
      (wr_cmd_sent || wr_cmd_fire) && (wr_dat_sent || wr_dat_fire);
  assign wr_issue = wr_complete && wr_state == WR_SEND;
  assign wr_tail_next = (wr_tail + 12'd1) & wr_mask;

  // the context is read with the slot's fields, so that the cq base leaves a flop for the add
  assign ctx_rd_req = wr_state == WR_LOAD_JOB || wr_state == WR_MSI_LOAD;
  assign ctx_rd_queue = wr_state == WR_MSI_LOAD ? wr_queue : job_queue[wr_job];

  assign wr_cmd_valid = (wr_state == WR_SEND || wr_state == WR_MSI_SEND) && !wr_cmd_sent;
  assign wr_dat_valid = (wr_state == WR_SEND || wr_state == WR_MSI_SEND) && !wr_dat_sent;
  assign wr_dat_last = 1'b1;
  assign wr_cmd_job = 4'd0;
  assign wr_cmd_tagged = 1'b0;

  // The job and queue state take an issue one cycle later, so that the write ready does not fan
  // out to every queue. wr_job and wr_queue still name the entry then, and its job is kept from
  // the arbiter and from the fetch error search for that cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_s1 <= 1'b0;
    else issue_s1 <= wr_issue;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state    <= WR_IDLE;
      wr_cmd_sent <= 1'b0;
      wr_dat_sent <= 1'b0;
    end else begin
      case (wr_state)
        WR_IDLE: begin
          if (take_msi) wr_state <= WR_MSI_LOAD;
          else if (take_cq) wr_state <= WR_LOAD_JOB;
        end
        WR_LOAD_JOB: if (ctx_rd_grant) wr_state <= WR_LOAD_QUEUE;
        WR_LOAD_QUEUE: wr_state <= WR_ADDR;
        WR_ADDR: wr_state <= wr_drop ? WR_IDLE : WR_SEND;
        WR_MSI_LOAD: if (ctx_rd_grant) wr_state <= WR_MSI_FORM;
        WR_MSI_FORM: wr_state <= WR_MSI_SEND;
        default: begin
          if (wr_complete) begin
            wr_state    <= WR_IDLE;
            wr_cmd_sent <= 1'b0;
            wr_dat_sent <= 1'b0;
          end else begin
            if (wr_cmd_fire) wr_cmd_sent <= 1'b1;
            if (wr_dat_fire) wr_dat_sent <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (take_msi) wr_queue <= msi_queue;
    if (take_cq) wr_job <= cq_grant_job;

    if (wr_state == WR_LOAD_JOB) begin
      wr_queue <= job_queue[wr_job];
      wr_entry <= 256'd0;
      wr_entry[EN_CQE_CMDID+:16] <= job_cmd_id[wr_job];
      wr_entry[EN_CQE_STATUS+:8] <= job_status[wr_job];
      wr_entry[EN_CQE_SQIDX+:16] <= {4'd0, job_index[wr_job]};
      wr_entry[EN_CQE_QUEUE+:8] <= {2'd0, job_queue[wr_job]};
      wr_entry[EN_CQE_TIER+:8] <= {6'd0, job_tier[wr_job]};
      wr_entry[EN_CQE_PROFILE+:8] <= {5'd0, job_profile[wr_job]};
      wr_entry[EN_CQE_UNIT+:8] <= {6'd0, job_unit[wr_job]};
      wr_entry[EN_CQE_POOL+:8] <= {4'd0, job_pool[wr_job]};
      wr_entry[EN_CQE_CLEN+:32] <= job_clen[wr_job];
      wr_entry[EN_CQE_RESULT+:64] <= job_result[wr_job];
      wr_entry[EN_CQE_LEN+:32] <= job_len[wr_job];
    end

    if (wr_state == WR_LOAD_QUEUE) begin
      job_coal_time[wr_job] <= ctx_coal_time;
      wr_base <= ctx_cq_base;
      wr_tail <= q_cq_tail[wr_queue];
      wr_mask <= ~(12'hFFF << cfg_q_size[wr_queue*4+:4]);
      wr_phase <= q_phase[wr_queue];
    end

    if (wr_state == WR_ADDR) begin
      wr_cmd_addr <= {wr_base + {47'd0, wr_tail}, 5'd0};
      wr_cmd_len  <= EN_CQE_BYTES[12:0];
      wr_dat_data <= wr_entry | ({255'd0, wr_phase} << EN_CQE_PHASE);
    end

    if (wr_state == WR_MSI_FORM) begin
      wr_cmd_addr <= {ctx_msi_addr, 2'd0};
      wr_cmd_len  <= 13'd4;
      wr_dat_data <= {224'd0, ctx_msi_data};
    end
  end

endmodule
