// covers: REQ-COM-053 REQ-COM-054 REQ-COM-055
module tb_en_arb_wrr;

  localparam int MaxCycles = 20000;
  localparam int Configs = 4;

  logic               clk;
  logic               rst_n;
  logic [Configs-1:0] done;
  int                 errors[Configs];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

  arb_harness #(
      .N       (2),
      .WEIGHTED(1'b1)
  ) u_n2 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  arb_harness #(
      .N       (3),
      .WEIGHTED(1'b1)
  ) u_n3 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  arb_harness #(
      .N       (8),
      .WEIGHTED(1'b1)
  ) u_n8 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  arb_harness #(
      .N       (64),
      .WEIGHTED(1'b1)
  ) u_n64 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    total = 0;
    for (int i = 0; i < Configs; i++) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
