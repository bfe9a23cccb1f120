module en_rs_drain #(
    parameter integer LANES  = 32,
    parameter integer WORD_W = 9
) (
    input clk,
    input rst_n,

    // banks of this role
    input [              1:0] full,
    input [     2*WORD_W-1:0] pairs,
    input [              5:0] rows,
    input [2*4*2*8*LANES-1:0] rdata,

    // bank control
    output                  take,
    output                  take_bank,
    output                  take_empty,
    output                  read,
    output reg              bank,
    output reg [       1:0] row,
    output reg [WORD_W-2:0] addr,
    output                  done,

    // rows out
    output               par_valid,
    input                par_ready,
    output [8*LANES-1:0] par_data,
    output [        1:0] par_row,
    output               par_last
);

  localparam integer DW = 8 * LANES;
  localparam integer ADDR_W = WORD_W - 1;
  localparam integer PAIR_W = 2 * DW + 3;
  localparam integer PAIR_DEPTH = 4;
  localparam integer PAIR_CNT_W = $clog2(PAIR_DEPTH + 1);
  localparam [PAIR_CNT_W-1:0] PAIR_ROOM = PAIR_DEPTH[PAIR_CNT_W-1:0] - 1'b1;

  reg                   active;
  reg                   read_pending;
  reg                   read_bank;
  reg  [           1:0] read_row;
  reg                   read_last;
  wire [PAIR_CNT_W-1:0] pair_count;

  wire [    WORD_W-1:0] bank_pairs = pairs[WORD_W*bank+:WORD_W];
  wire [           2:0] bank_rows = rows[3*bank+:3];
  wire                  room = pair_count + {{(PAIR_CNT_W - 1) {1'b0}}, read_pending} <= PAIR_ROOM;
  wire                  row_end = {1'b0, addr} == bank_pairs - 1'b1;
  wire                  last_row = {1'b0, row} == bank_rows - 1'b1;

  assign take       = !active && full != 2'b00;
  assign take_bank  = full[1];
  assign take_empty = rows[3*take_bank+:3] == 3'd0;
  assign read       = active && room;
  assign done       = read && row_end && last_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= 1'b0;
      bank         <= 1'b0;
      row          <= 2'd0;
      addr         <= {ADDR_W{1'b0}};
      read_pending <= 1'b0;
      read_bank    <= 1'b0;
      read_row     <= 2'd0;
      read_last    <= 1'b0;
    end else begin
      read_pending <= read;
      if (read) begin
        read_bank <= bank;
        read_row  <= row;
        read_last <= row_end;
      end

      if (take && !take_empty) begin
        active <= 1'b1;
        bank   <= take_bank;
        row    <= 2'd0;
        addr   <= {ADDR_W{1'b0}};
      end

      if (read) begin
        if (done) begin
          active <= 1'b0;
        end else if (row_end) begin
          row  <= row + 2'd1;
          addr <= {ADDR_W{1'b0}};
        end else begin
          addr <= addr + 1'b1;
        end
      end
    end
  end

  // pair buffer
  wire [       3:0] read_even_index = {read_bank, read_row, 1'b0};
  wire [       3:0] read_odd_index = {read_bank, read_row, 1'b1};
  wire [    DW-1:0] read_even = rdata[DW*read_even_index+:DW];
  wire [    DW-1:0] read_odd = rdata[DW*read_odd_index+:DW];
  // verilator lint_off UNUSEDSIGNAL
  // the drain leaves room for every read, and the checker watches this
  wire              pair_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire              pair_valid;
  wire              pair_ready;
  wire [PAIR_W-1:0] pair_data;
  reg               half;

  en_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(PAIR_DEPTH)
  ) u_pair_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (pair_in_ready),
      .in_data  ({read_last, read_row, read_odd, read_even}),
      .out_valid(pair_valid),
      .out_ready(pair_ready),
      .out_data (pair_data),
      .count    (pair_count)
  );

  assign pair_ready = par_ready && half;
  assign par_valid  = pair_valid;
  assign par_data   = half ? pair_data[DW+:DW] : pair_data[0+:DW];
  assign par_row    = pair_data[2*DW+:2];
  assign par_last   = pair_data[2*DW+2] && half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half <= 1'b0;
    end else if (par_valid && par_ready) begin
      half <= !half;
    end
  end

endmodule
