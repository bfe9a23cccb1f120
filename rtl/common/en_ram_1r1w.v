module en_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 128,
    parameter integer HOLD  = 1
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer BITS = WIDTH * DEPTH;
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_WORDS = (DEPTH > 64) ? 128 : 64;
  localparam integer MACRO_WIDTH = 64;
  localparam integer MACRO_ADDR_W = (DEPTH > 64) ? 7 : 6;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_WIDTH;

  generate
    if (BITS <= FLOP_MAX_BITS) begin : g_flop

      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data_s1;

      always @(posedge clk) begin
        if (wr_en) begin
          ram_mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          ram_rd_data_s1 <= ram_mem[rd_addr];
        end
      end

      assign rd_data = ram_rd_data_s1;

    end else begin : g_macro

      wire [       PAD_W-1:0] ram_wr_data_pad;
      wire [MACRO_ADDR_W-1:0] ram_macro_raddr;
      wire [MACRO_ADDR_W-1:0] ram_macro_waddr;
      wire [       ROW_W-1:0] ram_rd_row;
      wire [       ROW_W-1:0] ram_wr_row;
      wire [  ROWS*PAD_W-1:0] ram_rd_rows;
      reg  [       ROW_W-1:0] ram_rd_row_s1;
      reg  [       WIDTH-1:0] ram_rd_sel;

      // pad width
      if (PAD_W > WIDTH) begin : g_wpad
        assign ram_wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_wfit
        assign ram_wr_data_pad = wr_data;
      end

      // split addresses
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign ram_macro_raddr = rd_addr[MACRO_ADDR_W-1:0];
        assign ram_macro_waddr = wr_addr[MACRO_ADDR_W-1:0];
        assign ram_rd_row      = rd_addr[ADDR_W-1:MACRO_ADDR_W];
        assign ram_wr_row      = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_full
        assign ram_macro_raddr = rd_addr;
        assign ram_macro_waddr = wr_addr;
        assign ram_rd_row      = {ROW_W{1'b0}};
        assign ram_wr_row      = {ROW_W{1'b0}};
      end else begin : g_one_part
        assign ram_macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign ram_macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign ram_rd_row      = {ROW_W{1'b0}};
        assign ram_wr_row      = {ROW_W{1'b0}};
      end

      // macro array
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire ram_ren = rd_en && (ram_rd_row == row);
        wire ram_wen = wr_en && (ram_wr_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_WORDS == 128) begin : g_deep
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (ram_ren),
                .raddr_in (ram_macro_raddr),
                .rdata_out(ram_rd_rows[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (ram_wen),
                .waddr_in (ram_macro_waddr),
                .wdata_in (ram_wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_shallow
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (ram_ren),
                .raddr_in (ram_macro_raddr),
                .rdata_out(ram_rd_rows[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (ram_wen),
                .waddr_in (ram_macro_waddr),
                .wdata_in (ram_wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          ram_rd_row_s1 <= ram_rd_row;
        end
      end

      // row select
      integer sel;
      always @(*) begin
        ram_rd_sel = {WIDTH{1'b0}};
        for (sel = 0; sel < ROWS; sel = sel + 1) begin
          if (ram_rd_row_s1 == sel[ROW_W-1:0]) begin
            ram_rd_sel = ram_rd_rows[sel*PAD_W+:WIDTH];
          end
        end
      end

      // keep the last read word without relying on the macro output between reads, where the
      // user sets HOLD because it can stall after the read cycle
      if (HOLD != 0) begin : g_hold
        reg             ram_read_s1;
        reg [WIDTH-1:0] ram_hold_s1;

        // ram_read_s1 has no reset because it reloads from the read enable on every clock and
        // only steers data, and the read data is undefined until the first read anyway
        always @(posedge clk) begin
          ram_read_s1 <= rd_en;
          if (ram_read_s1) begin
            ram_hold_s1 <= ram_rd_sel;
          end
        end

        assign rd_data = ram_read_s1 ? ram_rd_sel : ram_hold_s1;
      end else begin : g_nohold
        assign rd_data = ram_rd_sel;
      end

    end
  endgenerate

endmodule
