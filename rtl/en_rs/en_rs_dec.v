module en_rs_dec #(
    parameter integer LANES  = 32,
    parameter integer WORD_W = 9
) (
    input clk,
    input rst_n,

    // stripe commands
    input         dec_cmd_valid,
    output        dec_cmd_ready,
    input         dec_cmd_check,
    input  [ 2:0] dec_cmd_profile,
    input  [15:0] dec_cmd_erase,
    input  [19:0] dec_cmd_surv,

    // survivor columns
    input                dec_dat_valid,
    output               dec_dat_ready,
    input  [8*LANES-1:0] dec_dat_data,
    input  [        4:0] dec_dat_col,
    input  [ WORD_W-1:0] dec_dat_word,
    input                dec_dat_last,
    // verilator lint_off UNUSEDSIGNAL
    // row lengths are whole pairs, so bit 0 is always clear
    input  [   WORD_W:0] dec_dat_words,
    // verilator lint_on UNUSEDSIGNAL

    // profiles
    input [  39:0] prof_cfg_k,
    input [  23:0] prof_cfg_m,
    input [4095:0] prof_coef,
    input          flush_valid,
    input [   2:0] flush_profile,

    // bank start
    output start_req,
    output start_check,
    input  start_ok,
    input  start_bank,

    // setup result of every command
    output solve_valid,
    output solve_singular,

    // products towards the banks
    output reg                 valid_s4,
    output reg [4*8*LANES-1:0] prod_s4,
    output reg                 first_s4,
    output reg [   WORD_W-1:0] word_s4,
    output reg                 last_s4,
    output reg [   WORD_W-1:0] pairs_s4,
    output reg [          2:0] rows_s4,
    output reg                 check_s4,
    output reg                 bank_s4
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DW = 8 * LANES;
  localparam integer ROWS = EN_M_MAX;
  localparam [2:0] ROWS_MAX = EN_M_MAX[2:0];

  // setup states
  localparam [2:0] SU_IDLE = 3'd0;
  localparam [2:0] SU_DECODE = 3'd1;
  localparam [2:0] SU_RESOLVE = 3'd2;
  localparam [2:0] SU_GATHER = 3'd3;
  localparam [2:0] SU_INVERT = 3'd4;

  integer i;
  integer t;
  integer nibble;
  integer parity_row;
  integer bit_index;
  genvar gr, gt, gl;

  // stripe contexts, filled by the setup and used by the columns in order
  reg  [  1:0] slot_full;
  reg          slot_check                                [0:1];
  reg  [  2:0] slot_profile                              [0:1];
  reg  [  4:0] slot_k                                    [0:1];
  reg  [  2:0] slot_rows                                 [0:1];
  reg  [  7:0] slot_rsel                                 [0:1];
  reg  [  3:0] slot_rvalid                               [0:1];
  reg  [127:0] slot_inv                                  [0:1];
  reg          slot_head;
  reg          slot_tail;

  // command setup

  reg  [  2:0] su_state;
  reg          cmd_check;
  reg  [  2:0] cmd_profile;
  reg  [ 15:0] cmd_erase;
  reg  [ 19:0] cmd_surv;
  reg  [  4:0] cmd_k;
  reg  [  2:0] cmd_m;

  reg  [  2:0] dx_rows;
  reg  [  2:0] dx_erased;
  reg  [  7:0] dx_rsel;
  reg  [  3:0] dx_rvalid;
  reg          dx_hit;
  reg  [127:0] dx_inv;

  reg  [  1:0] gather_index;
  reg  [ 15:0] gather_left;
  wire [127:0] gather_mat;
  reg          inv_stale;
  reg          inv_start;

  wire         cmd_fire = dec_cmd_valid && dec_cmd_ready;

  assign dec_cmd_ready = su_state == SU_IDLE && !slot_full[slot_tail];

  // erasure count as a tree of nibble counts
  reg [2:0] nibble_count [0:3];
  reg [4:0] erased_count;

  always @(*) begin
    for (nibble = 0; nibble < 4; nibble = nibble + 1) begin
      nibble_count[nibble] = {2'd0, cmd_erase[4*nibble]} + {2'd0, cmd_erase[4*nibble+1]} +
          {2'd0, cmd_erase[4*nibble+2]} + {2'd0, cmd_erase[4*nibble+3]};
    end
    erased_count = ({2'd0, nibble_count[0]} + {2'd0, nibble_count[1]}) +
        ({2'd0, nibble_count[2]} + {2'd0, nibble_count[3]});
  end

  // parity rows among the survivors, lowest first
  // verilator lint_off UNUSEDSIGNAL
  // only the four shards above the data shards are parity
  wire [19:0] surv_shifted = cmd_surv >> cmd_k;
  // verilator lint_on UNUSEDSIGNAL
  wire [ 3:0] parity_set = surv_shifted[3:0];
  wire [ 2:0] erased_clip = erased_count > {2'd0, ROWS_MAX} ? ROWS_MAX : erased_count[2:0];
  wire [ 2:0] m_clip = cmd_m > ROWS_MAX ? ROWS_MAX : cmd_m;
  reg  [ 7:0] parity_rsel;
  reg  [ 3:0] parity_rvalid;
  reg  [ 2:0] parity_seen;

  always @(*) begin
    parity_rsel   = 8'd0;
    parity_rvalid = 4'd0;
    parity_seen   = 3'd0;
    for (parity_row = 0; parity_row < ROWS; parity_row = parity_row + 1) begin
      if (parity_set[parity_row]) begin
        parity_rsel[2*parity_seen[1:0]+:2] = parity_row[1:0];
        parity_rvalid[parity_seen[1:0]]    = parity_seen < erased_clip;
        parity_seen                        = parity_seen + 3'd1;
      end
    end
  end

  // inverse cache
  wire         cache_hit;
  wire [127:0] cache_inv;
  wire         inv_valid;
  wire [127:0] inv_result;
  wire         inv_singular;
  wire         inv_done = su_state == SU_INVERT && inv_valid;

  en_rs_cache u_cache (
      .clk          (clk),
      .rst_n        (rst_n),
      .look_profile (cmd_profile),
      .look_erase   (cmd_erase),
      .look_surv    (cmd_surv),
      .look_hit     (cache_hit),
      .look_inv     (cache_inv),
      .ins_valid    (inv_done && !inv_stale && !inv_singular),
      .ins_profile  (cmd_profile),
      .ins_erase    (cmd_erase),
      .ins_surv     (cmd_surv),
      .ins_inv      (inv_result),
      .flush_valid  (flush_valid),
      .flush_profile(flush_profile)
  );

  // erased column of this gather step and its coefficients in the chosen parity rows
  reg [ 3:0] gather_col;
  reg [15:0] gather_onehot;

  always @(*) begin
    gather_col    = 4'd0;
    gather_onehot = 16'd0;
    for (bit_index = 15; bit_index >= 0; bit_index = bit_index - 1) begin
      if (gather_left[bit_index]) begin
        gather_col    = bit_index[3:0];
        gather_onehot = 16'd1 << bit_index;
      end
    end
  end

  wire [31:0] gather_colvec;

  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_gather_row
      wire [ 1:0] row = gr;
      wire [ 6:0] index = {cmd_profile, row, gather_col[3:2]};
      wire [31:0] word = prof_coef[32*index+:32];
      assign gather_colvec[8*gr+:8] = word[8*gather_col[1:0]+:8];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_state     <= SU_IDLE;
      cmd_check    <= 1'b0;
      cmd_profile  <= 3'd0;
      cmd_erase    <= 16'd0;
      cmd_surv     <= 20'd0;
      cmd_k        <= 5'd0;
      cmd_m        <= 3'd0;
      dx_rows      <= 3'd0;
      dx_erased    <= 3'd0;
      dx_rsel      <= 8'd0;
      dx_rvalid    <= 4'd0;
      dx_hit       <= 1'b0;
      gather_index <= 2'd0;
      gather_left  <= 16'd0;
      inv_stale    <= 1'b0;
      inv_start    <= 1'b0;
    end else begin
      inv_start <= su_state == SU_GATHER && gather_index == 2'd3;
      case (su_state)
        SU_IDLE: begin
          if (cmd_fire) begin
            su_state    <= SU_DECODE;
            cmd_check   <= dec_cmd_check;
            cmd_profile <= dec_cmd_profile;
            cmd_erase   <= dec_cmd_check ? 16'd0 : dec_cmd_erase;
            cmd_surv    <= dec_cmd_surv;
            cmd_k       <= prof_cfg_k[5*dec_cmd_profile+:5];
            cmd_m       <= prof_cfg_m[3*dec_cmd_profile+:3];
            inv_stale   <= 1'b0;
          end
        end
        SU_DECODE: begin
          su_state <= SU_RESOLVE;
          dx_rows <= cmd_check ? m_clip : erased_clip;
          dx_erased <= erased_clip;
          dx_rsel <= cmd_check ? 8'b11_10_01_00 : parity_rsel;
          dx_rvalid <= cmd_check ? {m_clip > 3'd3, m_clip > 3'd2, m_clip > 3'd1, m_clip > 3'd0} :
              parity_rvalid;
          dx_hit <= cache_hit;
        end
        SU_RESOLVE: begin
          if (cmd_check || dx_hit) begin
            su_state <= SU_IDLE;
          end else begin
            su_state     <= SU_GATHER;
            gather_index <= 2'd0;
            gather_left  <= cmd_erase;
          end
        end
        SU_GATHER: begin
          gather_index <= gather_index + 2'd1;
          gather_left  <= gather_left & ~gather_onehot;
          if (gather_index == 2'd3) begin
            su_state <= SU_INVERT;
          end
        end
        default: begin
          if (inv_valid) begin
            su_state <= SU_IDLE;
          end
        end
      endcase

      // a rewrite of the profile during the solve keeps the result out of the cache
      if (flush_valid && flush_profile == cmd_profile && su_state != SU_IDLE) begin
        inv_stale <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (su_state == SU_DECODE) begin
      dx_inv <= cache_inv;
    end
  end

  // padded matrix: erased block on top left, identity elsewhere
  generate
    for (gt = 0; gt < ROWS; gt = gt + 1) begin : g_mat_row
      for (gl = 0; gl < ROWS; gl = gl + 1) begin : g_mat_col
        reg [7:0] entry;
        always @(posedge clk) begin
          if (su_state == SU_GATHER && gather_index == gl) begin
            if (gl < dx_erased && gt < dx_erased) begin
              entry <= gather_colvec[8*dx_rsel[2*gt+:2]+:8];
            end else begin
              entry <= gt == gl ? 8'd1 : 8'd0;
            end
          end
        end
        assign gather_mat[8*(4*gt+gl)+:8] = entry;
      end
    end
  endgenerate

  en_rs_inv u_inv (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (inv_start),
      .in_mat      (gather_mat),
      .out_valid   (inv_valid),
      .out_inv     (inv_result),
      .out_singular(inv_singular)
  );

  // context slots

  // a singular stripe gets a zero inverse, so its rows come out as zeros
  wire slot_write = (su_state == SU_RESOLVE && (cmd_check || dx_hit)) || inv_done;
  wire [127:0] slot_write_inv = cmd_check ? 128'h01000000_00010000_00000100_00000001 :
      dx_hit ? dx_inv : inv_singular ? 128'd0 : inv_result;

  assign solve_valid    = slot_write;
  assign solve_singular = inv_done && inv_singular;

  reg valid_s1;
  reg last_s1;
  reg slot_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full <= 2'b00;
      slot_tail <= 1'b0;
      for (i = 0; i < 2; i = i + 1) begin
        slot_check[i]   <= 1'b0;
        slot_profile[i] <= 3'd0;
        slot_k[i]       <= 5'd0;
        slot_rows[i]    <= 3'd0;
        slot_rsel[i]    <= 8'd0;
        slot_rvalid[i]  <= 4'd0;
      end
    end else begin
      if (slot_write) begin
        slot_full[slot_tail]    <= 1'b1;
        slot_tail               <= !slot_tail;
        slot_check[slot_tail]   <= cmd_check;
        slot_profile[slot_tail] <= cmd_profile;
        slot_k[slot_tail]       <= cmd_k;
        slot_rows[slot_tail]    <= dx_rows;
        slot_rsel[slot_tail]    <= dx_rsel;
        slot_rvalid[slot_tail]  <= dx_rvalid;
      end
      if (valid_s1 && last_s1) begin
        slot_full[slot_s1] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_write) begin
      slot_inv[slot_tail] <= slot_write_inv;
    end
  end

  // column intake

  reg        fill_open;
  reg        fill_bank;
  reg  [4:0] first_col;

  wire       slot_ready = slot_full[slot_head];
  wire       dat_fire = dec_dat_valid && dec_dat_ready;
  wire       dat_bank = fill_open ? fill_bank : start_bank;

  assign start_req     = dec_dat_valid && !fill_open && slot_ready;
  assign start_check   = slot_check[slot_head];
  assign dec_dat_ready = slot_ready && (fill_open || start_ok);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open <= 1'b0;
      fill_bank <= 1'b0;
      first_col <= 5'd0;
      slot_head <= 1'b0;
    end else if (dat_fire) begin
      fill_open <= !dec_dat_last;
      fill_bank <= dat_bank;
      if (!fill_open) begin
        first_col <= dec_dat_col;
      end
      if (dec_dat_last) begin
        slot_head <= !slot_head;
      end
    end
  end

  // s1: accepted word

  reg [    DW-1:0] data_s1;
  reg [       4:0] col_s1;
  reg [WORD_W-1:0] word_s1;
  reg [WORD_W-1:0] pairs_s1;
  reg              bank_s1;
  reg              first_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= dat_fire;
    end
  end

  always @(posedge clk) begin
    if (dat_fire) begin
      data_s1  <= dec_dat_data;
      col_s1   <= dec_dat_col;
      word_s1  <= dec_dat_word;
      last_s1  <= dec_dat_last;
      pairs_s1 <= dec_dat_words[WORD_W:1];
      bank_s1  <= dat_bank;
      first_s1 <= !fill_open || dec_dat_col == first_col;
      slot_s1  <= slot_head;
    end
  end

  // s2: code coefficients of the column in the chosen rows

  wire [ 2:0] prof_s1 = slot_profile[slot_s1];
  wire [ 7:0] rsel_s1 = slot_rsel[slot_s1];
  wire [ 3:0] rvalid_s1 = slot_rvalid[slot_s1];
  wire [ 4:0] k_s1 = slot_k[slot_s1];
  wire        parity_s1 = col_s1 >= k_s1;
  wire [ 4:0] parity_row_s1 = col_s1 - k_s1;
  wire [31:0] colvec_s1;

  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_col_row
      wire [ 1:0] row = gr;
      wire [ 6:0] index = {prof_s1, row, col_s1[3:2]};
      wire [31:0] word = prof_coef[32*index+:32];
      assign colvec_s1[8*gr+:8] = word[8*col_s1[1:0]+:8];
    end
  endgenerate

  reg              valid_s2;
  reg              last_s2;
  reg [    DW-1:0] data_s2;
  reg [      31:0] code_s2;
  reg              parity_s2;
  reg [       3:0] match_s2;
  reg [WORD_W-1:0] word_s2;
  reg [WORD_W-1:0] pairs_s2;
  reg              bank_s2;
  reg              first_s2;
  reg [       2:0] rows_s2;
  reg              check_s2;
  reg [     127:0] inv_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      data_s2   <= data_s1;
      parity_s2 <= parity_s1;
      word_s2   <= word_s1;
      last_s2   <= last_s1;
      pairs_s2  <= pairs_s1;
      bank_s2   <= bank_s1;
      first_s2  <= first_s1;
      rows_s2   <= slot_rows[slot_s1];
      check_s2  <= slot_check[slot_s1];
      inv_s2    <= slot_inv[slot_s1];
      for (t = 0; t < ROWS; t = t + 1) begin
        code_s2[8*t+:8] <= colvec_s1[8*rsel_s1[2*t+:2]+:8];
        match_s2[t]     <= parity_s1 && rvalid_s1[t] && parity_row_s1 == {3'd0, rsel_s1[2*t+:2]};
      end
    end
  end

  // s3: coefficient of the column for every output row

  wire [31:0] coef_s2;

  generate
    for (gl = 0; gl < ROWS; gl = gl + 1) begin : g_coef_row
      wire    [31:0] term;
      reg     [ 7:0] pick;
      integer        match;
      for (gt = 0; gt < ROWS; gt = gt + 1) begin : g_term
        en_gf_mul u_mul (
            .a(inv_s2[8*(4*gl+gt)+:8]),
            .b(code_s2[8*gt+:8]),
            .p(term[8*gt+:8])
        );
      end
      always @(*) begin
        pick = 8'd0;
        for (match = 0; match < ROWS; match = match + 1) begin
          if (match_s2[match]) begin
            pick = pick | inv_s2[8*(4*gl+match)+:8];
          end
        end
      end
      assign coef_s2[8*gl+:8] = gl >= rows_s2 ? 8'd0 : parity_s2 ? pick :
          term[7:0] ^ term[15:8] ^ term[23:16] ^ term[31:24];
    end
  endgenerate

  reg              valid_s3;
  reg [    DW-1:0] data_s3;
  reg [      31:0] coef_s3;
  reg [WORD_W-1:0] word_s3;
  reg              last_s3;
  reg [WORD_W-1:0] pairs_s3;
  reg              bank_s3;
  reg              first_s3;
  reg [       2:0] rows_s3;
  reg              check_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      data_s3  <= data_s2;
      coef_s3  <= coef_s2;
      word_s3  <= word_s2;
      last_s3  <= last_s2;
      pairs_s3 <= pairs_s2;
      bank_s3  <= bank_s2;
      first_s3 <= first_s2;
      rows_s3  <= rows_s2;
      check_s3 <= check_s2;
    end
  end

  // s4: products of 32 lanes in four rows

  wire [4*DW-1:0] prod_s3;

  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
      for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
        en_gf_mul u_mul (
            .a(coef_s3[8*gr+:8]),
            .b(data_s3[8*gl+:8]),
            .p(prod_s3[DW*gr+8*gl+:8])
        );
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    if (valid_s3) begin
      prod_s4  <= prod_s3;
      first_s4 <= first_s3;
      word_s4  <= word_s3;
      last_s4  <= last_s3;
      pairs_s4 <= pairs_s3;
      rows_s4  <= rows_s3;
      check_s4 <= check_s3;
      bank_s4  <= bank_s3;
    end
  end

endmodule
