module en_crc32c_32p (
    input  wire         clk,
    input  wire [255:0] data,
    input  wire [  5:0] bytes,
    input  wire [ 31:0] crc_in,
    output wire [ 31:0] crc_out
);

  localparam integer CRC_BYTES = 32;

  wire [31:0] crc_fold;
  wire [31:0] crc_adv;
  reg  [31:0] crc_fold_s1;
  reg  [ 5:0] crc_bytes_s1;

  // data stage
  en_crc32c_fold #(
      .BYTES(CRC_BYTES)
  ) u_fold (
      .data (data),
      .bytes(bytes),
      .fold (crc_fold)
  );

  always @(posedge clk) begin
    crc_fold_s1  <= crc_fold;
    crc_bytes_s1 <= bytes;
  end

  // state stage
  en_crc32c_adv #(
      .BYTES(CRC_BYTES)
  ) u_adv (
      .crc_in (crc_in),
      .bytes  (crc_bytes_s1),
      .crc_out(crc_adv)
  );

  assign crc_out = crc_adv ^ crc_fold_s1;

endmodule
