module en_merge_formal (
    input logic        clk,
    input logic        split_go,
    input logic [ 3:0] info_go,
    input logic [ 3:0] dat_go,
    input logic        obj_ready,
    input logic [ 7:0] shape_eng,
    input logic [23:0] shape_slen,
    input logic [ 3:0] shape_raw,
    input logic [ 3:0] shape_last,
    input logic [ 8:0] watch_sel
);

  // 8-byte words, three blocks of 1 to 20 payload bytes, in two or three objects
  localparam integer WORD_BYTES = 8;
  localparam integer DW = 8 * WORD_BYTES;
  localparam integer BYTES_W = $clog2(WORD_BYTES) + 1;
  localparam integer LANE_W = BYTES_W - 1;
  localparam integer BLOCKS = 3;
  localparam integer SLEN_MAX = 20;
  localparam integer POS_W = 9;
  localparam [7:0] JUNK = 8'hFF;

  logic rst_n = 1'b0;
  logic started = 1'b0;

  always @(posedge clk) begin
    rst_n   <= 1'b1;
    started <= rst_n;
  end

  // block shapes, sampled in the reset cycle and fixed after it
  logic [ 7:0] blk_eng;
  logic [23:0] blk_slen;
  logic [ 3:0] blk_raw;
  logic [ 3:0] blk_last;
  logic [ 8:0] watch_pos;

  always @(posedge clk) begin
    if (!rst_n) begin
      blk_eng   <= shape_eng;
      blk_slen  <= shape_slen;
      blk_raw   <= shape_raw;
      blk_last  <= shape_last;
      watch_pos <= watch_sel;
    end
  end

  // object of each block, its place in the object and its place in the stream
  logic [  2*BLOCKS-1:0] blk_obj;
  logic [  3*BLOCKS-1:0] blk_tag;
  logic [POS_W*BLOCKS-1:0] blk_start;
  logic [POS_W*BLOCKS-1:0] blk_end;
  logic [POS_W*BLOCKS-1:0] obj_start;
  logic [POS_W*BLOCKS-1:0] obj_end;
  logic [ 64*BLOCKS-1:0] blk_hdr;

  always @(*) begin
    for (int q = 0; q < BLOCKS; q++) begin
      if (q == 0) begin
        blk_obj[1:0] = 2'd0;
        blk_tag[2:0] = 3'd0;
        blk_start[POS_W-1:0] = '0;
        obj_start[POS_W-1:0] = '0;
      end else begin
        blk_obj[2*q+:2] = blk_obj[2*(q-1)+:2] + {1'b0, blk_last[q-1]};
        blk_tag[3*q+:3] = blk_last[q-1] ? 3'd0 : blk_tag[3*(q-1)+:3] + 3'd1;
        blk_start[POS_W*q+:POS_W] = blk_end[POS_W*(q-1)+:POS_W];
        obj_start[POS_W*q+:POS_W] = blk_last[q-1] ? blk_start[POS_W*q+:POS_W] :
            obj_start[POS_W*(q-1)+:POS_W];
      end
      blk_end[POS_W*q+:POS_W] = blk_start[POS_W*q+:POS_W] + POS_W'(blk_slen[6*q+:6]) + POS_W'(8);
      blk_hdr[64*q+:64] = {{4{q[1:0], 6'b111110}}, blk_raw[q], 14'd0, 11'd0, blk_slen[6*q+:6]};
    end
    for (int q = BLOCKS - 1; q >= 0; q--) begin
      obj_end[POS_W*q+:POS_W] = (q == BLOCKS - 1 || blk_last[q]) ? blk_end[POS_W*q+:POS_W] :
          obj_end[POS_W*(q+1)+:POS_W];
    end
  end

  always @(*) begin
    if (started) begin
      for (int q = 0; q < BLOCKS; q++) begin
        assume (blk_slen[6*q+:6] >= 6'd1 && blk_slen[6*q+:6] <= SLEN_MAX);
      end
`ifdef SLEN0
      assume (blk_slen[5:0] == `SLEN0 && blk_slen[11:6] == `SLEN1 && blk_slen[17:12] == `SLEN2);
`endif
      assume (blk_last[BLOCKS-1]);
      assume (blk_last[0] || blk_last[1]);
      assume (watch_pos < blk_end[BLOCKS*POS_W-1-:POS_W]);
    end
  end

  // en_split side: blocks go to their compressors, entries wait for en_merge
  logic [1:0] split_count = 2'd0;
  logic [1:0] disp_count = 2'd0;
  logic [1:0] disp_head;
  logic       disp_valid;
  logic       disp_ready;
  logic       taken;

  assign disp_valid = rst_n && (disp_count < split_count);
  assign disp_head  = (disp_count < BLOCKS) ? disp_count : 2'd0;

  always @(posedge clk) begin
    if (rst_n && split_go && split_count < BLOCKS) split_count <= split_count + 2'd1;
    if (disp_valid && disp_ready) disp_count <= disp_count + 2'd1;
  end

  // compressors, each finishing its own blocks in order at its own pace
  logic [     3:0] binfo_valid = 4'd0;
  logic [     3:0] binfo_ready;
  logic [    15:0] binfo_job;
  logic [    11:0] binfo_tag;
  logic [    67:0] binfo_slen;
  logic [     3:0] binfo_raw;
  logic [   127:0] binfo_crc;
  logic [     3:0] bdat_valid = 4'd0;
  logic [     3:0] bdat_ready;
  logic [4*DW-1:0] bdat_data;
  logic [     3:0] bdat_last;
  logic [     3:0] eng_busy = 4'd0;
  logic [     7:0] eng_blk = 8'd0;
  logic [     7:0] eng_word = 8'd0;
  logic [     7:0] eng_next = 8'd0;

  always @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      logic       found;
      logic [1:0] pick;
      logic [1:0] cur;
      logic [5:0] cur_slen;
      logic [1:0] words;
      logic [1:0] word;
      logic       busy;
      found = 1'b0;
      pick  = 2'd0;
      for (int q = BLOCKS - 1; q >= 0; q--) begin
        if (q >= eng_next[2*e+:2] && q < split_count && blk_eng[2*q+:2] == e) begin
          found = 1'b1;
          pick  = q[1:0];
        end
      end
      cur = eng_blk[2*e+:2];
      cur_slen = blk_slen[6*cur+:6];
      busy = eng_busy[e];
      word = eng_word[2*e+:2];

      if (binfo_valid[e] && binfo_ready[e]) binfo_valid[e] <= 1'b0;

      if (bdat_valid[e] && bdat_ready[e]) begin
        bdat_valid[e] <= 1'b0;
        word = word + 2'd1;
        if (bdat_last[e]) busy = 1'b0;
      end

      if (rst_n && !busy && !binfo_valid[e] && found && info_go[e]) begin
        busy = 1'b1;
        word = 2'd0;
        eng_blk[2*e+:2] <= pick;
        eng_next[2*e+:2] <= pick + 2'd1;
        binfo_valid[e] <= 1'b1;
        binfo_job[4*e+:4] <= {2'd0, blk_obj[2*pick+:2]};
        binfo_tag[3*e+:3] <= blk_tag[3*pick+:3];
        binfo_slen[17*e+:17] <= {11'd0, blk_slen[6*pick+:6]};
        binfo_raw[e] <= blk_raw[pick];
        binfo_crc[32*e+:32] <= blk_hdr[64*pick+32+:32];
      end else if (busy && eng_busy[e] && (!bdat_valid[e] || bdat_ready[e]) && dat_go[e]) begin
        words = 2'((cur_slen + WORD_BYTES - 1) / WORD_BYTES);
        if (word < words) begin
          bdat_valid[e] <= 1'b1;
          bdat_last[e]  <= (word == words - 2'd1);
          for (int i = 0; i < WORD_BYTES; i++) begin
            bdat_data[DW*e+8*i+:8] <= (WORD_BYTES * word + i < cur_slen) ?
                {cur, 6'(WORD_BYTES * word + i)} : JUNK;
          end
        end
      end

      eng_busy[e] <= busy;
      eng_word[2*e+:2] <= word;
    end
  end

  logic               obj_valid;
  logic [     DW-1:0] obj_data;
  logic [BYTES_W-1:0] obj_bytes;
  logic               obj_last;
  logic [        3:0] obj_job;
  logic [       31:0] obj_clen;
  logic               merge_order_err;

  en_merge #(
      .WORD_BYTES(WORD_BYTES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .disp_valid     (disp_valid),
      .disp_ready     (disp_ready),
      .disp_eng       (blk_eng[2*disp_head+:2]),
      .disp_job       ({2'd0, blk_obj[2*disp_head+:2]}),
      .disp_tag       (blk_tag[3*disp_head+:3]),
      .disp_last      (blk_last[disp_head]),
      .taken          (taken),
      .binfo_valid    (binfo_valid),
      .binfo_ready    (binfo_ready),
      .binfo_job      (binfo_job),
      .binfo_tag      (binfo_tag),
      .binfo_slen     (binfo_slen),
      .binfo_raw      (binfo_raw),
      .binfo_crc      (binfo_crc),
      .bdat_valid     (bdat_valid),
      .bdat_ready     (bdat_ready),
      .bdat_data      (bdat_data),
      .bdat_last      (bdat_last),
      .obj_valid      (obj_valid),
      .obj_ready      (obj_ready),
      .obj_data       (obj_data),
      .obj_bytes      (obj_bytes),
      .obj_last       (obj_last),
      .obj_job        (obj_job),
      .obj_clen       (obj_clen),
      .merge_order_err(merge_order_err)
  );

  // expected stream: every block once, in dispatch order, header first
  logic [POS_W-1:0] out_pos = '0;
  logic [      1:0] out_blk;
  logic [POS_W-1:0] word_end;
  logic [POS_W-1:0] out_obj_end;
  logic [POS_W-1:0] out_obj_start;

  always @(*) begin
    out_blk = 2'd0;
    for (int q = BLOCKS - 1; q >= 0; q--) begin
      if (out_pos < blk_end[POS_W*q+:POS_W]) out_blk = q[1:0];
    end
    out_obj_end   = obj_end[POS_W*out_blk+:POS_W];
    out_obj_start = obj_start[POS_W*out_blk+:POS_W];
    word_end      = out_pos + POS_W'(obj_bytes);
  end

  // one watched stream position, free but fixed, stands for every position
  logic [POS_W-1:0] watch_off;
  logic [POS_W-1:0] watch_lane;
  logic [      7:0] watch_want;
  logic             watch_in_word;

  always @(*) begin
    watch_off  = '0;
    watch_want = 8'd0;
    for (int q = 0; q < BLOCKS; q++) begin
      if (watch_pos >= blk_start[POS_W*q+:POS_W] && watch_pos < blk_end[POS_W*q+:POS_W]) begin
        watch_off  = watch_pos - blk_start[POS_W*q+:POS_W];
        watch_want = (watch_off < 8) ? blk_hdr[64*q+8*watch_off[2:0]+:8] : {q[1:0], 6'(watch_off - 8)};
      end
    end
    watch_lane    = watch_pos - out_pos;
    watch_in_word = (watch_pos >= out_pos) && (watch_pos < word_end);
  end

  always @(posedge clk) begin
    if (obj_valid && obj_ready) out_pos <= word_end;
  end

  wire obj_fire = started && obj_valid && obj_ready;

  // every byte of every block arrives once and in dispatch order, objects end where they should
  always @(posedge clk) begin
    if (obj_fire) begin
      assert (!watch_in_word || obj_data[8*watch_lane[LANE_W-1:0]+:8] == watch_want);
      assert (word_end <= out_obj_end && obj_last == (word_end == out_obj_end));
      assert (!obj_last || (obj_clen == 32'(out_obj_end - out_obj_start) &&
                            obj_job == {2'd0, blk_obj[2*out_blk+:2]}));
      assert (obj_bytes >= 1 && obj_bytes <= WORD_BYTES && (obj_last || obj_bytes == WORD_BYTES));
    end
    if (started) begin
      assert (!merge_order_err);
    end
  end

  // both objects leave within the depth
  always @(posedge clk) begin
    if (started) cover (obj_fire && obj_last && blk_obj[2*out_blk+:2] == 2'd1);
  end

endmodule
