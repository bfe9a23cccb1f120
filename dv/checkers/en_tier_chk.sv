module en_tier_chk (
    input logic clk,
    input logic rst_n,

    input logic        treg_valid,
    input logic        treg_done,
    input logic        adm_valid,
    input logic        adm_ready,
    input logic [ 3:0] adm_job,
    input logic [31:0] adm_len,
    input logic [63:0] adm_ctime,
    input logic [ 5:0] adm_policy,
    input logic        madm_valid,
    input logic        madm_ready,
    input logic [ 3:0] madm_job,
    input logic [31:0] madm_clen,
    input logic [ 1:0] madm_tier,
    input logic [63:0] madm_rec,
    input logic        mres_valid,
    input logic        mres_ready,
    input logic [ 3:0] mres_job,
    input logic [ 7:0] mres_status,
    input logic [ 1:0] mres_tier,
    input logic [ 4:0] mres_k,
    input logic [ 2:0] mres_m,
    input logic        mres_fmt,
    input logic        wplan_mig,
    input logic        wplan_fmt,
    input logic [63:0] wplan_rec,
    input logic        tcpl_valid,
    input logic        tcpl_ready,
    input logic [ 3:0] tcpl_job,
    input logic [ 7:0] tcpl_status,
    input logic        splan_valid,
    input logic        splan_ready,
    input logic [ 3:0] splan_job,
    input logic [31:0] splan_len,
    input logic        wplan_valid,
    input logic        wplan_ready,
    input logic [ 3:0] wplan_job,
    input logic [ 4:0] wplan_k,
    input logic [ 2:0] wplan_m,
    input logic [ 2:0] wplan_l,
    input logic [ 3:0] wplan_pool,
    input logic [ 1:0] wplan_tier,
    input logic [ 7:0] prof_busy,
    input logic [ 2:0] wplan_profile,
    input logic        adm_waiting,
    input logic        pq_ok,
    input logic [17:0] pq_avail,
    input logic [ 4:0] pq_need,
    input logic        clk_carry,
    input logic        clk_carry_true
);

  // one register request at a time, answered once
  logic treg_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) treg_open <= 1'b0;
    else if (treg_valid) treg_open <= 1'b1;
    else if (treg_done) treg_open <= 1'b0;
  end

  a_treg_one :
  assert property (@(posedge clk) disable iff (!rst_n) treg_valid |-> !treg_open)
  else $error("en_tier: register request while one is open");

  a_treg_done :
  assert property (@(posedge clk) disable iff (!rst_n) treg_done |-> treg_open)
  else $error("en_tier: register response without a request");

  a_adm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid && !adm_ready |=> adm_valid && $stable(
      {adm_job, adm_len, adm_ctime, adm_policy}
  ))
  else $error("en_tier: admission request dropped or changed while stalled");

  a_madm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      madm_valid && !madm_ready |=> madm_valid && $stable(
      {madm_job, madm_clen, madm_tier, madm_rec}
  ))
  else $error("en_tier: migrate request dropped or changed while stalled");

  // one admission machine, one request taken at a time
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(adm_valid && adm_ready && madm_valid && madm_ready))
  else $error("en_tier: PUT and MIGRATE admissions taken in one cycle");

  a_mres_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mres_valid && !mres_ready |=> mres_valid && $stable(
      {mres_job, mres_status, mres_tier, mres_k, mres_m, mres_fmt}
  ))
  else $error("en_tier: mres dropped or changed while stalled");

  a_mres_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      mres_valid |-> mres_status inside {8'd0, 8'd1, 8'd2, 8'd3, 8'd4, 8'd8})
  else $error("en_tier: mres status %0d", mres_status);

  // a MIGRATE gets a write plan exactly when it is answered OK, and never a source plan
  a_mres_plan :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mres_valid
  ) |-> (mres_status == 8'd0) == (wplan_valid && wplan_mig))
  else $error("en_tier: mres status %0d with wplan %0d", mres_status, wplan_valid);

  // the result of an OK MIGRATE names the format of its plan
  a_mres_fmt :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mres_valid
  ) && (mres_status == 8'd0) |-> mres_fmt == wplan_fmt)
  else $error("en_tier: mres fmt %0d with plan fmt %0d", mres_fmt, wplan_fmt);

  a_mig_no_splan :
  assert property (@(posedge clk) disable iff (!rst_n)
      wplan_valid && wplan_mig |-> !splan_valid && !tcpl_valid)
  else $error("en_tier: MIGRATE plan with a source plan or tcpl");

  a_tcpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcpl_valid && !tcpl_ready |=> tcpl_valid && $stable(
      {tcpl_job, tcpl_status}
  ))
  else $error("en_tier: tcpl dropped or changed while stalled");

  a_tcpl_status :
  assert property (@(posedge clk) disable iff (!rst_n) tcpl_valid |-> tcpl_status inside {8'd1, 8'd2, 8'd3, 8'd4})
  else $error("en_tier: tcpl status %0d", tcpl_status);

  a_splan_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      splan_valid && !splan_ready |=> splan_valid && $stable(
      {splan_job, splan_len}
  ))
  else $error("en_tier: splan dropped or changed while stalled");

  a_wplan_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wplan_valid && !wplan_ready |=> wplan_valid && $stable(
      {wplan_job, wplan_k, wplan_m, wplan_l, wplan_pool, wplan_tier, wplan_mig, wplan_fmt, wplan_rec}
  ))
  else $error("en_tier: wplan dropped or changed while stalled");

  a_wplan_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wplan_valid |-> wplan_k >= 5'd1 && wplan_k <= 5'd16 && wplan_m <= 3'd4 && wplan_l <= wplan_m &&
      prof_busy[wplan_profile])
  else $error("en_tier: plan k %0d m %0d l %0d or its profile not busy", wplan_k, wplan_m, wplan_l);

  // a waiting admission never loses buffers it counted, unless the pool fails or is disabled
  a_wait_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_waiting && pq_ok |-> pq_avail >= {13'd0, pq_need})
  else $error("en_tier: waiting admission counts %0d buffers for a need of %0d", pq_avail, pq_need);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(tcpl_valid && (splan_valid || wplan_valid)))
  else $error("en_tier: tcpl and a plan for one admission");

  // the carry found a cycle early is the carry of this cycle's low-half sum
  a_clk_carry :
  assert property (@(posedge clk) disable iff (!rst_n) clk_carry == clk_carry_true)
  else
    $error(
        "en_tier: early clock carry %0d, true carry %0d",
        $sampled(
            clk_carry
        ),
        $sampled(
            clk_carry_true
        )
    );

endmodule

bind en_tier en_tier_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .treg_valid    (treg_valid),
    .treg_done     (treg_done),
    .adm_valid     (adm_valid),
    .adm_ready     (adm_ready),
    .adm_job       (adm_job),
    .adm_len       (adm_len),
    .adm_ctime     (adm_ctime),
    .adm_policy    (adm_policy),
    .madm_valid    (madm_valid),
    .madm_ready    (madm_ready),
    .madm_job      (madm_job),
    .madm_clen     (madm_clen),
    .madm_tier     (madm_tier),
    .madm_rec      (madm_rec),
    .mres_valid    (mres_valid),
    .mres_ready    (mres_ready),
    .mres_job      (mres_job),
    .mres_status   (mres_status),
    .mres_tier     (mres_tier),
    .mres_k        (mres_k),
    .mres_m        (mres_m),
    .mres_fmt      (mres_fmt),
    .wplan_mig     (wplan_mig),
    .wplan_fmt     (wplan_fmt),
    .wplan_rec     (wplan_rec),
    .tcpl_valid    (tcpl_valid),
    .tcpl_ready    (tcpl_ready),
    .tcpl_job      (tcpl_job),
    .tcpl_status   (tcpl_status),
    .splan_valid   (splan_valid),
    .splan_ready   (splan_ready),
    .splan_job     (splan_job),
    .splan_len     (splan_len),
    .wplan_valid   (wplan_valid),
    .wplan_ready   (wplan_ready),
    .wplan_job     (wplan_job),
    .wplan_k       (wplan_k),
    .wplan_m       (wplan_m),
    .wplan_l       (wplan_l),
    .wplan_pool    (wplan_pool),
    .wplan_tier    (wplan_tier),
    .prof_busy     (prof_busy),
    .wplan_profile (wplan_profile),
    .adm_waiting   (u_adm.adm_state == 3'd2),
    .pq_ok         (pq_ok),
    .pq_avail      (pq_avail),
    .pq_need       (pq_need),
    .clk_carry     (clk_carry),
    .clk_carry_true(clk_low_sum[32])
);
