module en_hfc_enc_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         tab_valid,
    input logic         tab_free,
    input logic         bank_load,
    input logic [  1:0] bank_loaded,
    input logic         bank_wr,
    input logic         start_valid,
    input logic         start_ready,
    input logic [ 16:0] start_len,
    input logic [191:0] start_slen,
    input logic         src_rd,
    input logic [ 10:0] src_addr,
    input logic         dst_wr,
    input logic [ 10:0] dst_addr,
    input logic         done,
    input logic         busy
);

  localparam int HEAD_WORDS = 10;
  localparam int BUF_WORDS = 2048;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // table banks
  // covers: REQ-HFC-009
  a_tab_idle :
  assert property (tab_valid |-> tab_free && !bank_loaded[bank_wr]);
  a_load_idle :
  assert property (bank_load |-> !bank_loaded[bank_wr]);
  a_tab_free :
  assert property (tab_free == !bank_loaded[bank_wr])
  else $error("en_hfc_enc: tab_free %0d with the write bank loaded %0d", tab_free,
              bank_loaded[bank_wr]);

  // block handshake and activity
  a_start_hold :
  assert property (start_valid && !start_ready |=> start_valid && $stable({start_len, start_slen}));
  a_start_idle :
  assert property (start_valid && start_ready |-> !busy);
  a_src_busy :
  assert property (src_rd |-> busy);
  a_dst_busy :
  assert property (dst_wr |-> busy);
  a_done_busy :
  assert property (done |-> !busy && $past(busy));

  // every word of the head and the streams is written once, and the source is read once
  // covers: REQ-HFC-010
  bit [BUF_WORDS-1:0] written;
  int                 src_words;
  int                 dst_words;
  int                 src_reads;
  bit                 write_ok;
  bit                 read_ok;
  bit                 count_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written   = '0;
      src_reads = 0;
      write_ok  = 1'b1;
      read_ok   = 1'b1;
      count_ok  = 1'b1;
    end else begin
      write_ok = 1'b1;
      read_ok  = 1'b1;
      count_ok = 1'b1;
      if (done) begin
        count_ok = (src_reads == src_words) && ($countones(written) == dst_words);
      end
      if (start_valid && start_ready) begin
        written   = '0;
        src_reads = 0;
        src_words = (start_len + 31) / 32;
        dst_words = HEAD_WORDS;
        for (int s = 0; s < 12; s++) dst_words += (start_slen[16*s+:16] + 31) / 32;
      end
      if (src_rd) begin
        read_ok = (src_addr == src_reads) && (src_reads < src_words);
        src_reads++;
      end
      if (dst_wr) begin
        write_ok = (dst_addr < dst_words) && !written[dst_addr];
        written[dst_addr] = 1'b1;
      end
    end
  end

  a_src_read :
  assert property (read_ok)
  else $error("en_hfc_enc: block buffer read out of order or past the block");
  a_dst_write :
  assert property (write_ok)
  else $error("en_hfc_enc: output word written twice or outside its regions");
  a_block_words :
  assert property (count_ok)
  else
    $error(
        "en_hfc_enc: block finished with %0d of %0d words read and %0d of %0d written",
        src_reads,
        src_words,
        $countones(
            written
        ),
        dst_words
    );

endmodule

bind en_hfc_enc en_hfc_enc_chk u_en_hfc_enc_chk (.*);
