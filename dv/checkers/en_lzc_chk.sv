module en_lzc_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          blk_valid,
    input logic          blk_ready,
    input logic [  16:0] blk_len,
    input logic          src_valid,
    input logic [   6:0] src_bytes,
    input logic          src_eop,
    input logic          src_credit,
    input logic          binfo_valid,
    input logic          binfo_ready,
    input logic [  56:0] binfo_payload,
    input logic          bdat_valid,
    input logic          bdat_ready,
    input logic [ 256:0] bdat_payload,
    input logic          in_fifo_ready,
    input logic          seq_fifo_valid,
    input logic          seq_fifo_ready,
    // verilator lint_off UNUSEDSIGNAL
    // only the match lengths and offsets of the entry are checked
    input logic [ 208:0] seq_fifo_data,
    // verilator lint_on UNUSEDSIGNAL
    input logic          piece_fifo_valid,
    input logic          piece_fifo_ready,
    input logic          read_fifo_valid,
    input logic          read_fifo_ready,
    input logic          lit_fifo_valid,
    input logic          lit_fifo_ready,
    input logic [   2:0] read_count,
    input logic [   2:0] lit_fifo_count,
    input logic [   2:0] read_fifo_count,
    input logic          read_done,
    input logic          info_fifo_valid,
    input logic          info_fifo_ready,
    input logic          word_fifo_valid,
    input logic          word_fifo_ready,
    input logic          out_piece_valid,
    input logic          out_piece_ready,
    input logic          rec_push,
    input logic [   4:0] rec_used,
    input logic          rec_stream,
    input logic          buf_stall,
    input logic          feed_emit,
    input logic          fill_full,
    input logic [   1:0] pend_valid,
    input logic [   1:0] pend_write,
    input logic [   1:0] pend_held,
    input logic          hist_empty,
    input logic          cur_raw,
    input logic [   1:0] raw_count,
    input logic          raw_sending,
    input logic          wr_take,
    input logic          wr_row_done,
    input logic          slot_free,
    input logic          start,
    input logic [   1:0] wr_lane,
    input logic [  63:0] wr_data,
    input logic [  21:0] pend_row,
    input logic [ 511:0] pend_data,
    input logic [   7:0] ram_en,
    input logic [   7:0] ram_we,
    input logic [  63:0] ram_addr,
    input logic [2047:0] ram_wdata,
    input logic          rd_issue,
    input logic [  10:0] rd_row,
    input logic          rd_two,
    input logic [ 511:0] rd_data,
    input logic          copy_grant,
    input logic [  10:0] copy_row,
    input logic          copy_two,
    input logic [ 511:0] copy_data,
    input logic          raw_grant,
    input logic [  10:0] raw_row,
    input logic          raw_old,
    input logic [ 255:0] raw_data,
    input logic [  15:0] table_rd_en,
    input logic [ 127:0] table_rd_addr,
    input logic [  15:0] table_wr_en,
    input logic [ 127:0] table_wr_addr,
    input logic          parse_valid,
    input logic [  15:0] parse_chain,
    input logic [  15:0] parse_offset,
    input logic [  15:0] parse_prev_chain,
    input logic [   2:0] parse_flags
);

  // sequence entry fields
  localparam int SEQ0_OFFSET = 19;
  localparam int SEQ0_MATCH = 35;
  localparam int SEQ1_OFFSET = 69;
  localparam int SEQ1_MATCH = 85;
  localparam int SEQ0_LIT = 2;
  localparam int SEQ1_LIT = 52;
  localparam int SEQ0_INLINE = 120;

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

  // s8 compare flags match the offset and chains they stand for
  a_parse_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      parse_valid |-> parse_flags == {
      parse_prev_chain == parse_chain, parse_prev_chain == parse_offset, parse_chain == parse_offset
  })
  else $error("en_lzc: s8 compare flags differ from the offset and chains");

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

  a_read_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_fifo_valid |-> read_fifo_ready)
  else $error("en_lzc: literal read queued into a full fifo");

  a_lit_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) lit_fifo_valid |-> lit_fifo_ready)
  else $error("en_lzc: literal rows pushed into a full fifo");

  // every literal read is counted from its request until its piece takes the rows
  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(read_count) == int'(read_fifo_count) + int'(read_done) + int'(lit_fifo_count) &&
      read_count <= 3'd4)
  else
    $error(
        "en_lzc: %0d literal reads counted, %0d queued, %0d in flight, %0d held",
        read_count,
        read_fifo_count,
        read_done,
        lit_fifo_count
    );

  a_info_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_fifo_valid |-> info_fifo_ready)
  else $error("en_lzc: finished block pushed into a full fifo");

  a_word_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_fifo_valid |-> word_fifo_ready)
  else $error("en_lzc: payload word pushed into a full fifo");

  a_out_piece_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_piece_valid |-> out_piece_ready)
  else $error("en_lzc: payload piece pushed into a full fifo");

  // swap records
  a_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_used < 5'd16)
  else $error("en_lzc: swap record pushed into a full store");

  // one record may still be on its way when a stream starts
  a_rec_stream_room :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rec_stream) |-> rec_used <= 5'd15)
  else $error("en_lzc: literal stream started without room for its record");

  // write buffer
  a_stall_no_window :
  assert property (@(posedge clk) disable iff (!rst_n) buf_stall |-> !feed_emit)
  else $error("en_lzc: window taken while no buffer row is free");

  // of two pending rows on one macro only one can be written
  logic [2:0] pend_macro0;
  logic [2:0] pend_macro1;
  logic       pend_same;

  assign pend_macro0 = pend_row[2:0];
  assign pend_macro1 = pend_row[13:11];
  assign pend_same   = pend_valid == 2'b11 && pend_macro0 == pend_macro1;

  // rows held back for an older raw block wait until it has been read past them
  logic [1:0] pend_free;

  assign pend_free = pend_valid & ~pend_held;

  a_stall_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_stall |-> pend_write == pend_free ||
      (pend_free == 2'b11 && pend_same && pend_write != 2'b00))
  else $error("en_lzc: pending rows not written in a stall cycle");

  // a block starts only when no held raw block waits for en_merge
  a_start_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> raw_count == 2'd0 || (raw_count == 2'd1 && raw_sending))
  else $error("en_lzc: block started while a raw block waits to be sent");

  a_raw_count :
  assert property (@(posedge clk) disable iff (!rst_n) raw_count <= 2'd2)
  else $error("en_lzc: more than two raw blocks held");

  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> hist_empty)
  else $error("en_lzc: block started with rows of the previous block still in the buffer");

  a_one_write_per_macro :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_write == 2'b11 |-> pend_macro0 != pend_macro1)
  else $error("en_lzc: two pending rows written to macro %0d in one cycle", pend_macro0);

  // a pending row leaves only in a cycle where its macro takes exactly that row
  logic [1:0] pend_taken;
  logic [266:0] pend_entry[2];
  logic [266:0] pend_entry_last[2];

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      automatic logic [10:0] row = pend_row[slot*11+:11];
      automatic int macro = int'(row[2:0]);
      pend_entry[slot] = {row, pend_data[slot*256+:256]};
      pend_taken[slot] = ram_en[macro] && ram_we[macro] && ram_addr[macro*8+:8] == row[10:3] &&
          ram_wdata[macro*256+:256] == pend_data[slot*256+:256];
    end
  end

  always @(posedge clk) begin
    pend_entry_last <= pend_entry;
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_write_taken :
    assert property (@(posedge clk) disable iff (!rst_n) pend_write[slot] |-> pend_taken[slot])
    else $error("en_lzc: pending row %0d not taken by its macro", pend_row[slot*11+:11]);

    a_row_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        pend_valid[slot] && !pend_taken[slot] && !start |=>
        pend_valid[slot] && pend_entry[slot] == pend_entry_last[slot])
    else
      $error("en_lzc: pending row %0d left the buffer unwritten", pend_entry_last[slot][266:256]);
  end

  // shadow of the block's history, every byte written so far
  localparam int ROWS = 2048;

  logic        [255:0] shadow_data     [ROWS];
  logic        [255:0] shadow_old      [ROWS];
  logic        [ 31:0] shadow_old_known[ROWS];
  logic        [ 31:0] shadow_known    [ROWS];
  int unsigned         shadow_row;
  logic                rd_check;
  logic        [511:0] rd_expect;
  logic        [511:0] rd_mask;
  logic                copy_check;
  logic        [511:0] copy_expect;
  logic        [511:0] copy_mask;
  logic                raw_check;
  logic        [255:0] raw_expect;
  logic        [255:0] raw_mask;

  function automatic logic [255:0] byte_mask(logic [31:0] known);
    for (int index = 0; index < 32; index++) begin
      byte_mask[index*8+:8] = {8{known[index]}};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_check   <= 1'b0;
      copy_check <= 1'b0;
      raw_check  <= 1'b0;
    end else begin
      rd_check <= rd_issue;
      if (rd_issue) begin
        rd_expect <= {shadow_data[11'(rd_row+1)], shadow_data[rd_row]};
        rd_mask <= {
          rd_two ? byte_mask(shadow_known[11'(rd_row+1)]) : 256'd0, byte_mask(shadow_known[rd_row])
        };
      end
      copy_check <= copy_grant;
      raw_check  <= raw_grant;
      if (raw_grant && raw_old) begin
        raw_expect <= shadow_old[raw_row];
        raw_mask   <= byte_mask(shadow_old_known[raw_row]);
      end else if (raw_grant) begin
        raw_expect <= shadow_data[raw_row];
        raw_mask   <= byte_mask(shadow_known[raw_row]);
      end
      if (copy_grant) begin
        copy_expect <= {shadow_data[11'(copy_row+1)], shadow_data[copy_row]};
        copy_mask <= {
          copy_two ? byte_mask(shadow_known[11'(copy_row+1)]) : 256'd0,
          byte_mask(shadow_known[copy_row])
        };
      end
    end
    if (rst_n && start && cur_raw) begin
      shadow_old       <= shadow_data;
      shadow_old_known <= shadow_known;
    end
    if (!rst_n || start) begin
      shadow_row <= 0;
      for (int row = 0; row < ROWS; row++) begin
        shadow_known[row] <= 32'd0;
      end
    end else if (wr_take && shadow_row < ROWS) begin
      shadow_data[shadow_row][wr_lane*64+:64] <= wr_data;
      shadow_known[shadow_row][wr_lane*8+:8]  <= 8'hFF;
      if (wr_lane == 2'd3) begin
        shadow_row <= shadow_row + 1;
      end
    end
  end

  a_window_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_check |-> ((rd_data ^ rd_expect) & rd_mask) == 512'd0)
  else $error("en_lzc: window history read differs from the bytes written");

  a_copy_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_check |-> ((copy_data ^ copy_expect) & copy_mask) == 512'd0)
  else $error("en_lzc: copy history read differs from the bytes written");

  a_raw_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_check |-> ((raw_data ^ raw_expect) & raw_mask) == 256'd0)
  else $error("en_lzc: raw copy history read differs from the bytes written");

  a_no_row_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_take && fill_full && !slot_free))
  else $error("en_lzc: window written into a full buffer row");

  a_row_parked :
  assert property (@(posedge clk) disable iff (!rst_n) wr_row_done && !slot_free |=> fill_full)
  else $error("en_lzc: completed row neither moved nor kept");

  // position table, no bank reads the entry it writes in the same cycle
  for (genvar bank = 0; bank < 16; bank++) begin : g_table
    a_table_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_rd_en[bank] && table_wr_en[bank] |->
        table_rd_addr[bank*8+:8] != table_wr_addr[bank*8+:8])
    else $error("en_lzc: table bank %0d reads the entry it writes", bank);
  end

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

  // the encoder sends the second sequence of a window with the first, from the entry alone
  a_seq1_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fifo_valid && seq_fifo_data[1:0] == 2'd2 |->
      seq_fifo_data[SEQ1_LIT+:17] <= 17'd3 && seq_fifo_data[SEQ1_MATCH+:17] <= 17'd7)
  else $error("en_lzc: second sequence of the window too long to go with the first");

  a_seq0_inline :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fifo_valid && seq_fifo_data[1:0] != 2'd0 && seq_fifo_data[SEQ0_INLINE] |->
      seq_fifo_data[SEQ0_LIT+:17] <= 17'd8)
  else $error("en_lzc: inline literals of the first sequence exceed 8 bytes");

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
    .clk(clk),
    .rst_n(rst_n),
    .blk_valid(blk_valid),
    .blk_ready(blk_ready),
    .blk_len(blk_len),
    .src_valid(src_valid),
    .src_bytes(src_bytes),
    .src_eop(src_eop),
    .src_credit(src_credit),
    .binfo_valid(binfo_valid),
    .binfo_ready(binfo_ready),
    .binfo_payload({binfo_job, binfo_tag, binfo_slen, binfo_raw, binfo_crc}),
    .bdat_valid(bdat_valid),
    .bdat_ready(bdat_ready),
    .bdat_payload({bdat_last, bdat_data}),
    .in_fifo_ready(u_in_fifo.in_ready),
    .seq_fifo_valid(u_seq_fifo.in_valid),
    .seq_fifo_ready(u_seq_fifo.in_ready),
    .seq_fifo_data(u_seq_fifo.in_data),
    .piece_fifo_valid(u_enc.u_piece_fifo.in_valid),
    .piece_fifo_ready(u_enc.u_piece_fifo.in_ready),
    .read_fifo_valid(u_enc.u_read_fifo.in_valid),
    .read_fifo_ready(u_enc.u_read_fifo.in_ready),
    .lit_fifo_valid(u_enc.u_lit_fifo.in_valid),
    .lit_fifo_ready(u_enc.u_lit_fifo.in_ready),
    .read_count(u_enc.read_count),
    .lit_fifo_count(u_enc.u_lit_fifo.count),
    .read_fifo_count(u_enc.u_read_fifo.count),
    .read_done(u_enc.read_done),
    .info_fifo_valid(u_out.u_info_fifo.in_valid),
    .info_fifo_ready(u_out.u_info_fifo.in_ready),
    .word_fifo_valid(u_out.u_word_fifo.in_valid),
    .word_fifo_ready(u_out.u_word_fifo.in_ready),
    .out_piece_valid(u_out.u_piece_fifo.in_valid),
    .out_piece_ready(u_out.u_piece_fifo.in_ready),
    .rec_push(u_out.lzc_rec_valid),
    .rec_used(u_out.rec_used),
    .rec_stream(u_enc.enc_stream != 16'd0),
    .buf_stall(lzc_buf_stall),
    .feed_emit(feed_emit),
    .fill_full(u_hist.hist_fill_full),
    .pend_valid(u_hist.hist_pend_valid),
    .pend_write(u_hist.hist_pend_write),
    .pend_held(u_hist.hist_pend_held),
    .hist_empty(lzc_hist_empty),
    .cur_raw(lzc_cur_raw),
    .raw_count(lzc_raw_count),
    .raw_sending(lzc_raw_sending),
    .wr_take(u_hist.hist_wr_take),
    .wr_row_done(u_hist.hist_row_done),
    .slot_free(u_hist.hist_slot_free),
    .start(u_hist.lzc_start),
    .wr_lane(u_hist.lzc_wr_lane),
    .wr_data(u_hist.lzc_wr_data),
    .pend_row({u_hist.hist_pend_row[1], u_hist.hist_pend_row[0]}),
    .pend_data({u_hist.hist_pend_data[1], u_hist.hist_pend_data[0]}),
    .ram_en({
      u_hist.g_macro[7].u_ram.en,
      u_hist.g_macro[6].u_ram.en,
      u_hist.g_macro[5].u_ram.en,
      u_hist.g_macro[4].u_ram.en,
      u_hist.g_macro[3].u_ram.en,
      u_hist.g_macro[2].u_ram.en,
      u_hist.g_macro[1].u_ram.en,
      u_hist.g_macro[0].u_ram.en
    }),
    .ram_we({
      u_hist.g_macro[7].u_ram.we,
      u_hist.g_macro[6].u_ram.we,
      u_hist.g_macro[5].u_ram.we,
      u_hist.g_macro[4].u_ram.we,
      u_hist.g_macro[3].u_ram.we,
      u_hist.g_macro[2].u_ram.we,
      u_hist.g_macro[1].u_ram.we,
      u_hist.g_macro[0].u_ram.we
    }),
    .ram_addr({
      u_hist.g_macro[7].u_ram.addr,
      u_hist.g_macro[6].u_ram.addr,
      u_hist.g_macro[5].u_ram.addr,
      u_hist.g_macro[4].u_ram.addr,
      u_hist.g_macro[3].u_ram.addr,
      u_hist.g_macro[2].u_ram.addr,
      u_hist.g_macro[1].u_ram.addr,
      u_hist.g_macro[0].u_ram.addr
    }),
    .ram_wdata({
      u_hist.g_macro[7].u_ram.wdata,
      u_hist.g_macro[6].u_ram.wdata,
      u_hist.g_macro[5].u_ram.wdata,
      u_hist.g_macro[4].u_ram.wdata,
      u_hist.g_macro[3].u_ram.wdata,
      u_hist.g_macro[2].u_ram.wdata,
      u_hist.g_macro[1].u_ram.wdata,
      u_hist.g_macro[0].u_ram.wdata
    }),
    .rd_issue(u_hist.hist_rd_issue),
    .rd_row(u_hist.lzc_rd_row_s5),
    .rd_two(u_hist.lzc_rd_two_s5),
    .rd_data(u_hist.lzc_rd_data_s6),
    .copy_grant(u_hist.lzc_copy_grant),
    .copy_row(u_hist.lzc_copy_row),
    .copy_two(u_hist.lzc_copy_two),
    .copy_data(u_hist.lzc_copy_data),
    .raw_grant(u_hist.lzc_raw_grant),
    .raw_row(u_hist.lzc_raw_row),
    .raw_old(u_hist.lzc_raw_old),
    .raw_data(u_hist.lzc_raw_data),
    .table_rd_en({
      u_table.g_bank[15].u_bank.rd_en,
      u_table.g_bank[14].u_bank.rd_en,
      u_table.g_bank[13].u_bank.rd_en,
      u_table.g_bank[12].u_bank.rd_en,
      u_table.g_bank[11].u_bank.rd_en,
      u_table.g_bank[10].u_bank.rd_en,
      u_table.g_bank[9].u_bank.rd_en,
      u_table.g_bank[8].u_bank.rd_en,
      u_table.g_bank[7].u_bank.rd_en,
      u_table.g_bank[6].u_bank.rd_en,
      u_table.g_bank[5].u_bank.rd_en,
      u_table.g_bank[4].u_bank.rd_en,
      u_table.g_bank[3].u_bank.rd_en,
      u_table.g_bank[2].u_bank.rd_en,
      u_table.g_bank[1].u_bank.rd_en,
      u_table.g_bank[0].u_bank.rd_en
    }),
    .table_rd_addr({
      u_table.g_bank[15].u_bank.rd_addr,
      u_table.g_bank[14].u_bank.rd_addr,
      u_table.g_bank[13].u_bank.rd_addr,
      u_table.g_bank[12].u_bank.rd_addr,
      u_table.g_bank[11].u_bank.rd_addr,
      u_table.g_bank[10].u_bank.rd_addr,
      u_table.g_bank[9].u_bank.rd_addr,
      u_table.g_bank[8].u_bank.rd_addr,
      u_table.g_bank[7].u_bank.rd_addr,
      u_table.g_bank[6].u_bank.rd_addr,
      u_table.g_bank[5].u_bank.rd_addr,
      u_table.g_bank[4].u_bank.rd_addr,
      u_table.g_bank[3].u_bank.rd_addr,
      u_table.g_bank[2].u_bank.rd_addr,
      u_table.g_bank[1].u_bank.rd_addr,
      u_table.g_bank[0].u_bank.rd_addr
    }),
    .table_wr_en({
      u_table.g_bank[15].u_bank.wr_en,
      u_table.g_bank[14].u_bank.wr_en,
      u_table.g_bank[13].u_bank.wr_en,
      u_table.g_bank[12].u_bank.wr_en,
      u_table.g_bank[11].u_bank.wr_en,
      u_table.g_bank[10].u_bank.wr_en,
      u_table.g_bank[9].u_bank.wr_en,
      u_table.g_bank[8].u_bank.wr_en,
      u_table.g_bank[7].u_bank.wr_en,
      u_table.g_bank[6].u_bank.wr_en,
      u_table.g_bank[5].u_bank.wr_en,
      u_table.g_bank[4].u_bank.wr_en,
      u_table.g_bank[3].u_bank.wr_en,
      u_table.g_bank[2].u_bank.wr_en,
      u_table.g_bank[1].u_bank.wr_en,
      u_table.g_bank[0].u_bank.wr_en
    }),
    .table_wr_addr({
      u_table.g_bank[15].u_bank.wr_addr,
      u_table.g_bank[14].u_bank.wr_addr,
      u_table.g_bank[13].u_bank.wr_addr,
      u_table.g_bank[12].u_bank.wr_addr,
      u_table.g_bank[11].u_bank.wr_addr,
      u_table.g_bank[10].u_bank.wr_addr,
      u_table.g_bank[9].u_bank.wr_addr,
      u_table.g_bank[8].u_bank.wr_addr,
      u_table.g_bank[7].u_bank.wr_addr,
      u_table.g_bank[6].u_bank.wr_addr,
      u_table.g_bank[5].u_bank.wr_addr,
      u_table.g_bank[4].u_bank.wr_addr,
      u_table.g_bank[3].u_bank.wr_addr,
      u_table.g_bank[2].u_bank.wr_addr,
      u_table.g_bank[1].u_bank.wr_addr,
      u_table.g_bank[0].u_bank.wr_addr
    }),
    .parse_valid(u_parse.parse_valid_s8),
    .parse_chain(u_parse.parse_chain_s8),
    .parse_offset(u_parse.parse_offset),
    .parse_prev_chain(u_parse.parse_prev_chain),
    .parse_flags({u_parse.parse_prev_cur, u_parse.parse_eq_prev, u_parse.parse_eq_cur})
);
