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
    input logic               out_parse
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

  // classes only on valid bytes
  a_seq_in_word :
  assert property (out_valid |-> (out_seq >> out_bytes) == '0);
  a_parse_last :
  assert property (out_valid && out_parse |-> out_last);

  // bytes of each block, a block starting while the last one still drains
  int left;
  bit raw_now;
  int lens[$];
  bit raws[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left    = 0;
      raw_now = 1'b0;
      lens.delete();
      raws.delete();
    end else begin
      if (st_valid && st_ready) begin
        lens.push_back(int'(st_len));
        raws.push_back(st_raw);
      end
      if (out_valid && out_ready) begin
        if (left == 0 && lens.size() != 0) begin
          left    = lens.pop_front();
          raw_now = raws.pop_front();
        end
        a_raw_literal :
        assert (!raw_now || (out_seq == '0 && (!out_last || out_parse)))
        else $error("en_hfc_class: sequence bytes or no parse in a raw block");
        a_out_count :
        assert (int'(out_bytes) <= left && out_last == (int'(out_bytes) == left))
        else $error("en_hfc_class: %0d bytes out, %0d left, last %0d", out_bytes, left, out_last);
        left -= out_bytes;
      end
      a_one_ahead :
      assert (lens.size() <= 2)
      else $error("en_hfc_class: %0d blocks started ahead of their bytes", lens.size());
    end
  end

endmodule

bind en_hfc_class en_hfc_class_chk #(
    .LANES(LANES),
    .CNT_W(CNT_W)
) u_chk (
    .*
);
