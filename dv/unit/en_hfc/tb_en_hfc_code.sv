// covers: REQ-HFC-101 REQ-HFC-102 REQ-HFC-103 REQ-HFC-104 REQ-HFC-110 REQ-HFC-120 REQ-HFC-130
// covers: REQ-HFC-131

module tb_en_hfc_code;

  import tb_expect_pkg::*;

  localparam integer MAX_BLOCKS = 64;
  localparam integer MAX_WORDS = 2048;

  logic         clk;
  logic         rst_n;
  logic         blk_valid;
  logic         blk_ready;
  logic         blk_raw;
  logic [ 16:0] blk_len;
  logic         fill_valid;
  logic         fill_ready;
  logic [255:0] fill_data;
  logic [  5:0] fill_bytes;
  logic         tab_free;
  logic         tab_valid;
  logic         tab_cls;
  logic [  7:0] tab_sym;
  logic [  3:0] tab_len;
  logic [ 10:0] tab_code;
  logic         res_valid;
  logic         res_ready;
  logic         res_parse;
  logic         res_keep;
  logic [ 16:0] res_lit;
  logic [ 16:0] res_seq;
  logic [ 16:0] res_plen;
  logic [191:0] res_slen;

  en_hfc_code dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .blk_valid (blk_valid),
      .blk_ready (blk_ready),
      .blk_raw   (blk_raw),
      .blk_len   (blk_len),
      .fill_valid(fill_valid),
      .fill_ready(fill_ready),
      .fill_data (fill_data),
      .fill_bytes(fill_bytes),
      .tab_free  (tab_free),
      .tab_valid (tab_valid),
      .tab_cls   (tab_cls),
      .tab_sym   (tab_sym),
      .tab_len   (tab_len),
      .tab_code  (tab_code),
      .res_valid (res_valid),
      .res_ready (res_ready),
      .res_parse (res_parse),
      .res_keep  (res_keep),
      .res_lit   (res_lit),
      .res_seq   (res_seq),
      .res_plen  (res_plen),
      .res_slen  (res_slen)
  );

  // the classifier as the encoder instantiates it
  localparam integer NARROW = 8;

  logic                st8_valid;
  logic                st8_ready;
  logic                st8_raw;
  logic [        16:0] st8_len;
  logic                in8_valid;
  logic                in8_ready;
  logic [NARROW*8-1:0] in8_data;
  logic [         3:0] in8_bytes;
  logic                out8_valid;
  logic                out8_ready;
  logic [NARROW*8-1:0] out8_data;
  logic [         3:0] out8_bytes;
  logic [  NARROW-1:0] out8_seq;
  logic                out8_last;
  logic                out8_parse;

  en_hfc_class #(
      .LANES(NARROW)
  ) narrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .st_valid (st8_valid),
      .st_ready (st8_ready),
      .st_raw   (st8_raw),
      .st_len   (st8_len),
      .in_valid (in8_valid),
      .in_ready (in8_ready),
      .in_data  (in8_data),
      .in_bytes (in8_bytes),
      .out_valid(out8_valid),
      .out_ready(out8_ready),
      .out_data (out8_data),
      .out_bytes(out8_bytes),
      .out_seq  (out8_seq),
      .out_last (out8_last),
      .out_parse(out8_parse)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // blocks and expected results
  int             block_count;
  int             block_raw  [MAX_BLOCKS];
  int             block_len  [MAX_BLOCKS];
  logic   [255:0] words      [MAX_BLOCKS] [$];
  int             exp_parse  [MAX_BLOCKS];
  int             exp_keep   [MAX_BLOCKS];
  int             exp_lit    [MAX_BLOCKS];
  int             exp_seq    [MAX_BLOCKS];
  int             exp_plen   [MAX_BLOCKS];
  int             exp_slen   [MAX_BLOCKS] [12];
  int             exp_len    [MAX_BLOCKS] [512];
  int             exp_code   [MAX_BLOCKS] [512];
  int             valid_pct;
  int             ready_pct;
  int             free_pct;
  real            min_rate;
  int             max_build;
  longint         max_cycles;
  string          in_path;
  string          exp_path;
  string          class_path;
  logic   [ 31:0] masks      [MAX_BLOCKS] [$];
  int             errors;

  task automatic load_files();
    int fd;
    logic [255:0] word;
    refuse_digits(in_path);
    refuse_digits(exp_path);
    fd = $fopen(in_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", in_path);
    if ($fscanf(fd, "%d", block_count) != 1) $fatal(1, "%s: no block count", in_path);
    if (block_count < 1 || block_count > MAX_BLOCKS) $fatal(1, "%s: %0d blocks", in_path, block_count);
    for (int b = 0; b < block_count; b++) begin
      if ($fscanf(fd, "%d %d", block_raw[b], block_len[b]) != 2)
        $fatal(1, "%s: block %0d header unreadable", in_path, b);
      for (int i = 0; i < (block_len[b] + 31) / 32; i++) begin
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "%s: block %0d short", in_path, b);
        words[b].push_back(word);
      end
    end
    if ($fscanf(fd, "%h", word) != -1) $fatal(1, "%s: text after the last block", in_path);
    $fclose(fd);
    fd = $fopen(exp_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", exp_path);
    for (int b = 0; b < block_count; b++) begin
      if ($fscanf(fd, "%d %d %d %d %d", exp_parse[b], exp_keep[b], exp_lit[b], exp_seq[b],
                  exp_plen[b]) != 5)
        $fatal(1, "%s: result %0d unreadable", exp_path, b);
      for (int s = 0; s < 12; s++)
      if ($fscanf(fd, "%d", exp_slen[b][s]) != 1) $fatal(1, "%s: result %0d short", exp_path, b);
      if (exp_keep[b])
        for (int i = 0; i < 512; i++)
        if ($fscanf(fd, "%d %d", exp_len[b][i], exp_code[b][i]) != 2)
          $fatal(1, "%s: table %0d short", exp_path, b);
    end
    $fclose(fd);
    refuse_digits(class_path);
    fd = $fopen(class_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", class_path);
    for (int b = 0; b < block_count; b++)
    for (int i = 0; i < words[b].size(); i++) begin
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "%s: block %0d short", class_path, b);
      masks[b].push_back(word[31:0]);
    end
    $fclose(fd);
  endtask

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // cycle counts
  longint cycle;
  longint fill_start [MAX_BLOCKS];
  longint fill_end   [MAX_BLOCKS];
  longint build_start[MAX_BLOCKS];
  longint build_free [MAX_BLOCKS];
  longint build_end  [MAX_BLOCKS];
  int     filled;
  int     built;
  int     freed;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n && dut.hist_done) fill_end[filled++] = cycle;
    if (rst_n && dut.filled && dut.build_ready) build_start[built++] = cycle;
    if (rst_n && dut.build_done) build_free[freed++] = cycle;
  end

  // source side
  task automatic send_block(int b);
    blk_valid <= 1'b1;
    blk_raw   <= block_raw[b][0];
    blk_len   <= 17'(block_len[b]);
    @(negedge clk);
    while (!blk_ready) @(negedge clk);
    @(posedge clk);
    fill_start[b] = cycle;
    blk_valid <= 1'b0;
    for (int i = 0; i < words[b].size(); i++) begin
      while ($urandom_range(99) >= valid_pct) begin
        fill_valid <= 1'b0;
        @(posedge clk);
      end
      fill_valid <= 1'b1;
      fill_data  <= words[b][i];
      fill_bytes <= (i == words[b].size() - 1) ? 6'(block_len[b] - 32 * i) : 6'd32;
      @(negedge clk);
      while (!fill_ready) @(negedge clk);
      @(posedge clk);
    end
    fill_valid <= 1'b0;
  endtask

  // sink side
  int received;
  int tab_count;

  always @(posedge clk) begin
    tab_free  <= ($urandom_range(99) < free_pct);
    res_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && tab_valid) begin
      if (received >= block_count) fail("table write after the last result");
      else if (!exp_keep[received]) fail($sformatf("block %0d: table write, not kept", received));
      else if (tab_count >= 512) fail($sformatf("block %0d: more than 512 table writes", received));
      else begin
        if (tab_cls != (tab_count >= 256) || tab_sym != 8'(tab_count))
          fail($sformatf("block %0d: write %0d to class %0d symbol %0d", received, tab_count,
                         tab_cls, tab_sym));
        if (tab_len != 4'(exp_len[received][tab_count]) ||
            tab_code != 11'(exp_code[received][tab_count]))
          fail($sformatf("block %0d class %0d symbol %0d: length %0d code %0h, expected %0d %0h",
                         received, tab_cls, tab_sym, tab_len, tab_code,
                         exp_len[received][tab_count], exp_code[received][tab_count]));
      end
      tab_count++;
    end
    if (rst_n && res_valid && res_ready) begin
      if (received >= block_count) fail("result after the last block");
      else begin
        build_end[received] = cycle;
        if (res_parse != exp_parse[received][0] || res_keep != exp_keep[received][0])
          fail($sformatf("block %0d: parse %0d keep %0d, expected %0d %0d", received, res_parse,
                         res_keep, exp_parse[received], exp_keep[received]));
        if (exp_keep[received] && tab_count != 512)
          fail($sformatf("block %0d: %0d table writes", received, tab_count));
        if (exp_parse[received]) begin
          if (res_lit != 17'(exp_lit[received]) || res_seq != 17'(exp_seq[received]))
            fail($sformatf("block %0d: lit %0d seq %0d, expected %0d %0d", received, res_lit,
                           res_seq, exp_lit[received], exp_seq[received]));
          if (res_plen != 17'(exp_plen[received]))
            fail($sformatf("block %0d: plen %0d, expected %0d", received, res_plen,
                           exp_plen[received]));
          for (int s = 0; s < 12; s++)
          if (res_slen[16*s+:16] != 16'(exp_slen[received][s]))
            fail($sformatf("block %0d: stream %0d length %0d, expected %0d", received, s,
                           res_slen[16*s+:16], exp_slen[received][s]));
        end
      end
      received++;
      tab_count = 0;
    end
  end

  // narrow classifier, byte classes against the reference
  task automatic send_narrow(int b);
    int steps;
    logic [255:0] word;
    st8_valid <= 1'b1;
    st8_raw   <= block_raw[b][0];
    st8_len   <= 17'(block_len[b]);
    @(negedge clk);
    while (!st8_ready) @(negedge clk);
    @(posedge clk);
    st8_valid <= 1'b0;
    steps = (block_len[b] + NARROW - 1) / NARROW;
    for (int i = 0; i < steps; i++) begin
      word = words[b][i/4];
      while ($urandom_range(99) >= valid_pct) begin
        in8_valid <= 1'b0;
        @(posedge clk);
      end
      in8_valid <= 1'b1;
      in8_data  <= word[64*(i%4)+:64];
      in8_bytes <= (i == steps - 1) ? 4'(block_len[b] - NARROW * i) : 4'(NARROW);
      @(negedge clk);
      while (!in8_ready) @(negedge clk);
      @(posedge clk);
    end
    in8_valid <= 1'b0;
  endtask

  int narrow_block;
  int narrow_at;

  always @(posedge clk) out8_ready <= ($urandom_range(99) < ready_pct);

  always @(posedge clk) begin
    if (rst_n && out8_valid && out8_ready) begin
      if (narrow_block >= block_count) fail("narrow classifier: bytes after the last block");
      else begin
        for (int i = 0; i < int'(out8_bytes); i++) begin
          automatic int at = narrow_at + i;
          if (exp_parse[narrow_block] &&
              out8_seq[i] != masks[narrow_block][at/32][at%32])
            fail($sformatf("narrow classifier: block %0d byte %0d class %0d", narrow_block, at,
                           out8_seq[i]));
        end
        narrow_at += int'(out8_bytes);
        if (out8_last) begin
          if (narrow_at != block_len[narrow_block])
            fail($sformatf("narrow classifier: block %0d ends after %0d bytes", narrow_block,
                           narrow_at));
          if (out8_parse != exp_parse[narrow_block][0])
            fail($sformatf("narrow classifier: block %0d parse %0d", narrow_block, out8_parse));
          narrow_block++;
          narrow_at = 0;
        end
      end
    end
  end

  // rates
  task automatic report();
    longint fill_cycles;
    longint fill_bytes_total;
    longint build_max;
    fill_cycles = 0;
    fill_bytes_total = 0;
    build_max = 0;
    for (int b = 0; b < block_count; b++) begin
      $display("block %0d: %0d bytes raw %0d, fill %0d cycles, build %0d cycles to free, %0d to result",
               b, block_len[b], block_raw[b], fill_end[b] - fill_start[b],
               build_free[b] - build_start[b], build_end[b] - build_start[b]);
      fill_cycles += fill_end[b] - fill_start[b];
      fill_bytes_total += block_len[b];
      if (exp_parse[b] && build_free[b] - build_start[b] > build_max)
        build_max = build_free[b] - build_start[b];
    end
    $display("fill %.2f bytes per cycle, longest build %0d cycles", real'(fill_bytes_total) / fill_cycles,
             build_max);
    if (real'(fill_bytes_total) / fill_cycles < min_rate)
      fail($sformatf("fill rate below %.2f bytes per cycle", min_rate));
    if (build_max > max_build) fail($sformatf("build over %0d cycles", max_build));
  endtask

  initial begin
    if (!$value$plusargs("blocks=%s", in_path)) $fatal(1, "no +blocks");
    if (!$value$plusargs("expect=%s", exp_path)) $fatal(1, "no +expect");
    if (!$value$plusargs("classes=%s", class_path)) $fatal(1, "no +classes");
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 100;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("free=%d", free_pct)) free_pct = 100;
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
    if (!$value$plusargs("max_build=%d", max_build)) max_build = 1000000;
    max_cycles = 4000000;
    errors = 0;
    received = 0;
    tab_count = 0;
    filled = 0;
    built = 0;
    freed = 0;
    cycle = 0;
    load_files();
    rst_n      = 1'b0;
    blk_valid  = 1'b0;
    blk_raw    = 1'b0;
    blk_len    = 17'd0;
    fill_valid = 1'b0;
    fill_data  = 256'd0;
    fill_bytes = 6'd0;
    tab_free   = 1'b0;
    res_ready  = 1'b0;
    st8_valid  = 1'b0;
    st8_raw    = 1'b0;
    st8_len    = 17'd0;
    in8_valid  = 1'b0;
    in8_data   = 64'd0;
    in8_bytes  = 4'd0;
    out8_ready = 1'b0;
    narrow_block = 0;
    narrow_at  = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      for (int b = 0; b < block_count; b++) send_block(b);
      for (int b = 0; b < block_count; b++) send_narrow(b);
    join
    while (received < block_count || narrow_block < block_count) @(posedge clk);
    repeat (20) @(posedge clk);
    report();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
