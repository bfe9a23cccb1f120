// covers: REQ-GET-100 REQ-GET-101 REQ-GET-102 REQ-GET-103 REQ-GET-104 REQ-GET-105 REQ-GET-106 REQ-GET-107 REQ-GET-108 REQ-GET-109 REQ-GET-110 REQ-GET-115
module tb_en_get_out;

  `include "en_defs.vh"

  localparam int MaxJobs = 64;

  logic clk;
  logic rst_n;

  logic gjob_valid;
  logic gjob_ready;
  logic [3:0] gjob_job;
  logic [63:0] gjob_sgl;
  logic [15:0] gjob_sglcnt;
  logic [31:0] gjob_len;
  logic gstr_valid;
  logic gstr_ready;
  logic [255:0] gstr_data;
  logic [5:0] gstr_bytes;
  logic gstr_last;
  logic gstr_bad;
  logic gend_valid;
  logic gend_ready;
  logic [3:0] gend_job;
  logic [7:0] gend_status;
  logic [1:0] lblk_valid;
  logic [1:0] lblk_ready;
  logic [33:0] lblk_clen;
  logic [33:0] lblk_ulen;
  logic [1:0] ldin_valid;
  logic [1:0] ldin_ready;
  logic [511:0] ldin_data;
  logic [11:0] ldin_bytes;
  logic [1:0] ldin_last;
  logic [1:0] ldout_valid;
  logic [1:0] ldout_ready;
  logic [511:0] ldout_data;
  logic [11:0] ldout_bytes;
  logic [1:0] ldout_last;
  logic [5:0] ldout_err;
  logic list_cmd_valid;
  logic list_cmd_ready;
  logic [63:0] list_cmd_addr;
  logic [15:0] list_cmd_cnt;
  logic [3:0] list_cmd_job;
  logic list_seg_valid;
  logic list_seg_ready;
  logic [63:0] list_seg_addr;
  logic [31:0] list_seg_len;
  logic list_seg_last;
  logic list_seg_err;
  logic dst_cmd_valid;
  logic dst_cmd_ready;
  logic [63:0] dst_cmd_addr;
  logic [12:0] dst_cmd_len;
  logic [3:0] dst_cmd_job;
  logic dst_cmd_tagged;
  logic dst_dat_valid;
  logic dst_dat_ready;
  logic [255:0] dst_dat_data;
  logic dst_dat_last;
  logic dst_done_valid;
  logic dst_done_err;
  logic [15:0] job_err;

  en_get_out u_dut (.*);

  // knobs
  int rate_in;
  int rate_out;
  int rate_eng;
  int latency;
  int inbuf;
  int perf_min;
  int max_cycles;
  int errors;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: test ran past %0d cycles", max_cycles);
  end

  // vectors
  typedef struct {
    int job;
    longint len;
    longint clen;
    int sglcnt;
    longint sgl;
    int status;
    bit list_err;
    bit write_err;
    bit check_data;
    int first_entry;
    int first_piece;
    int npieces;
    int first_word;
    int nwords;
    int bad_word;
    int first_data;
  } job_t;

  typedef struct {
    int clen;
    int ulen;
    int first_in;
    int nin;
    int first_out;
    int nout;
    int err;
  } blk_t;

  job_t jobs[MaxJobs];
  int njobs;
  longint list_addr[$];
  longint list_size[$];
  longint piece_addr[$];
  longint piece_off[$];
  longint piece_take[$];
  logic [255:0] str_word[$];
  int str_bytes[$];
  logic [255:0] obj_word[$];
  blk_t blks[$];
  logic [255:0] blk_word[$];
  int blk_bytes[$];

  task automatic read_word(int fd, output logic [255:0] data, output int bytes);
    string tag;
    int n;
    n = $fscanf(fd, " %s %d %h", tag, bytes, data);
    if (n != 3 || tag != "W") $fatal(1, "vectors: bad word line");
  endtask

  task automatic load(string path);
    int fd;
    int n;
    string tag;
    logic [255:0] word;
    int bytes;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    n = $fscanf(fd, " %d", njobs);
    for (int j = 0; j < njobs; j++) begin
      int count;
      int good;
      n = $fscanf(fd, " %s %d %d %d %d %h %d %d %d", tag, jobs[j].job, jobs[j].len, jobs[j].clen,
                  jobs[j].sglcnt, jobs[j].sgl, jobs[j].status, jobs[j].list_err,
                  jobs[j].write_err);
      jobs[j].first_entry = list_addr.size();
      for (int e = 0; e < jobs[j].sglcnt; e++) begin
        longint a;
        longint s;
        n = $fscanf(fd, " %s %h %d", tag, a, s);
        list_addr.push_back(a);
        list_size.push_back(s);
      end
      n = $fscanf(fd, " %s %d %d", tag, count, good);
      jobs[j].check_data = good;
      jobs[j].first_piece = piece_addr.size();
      jobs[j].npieces = count;
      for (int p = 0; p < count; p++) begin
        longint a;
        longint o;
        longint t;
        n = $fscanf(fd, " %s %h %d %d", tag, a, o, t);
        piece_addr.push_back(a);
        piece_off.push_back(o);
        piece_take.push_back(t);
      end
      n = $fscanf(fd, " %s %d %d", tag, count, jobs[j].bad_word);
      jobs[j].first_word = str_word.size();
      jobs[j].nwords = count;
      for (int w = 0; w < count; w++) begin
        read_word(fd, word, bytes);
        str_word.push_back(word);
        str_bytes.push_back(bytes);
      end
      n = $fscanf(fd, " %s %d", tag, count);
      jobs[j].first_data = obj_word.size();
      for (int w = 0; w < count; w++) begin
        read_word(fd, word, bytes);
        obj_word.push_back(word);
      end
      n = $fscanf(fd, " %s %d", tag, count);
      for (int b = 0; b < count; b++) begin
        blk_t blk;
        n = $fscanf(fd, " %s %d %d %d %d %d", tag, blk.clen, blk.ulen, blk.nin, blk.nout, blk.err);
        blk.first_in = blk_word.size();
        for (int w = 0; w < blk.nin + blk.nout; w++) begin
          read_word(fd, word, bytes);
          blk_word.push_back(word);
          blk_bytes.push_back(bytes);
        end
        blk.first_out = blk.first_in + blk.nin;
        blks.push_back(blk);
      end
    end
    $fclose(fd);
  endtask

  function automatic logic [255:0] lane_mask(int bytes);
    logic [255:0] m;
    m = '0;
    for (int b = 0; b < 32; b++) if (b < bytes) m[b*8+:8] = 8'hFF;
    return m;
  endfunction

  // job and stream drivers
  int job_sent;
  int str_job;
  int str_pos;
  // jobs whose destination writes complete with err
  bit write_fail[16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gjob_valid <= 1'b0;
      gstr_valid <= 1'b0;
      gstr_bad <= 1'b0;
      job_sent = 0;
      str_job = 0;
      str_pos = 0;
    end else begin
      if (gjob_valid && gjob_ready) begin
        write_fail[gjob_job] = jobs[job_sent].write_err;
        job_sent++;
      end
      if (!gjob_valid || gjob_ready) begin
        if (job_sent < njobs && $urandom_range(0, 99) < rate_in) begin
          gjob_valid  <= 1'b1;
          gjob_job    <= jobs[job_sent].job[3:0];
          gjob_sgl    <= jobs[job_sent].sgl;
          gjob_sglcnt <= jobs[job_sent].sglcnt[15:0];
          gjob_len    <= jobs[job_sent].len[31:0];
        end else begin
          gjob_valid <= 1'b0;
        end
      end

      if (gstr_valid && gstr_ready) begin
        gstr_valid <= 1'b0;
        str_pos++;
        if (str_pos == jobs[str_job].nwords) begin
          str_job++;
          str_pos = 0;
        end
      end
      if ((!gstr_valid || gstr_ready) && str_job < job_sent && $urandom_range(0, 99) < rate_in)
      begin
        automatic int w = jobs[str_job].first_word + str_pos;
        gstr_valid <= 1'b1;
        gstr_data  <= str_word[w];
        gstr_bytes <= str_bytes[w][5:0];
        gstr_last  <= str_pos == jobs[str_job].nwords - 1;
        gstr_bad   <= str_pos == jobs[str_job].bad_word;
      end
    end
  end

  // walker port: a list's segments after the read latency, a failed read as one error segment
  logic [63:0] seg_addr_q[$];
  logic [31:0] seg_len_q[$];
  bit seg_last_q[$];
  bit seg_err_q[$];
  longint seg_due[$];
  int list_jobs;
  bit [15:0] list_fail;

  // job error flags as en_dma keeps them, cleared when the job starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_err <= '0;
      list_fail = '0;
    end else begin
      for (int j = 0; j < 16; j++) begin
        if (list_fail[j]) job_err[j] <= 1'b1;
        else if (gjob_valid && gjob_ready && gjob_job == j) job_err[j] <= 1'b0;
      end
      list_fail = '0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_cmd_ready <= 1'b0;
      list_seg_valid <= 1'b0;
      list_jobs = 0;
    end else begin
      if (list_cmd_valid && list_cmd_ready) begin
        automatic int j = list_jobs++;
        automatic int n = jobs[j].sglcnt;
        if (list_cmd_addr != jobs[j].sgl || list_cmd_cnt != 16'(n) ||
            list_cmd_job != jobs[j].job[3:0]) begin
          $error("list command %0d: addr %h cnt %0d job %0d", j, list_cmd_addr, list_cmd_cnt,
                 list_cmd_job);
          errors++;
        end
        if (jobs[j].list_err) begin
          list_fail[jobs[j].job] = 1'b1;
          seg_addr_q.push_back('0);
          seg_len_q.push_back('0);
          seg_last_q.push_back(1'b1);
          seg_err_q.push_back(1'b1);
          seg_due.push_back(cycle + latency);
        end else begin
          for (int e = 0; e < n; e++) begin
            seg_addr_q.push_back(list_addr[jobs[j].first_entry+e]);
            seg_len_q.push_back(list_size[jobs[j].first_entry+e]);
            seg_last_q.push_back(e == n - 1);
            seg_err_q.push_back(1'b0);
            seg_due.push_back(cycle + latency);
          end
        end
      end
      if (list_seg_valid && list_seg_ready) begin
        void'(seg_addr_q.pop_front());
        void'(seg_len_q.pop_front());
        void'(seg_last_q.pop_front());
        void'(seg_err_q.pop_front());
        void'(seg_due.pop_front());
      end
      if (!list_seg_valid || list_seg_ready) begin
        list_seg_valid <= 1'b0;
        if (seg_due.size() != 0 && seg_due[0] <= cycle && $urandom_range(0, 99) < rate_out) begin
          list_seg_valid <= 1'b1;
          list_seg_addr  <= seg_addr_q[0];
          list_seg_len   <= seg_len_q[0];
          list_seg_last  <= seg_last_q[0];
          list_seg_err   <= seg_err_q[0];
        end
      end
      list_cmd_ready <= $urandom_range(0, 99) < rate_out;
    end
  end

  // stand-in decompressors, fed from the vectors in dispatch order
  int dispatched;
  int eng_blk[2];
  bit eng_busy[2];
  int eng_in[2];
  int eng_out[2];
  int eng_made[2];
  int eng_order[2];
  bit eng_in_done[2];
  int out_rate_eng[2];

  for (genvar e = 0; e < 2; e++) begin : g_eng
    logic [255:0] word;
    int bytes;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lblk_ready[e] <= 1'b0;
        ldin_ready[e] <= 1'b0;
        ldout_valid[e] <= 1'b0;
        eng_busy[e] = 0;
        if (e == 0) dispatched = 0;
      end else begin
        if (lblk_valid[e] && lblk_ready[e]) begin
          automatic int b = dispatched++;
          if (b >= blks.size()) begin
            $error("engine %0d: block %0d dispatched past the expected %0d", e, b, blks.size());
            errors++;
            b = 0;
          end else if (lblk_clen[e*17+:17] != blks[b].clen || lblk_ulen[e*17+:17] != blks[b].ulen) begin
            $error("engine %0d: block %0d clen %0d ulen %0d, expected %0d %0d", e, b,
                   lblk_clen[e*17+:17], lblk_ulen[e*17+:17], blks[b].clen, blks[b].ulen);
            errors++;
          end
          eng_blk[e] = b;
          eng_busy[e] = 1;
          eng_in[e] = 0;
          eng_out[e] = 0;
          eng_made[e] = 0;
          eng_in_done[e] = 0;
          eng_order[e] = b;
        end

        if (ldin_valid[e] && ldin_ready[e]) begin
          automatic int b = eng_blk[e];
          automatic int w = blks[b].first_in + eng_in[e];
          automatic logic [255:0] m = lane_mask(blk_bytes[w]);
          if (!eng_busy[e] || eng_in_done[e] || eng_in[e] >= blks[b].nin) begin
            $error("engine %0d: payload word with no block open", e);
            errors++;
          end else if ((ldin_data[e*256+:256] & m) != (blk_word[w] & m) ||
                       ldin_bytes[e*6+:6] != blk_bytes[w] ||
                       ldin_last[e] != (eng_in[e] == blks[b].nin - 1)) begin
            $error("engine %0d: block %0d payload word %0d differs", e, b, eng_in[e]);
            errors++;
          end
          eng_in[e]++;
          if (ldin_last[e]) eng_in_done[e] = 1;
        end

        // decoded words appear at a random rate, the last one after the payload
        if (eng_busy[e] && eng_made[e] < blks[eng_blk[e]].nout + 1 &&
            $urandom_range(0, 99) < rate_eng)
          eng_made[e]++;

        if (ldout_valid[e] && ldout_ready[e]) begin
          ldout_valid[e] <= 1'b0;
          eng_out[e]++;
          if (ldout_last[e]) eng_busy[e] = 0;
        end

        // only the engine with the oldest block in flight may drain
        if (ldout_ready[e] && eng_busy[1-e] && eng_order[1-e] < eng_order[e] && eng_busy[e]) begin
          $error("engine %0d drains block %0d while block %0d is older", e, eng_order[e],
                 eng_order[1-e]);
          errors++;
        end

        if (!(ldout_valid[e] && !ldout_ready[e]) && eng_busy[e]) begin
          automatic int b = eng_blk[e];
          if (eng_out[e] < blks[b].nout && eng_out[e] < eng_made[e]) begin
            automatic int w = blks[b].first_out + eng_out[e];
            ldout_valid[e] <= 1'b1;
            ldout_data[e*256+:256] <= blk_word[w];
            ldout_bytes[e*6+:6] <= blk_bytes[w][5:0];
            ldout_last[e] <= 1'b0;
            ldout_err[e*3+:3] <= 3'd0;
          end else if (eng_out[e] == blks[b].nout && eng_in_done[e] &&
                       eng_made[e] > blks[b].nout) begin
            ldout_valid[e] <= 1'b1;
            ldout_data[e*256+:256] <= '0;
            ldout_bytes[e*6+:6] <= 6'd0;
            ldout_last[e] <= 1'b1;
            ldout_err[e*3+:3] <= blks[b].err[2:0];
          end else begin
            ldout_valid[e] <= 1'b0;
          end
        end
        if (!eng_busy[e]) ldout_valid[e] <= 1'b0;

        lblk_ready[e] <= !eng_busy[e] && !(lblk_valid[e] && lblk_ready[e]) &&
            $urandom_range(0, 99) < rate_eng;
        // payload is taken ahead of decoding only as far as the input buffer holds
        ldin_ready[e] <= eng_busy[e] && !eng_in_done[e] && $urandom_range(0, 99) < rate_eng &&
            (eng_in[e] + (ldin_valid[e] && ldin_ready[e])) * blks[eng_blk[e]].nout <
            (eng_made[e] + inbuf) * blks[eng_blk[e]].nin;
      end
    end
  end

  // write client: command rules, data words, dones in order after a latency
  logic [7:0] mem[longint];
  longint wr_addr[$];
  int wr_len[$];
  int wr_job[$];
  int wr_words;
  int done_job[$];
  bit done_err[$];
  longint done_due[$];
  int issued[16];
  int completed[16];
  int pulse_job;
  int ended;
  longint first_cycle;
  longint last_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dst_cmd_ready <= 1'b0;
      dst_dat_ready <= 1'b0;
      dst_done_valid <= 1'b0;
      wr_words = 0;
      gend_ready <= 1'b0;
      ended = 0;
      for (int j = 0; j < 16; j++) begin
        issued[j] = 0;
        completed[j] = 0;
      end
    end else begin
      // a job ends only after the done of its last write has been seen
      if (dst_done_valid) completed[pulse_job]++;
      if (gend_valid && gend_ready) begin
        if (ended >= njobs || gend_job != jobs[ended].job[3:0] ||
            gend_status != jobs[ended].status[7:0]) begin
          $error("job end %0d: job %0d status %0d, expected job %0d status %0d", ended, gend_job,
                 gend_status, jobs[ended].job, jobs[ended].status);
          errors++;
        end
        if (issued[gend_job] != completed[gend_job]) begin
          $error("job %0d ended with %0d of %0d writes done", gend_job, completed[gend_job],
                 issued[gend_job]);
          errors++;
        end
        ended++;
        last_cycle = cycle;
      end
      gend_ready <= $urandom_range(0, 99) < rate_out;

      dst_done_valid <= 1'b0;
      if (dst_cmd_valid && dst_cmd_ready) begin
        automatic longint a = dst_cmd_addr;
        automatic int n = dst_cmd_len;
        if (n == 0 || n > 4096 || (n > 32 && a[5:0] != 0) ||
            (n <= 32 && (a[5:0] + n) > 64) || !dst_cmd_tagged) begin
          $error("write command at %h of %0d bytes breaks the client rules", a, n);
          errors++;
        end
        wr_addr.push_back(a);
        wr_len.push_back(n);
        wr_job.push_back(dst_cmd_job);
        issued[dst_cmd_job]++;
      end
      if (dst_dat_valid && dst_dat_ready) begin
        if (wr_addr.size() == 0) begin
          $error("write data with no command");
          errors++;
        end else begin
          automatic longint a = wr_addr[0];
          automatic int n = wr_len[0];
          automatic int words = (n + 31) / 32;
          automatic int j = wr_job[0];
          for (int b = 0; b < 32; b++) begin
            if (wr_words * 32 + b < n && !job_err[j]) mem[a+wr_words*32+b] = dst_dat_data[b*8+:8];
          end
          if (dst_dat_last != (wr_words == words - 1)) begin
            $error("write word %0d of %0d with last %0d, job %0d at %h", wr_words, words,
                   dst_dat_last, j, a);
            errors++;
          end
          wr_words++;
          if (wr_words == words) begin
            wr_words = 0;
            done_job.push_back(j);
            done_err.push_back(job_err[j] || write_fail[j]);
            done_due.push_back(cycle + latency + $urandom_range(0, 20));
            void'(wr_addr.pop_front());
            void'(wr_len.pop_front());
            void'(wr_job.pop_front());
          end
        end
      end
      if (done_due.size() != 0 && done_due[0] <= cycle) begin
        void'(done_due.pop_front());
        dst_done_valid <= 1'b1;
        dst_done_err <= done_err.pop_front();
        pulse_job = done_job.pop_front();
      end
      dst_cmd_ready <= $urandom_range(0, 99) < rate_out;
      dst_dat_ready <= $urandom_range(0, 99) < rate_out;
    end
  end

  // destination bytes of every job that wrote good data, and nothing outside the pieces
  task automatic check_memory();
    bit [7:0] want[longint];
    int checked;
    for (int j = 0; j < njobs; j++) begin
      for (int p = 0; p < jobs[j].npieces; p++) begin
        automatic longint a = piece_addr[jobs[j].first_piece+p];
        automatic longint o = piece_off[jobs[j].first_piece+p];
        for (longint t = 0; t < piece_take[jobs[j].first_piece+p]; t++) begin
          automatic longint x = o + t;
          want[a+t] = obj_word[jobs[j].first_data+x/32][(x%32)*8+:8];
          if (jobs[j].check_data) begin
            if (!mem.exists(a + t) || mem[a+t] !== want[a+t]) begin
              if (errors < 20)
                $error("job %0d byte %0d at %h: %h, expected %h", j, x, a + t,
                       mem.exists(a + t) ? mem[a+t] : 8'hxx, want[a+t]);
              errors++;
            end
            checked++;
          end
        end
      end
    end
    foreach (mem[a]) begin
      if (!want.exists(a)) begin
        if (errors < 20) $error("byte written at %h outside every destination piece", a);
        errors++;
      end
    end
    $display("%0d destination bytes checked", checked);
  endtask

  initial begin
    string build;
    longint bytes;
    if (!$value$plusargs("build=%s", build)) $fatal(1, "+build= missing");
    if (!$value$plusargs("rate_in=%d", rate_in)) rate_in = 80;
    if (!$value$plusargs("rate_out=%d", rate_out)) rate_out = 80;
    if (!$value$plusargs("rate_eng=%d", rate_eng)) rate_eng = 80;
    if (!$value$plusargs("latency=%d", latency)) latency = 40;
    if (!$value$plusargs("inbuf=%d", inbuf)) inbuf = 2048;
    if (!$value$plusargs("perf=%d", perf_min)) perf_min = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    errors = 0;
    load({build, "/vectors.txt"});
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    if (gend_valid || lblk_valid != 0 || ldin_valid != 0 || list_cmd_valid || list_seg_ready ||
        dst_cmd_valid || dst_dat_valid) begin
      $error("valid output high in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    first_cycle = cycle;
    wait (ended == njobs);
    repeat (50) @(posedge clk);
    if (gend_valid || dst_cmd_valid || dst_dat_valid || lblk_valid != 0 || ldin_valid != 0) begin
      $error("activity after the last job end");
      errors++;
    end
    if (dispatched != blks.size()) begin
      $error("%0d blocks dispatched, %0d expected", dispatched, blks.size());
      errors++;
    end
    check_memory();
    bytes = 0;
    for (int j = 0; j < njobs; j++) bytes += jobs[j].len;
    $display("%0d jobs, %0d bytes in %0d cycles, %0.2f bytes per cycle", njobs, bytes,
             last_cycle - first_cycle, real'(bytes) / real'(last_cycle - first_cycle));
    if (perf_min != 0 && real'(bytes) / real'(last_cycle - first_cycle) < real'(perf_min)) begin
      $error("below %0d bytes per cycle", perf_min);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
