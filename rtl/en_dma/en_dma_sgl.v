module en_dma_sgl #(
    parameter integer BEATS = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sgl_cmd_valid,
    output wire         sgl_cmd_ready,
    input  wire [ 63:0] sgl_cmd_addr,
    input  wire [ 15:0] sgl_cmd_cnt,
    input  wire [  3:0] sgl_cmd_job,
    output wire         sgl_seg_valid,
    input  wire         sgl_seg_ready,
    output wire [ 63:0] sgl_seg_addr,
    output wire [ 31:0] sgl_seg_len,
    output wire         sgl_seg_last,
    output wire         sgl_seg_err,
    output wire         rd_valid,
    input  wire         rd_ready,
    output wire [ 63:0] rd_addr,
    output wire [ 23:0] rd_len,
    output wire [  3:0] rd_job,
    output wire         rd_eop,
    input  wire         dat_valid,
    input  wire [511:0] dat_data,
    input  wire         dat_eop,
    input  wire         dat_err,
    output wire         credit,
    output wire [ 15:0] busy
);

  localparam integer CHUNK = 16;
  localparam integer BEAT_W = 4 * 96 + 2;
  localparam [23:0] CHUNK_BYTES = 24'd256;

  // list reads in chunks of 16 entries, so a burst needs few credits
  reg         gen_busy;
  reg  [63:0] gen_addr;
  reg  [15:0] gen_left;
  reg  [ 3:0] gen_job;
  wire        gen_final = (gen_left <= CHUNK[15:0]);
  wire        cnt_ready;

  assign sgl_cmd_ready = !gen_busy && cnt_ready;
  assign rd_valid      = gen_busy;
  assign rd_addr       = gen_addr;
  assign rd_len        = gen_final ? {4'd0, gen_left, 4'd0} : CHUNK_BYTES;
  assign rd_job        = gen_job;
  assign rd_eop        = gen_final;
  assign busy          = gen_busy ? (16'd1 << gen_job) : 16'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_busy <= 1'b0;
      gen_left <= 16'd0;
    end else if (sgl_cmd_valid && sgl_cmd_ready) begin
      gen_busy <= 1'b1;
      gen_left <= sgl_cmd_cnt;
    end else if (rd_valid && rd_ready) begin
      gen_left <= gen_left - CHUNK[15:0];
      if (gen_final) begin
        gen_busy <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sgl_cmd_valid && sgl_cmd_ready) begin
      gen_addr <= sgl_cmd_addr;
      gen_job  <= sgl_cmd_job;
    end else if (rd_valid && rd_ready) begin
      gen_addr <= {gen_addr[63:8] + 56'd1, gen_addr[7:0]};
    end
  end

  // entry counts of the lists in flight
  wire [15:0] cnt_out;
  wire        cnt_valid;
  wire        cnt_pop;
  wire [ 2:0] cnt_count_unused;

  en_fifo #(
      .WIDTH(16),
      .DEPTH(4)
  ) u_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sgl_cmd_valid && !gen_busy),
      .in_ready (cnt_ready),
      .in_data  (sgl_cmd_cnt),
      .out_valid(cnt_valid),
      .out_ready(cnt_pop),
      .out_data (cnt_out),
      .count    (cnt_count_unused)
  );

  // beats of entries, address and length only
  wire [         BEAT_W-1:0] beat_in;
  wire [         BEAT_W-1:0] beat_out;
  wire                       beat_valid;
  wire                       beat_pop;
  wire                       beat_ready_unused;
  wire [$clog2(BEATS+1)-1:0] beat_count_unused;
  wire [              127:0] dat_pad_unused;

  genvar e;
  generate
    for (e = 0; e < 4; e = e + 1) begin : g_entry
      assign beat_in[e*96+:96] = dat_data[e*128+:96];
      assign dat_pad_unused[e*32+:32] = dat_data[e*128+96+:32];
    end
  endgenerate
  assign beat_in[BEAT_W-1-:2] = {dat_eop, dat_err};

  en_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEATS)
  ) u_beat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dat_valid),
      .in_ready (beat_ready_unused),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_out),
      .count    (beat_count_unused)
  );

  assign credit = beat_pop;

  // segments in list order
  reg  [ 1:0] seg_entry;
  reg  [15:0] seg_index;
  reg         seg_drop;
  wire        beat_eop = beat_out[BEAT_W-1];
  wire        beat_err = beat_out[BEAT_W-2];
  wire [95:0] seg_word = beat_out[seg_entry*96+:96];
  wire        seg_final = (seg_index == (cnt_out - 16'd1));
  wire        seg_valid = beat_valid && cnt_valid && !seg_drop;
  wire        seg_last = beat_err || seg_final;
  wire        seg_room;
  wire        seg_take = seg_valid && seg_room;
  wire [ 1:0] seg_count_unused;

  // segments leave through a register stage
  en_fifo #(
      .WIDTH(64 + 32 + 2),
      .DEPTH(2)
  ) u_seg (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(seg_valid),
      .in_ready(seg_room),
      .in_data({
        beat_err, seg_last, beat_err ? 32'd0 : seg_word[95:64], beat_err ? 64'd0 : seg_word[63:0]
      }),
      .out_valid(sgl_seg_valid),
      .out_ready(sgl_seg_ready),
      .out_data({sgl_seg_err, sgl_seg_last, sgl_seg_len, sgl_seg_addr}),
      .count(seg_count_unused)
  );

  assign cnt_pop  = seg_take && seg_last;
  assign beat_pop = (seg_take && (seg_last || (seg_entry == 2'd3))) || (seg_drop && beat_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_entry <= 2'd0;
      seg_index <= 16'd0;
      seg_drop  <= 1'b0;
    end else if (seg_take) begin
      if (seg_last) begin
        seg_entry <= 2'd0;
        seg_index <= 16'd0;
        seg_drop  <= beat_err && !beat_eop;
      end else begin
        seg_entry <= seg_entry + 2'd1;
        seg_index <= seg_index + 16'd1;
      end
    end else if (seg_drop && beat_valid && beat_eop) begin
      seg_drop <= 1'b0;
    end
  end

endmodule
