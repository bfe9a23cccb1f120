module en_rs_chk #(
    parameter integer LANES  = 32,
    parameter integer WORD_W = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic               creg_valid,
    input logic               creg_done,
    input logic               dec_busy,
    input logic               enc_busy,
    input logic [       39:0] prof_cfg_k,
    input logic [       23:0] prof_cfg_m,
    input logic [      511:0] prof_support,
    input logic               enc_dat_valid,
    input logic               enc_dat_ready,
    input logic [8*LANES-1:0] enc_dat_data,
    input logic [        3:0] enc_dat_col,
    input logic [ WORD_W-1:0] enc_dat_word,
    input logic [        2:0] enc_dat_profile,
    input logic [        2:0] enc_dat_m,
    input logic               enc_dat_last,
    input logic [   WORD_W:0] enc_dat_words,
    input logic               enc_par_valid,
    input logic               enc_par_ready,
    input logic [8*LANES-1:0] enc_par_data,
    input logic [        1:0] enc_par_row,
    input logic               enc_par_last,
    input logic               dec_cmd_valid,
    input logic               dec_cmd_ready,
    input logic               dec_cmd_check,
    input logic [        2:0] dec_cmd_profile,
    input logic [       15:0] dec_cmd_erase,
    input logic [       19:0] dec_cmd_surv,
    input logic               dec_dat_valid,
    input logic               dec_dat_ready,
    input logic [8*LANES-1:0] dec_dat_data,
    input logic [        4:0] dec_dat_col,
    input logic [ WORD_W-1:0] dec_dat_word,
    input logic               dec_dat_last,
    input logic [   WORD_W:0] dec_dat_words,
    input logic               dec_par_valid,
    input logic               dec_par_ready,
    input logic [8*LANES-1:0] dec_par_data,
    input logic [        1:0] dec_par_row,
    input logic               dec_par_last,
    input logic               dec_chk_valid,
    input logic               dec_chk_ready,
    input logic [        3:0] dec_chk_bad,
    input logic [        1:0] bank_state_0,
    input logic [        1:0] bank_state_1,
    input logic [        1:0] bank_role,
    input logic               acc_write,
    input logic               acc_read,
    input logic               bank_s3,
    input logic               last_s3,
    input logic [        2:0] m_s3,
    input logic [ WORD_W-1:0] words_s3,
    input logic               dec_acc_write,
    input logic               dec_acc_read,
    input logic               dec_bank_s4,
    input logic               dec_last_s4,
    input logic               dec_check_s4,
    input logic [        2:0] dec_rows_s4,
    input logic [ WORD_W-1:0] dec_pairs_s4,
    input logic               in_fire,
    input logic               fill_open,
    input logic               in_bank,
    input logic               dec_start,
    input logic               dec_start_pick,
    input logic               drain_read,
    input logic               drain_bank,
    input logic               dec_drain_read,
    input logic               dec_drain_bank,
    input logic               enc_read_pending,
    input logic               enc_pair_in_ready,
    input logic               dec_read_pending,
    input logic               dec_pair_in_ready,
    input logic               chk_push,
    input logic               chk_in_ready,
    input logic               inv_start,
    input logic [        1:0] inv_phase,
    input logic [       31:0] inv_col0
);

  localparam logic [1:0] BANK_FILL = 2'd1;
  localparam logic [1:0] BANK_DRAIN = 2'd3;
  localparam logic [2:0] M_MAX = 3'd4;
  localparam logic ROLE_ENC = 1'b0;
  localparam logic ROLE_DEC = 1'b1;

  logic [1:0] state [2];
  logic [4:0] cmd_k;
  logic [2:0] cmd_m;
  logic [63:0] cmd_support;
  logic [15:0] cmd_reads;

  assign state[0]    = bank_state_0;
  assign state[1]    = bank_state_1;
  assign cmd_k       = prof_cfg_k[5*dec_cmd_profile+:5];
  assign cmd_m       = prof_cfg_m[3*dec_cmd_profile+:3];
  assign cmd_support = prof_support[64*dec_cmd_profile+:64];

  // data shards that the chosen rows read
  always_comb begin
    cmd_reads = '0;
    for (int r = 0; r < 4; r++) begin
      if ((dec_cmd_surv >> (cmd_k + r)) & 1) cmd_reads |= cmd_support[16*r+:16];
    end
  end

  // handshakes
  a_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_dat_valid && !enc_dat_ready |=> enc_dat_valid &&
      $stable(
      {enc_dat_data, enc_dat_col, enc_dat_word, enc_dat_profile, enc_dat_m, enc_dat_last,
       enc_dat_words}
  ))
  else $error("en_rs: enc_dat dropped or changed while stalled");

  a_par_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_par_valid && !enc_par_ready |=> enc_par_valid &&
      $stable(
      {enc_par_data, enc_par_row, enc_par_last}
  ))
  else $error("en_rs: enc_par dropped or changed while stalled");

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_cmd_valid && !dec_cmd_ready |=> dec_cmd_valid &&
      $stable(
      {dec_cmd_check, dec_cmd_profile, dec_cmd_erase, dec_cmd_surv}
  ))
  else $error("en_rs: dec_cmd dropped or changed while stalled");

  a_dec_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_dat_valid && !dec_dat_ready |=> dec_dat_valid &&
      $stable(
      {dec_dat_data, dec_dat_col, dec_dat_word, dec_dat_last, dec_dat_words}
  ))
  else $error("en_rs: dec_dat dropped or changed while stalled");

  a_dec_par_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_par_valid && !dec_par_ready |=> dec_par_valid &&
      $stable(
      {dec_par_data, dec_par_row, dec_par_last}
  ))
  else $error("en_rs: dec_par dropped or changed while stalled");

  a_dec_chk_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_chk_valid && !dec_chk_ready |=> dec_chk_valid && $stable(
      dec_chk_bad
  ))
  else $error("en_rs: dec_chk dropped or changed while stalled");

  a_creg_response :
  assert property (@(posedge clk) disable iff (!rst_n) creg_done == $past(creg_valid))
  else $error("en_rs: register response not one cycle after the request");

  // legal streams
  a_dat_m_range :
  assert property (@(posedge clk) disable iff (!rst_n) enc_dat_valid |-> enc_dat_m <= M_MAX)
  else $error("en_rs: stripe with m %0d", $sampled(enc_dat_m));

  a_dat_last_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_dat_valid && enc_dat_last |-> enc_dat_word[0])
  else $error("en_rs: stripe ends on an even word");

  a_dec_last_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_dat_valid && dec_dat_last |-> dec_dat_word[0] && !dec_dat_words[0] &&
      dec_dat_words != '0)
  else $error("en_rs: decoder stripe ends on an even word or with an odd length");

  a_cmd_check_erase :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_cmd_valid && dec_cmd_check |-> dec_cmd_erase == '0)
  else $error("en_rs: check command with erasures");

  // the survivors hold exactly one parity shard for every erased data shard
  a_cmd_rebuild_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_cmd_valid && !dec_cmd_check |->
      $countones(
      dec_cmd_erase
  ) inside {[1 : 4]} && (dec_cmd_erase >> cmd_k) == '0 && $countones(
      dec_cmd_surv >> cmd_k
  ) == $countones(
      dec_cmd_erase
  ) && (dec_cmd_surv >> (6'(cmd_k) + 6'(cmd_m))) == '0 && (dec_cmd_surv & {4'd0, dec_cmd_erase}) == '0)
  else
    $error(
        "en_rs: rebuild command with erase %h surv %h",
        $sampled(
            dec_cmd_erase
        ),
        $sampled(
            dec_cmd_surv
        )
    );

  a_cmd_rebuild_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_cmd_valid && !dec_cmd_check |-> (cmd_reads & ~dec_cmd_erase & ~dec_cmd_surv[15:0]) == '0)
  else
    $error(
        "en_rs: rebuild surv %h misses data shards %h of its rows",
        $sampled(
            dec_cmd_surv
        ),
        $sampled(
            cmd_reads & ~dec_cmd_erase & ~dec_cmd_surv[15:0]
        )
    );

  // parity reads still owed by each bank, counted from the fill and drain events
  logic [WORD_W+2:0] owed[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed[0] <= '0;
      owed[1] <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (acc_write && last_s3 && bank_s3 == b) begin
          owed[b] <= m_s3 * words_s3;
        end else if (dec_acc_write && dec_last_s4 && dec_bank_s4 == b) begin
          owed[b] <= dec_check_s4 ? '0 : dec_rows_s4 * dec_pairs_s4;
        end else if ((drain_read && drain_bank == b) || (dec_drain_read && dec_drain_bank == b))
        begin
          owed[b] <= owed[b] - 1'b1;
        end
      end
    end
  end

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) acc_write |-> owed[bank_s3] == '0)
  else $error("en_rs: bank %0d written with %0d parity reads still owed", bank_s3, owed[bank_s3]);

  a_dec_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) dec_acc_write |-> owed[dec_bank_s4] == '0)
  else
    $error(
        "en_rs: bank %0d rebuilt into with %0d reads still owed", dec_bank_s4, owed[dec_bank_s4]
    );

  a_no_extra_read :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> owed[drain_bank] != '0)
  else $error("en_rs: drain read from bank %0d with nothing owed", drain_bank);

  a_dec_no_extra_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_drain_read |-> owed[dec_drain_bank] != '0)
  else $error("en_rs: rebuild drain read from bank %0d with nothing owed", dec_drain_bank);

  // banks
  a_write_fill_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_write |-> state[bank_s3] == BANK_FILL && bank_role[bank_s3] == ROLE_ENC)
  else $error("en_rs: encoder write to bank %0d in state %0d", bank_s3, state[bank_s3]);

  a_dec_write_fill_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_acc_write |-> state[dec_bank_s4] == BANK_FILL && bank_role[dec_bank_s4] == ROLE_DEC)
  else $error("en_rs: decoder write to bank %0d in state %0d", dec_bank_s4, state[dec_bank_s4]);

  a_fill_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_read || acc_write) && (dec_acc_read || dec_acc_write) |-> bank_s3 != dec_bank_s4)
  else $error("en_rs: both roles access bank %0d in one cycle", bank_s3);

  a_read_drain_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read |-> state[drain_bank] == BANK_DRAIN && bank_role[drain_bank] == ROLE_ENC)
  else $error("en_rs: parity drain from bank %0d in state %0d", drain_bank, state[drain_bank]);

  a_dec_read_drain_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_drain_read |-> state[dec_drain_bank] == BANK_DRAIN &&
      bank_role[dec_drain_bank] == ROLE_DEC)
  else
    $error(
        "en_rs: rebuild drain from bank %0d in state %0d", dec_drain_bank, state[dec_drain_bank]
    );

  a_no_borrow_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && !fill_open && dec_busy |-> !in_bank)
  else $error("en_rs: bank 1 taken by the encoder while the decoder is busy");

  a_dec_no_borrow_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dec_start && enc_busy |-> dec_start_pick)
  else $error("en_rs: bank 0 taken by the decoder while the encoder is busy");

  a_pair_room :
  assert property (@(posedge clk) disable iff (!rst_n) enc_read_pending |-> enc_pair_in_ready)
  else $error("en_rs: parity pair buffer overflow");

  a_dec_pair_room :
  assert property (@(posedge clk) disable iff (!rst_n) dec_read_pending |-> dec_pair_in_ready)
  else $error("en_rs: rebuild pair buffer overflow");

  a_chk_room :
  assert property (@(posedge clk) disable iff (!rst_n) chk_push |-> chk_in_ready)
  else $error("en_rs: check result buffer overflow");

  // one solve at a time
  a_inv_idle :
  assert property (@(posedge clk) disable iff (!rst_n) inv_start |-> inv_phase == 2'd0)
  else $error("en_rs: inverter started while solving");

  a_inv_col0_ready :
  assert property (@(posedge clk) disable iff (!rst_n) inv_start |-> $stable(inv_col0))
  else $error("en_rs: inverter started in the cycle that column 0 was gathered");

endmodule

bind en_rs en_rs_chk #(
    .LANES (LANES),
    .WORD_W(WORD_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .creg_valid(creg_valid),
    .creg_done(creg_done),
    .dec_busy(dec_busy),
    .enc_busy(enc_busy),
    .prof_cfg_k(prof_cfg_k),
    .prof_cfg_m(prof_cfg_m),
    .prof_support(prof_support),
    .enc_dat_valid(enc_dat_valid),
    .enc_dat_ready(enc_dat_ready),
    .enc_dat_data(enc_dat_data),
    .enc_dat_col(enc_dat_col),
    .enc_dat_word(enc_dat_word),
    .enc_dat_profile(enc_dat_profile),
    .enc_dat_m(enc_dat_m),
    .enc_dat_last(enc_dat_last),
    .enc_dat_words(enc_dat_words),
    .enc_par_valid(enc_par_valid),
    .enc_par_ready(enc_par_ready),
    .enc_par_data(enc_par_data),
    .enc_par_row(enc_par_row),
    .enc_par_last(enc_par_last),
    .dec_cmd_valid(dec_cmd_valid),
    .dec_cmd_ready(dec_cmd_ready),
    .dec_cmd_check(dec_cmd_check),
    .dec_cmd_profile(dec_cmd_profile),
    .dec_cmd_erase(dec_cmd_erase),
    .dec_cmd_surv(dec_cmd_surv),
    .dec_dat_valid(dec_dat_valid),
    .dec_dat_ready(dec_dat_ready),
    .dec_dat_data(dec_dat_data),
    .dec_dat_col(dec_dat_col),
    .dec_dat_word(dec_dat_word),
    .dec_dat_last(dec_dat_last),
    .dec_dat_words(dec_dat_words),
    .dec_par_valid(dec_par_valid),
    .dec_par_ready(dec_par_ready),
    .dec_par_data(dec_par_data),
    .dec_par_row(dec_par_row),
    .dec_par_last(dec_par_last),
    .dec_chk_valid(dec_chk_valid),
    .dec_chk_ready(dec_chk_ready),
    .dec_chk_bad(dec_chk_bad),
    .bank_state_0(bank_state[0]),
    .bank_state_1(bank_state[1]),
    .bank_role(bank_role),
    .acc_write(acc_write),
    .acc_read(acc_read),
    .bank_s3(bank_s3),
    .last_s3(last_s3),
    .m_s3(m_s3),
    .words_s3(words_s3),
    .dec_acc_write(dec_acc_write),
    .dec_acc_read(dec_acc_read),
    .dec_bank_s4(dec_bank_s4),
    .dec_last_s4(dec_last_s4),
    .dec_check_s4(dec_check_s4),
    .dec_rows_s4(dec_rows_s4),
    .dec_pairs_s4(dec_pairs_s4),
    .in_fire(in_fire),
    .fill_open(fill_open),
    .in_bank(in_bank),
    .dec_start(dec_start),
    .dec_start_pick(dec_start_pick),
    .drain_read(drain_read),
    .drain_bank(drain_bank),
    .dec_drain_read(dec_drain_read),
    .dec_drain_bank(dec_drain_bank),
    .enc_read_pending(u_enc_drain.read_pending),
    .enc_pair_in_ready(u_enc_drain.pair_in_ready),
    .dec_read_pending(u_dec_drain.read_pending),
    .dec_pair_in_ready(u_dec_drain.pair_in_ready),
    .chk_push(chk_push),
    .chk_in_ready(chk_in_ready),
    .inv_start(u_dec.inv_start),
    .inv_phase(u_dec.u_inv.inv_phase),
    .inv_col0({
      u_dec.gather_mat[103:96],
      u_dec.gather_mat[71:64],
      u_dec.gather_mat[39:32],
      u_dec.gather_mat[7:0]
    })
);
