// covers: REQ-COM-030 REQ-COM-032
module tb_en_crc32c_8;

  import tb_expect_pkg::*;

  localparam int MaxCycles = 200000;

  logic        clk;
  logic        rst_n;
  logic [31:0] crc_in;
  logic [63:0] data;
  logic [ 3:0] bytes;
  logic [31:0] crc_out;
  logic [31:0] expect_crc;
  int          errors;
  int          checked;

  en_crc32c_8 dut (
      .crc_in (crc_in),
      .data   (data),
      .bytes  (bytes),
      .crc_out(crc_out)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

  initial begin
    string path;
    int    handle;
    int    count;
    errors  = 0;
    checked = 0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    refuse_digits(path);
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        handle, "%h %h %d %h\n", crc_in, data, count, expect_crc
    ) == 4) begin
      bytes = count[3:0];
      @(posedge clk);
      if (crc_out !== expect_crc) begin
        errors++;
        if (errors < 10)
          $error(
              "crc %h data %h bytes %0d: got %h expected %h",
              crc_in,
              data,
              count,
              crc_out,
              expect_crc
          );
      end
      checked++;
    end
    if (!$feof(handle)) $fatal(1, "%s: line %0d does not parse", path, checked + 1);
    $fclose(handle);
    if (checked < 100) $error("only %0d vectors", checked);
    if (errors == 0 && checked >= 100) $display("TEST PASSED (%0d vectors)", checked);
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
