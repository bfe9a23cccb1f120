module en_hfc_code (
    input clk,
    input rst_n,

    // block start
    input        blk_valid,
    output       blk_ready,
    input        blk_raw,
    input [16:0] blk_len,

    // payload
    input          fill_valid,
    output         fill_ready,
    input  [255:0] fill_data,
    input  [  5:0] fill_bytes,

    // code tables of the encoder
    input         tab_free,
    output        tab_valid,
    output        tab_cls,
    output [ 7:0] tab_sym,
    output [ 3:0] tab_len,
    output [10:0] tab_code,

    // result per block
    output         res_valid,
    input          res_ready,
    output         res_parse,
    output         res_keep,
    output [ 16:0] res_lit,
    output [ 16:0] res_seq,
    output [ 16:0] res_plen,
    output [191:0] res_slen
);

  localparam integer LANES = 16;
  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer HALF_W = LANES * 8;
  localparam [5:0] HALF_BYTES = LANES[5:0];
  localparam [CNT_W-1:0] HALF_COUNT = LANES[CNT_W-1:0];

  // histograms held from a block's start until its build has read them
  reg         hist_busy;
  wire        cls_st_ready;
  wire        hist_done;
  wire        build_done;

  assign blk_ready = !hist_busy && cls_st_ready;

  wire blk_take = blk_valid && blk_ready;

  // fill word, fed as two halves
  reg         word_valid;
  reg [255:0] word_data;
  reg [  5:0] word_bytes;
  reg         word_high;
  wire        cls_in_ready;

  wire        word_split = word_bytes > HALF_BYTES;
  wire        half_last = word_high || !word_split;
  wire [CNT_W-1:0] half_bytes = word_high ? word_bytes[CNT_W-1:0] - HALF_COUNT
      : (word_split ? HALF_COUNT : word_bytes[CNT_W-1:0]);
  wire        half_take = word_valid && cls_in_ready;

  assign fill_ready = !word_valid || (half_take && half_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_data  <= 256'd0;
      word_bytes <= 6'd0;
      word_high  <= 1'b0;
    end else begin
      if (half_take) begin
        word_high <= !half_last;
        if (half_last) word_valid <= 1'b0;
      end
      if (fill_valid && fill_ready) begin
        word_valid <= 1'b1;
        word_data  <= fill_data;
        word_bytes <= fill_bytes;
        word_high  <= 1'b0;
      end
    end
  end

  // classifier
  wire               cls_valid;
  wire [HALF_W-1:0]  cls_data;
  wire [ CNT_W-1:0]  cls_bytes;
  wire [ LANES-1:0]  cls_seq;
  wire               cls_last;
  wire               cls_parse;

  en_hfc_class #(
      .LANES(LANES)
  ) u_class (
      .clk      (clk),
      .rst_n    (rst_n),
      .st_valid (blk_valid && !hist_busy),
      .st_ready (cls_st_ready),
      .st_raw   (blk_raw),
      .st_len   (blk_len),
      .in_valid (word_valid),
      .in_ready (cls_in_ready),
      .in_data  (word_high ? word_data[255:HALF_W] : word_data[HALF_W-1:0]),
      .in_bytes (half_bytes),
      .out_valid(cls_valid),
      .out_ready(1'b1),
      .out_data (cls_data),
      .out_bytes(cls_bytes),
      .out_seq  (cls_seq),
      .out_last (cls_last),
      .out_parse(cls_parse)
  );

  // histograms
  wire         hist_rot;
  wire [179:0] hist_head;
  wire [ 16:0] lit_total;
  wire [ 16:0] seq_total;

  // the clear reaches every counter, so it leaves a register, a cycle ahead of the first step
  reg hist_clear;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hist_clear <= 1'b0;
    else hist_clear <= blk_take;
  end

  en_hfc_hist #(
      .LANES(LANES)
  ) u_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (hist_clear),
      .in_valid (cls_valid),
      .in_data  (cls_data),
      .in_bytes (cls_bytes),
      .in_seq   (cls_seq),
      .in_last  (cls_last),
      .done     (hist_done),
      .lit_total(lit_total),
      .seq_total(seq_total),
      .rot      (hist_rot),
      .head     (hist_head)
  );

  // filled block waiting for the build
  reg        filled;
  reg        block_parse;
  reg [16:0] block_len;
  wire       build_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_busy   <= 1'b0;
      filled      <= 1'b0;
      block_parse <= 1'b0;
      block_len   <= 17'd0;
    end else begin
      if (blk_take) begin
        hist_busy <= 1'b1;
        block_len <= blk_len;
      end
      if (cls_valid && cls_last) block_parse <= cls_parse;
      if (hist_done) filled <= 1'b1;
      if (filled && build_ready) filled <= 1'b0;
      if (build_done) hist_busy <= 1'b0;
    end
  end

  en_hfc_build u_build (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(filled),
      .start_ready(build_ready),
      .start_parse(block_parse),
      .start_len  (block_len),
      .start_lit  (lit_total),
      .start_seq  (seq_total),
      .hist_rot   (hist_rot),
      .hist_head  (hist_head),
      .hist_done  (build_done),
      .tab_free   (tab_free),
      .tab_valid  (tab_valid),
      .tab_cls    (tab_cls),
      .tab_sym    (tab_sym),
      .tab_len    (tab_len),
      .tab_code   (tab_code),
      .res_valid  (res_valid),
      .res_ready  (res_ready),
      .res_parse  (res_parse),
      .res_keep   (res_keep),
      .res_lit    (res_lit),
      .res_seq    (res_seq),
      .res_plen   (res_plen),
      .res_slen   (res_slen)
  );

endmodule
