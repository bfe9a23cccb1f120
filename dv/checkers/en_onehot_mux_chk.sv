module en_onehot_mux_chk #(
    parameter int N = 2
) (
    input logic [N-1:0] sel
);

  always_comb begin
    a_one_hot :
    assert final ($onehot0(sel))
    else $error("en_onehot_mux: select %b not one-hot", sel);
  end

endmodule

bind en_onehot_mux en_onehot_mux_chk #(
    .N(N)
) u_chk (
    .sel(sel)
);
