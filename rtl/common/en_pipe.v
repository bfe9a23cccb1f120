module en_pipe #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              pipe_main_valid;
  reg  [WIDTH-1:0] pipe_main_data;
  reg              pipe_skid_valid;
  reg  [WIDTH-1:0] pipe_skid_data;

  wire             pipe_push = in_valid && !pipe_skid_valid;
  wire             pipe_load = !pipe_main_valid || out_ready;

  assign in_ready  = !pipe_skid_valid;
  assign out_valid = pipe_main_valid;
  assign out_data  = pipe_main_data;

  // output register, refilled from the skid register first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_main_valid <= 1'b0;
      pipe_skid_valid <= 1'b0;
    end else begin
      if (pipe_load) begin
        pipe_main_valid <= pipe_skid_valid || pipe_push;
        pipe_skid_valid <= 1'b0;
      end else if (pipe_push) begin
        pipe_skid_valid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_load) begin
      pipe_main_data <= pipe_skid_valid ? pipe_skid_data : in_data;
    end
    if (pipe_push && !pipe_load) begin
      pipe_skid_data <= in_data;
    end
  end

endmodule
