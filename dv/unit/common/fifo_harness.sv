module fifo_harness #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int LATENCY = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int CountW = $clog2(DEPTH + 1);
  localparam int Cycles = 3000;

  logic              in_valid;
  logic              in_ready;
  logic [ WIDTH-1:0] in_data;
  logic              out_valid;
  logic              out_ready;
  logic [ WIDTH-1:0] out_data;
  logic [CountW-1:0] count;
  logic [ WIDTH-1:0] queue         [$];
  int                pushes;
  int                pops;
  int                in_rate;
  int                out_rate;
  logic              in_ready_seen;

  en_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  // scoreboard at the clock edge
  always @(posedge clk) begin
    if (rst_n && done === 1'b0) begin
      if (count !== queue.size()) begin
        errors++;
        if (errors < 10)
          $error("fifo %0dx%0d: count %0d expected %0d", WIDTH, DEPTH, count, queue.size());
      end
      if (out_valid && out_ready) begin
        if (queue.size() == 0 || out_data !== queue[0]) begin
          errors++;
          if (errors < 10) $error("fifo %0dx%0d: out_data %h unexpected", WIDTH, DEPTH, out_data);
        end
        if (queue.size() != 0) void'(queue.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        queue.push_back(in_data);
        pushes++;
      end
    end
  end

  always @(posedge clk) in_ready_seen <= in_valid && in_ready;

  // drive after the edge, holding a word until it is taken
  task automatic run(input int cycles, input int in_percent, input int out_percent);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (!in_valid || in_ready_seen) begin
        in_valid = ($urandom_range(99) < in_percent);
        in_data  = random_word();
      end
      out_ready = ($urandom_range(99) < out_percent);
    end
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

    // first word latency into an empty fifo
    in_valid = 1'b1;
    @(negedge clk);
    in_valid    = 1'b0;
    wait_cycles = 1;
    while (!out_valid && wait_cycles < 10) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (wait_cycles != LATENCY) begin
      errors++;
      $error("fifo %0dx%0d: first word after %0d cycles, expected %0d", WIDTH, DEPTH, wait_cycles,
             LATENCY);
    end

    // fill to full, then drain
    run(DEPTH + 10, 100, 0);
    if (count != DEPTH || in_ready) begin
      errors++;
      $error("fifo %0dx%0d: not full after filling", WIDTH, DEPTH);
    end
    run(DEPTH + 10, 0, 100);

    // streaming at full rate, half rate for a single entry
    run(20, 100, 100);
    start = pushes;
    run(200, 100, 100);
    if (pushes - start < (DEPTH > 1 ? 200 : 100)) begin
      errors++;
      $error("fifo %0dx%0d: %0d pushes in 200 streaming cycles", WIDTH, DEPTH, pushes - start);
    end

    // random rates
    for (int phase = 0; phase < 6; phase++) begin
      in_rate  = $urandom_range(10, 100);
      out_rate = $urandom_range(10, 100);
      run(Cycles / 6, in_rate, out_rate);
    end
    run(DEPTH * 4 + 10, 0, 100);
    if (queue.size() != 0 || out_valid) begin
      errors++;
      $error("fifo %0dx%0d: %0d words left", WIDTH, DEPTH, queue.size());
    end
    done = 1'b1;
  end

endmodule
