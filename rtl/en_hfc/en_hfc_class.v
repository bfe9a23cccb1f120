module en_hfc_class #(
    parameter integer LANES = 16,
    parameter integer CNT_W = $clog2(LANES + 1)
) (
    input clk,
    input rst_n,

    // block start
    input        st_valid,
    output       st_ready,
    input        st_raw,
    input [16:0] st_len,

    // source form
    input                    in_valid,
    output                   in_ready,
    input  [LANES*8-1:0]     in_data,
    input  [    CNT_W-1:0]   in_bytes,

    // classified bytes
    output reg               out_valid,
    input                    out_ready,
    output reg [LANES*8-1:0] out_data,
    output reg [  CNT_W-1:0] out_bytes,
    output reg [  LANES-1:0] out_seq,
    output reg               out_last,
    output reg               out_parse
);

  localparam integer HOPS = 3;
  localparam integer POS_W = 18;
  localparam integer LEN_W = 17;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer IDX_W = LANE_W + 1;
  localparam integer NEAR_W = LANE_W + 2;
  localparam integer NEXT_W = 10;
  localparam integer WORD_W = LANES * 8 + CNT_W + 1;

  // parse element expected next
  localparam [1:0] K_TOKEN = 2'd0;
  localparam [1:0] K_LITEXT = 2'd1;
  localparam [1:0] K_SKIP = 2'd2;

  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [POS_W-1:0] LANES_POS = LANES[POS_W-1:0];
  localparam [IDX_W-1:0] LANES_IDX = LANES[IDX_W-1:0];
  localparam [16:0] LANES_LEFT = LANES[16:0];
  localparam [NEAR_W-1:0] FAR = {NEAR_W{1'b1}};

  // positions inside the hop chain are kept short and saturate at FAR
  function [NEAR_W-1:0] near;
    input [POS_W-1:0] value;
    begin
      near = (value >= {{(POS_W - NEAR_W) {1'b0}}, FAR}) ? FAR : value[NEAR_W-1:0];
    end
  endfunction

  // block state
  reg              active;
  reg              raw;
  reg  [     16:0] left;

  // input register, so that in_ready does not wait on the parse
  wire                pipe_valid;
  wire                pipe_ready;
  wire [ WORD_W-1:0]  pipe_word;
  wire [LANES*8-1:0]  pipe_data = pipe_word[WORD_W-1:CNT_W+1];
  wire [  CNT_W-1:0]  pipe_bytes = pipe_word[CNT_W:1];
  wire                pipe_last = pipe_word[0];
  wire                pipe_in_ready;

  en_pipe #(
      .WIDTH(WORD_W)
  ) u_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && active),
      .in_ready (pipe_in_ready),
      .in_data  ({in_data, in_bytes, left <= LANES_LEFT}),
      .out_valid(pipe_valid),
      .out_ready(pipe_ready),
      .out_data (pipe_word)
  );

  assign in_ready = active && pipe_in_ready;

  // two word slots, with a decode of a token at every lane. A slot is filled while the other
  // is parsed, so that the load enables never wait on the hop chain.
  reg  [        1:0] slot_full;
  reg                slot_cur;
  reg                slot_fill;
  reg  [LANES*8-1:0] slot_data        [0:1];
  reg  [  CNT_W-1:0] slot_bytes       [0:1];
  reg                slot_last        [0:1];
  reg  [ NEXT_W-1:0] slot_next        [0:2*LANES-1];
  reg  [ NEAR_W-1:0] slot_near        [0:2*LANES-1];
  reg  [  IDX_W-1:0] slot_end         [0:2*LANES-1];
  reg                slot_litext      [0:2*LANES-1];
  reg                slot_match       [0:2*LANES-1];
  reg  [  IDX_W-1:0] slot_run         [0:2*LANES+1];
  reg  [ NEXT_W-1:0] slot_ext_next    [0:2*LANES-1];
  reg  [ NEAR_W-1:0] slot_ext_near    [0:2*LANES-1];

  // word under classification
  wire               word_valid = slot_full[slot_cur];
  wire [LANES*8-1:0] word_data = slot_data[slot_cur];
  wire [  CNT_W-1:0] word_bytes = slot_bytes[slot_cur];
  wire               word_last = slot_last[slot_cur];
  reg  [  LANES-1:0] word_seq;
  reg  [ NEXT_W-1:0] token_next   [0:LANES-1];
  reg  [ NEAR_W-1:0] token_near   [0:LANES-1];
  reg  [  IDX_W-1:0] token_end    [0:LANES-1];
  reg                token_litext [0:LANES-1];
  reg                token_match  [0:LANES-1];
  reg  [  IDX_W-1:0] run_end      [0:LANES];
  reg  [ NEXT_W-1:0] ext_next     [0:LANES-1];
  reg  [ NEAR_W-1:0] ext_near     [0:LANES-1];
  integer view;

  always @* begin
    for (view = 0; view < LANES; view = view + 1) begin
      token_next[view]   = slot_next[slot_cur*LANES+view];
      token_near[view]   = slot_near[slot_cur*LANES+view];
      token_end[view]    = slot_end[slot_cur*LANES+view];
      token_litext[view] = slot_litext[slot_cur*LANES+view];
      token_match[view]  = slot_match[slot_cur*LANES+view];
      ext_next[view]     = slot_ext_next[slot_cur*LANES+view];
      ext_near[view]     = slot_ext_near[slot_cur*LANES+view];
    end
    for (view = 0; view <= LANES; view = view + 1) run_end[view] = slot_run[slot_cur*(LANES+1)+view];
  end

  // parse cursor, position relative to the word
  reg  [      1:0] kind;
  reg  [POS_W-1:0] pos;
  reg  [NEAR_W-1:0] pos_near;
  reg  [      1:0] gap;
  reg              match_ext;
  reg  [LEN_W-1:0] lit_len;

  wire [POS_W-1:0] limit = {{(POS_W - CNT_W) {1'b0}}, word_bytes};
  wire [NEAR_W:0] limit_near = {{(NEAR_W + 1 - CNT_W) {1'b0}}, word_bytes};

  // lane decode of the next word
  reg  [ NEXT_W-1:0] in_next   [0:LANES-1];
  reg  [  IDX_W-1:0] in_end    [0:LANES-1];
  reg                in_litext [0:LANES-1];
  reg                in_match  [0:LANES-1];
  reg  [  IDX_W-1:0] in_run    [0:LANES];
  reg  [ NEXT_W-1:0] in_ext    [0:LANES-1];
  reg  [        7:0] in_byte;
  reg  [        7:0] in_follow;
  integer lane;

  always @* begin
    in_run[LANES] = LANES_IDX;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1)
    in_run[lane] = (pipe_data[lane*8+:8] != 8'hff) ? lane[IDX_W-1:0] : in_run[lane+1];
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      in_byte         = pipe_data[lane*8+:8];
      in_follow       = (lane + 1 < LANES) ? pipe_data[((lane+1)%LANES)*8+:8] : 8'hff;
      in_match[lane]  = (in_byte[3:0] == 4'hf);
      in_ext[lane]    = lane[NEXT_W-1:0] + {{(NEXT_W - 8) {1'b0}}, in_byte} + 10'd16;
      in_litext[lane] = 1'b0;
      in_end[lane]    = lane[IDX_W-1:0];
      if (in_byte[7:4] != 4'hf) begin
        in_next[lane] = lane[NEXT_W-1:0] + {{(NEXT_W - 4) {1'b0}}, in_byte[7:4]} + 1'b1;
      end else if (lane + 1 < pipe_bytes && in_follow != 8'hff) begin
        in_next[lane] = lane[NEXT_W-1:0] + {{(NEXT_W - 8) {1'b0}}, in_follow} + 10'd17;
        in_end[lane]  = lane[IDX_W-1:0] + 1'b1;
      end else begin
        in_next[lane]   = lane[NEXT_W-1:0] + 1'b1;
        in_litext[lane] = 1'b1;
      end
    end
  end

  // hop chain
  reg [       1:0] hop_kind     [0:HOPS];
  reg [ NEAR_W-1:0] hop_near     [0:HOPS];
  reg [ POS_W-1:0] hop_pos      [0:HOPS];
  reg [       1:0] hop_gap      [0:HOPS];
  reg              hop_match_ext[0:HOPS];
  reg [ LEN_W-1:0] hop_lit_len  [0:HOPS];
  reg [ LANES-1:0] hop_mark;
  reg [  NEAR_W:0] hop_at;
  reg [  NEAR_W:0] mark_to;
  reg [   IDX_W:0] token_at;
  reg [ IDX_W-1:0] run;
  reg              token_ok;
  reg              stop;
  reg [ LEN_W+1:0] lit_sum;
  integer h;

  always @* begin
    hop_kind[0]      = kind;
    hop_near[0]      = pos_near;
    hop_pos[0]       = pos;
    hop_gap[0]       = gap;
    hop_match_ext[0] = match_ext;
    hop_lit_len[0]   = lit_len;
    hop_mark         = {LANES{1'b0}};
    hop_at           = {(NEAR_W + 1) {1'b0}};
    mark_to          = {(NEAR_W + 1) {1'b0}};
    token_at         = {(IDX_W + 1) {1'b0}};
    run              = {IDX_W{1'b0}};
    token_ok         = 1'b0;
    stop             = 1'b0;
    lit_sum          = {(LEN_W + 2) {1'b0}};
    for (h = 0; h < HOPS; h = h + 1) begin
      hop_kind[h+1]      = hop_kind[h];
      hop_near[h+1]      = hop_near[h];
      hop_pos[h+1]       = hop_pos[h];
      hop_gap[h+1]       = hop_gap[h];
      hop_match_ext[h+1] = hop_match_ext[h];
      hop_lit_len[h+1]   = hop_lit_len[h];
      hop_at             = {1'b0, hop_near[h]} + {{(NEAR_W - 1) {1'b0}}, hop_gap[h]};
      mark_to            = {1'b0, hop_near[h]};
      token_ok           = 1'b0;
      if (hop_kind[h] == K_TOKEN && !stop && hop_at < limit_near) begin
        token_at = hop_at[IDX_W:0];
        token_ok = 1'b1;

        // match length bytes, then the token after them
        if (hop_match_ext[h]) begin
          run = run_end[hop_at[IDX_W-1:0]];
          if ({1'b0, run} >= limit_near[IDX_W:0]) begin
            token_ok     = 1'b0;
            mark_to      = limit_near;
            hop_near[h+1] = limit_near[NEAR_W-1:0];
            hop_pos[h+1] = limit;
            hop_gap[h+1] = 2'd0;
          end else begin
            token_at = {1'b0, run} + 1'b1;
            mark_to  = {{(NEAR_W - IDX_W) {1'b0}}, token_at};
            if (token_at >= limit_near[IDX_W:0]) begin
              token_ok           = 1'b0;
              hop_near[h+1]      = {{(NEAR_W - IDX_W - 1) {1'b0}}, token_at};
              hop_pos[h+1]       = {{(POS_W - IDX_W - 1) {1'b0}}, token_at};
              hop_gap[h+1]       = 2'd0;
              hop_match_ext[h+1] = 1'b0;
            end
          end
        end

        if (token_ok) begin
          mark_to            = {{(NEAR_W - IDX_W) {1'b0}}, token_end[token_at[LANE_W-1:0]]} + 1'b1;
          hop_near[h+1]      = token_near[token_at[LANE_W-1:0]];
          hop_pos[h+1]       = {{(POS_W - NEXT_W) {1'b0}}, token_next[token_at[LANE_W-1:0]]};
          hop_gap[h+1]       = 2'd2;
          hop_match_ext[h+1] = token_match[token_at[LANE_W-1:0]];
          if (token_litext[token_at[LANE_W-1:0]]) begin
            hop_kind[h+1]    = K_LITEXT;
            hop_lit_len[h+1] = 17'd15;
          end
        end
      end

      // literal length bytes. The one byte after a token at the step's end goes on the chain,
      // while a run of 255 takes this cycle and the literals the next, to keep the 17-bit sums
      // off the chain.
      if (hop_kind[h] == K_LITEXT && h == 0 && hop_near[h] < limit_near[NEAR_W-1:0]) begin
        run = run_end[hop_near[h][IDX_W-1:0]];
        if (hop_lit_len[h] == 17'd15 && run == hop_near[h][IDX_W-1:0]) begin
          hop_kind[h+1] = K_TOKEN;
          hop_gap[h+1]  = 2'd2;
          hop_pos[h+1]  = {{(POS_W - NEXT_W) {1'b0}}, ext_next[hop_near[h][LANE_W-1:0]]};
          hop_near[h+1] = ext_near[hop_near[h][LANE_W-1:0]];
          mark_to       = {1'b0, hop_near[h]} + 1'b1;
        end else if ({1'b0, run} < limit_near[IDX_W:0]) begin
          stop = 1'b1;
          lit_sum = {2'b00, hop_lit_len[h]}
              + ({{(LEN_W + 2 - IDX_W) {1'b0}}, run - hop_near[h][IDX_W-1:0]} * 8'd255)
              + {{(LEN_W - 6) {1'b0}}, word_data[run[LANE_W-1:0]*8+:8]};
          hop_lit_len[h+1] = (lit_sum > {2'b00, LEN_MAX}) ? LEN_MAX : lit_sum[LEN_W-1:0];
          hop_kind[h+1]    = K_SKIP;
          hop_pos[h+1]     = {{(POS_W - IDX_W) {1'b0}}, run} + 1'b1;
          hop_near[h+1]    = {{(NEAR_W - IDX_W) {1'b0}}, run} + 1'b1;
          mark_to          = {{(NEAR_W - IDX_W) {1'b0}}, run} + 1'b1;
        end else begin
          stop = 1'b1;
          lit_sum = {2'b00, hop_lit_len[h]}
              + ({{(LEN_W + 2 - IDX_W) {1'b0}}, limit[IDX_W-1:0] - hop_near[h][IDX_W-1:0]} * 8'd255);
          hop_lit_len[h+1] = (lit_sum > {2'b00, LEN_MAX}) ? LEN_MAX : lit_sum[LEN_W-1:0];
          hop_pos[h+1]     = limit;
          hop_near[h+1]    = limit_near[NEAR_W-1:0];
          mark_to          = limit_near;
        end
      end

      // literals after a run of length bytes, alone in their cycle
      if (hop_kind[h] == K_SKIP && h == 0) begin
        stop          = 1'b1;
        hop_kind[h+1] = K_TOKEN;
        hop_gap[h+1]  = 2'd2;
        hop_pos[h+1]  = hop_pos[h] + {1'b0, hop_lit_len[h]};
        hop_near[h+1] = near(hop_pos[h+1]);
      end

      for (lane = 0; lane < LANES; lane = lane + 1)
      if (lane >= hop_near[h] && lane < mark_to) hop_mark[lane] = 1'b1;
    end
  end

  // word done when the cursor left it
  wire [1:0] end_kind = hop_kind[HOPS];
  wire [POS_W-1:0] end_pos = hop_pos[HOPS];
  wire [NEAR_W-1:0] end_near = hop_near[HOPS];
  wire [1:0] end_gap = hop_gap[HOPS];
  wire [NEAR_W:0] end_at = {1'b0, end_near} + {{(NEAR_W - 1) {1'b0}}, end_gap};
  wire word_done = raw || (end_kind == K_TOKEN && end_at >= limit_near)
      || (end_kind == K_LITEXT && {1'b0, end_near} >= limit_near);
  wire [POS_W-1:0] carry_pos = end_pos - LANES_POS;

  // offset bytes that run into the next word
  reg [LANES-1:0] tail_mark;
  always @* begin
    tail_mark = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1)
    if (end_kind == K_TOKEN && lane >= end_near && lane < limit_near) tail_mark[lane] = 1'b1;
  end

  wire [LANES-1:0] all_mark = raw ? {LANES{1'b0}} : (word_seq | hop_mark | tail_mark);
  wire parse_ok = raw || (end_kind == K_TOKEN && end_gap == 2'd2 && end_pos == limit);

  wire out_free = !out_valid || out_ready;
  wire word_take = word_valid && word_done && out_free;

  assign pipe_ready = !slot_full[slot_fill];
  assign st_ready = !active && !pipe_valid && slot_full == 2'b00;

  // block and word slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      raw       <= 1'b0;
      left      <= 17'd0;
      slot_full <= 2'b00;
      slot_cur  <= 1'b0;
      slot_fill <= 1'b0;
      for (view = 0; view < 2; view = view + 1) begin
        slot_data[view]  <= {LANES * 8{1'b0}};
        slot_bytes[view] <= {CNT_W{1'b0}};
        slot_last[view]  <= 1'b0;
      end
      for (lane = 0; lane < 2 * LANES; lane = lane + 1) begin
        slot_next[lane]   <= {NEXT_W{1'b0}};
        slot_near[lane]   <= {NEAR_W{1'b0}};
        slot_end[lane]    <= {IDX_W{1'b0}};
        slot_litext[lane] <= 1'b0;
        slot_match[lane]  <= 1'b0;
        slot_ext_next[lane] <= {NEXT_W{1'b0}};
        slot_ext_near[lane] <= {NEAR_W{1'b0}};
      end
      for (lane = 0; lane < 2 * LANES + 2; lane = lane + 1) slot_run[lane] <= {IDX_W{1'b0}};
    end else begin
      if (st_valid && st_ready) begin
        active <= 1'b1;
        raw    <= st_raw;
        left   <= st_len;
      end
      if (in_valid && in_ready) begin
        left <= left - {{(17 - CNT_W) {1'b0}}, in_bytes};
        if (left <= LANES_LEFT) active <= 1'b0;
      end
      if (word_take) begin
        slot_full[slot_cur] <= 1'b0;
        slot_cur            <= !slot_cur;
      end
      if (pipe_valid && pipe_ready) begin
        slot_full[slot_fill]  <= 1'b1;
        slot_fill             <= !slot_fill;
        slot_data[slot_fill]  <= pipe_data;
        slot_bytes[slot_fill] <= pipe_bytes;
        slot_last[slot_fill]  <= pipe_last;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          slot_next[slot_fill*LANES+lane]   <= in_next[lane];
          slot_near[slot_fill*LANES+lane]   <= near({{(POS_W - NEXT_W) {1'b0}}, in_next[lane]});
          slot_end[slot_fill*LANES+lane]    <= in_end[lane];
          slot_litext[slot_fill*LANES+lane] <= in_litext[lane];
          slot_match[slot_fill*LANES+lane]  <= in_match[lane];
          slot_ext_next[slot_fill*LANES+lane] <= in_ext[lane];
          slot_ext_near[slot_fill*LANES+lane] <= near({{(POS_W - NEXT_W) {1'b0}}, in_ext[lane]});
        end
        for (lane = 0; lane <= LANES; lane = lane + 1)
        slot_run[slot_fill*(LANES+1)+lane] <= in_run[lane];
      end
    end
  end

  // cursor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind      <= K_TOKEN;
      pos       <= {POS_W{1'b0}};
      pos_near  <= {NEAR_W{1'b0}};
      gap       <= 2'd0;
      match_ext <= 1'b0;
      lit_len   <= {LEN_W{1'b0}};
      word_seq  <= {LANES{1'b0}};
    end else if (st_valid && st_ready) begin
      kind      <= K_TOKEN;
      pos       <= {POS_W{1'b0}};
      pos_near  <= {NEAR_W{1'b0}};
      gap       <= 2'd0;
      match_ext <= 1'b0;
      lit_len   <= {LEN_W{1'b0}};
      word_seq  <= {LANES{1'b0}};
    end else if (word_valid && !raw && (!word_done || word_take)) begin
      kind      <= end_kind;
      gap       <= end_gap;
      match_ext <= hop_match_ext[HOPS];
      lit_len   <= hop_lit_len[HOPS];
      word_seq  <= word_seq | hop_mark;
      pos       <= end_pos;
      pos_near  <= end_near;
      if (word_take) begin
        word_seq <= {LANES{1'b0}};
        if (end_pos >= LANES_POS) begin
          pos      <= carry_pos;
          pos_near <= near(carry_pos);
        end else begin
          pos      <= {POS_W{1'b0}};
          pos_near <= {NEAR_W{1'b0}};
          gap      <= end_at[1:0];
        end
      end
    end
  end

  // output word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= {LANES * 8{1'b0}};
      out_bytes <= {CNT_W{1'b0}};
      out_seq   <= {LANES{1'b0}};
      out_last  <= 1'b0;
      out_parse <= 1'b0;
    end else begin
      // the fields load whenever the register is free and only valid waits on the parse, to keep
      // the hop chain off a wide enable
      if (out_free) begin
        out_valid <= word_take;
        out_data  <= word_data;
        out_bytes <= word_bytes;
        out_seq   <= all_mark;
        out_last  <= word_last;
        out_parse <= word_last && parse_ok;
      end
    end
  end

endmodule
