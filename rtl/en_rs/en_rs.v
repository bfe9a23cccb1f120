module en_rs #(
    parameter integer LANES  = 32,
    parameter integer WORD_W = 9
) (
    input clk,
    input rst_n,

    // register access
    input         creg_valid,
    input         creg_write,
    input  [15:0] creg_addr,
    input  [31:0] creg_wdata,
    output        creg_done,
    output [31:0] creg_rdata,
    output        creg_err,

    // profile use and configuration
    input  [  7:0] prof_busy,
    output [ 39:0] prof_cfg_k,
    output [ 23:0] prof_cfg_m,
    output [ 23:0] prof_cfg_l,
    output [  7:0] prof_cfg_valid,
    output [511:0] prof_support,

    // bank sharing between the roles
    input  dec_busy,
    input  enc_busy,
    output enc_borrow,

    // data columns in
    input                enc_dat_valid,
    output               enc_dat_ready,
    input  [8*LANES-1:0] enc_dat_data,
    input  [        3:0] enc_dat_col,
    input  [ WORD_W-1:0] enc_dat_word,
    input  [        2:0] enc_dat_profile,
    input  [        2:0] enc_dat_m,
    input                enc_dat_last,
    // verilator lint_off UNUSEDSIGNAL
    // parity lengths are whole pairs, so bit 0 is always clear
    input  [   WORD_W:0] enc_dat_words,
    // verilator lint_on UNUSEDSIGNAL

    // parity rows out
    output               enc_par_valid,
    input                enc_par_ready,
    output [8*LANES-1:0] enc_par_data,
    output [        1:0] enc_par_row,
    output               enc_par_last,

    // decoder commands
    input         dec_cmd_valid,
    output        dec_cmd_ready,
    input         dec_cmd_check,
    input  [ 2:0] dec_cmd_profile,
    input  [15:0] dec_cmd_erase,
    input  [19:0] dec_cmd_surv,

    // survivor columns in
    input                dec_dat_valid,
    output               dec_dat_ready,
    input  [8*LANES-1:0] dec_dat_data,
    input  [        4:0] dec_dat_col,
    input  [ WORD_W-1:0] dec_dat_word,
    input                dec_dat_last,
    input  [   WORD_W:0] dec_dat_words,

    // rebuilt rows out
    output               dec_par_valid,
    input                dec_par_ready,
    output [8*LANES-1:0] dec_par_data,
    output [        1:0] dec_par_row,
    output               dec_par_last,

    // setup result of every decoder command
    output dec_solve_valid,
    output dec_singular,

    // check results out
    output       dec_chk_valid,
    input        dec_chk_ready,
    output [3:0] dec_chk_bad
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DW = 8 * LANES;
  localparam integer ROWS = EN_M_MAX;
  localparam integer ADDR_W = WORD_W - 1;
  localparam integer RAM_DEPTH = 1 << ADDR_W;
  localparam integer CHK_DEPTH = 4;
  localparam integer CHK_CNT_W = $clog2(CHK_DEPTH + 1);
  localparam [CHK_CNT_W-1:0] CHK_FULL = CHK_DEPTH[CHK_CNT_W-1:0];
  localparam [EN_M_W-1:0] M_MAX = EN_M_MAX[EN_M_W-1:0];

  // bank states
  localparam [1:0] BANK_FREE = 2'd0;
  localparam [1:0] BANK_FILL = 2'd1;
  localparam [1:0] BANK_FULL = 2'd2;
  localparam [1:0] BANK_DRAIN = 2'd3;

  // bank roles
  localparam ROLE_ENC = 1'b0;
  localparam ROLE_DEC = 1'b1;

  integer i;
  genvar gr, gl, gb, gh;

  // profile registers

  wire [4095:0] prof_coef;
  wire          flush_valid;
  wire [   2:0] flush_profile;

  en_rs_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .creg_valid    (creg_valid),
      .creg_write    (creg_write),
      .creg_addr     (creg_addr),
      .creg_wdata    (creg_wdata),
      .creg_done     (creg_done),
      .creg_rdata    (creg_rdata),
      .creg_err      (creg_err),
      .prof_busy     (prof_busy),
      .prof_cfg_k    (prof_cfg_k),
      .prof_cfg_m    (prof_cfg_m),
      .prof_cfg_l    (prof_cfg_l),
      .prof_cfg_valid(prof_cfg_valid),
      .prof_coef     (prof_coef),
      .prof_support  (prof_support),
      .flush_valid   (flush_valid),
      .flush_profile (flush_profile)
  );

  // bank allocation

  reg  [          1:0] bank_state                                                           [0:1];
  reg  [          1:0] bank_role;
  reg                  fill_open;
  reg                  fill_bank;

  wire                 dec_start_req;
  wire                 dec_start_check;
  reg  [CHK_CNT_W-1:0] chk_owed;

  wire                 bank0_free = bank_state[0] == BANK_FREE;
  wire                 bank1_free = bank_state[1] == BANK_FREE;
  wire                 enc_start_req = enc_dat_valid && !fill_open;

  // each role takes its own bank first and borrows only from an idle role, and a role wins its
  // own bank when both ask for it in the same cycle
  wire                 enc_take0 = bank0_free;
  wire                 enc_take1 = !bank0_free && bank1_free && !dec_busy && !dec_start_req;
  wire                 dec_take1 = bank1_free;
  wire                 dec_take0 = !bank1_free && bank0_free && !enc_busy && !enc_start_req;
  wire                 chk_room = !dec_start_check || chk_owed != CHK_FULL;

  wire                 start_ok = enc_take0 || enc_take1;
  wire                 start_pick = !enc_take0;
  wire                 dec_start_ok = (dec_take0 || dec_take1) && chk_room;
  wire                 dec_start_pick = dec_take1;
  wire                 dec_start = dec_start_req && dec_start_ok;

  assign enc_dat_ready = fill_open || start_ok;
  assign enc_borrow    = bank_state[1] != BANK_FREE && bank_role[1] == ROLE_ENC;

  wire in_fire = enc_dat_valid && enc_dat_ready;
  wire in_bank = fill_open ? fill_bank : start_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open <= 1'b0;
      fill_bank <= 1'b0;
    end else if (in_fire) begin
      fill_open <= !enc_dat_last;
      fill_bank <= in_bank;
    end
  end

  // encoder input stage

  reg               valid_s1;
  reg  [    DW-1:0] data_s1;
  reg  [       3:0] col_s1;
  reg  [WORD_W-1:0] word_s1;
  reg  [       2:0] prof_s1;
  reg  [       2:0] m_s1;
  reg               last_s1;
  reg  [WORD_W-1:0] words_s1;
  reg               bank_s1;

  // an illegal m above four is cut to four, because the two-bit drain row never reaches m - 1
  wire [       2:0] in_m = enc_dat_m > M_MAX ? M_MAX : enc_dat_m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_fire;
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      data_s1  <= enc_dat_data;
      col_s1   <= enc_dat_col;
      word_s1  <= enc_dat_word;
      prof_s1  <= enc_dat_profile;
      m_s1     <= in_m;
      last_s1  <= enc_dat_last;
      words_s1 <= enc_dat_words[WORD_W:1];
      bank_s1  <= in_bank;
    end
  end

  // encoder coefficient stage

  reg              valid_s2;
  reg [    DW-1:0] data_s2;
  reg [       7:0] coef_s2  [0:ROWS-1];
  reg              first_s2;
  reg [WORD_W-1:0] word_s2;
  reg [       2:0] m_s2;
  reg              last_s2;
  reg [WORD_W-1:0] words_s2;
  reg              bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      data_s2  <= data_s1;
      first_s2 <= col_s1 == 4'd0;
      word_s2  <= word_s1;
      m_s2     <= m_s1;
      last_s2  <= last_s1;
      words_s2 <= words_s1;
      bank_s2  <= bank_s1;
    end
  end

  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_coef
      wire [ 1:0] row = gr;
      wire [ 6:0] index = {prof_s1, row, col_s1[3:2]};
      wire [31:0] word = prof_coef[32*index+:32];
      always @(posedge clk) begin
        if (valid_s1) begin
          coef_s2[gr] <= word[8*col_s1[1:0]+:8];
        end
      end
    end
  endgenerate

  // encoder product stage

  wire [DW-1:0] prod_s2[0:ROWS-1];

  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
      for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
        en_gf_mul u_mul (
            .a(coef_s2[gr]),
            .b(data_s2[8*gl+:8]),
            .p(prod_s2[gr][8*gl+:8])
        );
      end
    end
  endgenerate

  reg              valid_s3;
  reg [    DW-1:0] prod_s3  [0:ROWS-1];
  reg              first_s3;
  reg [WORD_W-1:0] word_s3;
  reg [       2:0] m_s3;
  reg              last_s3;
  reg [WORD_W-1:0] words_s3;
  reg              bank_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      for (i = 0; i < ROWS; i = i + 1) begin
        prod_s3[i] <= prod_s2[i];
      end
      first_s3 <= first_s2;
      word_s3  <= word_s2;
      m_s3     <= m_s2;
      last_s3  <= last_s2;
      words_s3 <= words_s2;
      bank_s3  <= bank_s2;
    end
  end

  // decoder pipeline

  wire              dec_valid_s4;
  wire [  4*DW-1:0] dec_prod_s4;
  wire              dec_first_s4;
  wire [WORD_W-1:0] dec_word_s4;
  wire              dec_last_s4;
  wire [WORD_W-1:0] dec_pairs_s4;
  wire [       2:0] dec_rows_s4;
  wire              dec_check_s4;
  wire              dec_bank_s4;

  en_rs_dec #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) u_dec (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .prof_cfg_k     (prof_cfg_k),
      .prof_cfg_m     (prof_cfg_m),
      .prof_coef      (prof_coef),
      .flush_valid    (flush_valid),
      .flush_profile  (flush_profile),
      .start_req      (dec_start_req),
      .start_check    (dec_start_check),
      .start_ok       (dec_start_ok),
      .start_bank     (dec_start_pick),
      .solve_valid    (dec_solve_valid),
      .solve_singular (dec_singular),
      .valid_s4       (dec_valid_s4),
      .prod_s4        (dec_prod_s4),
      .first_s4       (dec_first_s4),
      .word_s4        (dec_word_s4),
      .last_s4        (dec_last_s4),
      .pairs_s4       (dec_pairs_s4),
      .rows_s4        (dec_rows_s4),
      .check_s4       (dec_check_s4),
      .bank_s4        (dec_bank_s4)
  );

  // even words read their row pair and odd words write it back, so reads and writes alternate

  reg  [    DW-1:0] even_s4                                        [0:ROWS-1];
  reg  [    DW-1:0] dec_even_s5                                    [0:ROWS-1];

  wire              acc_read = valid_s3 && !word_s3[0];
  wire              acc_write = valid_s3 && word_s3[0];
  wire [ADDR_W-1:0] acc_addr = word_s3[WORD_W-1:1];
  wire              dec_acc_read = dec_valid_s4 && !dec_word_s4[0];
  wire              dec_acc_write = dec_valid_s4 && dec_word_s4[0];
  wire [ADDR_W-1:0] dec_acc_addr = dec_word_s4[WORD_W-1:1];

  always @(posedge clk) begin
    if (acc_read) begin
      for (i = 0; i < ROWS; i = i + 1) begin
        even_s4[i] <= prod_s3[i];
      end
    end
    if (dec_acc_read) begin
      for (i = 0; i < ROWS; i = i + 1) begin
        dec_even_s5[i] <= dec_prod_s4[DW*i+:DW];
      end
    end
  end

  // write data of both roles: the first column replaces, later columns add

  wire [         DW-1:0] ram_rdata      [     0:1][0:ROWS-1] [0:1];
  wire [2*ROWS*2*DW-1:0] ram_rdata_flat;
  wire [         DW-1:0] enc_wdata      [0:ROWS-1][     0:1];
  wire [         DW-1:0] dec_wdata      [0:ROWS-1][     0:1];
  wire [       ROWS-1:0] dec_nonzero;

  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_wdata
      for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
        wire [DW-1:0] enc_old = first_s3 ? {DW{1'b0}} : ram_rdata[bank_s3][gr][gh];
        wire [DW-1:0] dec_old = dec_first_s4 ? {DW{1'b0}} : ram_rdata[dec_bank_s4][gr][gh];
        wire [DW-1:0] enc_new = gh == 0 ? even_s4[gr] : prod_s3[gr];
        wire [DW-1:0] dec_new = gh == 0 ? dec_even_s5[gr] : dec_prod_s4[DW*gr+:DW];
        assign enc_wdata[gr][gh] = enc_new ^ enc_old;
        assign dec_wdata[gr][gh] = dec_new ^ dec_old;
      end
      assign dec_nonzero[gr] = |{dec_wdata[gr][1], dec_wdata[gr][0]};
    end
  endgenerate

  // parity banks

  wire              drain_read;
  wire              drain_bank;
  wire [       1:0] drain_row;
  wire [ADDR_W-1:0] drain_addr;
  wire              dec_drain_read;
  wire              dec_drain_bank;
  wire [       1:0] dec_drain_row;
  wire [ADDR_W-1:0] dec_drain_addr;

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      wire fill_here = bank_s3 == gb[0];
      wire dec_fill_here = dec_bank_s4 == gb[0];
      wire drain_here = drain_bank == gb[0];
      wire dec_drain_here = dec_drain_bank == gb[0];
      for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
        wire enc_en = fill_here && (acc_read || acc_write) && gr < m_s3;
        wire dec_en = dec_fill_here && (dec_acc_read || dec_acc_write) && gr < dec_rows_s4;
        wire drain_en = drain_here && drain_read && drain_row == gr;
        wire dec_drain_en = dec_drain_here && dec_drain_read && dec_drain_row == gr;
        wire [ADDR_W-1:0] addr = enc_en ? acc_addr : dec_en ? dec_acc_addr :
            drain_en ? drain_addr : dec_drain_addr;
        for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
          en_ram_sp #(
              .WIDTH(DW),
              .DEPTH(RAM_DEPTH)
          ) u_ram (
              .clk  (clk),
              .en   (enc_en || dec_en || drain_en || dec_drain_en),
              .we   ((enc_en && acc_write) || (dec_en && dec_acc_write)),
              .addr (addr),
              .wdata(enc_en ? enc_wdata[gr][gh] : dec_wdata[gr][gh]),
              .rdata(ram_rdata[gb][gr][gh])
          );
          assign ram_rdata_flat[DW*(2*(ROWS*gb+gr)+gh)+:DW] = ram_rdata[gb][gr][gh];
        end
      end
    end
  endgenerate

  // drains, one per role

  reg  [WORD_W-1:0] bank_pairs           [0:1];
  reg  [       2:0] bank_rows            [0:1];

  wire [       1:0] enc_full;
  wire [       1:0] dec_full;
  wire              drain_take;
  wire              drain_take_bank;
  wire              drain_take_empty;
  wire              drain_done;
  wire              dec_drain_take;
  wire              dec_drain_take_bank;
  wire              dec_drain_take_empty;
  wire              dec_drain_done;

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_full
      assign enc_full[gb] = bank_state[gb] == BANK_FULL && bank_role[gb] == ROLE_ENC;
      assign dec_full[gb] = bank_state[gb] == BANK_FULL && bank_role[gb] == ROLE_DEC;
    end
  endgenerate

  en_rs_drain #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) u_enc_drain (
      .clk       (clk),
      .rst_n     (rst_n),
      .full      (enc_full),
      .pairs     ({bank_pairs[1], bank_pairs[0]}),
      .rows      ({bank_rows[1], bank_rows[0]}),
      .rdata     (ram_rdata_flat),
      .take      (drain_take),
      .take_bank (drain_take_bank),
      .take_empty(drain_take_empty),
      .read      (drain_read),
      .bank      (drain_bank),
      .row       (drain_row),
      .addr      (drain_addr),
      .done      (drain_done),
      .par_valid (enc_par_valid),
      .par_ready (enc_par_ready),
      .par_data  (enc_par_data),
      .par_row   (enc_par_row),
      .par_last  (enc_par_last)
  );

  en_rs_drain #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) u_dec_drain (
      .clk       (clk),
      .rst_n     (rst_n),
      .full      (dec_full),
      .pairs     ({bank_pairs[1], bank_pairs[0]}),
      .rows      ({bank_rows[1], bank_rows[0]}),
      .rdata     (ram_rdata_flat),
      .take      (dec_drain_take),
      .take_bank (dec_drain_take_bank),
      .take_empty(dec_drain_take_empty),
      .read      (dec_drain_read),
      .bank      (dec_drain_bank),
      .row       (dec_drain_row),
      .addr      (dec_drain_addr),
      .done      (dec_drain_done),
      .par_valid (dec_par_valid),
      .par_ready (dec_par_ready),
      .par_data  (dec_par_data),
      .par_row   (dec_par_row),
      .par_last  (dec_par_last)
  );

  // bank state

  wire fill_done = acc_write && last_s3;
  wire dec_fill_done = dec_acc_write && dec_last_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state[0] <= BANK_FREE;
      bank_state[1] <= BANK_FREE;
      bank_role     <= 2'b10;
      bank_pairs[0] <= {WORD_W{1'b0}};
      bank_pairs[1] <= {WORD_W{1'b0}};
      bank_rows[0]  <= 3'd0;
      bank_rows[1]  <= 3'd0;
    end else begin
      if (in_fire && !fill_open) begin
        bank_state[in_bank] <= BANK_FILL;
        bank_role[in_bank]  <= ROLE_ENC;
      end
      if (dec_start) begin
        bank_state[dec_start_pick] <= BANK_FILL;
        bank_role[dec_start_pick]  <= ROLE_DEC;
      end

      if (fill_done) begin
        bank_state[bank_s3] <= BANK_FULL;
        bank_pairs[bank_s3] <= words_s3;
        bank_rows[bank_s3]  <= m_s3;
      end

      // a check leaves nothing to drain and frees its bank with the last write
      if (dec_fill_done) begin
        bank_state[dec_bank_s4] <= dec_check_s4 ? BANK_FREE : BANK_FULL;
        bank_pairs[dec_bank_s4] <= dec_pairs_s4;
        bank_rows[dec_bank_s4]  <= dec_check_s4 ? 3'd0 : dec_rows_s4;
      end

      if (drain_take) begin
        bank_state[drain_take_bank] <= drain_take_empty ? BANK_FREE : BANK_DRAIN;
      end
      if (dec_drain_take) begin
        bank_state[dec_drain_take_bank] <= dec_drain_take_empty ? BANK_FREE : BANK_DRAIN;
      end
      if (drain_done) begin
        bank_state[drain_bank] <= BANK_FREE;
      end
      if (dec_drain_done) begin
        bank_state[dec_drain_bank] <= BANK_FREE;
      end
    end
  end

  // check results

  reg [ROWS-1:0] chk_flags;
  wire [ROWS-1:0] chk_sum = (dec_acc_addr == {ADDR_W{1'b0}} ? {ROWS{1'b0}} : chk_flags) |
      dec_nonzero;
  wire [ROWS-1:0] chk_mask = {
    dec_rows_s4 > 3'd3, dec_rows_s4 > 3'd2, dec_rows_s4 > 3'd1, dec_rows_s4 > 3'd0
  };
  wire chk_push = dec_fill_done && dec_check_s4;
  wire chk_pop = dec_chk_valid && dec_chk_ready;
  // verilator lint_off UNUSEDSIGNAL
  // stripes are admitted against chk_owed, so the buffer always has room
  wire chk_in_ready;
  wire [CHK_CNT_W-1:0] chk_count;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_flags <= {ROWS{1'b0}};
      chk_owed  <= {CHK_CNT_W{1'b0}};
    end else begin
      if (dec_acc_write) begin
        chk_flags <= chk_sum;
      end
      if ((dec_start && dec_start_check) != chk_pop) begin
        chk_owed <= chk_pop ? chk_owed - 1'b1 : chk_owed + 1'b1;
      end
    end
  end

  en_fifo #(
      .WIDTH(ROWS),
      .DEPTH(CHK_DEPTH)
  ) u_chk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk_push),
      .in_ready (chk_in_ready),
      .in_data  (chk_sum & chk_mask),
      .out_valid(dec_chk_valid),
      .out_ready(dec_chk_ready),
      .out_data (dec_chk_bad),
      .count    (chk_count)
  );

endmodule
