module en_get_ctl_ver (
    input wire clk,
    input wire rst_n,

    // job from the record stage
    input  wire        start_valid,
    output wire        start_ready,
    input  wire        start_slot,
    output reg         slot,
    input  wire [ 3:0] info_job,
    input  wire [ 4:0] info_k,
    input  wire [ 2:0] info_m,
    input  wire [ 1:0] info_unit,
    input  wire [31:0] info_clen,
    input  wire [19:0] info_skip,

    // record lookups
    output reg  [ 4:0] hdl_shard,
    input  wire [63:0] hdl_addr,
    input  wire [31:0] hdl_crc,
    output wire [ 4:0] chk_shard,
    input  wire [31:0] chk_crc,

    // read client
    output wire         ver_cmd_valid,
    input  wire         ver_cmd_ready,
    output wire [ 63:0] ver_cmd_addr,
    output wire [ 23:0] ver_cmd_len,
    output wire [  3:0] ver_cmd_job,
    output wire         ver_cmd_tagged,
    output wire         ver_cmd_eop,
    input  wire         ver_dat_valid,
    input  wire [511:0] ver_dat_data,
    // verilator lint_off UNUSEDSIGNAL
    // verify reads are whole units, so every beat is full
    input  wire [  6:0] ver_dat_bytes,
    // verilator lint_on UNUSEDSIGNAL
    input  wire         ver_dat_eop,
    input  wire         ver_dat_err,
    output reg          ver_credit,

    // result, held until taken
    output reg        done_valid,
    input  wire       done_ready,
    output reg [19:0] done_fail,
    output reg        done_err
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer REM_W = 33;
  localparam integer TRACK_W = EN_SHARD_W + 1;
  localparam integer TRACK_DEPTH = 32;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // walker states
  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_SHARD = 3'd1;
  localparam [2:0] W_ADDR = 3'd2;
  localparam [2:0] W_LEN = 3'd3;
  localparam [2:0] W_UNIT = 3'd4;
  localparam [2:0] W_ADV = 3'd5;
  localparam [2:0] W_DRAIN = 3'd6;
  localparam [2:0] W_INIT = 3'd7;

  reg [2:0] walk_state;
  reg [4:0] walk_shard;
  reg [REM_W-1:0] walk_rem;
  reg [REM_W-1:0] walk_rem_shard;
  reg [63:0] walk_addr;
  reg [14:0] walk_len;
  reg walk_last;
  reg walk_empty;
  reg [19:0] walk_fail;
  reg beat_valid_s1;
  reg beat_end_s1;
  reg [4:0] beat_shard_s1;
  reg fin_valid_s2;
  reg [4:0] fin_shard_s2;
  reg [31:0] fin_crc_s2;

  wire [14:0] unit_bytes = {
    info_unit == EN_UNIT_16K, info_unit == EN_UNIT_8K, info_unit == EN_UNIT_4K, 12'd0
  };
  wire [18:0] stripe_bytes = {info_k, 14'd0} >> (2'd2 - info_unit);
  wire [2:0] unit_pages = unit_bytes[14:12];
  wire [4:0] shard_total = info_k + {2'd0, info_m};
  wire walk_data = walk_shard < info_k;
  wire [31:0] skip_all = {12'd0, info_skip};
  wire walk_skip = skip_all[walk_shard];

  wire track_in_ready;
  wire track_out_valid;
  wire [TRACK_W-1:0] track_out_data;
  wire [5:0] track_count_unused;
  wire cmd_fire = ver_cmd_valid && ver_cmd_ready;
  wire beat_end = ver_dat_valid && ver_dat_eop;

  assign start_ready    = walk_state == W_IDLE;
  assign ver_cmd_valid  = walk_state == W_UNIT && !walk_empty && track_in_ready;
  assign ver_cmd_addr   = walk_addr;
  assign ver_cmd_len    = {9'd0, walk_len};
  assign ver_cmd_job    = info_job;
  assign ver_cmd_tagged = 1'b1;
  assign ver_cmd_eop    = 1'b1;

  // shard and unit walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= W_IDLE;
      slot       <= 1'b0;
      hdl_shard  <= 5'd0;
      walk_shard <= 5'd0;
      walk_fail  <= 20'd0;
    end else begin
      case (walk_state)
        W_IDLE: begin
          if (start_valid) begin
            slot       <= start_slot;
            walk_shard <= 5'd0;
            walk_fail  <= 20'd0;
            walk_state <= W_INIT;
          end
        end
        W_SHARD: begin
          hdl_shard <= walk_shard;
          if (walk_shard == shard_total) begin
            walk_state <= W_DRAIN;
          end else if (walk_skip) begin
            walk_shard <= walk_shard + 5'd1;
          end else begin
            walk_state <= W_ADDR;
          end
        end
        W_ADDR:  walk_state <= W_LEN;
        W_LEN:   walk_state <= W_UNIT;
        W_UNIT: begin
          if (walk_empty) begin
            // a shard without bytes has the crc of nothing, which is zero
            if (hdl_crc != 32'd0) walk_fail[walk_shard] <= 1'b1;
            walk_shard <= walk_shard + 5'd1;
            walk_state <= W_SHARD;
          end else if (cmd_fire) begin
            if (walk_last) begin
              walk_shard <= walk_shard + 5'd1;
              walk_state <= W_SHARD;
            end else begin
              walk_state <= W_ADV;
            end
          end
        end
        W_ADV:   walk_state <= W_LEN;
        W_INIT:  walk_state <= W_SHARD;
        W_DRAIN: begin
          if (done_valid && done_ready) walk_state <= W_IDLE;
        end
        default: walk_state <= W_IDLE;
      endcase
      if (fin_valid_s2 && fin_crc_s2 != chk_crc) walk_fail[fin_shard_s2] <= 1'b1;
    end
  end

  // unit length, address and remaining bytes
  always @(posedge clk) begin
    if (walk_state == W_INIT) begin
      walk_rem_shard <= {1'b0, info_clen};
    end
    if (walk_state == W_SHARD && walk_shard != shard_total) begin
      walk_rem <= walk_data ? walk_rem_shard : {1'b0, info_clen};
      if (walk_data) walk_rem_shard <= walk_rem_shard - {18'd0, unit_bytes};
    end
    if (walk_state == W_ADDR) begin
      walk_addr <= hdl_addr;
    end
    if (walk_state == W_LEN) begin
      walk_empty <= walk_rem[REM_W-1] || walk_rem == {REM_W{1'b0}};
      walk_last  <= $signed(walk_rem) <= $signed({14'd0, stripe_bytes});
      if (!walk_rem[REM_W-1] && walk_rem >= {18'd0, unit_bytes}) begin
        walk_len <= unit_bytes;
      end else begin
        walk_len <= (walk_rem[14:0] + 15'd63) & 15'h7FC0;
      end
    end
    if (walk_state == W_ADV) begin
      walk_addr <= {walk_addr[63:12] + {49'd0, unit_pages}, walk_addr[11:0]};
      walk_rem  <= walk_rem - {14'd0, stripe_bytes};
    end
  end

  // units in flight
  en_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_fire),
      .in_ready (track_in_ready),
      .in_data  ({walk_last, walk_shard}),
      .out_valid(track_out_valid),
      .out_ready(beat_end),
      .out_data (track_out_data),
      .count    (track_count_unused)
  );

  // shard crc, one beat per cycle
  reg  [31:0] crc_state;
  reg         beat_err;
  reg  [31:0] fold_low_s1;
  reg  [31:0] fold_high_s1;
  wire [31:0] fold_low;
  wire [31:0] fold_high;
  wire [31:0] adv_state;
  wire [31:0] adv_low;

  // a beat is two 32-byte halves: the state advances over 64 bytes and the low half over 32
  wire [31:0] crc_next = adv_state ^ adv_low ^ fold_high_s1;

  en_crc32c_fold #(
      .BYTES(32)
  ) u_fold_low (
      .data (ver_dat_data[255:0]),
      .bytes(6'd32),
      .fold (fold_low)
  );

  en_crc32c_fold #(
      .BYTES(32)
  ) u_fold_high (
      .data (ver_dat_data[511:256]),
      .bytes(6'd32),
      .fold (fold_high)
  );

  en_crc32c_adv #(
      .BYTES(64)
  ) u_adv_state (
      .crc_in (crc_state),
      .bytes  (7'd64),
      .crc_out(adv_state)
  );

  en_crc32c_adv #(
      .BYTES(32)
  ) u_adv_low (
      .crc_in (fold_low_s1),
      .bytes  (6'd32),
      .crc_out(adv_low)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_end_s1   <= 1'b0;
      fin_valid_s2  <= 1'b0;
      crc_state     <= CRC_INIT;
      beat_err      <= 1'b0;
      ver_credit    <= 1'b0;
    end else begin
      beat_valid_s1 <= ver_dat_valid;
      beat_end_s1   <= beat_end && track_out_data[EN_SHARD_W];
      fin_valid_s2  <= beat_valid_s1 && beat_end_s1;
      ver_credit    <= ver_dat_valid;
      if (beat_valid_s1) crc_state <= beat_end_s1 ? CRC_INIT : crc_next;
      if (walk_state == W_IDLE) beat_err <= 1'b0;
      else if (ver_dat_valid && ver_dat_err) beat_err <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ver_dat_valid) begin
      fold_low_s1   <= fold_low;
      fold_high_s1  <= fold_high;
      beat_shard_s1 <= track_out_data[EN_SHARD_W-1:0];
    end
    fin_shard_s2 <= beat_shard_s1;
    fin_crc_s2   <= ~crc_next;
  end

  assign chk_shard = fin_shard_s2;

  // result once every unit has come back
  wire drain_done = walk_state == W_DRAIN && !track_out_valid && !beat_valid_s1 && !fin_valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_fail  <= 20'd0;
      done_err   <= 1'b0;
    end else begin
      if (done_valid) begin
        if (done_ready) done_valid <= 1'b0;
      end else if (drain_done) begin
        done_valid <= 1'b1;
        done_fail  <= walk_fail;
        done_err  <= beat_err;
      end
    end
  end

endmodule
