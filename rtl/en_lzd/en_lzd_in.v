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
    output wire [175:0] parse_bytes,
    input  wire [  3:0] ext_word,
    output wire [511:0] ext_data
);

  localparam integer SLOTS = 16;
  localparam integer SLOT_W = 4;
  localparam integer WORD_W = 12;

  reg  [WORD_W-1:0] in_count;
  reg               in_last_seen;
  reg  [     255:0] in_ring                                 [0:SLOTS-1];

  wire [WORD_W-1:0] in_held = in_count - retire_word;
  wire              in_room = (in_held < SLOTS[WORD_W-1:0]);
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
    end else if (start) begin
      in_count     <= {WORD_W{1'b0}};
      in_last_seen <= 1'b0;
    end else begin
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

  // parse window of 22 bytes
  wire [SLOT_W-1:0] in_parse_lo = parse_pos[8:5];
  wire [SLOT_W-1:0] in_parse_hi = in_parse_lo + 1'b1;
  wire [     511:0] in_parse_win = {in_ring[in_parse_hi], in_ring[in_parse_lo]};

  assign parse_bytes = in_parse_win[{1'b0, parse_pos[4:0], 3'b000}+:176];

  // extractor words
  wire [SLOT_W-1:0] in_ext_lo = ext_word;
  wire [SLOT_W-1:0] in_ext_hi = in_ext_lo + 1'b1;

  assign ext_data = {in_ring[in_ext_hi], in_ring[in_ext_lo]};

endmodule
