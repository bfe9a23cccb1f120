module en_crc32c_adv #(
    parameter integer BYTES = 32
) (
    input  wire [               31:0] crc_in,
    input  wire [$clog2(BYTES+1)-1:0] bytes,
    output wire [               31:0] crc_out
);

  localparam integer CNT_W = $clog2(BYTES + 1);
  localparam integer QUADS = BYTES / 4;
  localparam [31:0] CRC32C_POLY = 32'h82F63B78;

  // row i holds the state bits that feed bit i after the zero bytes
  function [1023:0] zero_matrix;
    input integer zero_bytes;
    integer column;
    integer step;
    integer out_bit;
    reg [31:0] state;
    begin
      zero_matrix = 1024'd0;
      for (column = 0; column < 32; column = column + 1) begin
        state = 32'd1 << column;
        for (step = 0; step < zero_bytes * 8; step = step + 1) begin
          state = state[0] ? ((state >> 1) ^ CRC32C_POLY) : (state >> 1);
        end
        for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin
          zero_matrix[out_bit*32+column] = state[out_bit];
        end
      end
    end
  endfunction

  wire [             1:0] adv_rem = bytes[1:0];
  wire [       CNT_W-3:0] adv_quad = bytes[CNT_W-1:2];
  wire [        4*32-1:0] adv_rem_cand;
  wire [(QUADS+1)*32-1:0] adv_quad_cand;
  reg  [            31:0] adv_rem_out;
  reg  [            31:0] adv_quad_out;

  // split the count into 4q + r to keep two short matrix stages
  genvar count;
  genvar row;
  generate
    for (count = 0; count < 4; count = count + 1) begin : g_rem
      localparam [1023:0] REM_MATRIX = zero_matrix(count);
      for (row = 0; row < 32; row = row + 1) begin : g_row
        assign adv_rem_cand[count*32+row] = ^(crc_in & REM_MATRIX[row*32+:32]);
      end
    end

    for (count = 0; count <= QUADS; count = count + 1) begin : g_quad
      localparam [1023:0] QUAD_MATRIX = zero_matrix(count * 4);
      for (row = 0; row < 32; row = row + 1) begin : g_row
        assign adv_quad_cand[count*32+row] = ^(adv_rem_out & QUAD_MATRIX[row*32+:32]);
      end
    end
  endgenerate

  integer sel_rem;
  integer sel_quad;

  always @(*) begin
    adv_rem_out = adv_rem_cand[0+:32];
    for (sel_rem = 1; sel_rem < 4; sel_rem = sel_rem + 1) begin
      if (adv_rem == sel_rem[1:0]) begin
        adv_rem_out = adv_rem_cand[sel_rem*32+:32];
      end
    end
  end

  always @(*) begin
    adv_quad_out = adv_quad_cand[0+:32];
    for (sel_quad = 1; sel_quad <= QUADS; sel_quad = sel_quad + 1) begin
      if (adv_quad == sel_quad[CNT_W-3:0]) begin
        adv_quad_out = adv_quad_cand[sel_quad*32+:32];
      end
    end
  end

  assign crc_out = adv_quad_out;

endmodule
