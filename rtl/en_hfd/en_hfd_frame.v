module en_hfd_frame #(
    parameter integer USER_W = 8
) (
    input clk,
    input rst_n,

    // object stream
    input               in_valid,
    output              in_ready,
    input  [     255:0] in_data,
    input  [       5:0] in_bytes,
    input               in_last,
    input               in_decode,
    input  [USER_W-1:0] in_user,

    // words and blocks that pass unchanged
    output reg              pass_valid,
    input                   pass_ready,
    output reg [     255:0] pass_data,
    output reg [       5:0] pass_bytes,
    output reg              pass_last,
    output reg [USER_W-1:0] pass_user,
    input                   arc_idle,

    // archive blocks into the block buffers
    input      [       1:0] buf_free,
    output                  blk_start,
    output reg              blk_done,
    output reg              blk_buf,
    output reg [      63:0] blk_hdr,
    output reg [USER_W-1:0] blk_user,
    output reg              blk_obj_last,
    output reg              blk_partial,
    output reg [      16:0] blk_recv,
    output                  wr_valid,
    output                  wr_buf,
    output     [      10:0] wr_addr,
    output     [     255:0] wr_data,
    output                  filling
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SLEN_W = 17;
  localparam [SLEN_W-1:0] SLEN_MAX = 17'h10000;

  localparam [2:0] MODE_WORD = 3'd0;
  localparam [2:0] MODE_HDR = 3'd1;
  localparam [2:0] MODE_PASS = 3'd2;
  localparam [2:0] MODE_ARC = 3'd3;
  localparam [2:0] MODE_REST = 3'd4;

  // current input word
  reg frame_cur_valid;
  reg [255:0] frame_cur_data;
  reg [5:0] frame_cur_bytes;
  reg frame_cur_last;
  reg [4:0] frame_cur_ofs;
  reg [2:0] frame_mode;
  reg frame_obj_first;
  reg [USER_W-1:0] frame_user;
  reg [63:0] frame_hdr;
  reg [3:0] frame_hdr_count;
  reg [SLEN_W-1:0] frame_remain;
  reg frame_fill_busy;
  reg frame_fill_buf;
  reg [SLEN_W-1:0] frame_recv;
  reg [10:0] frame_wr_addr;

  wire [5:0] avail = frame_cur_bytes - {1'b0, frame_cur_ofs};
  wire [255:0] shifted = frame_cur_data >> {frame_cur_ofs, 3'b000};
  wire pass_free = arc_idle && (!pass_valid || pass_ready);

  // payload part of this word
  wire remain_below = (frame_remain[SLEN_W-1:6] == 0) && (frame_remain[5:0] < avail);
  wire [5:0] pay_take = remain_below ? frame_remain[5:0] : avail;
  wire pay_block_end = (frame_remain[SLEN_W-1:6] == 0) && (frame_remain[5:0] == pay_take);
  wire pay_obj_end = frame_cur_last && (pay_take == avail);

  // header part of this word
  wire [3:0] hdr_need = 4'd8 - frame_hdr_count;
  wire hdr_short = avail < {2'b00, hdr_need};
  wire [5:0] hdr_take = hdr_short ? avail : {2'b00, hdr_need};
  wire [63:0] hdr_merged = frame_hdr | (shifted[63:0] << {frame_hdr_count[2:0], 3'b000});
  wire [SLEN_W-1:0] hdr_slen = hdr_merged[SLEN_W-1:0];
  wire hdr_arc = hdr_merged[EN_BHDR_ARC];
  wire hdr_raw = hdr_merged[EN_BHDR_RAW];
  wire hdr_badframe = (hdr_slen == 0) || (hdr_slen > SLEN_MAX) || (hdr_arc && hdr_raw);
  wire hdr_obj_end = frame_cur_last && (hdr_take == avail);
  wire hdr_to_buf = hdr_arc && !hdr_raw && !hdr_badframe && !hdr_obj_end;

  // fill packer
  wire pack_in_ready;
  wire pack_out_valid;
  wire [255:0] pack_out_data;
  wire [5:0] pack_out_bytes;
  wire pack_out_last;

  // one step per cycle on the current word
  reg step_go;
  reg [5:0] step_take;
  reg step_emit;
  reg [255:0] step_data;
  reg [5:0] step_bytes;
  reg step_obj_end;
  reg step_commit;
  reg step_fill;
  reg step_fill_end;

  always @(*) begin
    step_go = 1'b0;
    step_take = avail;
    step_emit = 1'b0;
    step_data = shifted;
    step_bytes = avail;
    step_obj_end = frame_cur_last;
    step_commit = 1'b0;
    step_fill = 1'b0;
    step_fill_end = 1'b0;
    if (frame_cur_valid) begin
      case (frame_mode)
        MODE_HDR: begin
          step_take = hdr_take;
          step_obj_end = hdr_obj_end;
          step_data = {192'd0, hdr_merged};
          step_bytes = {2'b00, frame_hdr_count} + hdr_take;
          if (hdr_short) begin
            step_emit = frame_cur_last;
            step_go   = !frame_cur_last || pass_free;
          end else if (hdr_to_buf) begin
            step_commit = 1'b1;
            step_go = buf_free[frame_fill_buf] && !frame_fill_busy;
          end else begin
            step_emit = 1'b1;
            step_go   = pass_free;
          end
        end
        MODE_PASS: begin
          step_take = pay_take;
          step_bytes = pay_take;
          step_obj_end = pay_obj_end;
          step_emit = 1'b1;
          step_go = pass_free;
        end
        MODE_ARC: begin
          step_take = pay_take;
          step_bytes = pay_take;
          step_obj_end = pay_obj_end;
          step_fill = 1'b1;
          step_fill_end = pay_block_end || pay_obj_end;
          step_go = pack_in_ready;
        end
        default: begin
          step_emit = 1'b1;
          step_go   = pass_free;
        end
      endcase
    end
  end

  wire word_done = step_go && (step_take == avail);
  assign in_ready = !frame_cur_valid || word_done;
  wire word_load = in_valid && in_ready;

  // framing state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cur_valid <= 1'b0;
      frame_cur_ofs <= 5'd0;
      frame_mode <= MODE_WORD;
      frame_obj_first <= 1'b1;
      frame_hdr_count <= 4'd0;
      frame_hdr <= 64'd0;
      frame_remain <= {SLEN_W{1'b0}};
      frame_user <= {USER_W{1'b0}};
    end else begin
      if (word_load) begin
        frame_cur_valid <= 1'b1;
        frame_cur_ofs   <= 5'd0;
        frame_obj_first <= in_last;
        if (frame_obj_first) begin
          frame_mode <= in_decode ? MODE_HDR : MODE_WORD;
          frame_user <= in_user;
          frame_hdr_count <= 4'd0;
          frame_hdr <= 64'd0;
        end
      end else if (word_done) begin
        frame_cur_valid <= 1'b0;
      end

      if (step_go && !word_done) begin
        frame_cur_ofs <= frame_cur_ofs + step_take[4:0];
      end

      if (step_go && !(word_done && word_load && frame_obj_first)) begin
        case (frame_mode)
          MODE_HDR: begin
            if (hdr_short) begin
              frame_hdr_count <= frame_hdr_count + hdr_take[3:0];
              frame_hdr <= hdr_merged;
            end else begin
              frame_hdr_count <= 4'd0;
              frame_hdr <= 64'd0;
              frame_remain <= hdr_slen;
              frame_mode <= hdr_badframe ? MODE_REST : (hdr_to_buf ? MODE_ARC : MODE_PASS);
            end
          end
          MODE_PASS, MODE_ARC: begin
            frame_remain <= frame_remain - {{(SLEN_W - 6) {1'b0}}, pay_take};
            if (pay_block_end) begin
              frame_mode <= MODE_HDR;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (word_load) begin
      frame_cur_data  <= in_data;
      frame_cur_bytes <= in_bytes;
      frame_cur_last  <= in_last;
    end
  end

  // pass register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
    end else if (step_go && step_emit) begin
      pass_valid <= 1'b1;
    end else if (pass_ready) begin
      pass_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (step_go && step_emit) begin
      pass_data  <= step_data;
      pass_bytes <= step_bytes;
      pass_last  <= step_obj_end;
      pass_user  <= frame_user;
    end
  end

  // archive block fill
  en_pack #(
      .IN_BYTES (32),
      .OUT_BYTES(32)
  ) u_fill_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_cur_valid && step_fill),
      .in_ready (pack_in_ready),
      .in_data  (shifted),
      .in_bytes (pay_take),
      .in_last  (step_fill_end),
      .out_valid(pack_out_valid),
      .out_ready(1'b1),
      .out_data (pack_out_data),
      .out_bytes(pack_out_bytes),
      .out_last (pack_out_last)
  );

  assign blk_start = step_go && step_commit;
  assign wr_valid = pack_out_valid;
  assign wr_buf = frame_fill_buf;
  assign wr_addr = frame_wr_addr;
  assign wr_data = pack_out_data;
  assign filling = frame_fill_busy;

  wire fill_step = step_go && step_fill;
  wire fill_close = pack_out_valid && pack_out_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_fill_busy <= 1'b0;
      frame_fill_buf <= 1'b0;
      frame_recv <= {SLEN_W{1'b0}};
      frame_wr_addr <= 11'd0;
      blk_done <= 1'b0;
      blk_buf <= 1'b0;
      blk_obj_last <= 1'b0;
      blk_partial <= 1'b0;
      blk_recv <= {SLEN_W{1'b0}};
    end else begin
      blk_done <= fill_close;

      if (blk_start) begin
        frame_fill_busy <= 1'b1;
        frame_recv <= {SLEN_W{1'b0}};
        frame_wr_addr <= 11'd0;
      end else begin
        if (fill_step) begin
          frame_recv <= frame_recv + {{(SLEN_W - 6) {1'b0}}, pay_take};
        end
        if (pack_out_valid) begin
          frame_wr_addr <= frame_wr_addr + 11'd1;
        end
        if (fill_close) begin
          frame_fill_busy <= 1'b0;
          frame_fill_buf  <= !frame_fill_buf;
        end
      end

      if (fill_step && step_fill_end) begin
        blk_buf <= frame_fill_buf;
        blk_obj_last <= pay_obj_end;
        blk_partial <= !pay_block_end;
        blk_recv <= frame_recv + {{(SLEN_W - 6) {1'b0}}, pay_take};
      end
    end
  end

  always @(posedge clk) begin
    if (blk_start) begin
      blk_hdr  <= hdr_merged;
      blk_user <= frame_user;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire unused_pack = |pack_out_bytes;
  // verilator lint_on UNUSEDSIGNAL

endmodule
