// the checking and decoding side of en_hfd reduced to its handshakes, steered by payload byte 0 of
// each archive block: bits 1:0 the outcome (0 decodes, 1 rejected by the descriptor, 2 stream
// lengths that disagree, 3 fails while decoding), bit 2 the kind, bit 3 the form and bits 7:4 a tag
// t, with n = 2t + 1. Every wait is free but at most WAIT_MAX cycles long.
module en_hfd_desc (
    input clk,
    input rst_n,

    input         blk_valid,
    input         blk_buf,
    input         blk_partial,
    input  [16:0] blk_slen,
    output        blk_take,

    output         rd_en,
    output         rd_buf,
    output [ 10:0] rd_addr,
    input  [255:0] rd_data,

    output reg         ld_valid,
    input              ld_ready,
    output reg [255:0] ld_data,
    output             ld_last,
    output reg [ 16:0] ld_lit_total,
    output reg [ 16:0] ld_seq_total,
    input              chk_valid,
    input      [  3:0] chk_rej,

    output reg         pend_valid,
    input              pend_take,
    output reg         pend_loaded,
    output reg [  3:0] pend_rej,
    output reg [  3:0] pend_empty,
    output reg         pend_raw,
    output reg [ 16:0] pend_n,
    output reg [ 31:0] pend_crc,
    output reg [ 16:0] pend_lit,
    output reg [ 16:0] pend_seq,
    output reg [203:0] pend_off,
    output reg [203:0] pend_len
);

  localparam integer WAIT_MAX = 2;

  logic free_check;
  logic [1:0] wait_check;
  logic desc_read;
  logic desc_data;
  logic desc_wait;
  logic desc_buf;
  logic [16:0] desc_slen;
  logic [7:0] desc_ctrl;
  logic [7:0] desc_n;

  wire go = free_check || wait_check == WAIT_MAX;
  wire [1:0] outcome = desc_ctrl[1:0];
  wire stored = desc_slen < 17'd2;

  assign blk_take = !desc_read && !desc_data && !desc_wait && blk_valid && !pend_valid;
  assign rd_en = desc_read;
  assign rd_buf = desc_buf;
  assign rd_addr = 11'd0;
  assign ld_last = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid   <= 1'b0;
      pend_valid <= 1'b0;
      desc_read  <= 1'b0;
      desc_data  <= 1'b0;
      desc_wait  <= 1'b0;
      wait_check <= 2'd0;
    end else begin
      wait_check <= (desc_wait && !go) ? wait_check + 2'd1 : 2'd0;
      if (pend_take) pend_valid <= 1'b0;
      desc_read <= 1'b0;
      desc_data <= desc_read;
      if (blk_take) begin
        desc_buf  <= blk_buf;
        desc_slen <= blk_slen;
        if (blk_partial) begin
          pend_valid  <= 1'b1;
          pend_loaded <= 1'b0;
          pend_rej    <= 4'd0;
          pend_empty  <= 4'd0;
        end else begin
          desc_read <= 1'b1;
        end
      end
      if (desc_data) begin
        desc_wait <= 1'b1;
        desc_ctrl <= rd_data[7:0];
        desc_n    <= {3'd0, rd_data[7:4], 1'b1};
      end
      if (desc_wait && go) begin
        desc_wait   <= 1'b0;
        pend_valid  <= 1'b1;
        pend_loaded <= 1'b1;
        pend_rej    <= stored ? 4'd6 : ((outcome == 2'd1) ? (desc_ctrl[2] ? 4'd6 : 4'd1) : 4'd0);
        pend_empty  <= (!stored && outcome == 2'd2) ? 4'd7 : 4'd0;
        pend_raw    <= desc_ctrl[3];
        pend_n      <= {9'd0, desc_n};
        pend_crc    <= {24'd0, desc_ctrl};
        pend_lit    <= 17'd0;
        pend_seq    <= 17'd0;
        pend_off    <= 204'd0;
        pend_len    <= 204'd0;
      end
    end
  end

endmodule

module en_hfd_read (
    input clk,
    input rst_n,

    input          start,
    input  [203:0] start_off,
    input  [203:0] start_len,
    output         done,

    output         rd_en,
    output [ 10:0] rd_addr,
    input  [255:0] rd_data,

    output [ 11:0] sin_valid,
    input  [ 11:0] sin_ready,
    output [383:0] sin_data,
    output [ 35:0] sin_bytes,
    output [ 11:0] sin_last
);

  localparam integer WAIT_MAX = 2;

  logic free_done;
  logic [1:0] wait_done;
  logic read_busy;

  assign done = !read_busy;
  assign rd_en = 1'b0;
  assign rd_addr = 11'd0;
  assign sin_valid = 12'd0;
  assign sin_data = 384'd0;
  assign sin_bytes = 36'd0;
  assign sin_last = 12'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy <= 1'b0;
      wait_done <= 2'd0;
    end else begin
      wait_done <= (read_busy && !free_done && wait_done != WAIT_MAX) ? wait_done + 2'd1 : 2'd0;
      if (start) begin
        read_busy <= 1'b1;
      end else if (read_busy && (free_done || wait_done == WAIT_MAX)) begin
        read_busy <= 1'b0;
      end
    end
  end

endmodule

module en_hfd_dec (
    input clk,
    input rst_n,

    input          ld_valid,
    output         ld_ready,
    input  [255:0] ld_data,
    input          ld_last,
    input  [ 16:0] ld_lit_total,
    input  [ 16:0] ld_seq_total,
    output         chk_valid,
    output [  3:0] chk_rej,

    input  st_valid,
    output st_ready,
    input  st_drop,

    input  [ 11:0] sin_valid,
    output [ 11:0] sin_ready,
    input  [383:0] sin_data,
    input  [ 35:0] sin_bytes,
    input  [ 11:0] sin_last,

    output [ 7:0] lit_valid,
    input  [ 7:0] lit_ready,
    output [63:0] lit_sym,
    output [ 3:0] seq_valid,
    input  [ 3:0] seq_ready,
    output [31:0] seq_sym,

    input        flush,
    output       dec_valid,
    output [3:0] dec_rej
);

  localparam integer WAIT_MAX = 2;

  logic free_start;
  logic [1:0] wait_start;

  assign ld_ready = 1'b1;
  assign chk_valid = 1'b0;
  assign chk_rej = 4'd0;
  assign st_ready = free_start || wait_start == WAIT_MAX;
  assign sin_ready = 12'hFFF;
  assign lit_valid = 8'd0;
  assign lit_sym = 64'd0;
  assign seq_valid = 4'd0;
  assign seq_sym = 32'd0;
  assign dec_valid = 1'b0;
  assign dec_rej = 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_start <= 2'd0;
    end else begin
      wait_start <= (st_valid && !st_ready) ? wait_start + 2'd1 : 2'd0;
    end
  end

endmodule

// the source form of a started block: n bytes, byte i holding the tag and bits 3:0 of i, or n zero
// bytes for a block of disagreeing stream lengths, in steps of 12 bytes
module en_hfd_rebuild (
    input clk,
    input rst_n,

    input        start,
    input        start_raw,
    input [ 3:0] start_kind,
    input [16:0] start_n,
    input [31:0] start_crc,
    input [16:0] start_lit,
    input [16:0] start_seq,

    input      [ 7:0] lit_valid,
    output reg [ 7:0] lit_ready,
    input      [63:0] lit_sym,
    input      [ 3:0] seq_valid,
    output reg [ 3:0] seq_ready,
    input      [31:0] seq_sym,

    input            dec_valid,
    input      [3:0] dec_rej,
    output reg       flush,

    output        src_valid,
    input         src_ready,
    output [95:0] src_data,
    output [ 3:0] src_bytes,
    output        src_last,
    output [ 3:0] src_rej,
    output        busy
);

  localparam integer WAIT_MAX = 2;

  logic free_step;
  logic [1:0] wait_step;
  logic rb_busy;
  logic [16:0] rb_left;
  logic [16:0] rb_pos;
  logic [3:0] rb_kind;
  logic [7:0] rb_ctrl;

  wire [3:0] step = (rb_left > 17'd12) ? 4'd12 : rb_left[3:0];

  assign src_valid = rb_busy && (free_step || wait_step == WAIT_MAX);
  assign src_bytes = step;
  assign src_last = rb_left <= 17'd12;
  assign src_rej = (rb_kind != 4'd0) ? rb_kind :
      ((rb_ctrl[1:0] == 2'd3) ? (rb_ctrl[2] ? 4'd10 : 4'd9) : 4'd0);
  assign busy = rb_busy;

  genvar i;
  generate
    for (i = 0; i < 12; i = i + 1) begin : g_byte
      wire [16:0] pos = rb_pos + i;
      assign src_data[8*i+:8] = (rb_kind != 4'd0) ? 8'd0 : {rb_ctrl[7:4], pos[3:0]};
    end
  endgenerate

  always @(*) begin
    lit_ready = 8'd0;
    seq_ready = 4'd0;
    flush = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_busy   <= 1'b0;
      wait_step <= 2'd0;
    end else begin
      wait_step <= (rb_busy && !src_valid) ? wait_step + 2'd1 : 2'd0;
      if (start) begin
        rb_busy <= 1'b1;
        rb_left <= start_n;
        rb_pos  <= 17'd0;
        rb_kind <= start_kind;
        rb_ctrl <= start_crc[7:0];
      end else if (src_valid && src_ready) begin
        rb_left <= rb_left - {13'd0, step};
        rb_pos  <= rb_pos + {13'd0, step};
        if (src_last) rb_busy <= 1'b0;
      end
    end
  end

endmodule
