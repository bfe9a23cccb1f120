module en_rs_chk #(
    parameter integer LANES  = 32,
    parameter integer WORD_W = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic               creg_valid,
    input logic               creg_done,
    input logic               dec_busy,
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
    input logic [        1:0] bank_state_0,
    input logic [        1:0] bank_state_1,
    input logic               acc_write,
    input logic               bank_s3,
    input logic               last_s3,
    input logic [        2:0] m_s3,
    input logic [ WORD_W-1:0] words_s3,
    input logic               in_fire,
    input logic               fill_open,
    input logic               in_bank,
    input logic               drain_read,
    input logic               drain_bank,
    input logic               read_pending,
    input logic               pair_in_ready
);

  localparam logic [1:0] BANK_FILL = 2'd1;
  localparam logic [1:0] BANK_DRAIN = 2'd3;
  localparam logic [2:0] M_MAX = 3'd4;

  logic [1:0] write_state;
  logic [1:0] drain_state;

  assign write_state = bank_s3 ? bank_state_1 : bank_state_0;
  assign drain_state = drain_bank ? bank_state_1 : bank_state_0;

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

  a_creg_response :
  assert property (@(posedge clk) disable iff (!rst_n) creg_done == $past(creg_valid))
  else $error("en_rs: register response not one cycle after the request");

  a_dat_m_range :
  assert property (@(posedge clk) disable iff (!rst_n) enc_dat_valid |-> enc_dat_m <= M_MAX)
  else $error("en_rs: stripe with m %0d", $sampled(enc_dat_m));

  // units start at word 0 and come in even and odd pairs
  a_dat_last_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_dat_valid && enc_dat_last |-> enc_dat_word[0])
  else $error("en_rs: stripe ends on an even word");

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
        end else if (drain_read && drain_bank == b) begin
          owed[b] <= owed[b] - 1'b1;
        end
      end
    end
  end

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) acc_write |-> owed[bank_s3] == '0)
  else $error("en_rs: bank %0d written with %0d parity reads still owed", bank_s3, owed[bank_s3]);

  a_no_extra_read :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> owed[drain_bank] != '0)
  else $error("en_rs: drain read from bank %0d with nothing owed", drain_bank);

  // banks
  a_write_fill_bank :
  assert property (@(posedge clk) disable iff (!rst_n) acc_write |-> write_state == BANK_FILL)
  else $error("en_rs: write to bank %0d in state %0d", bank_s3, write_state);

  a_read_drain_bank :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> drain_state == BANK_DRAIN)
  else $error("en_rs: drain read from bank %0d in state %0d", drain_bank, drain_state);

  a_no_borrow_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && !fill_open && dec_busy |-> !in_bank)
  else $error("en_rs: bank 1 taken while the decoder is busy");

  a_pair_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> pair_in_ready)
  else $error("en_rs: parity pair buffer overflow");

endmodule

bind en_rs en_rs_chk #(
    .LANES (LANES),
    .WORD_W(WORD_W)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .creg_valid     (creg_valid),
    .creg_done      (creg_done),
    .dec_busy       (dec_busy),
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
    .enc_par_data   (enc_par_data),
    .enc_par_row    (enc_par_row),
    .enc_par_last   (enc_par_last),
    .bank_state_0   (bank_state[0]),
    .bank_state_1   (bank_state[1]),
    .acc_write      (acc_write),
    .bank_s3        (bank_s3),
    .last_s3        (last_s3),
    .m_s3           (m_s3),
    .words_s3       (words_s3),
    .in_fire        (in_fire),
    .fill_open      (fill_open),
    .in_bank        (in_bank),
    .drain_read     (drain_read),
    .drain_bank     (drain_bank),
    .read_pending   (read_pending),
    .pair_in_ready  (pair_in_ready)
);
