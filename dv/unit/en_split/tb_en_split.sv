// covers: REQ-SPLIT-001 REQ-SPLIT-002 REQ-SPLIT-003 REQ-SPLIT-004 REQ-SPLIT-005 REQ-SPLIT-006 REQ-SPLIT-007 REQ-SPLIT-008 REQ-SPLIT-009 REQ-SPLIT-010 REQ-SPLIT-011
module tb_en_split;

  localparam int MaxCycles = 2000000;
  localparam int Engines = 4;
  localparam int InFlightMax = 8;
  localparam int BlockBytes = 65536;
  localparam int CmdDepth = 16;
  localparam int StallQuiet = 64;

  // scenarios
  localparam int ModeRandom = 0;
  localparam int ModeRate = 1;
  localparam int ModeStall = 2;

  // list endings
  localparam int EndExact = 0;
  localparam int EndLong = 1;
  localparam int EndShort = 2;
  localparam int EndErr = 3;
  localparam int EndErrMid = 4;

  logic clk;
  logic rst_n;

  logic splan_valid;
  logic splan_ready;
  logic [3:0] splan_job;
  logic [31:0] splan_len;
  logic [63:0] splan_sgl;
  logic [15:0] splan_sglcnt;
  logic sgl_cmd_valid;
  logic sgl_cmd_ready;
  logic [63:0] sgl_cmd_addr;
  logic [15:0] sgl_cmd_cnt;
  logic [3:0] sgl_cmd_job;
  logic sgl_seg_valid;
  logic sgl_seg_ready;
  logic [63:0] sgl_seg_addr;
  logic [31:0] sgl_seg_len;
  logic sgl_seg_last;
  logic sgl_seg_err;
  logic [3:0] blk_valid;
  logic [3:0] blk_ready;
  logic [15:0] blk_job;
  logic [11:0] blk_tag;
  logic [67:0] blk_len;
  logic [3:0] rd_cmd_valid;
  logic [3:0] rd_cmd_ready;
  logic [255:0] rd_cmd_addr;
  logic [95:0] rd_cmd_len;
  logic [15:0] rd_cmd_job;
  logic [3:0] rd_cmd_tagged;
  logic [3:0] rd_cmd_eop;
  logic disp_valid;
  logic disp_ready;
  logic [1:0] disp_eng;
  logic [3:0] disp_job;
  logic [2:0] disp_tag;
  logic disp_last;
  logic taken;
  logic split_short_valid;
  logic [3:0] split_short_job;

  en_split dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .splan_valid      (splan_valid),
      .splan_ready      (splan_ready),
      .splan_job        (splan_job),
      .splan_len        (splan_len),
      .splan_sgl        (splan_sgl),
      .splan_sglcnt     (splan_sglcnt),
      .sgl_cmd_valid    (sgl_cmd_valid),
      .sgl_cmd_ready    (sgl_cmd_ready),
      .sgl_cmd_addr     (sgl_cmd_addr),
      .sgl_cmd_cnt      (sgl_cmd_cnt),
      .sgl_cmd_job      (sgl_cmd_job),
      .sgl_seg_valid    (sgl_seg_valid),
      .sgl_seg_ready    (sgl_seg_ready),
      .sgl_seg_addr     (sgl_seg_addr),
      .sgl_seg_len      (sgl_seg_len),
      .sgl_seg_last     (sgl_seg_last),
      .sgl_seg_err      (sgl_seg_err),
      .blk_valid        (blk_valid),
      .blk_ready        (blk_ready),
      .blk_job          (blk_job),
      .blk_tag          (blk_tag),
      .blk_len          (blk_len),
      .rd_cmd_valid     (rd_cmd_valid),
      .rd_cmd_ready     (rd_cmd_ready),
      .rd_cmd_addr      (rd_cmd_addr),
      .rd_cmd_len       (rd_cmd_len),
      .rd_cmd_job       (rd_cmd_job),
      .rd_cmd_tagged    (rd_cmd_tagged),
      .rd_cmd_eop       (rd_cmd_eop),
      .disp_valid       (disp_valid),
      .disp_ready       (disp_ready),
      .disp_eng         (disp_eng),
      .disp_job         (disp_job),
      .disp_tag         (disp_tag),
      .disp_last        (disp_last),
      .taken            (taken),
      .split_short_valid(split_short_valid),
      .split_short_job  (split_short_job)
  );

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    bit              err;
  } seg_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    bit              eop;
  } cmd_t;

  typedef struct {
    int          obj;
    bit [3:0]    job;
    bit [2:0]    tag;
    int unsigned len;
    bit          last;
    int          first_cmd;
    int          cmds;
  } block_t;

  int mode;
  int taken_max;
  int ready_pct;
  int seg_pct;
  int objects;

  // objects and their lists
  int unsigned obj_len[$];
  bit [3:0] obj_job[$];
  longint unsigned obj_sgl[$];
  int obj_end[$];
  seg_t segs[$];
  int obj_seg_first[$];
  int obj_seg_count[$];

  // cutting model
  block_t blocks[$];
  cmd_t cmds[$];
  bit obj_failed[$];
  int block_eng[$];

  int cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= MaxCycles) $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

  function automatic int unsigned pick_seg_len();
    int choice = $urandom_range(0, 9);
    if (mode == ModeRate) return $urandom_range(4096, 200000);
    if (mode == ModeStall) begin
      if (choice < 5) return $urandom_range(1, 512);
      if (choice < 8) return $urandom_range(513, 4096);
      return $urandom_range(4097, 40000);
    end
    if (choice < 3) return $urandom_range(1, 64);
    if (choice < 7) return $urandom_range(65, 9000);
    if (choice < 8) return 4096;
    return $urandom_range(9000, 150000);
  endfunction

  function automatic int unsigned pick_obj_len();
    int choice = $urandom_range(0, 9);
    if (mode == ModeRate) return $urandom_range(3 * BlockBytes, 6 * BlockBytes);
    if (mode == ModeStall) begin
      if (choice < 3) return $urandom_range(1, 3000);
      return $urandom_range(3000, 3 * BlockBytes + 1000);
    end
    if (choice < 3) return $urandom_range(1, 3000);
    if (choice < 4) return BlockBytes * $urandom_range(1, 3);
    if (choice < 5) return BlockBytes * $urandom_range(1, 3) + $urandom_range(0, 1) * 2 - 1;
    return $urandom_range(3000, 9 * BlockBytes + 1000);
  endfunction

  // one object, its list, and the commands the cutting rule gives
  task automatic add_object(int end_kind);
    int unsigned len = pick_obj_len();
    int unsigned total = 0;
    int unsigned want;
    int first = segs.size();
    int o = objects;
    int unsigned pos;
    int unsigned nblk;
    bit short_list;

    // a list limited to keep the command count moderate
    want = (end_kind == EndShort) ? $urandom_range(0, len - 1) : len;
    while (total < want && segs.size() - first < 400) begin
      seg_t s;
      s.addr = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFF;
      s.len = pick_seg_len();
      s.err = 0;
      if (total + s.len > want && end_kind == EndShort) s.len = want - total;
      segs.push_back(s);
      total += s.len;
    end
    if (total < want) begin
      // too many small segments, finish with one large one
      seg_t s;
      s.addr = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFF;
      s.len = want - total;
      s.err = 0;
      segs.push_back(s);
      total = want;
    end
    if (end_kind == EndShort && segs.size() == first) begin
      seg_t s;
      s.addr = 64'h1000;
      s.len = 0;
      s.err = 0;
      // an empty list is not legal, so a short list always holds a byte
      if (len == 1) len = 2;
      s.len = 1;
      segs.push_back(s);
      total = 1;
    end
    if (end_kind == EndLong) begin
      for (int i = $urandom_range(1, 3); i > 0; i--) begin
        seg_t s;
        s.addr = {$urandom, $urandom};
        s.len = pick_seg_len();
        s.err = 0;
        segs.push_back(s);
      end
    end
    if (end_kind == EndErr || end_kind == EndErrMid) begin
      // the walker fails part way through the list
      int keep = $urandom_range(0, segs.size() - first - 1);
      seg_t s;
      while (segs.size() - first > keep) void'(segs.pop_back());
      s.addr = 0;
      s.len = 0;
      s.err = 1;
      segs.push_back(s);
      if (end_kind == EndErrMid) begin
        for (int i = $urandom_range(1, 2); i > 0; i--) begin
          s.addr = {$urandom, $urandom};
          s.len = pick_seg_len();
          s.err = 0;
          segs.push_back(s);
        end
      end
    end

    obj_len.push_back(len);
    obj_job.push_back($urandom_range(0, 15));
    obj_sgl.push_back({$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_FFF0);
    obj_end.push_back(end_kind);
    obj_seg_first.push_back(first);
    obj_seg_count.push_back(segs.size() - first);

    // blocks
    nblk = (len + BlockBytes - 1) / BlockBytes;
    for (int b = 0; b < nblk; b++) begin
      block_t k;
      k.obj = o;
      k.job = obj_job[o];
      k.tag = b[2:0];
      k.len = (b == nblk - 1) ? len - b * BlockBytes : BlockBytes;
      k.last = (b == nblk - 1);
      k.first_cmd = 0;
      k.cmds = 0;
      blocks.push_back(k);
    end

    // commands, cut at block boundaries and clipped to len
    pos = 0;
    short_list = 0;
    begin
      int bi = blocks.size() - nblk;
      int si = first;
      int unsigned seg_off = 0;
      blocks[bi].first_cmd = cmds.size();
      while (pos < len) begin
        int unsigned blk_end = (pos / BlockBytes + 1) * BlockBytes;
        cmd_t c;
        if (blk_end > len) blk_end = len;
        if (!short_list && (si == segs.size() || si - first == obj_seg_count[o] || segs[si].err)) begin
          short_list = 1;
        end
        if (short_list) begin
          c.addr = 0;
          c.len = blk_end - pos;
        end else begin
          int unsigned seg_rest = segs[si].len - seg_off;
          c.addr = segs[si].addr + seg_off;
          c.len = (seg_rest < blk_end - pos) ? seg_rest : blk_end - pos;
          seg_off += c.len;
          if (seg_off == segs[si].len) begin
            si++;
            seg_off = 0;
          end
        end
        pos += c.len;
        c.eop = (pos == blk_end);
        if (c.len != 0) begin
          cmds.push_back(c);
          blocks[bi].cmds++;
        end
        if (c.eop && pos < len) begin
          bi++;
          blocks[bi].first_cmd = cmds.size();
        end
      end
    end
    obj_failed.push_back(short_list);
    objects++;
  endtask

  // plans
  int plan_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splan_valid <= 1'b0;
      plan_next   <= 0;
    end else begin
      if (splan_valid && splan_ready) splan_valid <= 1'b0;
      if ((!splan_valid || splan_ready) && plan_next < objects &&
          (mode != ModeRandom || $urandom_range(0, 99) < 60)) begin
        splan_valid  <= 1'b1;
        splan_job    <= obj_job[plan_next];
        splan_len    <= obj_len[plan_next];
        splan_sgl    <= obj_sgl[plan_next];
        splan_sglcnt <= obj_seg_count[plan_next];
        plan_next    <= plan_next + 1;
      end
    end
  end

  // behavioural list walker
  int walk_obj[$];
  int walk_seg;
  int walk_cmds;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sgl_cmd_ready <= 1'b0;
      sgl_seg_valid <= 1'b0;
      walk_seg  = 0;
      walk_cmds = 0;
    end else begin
      sgl_cmd_ready <= (mode != ModeRandom) || ($urandom_range(0, 99) < 50);
      if (sgl_cmd_valid && sgl_cmd_ready) begin
        automatic int o = walk_cmds;
        if (sgl_cmd_addr != obj_sgl[o] || sgl_cmd_cnt != obj_seg_count[o] || sgl_cmd_job != obj_job[o])
        begin
          $error("list command %0d: addr %h cnt %0d job %0d", o, sgl_cmd_addr, sgl_cmd_cnt, sgl_cmd_job);
          errors++;
        end
        walk_obj.push_back(o);
        walk_cmds++;
      end
      if (sgl_seg_valid && sgl_seg_ready) begin
        sgl_seg_valid <= 1'b0;
        walk_seg++;
        if (walk_seg == obj_seg_count[walk_obj[0]]) begin
          void'(walk_obj.pop_front());
          walk_seg = 0;
        end
      end
      if ((!sgl_seg_valid || sgl_seg_ready) && walk_obj.size() != 0 &&
          $urandom_range(0, 99) < seg_pct) begin
        automatic int o = walk_obj[0];
        automatic seg_t s = segs[obj_seg_first[o]+walk_seg];
        sgl_seg_valid <= 1'b1;
        sgl_seg_addr  <= s.addr;
        sgl_seg_len   <= s.len;
        sgl_seg_err   <= s.err;
        sgl_seg_last  <= (walk_seg == obj_seg_count[o] - 1);
      end
    end
  end

  // compressors: take a block, then stay busy for its reads
  int eng_blocks[Engines][$];
  int eng_busy[Engines];
  int dispatched;
  int disp_seen;
  int inflight;
  int taken_wait;
  int taken_count;
  int disp_queue[$];
  bit blk_reads_done[int];
  bit short_flag[int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_ready  <= 4'd0;
      dispatched = 0;
      inflight   = 0;
      for (int e = 0; e < Engines; e++) eng_busy[e] = 0;
    end else begin
      for (int e = 0; e < Engines; e++) begin
        if (blk_valid[e] && blk_ready[e]) begin
          automatic block_t k = blocks[dispatched];
          if (blk_job[4*e+:4] != k.job || blk_tag[3*e+:3] != k.tag || blk_len[17*e+:17] != k.len) begin
            $error("block %0d on engine %0d: job %0d tag %0d len %0d, expected %0d %0d %0d", dispatched, e,
                   blk_job[4*e+:4], blk_tag[3*e+:3], blk_len[17*e+:17], k.job, k.tag, k.len);
            errors++;
          end
          eng_blocks[e].push_back(dispatched);
          if (mode == ModeStall) eng_busy[e] = 0;
          else eng_busy[e] = (mode == ModeRate) ? (k.len + 7) / 8 : $urandom_range(1, 400);
          dispatched++;
          inflight++;
        end else if (eng_busy[e] > 0 && (mode != ModeRate || eng_blocks[e].size() <= 1)) begin
          eng_busy[e]--;
        end
      end
      for (int e = 0; e < Engines; e++) begin
        if (mode == ModeStall) blk_ready[e] <= dispatched < blocks.size() && block_eng[dispatched] == e;
        else
          blk_ready[e] <= (eng_busy[e] == 0) && eng_blocks[e].size() <= 1 &&
              (mode == ModeRate || $urandom_range(0, 99) < 70);
      end
      if ($countones(blk_valid & blk_ready) > 1) begin
        $error("two blocks dispatched in one cycle");
        errors++;
      end
    end
  end

  // stalled client
  int stall_eng;
  int stall_steps;
  int stall_run;
  int stall_quiet;
  bit stall_ready;
  int stall_checks;
  int stall_full;
  int stall_room;
  int stall_pass;
  int eng_cmd_total[Engines];

  wire port_busy = (splan_valid && splan_ready) || (sgl_cmd_valid && sgl_cmd_ready) ||
      (sgl_seg_valid && sgl_seg_ready) || |(blk_valid & blk_ready) || |(rd_cmd_valid & rd_cmd_ready) ||
      (disp_valid && disp_ready) || taken;

  // with every other interface ready, a quiet design has cut as far as its limits allow, so replay
  // the cutting order against those limits and compare with what the sinks received
  function automatic void stall_check();
    int consumed = eng_cmd_total[stall_eng];
    int pushed = 0;
    int want_blocks = 0;
    int want_cmds[Engines] = '{default: 0};
    bit queue_full = 0;
    bit room = 0;
    bit pass = 0;

    for (int b = 0; b < blocks.size() && !queue_full; b++) begin
      automatic int e = block_eng[b];
      if (b >= taken_count + InFlightMax) break;
      want_blocks++;
      if (e != stall_eng && pushed > consumed) room = 1;
      for (int i = 0; i < blocks[b].cmds; i++) begin
        if (e != stall_eng) begin
          if (pushed - consumed == CmdDepth) pass = 1;
          want_cmds[e]++;
        end else if (pushed - consumed == CmdDepth) begin
          queue_full = 1;
          break;
        end else begin
          pushed++;
        end
      end
    end

    stall_checks++;
    stall_full += queue_full;
    stall_room += room;
    stall_pass += pass;
    if (dispatched != want_blocks) begin
      $error("stall check %0d: %0d blocks dispatched, expected %0d with %0d commands taken by engine %0d",
             stall_checks, dispatched, want_blocks, consumed, stall_eng);
      errors++;
    end
    for (int e = 0; e < Engines; e++) begin
      if (e != stall_eng && eng_cmd_total[e] != want_cmds[e]) begin
        $error("stall check %0d: engine %0d received %0d commands, expected %0d with %0d taken by engine %0d",
               stall_checks, e, eng_cmd_total[e], want_cmds[e], consumed, stall_eng);
        errors++;
      end
    end
  endfunction

  // read command sinks, checked against the cutting model
  int eng_cmd_index[Engines];
  int eng_cmd_since[Engines];
  bit eng_cmd_shown[Engines];
  int short_cycle[int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cmd_ready <= 4'd0;
      for (int e = 0; e < Engines; e++) begin
        eng_cmd_index[e] = 0;
        eng_cmd_shown[e] = 0;
        eng_cmd_total[e] = 0;
      end
      stall_ready = 0;
      stall_run   = 0;
      stall_quiet = 0;
    end else begin
      // the stalled client takes one command per quiet period, then runs free for a while
      if (mode == ModeStall) begin
        stall_quiet = port_busy ? 0 : stall_quiet + 1;
        stall_ready = 0;
        if (stall_run > 0) begin
          stall_ready = 1;
          if (--stall_run == 0) stall_steps = $urandom_range(10, 60);
        end else if (stall_quiet == StallQuiet) begin
          stall_check();
          if (stall_steps > 0 && rd_cmd_valid[stall_eng]) begin
            stall_steps--;
            stall_ready = 1;
          end else begin
            stall_run = $urandom_range(20, 200);
          end
        end
      end

      for (int e = 0; e < Engines; e++) begin
        if (mode == ModeStall) rd_cmd_ready[e] <= (e != stall_eng) || stall_ready;
        else rd_cmd_ready[e] <= (mode == ModeRate) || ($urandom_range(0, 99) < 60);
        if (rd_cmd_valid[e] && !eng_cmd_shown[e]) eng_cmd_since[e] = cycle;
        eng_cmd_shown[e] = rd_cmd_valid[e] && !rd_cmd_ready[e];
        if (rd_cmd_valid[e] && rd_cmd_ready[e]) begin
          eng_cmd_total[e]++;
          if (eng_blocks[e].size() == 0) begin
            $error("engine %0d: read command without a block", e);
            errors++;
          end else begin
            automatic int b = eng_blocks[e][0];
            automatic block_t k = blocks[b];
            automatic cmd_t c = cmds[k.first_cmd+eng_cmd_index[e]];
            if (eng_cmd_index[e] >= k.cmds || rd_cmd_addr[64*e+:64] != c.addr ||
                rd_cmd_len[24*e+:24] != c.len || rd_cmd_eop[e] != c.eop || rd_cmd_job[4*e+:4] != k.job ||
                rd_cmd_tagged[e] != 1'b1) begin
              $error("block %0d command %0d on engine %0d: addr %h len %0d eop %0d, expected %h %0d %0d", b,
                     eng_cmd_index[e], e, rd_cmd_addr[64*e+:64], rd_cmd_len[24*e+:24], rd_cmd_eop[e], c.addr,
                     c.len, c.eop);
              errors++;
            end
            if (c.addr == 0 && obj_failed[k.obj] &&
                (!short_flag.exists(k.obj) || eng_cmd_since[e] < short_cycle[k.obj] + 2)) begin
              $error("object %0d: a command past the list end less than two cycles after split_short",
                     k.obj);
              errors++;
            end
            eng_cmd_index[e]++;
            if (rd_cmd_eop[e]) begin
              blk_reads_done[b] = 1;
              void'(eng_blocks[e].pop_front());
              eng_cmd_index[e] = 0;
            end
          end
        end
      end
    end
  end

  // dispatch order and taken, the role of en_merge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_ready <= 1'b0;
      taken      <= 1'b0;
      disp_seen   = 0;
      taken_wait  = 0;
      taken_count = 0;
    end else begin
      disp_ready <= (mode != ModeRandom) || ($urandom_range(0, 99) < 60);
      if (taken) begin
        inflight--;
        taken_count++;
      end
      if (disp_valid && disp_ready) begin
        automatic block_t k = blocks[disp_seen];
        if (disp_job != k.job || disp_tag != k.tag || disp_last != k.last) begin
          $error("dispatch entry %0d: job %0d tag %0d last %0d", disp_seen, disp_job, disp_tag, disp_last);
          errors++;
        end
        disp_queue.push_back(disp_seen);
        disp_seen++;
      end
      taken <= 1'b0;
      if (disp_queue.size() != 0 && blk_reads_done.exists(disp_queue[0]) && !taken) begin
        if (taken_wait == 0) begin
          taken_wait = (mode != ModeRandom) ? 1 : $urandom_range(1, taken_max);
        end else if (--taken_wait == 0) begin
          taken <= 1'b1;
          void'(disp_queue.pop_front());
        end
      end
      if (inflight > InFlightMax) begin
        $error("%0d blocks in flight", inflight);
        errors++;
      end
    end
  end

  // split_short belongs to the object whose list is being cut
  int short_obj;

  always @(posedge clk) begin
    if (rst_n && split_short_valid) begin
      while (short_obj < objects && !obj_failed[short_obj]) short_obj++;
      if (short_obj >= objects || obj_job[short_obj] != split_short_job) begin
        $error("unexpected split_short for job %0d", split_short_job);
        errors++;
      end else begin
        short_flag[short_obj] = 1;
        short_cycle[short_obj] = cycle;
        short_obj++;
      end
    end
  end

  initial begin
    int count;
    int engine_cycles;
    longint unsigned bytes;
    if (!$value$plusargs("mode=%d", mode)) mode = ModeRandom;
    if (!$value$plusargs("objects=%d", count)) count = 30;
    if (!$value$plusargs("seg=%d", seg_pct)) seg_pct = 70;
    if (!$value$plusargs("taken=%d", taken_max)) taken_max = 30;
    if (!$value$plusargs("stall=%d", stall_eng)) stall_eng = 1;
    if (!$value$plusargs("steps=%d", stall_steps)) stall_steps = 40;
    stall_checks = 0;
    stall_full   = 0;
    stall_room   = 0;
    stall_pass   = 0;
    objects   = 0;
    errors    = 0;
    cycle     = 0;
    short_obj = 0;
    for (int o = 0; o < count; o++) begin
      automatic int choice = $urandom_range(0, 9);
      if (mode == ModeRate) add_object(EndExact);
      else if (mode == ModeStall) add_object(choice < 8 ? EndExact : EndLong);
      else if (choice < 5) add_object(EndExact);
      else if (choice < 7) add_object(EndLong);
      else if (choice < 8) add_object(EndShort);
      else if (choice < 9) add_object(EndErr);
      else add_object(EndErrMid);
    end
    bytes = 0;
    foreach (obj_len[o]) bytes += obj_len[o];
    if (mode == ModeStall) begin
      foreach (blocks[b]) begin
        if ($urandom_range(0, 99) < 35) block_eng.push_back(stall_eng);
        else block_eng.push_back((stall_eng + $urandom_range(1, Engines - 1)) % Engines);
      end
    end
    $display("%0d objects, %0d blocks, %0d commands, %0d bytes", objects, blocks.size(), cmds.size(), bytes);

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    wait (disp_seen == blocks.size() && dispatched == blocks.size() && blk_reads_done.num() == blocks.size());
    wait (eng_busy[0] == 0 && eng_busy[1] == 0 && eng_busy[2] == 0 && eng_busy[3] == 0);
    engine_cycles = cycle;
    repeat (50) @(posedge clk);

    foreach (obj_failed[o]) begin
      if (obj_failed[o] != short_flag.exists(o)) begin
        $error("object %0d: split_short %0d, expected %0d", o, short_flag.exists(o), obj_failed[o]);
        errors++;
      end
    end
    if (mode == ModeRate) begin
      // four engines at 8 bytes per cycle
      automatic int ideal = bytes / 32;
      $display("%0d bytes in %0d cycles, ideal %0d", bytes, engine_cycles, ideal);
      if (engine_cycles > ideal + ideal / 50 + 500) begin
        $error("compressors not kept busy: %0d cycles for %0d", engine_cycles, ideal);
        errors++;
      end
    end
    if (mode == ModeStall) begin
      automatic int want_total[Engines] = '{default: 0};
      foreach (blocks[b]) want_total[block_eng[b]] += blocks[b].cmds;
      for (int e = 0; e < Engines; e++) begin
        if (eng_cmd_total[e] != want_total[e]) begin
          $error("engine %0d received %0d commands, expected %0d", e, eng_cmd_total[e], want_total[e]);
          errors++;
        end
      end

      // the run must have stopped on a full queue and cut past a stalled client
      $display("%0d stall checks, %0d on a full queue, %0d past pending commands, %0d past a full queue",
               stall_checks, stall_full, stall_room, stall_pass);
      if (stall_full < 20 || stall_room < 10 || stall_pass < 3) begin
        $error("stall scenario too weak");
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
