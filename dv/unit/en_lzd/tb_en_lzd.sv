// covers: REQ-LZD-001 REQ-LZD-003 REQ-LZD-004 REQ-LZD-010 REQ-LZD-011 REQ-LZD-012 REQ-LZD-013
// covers: REQ-LZD-014 REQ-LZD-015 REQ-LZD-016 REQ-LZD-019 REQ-LZD-020 REQ-LZD-021 REQ-LZD-022

module tb_en_lzd;

  import tb_expect_pkg::*;

  `include "en_defs.vh"

  localparam integer WORD_BYTES = 32;
  localparam integer RESET_CYCLES = 3;
  localparam integer MAX_MESSAGES = 30;
  localparam integer OUT_BITS = 256 + 6 + 1 + 3;

  logic         clk;
  logic         rst_n;
  logic         lblk_valid;
  logic         lblk_ready;
  logic [ 16:0] lblk_clen;
  logic [ 16:0] lblk_ulen;
  logic         ldin_valid;
  logic         ldin_ready;
  logic [255:0] ldin_data;
  logic [  5:0] ldin_bytes;
  logic         ldin_last;
  logic         ldout_valid;
  logic         ldout_ready;
  logic [255:0] ldout_data;
  logic [  5:0] ldout_bytes;
  logic         ldout_last;
  logic [  2:0] ldout_err;

  en_lzd dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .lblk_valid (lblk_valid),
      .lblk_ready (lblk_ready),
      .lblk_clen  (lblk_clen),
      .lblk_ulen  (lblk_ulen),
      .ldin_valid (ldin_valid),
      .ldin_ready (ldin_ready),
      .ldin_data  (ldin_data),
      .ldin_bytes (ldin_bytes),
      .ldin_last  (ldin_last),
      .ldout_valid(ldout_valid),
      .ldout_ready(ldout_ready),
      .ldout_data (ldout_data),
      .ldout_bytes(ldout_bytes),
      .ldout_last (ldout_last),
      .ldout_err  (ldout_err)
  );

  initial clk = 1'b0;
  always #2 clk = ~clk;

  // blocks
  int             block_count;
  int             clen         [];
  int             ulen         [];
  int             status       [];
  int             abort_at     [];
  int             seq_count    [];
  int             in_start     [];
  int             in_count     [];
  int             out_start    [];
  logic   [255:0] in_words     [$ ];
  logic   [255:0] out_words    [$ ];
  int             word_block   [$ ];

  // knobs
  string          vectors;
  int             ready_pct;
  int             gap_pct;
  int             hold;
  longint         max_cycles;
  longint         stall_limit;
  real            min_rate;
  real            min_seq_rate;
  int             max_bubbles;
  int             burst;
  bit             overlap;

  task automatic load_vectors();
    int fd;
    int words;
    logic [255:0] word;
    refuse_digits(vectors);
    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vectors);
    void'($fscanf(fd, "%d", block_count));
    if (block_count < 1) $fatal(1, "no blocks in %s", vectors);
    clen      = new[block_count];
    ulen      = new[block_count];
    status    = new[block_count];
    abort_at  = new[block_count];
    seq_count = new[block_count];
    in_start  = new[block_count];
    in_count  = new[block_count];
    out_start = new[block_count];
    for (int b = 0; b < block_count; b++) begin
      if ($fscanf(
              fd, "%d %d %d %d %d", clen[b], ulen[b], status[b], abort_at[b], seq_count[b]
          ) != 5)
        $fatal(1, "%s: block %0d header unreadable", vectors, b);
      words = (clen[b] + WORD_BYTES - 1) / WORD_BYTES;
      in_start[b] = in_words.size();
      in_count[b] = words;
      for (int i = 0; i < words; i++) begin
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "%s: block %0d payload short", vectors, b);
        in_words.push_back(word);
        word_block.push_back(b);
      end
      out_start[b] = out_words.size();
      if (status[b] == EN_LZD_OK) begin
        words = (ulen[b] + WORD_BYTES - 1) / WORD_BYTES;
        for (int i = 0; i < words; i++) begin
          if ($fscanf(fd, "%h", word) != 1) $fatal(1, "%s: block %0d output short", vectors, b);
          out_words.push_back(word);
        end
      end
    end
    if ($fscanf(fd, "%h", word) != -1) $fatal(1, "%s: text after the last block", vectors);
    $fclose(fd);
  endtask

  // results
  int     errors;
  int     messages;
  longint cycle;
  longint progress;
  longint lblk_cycle   [];
  longint last_cycle   [];
  longint release_cycle[];
  longint first_cycle  [];
  longint in_end_cycle [];
  int     words_taken  [];
  int     in_taken     [];
  bit     mismatch     [];
  bit     last_offered [];
  int     aborts_due;
  int     aborts_done;
  bit     done;

  function automatic void fail(string text);
    errors++;
    if (messages < MAX_MESSAGES) $error("cycle %0d: %s", cycle, text);
    messages++;
  endfunction

  // bench state
  int lblk_index;
  int in_ptr;
  int out_index;
  int out_pos;
  int reset_left;
  bit held_valid;
  bit burst_ready;
  int burst_left;
  logic [OUT_BITS-1:0] held_word;

  function automatic logic [255:0] byte_mask(int count);
    logic [255:0] mask;
    mask = '0;
    for (int i = 0; i < WORD_BYTES; i++) if (i < count) mask[i*8+:8] = 8'hff;
    return mask;
  endfunction

  function automatic logic [7:0] expected_byte(int b, int position);
    logic [255:0] word;
    word = out_words[out_start[b]+position/WORD_BYTES];
    return word[(position%WORD_BYTES)*8+:8];
  endfunction

  task automatic check_word(int b);
    int count;
    logic [255:0] expect_word;
    logic [255:0] mask;
    count = int'(ldout_bytes);
    if (count > WORD_BYTES) fail($sformatf("block %0d: ldout_bytes %0d", b, count));
    if (!ldout_last && count != WORD_BYTES)
      fail($sformatf("block %0d: %0d bytes in a word that is not the last", b, count));
    if (count > WORD_BYTES) count = WORD_BYTES;
    if (status[b] == EN_LZD_OK && out_pos + count <= ulen[b] && !mismatch[b]) begin
      if (out_pos % WORD_BYTES == 0) begin
        expect_word = out_words[out_start[b]+out_pos/WORD_BYTES];
        mask = byte_mask(count);
        if (((ldout_data ^ expect_word) & mask) !== '0) begin
          for (int i = 0; i < count; i++)
          if (ldout_data[i*8+:8] !== expect_word[i*8+:8]) begin
            fail($sformatf(
                 "block %0d: byte %0d is %02h, expected %02h",
                 b,
                 out_pos + i,
                 ldout_data[i*8+:8],
                 expect_word[i*8+:8]
                 ));
            break;
          end
          mismatch[b] = 1'b1;
        end
      end else begin
        for (int i = 0; i < count; i++)
        if (ldout_data[i*8+:8] !== expected_byte(b, out_pos + i)) begin
          fail($sformatf(
               "block %0d: byte %0d is %02h, expected %02h",
               b,
               out_pos + i,
               ldout_data[i*8+:8],
               expected_byte(
                   b, out_pos + i
               )
               ));
          mismatch[b] = 1'b1;
          break;
        end
      end
    end
    if (out_pos <= ulen[b] && out_pos + count > ulen[b])
      fail($sformatf("block %0d: %0d bytes delivered, ulen %0d", b, out_pos + count, ulen[b]));
    out_pos += count;
    if (words_taken[b] == 0) first_cycle[b] = cycle;
    words_taken[b]++;
    if (ldout_last) begin
      if (ldout_err !== 3'(status[b]))
        fail($sformatf("block %0d: status %0d, expected %0d", b, ldout_err, status[b]));
      if (status[b] == EN_LZD_OK && out_pos != ulen[b])
        fail($sformatf("block %0d: %0d bytes, expected %0d", b, out_pos, ulen[b]));
      if (status[b] == EN_LZD_OK && count == 0)
        fail($sformatf("block %0d: last word of a good block carries no bytes", b));
      if (status[b] != EN_LZD_OK && count != 0)
        fail($sformatf("block %0d: failed block ends with %0d bytes", b, count));
      if (abort_at[b] >= 0)
        fail($sformatf("block %0d: ended before its reset at cycle %0d", b, abort_at[b]));
      last_cycle[b] = cycle;
      out_index++;
      out_pos = 0;
    end
  endtask

  task automatic drive_lblk(bit free);
    if (!free) return;
    if (lblk_index >= block_count || $urandom_range(99) < gap_pct) begin
      lblk_valid <= 1'b0;
      return;
    end
    lblk_valid <= 1'b1;
    lblk_clen  <= 17'(clen[lblk_index]);
    lblk_ulen  <= 17'(ulen[lblk_index]);
  endtask

  task automatic drive_ldin(bit free);
    int b;
    bit last;
    if (!free) return;
    if (in_ptr >= in_words.size() || $urandom_range(99) < gap_pct) begin
      ldin_valid <= 1'b0;
      return;
    end
    b = word_block[in_ptr];
    last = (in_ptr == in_start[b] + in_count[b] - 1);
    ldin_valid <= 1'b1;
    ldin_data  <= in_words[in_ptr];
    ldin_last  <= last;
    ldin_bytes <= last ? 6'(clen[b] - WORD_BYTES * (in_count[b] - 1)) : 6'(WORD_BYTES);
  endtask

  // a block marked for abort is cut by a reset, and the streams resume at the next block
  task automatic start_reset(int b);
    rst_n <= 1'b0;
    reset_left = RESET_CYCLES;
    aborts_done++;
    abort_at[b] = -1;
    lblk_index = b + 1;
    in_ptr = (b + 1 < block_count) ? in_start[b+1] : in_words.size();
    out_index = b + 1;
    out_pos = 0;
  endtask

  always @(posedge clk) begin
    int b;
    bit lblk_take;
    bit ldin_take;
    bit ldout_take;
    bit restart;
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (cycle - progress > stall_limit)
      $fatal(
          1,
          "hang: no transfer for %0d cycles, block %0d open with %0d bytes out",
          stall_limit,
          out_index,
          out_pos
      );

    lblk_take  = rst_n && lblk_valid && lblk_ready;
    ldin_take  = rst_n && ldin_valid && ldin_ready;
    ldout_take = rst_n && ldout_valid && ldout_ready;
    if (!rst_n && cycle > 2 && (lblk_ready || ldin_ready || ldout_valid))
      fail("ready or valid high during reset");

    // offered word held until taken
    if (rst_n && held_valid && !ldout_valid) fail("ldout_valid dropped before the word was taken");
    if (rst_n && held_valid && ldout_valid &&
        {ldout_data, ldout_bytes, ldout_last, ldout_err} !== held_word)
      fail("ldout word changed before it was taken");
    held_valid = rst_n && ldout_valid && !ldout_ready;
    held_word  = {ldout_data, ldout_bytes, ldout_last, ldout_err};

    // no unknown value on the handshakes or in an offered word
    if (rst_n && cycle > 2 && $isunknown({lblk_ready, ldin_ready, ldout_valid}))
      fail("unknown value on a ready or valid output");
    if (rst_n && ldout_valid === 1'b1 && $isunknown({ldout_bytes, ldout_last, ldout_err}))
      fail("unknown value in ldout_bytes, ldout_last or ldout_err");

    // block ready only once the last block's payload is in, with at most that block still draining
    if (rst_n && lblk_ready && lblk_index > out_index &&
        (lblk_index - out_index > 1 || in_taken[lblk_index-1] != in_count[lblk_index-1]))
      fail($sformatf("lblk_ready high while block %0d is in progress", lblk_index - 1));

    // payload ready only inside a started block
    if (rst_n && ldin_ready && (in_ptr >= in_words.size() || word_block[in_ptr] >= lblk_index))
      fail("ldin_ready high outside the payload of a started block");

    // payload in
    if (ldin_take) begin
      b = word_block[in_ptr];
      if (b >= lblk_index) fail($sformatf("block %0d: payload taken before its lblk", b));
      in_taken[b]++;
      if (in_taken[b] == in_count[b]) in_end_cycle[b] = cycle;
      in_ptr++;
      progress = cycle;
    end

    // payload complete before the last word
    if (rst_n && ldout_valid && ldout_last && out_index < block_count && !last_offered[out_index]) begin
      last_offered[out_index] = 1'b1;
      if (in_taken[out_index] != in_count[out_index])
        fail($sformatf(
             "block %0d: last word offered with %0d of %0d payload words taken",
             out_index,
             in_taken[out_index],
             in_count[out_index]
             ));
    end

    // block in
    if (lblk_take) begin
      if (lblk_index - out_index > 1)
        fail($sformatf("block %0d: lblk taken before block %0d drained", lblk_index, out_index));
      lblk_cycle[lblk_index] = cycle;
      lblk_index++;
      progress = cycle;
    end

    // decoded words out
    if (ldout_take) begin
      progress = cycle;
      if (out_index >= block_count) fail("ldout word after the last block");
      else if (out_index >= lblk_index) fail($sformatf("block %0d: ldout before lblk", out_index));
      else check_word(out_index);
    end

    // reset sequencing
    restart = 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
    end else if (rst_n && out_index < block_count && out_index < lblk_index &&
                 abort_at[out_index] >= 0 &&
                 cycle - lblk_cycle[out_index] >= abort_at[out_index]) begin
      start_reset(out_index);
      restart = 1'b1;
    end

    // next stimulus
    drive_lblk(restart || lblk_take || !lblk_valid);
    drive_ldin(restart || ldin_take || !ldin_valid);
    if (out_index < lblk_index && out_index < block_count && hold > 0 &&
        cycle - lblk_cycle[out_index] < hold)
      ldout_ready <= 1'b0;
    else if (burst > 0) ldout_ready <= burst_ready;
    else ldout_ready <= ($urandom_range(99) >= ready_pct);

    // ready in runs of random length
    if (burst_left == 0) begin
      burst_ready = !burst_ready;
      burst_left  = $urandom_range(burst, 1);
    end
    burst_left--;

    // end of the hold, by which the payload must be in
    if (out_index < lblk_index && out_index < block_count && hold > 0 &&
        cycle - lblk_cycle[out_index] == hold) begin
      release_cycle[out_index] = cycle;
      if (in_taken[out_index] != in_count[out_index])
        fail($sformatf(
             "block %0d: %0d of %0d payload words taken after %0d cycles without ready",
             out_index,
             in_taken[out_index],
             in_count[out_index],
             hold
             ));
    end
    if (out_index >= block_count) done = 1'b1;
  end

  // per-block figures
  task automatic report();
    real    rate;
    real    seq_rate;
    real    lowest;
    real    lowest_seq;
    longint span;
    longint bubbles;
    longint most_bubbles;
    lowest = 1.0e9;
    lowest_seq = 1.0e9;
    most_bubbles = 0;
    for (int b = 0; b < block_count; b++) begin
      if (last_cycle[b] == 0) continue;
      span = last_cycle[b] - lblk_cycle[b];
      rate = real'(ulen[b]) / real'(span);
      seq_rate = real'(seq_count[b]) / real'(span);
      if (status[b] == EN_LZD_OK && rate < lowest) lowest = rate;
      if (status[b] == EN_LZD_OK && seq_rate < lowest_seq) lowest_seq = seq_rate;
      if (overlap && status[b] == EN_LZD_OK && ulen[b] >= 4096 && first_cycle[b] >= in_end_cycle[b])
        fail($sformatf("block %0d: first word taken after the whole payload", b));
      if (hold > 0 && release_cycle[b] != 0) begin
        bubbles = (last_cycle[b] - first_cycle[b] + 1) - words_taken[b];
        if (bubbles > most_bubbles) most_bubbles = bubbles;
        $display(
            "block %0d: ulen %0d, first word %0d cycles after release, %0d words in %0d cycles", b,
            ulen[b], first_cycle[b] - release_cycle[b], words_taken[b],
            last_cycle[b] - first_cycle[b] + 1);
      end else begin
        $display(
            "block %0d: clen %0d ulen %0d status %0d, %0d cycles, %.2f bytes and %.2f sequences per cycle",
            b, clen[b], ulen[b], status[b], span, rate, seq_rate);
      end
    end
    if (lowest < 1.0e9)
      $display(
          "lowest rate %.2f bytes per cycle, lowest sequence rate %.2f per cycle",
          lowest,
          lowest_seq
      );
    if (min_rate > 0.0 && lowest < min_rate)
      fail($sformatf("lowest rate %.2f bytes per cycle, below %.2f", lowest, min_rate));
    if (min_seq_rate > 0.0 && lowest_seq < min_seq_rate)
      fail($sformatf("lowest sequence rate %.2f per cycle, below %.2f", lowest_seq, min_seq_rate));
    if (hold > 0) begin
      $display("most drain bubbles %0d", most_bubbles);
      if (max_bubbles >= 0 && most_bubbles > max_bubbles)
        fail($sformatf("%0d drain bubbles, at most %0d allowed", most_bubbles, max_bubbles));
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors");
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 0;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("stall=%d", stall_limit)) stall_limit = 20000 + hold;
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
    if (!$value$plusargs("min_seq_rate=%f", min_seq_rate)) min_seq_rate = 0.0;
    if (!$value$plusargs("max_bubbles=%d", max_bubbles)) max_bubbles = -1;
    if (!$value$plusargs("burst=%d", burst)) burst = 0;
    overlap = $test$plusargs("overlap");
    load_vectors();
    lblk_cycle    = new[block_count];
    last_cycle    = new[block_count];
    release_cycle = new[block_count];
    first_cycle   = new[block_count];
    in_end_cycle  = new[block_count];
    words_taken   = new[block_count];
    in_taken      = new[block_count];
    mismatch      = new[block_count];
    last_offered  = new[block_count];
    aborts_due    = 0;
    for (int b = 0; b < block_count; b++) if (abort_at[b] >= 0) aborts_due++;
    aborts_done = 0;
    errors      = 0;
    messages    = 0;
    cycle       = 0;
    progress    = 0;
    lblk_index  = 0;
    in_ptr      = 0;
    out_index   = 0;
    out_pos     = 0;
    done        = 1'b0;
    held_valid  = 1'b0;
    burst_ready = 1'b0;
    burst_left  = 0;
    lblk_clen   = '0;
    lblk_ulen   = '0;
    ldin_data   = '0;
    ldin_bytes  = '0;
    ldin_last   = 1'b0;
    ldout_ready = 1'b0;

    // the first block is offered during reset, so it is there in the first cycle after it
    rst_n       = 1'b1;
    reset_left  = 5;
    lblk_valid  = 1'b1;
    lblk_clen   = 17'(clen[0]);
    lblk_ulen   = 17'(ulen[0]);
    ldin_valid  = 1'b0;

    // reset falls after time zero, so that a two-state simulator also sees its edge
    #1 rst_n = 1'b0;

    wait (done);
    repeat (20) @(posedge clk);
    if (ldout_valid) fail("ldout valid after the last block");
    if (aborts_done != aborts_due)
      fail($sformatf("%0d of %0d resets done", aborts_done, aborts_due));
    report();
    $display("%0d blocks, %0d cycles, %0d errors", block_count, cycle, errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
