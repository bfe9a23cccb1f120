module en_lzd_in (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         busy,
    input  wire         drop,
    input  wire         ldin_valid,
    output wire         ldin_ready,
    input  wire [255:0] ldin_data,
    input  wire         ldin_last,
    input  wire [ 11:0] retire_word,
    output wire [ 11:0] in_words,
    output wire         in_done,
    input  wire [  8:0] parse_pos,
    output wire [511:0] parse_view,
    input  wire [  3:0] ext_word,
    output wire [511:0] ext_data
);

  localparam integer SLOTS = 16;
  localparam integer SLOT_W = 4;
  localparam integer WORD_W = 12;

  reg  [WORD_W-1:0] in_count;
  reg               in_last_seen;
  reg               in_room;
  reg  [     255:0] in_ring                                 [0:SLOTS-1];

  wire [WORD_W-1:0] in_held = in_count - retire_word;
  wire              in_take = ldin_valid && ldin_ready;
  wire              in_store = in_take && !drop;

  assign ldin_ready = busy && !in_last_seen && (drop || in_room);
  assign in_words   = in_count;
  assign in_done    = in_last_seen;

  // word count and end of payload
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count     <= {WORD_W{1'b0}};
      in_last_seen <= 1'b0;
      in_room      <= 1'b1;
    end else if (start) begin
      in_count     <= {WORD_W{1'b0}};
      in_last_seen <= 1'b0;
      in_room      <= 1'b1;
    end else begin
      in_room <= (in_held < SLOTS[WORD_W-1:0] - 1'b1) ||
          ((in_held == SLOTS[WORD_W-1:0] - 1'b1) && !in_store);
      if (in_store) begin
        in_count <= in_count + 1'b1;
      end
      if (in_take && ldin_last) begin
        in_last_seen <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_store) begin
      in_ring[in_count[SLOT_W-1:0]] <= ldin_data;
    end
  end

  // 64 bytes from the parse position, from which the parser takes its next window
  wire [SLOT_W-1:0] in_parse_w0 = parse_pos[8:5];
  wire [SLOT_W-1:0] in_parse_w1 = in_parse_w0 + 4'd1;
  wire [SLOT_W-1:0] in_parse_w2 = in_parse_w0 + 4'd2;
  wire [     767:0] in_parse_win = {in_ring[in_parse_w2], in_ring[in_parse_w1], in_ring[in_parse_w0]};

  assign parse_view = in_parse_win[{2'b00, parse_pos[4:0], 3'b000}+:512];

  // extractor words
  wire [SLOT_W-1:0] in_ext_lo = ext_word;
  wire [SLOT_W-1:0] in_ext_hi = in_ext_lo + 1'b1;

  assign ext_data = {in_ring[in_ext_hi], in_ring[in_ext_lo]};

endmodule
