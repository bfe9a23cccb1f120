// covers: REQ-COM-070 REQ-COM-071 REQ-COM-072 REQ-COM-073 REQ-COM-074
module tb_en_realign;

  localparam int MaxCycles = 200000;
  localparam int Configs = 2;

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

  realign_harness #(
      .BEAT_BYTES(64)
  ) u_wide (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  realign_harness #(
      .BEAT_BYTES(8)
  ) u_narrow (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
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
