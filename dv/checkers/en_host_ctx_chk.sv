module en_host_ctx_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ctx_ready,
    input logic       reg_rd_req,
    input logic       reg_rd_grant,
    input logic       reg_wr_valid,
    input logic [5:0] reg_wr_queue,
    input logic       fetch_rd_grant,
    input logic [5:0] fetch_rd_queue,
    input logic       cpl_rd_grant,
    input logic [5:0] cpl_rd_queue,
    input logic       ram_rd_en
);

  // one reader a cycle, and none before the sweep has cleared every word
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {reg_rd_grant, fetch_rd_grant, cpl_rd_grant}
  ))
  else $error("en_host_ctx: two readers granted in one cycle");

  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rd_en |-> ctx_ready)
  else $error("en_host_ctx: read before the context is cleared");

  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_valid |-> ctx_ready)
  else $error("en_host_ctx: register write during the clearing sweep");

  // a read of the word being written returns undefined data
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wr_valid |-> !reg_rd_grant &&
      !(fetch_rd_grant && fetch_rd_queue == reg_wr_queue) &&
      !(cpl_rd_grant && cpl_rd_queue == reg_wr_queue))
  else $error("en_host_ctx: read of queue %0d while it is written", reg_wr_queue);

  // the register path is served while the other readers take at most one cycle in three
  a_register_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rd_req && ctx_ready |-> ##[0:8] reg_rd_grant)
  else $error("en_host_ctx: register read of the context not served in 8 cycles");

endmodule

bind en_host_ctx en_host_ctx_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctx_ready     (ctx_ready),
    .reg_rd_req    (reg_rd_req),
    .reg_rd_grant  (reg_rd_grant),
    .reg_wr_valid  (reg_wr_valid),
    .reg_wr_queue  (reg_wr_queue),
    .fetch_rd_grant(fetch_rd_grant),
    .fetch_rd_queue(fetch_rd_queue),
    .cpl_rd_grant  (cpl_rd_grant),
    .cpl_rd_queue  (cpl_rd_queue),
    .ram_rd_en     (ram_rd_en)
);
