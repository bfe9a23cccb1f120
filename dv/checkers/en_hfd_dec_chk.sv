module en_hfd_dec_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         ld_valid,
    input logic         ld_ready,
    input logic [255:0] ld_data,
    input logic         ld_last,
    input logic [ 16:0] ld_lit_total,
    input logic [ 16:0] ld_seq_total,
    input logic         chk_valid,
    input logic         st_valid,
    input logic         st_ready,
    input logic         st_drop,
    input logic [ 11:0] sin_valid,
    input logic [ 11:0] sin_ready,
    input logic [  7:0] lit_valid,
    input logic [  7:0] lit_ready,
    input logic [ 63:0] lit_sym,
    input logic [  3:0] seq_valid,
    input logic [  3:0] seq_ready,
    input logic [ 31:0] seq_sym,
    input logic         flush,
    input logic         dec_valid,
    input logic [  3:0] dec_rej,
    input logic         dec_active,
    input logic         start,
    input logic [ 11:0] sym_busy
);

  `include "en_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_ld_hold :
  assert property (ld_valid && !ld_ready |=> ld_valid && $stable(
      {ld_data, ld_last, ld_lit_total, ld_seq_total}
  ));
  a_st_hold :
  assert property (st_valid && !st_ready |=> st_valid && $stable(st_drop));

  for (genvar s = 0; s < 8; s++) begin : g_lit
    a_lit_hold :
    assert property (lit_valid[s] && !lit_ready[s] && !flush |=> lit_valid[s] && $stable(
        lit_sym[8*s+:8]
    ));
  end
  for (genvar s = 0; s < 4; s++) begin : g_seq
    a_seq_hold :
    assert property (seq_valid[s] && !seq_ready[s] && !flush |=> seq_valid[s] && $stable(
        seq_sym[8*s+:8]
    ));
  end

  // streams and symbols only inside a started block
  a_sin_active :
  assert property (sin_ready != 12'd0 |-> dec_active);
  a_sym_active :
  assert property ({lit_valid, seq_valid} != 12'd0 |-> dec_active);
  a_st_idle :
  assert property (st_ready |-> !dec_active);
  a_start_all :
  assert property (start |=> sym_busy == 12'hfff);

  // one result per started block, after every decoder finished
  a_dec_after_all :
  assert property (dec_valid |-> $past(dec_active) && $past(sym_busy) == 12'd0);
  a_dec_pulse :
  assert property (dec_valid |=> !dec_valid);
  a_dec_kind :
  assert property (dec_valid |-> dec_rej inside {EN_HFD_REJ_NONE, EN_HFD_REJ_SHORT,
                                                 EN_HFD_REJ_LEFTOVER});
  a_chk_pulse :
  assert property (chk_valid |=> !chk_valid);

  // next block loaded while the current one decodes
  // covers: REQ-HFD-013
  int waiting;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting <= 0;
    else waiting <= waiting + int'(ld_valid && ld_ready && ld_last) - int'(st_valid && st_ready);
  end

  a_ld_overlap :
  assert property (dec_active && waiting == 0 |-> ld_ready)
  else $error("en_hfd_dec: no load taken while a block decodes and the other bank is free");
  c_ld_overlap :
  cover property (dec_active && ld_valid && ld_ready && ld_last);

endmodule

bind en_hfd_dec en_hfd_dec_chk u_en_hfd_dec_chk (.*);
