module en_lzc_out (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lzc_row_valid,
    input  wire [255:0] lzc_row_data,
    output wire         lzc_row_ready,
    input  wire         lzc_fin_valid,
    input  wire [  3:0] lzc_fin_job,
    input  wire [  2:0] lzc_fin_tag,
    input  wire [ 16:0] lzc_fin_slen,
    input  wire         lzc_fin_raw,
    input  wire [ 31:0] lzc_fin_crc,
    output wire         lzc_fin_room,
    output wire         lzc_raw_full,
    output wire         lzc_raw_sending,
    output wire [  1:0] lzc_raw_count,
    output wire [ 11:0] lzc_raw_next,
    output wire         lzc_raw_req,
    output wire [ 10:0] lzc_raw_row,
    input  wire         lzc_raw_grant,
    input  wire [255:0] lzc_raw_data,
    input  wire         lzc_rec_valid,
    input  wire [ 50:0] lzc_rec_data,
    output wire         lzc_rec_room,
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

  localparam integer MACROS = 8;
  localparam integer PTR_W = 12;
  localparam integer ROW_W = 11;
  localparam integer INFO_JOB = 0;
  localparam integer INFO_TAG = 4;
  localparam integer INFO_SLEN = 7;
  localparam integer INFO_RAW = 24;
  localparam integer INFO_CRC = 25;
  localparam integer INFO_ROW = 57;
  localparam integer INFO_RECS = INFO_ROW + ROW_W;
  localparam integer REC_DEPTH = 16;
  localparam integer REC_PTR_W = 5;
  localparam integer INFO_W = INFO_RECS + REC_PTR_W;
  localparam integer LEN_W = 17;
  localparam [REC_PTR_W-1:0] REC_LIMIT = 5'd14;
  localparam [1:0] RD_NORM = 2'd0;
  localparam [1:0] RD_HEAD = 2'd1;
  localparam [1:0] RD_LIT = 2'd2;
  localparam integer INFO_DEPTH = 4;
  localparam integer WORD_DEPTH = 4;
  localparam [2:0] INFO_FULL = 3'd4;
  localparam [3:0] WORD_LIMIT = 4'd3;

  // ring pointers
  reg     [ PTR_W-1:0] out_wr_ptr;
  reg     [ PTR_W-1:0] out_free_ptr;
  reg     [ PTR_W-1:0] out_blk_ptr;
  reg     [       1:0] out_raw_held;
  wire    [ PTR_W-1:0] out_used = out_wr_ptr - out_free_ptr;

  // swap records of streamed literal runs, dropped again when their block goes raw
  reg  [3*LEN_W-1:0] rec_mem[0:REC_DEPTH-1];
  reg  [REC_PTR_W-1:0] rec_wr_ptr;
  reg  [REC_PTR_W-1:0] rec_blk_ptr;
  reg  [REC_PTR_W-1:0] rec_rd_ptr;
  wire [REC_PTR_W-1:0] rec_used = rec_wr_ptr - rec_rd_ptr;
  wire [REC_PTR_W-1:0] rec_block = rec_wr_ptr - rec_blk_ptr;

  // one record may still be on its way from the encoder
  assign lzc_rec_room = (rec_used < REC_LIMIT);

  always @(posedge clk) begin
    if (lzc_rec_valid) begin
      rec_mem[rec_wr_ptr[3:0]] <= lzc_rec_data;
    end
  end

  // finished blocks
  wire                 info_out_valid;
  wire                 info_out_ready;
  wire    [INFO_W-1:0] info_out_data;
  wire    [       2:0] info_count;

  // a block starts only with room for its entry
  // verilator lint_off PINCONNECTEMPTY
  en_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lzc_fin_valid),
      .in_ready(),
      .in_data({
        rec_block,
        out_blk_ptr[ROW_W-1:0],
        lzc_fin_crc,
        lzc_fin_raw,
        lzc_fin_slen,
        lzc_fin_tag,
        lzc_fin_job
      }),
      .out_valid(info_out_valid),
      .out_ready(info_out_ready),
      .out_data(info_out_data),
      .count(info_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign lzc_fin_room = (info_count != INFO_FULL);

  wire [      3:0] info_job = info_out_data[INFO_JOB+:4];
  wire [      2:0] info_tag = info_out_data[INFO_TAG+:3];
  wire [     16:0] info_slen = info_out_data[INFO_SLEN+:17];
  wire             info_raw = info_out_data[INFO_RAW];
  wire [     31:0] info_crc = info_out_data[INFO_CRC+:32];
  wire [ROW_W-1:0] info_row = info_out_data[INFO_ROW+:ROW_W];
  wire [REC_PTR_W-1:0] info_recs = info_out_data[INFO_RECS+:REC_PTR_W];
  wire [     11:0] info_words = info_slen[16:5] + {11'd0, info_slen[4:0] != 5'd0};

  // block output, info first then the pieces
  // a compressed block is read in payload order, which differs from the written order where a
  // literal run was streamed ahead of its token: the token and length bytes [c, d) go before the
  // streamed literals [b, c)
  reg              out_sending;
  reg              out_busy;
  reg  [     11:0] out_word;
  reg  [      1:0] rd_state;
  reg  [LEN_W-1:0] rd_pos;
  reg  [LEN_W-1:0] rd_rest;
  reg  [     11:0] rd_words;
  reg              rd_ended;
  reg  [3*LEN_W-1:0] rd_rec;
  reg  [REC_PTR_W-1:0] rd_left;
  reg  [ PTR_W-1:0] rd_base;
  wire [      2:0] piece_count;
  wire [      2:0] word_count;
  reg              out_inflight;
  reg              out_inflight_last;
  reg  [      5:0] out_inflight_bytes;
  reg  [      4:0] out_inflight_shift;
  reg              out_inflight_raw;
  reg  [      2:0] out_inflight_macro;

  wire [REC_PTR_W-1:0] rec_rd_next = rec_rd_ptr + 1'b1;
  wire [LEN_W-1:0] rd_rec_b = rd_rec[0+:LEN_W];
  wire [LEN_W-1:0] rd_rec_c = rd_rec[LEN_W+:LEN_W];
  wire [LEN_W-1:0] rd_rec_d = rd_rec[2*LEN_W+:LEN_W];
  wire rd_more = (rd_left != {REC_PTR_W{1'b0}});
  reg [LEN_W-1:0] rd_seg_end;

  always @(*) begin
    case (rd_state)
      RD_HEAD: rd_seg_end = rd_rec_d;
      RD_LIT: rd_seg_end = rd_rec_c;
      default: rd_seg_end = rd_more ? rd_rec_b : info_slen;
    endcase
  end

  wire [LEN_W-1:0] rd_avail = rd_seg_end - rd_pos;
  wire [      5:0] rd_row_room = 6'd32 - {1'b0, rd_pos[4:0]};
  wire [      5:0] rd_bytes = (rd_avail > {11'd0, rd_row_room}) ? rd_row_room : rd_avail[5:0];
  wire             rd_empty = (rd_avail == {LEN_W{1'b0}});
  wire             rd_seg_last = rd_empty || (rd_avail == {11'd0, rd_bytes});
  wire             rd_block_last = (rd_rest == {11'd0, rd_bytes});

  wire             out_room = ({1'b0, piece_count} + {3'd0, out_inflight}) < WORD_LIMIT;
  wire             out_raw_last = (out_word + 12'd1 == info_words);
  wire [ROW_W-1:0] out_ring_row = info_row + rd_pos[15:5];
  wire             out_want = out_sending && out_room;
  wire             out_ring_read = out_want && !info_raw && !rd_empty;
  wire             out_raw_issue = out_want && info_raw && lzc_raw_grant;
  wire             out_issue = out_ring_read || out_raw_issue;
  wire             out_issue_last = info_raw ? out_raw_last : rd_block_last;

  // the next binfo waits until the previous payload has left
  assign binfo_valid     = info_out_valid && !out_sending && !out_busy && (word_count == 3'd0);
  assign binfo_job       = info_job;
  assign binfo_tag       = info_tag;
  assign binfo_slen      = info_slen;
  assign binfo_raw       = info_raw;
  assign binfo_crc       = info_crc;
  assign info_out_ready  = out_issue && out_issue_last;
  assign lzc_raw_req     = out_want && info_raw;
  assign lzc_raw_row     = out_word[ROW_W-1:0];
  assign lzc_raw_count   = out_raw_held;
  assign lzc_raw_full    = (out_raw_held == 2'd2);
  assign lzc_raw_sending = out_sending && info_raw;

  // rows below this one are no longer needed by the oldest raw block still held
  assign lzc_raw_next    = (out_sending && info_raw) ? out_word : 12'd0;

  // ring writes wait for space and for the macro the output reads
  wire out_wr_conflict = out_ring_read && (out_ring_row[2:0] == out_wr_ptr[2:0]);
  assign lzc_row_ready = !out_used[PTR_W-1] && !out_wr_conflict;
  wire out_write = lzc_row_valid && lzc_row_ready;

  // rows below the lowest one still to be read go back to the ring
  wire [     11:0] rd_keep = (rd_state == RD_HEAD) ? rd_rec_b[16:5] : rd_pos[16:5];
  wire out_block_end = out_ring_read && rd_block_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr        <= {PTR_W{1'b0}};
      out_free_ptr      <= {PTR_W{1'b0}};
      out_blk_ptr       <= {PTR_W{1'b0}};
      out_sending       <= 1'b0;
      out_word          <= 12'd0;
      out_inflight      <= 1'b0;
      out_inflight_last <= 1'b0;
      out_inflight_raw  <= 1'b0;
      out_raw_held      <= 2'd0;
      rec_wr_ptr        <= {REC_PTR_W{1'b0}};
      rec_blk_ptr       <= {REC_PTR_W{1'b0}};
      rec_rd_ptr        <= {REC_PTR_W{1'b0}};
      rd_state          <= RD_NORM;
      rd_pos            <= {LEN_W{1'b0}};
      rd_rest           <= {LEN_W{1'b0}};
      rd_words          <= 12'd0;
      rd_ended          <= 1'b0;
      rd_left           <= {REC_PTR_W{1'b0}};
      rd_base           <= {PTR_W{1'b0}};
    end else begin
      if ((lzc_fin_valid && lzc_fin_raw) && !(out_issue && out_issue_last && info_raw)) begin
        out_raw_held <= out_raw_held + 2'd1;
      end else if (!(lzc_fin_valid && lzc_fin_raw) && (out_issue && out_issue_last && info_raw)) begin
        out_raw_held <= out_raw_held - 2'd1;
      end
      if (lzc_fin_valid && lzc_fin_raw) begin
        out_wr_ptr <= out_blk_ptr;
      end else if (lzc_fin_valid) begin
        out_blk_ptr <= out_wr_ptr;
      end else if (out_write) begin
        out_wr_ptr <= out_wr_ptr + 1'b1;
      end

      // records
      if (lzc_fin_valid && lzc_fin_raw) begin
        rec_wr_ptr <= rec_blk_ptr;
      end else if (lzc_fin_valid) begin
        rec_blk_ptr <= rec_wr_ptr;
      end else if (lzc_rec_valid) begin
        rec_wr_ptr <= rec_wr_ptr + 1'b1;
      end

      if (binfo_valid && binfo_ready) begin
        out_sending <= 1'b1;
        out_word    <= 12'd0;
        rd_state    <= RD_NORM;
        rd_pos      <= {LEN_W{1'b0}};
        rd_rest     <= info_slen;
        rd_words    <= info_words;
        rd_left     <= info_recs;
        rd_base     <= out_free_ptr;
      end else if (out_sending && info_raw) begin
        if (out_raw_issue) begin
          out_word <= out_word + 12'd1;
          if (out_raw_last) begin
            out_sending <= 1'b0;
          end
        end
      end else if (out_sending && (out_ring_read || (out_want && rd_empty))) begin
        if (out_ring_read) begin
          rd_rest <= rd_rest - {11'd0, rd_bytes};
        end
        if (out_block_end) begin
          out_sending <= 1'b0;
        end
        if (!rd_seg_last) begin
          rd_pos <= rd_pos + {11'd0, rd_bytes};
        end else if (rd_state == RD_HEAD) begin
          rd_state <= RD_LIT;
          rd_pos   <= rd_rec_b;
        end else if (rd_state == RD_LIT) begin
          rd_state   <= RD_NORM;
          rd_pos     <= rd_rec_d;
          rd_left    <= rd_left - 1'b1;
          rec_rd_ptr <= rec_rd_next;
        end else if (rd_more) begin
          rd_state <= RD_HEAD;
          rd_pos   <= rd_rec_c;
        end else begin
          rd_pos <= rd_pos + {11'd0, rd_bytes};
        end
      end

      // the ring gets rows back a cycle late, which only delays a waiting packer write
      rd_ended <= out_block_end;
      if (rd_ended) begin
        out_free_ptr <= rd_base + rd_words;
      end else if (out_sending && !info_raw) begin
        out_free_ptr <= rd_base + rd_keep;
      end

      out_inflight      <= out_issue;
      out_inflight_last <= out_issue && out_issue_last;
      out_inflight_raw  <= info_raw;
    end
  end

  // the record at the read pointer, or the next one once it is passed
  wire rd_pop = out_sending && !info_raw && (out_ring_read || (out_want && rd_empty)) &&
      rd_seg_last && (rd_state == RD_LIT);

  always @(posedge clk) begin
    rd_rec <= rd_pop ? rec_mem[rec_rd_next[3:0]] : rec_mem[rec_rd_ptr[3:0]];
  end

  always @(posedge clk) begin
    if (out_issue) begin
      out_inflight_bytes <= info_raw ? ((out_raw_last && (info_slen[4:0] != 5'd0)) ?
          {1'b0, info_slen[4:0]} : 6'd32) : rd_bytes;
      out_inflight_shift <= info_raw ? 5'd0 : rd_pos[4:0];
      out_inflight_macro <= out_ring_row[2:0];
    end
  end

  // ring macros, row r in macro r mod 8
  wire [255:0] out_ram_rdata[0:MACROS-1];

  genvar mac;
  generate
    for (mac = 0; mac < MACROS; mac = mac + 1) begin : g_macro
      wire out_rd = out_ring_read && (out_ring_row[2:0] == mac);
      wire out_wr = out_write && (out_wr_ptr[2:0] == mac);
      wire [255:0] out_macro_rdata;
      assign out_ram_rdata[mac] = out_macro_rdata;
      en_ram_sp #(
          .WIDTH(256),
          .DEPTH(256),
          .HOLD (0)
      ) u_ram (
          .clk  (clk),
          .en   (out_rd || out_wr),
          .we   (!out_rd),
          .addr (out_rd ? out_ring_row[10:3] : out_wr_ptr[10:3]),
          .wdata(lzc_row_data),
          .rdata(out_macro_rdata)
      );
    end
  endgenerate

  // pieces, aligned to byte 0
  wire [255:0] out_row_data = out_inflight_raw ? lzc_raw_data : out_ram_rdata[out_inflight_macro];
  wire [255:0] out_piece_data = out_row_data >> {out_inflight_shift, 3'b000};

  wire         piece_out_valid;
  wire         piece_out_ready;
  wire [262:0] piece_out_data;

  // a read is issued only with room for its piece
  // verilator lint_off PINCONNECTEMPTY
  en_fifo #(
      .WIDTH(263),
      .DEPTH(WORD_DEPTH)
  ) u_piece_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_inflight),
      .in_ready (),
      .in_data  ({out_inflight_last, out_inflight_bytes, out_piece_data}),
      .out_valid(piece_out_valid),
      .out_ready(piece_out_ready),
      .out_data (piece_out_data),
      .count    (piece_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // words, the bytes past slen in the last word are zero
  wire         pack_out_valid;
  wire         pack_out_ready;
  wire [255:0] pack_out_data;
  wire         pack_out_last;
  wire         word_in_ready;

  // verilator lint_off PINCONNECTEMPTY
  en_pack #(
      .IN_BYTES (32),
      .OUT_BYTES(32)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (piece_out_valid),
      .in_ready (piece_out_ready),
      .in_data  (piece_out_data[255:0]),
      .in_bytes (piece_out_data[261:256]),
      .in_last  (piece_out_data[262]),
      .out_valid(pack_out_valid),
      .out_ready(pack_out_ready),
      .out_data (pack_out_data),
      .out_bytes(),
      .out_last (pack_out_last)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign pack_out_ready = word_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy <= 1'b0;
    end else if (binfo_valid && binfo_ready) begin
      out_busy <= 1'b1;
    end else if (pack_out_valid && pack_out_ready && pack_out_last) begin
      out_busy <= 1'b0;
    end
  end

  en_fifo #(
      .WIDTH(257),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pack_out_valid && word_in_ready),
      .in_ready (word_in_ready),
      .in_data  ({pack_out_last, pack_out_data}),
      .out_valid(bdat_valid),
      .out_ready(bdat_ready),
      .out_data ({bdat_last, bdat_data}),
      .count    (word_count)
  );

endmodule
