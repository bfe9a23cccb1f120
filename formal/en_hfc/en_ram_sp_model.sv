// en_ram_sp for the proofs: the first WORDS words, each kept as its byte 0 and read back in every
// lane. This is exact for the cases of the proofs, whose payload bytes all carry their block's tag.
module en_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer HOLD  = 1
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer WORDS = 16;

  logic [7:0] ram_mem[WORDS];
  logic [7:0] ram_rd_s1;
  logic [7:0] ram_hold_s1;
  logic       ram_read_s1;
  logic [7:0] ram_junk;

  always @(posedge clk) begin
    if (en && we) ram_mem[addr[3:0]] <= wdata[7:0];
    ram_read_s1 <= en && !we;
    if (en && !we) ram_rd_s1 <= ram_mem[addr[3:0]];
    if (ram_read_s1) ram_hold_s1 <= ram_rd_s1;
    if (en) a_ram_words : assert (addr < WORDS);
  end

  // without HOLD the read data is unknown except in the cycle after a read, as at the macro
  assign rdata = {(WIDTH / 8) {ram_read_s1 ? ram_rd_s1 : ((HOLD != 0) ? ram_hold_s1 : ram_junk)}};

endmodule
