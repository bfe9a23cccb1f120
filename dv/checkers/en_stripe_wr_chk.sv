module en_stripe_wr_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         word_valid,
    input logic         data_in_ready,
    input logic         add_valid_s2,
    input logic         cmd_in_ready,
    input logic         wr_cmd_valid,
    input logic         wr_cmd_ready,
    input logic [ 63:0] wr_cmd_addr,
    input logic [ 12:0] wr_cmd_len,
    input logic         wr_dat_valid,
    input logic         wr_dat_ready,
    input logic [255:0] wr_dat_data,
    input logic         wr_dat_last,
    input logic         wr_done_valid,
    input logic [  7:0] done_open,
    input logic [  7:0] done_skip
);

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> data_in_ready)
  else $error("en_stripe_wr: word pushed into a full data queue");

  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid_s2 |-> cmd_in_ready)
  else $error("en_stripe_wr: command pushed into a full queue");

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid && $stable(
      {wr_cmd_addr, wr_cmd_len}
  ))
  else $error("en_stripe_wr: command dropped or changed while stalled");

  a_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_dat_valid && !wr_dat_ready |=> wr_dat_valid && $stable(
      {wr_dat_data, wr_dat_last}
  ))
  else $error("en_stripe_wr: data dropped or changed while stalled");

  // long commands start on a 64-byte line and never exceed 4 KiB
  a_cmd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> wr_cmd_len != 13'd0 && wr_cmd_len <= 13'd4096 &&
      (wr_cmd_len <= 13'd32 || wr_cmd_addr[5:0] == 6'd0))
  else $error("en_stripe_wr: command addr %h len %0d", wr_cmd_addr, wr_cmd_len);

  // completions match commands, and the open count never wraps
  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> done_open != 8'd0)
  else $error("en_stripe_wr: completion without an open command");

  a_done_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid && wr_cmd_ready && !wr_done_valid |-> done_open != 8'hFF)
  else $error("en_stripe_wr: open command count overflows");

  a_done_skip :
  assert property (@(posedge clk) disable iff (!rst_n) done_skip <= done_open)
  else $error("en_stripe_wr: %0d skipped completions above %0d open", done_skip, done_open);

endmodule

bind en_stripe_wr en_stripe_wr_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .word_valid   (word_valid),
    .data_in_ready(data_in_ready),
    .add_valid_s2 (add_valid_s2),
    .cmd_in_ready (cmd_in_ready),
    .wr_cmd_valid (wr_cmd_valid),
    .wr_cmd_ready (wr_cmd_ready),
    .wr_cmd_addr  (wr_cmd_addr),
    .wr_cmd_len   (wr_cmd_len),
    .wr_dat_valid (wr_dat_valid),
    .wr_dat_ready (wr_dat_ready),
    .wr_dat_data  (wr_dat_data),
    .wr_dat_last  (wr_dat_last),
    .wr_done_valid(wr_done_valid),
    .done_open    (done_open),
    .done_skip    (done_skip)
);
