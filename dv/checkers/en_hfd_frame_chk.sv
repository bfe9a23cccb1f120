module en_hfd_frame_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         pass_valid,
    input logic         pass_ready,
    input logic [255:0] pass_data,
    input logic [  5:0] pass_bytes,
    input logic         pass_last,
    input logic         arc_idle,
    input logic [  1:0] buf_free,
    input logic         blk_start,
    input logic         fill_buf,
    input logic         wr_valid,
    input logic [ 10:0] wr_addr,
    input logic         filling
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_pass_hold :
  assert property (pass_valid && !pass_ready |=> pass_valid && $stable(
      {pass_data, pass_bytes, pass_last}
  ))
  else $error("en_hfd_frame: pass word changed while it waited");
  a_pass_bytes :
  assert property (pass_valid |-> pass_bytes >= 6'd1 && pass_bytes <= 6'd32)
  else $error("en_hfd_frame: pass word of %0d bytes", pass_bytes);
  a_start_free :
  assert property (blk_start |-> buf_free[fill_buf] && !filling)
  else $error("en_hfd_frame: block started into a busy buffer");
  a_write_filling :
  assert property (wr_valid |-> filling)
  else $error("en_hfd_frame: buffer write outside a fill");
  a_pass_order :
  assert property ($rose(pass_valid) |-> $past(arc_idle))
  else $error("en_hfd_frame: pass word ahead of an archive block");

endmodule

bind en_hfd_frame en_hfd_frame_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_data(pass_data),
    .pass_bytes(pass_bytes),
    .pass_last(pass_last),
    .arc_idle(arc_idle),
    .buf_free(buf_free),
    .blk_start(blk_start),
    .fill_buf(frame_fill_buf),
    .wr_valid(wr_valid),
    .wr_addr(wr_addr),
    .filling(filling)
);
