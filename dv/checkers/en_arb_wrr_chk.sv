module en_arb_wrr_chk #(
    parameter int N        = 4,
    parameter int WEIGHT_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [         N-1:0] req,
    input logic [N*WEIGHT_W-1:0] weight,
    input logic [         N-1:0] grant,
    input logic                  advance
);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, advance}))
  else $error("en_arb_wrr: req or advance unknown");

  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("en_arb_wrr: grant %b not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("en_arb_wrr: grant %b without request %b", grant, req);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) |req |-> |grant)
  else $error("en_arb_wrr: requests %b without grant", req);

  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !advance && |grant ##1 $stable(
      req
  ) && $stable(
      weight
  ) |-> $stable(
      grant
  ))
  else $error("en_arb_wrr: grant moved without advance");

endmodule

bind en_arb_wrr en_arb_wrr_chk #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .weight (weight),
    .grant  (grant),
    .advance(advance)
);
