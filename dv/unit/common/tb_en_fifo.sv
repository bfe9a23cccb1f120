// covers: REQ-COM-010 REQ-COM-011 REQ-COM-012 REQ-COM-013 REQ-COM-014
module tb_en_fifo;

  localparam int MaxCycles = 20000;
  localparam int Configs = 5;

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

  // flops at several depths, then ram storage
  fifo_harness #(
      .WIDTH  (8),
      .DEPTH  (4),
      .LATENCY(1)
  ) u_flop (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  fifo_harness #(
      .WIDTH  (37),
      .DEPTH  (5),
      .LATENCY(1)
  ) u_odd (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  fifo_harness #(
      .WIDTH  (8),
      .DEPTH  (1),
      .LATENCY(1)
  ) u_single (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  fifo_harness #(
      .WIDTH  (256),
      .DEPTH  (32),
      .LATENCY(3)
  ) u_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  fifo_harness #(
      .WIDTH  (64),
      .DEPTH  (200),
      .LATENCY(3)
  ) u_deep (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4])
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
    if ($bits(u_ram.dut.g_ram.u_ram.g_macro.g_row[0].g_col[3].g_shallow.u_macro.rdata_out) != 64)
      $error("ram mapping");
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
