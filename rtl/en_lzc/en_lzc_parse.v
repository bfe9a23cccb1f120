module en_lzc_parse (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lzc_stall,
    input  wire         lzc_start,
    input  wire [ 16:0] lzc_len,
    input  wire         lzc_valid_s5,
    input  wire [ 12:0] lzc_index_s5,
    input  wire [ 16:0] lzc_rem_s5,
    input  wire [191:0] lzc_bytes_s5,
    input  wire         lzc_last_s5,
    input  wire [ 15:0] lzc_chain_s5,
    input  wire [  4:0] lzc_shift_s5,
    input  wire [511:0] lzc_rd_data_s6,
    output reg          lzc_seq_valid_s9,
    output reg  [208:0] lzc_seq_data_s9,
    output reg          lzc_raw_known,
    output reg  [ 15:0] lzc_run_start,
    output reg  [ 15:0] lzc_run_end
);

  localparam integer SPAN = 24;
  localparam integer POSITIONS = 8;
  localparam integer POS_W = 16;
  localparam integer LEN_W = 17;
  localparam integer SEQ_W = 50;
  localparam integer NEAR_BYTES = 16;
  localparam [4:0] INLINE_MAX = 5'd8;
  localparam integer SIZE_W = 18;
  localparam integer SEQ_MATCH = 33;
  localparam [LEN_W-1:0] LEN_LONG = 17'd15;
  localparam [LEN_W-1:0] MATCH_LONG = 17'd19;

  integer         i;
  integer         k;
  integer         t;

  // s6, pick the 24 source bytes
  reg             parse_valid_s6;
  reg     [ 12:0] parse_index_s6;
  reg     [ 16:0] parse_rem_s6;
  reg     [191:0] parse_bytes_s6;
  reg             parse_last_s6;
  reg     [ 15:0] parse_chain_s6;
  reg     [  4:0] parse_shift_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_valid_s6 <= 1'b0;
    end else if (lzc_start) begin
      parse_valid_s6 <= 1'b0;
    end else if (!lzc_stall) begin
      parse_valid_s6 <= lzc_valid_s5;
    end
  end

  always @(posedge clk) begin
    if (!lzc_stall) begin
      parse_index_s6 <= lzc_index_s5;
      parse_rem_s6   <= lzc_rem_s5;
      parse_bytes_s6 <= lzc_bytes_s5;
      parse_last_s6  <= lzc_last_s5;
      parse_chain_s6 <= lzc_chain_s5;
      parse_shift_s6 <= lzc_shift_s5;
    end
  end

  reg [191:0] parse_pick_s6;
  reg [  5:0] parse_at_s6;

  always @(*) begin
    for (i = 0; i < SPAN; i = i + 1) begin
      parse_at_s6 = {1'b0, parse_shift_s6} + i[5:0];
      parse_pick_s6[i*8+:8] = lzc_rd_data_s6[{parse_at_s6, 3'b000}+:8];
    end
  end

  reg         parse_valid_s7;
  reg [ 12:0] parse_index_s7;
  reg [ 16:0] parse_rem_s7;
  reg [191:0] parse_bytes_s7;
  reg         parse_last_s7;
  reg [ 15:0] parse_chain_s7;
  reg [191:0] parse_src_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_valid_s7 <= 1'b0;
    end else if (lzc_start) begin
      parse_valid_s7 <= 1'b0;
    end else if (!lzc_stall) begin
      parse_valid_s7 <= parse_valid_s6;
    end
  end

  always @(posedge clk) begin
    if (!lzc_stall) begin
      parse_index_s7 <= parse_index_s6;
      parse_rem_s7   <= parse_rem_s6;
      parse_bytes_s7 <= parse_bytes_s6;
      parse_last_s7  <= parse_last_s6;
      parse_chain_s7 <= parse_chain_s6;
      parse_src_s7   <= parse_pick_s6;
    end
  end

  // s7, compare bits, with sources inside the target span taken from the window bytes
  reg [SPAN-1:0] parse_cmp_s7;
  reg [     7:0] parse_src_byte_s7;
  reg [    16:0] parse_pos_s7;

  always @(*) begin
    for (i = 0; i < SPAN; i = i + 1) begin
      parse_src_byte_s7 = parse_src_s7[i*8+:8];
      for (t = 1; t <= i; t = t + 1) begin
        if (parse_chain_s7 == t[15:0]) begin
          parse_src_byte_s7 = parse_bytes_s7[(i-t)*8+:8];
        end
      end
      parse_pos_s7 = {1'b0, parse_index_s7, 3'b000} + i[16:0];
      parse_cmp_s7[i] = (parse_chain_s7 != 16'd0) &&
          (parse_pos_s7 >= ({1'b0, parse_chain_s7} + 17'd8)) &&
          (i[16:0] < (parse_rem_s7 + 17'd8)) &&
          (parse_bytes_s7[i*8+:8] == parse_src_byte_s7);
    end
  end

  reg            parse_valid_s8;
  reg [    12:0] parse_index_s8;
  reg [POSITIONS-1:0] parse_live_s8;
  reg [POSITIONS-1:0] parse_cont_room_s8;
  reg [POSITIONS-1:0] parse_start_room_s8;
  reg            parse_last_s8;
  reg [    15:0] parse_chain_s8;
  reg [SPAN-1:0] parse_cmp_s8;
  reg [   127:0] parse_bytes_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_valid_s8 <= 1'b0;
    end else if (lzc_start) begin
      parse_valid_s8 <= 1'b0;
    end else if (!lzc_stall) begin
      parse_valid_s8 <= parse_valid_s7;
    end
  end

  always @(posedge clk) begin
    if (!lzc_stall) begin
      parse_index_s8 <= parse_index_s7;
      for (t = 0; t < POSITIONS; t = t + 1) begin
        parse_live_s8[t]       <= (parse_rem_s7 > t[16:0]);
        parse_cont_room_s8[t]  <= (parse_rem_s7 > (t[16:0] + 17'd5));
        parse_start_room_s8[t] <= (parse_rem_s7 > (t[16:0] + 17'd12));
      end
      parse_last_s8  <= parse_last_s7;
      parse_chain_s8 <= parse_chain_s7;
      parse_cmp_s8   <= parse_cmp_s7;
      parse_bytes_s8 <= parse_bytes_s7[NEAR_BYTES*8-1:0];
    end
  end

  // s8, parse state
  reg parse_in_match;
  reg [POS_W-1:0] parse_start;
  reg [POS_W-1:0] parse_offset;
  reg [POS_W-1:0] parse_lit;
  reg [POS_W-1:0] parse_prev_chain;
  reg [7:0] parse_prev_ahead;
  // literal start counted from the window's first compare position, 0 when it lies before
  reg [4:0] parse_lit_from;
  reg parse_lit_near;
  // literals of the running match, kept when they lie in the window pair where it started
  reg parse_hold_near;
  reg [4:0] parse_hold_back;
  reg [3:0] parse_hold_from;
  reg [NEAR_BYTES*8-1:0] parse_hold_bytes;

  // offset and chain compares, kept as flags to keep the parse cone short
  reg parse_eq_cur;
  reg parse_eq_prev;
  reg parse_prev_cur;

  wire [POS_W-1:0] parse_base_s8 = {parse_index_s8, 3'b000} - 16'd8;
  wire parse_eq_cur_s8 = parse_eq_cur;
  wire parse_eq_prev_s8 = parse_eq_prev;
  wire parse_prev_cur_s8 = parse_prev_cur;

  reg parse_match_s8;
  reg [POS_W-1:0] parse_start_s8;
  reg [POS_W-1:0] parse_offset_s8;
  reg parse_new_off_s8;
  reg [POS_W-1:0] parse_lit_s8;
  reg [4:0] parse_lit_from_s8;
  reg parse_cur_ok_s8;
  reg parse_prev_ok_s8;
  reg parse_cont_s8;
  reg parse_run_s8;
  reg [4:0] parse_back_s8;
  reg [1:0] parse_ends_s8;
  reg [POS_W-1:0] parse_end_lit_s8[0:1];
  reg [POS_W-1:0] parse_end_st_s8[0:1];
  reg [POS_W-1:0] parse_end_x_s8[0:1];
  reg [POS_W-1:0] parse_end_off_s8[0:1];
  reg [POS_W-1:0] parse_pos_s8;
  reg parse_near_s8;
  reg parse_near_cur_s8;
  reg [4:0] parse_back_cur_s8;
  reg [3:0] parse_from_s8;
  reg parse_cur_s8;
  reg parse_end_near_s8;
  reg [4:0] parse_end_back_s8;
  reg [3:0] parse_end_from_s8[0:1];
  reg parse_end_cur_s8;

  always @(*) begin
    parse_match_s8    = parse_in_match;
    parse_start_s8   = parse_start;
    parse_offset_s8  = parse_offset;
    parse_new_off_s8 = 1'b0;
    parse_lit_s8    = parse_lit;
    parse_lit_from_s8 = parse_lit_from;
    parse_cur_ok_s8  = parse_eq_cur_s8;
    parse_prev_ok_s8 = parse_eq_prev_s8 && (parse_index_s8 != 13'd0);
    parse_ends_s8 = 2'd0;
    parse_cont_s8 = 1'b0;
    parse_run_s8  = 1'b0;
    parse_back_s8 = 5'd0;
    parse_pos_s8    = {POS_W{1'b0}};
    parse_near_s8 = parse_lit_near;
    parse_near_cur_s8 = parse_hold_near;
    parse_back_cur_s8 = parse_hold_back;
    parse_from_s8 = parse_hold_from;
    parse_cur_s8 = 1'b0;
    parse_end_near_s8 = 1'b0;
    parse_end_back_s8 = 5'd0;
    parse_end_cur_s8 = 1'b0;
    for (t = 0; t < 2; t = t + 1) begin
      parse_end_from_s8[t] = 4'd0;
      parse_end_lit_s8[t] = {POS_W{1'b0}};
      parse_end_st_s8[t] = {POS_W{1'b0}};
      parse_end_x_s8[t] = {POS_W{1'b0}};
      parse_end_off_s8[t] = {POS_W{1'b0}};
    end
    for (k = 0; k < POSITIONS; k = k + 1) begin
      parse_pos_s8 = {parse_index_s8, k[2:0]};
      if (parse_live_s8[k]) begin
        // continue or end the running match
        if (parse_match_s8) begin
          parse_cont_s8 = parse_cont_room_s8[k] &&
              ((parse_cur_ok_s8 && parse_cmp_s8[8+k]) || (parse_prev_ok_s8 && parse_prev_ahead[k]));
          if (!parse_cont_s8) begin
            parse_end_lit_s8[parse_ends_s8[0]] = parse_lit_s8;
            parse_end_st_s8[parse_ends_s8[0]] = parse_start_s8;
            parse_end_x_s8[parse_ends_s8[0]] = parse_pos_s8;
            parse_end_off_s8[parse_ends_s8[0]] = parse_offset_s8;
            parse_end_from_s8[parse_ends_s8[0]] = parse_from_s8;
            if (!parse_ends_s8[0]) begin
              parse_end_near_s8 = parse_near_cur_s8;
              parse_end_back_s8 = parse_back_cur_s8;
              parse_end_cur_s8 = parse_cur_s8;
            end
            parse_ends_s8     = parse_ends_s8 + 2'd1;
            parse_lit_s8      = parse_pos_s8;
            parse_lit_from_s8 = 5'd8 + k[4:0];
            parse_near_s8     = 1'b1;
            parse_match_s8    = 1'b0;
          end
        end
        // start a match, then extend it backwards over the literals
        if (!parse_match_s8 && parse_start_room_s8[k] &&
            (parse_cmp_s8[8+k+:4] == 4'hF)) begin
          parse_match_s8    = 1'b1;
          parse_offset_s8  = parse_chain_s8;
          parse_new_off_s8 = 1'b1;
          parse_cur_ok_s8  = 1'b1;
          parse_prev_ok_s8 = parse_prev_cur_s8 && (parse_index_s8 != 13'd0);
          parse_run_s8  = 1'b1;
          parse_back_s8 = 5'd8 + k[4:0];
          for (t = 8 + k - 1; t >= 0; t = t - 1) begin
            if (parse_run_s8 && parse_cmp_s8[t] && (t >= parse_lit_from_s8)) begin
              parse_back_s8 = t[4:0];
            end else begin
              parse_run_s8 = 1'b0;
            end
          end
          parse_start_s8 = parse_base_s8 + {11'd0, parse_back_s8};
          parse_near_cur_s8 = parse_near_s8;
          parse_back_cur_s8 = parse_back_s8;
          parse_from_s8  = parse_lit_from_s8[3:0];
          parse_cur_s8   = 1'b1;
        end
      end
    end
  end

  wire parse_take_s8 = parse_valid_s8 && !lzc_stall;

  // literals from L up to the running match, or up to the last window taken, are final, because
  // a later match starts at or after the window that follows; taken from the state registers to
  // keep the parse cone short
  reg  [12:0] parse_taken_index;
  wire [POS_W-1:0] parse_taken_window = {parse_taken_index, 3'b000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_taken_index <= 13'd0;
      lzc_run_start     <= {POS_W{1'b0}};
      lzc_run_end       <= {POS_W{1'b0}};
    end else if (lzc_start) begin
      parse_taken_index <= 13'd0;
      lzc_run_start     <= {POS_W{1'b0}};
      lzc_run_end       <= {POS_W{1'b0}};
    end else begin
      if (parse_take_s8) begin
        parse_taken_index <= parse_index_s8;
      end
      lzc_run_start <= parse_lit;
      if (parse_in_match) begin
        lzc_run_end <= parse_start;
      end else if (parse_lit > parse_taken_window) begin
        lzc_run_end <= parse_lit;
      end else begin
        lzc_run_end <= parse_taken_window;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_in_match   <= 1'b0;
      parse_start      <= {POS_W{1'b0}};
      parse_offset     <= {POS_W{1'b0}};
      parse_lit        <= {POS_W{1'b0}};
      parse_prev_chain <= {POS_W{1'b0}};
      parse_prev_ahead <= 8'd0;
      parse_lit_from   <= 5'd8;
      parse_lit_near   <= 1'b1;
      parse_hold_near  <= 1'b0;
      parse_hold_back  <= 5'd0;
      parse_hold_from  <= 4'd0;
    end else if (lzc_start) begin
      parse_in_match   <= 1'b0;
      parse_start      <= {POS_W{1'b0}};
      parse_offset     <= {POS_W{1'b0}};
      parse_lit        <= {POS_W{1'b0}};
      parse_prev_chain <= {POS_W{1'b0}};
      parse_prev_ahead <= 8'd0;
      parse_lit_from   <= 5'd8;
      parse_lit_near   <= 1'b1;
      parse_hold_near  <= 1'b0;
      parse_hold_back  <= 5'd0;
      parse_hold_from  <= 4'd0;
    end else if (parse_take_s8) begin
      parse_in_match   <= parse_match_s8;
      parse_start      <= parse_start_s8;
      parse_offset     <= parse_offset_s8;
      parse_lit        <= parse_lit_s8;
      parse_prev_chain <= parse_chain_s8;
      parse_prev_ahead <= parse_cmp_s8[23:16];
      parse_lit_from   <= (parse_lit_from_s8 > 5'd8) ? parse_lit_from_s8 - 5'd8 : 5'd0;
      parse_lit_near   <= (parse_lit_from_s8 >= 5'd8);
      parse_hold_near  <= parse_near_cur_s8;
      parse_hold_back  <= parse_back_cur_s8;
      parse_hold_from  <= parse_from_s8;
    end
  end

  // next compare flags, from the candidates of the next offset and chains; they are exact from
  // the first load of the s8 chain on, which is not reset
  wire parse_chain_eq_s7 = (parse_chain_s7 == parse_chain_s8);
  wire parse_offset_eq_s7 = (parse_chain_s7 == parse_offset);
  wire parse_prev_eq_s7 = (parse_chain_s7 == parse_prev_chain);
  wire parse_zero_s7 = lzc_stall ? (parse_chain_s8 == 16'd0) : (parse_chain_s7 == 16'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_eq_cur   <= 1'b0;
      parse_eq_prev  <= 1'b1;
      parse_prev_cur <= 1'b0;
    end else if (lzc_start) begin
      parse_eq_cur   <= parse_zero_s7;
      parse_eq_prev  <= 1'b1;
      parse_prev_cur <= parse_zero_s7;
    end else if (parse_take_s8) begin
      parse_eq_cur   <= parse_new_off_s8 ? parse_chain_eq_s7 : parse_offset_eq_s7;
      parse_eq_prev  <= parse_new_off_s8 || parse_eq_cur;
      parse_prev_cur <= parse_chain_eq_s7;
    end else if (!lzc_stall) begin
      parse_eq_cur   <= parse_offset_eq_s7;
      parse_prev_cur <= parse_prev_eq_s7;
    end
  end

  always @(posedge clk) begin
    if (parse_take_s8 && parse_cur_s8) begin
      parse_hold_bytes <= parse_bytes_s8;
    end
  end

  // s9, lengths of finished sequences
  // entry: ends[1:0], two sequences {match length, offset, literal count}, last and the final
  // literal count
  reg             parse_valid_s9;
  reg [      1:0] parse_ends_s9;
  reg             parse_last_s9;
  reg [POS_W-1:0] parse_end_lit_s9    [0:1];
  reg [POS_W-1:0] parse_end_st_s9     [0:1];
  reg [POS_W-1:0] parse_end_x_s9      [0:1];
  reg [POS_W-1:0] parse_end_off_s9    [0:1];
  reg [POS_W-1:0] parse_final_lit_s9;
  reg             parse_near0_s9;
  reg     [  4:0] parse_back0_s9;
  reg [      3:0] parse_from0_s9;
  reg [      3:0] parse_from1_s9;
  reg             parse_cur0_s9;
  reg [    127:0] parse_cur_bytes_s9;
  reg [    127:0] parse_hold_bytes_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_valid_s9 <= 1'b0;
    end else if (lzc_start) begin
      parse_valid_s9 <= 1'b0;
    end else if (!lzc_stall) begin
      parse_valid_s9 <= parse_valid_s8 && ((parse_ends_s8 != 2'd0) || parse_last_s8);
    end
  end

  always @(posedge clk) begin
    if (!lzc_stall) begin
      parse_ends_s9       <= parse_ends_s8;
      parse_last_s9       <= parse_last_s8;
      parse_final_lit_s9  <= parse_lit_s8;
      parse_near0_s9      <= parse_end_near_s8;
      parse_back0_s9      <= parse_end_back_s8;
      parse_from0_s9      <= parse_end_from_s8[0];
      parse_from1_s9      <= parse_end_from_s8[1];
      parse_cur0_s9       <= parse_end_cur_s8;
      parse_cur_bytes_s9  <= parse_bytes_s8;
      parse_hold_bytes_s9 <= parse_hold_bytes;
      for (t = 0; t < 2; t = t + 1) begin
        parse_end_lit_s9[t] <= parse_end_lit_s8[t];
        parse_end_st_s9[t]  <= parse_end_st_s8[t];
        parse_end_x_s9[t]   <= parse_end_x_s8[t];
        parse_end_off_s9[t] <= parse_end_off_s8[t];
      end
    end
  end

  // the literals of the first sequence come with the entry when they are near and at most 8
  wire parse_inl0_s9 = parse_near0_s9 &&
      ((parse_back0_s9 - {1'b0, parse_from0_s9}) <= INLINE_MAX);

  reg [SEQ_W-1:0] parse_seq_s9[0:1];
  reg [LEN_W-1:0] parse_final_len_s9;
  reg [191:0] parse_src0_s9;
  reg [191:0] parse_src1_s9;
  reg [63:0] parse_lit0_s9;
  reg [23:0] parse_lit1_s9;

  always @(*) begin
    for (t = 0; t < 2; t = t + 1) begin
      parse_seq_s9[t] = {
        {1'b0, parse_end_x_s9[t] - parse_end_st_s9[t]},
        parse_end_off_s9[t],
        {1'b0, parse_end_st_s9[t] - parse_end_lit_s9[t]}
      };
    end
    parse_final_len_s9 = lzc_len - {1'b0, parse_final_lit_s9};

    // the second sequence of a window starts after the first one ends there, so its literals
    // are always in the current window
    parse_src0_s9 = {64'd0, parse_cur0_s9 ? parse_cur_bytes_s9 : parse_hold_bytes_s9};
    parse_src1_s9 = {64'd0, parse_cur_bytes_s9};
    parse_lit0_s9 = parse_src0_s9[{1'b0, parse_from0_s9, 3'b000}+:64];
    parse_lit1_s9 = parse_src1_s9[{1'b0, parse_from1_s9, 3'b000}+:24];
  end

  always @(*) begin
    lzc_seq_valid_s9 = parse_valid_s9 && !lzc_stall;
    lzc_seq_data_s9 = {
      parse_lit1_s9,
      parse_lit0_s9,
      parse_inl0_s9,
      parse_final_len_s9,
      parse_last_s9,
      parse_seq_s9[1],
      parse_seq_s9[0],
      parse_ends_s9
    };
  end

  // length bytes of a value at or above its threshold, floor(rest / 255) + 1 by shift and add,
  // exact for rest below 65535
  function automatic [LEN_W-1:0] size_extra;
    input [LEN_W-1:0] value;
    input [LEN_W-1:0] threshold;
    reg [LEN_W-1:0] rest;
    reg [LEN_W-1:0] sum;
    begin
      rest = value - threshold;
      sum = (rest + {8'd0, rest[16:8]} + 17'd1) >> 8;
      size_extra = (value >= threshold) ? sum + 17'd1 : {LEN_W{1'b0}};
    end
  endfunction

  // lz4 size of the block so far, which tells the encoder early that the block goes raw
  reg             size_valid_s10;
  reg [      1:0] size_ends_s10;
  reg             size_last_s10;
  reg [LEN_W-1:0] size_lit0_s10;
  reg [LEN_W-1:0] size_match0_s10;
  reg [      1:0] size_lit1_s10;
  reg [LEN_W-1:0] size_final_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_valid_s10 <= 1'b0;
    end else if (lzc_start) begin
      size_valid_s10 <= 1'b0;
    end else begin
      size_valid_s10 <= lzc_seq_valid_s9;
    end
  end

  always @(posedge clk) begin
    if (lzc_seq_valid_s9) begin
      size_ends_s10   <= parse_ends_s9;
      size_last_s10   <= parse_last_s9;
      size_lit0_s10   <= parse_seq_s9[0][LEN_W-1:0];
      size_match0_s10 <= parse_seq_s9[0][SEQ_MATCH+:LEN_W];
      size_lit1_s10   <= parse_seq_s9[1][1:0];
      size_final_s10  <= parse_final_len_s9;
    end
  end

  // length bytes
  reg             size_valid_s11;
  reg [      1:0] size_ends_s11;
  reg             size_last_s11;
  reg [LEN_W-1:0] size_lit0_s11;
  reg [LEN_W-1:0] size_lit0_extra_s11;
  reg [LEN_W-1:0] size_match0_extra_s11;
  reg [      1:0] size_lit1_s11;
  reg [LEN_W-1:0] size_final_s11;
  reg [LEN_W-1:0] size_final_extra_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_valid_s11 <= 1'b0;
    end else if (lzc_start) begin
      size_valid_s11 <= 1'b0;
    end else begin
      size_valid_s11 <= size_valid_s10;
    end
  end

  always @(posedge clk) begin
    if (size_valid_s10) begin
      size_ends_s11         <= size_ends_s10;
      size_last_s11         <= size_last_s10;
      size_lit0_s11         <= size_lit0_s10;
      size_lit0_extra_s11   <= size_extra(size_lit0_s10, LEN_LONG);
      size_match0_extra_s11 <= size_extra(size_match0_s10, MATCH_LONG);
      size_lit1_s11         <= size_lit1_s10;
      size_final_s11        <= size_final_s10;
      size_final_extra_s11  <= size_extra(size_final_s10, LEN_LONG);
    end
  end

  // bytes of the entry, token and offset included
  wire [SIZE_W-1:0] size_seq0_s11 = {1'b0, size_lit0_s11} + {1'b0, size_lit0_extra_s11} +
      {1'b0, size_match0_extra_s11} + 18'd3;
  wire [SIZE_W-1:0] size_seq1_s11 = {16'd0, size_lit1_s11} + 18'd3;
  wire [SIZE_W-1:0] size_final_bytes_s11 = {1'b0, size_final_s11} + {1'b0, size_final_extra_s11} +
      18'd1;

  reg size_valid_s12;
  reg [SIZE_W-1:0] size_entry_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_valid_s12 <= 1'b0;
    end else if (lzc_start) begin
      size_valid_s12 <= 1'b0;
    end else begin
      size_valid_s12 <= size_valid_s11;
    end
  end

  always @(posedge clk) begin
    if (size_valid_s11) begin
      size_entry_s12 <= ((size_ends_s11 != 2'd0) ? size_seq0_s11 : {SIZE_W{1'b0}}) +
          ((size_ends_s11 == 2'd2) ? size_seq1_s11 : {SIZE_W{1'b0}}) +
          (size_last_s11 ? size_final_bytes_s11 : {SIZE_W{1'b0}});
    end
  end

  // running size, saturated so that it cannot wrap
  reg  [SIZE_W-1:0] size_total;
  wire [  SIZE_W:0] size_sum = {1'b0, size_total} + {1'b0, size_entry_s12};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_total    <= {SIZE_W{1'b0}};
      lzc_raw_known <= 1'b0;
    end else if (lzc_start) begin
      size_total    <= {SIZE_W{1'b0}};
      lzc_raw_known <= 1'b0;
    end else begin
      if (size_valid_s12) begin
        size_total <= size_sum[SIZE_W] ? {SIZE_W{1'b1}} : size_sum[SIZE_W-1:0];
      end
      if (size_total >= {1'b0, lzc_len}) begin
        lzc_raw_known <= 1'b1;
      end
    end
  end

endmodule
