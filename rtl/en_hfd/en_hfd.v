module en_hfd #(
    parameter integer USER_W = 8
) (
    input clk,
    input rst_n,

    // de-striped objects
    input               in_valid,
    output              in_ready,
    input  [     255:0] in_data,
    input  [       5:0] in_bytes,
    input               in_last,
    input               in_decode,
    input  [USER_W-1:0] in_user,

    // objects with archive blocks decoded
    output              out_valid,
    input               out_ready,
    output [     255:0] out_data,
    output [       5:0] out_bytes,
    output              out_last,
    output [USER_W-1:0] out_user,
    output              out_bad,
    output [       3:0] out_rej,

    output [2:0] busy
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer BUF_DEPTH = 2048;
  localparam integer IN_W = 256 + 6 + 1 + 1 + USER_W;
  localparam integer OUT_W = 256 + 6 + 1 + USER_W + 1 + 4;
  localparam integer REPLAY_W = 256 + 6 + 1;
  localparam integer REPLAY_DEPTH = 4;
  localparam [3:0] REPLAY_ROOM = 4'd3;

  localparam [2:0] OE_IDLE = 3'd0;
  localparam [2:0] OE_START = 3'd1;
  localparam [2:0] OE_REPLAY = 3'd2;
  localparam [2:0] OE_HEAD = 3'd3;
  localparam [2:0] OE_DECODE = 3'd4;

  // input slice, so that in_ready leaves from a flop
  wire              word_valid;
  wire              word_ready;
  wire [     255:0] word_data;
  wire [       5:0] word_bytes;
  wire              word_last;
  wire              word_decode;
  wire [USER_W-1:0] word_user;

  en_pipe #(
      .WIDTH(IN_W)
  ) u_in_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({in_data, in_bytes, in_last, in_decode, in_user}),
      .out_valid(word_valid),
      .out_ready(word_ready),
      .out_data ({word_data, word_bytes, word_last, word_decode, word_user})
  );

  // framing
  wire              pass_valid;
  wire              pass_ready;
  wire [     255:0] pass_data;
  wire [       5:0] pass_bytes;
  wire              pass_last;
  wire [USER_W-1:0] pass_user;
  wire              blk_start;
  wire              blk_done;
  wire              blk_buf;
  wire [      63:0] blk_hdr;
  wire [USER_W-1:0] blk_user;
  wire              blk_obj_last;
  wire              blk_partial;
  wire [      16:0] blk_recv;
  wire              wr_valid;
  wire              wr_buf;
  wire [      10:0] wr_addr;
  wire [     255:0] wr_data;
  wire              filling;

  reg  [       1:0] hfd_buf_busy;
  reg  [       1:0] hfd_arc_count;

  en_hfd_frame #(
      .USER_W(USER_W)
  ) u_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (word_valid),
      .in_ready    (word_ready),
      .in_data     (word_data),
      .in_bytes    (word_bytes),
      .in_last     (word_last),
      .in_decode   (word_decode),
      .in_user     (word_user),
      .pass_valid  (pass_valid),
      .pass_ready  (pass_ready),
      .pass_data   (pass_data),
      .pass_bytes  (pass_bytes),
      .pass_last   (pass_last),
      .pass_user   (pass_user),
      .arc_idle    (hfd_arc_count == 2'd0),
      .buf_free    (~hfd_buf_busy),
      .blk_start   (blk_start),
      .blk_done    (blk_done),
      .blk_buf     (blk_buf),
      .blk_hdr     (blk_hdr),
      .blk_user    (blk_user),
      .blk_obj_last(blk_obj_last),
      .blk_partial (blk_partial),
      .blk_recv    (blk_recv),
      .wr_valid    (wr_valid),
      .wr_buf      (wr_buf),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .filling     (filling)
  );

  // block records, one per buffer
  reg  [       1:0] hfd_full;
  reg  [      63:0] hfd_rec_hdr      [0:1];
  reg  [USER_W-1:0] hfd_rec_user     [0:1];
  reg  [       1:0] hfd_rec_obj_last;
  reg  [       1:0] hfd_rec_partial;
  reg  [      16:0] hfd_rec_recv     [0:1];
  reg               hfd_desc_ptr;

  wire              desc_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hfd_full <= 2'b00;
      hfd_desc_ptr <= 1'b0;
      hfd_rec_obj_last <= 2'b00;
      hfd_rec_partial <= 2'b00;
    end else begin
      if (blk_done) begin
        hfd_full[blk_buf] <= 1'b1;
        hfd_rec_obj_last[blk_buf] <= blk_obj_last;
        hfd_rec_partial[blk_buf] <= blk_partial;
      end
      if (desc_take) begin
        hfd_full[hfd_desc_ptr] <= 1'b0;
        hfd_desc_ptr <= !hfd_desc_ptr;
      end
    end
  end

  always @(posedge clk) begin
    if (blk_done) begin
      hfd_rec_hdr[blk_buf]  <= blk_hdr;
      hfd_rec_user[blk_buf] <= blk_user;
      hfd_rec_recv[blk_buf] <= blk_recv;
    end
  end

  // descriptor checks and table load
  wire         desc_rd_en;
  wire         desc_rd_buf;
  wire [ 10:0] desc_rd_addr;
  wire         ld_valid;
  wire         ld_ready;
  wire [255:0] ld_data;
  wire         ld_last;
  wire [ 16:0] ld_lit_total;
  wire [ 16:0] ld_seq_total;
  wire         chk_valid;
  wire [  3:0] chk_rej;
  wire         pend_valid;
  wire         pend_take;
  wire         pend_loaded;
  wire [  3:0] pend_rej;
  wire [  3:0] pend_empty;
  wire         pend_raw;
  wire [ 16:0] pend_n;
  wire [ 31:0] pend_crc;
  wire [ 16:0] pend_lit;
  wire [ 16:0] pend_seq;
  wire [203:0] pend_off;
  wire [203:0] pend_len;
  wire [255:0] buf_rdata    [0:1];

  en_hfd_desc u_desc (
      .clk         (clk),
      .rst_n       (rst_n),
      .blk_valid   (hfd_full[hfd_desc_ptr]),
      .blk_buf     (hfd_desc_ptr),
      .blk_partial (hfd_rec_partial[hfd_desc_ptr]),
      .blk_slen    (hfd_rec_hdr[hfd_desc_ptr][16:0]),
      .blk_take    (desc_take),
      .rd_en       (desc_rd_en),
      .rd_buf      (desc_rd_buf),
      .rd_addr     (desc_rd_addr),
      .rd_data     (buf_rdata[desc_rd_buf]),
      .ld_valid    (ld_valid),
      .ld_ready    (ld_ready),
      .ld_data     (ld_data),
      .ld_last     (ld_last),
      .ld_lit_total(ld_lit_total),
      .ld_seq_total(ld_seq_total),
      .chk_valid   (chk_valid),
      .chk_rej     (chk_rej),
      .pend_valid  (pend_valid),
      .pend_take   (pend_take),
      .pend_loaded (pend_loaded),
      .pend_rej    (pend_rej),
      .pend_empty  (pend_empty),
      .pend_raw    (pend_raw),
      .pend_n      (pend_n),
      .pend_crc    (pend_crc),
      .pend_lit    (pend_lit),
      .pend_seq    (pend_seq),
      .pend_off    (pend_off),
      .pend_len    (pend_len)
  );

  // output engine state
  reg [2:0] hfd_oe_state;
  reg hfd_out_buf;
  reg [3:0] hfd_act_rej;
  reg [3:0] hfd_act_empty;
  reg hfd_act_raw;
  reg [16:0] hfd_act_n;
  reg [31:0] hfd_act_crc;
  reg [16:0] hfd_act_lit;
  reg [16:0] hfd_act_seq;
  reg [203:0] hfd_act_off;
  reg [203:0] hfd_act_len;
  reg [63:0] hfd_act_hdr;
  reg [USER_W-1:0] hfd_act_user;
  reg hfd_act_obj_last;
  reg hfd_head_sent;
  reg hfd_src_done;
  reg [3:0] hfd_src_rej;

  // replay of a block that leaves unchanged
  reg hfd_rp_head;
  reg [10:0] hfd_rp_addr;
  reg [16:0] hfd_rp_left;
  reg hfd_rp_read_s1;
  reg [5:0] hfd_rp_bytes_s1;
  reg hfd_rp_end_s1;

  // stream readers and decoders
  wire rd_start;
  wire read_done;
  wire read_en;
  wire [10:0] read_addr;
  wire [11:0] sin_valid;
  wire [11:0] sin_ready;
  wire [383:0] sin_data;
  wire [35:0] sin_bytes;
  wire [11:0] sin_last;
  wire [7:0] lit_valid;
  wire [7:0] lit_ready;
  wire [63:0] lit_sym;
  wire [3:0] seq_valid;
  wire [3:0] seq_ready;
  wire [31:0] seq_sym;
  wire flush;
  wire dec_valid;
  wire [3:0] dec_rej;
  wire st_valid = (hfd_oe_state == OE_START);
  wire st_ready;
  wire st_drop = (hfd_act_rej != EN_HFD_REJ_NONE) || (hfd_act_empty != EN_HFD_REJ_NONE);

  // block buffers
  wire replay_rd = (hfd_oe_state == OE_REPLAY) && !hfd_rp_head && (hfd_rp_left != 0);
  wire replay_room;
  wire rp_issue = replay_rd && replay_room;
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_buf
      wire fill_sel = wr_valid && (wr_buf == b);
      wire desc_sel = desc_rd_en && (desc_rd_buf == b);
      wire out_sel = (hfd_out_buf == b) && (rp_issue || read_en);
      wire ram_en = fill_sel || desc_sel || out_sel;
      wire [10:0] ram_addr = fill_sel ? wr_addr : (desc_sel ? desc_rd_addr :
          ((hfd_oe_state == OE_REPLAY) ? hfd_rp_addr : read_addr));

      en_ram_sp #(
          .WIDTH(256),
          .DEPTH(BUF_DEPTH),
          .HOLD (0)
      ) u_buf (
          .clk  (clk),
          .en   (ram_en),
          .we   (fill_sel),
          .addr (ram_addr),
          .wdata(wr_data),
          .rdata(buf_rdata[b])
      );
    end
  endgenerate

  wire [255:0] out_rdata = buf_rdata[hfd_out_buf];

  en_hfd_read u_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (rd_start && (hfd_act_empty == EN_HFD_REJ_NONE)),
      .start_off(hfd_act_off),
      .start_len(hfd_act_len),
      .done     (read_done),
      .rd_en    (read_en),
      .rd_addr  (read_addr),
      .rd_data  (out_rdata),
      .sin_valid(sin_valid),
      .sin_ready(sin_ready),
      .sin_data (sin_data),
      .sin_bytes(sin_bytes),
      .sin_last (sin_last)
  );

  en_hfd_dec u_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .ld_valid    (ld_valid),
      .ld_ready    (ld_ready),
      .ld_data     (ld_data),
      .ld_last     (ld_last),
      .ld_lit_total(ld_lit_total),
      .ld_seq_total(ld_seq_total),
      .chk_valid   (chk_valid),
      .chk_rej     (chk_rej),
      .st_valid    (st_valid),
      .st_ready    (st_ready),
      .st_drop     (st_drop),
      .sin_valid   (sin_valid),
      .sin_ready   (sin_ready),
      .sin_data    (sin_data),
      .sin_bytes   (sin_bytes),
      .sin_last    (sin_last),
      .lit_valid   (lit_valid),
      .lit_ready   (lit_ready),
      .lit_sym     (lit_sym),
      .seq_valid   (seq_valid),
      .seq_ready   (seq_ready),
      .seq_sym     (seq_sym),
      .flush       (flush),
      .dec_valid   (dec_valid),
      .dec_rej     (dec_rej)
  );

  // source form
  wire        src_valid;
  wire        src_ready;
  wire [95:0] src_data;
  wire [ 3:0] src_bytes;
  wire        src_last;
  wire [ 3:0] src_rej;
  wire        rebuild_busy;

  en_hfd_rebuild u_rebuild (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (rd_start),
      .start_raw (hfd_act_raw),
      .start_kind(hfd_act_empty),
      .start_n   (hfd_act_n),
      .start_crc (hfd_act_crc),
      .start_lit (hfd_act_lit),
      .start_seq (hfd_act_seq),
      .lit_valid (lit_valid),
      .lit_ready (lit_ready),
      .lit_sym   (lit_sym),
      .seq_valid (seq_valid),
      .seq_ready (seq_ready),
      .seq_sym   (seq_sym),
      .dec_valid (dec_valid),
      .dec_rej   (dec_rej),
      .flush     (flush),
      .src_valid (src_valid),
      .src_ready (src_ready),
      .src_data  (src_data),
      .src_bytes (src_bytes),
      .src_last  (src_last),
      .src_rej   (src_rej),
      .busy      (rebuild_busy)
  );

  // new header, then the source form, packed into full words
  wire [63:0] head_word = {
    hfd_act_hdr[63:32], hfd_act_raw, 1'b0, {(EN_BHDR_ARC - 17) {1'b0}}, hfd_act_n
  };
  wire head_push = (hfd_oe_state == OE_HEAD) && !hfd_head_sent;
  wire pack_in_valid = head_push || ((hfd_oe_state == OE_DECODE) && src_valid);
  wire pack_in_ready;
  wire [95:0] pack_in_data = head_push ? {32'd0, head_word} : src_data;
  wire [3:0] pack_in_bytes = head_push ? 4'd8 : src_bytes;
  wire pack_in_last = !head_push && src_last;
  wire pack_out_valid;
  wire pack_out_ready;
  wire [255:0] pack_out_data;
  wire [5:0] pack_out_bytes;
  wire pack_out_last;

  assign src_ready = (hfd_oe_state == OE_DECODE) && pack_in_ready;
  assign rd_start  = head_push && pack_in_ready;

  en_pack #(
      .IN_BYTES (12),
      .OUT_BYTES(32)
  ) u_out_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pack_in_valid),
      .in_ready (pack_in_ready),
      .in_data  (pack_in_data),
      .in_bytes (pack_in_bytes),
      .in_last  (pack_in_last),
      .out_valid(pack_out_valid),
      .out_ready(pack_out_ready),
      .out_data (pack_out_data),
      .out_bytes(pack_out_bytes),
      .out_last (pack_out_last)
  );

  // replay words
  wire                rp_fifo_valid;
  wire                rp_fifo_ready;
  wire [REPLAY_W-1:0] rp_fifo_data;
  wire [         2:0] rp_fifo_count;
  wire                rp_fifo_in_ready;
  wire                rp_head_push = (hfd_oe_state == OE_REPLAY) && hfd_rp_head;
  wire [         5:0] rp_take = (hfd_rp_left > 17'd32) ? 6'd32 : hfd_rp_left[5:0];

  assign replay_room = ({1'b0, rp_fifo_count} + {3'd0, hfd_rp_read_s1}) < REPLAY_ROOM;

  en_fifo #(
      .WIDTH(REPLAY_W),
      .DEPTH(REPLAY_DEPTH)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rp_head_push || hfd_rp_read_s1),
      .in_ready(rp_fifo_in_ready),
      .in_data  (rp_head_push ? {192'd0, hfd_act_hdr, 6'd8, 1'b0} :
                 {out_rdata, hfd_rp_bytes_s1, hfd_rp_end_s1}),
      .out_valid(rp_fifo_valid),
      .out_ready(rp_fifo_ready),
      .out_data(rp_fifo_data),
      .count(rp_fifo_count)
  );

  // output choice: an older pass word goes first
  wire              pipe_in_ready;
  wire              sel_pass = pass_valid;
  wire              sel_replay = !pass_valid && (hfd_oe_state == OE_REPLAY);
  wire              sel_pack = !pass_valid && !sel_replay;
  wire              rp_end = rp_fifo_data[0];
  reg               mux_valid;
  reg  [     255:0] mux_data;
  reg  [       5:0] mux_bytes;
  reg               mux_last;
  reg  [USER_W-1:0] mux_user;
  reg               mux_bad;
  reg  [       3:0] mux_rej;

  always @(*) begin
    mux_valid = 1'b0;
    mux_data  = pass_data;
    mux_bytes = pass_bytes;
    mux_last  = pass_last;
    mux_user  = pass_user;
    mux_bad   = 1'b0;
    mux_rej   = EN_HFD_REJ_NONE;
    if (sel_pass) begin
      mux_valid = 1'b1;
    end else if (sel_replay) begin
      mux_valid = rp_fifo_valid;
      mux_data  = rp_fifo_data[REPLAY_W-1:7];
      mux_bytes = rp_fifo_data[6:1];
      mux_last  = rp_end && hfd_act_obj_last;
      mux_user  = hfd_act_user;
      mux_bad   = rp_end && (hfd_act_rej != EN_HFD_REJ_NONE);
      mux_rej   = rp_end ? hfd_act_rej : EN_HFD_REJ_NONE;
    end else begin
      mux_valid = pack_out_valid;
      mux_data  = pack_out_data;
      mux_bytes = pack_out_bytes;
      mux_last  = pack_out_last && hfd_act_obj_last;
      mux_user  = hfd_act_user;
      mux_bad   = pack_out_last && (hfd_src_rej != EN_HFD_REJ_NONE);
      mux_rej   = pack_out_last ? hfd_src_rej : EN_HFD_REJ_NONE;
    end
  end

  assign pass_ready = sel_pass && pipe_in_ready;
  assign rp_fifo_ready = sel_replay && pipe_in_ready;
  assign pack_out_ready = sel_pack && pipe_in_ready;

  wire rp_block_end = rp_fifo_valid && rp_fifo_ready && rp_end;
  wire pack_block_end = pack_out_valid && pack_out_ready && pack_out_last;
  wire block_end = rp_block_end || pack_block_end;
  wire decode_end = (hfd_oe_state == OE_DECODE) && pack_block_end;

  en_pipe #(
      .WIDTH(OUT_W)
  ) u_out_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mux_valid),
      .in_ready (pipe_in_ready),
      .in_data  ({mux_data, mux_bytes, mux_last, mux_user, mux_bad, mux_rej}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data ({out_data, out_bytes, out_last, out_user, out_bad, out_rej})
  );

  // output engine
  wire release_buf = (decode_end || hfd_src_done) && read_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hfd_oe_state <= OE_IDLE;
      hfd_out_buf <= 1'b0;
      hfd_act_rej <= 4'd0;
      hfd_act_empty <= 4'd0;
      hfd_act_obj_last <= 1'b0;
      hfd_head_sent <= 1'b0;
      hfd_src_done <= 1'b0;
      hfd_rp_head <= 1'b0;
      hfd_rp_addr <= 11'd0;
      hfd_rp_left <= 17'd0;
      hfd_rp_read_s1 <= 1'b0;
      hfd_rp_end_s1 <= 1'b0;
      hfd_src_rej <= 4'd0;
      hfd_buf_busy <= 2'b00;
      hfd_arc_count <= 2'd0;
    end else begin
      hfd_rp_read_s1 <= rp_issue;
      hfd_rp_end_s1  <= rp_issue && (hfd_rp_left <= 17'd32);

      case ({
        blk_start, block_end
      })
        2'b10: hfd_arc_count <= hfd_arc_count + 2'd1;
        2'b01: hfd_arc_count <= hfd_arc_count - 2'd1;
        default: begin
        end
      endcase

      if (blk_start) begin
        hfd_buf_busy[wr_buf] <= 1'b1;
      end

      if (src_valid && src_ready && src_last) begin
        hfd_src_rej <= src_rej;
      end

      case (hfd_oe_state)
        OE_IDLE: begin
          if (pend_valid) begin
            hfd_act_rej <= pend_rej;
            hfd_act_empty <= pend_empty;
            hfd_act_obj_last <= hfd_rec_obj_last[hfd_out_buf];
            hfd_rp_head <= 1'b1;
            hfd_rp_addr <= 11'd0;
            hfd_rp_left <= hfd_rec_recv[hfd_out_buf];
            hfd_head_sent <= 1'b0;
            hfd_src_done <= 1'b0;
            if (pend_loaded) begin
              hfd_oe_state <= OE_START;
            end else begin
              hfd_oe_state <= OE_REPLAY;
            end
          end
        end
        OE_START: begin
          if (st_ready) begin
            hfd_oe_state <= (hfd_act_rej != EN_HFD_REJ_NONE) ? OE_REPLAY : OE_HEAD;
          end
        end
        OE_REPLAY: begin
          if (rp_head_push && rp_fifo_in_ready) begin
            hfd_rp_head <= 1'b0;
          end
          if (rp_issue) begin
            hfd_rp_addr <= hfd_rp_addr + 11'd1;
            hfd_rp_left <= hfd_rp_left - {11'd0, rp_take};
          end
          if (rp_block_end) begin
            hfd_oe_state <= OE_IDLE;
            hfd_out_buf <= !hfd_out_buf;
            hfd_buf_busy[hfd_out_buf] <= 1'b0;
          end
        end
        OE_HEAD: begin
          if (head_push && pack_in_ready) begin
            hfd_head_sent <= 1'b1;
            hfd_oe_state  <= OE_DECODE;
          end
        end
        default: begin
          if (decode_end) begin
            hfd_src_done <= 1'b1;
          end
          if (release_buf) begin
            hfd_oe_state <= OE_IDLE;
            hfd_out_buf <= !hfd_out_buf;
            hfd_buf_busy[hfd_out_buf] <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rp_issue) begin
      hfd_rp_bytes_s1 <= rp_take;
    end
    if (pend_take) begin
      hfd_act_raw <= pend_raw;
      hfd_act_n <= pend_n;
      hfd_act_crc <= pend_crc;
      hfd_act_lit <= pend_lit;
      hfd_act_seq <= pend_seq;
      hfd_act_off <= pend_off;
      hfd_act_len <= pend_len;
      hfd_act_hdr <= hfd_rec_hdr[hfd_out_buf];
      hfd_act_user <= hfd_rec_user[hfd_out_buf];
    end
  end

  assign pend_take = (hfd_oe_state == OE_IDLE) && pend_valid;

  assign busy = {
    out_valid || pass_valid || (hfd_oe_state != OE_IDLE),
    rebuild_busy || (hfd_oe_state == OE_DECODE),
    filling
  };

endmodule
