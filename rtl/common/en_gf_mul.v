module en_gf_mul (
    input  wire [7:0] a,
    input  wire [7:0] b,
    output wire [7:0] p
);

  localparam [8:0] GF_POLY = 9'h11D;

  reg [14:0] gf_prod;
  integer    bit_pos;

  // carry-less product, then reduce from the top
  always @(*) begin
    gf_prod = 15'd0;
    for (bit_pos = 0; bit_pos < 8; bit_pos = bit_pos + 1) begin
      if (b[bit_pos]) begin
        gf_prod = gf_prod ^ ({7'd0, a} << bit_pos);
      end
    end
    for (bit_pos = 14; bit_pos >= 8; bit_pos = bit_pos - 1) begin
      if (gf_prod[bit_pos]) begin
        gf_prod = gf_prod ^ ({6'd0, GF_POLY} << (bit_pos - 8));
      end
    end
  end

  assign p = gf_prod[7:0];

endmodule
