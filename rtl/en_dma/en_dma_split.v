module en_dma_split #(
    parameter integer LEN_W  = 24,
    parameter integer META_W    = 8,
    parameter integer BURST_MAX = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              cmd_valid,
    output wire              cmd_ready,
    input  wire [      63:0] cmd_addr,
    input  wire [   LEN_W:0] cmd_span,
    input  wire [META_W-1:0] cmd_meta,
    output reg               burst_valid,
    input  wire              burst_ready,
    output reg  [      57:0] burst_beat,
    output reg  [       3:0] burst_count,
    output reg  [       5:0] burst_lo,
    output reg  [       6:0] burst_hi,
    output reg               burst_last,
    output reg  [META_W-1:0] burst_meta
);

  localparam integer SPAN_W = LEN_W + 1;
  localparam integer REM_W = SPAN_W - 6;

  reg              split_busy;
  reg [      57:0] split_beat;
  reg [SPAN_W-1:0] split_span;
  reg              split_first;
  reg [       5:0] split_lo;
  reg [META_W-1:0] split_meta;

  localparam [6:0] LIMIT = BURST_MAX[6:0];

  // beats up to the 4 KiB boundary, capped at the burst limit
  wire [      6:0] split_to_page = 7'd64 - {1'b0, split_beat[5:0]};
  wire [      4:0] split_max = (split_to_page > LIMIT) ? LIMIT[4:0] : split_to_page[4:0];

  // span counts bytes from the current beat start to the last byte, minus one
  wire [REM_W-1:0] split_rem = split_span[SPAN_W-1:6];
  wire             split_fits = (split_rem < {{(REM_W - 5) {1'b0}}, split_max});
  wire [      3:0] split_count = split_fits ? split_rem[3:0] : (split_max[3:0] - 4'd1);
  wire [      6:0] split_hi = split_fits ? ({1'b0, split_span[5:0]} + 7'd1) : 7'd64;

  wire             split_step = split_busy && (!burst_valid || burst_ready);
  wire             split_done = split_step && split_fits;

  assign cmd_ready = !split_busy || split_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_busy  <= 1'b0;
      split_first <= 1'b0;
      burst_valid <= 1'b0;
    end else begin
      if (split_step) begin
        burst_valid <= 1'b1;
      end else if (burst_ready) begin
        burst_valid <= 1'b0;
      end

      if (cmd_valid && cmd_ready) begin
        split_busy  <= 1'b1;
        split_first <= 1'b1;
      end else if (split_done) begin
        split_busy <= 1'b0;
      end else if (split_step) begin
        split_first <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      split_beat <= cmd_addr[63:6];
      split_span <= cmd_span;
      split_lo   <= cmd_addr[5:0];
      split_meta <= cmd_meta;
    end else if (split_step) begin
      split_beat <= split_beat + {53'd0, split_max};
      split_span <= split_span - {{(SPAN_W - 11) {1'b0}}, split_max, 6'd0};
    end

    if (split_step) begin
      burst_beat  <= split_beat;
      burst_count <= split_count;
      burst_lo    <= split_first ? split_lo : 6'd0;
      burst_hi    <= split_hi;
      burst_last  <= split_fits;
      burst_meta  <= split_meta;
    end
  end

endmodule
