// covers: REQ-HFD-100 REQ-HFD-101 REQ-HFD-102 REQ-HFD-103 REQ-HFD-104 REQ-HFD-105 REQ-HFD-106
// covers: REQ-HFD-107 REQ-HFD-108 REQ-HFD-109

module tb_en_hfd_dec;

  `include "en_defs.vh"

  localparam integer STREAMS = 12;
  localparam integer LIT = 8;
  localparam integer WORDS = 8;
  localparam integer MAX_MESSAGES = 30;
  localparam integer RATE_MIN_SYMBOLS = 256;
  localparam integer BUILD_CYCLES = 527;
  localparam integer OVERLAP_MIN = 1000;
  localparam integer START_GAP = 2;

  logic         clk;
  logic         rst_n;
  logic         ld_valid;
  logic         ld_ready;
  logic [255:0] ld_data;
  logic         ld_last;
  logic [ 16:0] ld_lit_total;
  logic [ 16:0] ld_seq_total;
  logic         chk_valid;
  logic [  3:0] chk_rej;
  logic         st_valid;
  logic         st_ready;
  logic         st_drop;
  logic [ 11:0] sin_valid;
  logic [ 11:0] sin_ready;
  logic [383:0] sin_data;
  logic [ 35:0] sin_bytes;
  logic [ 11:0] sin_last;
  logic [  7:0] lit_valid;
  logic [  7:0] lit_ready;
  logic [ 63:0] lit_sym;
  logic [  3:0] seq_valid;
  logic [  3:0] seq_ready;
  logic [ 31:0] seq_sym;
  logic         flush;
  logic         dec_valid;
  logic [  3:0] dec_rej;

  en_hfd_dec dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ld_valid    (ld_valid),
      .ld_ready    (ld_ready),
      .ld_data     (ld_data),
      .ld_last     (ld_last),
      .ld_lit_total(ld_lit_total),
      .ld_seq_total(ld_seq_total),
      .chk_valid   (chk_valid),
      .chk_rej     (chk_rej),
      .st_valid    (st_valid),
      .st_ready    (st_ready),
      .st_drop     (st_drop),
      .sin_valid   (sin_valid),
      .sin_ready   (sin_ready),
      .sin_data    (sin_data),
      .sin_bytes   (sin_bytes),
      .sin_last    (sin_last),
      .lit_valid   (lit_valid),
      .lit_ready   (lit_ready),
      .lit_sym     (lit_sym),
      .seq_valid   (seq_valid),
      .seq_ready   (seq_ready),
      .seq_sym     (seq_sym),
      .flush       (flush),
      .dec_valid   (dec_valid),
      .dec_rej     (dec_rej)
  );

  initial clk = 1'b0;
  always #2 clk = ~clk;

  // blocks
  int block_count;
  int lit_total[];
  int seq_total[];
  int chk_kind[];
  int drop[];
  int result[];
  int flush_at[];
  logic [255:0] len_words[$];
  int stream_bytes[];
  int stream_count[];
  int word_start[];
  int sym_start[];
  logic [31:0] words[$];
  logic [7:0] symbols[$];

  // knobs
  string vectors;
  int ready_pct;
  int gap_pct;
  longint max_cycles;
  longint stall_limit;
  real min_rate;
  bit overlap;

  task automatic load_vectors();
    int fd;
    int index;
    logic [255:0] word;
    logic [31:0] stream_word;
    logic [7:0] symbol;
    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vectors);
    void'($fscanf(fd, "%d", block_count));
    if (block_count < 1) $fatal(1, "no blocks in %s", vectors);
    lit_total = new[block_count];
    seq_total = new[block_count];
    chk_kind = new[block_count];
    drop = new[block_count];
    result = new[block_count];
    flush_at = new[block_count];
    stream_bytes = new[block_count * STREAMS];
    stream_count = new[block_count * STREAMS];
    word_start = new[block_count * STREAMS];
    sym_start = new[block_count * STREAMS];
    for (int b = 0; b < block_count; b++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d",
              lit_total[b],
              seq_total[b],
              chk_kind[b],
              drop[b],
              result[b],
              flush_at[b]
          ) != 6)
        $fatal(1, "%s: block %0d header unreadable", vectors, b);
      for (int w = 0; w < WORDS; w++) begin
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "%s: block %0d lengths short", vectors, b);
        len_words.push_back(word);
      end
      for (int s = 0; s < STREAMS; s++) begin
        index = b * STREAMS + s;
        if ($fscanf(fd, "%d %d", stream_bytes[index], stream_count[index]) != 2)
          $fatal(1, "%s: block %0d stream %0d unreadable", vectors, b, s);
        word_start[index] = words.size();
        for (int i = 0; i < (stream_bytes[index] + 3) / 4; i++) begin
          if ($fscanf(fd, "%h", stream_word) != 1)
            $fatal(1, "%s: block %0d words short", vectors, b);
          words.push_back(stream_word);
        end
        sym_start[index] = symbols.size();
        for (int i = 0; i < stream_count[index]; i++) begin
          if ($fscanf(fd, "%h", symbol) != 1) $fatal(1, "%s: block %0d symbols short", vectors, b);
          symbols.push_back(symbol);
        end
      end
    end
    if ($fscanf(fd, "%h", word) != -1) $fatal(1, "%s: text after the last block", vectors);
    $fclose(fd);
  endtask

  // results
  int errors;
  int messages;
  longint cycle;
  longint progress;
  bit done;

  function automatic void fail(string text);
    errors++;
    if (messages < MAX_MESSAGES) $error("cycle %0d: %s", cycle, text);
    messages++;
  endfunction

  // bench state
  int ld_block;
  int ld_word;
  int loaded;
  int checked;
  int st_block;
  int released;
  int cur_block;
  bit flushed;
  longint flush_cycle;
  int flush_count;
  int drop_count;
  longint start_cycle[];
  longint end_cycle[];
  longint load_cycle[];
  longint chk_cycle[];
  longint ready_cycle[];
  bit started[];
  int feed_block[STREAMS];
  int feed_word[STREAMS];
  int taken[STREAMS];
  int emitted[STREAMS];
  longint last_symbol[STREAMS];
  longint busiest[];

  function automatic bit decoded(int b);
    return drop[b] == 0 && chk_kind[b] == EN_HFD_REJ_NONE;
  endfunction

  // next block whose words stream s still has to give
  function automatic int feed_next(int s, int b);
    while (b < block_count && (!decoded(b) || stream_bytes[b*STREAMS+s] == 0)) b++;
    return b;
  endfunction

  task automatic drive_load(bit free);
    if (!free) return;
    if (ld_block >= block_count || $urandom_range(99) < gap_pct) begin
      ld_valid <= 1'b0;
      return;
    end
    ld_valid <= 1'b1;
    ld_data <= len_words[ld_block*WORDS+ld_word];
    ld_last <= (ld_word == WORDS - 1);
    ld_lit_total <= 17'(lit_total[ld_block]);
    ld_seq_total <= 17'(seq_total[ld_block]);
  endtask

  task automatic drive_start(bit free);
    if (!free) return;
    st_valid <= (st_block < loaded);
    st_drop  <= (st_block < block_count) ? !decoded(st_block) : 1'b0;
  endtask

  task automatic drive_stream(int s, bit free);
    int b;
    int index;
    int left;
    if (!free) return;
    b = feed_block[s];
    if (b >= block_count || !started[b] || $urandom_range(99) < gap_pct) begin
      sin_valid[s] <= 1'b0;
      return;
    end
    index = b * STREAMS + s;
    left  = stream_bytes[index] - 4 * feed_word[s];
    sin_valid[s] <= 1'b1;
    sin_data[32*s+:32] <= words[word_start[index]+feed_word[s]];
    sin_bytes[3*s+:3] <= (left >= 4) ? 3'd4 : 3'(left);
    sin_last[s] <= (left <= 4);
  endtask

  task automatic take_symbol(int s, logic [7:0] value);
    int index;
    index = cur_block * STREAMS + s;
    if (cur_block < 0) begin
      fail($sformatf("stream %0d: symbol with no block decoding", s));
      return;
    end
    if (emitted[s] >= stream_count[index]) begin
      fail($sformatf(
           "block %0d stream %0d: symbol %0d past the count %0d",
           cur_block,
           s,
           emitted[s],
           stream_count[index]
           ));
    end else if (value !== symbols[sym_start[index]+emitted[s]]) begin
      fail($sformatf(
           "block %0d stream %0d: symbol %0d is %02h, expected %02h",
           cur_block,
           s,
           emitted[s],
           value,
           symbols[sym_start[index]+emitted[s]]
           ));
    end
    emitted[s]++;
    last_symbol[s] = cycle;
  endtask

  task automatic finish_block();
    int index;
    int most;
    if (cur_block < 0) begin
      fail("dec_valid with no block decoding");
      return;
    end
    most = 0;
    for (int s = 0; s < STREAMS; s++) begin
      index = cur_block * STREAMS + s;
      if (taken[s] != (stream_bytes[index] + 3) / 4)
        fail($sformatf(
             "block %0d stream %0d: %0d of %0d words taken",
             cur_block,
             s,
             taken[s],
             (stream_bytes[index] + 3) / 4
             ));
      if (!flushed && emitted[s] != stream_count[index])
        fail($sformatf(
             "block %0d stream %0d: %0d of %0d symbols",
             cur_block,
             s,
             emitted[s],
             stream_count[index]
             ));
      if (stream_count[index] > stream_count[cur_block*STREAMS+most]) most = s;
    end
    if (!flushed && dec_rej !== 4'(result[cur_block]))
      fail($sformatf("block %0d: dec_rej %0d, expected %0d", cur_block, dec_rej, result[cur_block]
           ));
    end_cycle[cur_block] = cycle;
    busiest[cur_block]   = last_symbol[most];
    if (flushed) flush_count++;
    cur_block = -1;
    released++;
  endtask

  always @(posedge clk) begin
    bit ld_take;
    bit st_take;
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (cycle - progress > stall_limit)
      $fatal(1, "hang: no transfer for %0d cycles, block %0d decoding", stall_limit, cur_block);

    if (rst_n && cycle > 2 && $isunknown(
            {ld_ready, st_ready, sin_ready, lit_valid, seq_valid, chk_valid, dec_valid}
        ))
      fail("unknown value on a ready or valid output");

    ld_take = rst_n && ld_valid && ld_ready;
    st_take = rst_n && st_valid && st_ready;

    // banks
    if (rst_n && ld_ready && loaded - released - int'(dec_valid) >= 2)
      fail("ld_ready high with two blocks held");
    if (rst_n && st_ready && cur_block >= 0 && !dec_valid)
      fail("st_ready high while a block decodes");
    if (rst_n && st_ready && st_block < block_count && st_block < loaded && ready_cycle[st_block] == 0)
      ready_cycle[st_block] = cycle;

    // code lengths in
    if (ld_take) begin
      progress = cycle;
      if (ld_last !== (ld_word == WORDS - 1)) fail("ld_last on the wrong word");
      ld_word++;
      if (ld_word == WORDS) begin
        load_cycle[ld_block] = cycle;
        ld_word = 0;
        ld_block++;
        loaded++;
      end
    end

    // code checks
    if (rst_n && chk_valid) begin
      if (checked >= loaded) fail("chk_valid with no load");
      else begin
        if (chk_rej !== 4'(chk_kind[checked]))
          fail($sformatf("block %0d: chk_rej %0d, expected %0d", checked, chk_rej, chk_kind[checked]
               ));
        chk_cycle[checked] = cycle;
        checked++;
      end
    end

    // stream words in
    for (int s = 0; s < STREAMS; s++) begin
      if (rst_n && sin_valid[s] && sin_ready[s]) begin
        progress = cycle;
        if (feed_block[s] != cur_block)
          fail($sformatf(
               "stream %0d: word of block %0d taken while block %0d decodes",
               s,
               feed_block[s],
               cur_block
               ));
        taken[s]++;
        feed_word[s]++;
        if (sin_last[s]) begin
          feed_word[s]  = 0;
          feed_block[s] = feed_next(s, feed_block[s] + 1);
        end
      end
    end

    // symbols out
    for (int s = 0; s < LIT; s++) begin
      if (rst_n && lit_valid[s] && lit_ready[s]) begin
        progress = cycle;
        take_symbol(s, lit_sym[8*s+:8]);
      end
    end
    for (int s = 0; s < STREAMS - LIT; s++) begin
      if (rst_n && seq_valid[s] && seq_ready[s]) begin
        progress = cycle;
        take_symbol(LIT + s, seq_sym[8*s+:8]);
      end
    end
    if (flushed && cycle > flush_cycle + 1 && ((lit_valid != 8'd0) || (seq_valid != 4'd0)))
      fail("symbol offered after flush");


    // result
    if (rst_n && dec_valid) begin
      progress = cycle;
      finish_block();
    end

    // block start
    if (st_take) begin
      progress = cycle;
      if (st_block >= checked) fail($sformatf("block %0d started before its check", st_block));
      if (st_drop) begin
        released++;
        drop_count++;
      end else begin
        cur_block = st_block;
        started[st_block] = 1'b1;
        start_cycle[st_block] = cycle;
        flushed = 1'b0;
        for (int s = 0; s < STREAMS; s++) begin
          emitted[s] = 0;
          taken[s] = 0;
          last_symbol[s] = cycle;
        end
      end
      st_block++;
    end

    // flush in mid-block
    flush <= 1'b0;
    if (cur_block >= 0 && !flushed && flush_at[cur_block] >= 0 &&
        cycle - start_cycle[cur_block] == flush_at[cur_block]) begin
      flush <= 1'b1;
      flushed = 1'b1;
      flush_cycle = cycle;
    end

    // next stimulus
    drive_load(ld_take || !ld_valid);
    drive_start(st_take || !st_valid);
    for (int s = 0; s < STREAMS; s++)
    drive_stream(s, (rst_n && sin_valid[s] && sin_ready[s]) || !sin_valid[s]);
    for (int s = 0; s < LIT; s++) lit_ready[s] <= ($urandom_range(99) < ready_pct);
    for (int s = 0; s < STREAMS - LIT; s++) seq_ready[s] <= ($urandom_range(99) < ready_pct);

    if (released == block_count && cur_block < 0) done = 1'b1;
  end

  task automatic report();
    real rate;
    real lowest;
    int  most;
    int  index;
    lowest = 1.0e9;
    for (int b = 0; b < block_count; b++) begin
      if (!decoded(b) || end_cycle[b] == 0) continue;
      most = 0;
      for (int s = 0; s < STREAMS; s++) begin
        index = b * STREAMS + s;
        if (stream_count[index] > most) most = stream_count[index];
      end
      rate = (busiest[b] > start_cycle[b]) ? real'(most) / real'(busiest[b] - start_cycle[b]) : 0.0;
      $display("block %0d: L %0d S %0d, %0d cycles, busiest decoder %0d symbols, %.3f per cycle",
               b, lit_total[b], seq_total[b], end_cycle[b] - start_cycle[b], most, rate);
      if (flush_at[b] < 0 && most >= RATE_MIN_SYMBOLS && rate < lowest) lowest = rate;
    end
    // the next table is loaded and built while a long block decodes, and starts at once after it
    for (int b = 0; overlap && b + 1 < block_count; b++) begin
      if (!decoded(b) || !decoded(b + 1) || end_cycle[b] - start_cycle[b] < OVERLAP_MIN) continue;
      if (load_cycle[b+1] + BUILD_CYCLES > end_cycle[b])
        fail($sformatf(
             "block %0d: table built %0d cycles after block %0d ended",
             b + 1,
             load_cycle[b+1] + BUILD_CYCLES - end_cycle[b],
             b
             ));
      if (start_cycle[b+1] - end_cycle[b] > START_GAP)
        fail($sformatf(
             "block %0d: started %0d cycles after block %0d ended",
             b + 1,
             start_cycle[b+1] - end_cycle[b],
             b
             ));
    end
    if (load_cycle[0] != 0 && ready_cycle[0] != 0)
      $display(
          "table build: check %0d cycles and table %0d cycles after the last length word",
          chk_cycle[0] - load_cycle[0],
          ready_cycle[0] - load_cycle[0]
      );
    $display("%0d blocks decoded, %0d of them flushed, %0d released without decoding",
             block_count - drop_count, flush_count, drop_count);
    if (lowest < 1.0e9) $display("lowest rate %.3f symbols per cycle per decoder", lowest);
    if (min_rate > 0.0 && lowest >= 1.0e9) fail("no block long enough to measure the rate");
    if (min_rate > 0.0 && lowest < min_rate)
      fail($sformatf("lowest rate %.3f symbols per cycle, below %.3f", lowest, min_rate));
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors");
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 4000000;
    if (!$value$plusargs("stall=%d", stall_limit)) stall_limit = 5000;
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
    overlap = $test$plusargs("overlap");
    load_vectors();
    start_cycle = new[block_count];
    end_cycle = new[block_count];
    load_cycle = new[block_count];
    chk_cycle = new[block_count];
    ready_cycle = new[block_count];
    started = new[block_count];
    busiest = new[block_count];
    errors = 0;
    messages = 0;
    cycle = 0;
    progress = 0;
    done = 1'b0;
    ld_block = 0;
    ld_word = 0;
    loaded = 0;
    checked = 0;
    st_block = 0;
    released = 0;
    cur_block = -1;
    flushed = 1'b0;
    flush_count = 0;
    drop_count = 0;
    for (int s = 0; s < STREAMS; s++) begin
      feed_block[s] = feed_next(s, 0);
      feed_word[s] = 0;
      taken[s] = 0;
      emitted[s] = 0;
      last_symbol[s] = 0;
    end
    ld_valid = 1'b0;
    ld_data = '0;
    ld_last = 1'b0;
    ld_lit_total = '0;
    ld_seq_total = '0;
    st_valid = 1'b0;
    st_drop = 1'b0;
    sin_valid = '0;
    sin_data = '0;
    sin_bytes = '0;
    sin_last = '0;
    lit_ready = '0;
    seq_ready = '0;
    flush = 1'b0;

    // reset falls after time zero, so that a two-state simulator also sees its edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    wait (done);
    repeat (20) @(posedge clk);
    if (lit_valid != 8'd0 || seq_valid != 4'd0) fail("symbol offered after the last block");
    if (checked != block_count) fail($sformatf("%0d of %0d checks", checked, block_count));
    report();
    $display("%0d blocks, %0d cycles, %0d errors", block_count, cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
