module en_lzd_parse (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [ 16:0] clen,
    input  wire [ 16:0] ulen,
    input  wire [ 11:0] in_words,
    output wire [ 11:0] parse_word,
    output wire [  8:0] view_pos,
    input  wire [511:0] parse_view,
    output wire [  3:0] seg_valid,
    input  wire         seg_ready,
    output wire [151:0] seg_data,
    output wire         run_valid,
    input  wire         run_ready,
    output wire [ 68:0] run_data,
    output wire         parse_done
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [2:0] ST_HEAD = 3'd0;
  localparam [2:0] ST_BODY = 3'd1;
  localparam [2:0] ST_LLEXT = 3'd2;
  localparam [2:0] ST_LIT = 3'd3;
  localparam [2:0] ST_MLEXT = 3'd4;
  localparam [2:0] ST_MATCH = 3'd5;
  localparam [2:0] ST_END = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;

  localparam [1:0] SEG_LIT = 2'd0;
  localparam [1:0] SEG_MATCH = 2'd1;
  localparam [1:0] SEG_END = 2'd2;

  localparam [16:0] LEN_MAX = 17'h1ffff;
  localparam [7:0] BYTE_RUN = 8'hff;
  localparam [3:0] NIBBLE_EXT = 4'hf;
  localparam [5:0] WIN_STEP_MAX = 6'd42;

  reg  [ 2:0] pr_state;
  reg  [16:0] pr_pos;
  reg  [16:0] pr_rem_base;
  reg  [16:0] pr_rem_step;
  reg  [ 3:0] pr_nm;
  reg  [16:0] pr_acc;
  reg  [15:0] pr_off;
  reg  [16:0] pr_out_base;
  reg  [16:0] pr_room_base;
  reg  [16:0] pr_grow_match;
  reg  [16:0] pr_grow_lit;
  reg  [ 5:0] pr_grow_pair;
  reg  [ 2:0] pr_err;
  reg  [175:0] pr_win;
  reg          pr_win_ok;
  reg  [11:0] pr_words;
  reg  [16:0] pr_clen_last;
  // a copy of the low position bits selects the input view, so the wide shift does not load the sums
  reg  [ 8:0] pr_view_pos;

  // the window holds the bytes at pr_pos, read a cycle earlier, so only words counted then are used
  wire [175:0] parse_bytes = pr_win;

  wire [ 7:0] w0 = parse_bytes[7:0];
  wire [ 7:0] w1 = parse_bytes[15:8];
  wire [ 7:0] w2 = parse_bytes[23:16];
  wire [ 7:0] w3 = parse_bytes[31:24];
  wire [ 7:0] w4 = parse_bytes[39:32];

  // the counters take last cycle's step here, off the path from the parse bytes
  wire [16:0] pr_rem = pr_rem_base - pr_rem_step;
  wire [16:0] pr_grow = pr_grow_match + pr_grow_lit + {11'd0, pr_grow_pair};
  wire [16:0] pr_out = pr_out_base + pr_grow;
  wire [16:0] pr_room = pr_room_base - pr_grow;

  wire        st_head = (pr_state == ST_HEAD);
  wire        st_body = (pr_state == ST_BODY);
  wire        st_lit = (pr_state == ST_LIT);
  wire        st_match = (pr_state == ST_MATCH);
  wire        st_ext = (pr_state == ST_LLEXT) || (pr_state == ST_MLEXT);
  wire        nm15 = (pr_nm == NIBBLE_EXT);

  // bytes needed this cycle, capped at the end of the payload
  wire [ 2:0] need_off = st_body ? (nm15 ? 3'd4 : 3'd3) : st_head ? 3'd1 : 3'd0;
  wire        need_cap = ({14'd0, need_off} >= pr_rem);
  // verilator lint_off UNUSEDSIGNAL
  // only the word of the last byte needed is compared
  wire [16:0] need_pos = need_cap ? pr_clen_last : pr_pos + {14'd0, need_off};
  // verilator lint_on UNUSEDSIGNAL
  wire        avail = st_lit || st_match || (pr_win_ok && (need_pos[16:5] < pr_words));

  // saturating length sums
  wire [17:0] acc_run = {1'b0, pr_acc} + 18'd255;
  wire [17:0] acc_end = {1'b0, pr_acc} + {10'd0, w0};
  wire [16:0] acc_next = acc_run[17] ? LEN_MAX : acc_run[16:0];
  wire [16:0] acc_last = acc_end[17] ? LEN_MAX : acc_end[16:0];

  // match part
  wire        m_valid = st_body || st_match;
  wire [15:0] m_off = st_match ? pr_off : {w1, w0};
  wire [16:0] m_ml = st_match ? pr_acc : nm15 ? 17'd19 + {9'd0, w2} : {13'd0, pr_nm} + 17'd4;
  wire        m_cut = st_body && ((pr_rem < 17'd2) || (nm15 && pr_rem < 17'd3));
  wire        m_ext = st_body && nm15 && (w2 == BYTE_RUN);
  wire        m_zero = (m_off == 16'd0);
  wire        m_far = ({1'b0, m_off} > pr_out);
  wire        m_long = (m_ml > pr_room);
  wire        m_fail = m_valid && (m_zero || m_far || m_long);
  wire [16:0] m_used = st_body ? m_ml : 17'd0;

  // token part
  wire [ 1:0] tk = st_body ? (nm15 ? 2'd3 : 2'd2) : 2'd0;
  wire [ 7:0] t_tok = (tk == 2'd0) ? w0 : (tk == 2'd2) ? w2 : w3;
  wire [ 7:0] t_ext_byte = (tk == 2'd0) ? w1 : (tk == 2'd2) ? w3 : w4;
  wire        t_valid = st_head || st_body;
  wire        t_nl15 = (t_tok[7:4] == NIBBLE_EXT);
  wire        t_missing = (pr_rem <= {15'd0, tk});
  wire        t_extcut = t_nl15 && (pr_rem <= {15'd0, tk} + 17'd1);
  wire        t_ext = t_nl15 && (t_ext_byte == BYTE_RUN);

  // literal part
  wire [16:0] l_ll = st_lit ? pr_acc : t_nl15 ? 17'd15 + {9'd0, t_ext_byte} : {13'd0, t_tok[7:4]};
  wire [ 2:0] l_hdr = st_lit ? 3'd0 : {1'b0, tk} + 3'd1 + {2'd0, t_nl15};
  wire [17:0] l_span = {1'b0, l_ll} + {15'd0, l_hdr};
  wire [17:0] l_grow = {1'b0, l_ll} + {1'b0, m_used};
  wire        l_long = (l_grow > {1'b0, pr_room});
  wire        l_cut = (l_span > {1'b0, pr_rem});
  wire        l_final = (l_span == {1'b0, pr_rem});
  wire        l_exact = (l_grow == {1'b0, pr_room});
  wire        l_zero = (l_ll == 17'd0);
  wire [16:0] l_lpos = pr_pos + {14'd0, l_hdr};

  // decision of the cycle
  reg         go_err;
  reg  [ 2:0] go_code;
  reg         go_match;
  reg         go_lit;
  reg         go_llext;

  always @(*) begin
    go_err   = 1'b0;
    go_code  = EN_LZD_OK;
    go_match = 1'b0;
    go_lit   = 1'b0;
    go_llext = 1'b0;
    if (avail && (st_head || st_body || st_lit || st_match)) begin
      if (m_cut) begin
        go_err  = 1'b1;
        go_code = EN_LZD_INPUT_SHORT;
      end else if (m_ext) begin
        go_err = 1'b0;
      end else if (m_fail) begin
        go_err  = 1'b1;
        go_code = m_zero ? EN_LZD_OFFSET_ZERO : m_far ? EN_LZD_OFFSET_FAR : EN_LZD_OUTPUT_LONG;
      end else if (st_match) begin
        go_match = 1'b1;
      end else if (t_valid && (t_missing || t_extcut)) begin
        go_err  = 1'b1;
        go_code = EN_LZD_INPUT_SHORT;
      end else if (t_valid && t_ext) begin
        go_match = st_body;
        go_llext = 1'b1;
      end else if (l_long) begin
        go_err  = 1'b1;
        go_code = EN_LZD_OUTPUT_LONG;
      end else if (l_cut) begin
        go_err  = 1'b1;
        go_code = EN_LZD_INPUT_SHORT;
      end else begin
        go_match = st_body;
        go_lit   = 1'b1;
      end
    end
  end

  // second sequence of a body cycle, taken only where no check of it can fail
  wire [7:0] dw[0:31];
  genvar j;
  generate
    for (j = 0; j < 32; j = j + 1) begin : g_dw
      if (j < 18) begin : g_byte
        assign dw[j] = nm15 ? parse_bytes[(j+4)*8+:8] : parse_bytes[(j+3)*8+:8];
      end else begin : g_pad
        assign dw[j] = 8'd0;
      end
    end
  endgenerate

  wire [3:0] d_ll1 = t_tok[7:4];
  wire [3:0] d_nm1 = t_tok[3:0];
  wire [4:0] d_at = {1'b0, d_ll1};
  wire [15:0] d_off2 = {dw[d_at+5'd1], dw[d_at]};
  wire [7:0] d_tok2 = dw[d_at+5'd2];
  wire [3:0] d_ll2 = d_tok2[7:4];
  wire [16:0] d_ml2 = {13'd0, d_nm1} + 17'd4;
  // verilator lint_off UNUSEDSIGNAL
  // only the word of the last byte needed is compared
  wire [16:0] d_far_pos = pr_pos + 17'd21;
  // verilator lint_on UNUSEDSIGNAL
  wire d_big = (pr_room[16:7] != 10'd0) && (pr_rem[16:6] != 11'd0);
  wire d_avail = (d_far_pos[16:5] < pr_words);
  wire        d_ok = st_body && d_big && d_avail && go_lit && !t_nl15 && (d_nm1 != NIBBLE_EXT) &&
      (d_off2 != 16'd0) && ({1'b0, d_off2} <= pr_out) && (d_ll2 != NIBBLE_EXT);
  wire [16:0] d_lpos1 = pr_pos + {15'd0, tk} + 17'd1;
  wire [16:0] d_lpos2 = pr_pos + {15'd0, tk} + 17'd4 + {13'd0, d_ll1};
  wire [5:0] d_span = {4'd0, tk} + 6'd4 + {2'd0, d_ll1} + {2'd0, d_ll2};
  wire [5:0] d_pair = d_ml2[5:0] + {2'd0, d_ll2};

  // the second literal count is the latest term, so it is added through a carry select
  wire [5:0] d_pos_low = {1'b0, d_lpos2[4:0]} + {2'd0, d_ll2};
  wire [11:0] d_pos_up = d_lpos2[16:5] + 12'd1;
  wire [16:0] d_pos_next = {d_pos_low[5] ? d_pos_up : d_lpos2[16:5], d_pos_low[4:0]};
  // pushes wait for room in both queues
  wire push_lit = go_lit && !l_zero;
  wire st_end = (pr_state == ST_END);
  wire run_last = go_lit && l_final;
  wire run_any = d_ok ? (d_ll1 != 4'd0 || d_ll2 != 4'd0) : (push_lit || st_end || run_last);
  wire room_ok = seg_ready && (run_ready || !run_any);
  wire stall = !room_ok && (go_match || push_lit || st_end);
  wire step = !stall;

  assign seg_valid[0] = go_match && step;
  assign seg_valid[1] = (push_lit && step) || (st_end && room_ok);
  wire final_end = go_lit && l_final && step;

  assign seg_valid[2] = (d_ok && step) || final_end;
  assign seg_valid[3] = d_ok && step && (d_ll2 != 4'd0);
  assign seg_data[37:0] = {3'd0, m_off, m_ml, SEG_MATCH};
  assign seg_data[75:38] = st_end ? {pr_err, 16'd0, 17'd0, SEG_END} : {3'd0, 16'd0, l_ll, SEG_LIT};
  assign seg_data[113:76] = d_ok ? {3'd0, d_off2, d_ml2, SEG_MATCH} :
      {(l_exact ? EN_LZD_OK : EN_LZD_OUTPUT_SHORT), 16'd0, 17'd0, SEG_END};
  assign seg_data[151:114] = {3'd0, 16'd0, 13'd0, d_ll2, SEG_LIT};
  assign run_valid = run_any && room_ok;
  assign run_data = st_end ? {1'b1, 34'd0, 34'd0} :
      d_ok ? {1'b0, 13'd0, d_ll2, d_lpos2, 13'd0, d_ll1, d_lpos1} :
      {l_final, 34'd0, l_ll, l_lpos};
  assign parse_word = pr_pos[16:5];
  assign view_pos  = pr_view_pos;
  assign parse_done = (pr_state == ST_DONE);

  wire [ 9:0] adv_low = {1'b0, pr_pos[8:0]} + {1'b0, l_span[8:0]};
  wire [ 7:0] adv_up = pr_pos[16:9] + 8'd1 + l_span[16:9];
  wire [ 7:0] adv_keep = pr_pos[16:9] + l_span[16:9];
  wire [16:0] adv_pos = {adv_low[9] ? adv_up : adv_keep, adv_low[8:0]};
  wire [16:0] ext_pos = pr_pos + {15'd0, tk} + 17'd2;
  wire [16:0] pos_one = pr_pos + 17'd1;
  wire [16:0] pos_three = pr_pos + 17'd3;

  // window step, the same choice as the position update below
  wire        win_lit_far = (l_span[17:6] != 12'd0) || (l_span[5:0] > WIN_STEP_MAX);
  reg  [ 5:0] win_step;
  reg         win_far;

  always @(*) begin
    win_step = 6'd0;
    win_far  = 1'b0;
    if (st_ext) begin
      if (pr_rem != 17'd0 && avail) begin
        win_step = 6'd1;
      end
    end else if (st_end || go_err) begin
      win_step = 6'd0;
    end else if (m_ext && avail) begin
      win_step = 6'd3;
    end else if (!stall) begin
      if (go_llext) begin
        win_step = {4'd0, tk} + 6'd2;
      end else if (d_ok) begin
        win_step = d_span;
      end else if (go_lit) begin
        win_step = l_span[5:0];
        win_far  = win_lit_far;
      end
    end
  end

  // a step past the view leaves the window empty for a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_win_ok <= 1'b0;
      pr_words  <= 12'd0;
      pr_clen_last <= 17'd0;
    end else if (start) begin
      pr_win_ok <= 1'b0;
      pr_words  <= 12'd0;
      pr_clen_last <= clen - 17'd1;
    end else begin
      pr_win_ok <= !win_far;
      pr_words  <= in_words;
    end
  end

  // a far step reads past the view, so the view is padded with zeros to keep that read defined;
  // the window it loads is marked empty
  wire [687:0] view_padded = {176'd0, parse_view};

  always @(posedge clk) begin
    pr_win <= view_padded[{1'b0, win_step, 3'b000}+:176];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_state <= ST_DONE;
      pr_pos   <= 17'd0;
      pr_view_pos <= 9'd0;
      pr_rem_base  <= 17'd0;
      pr_rem_step  <= 17'd0;
      pr_nm    <= 4'd0;
      pr_acc   <= 17'd0;
      pr_off   <= 16'd0;
      pr_out_base  <= 17'd0;
      pr_room_base <= 17'd0;
      pr_grow_match <= 17'd0;
      pr_grow_lit <= 17'd0;
      pr_grow_pair <= 6'd0;
      pr_err   <= EN_LZD_OK;
    end else if (start) begin
      pr_state <= ST_HEAD;
      pr_pos <= 17'd0;
      pr_view_pos <= 9'd0;
      pr_rem_base <= clen;
      pr_rem_step <= 17'd0;
      pr_out_base <= 17'd0;
      pr_room_base <= ulen;
      pr_grow_match <= 17'd0;
      pr_grow_lit <= 17'd0;
      pr_grow_pair <= 6'd0;
      pr_err <= EN_LZD_OK;
    end else begin
      pr_rem_base   <= pr_rem;
      pr_rem_step   <= 17'd0;
      pr_out_base   <= pr_out;
      pr_room_base  <= pr_room;
      pr_grow_match <= 17'd0;
      pr_grow_lit   <= 17'd0;
      pr_grow_pair  <= 6'd0;

      // only the extension states read these, so they are loaded in every head and body cycle,
      // off the path of the cycle's decision
      if (st_head || st_body) begin
        pr_acc <= m_ext ? 17'd274 : 17'd270;
        pr_off <= m_off;
      end

      if (st_ext) begin
        if (pr_rem == 17'd0) begin
          pr_err   <= EN_LZD_INPUT_SHORT;
          pr_state <= ST_END;
        end else if (avail) begin
          pr_pos      <= pos_one;
          pr_view_pos <= pos_one[8:0];
          pr_rem_step <= 17'd1;
          if (w0 == BYTE_RUN) begin
            pr_acc <= acc_next;
          end else begin
            pr_acc   <= acc_last;
            pr_state <= (pr_state == ST_LLEXT) ? ST_LIT : ST_MATCH;
          end
        end
      end else if (st_end) begin
        if (room_ok) begin
          pr_state <= ST_DONE;
        end
      end else if (go_err) begin
        pr_err   <= go_code;
        pr_state <= ST_END;
      end else if (m_ext && avail) begin
        pr_pos      <= pos_three;
        pr_view_pos <= pos_three[8:0];
        pr_rem_step <= 17'd3;
        pr_state    <= ST_MLEXT;
      end else if (!stall) begin
        if (go_match) begin
          pr_grow_match <= m_ml;
        end
        if (go_llext) begin
          pr_nm       <= t_tok[3:0];
          pr_pos      <= ext_pos;
          pr_view_pos <= ext_pos[8:0];
          pr_rem_step <= {15'd0, tk} + 17'd2;
          pr_state    <= ST_LLEXT;
        end else if (d_ok) begin
          pr_grow_lit  <= l_ll;
          pr_grow_pair <= d_pair;
          pr_pos       <= d_pos_next;
          pr_view_pos  <= d_pos_next[8:0];
          pr_rem_step  <= {11'd0, d_span};
          pr_nm        <= d_tok2[3:0];
        end else if (go_lit) begin
          pr_grow_lit <= l_ll;
          pr_pos      <= adv_pos;
          pr_view_pos <= adv_pos[8:0];
          pr_rem_step <= l_span[16:0];
          if (!st_lit) begin
            pr_nm <= t_tok[3:0];
          end
          if (l_final) begin
            pr_state <= ST_DONE;
          end else begin
            pr_state <= ST_BODY;
          end
        end else if (go_match) begin
          pr_state <= ST_HEAD;
        end
      end
    end
  end

endmodule
