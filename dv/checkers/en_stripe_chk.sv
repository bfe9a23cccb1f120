module en_stripe_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] state,
    input logic         wplan_valid,
    input logic         wplan_ready,
    input logic         whdl_valid,
    input logic         whdl_ready,
    input logic         obj_valid,
    input logic         obj_ready,
    input logic [  5:0] obj_bytes,
    input logic         obj_last,
    input logic [  3:0] obj_job,
    input logic [ 31:0] obj_clen,
    input logic [  3:0] plan_job,
    input logic [  4:0] plan_k,
    input logic [  2:0] plan_m,
    input logic [  4:0] hdl_index,
    input logic         whdl_last,
    input logic         enc_dat_valid,
    input logic         enc_dat_ready,
    input logic [255:0] enc_dat_data,
    input logic [  3:0] enc_dat_col,
    input logic [  8:0] enc_dat_word,
    input logic [  2:0] enc_dat_profile,
    input logic [  2:0] enc_dat_m,
    input logic         enc_dat_last,
    input logic [  9:0] enc_dat_words,
    input logic         enc_par_valid,
    input logic         enc_par_ready,
    input logic [  1:0] enc_par_row,
    input logic         scpl_valid,
    input logic         scpl_ready,
    input logic [  3:0] scpl_job,
    input logic [  1:0] scpl_tier,
    input logic [  2:0] scpl_profile,
    input logic [  1:0] scpl_unit,
    input logic [  3:0] scpl_pool,
    input logic [  4:0] scpl_k,
    input logic [  2:0] scpl_m,
    input logic [ 31:0] scpl_clen,
    input logic         place_go,
    input logic         place_pad,
    input logic         place_obj_end,
    input logic [  8:0] place_word,
    input logic [  3:0] place_col,
    input logic [  4:0] par_pending,
    input logic         enc_stripe_out,
    input logic         plan_mig,
    input logic         mobj_valid,
    input logic         mobj_ready,
    input logic [  5:0] mobj_bytes,
    input logic         mobj_last,
    input logic [  3:0] mobj_job,
    input logic [ 31:0] mobj_clen,
    input logic         mgo_valid,
    input logic         mgo_ready,
    input logic [  3:0] mgo_job,
    input logic         mgo_ok,
    input logic         mgo_seen,
    input logic         mgo_pass,
    input logic         mdone_valid,
    input logic         mdone_ready,
    input logic [  3:0] mdone_job,
    input logic         mdone_ok,
    input logic [ 31:0] mdone_clen,
    input logic         writes_ok,
    input logic         writes_done
);

  localparam logic [2:0] ST_REC = 3'd4;

  localparam logic [2:0] ST_RUN = 3'd2;

  // handshakes
  a_enc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_dat_valid && !enc_dat_ready |=> enc_dat_valid &&
      $stable(
      {enc_dat_data, enc_dat_col, enc_dat_word, enc_dat_profile, enc_dat_m, enc_dat_last,
       enc_dat_words}
  ))
  else $error("en_stripe: enc_dat dropped or changed while stalled");

  a_scpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scpl_valid && !scpl_ready |=> scpl_valid &&
      $stable(
      {scpl_job, scpl_tier, scpl_profile, scpl_unit, scpl_pool, scpl_k, scpl_m, scpl_clen}
  ))
  else $error("en_stripe: scpl dropped or changed while stalled");

  // objects follow their plans
  a_obj_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      obj_valid && obj_ready |-> obj_job == plan_job)
  else $error("en_stripe: object of job %0d during plan of job %0d", obj_job, plan_job);

  a_obj_run :
  assert property (@(posedge clk) disable iff (!rst_n) obj_valid && obj_ready |-> state == ST_RUN)
  else $error("en_stripe: object word taken outside its plan");

  a_plan_after_cpl :
  assert property (@(posedge clk) disable iff (!rst_n) wplan_valid && wplan_ready |-> !scpl_valid)
  else $error("en_stripe: plan taken while a completion is pending");

  a_obj_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      obj_valid |-> obj_bytes != 6'd0 && obj_bytes <= 6'd32)
  else $error("en_stripe: object word with %0d bytes", obj_bytes);

  a_obj_clen :
  assert property (@(posedge clk) disable iff (!rst_n) obj_valid && obj_last |-> obj_clen != 32'd0)
  else $error("en_stripe: object ends with clen 0");

  a_handles :
  assert property (@(posedge clk) disable iff (!rst_n)
      whdl_valid && whdl_ready |-> whdl_last == (hdl_index == plan_k + plan_m - 1'b1))
  else
    $error("en_stripe: handle %0d last %0d for k %0d m %0d", hdl_index, whdl_last, plan_k, plan_m);

  // placement
  a_place_run :
  assert property (@(posedge clk) disable iff (!rst_n) place_go |-> state == ST_RUN)
  else $error("en_stripe: word placed outside an object");

  a_pad_even :
  assert property (@(posedge clk) disable iff (!rst_n) place_go && place_pad |-> place_word[0])
  else $error("en_stripe: padding word at an even position");

  a_end_odd :
  assert property (@(posedge clk) disable iff (!rst_n) place_go && place_obj_end |-> place_word[0])
  else $error("en_stripe: unit ends on an even word");

  a_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) place_go |-> {1'b0, place_col} < plan_k)
  else $error("en_stripe: column %0d with k %0d", place_col, plan_k);

  a_parity_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_par_valid |-> {1'b0, enc_par_row} < plan_m)
  else $error("en_stripe: parity row %0d with m %0d", enc_par_row, plan_m);

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) enc_stripe_out |-> par_pending != 5'd0)
  else $error("en_stripe: parity stripe without a data stripe");

  // migrate objects, go and result
  a_mobj_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      mobj_valid && mobj_ready |-> plan_mig && mobj_job == plan_job)
  else $error("en_stripe: migrate word of job %0d during plan of job %0d", mobj_job, plan_job);

  a_obj_plan :
  assert property (@(posedge clk) disable iff (!rst_n) obj_valid && obj_ready |-> !plan_mig)
  else $error("en_stripe: object word taken during a migrate plan");

  a_mobj_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      mobj_valid |-> mobj_bytes != 6'd0 && mobj_bytes <= 6'd32 &&
      (!mobj_last || mobj_clen != 32'd0))
  else $error("en_stripe: migrate word with %0d bytes", mobj_bytes);

  a_mgo_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgo_valid && !mgo_ready |=> mgo_valid && $stable(
      {mgo_job, mgo_ok}
  ))
  else $error("en_stripe: mgo dropped or changed while stalled");

  a_mgo_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgo_valid && mgo_ready |-> mgo_job == plan_job)
  else $error("en_stripe: mgo of job %0d during plan of job %0d", mgo_job, plan_job);

  a_mdone_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mdone_valid && !mdone_ready |=> mdone_valid && $stable(
      {mdone_job, mdone_ok, mdone_clen}
  ))
  else $error("en_stripe: mdone dropped or changed while stalled");

  a_mig_no_scpl :
  assert property (@(posedge clk) disable iff (!rst_n) scpl_valid |-> !plan_mig)
  else $error("en_stripe: scpl for a migrate");

  // the record of a migrate only after its go and every shard write without error
  a_mig_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_REC && plan_mig |-> mgo_seen && mgo_pass && writes_ok)
  else $error("en_stripe: migrate record before its go or after a write error");

  a_mdone_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      mdone_valid && mdone_ok |-> plan_mig && mgo_pass && writes_ok && writes_done)
  else $error("en_stripe: mdone ok without go, with a write error or an open write");

endmodule

bind en_stripe en_stripe_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (state),
    .wplan_valid    (wplan_valid),
    .wplan_ready    (wplan_ready),
    .whdl_valid     (whdl_valid),
    .whdl_ready     (whdl_ready),
    .obj_valid      (obj_valid),
    .obj_ready      (obj_ready),
    .obj_bytes      (obj_bytes),
    .obj_last       (obj_last),
    .obj_job        (obj_job),
    .obj_clen       (obj_clen),
    .plan_job       (plan_job),
    .plan_k         (plan_k),
    .plan_m         (plan_m),
    .hdl_index      (hdl_index),
    .whdl_last      (whdl_last),
    .enc_dat_valid  (enc_dat_valid),
    .enc_dat_ready  (enc_dat_ready),
    .enc_dat_data   (enc_dat_data),
    .enc_dat_col    (enc_dat_col),
    .enc_dat_word   (enc_dat_word),
    .enc_dat_profile(enc_dat_profile),
    .enc_dat_m      (enc_dat_m),
    .enc_dat_last   (enc_dat_last),
    .enc_dat_words  (enc_dat_words),
    .enc_par_valid  (enc_par_valid),
    .enc_par_ready  (enc_par_ready),
    .enc_par_row    (enc_par_row),
    .scpl_valid     (scpl_valid),
    .scpl_ready     (scpl_ready),
    .scpl_job       (scpl_job),
    .scpl_tier      (scpl_tier),
    .scpl_profile   (scpl_profile),
    .scpl_unit      (scpl_unit),
    .scpl_pool      (scpl_pool),
    .scpl_k         (scpl_k),
    .scpl_m         (scpl_m),
    .scpl_clen      (scpl_clen),
    .place_go       (place_go),
    .place_pad      (place_pad),
    .place_obj_end  (place_obj_end),
    .place_word     (place_word),
    .place_col      (place_col),
    .par_pending    (par_pending),
    .enc_stripe_out (enc_stripe_out),
    .plan_mig       (plan_mig),
    .mobj_valid     (mobj_valid),
    .mobj_ready     (mobj_ready),
    .mobj_bytes     (mobj_bytes),
    .mobj_last      (mobj_last),
    .mobj_job       (mobj_job),
    .mobj_clen      (mobj_clen),
    .mgo_valid      (mgo_valid),
    .mgo_ready      (mgo_ready),
    .mgo_job        (mgo_job),
    .mgo_ok         (mgo_ok),
    .mgo_seen       (mgo_seen),
    .mgo_pass       (mgo_pass),
    .mdone_valid    (mdone_valid),
    .mdone_ready    (mdone_ready),
    .mdone_job      (mdone_job),
    .mdone_ok       (mdone_ok),
    .mdone_clen     (mdone_clen),
    .writes_ok      (writes_ok),
    .writes_done    (writes_done)
);
