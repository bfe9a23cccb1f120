module arb_harness #(
    parameter int N        = 4,
    parameter int WEIGHT_W = 3,
    parameter bit WEIGHTED = 1'b0,
    parameter int CYCLES   = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  logic [         N-1:0] req;
  logic [         N-1:0] grant;
  logic [N*WEIGHT_W-1:0] weight;
  logic                  advance;
  int                    pointer;
  int                    holder;
  int                    used;
  int                    order   [$];

  if (WEIGHTED) begin : g_wrr
    en_arb_wrr #(
        .N       (N),
        .WEIGHT_W(WEIGHT_W)
    ) dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (req),
        .weight (weight),
        .grant  (grant),
        .advance(advance)
    );
  end else begin : g_rr
    en_arb_rr #(
        .N(N)
    ) dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (req),
        .grant  (grant),
        .advance(advance)
    );
  end

  function automatic int weight_of(int index);
    int value;
    value = int'(weight[index*WEIGHT_W+:WEIGHT_W]);
    return value == 0 ? 1 : value;
  endfunction

  // reference: search from the pointer, or stay with a holder that has weight left
  function automatic int model_grant();
    if (WEIGHTED && holder >= 0 && req[holder]) return holder;
    for (int i = 0; i < N; i++) begin
      int index;
      index = (pointer + i) % N;
      if (req[index]) return index;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !done) begin
      int expect_index;
      logic [N-1:0] expect_grant;
      expect_index = model_grant();
      expect_grant = (expect_index < 0) ? '0 : (N'(1) << expect_index);
      if (grant !== expect_grant) begin
        errors++;
        if (errors < 10)
          $error("arb n=%0d: req %b grant %b expected %b", N, req, grant, expect_grant);
      end
      if (advance && expect_index >= 0) begin
        order.push_back(expect_index);
        if (WEIGHTED) begin
          used   = (expect_index == holder) ? used + 1 : 1;
          holder = (used >= weight_of(expect_index)) ? -1 : expect_index;
        end
        pointer = (expect_index + 1) % N;
      end else if (WEIGHTED && holder >= 0 && !req[holder]) begin
        holder = -1;
      end
    end
  end

  task automatic run(input int cycles, input int req_percent, input int advance_percent);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      for (int r = 0; r < N; r++) req[r] = ($urandom_range(99) < req_percent);
      advance = ($urandom_range(99) < advance_percent);
    end
  endtask

  initial begin
    done    = 1'b0;
    errors  = 0;
    pointer = 0;
    holder  = -1;
    used    = 0;
    req     = '0;
    advance = 1'b0;
    for (int r = 0; r < N; r++) weight[r*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(r % 4);
    @(posedge rst_n);
    @(negedge clk);

    // everyone requesting, advance every cycle: a fixed rotation
    req     = '1;
    advance = 1'b1;
    order.delete();
    repeat (3 * N * 4) @(negedge clk);
    begin
      int expect_index;
      int left;
      expect_index = 0;
      left = WEIGHTED ? weight_of(0) : 1;
      foreach (order[i]) begin
        if (order[i] != expect_index) begin
          errors++;
          if (errors < 10)
            $error(
                "arb n=%0d: rotation step %0d gave %0d expected %0d", N, i, order[i], expect_index
            );
        end
        left--;
        if (left == 0) begin
          expect_index = (expect_index + 1) % N;
          left = WEIGHTED ? weight_of(expect_index) : 1;
        end
      end
    end

    // random requests and advances, then random weights
    run(CYCLES / 2, 50, 60);
    run(CYCLES / 4, 10, 90);
    for (int r = 0; r < N; r++) weight[r*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'($urandom);
    run(CYCLES / 4, 70, 50);
    @(negedge clk);
    done = 1'b1;
  end

endmodule
