module en_pack #(
    parameter integer IN_BYTES  = 32,
    parameter integer OUT_BYTES = 32
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           in_valid,
    output wire                           in_ready,
    input  wire [         IN_BYTES*8-1:0] in_data,
    input  wire [ $clog2(IN_BYTES+1)-1:0] in_bytes,
    input  wire                           in_last,
    output wire                           out_valid,
    input  wire                           out_ready,
    output wire [        OUT_BYTES*8-1:0] out_data,
    output wire [$clog2(OUT_BYTES+1)-1:0] out_bytes,
    output wire                           out_last
);

  localparam integer IN_CNT_W = $clog2(IN_BYTES + 1);
  localparam integer OUT_CNT_W = $clog2(OUT_BYTES + 1);
  localparam integer OUT_SHIFT = $clog2(OUT_BYTES);
  localparam integer MAX_BYTES = (IN_BYTES > OUT_BYTES) ? IN_BYTES : OUT_BYTES;
  localparam integer SLOTS = 2 + (MAX_BYTES + OUT_BYTES - 1) / OUT_BYTES;
  localparam integer BUF_BYTES = SLOTS * OUT_BYTES;
  localparam integer BUF_W = BUF_BYTES * 8;
  localparam integer FILL_W = $clog2(BUF_BYTES + 1);
  localparam integer SLOT_W = FILL_W - OUT_SHIFT;
  localparam integer ROOM_BYTES = BUF_BYTES - MAX_BYTES;
  localparam [FILL_W-1:0] FILL_WORD = OUT_BYTES[FILL_W-1:0];
  localparam [FILL_W-1:0] FILL_ROOM = ROOM_BYTES[FILL_W-1:0];
  localparam [OUT_CNT_W-1:0] CNT_FULL = OUT_BYTES[OUT_CNT_W-1:0];

  reg  [          BUF_W-1:0] pack_buf;
  reg  [         FILL_W-1:0] pack_fill;
  reg  [          SLOTS-1:0] pack_last;
  reg  [SLOTS*OUT_CNT_W-1:0] pack_cnt;

  wire                       pack_push = in_valid && in_ready;
  wire                       pack_pop = out_valid && out_ready;

  // output word
  assign out_valid = (pack_fill >= FILL_WORD);
  assign out_last  = pack_last[0];
  assign out_bytes = pack_last[0] ? pack_cnt[OUT_CNT_W-1:0] : CNT_FULL;
  assign in_ready  = (pack_fill <= FILL_ROOM);

  genvar lane;
  generate
    for (lane = 0; lane < OUT_BYTES; lane = lane + 1) begin : g_out_lane
      assign out_data[lane*8+:8] = (lane < out_bytes) ? pack_buf[lane*8+:8] : 8'd0;
    end
  endgenerate

  // append at the fill point, lanes above the new fill take stale bytes that the output masks
  wire [BUF_W-1:0] pack_shifted = {{(BUF_W - IN_BYTES * 8) {1'b0}}, in_data} << {pack_fill, 3'b000};
  wire [BUF_W-1:0] pack_buf_push;

  generate
    for (lane = 0; lane < BUF_BYTES; lane = lane + 1) begin : g_buf_lane
      assign pack_buf_push[lane*8+:8] = (pack_push && (lane >= pack_fill)) ?
          pack_shifted[lane*8+:8] : pack_buf[lane*8+:8];
    end
  endgenerate

  // a last input closes its word and the next packet starts in a fresh word
  wire [FILL_W-1:0] pack_end = pack_fill + {{(FILL_W - IN_CNT_W) {1'b0}}, in_bytes};
  wire pack_end_aligned = (pack_end[OUT_SHIFT-1:0] == {OUT_SHIFT{1'b0}});
  wire [SLOT_W-1:0] pack_close_slot = pack_end[FILL_W-1:OUT_SHIFT] -
      {{(SLOT_W - 1) {1'b0}}, (pack_end_aligned && (in_bytes != 0))};
  wire [FILL_W-1:0] pack_close_base = {pack_close_slot, {OUT_SHIFT{1'b0}}};
  wire [OUT_CNT_W-1:0] pack_close_cnt = pack_end[OUT_CNT_W-1:0] - pack_close_base[OUT_CNT_W-1:0];
  wire [FILL_W-1:0] pack_close_fill = pack_close_base + FILL_WORD;

  reg [FILL_W-1:0] pack_fill_push;
  reg [SLOTS-1:0] pack_last_push;
  reg [SLOTS*OUT_CNT_W-1:0] pack_cnt_push;

  integer slot;
  always @(*) begin
    pack_fill_push = pack_fill;
    pack_last_push = pack_last;
    pack_cnt_push  = pack_cnt;
    if (pack_push && in_last) begin
      pack_fill_push = pack_close_fill;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (pack_close_slot == slot[SLOT_W-1:0]) begin
          pack_last_push[slot] = 1'b1;
          pack_cnt_push[slot*OUT_CNT_W+:OUT_CNT_W] = pack_close_cnt;
        end
      end
    end else if (pack_push) begin
      pack_fill_push = pack_end;
    end
  end

  // retire the output word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_fill <= {FILL_W{1'b0}};
      pack_last <= {SLOTS{1'b0}};
    end else if (pack_pop) begin
      pack_fill <= pack_fill_push - FILL_WORD;
      pack_last <= {1'b0, pack_last_push[SLOTS-1:1]};
    end else begin
      pack_fill <= pack_fill_push;
      pack_last <= pack_last_push;
    end
  end

  always @(posedge clk) begin
    if (pack_pop) begin
      pack_buf <= {{(OUT_BYTES * 8) {1'b0}}, pack_buf_push[BUF_W-1:OUT_BYTES*8]};
      pack_cnt <= {{OUT_CNT_W{1'b0}}, pack_cnt_push[SLOTS*OUT_CNT_W-1:OUT_CNT_W]};
    end else begin
      pack_buf <= pack_buf_push;
      pack_cnt <= pack_cnt_push;
    end
  end

endmodule
