module en_hfc_class_chk #(
    parameter int LANES = 16,
    parameter int CNT_W = $clog2(LANES + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               st_valid,
    input logic               st_ready,
    input logic               st_raw,
    input logic [       16:0] st_len,
    input logic               in_valid,
    input logic               in_ready,
    input logic [LANES*8-1:0] in_data,
    input logic [  CNT_W-1:0] in_bytes,
    input logic               out_valid,
    input logic               out_ready,
    input logic [LANES*8-1:0] out_data,
    input logic [  CNT_W-1:0] out_bytes,
    input logic [  LANES-1:0] out_seq,
    input logic               out_last,
    input logic               out_parse,
    input logic               raw
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_st_hold :
  assert property (st_valid && !st_ready |=> st_valid && $stable({st_raw, st_len}));
  a_in_hold :
  assert property (in_valid && !in_ready |=> in_valid && $stable({in_data, in_bytes}));
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      {out_data, out_bytes, out_seq, out_last, out_parse}
  ));

  a_st_len :
  assert property (st_valid |-> st_len >= 17'd1 && st_len <= 17'd65536);
  a_in_bytes :
  assert property (in_valid |-> in_bytes >= 1 && int'(in_bytes) <= LANES);
  a_out_bytes :
  assert property (out_valid |-> out_bytes >= 1 && int'(out_bytes) <= LANES
      && (out_last || int'(out_bytes) == LANES));

  // classes only on valid bytes, none in a raw block
  a_seq_in_word :
  assert property (out_valid |-> (out_seq >> out_bytes) == '0);
  a_raw_literal :
  assert property (out_valid && raw |-> out_seq == '0 && (!out_last || out_parse));
  a_parse_last :
  assert property (out_valid && out_parse |-> out_last);

  // bytes of each block
  int left;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) left = 0;
    else begin
      if (st_valid && st_ready) begin
        a_st_idle :
        assert (left == 0)
        else $error("en_hfc_class: block started with %0d bytes of the last one left", left);
        left = st_len;
      end
      if (out_valid && out_ready) begin
        a_out_count :
        assert (int'(out_bytes) <= left && out_last == (int'(out_bytes) == left))
        else $error("en_hfc_class: %0d bytes out, %0d left, last %0d", out_bytes, left, out_last);
        left -= out_bytes;
      end
    end
  end

endmodule

bind en_hfc_class en_hfc_class_chk #(
    .LANES(LANES),
    .CNT_W(CNT_W)
) u_chk (
    .*
);
