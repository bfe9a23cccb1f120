module ram_1r1w_harness #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int OPS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int AddrW = $clog2(DEPTH);

  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] model        [DEPTH];
  bit               written      [DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit               expect_known;

  en_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  // check the previous read, then apply the next cycle; a read of the word written in the same
  // cycle is undefined, and a later read must see the write
  task automatic step(input logic next_rd, input int next_raddr, input logic next_wr,
                      input int next_waddr);
    @(negedge clk);
    if (expect_known && rd_data !== expect_data) begin
      errors++;
      if (errors < 10)
        $error("ram_1r1w %0dx%0d: rd_data %h expected %h", WIDTH, DEPTH, rd_data, expect_data);
    end
    rd_en   = next_rd;
    rd_addr = next_raddr[AddrW-1:0];
    wr_en   = next_wr;
    wr_addr = next_waddr[AddrW-1:0];
    wr_data = random_word();
    if (next_rd) begin
      expect_data  = model[next_raddr];
      expect_known = written[next_raddr] && !(next_wr && next_waddr == next_raddr);
    end
    if (next_wr) begin
      model[next_waddr]   = wr_data;
      written[next_waddr] = 1'b1;
    end
  endtask

  initial begin
    done         = 1'b0;
    errors       = 0;
    expect_known = 1'b0;
    rd_en        = 1'b0;
    wr_en        = 1'b0;
    rd_addr      = '0;
    wr_addr      = '0;
    repeat (5) @(posedge clk);

    // fill while reading the previous address, then read back
    for (int a = 0; a < DEPTH; a++) step(a > 0, a - 1, 1'b1, a);
    for (int a = 0; a < DEPTH; a++) step(1'b1, a, 1'b0, 0);

    // same address in one cycle, then the new word on the next read
    for (int i = 0; i < 50; i++) begin
      int a;
      a = $urandom_range(DEPTH - 1);
      step(1'b1, a, 1'b1, a);
      step(1'b1, a, 1'b0, 0);
    end

    // read data holds while only writes happen
    step(1'b1, 0, 1'b0, 0);
    for (int i = 0; i < 20; i++) step(1'b0, 0, i[0], $urandom_range(DEPTH - 1));

    // random mix
    for (int i = 0; i < OPS; i++) begin
      int a;
      a = $urandom_range(DEPTH - 1);
      step(1'($urandom_range(1)), $urandom_range(3) == 0 ? a : $urandom_range(DEPTH - 1),
           1'($urandom_range(1)), a);
    end
    step(1'b0, 0, 1'b0, 0);
    step(1'b0, 0, 1'b0, 0);
    done = 1'b1;
  end

endmodule
