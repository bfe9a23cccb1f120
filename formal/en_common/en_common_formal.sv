// covers: REQ-COM-011 REQ-COM-014 REQ-COM-050 REQ-COM-052 REQ-COM-053 REQ-COM-061 REQ-COM-062 REQ-COM-064 REQ-COM-071 REQ-COM-072 REQ-COM-074
module en_common_formal (
    input logic        clk,
    input logic        fifo_in_valid,
    input logic [ 3:0] fifo_in_data,
    input logic        fifo_out_ready,
    input logic [ 2:0] arb_req,
    input logic        arb_advance,
    input logic [ 5:0] arb_weight,
    input logic        pack_in_valid,
    input logic [23:0] pack_in_data,
    input logic [ 1:0] pack_in_bytes,
    input logic        pack_in_last,
    input logic        pack_out_ready,
    input logic        realign_in_valid,
    input logic [31:0] realign_in_data,
    input logic [ 1:0] realign_in_offset,
    input logic        realign_in_last,
    input logic [ 2:0] realign_in_end,
    input logic        realign_out_ready
);

  localparam int FifoDepth = 3;
  localparam int PackOut = 2;
  localparam int Beat = 4;

  // reset in the first cycle only
  logic rst_n;
  logic past_valid;
  initial rst_n = 1'b0;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    rst_n      <= 1'b1;
    past_valid <= rst_n;
  end

  // fifo
  logic       fifo_in_ready;
  logic       fifo_out_valid;
  logic [3:0] fifo_out_data;
  logic [1:0] fifo_count;
  logic [1:0] fifo_prev_count;
  logic       fifo_prev_push;
  logic       fifo_prev_pop;
  logic       fifo_prev_stall;
  logic [3:0] fifo_prev_data;

  en_fifo #(
      .WIDTH(4),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  always_ff @(posedge clk) begin
    fifo_prev_count <= fifo_count;
    fifo_prev_push  <= fifo_in_valid && fifo_in_ready;
    fifo_prev_pop   <= fifo_out_valid && fifo_out_ready;
    fifo_prev_stall <= fifo_out_valid && !fifo_out_ready;
    fifo_prev_data  <= fifo_out_data;
  end

  f_fifo_count_range :
  assert property (@(posedge clk) !rst_n || fifo_count <= FifoDepth);
  f_fifo_no_overflow :
  assert property (@(posedge clk) !rst_n || fifo_in_ready == (fifo_count != FifoDepth));
  f_fifo_no_underflow :
  assert property (@(posedge clk) !rst_n || !fifo_out_valid || fifo_count != 0);
  f_fifo_count_step :
  assert property (@(posedge clk)
      !past_valid || fifo_count == fifo_prev_count + fifo_prev_push - fifo_prev_pop);
  f_fifo_out_held :
  assert property (@(posedge clk)
      !past_valid || !fifo_prev_stall || (fifo_out_valid && fifo_out_data == fifo_prev_data));

  // arbiters
  logic [2:0] rr_grant;
  logic [2:0] wrr_grant;
  logic [2:0] arb_prev_req;
  logic [5:0] arb_prev_weight;
  logic [2:0] rr_prev_grant;
  logic [2:0] wrr_prev_grant;
  logic       arb_prev_advance;

  en_arb_rr #(
      .N(3)
  ) u_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .grant  (rr_grant),
      .advance(arb_advance)
  );

  en_arb_wrr #(
      .N       (3),
      .WEIGHT_W(2)
  ) u_wrr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .weight (arb_weight),
      .grant  (wrr_grant),
      .advance(arb_advance)
  );

  always_ff @(posedge clk) begin
    arb_prev_req     <= arb_req;
    arb_prev_weight  <= arb_weight;
    arb_prev_advance <= arb_advance;
    rr_prev_grant    <= rr_grant;
    wrr_prev_grant   <= wrr_grant;
  end

  f_rr_one_hot :
  assert property (@(posedge clk) !rst_n || (rr_grant & (rr_grant - 3'd1)) == 3'd0);
  f_rr_requested :
  assert property (@(posedge clk) !rst_n || (rr_grant & ~arb_req) == 3'd0);
  f_rr_conserving :
  assert property (@(posedge clk) !rst_n || arb_req == 3'd0 || rr_grant != 3'd0);
  f_rr_stable :
  assert property (@(posedge clk)
      !past_valid || arb_prev_advance || rr_prev_grant == 3'd0 || arb_req != arb_prev_req ||
      rr_grant == rr_prev_grant);
  f_wrr_one_hot :
  assert property (@(posedge clk) !rst_n || (wrr_grant & (wrr_grant - 3'd1)) == 3'd0);
  f_wrr_requested :
  assert property (@(posedge clk) !rst_n || (wrr_grant & ~arb_req) == 3'd0);
  f_wrr_conserving :
  assert property (@(posedge clk) !rst_n || arb_req == 3'd0 || wrr_grant != 3'd0);
  f_wrr_stable :
  assert property (@(posedge clk)
      !past_valid || arb_prev_advance || wrr_prev_grant == 3'd0 || arb_req != arb_prev_req ||
      arb_weight != arb_prev_weight || wrr_grant == wrr_prev_grant);

  // packer, three bytes in and two out
  logic        pack_in_ready;
  logic        pack_out_valid;
  logic [15:0] pack_out_data;
  logic [ 1:0] pack_out_bytes;
  logic        pack_out_last;
  logic        pack_prev_stall;
  logic [18:0] pack_prev_out;

  f_pack_in_bytes :
  assume property (@(posedge clk) pack_in_bytes <= 2'd3);

  en_pack #(
      .IN_BYTES (3),
      .OUT_BYTES(PackOut)
  ) u_pack (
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

  always_ff @(posedge clk) begin
    pack_prev_stall <= pack_out_valid && !pack_out_ready;
    pack_prev_out   <= {pack_out_data, pack_out_bytes, pack_out_last};
  end

  f_pack_full_words :
  assert property (@(posedge clk) !rst_n || !pack_out_valid || pack_out_last || pack_out_bytes == 2'd2);
  f_pack_bytes_range :
  assert property (@(posedge clk) !rst_n || !pack_out_valid || pack_out_bytes <= 2'd2);
  f_pack_zero_lanes :
  assert property (@(posedge clk)
      !rst_n || !pack_out_valid || pack_out_bytes == 2'd2 ||
      (pack_out_bytes == 2'd1 && pack_out_data[15:8] == 8'd0) ||
      (pack_out_bytes == 2'd0 && pack_out_data == 16'd0));
  f_pack_out_held :
  assert property (@(posedge clk)
      !past_valid || !pack_prev_stall ||
      (pack_out_valid && {pack_out_data, pack_out_bytes, pack_out_last} == pack_prev_out));

  // realigner, four-byte beats
  logic        realign_in_ready;
  logic        realign_out_valid;
  logic [31:0] realign_out_data;
  logic [ 2:0] realign_out_bytes;
  logic        realign_out_last;
  logic        realign_first;
  logic        realign_prev_stall;
  logic [35:0] realign_prev_out;
  logic [31:0] realign_high_lanes;

  always_ff @(posedge clk) begin
    if (!rst_n) realign_first <= 1'b1;
    else if (realign_in_valid && realign_in_ready) realign_first <= realign_in_last;
    realign_prev_stall <= realign_out_valid && !realign_out_ready;
    realign_prev_out   <= {realign_out_data, realign_out_bytes, realign_out_last};
  end

  f_realign_end :
  assume property (@(posedge clk)
      !realign_in_last || (realign_in_end >= 3'd1 && realign_in_end <= 3'd4));
  f_realign_single :
  assume property (@(posedge clk)
      !realign_in_last || !realign_first || realign_in_end > {1'b0, realign_in_offset});

  en_realign #(
      .BEAT_BYTES(Beat)
  ) u_realign (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (realign_in_valid),
      .in_ready (realign_in_ready),
      .in_data  (realign_in_data),
      .in_offset(realign_in_offset),
      .in_last  (realign_in_last),
      .in_end   (realign_in_end),
      .out_valid(realign_out_valid),
      .out_ready(realign_out_ready),
      .out_data (realign_out_data),
      .out_bytes(realign_out_bytes),
      .out_last (realign_out_last)
  );

  always_comb begin
    realign_high_lanes = 32'd0;
    for (int lane = 0; lane < Beat; lane++)
    if (lane >= realign_out_bytes) realign_high_lanes[lane*8+:8] = 8'hFF;
  end

  f_realign_full_beats :
  assert property (@(posedge clk)
      !rst_n || !realign_out_valid || realign_out_last || realign_out_bytes == 3'd4);
  f_realign_bytes_range :
  assert property (@(posedge clk)
      !rst_n || !realign_out_valid || (realign_out_bytes >= 3'd1 && realign_out_bytes <= 3'd4));
  f_realign_zero_lanes :
  assert property (@(posedge clk)
      !rst_n || !realign_out_valid || (realign_out_data & realign_high_lanes) == 32'd0);
  f_realign_out_held :
  assert property (@(posedge clk)
      !past_valid || !realign_prev_stall ||
      (realign_out_valid && {realign_out_data, realign_out_bytes, realign_out_last} == realign_prev_out));

endmodule
