// covers: REQ-LZC-004 REQ-LZC-005 REQ-LZC-007 REQ-LZC-010 REQ-LZC-012 REQ-LZC-013 REQ-LZC-015
// covers: REQ-LZC-016

module tb_en_lzc;

  import tb_expect_pkg::*;

  localparam integer IN_BEATS = 32;
  localparam integer MAX_BLOCKS = 96;
  localparam integer MAX_BEATS = 1024;

  logic         clk;
  logic         rst_n;
  logic         blk_valid;
  logic         blk_ready;
  logic [  3:0] blk_job;
  logic [  2:0] blk_tag;
  logic [ 16:0] blk_len;
  logic         src_valid;
  logic [511:0] src_data;
  logic [  6:0] src_bytes;
  logic         src_eop;
  logic         src_err;
  logic         src_credit;
  logic         binfo_valid;
  logic         binfo_ready;
  logic [  3:0] binfo_job;
  logic [  2:0] binfo_tag;
  logic [ 16:0] binfo_slen;
  logic         binfo_raw;
  logic [ 31:0] binfo_crc;
  logic         bdat_valid;
  logic         bdat_ready;
  logic [255:0] bdat_data;
  logic         bdat_last;

  en_lzc #(
      .IN_BEATS(IN_BEATS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .blk_valid  (blk_valid),
      .blk_ready  (blk_ready),
      .blk_job    (blk_job),
      .blk_tag    (blk_tag),
      .blk_len    (blk_len),
      .src_valid  (src_valid),
      .src_data   (src_data),
      .src_bytes  (src_bytes),
      .src_eop    (src_eop),
      .src_err    (src_err),
      .src_credit (src_credit),
      .binfo_valid(binfo_valid),
      .binfo_ready(binfo_ready),
      .binfo_job  (binfo_job),
      .binfo_tag  (binfo_tag),
      .binfo_slen (binfo_slen),
      .binfo_raw  (binfo_raw),
      .binfo_crc  (binfo_crc),
      .bdat_valid (bdat_valid),
      .bdat_ready (bdat_ready),
      .bdat_data  (bdat_data),
      .bdat_last  (bdat_last)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // block store
  int             block_count;
  int             block_len   [MAX_BLOCKS];
  logic   [511:0] beats       [MAX_BLOCKS] [$];
  int             bubble_pct;
  int             ready_pct;
  int             err_beats;
  longint         max_cycles;
  int             min_overlap;
  int             overlaps;
  string          in_path;
  string          out_path;
  int             out_fd;
  int             errors;

  task automatic load_blocks();
    int fd;
    int n;
    logic [511:0] beat;
    refuse_digits(in_path);
    fd = $fopen(in_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", in_path);
    if ($fscanf(fd, "%d", block_count) != 1) $fatal(1, "%s: no block count", in_path);
    if (block_count < 1) $fatal(1, "no blocks in %s", in_path);
    for (int b = 0; b < block_count; b++) begin
      if ($fscanf(fd, "%d", block_len[b]) != 1) $fatal(1, "%s: block %0d length unreadable", in_path, b);
      n = (block_len[b] + 63) / 64;
      for (int i = 0; i < n; i++) begin
        if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "%s: block %0d short", in_path, b);
        beats[b].push_back(beat);
      end
    end
    if ($fscanf(fd, "%h", beat) != -1) $fatal(1, "%s: text after the last block", in_path);
    $fclose(fd);
  endtask

  // clock counters
  longint cycle;
  longint buf_stalls;
  longint seq_stalls;
  longint blk_start_cycle[MAX_BLOCKS];
  longint blk_done_cycle [MAX_BLOCKS];
  longint blk_stalls     [MAX_BLOCKS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && dut.lzc_buf_stall) buf_stalls <= buf_stalls + 1;
    if (rst_n && dut.seq_stall) seq_stalls <= seq_stalls + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // source side, beats only within the credit
  longint returned;
  longint sent;

  always @(posedge clk) begin
    if (rst_n && src_credit) returned <= returned + 1;
  end

  longint words_taken;

  function automatic longint raw_words_before(int b);
    longint total = 0;
    for (int i = 0; i < b; i++) total += (block_len[i] + 31) / 32;
    return total;
  endfunction

  task automatic send_block(int b);
    int n;
    bit bubble;
    n = beats[b].size();
    blk_valid <= 1'b1;
    blk_job   <= 4'(b % 16);
    blk_tag   <= 3'(b % 8);
    blk_len   <= 17'(block_len[b]);
    @(posedge clk);
    while (!blk_ready) @(posedge clk);
    blk_start_cycle[b] = cycle;
    // with raw blocks, more than the output fifo still to come means the block overlaps a raw copy
    if (raw_words_before(b) - words_taken > 8) overlaps++;
    blk_stalls[b] = buf_stalls;
    blk_valid <= 1'b0;
    for (int i = 0; i < n; i++) begin
      forever begin
        bubble = $urandom_range(99) < bubble_pct;
        if (sent - returned < IN_BEATS && !bubble) break;
        src_valid <= 1'b0;
        @(posedge clk);
      end
      src_valid <= 1'b1;
      src_data  <= beats[b][i];
      src_eop   <= (i == n - 1);
      src_bytes <= (i == n - 1) ? 7'(block_len[b] - 64 * (n - 1)) : 7'd64;
      src_err   <= (i < err_beats);
      sent = sent + 1;
      @(posedge clk);
    end
    src_valid <= 1'b0;
    src_eop   <= 1'b0;
  endtask

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // sink side
  int   received;
  int   words;
  int   expect_words;
  logic in_block;

  always @(posedge clk) begin
    binfo_ready <= ($urandom_range(99) >= ready_pct);
    bdat_ready  <= ($urandom_range(99) >= ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && binfo_valid && binfo_ready) begin
      if (in_block) fail("binfo while a payload is still open");
      if (binfo_job != 4'(received % 16) || binfo_tag != 3'(received % 8))
        fail($sformatf("block %0d: job %0d tag %0d out of order", received, binfo_job, binfo_tag));
      if (binfo_raw && binfo_slen != 17'(block_len[received]))
        fail($sformatf("block %0d: raw with slen %0d", received, binfo_slen));
      if (!binfo_raw && binfo_slen >= 17'(block_len[received]))
        fail($sformatf("block %0d: slen %0d not below the block length", received, binfo_slen));
      blk_done_cycle[received] = cycle;
      $fdisplay(out_fd, "%0d %0d %0d %0d %08h %0d %0d", binfo_job, binfo_tag, binfo_slen, binfo_raw,
                binfo_crc, cycle - blk_start_cycle[received], buf_stalls - blk_stalls[received]);
      expect_words = (binfo_slen + 31) / 32;
      words = 0;
      in_block = 1'b1;
    end
    if (rst_n && bdat_valid && bdat_ready) begin
      if (!in_block) fail("bdat without binfo");
      $fdisplay(out_fd, "%064h", bdat_data);
      words_taken <= words_taken + 1;
      words = words + 1;
      if (bdat_last != (words == expect_words))
        fail($sformatf("block %0d: last on word %0d of %0d", received, words, expect_words));
      if (bdat_last) begin
        in_block = 1'b0;
        received = received + 1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("blocks=%s", in_path)) $fatal(1, "no +blocks");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    if (!$value$plusargs("bubble=%d", bubble_pct)) bubble_pct = 0;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 0;
    if (!$value$plusargs("err=%d", err_beats)) err_beats = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 4000000;
    if (!$value$plusargs("overlap=%d", min_overlap)) min_overlap = 0;
    load_blocks();
    out_fd = $fopen(out_path, "w");
    cycle = 0;
    buf_stalls = 0;
    seq_stalls = 0;
    returned = 0;
    sent = 0;
    received = 0;
    overlaps = 0;
    words_taken = 0;
    errors = 0;
    in_block = 1'b0;
    blk_valid = 1'b0;
    src_valid = 1'b0;
    src_eop = 1'b0;
    src_err = 1'b0;
    src_bytes = 7'd0;
    src_data = '0;
    blk_job = '0;
    blk_tag = '0;
    blk_len = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int b = 0; b < block_count; b++) send_block(b);
    while (received < block_count) @(posedge clk);
    repeat (10) @(posedge clk);
    if (returned != sent) fail($sformatf("%0d credits returned for %0d beats", returned, sent));
    $display("%0d blocks started while an earlier raw payload was being sent", overlaps);
    if (overlaps < min_overlap)
      fail($sformatf("%0d blocks started during a raw payload, %0d expected", overlaps, min_overlap
           ));
    for (int b = 0; b < block_count; b++)
    $display(
        "block %0d: %0d bytes in %0d cycles, %.2f bytes per cycle",
        b,
        block_len[b],
        blk_done_cycle[b] - blk_start_cycle[b],
        real'(block_len[b]) / real'(blk_done_cycle[b] - blk_start_cycle[b])
    );
    $display("write buffer stall cycles %0d, sequence fifo stall cycles %0d", buf_stalls,
             seq_stalls);
    $fclose(out_fd);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
