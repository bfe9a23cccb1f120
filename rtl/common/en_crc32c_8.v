module en_crc32c_8 (
    input  wire [31:0] crc_in,
    input  wire [63:0] data,
    input  wire [ 3:0] bytes,
    output wire [31:0] crc_out
);

  localparam integer CRC_BYTES = 8;

  wire [31:0] crc_fold;
  wire [31:0] crc_adv;

  en_crc32c_fold #(
      .BYTES(CRC_BYTES)
  ) u_fold (
      .data (data),
      .bytes(bytes),
      .fold (crc_fold)
  );

  en_crc32c_adv #(
      .BYTES(CRC_BYTES)
  ) u_adv (
      .crc_in (crc_in),
      .bytes  (bytes),
      .crc_out(crc_adv)
  );

  assign crc_out = crc_adv ^ crc_fold;

endmodule
