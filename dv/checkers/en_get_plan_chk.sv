module en_get_plan_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        plan_valid,
    input logic        plan_ready,
    input logic [ 4:0] plan_k,
    input logic [ 2:0] plan_m,
    input logic [ 2:0] plan_l,
    input logic [63:0] plan_support,
    input logic [19:0] plan_erased,
    input logic        res_valid,
    input logic        res_ready,
    input logic        res_unrecoverable,
    input logic [ 3:0] res_rows,
    input logic [19:0] res_survivors
);

  localparam int BOUND = 40;

  default clocking cb @(posedge clk);
  endclocking

  // request in flight
  logic        busy;
  logic [ 4:0] req_k;
  logic [ 2:0] req_m;
  logic [63:0] req_support;
  logic [19:0] req_erased;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (plan_valid && plan_ready) begin
      busy <= 1'b1;
    end else if (res_valid && res_ready) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_valid && plan_ready) begin
      req_k       <= plan_k;
      req_m       <= plan_m;
      req_support <= plan_support;
      req_erased  <= plan_erased;
    end
  end

  // sets of the request and of the result
  logic [19:0] data_mask;
  logic [19:0] erased_data;
  logic [19:0] parity;
  logic [19:0] reach;
  logic [ 3:0] rows_hit;

  always_comb begin
    data_mask = ~(20'hFFFFF << req_k) & 20'h0FFFF;
    erased_data = req_erased & data_mask;
    parity = {16'd0, res_rows} << req_k;
    reach = 20'd0;
    for (int r = 0; r < 4; r++) begin
      rows_hit[r] = (req_support[16*r+:16] & erased_data[15:0]) != 16'd0;
      if (res_rows[r]) reach = reach | ({4'd0, req_support[16*r+:16]} & data_mask);
    end
  end

  default disable iff (!rst_n);

  // handshakes
  a_plan_held :
  assert property (plan_valid && !plan_ready |=> plan_valid && $stable(
      {plan_k, plan_m, plan_l, plan_support, plan_erased}
  ))
  else $error("en_get_plan: request dropped or changed while stalled");

  a_res_held :
  assert property (res_valid && !res_ready |=> res_valid && $stable(
      {res_unrecoverable, res_rows, res_survivors}
  ))
  else $error("en_get_plan: result dropped or changed while stalled");

  a_one_plan :
  assert property (plan_ready |-> !busy)
  else $error("en_get_plan: ready for a request while one is in flight");

  a_res_owned :
  assert property (res_valid |-> busy)
  else $error("en_get_plan: result without a request");

  a_bound :
  assert property (plan_valid && plan_ready |-> ##[1:BOUND] res_valid)
  else $error("en_get_plan: no result within %0d cycles", BOUND);

  // rows
  a_rows_count :
  assert property (res_valid && !res_unrecoverable |->
      $countones(res_rows) == $countones(erased_data))
  else $error("en_get_plan: %0d rows for %0d erased data shards", $countones(res_rows),
              $countones(erased_data));

  a_rows_present :
  assert property (res_valid |-> ({1'b0, res_rows} >> req_m) == 5'd0)
  else $error("en_get_plan: row %h beyond m = %0d", res_rows, req_m);

  a_rows_live :
  assert property (res_valid |-> (parity & req_erased) == 20'd0)
  else $error("en_get_plan: chosen row of an erased parity shard, rows %h erased %h", res_rows,
              req_erased);

  a_rows_useful :
  assert property (res_valid |-> (res_rows & ~rows_hit) == 4'd0)
  else $error("en_get_plan: chosen row without an erased data shard, rows %h", res_rows);

  a_unrec_empty :
  assert property (res_valid && res_unrecoverable |->
      erased_data != 20'd0 && res_rows == 4'd0 && res_survivors == 20'd0)
  else $error("en_get_plan: unrecoverable with no erased data shard, or with rows or survivors");

  // survivors
  a_surv_parity :
  assert property (res_valid |-> (parity & ~res_survivors) == 20'd0)
  else $error("en_get_plan: survivors %h miss a chosen parity shard, rows %h", res_survivors,
              res_rows);

  a_surv_erased :
  assert property (res_valid |-> (res_survivors & req_erased) == 20'd0)
  else $error("en_get_plan: survivors %h hold an erased shard of %h", res_survivors, req_erased);

  a_surv_support :
  assert property (res_valid |-> res_survivors == (parity | (reach & ~req_erased)))
  else $error("en_get_plan: survivors %h are not the chosen rows %h and their support",
              res_survivors, res_rows);

endmodule

bind en_get_plan en_get_plan_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .plan_valid       (plan_valid),
    .plan_ready       (plan_ready),
    .plan_k           (plan_k),
    .plan_m           (plan_m),
    .plan_l           (plan_l),
    .plan_support     (plan_support),
    .plan_erased      (plan_erased),
    .res_valid        (res_valid),
    .res_ready        (res_ready),
    .res_unrecoverable(res_unrecoverable),
    .res_rows         (res_rows),
    .res_survivors    (res_survivors)
);
