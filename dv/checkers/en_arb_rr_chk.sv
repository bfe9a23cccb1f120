module en_arb_rr_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] grant,
    input logic         advance
);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, advance}))
  else $error("en_arb_rr: req or advance unknown");

  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("en_arb_rr: grant %b not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("en_arb_rr: grant %b without request %b", grant, req);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) |req |-> |grant)
  else $error("en_arb_rr: requests %b without grant", req);

  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !advance && |grant ##1 $stable(
      req
  ) |-> $stable(
      grant
  ))
  else $error("en_arb_rr: grant moved without advance");

endmodule

bind en_arb_rr en_arb_rr_chk #(
    .N(N)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .grant  (grant),
    .advance(advance)
);
