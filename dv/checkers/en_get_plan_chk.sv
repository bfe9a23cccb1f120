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
  logic [ 2:0] req_l;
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
      req_l       <= plan_l;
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

  // step 1 and step 2 stated on sets
  logic [15:0] sup      [4];
  logic [15:0] hit      [4];
  logic [ 3:0] usable;
  logic [ 3:0] single;
  logic [ 3:0] candidate;
  logic [ 3:0] first;
  logic [15:0] repaired;
  logic [15:0] leftover;
  logic [ 3:0] eligible;
  logic        too_few;

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      sup[r] = r < req_m ? req_support[16*r+:16] & data_mask[15:0] : 16'd0;
      hit[r] = sup[r] & erased_data[15:0];
      usable[r] = r < req_m && (req_erased & (20'd1 << (int'(req_k) + r))) == 20'd0;
      single[r] = $countones(hit[r]) == 1;
      candidate[r] = r < req_l && usable[r] && single[r];
    end

    // the lowest candidate of each shard repairs it
    repaired = 16'd0;
    for (int r = 0; r < 4; r++) begin
      first[r] = candidate[r];
      for (int q = 0; q < r; q++) if (candidate[q] && hit[q] == hit[r]) first[r] = 1'b0;
      if (first[r]) repaired = repaired | hit[r];
    end

    leftover = erased_data[15:0] & ~repaired;
    for (int r = 0; r < 4; r++) eligible[r] = usable[r] && !first[r] && (sup[r] & leftover) != 0;
    too_few = $countones(eligible) < $countones(leftover);
  end

  // place of a row in step 2: global rows first, then local rows
  function automatic int rank(input int r, input int m, input int l);
    return r >= l ? r - l : r + m - l;
  endfunction

  logic [3:0] chosen_local;
  logic       local_shared;
  logic [3:0] solved;
  logic       order_broken;

  always_comb begin
    for (int r = 0; r < 4; r++) chosen_local[r] = res_rows[r] && r < req_l && single[r];
    local_shared = 1'b0;
    for (int r = 0; r < 4; r++)
      for (int q = 0; q < r; q++)
        if (chosen_local[q] && chosen_local[r] && hit[q] == hit[r]) local_shared = 1'b1;

    solved = res_rows & ~first;
    order_broken = 1'b0;
    for (int r = 0; r < 4; r++)
      for (int q = 0; q < 4; q++)
        if (solved[r] && eligible[q] && !res_rows[q] &&
            rank(q, int'(req_m), int'(req_l)) < rank(r, int'(req_m), int'(req_l)))
          order_broken = 1'b1;
  end

  // plain Reed-Solomon case: l = 0, every row over all data shards, E within m
  logic        full;
  logic [19:0] lowest;
  int          count;

  always_comb begin
    full = req_l == 3'd0 && erased_data != 20'd0 && $countones(req_erased) <= req_m;
    for (int r = 0; r < 4; r++) if (r < req_m && sup[r] != data_mask[15:0]) full = 1'b0;
    lowest = 20'd0;
    count  = 0;
    for (int i = 0; i < 20; i++) begin
      if (!req_erased[i] && count < req_k) begin
        lowest[i] = 1'b1;
        count++;
      end
    end
  end

  // the plan by the rule of the interface document, one row at a time
  logic [24:0] expected;

  always_comb begin
    logic [ 3:0] rows;
    logic [15:0] done;
    logic [15:0] rest;
    logic [15:0] read;
    logic [ 1:0] row;
    int          need;
    int          globals;

    rows = 4'd0;
    done = 16'd0;
    read = 16'd0;
    for (int j = 0; j < 4; j++) begin
      if (j < req_l && usable[j] && $countones(hit[j]) == 1 && (hit[j] & done) == 16'd0) begin
        rows[j] = 1'b1;
        done    = done | hit[j];
        read    = read | sup[j];
      end
    end

    rest = erased_data[15:0] & ~done;
    need = $countones(rest);
    globals = int'(req_m) - int'(req_l);
    for (int j = 0; j < 4; j++) begin
      row = 2'(j < globals ? int'(req_l) + j : j - globals);
      if (j < req_m && need != 0 && usable[row] && !rows[row] && (sup[row] & rest) != 16'd0)
      begin
        rows[row] = 1'b1;
        read      = read | sup[row];
        need--;
      end
    end

    if (need != 0) expected = {1'b1, 24'd0};
    else expected = {1'b0, rows, ({16'd0, rows} << req_k) | {4'd0, read & ~erased_data[15:0]}};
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

  a_unrec_rule :
  assert property (res_valid |-> res_unrecoverable == too_few)
  else $error("en_get_plan: unrecoverable %0d, but %0d usable rows hold the %0d shards left",
              res_unrecoverable, $countones(eligible), $countones(leftover));

  a_unrec_empty :
  assert property (res_valid && res_unrecoverable |->
      erased_data != 20'd0 && res_rows == 4'd0 && res_survivors == 20'd0)
  else $error("en_get_plan: unrecoverable with no erased data shard, or with rows or survivors");

  // step 1
  a_local_once :
  assert property (res_valid |-> !local_shared)
  else $error("en_get_plan: two local rows of %h repair the same shard", res_rows);

  a_local_rule :
  assert property (res_valid && !res_unrecoverable |-> chosen_local == first)
  else $error("en_get_plan: local rows %h with one erased shard, step 1 gives %h", chosen_local,
              first);

  // step 2
  a_solve_useful :
  assert property (res_valid && !res_unrecoverable |-> (solved & ~eligible) == 4'd0)
  else $error("en_get_plan: rows %h of step 2 hold no shard left by step 1", solved);

  a_solve_order :
  assert property (res_valid |-> !order_broken)
  else $error("en_get_plan: rows %h of step 2 pass over a usable row of %h", solved, eligible);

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

  a_surv_lowest :
  assert property (res_valid && full |-> res_survivors == lowest)
  else $error("en_get_plan: survivors %h of a plain Reed-Solomon plan, expected %h",
              res_survivors, lowest);

  // whole plan
  a_reference :
  assert property (res_valid |-> {res_unrecoverable, res_rows, res_survivors} == expected)
  else $error("en_get_plan: result %0d %h %h, the plan gives %0d %h %h", res_unrecoverable,
              res_rows, res_survivors, expected[24], expected[23:20], expected[19:0]);

  // cover points of the test plan, one per taken result
  logic       taken;
  logic       tie;
  logic [3:0] skipped;

  always_comb begin
    taken = res_valid && res_ready;
    tie = 1'b0;
    for (int r = 0; r < 4; r++)
      for (int q = 0; q < r; q++)
        if (candidate[q] && candidate[r] && hit[q] == hit[r]) tie = 1'b1;
    for (int r = 0; r < 4; r++)
      skipped[r] = usable[r] && !first[r] && leftover != 16'd0 && (sup[r] & leftover) == 16'd0;
  end

  cp_plan_local : cover property (taken && !res_unrecoverable && (res_rows & first) != 4'd0);
  cp_plan_solve : cover property (taken && !res_unrecoverable && solved != 4'd0);
  cp_plan_tie : cover property (taken && !res_unrecoverable && tie);
  cp_plan_skip : cover property (taken && !res_unrecoverable && skipped != 4'd0);
  cp_plan_too_few : cover property (taken && res_unrecoverable);
  cp_plan_small : cover property (taken && !res_unrecoverable && erased_data != 20'd0 &&
                                  $countones(res_survivors) < int'(req_k));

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
