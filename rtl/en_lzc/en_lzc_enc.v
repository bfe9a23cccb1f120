module en_lzc_enc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lzc_start,
    input  wire [ 16:0] lzc_len,
    input  wire         lzc_raw_known,
    input  wire [ 15:0] lzc_run_start,
    input  wire [ 15:0] lzc_run_end,
    input  wire         lzc_seq_valid,
    input  wire [208:0] lzc_seq_data,
    output wire         lzc_seq_ready,
    output wire         lzc_copy_req,
    output wire [ 10:0] lzc_copy_row,
    output wire         lzc_copy_two,
    input  wire         lzc_copy_grant,
    input  wire [511:0] lzc_copy_data,
    output wire         lzc_row_valid,
    output wire [255:0] lzc_row_data,
    input  wire         lzc_row_ready,
    output reg          lzc_enc_done,
    output reg  [ 16:0] lzc_enc_total,
    output reg          lzc_rec_valid,
    output reg  [ 50:0] lzc_rec_data,
    input  wire         lzc_rec_room
);

  localparam integer LEN_W = 17;
  localparam integer POS_W = 16;
  localparam integer HEAD_BYTES = 10;
  localparam integer TAIL_BYTES = 11;
  localparam integer EXTRA_BYTES = 6;
  localparam integer END_BYTES = TAIL_BYTES + EXTRA_BYTES;
  localparam integer LIT_BYTES = 32;
  localparam integer CHUNK_BYTES = HEAD_BYTES + LIT_BYTES + END_BYTES;
  localparam integer PIECE_S1_W = HEAD_BYTES * 8 + 4 + 5 + 6 + TAIL_BYTES * 8 + 4 + 1;
  localparam integer PIECE_W = HEAD_BYTES * 8 + 4 + 5 + 6 + END_BYTES * 8 + 5 + 1;
  localparam integer PF_DEPTH = 8;
  localparam integer PF_W = PIECE_W + 64 + 2;
  localparam integer READS = 4;
  localparam [1:0] PH_HEAD = 2'd0;
  localparam [1:0] PH_LEXT = 2'd1;
  localparam [1:0] PH_LIT = 2'd2;
  localparam [1:0] PH_MEXT = 2'd3;
  localparam [16:0] LEN_LONG = 17'd15;
  localparam [16:0] MATCH_LONG = 17'd19;
  localparam [16:0] LIT_MAX = 17'd32;
  localparam [4:0] PF_LIMIT = 5'd8;
  localparam [2:0] READ_LIMIT = 3'd4;
  localparam integer ENTRY_SEQ0 = 2;
  localparam integer ENTRY_SEQ1 = 52;
  localparam integer ENTRY_LAST = 102;
  localparam integer ENTRY_FINAL = 103;
  localparam integer ENTRY_INLINE = 120;
  localparam integer ENTRY_LIT0 = 121;
  localparam integer ENTRY_LIT1 = 185;
  localparam integer SEQ_W = 50;
  localparam integer SEQ_OFFSET = 17;
  localparam integer SEQ_MATCH = 33;
  localparam [LEN_W-1:0] STREAM_MIN = 17'd256;
  localparam [LEN_W-1:0] FILL_MIN = 17'd10200;
  localparam [LEN_W-1:0] FILL_STEP = 17'd10200;
  localparam [LEN_W+1:0] STREAM_LEAD = 19'd4096;

  integer i;

  // length bytes of value - base, up to eight 255s per cycle
  // the base is a constant, so the compares need no subtraction in front of them
  function automatic [76:0] enc_extra_step;
    input [LEN_W-1:0] value;
    input [LEN_W-1:0] base;
    reg [3:0] full;
    reg [LEN_W-1:0] limit;
    reg [7:0] rest;
    integer j;
    begin
      full  = 4'd0;
      limit = base;
      for (j = 1; j <= 8; j = j + 1) begin
        limit = limit + 17'd255;
        if (value >= limit) begin
          full = j[3:0];
        end
      end
      // 255 * full is -full modulo 256
      rest = value[7:0] - base[7:0] + {4'd0, full};
      enc_extra_step[71:0] = 72'd0;
      for (j = 0; j < 8; j = j + 1) begin
        if (j < full) begin
          enc_extra_step[j*8+:8] = 8'hFF;
        end
      end
      if (full == 4'd8) begin
        enc_extra_step[75:72] = 4'd8;
        enc_extra_step[76]    = 1'b0;
      end else begin
        enc_extra_step[full*8+:8] = rest;
        enc_extra_step[75:72]     = full + 4'd1;
        enc_extra_step[76]        = 1'b1;
      end
    end
  endfunction

  // current part of the entry at the fifo head
  wire [1:0] enc_ends = lzc_seq_data[1:0];
  wire enc_last = lzc_seq_data[ENTRY_LAST];
  reg [1:0] enc_parts;
  wire enc_final_part = (enc_parts >= enc_ends);
  wire [SEQ_W-1:0] enc_seq = enc_parts[0] ? lzc_seq_data[ENTRY_SEQ1+:SEQ_W] :
      lzc_seq_data[ENTRY_SEQ0+:SEQ_W];
  wire [LEN_W-1:0] enc_lit_len = enc_final_part ? lzc_seq_data[ENTRY_FINAL+:LEN_W] :
      enc_seq[LEN_W-1:0];
  wire [POS_W-1:0] enc_offset = enc_seq[SEQ_OFFSET+:POS_W];
  wire [LEN_W-1:0] enc_match_len = enc_final_part ? {LEN_W{1'b0}} : enc_seq[SEQ_MATCH+:LEN_W];
  wire [1:0] enc_parts_all = enc_ends + {1'b0, enc_last};

  // the second sequence of a window has at most 3 literals and a match of at most 7 bytes
  wire enc_inline;
  wire [63:0] enc_inline_data = lzc_seq_data[ENTRY_LIT0+:64];
  wire [1:0] enc_lit1_len = lzc_seq_data[ENTRY_SEQ1+:2];
  wire [3:0] enc_match1_len = lzc_seq_data[ENTRY_SEQ1+SEQ_MATCH+:4];
  wire [15:0] enc_offset1 = lzc_seq_data[ENTRY_SEQ1+SEQ_OFFSET+:POS_W];
  wire [23:0] enc_lit1 = lzc_seq_data[ENTRY_LIT1+:24];
  wire [3:0] enc_span1 = {2'd0, enc_lit1_len} + enc_match1_len;
  reg [EXTRA_BYTES*8-1:0] enc_second;

  always @(*) begin
    enc_second = {EXTRA_BYTES * 8{1'b0}};
    enc_second[7:0] = {2'd0, enc_lit1_len, enc_match1_len - 4'd4};
    case (enc_lit1_len)
      2'd0: enc_second[8+:16] = enc_offset1;
      2'd1: enc_second[8+:24] = {enc_offset1, enc_lit1[7:0]};
      2'd2: enc_second[8+:32] = {enc_offset1, enc_lit1[15:0]};
      default: enc_second[8+:40] = {enc_offset1, enc_lit1};
    endcase
  end

  reg [1:0] enc_phase;
  reg [LEN_W-1:0] enc_extra;
  reg [LEN_W-1:0] enc_lit_left;
  reg [POS_W-1:0] enc_lit_pos;
  reg [POS_W-1:0] enc_pos;
  reg [LEN_W-1:0] enc_bytes;
  reg [6:0] enc_inc;
  reg [POS_W:0] enc_stream_top;
  reg enc_skip;
  reg enc_full;
  reg [POS_W-1:0] enc_stream;
  reg [LEN_W-1:0] enc_stream_at;
  reg [LEN_W-1:0] enc_head_at;

  // once the payload cannot be shorter than the block, the rest is dropped and the block goes raw
  // the count is compared a cycle late, which costs at most a piece of a block that goes raw
  wire enc_skip_now = enc_skip || lzc_raw_known || enc_full;

  // payload bytes of the pieces made so far, the last piece's count being added a cycle late
  wire [LEN_W-1:0] enc_bytes_now = enc_bytes + {10'd0, enc_inc};

  // literals of the first part that are still to be sent, as some may have been streamed
  wire [LEN_W-1:0] enc_seq_rest = enc_seq[LEN_W-1:0] - {1'b0, enc_stream};
  wire [LEN_W-1:0] enc_final_rest = lzc_seq_data[ENTRY_FINAL+:LEN_W] - {1'b0, enc_stream};
  wire [LEN_W-1:0] enc_lit_rest = enc_final_part ? enc_final_rest : enc_seq_rest;

  // more than a piece of them left, compared with the stream count plus 32, which is kept
  wire [LEN_W-1:0] enc_head_lits = enc_final_part ? lzc_seq_data[ENTRY_FINAL+:LEN_W] :
      enc_seq[LEN_W-1:0];
  wire enc_rest_big = (enc_phase == PH_HEAD) ? (enc_head_lits > enc_stream_top) :
      (enc_lit_left > LIT_MAX);
  wire [5:0] enc_rest_low = (enc_phase == PH_HEAD) ? (enc_head_lits[5:0] - enc_stream[5:0]) :
      enc_lit_left[5:0];

  // literal stream of the run that the parse is in, while the encoder waits for its sequence
  // a run is streamed once it is long enough that copying it after its match would pass the end of
  // the block's windows
  reg [POS_W-1:0] run_start;
  reg [POS_W-1:0] run_end;
  reg run_want;
  wire [POS_W-1:0] run_len = lzc_run_end - lzc_run_start;
  wire [LEN_W-1:0] run_rest = lzc_len - {1'b0, lzc_run_end};
  // position of the next literal to stream, kept beside the run's start and count
  reg  [POS_W-1:0] stream_pos;
  wire [POS_W-1:0] stream_ahead = run_end - stream_pos;
  wire enc_streaming = !lzc_seq_valid && (enc_phase == PH_HEAD) && (enc_parts == 2'd0) &&
      !enc_skip && !lzc_raw_known && !enc_full && (run_start == enc_pos) &&
      (run_end > stream_pos) && ((enc_stream != {POS_W{1'b0}}) || (run_want && lzc_rec_room));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_start <= {POS_W{1'b0}};
      run_end   <= {POS_W{1'b0}};
      run_want  <= 1'b0;
    end else if (lzc_start) begin
      run_start <= {POS_W{1'b0}};
      run_end   <= {POS_W{1'b0}};
      run_want  <= 1'b0;
    end else begin
      run_start <= lzc_run_start;
      run_end   <= lzc_run_end;
      run_want  <= ({1'b0, run_len} >= STREAM_MIN) &&
          (({3'd0, run_len} + STREAM_LEAD) >= {1'b0, run_rest, 1'b0});
    end
  end

  assign enc_inline = lzc_seq_valid && !enc_final_part && (enc_parts == 2'd0) &&
      lzc_seq_data[ENTRY_INLINE];

  // piece builder
  reg [7:0] enc_token;
  reg [76:0] enc_head_step;
  reg [76:0] enc_tail_step;
  reg [HEAD_BYTES*8-1:0] enc_head;
  reg [3:0] enc_head_count;
  reg [TAIL_BYTES*8-1:0] enc_tail;
  reg [3:0] enc_tail_count;
  reg enc_lit_go;
  reg [POS_W-1:0] enc_lit_pos_in;
  reg [5:0] enc_lit_count;
  reg enc_seq_done;
  reg enc_fill;
  reg [1:0] enc_phase_next;
  reg [LEN_W-1:0] enc_extra_next;

  always @(*) begin
    enc_token = {
      (enc_lit_len >= LEN_LONG) ? 4'd15 : enc_lit_len[3:0],
      enc_final_part ? 4'd0 : ((enc_match_len >= MATCH_LONG) ? 4'd15 : enc_match_len[3:0] - 4'd4)
    };
    enc_head = {HEAD_BYTES * 8{1'b0}};
    enc_head_count = 4'd0;
    enc_tail = {TAIL_BYTES * 8{1'b0}};
    enc_tail_count = 4'd0;
    enc_lit_go = 1'b0;
    enc_lit_count = 6'd0;
    enc_seq_done = 1'b0;
    enc_fill = 1'b0;
    enc_phase_next = enc_phase;
    enc_extra_next = enc_extra;
    enc_lit_pos_in = enc_lit_pos;
    enc_head_step = (enc_phase == PH_HEAD) ? enc_extra_step(enc_lit_len, LEN_LONG) :
        enc_extra_step(enc_extra, {LEN_W{1'b0}});
    enc_tail_step = enc_extra_step(enc_match_len, MATCH_LONG);

    case (enc_phase)
      PH_HEAD: begin
        enc_head[7:0]   = enc_token;
        enc_head_count  = 4'd1;
        enc_lit_pos_in  = stream_pos;
        if (enc_lit_len >= LEN_LONG) begin
          enc_head[8+:72] = enc_head_step[71:0];
          enc_head_count  = 4'd1 + enc_head_step[75:72];
          if (enc_head_step[76]) begin
            enc_lit_go = 1'b1;
          end else begin
            enc_phase_next = PH_LEXT;
            enc_extra_next = enc_lit_len - LEN_LONG - 17'd2040;
          end
        end else begin
          enc_lit_go = 1'b1;
        end
      end
      PH_LEXT, PH_MEXT: begin
        enc_head[71:0] = enc_head_step[71:0];
        enc_head_count = enc_head_step[75:72];
        // a long run of 255s also fills the literal field, 40 bytes a piece
        if (enc_extra >= FILL_MIN) begin
          enc_fill = 1'b1;
          enc_lit_count = 6'd32;
          enc_extra_next = enc_extra - FILL_STEP;
        end else if (!enc_head_step[76]) begin
          enc_extra_next = enc_extra - 17'd2040;
        end else if (enc_phase == PH_LEXT) begin
          enc_lit_go = 1'b1;
        end else begin
          enc_seq_done = 1'b1;
        end
      end
      default: begin
        enc_lit_go = 1'b1;
      end
    endcase

    // literals, then the offset and match length bytes once the literals are out
    if (enc_lit_go) begin
      enc_lit_count = enc_rest_big ? 6'd32 : enc_rest_low;
      if (enc_rest_big) begin
        enc_phase_next = PH_LIT;
      end else if (enc_final_part) begin
        enc_seq_done = 1'b1;
      end else begin
        enc_tail[15:0] = enc_offset;
        enc_tail_count = 4'd2;
        if (enc_match_len >= MATCH_LONG) begin
          enc_tail[16+:72] = enc_tail_step[71:0];
          enc_tail_count   = 4'd2 + enc_tail_step[75:72];
          if (enc_tail_step[76]) begin
            enc_seq_done = 1'b1;
          end else begin
            enc_phase_next = PH_MEXT;
            enc_extra_next = enc_match_len - MATCH_LONG - 17'd2040;
          end
        end else begin
          enc_seq_done = 1'b1;
        end
      end
    end
    if (enc_skip_now) begin
      enc_head_count = 4'd0;
      enc_tail_count = 4'd0;
      enc_lit_go = 1'b0;
      enc_lit_count = 6'd0;
      enc_fill = 1'b0;
      enc_seq_done = 1'b1;
    end
    if (enc_seq_done) begin
      enc_phase_next = PH_HEAD;
    end
    // without an entry the piece is a stream piece, which fires only when streaming is allowed
    if (!lzc_seq_valid) begin
      enc_head = {HEAD_BYTES * 8{1'b0}};
      enc_head_count = 4'd0;
      enc_tail = {TAIL_BYTES * 8{1'b0}};
      enc_tail_count = 4'd0;
      enc_lit_go = 1'b0;
      enc_lit_count = (stream_ahead > LIT_MAX[POS_W-1:0]) ? 6'd32 : stream_ahead[5:0];
      enc_lit_pos_in = stream_pos;
      enc_seq_done = 1'b0;
      enc_phase_next = enc_phase;
    end
  end

  // both sequences of a window leave in one piece
  wire enc_pair = (enc_parts == 2'd0) && (enc_ends == 2'd2) && !enc_skip_now;
  wire enc_dual = enc_seq_done && (enc_parts == 2'd0) && (enc_ends == 2'd2);
  wire [2:0] enc_extra_count = (enc_seq_done && enc_pair) ? {1'b0, enc_lit1_len} + 3'd3 : 3'd0;

  // s1, piece waiting for its literal read
  reg enc_valid_s1;
  reg [PIECE_S1_W-1:0] enc_piece_s1;
  reg [10:0] enc_lit_row_s1;
  reg enc_lit_two_s1;
  reg enc_inline_s1;
  reg enc_fill_s1;
  reg enc_fill_s2;
  reg [63:0] enc_inline_data_s1;
  reg [EXTRA_BYTES*8-1:0] enc_extra_s1;
  reg [2:0] enc_extra_count_s1;
  reg [63:0] enc_inline_data_s2;
  wire [5:0] enc_lit_count_s1 = enc_piece_s1[HEAD_BYTES*8+4+5+:6];
  wire [3:0] enc_tail_count_s1 = enc_piece_s1[HEAD_BYTES*8+15+TAIL_BYTES*8+:4];
  wire [TAIL_BYTES*8-1:0] enc_tail_s1 = enc_piece_s1[HEAD_BYTES*8+15+:TAIL_BYTES*8];
  reg enc_valid_s2;
  reg enc_copy_s2;
  reg [PIECE_W-1:0] enc_piece_s2;
  wire [3:0] piece_count;
  reg [2:0] read_count;
  wire piece_room = ({1'b0, piece_count} + {4'd0, enc_valid_s2}) < PF_LIMIT;
  wire read_room = (read_count < READ_LIMIT);
  wire enc_copy_s1 = (enc_lit_count_s1 != 6'd0) && !enc_inline_s1 && !enc_fill_s1;
  wire enc_move_s1 = enc_valid_s1 && piece_room && (!enc_copy_s1 || read_room);
  wire enc_fire = lzc_seq_valid && (!enc_valid_s1 || enc_move_s1);
  wire enc_stream_fire = enc_streaming && (!enc_valid_s1 || enc_move_s1);
  wire enc_go = enc_fire || enc_stream_fire;
  wire [POS_W-1:0] enc_pos_next = enc_pos + enc_lit_len[POS_W-1:0] + enc_match_len[POS_W-1:0] +
      (enc_pair ? {12'd0, enc_span1} : {POS_W{1'b0}});
  // the first literals after the token of a streamed run close its swap record
  wire enc_rec = enc_fire && enc_lit_go && (enc_stream != {POS_W{1'b0}});
  wire [2:0] enc_parts_done = {1'b0, enc_parts} + (enc_dual ? 3'd2 : 3'd1);
  wire enc_entry_done = enc_seq_done && (enc_parts_done == {1'b0, enc_parts_all});

  assign lzc_seq_ready = enc_fire && enc_entry_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_parts    <= 2'd0;
      enc_phase    <= PH_HEAD;
      enc_pos      <= {POS_W{1'b0}};
      stream_pos   <= {POS_W{1'b0}};
      enc_extra    <= {LEN_W{1'b0}};
      enc_lit_left <= {LEN_W{1'b0}};
      enc_lit_pos  <= {POS_W{1'b0}};
      enc_bytes    <= {LEN_W{1'b0}};
      enc_skip     <= 1'b0;
      enc_full     <= 1'b0;
      enc_inc      <= 7'd0;
      enc_stream   <= {POS_W{1'b0}};
      enc_stream_top <= {1'b0, LIT_MAX[POS_W-1:0]};
      enc_valid_s1 <= 1'b0;
      enc_valid_s2 <= 1'b0;
      lzc_rec_valid <= 1'b0;
    end else if (lzc_start) begin
      enc_parts <= 2'd0;
      enc_phase <= PH_HEAD;
      enc_pos <= {POS_W{1'b0}};
      stream_pos <= {POS_W{1'b0}};
      enc_bytes <= {LEN_W{1'b0}};
      enc_skip <= 1'b0;
      enc_full <= 1'b0;
      enc_inc <= 7'd0;
      enc_stream <= {POS_W{1'b0}};
      enc_stream_top <= {1'b0, LIT_MAX[POS_W-1:0]};
      enc_valid_s1 <= 1'b0;
      enc_valid_s2 <= 1'b0;
      lzc_rec_valid <= 1'b0;
    end else begin
      enc_full <= (enc_bytes_now >= lzc_len);
      lzc_rec_valid <= enc_rec && !enc_skip_now;
      enc_bytes <= enc_bytes_now;
      enc_inc <= enc_go ? ({3'd0, enc_head_count} + {1'b0, enc_lit_count} +
          {3'd0, enc_tail_count} + {4'd0, enc_extra_count}) : 7'd0;
      if (enc_stream_fire) begin
        stream_pos <= stream_pos + {10'd0, enc_lit_count};
        enc_stream <= enc_stream + {10'd0, enc_lit_count};
        enc_stream_top <= enc_stream_top + {11'd0, enc_lit_count};
      end
      if (enc_fire) begin
        enc_phase <= enc_phase_next;
        enc_extra <= enc_extra_next;
        enc_skip <= enc_skip_now;
        if (enc_rec || enc_seq_done) begin
          enc_stream <= {POS_W{1'b0}};
          enc_stream_top <= {1'b0, LIT_MAX[POS_W-1:0]};
        end
        // a piece takes 32 literals or the rest of them
        if (enc_lit_go) begin
          if (!enc_rest_big) begin
            enc_lit_left <= {LEN_W{1'b0}};
          end else if (enc_phase == PH_HEAD) begin
            enc_lit_left <= enc_head_lits - enc_stream_top;
          end else begin
            enc_lit_left <= enc_lit_left - LIT_MAX;
          end
          enc_lit_pos <= enc_lit_pos_in + {10'd0, enc_lit_count};
        end else if (enc_phase == PH_HEAD) begin
          enc_lit_left <= enc_lit_rest;
          enc_lit_pos  <= stream_pos;
        end
        if (enc_seq_done) begin
          enc_pos <= enc_pos_next;
          stream_pos <= enc_pos_next;
          enc_parts <= enc_entry_done ? 2'd0 : enc_parts_done[1:0];
        end
      end
      if (enc_go) begin
        enc_valid_s1 <= 1'b1;
      end else if (enc_move_s1) begin
        enc_valid_s1 <= 1'b0;
      end
      enc_valid_s2 <= enc_move_s1;
    end
  end

  // literal reads run ahead of the pieces, so a read that waits for a macro holds up no other piece
  wire read_valid;
  wire [11:0] read_data;
  reg read_done;
  wire lit_valid;
  wire [511:0] lit_data;
  wire lit_pop;

  // verilator lint_off PINCONNECTEMPTY
  en_fifo #(
      .WIDTH(12),
      .DEPTH(READS)
  ) u_read_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_move_s1 && enc_copy_s1),
      .in_ready (),
      .in_data  ({enc_lit_two_s1, enc_lit_row_s1}),
      .out_valid(read_valid),
      .out_ready(lzc_copy_grant),
      .out_data (read_data),
      .count    ()
  );

  // read_count covers every read from its request to its use, so the data fifo is never full
  en_fifo #(
      .WIDTH(512),
      .DEPTH(READS)
  ) u_lit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_done),
      .in_ready (),
      .in_data  (lzc_copy_data),
      .out_valid(lit_valid),
      .out_ready(lit_pop),
      .out_data (lit_data),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign lzc_copy_req = read_valid;
  assign lzc_copy_row = read_data[10:0];
  assign lzc_copy_two = read_data[11];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done  <= 1'b0;
      read_count <= 3'd0;
    end else begin
      read_done <= lzc_copy_grant;
      if ((enc_move_s1 && enc_copy_s1) != lit_pop) begin
        read_count <= lit_pop ? read_count - 3'd1 : read_count + 3'd1;
      end
    end
  end

  // swap record: stream start, token and first byte after the length bytes, in payload bytes
  always @(posedge clk) begin
    if (enc_stream_fire && (enc_stream == {POS_W{1'b0}})) begin
      enc_stream_at <= enc_bytes_now;
    end
    if (enc_fire && (enc_phase == PH_HEAD)) begin
      enc_head_at <= enc_bytes_now;
    end
    if (enc_rec) begin
      lzc_rec_data <= {
        enc_bytes_now + {13'd0, enc_head_count},
        (enc_phase == PH_HEAD) ? enc_bytes_now : enc_head_at,
        enc_stream_at
      };
    end
  end

  always @(posedge clk) begin
    if (enc_go) begin
      enc_piece_s1 <= {
        lzc_seq_valid && enc_entry_done && enc_final_part,
        enc_tail_count,
        enc_tail,
        enc_lit_count,
        (enc_inline || enc_fill) ? 5'd0 : enc_lit_pos_in[4:0],
        enc_head_count,
        enc_head
      };
      enc_lit_row_s1 <= enc_lit_pos_in[15:5];
      enc_lit_two_s1 <= ({1'b0, enc_lit_pos_in[4:0]} + enc_lit_count) > 6'd32;
      enc_inline_s1 <= enc_inline;
      enc_fill_s1 <= enc_fill;
      enc_inline_data_s1 <= enc_inline_data;
      enc_extra_s1 <= enc_second;
      enc_extra_count_s1 <= enc_extra_count;
    end
    if (enc_move_s1) begin
      enc_piece_s2 <= {
        enc_piece_s1[PIECE_S1_W-1],
        {1'b0, enc_tail_count_s1} + {2'd0, enc_extra_count_s1},
        {{EXTRA_BYTES * 8{1'b0}}, enc_tail_s1} |
            ({{TAIL_BYTES * 8{1'b0}}, enc_extra_s1} << {enc_tail_count_s1, 3'b000}),
        enc_piece_s1[HEAD_BYTES*8+15-1:0]
      };
      enc_copy_s2 <= enc_copy_s1;
      enc_fill_s2 <= enc_fill_s1;
      enc_inline_data_s2 <= enc_inline_data_s1;
    end
  end

  // s2, pieces queue with their inline literals
  wire            piece_fifo_valid;
  wire            piece_fifo_ready;
  wire [PF_W-1:0] piece_fifo_data;
  wire            piece_out_valid;
  wire            piece_out_ready;
  wire [PF_W-1:0] piece_out_data;

  // s1 moves only with room for its piece
  // verilator lint_off PINCONNECTEMPTY
  en_fifo #(
      .WIDTH(PF_W),
      .DEPTH(PF_DEPTH)
  ) u_piece_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_valid_s2),
      .in_ready (),
      .in_data  ({enc_fill_s2, enc_copy_s2, enc_inline_data_s2, enc_piece_s2}),
      .out_valid(piece_fifo_valid),
      .out_ready(piece_fifo_ready),
      .out_data (piece_fifo_data),
      .count    (piece_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // the fifo read multiplexer would otherwise drive the chunk shifters in the same cycle
  en_pipe #(
      .WIDTH(PF_W)
  ) u_piece_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (piece_fifo_valid),
      .in_ready (piece_fifo_ready),
      .in_data  (piece_fifo_data),
      .out_valid(piece_out_valid),
      .out_ready(piece_out_ready),
      .out_data (piece_out_data)
  );

  // s3, chunk assembly
  wire [HEAD_BYTES*8-1:0] enc_head_s3 = piece_out_data[0+:HEAD_BYTES*8];
  wire [3:0] enc_head_count_s3 = piece_out_data[HEAD_BYTES*8+:4];
  wire [4:0] enc_lit_shift_s3 = piece_out_data[HEAD_BYTES*8+4+:5];
  wire [5:0] enc_lit_count_s3 = piece_out_data[HEAD_BYTES*8+9+:6];
  wire [END_BYTES*8-1:0] enc_tail_s3 = piece_out_data[HEAD_BYTES*8+15+:END_BYTES*8];
  wire [4:0] enc_tail_count_s3 = piece_out_data[HEAD_BYTES*8+15+END_BYTES*8+:5];
  wire enc_end_s3 = piece_out_data[PIECE_W-1];
  wire enc_copy_s3 = piece_out_data[PF_W-2];
  wire enc_fill_s3 = piece_out_data[PF_W-1];
  wire [511:0] enc_rows_s3 = enc_copy_s3 ? lit_data :
      (enc_fill_s3 ? {512{1'b1}} : {448'd0, piece_out_data[PIECE_W+:64]});
  wire [511:0] enc_lit_all_s3 = enc_rows_s3 >> {enc_lit_shift_s3, 3'b000};
  reg [LIT_BYTES*8-1:0] enc_lit_s3;
  reg [CHUNK_BYTES*8-1:0] enc_chunk_s3;
  wire [5:0] enc_count_s3 = {2'd0, enc_head_count_s3} + enc_lit_count_s3 +
      {1'b0, enc_tail_count_s3};

  always @(*) begin
    for (i = 0; i < LIT_BYTES; i = i + 1) begin
      enc_lit_s3[i*8+:8] = (i < enc_lit_count_s3) ? enc_lit_all_s3[i*8+:8] : 8'd0;
    end
    enc_chunk_s3 = {{(CHUNK_BYTES - HEAD_BYTES) * 8{1'b0}}, enc_head_s3} |
        ({{(CHUNK_BYTES - LIT_BYTES) * 8{1'b0}}, enc_lit_s3} << {enc_head_count_s3, 3'b000}) |
        ({{(CHUNK_BYTES - END_BYTES) * 8{1'b0}}, enc_tail_s3} <<
         {({3'd0, enc_head_count_s3} + {1'b0, enc_lit_count_s3}), 3'b000});
  end

  reg enc_valid_s4;
  reg [CHUNK_BYTES*8-1:0] enc_chunk_s4;
  reg [5:0] enc_count_s4;
  reg enc_end_s4;

  // packer, one packet per block
  wire pack_in_ready;
  wire pack_out_valid;
  wire pack_out_ready;
  wire [255:0] pack_out_data;
  wire [5:0] pack_out_bytes;
  wire pack_out_last;
  reg [11:0] pack_rows;
  reg [16:0] pack_total;

  en_pack #(
      .IN_BYTES (CHUNK_BYTES),
      .OUT_BYTES(32)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_valid_s4),
      .in_ready (pack_in_ready),
      .in_data  (enc_chunk_s4),
      .in_bytes (enc_count_s4),
      .in_last  (enc_end_s4),
      .out_valid(pack_out_valid),
      .out_ready(pack_out_ready),
      .out_data (pack_out_data),
      .out_bytes(pack_out_bytes),
      .out_last (pack_out_last)
  );

  // words from byte N on, and an empty closing word, are not written
  wire pack_take = enc_valid_s4 && pack_in_ready;
  wire pack_empty = (pack_out_bytes == 6'd0);
  wire pack_drop = ({pack_rows, 5'd0} >= lzc_len) || pack_empty;
  wire pack_word_done = pack_out_valid && pack_out_ready;

  assign piece_out_ready = (!enc_valid_s4 || pack_take) &&
      !(piece_out_valid && enc_copy_s3 && !lit_valid);
  assign lit_pop = piece_out_valid && piece_out_ready && enc_copy_s3;
  assign pack_out_ready = pack_drop || lzc_row_ready;
  assign lzc_row_valid = pack_out_valid && !pack_drop;
  assign lzc_row_data = pack_out_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_valid_s4  <= 1'b0;
      pack_rows     <= 12'd0;
      pack_total    <= 17'd0;
      lzc_enc_done  <= 1'b0;
      lzc_enc_total <= 17'd0;
    end else if (lzc_start) begin
      enc_valid_s4 <= 1'b0;
      pack_rows    <= 12'd0;
      pack_total   <= 17'd0;
      lzc_enc_done <= 1'b0;
    end else begin
      lzc_enc_done <= 1'b0;
      if (piece_out_valid && piece_out_ready) begin
        enc_valid_s4 <= 1'b1;
      end else if (pack_take) begin
        enc_valid_s4 <= 1'b0;
      end
      if (pack_take) begin
        pack_total <= pack_total + {11'd0, enc_count_s4};
      end
      if (pack_word_done && !pack_empty) begin
        pack_rows <= pack_rows + 12'd1;
      end
      if (pack_word_done && pack_out_last) begin
        lzc_enc_done  <= 1'b1;
        lzc_enc_total <= enc_skip ? lzc_len : pack_total;
      end
    end
  end

  always @(posedge clk) begin
    if (piece_out_valid && piece_out_ready) begin
      enc_chunk_s4 <= enc_chunk_s3;
      enc_count_s4 <= enc_count_s3;
      enc_end_s4   <= enc_end_s3;
    end
  end

endmodule
