module en_realign #(
    parameter integer BEAT_BYTES = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          in_valid,
    output wire                          in_ready,
    input  wire [      BEAT_BYTES*8-1:0] in_data,
    input  wire [$clog2(BEAT_BYTES)-1:0] in_offset,
    input  wire                          in_last,
    input  wire [  $clog2(BEAT_BYTES):0] in_end,
    output wire                          out_valid,
    input  wire                          out_ready,
    output wire [      BEAT_BYTES*8-1:0] out_data,
    output wire [  $clog2(BEAT_BYTES):0] out_bytes,
    output wire                          out_last
);

  localparam integer OFF_W = $clog2(BEAT_BYTES);
  localparam integer BEAT_W = BEAT_BYTES * 8;
  localparam [OFF_W:0] BYTES_FULL = BEAT_BYTES[OFF_W:0];

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_HOLD = 2'd1;
  localparam [1:0] MODE_FLUSH = 2'd2;

  reg  [       1:0] realign_mode;
  reg  [BEAT_W-1:0] realign_hold;
  reg  [ OFF_W-1:0] realign_off;
  reg  [   OFF_W:0] realign_end;
  reg               realign_out_valid;
  reg  [BEAT_W-1:0] realign_out_data;
  reg  [   OFF_W:0] realign_out_bytes;
  reg               realign_out_last;

  wire              realign_advance = !realign_out_valid || out_ready;
  wire              realign_take = in_valid && in_ready;

  assign in_ready  = realign_advance;
  assign out_valid = realign_out_valid;
  assign out_data  = realign_out_data;
  assign out_bytes = realign_out_bytes;
  assign out_last  = realign_out_last;

  // output beat from the held beat and the incoming one, whose top lane is never needed
  wire [2*BEAT_W-9:0] realign_pair = {in_data[BEAT_W-9:0], realign_hold};
  wire [  BEAT_W-1:0] realign_beat = realign_pair[{1'b0, realign_off, 3'b000}+:BEAT_W];
  wire [     OFF_W:0] realign_off_ext = {1'b0, realign_off};

  // a last beat that fits behind the held bytes ends the packet now, a longer one leaves a tail
  wire                realign_fits = (in_end <= realign_off_ext);
  wire                realign_hold_emit = (realign_mode == MODE_HOLD) && realign_take;
  wire                realign_flush_emit = (realign_mode == MODE_FLUSH);
  wire                realign_emit = realign_hold_emit || realign_flush_emit;

  reg  [     OFF_W:0] realign_bytes;
  reg                 realign_last;

  always @(*) begin
    if (realign_flush_emit) begin
      realign_bytes = realign_end - realign_off_ext;
      realign_last  = 1'b1;
    end else if (in_last && realign_fits) begin
      realign_bytes = BYTES_FULL - realign_off_ext + in_end;
      realign_last  = 1'b1;
    end else begin
      realign_bytes = BYTES_FULL;
      realign_last  = 1'b0;
    end
  end

  wire [BEAT_W-1:0] realign_masked;

  genvar lane;
  generate
    for (lane = 0; lane < BEAT_BYTES; lane = lane + 1) begin : g_lane
      assign realign_masked[lane*8+:8] = (lane < realign_bytes) ? realign_beat[lane*8+:8] : 8'd0;
    end
  endgenerate

  // packet state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_mode <= MODE_IDLE;
    end else if (realign_advance) begin
      case (realign_mode)
        MODE_HOLD: begin
          if (realign_take && in_last) begin
            realign_mode <= realign_fits ? MODE_IDLE : MODE_FLUSH;
          end
        end
        default: begin
          if (realign_take) begin
            realign_mode <= in_last ? MODE_FLUSH : MODE_HOLD;
          end else begin
            realign_mode <= MODE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (realign_take) begin
      realign_hold <= in_data;
      if (in_last) begin
        realign_end <= in_end;
      end
      if (realign_mode != MODE_HOLD) begin
        realign_off <= in_offset;
      end
    end
  end

  // output stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_out_valid <= 1'b0;
    end else if (realign_advance) begin
      realign_out_valid <= realign_emit;
    end
  end

  always @(posedge clk) begin
    if (realign_advance && realign_emit) begin
      realign_out_data  <= realign_masked;
      realign_out_bytes <= realign_bytes;
      realign_out_last  <= realign_last;
    end
  end

endmodule
