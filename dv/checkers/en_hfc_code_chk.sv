module en_hfc_code_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         blk_valid,
    input logic         blk_ready,
    input logic         blk_raw,
    input logic [ 16:0] blk_len,
    input logic         fill_valid,
    input logic         fill_ready,
    input logic [255:0] fill_data,
    input logic [  5:0] fill_bytes,
    input logic         tab_free,
    input logic         tab_valid,
    input logic         res_valid,
    input logic         res_ready,
    input logic         res_parse,
    input logic         res_keep,
    input logic [ 16:0] res_lit,
    input logic [ 16:0] res_seq,
    input logic [ 16:0] res_plen,
    input logic [191:0] res_slen
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_blk_hold :
  assert property (blk_valid && !blk_ready |=> blk_valid && $stable({blk_raw, blk_len}));
  a_fill_hold :
  assert property (fill_valid && !fill_ready |=> fill_valid && $stable({fill_data, fill_bytes}));
  a_res_hold :
  assert property (res_valid && !res_ready |=> res_valid && $stable(
      {res_parse, res_keep, res_lit, res_seq, res_plen, res_slen}
  ));
  a_fill_bytes :
  assert property (fill_valid |-> fill_bytes >= 6'd1 && fill_bytes <= 6'd32);
  a_blk_len :
  assert property (blk_valid |-> blk_len >= 17'd1 && blk_len <= 17'd65536);
  a_raw_parse :
  assert property (res_valid && res_keep |-> res_parse);

  // one result per block, in order, and the fill of each block exactly its length
  int started;
  int finished;
  int fill_left;
  int fill_lens[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started   = 0;
      finished  = 0;
      fill_left = 0;
      fill_lens.delete();
    end else begin
      if (blk_valid && blk_ready) begin
        started++;
        fill_lens.push_back(int'(blk_len));
      end
      if (fill_valid && fill_ready) begin
        if (fill_left == 0 && fill_lens.size() != 0) fill_left = fill_lens.pop_front();
        a_fill_word :
        assert (fill_left >= int'(fill_bytes) && (fill_bytes == 6'd32 || fill_left == int'(fill_bytes)))
        else $error("en_hfc_code: word of %0d bytes with %0d left in the block", fill_bytes, fill_left);
        fill_left -= int'(fill_bytes);
      end
      if (res_valid && res_ready) begin
        finished++;
        a_res_order :
        assert (finished <= started)
        else $error("en_hfc_code: result %0d for %0d blocks", finished, started);
      end
    end
  end

endmodule

bind en_hfc_code en_hfc_code_chk u_chk (.*);
