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

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer BITS = WIDTH * DEPTH;
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_WORDS = 256;
  localparam integer MACRO_WIDTH = 256;
  localparam integer MACRO_ADDR_W = 8;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_WIDTH;

  generate
    if (BITS <= FLOP_MAX_BITS) begin : g_flop

      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_s1;

      always @(posedge clk) begin
        if (en && we) begin
          ram_mem[addr] <= wdata;
        end
        if (en && !we) begin
          ram_rdata_s1 <= ram_mem[addr];
        end
      end

      assign rdata = ram_rdata_s1;

    end else begin : g_macro

      wire [       PAD_W-1:0] ram_wdata_pad;
      wire [MACRO_ADDR_W-1:0] ram_macro_addr;
      wire [       ROW_W-1:0] ram_row;
      wire [  ROWS*PAD_W-1:0] ram_rd_rows;
      reg  [       ROW_W-1:0] ram_row_s1;
      reg  [       WIDTH-1:0] ram_rd_sel;

      // pad width
      if (PAD_W > WIDTH) begin : g_wpad
        assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_wfit
        assign ram_wdata_pad = wdata;
      end

      // split address
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign ram_macro_addr = addr[MACRO_ADDR_W-1:0];
        assign ram_row        = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_full
        assign ram_macro_addr = addr;
        assign ram_row        = {ROW_W{1'b0}};
      end else begin : g_one_part
        assign ram_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign ram_row        = {ROW_W{1'b0}};
      end

      // macro array
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire ram_ce = en && (ram_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ram_ce),
              .we_in  (we),
              .addr_in(ram_macro_addr),
              .wd_in  (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_rd_rows[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          ram_row_s1 <= ram_row;
        end
      end

      // row select
      integer sel;
      always @(*) begin
        ram_rd_sel = {WIDTH{1'b0}};
        for (sel = 0; sel < ROWS; sel = sel + 1) begin
          if (ram_row_s1 == sel[ROW_W-1:0]) begin
            ram_rd_sel = ram_rd_rows[sel*PAD_W+:WIDTH];
          end
        end
      end

      // the macro output is only defined right after a read, so a user that can stall after the
      // read cycle sets HOLD and later cycles replay a copy
      if (HOLD != 0) begin : g_hold
        reg             ram_read_s1;
        reg [WIDTH-1:0] ram_hold_s1;

        // ram_read_s1 has no reset because it reloads from the read enable on every clock and
        // only steers data, and the read data is undefined until the first read anyway
        always @(posedge clk) begin
          ram_read_s1 <= en && !we;
          if (ram_read_s1) begin
            ram_hold_s1 <= ram_rd_sel;
          end
        end

        assign rdata = ram_read_s1 ? ram_rd_sel : ram_hold_s1;
      end else begin : g_nohold
        assign rdata = ram_rd_sel;
      end

    end
  endgenerate

endmodule
