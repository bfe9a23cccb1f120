module en_host_chk #(
    parameter int QUEUES = 64,
    parameter int MEM_LATENCY = 120
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic treg_valid,
    input logic treg_done,
    input logic creg_valid,
    input logic creg_done,
    input logic rd_cmd_valid,
    input logic rd_cmd_ready,
    input logic [63:0] rd_cmd_addr,
    input logic wr_cmd_valid,
    input logic wr_cmd_ready,
    input logic [63:0] wr_cmd_addr,
    input logic [12:0] wr_cmd_len,
    input logic wr_dat_valid,
    input logic wr_dat_ready,
    input logic [255:0] wr_dat_data,
    input logic adm_valid,
    input logic adm_ready,
    input logic [3:0] adm_job,
    input logic [63:0] adm_sgl,
    input logic [31:0] adm_len,
    input logic job_start_valid,
    input logic [3:0] job_start_job,
    input logic [15:0] cpl_slot_free,
    input logic [QUEUES-1:0] cfg_q_drain,
    input logic [QUEUES-1:0] cfg_q_enable,
    input logic [QUEUES*5-1:0] sts_q_inflight,
    input logic [4:0] sts_jobs
);

  logic forward_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) forward_open <= 1'b0;
    else if (treg_valid || creg_valid) forward_open <= 1'b1;
    else if (treg_done || creg_done) forward_open <= 1'b0;
  end

  // responses held until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("en_host: write response dropped or changed");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("en_host: read response dropped or changed");

  // one forwarded access at a time
  a_forward_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      (treg_valid || creg_valid) |-> !forward_open && !(treg_valid && creg_valid))
  else $error("en_host: forwarded access while one is outstanding");

  // streams hold their payload
  a_rd_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(
      rd_cmd_addr
  ))
  else $error("en_host: sq fetch command dropped or changed");

  a_wr_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid && $stable(
      {wr_cmd_addr, wr_cmd_len}
  ))
  else $error("en_host: write command dropped or changed");

  a_wr_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_dat_valid && !wr_dat_ready |=> wr_dat_valid && $stable(
      wr_dat_data
  ))
  else $error("en_host: write data dropped or changed");

  a_adm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid && !adm_ready |=> adm_valid && $stable(
      {adm_job, adm_sgl}
  ))
  else $error("en_host: admission dropped or changed");

  a_jobs_range :
  assert property (@(posedge clk) disable iff (!rst_n) sts_jobs <= 5'd16)
  else $error("en_host: %0d jobs in flight", sts_jobs);

  // drain bound from the work in flight
  localparam longint DrainBase = 8192;
  localparam longint DrainTrips = 8;
  localparam longint DrainBytesPerCycle = 4;

  longint latency;
  longint job_len[16];
  longint drain_count[QUEUES];
  longint drain_limit[QUEUES];
  logic [15:0] drain_jobs[QUEUES];

  initial begin
    if (!$value$plusargs("latency=%d", latency)) latency = MEM_LATENCY;
  end

  always_ff @(posedge clk) begin
    if (job_start_valid) job_len[job_start_job] <= 0;
    if (adm_valid && adm_ready) job_len[adm_job] <= longint'(adm_len);
  end

  // a job fetched but not yet admitted adds its len once it is admitted
  function automatic longint bound_of(logic [15:0] jobs);
    longint bytes = 0;
    for (int j = 0; j < 16; j++) if (jobs[j]) bytes += job_len[j];
    return DrainBase + $countones(jobs) * DrainTrips * latency + bytes / DrainBytesPerCycle;
  endfunction

  for (genvar q = 0; q < QUEUES; q++) begin : g_drain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_count[q] <= 0;
        drain_limit[q] <= 0;
        drain_jobs[q]  <= '0;
      end else if ((cfg_q_drain[q] || !cfg_q_enable[q]) && sts_q_inflight[q*5+:5] != 5'd0) begin
        drain_count[q] <= drain_count[q] + 1;
        if (drain_count[q] == 0) begin
          drain_jobs[q]  <= ~cpl_slot_free;
          drain_limit[q] <= bound_of(~cpl_slot_free);
        end else begin
          drain_jobs[q] <= drain_jobs[q] & ~cpl_slot_free;
          if (bound_of(drain_jobs[q]) > drain_limit[q]) drain_limit[q] <= bound_of(drain_jobs[q]);
        end
      end else begin
        if (drain_count[q] != 0)
          $display(
              "en_host: queue %0d drained in %0d cycles, bound %0d",
              q,
              drain_count[q],
              drain_limit[q]
          );
        drain_count[q] <= 0;
      end
    end

    a_drain_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_count[q] == 0 || drain_count[q] < drain_limit[q])
    else
      $error(
          "en_host: queue %0d still has jobs %0d cycles after drain (bound %0d)",
          q,
          drain_count[q],
          drain_limit[q]
      );
  end

endmodule

bind en_host en_host_chk #(
    .QUEUES(QUEUES)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .treg_valid     (treg_valid),
    .treg_done      (treg_done),
    .creg_valid     (creg_valid),
    .creg_done      (creg_done),
    .rd_cmd_valid   (rd_cmd_valid),
    .rd_cmd_ready   (rd_cmd_ready),
    .rd_cmd_addr    (rd_cmd_addr),
    .wr_cmd_valid   (wr_cmd_valid),
    .wr_cmd_ready   (wr_cmd_ready),
    .wr_cmd_addr    (wr_cmd_addr),
    .wr_cmd_len     (wr_cmd_len),
    .wr_dat_valid   (wr_dat_valid),
    .wr_dat_ready   (wr_dat_ready),
    .wr_dat_data    (wr_dat_data),
    .adm_valid      (adm_valid),
    .adm_ready      (adm_ready),
    .adm_job        (adm_job),
    .adm_sgl        (adm_sgl),
    .adm_len        (adm_len),
    .job_start_valid(job_start_valid),
    .job_start_job  (job_start_job),
    .cpl_slot_free  (cpl_slot_free),
    .cfg_q_drain    (cfg_q_drain),
    .cfg_q_enable   (cfg_q_enable),
    .sts_q_inflight (sts_q_inflight),
    .sts_jobs       (sts_jobs)
);
