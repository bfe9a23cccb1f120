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
    input logic [15:0] adm_sglcnt,
    input logic gadm_valid,
    input logic gadm_ready,
    input logic [3:0] gadm_job,
    input logic [15:0] gadm_sglcnt,
    input logic gcpl_valid,
    input logic gcpl_ready,
    input logic [3:0] gcpl_job,
    input logic [31:0] gcpl_clen,
    input logic [31:0] gcpl_len,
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
  localparam longint ReadBase = 4096;
  localparam longint ListMax = 65535;
  localparam longint RecordBytes = 64'd1 << 33;

  longint latency;
  longint jitter;
  longint object_bytes;
  longint job_term[16];
  longint job_list[16];
  logic [15:0] job_known;
  logic [15:0] job_listed;

  initial begin
    if (!$value$plusargs("latency=%d", latency)) latency = longint'(MEM_LATENCY);
    if ($value$plusargs("jitter=%d", jitter)) latency += jitter;
    if (!$value$plusargs("drain_bytes=%d", object_bytes)) object_bytes = RecordBytes;
  end

  function automatic longint list_term(longint entries);
    return entries * 4 + entries * latency / 8;
  endfunction

  function automatic longint put_term(longint len, longint entries);
    return len / 4 + list_term(entries);
  endfunction

  function automatic longint read_term(longint clen, longint len, longint entries);
    return ReadBase + DrainTrips * latency + 2 * clen + 3 * len + (clen + len) * latency / 256 +
        list_term(entries);
  endfunction

  // an unknown term counts as the largest object the test may hold
  function automatic longint cap_term(logic [3:0] j);
    return ReadBase + DrainTrips * latency + 3 * object_bytes + object_bytes * latency / 256 +
        list_term(job_listed[j] ? job_list[j] : ListMax);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_known  <= '0;
      job_listed <= '0;
    end else begin
      if (job_start_valid) begin
        job_term[job_start_job]   <= 0;
        job_known[job_start_job]  <= 1'b0;
        job_listed[job_start_job] <= 1'b0;
      end
      if (adm_valid && adm_ready) begin
        job_term[adm_job]  <= put_term(longint'(adm_len), longint'(adm_sglcnt));
        job_known[adm_job] <= 1'b1;
      end
      if (gadm_valid && gadm_ready) begin
        job_list[gadm_job]   <= longint'(gadm_sglcnt);
        job_listed[gadm_job] <= 1'b1;
      end
      if (gcpl_valid && gcpl_ready) begin
        job_term[gcpl_job] <= read_term(longint'(gcpl_clen), longint'(gcpl_len), job_list[gcpl_job]);
        job_known[gcpl_job] <= 1'b1;
      end
    end
  end

  a_drain_bytes_put :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid && adm_ready |-> longint'(adm_len) <= object_bytes)
  else $error("en_host: PUT of %0d bytes above +drain_bytes=%0d", adm_len, object_bytes);

  a_drain_bytes_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcpl_valid && gcpl_ready |-> longint'(gcpl_clen) + longint'(gcpl_len) <= object_bytes)
  else
    $error(
        "en_host: record of clen %0d and len %0d above +drain_bytes=%0d",
        gcpl_clen,
        gcpl_len,
        object_bytes
    );

  a_gcpl_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcpl_valid && gcpl_ready |-> job_listed[gcpl_job])
  else $error("en_host: gcpl of job %0d before its gadm", gcpl_job);

  function automatic longint known_sum(logic [15:0] jobs);
    longint sum = 0;
    for (int j = 0; j < 16; j++) if (jobs[j] && job_known[j]) sum += job_term[j];
    return sum;
  endfunction

  function automatic longint cap_sum(logic [15:0] jobs);
    longint sum = 0;
    for (int j = 0; j < 16; j++) if (jobs[j]) sum += cap_term(4'(j));
    return sum;
  endfunction

  // a job leaves the open set when its term is known or its slot frees without one
  function automatic logic [15:0] still_open(logic [15:0] jobs);
    return jobs & ~job_known & ~cpl_slot_free;
  endfunction

  for (genvar q = 0; q < QUEUES; q++) begin : g_drain
    longint count;
    longint base;
    longint known;
    logic [15:0] open;
    longint settle_count;
    longint settle_base;
    longint settle_known;
    logic [15:0] settle_open;
    logic settling;
    logic draining;
    logic ending;
    logic unsettled;

    assign draining = (cfg_q_drain[q] || !cfg_q_enable[q]) && sts_q_inflight[q*5+:5] != 5'd0;
    assign ending = !draining && count != 0;
    assign unsettled = count >= base + known + known_sum(open) && still_open(open) != 0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count <= 0;
        open <= '0;
        settling <= 1'b0;
        settle_open <= '0;
      end else begin
        if (settling) begin
          settle_known <= settle_known + known_sum(settle_open);
          settle_open  <= still_open(settle_open);
          if (settle_count < settle_base + settle_known || settle_open == 0) settling <= 1'b0;
        end

        if (draining) begin
          count <= count + 1;
          if (count == 0) begin
            base  <= DrainBase + $countones(~cpl_slot_free) * DrainTrips * latency;
            known <= known_sum(~cpl_slot_free);
            open  <= still_open(~cpl_slot_free);
          end else begin
            known <= known + known_sum(open);
            open  <= still_open(open);
          end
        end else if (ending) begin
          $display("en_host: queue %0d drained in %0d cycles, bound %0d%s", q, count,
                   base + known + known_sum(open), still_open(open) != 0 ? " so far" : "");
          count <= 0;

          // ended above the terms known so far, so the others decide
          if (unsettled) begin
            settling <= 1'b1;
            settle_count <= count;
            settle_base <= base;
            settle_known <= known + known_sum(open);
            settle_open <= still_open(open);
          end
        end
      end
    end

    a_drain_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        count == 0 || count < base + known + cap_sum(open))
    else
      $error(
          "en_host: queue %0d still has jobs %0d cycles after drain (bound %0d%s)",
          q,
          count,
          base + known + cap_sum(open),
          open != 0 ? ", unknown terms at their cap" : ""
      );

    a_drain_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        settling && settle_open == 0 |-> settle_count < settle_base + settle_known)
    else
      $error(
          "en_host: queue %0d drained in %0d cycles, above its bound %0d",
          q,
          settle_count,
          settle_base + settle_known
      );

    a_drain_settle_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        settling && ending && unsettled |-> settle_count < settle_base + settle_known)
    else $error("en_host: queue %0d drained again before its previous bound was known", q);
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
    .adm_sglcnt     (adm_sglcnt),
    .gadm_valid     (gadm_valid),
    .gadm_ready     (gadm_ready),
    .gadm_job       (gadm_job),
    .gadm_sglcnt    (gadm_sglcnt),
    .gcpl_valid     (gcpl_valid),
    .gcpl_ready     (gcpl_ready),
    .gcpl_job       (gcpl_job),
    .gcpl_clen      (gcpl_clen),
    .gcpl_len       (gcpl_len),
    .job_start_valid(job_start_valid),
    .job_start_job  (job_start_job),
    .cpl_slot_free  (cpl_slot_free),
    .cfg_q_drain    (cfg_q_drain),
    .cfg_q_enable   (cfg_q_enable),
    .sts_q_inflight (sts_q_inflight),
    .sts_jobs       (sts_jobs)
);
