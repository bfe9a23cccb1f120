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
  localparam integer INFO_W = INFO_ROW + ROW_W;
  localparam integer INFO_DEPTH = 4;
  localparam integer WORD_DEPTH = 4;
  localparam [2:0] INFO_FULL = 3'd4;
  localparam [3:0] WORD_LIMIT = 4'd3;

  integer              i;

  // ring pointers
  reg     [ PTR_W-1:0] out_wr_ptr;
  reg     [ PTR_W-1:0] out_free_ptr;
  reg     [ PTR_W-1:0] out_blk_ptr;
  reg     [       1:0] out_raw_held;
  wire    [ PTR_W-1:0] out_used = out_wr_ptr - out_free_ptr;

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
        out_blk_ptr[ROW_W-1:0], lzc_fin_crc, lzc_fin_raw, lzc_fin_slen, lzc_fin_tag, lzc_fin_job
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
  wire [     11:0] info_words = info_slen[16:5] + {11'd0, info_slen[4:0] != 5'd0};

  // block output, info first then the words
  reg              out_sending;
  reg  [     11:0] out_word;
  wire [      2:0] word_count;
  reg              out_inflight;
  reg              out_inflight_last;
  reg  [      4:0] out_inflight_tail;
  reg              out_inflight_raw;
  reg  [      2:0] out_inflight_macro;
  wire             out_room = ({1'b0, word_count} + {3'd0, out_inflight}) < WORD_LIMIT;
  wire             out_last_word = (out_word + 12'd1 == info_words);
  wire [ROW_W-1:0] out_ring_row = info_row + out_word[ROW_W-1:0];
  wire             out_want = out_sending && out_room;
  wire             out_ring_read = out_want && !info_raw;
  wire             out_issue = out_ring_read || (out_want && info_raw && lzc_raw_grant);

  // the next binfo waits until the previous payload has left
  assign binfo_valid     = info_out_valid && !out_sending && !out_inflight && (word_count == 3'd0);
  assign binfo_job       = info_job;
  assign binfo_tag       = info_tag;
  assign binfo_slen      = info_slen;
  assign binfo_raw       = info_raw;
  assign binfo_crc       = info_crc;
  assign info_out_ready  = out_issue && out_last_word;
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
    end else begin
      if ((lzc_fin_valid && lzc_fin_raw) && !(out_issue && out_last_word && info_raw)) begin
        out_raw_held <= out_raw_held + 2'd1;
      end else if (!(lzc_fin_valid && lzc_fin_raw) && (out_issue && out_last_word && info_raw)) begin
        out_raw_held <= out_raw_held - 2'd1;
      end
      if (lzc_fin_valid && lzc_fin_raw) begin
        out_wr_ptr <= out_blk_ptr;
      end else if (lzc_fin_valid) begin
        out_blk_ptr <= out_wr_ptr;
      end else if (out_write) begin
        out_wr_ptr <= out_wr_ptr + 1'b1;
      end
      if (binfo_valid && binfo_ready) begin
        out_sending <= 1'b1;
        out_word    <= 12'd0;
      end else if (out_issue) begin
        out_word <= out_word + 12'd1;
        if (out_last_word) begin
          out_sending <= 1'b0;
        end
      end
      if (out_ring_read) begin
        out_free_ptr <= out_free_ptr + 1'b1;
      end
      out_inflight      <= out_issue;
      out_inflight_last <= out_issue && out_last_word;
      out_inflight_raw  <= info_raw;
    end
  end

  always @(posedge clk) begin
    if (out_issue) begin
      out_inflight_tail  <= info_slen[4:0];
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

  // words, the bytes past slen in the last word are zero
  reg [255:0] out_word_data;

  always @(*) begin
    out_word_data = out_inflight_raw ? lzc_raw_data : out_ram_rdata[out_inflight_macro];
    if (out_inflight_last && (out_inflight_tail != 5'd0)) begin
      for (i = 0; i < 32; i = i + 1) begin
        if (i >= out_inflight_tail) begin
          out_word_data[i*8+:8] = 8'd0;
        end
      end
    end
  end

  // a read is issued only with room for its word
  // verilator lint_off PINCONNECTEMPTY
  en_fifo #(
      .WIDTH(257),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_inflight),
      .in_ready (),
      .in_data  ({out_inflight_last, out_word_data}),
      .out_valid(bdat_valid),
      .out_ready(bdat_ready),
      .out_data ({bdat_last, bdat_data}),
      .count    (word_count)
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
