// en_hfc_code reduced to its handshakes: one block filling and one waiting for its result, the
// result taken from payload byte 0 (bit 0 parse, bit 1 keep, bits 4:2 the length of stream 0 and
// bits 7:5 that of stream 11), and every wait free but at most WAIT_MAX cycles long
module en_hfc_code (
    input clk,
    input rst_n,

    input        blk_valid,
    output       blk_ready,
    input        blk_raw,
    input [16:0] blk_len,

    input          fill_valid,
    output         fill_ready,
    input  [255:0] fill_data,
    input  [  5:0] fill_bytes,

    input         tab_free,
    output        tab_valid,
    output        tab_cls,
    output [ 7:0] tab_sym,
    output [ 3:0] tab_len,
    output [10:0] tab_code,

    output         res_valid,
    input          res_ready,
    output         res_parse,
    output         res_keep,
    output [ 16:0] res_lit,
    output [ 16:0] res_seq,
    output [ 16:0] res_plen,
    output [191:0] res_slen
);

  localparam integer WAIT_MAX = 2;

  // free choices, left undriven for the solver
  logic free_blk;
  logic free_fill;
  logic free_build;

  logic [1:0] wait_blk;
  logic [1:0] wait_fill;
  logic [1:0] wait_build;

  // block in its fill
  logic        fill_busy;
  logic        fill_raw;
  logic [11:0] fill_words;
  logic        fill_first;
  logic [ 7:0] fill_ctrl;

  // block built, waiting for its result to be taken
  logic        done_valid;
  logic        done_raw;
  logic [ 7:0] done_ctrl;
  logic        done_free;

  wire go_blk = free_blk || wait_blk == WAIT_MAX;
  wire go_fill = free_fill || wait_fill == WAIT_MAX;
  wire go_build = free_build || wait_build == WAIT_MAX;

  assign blk_ready = !fill_busy && go_blk;
  assign fill_ready = fill_busy && fill_words != 12'd0 && go_fill;

  wire fill_end = fill_busy && fill_words == 12'd0;
  wire move = fill_end && (!done_valid || (res_valid && res_ready)) && go_build;

  wire parse = done_raw || done_ctrl[0];
  wire keep = parse && done_ctrl[1];

  assign res_valid = done_valid && (!keep || done_free);
  assign res_parse = parse;
  assign res_keep = keep;
  assign res_lit = 17'd0;
  assign res_seq = 17'd0;
  assign res_plen = 17'd296 + {14'd0, done_ctrl[4:2]} + {14'd0, done_ctrl[7:5]};
  assign res_slen = {13'd0, done_ctrl[7:5], 160'd0, 13'd0, done_ctrl[4:2]};

  assign tab_valid = 1'b0;
  assign tab_cls = 1'b0;
  assign tab_sym = 8'd0;
  assign tab_len = 4'd0;
  assign tab_code = 11'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy  <= 1'b0;
      done_valid <= 1'b0;
      done_free  <= 1'b0;
      wait_blk   <= 2'd0;
      wait_fill  <= 2'd0;
      wait_build <= 2'd0;
    end else begin
      wait_blk   <= (blk_valid && !blk_ready && !fill_busy) ? wait_blk + 2'd1 : 2'd0;
      wait_fill  <= (fill_valid && fill_busy && fill_words != 12'd0 && !fill_ready) ? wait_fill + 2'd1 : 2'd0;
      wait_build <= (fill_end && !move) ? wait_build + 2'd1 : 2'd0;

      if (blk_valid && blk_ready) begin
        fill_busy  <= 1'b1;
        fill_raw   <= blk_raw;
        fill_words <= 12'((blk_len + 17'd31) >> 5);
        fill_first <= 1'b1;
        fill_ctrl  <= 8'd0;
      end
      if (fill_valid && fill_ready) begin
        fill_words <= fill_words - 12'd1;
        fill_first <= 1'b0;
        if (fill_first) fill_ctrl <= fill_data[7:0];
      end

      if (res_valid && res_ready) begin
        done_valid <= 1'b0;
        done_free  <= 1'b0;
      end else if (done_valid && tab_free) begin
        done_free <= 1'b1;
      end
      if (move) begin
        fill_busy  <= 1'b0;
        done_valid <= 1'b1;
        done_raw   <= fill_raw;
        done_ctrl  <= fill_ctrl;
        done_free  <= 1'b0;
      end
    end
  end

endmodule
