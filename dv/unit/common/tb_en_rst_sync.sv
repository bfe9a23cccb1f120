// covers: REQ-COM-020 REQ-COM-021
module tb_en_rst_sync;

  localparam int MaxCycles = 2000;

  logic clk;
  logic rst_n_in;
  logic rst_n_out;
  int   errors;

  en_rst_sync dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  initial begin
    clk = 1'b0;
    forever #10 clk = ~clk;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

  task automatic expect_out(input logic value, input string what);
    if (rst_n_out !== value) begin
      errors++;
      $error("%s: rst_n_out %b expected %b", what, rst_n_out, value);
    end
  endtask

  initial begin
    errors   = 0;
    rst_n_in = 1'b0;
    #1;
    expect_out(1'b0, "power-up");
    repeat (3) @(posedge clk);

    for (int round = 0; round < 20; round++) begin
      int hold;
      int offset;

      // release away from an edge, out on the second edge after
      offset = $urandom_range(1, 18);
      #(offset);
      rst_n_in = 1'b1;
      @(posedge clk);
      #1;
      expect_out(1'b0, "first edge");
      @(posedge clk);
      #1;
      expect_out(1'b1, "second edge");

      // assert between edges, out falls without a clock edge
      hold = $urandom_range(1, 10);
      repeat (hold) @(posedge clk);
      #(offset % 8 + 1);
      rst_n_in = 1'b0;
      #1;
      expect_out(1'b0, "asynchronous assert");
      repeat ($urandom_range(1, 3)) @(posedge clk);
      #1;
      expect_out(1'b0, "held");
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
