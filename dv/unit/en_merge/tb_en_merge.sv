// covers: REQ-MERGE-001 REQ-MERGE-002 REQ-MERGE-003 REQ-MERGE-004 REQ-MERGE-005 REQ-MERGE-006 REQ-MERGE-007 REQ-MERGE-008 REQ-MERGE-009
module tb_en_merge;

  localparam int MaxCycles = 400000;
  localparam int Engines = 4;
  localparam int MaxBlocks = 512;
  localparam int InFlightMax = 8;

  // scenarios
  localparam int ModeRandom = 0;
  localparam int ModeSwap = 1;
  localparam int ModeRate = 2;
  localparam int ModeBadTag = 3;

  logic clk;
  logic rst_n;

  logic disp_valid;
  logic disp_ready;
  logic [1:0] disp_eng;
  logic [3:0] disp_job;
  logic [2:0] disp_tag;
  logic disp_last;
  logic taken;
  logic [3:0] binfo_valid;
  logic [3:0] binfo_ready;
  logic [15:0] binfo_job;
  logic [11:0] binfo_tag;
  logic [67:0] binfo_slen;
  logic [3:0] binfo_raw;
  logic [127:0] binfo_crc;
  logic [3:0] bdat_valid;
  logic [3:0] bdat_ready;
  logic [1023:0] bdat_data;
  logic [3:0] bdat_last;
  logic obj_valid;
  logic obj_ready;
  logic [255:0] obj_data;
  logic [5:0] obj_bytes;
  logic obj_last;
  logic [3:0] obj_job;
  logic [31:0] obj_clen;
  logic merge_order_err;

  en_merge dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .disp_valid     (disp_valid),
      .disp_ready     (disp_ready),
      .disp_eng       (disp_eng),
      .disp_job       (disp_job),
      .disp_tag       (disp_tag),
      .disp_last      (disp_last),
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

  // test blocks in dispatch order
  int mode;
  int objects;
  int ready_pct;
  int valid_pct;
  int max_slen;
  int blocks;
  int blk_obj[MaxBlocks];
  int blk_slen[MaxBlocks];
  bit blk_raw[MaxBlocks];
  bit [31:0] blk_crc[MaxBlocks];
  bit blk_last[MaxBlocks];
  bit [3:0] blk_job[MaxBlocks];
  bit [2:0] blk_tag[MaxBlocks];
  int blk_eng[MaxBlocks];
  int blk_delay[MaxBlocks];
  int blk_base[MaxBlocks];
  byte unsigned payload[$];
  byte unsigned expect_bytes[$];
  int obj_clen_exp[$];
  bit [3:0] obj_job_exp[$];

  int cycle;
  int errors;
  int info_cycle[MaxBlocks];
  int bad_block;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= MaxCycles) $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

  function automatic int pick_slen(int limit);
    int choice = $urandom_range(0, 9);
    if (choice < 2) return $urandom_range(1, 40);
    if (choice < 3) return $urandom_range(1, 3);
    if (choice < 4) return 32 * $urandom_range(1, 4) + $urandom_range(0, 1) * 8;
    return $urandom_range(1, limit);
  endfunction

  // object and block list
  task automatic add_object(int nblk, int job, int first_delay, int last_delay = -1);
    for (int b = 0; b < nblk; b++) begin
      blk_obj[blocks] = objects;
      blk_slen[blocks] = (mode == ModeRate) ? 65536 - $urandom_range(0, 1) * $urandom_range(0, 40) :
          pick_slen(max_slen);
      blk_raw[blocks] = $urandom_range(0, 1);
      blk_crc[blocks] = $urandom;
      blk_last[blocks] = (b == nblk - 1);
      blk_job[blocks] = job[3:0];
      blk_tag[blocks] = b[2:0];
      blk_eng[blocks] = -1;
      blk_delay[blocks] = (b == 0 && first_delay >= 0) ? first_delay :
          (b == nblk - 1 && last_delay >= 0) ? last_delay : (mode == ModeRate) ? 0 : $urandom_range(0, 300);
      blk_base[blocks] = payload.size();
      for (int i = 0; i < blk_slen[blocks]; i++) payload.push_back($urandom);
      blocks++;
    end
    objects++;
  endtask

  task automatic build_expect();
    int clen;
    int bi;
    bi = 0;
    for (int o = 0; o < objects; o++) begin
      clen = 0;
      while (blk_obj[bi] == o) begin
        bit [63:0] hdr;
        hdr = {blk_crc[bi], blk_raw[bi], 14'd0, 17'(blk_slen[bi])};
        for (int i = 0; i < 8; i++) expect_bytes.push_back(hdr[8*i+:8]);
        for (int i = 0; i < blk_slen[bi]; i++) expect_bytes.push_back(payload[blk_base[bi]+i]);
        clen += 8 + blk_slen[bi];
        bi++;
        if (blk_last[bi-1]) break;
      end
      obj_clen_exp.push_back(clen);
      obj_job_exp.push_back(blk_job[bi-1]);
    end
  endtask

  // dispatcher, the role of en_split: blocks go to compressors at once, entries wait in order
  int disp_next;
  int inflight;
  int eng_queue[Engines][$];
  int disp_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid <= 1'b0;
      disp_next  <= 0;
      inflight   <= 0;
    end else begin
      automatic int count = inflight - (taken ? 1 : 0);
      if (disp_next < blocks && count < InFlightMax && $urandom_range(0, 99) < valid_pct) begin
        // the least loaded engine, ties broken at random
        automatic int e = $urandom_range(0, Engines - 1);
        for (int k = 0; k < Engines; k++) begin
          if (eng_queue[k].size() < eng_queue[e].size()) e = k;
        end
        blk_eng[disp_next] = e;
        eng_queue[e].push_back(disp_next);
        disp_queue.push_back(disp_next);
        disp_next <= disp_next + 1;
        count++;
      end
      inflight <= count;
      if (count > InFlightMax) begin
        $error("more than %0d blocks in flight", InFlightMax);
        errors++;
      end

      if (disp_valid && disp_ready) begin
        void'(disp_queue.pop_front());
        disp_valid <= 1'b0;
      end
      if ((!disp_valid || disp_ready) && disp_queue.size() != 0) begin
        automatic int q = disp_queue[0];
        disp_valid <= 1'b1;
        disp_eng   <= blk_eng[q][1:0];
        disp_job   <= blk_job[q];
        disp_tag   <= blk_tag[q];
        disp_last  <= blk_last[q];
      end
    end
  end

  // behavioural compressors, each block done after its own delay
  int eng_state[Engines];
  int eng_blk[Engines];
  int eng_wait[Engines];
  int eng_word[Engines];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      binfo_valid <= '0;
      bdat_valid  <= '0;
      for (int e = 0; e < Engines; e++) eng_state[e] = 0;
    end else begin
      for (int e = 0; e < Engines; e++) begin
        automatic int q = eng_blk[e];
        case (eng_state[e])
          0: begin
            if (eng_queue[e].size() != 0) begin
              eng_blk[e] = eng_queue[e][0];
              eng_wait[e] = blk_delay[eng_blk[e]];
              eng_state[e] = 1;
            end
          end
          1: begin
            if (eng_wait[e] > 0) begin
              eng_wait[e]--;
            end else begin
              binfo_valid[e] <= 1'b1;
              binfo_job[4*e+:4] <= blk_job[q];
              binfo_tag[3*e+:3] <= blk_tag[q] ^ ((q == bad_block) ? 3'd1 : 3'd0);
              info_cycle[q] = cycle;
              binfo_slen[17*e+:17] <= 17'(blk_slen[q]);
              binfo_raw[e] <= blk_raw[q];
              binfo_crc[32*e+:32] <= blk_crc[q];
              eng_word[e] = 0;
              eng_state[e] = 2;
            end
          end
          default: begin
            automatic int words = (blk_slen[q] + 31) / 32;
            automatic bit done = 0;
            if (binfo_valid[e] && binfo_ready[e]) binfo_valid[e] <= 1'b0;
            if (bdat_valid[e] && bdat_ready[e]) begin
              bdat_valid[e] <= 1'b0;
              if (bdat_last[e]) done = 1;
              eng_word[e]++;
            end
            if (done) begin
              void'(eng_queue[e].pop_front());
              eng_state[e] = 0;
            end else if ((!bdat_valid[e] || bdat_ready[e]) && eng_word[e] < words &&
                         $urandom_range(0, 99) < valid_pct) begin
              automatic int w = eng_word[e];
              bdat_valid[e] <= 1'b1;
              bdat_last[e]  <= (w == words - 1);
              for (int i = 0; i < 32; i++) begin
                bdat_data[256*e+8*i+:8] <= (32 * w + i < blk_slen[q]) ?
                    payload[blk_base[q]+32*w+i] : 8'($urandom);
              end
            end
          end
        endcase
      end
    end
  end

  // object stream monitor
  int out_obj;
  int out_pos;
  int out_words;
  int first_word_cycle;
  int last_word_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obj_ready <= 1'b0;
      out_obj   <= 0;
      out_pos   <= 0;
      out_words <= 0;
    end else begin
      obj_ready <= ($urandom_range(0, 99) < ready_pct);
      if (obj_valid && obj_ready) begin
        automatic int n = obj_bytes;
        if (out_words == 0) first_word_cycle = cycle;
        last_word_cycle = cycle;
        out_words <= out_words + 1;
        if (out_obj >= objects) begin
          $error("object word after the last object");
          errors++;
        end else begin
          if (n < 1 || n > 32 || (n != 32 && !obj_last)) begin
            $error("object %0d: %0d bytes in a word without last", out_obj, n);
            errors++;
          end
          if (obj_job !== obj_job_exp[out_obj]) begin
            $error("object %0d: job %0d, expected %0d", out_obj, obj_job, obj_job_exp[out_obj]);
            errors++;
          end
          for (int i = 0; i < n; i++) begin
            if (expect_bytes.size() == 0) begin
              $error("object %0d: more bytes than expected", out_obj);
              errors++;
              break;
            end
            if (obj_data[8*i+:8] !== expect_bytes[0]) begin
              if (errors < 10) begin
                $error("object %0d byte %0d: %02x, expected %02x", out_obj, out_pos + i,
                       obj_data[8*i+:8], expect_bytes[0]);
              end
              errors++;
            end
            void'(expect_bytes.pop_front());
          end
          if (obj_last) begin
            if (out_pos + n != obj_clen_exp[out_obj]) begin
              $error("object %0d ends after %0d bytes, expected %0d", out_obj, out_pos + n,
                     obj_clen_exp[out_obj]);
              errors++;
            end
            if (obj_clen !== obj_clen_exp[out_obj]) begin
              $error("object %0d: clen %0d, expected %0d", out_obj, obj_clen, obj_clen_exp[out_obj]);
              errors++;
            end
            out_obj <= out_obj + 1;
            out_pos <= 0;
          end else begin
            out_pos <= out_pos + n;
          end
        end
      end
    end
  end

  initial begin
    int total_blocks;
    if (!$value$plusargs("mode=%d", mode)) mode = ModeRandom;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 80;
    if (!$value$plusargs("slen=%d", max_slen)) max_slen = 300;
    if (!$value$plusargs("objects=%d", total_blocks)) total_blocks = 40;
    blocks  = 0;
    objects = 0;
    bad_block = -1;
    errors  = 0;
    cycle   = 0;

    case (mode)
      ModeSwap: begin
        // a late single-block object ahead of an early one, then nine blocks and one
        add_object(1, 3, 400);
        add_object(1, 4, 0);
        add_object(9, 5, -1, 500);
        add_object(1, 6, 0);
        add_object(1, 7, 300);
        add_object(1, 8, 0);
        for (int o = 0; o < 6; o++) add_object($urandom_range(1, 12), o, -1);
      end
      ModeBadTag: begin
        // one compressor returns a wrong tag, which only the sticky flag may report
        for (int o = 0; o < 6; o++) add_object($urandom_range(1, 4), o, -1);
        bad_block = $urandom_range(0, blocks - 1);
        $assertoff(0, dut.u_en_merge_chk.a_order);
      end
      ModeRate: begin
        add_object(4, 1, -1);
        add_object(3, 2, -1);
      end
      default: begin
        for (int o = 0; o < total_blocks; o++) begin
          add_object(($urandom_range(0, 3) == 0) ? $urandom_range(5, 12) : $urandom_range(1, 4),
                     o % 16, -1);
        end
      end
    endcase
    build_expect();
    $display("%0d objects, %0d blocks, %0d bytes", objects, blocks, expect_bytes.size());

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    wait (out_obj == objects);
    repeat (20) @(posedge clk);

    if (expect_bytes.size() != 0) begin
      $error("%0d bytes never delivered", expect_bytes.size());
      errors++;
    end
    if (merge_order_err !== (mode == ModeBadTag)) begin
      $error("merge_order_err %0d", merge_order_err);
      errors++;
    end
    if (mode == ModeSwap && !(info_cycle[1] < info_cycle[0] && info_cycle[11] < info_cycle[10])) begin
      $error("the later objects did not finish first: %0d %0d %0d %0d", info_cycle[0], info_cycle[1], info_cycle[10], info_cycle[11]);
      errors++;
    end
    if (inflight != 0) begin
      $error("%0d blocks not taken", inflight);
      errors++;
    end
    if (mode == ModeRate) begin
      // every output cycle carries a word once the first block is ready
      automatic int span = last_word_cycle - first_word_cycle + 1;
      $display("%0d words in %0d cycles", out_words, span);
      if (span > out_words + 2 * blocks) begin
        $error("object stream too slow: %0d words in %0d cycles", out_words, span);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
