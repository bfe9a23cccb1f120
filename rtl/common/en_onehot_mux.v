module en_onehot_mux #(
    parameter integer N     = 2,
    parameter integer WIDTH = 8
) (
    input  wire [      N-1:0] sel,
    input  wire [N*WIDTH-1:0] data,
    output reg  [  WIDTH-1:0] out
);

  integer i;
  always @* begin
    out = {WIDTH{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      out = out | (data[i*WIDTH+:WIDTH] & {WIDTH{sel[i]}});
    end
  end

endmodule
