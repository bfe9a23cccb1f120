module en_arb_wrr #(
    parameter integer N        = 4,
    parameter integer WEIGHT_W = 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [         N-1:0] req,
    input  wire [N*WEIGHT_W-1:0] weight,
    output wire [         N-1:0] grant,
    input  wire                  advance
);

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

  reg  [       N-1:0] arb_mask;
  reg  [       N-1:0] arb_holder;
  reg  [WEIGHT_W-1:0] arb_used;
  reg  [WEIGHT_W-1:0] arb_weight;

  wire [       N-1:0] arb_req_masked = req & arb_mask;
  wire [       N-1:0] arb_pick_masked = arb_req_masked & ~below_or(arb_req_masked);
  wire [       N-1:0] arb_pick_all = req & ~below_or(req);
  wire [       N-1:0] arb_rr_grant = (|arb_req_masked) ? arb_pick_masked : arb_pick_all;
  wire                arb_keep = |(arb_holder & req);

  // the holder keeps the grant while it requests and has weight left
  assign grant = arb_keep ? arb_holder : arb_rr_grant;

  // weight of the granted requester, one-hot select
  integer sel;
  always @(*) begin
    arb_weight = {WEIGHT_W{1'b0}};
    for (sel = 0; sel < N; sel = sel + 1) begin
      arb_weight = arb_weight | ({WEIGHT_W{grant[sel]}} & weight[sel*WEIGHT_W+:WEIGHT_W]);
    end
  end

  wire [WEIGHT_W-1:0] arb_used_next = arb_keep ? arb_used + 1'b1 : {{(WEIGHT_W - 1) {1'b0}}, 1'b1};

  // a weight of zero acts as one
  wire arb_spent = (arb_used_next >= arb_weight);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask   <= {N{1'b1}};
      arb_holder <= {N{1'b0}};
      arb_used   <= {WEIGHT_W{1'b0}};
    end else if (advance && (|grant)) begin
      arb_mask   <= below_or(grant);
      arb_holder <= arb_spent ? {N{1'b0}} : grant;
      arb_used   <= arb_used_next;
    end else if (!arb_keep) begin
      arb_holder <= {N{1'b0}};
    end
  end

endmodule
