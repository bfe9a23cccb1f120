// covers: REQ-COM-001 REQ-COM-002 REQ-COM-003 REQ-COM-004
module tb_en_ram_sp;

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

  // flops, one macro row, padded width, several rows
  ram_sp_harness #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_flop (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_sp_harness #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_macro (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_sp_harness #(
      .WIDTH(300),
      .DEPTH(100)
  ) u_pad (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_sp_harness #(
      .WIDTH(48),
      .DEPTH(1000)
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
    if ($bits(u_flop.dut.g_flop.ram_mem[0]) != 32) $error("flop mapping");
    if ($bits(u_macro.dut.g_macro.g_row[0].g_col[0].u_macro.rd_out) != 256) $error("macro mapping");
    if ($bits(u_pad.dut.g_macro.g_row[0].g_col[1].u_macro.rd_out) != 256) $error("padded mapping");
    if ($bits(u_rows.dut.g_macro.g_row[3].g_col[0].u_macro.rd_out) != 256) $error("row mapping");
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
