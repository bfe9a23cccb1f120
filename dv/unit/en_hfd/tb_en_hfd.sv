// covers: REQ-ARC-050 REQ-ARC-051 REQ-ARC-052 REQ-ARC-053 REQ-ARC-060 REQ-ARC-061 REQ-ARC-062
// covers: REQ-HFD-002 REQ-HFD-003 REQ-HFD-004 REQ-HFD-005 REQ-HFD-006 REQ-HFD-007 REQ-HFD-010
// covers: REQ-HFD-011 REQ-HFD-012 REQ-HFD-001 REQ-HFD-008 REQ-HFD-009

module tb_en_hfd;

  import tb_expect_pkg::*;

  `include "en_defs.vh"

  localparam integer WORD_BYTES = 32;
  localparam integer HEADER_BYTES = 8;
  localparam integer USER_W = 8;
  localparam integer MAX_MESSAGES = 30;
  localparam integer POINTS = 16;
  localparam integer OUT_BITS = 256 + 6 + 1 + USER_W + 1 + 4;

  logic              clk;
  logic              rst_n;
  logic              in_valid;
  logic              in_ready;
  logic [     255:0] in_data;
  logic [       5:0] in_bytes;
  logic              in_last;
  logic              in_decode;
  logic [USER_W-1:0] in_user;
  logic              out_valid;
  logic              out_ready;
  logic [     255:0] out_data;
  logic [       5:0] out_bytes;
  logic              out_last;
  logic [USER_W-1:0] out_user;
  logic              out_bad;
  logic [       3:0] out_rej;
  logic [       2:0] busy;

  en_hfd #(
      .USER_W(USER_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .in_bytes (in_bytes),
      .in_last  (in_last),
      .in_decode(in_decode),
      .in_user  (in_user),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .out_bytes(out_bytes),
      .out_last (out_last),
      .out_user (out_user),
      .out_bad  (out_bad),
      .out_rej  (out_rej),
      .busy     (busy)
  );

  initial clk = 1'b0;
  always #2 clk = ~clk;

  // case
  int                        object_count;
  bit                        decode       [];
  logic         [USER_W-1:0] user         [];
  int                        in_len       [];
  int                        out_len      [];
  int                        in_base      [];
  int                        out_base     [];
  int                        first_block  [];
  int                        block_count  [];
  byte unsigned              in_stream    [$ ];
  byte unsigned              out_stream   [$ ];

  int                        blk_in_start [$ ];
  int                        blk_in_end   [$ ];
  int                        blk_out_start[$ ];
  int                        blk_out_end  [$ ];
  int                        blk_bad      [$ ];
  int                        blk_mask     [$ ];
  int                        blk_arc      [$ ];
  int                        blk_check    [$ ];
  int                        blk_points   [$ ];

  // knobs
  string                     case_file;
  int                        ready_pct;
  int                        gap_pct;
  int                        split_pct;
  longint                    max_cycles;
  longint                    stall_limit;
  real                       min_rate;
  bit                        bound;
  string                     want_points;

  function automatic string point_name(int p);
    case (p)
      1: return "rej_reserved";
      2: return "rej_source";
      3: return "rej_lengths";
      4: return "rej_oversub";
      5: return "rej_incomplete";
      6: return "rej_stored";
      7: return "rej_short";
      8: return "rej_leftover";
      9: return "rej_parse";
      10: return "rej_crc";
      11: return "pass_behind";
      12: return "abort";
      13: return "framing";
      14: return "undecoded";
      default: return "decoded";
    endcase
  endfunction

  task automatic read_bytes(int fd, int count, bit expected);
    logic [255:0] word;
    for (int i = 0; i < (count + WORD_BYTES - 1) / WORD_BYTES; i++) begin
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "%s: object data short", case_file);
      for (int j = 0; j < WORD_BYTES; j++)
      if (i * WORD_BYTES + j < count) begin
        if (expected) out_stream.push_back(word[j*8+:8]);
        else in_stream.push_back(word[j*8+:8]);
      end
    end
  endtask

  task automatic load_case();
    int fd;
    int flag, value, blocks;
    int row[9];
    logic [255:0] word;
    refuse_digits(case_file);
    fd = $fopen(case_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file);
    if ($fscanf(fd, "%d", object_count) != 1 || object_count < 1)
      $fatal(1, "%s: no objects", case_file);
    decode      = new[object_count];
    user        = new[object_count];
    in_len      = new[object_count];
    out_len     = new[object_count];
    in_base     = new[object_count];
    out_base    = new[object_count];
    first_block = new[object_count];
    block_count = new[object_count];
    for (int o = 0; o < object_count; o++) begin
      if ($fscanf(fd, "%d %d %d %d %d", flag, value, in_len[o], out_len[o], blocks) != 5)
        $fatal(1, "%s: object %0d unreadable", case_file, o);
      decode[o] = flag[0];
      user[o] = USER_W'(value);
      first_block[o] = blk_in_start.size();
      block_count[o] = blocks;
      for (int b = 0; b < blocks; b++) begin
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d %d %d",
                row[0],
                row[1],
                row[2],
                row[3],
                row[4],
                row[5],
                row[6],
                row[7],
                row[8]
            ) != 9)
          $fatal(1, "%s: object %0d block %0d unreadable", case_file, o, b);
        blk_in_start.push_back(row[0]);
        blk_in_end.push_back(row[1]);
        blk_out_start.push_back(row[2]);
        blk_out_end.push_back(row[3]);
        blk_bad.push_back(row[4]);
        blk_mask.push_back(row[5]);
        blk_arc.push_back(row[6]);
        blk_check.push_back(row[7]);
        blk_points.push_back(row[8]);
      end
      in_base[o]  = in_stream.size();
      out_base[o] = out_stream.size();
      read_bytes(fd, in_len[o], 1'b0);
      read_bytes(fd, out_len[o], 1'b1);
    end
    if ($fscanf(fd, "%h", word) != -1) $fatal(1, "%s: text after the last object", case_file);
    $fclose(fd);
  endtask

  // results
  int     errors;
  int     messages;
  longint cycle;
  longint progress;
  int     point_count [POINTS] = '{default: 0};
  longint in_first    [    ];
  longint in_end_cycle[    ];
  longint out_done    [    ];
  bit     mismatch    [    ];
  longint busy_cycles [     3];
  real    worst_bound;
  int     worst_block;

  // a point is hit in the cycle after its count moved
  cp_rej_reserved :
  cover property (@(posedge clk) point_count[1] != $past(point_count[1]));
  cp_rej_source :
  cover property (@(posedge clk) point_count[2] != $past(point_count[2]));
  cp_rej_lengths :
  cover property (@(posedge clk) point_count[3] != $past(point_count[3]));
  cp_rej_oversub :
  cover property (@(posedge clk) point_count[4] != $past(point_count[4]));
  cp_rej_incomplete :
  cover property (@(posedge clk) point_count[5] != $past(point_count[5]));
  cp_rej_stored :
  cover property (@(posedge clk) point_count[6] != $past(point_count[6]));
  cp_rej_short :
  cover property (@(posedge clk) point_count[7] != $past(point_count[7]));
  cp_rej_leftover :
  cover property (@(posedge clk) point_count[8] != $past(point_count[8]));
  cp_rej_parse :
  cover property (@(posedge clk) point_count[9] != $past(point_count[9]));
  cp_rej_crc :
  cover property (@(posedge clk) point_count[10] != $past(point_count[10]));
  cp_pass_behind :
  cover property (@(posedge clk) point_count[11] != $past(point_count[11]));
  cp_abort :
  cover property (@(posedge clk) point_count[12] != $past(point_count[12]));
  cp_framing :
  cover property (@(posedge clk) point_count[13] != $past(point_count[13]));
  cp_undecoded :
  cover property (@(posedge clk) point_count[14] != $past(point_count[14]));
  cp_decoded :
  cover property (@(posedge clk) point_count[15] != $past(point_count[15]));

  function automatic void fail(string text);
    errors++;
    if (messages < MAX_MESSAGES) $error("cycle %0d: %s", cycle, text);
    messages++;
  endfunction

  // source
  int in_object;
  int in_offset;

  task automatic drive_in(bit free);
    int o;
    int size;
    logic [255:0] word;
    if (!free) return;
    if (in_object >= object_count || $urandom_range(99) < gap_pct) begin
      in_valid <= 1'b0;
      return;
    end
    o = in_object;
    size = WORD_BYTES;
    if (split_pct > 0 && $urandom_range(99) < split_pct) size = $urandom_range(WORD_BYTES, 1);
    if (size > in_len[o] - in_offset) size = in_len[o] - in_offset;
    word = '0;
    for (int i = 0; i < size; i++) word[i*8+:8] = in_stream[in_base[o]+in_offset+i];
    in_valid <= 1'b1;
    in_data  <= word;
    in_bytes <= 6'(size);
    in_last  <= (in_offset + size == in_len[o]);

    // decode and user count only on the first word
    if (in_offset == 0) begin
      in_decode <= decode[o];
      in_user   <= user[o];
    end else begin
      in_decode <= 1'($urandom);
      in_user   <= USER_W'($urandom);
    end
  endtask

  task automatic taken_in(int size);
    int o;
    o = in_object;
    for (int b = first_block[o]; b < first_block[o] + block_count[o]; b++) begin
      if (blk_in_start[b] >= in_offset && blk_in_start[b] < in_offset + size) in_first[b] = cycle;
      if (blk_in_end[b] > in_offset && blk_in_end[b] <= in_offset + size) in_end_cycle[b] = cycle;
    end
    in_offset += size;
  endtask

  // output checks
  int out_object;
  int out_pos;
  int last_done;

  function automatic bit compared(int b, int position);
    if (blk_check[b]) return 1'b1;
    return position < blk_out_start[b] + HEADER_BYTES;
  endfunction

  task automatic check_word();
    int o;
    int size;
    int b;
    bit marked;
    o = out_object;
    size = int'(out_bytes);
    if (size < 1 || size > WORD_BYTES) begin
      fail($sformatf("object %0d: word of %0d bytes", o, size));
      size = (size < 1) ? 0 : WORD_BYTES;
    end
    if (out_user !== user[o])
      fail($sformatf("object %0d: user %0h, expected %0h", o, out_user, user[o]));

    // bytes
    b = first_block[o];
    for (int i = 0; i < size; i++) begin
      if (out_pos + i >= out_len[o]) begin
        fail($sformatf("object %0d: more than %0d bytes", o, out_len[o]));
        mismatch[o] = 1'b1;
        break;
      end
      while (b < first_block[o] + block_count[o] - 1 && blk_out_end[b] <= out_pos + i) b++;
      if (!mismatch[o] && compared(
              b, out_pos + i
          ) && out_data[i*8+:8] !== out_stream[out_base[o]+out_pos+i]) begin
        fail($sformatf(
             "object %0d: byte %0d (block %0d) is %02h, expected %02h",
             o,
             out_pos + i,
             b - first_block[o],
             out_data[i*8+:8],
             out_stream[out_base[o]+out_pos+i]
             ));
        mismatch[o] = 1'b1;
      end
    end

    // block marks, which only a bad block that ends with the word may carry
    marked = 1'b0;
    for (int k = first_block[o]; k < first_block[o] + block_count[o]; k++) begin
      if (blk_out_end[k] <= out_pos || blk_out_start[k] >= out_pos + size) continue;
      if (blk_bad[k] && (blk_out_start[k] > out_pos || blk_out_end[k] < out_pos + size))
        fail($sformatf(
             "object %0d: word at byte %0d holds bytes of bad block %0d and another",
             o,
             out_pos,
             k - first_block[o]
             ));
      if (blk_out_end[k] <= out_pos + size) begin
        if (blk_bad[k] && blk_out_end[k] == out_pos + size) marked = 1'b1;
        block_end(o, k);
      end
    end
    if (!marked && (out_bad !== 1'b0 || out_rej !== 4'd0))
      fail($sformatf(
           "object %0d: bad %0d rej %0d on a word that ends no bad block", o, out_bad, out_rej));
    out_pos += size;

    if (out_last) begin
      if (out_pos != out_len[o])
        fail($sformatf("object %0d: last after %0d bytes, expected %0d", o, out_pos, out_len[o]));
      out_object++;
      out_pos = 0;
    end else if (out_pos >= out_len[o]) begin
      fail($sformatf("object %0d: %0d bytes without last", o, out_pos));
    end
  endtask

  task automatic block_end(int o, int k);
    longint start;
    int limit;
    int stored;
    int produced;
    out_done[k] = cycle;
    if (blk_bad[k]) begin
      if (out_bad !== 1'b1 || out_rej > 4'd15 || !blk_mask[k][out_rej])
        fail($sformatf(
             "object %0d block %0d: bad %0d rej %0d, expected kinds %0b",
             o,
             k - first_block[o],
             out_bad,
             out_rej,
             blk_mask[k]
             ));
      else if (!mismatch[o]) point_count[out_rej]++;
    end
    if (!mismatch[o]) begin
      for (int p = 11; p < POINTS - 1; p++) if (blk_points[k][p]) point_count[p]++;
      if (!blk_bad[k] && decode[o]) point_count[POINTS-1]++;
    end

    // cycle bound of an archive block, from its last payload byte or the end of the older block
    if (bound && blk_arc[k]) begin
      start = (k > 0 && out_done[k-1] > in_end_cycle[k]) ? out_done[k-1] : in_end_cycle[k];
      stored = blk_in_end[k] - blk_in_start[k] - HEADER_BYTES;
      produced = blk_out_end[k] - blk_out_start[k] - HEADER_BYTES;
      if (blk_bad[k] && blk_check[k]) produced = 0;
      limit = 2000 + stored / 4 + produced / 2;
      if (real'(cycle - start) / real'(limit) > worst_bound) begin
        worst_bound = real'(cycle - start) / real'(limit);
        worst_block = k;
      end
      if (cycle - start > limit)
        fail($sformatf(
             "object %0d block %0d: %0d cycles, bound %0d",
             o,
             k - first_block[o],
             cycle - start,
             limit
             ));
    end
  endtask

  bit                  held;
  logic [OUT_BITS-1:0] held_word;
  bit                  done;

  // words of decode 0 objects, by the cycle they were taken, 0 when older objects were in flight
  longint              through_taken[$];
  longint              last_stall;
  int                  latency;
  int                  latency_seen;

  task automatic through_out();
    longint taken;
    if (through_taken.size() == 0) begin
      fail("bench: decode 0 word out that was never taken");
      return;
    end
    taken = through_taken.pop_front();
    if (latency == 0 || taken == 0 || last_stall >= taken) return;
    latency_seen++;
    if (cycle - taken != latency)
      fail($sformatf("object %0d: decode 0 word out %0d cycles after it was taken, expected %0d",
                     out_object, cycle - taken, latency));
  endtask

  always @(posedge clk) begin
    bit in_take;
    bit out_take;
    logic [OUT_BITS-1:0] now;
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (cycle - progress > stall_limit)
      $fatal(
          1,
          "hang: nothing moved for %0d cycles, object %0d in at byte %0d, object %0d out",
          stall_limit,
          in_object,
          in_offset,
          out_object
      );

    in_take  = rst_n && in_valid && in_ready;
    out_take = rst_n && out_valid && out_ready;
    if (rst_n && cycle > 8 && $isunknown({in_ready, out_valid, busy}))
      fail("unknown value on a handshake or busy");
    if (rst_n && out_valid === 1'b1 && $isunknown(
            {out_bytes, out_last, out_user, out_bad, out_rej}
        ))
      fail("unknown value in an offered word");

    now = {out_data, out_bytes, out_last, out_user, out_bad, out_rej};
    if (held && (!out_valid || now !== held_word)) fail("out word changed before it was taken");
    held      = rst_n && out_valid && !out_ready;
    held_word = now;

    if (latency > 0 && rst_n && in_valid && !in_ready && in_offset > 0 && !decode[in_object]
        && in_object == out_object && cycle - last_stall > 8)
      fail($sformatf("object %0d: decode 0 word refused with the output ready", in_object));
    if (in_take && !decode[in_object])
      through_taken.push_back((in_object == out_object) ? cycle : 0);

    if (in_take) begin
      taken_in(int'(in_bytes));
      if (in_last) begin
        if (in_offset != in_len[in_object]) fail("bench: input object length");
        in_object++;
        in_offset = 0;
      end
      progress = cycle;
    end

    if (out_take) begin
      if (out_object >= object_count) fail("out word after the last object");
      else begin
        if (!decode[out_object]) through_out();
        check_word();
      end
      progress = cycle;
    end

    if (min_rate > 0.0 && out_done.size() > 1 && out_done[0] != 0 &&
        out_done[out_done.size()-1] == 0)
      for (int i = 0; i < 3; i++) if (busy[i] === 1'b1) busy_cycles[i]++;

    if (rst_n && out_valid && !out_ready) last_stall = cycle;

    if (rst_n) begin
      drive_in(in_take || !in_valid);
      out_ready <= ($urandom_range(99) >= ready_pct);
    end
    if (out_object >= object_count) done = 1'b1;
  end

  function automatic bit has_word(string list, string word);
    int start;
    start = 0;
    for (int i = 0; i <= list.len(); i++)
    if (i == list.len() || list[i] == ",") begin
      if (list.substr(start, i - 1) == word) return 1'b1;
      start = i + 1;
    end
    return 1'b0;
  endfunction

  task automatic report();
    longint source;
    longint span;
    real    rate;
    int     blocks;
    string  names  [3];
    names  = '{"fill", "decode", "output"};
    blocks = blk_in_start.size();

    // decoded rate, from the end of the first block, whose latency is not steady state
    if (min_rate > 0.0) begin
      source = 0;
      for (int b = 1; b < blocks; b++) source += blk_out_end[b] - blk_out_start[b] - HEADER_BYTES;
      span = out_done[blocks-1] - out_done[0];
      rate = (span > 0) ? real'(source) / real'(span) : 0.0;
      $display("rate: %0d bytes of source form in %0d cycles over %0d blocks, %.2f bytes per cycle",
               source, span, blocks - 1, rate);
      for (int i = 0; i < 3; i++)
      $display(
          "busy %0d (%s): %0d cycles, %0d per block",
          i,
          names[i],
          busy_cycles[i],
          busy_cycles[i] / (blocks - 1)
      );
      for (int b = 0; b < blocks; b++)
      $display(
          "block %0d: %0d bytes in, %0d out, first byte in at %0d, done at %0d",
          b,
          blk_in_end[b] - blk_in_start[b],
          blk_out_end[b] - blk_out_start[b],
          in_first[b],
          out_done[b]
      );
      if (rate < min_rate) fail($sformatf("rate %.2f bytes per cycle, below %.2f", rate, min_rate));
    end
    if (bound)
      $display("cycle bound: worst block %0d at %.2f of its bound", worst_block, worst_bound);

    for (int p = 1; p < POINTS; p++) begin
      $display("cover %s: %0d", point_name(p), point_count[p]);
      if (point_count[p] == 0 && want_points.len() > 0 && has_word(want_points, point_name(p)))
        fail($sformatf("cover point %s not hit", point_name(p)));
    end
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_file)) $fatal(1, "no +case");
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 0;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("split=%d", split_pct)) split_pct = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("stall=%d", stall_limit)) stall_limit = 50000;
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
    if (!$value$plusargs("cover=%s", want_points)) want_points = "";
    if (!$value$plusargs("latency=%d", latency)) latency = 0;
    latency_seen = 0;
    last_stall   = 0;
    bound = $test$plusargs("bound");
    load_case();
    in_first = new[blk_in_start.size()];
    in_end_cycle = new[blk_in_start.size()];
    out_done = new[blk_in_start.size()];
    mismatch = new[object_count];
    foreach (point_count[p]) point_count[p] = 0;
    foreach (busy_cycles[i]) busy_cycles[i] = 0;
    worst_bound = 0.0;
    worst_block = 0;
    errors      = 0;
    messages    = 0;
    cycle       = 0;
    progress    = 0;
    in_object   = 0;
    in_offset   = 0;
    out_object  = 0;
    out_pos     = 0;
    held        = 1'b0;
    done        = 1'b0;
    in_valid    = 1'b0;
    in_data     = '0;
    in_bytes    = '0;
    in_last     = 1'b0;
    in_decode   = 1'b0;
    in_user     = '0;
    out_ready   = 1'b0;

    // reset falls after time zero, so that a two-state simulator also sees its edge
    rst_n       = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (done);
    repeat (20) @(posedge clk);
    if (out_valid) fail("out valid after the last object");
    if (in_object != object_count) fail("input left over at the end");
    if (latency > 0 && latency_seen == 0) fail("no decode 0 word passed an idle output");
    if (latency > 0) $display("%0d decode 0 words timed", latency_seen);
    report();
    $display("%0d objects, %0d blocks, %0d cycles, %0d errors", object_count, blk_in_start.size(),
             cycle, errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
