module en_get_out_buf #(
    parameter integer ROWS = 512
) (
    input wire clk,
    input wire rst_n,

    // a block is dispatched to the engine, with its payload length
    input wire        start,
    input wire [16:0] start_clen,

    // payload words from the realigner
    input  wire         in_valid,
    output wire         in_ready,
    input  wire [255:0] in_data,

    // payload words to the engine
    output wire         out_valid,
    input  wire         out_ready,
    output wire [255:0] out_data,
    output wire [  5:0] out_bytes,
    output wire         out_last
);

  localparam integer ROW_W = $clog2(ROWS);
  localparam integer COUNT_W = ROW_W + 1;
  localparam [COUNT_W-1:0] ROWS_FULL = ROWS[COUNT_W-1:0];

  // block length in words and the bytes of its last word
  reg [11:0] blk_words;
  reg [5:0] blk_last_bytes;
  wire [16:0] start_clen_m1 = start_clen - 17'd1;

  // write side, two words to a row
  reg [11:0] wr_count;
  reg wr_half;
  reg [255:0] wr_low;
  reg wr_pending;
  reg [511:0] wr_row;
  reg [ROW_W-1:0] wr_addr;

  // read side
  reg [11:0] rd_count;
  reg [ROW_W-1:0] rd_addr;
  reg rd_inflight;
  reg [1:0] rd_rows;
  reg rd_word;
  reg [511:0] rd_row;
  reg [511:0] rd_next;
  reg [COUNT_W-1:0] held;

  wire in_take = in_valid && in_ready;
  wire in_final = wr_count == blk_words - 12'd1;
  wire row_form = in_take && (wr_half || in_final);
  wire out_take = out_valid && out_ready;
  wire out_final = rd_count == blk_words - 12'd1;
  wire row_done = out_take && (rd_word || out_final);

  // reads run ahead into two output rows and take the port before a waiting write, so the
  // engine can take a word every cycle
  wire               rd_want = (rd_rows == 2'd0 || (rd_rows == 2'd1 && !rd_inflight)) &&
      held != {COUNT_W{1'b0}} && !start;
  wire wr_room = held != ROWS_FULL;
  wire ram_read = rd_want;
  wire ram_write = wr_pending && wr_room && !rd_want;
  wire [511:0] ram_rdata;

  assign in_ready = !(wr_pending && (wr_half || in_final)) && !start;

  en_ram_sp #(
      .WIDTH(512),
      .DEPTH(ROWS),
      .HOLD (0)
  ) u_ram (
      .clk  (clk),
      .en   (ram_read || ram_write),
      .we   (ram_write),
      .addr (ram_write ? wr_addr : rd_addr),
      .wdata(wr_row),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (start) begin
      blk_words      <= start_clen_m1[16:5] + 12'd1;
      blk_last_bytes <= {1'b0, start_clen_m1[4:0]} + 6'd1;
    end
    if (in_take && !wr_half) wr_low <= in_data;
    if (row_form) wr_row <= wr_half ? {in_data, wr_low} : {256'd0, in_data};
    if (rd_inflight && (rd_rows == 2'd0 || (rd_rows == 2'd1 && row_done))) rd_row <= ram_rdata;
    else if (row_done) rd_row <= rd_next;
    if (rd_inflight && (rd_rows == 2'd2 || (rd_rows == 2'd1 && !row_done))) rd_next <= ram_rdata;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count    <= 12'd0;
      wr_half     <= 1'b0;
      wr_pending  <= 1'b0;
      wr_addr     <= {ROW_W{1'b0}};
      rd_count    <= 12'd0;
      rd_addr     <= {ROW_W{1'b0}};
      rd_inflight <= 1'b0;
      rd_rows     <= 2'd0;
      rd_word     <= 1'b0;
      held        <= {COUNT_W{1'b0}};
    end else begin
      held <= held + {{ROW_W{1'b0}}, ram_write} - {{ROW_W{1'b0}}, ram_read};

      if (start) begin
        wr_count <= 12'd0;
        wr_half  <= 1'b0;
      end else if (in_take) begin
        wr_count <= wr_count + 12'd1;
        wr_half  <= !wr_half && !in_final;
      end

      if (row_form) wr_pending <= 1'b1;
      else if (ram_write) wr_pending <= 1'b0;
      if (ram_write) wr_addr <= wr_addr + 1'b1;

      rd_inflight <= ram_read;
      if (ram_read) rd_addr <= rd_addr + 1'b1;

      if (start) begin
        rd_count <= 12'd0;
        rd_word  <= 1'b0;
      end else if (out_take) begin
        rd_count <= rd_count + 12'd1;
        rd_word  <= !rd_word && !out_final;
      end

      rd_rows <= rd_rows + {1'b0, rd_inflight} - {1'b0, row_done};
    end
  end

  assign out_valid = rd_rows != 2'd0;
  assign out_data  = rd_word ? rd_row[511:256] : rd_row[255:0];
  assign out_last  = out_final;
  assign out_bytes = out_final ? blk_last_bytes : 6'd32;

endmodule
