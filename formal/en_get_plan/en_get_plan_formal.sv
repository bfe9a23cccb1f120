// covers: REQ-GET-064 REQ-GET-065
module en_get_plan_formal (
    input logic        clk,
    input logic        plan_valid,
    input logic [ 4:0] plan_k,
    input logic [ 2:0] plan_m,
    input logic [ 2:0] plan_l,
    input logic [63:0] plan_support,
    input logic [19:0] plan_erased,
    input logic        res_ready
);

  localparam int KMax = 8;
  localparam int Bound = 40;

  // states of the design
  localparam [2:0] Idle = 3'd0;
  localparam [2:0] Load = 3'd1;
  localparam [2:0] Local = 3'd2;
  localparam [2:0] Solve = 3'd3;
  localparam [2:0] Done = 3'd4;
  localparam [2:0] Result = 3'd5;

  logic        plan_ready;
  logic        res_valid;
  logic        res_unrecoverable;
  logic [ 3:0] res_rows;
  logic [19:0] res_survivors;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  en_get_plan dut (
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

  // legal requests
  wire [15:0] in_mask = ~(16'hFFFF << plan_k);

  always @(*) begin
    if (plan_valid) begin
      assume (plan_k != 5'd0 && plan_k <= KMax);
      assume (plan_m <= 3'd4 && plan_l <= plan_m);
      for (int r = 0; r < 4; r++) assume ((plan_support[16*r+:16] & ~in_mask) == 16'd0);
      assume ((plan_erased >> (plan_k + plan_m)) == 20'd0);
    end
  end

  // request in flight, its age and the result last offered
  wire         take = plan_valid && plan_ready;
  logic        busy;
  logic [ 5:0] age;
  logic        held;
  logic [24:0] held_result;
  logic [ 4:0] req_k;
  logic [ 2:0] req_m;
  logic [ 2:0] req_l;
  logic [63:0] req_support;
  logic [19:0] req_erased;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      age  <= 6'd0;
      held <= 1'b0;
    end else begin
      if (take) begin
        busy <= 1'b1;
        age  <= 6'd1;
      end else if (res_valid && res_ready) begin
        busy <= 1'b0;
      end else if (busy && !res_valid && age != 6'd63) begin
        age <= age + 6'd1;
      end
      held <= res_valid && !res_ready;
    end
  end

  always @(posedge clk) begin
    held_result <= {res_unrecoverable, res_rows, res_survivors};
    if (take) begin
      req_k       <= plan_k;
      req_m       <= plan_m;
      req_l       <= plan_l;
      req_support <= plan_support;
      req_erased  <= plan_erased;
    end
  end

  // shards and rows of the request
  logic [15:0] mask;
  logic [15:0] lost;
  logic [15:0] sup   [4];
  logic [15:0] hit   [4];
  logic [ 3:0] usable;

  always @(*) begin
    mask = ~(16'hFFFF << req_k);
    lost = req_erased[15:0] & mask;
    for (int r = 0; r < 4; r++) begin
      sup[r] = r < req_m ? req_support[16*r+:16] & mask : 16'd0;
      hit[r] = sup[r] & lost;
      usable[r] = r < req_m && (req_erased & (20'd1 << (req_k + r))) == 20'd0;
    end
  end

  // Reference plan, one row at a time. The rows, union and count entering each step of the
  // design's schedule are kept for the invariants below.
  logic [ 3:0] walk_rows    [9];
  logic [15:0] walk_cover   [9];
  logic [15:0] walk_repaired[9];
  logic [ 4:0] walk_need    [9];
  logic [ 3:0] rows_now;
  logic [15:0] cover_now;
  logic [15:0] repaired_now;
  logic [15:0] rest;
  logic [ 4:0] need;
  logic [ 1:0] row;
  logic [24:0] expected;

  always @(*) begin
    rows_now     = 4'd0;
    cover_now    = 16'd0;
    repaired_now = 16'd0;
    need         = 5'd0;
    for (int j = 0; j < 4; j++) begin
      walk_rows[j]     = rows_now;
      walk_cover[j]    = cover_now;
      walk_repaired[j] = repaired_now;
      walk_need[j]     = need;
      // the design counts the erased data shards a quarter per local step, so the count can
      // wrap below zero here
      need = need + 5'($countones(lost[4*j+:4]));
      if (j < req_l && usable[j] && $countones(hit[j]) == 1 && (hit[j] & repaired_now) == 16'd0)
      begin
        rows_now[j]  = 1'b1;
        cover_now    = cover_now | sup[j];
        repaired_now = repaired_now | hit[j];
        need         = need - 5'd1;
      end
    end

    rest = lost & ~repaired_now;
    need = 5'($countones(rest));
    for (int j = 0; j < 4; j++) begin
      walk_rows[4+j]     = rows_now;
      walk_cover[4+j]    = cover_now;
      walk_repaired[4+j] = repaired_now;
      walk_need[4+j]     = need;
      row = 2'(j < req_m - req_l ? req_l + j : j - (req_m - req_l));
      if (j < req_m && need != 5'd0 && usable[row] && !rows_now[row] &&
          (sup[row] & rest) != 16'd0) begin
        rows_now[row] = 1'b1;
        cover_now     = cover_now | sup[row];
        need          = need - 5'd1;
      end
    end
    walk_rows[8]     = rows_now;
    walk_cover[8]    = cover_now;
    walk_repaired[8] = repaired_now;
    walk_need[8]     = need;

    if (need != 5'd0) expected = {1'b1, 24'd0};
    else expected = {1'b0, rows_now, ({16'd0, rows_now} << req_k) | {4'd0, cover_now & ~lost}};
  end

  // step 1 and step 2 stated on sets
  logic [ 3:0] single;
  logic [ 3:0] candidate;
  logic [ 3:0] first;
  logic [15:0] repaired;
  logic [15:0] leftover;
  logic [ 3:0] eligible;
  logic        too_few;

  always @(*) begin
    for (int r = 0; r < 4; r++) begin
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

    leftover = lost & ~repaired;
    for (int r = 0; r < 4; r++) eligible[r] = usable[r] && !first[r] && (sup[r] & leftover) != 0;
    too_few = $countones(eligible) < $countones(leftover);
  end

  // sets of the result
  logic [ 3:0] chosen_local;
  logic        local_shared;
  logic [ 3:0] solved;
  logic        order_broken;
  logic [19:0] parity;
  logic [15:0] reach;

  // place of a row in step 2: global rows first, then local rows
  function automatic int rank(input int r, input logic [2:0] m, input logic [2:0] l);
    return r >= l ? r - l : r + m - l;
  endfunction

  always @(*) begin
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
            rank(q, req_m, req_l) < rank(r, req_m, req_l))
          order_broken = 1'b1;

    parity = {16'd0, res_rows} << req_k;
    reach  = 16'd0;
    for (int r = 0; r < 4; r++) if (res_rows[r]) reach = reach | sup[r];
  end

  // plain Reed-Solomon case: l = 0, every row over all data shards, E within m
  logic        full;
  logic [19:0] lowest;
  logic [ 4:0] count;

  always @(*) begin
    full = req_l == 3'd0 && lost != 16'd0 && $countones(req_erased) <= req_m;
    for (int r = 0; r < 4; r++) if (r < req_m && sup[r] != mask) full = 1'b0;
    lowest = 20'd0;
    count  = 5'd0;
    for (int i = 0; i < 20; i++) begin
      if (!req_erased[i] && count < req_k) begin
        lowest[i] = 1'b1;
        count = count + 5'd1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // handshakes and timing
      a_one_plan : assert (!plan_ready || !busy);
      a_res_owned : assert (!res_valid || busy);
      a_bound : assert (!busy || res_valid || age < Bound);
      a_res_held :
      assert (!held || (res_valid && {res_unrecoverable, res_rows, res_survivors} == held_result));

      if (res_valid) begin
        // rows
        a_unrec_rule : assert (res_unrecoverable == too_few);
        a_unrec_empty : assert (!res_unrecoverable || (res_rows == 4'd0 && res_survivors == 20'd0));
        a_rows_count : assert (res_unrecoverable || $countones(res_rows) == $countones(lost));
        a_rows_live : assert ((res_rows & ~usable) == 4'd0);

        // step 1
        a_local_once : assert (!local_shared);
        a_local_rule : assert (res_unrecoverable || chosen_local == first);

        // step 2
        a_solve_useful : assert (res_unrecoverable || (solved & ~eligible) == 4'd0);
        a_solve_order : assert (!order_broken);

        // step 3
        a_surv_support : assert (res_survivors == (parity | {4'd0, reach & ~lost}));
        a_surv_lowest : assert (!full || res_survivors == lowest);

        a_reference : assert ({res_unrecoverable, res_rows, res_survivors} == expected);
      end
    end
  end

  // invariants that make the proof inductive: the request as the design holds it, its place in
  // the schedule and the plan so far
  wire [5:0] schedule = dut.plan_state == Load ? 6'd1 :
      dut.plan_state == Local ? 6'd2 + {4'd0, dut.plan_step} :
      dut.plan_state == Solve ? 6'd6 + {4'd0, dut.plan_step} :
      dut.plan_state == Done ? 6'd10 : 6'd11;
  wire [3:0] walk_at = dut.plan_state == Local ? {2'd0, dut.plan_step} :
      dut.plan_state == Solve ? 4'd4 + {2'd0, dut.plan_step} : 4'd8;

  always @(*) begin
    if (rst_n) begin
      i_state : assert (dut.plan_state <= Result);
      i_busy : assert (busy == (dut.plan_state != Idle));
      if (busy) begin
        i_age : assert (age == schedule);
        i_request :
        assert ({dut.plan_k_s1, dut.plan_m_s1, dut.plan_l_s1, dut.plan_support_s1,
                 dut.plan_erased_s1} == {req_k, req_m, req_l, req_support, req_erased});
        i_legal : assert (req_k != 5'd0 && req_k <= KMax && req_m <= 3'd4 && req_l <= req_m);
        i_erased : assert ((req_erased >> (req_k + req_m)) == 20'd0);
        i_masked : assert ((req_support & ~{4{mask}}) == 64'd0);
      end
      if (dut.plan_state >= Local && dut.plan_state <= Done) begin
        i_data : assert (dut.plan_data_s2 == lost);
        i_support : assert (dut.plan_support_s2 == {sup[3], sup[2], sup[1], sup[0]});
        i_live : assert (dut.plan_live_s2 == usable);
        i_local : assert (dut.plan_local_s2 == ~(4'hF << req_l));
        i_first : assert (dut.plan_first_s2 == (req_l < req_m ? req_l[1:0] : 2'd0));
        i_rows : assert (dut.plan_rows == walk_rows[walk_at]);
        i_cover : assert (dut.plan_cover == walk_cover[walk_at]);
        i_repaired : assert (dut.plan_repaired == walk_repaired[walk_at]);
        i_left : assert (dut.plan_left == walk_need[walk_at]);
      end
    end
  end

  always @(*) begin
    if (rst_n && res_valid) begin
      c_unrec : cover (res_unrecoverable && $countones(lost) <= req_m);
      c_both_steps : cover (first != 4'd0 && solved != 4'd0 && req_l < req_m);
      c_local_tie : cover (res_rows[0] && candidate[1] && hit[0] == hit[1] && !res_unrecoverable);
      c_full : cover (full && req_k == 5'(KMax) && req_m == 3'd4 && $countones(lost) == 4);
      c_stall : cover (held && !res_ready);
    end
  end

endmodule
