// covers: REQ-RS-020 REQ-RS-021
module en_rs_formal (
    input logic        clk,
    input logic        creg_valid,
    input logic        creg_write,
    input logic [15:0] creg_addr,
    input logic [31:0] creg_wdata,
    input logic [ 7:0] prof_busy,
    input logic        dec_busy,
    input logic        enc_dat_valid,
    input logic [ 7:0] enc_dat_data,
    input logic [ 3:0] enc_dat_col,
    input logic [ 1:0] enc_dat_word,
    input logic [ 2:0] enc_dat_profile,
    input logic [ 2:0] enc_dat_m,
    input logic        enc_dat_last,
    input logic [ 2:0] enc_dat_words,
    input logic        enc_par_ready
);

  localparam integer LANES = 1;
  localparam integer WORD_W = 2;

  logic        rst_n = 1'b0;
  logic        enc_dat_ready;
  logic        enc_par_valid;
  logic [ 7:0] enc_par_data;
  logic [ 1:0] enc_par_row;
  logic        enc_par_last;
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
      .prof_cfg_valid (prof_cfg_valid),
      .dec_busy       (dec_busy),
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
      .enc_par_last   (enc_par_last)
  );

  // legal column stream with even and odd words alternating and stripes ending on an odd word
  logic odd_next = 1'b0;
  logic held = 1'b0;
  logic [18:0] held_payload;

  always @(posedge clk) begin
    if (!rst_n) begin
      odd_next <= 1'b0;
      held     <= 1'b0;
    end else begin
      if (enc_dat_valid && enc_dat_ready) begin
        odd_next <= !odd_next;
      end
      held <= enc_dat_valid && !enc_dat_ready;
      held_payload <= {
        enc_dat_col, enc_dat_word, enc_dat_profile, enc_dat_m, enc_dat_last, enc_dat_words
      };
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
    end
  end

  // parity reads still owed by each bank
  logic [4:0] owed0 = 5'd0;
  logic [4:0] owed1 = 5'd0;
  wire        fill_last = dut.acc_write && dut.last_s3;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed0 <= 5'd0;
      owed1 <= 5'd0;
    end else begin
      if (fill_last && !dut.bank_s3) begin
        owed0 <= dut.m_s3 * dut.words_s3;
      end else if (dut.drain_read && !dut.drain_bank) begin
        owed0 <= owed0 - 5'd1;
      end
      if (fill_last && dut.bank_s3) begin
        owed1 <= dut.m_s3 * dut.words_s3;
      end else if (dut.drain_read && dut.drain_bank) begin
        owed1 <= owed1 - 5'd1;
      end
    end
  end

  // a bank is never written while it still owes parity reads
  always @(posedge clk) begin
    if (rst_n) begin
      a_no_overwrite : assert (!dut.acc_write || (dut.bank_s3 ? owed1 : owed0) == 5'd0);
      a_no_extra_read : assert (!dut.drain_read || (dut.drain_bank ? owed1 : owed0) != 5'd0);
      a_pair_room : assert (!dut.read_pending || dut.pair_in_ready);
      a_no_borrow_busy : assert (!(dut.in_fire && !dut.fill_open && dec_busy) || !dut.in_bank);
    end
  end

  // both banks owe parity at once
  always @(posedge clk) begin
    if (rst_n) begin
      c_both_owed : cover (owed0 != 5'd0 && owed1 != 5'd0);
    end
  end

endmodule
