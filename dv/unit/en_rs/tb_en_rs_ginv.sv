// covers: REQ-RS-044
module tb_en_rs_ginv;

  logic [7:0] a;
  logic [7:0] y;
  logic [7:0] table_y[256];
  int         errors;

  en_rs_ginv dut (
      .a(a),
      .y(y)
  );

  // every input against the table
  initial begin
    string path;
    errors = 0;
    a = 8'd0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    $readmemh(path, table_y);
    foreach (table_y[i])
    if ($isunknown(table_y[i])) $fatal(1, "%s: entry %0d missing or unparsed", path, i);
    for (int i = 0; i < 256; i++) begin
      a = i[7:0];
      #1;
      if (y !== table_y[i]) begin
        errors++;
        if (errors < 10) $error("inverse of %h: got %h expected %h", a, y, table_y[i]);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
