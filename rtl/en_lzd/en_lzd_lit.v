module en_lzd_lit (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         run_valid,
    output wire         run_ready,
    input  wire [ 68:0] run_data,
    input  wire [ 11:0] in_words,
    output wire [  3:0] ext_word,
    input  wire [511:0] ext_data,
    output wire         ext_need,
    output wire [ 11:0] ext_need_word,
    input  wire [ 11:0] lit_rd_word,
    output wire [511:0] lit_win,
    output wire [ 16:0] lit_avail,
    input  wire         lit_discard,
    output wire         lit_closed
);

  localparam integer RING = 8;
  localparam integer RING_W = 3;
  localparam [16:0] CHUNK = 17'd32;
  localparam [16:0] LIT_ROOM = 17'd192;

  // run entry fields
  localparam integer RUN_POS_A = 0;
  localparam integer RUN_LEN_A = 17;
  localparam integer RUN_POS_B = 34;
  localparam integer RUN_LEN_B = 51;
  localparam integer RUN_LAST = 68;

  // run queue
  wire        rq_valid;
  wire        rq_ready;
  wire [68:0] rq_data;
  // verilator lint_off UNUSEDSIGNAL
  // the run queue is read as it fills, its count is not needed
  wire [ 2:0] rq_count;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(69),
      .DEPTH(4)
  ) u_run_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (run_valid),
      .in_ready (run_ready),
      .in_data  (run_data),
      .out_valid(rq_valid),
      .out_ready(rq_ready),
      .out_data (rq_data),
      .count    (rq_count)
  );

  wire [16:0] rq_pos_a = rq_data[RUN_POS_A+:17];
  wire [16:0] rq_len_a = rq_data[RUN_LEN_A+:17];
  wire [16:0] rq_pos_b = rq_data[RUN_POS_B+:17];
  wire [16:0] rq_len_b = rq_data[RUN_LEN_B+:17];
  wire rq_last = rq_data[RUN_LAST];
  wire rq_has_a = (rq_len_a != 17'd0);

  // the parser fills both runs of an entry only where they lie within two input words and hold
  // 32 bytes at most, so such a pair always leaves as one chunk
  wire rq_has_b = (rq_len_b != 17'd0);

  // chunk issue
  reg x_valid;
  reg [16:0] x_pos;
  reg [16:0] x_rem;
  reg x_last;
  reg [16:0] x_next_pos;
  reg [16:0] x_next_len;
  reg x_pair;
  reg x2_valid;
  reg [511:0] x2_data;
  reg [5:0] x2_delta;
  reg [5:0] x2_delta_b;
  reg [6:0] x2_split;
  reg [16:0] x2_dest;
  reg [5:0] x2_bytes;
  reg [16:0] lr_avail;
  reg [16:0] lr_done;
  reg lr_closed;

  // the chunk in flight is counted as a whole word, so a chunk is issued only with 64 bytes free
  wire [16:0] lr_held = lr_avail - {lit_rd_word, 5'd0};
  wire lr_room = lit_discard || (lr_held <= LIT_ROOM);
  wire x_big = !x_pair && (x_rem > CHUNK);
  wire [16:0] x_chunk = x_pair ? x_rem + x_next_len : x_big ? CHUNK : x_rem;
  // verilator lint_off UNUSEDSIGNAL
  wire [16:0] x_end = x_pair ? x_next_pos + x_next_len - 17'd1 : x_pos + x_chunk - 17'd1;
  // verilator lint_on UNUSEDSIGNAL
  wire [11:0] x_end_word = x_end[16:5];
  wire x_words = (x_chunk == 17'd0) || (x_end_word < in_words);
  wire x_go = x_valid && lr_room && x_words;
  wire x_finish = x_go && !x_big;
  wire [16:0] x_dest = lr_avail;
  wire [5:0] x_gap_b = x_next_pos[5:0] - {x_pos[5], 5'd0};

  wire x_cur = x_valid && (x_rem != 17'd0);
  wire rq_any = rq_valid && (rq_has_a || rq_has_b);

  assign rq_ready = !x_valid || x_finish;
  assign ext_word = x_pos[8:5];
  assign ext_need = x_cur || rq_any;
  assign ext_need_word = x_cur ? x_pos[16:5] : rq_has_a ? rq_pos_a[16:5] : rq_pos_b[16:5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid   <= 1'b0;
      x2_valid  <= 1'b0;
      lr_avail  <= 17'd0;
      lr_done   <= 17'd0;
      lr_closed <= 1'b0;
    end else if (start) begin
      x_valid   <= 1'b0;
      x2_valid  <= 1'b0;
      lr_avail  <= 17'd0;
      lr_done   <= 17'd0;
      lr_closed <= 1'b0;
    end else begin
      if (rq_valid && rq_ready) begin
        x_valid <= 1'b1;
      end else if (x_finish) begin
        x_valid <= 1'b0;
      end
      x2_valid <= x_go && (x_chunk != 17'd0) && !lit_discard;
      if (x_go) begin
        lr_avail <= lr_avail + x_chunk;
      end
      if (x2_valid) begin
        lr_done <= x2_dest + {11'd0, x2_bytes};
      end
      if (x_finish && x_last) begin
        lr_closed <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_pos      <= 17'd0;
      x_rem      <= 17'd0;
      x_next_pos <= 17'd0;
      x_next_len <= 17'd0;
      x_pair     <= 1'b0;
      x_last     <= 1'b0;
    end else if (rq_valid && rq_ready) begin
      x_pos      <= rq_has_a ? rq_pos_a : rq_pos_b;
      x_rem      <= rq_has_a ? rq_len_a : rq_len_b;
      x_next_pos <= rq_pos_b;
      x_next_len <= rq_len_b;
      x_pair     <= rq_has_a && rq_has_b;
      x_last     <= rq_last;
    end else if (x_go) begin
      x_pos <= x_pos + x_chunk;
      x_rem <= x_rem - x_chunk;
    end
  end

  always @(posedge clk) begin
    if (x_go) begin
      x2_data  <= ext_data;
      x2_delta   <= {1'b0, x_pos[4:0]} - {1'b0, x_dest[4:0]};
      x2_delta_b <= x_gap_b - {1'b0, x_dest[4:0]} - x_rem[5:0];
      x2_split   <= x_pair ? {2'b00, x_dest[4:0]} + {1'b0, x_rem[5:0]} : 7'd127;
      x2_dest    <= x_dest;
      x2_bytes <= x_chunk[5:0];
    end
  end

  // append to the literal ring at its fill point
  reg [255:0] lr_ring[0:RING-1];
  wire [1023:0] x2_twice = {x2_data, x2_data};
  wire [511:0] x2_rot_a = x2_twice[{1'b0, x2_delta, 3'b000}+:512];
  wire [511:0] x2_rot_b = x2_twice[{1'b0, x2_delta_b, 3'b000}+:512];
  reg [511:0] x2_rot;

  integer part;
  always @(*) begin
    for (part = 0; part < 64; part = part + 1) begin
      x2_rot[part*8+:8] = (part[6:0] < x2_split) ? x2_rot_a[part*8+:8] : x2_rot_b[part*8+:8];
    end
  end
  wire [RING_W-1:0] x2_lo = x2_dest[RING_W+4:5];
  wire [RING_W-1:0] x2_hi = x2_lo + 1'b1;
  wire [6:0] x2_first = {2'b00, x2_dest[4:0]};
  wire [6:0] x2_stop = x2_first + {1'b0, x2_bytes};

  integer lane;
  always @(posedge clk) begin
    if (x2_valid) begin
      for (lane = 0; lane < 64; lane = lane + 1) begin
        if (lane[6:0] >= x2_first && lane[6:0] < x2_stop) begin
          if (lane < 32) begin
            lr_ring[x2_lo][lane*8+:8] <= x2_rot[lane*8+:8];
          end else begin
            lr_ring[x2_hi][(lane-32)*8+:8] <= x2_rot[lane*8+:8];
          end
        end
      end
    end
  end

  assign lit_avail  = lr_done;
  assign lit_closed = lr_closed;

  wire [RING_W-1:0] lr_rd_lo = lit_rd_word[RING_W-1:0];
  wire [RING_W-1:0] lr_rd_hi = lr_rd_lo + 1'b1;

  assign lit_win = {lr_ring[lr_rd_hi], lr_ring[lr_rd_lo]};

endmodule
