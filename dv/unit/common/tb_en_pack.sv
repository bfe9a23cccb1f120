// covers: REQ-COM-060 REQ-COM-061 REQ-COM-062 REQ-COM-063 REQ-COM-064
module tb_en_pack;

  localparam int MaxCycles = 100000;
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

  pack_harness #(
      .IN_BYTES (32),
      .OUT_BYTES(32)
  ) u_same (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  pack_harness #(
      .IN_BYTES (8),
      .OUT_BYTES(32)
  ) u_narrow (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  pack_harness #(
      .IN_BYTES (64),
      .OUT_BYTES(32)
  ) u_wide (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  pack_harness #(
      .IN_BYTES (5),
      .OUT_BYTES(4)
  ) u_odd (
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
