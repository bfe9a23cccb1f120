module en_hfd_desc (
    input clk,
    input rst_n,

    // next filled block, in order
    input         blk_valid,
    input         blk_buf,
    input         blk_partial,
    input  [16:0] blk_slen,
    output        blk_take,

    // descriptor reads from the block buffer
    output         rd_en,
    output         rd_buf,
    output [ 10:0] rd_addr,
    input  [255:0] rd_data,

    // code lengths to the decode tables
    output reg         ld_valid,
    input              ld_ready,
    output reg [255:0] ld_data,
    output             ld_last,
    output reg [ 16:0] ld_lit_total,
    output reg [ 16:0] ld_seq_total,
    input              chk_valid,
    input      [  3:0] chk_rej,

    // checked descriptor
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

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_LOAD = 3'd3;
  localparam [2:0] ST_CHECK = 3'd4;
  localparam [2:0] ST_SUM = 3'd5;

  localparam [3:0] DESC_LAST = 4'd9;
  localparam [19:0] DESC_BYTES = EN_ARC_DESC_BYTES[19:0];
  localparam [24:0] SRC_MAX = 25'h10000;
  localparam [24:0] MARGIN = EN_ARC_MARGIN[24:0];

  reg [2:0] desc_state;
  reg [3:0] desc_word;
  reg desc_buf;
  reg desc_rd_s1;
  reg [191:0] desc_prev;
  reg [319:0] desc_head;
  reg [16:0] desc_slen;
  reg [3:0] desc_chk;
  reg [3:0] desc_stream;
  reg [19:0] desc_sum;
  reg desc_short;
  reg desc_left;

  wire [7:0] d_form = desc_head[8*EN_ARC_D_FORM+:8];
  wire [23:0] d_n = desc_head[8*EN_ARC_D_SRCLEN+:24];
  wire [31:0] d_crc = desc_head[8*EN_ARC_D_CRC+:32];
  wire [23:0] d_lit = desc_head[8*EN_ARC_D_LIT+:24];
  wire [23:0] d_seq = desc_head[8*EN_ARC_D_SEQ+:24];
  wire [15:0] d_zero = desc_head[8*EN_ARC_D_ZERO+:16];
  wire [383:0] desc_padded = {64'd0, desc_head};
  wire [15:0] d_stream_len = desc_padded[8*EN_ARC_D_SLEN+16*desc_stream+:16];

  // a stream with symbols and no bytes, or bytes and no symbols, never reaches a decoder
  wire [16:0] seq_index = {13'd0, desc_stream} - 17'd8;
  wire stream_has_syms = (desc_stream < 4'd8) ? (d_lit[16:0] > {13'd0, desc_stream}) :
      (d_seq[16:0] > seq_index);
  wire stream_short = stream_has_syms && (d_stream_len == 0);
  wire stream_left = !stream_has_syms && (d_stream_len != 0);

  assign blk_take = (desc_state == ST_IDLE) && blk_valid && !pend_valid;
  assign rd_en = (desc_state == ST_READ);
  assign rd_buf = desc_buf;
  assign rd_addr = {7'd0, desc_word};
  assign ld_last = (desc_word == DESC_LAST);

  // kinds of the unit, lowest first
  wire [24:0] class_sum = {1'b0, d_lit} + {1'b0, d_seq};
  wire kind_reserved = (d_form[7:1] != 0) || (d_zero != 0);
  wire kind_source = (d_n == 0) || ({1'b0, d_n} > SRC_MAX) || (class_sum != {1'b0, d_n}) ||
      (d_form[0] && (d_seq != 0));
  wire [24:0] slen_margin = {8'd0, desc_slen} + MARGIN;
  wire kind_stored = (desc_slen < DESC_BYTES[16:0]) || (desc_sum != {3'd0, desc_slen}) ||
      (slen_margin > {1'b0, d_n});

  reg [3:0] rej_kind;
  always @(*) begin
    if (desc_slen < DESC_BYTES[16:0]) begin
      rej_kind = EN_HFD_REJ_STORED;
    end else if (kind_reserved) begin
      rej_kind = EN_HFD_REJ_RESERVED;
    end else if (kind_source) begin
      rej_kind = EN_HFD_REJ_SOURCE;
    end else if (desc_chk != EN_HFD_REJ_NONE) begin
      rej_kind = desc_chk;
    end else if (kind_stored) begin
      rej_kind = EN_HFD_REJ_STORED;
    end else begin
      rej_kind = EN_HFD_REJ_NONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_state <= ST_IDLE;
      desc_word <= 4'd0;
      desc_buf <= 1'b0;
      desc_rd_s1 <= 1'b0;
      desc_chk <= 4'd0;
      desc_stream <= 4'd0;
      desc_sum <= 20'd0;
      desc_slen <= 17'd0;
      ld_valid <= 1'b0;
      pend_valid <= 1'b0;
      pend_loaded <= 1'b0;
      pend_rej <= 4'd0;
      pend_empty <= 4'd0;
      desc_short <= 1'b0;
      desc_left <= 1'b0;
    end else begin
      desc_rd_s1 <= rd_en;
      if (pend_take) begin
        pend_valid <= 1'b0;
      end

      case (desc_state)
        ST_IDLE: begin
          if (blk_take) begin
            desc_buf  <= blk_buf;
            desc_slen <= blk_slen;
            desc_word <= 4'd0;
            if (blk_partial) begin
              pend_valid <= 1'b1;
              pend_loaded <= 1'b0;
              pend_rej <= EN_HFD_REJ_NONE;
              pend_empty <= EN_HFD_REJ_NONE;
            end else begin
              desc_state <= ST_READ;
            end
          end
        end
        ST_READ: begin
          desc_state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (desc_word >= 4'd2) begin
            ld_valid   <= 1'b1;
            desc_state <= ST_LOAD;
          end else begin
            desc_word  <= desc_word + 4'd1;
            desc_state <= ST_READ;
          end
        end
        ST_LOAD: begin
          if (ld_ready) begin
            ld_valid <= 1'b0;
            if (ld_last) begin
              desc_state <= ST_CHECK;
            end else begin
              desc_word  <= desc_word + 4'd1;
              desc_state <= ST_READ;
            end
          end
        end
        ST_CHECK: begin
          if (chk_valid) begin
            desc_chk <= chk_rej;
            desc_stream <= 4'd0;
            desc_sum <= DESC_BYTES;
            desc_short <= 1'b0;
            desc_left <= 1'b0;
            desc_state <= ST_SUM;
          end
        end
        default: begin
          if (desc_stream == 4'd12) begin
            desc_state <= ST_IDLE;
          end else begin
            desc_stream <= desc_stream + 4'd1;
            desc_sum <= desc_sum + {4'd0, d_stream_len};
            desc_short <= desc_short || stream_short;
            desc_left <= desc_left || stream_left;
          end
        end
      endcase

      if (desc_state == ST_SUM && desc_stream == 4'd12) begin
        pend_valid <= 1'b1;
        pend_loaded <= 1'b1;
        pend_rej <= rej_kind;
        pend_empty <= desc_short ? EN_HFD_REJ_SHORT :
            (desc_left ? EN_HFD_REJ_LEFTOVER : EN_HFD_REJ_NONE);
      end
    end
  end

  // descriptor words and stream offsets
  always @(posedge clk) begin
    if (desc_rd_s1) begin
      desc_prev <= rd_data[255:64];
      if (desc_word == 4'd0) begin
        desc_head[255:0] <= rd_data;
      end
      if (desc_word == 4'd1) begin
        desc_head[319:256] <= rd_data[63:0];
      end
      if (desc_word >= 4'd2) begin
        ld_data <= {rd_data[63:0], desc_prev};
      end
    end
    if (desc_state == ST_WAIT && desc_word == 4'd2) begin
      ld_lit_total <= d_lit[16:0];
      ld_seq_total <= d_seq[16:0];
    end
    if (desc_state == ST_SUM && desc_stream < 4'd12) begin
      pend_off[17*desc_stream+:17] <= desc_sum[16:0];
      pend_len[17*desc_stream+:17] <= {1'b0, d_stream_len};
    end
    if (desc_state == ST_CHECK) begin
      pend_raw <= d_form[0];
      pend_n   <= d_n[16:0];
      pend_crc <= d_crc;
      pend_lit <= d_lit[16:0];
      pend_seq <= d_seq[16:0];
    end
  end

endmodule
