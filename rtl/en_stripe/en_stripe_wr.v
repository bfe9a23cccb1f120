module en_stripe_wr #(
    parameter integer DATA_DEPTH = 64,
    parameter integer CMD_DEPTH  = 8,
    parameter integer DONE_W     = 8
) (
    input clk,
    input rst_n,

    // words and chunk commands from the placer
    input          word_valid,
    input  [255:0] word_data,
    input          word_last,
    input          chunk_valid,
    input  [ 63:0] chunk_base,
    input  [ 31:0] chunk_offset,
    input  [ 12:0] chunk_len,
    input          chunk_mark,
    input  [  3:0] job,
    output         room,
    output         cmd_idle,
    output         mark_sent,

    // completions of the commands issued since watch
    input  watch,
    output done_idle,
    output done_err,

    // dma write client
    output         wr_cmd_valid,
    input          wr_cmd_ready,
    output [ 63:0] wr_cmd_addr,
    output [ 12:0] wr_cmd_len,
    output [  3:0] wr_cmd_job,
    output         wr_cmd_tagged,
    output         wr_dat_valid,
    input          wr_dat_ready,
    output [255:0] wr_dat_data,
    output         wr_dat_last,
    input          wr_done_valid,
    input          wr_done_err
);

  localparam integer CMD_W = 64 + 13 + 1;
  localparam integer DATA_W = 256 + 1;
  localparam integer CMD_CNT_W = $clog2(CMD_DEPTH + 1);
  localparam integer DATA_CNT_W = $clog2(DATA_DEPTH + 1);
  localparam [CMD_CNT_W-1:0] CMD_ROOM = CMD_DEPTH[CMD_CNT_W-1:0] - 1'b1;
  localparam [DATA_CNT_W-1:0] DATA_FULL = DATA_DEPTH[DATA_CNT_W-1:0];

  // chunk command, registered ahead of the add because the placer selects its operands
  reg        add_valid_s0;
  reg [63:0] add_base_s0;
  reg [31:0] add_offset_s0;
  reg [12:0] add_len_s0;
  reg        add_mark_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_s0 <= 1'b0;
    end else begin
      add_valid_s0 <= chunk_valid;
    end
  end

  always @(posedge clk) begin
    if (chunk_valid) begin
      add_base_s0   <= chunk_base;
      add_offset_s0 <= chunk_offset;
      add_len_s0    <= chunk_len;
      add_mark_s0   <= chunk_mark;
    end
  end

  // address add, low half
  reg        add_valid_s1;
  reg [31:0] add_base_hi_s1;
  reg [32:0] add_lo_s1;
  reg [12:0] add_len_s1;
  reg        add_mark_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_s1 <= 1'b0;
    end else begin
      add_valid_s1 <= add_valid_s0;
    end
  end

  always @(posedge clk) begin
    if (add_valid_s0) begin
      add_base_hi_s1 <= add_base_s0[63:32];
      add_lo_s1      <= {1'b0, add_base_s0[31:0]} + {1'b0, add_offset_s0};
      add_len_s1     <= add_len_s0;
      add_mark_s1    <= add_mark_s0;
    end
  end

  // address add, high half
  reg        add_valid_s2;
  reg [63:0] add_addr_s2;
  reg [12:0] add_len_s2;
  reg        add_mark_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_s2 <= 1'b0;
    end else begin
      add_valid_s2 <= add_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (add_valid_s1) begin
      add_addr_s2 <= {add_base_hi_s1 + {31'd0, add_lo_s1[32]}, add_lo_s1[31:0]};
      add_len_s2  <= add_len_s1;
      add_mark_s2 <= add_mark_s1;
    end
  end

  // command queue
  // verilator lint_off UNUSEDSIGNAL
  // both queues are kept from filling by room, and the checker watches their in_ready
  wire                 cmd_in_ready;
  wire                 data_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [    CMD_W-1:0] cmd_out;
  wire [CMD_CNT_W-1:0] cmd_count;

  en_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_valid_s2),
      .in_ready (cmd_in_ready),
      .in_data  ({add_mark_s2, add_len_s2, add_addr_s2}),
      .out_valid(wr_cmd_valid),
      .out_ready(wr_cmd_ready),
      .out_data (cmd_out),
      .count    (cmd_count)
  );

  assign wr_cmd_addr   = cmd_out[63:0];
  assign wr_cmd_len    = cmd_out[76:64];
  assign wr_cmd_job    = job;
  assign wr_cmd_tagged = 1'b1;
  assign mark_sent     = wr_cmd_valid && wr_cmd_ready && cmd_out[77];

  // data queue
  wire [    DATA_W-1:0] data_out;
  wire [DATA_CNT_W-1:0] data_count;

  en_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_valid),
      .in_ready (data_in_ready),
      .in_data  ({word_last, word_data}),
      .out_valid(wr_dat_valid),
      .out_ready(wr_dat_ready),
      .out_data (data_out),
      .count    (data_count)
  );

  assign wr_dat_data = data_out[255:0];
  assign wr_dat_last = data_out[256];

  // a pushed word may close a chunk, so the adder stages count as taken entries
  wire [CMD_CNT_W-1:0] cmd_pending = cmd_count + {{(CMD_CNT_W - 1) {1'b0}}, add_valid_s0} +
      {{(CMD_CNT_W - 1) {1'b0}}, add_valid_s1} + {{(CMD_CNT_W - 1) {1'b0}}, add_valid_s2};

  // commands accepted by the client and not yet done, in command order
  reg [DONE_W-1:0] done_open;
  reg [DONE_W-1:0] done_skip;
  reg done_bad;
  wire done_issue = wr_cmd_valid && wr_cmd_ready;
  wire [DONE_W-1:0] done_open_next = done_open + {{(DONE_W - 1) {1'b0}}, done_issue} -
      {{(DONE_W - 1) {1'b0}}, wr_done_valid};
  wire done_mine = wr_done_valid && done_skip == {DONE_W{1'b0}};

  // completions of commands issued before watch are skipped, so an error there is not counted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_open <= {DONE_W{1'b0}};
      done_skip <= {DONE_W{1'b0}};
      done_bad  <= 1'b0;
    end else begin
      done_open <= done_open_next;
      if (watch) begin
        done_skip <= done_open_next;
        done_bad  <= 1'b0;
      end else if (wr_done_valid && !done_mine) begin
        done_skip <= done_skip - 1'b1;
      end else if (done_mine && wr_done_err) begin
        done_bad <= 1'b1;
      end
    end
  end

  assign done_idle = done_open == {DONE_W{1'b0}};
  assign done_err = done_bad;

  assign room = data_count != DATA_FULL && cmd_pending <= CMD_ROOM;
  assign cmd_idle  = !add_valid_s0 && !add_valid_s1 && !add_valid_s2 &&
      cmd_count == {CMD_CNT_W{1'b0}};

endmodule
