module ram_sp_harness #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int OPS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int AddrW = $clog2(DEPTH);

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model        [DEPTH];
  bit               written      [DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit               expect_known;

  en_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  // check the previous access, then apply the next one
  task automatic step(input logic next_en, input logic next_we, input int next_addr);
    @(negedge clk);
    if (expect_known && rdata !== expect_data) begin
      errors++;
      if (errors < 10)
        $error("ram_sp %0dx%0d: rdata %h expected %h", WIDTH, DEPTH, rdata, expect_data);
    end
    en    = next_en;
    we    = next_we;
    addr  = next_addr[AddrW-1:0];
    wdata = random_word();
    if (next_en && next_we) begin
      model[next_addr]   = wdata;
      written[next_addr] = 1'b1;
    end else if (next_en) begin
      expect_data  = model[next_addr];
      expect_known = written[next_addr];
    end
  endtask

  initial begin
    done         = 1'b0;
    errors       = 0;
    expect_known = 1'b0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    repeat (5) @(posedge clk);

    // fill, then read back to back
    for (int a = 0; a < DEPTH; a++) step(1'b1, 1'b1, a);
    for (int a = 0; a < DEPTH; a++) step(1'b1, 1'b0, a);

    // read data holds over writes and idle cycles
    step(1'b1, 1'b0, DEPTH - 1);
    for (int i = 0; i < 20; i++) step(i[0], 1'b1, $urandom_range(DEPTH - 1));
    step(1'b0, 1'b0, 0);

    // random mix, with write then read of one address
    for (int i = 0; i < OPS; i++) begin
      int a;
      a = $urandom_range(DEPTH - 1);
      case ($urandom_range(
          3
      ))
        0: step(1'b0, 1'($urandom_range(1)), a);
        1: step(1'b1, 1'b1, a);
        2: step(1'b1, 1'b0, a);
        default: begin
          step(1'b1, 1'b1, a);
          step(1'b1, 1'b0, a);
        end
      endcase
    end
    step(1'b0, 1'b0, 0);
    step(1'b0, 1'b0, 0);
    done = 1'b1;
  end

endmodule
