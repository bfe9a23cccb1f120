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

  localparam integer HOPS = 4;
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

  // lane decode entry: the cursor after the element that starts at a lane
  localparam integer E_END = 0;
  localparam integer E_MATCH = E_END + IDX_W;
  localparam integer E_GAP = E_MATCH + 1;
  localparam integer E_NEAR = E_GAP + 2;
  localparam integer E_NEXT = E_NEAR + NEAR_W;
  localparam integer E_KIND = E_NEXT + NEXT_W;
  localparam integer E_W = E_KIND + 2;

  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [LEN_W-1:0] LEN_TOKEN = 17'd15;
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

  function [E_W-1:0] entry;
    input [1:0] kind;
    input [NEXT_W-1:0] next;
    input [1:0] gap;
    input match;
    input [IDX_W-1:0] last;
    begin
      entry = {kind, next, near({{(POS_W - NEXT_W) {1'b0}}, next}), gap, match, last};
    end
  endfunction

  // lanes of the step that an entry moves the cursor to, token lookups low and match lookups high
  function [2*LANES-1:0] reach;
    input [E_W-1:0] value;
    input [CNT_W-1:0] bytes;
    integer target;
    begin
      reach = {2 * LANES{1'b0}};
      for (target = 0; target < LANES; target = target + 1)
      if (value[E_KIND+:2] == K_TOKEN && value[E_NEXT+:NEXT_W] == target[NEXT_W-1:0]
          && target < {{(32 - CNT_W) {1'b0}}, bytes})
        reach[(value[E_MATCH] ? LANES : 0)+target] = 1'b1;
    end
  endfunction

  // sequence bytes of a lookup at a lane reached in the chain: the two offset bytes in front of it
  // up to the end of the element
  function [LANES-1:0] span;
    input integer from;
    input [IDX_W-1:0] last;
    integer target;
    begin
      span = {LANES{1'b0}};
      for (target = 0; target < LANES; target = target + 1)
      if (target + 2 >= from && target <= {{(32 - IDX_W) {1'b0}}, last}) span[target] = 1'b1;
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

  // lane decode of the next word: a token at the lane, a run of match length bytes from the lane,
  // and the one literal length byte of a token at the end of the previous word
  reg  [  IDX_W-1:0] in_run   [0:LANES];
  reg  [    E_W-1:0] in_token [0:LANES-1];
  reg  [    E_W-1:0] in_match [0:LANES-1];
  reg  [ NEXT_W-1:0] in_ext   [0:LANES-1];
  reg  [2*LANES-1:0] in_reach_token [0:LANES-1];
  reg  [2*LANES-1:0] in_reach_match [0:LANES-1];
  reg  [  LANES-1:0] in_span_token  [0:LANES-1];
  reg  [  LANES-1:0] in_span_match  [0:LANES-1];
  reg  [        7:0] in_byte;
  reg  [        7:0] in_follow;
  reg  [  IDX_W-1:0] in_after;
  integer lane;

  always @* begin
    in_run[LANES] = LANES_IDX;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1)
    in_run[lane] = (pipe_data[lane*8+:8] != 8'hff) ? lane[IDX_W-1:0] : in_run[lane+1];
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      in_byte      = pipe_data[lane*8+:8];
      in_follow    = (lane + 1 < LANES) ? pipe_data[((lane+1)%LANES)*8+:8] : 8'hff;
      in_ext[lane] = lane[NEXT_W-1:0] + {{(NEXT_W - 8) {1'b0}}, in_byte} + 10'd18;
      if (in_byte[7:4] != 4'hf)
        in_token[lane] = entry(K_TOKEN, lane[NEXT_W-1:0] + {{(NEXT_W - 4) {1'b0}}, in_byte[7:4]} + 10'd3,
                               2'd2, in_byte[3:0] == 4'hf, lane[IDX_W-1:0]);
      else if (lane + 1 < pipe_bytes && in_follow != 8'hff)
        in_token[lane] = entry(K_TOKEN, lane[NEXT_W-1:0] + {{(NEXT_W - 8) {1'b0}}, in_follow} + 10'd19,
                               2'd2, in_byte[3:0] == 4'hf, lane[IDX_W-1:0] + 1'b1);
      else
        in_token[lane] = entry(K_LITEXT, lane[NEXT_W-1:0] + 10'd1, 2'd0, in_byte[3:0] == 4'hf,
                               lane[IDX_W-1:0]);
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      in_after = in_run[lane] + 1'b1;
      if (in_run[lane] >= pipe_bytes)
        in_match[lane] = entry(K_TOKEN, {{(NEXT_W - CNT_W) {1'b0}}, pipe_bytes}, 2'd0, 1'b1,
                               pipe_bytes[IDX_W-1:0] - 1'b1);
      else if (in_after >= pipe_bytes)
        in_match[lane] = entry(K_TOKEN, {{(NEXT_W - IDX_W) {1'b0}}, in_after}, 2'd0, 1'b0,
                               in_run[lane]);
      else
        in_match[lane] = in_token[in_after[LANE_W-1:0]];
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      in_reach_token[lane] = reach(in_token[lane], pipe_bytes);
      in_reach_match[lane] = reach(in_match[lane], pipe_bytes);
      in_span_token[lane]  = span(lane, in_token[lane][E_END+:IDX_W]);
      in_span_match[lane]  = span(lane, in_match[lane][E_END+:IDX_W]);
    end
  end

  // two word slots with their lane decodes. A slot is filled while the other is parsed, so that
  // the load enables never wait on the hop chain.
  reg  [        1:0] slot_full;
  reg                slot_cur;
  reg                slot_fill;
  reg  [LANES*8-1:0] slot_data   [0:1];
  reg  [  CNT_W-1:0] slot_bytes  [0:1];
  reg                slot_last   [0:1];
  reg  [    E_W-1:0] slot_token  [0:2*LANES-1];
  reg  [    E_W-1:0] slot_match  [0:2*LANES-1];
  reg  [ NEXT_W-1:0] slot_ext    [0:2*LANES-1];
  reg  [  IDX_W-1:0] slot_run    [0:2*LANES-1];
  reg  [2*LANES-1:0] slot_reach_token [0:2*LANES-1];
  reg  [2*LANES-1:0] slot_reach_match [0:2*LANES-1];
  reg  [  LANES-1:0] slot_span_token  [0:2*LANES-1];
  reg  [  LANES-1:0] slot_span_match  [0:2*LANES-1];

  // word under classification
  wire               word_valid = slot_full[slot_cur];
  wire [LANES*8-1:0] word_data = slot_data[slot_cur];
  wire [  CNT_W-1:0] word_bytes = slot_bytes[slot_cur];
  wire               word_last = slot_last[slot_cur];
  reg  [  LANES-1:0] word_seq;
  reg  [    E_W-1:0] token_at    [0:LANES-1];
  reg  [    E_W-1:0] match_at    [0:LANES-1];
  reg  [ NEXT_W-1:0] ext_next    [0:LANES-1];
  reg  [ NEAR_W-1:0] ext_near    [0:LANES-1];
  reg  [  IDX_W-1:0] run_end     [0:LANES-1];
  reg  [2*LANES-1:0] reach_token [0:LANES-1];
  reg  [2*LANES-1:0] reach_match [0:LANES-1];
  reg  [  LANES-1:0] span_token  [0:LANES-1];
  reg  [  LANES-1:0] span_match  [0:LANES-1];
  integer view;

  always @* begin
    for (view = 0; view < LANES; view = view + 1) begin
      token_at[view] = slot_token[slot_cur*LANES+view];
      match_at[view] = slot_match[slot_cur*LANES+view];
      ext_next[view] = slot_ext[slot_cur*LANES+view];
      ext_near[view] = near({{(POS_W - NEXT_W) {1'b0}}, ext_next[view]});
      run_end[view]  = slot_run[slot_cur*LANES+view];
      reach_token[view] = slot_reach_token[slot_cur*LANES+view];
      reach_match[view] = slot_reach_match[slot_cur*LANES+view];
      span_token[view]  = slot_span_token[slot_cur*LANES+view];
      span_match[view]  = slot_span_match[slot_cur*LANES+view];
    end
  end

  // parse cursor: the position of the next token relative to the word, after gap offset bytes,
  // or of the next literal length byte
  reg  [       1:0] kind;
  reg  [ POS_W-1:0] pos;
  reg  [NEAR_W-1:0] pos_near;
  reg  [       1:0] gap;
  reg               match_ext;
  reg  [ LEN_W-1:0] lit_len;

  wire [ POS_W-1:0] limit = {{(POS_W - CNT_W) {1'b0}}, word_bytes};
  wire [NEAR_W-1:0] limit_near = {{(NEAR_W - CNT_W) {1'b0}}, word_bytes};

  // first hop, from the cursor registers
  reg [       1:0] first_kind;
  reg [NEAR_W-1:0] first_near;
  reg [ POS_W-1:0] first_pos;
  reg [       1:0] first_gap;
  reg              first_match_ext;
  reg [ LEN_W-1:0] first_lit_len;
  reg [ LANES-1:0] first_mark;
  reg [   E_W-1:0] first_entry;
  reg [NEAR_W-1:0] mark_to;
  reg [ IDX_W-1:0] run;
  reg [ LEN_W+1:0] lit_sum;

  wire [LANE_W-1:0] pos_lane = pos_near[LANE_W-1:0];
  wire              pos_in = pos_near < limit_near;

  always @* begin
    first_kind      = kind;
    first_near      = pos_near;
    first_pos       = pos;
    first_gap       = gap;
    first_match_ext = match_ext;
    first_lit_len   = lit_len;
    first_entry     = match_ext ? match_at[pos_lane] : token_at[pos_lane];
    mark_to         = {NEAR_W{1'b0}};
    run             = run_end[pos_lane];
    lit_sum         = {(LEN_W + 2) {1'b0}};

    // offset bytes, any match length bytes and the next token
    if (kind == K_TOKEN && pos_in) begin
      first_kind      = first_entry[E_KIND+:2];
      first_pos       = {{(POS_W - NEXT_W) {1'b0}}, first_entry[E_NEXT+:NEXT_W]};
      first_near      = first_entry[E_NEAR+:NEAR_W];
      first_gap       = first_entry[E_GAP+:2];
      first_match_ext = first_entry[E_MATCH];
      if (first_entry[E_KIND+:2] == K_LITEXT) first_lit_len = LEN_TOKEN;
      mark_to = {{(NEAR_W - IDX_W) {1'b0}}, first_entry[E_END+:IDX_W]} + 1'b1;
    end

    // literal length bytes. The one byte after a token at the end of the last word is taken here,
    // while a run of 255 takes this cycle and its literals the next, to keep the 17-bit sums off
    // the chain.
    if (kind == K_LITEXT && pos_in) begin
      mark_to = pos_near + 1'b1;
      if (lit_len == LEN_TOKEN && run == pos_near[IDX_W-1:0]) begin
        first_kind = K_TOKEN;
        first_gap  = 2'd2;
        first_pos  = {{(POS_W - NEXT_W) {1'b0}}, ext_next[pos_lane]};
        first_near = ext_near[pos_lane];
      end else if ({1'b0, run} < limit_near) begin
        lit_sum = {2'b00, lit_len}
            + ({{(LEN_W + 2 - IDX_W) {1'b0}}, run - pos_near[IDX_W-1:0]} * 8'd255)
            + {{(LEN_W - 6) {1'b0}}, word_data[run[LANE_W-1:0]*8+:8]};
        first_lit_len = (lit_sum > {2'b00, LEN_MAX}) ? LEN_MAX : lit_sum[LEN_W-1:0];
        first_kind    = K_SKIP;
        first_pos     = {{(POS_W - IDX_W) {1'b0}}, run} + 1'b1;
        first_near    = {{(NEAR_W - IDX_W) {1'b0}}, run} + 1'b1;
        mark_to       = {{(NEAR_W - IDX_W) {1'b0}}, run} + 1'b1;
      end else begin
        lit_sum = {2'b00, lit_len}
            + ({{(LEN_W + 2 - IDX_W) {1'b0}}, limit[IDX_W-1:0] - pos_near[IDX_W-1:0]} * 8'd255);
        first_lit_len = (lit_sum > {2'b00, LEN_MAX}) ? LEN_MAX : lit_sum[LEN_W-1:0];
        first_pos     = limit;
        first_near    = limit_near;
        mark_to       = limit_near;
      end
    end

    // literals after a run of length bytes, alone in their cycle
    if (kind == K_SKIP) begin
      first_kind = K_TOKEN;
      first_gap  = 2'd2;
      first_pos  = pos + {1'b0, lit_len} + 18'd2;
      first_near = near(first_pos);
    end

    first_mark = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1)
    if (lane + {30'd0, gap} >= pos_near && lane < mark_to) first_mark[lane] = 1'b1;
  end

  // Later hops run on one-hot cursors, token lookups in the low lanes and match lookups in the
  // high ones, so that each hop is an and-or over the lanes and not a chain of muxes. Only a
  // token lookup of the first hop goes on, because a literal length byte moves the cursor by 18
  // or more, out of the step.
  reg [2*LANES-1:0] cursor    [1:HOPS-1];
  reg [    E_W-1:0] hop_entry [1:HOPS-1];
  reg [  LANES-1:0] hop_mark;
  integer h;

  always @* begin
    cursor[1] = {2 * LANES{1'b0}};
    if (kind == K_TOKEN && pos_in) cursor[1] = match_ext ? reach_match[pos_lane] : reach_token[pos_lane];
    hop_mark = first_mark;
    for (h = 1; h < HOPS; h = h + 1) begin
      hop_entry[h] = {E_W{1'b0}};
      if (h + 1 < HOPS) cursor[h+1] = {2 * LANES{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (cursor[h][lane]) begin
          hop_entry[h] = hop_entry[h] | token_at[lane];
          hop_mark     = hop_mark | span_token[lane];
          if (h + 1 < HOPS) cursor[h+1] = cursor[h+1] | reach_token[lane];
        end
        if (cursor[h][LANES+lane]) begin
          hop_entry[h] = hop_entry[h] | match_at[lane];
          hop_mark     = hop_mark | span_match[lane];
          if (h + 1 < HOPS) cursor[h+1] = cursor[h+1] | reach_match[lane];
        end
      end
    end
  end

  // cursor after the last hop taken
  reg [       1:0] end_kind;
  reg [ POS_W-1:0] end_pos;
  reg [NEAR_W-1:0] end_near;
  reg [       1:0] end_gap;
  reg              end_match_ext;
  reg [ LEN_W-1:0] end_lit_len;

  always @* begin
    end_kind      = first_kind;
    end_pos       = first_pos;
    end_near      = first_near;
    end_gap       = first_gap;
    end_match_ext = first_match_ext;
    end_lit_len   = first_lit_len;
    for (h = 1; h < HOPS; h = h + 1)
    if (|cursor[h]) begin
      end_kind      = hop_entry[h][E_KIND+:2];
      end_pos       = {{(POS_W - NEXT_W) {1'b0}}, hop_entry[h][E_NEXT+:NEXT_W]};
      end_near      = hop_entry[h][E_NEAR+:NEAR_W];
      end_gap       = hop_entry[h][E_GAP+:2];
      end_match_ext = hop_entry[h][E_MATCH];
      end_lit_len   = (hop_entry[h][E_KIND+:2] == K_LITEXT) ? LEN_TOKEN : first_lit_len;
    end
  end

  // word done when the cursor left it
  wire word_done = raw || (end_kind != K_SKIP && end_near >= limit_near);
  wire [POS_W-1:0] carry_pos = end_pos - LANES_POS;

  // offset bytes in front of a token in the next word
  reg [LANES-1:0] tail_mark;
  always @* begin
    tail_mark = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1)
    if (end_kind == K_TOKEN && lane + {30'd0, end_gap} >= end_near && lane < limit_near)
      tail_mark[lane] = 1'b1;
  end

  wire [LANES-1:0] all_mark = raw ? {LANES{1'b0}} : (word_seq | hop_mark | tail_mark);
  wire parse_ok = raw || (end_kind == K_TOKEN && end_gap == 2'd2 && end_pos == limit + 18'd2);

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
        slot_token[lane] <= {E_W{1'b0}};
        slot_match[lane] <= {E_W{1'b0}};
        slot_ext[lane]   <= {NEXT_W{1'b0}};
        slot_run[lane]   <= {IDX_W{1'b0}};
        slot_reach_token[lane] <= {2 * LANES{1'b0}};
        slot_reach_match[lane] <= {2 * LANES{1'b0}};
        slot_span_token[lane]  <= {LANES{1'b0}};
        slot_span_match[lane]  <= {LANES{1'b0}};
      end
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
          slot_token[slot_fill*LANES+lane] <= in_token[lane];
          slot_match[slot_fill*LANES+lane] <= in_match[lane];
          slot_ext[slot_fill*LANES+lane]   <= in_ext[lane];
          slot_run[slot_fill*LANES+lane]   <= in_run[lane];
          slot_reach_token[slot_fill*LANES+lane] <= in_reach_token[lane];
          slot_reach_match[slot_fill*LANES+lane] <= in_reach_match[lane];
          slot_span_token[slot_fill*LANES+lane]  <= in_span_token[lane];
          slot_span_match[slot_fill*LANES+lane]  <= in_span_match[lane];
        end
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
      match_ext <= end_match_ext;
      lit_len   <= end_lit_len;
      word_seq  <= word_seq | hop_mark;
      pos       <= end_pos;
      pos_near  <= end_near;
      if (word_take) begin
        word_seq <= {LANES{1'b0}};
        pos      <= carry_pos;
        pos_near <= near(carry_pos);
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
