module en_rst_sync_chk (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  a_assert_follows :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out)
  else $error("en_rst_sync: output released while input asserted");

  a_release_late :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in) && $past(rst_n_in, 2))
  else $error("en_rst_sync: output released before two clean edges");

  a_release_on_time :
  assert property (@(posedge clk) rst_n_in && $past(rst_n_in) && $past(rst_n_in, 2) |-> rst_n_out)
  else $error("en_rst_sync: output still asserted two edges after release");

  // checked without a clock, because the assertion must not wait for an edge
  always_comb begin
    a_async_assert :
    assert final (rst_n_in || !rst_n_out)
    else $error("en_rst_sync: output high while input asserted");
  end

endmodule

bind en_rst_sync en_rst_sync_chk u_chk (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);
