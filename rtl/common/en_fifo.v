module en_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer BITS = WIDTH * DEPTH;
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] PTR_LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];
  localparam [1:0] BUF_LAST = 2'd2;
  localparam [1:0] BUF_FULL = 2'd3;

  wire fifo_push = in_valid && in_ready;
  wire fifo_pop = out_valid && out_ready;

  reg [CNT_W-1:0] fifo_count;
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;

  assign in_ready = (fifo_count != CNT_FULL);
  assign count    = fifo_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count <= {CNT_W{1'b0}};
    end else if (fifo_push != fifo_pop) begin
      fifo_count <= fifo_push ? fifo_count + 1'b1 : fifo_count - 1'b1;
    end
  end

  generate
    if (BITS <= FLOP_MAX_BITS) begin : g_flop

      reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_wr_ptr <= {PTR_W{1'b0}};
          fifo_rd_ptr <= {PTR_W{1'b0}};
        end else begin
          if (fifo_push) begin
            fifo_wr_ptr <= (fifo_wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
          end
          if (fifo_pop) begin
            fifo_rd_ptr <= (fifo_rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (fifo_push) begin
          fifo_mem[fifo_wr_ptr] <= in_data;
        end
      end

      assign out_valid = (fifo_count != {CNT_W{1'b0}});
      assign out_data  = fifo_mem[fifo_rd_ptr];

    end else begin : g_ram

      reg [CNT_W-1:0] fifo_ram_count;
      reg fifo_fetch_s1;
      reg [1:0] fifo_buf_count;
      reg [1:0] fifo_buf_head;
      reg [1:0] fifo_buf_tail;
      reg [WIDTH-1:0] fifo_buf_0;
      reg [WIDTH-1:0] fifo_buf_1;
      reg [WIDTH-1:0] fifo_buf_2;
      reg [WIDTH-1:0] fifo_buf_head_data;
      wire [WIDTH-1:0] fifo_rd_data;

      // the output buffer has room for every read in flight, so out_ready never reaches the ram
      wire fifo_fetch = (fifo_ram_count != {CNT_W{1'b0}}) &&
                        ((fifo_buf_count + {1'b0, fifo_fetch_s1}) != BUF_FULL);

      en_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk    (clk),
          .rd_en  (fifo_fetch),
          .rd_addr(fifo_rd_ptr),
          .rd_data(fifo_rd_data),
          .wr_en  (fifo_push),
          .wr_addr(fifo_wr_ptr),
          .wr_data(in_data)
      );

      // ram side
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_wr_ptr    <= {PTR_W{1'b0}};
          fifo_rd_ptr    <= {PTR_W{1'b0}};
          fifo_ram_count <= {CNT_W{1'b0}};
          fifo_fetch_s1  <= 1'b0;
        end else begin
          if (fifo_push) begin
            fifo_wr_ptr <= (fifo_wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
          end
          if (fifo_fetch) begin
            fifo_rd_ptr <= (fifo_rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
          end
          if (fifo_push != fifo_fetch) begin
            fifo_ram_count <= fifo_push ? fifo_ram_count + 1'b1 : fifo_ram_count - 1'b1;
          end
          fifo_fetch_s1 <= fifo_fetch;
        end
      end

      // output buffer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_buf_count <= 2'd0;
          fifo_buf_head  <= 2'd0;
          fifo_buf_tail  <= 2'd0;
        end else begin
          if (fifo_fetch_s1) begin
            fifo_buf_tail <= (fifo_buf_tail == BUF_LAST) ? 2'd0 : fifo_buf_tail + 2'd1;
          end
          if (fifo_pop) begin
            fifo_buf_head <= (fifo_buf_head == BUF_LAST) ? 2'd0 : fifo_buf_head + 2'd1;
          end
          if (fifo_fetch_s1 != fifo_pop) begin
            fifo_buf_count <= fifo_fetch_s1 ? fifo_buf_count + 2'd1 : fifo_buf_count - 2'd1;
          end
        end
      end

      // the two-bit pointers also encode 3, which names no entry, so every select is spelled out
      always @(posedge clk) begin
        if (fifo_fetch_s1) begin
          case (fifo_buf_tail)
            2'd0:    fifo_buf_0 <= fifo_rd_data;
            2'd1:    fifo_buf_1 <= fifo_rd_data;
            default: fifo_buf_2 <= fifo_rd_data;
          endcase
        end
      end

      always @* begin
        case (fifo_buf_head)
          2'd0:    fifo_buf_head_data = fifo_buf_0;
          2'd1:    fifo_buf_head_data = fifo_buf_1;
          default: fifo_buf_head_data = fifo_buf_2;
        endcase
      end

      assign out_valid = (fifo_buf_count != 2'd0);
      assign out_data  = fifo_buf_head_data;

    end
  endgenerate

endmodule
