// where the decompressor cycles go, from the first doorbell to the last completion
module tb_perf_lzd (
    input logic       clk,
    input logic       rst_n,
    input logic       run,
    input logic       fill_done,
    input logic       issue,
    input logic       split,
    input logic       sel_valid,
    input logic       lit_wait,
    input logic       row_wait,
    input logic [2:0] parse_state,
    input logic       parse_avail,
    input logic       parse_stall,
    input logic       write,
    input logic [3:0] write_start,
    input logic [4:0] write_end,
    input logic       out_valid,
    input logic       out_ready,
    input logic       in_valid,
    input logic       in_ready,
    input logic       drain_go,
    input logic       drain_have,
    input logic       drain_room,
    input logic       drain_copy,
    input logic       drain_write
);

  localparam int IDLE = 0;
  localparam int ISSUE = 1;
  localparam int SPLIT = 2;
  localparam int LIT_WAIT = 3;
  localparam int ROW_WAIT = 4;
  localparam int PAYLOAD_WAIT = 5;
  localparam int PARSE_FULL = 6;
  localparam int PIPE_EMPTY = 7;
  localparam int DRAIN_HELD = 8;
  localparam int DRAIN_MOVE = 9;
  localparam int KINDS = 10;
  localparam string NAMES[KINDS] = '{
      "idle without a block",
      "fill: lane issued",
      "fill: split lane, second read",
      "fill: waiting for literal bytes",
      "fill: waiting for a row write",
      "fill: parser waiting for payload",
      "fill: parser stalled by full queues",
      "fill: parser busy, lanes not ready",
      "drain only: output held (older block or backpressure)",
      "drain only: output moving"
  };

  longint count[KINDS];
  longint kept[KINDS];
  longint fill_bytes = 0;
  longint kept_bytes = 0;
  longint out_words = 0;
  longint kept_words = 0;
  longint in_held = 0;
  longint kept_in_held = 0;
  longint seen_cq = 0;
  int kind;

  // drain of the oldest block while its own fill runs
  localparam int DR_KINDS = 5;
  localparam string DR_NAMES[DR_KINDS] = '{
      "row drained",
      "caught up with the fill",
      "output queue full",
      "macro taken by a copy read",
      "macro taken by a row write"
  };
  longint drain[DR_KINDS];
  longint drain_kept[DR_KINDS];
  int drain_kind;

  always_comb begin
    if (drain_go) drain_kind = 0;
    else if (!drain_have) drain_kind = 1;
    else if (!drain_room) drain_kind = 2;
    else if (drain_copy) drain_kind = 3;
    else drain_kind = 4;
  end

  wire parse_needs = (parse_state == 3'd0) || (parse_state == 3'd1) || (parse_state == 3'd2) ||
      (parse_state == 3'd4);

  always_comb begin
    if (!run) kind = IDLE;
    else if (fill_done) kind = (out_valid && !out_ready) ? DRAIN_HELD : DRAIN_MOVE;
    else if (issue) kind = ISSUE;
    else if (split) kind = SPLIT;
    else if (sel_valid && row_wait) kind = ROW_WAIT;
    else if (sel_valid && lit_wait) kind = LIT_WAIT;
    else if (parse_needs && !parse_avail) kind = PAYLOAD_WAIT;
    else if (parse_stall) kind = PARSE_FULL;
    else kind = PIPE_EMPTY;
  end

  always @(posedge clk) begin
    if (rst_n && tb_top.first_doorbell >= 0) begin
      count[kind]++;
      if (run && !fill_done && out_ready) drain[drain_kind]++;
      if (write) fill_bytes += longint'(write_end) - longint'(write_start);
      if (out_valid && out_ready) out_words++;
      if (in_valid && !in_ready && run && !fill_done) in_held++;
      if (tb_top.cq_count != seen_cq) begin
        seen_cq = tb_top.cq_count;
        kept = count;
        drain_kept = drain;
        kept_bytes = fill_bytes;
        kept_words = out_words;
        kept_in_held = in_held;
      end
    end
  end

  final if (tb_top.perf_target > 0) begin
    longint total;
    total = 0;
    foreach (kept[i]) total += kept[i];
    $display("perf: %m: %0d cycles, %0d bytes written to the history (%.2f per fill cycle), %0d words out",
             total, kept_bytes,
             real'(kept_bytes) / real'(total - kept[IDLE] - kept[DRAIN_HELD] - kept[DRAIN_MOVE] + 1),
             kept_words);
    foreach (kept[i])
    $display("perf: %m: %s: %0d cycles, %.2f%%", NAMES[i], kept[i],
             100.0 * real'(kept[i]) / real'(total + 1));
    $display("perf: %m: payload word offered but refused during the fill: %0d cycles", kept_in_held);
    foreach (drain_kept[i])
    $display("perf: %m: oldest block during its fill, drain %s: %0d cycles", DR_NAMES[i],
             drain_kept[i]);
  end

endmodule

bind en_lzd tb_perf_lzd u_perf (
    .clk        (clk),
    .rst_n      (rst_n),
    .run        (bk_run),
    .fill_done  (u_hist.d_done),
    .issue      (u_hist.c_issue),
    .split      (u_hist.c_first),
    .sel_valid  (u_hist.sel_valid),
    .lit_wait   (u_hist.c_lit_wait),
    .row_wait   (u_hist.c_old_pend),
    .parse_state(u_parse.pr_state),
    .parse_avail(u_parse.avail),
    .parse_stall(u_parse.stall),
    .write      (u_hist.d_valid),
    .write_start(u_hist.d_js),
    .write_end  (u_hist.d_je),
    .out_valid  (ldout_valid),
    .out_ready  (ldout_ready),
    .in_valid   (ldin_valid),
    .in_ready   (ldin_ready),
    .drain_go   (u_hist.dr_go),
    .drain_have (u_hist.dr_have),
    .drain_room (u_hist.of_room),
    .drain_copy (u_hist.cp_rd[u_hist.dr_mac]),
    .drain_write(u_hist.wr_go[u_hist.dr_mac])
);

// the ordered output of the read path
module tb_perf_order (
    input logic       clk,
    input logic       rst_n,
    input logic       ord_valid,
    input logic       ord_end,
    input logic [1:0] ord_src,
    input logic [1:0] eng_valid,
    input logic       raw_valid,
    input logic       word_valid,
    input logic       out_ready
);

  longint moved = 0;
  longint held = 0;
  longint eng_wait = 0;
  longint raw_wait = 0;
  longint no_block = 0;
  longint total = 0;
  longint kept[5];
  longint seen_cq = 0;

  always @(posedge clk) begin
    if (rst_n && tb_top.first_doorbell >= 0) begin
      total++;
      if (word_valid && out_ready) moved++;
      else if (word_valid) held++;
      else if (!ord_valid) no_block++;
      else if (!ord_end && ord_src < 2'd2 && !eng_valid[ord_src]) eng_wait++;
      else if (!ord_end && ord_src >= 2'd2 && !raw_valid) raw_wait++;
      if (tb_top.cq_count != seen_cq) begin
        seen_cq = tb_top.cq_count;
        kept = '{total, moved, held, eng_wait, no_block};
      end
    end
  end

  final if (tb_top.perf_target > 0) begin
    $display("perf: %m: %0d cycles, %0d words moved, %0d held by the writer, %0d waiting for the oldest block's engine, %0d with no block queued",
             kept[0], kept[1], kept[2], kept[3], kept[4]);
  end

endmodule

bind en_get_out_order tb_perf_order u_perf (
    .clk       (clk),
    .rst_n     (rst_n),
    .ord_valid (ord_valid),
    .ord_end   (ord_end),
    .ord_src   (ord_src),
    .eng_valid (ldout_valid),
    .raw_valid (raw_valid),
    .word_valid(word_valid_s1),
    .out_ready (out_ready)
);
