module en_tier_refill #(
    parameter integer POOLS       = 16,
    parameter integer STORE_DEPTH = 384,
    parameter integer PREFETCH    = 64,
    parameter integer CMDS        = 8,
    parameter integer BEATS       = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [POOLS*32-1:0] pool_ring_lo_all,
    input wire [POOLS*32-1:0] pool_ring_hi_all,
    input wire [POOLS*16-1:0] pool_prod_all,
    input wire [POOLS*16-1:0] pool_next_all,
    input wire [POOLS*16-1:0] pool_mask_all,
    input wire [   POOLS-1:0] pool_enable_all,
    input wire [   POOLS-1:0] pool_failed_all,
    input wire [POOLS*$clog2(STORE_DEPTH+1)-1:0] pool_fill_all,
    input wire [POOLS*10-1:0] pool_ret_all,

    output wire                     rf_reserve,
    output reg  [$clog2(POOLS)-1:0] rf_pool,
    output reg  [              3:0] rf_entries,
    output wire                     rf_idle,

    output wire                     bt_arrive,
    output wire [$clog2(POOLS)-1:0] bt_pool,
    output wire [              3:0] bt_entries,

    input  wire                     store_busy,
    output wire                     bw_write,
    output wire                     bw_drop,
    output wire [             63:0] bw_handle,
    output wire [$clog2(POOLS)-1:0] tag_pool,
    output wire [              3:0] tag_entries,

    output wire         rd_cmd_valid,
    input  wire         rd_cmd_ready,
    output wire [ 63:0] rd_cmd_addr,
    output wire [ 23:0] rd_cmd_len,
    output wire [  3:0] rd_cmd_job,
    output wire         rd_cmd_tagged,
    output wire         rd_cmd_eop,
    input  wire         rd_dat_valid,
    input  wire [511:0] rd_dat_data,
    // verilator lint_off UNUSEDSIGNAL
    // the entry count comes from the command tag, the bound checker compares bytes and eop
    input  wire [  6:0] rd_dat_bytes,
    input  wire         rd_dat_eop,
    // verilator lint_on UNUSEDSIGNAL
    input  wire         rd_dat_err,
    output reg          rd_credit
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PIDX_W = $clog2(POOLS);
  localparam integer CNT_W = $clog2(STORE_DEPTH + 1);
  localparam integer OWN_W = 10;
  localparam integer RING_W = 16;
  localparam integer HDL_W = 64;
  localparam integer TAG_W = PIDX_W + 4;
  localparam integer CMD_W = EN_ADDR_W + 4;
  localparam [OWN_W-1:0] PREFETCH_LIMIT = PREFETCH[OWN_W-1:0];

  // scan states
  localparam [1:0] RF_LOOK = 2'd0;
  localparam [1:0] RF_CHECK = 2'd1;
  localparam [1:0] RF_RESERVE = 2'd2;

  // refill
  reg [1:0] rf_state;
  reg [RING_W-1:0] rf_prod;
  reg [RING_W-1:0] rf_next;
  reg [RING_W-1:0] rf_mask;
  reg rf_want;
  wire [RING_W-1:0] rf_avail = (rf_prod - rf_next) & rf_mask;
  wire [RING_W:0] rf_to_end = {1'b0, rf_mask - rf_next} + 1'b1;
  wire [RING_W:0] rf_fit = ({1'b0, rf_avail} < rf_to_end) ? {1'b0, rf_avail} : rf_to_end;
  wire [3:0] rf_take = (rf_fit > 17'd8) ? 4'd8 : rf_fit[3:0];
  wire [CNT_W-1:0] rf_fill = pool_fill_all[rf_pool*CNT_W+:CNT_W];
  wire [OWN_W-1:0] rf_ret = pool_ret_all[rf_pool*OWN_W+:OWN_W];
  wire rf_ok = pool_enable_all[rf_pool] && !pool_failed_all[rf_pool];
  wire                     rf_fits = ({{(OWN_W-CNT_W){1'b0}}, rf_fill} + rf_ret + {{(OWN_W-4){1'b0}}, rf_entries})
                                     <= PREFETCH_LIMIT;
  wire tag_in_ready;
  assign rf_reserve = (rf_state == RF_RESERVE) && rf_want && rf_ok && rf_fits && tag_in_ready;
  reg ad_valid_s1;
  reg ad_valid_s2;
  reg ad_valid_s3;
  reg [PIDX_W-1:0] ad_pool_s1;
  reg [3:0] ad_entries_s1;
  reg [3:0] ad_entries_s2;
  reg [3:0] ad_entries_s3;
  reg [18:0] ad_offset_s1;
  reg [32:0] ad_lo_s2;
  reg [31:0] ad_hi_s2;
  reg [31:0] ad_lo_s3;
  reg [31:0] ad_hi_s3;
  wire [CMD_W-1:0] cmd_out;
  // verilator lint_off UNUSEDSIGNAL
  // fifo levels and the command fifo's ready are checked by the bound checker
  wire cmd_in_ready;
  wire [$clog2(CMDS+1)-1:0] cmd_count;
  wire [$clog2(CMDS+1)-1:0] tag_count;
  wire beat_in_ready;
  wire [$clog2(BEATS+1)-1:0] beat_count;
  // verilator lint_on UNUSEDSIGNAL

  // beats
  wire beat_valid;
  wire [512:0] beat_data;
  wire tag_valid;
  wire [TAG_W-1:0] tag_data;
  // verilator lint_off UNUSEDSIGNAL
  // the arrival fifo holds the same reads as the tag fifo, which the bound checker compares
  wire arrive_valid;
  wire arrive_in_ready;
  wire [$clog2(CMDS+1)-1:0] arrive_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [TAG_W-1:0] arrive_data;
  assign bt_arrive = rd_dat_valid;
  assign bt_pool = arrive_data[TAG_W-1:4];
  assign bt_entries = arrive_data[3:0];
  assign tag_pool = tag_data[TAG_W-1:4];
  assign tag_entries = tag_data[3:0];
  reg [2:0] bw_lane;
  wire bw_ready = beat_valid && tag_valid;
  assign bw_drop = bw_ready && beat_data[512];
  wire bw_last = ({1'b0, bw_lane} + 4'd1 == tag_entries);
  wire bw_pop = bw_drop || (bw_write && bw_last);
  assign bw_handle = beat_data[bw_lane*HDL_W+:HDL_W];

  // refill scan
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_state   <= RF_LOOK;
      rf_pool    <= {PIDX_W{1'b0}};
      rf_prod    <= {RING_W{1'b0}};
      rf_next    <= {RING_W{1'b0}};
      rf_mask    <= {RING_W{1'b0}};
      rf_entries <= 4'd0;
      rf_want    <= 1'b0;
    end else begin
      case (rf_state)
        RF_LOOK: begin
          rf_prod  <= pool_prod_all[rf_pool*RING_W+:RING_W];
          rf_next  <= pool_next_all[rf_pool*RING_W+:RING_W];
          rf_mask  <= pool_mask_all[rf_pool*RING_W+:RING_W];
          rf_state <= RF_CHECK;
        end
        RF_CHECK: begin
          rf_entries <= rf_take;
          rf_want    <= (rf_avail != {RING_W{1'b0}});
          rf_state   <= RF_RESERVE;
        end
        default: begin
          // stay on a pool while it takes entries
          if (!rf_reserve) begin
            rf_pool <= rf_pool + 1'b1;
          end
          rf_state <= RF_LOOK;
        end
      endcase
    end
  end

  // refill address, base plus eight bytes per entry
  wire [PIDX_W-1:0] ad_pool = ad_pool_s1;
  wire [      31:0] ad_base_lo = {pool_ring_lo_all[ad_pool*32+6+:26], 6'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_valid_s1   <= 1'b0;
      ad_valid_s2   <= 1'b0;
      ad_valid_s3   <= 1'b0;
      ad_pool_s1    <= {PIDX_W{1'b0}};
      ad_entries_s1 <= 4'd0;
      ad_entries_s2 <= 4'd0;
      ad_entries_s3 <= 4'd0;
      ad_offset_s1  <= 19'd0;
      ad_lo_s2      <= 33'd0;
      ad_hi_s2      <= 32'd0;
      ad_lo_s3      <= 32'd0;
      ad_hi_s3      <= 32'd0;
    end else begin
      ad_valid_s1 <= rf_reserve;
      ad_valid_s2 <= ad_valid_s1;
      ad_valid_s3 <= ad_valid_s2;
      if (rf_reserve) begin
        ad_pool_s1    <= rf_pool;
        ad_entries_s1 <= rf_entries;
        ad_offset_s1  <= {rf_next, 3'd0};
      end
      if (ad_valid_s1) begin
        ad_lo_s2      <= {1'b0, ad_base_lo} + {14'd0, ad_offset_s1};
        ad_hi_s2      <= pool_ring_hi_all[ad_pool*32+:32];
        ad_entries_s2 <= ad_entries_s1;
      end
      if (ad_valid_s2) begin
        ad_lo_s3      <= ad_lo_s2[31:0];
        ad_hi_s3      <= ad_hi_s2 + {31'd0, ad_lo_s2[32]};
        ad_entries_s3 <= ad_entries_s2;
      end
    end
  end

  en_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(CMDS)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rf_reserve),
      .in_ready (tag_in_ready),
      .in_data  ({rf_pool, rf_entries}),
      .out_valid(tag_valid),
      .out_ready(bw_pop),
      .out_data (tag_data),
      .count    (tag_count)
  );

  // tags again, popped as each beat arrives, so that CONS moves with the data and not before it
  en_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(CMDS)
  ) u_arrive (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rf_reserve),
      .in_ready (arrive_in_ready),
      .in_data  ({rf_pool, rf_entries}),
      .out_valid(arrive_valid),
      .out_ready(rd_dat_valid),
      .out_data (arrive_data),
      .count    (arrive_count)
  );

  en_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMDS)
  ) u_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ad_valid_s3),
      .in_ready (cmd_in_ready),
      .in_data  ({ad_hi_s3, ad_lo_s3, ad_entries_s3}),
      .out_valid(rd_cmd_valid),
      .out_ready(rd_cmd_ready),
      .out_data (cmd_out),
      .count    (cmd_count)
  );

  assign rd_cmd_addr   = cmd_out[CMD_W-1:4];
  assign rd_cmd_len    = {17'd0, cmd_out[3:0], 3'd0};
  assign rd_cmd_job    = 4'd0;
  assign rd_cmd_tagged = 1'b0;
  assign rd_cmd_eop    = 1'b1;

  // beats from the free rings, taken without back-pressure because of the credits
  en_fifo #(
      .WIDTH(513),
      .DEPTH(BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_dat_valid),
      .in_ready (beat_in_ready),
      .in_data  ({rd_dat_err, rd_dat_data}),
      .out_valid(beat_valid),
      .out_ready(bw_pop),
      .out_data (beat_data),
      .count    (beat_count)
  );

  // one entry per cycle into the store, behind the mover
  assign bw_write = bw_ready && !beat_data[512] && !store_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_lane   <= 3'd0;
      rd_credit <= 1'b0;
    end else begin
      rd_credit <= bw_pop;
      if (bw_pop) begin
        bw_lane <= 3'd0;
      end else if (bw_write) begin
        bw_lane <= bw_lane + 3'd1;
      end
    end
  end
  assign rf_idle = (rf_state == RF_LOOK);

endmodule
