module pipe_harness #(
    parameter int WIDTH = 8
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int Cycles = 4000;

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [WIDTH-1:0] queue     [$];
  int               pushes;
  int               pops;
  int               in_rate;
  int               out_rate;
  logic             in_taken;

  en_pipe #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors < 10) $error("pipe %0d: %s", WIDTH, message);
  endtask

  // scoreboard at the clock edge
  always @(posedge clk) begin
    if (rst_n && done === 1'b0) begin
      if (out_valid && out_ready) begin
        if (queue.size() == 0 || out_data !== queue[0])
          fail($sformatf("out_data %h unexpected", out_data));
        if (queue.size() != 0) void'(queue.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        queue.push_back(in_data);
        pushes++;
      end
      if (queue.size() > 2) fail($sformatf("%0d words held", queue.size()));
    end
  end

  always @(posedge clk) in_taken <= in_valid && in_ready;

  // drive after the edge, holding a word until it is taken
  task automatic run(input int cycles, input int in_percent, input int out_percent);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (!in_valid || in_taken) begin
        in_valid = ($urandom_range(99) < in_percent);
        in_data  = random_word();
      end
      out_ready = ($urandom_range(99) < out_percent);
    end
  endtask

  // toggle the inputs inside one cycle and watch the outputs stay put
  task automatic check_registered();
    logic             ready_before;
    logic             valid_before;
    logic [WIDTH-1:0] data_before;
    logic             valid_held;
    logic             ready_held;
    logic [WIDTH-1:0] data_held;
    @(negedge clk);
    valid_held   = in_valid;
    ready_held   = out_ready;
    data_held    = in_data;
    ready_before = in_ready;
    valid_before = out_valid;
    data_before  = out_data;
    for (int i = 0; i < 4; i++) begin
      out_ready = ~out_ready;
      in_valid  = ~in_valid;
      in_data   = random_word();
      #0.1;
      if (in_ready !== ready_before || out_valid !== valid_before || out_data !== data_before)
        fail("an output moved between clock edges");
    end
    in_valid  = valid_held;
    in_data   = data_held;
    out_ready = ready_held;
  endtask

  initial begin
    int start;
    int wait_cycles;
    done      = 1'b0;
    errors    = 0;
    pushes    = 0;
    pops      = 0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;
    @(posedge rst_n);
    repeat (2) @(negedge clk);

    // first word latency
    in_valid = 1'b1;
    in_data  = random_word();
    @(negedge clk);
    in_valid    = 1'b0;
    wait_cycles = 1;
    while (!out_valid && wait_cycles < 10) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (wait_cycles != 1) fail($sformatf("first word after %0d cycles", wait_cycles));

    // two words fill it, then in_ready stays low
    run(10, 100, 0);
    if (in_ready || queue.size() != 2) fail($sformatf("%0d words held when full", queue.size()));
    check_registered();
    run(10, 0, 100);
    check_registered();

    // streaming at full rate
    run(20, 100, 100);
    start = pushes;
    run(200, 100, 100);
    if (pushes - start != 200)
      fail($sformatf("%0d pushes in 200 streaming cycles", pushes - start));

    // random rates
    for (int phase = 0; phase < 8; phase++) begin
      in_rate  = $urandom_range(10, 100);
      out_rate = $urandom_range(10, 100);
      run(Cycles / 8, in_rate, out_rate);
    end
    run(10, 0, 100);
    if (queue.size() != 0 || out_valid) fail($sformatf("%0d words left", queue.size()));
    done = 1'b1;
  end

endmodule
