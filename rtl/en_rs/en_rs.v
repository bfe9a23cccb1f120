module en_rs #(
    parameter integer LANES  = 32,
    parameter integer WORD_W = 9
) (
    input clk,
    input rst_n,

    // register access
    input             creg_valid,
    input             creg_write,
    // verilator lint_off UNUSEDSIGNAL
    // byte lanes of the address are ignored
    input      [15:0] creg_addr,
    // verilator lint_on UNUSEDSIGNAL
    input      [31:0] creg_wdata,
    output reg        creg_done,
    output reg [31:0] creg_rdata,
    output reg        creg_err,

    // profile use and configuration
    input  [ 7:0] prof_busy,
    output [39:0] prof_cfg_k,
    output [23:0] prof_cfg_m,
    output [ 7:0] prof_cfg_valid,

    // bank sharing with the decoder role
    input  dec_busy,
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
    output               enc_par_last
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DW = 8 * LANES;
  localparam integer ROWS = EN_M_MAX;
  localparam integer ADDR_W = WORD_W - 1;
  localparam integer RAM_DEPTH = 1 << ADDR_W;
  localparam integer PAIR_W = 2 * DW + 3;
  localparam integer PAIR_DEPTH = 4;
  localparam integer PAIR_CNT_W = $clog2(PAIR_DEPTH + 1);

  // bank states
  localparam [1:0] BANK_FREE = 2'd0;
  localparam [1:0] BANK_FILL = 2'd1;
  localparam [1:0] BANK_FULL = 2'd2;
  localparam [1:0] BANK_DRAIN = 2'd3;

  // register page decode
  localparam [4:0] PAGE_HI = 5'b01000;
  localparam [EN_K_W-1:0] K_MAX = EN_K_MAX[EN_K_W-1:0];
  localparam [EN_M_W-1:0] M_MAX = EN_M_MAX[EN_M_W-1:0];
  localparam [PAIR_CNT_W-1:0] PAIR_ROOM = PAIR_DEPTH[PAIR_CNT_W-1:0] - 1'b1;
  localparam [5:0] OFF_CFG = 6'd0;
  localparam [1:0] OFF_COEF_HI = 2'b01;
  localparam integer CFG_K_LSB = 0;
  localparam integer CFG_M_LSB = 8;

  integer i;
  genvar gr, gl, gb, gh;

  // profile registers

  reg [EN_K_W-1:0] cfg_k[0:EN_PROFILES-1];
  reg [EN_M_W-1:0] cfg_m[0:EN_PROFILES-1];
  reg [31:0] coef_word[0:EN_PROFILES*ROWS*4-1];

  wire [2:0] creg_profile = creg_addr[10:8];
  wire [5:0] creg_offset = creg_addr[7:2];
  wire creg_page_ok = creg_addr[15:11] == PAGE_HI;
  wire creg_is_cfg = creg_page_ok && creg_offset == OFF_CFG;
  wire creg_is_coef = creg_page_ok && creg_offset[5:4] == OFF_COEF_HI;
  wire [6:0] creg_coef_idx = {creg_profile, creg_offset[3:0]};
  wire creg_busy = prof_busy[creg_profile];
  wire creg_wr_ok = creg_write && !creg_busy && (creg_is_cfg || creg_is_coef);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < EN_PROFILES; i = i + 1) begin
        cfg_k[i] <= {EN_K_W{1'b0}};
        cfg_m[i] <= {EN_M_W{1'b0}};
      end
      for (i = 0; i < EN_PROFILES * ROWS * 4; i = i + 1) begin
        coef_word[i] <= 32'd0;
      end
    end else if (creg_valid && creg_wr_ok) begin
      if (creg_is_cfg) begin
        cfg_k[creg_profile] <= creg_wdata[CFG_K_LSB+:EN_K_W];
        cfg_m[creg_profile] <= creg_wdata[CFG_M_LSB+:EN_M_W];
      end else begin
        coef_word[creg_coef_idx] <= creg_wdata;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      creg_done  <= 1'b0;
      creg_rdata <= 32'd0;
      creg_err   <= 1'b0;
    end else begin
      creg_done  <= creg_valid;
      creg_rdata <= 32'd0;
      creg_err   <= 1'b0;
      if (creg_valid) begin
        if (creg_write) begin
          creg_err <= !creg_wr_ok;
        end else if (creg_is_cfg) begin
          creg_rdata[CFG_K_LSB+:EN_K_W] <= cfg_k[creg_profile];
          creg_rdata[CFG_M_LSB+:EN_M_W] <= cfg_m[creg_profile];
        end else if (creg_is_coef) begin
          creg_rdata <= coef_word[creg_coef_idx];
        end else begin
          creg_err <= 1'b1;
        end
      end
    end
  end

  generate
    for (gb = 0; gb < EN_PROFILES; gb = gb + 1) begin : g_cfg
      assign prof_cfg_k[gb*EN_K_W+:EN_K_W] = cfg_k[gb];
      assign prof_cfg_m[gb*EN_M_W+:EN_M_W] = cfg_m[gb];
      assign prof_cfg_valid[gb] = cfg_k[gb] != {EN_K_W{1'b0}} && cfg_k[gb] <= K_MAX &&
          cfg_m[gb] <= M_MAX;
    end
  endgenerate

  // bank allocation

  reg  [1:0] bank_state                                            [0:1];
  reg        fill_open;
  reg        fill_bank;

  wire       start_bank0 = bank_state[0] == BANK_FREE;
  wire       start_bank1 = bank_state[1] == BANK_FREE && !dec_busy;
  wire       start_ok = start_bank0 || start_bank1;
  wire       start_pick = !start_bank0;

  assign enc_dat_ready = fill_open || start_ok;
  assign enc_borrow = bank_state[1] != BANK_FREE;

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

  // input stage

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

  // coefficient stage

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
      wire [31:0] word = coef_word[{prof_s1, row, col_s1[3:2]}];
      always @(posedge clk) begin
        if (valid_s1) begin
          coef_s2[gr] <= word[8*col_s1[1:0]+:8];
        end
      end
    end
  endgenerate

  // product stage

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

  // even words read their row pair and odd words write it back, so reads and writes alternate

  reg  [    DW-1:0] even_s4                            [0:ROWS-1];

  wire              acc_read = valid_s3 && !word_s3[0];
  wire              acc_write = valid_s3 && word_s3[0];
  wire [ADDR_W-1:0] acc_addr = word_s3[WORD_W-1:1];

  always @(posedge clk) begin
    if (acc_read) begin
      for (i = 0; i < ROWS; i = i + 1) begin
        even_s4[i] <= prod_s3[i];
      end
    end
  end

  // parity banks

  reg               drain_active;
  reg               drain_bank;
  reg  [       1:0] drain_row;
  reg  [ADDR_W-1:0] drain_addr;
  wire              drain_read;

  wire [    DW-1:0] ram_rdata    [0:1][0:ROWS-1][0:1];

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      wire fill_here = bank_s3 == gb[0];
      wire drain_here = drain_bank == gb[0];
      for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
        wire fill_en = fill_here && (acc_read || acc_write) && gr < m_s3;
        wire drain_en = drain_here && drain_read && drain_row == gr;
        for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
          wire [DW-1:0] old_data = first_s3 ? {DW{1'b0}} : ram_rdata[gb][gr][gh];
          wire [DW-1:0] new_data = gh == 0 ? even_s4[gr] : prod_s3[gr];
          en_ram_sp #(
              .WIDTH(DW),
              .DEPTH(RAM_DEPTH)
          ) u_ram (
              .clk  (clk),
              .en   (fill_en || drain_en),
              .we   (fill_en && acc_write),
              .addr (fill_en ? acc_addr : drain_addr),
              .wdata(new_data ^ old_data),
              .rdata(ram_rdata[gb][gr][gh])
          );
        end
      end
    end
  endgenerate

  // bank state and drain control

  reg [WORD_W-1:0] bank_pairs[0:1];
  reg [2:0] bank_m[0:1];

  wire fill_done = acc_write && last_s3;
  wire full_bank = bank_state[1] == BANK_FULL;
  wire drain_start = !drain_active && (bank_state[0] == BANK_FULL || bank_state[1] == BANK_FULL);

  reg read_pending;
  reg read_bank;
  reg [1:0] read_row;
  reg read_last;
  wire [PAIR_CNT_W-1:0] pair_count;

  wire drain_room = pair_count + {{(PAIR_CNT_W - 1) {1'b0}}, read_pending} <= PAIR_ROOM;
  wire drain_row_end = {1'b0, drain_addr} == bank_pairs[drain_bank] - 1'b1;
  wire drain_end = drain_row_end && {1'b0, drain_row} == bank_m[drain_bank] - 1'b1;

  assign drain_read = drain_active && drain_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state[0] <= BANK_FREE;
      bank_state[1] <= BANK_FREE;
      drain_active  <= 1'b0;
      drain_bank    <= 1'b0;
      drain_row     <= 2'd0;
      drain_addr    <= {ADDR_W{1'b0}};
      read_pending  <= 1'b0;
      read_bank     <= 1'b0;
      read_row      <= 2'd0;
      read_last     <= 1'b0;
      bank_pairs[0] <= {WORD_W{1'b0}};
      bank_pairs[1] <= {WORD_W{1'b0}};
      bank_m[0]     <= 3'd0;
      bank_m[1]     <= 3'd0;
    end else begin
      read_pending <= drain_read;
      if (drain_read) begin
        read_bank <= drain_bank;
        read_row  <= drain_row;
        read_last <= drain_row_end;
      end

      if (in_fire && !fill_open) begin
        bank_state[in_bank] <= BANK_FILL;
      end

      if (fill_done) begin
        bank_state[bank_s3] <= BANK_FULL;
        bank_pairs[bank_s3] <= words_s3;
        bank_m[bank_s3]     <= m_s3;
      end

      // a stripe without parity rows frees its bank at once
      if (drain_start) begin
        if (bank_m[full_bank] == 3'd0) begin
          bank_state[full_bank] <= BANK_FREE;
        end else begin
          bank_state[full_bank] <= BANK_DRAIN;
          drain_active          <= 1'b1;
          drain_bank            <= full_bank;
          drain_row             <= 2'd0;
          drain_addr            <= {ADDR_W{1'b0}};
        end
      end

      if (drain_read) begin
        if (drain_end) begin
          drain_active           <= 1'b0;
          bank_state[drain_bank] <= BANK_FREE;
        end else if (drain_row_end) begin
          drain_row  <= drain_row + 2'd1;
          drain_addr <= {ADDR_W{1'b0}};
        end else begin
          drain_addr <= drain_addr + 1'b1;
        end
      end
    end
  end

  // parity output

  wire [    DW-1:0] read_even = ram_rdata[read_bank][read_row][0];
  wire [    DW-1:0] read_odd = ram_rdata[read_bank][read_row][1];
  // verilator lint_off UNUSEDSIGNAL
  // the drain leaves room for every read, and the checker watches this
  wire              pair_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire              pair_valid;
  wire              pair_ready;
  wire [PAIR_W-1:0] pair_data;
  reg               par_half;

  en_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(PAIR_DEPTH)
  ) u_pair_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (pair_in_ready),
      .in_data  ({read_last, read_row, read_odd, read_even}),
      .out_valid(pair_valid),
      .out_ready(pair_ready),
      .out_data (pair_data),
      .count    (pair_count)
  );

  assign pair_ready    = enc_par_ready && par_half;
  assign enc_par_valid = pair_valid;
  assign enc_par_data  = par_half ? pair_data[DW+:DW] : pair_data[0+:DW];
  assign enc_par_row   = pair_data[2*DW+:2];
  assign enc_par_last  = pair_data[2*DW+2] && par_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_half <= 1'b0;
    end else if (enc_par_valid && enc_par_ready) begin
      par_half <= !par_half;
    end
  end

endmodule
