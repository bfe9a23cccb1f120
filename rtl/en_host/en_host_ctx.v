module en_host_ctx #(
    parameter integer QUEUES = 64
) (
    input wire clk,
    input wire rst_n,

    // register path
    input  wire        reg_rd_req,
    input  wire [ 5:0] reg_rd_queue,
    output wire        reg_rd_grant,
    input  wire        reg_wr_valid,
    input  wire [ 5:0] reg_wr_queue,
    input  wire [57:0] reg_wr_sq_base,
    input  wire [58:0] reg_wr_cq_base,
    input  wire [61:0] reg_wr_msi_addr,
    input  wire [31:0] reg_wr_msi_data,
    input  wire [23:0] reg_wr_coal_time,

    // fetch commit
    input  wire       fetch_rd_req,
    input  wire [5:0] fetch_rd_queue,
    output wire       fetch_rd_grant,

    // completion writer
    input  wire       cpl_rd_req,
    input  wire [5:0] cpl_rd_queue,
    output wire       cpl_rd_grant,

    // read word, valid in the cycle after a grant
    output wire [57:0] ctx_sq_base,
    output wire [58:0] ctx_cq_base,
    output wire [61:0] ctx_msi_addr,
    output wire [31:0] ctx_msi_data,
    output wire [23:0] ctx_coal_time
);

  localparam integer QUEUE_W = $clog2(QUEUES);
  localparam integer SQ_BASE_LSB = 0;
  localparam integer CQ_BASE_LSB = SQ_BASE_LSB + 58;
  localparam integer MSI_ADDR_LSB = CQ_BASE_LSB + 59;
  localparam integer MSI_DATA_LSB = MSI_ADDR_LSB + 62;
  localparam integer COAL_TIME_LSB = MSI_DATA_LSB + 32;
  localparam integer WORD_W = COAL_TIME_LSB + 24;
  localparam [QUEUE_W:0] INIT_LAST = QUEUES[QUEUE_W:0] - 1'b1;

  reg  [  QUEUE_W:0] init_index;
  reg                ctx_ready;
  wire               init_write;
  wire               ram_rd_en;
  reg  [QUEUE_W-1:0] ram_rd_addr;
  wire               ram_wr_en;
  wire [QUEUE_W-1:0] ram_wr_addr;
  wire [ WORD_W-1:0] ram_wr_data;
  wire [ WORD_W-1:0] ram_rd_data;
  wire               fetch_blocked;
  wire               cpl_blocked;

  // zero every word after reset, since the macros have no reset
  assign init_write = !ctx_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index <= {(QUEUE_W + 1) {1'b0}};
      ctx_ready  <= 1'b0;
    end else if (!ctx_ready) begin
      init_index <= init_index + 1'b1;
      ctx_ready  <= init_index == INIT_LAST;
    end
  end

  // read port, fetch first, then writer, then registers
  // A read of the word written in the same cycle is undefined, so a register write holds off
  // reads of its own queue and the register path never reads while it writes.
  assign fetch_blocked = reg_wr_valid && reg_wr_queue == fetch_rd_queue;
  assign cpl_blocked = reg_wr_valid && reg_wr_queue == cpl_rd_queue;
  assign fetch_rd_grant = ctx_ready && fetch_rd_req && !fetch_blocked;
  assign cpl_rd_grant = ctx_ready && cpl_rd_req && !cpl_blocked && !fetch_rd_grant;
  assign reg_rd_grant = ctx_ready && reg_rd_req && !reg_wr_valid && !fetch_rd_req && !cpl_rd_req;
  assign ram_rd_en = fetch_rd_grant || cpl_rd_grant || reg_rd_grant;

  always @(*) begin
    if (fetch_rd_grant) ram_rd_addr = fetch_rd_queue[QUEUE_W-1:0];
    else if (cpl_rd_grant) ram_rd_addr = cpl_rd_queue[QUEUE_W-1:0];
    else ram_rd_addr = reg_rd_queue[QUEUE_W-1:0];
  end

  // write port
  assign ram_wr_en = init_write || reg_wr_valid;
  assign ram_wr_addr = init_write ? init_index[QUEUE_W-1:0] : reg_wr_queue[QUEUE_W-1:0];
  assign ram_wr_data = init_write ? {WORD_W{1'b0}} : {
    reg_wr_coal_time, reg_wr_msi_data, reg_wr_msi_addr, reg_wr_cq_base, reg_wr_sq_base
  };

  en_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(QUEUES),
      .HOLD (0)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  assign ctx_sq_base   = ram_rd_data[SQ_BASE_LSB+:58];
  assign ctx_cq_base   = ram_rd_data[CQ_BASE_LSB+:59];
  assign ctx_msi_addr  = ram_rd_data[MSI_ADDR_LSB+:62];
  assign ctx_msi_data  = ram_rd_data[MSI_DATA_LSB+:32];
  assign ctx_coal_time = ram_rd_data[COAL_TIME_LSB+:24];

endmodule
