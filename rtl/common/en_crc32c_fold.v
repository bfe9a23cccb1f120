module en_crc32c_fold #(
    parameter integer BYTES = 32
) (
    input  wire [        BYTES*8-1:0] data,
    input  wire [$clog2(BYTES+1)-1:0] bytes,
    output wire [               31:0] fold
);

  localparam integer DATA_W = BYTES * 8;
  localparam integer CNT_W = $clog2(BYTES + 1);
  localparam [31:0] CRC32C_POLY = 32'h82F63B78;
  localparam [CNT_W-1:0] CNT_ALL = BYTES[CNT_W-1:0];

  // row i holds the window bits that feed crc bit i, from a zero start
  function [32*DATA_W-1:0] fold_matrix;
    input integer width;
    integer bit_pos;
    integer out_bit;
    reg [31:0] column;
    begin
      fold_matrix = {(32 * DATA_W) {1'b0}};
      column = CRC32C_POLY;
      for (bit_pos = width - 1; bit_pos >= 0; bit_pos = bit_pos - 1) begin
        for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin
          fold_matrix[out_bit*width+bit_pos] = column[out_bit];
        end
        column = column[0] ? ((column >> 1) ^ CRC32C_POLY) : (column >> 1);
      end
    end
  endfunction

  localparam [32*DATA_W-1:0] FOLD_MATRIX = fold_matrix(DATA_W);

  // leading zero bytes do not change a crc that starts from zero, so the valid bytes are
  // moved to the top of the window and one fixed matrix serves every length
  wire [ CNT_W-1:0] fold_pad = CNT_ALL - bytes;
  wire [DATA_W-1:0] fold_window = data << {fold_pad, 3'b000};

  genvar row;
  generate
    for (row = 0; row < 32; row = row + 1) begin : g_row
      assign fold[row] = ^(fold_window & FOLD_MATRIX[row*DATA_W+:DATA_W]);
    end
  endgenerate

endmodule
