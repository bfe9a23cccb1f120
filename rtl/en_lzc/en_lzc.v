module en_lzc #(
    parameter integer IN_BEATS = 32
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         blk_valid,
    output wire         blk_ready,
    input  wire [  3:0] blk_job,
    input  wire [  2:0] blk_tag,
    input  wire [ 16:0] blk_len,
    input  wire         src_valid,
    input  wire [511:0] src_data,
    // verilator lint_off UNUSEDSIGNAL
    // the block length decides the windows, and the bound checker compares these with it
    input  wire [  6:0] src_bytes,
    input  wire         src_eop,
    input  wire         src_err,
    // verilator lint_on UNUSEDSIGNAL
    output wire         src_credit,
    output wire         binfo_valid,
    input  wire         binfo_ready,
    output wire [  3:0] binfo_job,
    output wire [  2:0] binfo_tag,
    output wire [ 16:0] binfo_slen,
    output wire         binfo_raw,
    output wire [ 31:0] binfo_crc,
    output wire         bdat_valid,
    input  wire         bdat_ready,
    output wire [255:0] bdat_data,
    output wire         bdat_last
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEQ_W = 209;
  localparam integer SEQ_DEPTH = 16;
  localparam [4:0] SEQ_LIMIT = 5'd15;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_FEED = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;

  // input beats
  wire                 in_out_valid;
  wire                 in_out_ready;
  wire [EN_AXI_DW-1:0] in_out_data;

  // en_dma sends no beat without credit, so in_ready is left open and the checker asserts it
  // verilator lint_off PINCONNECTEMPTY
  en_fifo #(
      .WIDTH(EN_AXI_DW),
      .DEPTH(IN_BEATS)
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (src_valid),
      .in_ready (),
      .in_data  (src_data),
      .out_valid(in_out_valid),
      .out_ready(in_out_ready),
      .out_data (in_out_data),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // the credit leaves from a register, a cycle after its beat
  reg lzc_credit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lzc_credit <= 1'b0;
    end else begin
      lzc_credit <= in_out_valid && in_out_ready;
    end
  end

  assign src_credit = lzc_credit;

  // block control
  reg [1:0] lzc_state;
  reg [EN_JOB_W-1:0] lzc_job;
  reg [EN_TAG_W-1:0] lzc_tag;
  reg [EN_BLOCK_W-1:0] lzc_len;
  reg [31:0] lzc_crc;
  wire lzc_stall;
  wire lzc_raw_full;
  wire lzc_raw_sending;
  wire [1:0] lzc_raw_count;
  wire [11:0] lzc_raw_next;
  wire lzc_hist_empty;
  reg lzc_cur_raw;
  wire lzc_fin_raw;
  wire lzc_fin_room;
  wire lzc_enc_done;
  wire [16:0] lzc_enc_total;
  wire lzc_start = blk_valid && blk_ready;

  // a raw block is sent from the history, so the next block starts once it is being sent and
  // writes a history row only after the raw copy has read past it
  // starting earlier would let en_split hand this engine a block that waits for en_merge to reach
  // the raw block, while another engine could take it at once
  wire lzc_hold_valid = lzc_raw_full || ((lzc_raw_count != 2'd0) && !lzc_cur_raw);
  wire lzc_raw_wait = (lzc_raw_count != 2'd0) && !((lzc_raw_count == 2'd1) && lzc_raw_sending);

  assign blk_ready = (lzc_state == ST_IDLE) && !lzc_raw_wait && lzc_fin_room && lzc_hist_empty;

  // feed, one window per cycle with the windows on either side
  reg feed_beat_valid;
  reg [EN_AXI_DW-1:0] feed_beat;
  reg [12:0] feed_index;
  reg [63:0] feed_prev;
  wire [2:0] feed_lane = feed_index[2:0];
  reg  [12:0] feed_last_index;
  reg  [ 3:0] feed_tail_bytes;
  wire [16:0] feed_rem = lzc_len - {1'b0, feed_index, 3'b000};
  wire feed_last = (feed_index == feed_last_index);
  wire [63:0] feed_cur = feed_beat[{feed_lane, 6'd0}+:64];
  wire [            63:0] feed_next = (feed_lane == 3'd7) ? in_out_data[63:0] :
      feed_beat[{feed_lane + 3'd1, 6'd0}+:64];
  wire feed_ready = feed_beat_valid && ((feed_lane != 3'd7) || feed_last || in_out_valid);
  wire feed_emit = (lzc_state == ST_FEED) && feed_ready && !lzc_stall;
  wire feed_done_beat = feed_emit && ((feed_lane == 3'd7) || feed_last);
  wire                    feed_load = (lzc_state == ST_FEED) && in_out_valid &&
      (!feed_beat_valid || (feed_done_beat && !feed_last));

  assign in_out_ready = feed_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lzc_state <= ST_IDLE;
      lzc_job   <= {EN_JOB_W{1'b0}};
      lzc_tag   <= {EN_TAG_W{1'b0}};
      lzc_len   <= {EN_BLOCK_W{1'b0}};
    end else if (lzc_start) begin
      lzc_state <= ST_FEED;
      lzc_job   <= blk_job;
      lzc_tag   <= blk_tag;
      lzc_len   <= blk_len;
    end else begin
      if (feed_emit && feed_last) begin
        lzc_state <= ST_WAIT;
      end
      if ((lzc_state == ST_WAIT) && lzc_enc_done) begin
        lzc_state <= ST_IDLE;
      end
    end
  end

  // the feed and the crc start over while the engine is idle, which keeps the block start off
  // their inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_beat_valid <= 1'b0;
      feed_index      <= 13'd0;
    end else if (lzc_state == ST_IDLE) begin
      feed_beat_valid <= 1'b0;
      feed_index      <= 13'd0;
    end else begin
      if (feed_load) begin
        feed_beat_valid <= 1'b1;
      end else if (feed_done_beat) begin
        feed_beat_valid <= 1'b0;
      end
      if (feed_emit) begin
        feed_index <= feed_index + 13'd1;
      end
    end
  end

  // last window and its byte count, from the block length
  always @(posedge clk) begin
    if (lzc_start) begin
      feed_last_index <= blk_len[15:3] - {12'd0, blk_len[2:0] == 3'd0};
      feed_tail_bytes <= (blk_len[2:0] == 3'd0) ? 4'd8 : {1'b0, blk_len[2:0]};
    end
  end

  always @(posedge clk) begin
    if (feed_load) begin
      feed_beat <= in_out_data;
    end
    if (lzc_state == ST_IDLE) begin
      feed_prev <= 64'd0;
    end else if (feed_emit) begin
      feed_prev <= feed_cur;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lzc_cur_raw <= 1'b0;
    end else if (lzc_start) begin
      lzc_cur_raw <= 1'b0;
    end else if (lzc_enc_done && lzc_fin_raw) begin
      lzc_cur_raw <= 1'b1;
    end
  end

  // crc of the block
  wire [31:0] lzc_crc_next;

  en_crc32c_8 u_crc (
      .crc_in (lzc_crc),
      .data   (feed_cur),
      .bytes  (feed_last ? feed_tail_bytes : 4'd8),
      .crc_out(lzc_crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lzc_crc <= 32'hFFFF_FFFF;
    end else if (lzc_state == ST_IDLE) begin
      lzc_crc <= 32'hFFFF_FFFF;
    end else if (feed_emit) begin
      lzc_crc <= lzc_crc_next;
    end
  end

  // s1
  reg         lzc_valid_s1;
  reg [ 12:0] lzc_index_s1;
  reg [ 16:0] lzc_rem_s1;
  reg [191:0] lzc_bytes_s1;
  reg         lzc_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lzc_valid_s1 <= 1'b0;
    end else if (lzc_start) begin
      lzc_valid_s1 <= 1'b0;
    end else if (!lzc_stall) begin
      lzc_valid_s1 <= feed_emit;
    end
  end

  always @(posedge clk) begin
    if (!lzc_stall) begin
      lzc_index_s1 <= feed_index;
      lzc_rem_s1   <= feed_rem;
      lzc_bytes_s1 <= {feed_next, feed_cur, feed_prev};
      lzc_last_s1  <= feed_last;
    end
  end

  // table, s2 to s5
  wire         lzc_valid_s5;
  wire [ 12:0] lzc_index_s5;
  wire [ 16:0] lzc_rem_s5;
  wire [191:0] lzc_bytes_s5;
  wire         lzc_last_s5;
  wire [ 15:0] lzc_chain_s5;

  en_lzc_table u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .lzc_stall   (lzc_stall),
      .lzc_start   (lzc_start),
      .lzc_valid_s1(lzc_valid_s1),
      .lzc_index_s1(lzc_index_s1),
      .lzc_rem_s1  (lzc_rem_s1),
      .lzc_bytes_s1(lzc_bytes_s1),
      .lzc_last_s1 (lzc_last_s1),
      .lzc_valid_s5(lzc_valid_s5),
      .lzc_index_s5(lzc_index_s5),
      .lzc_rem_s5  (lzc_rem_s5),
      .lzc_bytes_s5(lzc_bytes_s5),
      .lzc_last_s5 (lzc_last_s5),
      .lzc_chain_s5(lzc_chain_s5)
  );

  // history
  wire [ 15:0] lzc_base_s5 = {lzc_index_s5, 3'b000} - 16'd8 - lzc_chain_s5;
  wire         lzc_buf_stall;
  wire [511:0] lzc_rd_data_s6;
  wire         lzc_copy_req;
  wire [ 10:0] lzc_copy_row;
  wire         lzc_copy_two;
  wire         lzc_copy_grant;
  wire [511:0] lzc_copy_data;
  wire         lzc_raw_req;
  wire [ 10:0] lzc_raw_row;
  wire         lzc_raw_grant;
  wire [255:0] lzc_raw_data;

  en_lzc_hist u_hist (
      .clk            (clk),
      .rst_n          (rst_n),
      .lzc_start      (lzc_start),
      .lzc_stall      (lzc_stall),
      .lzc_buf_stall  (lzc_buf_stall),
      .lzc_hist_empty (lzc_hist_empty),
      .lzc_wr_valid   (feed_emit),
      .lzc_wr_lane    (feed_lane[1:0]),
      .lzc_wr_last    (feed_last),
      .lzc_wr_data    (feed_cur),
      .lzc_hold_valid (lzc_hold_valid),
      .lzc_hold_row   (lzc_raw_next),
      .lzc_rd_valid_s5(lzc_valid_s5 && (lzc_chain_s5 != 16'd0)),
      .lzc_rd_row_s5  (lzc_base_s5[15:5]),
      .lzc_rd_two_s5  (lzc_base_s5[4:0] > 5'd8),
      .lzc_rd_data_s6 (lzc_rd_data_s6),
      .lzc_copy_req   (lzc_copy_req),
      .lzc_copy_row   (lzc_copy_row),
      .lzc_copy_two   (lzc_copy_two),
      .lzc_copy_grant (lzc_copy_grant),
      .lzc_copy_data  (lzc_copy_data),
      .lzc_raw_req    (lzc_raw_req),
      .lzc_raw_row    (lzc_raw_row),
      .lzc_raw_old    (lzc_hold_valid),
      .lzc_raw_grant  (lzc_raw_grant),
      .lzc_raw_data   (lzc_raw_data)
  );

  // parse, s6 to s9
  wire             lzc_seq_valid_s9;
  wire [SEQ_W-1:0] lzc_seq_data_s9;
  wire             lzc_raw_known;
  wire [     15:0] lzc_run_start;
  wire [     15:0] lzc_run_end;

  en_lzc_parse u_parse (
      .clk             (clk),
      .rst_n           (rst_n),
      .lzc_stall       (lzc_stall),
      .lzc_start       (lzc_start),
      .lzc_len         (lzc_len),
      .lzc_valid_s5    (lzc_valid_s5),
      .lzc_index_s5    (lzc_index_s5),
      .lzc_rem_s5      (lzc_rem_s5),
      .lzc_bytes_s5    (lzc_bytes_s5),
      .lzc_last_s5     (lzc_last_s5),
      .lzc_chain_s5    (lzc_chain_s5),
      .lzc_shift_s5    (lzc_base_s5[4:0]),
      .lzc_rd_data_s6  (lzc_rd_data_s6),
      .lzc_seq_valid_s9(lzc_seq_valid_s9),
      .lzc_seq_data_s9 (lzc_seq_data_s9),
      .lzc_raw_known   (lzc_raw_known),
      .lzc_run_start   (lzc_run_start),
      .lzc_run_end     (lzc_run_end)
  );

  // sequences, with a stall while the fifo has room for one entry only
  wire             seq_out_valid;
  wire             seq_out_ready;
  wire [SEQ_W-1:0] seq_out_data;
  wire [      4:0] seq_count;
  reg              seq_stall;

  // the stall keeps a free entry for every push
  // verilator lint_off PINCONNECTEMPTY
  en_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(SEQ_DEPTH)
  ) u_seq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lzc_seq_valid_s9),
      .in_ready (),
      .in_data  (lzc_seq_data_s9),
      .out_valid(seq_out_valid),
      .out_ready(seq_out_ready),
      .out_data (seq_out_data),
      .count    (seq_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  always @(*) begin
    seq_stall = (seq_count >= SEQ_LIMIT);
  end

  assign lzc_stall = lzc_buf_stall || seq_stall;

  // the fifo read multiplexer would otherwise feed the piece builder in the same cycle
  wire             seq_enc_valid;
  wire             seq_enc_ready;
  wire [SEQ_W-1:0] seq_enc_data;

  en_pipe #(
      .WIDTH(SEQ_W)
  ) u_seq_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_out_valid),
      .in_ready (seq_out_ready),
      .in_data  (seq_out_data),
      .out_valid(seq_enc_valid),
      .out_ready(seq_enc_ready),
      .out_data (seq_enc_data)
  );

  // encoder
  wire         lzc_row_valid;
  wire [255:0] lzc_row_data;
  wire         lzc_row_ready;
  wire         lzc_rec_valid;
  wire [ 50:0] lzc_rec_data;
  wire         lzc_rec_room;

  en_lzc_enc u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .lzc_start     (lzc_start),
      .lzc_len       (lzc_len),
      .lzc_raw_known (lzc_raw_known),
      .lzc_run_start (lzc_run_start),
      .lzc_run_end   (lzc_run_end),
      .lzc_seq_valid (seq_enc_valid),
      .lzc_seq_data  (seq_enc_data),
      .lzc_seq_ready (seq_enc_ready),
      .lzc_copy_req  (lzc_copy_req),
      .lzc_copy_row  (lzc_copy_row),
      .lzc_copy_two  (lzc_copy_two),
      .lzc_copy_grant(lzc_copy_grant),
      .lzc_copy_data (lzc_copy_data),
      .lzc_row_valid (lzc_row_valid),
      .lzc_row_data  (lzc_row_data),
      .lzc_row_ready (lzc_row_ready),
      .lzc_enc_done  (lzc_enc_done),
      .lzc_enc_total (lzc_enc_total),
      .lzc_rec_valid (lzc_rec_valid),
      .lzc_rec_data  (lzc_rec_data),
      .lzc_rec_room  (lzc_rec_room)
  );

  // output buffer and block output
  assign lzc_fin_raw = (lzc_enc_total >= lzc_len);

  en_lzc_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .lzc_row_valid  (lzc_row_valid),
      .lzc_row_data   (lzc_row_data),
      .lzc_row_ready  (lzc_row_ready),
      .lzc_fin_valid  (lzc_enc_done),
      .lzc_fin_job    (lzc_job),
      .lzc_fin_tag    (lzc_tag),
      .lzc_fin_slen   (lzc_fin_raw ? lzc_len : lzc_enc_total),
      .lzc_fin_raw    (lzc_fin_raw),
      .lzc_fin_crc    (~lzc_crc),
      .lzc_fin_room   (lzc_fin_room),
      .lzc_raw_full   (lzc_raw_full),
      .lzc_raw_sending(lzc_raw_sending),
      .lzc_raw_count  (lzc_raw_count),
      .lzc_raw_next   (lzc_raw_next),
      .lzc_raw_req    (lzc_raw_req),
      .lzc_raw_row    (lzc_raw_row),
      .lzc_raw_grant  (lzc_raw_grant),
      .lzc_raw_data   (lzc_raw_data),
      .lzc_rec_valid  (lzc_rec_valid),
      .lzc_rec_data   (lzc_rec_data),
      .lzc_rec_room   (lzc_rec_room),
      .binfo_valid    (binfo_valid),
      .binfo_ready    (binfo_ready),
      .binfo_job      (binfo_job),
      .binfo_tag      (binfo_tag),
      .binfo_slen     (binfo_slen),
      .binfo_raw      (binfo_raw),
      .binfo_crc      (binfo_crc),
      .bdat_valid     (bdat_valid),
      .bdat_ready     (bdat_ready),
      .bdat_data      (bdat_data),
      .bdat_last      (bdat_last)
  );

endmodule
