module en_get_arc_chk (
    input logic clk,
    input logic rst_n,
    input logic bstr_valid,
    input logic bmig_valid,
    input logic gstr_valid,
    input logic gstr_ready,
    input logic gstr_last,
    input logic gstr_bad,
    input logic mobj_valid,
    input logic mobj_ready,
    input logic mobj_last,
    input logic [3:0] mobj_job,
    input logic [31:0] mobj_clen,
    input logic cgo_valid,
    input logic cgo_ready,
    input logic cgo_ok,
    input logic mgo_valid,
    input logic mgo_ready,
    input logic mgo_ok,
    input logic fin_in_valid,
    input logic fin_in_ready
);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(bstr_valid && bmig_valid))
  else $error("en_get_arc: GET and MIGRATE words offered together");

  a_one_sink :
  assert property (@(posedge clk) disable iff (!rst_n) !(gstr_valid && mobj_valid))
  else $error("en_get_arc: gstr and mobj valid together");

  a_gstr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gstr_valid && !gstr_ready |=> gstr_valid && $stable(
      {gstr_last, gstr_bad}
  ))
  else $error("en_get_arc: gstr dropped or changed while stalled");

  a_mobj_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mobj_valid && !mobj_ready |=> mobj_valid && $stable(
      {mobj_last, mobj_job, mobj_clen}
  ))
  else $error("en_get_arc: mobj dropped or changed while stalled");

  // two job slots, so the queue of finished MIGRATE objects never overflows
  a_fin_room :
  assert property (@(posedge clk) disable iff (!rst_n) fin_in_valid |-> fin_in_ready)
  else $error("en_get_arc: a finished MIGRATE object found its queue full");

  a_mgo_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgo_valid |-> cgo_valid && (cgo_ok || !mgo_ok))
  else $error("en_get_arc: mgo without the go of the control part, or ok it did not give");

  a_mgo_take :
  assert property (@(posedge clk) disable iff (!rst_n) cgo_valid && cgo_ready |-> mgo_valid && mgo_ready)
  else $error("en_get_arc: go of the control part taken without mgo");

endmodule

bind en_get_arc en_get_arc_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .bstr_valid  (bstr_valid),
    .bmig_valid  (bmig_valid),
    .gstr_valid  (gstr_valid),
    .gstr_ready  (gstr_ready),
    .gstr_last   (gstr_last),
    .gstr_bad    (gstr_bad),
    .mobj_valid  (mobj_valid),
    .mobj_ready  (mobj_ready),
    .mobj_last   (mobj_last),
    .mobj_job    (mobj_job),
    .mobj_clen   (mobj_clen),
    .cgo_valid   (cgo_valid),
    .cgo_ready   (cgo_ready),
    .cgo_ok      (cgo_ok),
    .mgo_valid   (mgo_valid),
    .mgo_ready   (mgo_ready),
    .mgo_ok      (mgo_ok),
    .fin_in_valid(fin_in_valid),
    .fin_in_ready(fin_in_ready)
);
