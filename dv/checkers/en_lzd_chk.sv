module en_lzd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lblk_valid,
    input logic         lblk_ready,
    input logic [ 16:0] lblk_ulen,
    input logic         ldin_valid,
    input logic         ldin_ready,
    input logic         ldin_last,
    input logic         ldout_valid,
    input logic         ldout_ready,
    input logic [266:0] ldout_payload,
    input logic [  3:0] seg_valid,
    input logic         seg_ready,
    input logic         run_valid,
    input logic         run_ready,
    input logic [ 68:0] run_data,
    input logic [ 11:0] in_count,
    input logic [ 11:0] in_retire,
    input logic [ 16:0] lit_fill,
    input logic [ 11:0] lit_rd_word,
    input logic [  4:0] seg_count,
    input logic         d_valid,
    input logic [ 11:0] d_lane,
    input logic [  3:0] d_js,
    input logic [  4:0] d_je,
    input logic [ 16:0] d_out,
    input logic [  7:0] rec_done,
    input logic [  7:0] copy_rd,
    input logic [ 63:0] copy_addr,
    input logic [  7:0] write_go,
    input logic [ 63:0] write_addr,
    input logic         drain_rd,
    input logic         drain_go,
    input logic         drain_last,
    input logic [ 11:0] drain_row,
    input logic [ 11:0] drain_fill_row,
    input logic         drain_old,
    input logic         done
);

  `include "en_defs.vh"

  localparam int WORD_BYTES = 32;
  localparam int IN_SLOTS = 16;
  localparam int LIT_BYTES = 256;
  localparam int SEG_DEPTH = 16;
  localparam int ROWS = 2048;

  logic [5:0] out_bytes;
  logic       out_last;
  logic [2:0] out_err;

  assign out_bytes = ldout_payload[261:256];
  assign out_last  = ldout_payload[262];
  assign out_err   = ldout_payload[265:263];

  // block bookkeeping: the block being decoded and, while it drains, the one before it
  logic  [     1:0] blk_open;
  logic             blk_input;
  logic  [    16:0] blk_ulen;
  logic  [    16:0] blk_next_ulen;
  logic  [    17:0] blk_bytes;
  logic  [ROWS-1:0] row_written;
  logic  [ROWS-1:0] old_written;

  wire              lblk_take = lblk_valid && lblk_ready;
  wire              ldin_take = ldin_valid && ldin_ready;
  wire              ldout_take = ldout_valid && ldout_ready;
  wire              out_end = ldout_take && out_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_open  <= '0;
      blk_input <= 1'b0;
      blk_bytes <= '0;
    end else begin
      blk_open <= blk_open + 2'(lblk_take) - 2'(out_end);
      if (lblk_take) blk_input <= 1'b1;
      if (lblk_take && (blk_open == 2'd0 || (blk_open == 2'd1 && out_end))) blk_ulen <= lblk_ulen;
      if (lblk_take) blk_next_ulen <= lblk_ulen;
      if (out_end && blk_open == 2'd2) blk_ulen <= blk_next_ulen;
      if (ldin_take && ldin_last) blk_input <= 1'b0;
      if (ldout_take) blk_bytes <= out_last ? '0 : blk_bytes + 18'(out_bytes);
    end
  end

  // rows that reached the macros, of the decoding block and of the one still draining
  always @(posedge clk) begin
    if (lblk_take) begin
      old_written <= row_written;
      row_written <= '0;
    end else begin
      for (int macro = 0; macro < 8; macro++) begin
        if (write_go[macro]) begin
          row_written[{write_addr[macro*8+:8], 3'(macro)}] <= 1'b1;
          old_written[{write_addr[macro*8+:8], 3'(macro)}] <= 1'b0;
        end
      end
    end
  end

  // handshakes
  a_ldout_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldout_valid && !ldout_ready |=> ldout_valid && $stable(
      ldout_payload
  ))
  else $error("en_lzd: ldout dropped or changed before ready");

  a_reset_not_ready :
  assert property (@(posedge clk) !rst_n |-> !lblk_ready)
  else $error("en_lzd: lblk_ready during reset");

  a_lblk_idle :
  assert property (@(posedge clk) disable iff (!rst_n) lblk_ready |-> blk_open <= 2'd1 && !blk_input)
  else $error("en_lzd: lblk_ready while two blocks are open or the payload is not taken");

  a_ldin_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) ldin_ready |-> blk_input)
  else $error("en_lzd: ldin_ready outside a block's payload");

  a_ldout_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) ldout_valid |-> blk_open != 2'd0)
  else $error("en_lzd: ldout word outside a block");

  // words and the last word
  a_full_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldout_valid && !out_last |-> out_bytes == 6'(WORD_BYTES) && out_err == EN_LZD_OK)
  else $error("en_lzd: word before the last with %0d bytes or an error code", out_bytes);

  a_last_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldout_valid && out_last |-> out_bytes <= 6'(WORD_BYTES) && out_err <= EN_LZD_OUTPUT_SHORT)
  else $error("en_lzd: last word with %0d bytes, code %0d", out_bytes, out_err);

  a_failed_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldout_valid && out_last && out_err != EN_LZD_OK |-> out_bytes == 6'd0)
  else $error("en_lzd: failed block ends with %0d bytes", out_bytes);

  a_block_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldout_take |-> blk_bytes + 18'(out_bytes) <= 18'(blk_ulen) &&
      (!out_last || out_err != EN_LZD_OK || blk_bytes + 18'(out_bytes) == 18'(blk_ulen)))
  else $error("en_lzd: block delivers more or fewer bytes than ulen");

  a_one_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_end |=> !ldout_valid || blk_open != 2'd0)
  else $error("en_lzd: word after the last word of a block");

  // queues and rings
  a_seg_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid != 4'd0 |-> seg_ready && seg_count <= 5'(SEG_DEPTH - 4))
  else $error("en_lzd: segment pushed without room");

  a_run_room :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid |-> run_ready)
  else $error("en_lzd: literal run pushed without room");

  // two runs of one entry leave as one chunk, so they must fit one
  logic [16:0] run_pos_a;
  logic [16:0] run_len_a;
  logic [16:0] run_pos_b;
  logic [16:0] run_len_b;
  logic [16:0] run_end_b;

  assign run_pos_a = run_data[16:0];
  assign run_len_a = run_data[33:17];
  assign run_pos_b = run_data[50:34];
  assign run_len_b = run_data[67:51];
  assign run_end_b = run_pos_b + run_len_b - 17'd1;

  a_run_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && run_len_a != 17'd0 && run_len_b != 17'd0 |->
      run_len_a + run_len_b <= 17'd32 && run_end_b[16:5] <= run_pos_a[16:5] + 12'd1)
  else $error("en_lzd: two literal runs of one entry do not fit one chunk");

  a_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) in_count - in_retire <= 12'(IN_SLOTS))
  else $error("en_lzd: input ring holds more than %0d words", IN_SLOTS);

  a_lit_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      lit_fill - {lit_rd_word, 5'd0} <= 17'(LIT_BYTES))
  else $error("en_lzd: literal ring overrun");

  // passes land in order and never on a row still waiting for its macro, and the end of a full
  // block sits at 65536, so positions compare modulo 65536
  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> {d_lane, d_js} == d_out[15:0])
  else $error("en_lzd: pass at %0d while %0d bytes are out", {d_lane, d_js}, d_out);

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && d_js == 4'd0 && !d_lane[0] |-> rec_done[d_lane[3:1]])
  else $error("en_lzd: row %0d overwritten before it was written", d_lane[11:1] - 11'd8);

  // one access per macro, and reads of written rows only
  a_macro_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (copy_rd & write_go) == 8'd0 && !(drain_rd && (copy_rd[drain_row[2:0]] ||
      write_go[drain_row[2:0]])))
  else $error("en_lzd: two accesses to one macro");

  logic copy_unwritten;
  always_comb begin
    copy_unwritten = 1'b0;
    for (int macro = 0; macro < 8; macro++) begin
      if (copy_rd[macro] && !row_written[{copy_addr[macro*8+:8], 3'(macro)}]) copy_unwritten = 1'b1;
    end
  end

  a_copy_written :
  assert property (@(posedge clk) disable iff (!rst_n) !copy_unwritten)
  else $error("en_lzd: copy reads a row that is not in the macros");

  a_drain_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_rd |-> (drain_old ? old_written[drain_row[10:0]] : row_written[drain_row[10:0]]))
  else $error("en_lzd: drain reads row %0d that is not in the macros", drain_row);

  logic write_ahead;
  always_comb begin
    write_ahead = 1'b0;
    for (int macro = 0; macro < 8; macro++) begin
      if (write_go[macro] && drain_old && {1'b0, write_addr[macro*8+:8], 3'(macro)} >= drain_row)
        write_ahead = 1'b1;
    end
  end

  a_write_behind_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !write_ahead)
  else $error("en_lzd: row written over one that the previous block has not drained");

  // drain order
  a_drain_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_go && !drain_old |-> drain_last ? done : drain_row < drain_fill_row)
  else $error("en_lzd: row %0d drained before it was complete", drain_row);

endmodule

bind en_lzd en_lzd_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lblk_valid(lblk_valid),
    .lblk_ready(lblk_ready),
    .lblk_ulen(lblk_ulen),
    .ldin_valid(ldin_valid),
    .ldin_ready(ldin_ready),
    .ldin_last(ldin_last),
    .ldout_valid(ldout_valid),
    .ldout_ready(ldout_ready),
    .ldout_payload({ldout_err, ldout_last, ldout_bytes, ldout_data}),
    .seg_valid(seg_valid),
    .seg_ready(seg_ready),
    .run_valid(run_valid),
    .run_ready(run_ready),
    .run_data(run_data),
    .in_count(u_in.in_count),
    .in_retire(in_retire),
    .lit_fill(u_lit.lr_avail),
    .lit_rd_word(lit_rd_word),
    .seg_count(u_plan.sq_count),
    .d_valid(u_hist.d_valid),
    .d_lane(u_hist.d_lane),
    .d_js(u_hist.d_js),
    .d_je(u_hist.d_je),
    .d_out(u_hist.d_out),
    .rec_done(u_hist.rec_done),
    .copy_rd(u_hist.cp_rd),
    .copy_addr({
      u_hist.cp_addr[7],
      u_hist.cp_addr[6],
      u_hist.cp_addr[5],
      u_hist.cp_addr[4],
      u_hist.cp_addr[3],
      u_hist.cp_addr[2],
      u_hist.cp_addr[1],
      u_hist.cp_addr[0]
    }),
    .write_go(u_hist.wr_go),
    .write_addr({
      u_hist.rec_addr[7],
      u_hist.rec_addr[6],
      u_hist.rec_addr[5],
      u_hist.rec_addr[4],
      u_hist.rec_addr[3],
      u_hist.rec_addr[2],
      u_hist.rec_addr[1],
      u_hist.rec_addr[0]
    }),
    .drain_rd(u_hist.dr_ram_rd),
    .drain_go(u_hist.dr_go),
    .drain_last(u_hist.dr_is_last),
    .drain_row(u_hist.dr_row),
    .drain_fill_row(u_hist.dr_fill_row),
    .drain_old(u_hist.dr_old),
    .done(u_hist.d_done)
);
