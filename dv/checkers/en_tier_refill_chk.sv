module en_tier_refill_chk #(
    parameter int POOLS       = 16,
    parameter int STORE_DEPTH = 384,
    parameter int PIDX_W      = 4,
    parameter int CNT_W       = 9,
    parameter int CMDS        = 8,
    parameter int BEATS       = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [    POOLS*CNT_W-1:0] pool_fill_all,
    input logic [       POOLS*10-1:0] pool_ret_all,
    input logic                       rf_reserve,
    input logic [         PIDX_W-1:0] rf_pool,
    input logic [                3:0] rf_entries,
    input logic                       ad_valid_s3,
    input logic                       cmd_in_ready,
    input logic                       rd_cmd_valid,
    input logic                       rd_cmd_ready,
    input logic [               63:0] rd_cmd_addr,
    input logic [               23:0] rd_cmd_len,
    input logic                       rd_dat_valid,
    input logic [                6:0] rd_dat_bytes,
    input logic                       rd_dat_eop,
    input logic                       beat_in_ready,
    input logic                       bw_pop,
    input logic [$clog2(BEATS+1)-1:0] beat_count,
    input logic                       rd_credit,
    input logic                       tag_valid,
    input logic [$clog2(CMDS+1)-1:0] tag_count,
    input logic                       arrive_valid,
    input logic [$clog2(CMDS+1)-1:0] arrive_count,
    input logic [                3:0] bt_entries,
    input logic [                3:0] tag_entries,
    input logic                       beat_valid,
    input logic                       beat_err,
    input logic [                2:0] bw_lane
);

  a_rd_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(
      {rd_cmd_addr, rd_cmd_len}
  ))
  else $error("en_tier_refill: refill command dropped or changed while stalled");

  a_rd_cmd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid |-> rd_cmd_len != 0 && rd_cmd_len <= 64 && rd_cmd_len[2:0] == 0 && rd_cmd_addr[2:0] == 0)
  else $error("en_tier_refill: refill command addr 0x%h len %0d", rd_cmd_addr, rd_cmd_len);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_dat_valid |-> beat_in_ready)
  else $error("en_tier_refill: refill beat without credit");

  a_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_dat_valid |-> rd_dat_eop && rd_dat_bytes != 0 && rd_dat_bytes <= 64 && rd_dat_bytes[2:0] == 0)
  else $error("en_tier_refill: refill beat of %0d bytes, eop %0d", rd_dat_bytes, rd_dat_eop);

  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n) ad_valid_s3 |-> cmd_in_ready)
  else $error("en_tier_refill: refill command fifo overflow");

  // a reservation holds one to eight entries, and a beat is written lane by lane to its last entry
  a_reserve_entries :
  assert property (@(posedge clk) disable iff (!rst_n) rf_reserve |-> rf_entries inside {[1 : 8]})
  else $error("en_tier_refill: reservation of %0d entries", rf_entries);

  a_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_lane != 0 |-> tag_valid && beat_valid && !beat_err && {1'b0, bw_lane} < tag_entries)
  else $error("en_tier_refill: lane %0d past the %0d entries of its beat", bw_lane, tag_entries);

  // beats return in command order, so the oldest read not yet answered names the arriving beat
  a_beat_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_dat_valid |-> arrive_valid && rd_dat_bytes == {bt_entries, 3'd0})
  else $error("en_tier_refill: beat of %0d bytes for a read of %0d entries", rd_dat_bytes, bt_entries);

  // the tag fifo holds the reads not yet answered and the beats still buffered
  a_arrive_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(tag_count) == int'(arrive_count) + int'(beat_count))
  else $error("en_tier_refill: %0d tags for %0d reads in flight and %0d beats", tag_count,
              arrive_count, beat_count);

  // beats received less credits returned are the beats still buffered
  int beats_in;
  int credits_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_in    <= 0;
      credits_out <= 0;
    end else begin
      beats_in    <= beats_in + int'(rd_dat_valid);
      credits_out <= credits_out + int'(rd_credit);
    end
  end

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      beats_in - credits_out == int'(beat_count) + int'(rd_credit))
  else
    $error(
        "en_tier_refill: %0d beats in, %0d credits out, %0d buffered",
        beats_in,
        credits_out,
        beat_count
    );

endmodule

bind en_tier_refill en_tier_refill_chk #(
    .POOLS      (POOLS),
    .STORE_DEPTH(STORE_DEPTH),
    .PIDX_W     (PIDX_W),
    .CNT_W      (CNT_W),
    .CMDS       (CMDS),
    .BEATS      (BEATS)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pool_fill_all(pool_fill_all),
    .pool_ret_all (pool_ret_all),
    .rf_reserve   (rf_reserve),
    .rf_pool      (rf_pool),
    .rf_entries   (rf_entries),
    .ad_valid_s3  (ad_valid_s3),
    .cmd_in_ready (cmd_in_ready),
    .rd_cmd_valid (rd_cmd_valid),
    .rd_cmd_ready (rd_cmd_ready),
    .rd_cmd_addr  (rd_cmd_addr),
    .rd_cmd_len   (rd_cmd_len),
    .rd_dat_valid (rd_dat_valid),
    .rd_dat_bytes (rd_dat_bytes),
    .rd_dat_eop   (rd_dat_eop),
    .beat_in_ready(beat_in_ready),
    .bw_pop       (bw_pop),
    .beat_count   (beat_count),
    .rd_credit    (rd_credit),
    .tag_valid    (tag_valid),
    .tag_count    (tag_count),
    .arrive_valid (arrive_valid),
    .arrive_count (arrive_count),
    .bt_entries   (bt_entries),
    .tag_entries  (tag_entries),
    .beat_valid   (beat_valid),
    .beat_err     (beat_data[512]),
    .bw_lane      (bw_lane)
);
