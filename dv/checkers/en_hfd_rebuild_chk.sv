module en_hfd_rebuild_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic [16:0] start_n,
    input logic [ 7:0] lit_valid,
    input logic [ 7:0] lit_ready,
    input logic [ 3:0] seq_valid,
    input logic [ 3:0] seq_ready,
    input logic        dec_valid,
    input logic        flush,
    input logic        src_valid,
    input logic        src_ready,
    input logic [95:0] src_data,
    input logic [ 3:0] src_bytes,
    input logic        src_last,
    input logic [ 3:0] src_rej,
    input logic        busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_src_hold :
  assert property (src_valid && !src_ready |=> src_valid && $stable(
      {src_data, src_bytes, src_last, src_rej}
  ))
  else $error("en_hfd_rebuild: source word changed while it waited");
  a_lit_ready :
  assert property ((lit_ready & ~lit_valid) == 8'd0)
  else $error("en_hfd_rebuild: literal taken from an idle decoder");
  a_seq_ready :
  assert property ((seq_ready & ~seq_valid) == 4'd0)
  else $error("en_hfd_rebuild: sequence byte taken from an idle decoder");
  a_src_bytes :
  assert property (src_valid |-> src_bytes >= 4'd1 && src_bytes <= 4'd12)
  else $error("en_hfd_rebuild: source word of %0d bytes", src_bytes);
  a_start_idle :
  assert property (start |-> !busy)
  else $error("en_hfd_rebuild: start while a block is rebuilt");
  a_flush_busy :
  assert property (flush |-> busy)
  else $error("en_hfd_rebuild: flush outside a block");
  a_last_result :
  assert property (src_valid && src_last |-> src_rej == 4'd0 || (src_rej >= 4'd7 && src_rej <= 4'd10))
  else $error("en_hfd_rebuild: result %0d", src_rej);

  // exactly n bytes per block
  int left;
  bit open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open = 1'b0;
      left = 0;
    end else begin
      if (src_valid && src_ready) begin
        if (!open) $error("en_hfd_rebuild: source word outside a block");
        left -= int'(src_bytes);
        if (left < 0) $error("en_hfd_rebuild: more than n bytes");
        if (src_last) begin
          if (left != 0) $error("en_hfd_rebuild: block ended %0d bytes short", left);
          open = 1'b0;
        end
      end
      if (start) begin
        open = 1'b1;
        left = int'(start_n);
      end
    end
  end

endmodule

bind en_hfd_rebuild en_hfd_rebuild_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .start_n(start_n),
    .lit_valid(lit_valid),
    .lit_ready(lit_ready),
    .seq_valid(seq_valid),
    .seq_ready(seq_ready),
    .dec_valid(dec_valid),
    .flush(flush),
    .src_valid(src_valid),
    .src_ready(src_ready),
    .src_data(src_data),
    .src_bytes(src_bytes),
    .src_last(src_last),
    .src_rej(src_rej),
    .busy(busy)
);
