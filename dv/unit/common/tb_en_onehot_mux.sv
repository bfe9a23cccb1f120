// covers: REQ-COM-080
module tb_en_onehot_mux;

  localparam int MaxCycles = 20000;
  localparam int Vectors = 8000;
  localparam int WideN = 11;
  localparam int WideW = 37;
  localparam int NarrowN = 2;
  localparam int NarrowW = 1;

  logic                       clk;
  logic [          WideN-1:0] wide_sel;
  logic [    WideN*WideW-1:0] wide_data;
  logic [          WideW-1:0] wide_out;
  logic [        NarrowN-1:0] narrow_sel;
  logic [NarrowN*NarrowW-1:0] narrow_data;
  logic [        NarrowW-1:0] narrow_out;
  int                         errors;

  en_onehot_mux #(
      .N    (WideN),
      .WIDTH(WideW)
  ) u_wide (
      .sel (wide_sel),
      .data(wide_data),
      .out (wide_out)
  );

  en_onehot_mux #(
      .N    (NarrowN),
      .WIDTH(NarrowW)
  ) u_narrow (
      .sel (narrow_sel),
      .data(narrow_data),
      .out (narrow_out)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

  // a random one-hot or empty select against a slice picked by index
  initial begin
    int wide_pick;
    int narrow_pick;
    logic [WideW-1:0] wide_want;
    logic [NarrowW-1:0] narrow_want;
    errors = 0;
    for (int v = 0; v < Vectors; v++) begin
      wide_pick   = $urandom_range(WideN);
      narrow_pick = $urandom_range(NarrowN);
      for (int i = 0; i < WideN; i++) wide_data[i*WideW+:WideW] = {$urandom, $urandom};
      for (int i = 0; i < NarrowN; i++) narrow_data[i*NarrowW+:NarrowW] = $urandom;
      wide_sel = (wide_pick < WideN) ? (WideN'(1) << wide_pick) : '0;
      narrow_sel = (narrow_pick < NarrowN) ? (NarrowN'(1) << narrow_pick) : '0;
      wide_want = (wide_pick < WideN) ? wide_data[wide_pick*WideW+:WideW] : '0;
      narrow_want = (narrow_pick < NarrowN) ? narrow_data[narrow_pick*NarrowW+:NarrowW] : '0;
      @(posedge clk);
      if (wide_out !== wide_want) begin
        errors++;
        if (errors < 10) $error("select %b: got %h expected %h", wide_sel, wide_out, wide_want);
      end
      if (narrow_out !== narrow_want) begin
        errors++;
        if (errors < 10)
          $error("select %b: got %h expected %h", narrow_sel, narrow_out, narrow_want);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
