module en_lzc_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         blk_valid,
    input logic         blk_ready,
    input logic [ 16:0] blk_len,
    input logic         src_valid,
    input logic [  6:0] src_bytes,
    input logic         src_eop,
    input logic         src_credit,
    input logic         binfo_valid,
    input logic         binfo_ready,
    input logic [ 56:0] binfo_payload,
    input logic         bdat_valid,
    input logic         bdat_ready,
    input logic [256:0] bdat_payload,
    input logic         in_fifo_ready,
    input logic         seq_fifo_valid,
    input logic         seq_fifo_ready,
    // verilator lint_off UNUSEDSIGNAL
    // only the match lengths and offsets of the entry are checked
    input logic [119:0] seq_fifo_data,
    // verilator lint_on UNUSEDSIGNAL
    input logic         piece_fifo_valid,
    input logic         piece_fifo_ready,
    input logic         info_fifo_valid,
    input logic         info_fifo_ready,
    input logic         word_fifo_valid,
    input logic         word_fifo_ready,
    input logic         buf_stall,
    input logic         feed_emit,
    input logic         fill_full,
    input logic [  1:0] pend_valid,
    input logic [  1:0] pend_write,
    input logic         wr_take,
    input logic         wr_row_done,
    input logic         slot_free
);

  // sequence entry fields
  localparam int SEQ0_OFFSET = 19;
  localparam int SEQ0_MATCH = 35;
  localparam int SEQ1_OFFSET = 69;
  localparam int SEQ1_MATCH = 85;

  // handshakes
  a_binfo_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      binfo_valid && !binfo_ready |=> binfo_valid && $stable(
      binfo_payload
  ))
  else $error("en_lzc: binfo dropped or changed before ready");

  a_bdat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdat_valid && !bdat_ready |=> bdat_valid && $stable(
      bdat_payload
  ))
  else $error("en_lzc: bdat dropped or changed before ready");

  // fifos never see a push without room
  a_in_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) src_valid |-> in_fifo_ready)
  else $error("en_lzc: source beat without room in the input fifo");

  a_seq_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fifo_valid |-> seq_fifo_ready)
  else $error("en_lzc: sequence pushed into a full fifo");

  a_piece_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) piece_fifo_valid |-> piece_fifo_ready)
  else $error("en_lzc: piece pushed into a full fifo");

  a_info_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_fifo_valid |-> info_fifo_ready)
  else $error("en_lzc: finished block pushed into a full fifo");

  a_word_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_fifo_valid |-> word_fifo_ready)
  else $error("en_lzc: payload word pushed into a full fifo");

  // write buffer
  a_stall_no_window :
  assert property (@(posedge clk) disable iff (!rst_n) buf_stall |-> !feed_emit)
  else $error("en_lzc: window taken while no buffer row is free");

  a_stall_writes :
  assert property (@(posedge clk) disable iff (!rst_n) buf_stall |-> pend_write == pend_valid)
  else $error("en_lzc: pending rows not written in a stall cycle");

  a_no_row_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_take && fill_full && !slot_free))
  else $error("en_lzc: window written into a full buffer row");

  a_row_parked :
  assert property (@(posedge clk) disable iff (!rst_n) wr_row_done && !slot_free |=> fill_full)
  else $error("en_lzc: completed row neither moved nor kept");

  // sequences have a match of 4 or more at an offset of 1 or more
  a_seq0_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fifo_valid && seq_fifo_data[1:0] != 2'd0 |->
      seq_fifo_data[SEQ0_MATCH+:17] >= 17'd4 && seq_fifo_data[SEQ0_OFFSET+:16] != 16'd0)
  else $error("en_lzc: first sequence of the window is malformed");

  a_seq1_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fifo_valid && seq_fifo_data[1:0] == 2'd2 |->
      seq_fifo_data[SEQ1_MATCH+:17] >= 17'd4 && seq_fifo_data[SEQ1_OFFSET+:16] != 16'd0)
  else $error("en_lzc: second sequence of the window is malformed");

  // source beats of a block
  int unsigned beat_count;
  int unsigned block_len;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= 0;
      block_len  <= 0;
    end else begin
      if (blk_valid && blk_ready) begin
        block_len  <= 32'(blk_len);
        beat_count <= 0;
      end else if (src_valid) begin
        beat_count <= src_eop ? 0 : beat_count + 1;
      end
    end
  end

  a_beat_full :
  assert property (@(posedge clk) disable iff (!rst_n) src_valid && !src_eop |-> src_bytes == 7'd64)
  else $error("en_lzc: beat of %0d bytes before eop", src_bytes);

  a_eop_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_valid && src_eop |-> 64 * beat_count + 32'(src_bytes) == block_len)
  else
    $error(
        "en_lzc: eop after %0d beats does not match the block length %0d", beat_count, block_len
    );

  a_credit_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(src_credit))
  else $error("en_lzc: credit unknown");

endmodule

bind en_lzc en_lzc_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .blk_valid       (blk_valid),
    .blk_ready       (blk_ready),
    .blk_len         (blk_len),
    .src_valid       (src_valid),
    .src_bytes       (src_bytes),
    .src_eop         (src_eop),
    .src_credit      (src_credit),
    .binfo_valid     (binfo_valid),
    .binfo_ready     (binfo_ready),
    .binfo_payload   ({binfo_job, binfo_tag, binfo_slen, binfo_raw, binfo_crc}),
    .bdat_valid      (bdat_valid),
    .bdat_ready      (bdat_ready),
    .bdat_payload    ({bdat_last, bdat_data}),
    .in_fifo_ready   (u_in_fifo.in_ready),
    .seq_fifo_valid  (u_seq_fifo.in_valid),
    .seq_fifo_ready  (u_seq_fifo.in_ready),
    .seq_fifo_data   (u_seq_fifo.in_data),
    .piece_fifo_valid(u_enc.u_piece_fifo.in_valid),
    .piece_fifo_ready(u_enc.u_piece_fifo.in_ready),
    .info_fifo_valid (u_out.u_info_fifo.in_valid),
    .info_fifo_ready (u_out.u_info_fifo.in_ready),
    .word_fifo_valid (u_out.u_word_fifo.in_valid),
    .word_fifo_ready (u_out.u_word_fifo.in_ready),
    .buf_stall       (lzc_buf_stall),
    .feed_emit       (feed_emit),
    .fill_full       (u_hist.hist_fill_full),
    .pend_valid      (u_hist.hist_pend_valid),
    .pend_write      (u_hist.hist_pend_write),
    .wr_take         (u_hist.hist_wr_take),
    .wr_row_done     (u_hist.hist_row_done),
    .slot_free       (u_hist.hist_slot_free)
);
