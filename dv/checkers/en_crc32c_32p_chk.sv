module en_crc32c_32p_chk (
    input logic       clk,
    input logic [5:0] bytes
);

  localparam int MaxBytes = 32;

  a_bytes_range :
  assert property (@(posedge clk) !$isunknown(bytes) |-> int'(bytes) <= MaxBytes)
  else $error("en_crc32c_32p: bytes %0d above %0d", bytes, MaxBytes);

endmodule

bind en_crc32c_32p en_crc32c_32p_chk u_chk (
    .clk  (clk),
    .bytes(bytes)
);
