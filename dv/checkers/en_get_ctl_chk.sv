module en_get_ctl_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         gadm_valid,
    input logic         gadm_ready,
    input logic         gcpl_valid,
    input logic         gcpl_ready,
    input logic [  3:0] gcpl_job,
    input logic [  7:0] gcpl_status,
    input logic [ 63:0] gcpl_result,
    input logic         dec_busy,
    input logic         dec_cmd_valid,
    input logic         dec_cmd_ready,
    input logic         dec_cmd_check,
    input logic [  2:0] dec_cmd_profile,
    input logic [ 15:0] dec_cmd_erase,
    input logic [ 19:0] dec_cmd_surv,
    input logic         dec_dat_valid,
    input logic         dec_dat_ready,
    input logic [255:0] dec_dat_data,
    input logic [  4:0] dec_dat_col,
    input logic [  8:0] dec_dat_word,
    input logic         dec_dat_last,
    input logic [  9:0] dec_dat_words,
    input logic         dec_par_valid,
    input logic         dec_par_ready,
    input logic         dec_chk_valid,
    input logic         dec_chk_ready,
    input logic         gjob_valid,
    input logic         gjob_ready,
    input logic [  3:0] gjob_job,
    input logic [ 63:0] gjob_sgl,
    input logic [ 15:0] gjob_sglcnt,
    input logic [ 31:0] gjob_len,
    input logic         gstr_valid,
    input logic         gstr_ready,
    input logic [255:0] gstr_data,
    input logic [  5:0] gstr_bytes,
    input logic         gstr_last,
    input logic         gend_valid,
    input logic [  3:0] gend_job,
    input logic [  1:0] slot_used,
    input logic [  1:0] slot_decoded,
    input logic [  3:0] slot_job0,
    input logic [  3:0] slot_job1,
    input logic [  1:0] rs_jobs,
    input logic [  7:0] gprof_busy,
    input logic         rec_check,
    input logic [  7:0] rec_profile,
    input logic [  1:0] slot_busy,
    input logic         cpl_load,
    input logic         cpl_slot,
    input logic         madm_valid,
    input logic         madm_ready,
    input logic [  3:0] madm_job,
    input logic         mobj_valid,
    input logic         mobj_ready,
    input logic [  3:0] mobj_job,
    input logic         mobj_last,
    input logic         mgo_valid,
    input logic         mgo_ready,
    input logic [  3:0] mgo_job,
    input logic         mgo_ok,
    input logic         mig_busy,
    input logic         gcpl_rel,
    input logic         ver_done,
    input logic         fin_idle,
    input logic         fin_early,
    input logic         fin_early_go,
    input logic         plan_valid,
    input logic         plan_ready,
    input logic [ 63:0] plan_support,
    input logic [ 63:0] plan_profile_support,
    input logic         plan_res_valid,
    input logic         plan_res_ready,
    input logic         plan_res_unrec,
    input logic [  1:0] slot_scrub,
    input logic [  1:0] slot_mig,
    input logic [ 15:0] slot_k,
    input logic         ver_busy,
    input logic         ver_slot,
    input logic         phb_busy,
    input logic         phb_slot,
    input logic         pha_early,
    input logic         solve_take,
    input logic         solve_slot,
    input logic         solve_now,
    input logic         solve_late,
    input logic         early_kept,
    input logic         pha_slot,
    input logic         pha_q_valid,
    input logic         pha_q_slot,
    input logic         pha_start_ready,
    input logic [  2:0] par_drop,
    input logic [  3:0] rd_cmd_valid,
    input logic [  3:0] rd_cmd_ready,
    input logic [255:0] rd_cmd_addr,
    input logic [ 95:0] rd_cmd_len,
    input logic [  3:0] rd_cmd_tagged,
    input logic [  3:0] rd_cmd_eop,
    input logic [  3:0] rd_dat_valid,
    input logic [  3:0] rd_credit,
    input logic         rpt_cmd_valid,
    input logic         rpt_cmd_ready,
    input logic [ 63:0] rpt_cmd_addr,
    input logic [ 12:0] rpt_cmd_len,
    input logic         rpt_dat_valid,
    input logic         rpt_dat_ready,
    input logic [255:0] rpt_dat_data,
    input logic         rpt_dat_last
);

  localparam int BEAT_QUEUE = 128;
  localparam int EARLY_WAIT = 43;

  // handshakes
  a_gcpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcpl_valid && !gcpl_ready |=> gcpl_valid && $stable(
      {gcpl_job, gcpl_status, gcpl_result}
  ))
  else $error("en_get_ctl: gcpl changed while stalled");

  a_dec_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_cmd_valid && !dec_cmd_ready |=> dec_cmd_valid &&
      $stable(
      {dec_cmd_check, dec_cmd_profile, dec_cmd_erase, dec_cmd_surv}
  ))
  else $error("en_get_ctl: dec_cmd changed while stalled");

  a_dec_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_dat_valid && !dec_dat_ready |=> dec_dat_valid &&
      $stable(
      {dec_dat_data, dec_dat_col, dec_dat_word, dec_dat_last, dec_dat_words}
  ))
  else $error("en_get_ctl: dec_dat changed while stalled");

  a_gjob_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gjob_valid && !gjob_ready |=> gjob_valid && $stable(
      {gjob_job, gjob_sgl, gjob_sglcnt, gjob_len}
  ))
  else $error("en_get_ctl: gjob changed while stalled");

  a_gstr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gstr_valid && !gstr_ready |=> gstr_valid && $stable(
      {gstr_data, gstr_bytes, gstr_last}
  ))
  else $error("en_get_ctl: gstr changed while stalled");

  a_rpt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_cmd_valid && !rpt_cmd_ready |=> rpt_cmd_valid && $stable(
      {rpt_cmd_addr, rpt_cmd_len}
  ))
  else $error("en_get_ctl: report command changed while stalled");

  a_rpt_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_dat_valid && !rpt_dat_ready |=> rpt_dat_valid && $stable(
      {rpt_dat_data, rpt_dat_last}
  ))
  else $error("en_get_ctl: report word changed while stalled");

  // read commands
  for (genvar c = 0; c < 4; c++) begin : g_rd
    a_rd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_cmd_valid[c] && !rd_cmd_ready[c] |=> rd_cmd_valid[c] &&
        $stable(
        {rd_cmd_addr[c*64+:64], rd_cmd_len[c*24+:24]}
    ))
    else $error("en_get_ctl: read client %0d command changed while stalled", c);

    a_rd_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_cmd_valid[c] |-> rd_cmd_addr[c*64+:6] == 6'd0 && rd_cmd_len[c*24+:6] == 6'd0 &&
        rd_cmd_len[c*24+:24] != 24'd0 && rd_cmd_tagged[c] && rd_cmd_eop[c])
    else $error("en_get_ctl: read client %0d command is not whole tagged beats", c);
  end

  // beats held by the buffered clients
  int held[2:3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held[2] <= 0;
      held[3] <= 0;
    end else begin
      held[2] <= held[2] + int'(rd_dat_valid[2]) - int'(rd_credit[2]);
      held[3] <= held[3] + int'(rd_dat_valid[3]) - int'(rd_credit[3]);
    end
  end

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      held[2] >= 0 && held[2] <= BEAT_QUEUE && held[3] >= 0 && held[3] <= BEAT_QUEUE)
  else $error("en_get_ctl: buffered beats %0d and %0d outside the queue", held[2], held[3]);

  // decoder role
  a_dec_busy_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cmd_valid || dec_dat_valid |-> dec_busy)
  else $error("en_get_ctl: en_rs traffic without dec_busy");

  a_dec_busy_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_par_valid && dec_par_ready || dec_chk_valid && dec_chk_ready |-> dec_busy)
  else $error("en_get_ctl: en_rs result taken without dec_busy");

  a_rs_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) rs_jobs <= 2'd2)
  else $error("en_get_ctl: %0d decoder jobs for two slots", rs_jobs);

  a_col_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_dat_valid |-> dec_dat_words != 10'd0 && {1'b0, dec_dat_word} < dec_dat_words &&
      (!dec_dat_last || {1'b0, dec_dat_word} == dec_dat_words - 10'd1))
  else $error("en_get_ctl: column word %0d of %0d", dec_dat_word, dec_dat_words);

  a_rs_check_erase :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_cmd_valid |-> (dec_cmd_check ? dec_cmd_erase == 16'd0 :
                         dec_cmd_erase != 16'd0 && $countones(
      dec_cmd_erase
  ) <= 4))
  else $error("en_get_ctl: dec_cmd erase %h with check %0d", dec_cmd_erase, dec_cmd_check);

  a_rs_surv :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_cmd_valid && !dec_cmd_check |-> dec_cmd_surv != 20'd0 &&
      (dec_cmd_surv[15:0] & dec_cmd_erase) == 16'd0)
  else $error("en_get_ctl: dec_cmd survivors %h hold an erased shard of %h", dec_cmd_surv,
              dec_cmd_erase);

  // repair plan
  a_plan_support :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid |-> plan_support == plan_profile_support)
  else $error("en_get_ctl: plan requested with supports %h, the profile holds %h", plan_support,
              plan_profile_support);

  logic plan_taken;
  logic plan_unrec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_taken <= 1'b0;
      plan_unrec <= 1'b0;
    end else begin
      if (fin_idle) plan_taken <= 1'b0;
      if (plan_res_valid && plan_res_ready) begin
        plan_taken <= 1'b1;
        plan_unrec <= plan_res_unrec;
      end
    end
  end

  a_early_planned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_early_go |-> plan_taken && !plan_unrec)
  else $error("en_get_ctl: early phase A started without a recoverable plan of E0");

  a_plan_one :
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid |-> plan_ready)
  else $error("en_get_ctl: plan requested while the plan unit is busy");

  int early_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) early_wait <= 0;
    else if (ver_done && !fin_idle && fin_early) early_wait <= early_wait + 1;
    else early_wait <= 0;
  end

  a_early_wait :
  assert property (@(posedge clk) disable iff (!rst_n) early_wait <= EARLY_WAIT)
  else $error("en_get_ctl: verify result waited %0d cycles for an early pass", early_wait);

  // compressed stream
  int gjob_taken;
  int gstr_ended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gjob_taken <= 0;
      gstr_ended <= 0;
    end else begin
      if (gjob_valid && gjob_ready) gjob_taken <= gjob_taken + 1;
      if (gstr_valid && gstr_ready && gstr_last) gstr_ended <= gstr_ended + 1;
    end
  end

  a_gstr_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) gstr_valid |-> gjob_taken > gstr_ended)
  else $error("en_get_ctl: gstr word before its gjob");

  a_gjob_one :
  assert property (@(posedge clk) disable iff (!rst_n) gjob_valid |-> gjob_taken <= gstr_ended + 1)
  else $error("en_get_ctl: gjob while two objects are still open");

  a_gstr_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      gstr_valid |-> gstr_bytes != 6'd0 && gstr_bytes <= 6'd32 && (gstr_last || gstr_bytes == 6'd32))
  else $error("en_get_ctl: gstr word of %0d bytes", gstr_bytes);

  a_rpt_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_cmd_valid |-> rpt_cmd_len == 13'd16 && rpt_cmd_addr[5:0] <= 6'd48)
  else $error("en_get_ctl: report command of %0d bytes at %h", rpt_cmd_len, rpt_cmd_addr);

  // completions
  a_gend_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      gend_valid |-> slot_used[0] && slot_decoded[0] && slot_job0 == gend_job ||
                     slot_used[1] && slot_decoded[1] && slot_job1 == gend_job)
  else $error("en_get_ctl: gend of job %0d, which is not decoding", gend_job);

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n) gcpl_valid |-> gcpl_status <= 8'h09)
  else $error("en_get_ctl: completion status %0d", gcpl_status);

  // survivor set of a get in result bits 51:32
  logic cpl_get;
  logic [4:0] cpl_k;

  always_ff @(posedge clk) begin
    if (cpl_load) begin
      cpl_get <= !slot_scrub[cpl_slot] && !slot_mig[cpl_slot];
      cpl_k   <= slot_k[cpl_slot*8+:5];
    end
  end

  wire cpl_lost = (gcpl_result[15:0] & 16'((32'd1 << cpl_k) - 1)) != 16'd0;

  a_gcpl_surv_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcpl_valid && cpl_get && (gcpl_status inside {8'h01, 8'h06} || !cpl_lost) |->
      gcpl_result[51:32] == 20'd0)
  else $error("en_get_ctl: GET completion %0d with survivors %h", gcpl_status,
              gcpl_result[51:32]);

  a_gcpl_surv_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcpl_valid && cpl_get && gcpl_status inside {8'h00, 8'h07, 8'h09} && cpl_lost |->
      gcpl_result[51:32] != 20'd0 && (gcpl_result[51:32] & gcpl_result[19:0]) == 20'd0)
  else $error("en_get_ctl: GET completion %0d with survivors %h and erasures %h", gcpl_status,
              gcpl_result[51:32], gcpl_result[19:0]);

  // profile busy around the record check
  logic [7:0] busy_past;
  always_ff @(posedge clk) busy_past <= gprof_busy;

  a_busy_before_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_check && rec_profile < 8'd8 |-> gprof_busy[rec_profile[2:0]] &&
      busy_past[rec_profile[2:0]])
  else $error("en_get_ctl: profile %0d compared before it was busy for two cycles", rec_profile);

  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_busy_until_cpl :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        slot_busy[s]
    ) |-> $past(
        cpl_load && cpl_slot == s
    ))
    else $error("en_get_ctl: slot %0d left its profile before completing", s);
  end

  a_ver_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) ver_done && !fin_idle |=> ver_done)
  else $error("en_get_ctl: verify result dropped while the result stage is busy");

  // early phase a
  a_no_output_before_verify :
  assert property (@(posedge clk) disable iff (!rst_n)
      phb_busy && ver_busy |-> phb_slot != ver_slot)
  else $error("en_get_ctl: phase B holds the job whose verify pass runs");

  a_early_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_load && pha_early |-> cpl_slot != pha_slot)
  else $error("en_get_ctl: slot %0d completed while its early stripe is in flight", cpl_slot);

  a_early_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      pha_early && pha_start_ready && pha_q_valid |-> pha_q_slot == pha_slot)
  else $error("en_get_ctl: early stripe of slot %0d decided by slot %0d", pha_slot, pha_q_slot);

  // a setup result counts only once the early stripe of its slot is kept
  a_solve_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(solve_now && solve_late))
  else $error("en_get_ctl: two setup results credited in one cycle");

  a_early_solve_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_take && pha_early && solve_slot == pha_slot |-> early_kept)
  else $error("en_get_ctl: setup result of slot %0d credited before its early stripe is kept",
              solve_slot);

  a_drop_rows :
  assert property (@(posedge clk) disable iff (!rst_n) par_drop <= 3'd4)
  else $error("en_get_ctl: %0d rows to drop", par_drop);

  // migrate
  a_madm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      madm_valid && !madm_ready |=> madm_valid && $stable(
      madm_job
  ))
  else $error("en_get_ctl: madm changed while stalled");

  a_mobj_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mobj_valid && !mobj_ready |=> mobj_valid && $stable(
      {mobj_job, mobj_last}
  ))
  else $error("en_get_ctl: mobj changed while stalled");

  a_mgo_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgo_valid && !mgo_ready |=> mgo_valid && $stable(
      {mgo_job, mgo_ok}
  ))
  else $error("en_get_ctl: mgo changed while stalled");

  a_mig_roles :
  assert property (@(posedge clk) disable iff (!rst_n)
      madm_valid || mobj_valid || mgo_valid |-> mig_busy && dec_busy)
  else $error("en_get_ctl: migrate traffic without both roles busy");

  a_rel_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcpl_valid && gcpl_rel |-> gcpl_status inside {8'h00, 8'h05, 8'h07, 8'h09})
  else $error("en_get_ctl: buffers released with status %0d", gcpl_status);

  a_gadm_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({gadm_valid, gadm_ready}))
  else $error("en_get_ctl: gadm handshake unknown");

endmodule

bind en_get_ctl en_get_ctl_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .gadm_valid     (gadm_valid),
    .gadm_ready     (gadm_ready),
    .gcpl_valid     (gcpl_valid),
    .gcpl_ready     (gcpl_ready),
    .gcpl_job       (gcpl_job),
    .gcpl_status    (gcpl_status),
    .gcpl_result    (gcpl_result),
    .dec_busy       (dec_busy),
    .dec_cmd_valid  (dec_cmd_valid),
    .dec_cmd_ready  (dec_cmd_ready),
    .dec_cmd_check  (dec_cmd_check),
    .dec_cmd_profile(dec_cmd_profile),
    .dec_cmd_erase  (dec_cmd_erase),
    .dec_cmd_surv   (dec_cmd_surv),
    .dec_dat_valid  (dec_dat_valid),
    .dec_dat_ready  (dec_dat_ready),
    .dec_dat_data   (dec_dat_data),
    .dec_dat_col    (dec_dat_col),
    .dec_dat_word   (dec_dat_word),
    .dec_dat_last   (dec_dat_last),
    .dec_dat_words  (dec_dat_words),
    .dec_par_valid  (dec_par_valid),
    .dec_par_ready  (dec_par_ready),
    .dec_chk_valid  (dec_chk_valid),
    .dec_chk_ready  (dec_chk_ready),
    .gjob_valid     (gjob_valid),
    .gjob_ready     (gjob_ready),
    .gjob_job       (gjob_job),
    .gjob_sgl       (gjob_sgl),
    .gjob_sglcnt    (gjob_sglcnt),
    .gjob_len       (gjob_len),
    .gstr_valid     (gstr_valid),
    .gstr_ready     (gstr_ready),
    .gstr_data      (gstr_data),
    .gstr_bytes     (gstr_bytes),
    .gstr_last      (gstr_last),
    .gend_valid     (gend_valid),
    .gend_job       (gend_job),
    .slot_used      (slot_used),
    .slot_decoded   (slot_decoded),
    .slot_job0      (slot_job[3:0]),
    .slot_job1      (slot_job[7:4]),
    .rs_jobs        (rs_jobs),
    .gprof_busy     (gprof_busy),
    .rec_check      (rec_check),
    .rec_profile    (slot_profile[rec_slot*8+:8]),
    .slot_busy      (slot_busy),
    .cpl_load       (cpl_load),
    .cpl_slot       (cpl_slot),
    .madm_valid     (madm_valid),
    .madm_ready     (madm_ready),
    .madm_job       (madm_job),
    .mobj_valid     (mobj_valid),
    .mobj_ready     (mobj_ready),
    .mobj_job       (mobj_job),
    .mobj_last      (mobj_last),
    .mgo_valid      (mgo_valid),
    .mgo_ready      (mgo_ready),
    .mgo_job        (mgo_job),
    .mgo_ok         (mgo_ok),
    .mig_busy       (mig_busy),
    .gcpl_rel       (gcpl_rel),
    .ver_done       (ver_done_valid),
    .fin_idle       (fin_idle),
    .fin_early      (fin_early),
    .fin_early_go   (fin_early_go),
    .plan_valid     (plan_valid),
    .plan_ready     (plan_ready),
    .plan_support   (plan_support),
    .plan_profile_support(prof_support[slot_profile[fin_slot*8+:3]*64+:64]),
    .plan_res_valid (plan_res_valid),
    .plan_res_ready (plan_res_ready),
    .plan_res_unrec (plan_res_unrec),
    .slot_scrub     (slot_scrub),
    .slot_mig       (slot_mig),
    .slot_k         (slot_k),
    .ver_busy       (!ver_start_ready),
    .ver_slot       (ver_slot),
    .phb_busy       (!phb_start_ready),
    .phb_slot       (phb_slot),
    .pha_early      (pha_early),
    .solve_take     (solve_take),
    .solve_slot     (solve_slot),
    .solve_now      (solve_now),
    .solve_late     (solve_late),
    .early_kept     (early_kept || early_keep),
    .pha_slot       (pha_slot),
    .pha_q_valid    (pha_q_valid),
    .pha_q_slot     (pha_q_slot),
    .pha_start_ready(pha_start_ready),
    .par_drop       (par_drop),
    .rd_cmd_valid   ({phb_cmd_valid, pha_cmd_valid, ver_cmd_valid, rec_cmd_valid}),
    .rd_cmd_ready   ({phb_cmd_ready, pha_cmd_ready, ver_cmd_ready, rec_cmd_ready}),
    .rd_cmd_addr    ({phb_cmd_addr, pha_cmd_addr, ver_cmd_addr, rec_cmd_addr}),
    .rd_cmd_len     ({phb_cmd_len, pha_cmd_len, ver_cmd_len, rec_cmd_len}),
    .rd_cmd_tagged  ({phb_cmd_tagged, pha_cmd_tagged, ver_cmd_tagged, rec_cmd_tagged}),
    .rd_cmd_eop     ({phb_cmd_eop, pha_cmd_eop, ver_cmd_eop, rec_cmd_eop}),
    .rd_dat_valid   ({phb_dat_valid, pha_dat_valid, ver_dat_valid, rec_dat_valid}),
    .rd_credit      ({phb_credit, pha_credit, ver_credit, rec_credit}),
    .rpt_cmd_valid  (rpt_cmd_valid),
    .rpt_cmd_ready  (rpt_cmd_ready),
    .rpt_cmd_addr   (rpt_cmd_addr),
    .rpt_cmd_len    (rpt_cmd_len),
    .rpt_dat_valid  (rpt_dat_valid),
    .rpt_dat_ready  (rpt_dat_ready),
    .rpt_dat_data   (rpt_dat_data),
    .rpt_dat_last   (rpt_dat_last)
);
