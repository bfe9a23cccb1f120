module en_arb_rr #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    output wire [N-1:0] grant,
    input  wire         advance
);

  // bit i of the result is set when any bit below i is set, in log depth
  function [N-1:0] below_or;
    input [N-1:0] bits;
    integer span;
    begin
      below_or = bits << 1;
      for (span = 1; span < N; span = span * 2) begin
        below_or = below_or | (below_or << span);
      end
    end
  endfunction

  reg  [N-1:0] arb_mask;
  wire [N-1:0] arb_req_masked = req & arb_mask;
  wire [N-1:0] arb_pick_masked = arb_req_masked & ~below_or(arb_req_masked);
  wire [N-1:0] arb_pick_all = req & ~below_or(req);

  // requesters at or after the pointer first, then wrap
  assign grant = (|arb_req_masked) ? arb_pick_masked : arb_pick_all;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask <= {N{1'b1}};
    end else if (advance && (|grant)) begin
      arb_mask <= below_or(grant);
    end
  end

endmodule
