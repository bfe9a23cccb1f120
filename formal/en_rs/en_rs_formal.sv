// covers: REQ-RS-020 REQ-RS-021 REQ-RS-038 REQ-RS-039
module en_rs_formal (
    input logic        clk,
    input logic        creg_valid,
    input logic        creg_write,
    input logic [15:0] creg_addr,
    input logic [31:0] creg_wdata,
    input logic [ 7:0] prof_busy,
    input logic        dec_busy,
    input logic        enc_busy,
    input logic        enc_dat_valid,
    input logic [ 7:0] enc_dat_data,
    input logic [ 3:0] enc_dat_col,
    input logic [ 1:0] enc_dat_word,
    input logic [ 2:0] enc_dat_profile,
    input logic [ 2:0] enc_dat_m,
    input logic        enc_dat_last,
    input logic [ 2:0] enc_dat_words,
    input logic        enc_par_ready,
    input logic        dec_cmd_valid,
    input logic        dec_cmd_check,
    input logic [ 2:0] dec_cmd_profile,
    input logic [15:0] dec_cmd_erase,
    input logic [19:0] dec_cmd_surv,
    input logic        dec_dat_valid,
    input logic [ 7:0] dec_dat_data,
    input logic [ 4:0] dec_dat_col,
    input logic [ 1:0] dec_dat_word,
    input logic        dec_dat_last,
    input logic [ 2:0] dec_dat_words,
    input logic        dec_par_ready,
    input logic        dec_chk_ready
);

  localparam integer LANES = 1;
  localparam integer WORD_W = 2;

  logic        rst_n = 1'b0;
  logic        enc_dat_ready;
  logic        enc_par_valid;
  logic [ 7:0] enc_par_data;
  logic [ 1:0] enc_par_row;
  logic        enc_par_last;
  logic        dec_cmd_ready;
  logic        dec_dat_ready;
  logic        dec_par_valid;
  logic [ 7:0] dec_par_data;
  logic [ 1:0] dec_par_row;
  logic        dec_par_last;
  logic        dec_chk_valid;
  logic [ 3:0] dec_chk_bad;
  logic        creg_done;
  logic [31:0] creg_rdata;
  logic        creg_err;
  logic [39:0] prof_cfg_k;
  logic [23:0] prof_cfg_m;
  logic [ 7:0] prof_cfg_valid;
  logic        enc_borrow;

  always @(posedge clk) rst_n <= 1'b1;

  en_rs #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .creg_valid     (creg_valid),
      .creg_write     (creg_write),
      .creg_addr      (creg_addr),
      .creg_wdata     (creg_wdata),
      .creg_done      (creg_done),
      .creg_rdata     (creg_rdata),
      .creg_err       (creg_err),
      .prof_busy      (prof_busy),
      .prof_cfg_k     (prof_cfg_k),
      .prof_cfg_m     (prof_cfg_m),
      .prof_cfg_l     (),
      .prof_cfg_valid (prof_cfg_valid),
      .prof_support   (),
      .dec_busy       (dec_busy),
      .enc_busy       (enc_busy),
      .enc_borrow     (enc_borrow),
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
      .dec_par_data   (dec_par_data),
      .dec_par_row    (dec_par_row),
      .dec_par_last   (dec_par_last),
      .dec_chk_valid  (dec_chk_valid),
      .dec_chk_ready  (dec_chk_ready),
      .dec_chk_bad    (dec_chk_bad)
  );

  // legal column streams: even and odd words alternate and stripes end on an odd word
  logic        odd_next = 1'b0;
  logic        held = 1'b0;
  logic [18:0] held_payload;
  logic        dec_odd_next = 1'b0;
  logic        dec_held = 1'b0;
  logic [10:0] dec_held_payload;
  logic        cmd_held = 1'b0;
  logic [39:0] cmd_held_payload;

  always @(posedge clk) begin
    if (!rst_n) begin
      odd_next     <= 1'b0;
      held         <= 1'b0;
      dec_odd_next <= 1'b0;
      dec_held     <= 1'b0;
      cmd_held     <= 1'b0;
    end else begin
      if (enc_dat_valid && enc_dat_ready) begin
        odd_next <= !odd_next;
      end
      if (dec_dat_valid && dec_dat_ready) begin
        dec_odd_next <= !dec_odd_next;
      end
      held <= enc_dat_valid && !enc_dat_ready;
      held_payload <= {
        enc_dat_col, enc_dat_word, enc_dat_profile, enc_dat_m, enc_dat_last, enc_dat_words
      };
      dec_held <= dec_dat_valid && !dec_dat_ready;
      dec_held_payload <= {dec_dat_col, dec_dat_word, dec_dat_last, dec_dat_words};
      cmd_held <= dec_cmd_valid && !dec_cmd_ready;
      cmd_held_payload <= {dec_cmd_check, dec_cmd_profile, dec_cmd_erase, dec_cmd_surv};
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (enc_dat_valid) begin
        assume (enc_dat_word[0] == odd_next);
        assume (!enc_dat_last || enc_dat_word[0]);
        assume (enc_dat_words != 3'd0 && !enc_dat_words[0] && enc_dat_words <= 3'd4);
        assume (enc_dat_m <= 3'd4);
      end
      if (held) begin
        assume (enc_dat_valid);
        assume ({enc_dat_col, enc_dat_word, enc_dat_profile, enc_dat_m, enc_dat_last,
                 enc_dat_words} == held_payload);
      end
      if (dec_dat_valid) begin
        assume (dec_dat_word[0] == dec_odd_next);
        assume (!dec_dat_last || dec_dat_word[0]);
        assume (dec_dat_words != 3'd0 && !dec_dat_words[0] && dec_dat_words <= 3'd4);
      end
      if (dec_held) begin
        assume (dec_dat_valid);
        assume ({dec_dat_col, dec_dat_word, dec_dat_last, dec_dat_words} == dec_held_payload);
      end
      if (cmd_held) begin
        assume (dec_cmd_valid);
        assume ({dec_cmd_check, dec_cmd_profile, dec_cmd_erase, dec_cmd_surv} == cmd_held_payload);
      end
    end
  end

  // parity reads still owed by each bank, whichever role filled it
  logic [4:0] owed0 = 5'd0;
  logic [4:0] owed1 = 5'd0;
  wire enc_fill_last = dut.acc_write && dut.last_s3;
  wire dec_fill_last = dut.dec_acc_write && dut.dec_last_s4;
  wire [4:0] dec_owed = dut.dec_check_s4 ? 5'd0 : dut.dec_rows_s4 * dut.dec_pairs_s4;
  wire read0 = (dut.drain_read && !dut.drain_bank) || (dut.dec_drain_read && !dut.dec_drain_bank);
  wire read1 = (dut.drain_read && dut.drain_bank) || (dut.dec_drain_read && dut.dec_drain_bank);

  always @(posedge clk) begin
    if (!rst_n) begin
      owed0 <= 5'd0;
      owed1 <= 5'd0;
    end else begin
      if (enc_fill_last && !dut.bank_s3) begin
        owed0 <= dut.m_s3 * dut.words_s3;
      end else if (dec_fill_last && !dut.dec_bank_s4) begin
        owed0 <= dec_owed;
      end else if (read0) begin
        owed0 <= owed0 - 5'd1;
      end
      if (enc_fill_last && dut.bank_s3) begin
        owed1 <= dut.m_s3 * dut.words_s3;
      end else if (dec_fill_last && dut.dec_bank_s4) begin
        owed1 <= dec_owed;
      end else if (read1) begin
        owed1 <= owed1 - 5'd1;
      end
    end
  end

  // a bank is never written while it still owes reads, and no role takes a busy role's bank
  always @(posedge clk) begin
    if (rst_n) begin
      a_no_overwrite : assert (!dut.acc_write || (dut.bank_s3 ? owed1 : owed0) == 5'd0);
      a_dec_no_overwrite : assert (!dut.dec_acc_write || (dut.dec_bank_s4 ? owed1 : owed0) == 5'd0);
      a_no_extra_read : assert (!dut.drain_read || (dut.drain_bank ? owed1 : owed0) != 5'd0);
      a_dec_no_extra_read :
      assert (!dut.dec_drain_read || (dut.dec_drain_bank ? owed1 : owed0) != 5'd0);
      a_one_reader :
      assert (!(dut.drain_read && dut.dec_drain_read && dut.drain_bank == dut.dec_drain_bank));
      a_fill_apart :
      assert (!((dut.acc_read || dut.acc_write) && (dut.dec_acc_read || dut.dec_acc_write) &&
                dut.bank_s3 == dut.dec_bank_s4));
      a_pair_room : assert (!dut.u_enc_drain.read_pending || dut.u_enc_drain.pair_in_ready);
      a_dec_pair_room : assert (!dut.u_dec_drain.read_pending || dut.u_dec_drain.pair_in_ready);
      a_chk_room : assert (!dut.chk_push || dut.chk_in_ready);
      a_no_borrow_busy : assert (!(dut.in_fire && !dut.fill_open && dec_busy) || !dut.in_bank);
      a_dec_no_borrow_busy : assert (!(dut.dec_start && enc_busy) || dut.dec_start_pick);
    end
  end

  // both banks owe reads at once, one for each role
  always @(posedge clk) begin
    if (rst_n) begin
      c_both_owed : cover (owed0 != 5'd0 && owed1 != 5'd0);
      c_roles_owed : cover (owed0 != 5'd0 && owed1 != 5'd0 && dut.bank_role[0] != dut.bank_role[1]);
      c_dec_borrow : cover (dut.dec_start && !dut.dec_start_pick);
    end
  end

endmodule
