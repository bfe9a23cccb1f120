// covers: REQ-COM-005 REQ-COM-006 REQ-COM-007 REQ-COM-008
module tb_en_ram_1r1w;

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

  // flops, shallow macros, deep macros with padding, several rows
  ram_1r1w_harness #(
      .WIDTH(16),
      .DEPTH(256)
  ) u_flop (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_1r1w_harness #(
      .WIDTH(100),
      .DEPTH(64)
  ) u_shallow (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_1r1w_harness #(
      .WIDTH(48),
      .DEPTH(256)
  ) u_deep (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_1r1w_harness #(
      .WIDTH(130),
      .DEPTH(200)
  ) u_rows (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    total = 0;
    for (int i = 0; i < Configs; i++) total += errors[i];

    // mapping: these names exist only when the expected array was built
    if ($bits(u_flop.dut.g_flop.ram_mem[0]) != 16) $error("flop mapping");
    if ($bits(u_shallow.dut.g_macro.g_row[0].g_col[1].g_shallow.u_macro.rdata_out) != 64)
      $error("shallow mapping");
    if ($bits(u_deep.dut.g_macro.g_row[1].g_col[0].g_deep.u_macro.rdata_out) != 64)
      $error("deep mapping");
    if ($bits(u_rows.dut.g_macro.g_row[1].g_col[2].g_deep.u_macro.rdata_out) != 64)
      $error("row mapping");
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
