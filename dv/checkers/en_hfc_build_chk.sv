module en_hfc_build_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         start_valid,
    input logic         start_ready,
    input logic         start_parse,
    input logic [ 16:0] start_len,
    input logic [ 16:0] start_lit,
    input logic [ 16:0] start_seq,
    input logic         hist_rot,
    input logic         hist_done,
    input logic         tab_free,
    input logic         tab_valid,
    input logic         tab_cls,
    input logic [  7:0] tab_sym,
    input logic [  3:0] tab_len,
    input logic [ 10:0] tab_code,
    input logic         res_valid,
    input logic         res_ready,
    input logic         res_parse,
    input logic         res_keep,
    input logic [ 16:0] res_lit,
    input logic [ 16:0] res_seq,
    input logic [ 16:0] res_plen,
    input logic [191:0] res_slen,
    input logic [ 16:0] block_len
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_start_hold :
  assert property (start_valid && !start_ready |=> start_valid && $stable(
      {start_parse, start_len, start_lit, start_seq}
  ));
  a_res_hold :
  assert property (res_valid && !res_ready |=> res_valid && $stable(
      {res_parse, res_keep, res_lit, res_seq, res_plen, res_slen}
  ));
  a_start_sum :
  assert property (start_valid && start_parse |-> start_lit + start_seq == start_len);

  // table writes only into a free bank, never beside a result
  a_tab_free :
  assert property (tab_valid |-> $past(tab_free));
  a_tab_alone :
  assert property (tab_valid |-> !res_valid);
  a_tab_len :
  assert property (tab_valid |-> tab_len <= 4'd11 && (tab_code >> tab_len) == '0);

  a_keep :
  assert property (res_valid && res_keep |-> res_parse && int'(res_plen) + 512 <= int'(block_len));
  a_drop :
  assert property (res_valid && res_parse && !res_keep |-> int'(res_plen) + 512 > int'(block_len));

  // 512 writes per kept block, each code of two or more symbols complete
  int writes;
  int kraft;
  int used;
  int hist_owed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes    = 0;
      kraft     = 0;
      used      = 0;
      hist_owed = 0;
    end else begin
      if (start_valid && start_ready) hist_owed++;
      if (hist_done) begin
        a_hist_once :
        assert (hist_owed == 1)
        else $error("en_hfc_build: histograms released %0d blocks owed", hist_owed);
        hist_owed--;
      end
      if (tab_valid) begin
        a_tab_order :
        assert (tab_cls == (writes >= 256) && tab_sym == 8'(writes))
        else $error("en_hfc_build: write %0d to class %0d symbol %0d", writes, tab_cls, tab_sym);
        if (tab_len != 0) begin
          kraft += 1 << (11 - tab_len);
          used++;
        end
        if (tab_sym == 8'd255) begin
          a_kraft :
          assert (used < 2 ? (used == 0 || kraft == 1024) : kraft == 2048)
          else $error("en_hfc_build: class %0d of %0d symbols sums to %0d", tab_cls, used, kraft);
          kraft = 0;
          used  = 0;
        end
        writes++;
      end
      if (res_valid && res_ready) begin
        a_tab_count :
        assert (writes == (res_keep ? 512 : 0))
        else $error("en_hfc_build: %0d table writes for a result with keep %0d", writes, res_keep);
        writes = 0;
      end
    end
  end

endmodule

bind en_hfc_build en_hfc_build_chk u_chk (.*);
