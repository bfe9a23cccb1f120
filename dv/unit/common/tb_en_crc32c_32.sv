// covers: REQ-COM-031 REQ-COM-032 REQ-COM-033
module tb_en_crc32c_32;

  import tb_expect_pkg::*;

  localparam int MaxCycles = 200000;

  logic         clk;
  logic         rst_n;
  logic [ 31:0] crc_in;
  logic [255:0] data;
  logic [  5:0] bytes;
  logic [ 31:0] crc_out;
  logic [ 31:0] crc_in_s1;
  logic [ 31:0] crc_out_p;
  logic [ 31:0] expect_crc;
  logic [ 31:0] expect_s1;
  logic         check_s1;
  int           errors;
  int           checked;

  en_crc32c_32 dut (
      .crc_in (crc_in),
      .data   (data),
      .bytes  (bytes),
      .crc_out(crc_out)
  );

  // the registered variant sees each word one cycle before its state
  en_crc32c_32p dut_p (
      .clk    (clk),
      .data   (data),
      .bytes  (bytes),
      .crc_in (crc_in_s1),
      .crc_out(crc_out_p)
  );

  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

  always @(posedge clk) begin
    crc_in_s1 <= crc_in;
    expect_s1 <= expect_crc;
  end

  always @(negedge clk) begin
    if (check_s1 && crc_out_p !== expect_s1) begin
      errors++;
      if (errors < 10) $error("registered: got %h expected %h", crc_out_p, expect_s1);
    end
  end

  initial begin
    string path;
    int    handle;
    int    count;
    errors   = 0;
    checked  = 0;
    check_s1 = 1'b0;
    bytes    = '0;
    rst_n    = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    refuse_digits(path);
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        handle, "%h %h %d %h\n", crc_in, data, count, expect_crc
    ) == 4) begin
      bytes = count[5:0];
      #1;
      if (crc_out !== expect_crc) begin
        errors++;
        if (errors < 10)
          $error("crc %h bytes %0d: got %h expected %h", crc_in, count, crc_out, expect_crc);
      end
      @(posedge clk);
      check_s1 = 1'b1;
      checked++;
    end
    if (!$feof(handle)) $fatal(1, "%s: line %0d does not parse", path, checked + 1);
    $fclose(handle);
    @(posedge clk);
    check_s1 = 1'b0;
    @(posedge clk);
    if (checked < 100) $error("only %0d vectors", checked);
    if (errors == 0 && checked >= 100) $display("TEST PASSED (%0d vectors)", checked);
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
