// covers: REQ-GET-064 REQ-GET-065
module tb_en_get_plan;

  localparam int BOUND = 40;
  localparam int WATCHDOG = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // assert reset before the first edge so the asynchronous reset acts at once
  initial #1 rst_n = 1'b0;

  logic plan_valid;
  logic plan_ready;
  logic [4:0] plan_k;
  logic [2:0] plan_m;
  logic [2:0] plan_l;
  logic [63:0] plan_support;
  logic [19:0] plan_erased;
  logic res_valid;
  logic res_ready;
  logic res_unrecoverable;
  logic [3:0] res_rows;
  logic [19:0] res_survivors;

  en_get_plan u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .plan_valid       (plan_valid),
      .plan_ready       (plan_ready),
      .plan_k           (plan_k),
      .plan_m           (plan_m),
      .plan_l           (plan_l),
      .plan_support     (plan_support),
      .plan_erased      (plan_erased),
      .res_valid        (res_valid),
      .res_ready        (res_ready),
      .res_unrecoverable(res_unrecoverable),
      .res_rows         (res_rows),
      .res_survivors    (res_survivors)
  );

  int errors = 0;
  int rate_in = 70;
  int rate_out = 60;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  typedef struct {
    int k;
    int m;
    int l;
    logic [63:0] support;
    logic [19:0] erased;
    bit unrec;
    logic [3:0] rows;
    logic [19:0] survivors;
  } case_t;

  case_t cases[$];

  // one case a line, hexadecimal fields, and a last line "end N" with N in decimal
  task automatic load(string path);
    int fd = $fopen(path, "r");
    string text;
    int total = -1;
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (total < 0 && $fgets(text, fd) != 0) begin
      case_t c;
      logic [15:0] row_support[4];
      logic [7:0] k;
      logic [3:0] m, l, unrec;
      int n;
      if (text.substr(0, 2) == "end") begin
        if ($sscanf(text, "end %d", total) != 1) $fatal(1, "%s: bad end line", path);
      end else begin
        n = $sscanf(text, "%h %h %h %h %h %h %h %h %h %h %h", k, m, l, row_support[0],
                    row_support[1], row_support[2], row_support[3], c.erased, unrec, c.rows,
                    c.survivors);
        if (n != 11) $fatal(1, "%s: bad case line %0d", path, cases.size() + 1);
        c.k = int'(k);
        c.m = int'(m);
        c.l = int'(l);
        c.support = {row_support[3], row_support[2], row_support[1], row_support[0]};
        c.unrec = unrec != 0;
        cases.push_back(c);
      end
    end
    $fclose(fd);
    if (total != cases.size())
      $fatal(1, "%s: %0d cases read, the end line gives %0d", path, cases.size(), total);
  endtask

  // requests with random gaps, results under random backpressure
  int cycle = 0;
  int next = 0;
  int current = -1;
  int accepted_at = 0;
  int first_valid_at = -1;
  int compared = 0;
  int unrecoverable = 0;
  int longest = 0;
  bit reset_done = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
      res_ready  <= 1'b0;
      // the request in flight is lost with the reset and is sent again
      if (current >= 0) next = current;
      current = -1;
      first_valid_at = -1;
    end else begin
      cycle++;
      res_ready <= $urandom_range(0, 99) < rate_out;

      if (plan_valid && plan_ready) begin
        if (current >= 0) fail($sformatf("line %0d taken while line %0d is in flight", next + 1,
                                         current + 1));
        current     = next;
        accepted_at = cycle;
        next++;
        plan_valid <= 1'b0;
      end

      if (res_valid && current < 0) fail("result without a request");
      if (res_valid && current >= 0 && first_valid_at < 0) begin
        first_valid_at = cycle;
        if (cycle - accepted_at > longest) longest = cycle - accepted_at;
        if (cycle - accepted_at > BOUND)
          fail($sformatf("line %0d: result after %0d cycles", current + 1, cycle - accepted_at));
      end

      if (res_valid && res_ready && current >= 0) begin
        automatic case_t c = cases[current];
        if (res_unrecoverable != c.unrec || res_rows != c.rows || res_survivors != c.survivors)
          fail($sformatf("line %0d (k %0d m %0d l %0d E %h): %0d %h %h, expected %0d %h %h",
                         current + 1, c.k, c.m, c.l, c.erased, res_unrecoverable, res_rows,
                         res_survivors, c.unrec, c.rows, c.survivors));
        if (c.unrec) unrecoverable++;
        compared++;
        current = -1;
        first_valid_at = -1;
      end

      // a request waits against a low ready while the unit is busy
      if ((!plan_valid || plan_ready) && next < cases.size() &&
          $urandom_range(0, 99) < rate_in) begin
        plan_valid   <= 1'b1;
        plan_k       <= 5'(cases[next].k);
        plan_m       <= 3'(cases[next].m);
        plan_l       <= 3'(cases[next].l);
        plan_support <= cases[next].support;
        plan_erased  <= cases[next].erased;
      end
    end
  end

  // one reset with a request in flight, in the middle half of the cases
  initial begin
    int hold;
    int after;
    wait (cycle > 0);
    after = cases.size() / 4 + $urandom_range(0, cases.size() / 2);
    wait (compared >= after);
    repeat ($urandom_range(0, 12)) @(posedge clk);
    do @(negedge clk); while (current < 0);
    $display("reset at cycle %0d, %0d cycles into line %0d%s", cycle, cycle - accepted_at,
             current + 1, res_valid ? " with its result waiting" : "");
    rst_n = 1'b0;
    hold  = $urandom_range(1, 4);
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    reset_done = 1;
  end

  initial begin
    string path;
    plan_k = 0;
    plan_m = 0;
    plan_l = 0;
    plan_support = 0;
    plan_erased = 0;
    void'($value$plusargs("rate_in=%d", rate_in));
    void'($value$plusargs("rate_out=%d", rate_out));
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases file");
    load(path);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (compared < cases.size() && cycle < WATCHDOG) @(posedge clk);
    if (compared < cases.size())
      fail($sformatf("timeout with %0d of %0d cases compared", compared, cases.size()));
    repeat (10) @(posedge clk);
    if (res_valid) fail("result left over");
    if (!reset_done) fail("no reset in mid-traffic");
    $display("%0d cases compared, %0d unrecoverable, longest wait %0d cycles, %0d cycles",
             compared, unrecoverable, longest, cycle);
    if (errors == 0 && compared == cases.size() && cases.size() > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
