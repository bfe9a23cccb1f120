// covers: REQ-ARC-001 REQ-ARC-002 REQ-ARC-020 REQ-ARC-040 REQ-ARC-041 REQ-ARC-060 REQ-ARC-061
// covers: REQ-ARC-062 REQ-HFC-001 REQ-HFC-002 REQ-HFC-003 REQ-HFC-004 REQ-HFC-005 REQ-HFC-006
// covers: REQ-HFC-007 REQ-HFC-008 REQ-HFC-011 REQ-HFC-013

module tb_en_hfc;

  import tb_expect_pkg::*;

  `include "en_defs.vh"

  localparam integer WORD_BYTES = 32;
  localparam integer HEADER_BYTES = 8;
  localparam integer MAX_MESSAGES = 30;
  localparam integer POINTS = 7;
  localparam integer PLAN_BITS = 4 + 5 + 3 + 3 + 3 + 2 + 4 + 2 + 6 + 32 + 64 + 64 + 1 + 1;
  localparam integer OBJ_BITS = 256 + 6 + 1 + 4 + 32;


  logic         clk;
  logic         rst_n;
  logic         pin_valid;
  logic         pin_ready;
  logic [  3:0] pin_job;
  logic [  4:0] pin_k;
  logic [  2:0] pin_m;
  logic [  2:0] pin_l;
  logic [  2:0] pin_profile;
  logic [  1:0] pin_unit;
  logic [  3:0] pin_pool;
  logic [  1:0] pin_tier;
  logic [  5:0] pin_policy;
  logic [ 31:0] pin_len;
  logic [ 63:0] pin_ctime;
  logic [ 63:0] pin_rec;
  logic         pin_mig;
  logic         pin_fmt;
  logic         pout_valid;
  logic         pout_ready;
  logic [  3:0] pout_job;
  logic [  4:0] pout_k;
  logic [  2:0] pout_m;
  logic [  2:0] pout_l;
  logic [  2:0] pout_profile;
  logic [  1:0] pout_unit;
  logic [  3:0] pout_pool;
  logic [  1:0] pout_tier;
  logic [  5:0] pout_policy;
  logic [ 31:0] pout_len;
  logic [ 63:0] pout_ctime;
  logic [ 63:0] pout_rec;
  logic         pout_mig;
  logic         pout_fmt;
  logic         obj_valid;
  logic         obj_ready;
  logic [255:0] obj_data;
  logic [  5:0] obj_bytes;
  logic         obj_last;
  logic [  3:0] obj_job;
  logic [ 31:0] obj_clen;
  logic         mobj_valid;
  logic         mobj_ready;
  logic [255:0] mobj_data;
  logic [  5:0] mobj_bytes;
  logic         mobj_last;
  logic [  3:0] mobj_job;
  logic [ 31:0] mobj_clen;
  logic         sobj_valid;
  logic         sobj_ready;
  logic [255:0] sobj_data;
  logic [  5:0] sobj_bytes;
  logic         sobj_last;
  logic [  3:0] sobj_job;
  logic [ 31:0] sobj_clen;
  logic         smobj_valid;
  logic         smobj_ready;
  logic [255:0] smobj_data;
  logic [  5:0] smobj_bytes;
  logic         smobj_last;
  logic [  3:0] smobj_job;
  logic [ 31:0] smobj_clen;
  logic [  3:0] busy;

  en_hfc dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pin_valid   (pin_valid),
      .pin_ready   (pin_ready),
      .pin_job     (pin_job),
      .pin_k       (pin_k),
      .pin_m       (pin_m),
      .pin_l       (pin_l),
      .pin_profile (pin_profile),
      .pin_unit    (pin_unit),
      .pin_pool    (pin_pool),
      .pin_tier    (pin_tier),
      .pin_policy  (pin_policy),
      .pin_len     (pin_len),
      .pin_ctime   (pin_ctime),
      .pin_rec     (pin_rec),
      .pin_mig     (pin_mig),
      .pin_fmt     (pin_fmt),
      .pout_valid  (pout_valid),
      .pout_ready  (pout_ready),
      .pout_job    (pout_job),
      .pout_k      (pout_k),
      .pout_m      (pout_m),
      .pout_l      (pout_l),
      .pout_profile(pout_profile),
      .pout_unit   (pout_unit),
      .pout_pool   (pout_pool),
      .pout_tier   (pout_tier),
      .pout_policy (pout_policy),
      .pout_len    (pout_len),
      .pout_ctime  (pout_ctime),
      .pout_rec    (pout_rec),
      .pout_mig    (pout_mig),
      .pout_fmt    (pout_fmt),
      .obj_valid   (obj_valid),
      .obj_ready   (obj_ready),
      .obj_data    (obj_data),
      .obj_bytes   (obj_bytes),
      .obj_last    (obj_last),
      .obj_job     (obj_job),
      .obj_clen    (obj_clen),
      .mobj_valid  (mobj_valid),
      .mobj_ready  (mobj_ready),
      .mobj_data   (mobj_data),
      .mobj_bytes  (mobj_bytes),
      .mobj_last   (mobj_last),
      .mobj_job    (mobj_job),
      .mobj_clen   (mobj_clen),
      .sobj_valid  (sobj_valid),
      .sobj_ready  (sobj_ready),
      .sobj_data   (sobj_data),
      .sobj_bytes  (sobj_bytes),
      .sobj_last   (sobj_last),
      .sobj_job    (sobj_job),
      .sobj_clen   (sobj_clen),
      .smobj_valid (smobj_valid),
      .smobj_ready (smobj_ready),
      .smobj_data  (smobj_data),
      .smobj_bytes (smobj_bytes),
      .smobj_last  (smobj_last),
      .smobj_job   (smobj_job),
      .smobj_clen  (smobj_clen),
      .busy        (busy)
  );

  initial clk = 1'b0;
  always #2 clk = ~clk;

  // case
  int                           object_count;
  logic         [PLAN_BITS-1:0] plan          [];
  bit                           plan_mig      [];
  bit                           plan_fmt      [];
  logic         [          3:0] plan_job      [];
  int                           in_len        [];
  int                           out_len       [];
  int                           in_base       [];
  int                           out_base      [];
  int                           first_block   [];
  int                           block_count   [];
  int                           put_list      [$ ];
  int                           mig_list      [$ ];
  byte unsigned                 in_bytes      [$ ];
  byte unsigned                 out_bytes     [$ ];
  byte unsigned                 seen_bytes    [];

  int                           blk_in_start  [$ ];
  int                           blk_in_end    [$ ];
  int                           blk_out_start [$ ];
  int                           blk_out_end   [$ ];
  int                           blk_coded     [$ ];
  int                           blk_mask      [$ ];
  int                           blk_slow      [$ ];

  // knobs
  string                        case_file;
  string                        dump_file;
  int                           ready_pct;
  int                           gap_pct;
  int                           split_pct;
  longint                       max_cycles;
  longint                       stall_limit;
  real                          min_rate;
  real                          min_pass_rate;
  string                        want_points;

  function automatic logic [PLAN_BITS-1:0] plan_word(
      logic [3:0] job, logic [4:0] k, logic [2:0] m, logic [2:0] l, logic [2:0] profile,
      logic [1:0] unit, logic [3:0] pool, logic [1:0] tier, logic [5:0] policy,
      logic [31:0] length, logic [63:0] ctime, logic [63:0] rec, logic mig, logic fmt);
    return {job, k, m, l, profile, unit, pool, tier, policy, length, ctime, rec, mig, fmt};
  endfunction

  function automatic string point_name(int p);
    case (p)
      0: return "class_one";
      1: return "class_none";
      2: return "limit";
      3: return "source_kept";
      4: return "pass_behind";
      5: return "abort";
      default: return "framing";
    endcase
  endfunction

  task automatic read_bytes(int fd, int count, bit expected);
    logic [255:0] word;
    for (int i = 0; i < (count + WORD_BYTES - 1) / WORD_BYTES; i++) begin
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "%s: object data short", case_file);
      for (int j = 0; j < WORD_BYTES; j++)
      if (i * WORD_BYTES + j < count) begin
        if (expected) out_bytes.push_back(word[j*8+:8]);
        else in_bytes.push_back(word[j*8+:8]);
      end
    end
  endtask

  task automatic load_case();
    int fd;
    int job, k, m, l, profile, unit, pool, tier, policy, mig, fmt, blocks;
    int in_start, in_end, out_start, out_end, coded, mask, slow;
    logic [31:0] length;
    logic [63:0] ctime;
    logic [63:0] rec;
    refuse_digits(case_file);
    fd = $fopen(case_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file);
    if ($fscanf(fd, "%d", object_count) != 1 || object_count < 1)
      $fatal(1, "%s: no objects", case_file);
    plan        = new[object_count];
    plan_mig    = new[object_count];
    plan_fmt    = new[object_count];
    plan_job    = new[object_count];
    in_len      = new[object_count];
    out_len     = new[object_count];
    in_base     = new[object_count];
    out_base    = new[object_count];
    first_block = new[object_count];
    block_count = new[object_count];
    for (int o = 0; o < object_count; o++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %h %h %d %d %d %d %d",
              job,
              k,
              m,
              l,
              profile,
              unit,
              pool,
              tier,
              policy,
              length,
              ctime,
              rec,
              mig,
              fmt,
              in_len[o],
              out_len[o],
              blocks
          ) != 17)
        $fatal(1, "%s: plan %0d unreadable", case_file, o);
      plan[o] = plan_word(
          4'(job),
          5'(k),
          3'(m),
          3'(l),
          3'(profile),
          2'(unit),
          4'(pool),
          2'(tier),
          6'(policy),
          length,
          ctime,
          rec,
          mig[0],
          fmt[0]
      );
      plan_mig[o] = mig[0];
      plan_fmt[o] = fmt[0];
      plan_job[o] = 4'(job);
      if (mig[0]) mig_list.push_back(o);
      else put_list.push_back(o);
      first_block[o] = blk_in_start.size();
      block_count[o] = blocks;
      for (int b = 0; b < blocks; b++) begin
        if ($fscanf(
                fd, "%d %d %d %d %d %d %d", in_start, in_end, out_start, out_end, coded, mask, slow
            ) != 7)
          $fatal(1, "%s: object %0d block %0d unreadable", case_file, o, b);
        blk_in_start.push_back(in_start);
        blk_in_end.push_back(in_end);
        blk_out_start.push_back(out_start);
        blk_out_end.push_back(out_end);
        blk_coded.push_back(coded);
        blk_mask.push_back(mask);
        blk_slow.push_back(slow);
      end
      in_base[o]  = in_bytes.size();
      out_base[o] = out_bytes.size();
      read_bytes(fd, in_len[o], 1'b0);
      read_bytes(fd, out_len[o], 1'b1);
    end
    if ($fscanf(fd, "%h", length) != -1) $fatal(1, "%s: text after the last object", case_file);
    $fclose(fd);
    seen_bytes = new[out_bytes.size()];
  endtask

  // results
  int     errors;
  int     messages;
  longint cycle;
  longint progress;
  int     point_count [POINTS] = '{default: 0};
  longint in_first    [    ];
  longint out_done    [    ];
  longint object_start[    ];
  longint object_end  [    ];
  int     out_pos     [    ];
  bit     mismatch    [    ];
  longint busy_cycles [     4];
  bit     measuring;
  longint idle_take   [    ];
  longint first_out   [    ];
  longint busy_total  [     4];
  longint busy_run    [     4];
  longint busy_longest[     4];
  int     busy_rises  [     4];
  int     coded_list  [$ ];
  int     latency;
  int     latency_seen;
  int     reset_after;
  int     reset_count;
  bit     reset_due;
  bit     reset_done;
  longint reset_release;

  // a point is hit in the cycle after its count moved
  cp_class_one :
  cover property (@(posedge clk) point_count[0] != $past(point_count[0]));
  cp_class_none :
  cover property (@(posedge clk) point_count[1] != $past(point_count[1]));
  cp_limit :
  cover property (@(posedge clk) point_count[2] != $past(point_count[2]));
  cp_source_kept :
  cover property (@(posedge clk) point_count[3] != $past(point_count[3]));
  cp_pass_behind :
  cover property (@(posedge clk) point_count[4] != $past(point_count[4]));
  cp_abort :
  cover property (@(posedge clk) point_count[5] != $past(point_count[5]));
  cp_framing :
  cover property (@(posedge clk) point_count[6] != $past(point_count[6]));

  function automatic void fail(string text);
    errors++;
    if (messages < MAX_MESSAGES) $error("cycle %0d: %s", cycle, text);
    messages++;
  endfunction

  // sources
  int plan_index;
  int put_pos;
  int mig_pos;
  int put_offset;
  int mig_offset;

  function automatic int word_size(int left);
    int size;
    size = WORD_BYTES;
    if (split_pct > 0 && $urandom_range(99) < split_pct) size = $urandom_range(WORD_BYTES, 1);
    return (left < size) ? left : size;
  endfunction

  function automatic logic [255:0] in_word(int o, int offset, int size);
    logic [255:0] word;
    word = '0;
    for (int i = 0; i < size; i++) word[i*8+:8] = in_bytes[in_base[o]+offset+i];
    return word;
  endfunction

  task automatic drive_pin(bit free);
    if (!free) return;
    if (plan_index >= object_count || $urandom_range(99) < gap_pct) begin
      pin_valid <= 1'b0;
      return;
    end
    pin_valid <= 1'b1;
    {pin_job, pin_k, pin_m, pin_l, pin_profile, pin_unit, pin_pool, pin_tier, pin_policy,
     pin_len, pin_ctime, pin_rec, pin_mig, pin_fmt} <= plan[plan_index];
  endtask

  task automatic drive_obj(bit free);
    int o;
    int size;
    if (!free) return;
    if (put_pos >= put_list.size() || $urandom_range(99) < gap_pct) begin
      obj_valid <= 1'b0;
      return;
    end
    o = put_list[put_pos];
    size = word_size(in_len[o] - put_offset);
    obj_valid <= 1'b1;
    obj_data  <= in_word(o, put_offset, size);
    obj_bytes <= 6'(size);
    obj_last  <= (put_offset + size == in_len[o]);
    obj_job   <= plan_job[o];
    obj_clen  <= 32'(in_len[o]);
  endtask

  task automatic drive_mobj(bit free);
    int o;
    int size;
    if (!free) return;
    if (mig_pos >= mig_list.size() || $urandom_range(99) < gap_pct) begin
      mobj_valid <= 1'b0;
      return;
    end
    o = mig_list[mig_pos];
    size = word_size(in_len[o] - mig_offset);
    mobj_valid <= 1'b1;
    mobj_data  <= in_word(o, mig_offset, size);
    mobj_bytes <= 6'(size);
    mobj_last  <= (mig_offset + size == in_len[o]);
    mobj_job   <= plan_job[o];
    mobj_clen  <= 32'(in_len[o]);
  endtask

  // input progress marks the first byte of each block
  task automatic taken_in(int o, int offset, int size);
    if (offset == 0) object_start[o] = cycle;
    if (offset == 0 && !plan_fmt[o] && unit_idle(o)) idle_take[o] = cycle;
    for (int b = first_block[o]; b < first_block[o] + block_count[o]; b++)
      if (blk_in_start[b] >= offset && blk_in_start[b] < offset + size) in_first[b] = cycle;
  endtask

  // output checks
  int pout_index;
  int sobj_pos;
  int smobj_pos;

  // idle: older objects out, plan queued, nothing offered or busy
  function automatic bit unit_idle(int o);
    return sobj_pos + smobj_pos == o && plan_index > o && busy === 4'd0 && !sobj_valid
        && !smobj_valid;
  endfunction

  task automatic first_word(bit mig);
    int o;
    if (mig ? smobj_pos >= mig_list.size() : sobj_pos >= put_list.size()) return;
    o = mig ? mig_list[smobj_pos] : put_list[sobj_pos];
    if (out_pos[o] != 0 || first_out[o] != 0) return;
    first_out[o] = cycle;
    if (idle_take[o] != 0) latency_seen++;
    if (latency > 0 && idle_take[o] != 0 && cycle - idle_take[o] != latency)
      fail($sformatf("object %0d: first word out %0d cycles after it was taken, expected %0d", o,
                     cycle - idle_take[o], latency));
  endtask

  // busy runs, and the encode bound of the coded block of each busy[2] run
  // packer stops are not seen at the ports, and each one waits on a pending stream word. The
  // second cycles of the classifier on dense sequences come from the case (blk_slow).
  function automatic int stream_words(int b);
    return (blk_out_end[b] - blk_out_start[b] - HEADER_BYTES - 296 + 31) / 32 + 12;
  endfunction

  task automatic track_busy();
    int b;
    int n;
    int limit;
    for (int i = 0; i < 4; i++) begin
      if (busy[i] === 1'b1) begin
        if (busy_run[i] == 0) busy_rises[i]++;
        busy_run[i]++;
        busy_total[i]++;
        if (busy_run[i] > busy_longest[i]) busy_longest[i] = busy_run[i];
      end else begin
        if (i == 2 && busy_run[i] > 0) begin
          if (busy_rises[2] > coded_list.size()) begin
            fail($sformatf("encoder run %0d with %0d coded blocks", busy_rises[2],
                           coded_list.size()));
          end else begin
            b = coded_list[busy_rises[2]-1];
            n = blk_in_end[b] - blk_in_start[b] - HEADER_BYTES;
            limit = (n + 15) / 16 + 40 + stream_words(b) + blk_slow[b];
            if (busy_run[2] > limit || busy_run[2] < (n + 15) / 16)
              fail($sformatf("block %0d of %0d bytes: encoder busy %0d cycles, bound %0d", b, n,
                             busy_run[2], limit));
          end
        end
        busy_run[i] = 0;
      end
    end
  endtask

  task automatic check_busy();
    longint fill;
    longint drain;
    fill  = 0;
    drain = 0;
    foreach (coded_list[i]) begin
      fill  += (blk_in_end[coded_list[i]] - blk_in_start[coded_list[i]] - HEADER_BYTES + 31) / 32;
      drain += (blk_out_end[coded_list[i]] - blk_out_start[coded_list[i]] + 31) / 32;
    end
    $display("busy rises %0d %0d %0d %0d, cycles %0d %0d %0d %0d, longest %0d %0d %0d %0d",
             busy_rises[0], busy_rises[1], busy_rises[2], busy_rises[3], busy_total[0],
             busy_total[1], busy_total[2], busy_total[3], busy_longest[0], busy_longest[1],
             busy_longest[2], busy_longest[3]);
    if (busy_rises[2] != coded_list.size())
      fail($sformatf("%0d encoder runs for %0d coded blocks", busy_rises[2], coded_list.size()));
    if (busy_total[0] < fill)
      fail($sformatf("fill busy %0d cycles, the coded blocks take %0d words", busy_total[0], fill));
    if (coded_list.size() > 0 && busy_longest[1] < 527)
      fail($sformatf("construction busy at most %0d cycles in a row, a code takes 527",
                     busy_longest[1]));
    if (busy_total[3] < drain)
      fail($sformatf("drain busy %0d cycles, the coded blocks take %0d words", busy_total[3], drain
           ));
    if (busy !== 4'd0) fail($sformatf("busy %b after the last object", busy));
    if (latency > 0 && latency_seen == 0) fail("no fmt = 0 object started on an idle unit");
    if (latency > 0) $display("%0d objects started on an idle unit", latency_seen);
    if (reset_after > 0 && !reset_done) fail("no reset was given");
  endtask

  task automatic check_plan();
    logic [PLAN_BITS-1:0] seen;
    seen = {
      pout_job,
      pout_k,
      pout_m,
      pout_l,
      pout_profile,
      pout_unit,
      pout_pool,
      pout_tier,
      pout_policy,
      pout_len,
      pout_ctime,
      pout_rec,
      pout_mig,
      pout_fmt
    };
    if (pout_index >= object_count) begin
      fail("pout word after the last plan");
      return;
    end
    if (pout_index >= plan_index)
      fail($sformatf("plan %0d passed before it was taken", pout_index));
    if (seen !== plan[pout_index])
      fail($sformatf("plan %0d passed as %h, expected %h", pout_index, seen, plan[pout_index]));
    pout_index++;
  endtask

  task automatic check_word(string port, int o, logic [255:0] data, int size, bit last,
                            logic [3:0] job, logic [31:0] clen);
    int pos;
    pos = out_pos[o];
    if (size < 1 || size > WORD_BYTES) begin
      fail($sformatf("%s object %0d: word of %0d bytes", port, o, size));
      size = (size < 1) ? 0 : WORD_BYTES;
    end
    if (job !== plan_job[o])
      fail($sformatf("%s object %0d: job %0d, expected %0d", port, o, job, plan_job[o]));
    for (int i = 0; i < size; i++) begin
      if (pos + i >= out_len[o]) begin
        fail($sformatf("%s object %0d: more than %0d bytes", port, o, out_len[o]));
        mismatch[o] = 1'b1;
        break;
      end
      seen_bytes[out_base[o]+pos+i] = data[i*8+:8];
      if (!mismatch[o] && data[i*8+:8] !== out_bytes[out_base[o]+pos+i]) begin
        fail($sformatf(
             "%s object %0d: byte %0d is %02h, expected %02h",
             port,
             o,
             pos + i,
             data[i*8+:8],
             out_bytes[out_base[o]+pos+i]
             ));
        mismatch[o] = 1'b1;
      end
    end
    out_pos[o] = pos + size;

    // blocks that end in this word
    for (int b = first_block[o]; b < first_block[o] + block_count[o]; b++)
      if (blk_out_end[b] > pos && blk_out_end[b] <= pos + size) begin
        out_done[b] = cycle;
        if (!mismatch[o]) count_points(b);
      end

    if (last) begin
      object_end[o] = cycle;
      if (out_pos[o] != out_len[o])
        fail($sformatf(
             "%s object %0d: last after %0d bytes, expected %0d", port, o, out_pos[o], out_len[o]));
      if (clen !== 32'(out_len[o]))
        fail($sformatf("%s object %0d: clen %0d, expected %0d", port, o, clen, out_len[o]));
    end else if (out_pos[o] >= out_len[o]) begin
      fail($sformatf("%s object %0d: %0d bytes without last", port, o, out_pos[o]));
    end
  endtask

  task automatic count_points(int b);
    for (int p = 0; p < POINTS; p++) begin
      if (!blk_mask[b][p]) continue;
      if (p == 4 && !(b > 0 && in_first[b] <= out_done[b-1])) continue;
      point_count[p]++;
    end
  endtask

  task automatic take_out(bit mig, logic [255:0] data, logic [5:0] size, bit last, logic [3:0] job,
                          logic [31:0] clen);
    string port;
    int o;
    port = mig ? "smobj" : "sobj";
    if (mig ? smobj_pos >= mig_list.size() : sobj_pos >= put_list.size()) begin
      fail($sformatf("%s word with no object due", port));
      return;
    end
    o = mig ? mig_list[smobj_pos] : put_list[sobj_pos];
    check_word(port, o, data, int'(size), last, job, clen);
    if (last && mig) smobj_pos++;
    if (last && !mig) sobj_pos++;
  endtask

  // like en_stripe, an object is taken only after its plan
  function automatic bit plan_passed(bit mig);
    if (mig) return smobj_pos < mig_list.size() && pout_index > mig_list[smobj_pos];
    return sobj_pos < put_list.size() && pout_index > put_list[sobj_pos];
  endfunction

  // offered words held until taken
  bit                   pout_held;
  bit                   sobj_held;
  bit                   smobj_held;
  logic [PLAN_BITS-1:0] pout_word;
  logic [ OBJ_BITS-1:0] sobj_word;
  logic [ OBJ_BITS-1:0] smobj_word;
  bit                   done;

  always @(posedge clk) begin
    bit pin_take, obj_take, mobj_take, pout_take, sobj_take, smobj_take;
    logic [PLAN_BITS-1:0] pout_now;
    logic [ OBJ_BITS-1:0] sobj_now;
    logic [ OBJ_BITS-1:0] smobj_now;
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (cycle - progress > stall_limit)
      $fatal(
          1,
          "hang: nothing moved for %0d cycles, %0d plans passed, objects out %0d + %0d",
          stall_limit,
          pout_index,
          sobj_pos,
          smobj_pos
      );

    pin_take   = rst_n && pin_valid && pin_ready;
    obj_take   = rst_n && obj_valid && obj_ready;
    mobj_take  = rst_n && mobj_valid && mobj_ready;
    pout_take  = rst_n && pout_valid && pout_ready;
    sobj_take  = rst_n && sobj_valid && sobj_ready;
    smobj_take = rst_n && smobj_valid && smobj_ready;

    if (rst_n && cycle > 8 && $isunknown(
            {pin_ready, obj_ready, mobj_ready, pout_valid, sobj_valid, smobj_valid, busy}
        ))
      fail("unknown value on a handshake or busy");

    // held words
    pout_now = {
      pout_job,
      pout_k,
      pout_m,
      pout_l,
      pout_profile,
      pout_unit,
      pout_pool,
      pout_tier,
      pout_policy,
      pout_len,
      pout_ctime,
      pout_rec,
      pout_mig,
      pout_fmt
    };
    sobj_now = {sobj_data, sobj_bytes, sobj_last, sobj_job, sobj_clen};
    smobj_now = {smobj_data, smobj_bytes, smobj_last, smobj_job, smobj_clen};
    if (pout_held && (!pout_valid || pout_now !== pout_word))
      fail("pout changed before it was taken");
    if (sobj_held && (!sobj_valid || sobj_now !== sobj_word))
      fail("sobj changed before it was taken");
    if (smobj_held && (!smobj_valid || smobj_now !== smobj_word))
      fail("smobj changed before it was taken");
    pout_held  = rst_n && pout_valid && !pout_ready;
    sobj_held  = rst_n && sobj_valid && !sobj_ready;
    smobj_held = rst_n && smobj_valid && !smobj_ready;
    pout_word  = pout_now;
    sobj_word  = sobj_now;
    smobj_word = smobj_now;

    // inputs
    if (pin_take) begin
      plan_index++;
      progress = cycle;
    end
    if (obj_take) begin
      taken_in(put_list[put_pos], put_offset, int'(obj_bytes));
      put_offset += int'(obj_bytes);
      if (obj_last) begin
        put_pos++;
        put_offset = 0;
      end
      progress = cycle;
    end
    if (mobj_take) begin
      taken_in(mig_list[mig_pos], mig_offset, int'(mobj_bytes));
      mig_offset += int'(mobj_bytes);
      if (mobj_last) begin
        mig_pos++;
        mig_offset = 0;
      end
      progress = cycle;
    end

    // reset in mid-block, counted in cycles of the encoder
    if (rst_n && reset_after > 0 && !reset_done && busy[2] === 1'b1) begin
      reset_count++;
      if (reset_count == reset_after) reset_due = 1'b1;
    end

    // nothing of the dropped objects, and plans taken at once
    if (rst_n && reset_done && plan_index == 0) begin
      if (sobj_valid !== 1'b0 || smobj_valid !== 1'b0 || pout_valid !== 1'b0)
        fail("output valid after reset before a new plan was taken");
      if (pin_ready !== 1'b1) fail("pin_ready low after reset with empty queues");
    end
    if (reset_done && pin_take && plan_index == 1)
      $display("first plan after reset taken %0d cycles after the release", cycle - reset_release);

    // busy and first words
    if (rst_n && cycle > 8) begin
      if (plan_index == 0 && busy !== 4'd0) fail($sformatf("busy %b before the first plan", busy));
      track_busy();
    end
    if (sobj_valid === 1'b1) first_word(1'b0);
    if (smobj_valid === 1'b1) first_word(1'b1);

    // outputs
    if (pout_take) begin
      check_plan();
      progress = cycle;
    end
    if (sobj_take) begin
      take_out(1'b0, sobj_data, sobj_bytes, sobj_last, sobj_job, sobj_clen);
      progress = cycle;
    end
    if (smobj_take) begin
      take_out(1'b1, smobj_data, smobj_bytes, smobj_last, smobj_job, smobj_clen);
      progress = cycle;
    end

    measuring = out_done.size() > 1 && out_done[0] != 0 && out_done[out_done.size()-1] == 0;
    if (measuring) for (int i = 0; i < 4; i++) if (busy[i] === 1'b1) busy_cycles[i]++;

    // next stimulus
    if (rst_n) begin
      drive_pin(pin_take || !pin_valid);
      drive_obj(obj_take || !obj_valid);
      drive_mobj(mobj_take || !mobj_valid);
      pout_ready  <= ($urandom_range(99) >= ready_pct);
      sobj_ready  <= plan_passed(1'b0) && ($urandom_range(99) >= ready_pct);
      smobj_ready <= plan_passed(1'b1) && ($urandom_range(99) >= ready_pct);
    end
    if (pout_index == object_count && sobj_pos == put_list.size() && smobj_pos == mig_list.size())
      done = 1'b1;
  end

  // bench state back to the first plan, the unit's own state being dropped by the reset
  task automatic restart();
    plan_index = 0;
    put_pos    = 0;
    mig_pos    = 0;
    put_offset = 0;
    mig_offset = 0;
    pout_index = 0;
    sobj_pos   = 0;
    smobj_pos  = 0;
    pout_held  = 1'b0;
    sobj_held  = 1'b0;
    smobj_held = 1'b0;
    foreach (out_pos[o]) begin
      out_pos[o]      = 0;
      mismatch[o]     = 1'b0;
      idle_take[o]    = 0;
      first_out[o]    = 0;
      object_start[o] = 0;
      object_end[o]   = 0;
    end
    foreach (in_first[b]) begin
      in_first[b] = 0;
      out_done[b] = 0;
    end
    foreach (busy_total[i]) begin
      busy_total[i]   = 0;
      busy_run[i]     = 0;
      busy_longest[i] = 0;
      busy_rises[i]   = 0;
      busy_cycles[i]  = 0;
    end
    foreach (point_count[p]) point_count[p] = 0;
    pin_valid   = 1'b0;
    obj_valid   = 1'b0;
    mobj_valid  = 1'b0;
    pout_ready  = 1'b0;
    sobj_ready  = 1'b0;
    smobj_ready = 1'b0;
  endtask

  task automatic report();
    longint source;
    longint span;
    real    rate;
    real    lowest;
    string  names[4];
    names = '{"fill", "construction", "encode", "drain"};

    // coded rate, from the end of the first block, whose latency is not steady state
    if (min_rate > 0.0) begin
      source = 0;
      for (int b = 1; b < blk_in_start.size(); b++) source += blk_in_end[b] - blk_in_start[b] - 8;
      span = out_done[blk_in_start.size()-1] - out_done[0];
      rate = (span > 0) ? real'(source) / real'(span) : 0.0;
      $display("rate: %0d bytes of source form in %0d cycles over %0d blocks, %.2f bytes per cycle",
               source, span, blk_in_start.size() - 1, rate);
      for (int i = 0; i < 4; i++)
      $display(
          "busy %0d (%s): %0d cycles, %0d per block",
          i,
          names[i],
          busy_cycles[i],
          busy_cycles[i] / (blk_in_start.size() - 1)
      );
      for (int b = 0; b < blk_in_start.size(); b++)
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

    // pass-through rate
    if (min_pass_rate > 0.0) begin
      lowest = 1.0e9;
      for (int o = 0; o < object_count; o++) begin
        span = object_end[o] - object_start[o] + 1;
        rate = real'(out_len[o]) / real'(span);
        $display("object %0d: %0d bytes passed in %0d cycles, %.2f bytes per cycle", o, out_len[o],
                 span, rate);
        if (rate < lowest) lowest = rate;
      end
      if (lowest < min_pass_rate)
        fail($sformatf("pass-through rate %.2f bytes per cycle, below %.2f", lowest, min_pass_rate
             ));
    end

    // cover points
    for (int p = 0; p < POINTS; p++) begin
      $display("cover %s: %0d", point_name(p), point_count[p]);
      if (point_count[p] == 0 && want_points.len() > 0 && has_word(want_points, point_name(p)))
        fail($sformatf("cover point %s not hit", point_name(p)));
    end
  endtask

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

  task automatic dump();
    int fd;
    fd = $fopen(dump_file, "w");
    if (fd == 0) $fatal(1, "cannot open %s", dump_file);
    for (int o = 0; o < object_count; o++) begin
      for (int i = 0; i < out_len[o]; i++) $fwrite(fd, "%02h", seen_bytes[out_base[o]+i]);
      $fwrite(fd, "\n");
    end
    $fclose(fd);
  endtask

  initial begin
    int blocks;
    int size;
    if (!$value$plusargs("case=%s", case_file)) $fatal(1, "no +case");
    if (!$value$plusargs("dump=%s", dump_file)) dump_file = "";
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 0;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("split=%d", split_pct)) split_pct = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("stall=%d", stall_limit)) stall_limit = 50000;
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
    if (!$value$plusargs("min_pass_rate=%f", min_pass_rate)) min_pass_rate = 0.0;
    if (!$value$plusargs("cover=%s", want_points)) want_points = "";
    if (!$value$plusargs("latency=%d", latency)) latency = 0;
    latency_seen = 0;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = 0;
    reset_count = 0;
    reset_due   = 1'b0;
    reset_done  = 1'b0;
    load_case();
    blocks       = blk_in_start.size();
    in_first     = new[blocks];
    out_done     = new[blocks];
    object_start = new[object_count];
    object_end   = new[object_count];
    out_pos      = new[object_count];
    mismatch     = new[object_count];
    idle_take    = new[object_count];
    first_out    = new[object_count];
    for (int b = 0; b < blocks; b++) if (blk_coded[b]) coded_list.push_back(b);
    foreach (busy_total[i]) begin
      busy_total[i]   = 0;
      busy_run[i]     = 0;
      busy_longest[i] = 0;
      busy_rises[i]   = 0;
    end
    foreach (point_count[p]) point_count[p] = 0;
    foreach (busy_cycles[i]) busy_cycles[i] = 0;
    errors = 0;
    messages = 0;
    cycle = 0;
    progress = 0;
    plan_index = 0;
    put_pos = 0;
    mig_pos = 0;
    put_offset = 0;
    mig_offset = 0;
    pout_index = 0;
    sobj_pos = 0;
    smobj_pos = 0;
    pout_held = 1'b0;
    sobj_held = 1'b0;
    smobj_held = 1'b0;
    measuring = 1'b0;
    done = 1'b0;
    pin_valid = 1'b0;
    {pin_job, pin_k, pin_m, pin_profile, pin_unit, pin_pool, pin_tier, pin_policy, pin_len,
     pin_ctime, pin_rec, pin_mig, pin_fmt} = '0;
    obj_valid = 1'b0;
    obj_data = '0;
    obj_bytes = '0;
    obj_last = 1'b0;
    obj_job = '0;
    obj_clen = '0;
    mobj_valid = 1'b0;
    mobj_data = '0;
    mobj_bytes = '0;
    mobj_last = 1'b0;
    mobj_job = '0;
    mobj_clen = '0;
    pout_ready = 1'b0;
    sobj_ready = 1'b0;
    smobj_ready = 1'b0;

    // reset falls after time zero, so that a two-state simulator also sees its edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // the reset falls between clock edges and restarts the case from its first plan
    if (reset_after > 0) begin
      wait (reset_due || done);
      if (!reset_due) fail("case ended before the reset point");
      @(negedge clk) rst_n = 1'b0;
      reset_done = 1'b1;
      restart();
      repeat (3) @(posedge clk);
      @(negedge clk) rst_n = 1'b1;
      reset_release = cycle;
      done = 1'b0;
    end

    wait (done);
    repeat (20) @(posedge clk);
    if (sobj_valid || smobj_valid || pout_valid) fail("output valid after the last object");
    if (plan_index != object_count || put_pos != put_list.size() || mig_pos != mig_list.size())
      fail("input left over at the end");
    check_busy();
    report();
    if (dump_file.len() > 0) dump();
    $display("%0d objects, %0d blocks, %0d cycles, %0d errors", object_count, blocks, cycle,
             errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
