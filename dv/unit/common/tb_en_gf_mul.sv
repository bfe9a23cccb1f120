// covers: REQ-COM-040
module tb_en_gf_mul;

  localparam int MaxCycles = 70000;

  logic       clk;
  logic       rst_n;
  logic [7:0] a;
  logic [7:0] b;
  logic [7:0] p;
  logic [7:0] table_p[65536];
  int         errors;

  en_gf_mul dut (
      .a(a),
      .b(b),
      .p(p)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

  // every pair against the table
  initial begin
    string path;
    errors = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    $readmemh(path, table_p);
    foreach (table_p[i])
    if ($isunknown(table_p[i])) $fatal(1, "%s: entry %0d missing or unparsed", path, i);
    for (int i = 0; i < 65536; i++) begin
      {a, b} = i[15:0];
      @(posedge clk);
      if (p !== table_p[i]) begin
        errors++;
        if (errors < 10) $error("%h * %h: got %h expected %h", a, b, p, table_p[i]);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
